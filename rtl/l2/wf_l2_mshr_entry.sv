// One MSHR: request, responses collected, completion steps and held-back generations.
`include "wf_assert.svh"

module wf_l2_mshr_entry
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
#(
    parameter int unsigned Idx = 0
) (
    input logic clk_i,
    input logic rst_ni,
    // allocation and conversion
    input logic alloc_i,
    // The file decodes the entry index, and the flits' data and routing fields go elsewhere.
    // verilator lint_off UNUSEDSIGNAL
    input mshr_alloc_t alloc_req_i,
    input logic conv_i,
    // flits of this cycle, already checked for init_done and fail-stop
    input logic rsp_valid_i,
    input rsp_out_flit_t rsp_i,
    input logic dat_valid_i,
    input dat_kind_e dat_kind_i,
    input dat_out_flit_t dat_home_i,
    input fwd_dat_flit_t dat_fwd_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic release_held_i,
    // grants and completion events
    input logic req_grant_i,
    input logic ready_grant_i,
    input logic done_i,
    input logic done_stored_i,
    input logic issue_grant_i,
    input logic installed_i,
    input logic ack_grant_i,
    input logic ack_sent_i,
    input logic fb_free_i,
    // table view
    output logic busy_o,
    output line_addr_t addr_o,
    output l2_way_t way_o,
    output logic upg_o,
    output mshr_gen_t next_gen_o,
    output logic next_held_o,
    output line_addr_t next_held_addr_o,
    output logic free_o,
    // requests to the file arbiters
    output logic req_o,
    output req_op_e req_op_o,
    output mshr_gen_t gen_o,
    output logic ready_req_o,
    output grant_e ready_grant_o,
    output logic ready_error_o,
    output logic ready_upg_o,
    output logic issue_req_o,
    output l2_state_e issue_state_o,
    output logic issue_poison_o,
    output logic issue_upg_o,
    output logic ack_req_o,
    output home_tag_t ack_htag_o,
    // flit outcomes
    output logic rsp_take_o,
    output logic dat_take_o,
    output logic dat_late_o,
    output logic poison_new_o,
    output logic error_new_o
);

  localparam int unsigned NumGen = 1 << MshrGenW;

  typedef enum logic [3:0] {
    PH_FREE         = 4'd0,
    PH_RECV         = 4'd1,  // REQ to send or sent, responses coming in
    PH_READY        = 4'd2,  // fill_ready to the core table
    PH_DONE_WAIT    = 4'd3,
    PH_ISSUE        = 4'd4,  // fill install to the tag pipeline
    PH_INSTALL_WAIT = 4'd5,
    PH_ACK          = 4'd6,  // COMP_ACK to the snoop unit
    PH_ACK_WAIT     = 4'd7,
    PH_FB_WAIT      = 4'd8
  } mshr_phase_e;

  // STATE
  mshr_phase_e phase_q, phase_d;
  line_addr_t addr_q, addr_d;
  l2_way_t way_q, way_d;
  req_op_e op_q, op_d;
  mshr_gen_t gen_q, gen_d;
  logic conv_q, conv_d;  // UPG whose line was taken, completes as a GETX
  logic sent_q, sent_d;
  logic [1:0] home_q, home_d;  // home DAT beats in
  logic [1:0] fwd_q, fwd_d;  // forwarded beats seen, taken or dropped
  logic comp_q, comp_d;
  logic cupg_q, cupg_d;
  grant_e grant_q, grant_d;
  home_tag_t htag_q, htag_d;
  logic home_poison_q, home_poison_d;
  logic fwd_poison_q, fwd_poison_d;
  logic error_q, error_d;
  logic stored_q, stored_d;
  logic fb_seen_q, fb_seen_d;
  logic free_pulse_q, free_pulse_d;

  // Held-back pairs, one record per generation. A pair held for one line stays usable for any
  // other line, and a pair that a second line's poisoned DAT would need as well is barred for
  // every line until the release.
  logic [NumGen-1:0][1:0] pending_q, pending_d;  // forwarded beats still expected
  line_addr_t [NumGen-1:0] hold_addr_q, hold_addr_d;
  logic [NumGen-1:0] barred_q, barred_d;

  // FLIT DECODE
  mshr_txn_t rsp_txn;
  mshr_txn_t home_txn;
  mshr_txn_t fwd_txn;
  logic rsp_here;
  logic home_here;
  logic fwd_here;
  logic recv;
  logic fwd_line;
  logic hold_hit;
  logic comp_ok;
  logic cupg_ok;
  logic home_ok;
  logic fwd_ok;
  logic fwd_after_home;
  logic take_home;
  logic take_fwd;
  logic take_comp;
  logic take_cupg;
  logic complete_home;
  logic complete_fwd;
  logic hold_now;
  logic fwd_late_here;
  logic [1:0] fwd_beat;
  logic [1:0] fwd_mark;
  logic [1:0] hold_beats;
  logic [NumGen-1:0] held;
  logic hold_freed;
  logic became_free;

  assign rsp_txn = mshr_txn_t'(rsp_i.txn);
  assign home_txn = mshr_txn_t'(dat_home_i.txn);
  assign fwd_txn = mshr_txn_t'(dat_fwd_i.txn);

  assign recv = phase_q == PH_RECV && sent_q;
  assign rsp_here = rsp_valid_i && rsp_txn.kind == TXN_MSHR && rsp_txn.mshr == mshr_t'(Idx) &&
      rsp_txn.gen == gen_q;
  assign home_here = dat_valid_i && dat_kind_i == DAT_HOME && home_txn.kind == TXN_MSHR &&
      home_txn.mshr == mshr_t'(Idx) && home_txn.gen == gen_q;
  assign fwd_here = dat_valid_i && dat_kind_i == DAT_FWD && fwd_txn.kind == TXN_MSHR &&
      fwd_txn.mshr == mshr_t'(Idx);
  assign fwd_line = fwd_txn.gen == gen_q && dat_fwd_i.addr == addr_q;

  // A held pair never serves a request for its own line, so the two matches exclude each other.
  assign hold_hit = fwd_here && pending_q[fwd_txn.gen][dat_fwd_i.beat] &&
      dat_fwd_i.addr == hold_addr_q[fwd_txn.gen];

  // ACCEPTANCE
  // Data comes first in a cycle, so a COMP or COMP_UPG meeting a home beat is refused.
  assign home_ok = recv && !comp_q && !cupg_q && !home_q[dat_home_i.beat] &&
      (dat_home_i.grant != GRANT_I || dat_home_i.error);
  assign fwd_ok = recv && home_q == 2'b00 && !cupg_q && !fwd_q[dat_fwd_i.beat];
  assign fwd_after_home = recv && home_q != 2'b00 && !fwd_q[dat_fwd_i.beat];
  assign take_home = home_here && home_ok;
  assign take_fwd = fwd_here && fwd_line && fwd_ok && !hold_hit;

  assign comp_ok = recv && !comp_q && !cupg_q && home_q == 2'b00 && !take_home &&
      rsp_i.grant != GRANT_I;
  assign cupg_ok = recv && op_q == REQ_UPG && !conv_q && !comp_q && !cupg_q &&
      home_q == 2'b00 && fwd_q == 2'b00 && !take_home && !take_fwd;
  assign take_comp = rsp_here && rsp_i.op == RSPO_COMP && comp_ok;
  assign take_cupg = rsp_here && rsp_i.op == RSPO_COMP_UPG && cupg_ok;

  assign rsp_take_o = take_comp || take_cupg;
  assign dat_take_o = take_home || take_fwd;
  assign fwd_late_here = fwd_here && fwd_line && fwd_after_home;
  assign dat_late_o = hold_hit || fwd_late_here;
  assign poison_new_o = (take_home && dat_home_i.poison && !dat_home_i.error &&
      !home_poison_q && !error_q) || (take_fwd && dat_fwd_i.poison && !fwd_poison_q);
  assign error_new_o = take_home && dat_home_i.error && !error_q;

  // COMPLETION
  assign complete_home = home_q == 2'b11;
  assign complete_fwd = comp_q && fwd_q == 2'b11;
  assign fwd_beat = 2'b01 << dat_fwd_i.beat;
  assign fwd_mark = (take_fwd || fwd_late_here) ? fwd_beat : 2'b00;
  assign hold_beats = ~(fwd_q | fwd_mark);
  assign hold_now = recv && complete_home && home_poison_q && !error_q && hold_beats != 2'b00;

  for (genvar g = 0; g < NumGen; g++) begin : gen_held
    assign held[g] = pending_q[g] != 2'b00;
  end

  // NEXT STATE
  always_comb begin
    phase_d       = phase_q;
    addr_d        = addr_q;
    way_d         = way_q;
    op_d          = op_q;
    gen_d         = gen_q;
    conv_d        = conv_q || conv_i;
    sent_d        = sent_q || req_grant_i;
    home_d        = home_q;
    fwd_d         = fwd_q | fwd_mark;
    comp_d        = comp_q || take_comp;
    cupg_d        = cupg_q || take_cupg;
    grant_d       = grant_q;
    htag_d        = htag_q;
    home_poison_d = home_poison_q;
    fwd_poison_d  = fwd_poison_q;
    error_d       = error_q;
    stored_d      = stored_q;
    fb_seen_d     = fb_seen_q || fb_free_i;
    pending_d     = pending_q;
    hold_addr_d   = hold_addr_q;
    barred_d      = barred_q;
    became_free   = 1'b0;

    // responses
    if (take_home) begin
      home_d[dat_home_i.beat] = 1'b1;
      grant_d = dat_home_i.grant;
      htag_d = dat_home_i.htag;
      home_poison_d = home_poison_q || dat_home_i.poison;
      error_d = error_q || dat_home_i.error;
    end
    if (take_fwd) begin
      fwd_poison_d = fwd_poison_q || dat_fwd_i.poison;
    end
    if (take_comp) begin
      grant_d = rsp_i.grant;
      htag_d  = rsp_i.htag;
    end
    if (take_cupg) begin
      grant_d = GRANT_M;
      htag_d  = rsp_i.htag;
    end

    // held pairs
    if (hold_hit) begin
      pending_d[fwd_txn.gen][dat_fwd_i.beat] = 1'b0;
    end
    if (release_held_i) begin
      pending_d = '0;
      barred_d  = '0;
    end
    if (hold_now) begin
      if (held[gen_q] || barred_q[gen_q]) begin
        barred_d[gen_q] = 1'b1;
      end else begin
        pending_d[gen_q]   = hold_beats;
        hold_addr_d[gen_q] = addr_q;
      end
    end

    unique case (phase_q)
      PH_FREE: begin
        if (alloc_i) begin
          phase_d       = PH_RECV;
          addr_d        = alloc_req_i.addr;
          way_d         = alloc_req_i.way;
          op_d          = alloc_req_i.op;
          gen_d         = alloc_req_i.gen;
          conv_d        = 1'b0;
          sent_d        = 1'b0;
          home_d        = '0;
          fwd_d         = '0;
          comp_d        = 1'b0;
          cupg_d        = 1'b0;
          grant_d       = GRANT_I;
          htag_d        = '0;
          home_poison_d = 1'b0;
          fwd_poison_d  = 1'b0;
          error_d       = 1'b0;
          stored_d      = 1'b0;
          fb_seen_d     = 1'b0;
        end
      end

      // A COMP_UPG installs M before fill_ready, so requests that the core table replays from
      // then on hit the line in the array.
      PH_RECV: begin
        if (sent_q) begin
          if (complete_home || complete_fwd) begin
            phase_d = PH_READY;
          end else if (cupg_q) begin
            phase_d = PH_ISSUE;
          end
        end
      end

      PH_READY: begin
        if (ready_grant_i) begin
          phase_d = PH_DONE_WAIT;
        end
      end

      PH_DONE_WAIT: begin
        if (done_i) begin
          stored_d = done_stored_i;
          if (error_q) begin
            phase_d = PH_FREE;
            became_free = 1'b1;
          end else if (cupg_q) begin
            phase_d = PH_ACK;
          end else begin
            phase_d = PH_ISSUE;
          end
        end
      end

      PH_ISSUE: begin
        if (issue_grant_i) begin
          phase_d = PH_INSTALL_WAIT;
        end
      end

      PH_INSTALL_WAIT: begin
        if (installed_i) begin
          phase_d = cupg_q ? PH_READY : PH_ACK;
        end
      end

      PH_ACK: begin
        if (ack_grant_i) begin
          phase_d = PH_ACK_WAIT;
        end
      end

      PH_ACK_WAIT: begin
        if (ack_sent_i) begin
          if (cupg_q || fb_seen_d) begin
            phase_d = PH_FREE;
            became_free = 1'b1;
          end else begin
            phase_d = PH_FB_WAIT;
          end
        end
      end

      PH_FB_WAIT: begin
        if (fb_free_i) begin
          phase_d = PH_FREE;
          became_free = 1'b1;
        end
      end

      default: begin
        phase_d = PH_FREE;
      end
    endcase
  end

  // An idle entry whose pairs were released may now serve a waiting request.
  assign hold_freed = phase_q == PH_FREE && (((pending_q != '0 || barred_q != '0) &&
      release_held_i) || (hold_hit && pending_q[fwd_txn.gen] == fwd_beat));
  assign free_pulse_d = became_free || hold_freed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q       <= PH_FREE;
      addr_q        <= '0;
      way_q         <= '0;
      op_q          <= REQ_GETS;
      gen_q         <= '0;
      conv_q        <= 1'b0;
      sent_q        <= 1'b0;
      home_q        <= '0;
      fwd_q         <= '0;
      comp_q        <= 1'b0;
      cupg_q        <= 1'b0;
      grant_q       <= GRANT_I;
      htag_q        <= '0;
      home_poison_q <= 1'b0;
      fwd_poison_q  <= 1'b0;
      error_q       <= 1'b0;
      stored_q      <= 1'b0;
      fb_seen_q     <= 1'b0;
      free_pulse_q  <= 1'b0;
      pending_q     <= '0;
      hold_addr_q   <= '0;
      barred_q      <= '0;
    end else begin
      phase_q       <= phase_d;
      addr_q        <= addr_d;
      way_q         <= way_d;
      op_q          <= op_d;
      gen_q         <= gen_d;
      conv_q        <= conv_d;
      sent_q        <= sent_d;
      home_q        <= home_d;
      fwd_q         <= fwd_d;
      comp_q        <= comp_d;
      cupg_q        <= cupg_d;
      grant_q       <= grant_d;
      htag_q        <= htag_d;
      home_poison_q <= home_poison_d;
      fwd_poison_q  <= fwd_poison_d;
      error_q       <= error_d;
      stored_q      <= stored_d;
      fb_seen_q     <= fb_seen_d;
      free_pulse_q  <= free_pulse_d;
      pending_q     <= pending_d;
      hold_addr_q   <= hold_addr_d;
      barred_q      <= barred_d;
    end
  end

  // NEXT GENERATION
  // The next pair is the first one after the current generation that is not held. When every
  // pair is held, the first one not barred is offered for lines other than its own.
  logic [NumGen-1:0] clean;
  logic [NumGen-1:0] usable;
  logic offer_clean;
  logic offer_any;
  mshr_gen_t offer_clean_gen;
  mshr_gen_t offer_any_gen;
  mshr_gen_t offer_gen;

  assign clean  = ~held & ~barred_q;
  assign usable = ~barred_q;

  always_comb begin
    offer_clean = 1'b0;
    offer_any = 1'b0;
    offer_clean_gen = gen_q + mshr_gen_t'(1);
    offer_any_gen = gen_q + mshr_gen_t'(1);
    for (int unsigned step = NumGen; step >= 1; step--) begin
      if (clean[gen_q+mshr_gen_t'(step)]) begin
        offer_clean = 1'b1;
        offer_clean_gen = gen_q + mshr_gen_t'(step);
      end
      if (usable[gen_q+mshr_gen_t'(step)]) begin
        offer_any = 1'b1;
        offer_any_gen = gen_q + mshr_gen_t'(step);
      end
    end
  end

  assign offer_gen = offer_clean ? offer_clean_gen : offer_any_gen;

  // TABLE VIEW
  // An idle entry with every pair barred shows itself busy, so it is not allocated until the
  // release. Its last fill was installed, so the pipeline's line CAM passes it by.
  assign busy_o = phase_q != PH_FREE || !offer_any;
  assign addr_o = addr_q;
  assign way_o = way_q;
  assign upg_o = phase_q != PH_FREE && op_q == REQ_UPG && !conv_q && !cupg_q;
  assign next_gen_o = offer_gen;
  assign next_held_o = held[offer_gen];
  assign next_held_addr_o = hold_addr_q[offer_gen];
  assign free_o = free_pulse_q;

  // REQUESTS
  assign req_o = phase_q == PH_RECV && !sent_q;
  assign req_op_o = (op_q == REQ_UPG && conv_q) ? REQ_GETX : op_q;
  assign gen_o = gen_q;

  assign ready_req_o = phase_q == PH_READY;
  assign ready_grant_o = error_q ? GRANT_I : grant_q;
  assign ready_error_o = error_q;
  assign ready_upg_o = cupg_q;

  assign issue_req_o = phase_q == PH_ISSUE;
  assign issue_poison_o = cupg_q ? 1'b0 : (complete_home ? home_poison_q : fwd_poison_q);
  assign issue_upg_o = cupg_q;
  always_comb begin
    unique case (grant_q)
      GRANT_S: issue_state_o = L2_S;
      GRANT_E: issue_state_o = stored_q ? L2_M : L2_E;
      GRANT_M: issue_state_o = L2_M;
      default: issue_state_o = L2_I;
    endcase
  end

  assign ack_req_o  = phase_q == PH_ACK;
  assign ack_htag_o = htag_q;

  // ASSERTIONS
  `WF_ASSERT_IMPLIES(AllocWhenFree_A, alloc_i, phase_q == PH_FREE && offer_any)
  `WF_ASSERT_IMPLIES(AllocOfferedGen_A, alloc_i, alloc_req_i.gen == offer_gen)
  `WF_ASSERT_IMPLIES(AllocNotHeldForLine_A, alloc_i,
                     !(held[alloc_req_i.gen] && hold_addr_q[alloc_req_i.gen] == alloc_req_i.addr))
  `WF_ASSERT_IMPLIES(AllocOp_A, alloc_i, alloc_req_i.op inside {REQ_GETS, REQ_GETX, REQ_UPG})
  `WF_ASSERT_IMPLIES(ConvOfOpenUpg_A, conv_i, phase_q != PH_FREE && op_q == REQ_UPG && !cupg_q)
  `WF_ASSERT_IMPLIES(DoneWhenWaiting_A, done_i, phase_q == PH_DONE_WAIT)
  `WF_ASSERT_IMPLIES(InstalledWhenWaiting_A, installed_i, phase_q == PH_INSTALL_WAIT)
  `WF_ASSERT_IMPLIES(FbFreeAfterFill_A, fb_free_i,
                     phase_q inside {PH_INSTALL_WAIT, PH_ACK, PH_ACK_WAIT, PH_FB_WAIT} && !cupg_q)
  `WF_ASSERT_IMPLIES(FbFreeOnce_A, fb_free_i, !fb_seen_q)
  `WF_ASSERT_IMPLIES(AckSentWhenWaiting_A, ack_sent_i, phase_q == PH_ACK_WAIT)
  `WF_ASSERT_IMPLIES(IssueGrantWhenAsked_A, issue_grant_i, issue_req_o)
  `WF_ASSERT_IMPLIES(ReadyGrantWhenAsked_A, ready_grant_i, ready_req_o)
  `WF_ASSERT_IMPLIES(AckGrantWhenAsked_A, ack_grant_i, ack_req_o)
  `WF_ASSERT_IMPLIES(ReqGrantWhenAsked_A, req_grant_i, req_o)
  `WF_ASSERT_NEVER(OneCompletion_A, (comp_q || cupg_q) && home_q != 2'b00)
  `WF_ASSERT_NEVER(IssueWithoutGrant_A, issue_req_o && !cupg_q && grant_q == GRANT_I)
  `WF_ASSERT_NEVER(TakeAndLate_A, dat_take_o && dat_late_o)
  `WF_ASSERT_KNOWN(PhaseKnown_A, phase_q)

  // COVERS
  `WF_COVER(FwdBeforeComp_C, take_fwd && !comp_q)
  `WF_COVER(CompAfterFwd_C, take_comp && fwd_q != 2'b00)
  `WF_COVER(FwdBeforePoisonedHome_C, hold_now && fwd_q != 2'b00)
  `WF_COVER(LateFwdReleases_C, hold_hit && pending_q[fwd_txn.gen] != 2'b11)
  `WF_COVER(LateFwdWhileBusyAgain_C, hold_hit && phase_q != PH_FREE)
  `WF_COVER(PairBarred_C, hold_now && (held[gen_q] || barred_q[gen_q]))
  `WF_COVER(HeldPairOffered_C, phase_q == PH_FREE && !offer_clean && offer_any)
  `WF_COVER(UpgConverted_C, conv_i && sent_q)
  `WF_COVER(UpgConvertedBeforeSend_C, conv_i && !sent_q)
  `WF_COVER(UpgServedAsGetx_C, take_home && op_q == REQ_UPG && !conv_q)
  `WF_COVER(FbFreeBeforeAck_C, fb_free_i && phase_q != PH_FB_WAIT)
  `WF_COVER(ReleaseWhileHeld_C, release_held_i && pending_q != '0)

endmodule
