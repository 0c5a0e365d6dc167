// One tracker: request, phase and completion progress of a transaction or back-invalidation.
`include "wf_assert.svh"

module wf_trk_entry
  import wf_pkg::*;
  import wf_cfg_pkg::*;
#(
    parameter int unsigned Idx = 0
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    // allocation
    input  logic        alloc_hit_i,
    input  alloc_kind_e alloc_kind_i,
    input  req_flit_t   alloc_req_i,
    input  set_t        alloc_set_i,
    // victim race of the allocation made last cycle
    input  logic        late_race_i,      // this entry took the victim line committed then
    input  trk_t        late_victim_i,
    input  logic        late_binv_i,      // this entry is the BINV tracker of that victim
    // lookup results
    input  logic        res_valid_i,
    // Only the trk, outcome, completion and victim fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sf_result_t  res_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic        binv_race_i,      // the victim line still has an uncommitted holder
    input  logic        binv_lapse_i,     // the victim's owner on res_i has failed
    input  logic        direct_fire_i,    // the direct read from res_i was accepted
    input  trk_mask_t   binv_busy_i,
    input  logic        set_hit_i,        // a holder of this set released last cycle
    input  logic        binv_wake_i,
    // pipeline entrance
    input  logic        issue_hit_i,
    input  logic        rpl_load_i,
    // snoop and memory events
    input  logic        rd_done_i,
    input  logic        rd_poison_i,
    input  logic        snp_done_i,
    input  logic        owner_fwded_i,
    input  logic        owner_nodata_i,
    input  logic        binv_dirty_i,
    input  logic        snp_timeout_i,
    input  logic        comp_ack_i,
    input  logic        wb_data_i,
    input  logic        dout_done_i,
    input  logic        dout_failed_i,    // the agent of the DAT whose last beat left has failed
    // grants from the table arbiters
    input  logic        ar_fire_i,
    input  logic        dout_load_i,
    input  logic        dout_cw_i,
    input  logic        rsp_load_i,
    input  logic        rsp_cw_i,
    input  logic        rsp_failed_i,     // the agent of the granted message has failed
    input  logic        rsv_load_i,
    input  logic        rsv_fire_i,
    input  logic        cancel_load_i,
    input  logic        svc_load_i,
    input  logic        qry_load_i,
    input  logic        qry_done_i,
    input  logic        qry_owned_i,      // an agent answered E, O or M
    input  logic        failed_any_i,
    // release
    input  logic        holder_waiter_i,
    input  logic        rel_load_i,
    input  logic        rel_present_i,
    // timeout
    input  logic        tick_i,
    input  logic        timeout_en_i,
    // status
    output logic        free_o,
    output logic        busy_binv_o,
    output logic        binv_need_o,
    output logic        wait_binv_o,
    output logic        ack_wait_o,
    output logic        din_open_o,
    output logic        expired_o,
    output logic        parked_o,
    output logic        race_match_o,
    output logic        snp_hold_o,
    // requests to the table arbiters
    output logic        rpl_req_o,
    output logic        rebuild_req_o,
    output logic        rd_req_o,
    output logic        dout_req_o,
    output logic        dout_error_o,
    output logic        dout_poison_o,
    output grant_e      grant_o,
    output logic        rsp_req_o,
    output rsp_out_op_e rsp_op_o,
    output logic        rsp_cw_o,         // the message completes a read and needs COMP_ACK
    output logic        rsv_req_o,
    output logic        cancel_req_o,
    output logic        svc_req_o,
    output logic        svc_poison_o,
    output logic        svc_err_o,
    output logic        svc_refused_o,    // the service logs a refused WB_GO
    output logic        qry_req_o,
    output logic        qry_wait_o,
    output logic        rel_req_o,
    output logic        rel_fast_o,
    output logic        set_rel_o,
    // stored request
    output req_op_e     op_o,
    output agent_t      agent_o,
    output txn_t        txn_o,
    output local_addr_t addr_o,
    output set_t        set_o
);

  localparam bit IsRcv = Idx >= RcvTrkBase;

  typedef enum logic [3:0] {
    PH_IDLE         = 4'd0,
    PH_ENTRANCE     = 4'd1,   // op in the ingress op register
    PH_RPL_READY    = 4'd2,
    PH_IN_PIPE      = 4'd3,
    PH_WAIT_SET     = 4'd4,
    PH_WAIT_BINV    = 4'd5,
    PH_WAIT_VICTIM  = 4'd6,
    PH_WAIT_RECOVER = 4'd7,
    PH_ACTIVE       = 4'd8,
    PH_WAIT_ACK     = 4'd9,
    PH_ERROR        = 4'd10,  // misrouted or reserved request
    PH_RELEASE      = 4'd11,  // line released next, with or without hand-off
    PH_RCV_POISON   = 4'd12   // recovery found no owner while an agent is failed
  } trk_phase_e;

  // STATE
  trk_phase_e phase_q, phase_d;
  req_op_e op_q, op_d;
  agent_t agent_q, agent_d;
  txn_t txn_q, txn_d;
  local_addr_t addr_q, addr_d;
  set_t set_q, set_d;
  cpl_kind_e cpl_q, cpl_d;
  grant_e grant_q, grant_d;
  trk_t victim_q, victim_d;

  logic binv_q, binv_d;  // back-invalidation tracker
  logic bpoison_q, bpoison_d;  // victim owner failed, the line is written poisoned
  logic owner_q, owner_d;  // victim had an owner, needs a writeback entry
  logic race_q, race_d;  // victim line also held by a tracker sent back
  logic rd_need_q, rd_need_d;
  logic rd_started_q, rd_started_d;
  logic rd_data_q, rd_data_d;
  logic poison_q, poison_d;
  logic snp_to_q, snp_to_d;
  logic rsv_sel_q, rsv_sel_d;
  logic rsv_q, rsv_d;
  logic sent_q, sent_d;
  logic cw_q, cw_d;
  logic rpl_sel_q, rpl_sel_d;
  logic parked_q, parked_d;
  logic binv_need_q, binv_need_d;
  logic set_evt_q, set_evt_d;
  logic rebuild_q, rebuild_d;
  logic qry_q, qry_d;
  logic rel_sel_q, rel_sel_d;
  logic refused_q, refused_d;  // WB_GO went out as WB_ERR

  // DECODE
  logic res_hit;
  logic binv_hit;
  logic binv_now;
  logic victim_line;
  logic pre_commit;
  logic race_now;
  logic fwded_seen;
  logic nodata_seen;
  logic dirty_seen;
  logic wbd_seen;
  logic ack_seen;
  logic binv_rsv;
  logic owner_lost;
  logic snp_to_seen;
  logic fresh;
  logic expired;

  assign res_hit = res_valid_i && res_i.trk == trk_t'(Idx) &&
      (res_i.kind == OP_REQ || res_i.kind == OP_REBUILD);
  assign binv_now = res_valid_i && res_i.binv_valid;
  assign binv_hit = binv_now && res_i.binv_trk == trk_t'(Idx);
  assign victim_line = addr_q == res_i.binv_addr;
  assign pre_commit = phase_q == PH_ENTRANCE || phase_q == PH_RPL_READY ||
      phase_q == PH_WAIT_SET || phase_q == PH_WAIT_BINV;
  assign race_now = binv_now && victim_line && pre_commit;
  assign race_match_o = binv_now && victim_line && !binv_q &&
      (pre_commit || phase_q == PH_IN_PIPE || phase_q == PH_WAIT_VICTIM);

  // The timeout pulse comes with the rise of snp_done_i, so it is taken in that same cycle too.
  assign snp_to_seen = snp_to_q || snp_timeout_i;
  // An agent that timed out on this QUERY may not be in the failed mask yet.
  assign owner_lost = !qry_owned_i && (failed_any_i || snp_to_seen);

  // PROGRESS REQUESTS AND TIMEOUT
  wf_trk_progress u_progress (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .error_i       (phase_q == PH_ERROR),
      .active_i      (phase_q == PH_ACTIVE),
      .wait_ack_i    (phase_q == PH_WAIT_ACK),
      .rcv_poison_i  (phase_q == PH_RCV_POISON),
      .op_i          (op_q),
      .cpl_i         (cpl_q),
      .grant_i       (grant_q),
      .binv_i        (binv_q),
      .bpoison_i     (bpoison_q),
      .owner_i       (owner_q),
      .sent_i        (sent_q),
      .rd_started_i  (rd_started_q),
      .rd_data_i     (rd_data_q),
      .poison_i      (poison_q),
      .rsv_i         (rsv_q),
      .rsv_sel_i     (rsv_sel_q),
      .refused_i     (refused_q),
      .snp_to_seen_i (snp_to_seen),
      .fresh_i       (fresh),
      .snp_done_i    (snp_done_i),
      .owner_fwded_i (owner_fwded_i),
      .owner_nodata_i(owner_nodata_i),
      .binv_dirty_i  (binv_dirty_i),
      .wb_data_i     (wb_data_i),
      .comp_ack_i    (comp_ack_i),
      .tick_i        (tick_i),
      .timeout_en_i  (timeout_en_i),
      .fwded_seen_o  (fwded_seen),
      .nodata_seen_o (nodata_seen),
      .dirty_seen_o  (dirty_seen),
      .wbd_seen_o    (wbd_seen),
      .ack_seen_o    (ack_seen),
      .binv_rsv_o    (binv_rsv),
      .dout_req_o    (dout_req_o),
      .dout_error_o  (dout_error_o),
      .dout_poison_o (dout_poison_o),
      .grant_o       (grant_o),
      .rsp_req_o     (rsp_req_o),
      .rsp_op_o      (rsp_op_o),
      .rsp_cw_o      (rsp_cw_o),
      .rsv_req_o     (rsv_req_o),
      .cancel_req_o  (cancel_req_o),
      .snp_hold_o    (snp_hold_o),
      .svc_req_o     (svc_req_o),
      .svc_poison_o  (svc_poison_o),
      .svc_err_o     (svc_err_o),
      .expired_o     (expired),
      .din_open_o    (din_open_o)
  );

  // RELEASE AND STATUS
  // A victim line that a sent-back tracker still holds is never handed off by its BINV tracker.
  assign rel_fast_o = phase_q == PH_RELEASE && (!holder_waiter_i || race_q) && !rel_sel_q;
  assign rel_req_o = phase_q == PH_RELEASE && holder_waiter_i && !race_q && !rel_sel_q;
  assign set_rel_o = rel_fast_o || rel_present_i || (rsp_load_i && rsp_cw_i) ||
      (dout_load_i && dout_cw_i);

  assign free_o = phase_q == PH_IDLE;
  assign busy_binv_o = binv_q && phase_q != PH_IDLE;
  assign binv_need_o = binv_need_q;
  assign wait_binv_o = phase_q == PH_WAIT_BINV;
  // The wait closes at expiry and on the first COMP_ACK taken, so a COMP_ACK checked in either
  // cycle is dropped and never meets the timeout service of its own wait.
  assign ack_wait_o = phase_q == PH_WAIT_ACK && !expired && !comp_ack_i;
  assign expired_o = expired;
  assign svc_refused_o = refused_q;
  assign parked_o = parked_q;
  assign rpl_req_o = phase_q == PH_RPL_READY && !rpl_sel_q && !rebuild_q && !late_race_i;
  assign rebuild_req_o = phase_q == PH_RPL_READY && !rpl_sel_q && rebuild_q;
  assign rd_req_o = rd_need_q;
  assign qry_req_o = phase_q == PH_WAIT_RECOVER && !qry_q;
  assign qry_wait_o = phase_q == PH_WAIT_RECOVER && qry_q;

  assign op_o = op_q;
  assign agent_o = agent_q;
  assign txn_o = txn_q;
  assign addr_o = addr_q;
  assign set_o = set_q;

  // NEXT STATE
  always_comb begin
    phase_d      = phase_q;
    op_d         = op_q;
    agent_d      = agent_q;
    txn_d        = txn_q;
    addr_d       = addr_q;
    set_d        = set_q;
    cpl_d        = cpl_q;
    grant_d      = grant_q;
    victim_d     = victim_q;
    binv_d       = binv_q;
    bpoison_d    = bpoison_q;
    owner_d      = owner_q;
    race_d       = race_q;
    rd_need_d    = rd_need_q && !ar_fire_i;
    rd_started_d = rd_started_q;
    rd_data_d    = rd_data_q || rd_done_i;
    poison_d     = poison_q || (rd_done_i && rd_poison_i);
    snp_to_d     = snp_to_q || snp_timeout_i;
    rsv_sel_d    = (rsv_sel_q || rsv_load_i) && !rsv_fire_i;
    rsv_d        = rsv_q || rsv_fire_i;
    sent_d       = sent_q || dout_load_i || rsp_load_i;
    cw_d         = cw_q || (dout_load_i && dout_cw_i);
    rpl_sel_d    = (rpl_sel_q || rpl_load_i) && !issue_hit_i;
    parked_d     = parked_q;
    binv_need_d  = binv_need_q;
    set_evt_d    = 1'b0;
    rebuild_d    = rebuild_q;
    qry_d        = qry_q || qry_load_i;
    rel_sel_d    = rel_sel_q || rel_load_i;
    refused_d    = refused_q || (rsp_load_i && rsp_op_o == RSPO_WB_GO && rsp_failed_i);
    fresh        = 1'b0;

    unique case (phase_q)
      PH_ENTRANCE: begin
        if (issue_hit_i) begin
          phase_d = PH_IN_PIPE;
        end
      end

      PH_RPL_READY: begin
        if (issue_hit_i) begin
          phase_d = PH_IN_PIPE;
        end
      end

      // A release in this set after the op read the held ways wakes it at once.
      PH_IN_PIPE: begin
        set_evt_d = set_evt_q || set_hit_i;
        if (res_hit) begin
          binv_need_d = 1'b0;
          unique case (res_i.outcome)
            RES_DONE: begin
              phase_d      = PH_ACTIVE;
              set_d        = res_i.set;
              cpl_d        = res_i.cpl;
              grant_d      = res_i.grant;
              rd_started_d = res_i.mem_read;
              rd_need_d    = res_i.mem_read && !direct_fire_i;
              rebuild_d    = 1'b0;
            end
            RES_WAIT_SET: begin
              phase_d = (set_evt_q || set_hit_i) ? PH_RPL_READY : PH_WAIT_SET;
            end
            RES_WAIT_BINV: begin
              phase_d     = PH_WAIT_BINV;
              binv_need_d = 1'b1;
            end
            RES_WAIT_VICTIM: begin
              phase_d  = PH_WAIT_VICTIM;
              victim_d = res_i.wait_trk;
            end
            default: begin
              phase_d   = PH_WAIT_RECOVER;
              rebuild_d = 1'b0;
              qry_d     = 1'b0;
              snp_to_d  = 1'b0;
            end
          endcase
        end
      end

      PH_WAIT_SET: begin
        if (set_hit_i) begin
          phase_d = PH_RPL_READY;
        end
      end

      PH_WAIT_BINV: begin
        if (binv_wake_i) begin
          phase_d = PH_RPL_READY;
        end
      end

      // A parked op is still on its way through the pipeline and waits for its own result first.
      PH_WAIT_VICTIM: begin
        if (parked_q) begin
          if (res_hit) begin
            parked_d = 1'b0;
            if (!binv_busy_i[victim_q]) begin
              phase_d = PH_RPL_READY;
            end
          end
        end else if (!binv_busy_i[victim_q]) begin
          phase_d = PH_RPL_READY;
        end
      end

      // A failed agent may have held the line dirty when nobody answers as owner, so the line
      // is written poisoned first. The write is in the writeback buffer before the rebuild
      // replay can read, and the memory path holds that read behind it.
      PH_WAIT_RECOVER: begin
        if (qry_done_i) begin
          phase_d   = owner_lost ? PH_RCV_POISON : PH_RPL_READY;
          rebuild_d = 1'b1;
          qry_d     = 1'b0;
        end
      end

      PH_RCV_POISON: begin
        if (svc_load_i) begin
          phase_d   = PH_RPL_READY;
          rsv_d     = 1'b0;
          rsv_sel_d = 1'b0;
        end
      end

      PH_ACTIVE: begin
        if (binv_q) begin
          if (snp_done_i && (!binv_rsv || rsv_q)) begin
            if (dirty_seen) begin
              if (wbd_seen || svc_load_i) begin
                phase_d = PH_RELEASE;
              end
            end else if (!binv_rsv || cancel_load_i || svc_load_i || wbd_seen) begin
              phase_d = PH_RELEASE;
            end
          end
        end else begin
          unique case (cpl_q)
            CPL_FWD: begin
              // No forwarded data: read memory, and poison it when the owner never answered.
              if (!rd_started_q && !sent_q && (nodata_seen || (snp_done_i && !fwded_seen))) begin
                rd_started_d = 1'b1;
                rd_need_d    = 1'b1;
                poison_d     = poison_q || !nodata_seen;
              end
            end
            CPL_WB_GO: begin
              if (sent_q && (wbd_seen || svc_load_i)) begin
                phase_d = PH_RELEASE;
              end
            end
            CPL_DAT, CPL_COMP_UPG, CPL_WB_STALE: ;
            default: phase_d = PH_RELEASE;
          endcase
          if (rsp_load_i) begin
            if (rsp_op_o == RSPO_WB_STALE) begin
              phase_d = PH_RELEASE;
            end else if (rsp_cw_o) begin
              phase_d = rsp_cw_i ? PH_IDLE : rsp_failed_i ? PH_RELEASE : PH_WAIT_ACK;
            end
          end
          // No COMP_ACK wait starts on an agent that has failed
          if (dout_done_i && sent_q) begin
            phase_d = cw_q ? PH_IDLE : (ack_seen || dout_failed_i) ? PH_RELEASE : PH_WAIT_ACK;
          end
        end
      end

      PH_WAIT_ACK: begin
        if (ack_seen || svc_load_i) begin
          phase_d = PH_RELEASE;
        end
      end

      PH_ERROR: begin
        if ((op_q == REQ_PUTX && rsp_load_i) || (sent_q && dout_done_i)) begin
          phase_d = PH_IDLE;
        end
      end

      PH_RELEASE: begin
        if (rel_fast_o || rel_present_i) begin
          phase_d   = PH_IDLE;
          rel_sel_d = 1'b0;
        end
      end

      default: ;
    endcase

    // VICTIM RACE
    if (race_now) begin
      phase_d     = PH_WAIT_VICTIM;
      victim_d    = res_i.binv_trk;
      parked_d    = phase_q == PH_ENTRANCE || rpl_sel_q || issue_hit_i;
      binv_need_d = 1'b0;
    end

    // A hand-off is kept from the replay arbiter in that cycle, so only an op in the ingress
    // op register can reach the pipeline and is parked.
    if (late_race_i) begin
      phase_d  = PH_WAIT_VICTIM;
      victim_d = late_victim_i;
      parked_d = phase_q == PH_ENTRANCE;
    end
    if (late_binv_i) begin
      race_d = 1'b1;
    end

    // NEW BACK-INVALIDATION
    if (binv_hit) begin
      phase_d   = PH_ACTIVE;
      binv_d    = 1'b1;
      bpoison_d = res_i.binv_poison || (res_i.binv_owner_valid && binv_lapse_i);
      addr_d    = res_i.binv_addr;
      set_d     = res_i.set;
      owner_d   = res_i.binv_owner_valid && !binv_lapse_i;
      race_d    = binv_race_i;
      op_d      = REQ_GETX;
      agent_d   = res_i.binv_owner;
      txn_d     = '0;
      cpl_d     = CPL_NONE;
      grant_d   = GRANT_I;
    end

    // NEW REQUEST OR HAND-OFF
    if (alloc_hit_i) begin
      op_d      = alloc_req_i.op;
      agent_d   = alloc_req_i.src;
      txn_d     = alloc_req_i.txn;
      addr_d    = line_local(alloc_req_i.addr);
      set_d     = alloc_set_i;
      binv_d    = 1'b0;
      bpoison_d = 1'b0;
      owner_d   = 1'b0;
      race_d    = 1'b0;
      cpl_d     = CPL_NONE;
      grant_d   = GRANT_I;
      parked_d  = 1'b0;
      if (IsRcv) begin
        phase_d = PH_ENTRANCE;
      end else begin
        unique case (alloc_kind_i)
          ALLOC_NEW:     phase_d = PH_ENTRANCE;
          ALLOC_HANDOFF: phase_d = PH_RPL_READY;
          default:       phase_d = PH_ERROR;
        endcase
      end
    end

    // Every new transaction starts with clean progress flags. A read whose owner has failed
    // is served from memory and goes out poisoned.
    if (binv_hit || alloc_hit_i || (res_hit && res_i.outcome == RES_DONE)) begin
      fresh     = 1'b1;
      rd_data_d = 1'b0;
      poison_d  = res_hit && res_i.poison;
      snp_to_d  = 1'b0;
      rsv_sel_d = 1'b0;
      rsv_d     = 1'b0;
      sent_d    = 1'b0;
      cw_d      = 1'b0;
      rel_sel_d = 1'b0;
      refused_d = 1'b0;
    end
    if (binv_hit || alloc_hit_i) begin
      rd_need_d    = 1'b0;
      rd_started_d = 1'b0;
      rpl_sel_d    = 1'b0;
      binv_need_d  = 1'b0;
      rebuild_d    = 1'b0;
      qry_d        = 1'b0;
    end
  end

  // REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q      <= PH_IDLE;
      cpl_q        <= CPL_NONE;
      grant_q      <= GRANT_I;
      victim_q     <= '0;
      binv_q       <= 1'b0;
      bpoison_q    <= 1'b0;
      owner_q      <= 1'b0;
      race_q       <= 1'b0;
      rd_need_q    <= 1'b0;
      rd_started_q <= 1'b0;
      rd_data_q    <= 1'b0;
      poison_q     <= 1'b0;
      snp_to_q     <= 1'b0;
      rsv_sel_q    <= 1'b0;
      rsv_q        <= 1'b0;
      sent_q       <= 1'b0;
      cw_q         <= 1'b0;
      rpl_sel_q    <= 1'b0;
      parked_q     <= 1'b0;
      binv_need_q  <= 1'b0;
      set_evt_q    <= 1'b0;
      rebuild_q    <= 1'b0;
      qry_q        <= 1'b0;
      rel_sel_q    <= 1'b0;
      refused_q    <= 1'b0;
    end else begin
      phase_q      <= phase_d;
      cpl_q        <= cpl_d;
      grant_q      <= grant_d;
      victim_q     <= victim_d;
      binv_q       <= binv_d;
      bpoison_q    <= bpoison_d;
      owner_q      <= owner_d;
      race_q       <= race_d;
      rd_need_q    <= rd_need_d;
      rd_started_q <= rd_started_d;
      rd_data_q    <= rd_data_d;
      poison_q     <= poison_d;
      snp_to_q     <= snp_to_d;
      rsv_sel_q    <= rsv_sel_d;
      rsv_q        <= rsv_d;
      sent_q       <= sent_d;
      cw_q         <= cw_d;
      rpl_sel_q    <= rpl_sel_d;
      parked_q     <= parked_d;
      binv_need_q  <= binv_need_d;
      set_evt_q    <= set_evt_d;
      rebuild_q    <= rebuild_d;
      qry_q        <= qry_d;
      rel_sel_q    <= rel_sel_d;
      refused_q    <= refused_d;
    end
  end

  // Request fields are written on allocation only and need no reset.
  always_ff @(posedge clk_i) begin
    op_q    <= op_d;
    agent_q <= agent_d;
    txn_q   <= txn_d;
    addr_q  <= addr_d;
    set_q   <= set_d;
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_alloc_busy,
                   alloc_hit_i && phase_q != PH_IDLE && !(phase_q == PH_RELEASE && rel_present_i))
  `WF_ASSERT_NEVER(a_binv_busy, binv_hit && phase_q != PH_IDLE)
  `WF_ASSERT_NEVER(a_alloc_and_binv, alloc_hit_i && binv_hit)
  `WF_ASSERT_NEVER(a_res_unexpected,
                   res_hit && phase_q != PH_IN_PIPE && !(phase_q == PH_WAIT_VICTIM && parked_q))
  `WF_ASSERT_NEVER(a_parked_result, res_hit && parked_q && res_i.outcome != RES_WAIT_VICTIM)
  `WF_ASSERT_NEVER(
      a_issue_unexpected,
      issue_hit_i && phase_q != PH_ENTRANCE && phase_q != PH_RPL_READY && !(phase_q == PH_WAIT_VICTIM && parked_q))
  `WF_ASSERT_NEVER(a_rel_present_idle, rel_present_i && phase_q != PH_RELEASE)
  `WF_ASSERT_NEVER(a_dout_done_unsent, dout_done_i && !sent_q)
  `WF_ASSERT_NEVER(a_ack_unexpected, comp_ack_i && phase_q != PH_WAIT_ACK)
  `WF_ASSERT_NEVER(a_ack_and_expiry, comp_ack_i && svc_load_i)
  `WF_ASSERT_KNOWN(a_phase_known, phase_q)
  `WF_ASSERT_NEVER(a_late_race_phase,
                   late_race_i && phase_q != PH_ENTRANCE && phase_q != PH_RPL_READY)
  `WF_ASSERT_NEVER(a_late_race_selected, late_race_i && (rpl_sel_q || rpl_load_i))
  `WF_ASSERT_NEVER(a_late_binv_phase, late_binv_i && !(phase_q == PH_ACTIVE && binv_q))

  // recovery trackers
  `WF_ASSERT_NEVER(a_rcv_alloc_kind, alloc_hit_i && ((alloc_kind_i == ALLOC_RCV) != IsRcv))
  `WF_ASSERT_NEVER(a_rcv_no_binv, IsRcv && binv_hit)
  `WF_ASSERT_NEVER(a_rcv_no_cpl, IsRcv && (rsp_req_o || dout_req_o || rd_need_q))
  `WF_ASSERT_NEVER(
      a_rcv_result,
      IsRcv && res_hit && res_i.outcome == RES_DONE && (res_i.cpl != CPL_NONE || res_i.mem_read))
  `WF_ASSERT_NEVER(a_rcv_op, IsRcv && phase_q != PH_IDLE && op_q != REQ_RCV)
  `WF_ASSERT_NEVER(
      a_rcv_op_general,
      !IsRcv && phase_q != PH_IDLE && phase_q != PH_ERROR && !binv_q && op_q == REQ_RCV)
  `WF_ASSERT_NEVER(a_binv_poison_owner, binv_hit && res_i.binv_poison && res_i.binv_owner_valid)

  // query outcome
  `WF_ASSERT_NEVER(
      a_qry_owned_poison,
      phase_q == PH_WAIT_RECOVER && qry_done_i && qry_owned_i && phase_d == PH_RCV_POISON)
  `WF_ASSERT_NEVER(
      a_qry_lost_unpoisoned,
      phase_q == PH_WAIT_RECOVER && qry_done_i && !qry_owned_i && (failed_any_i || snp_to_seen) && phase_d == PH_RPL_READY)

endmodule
