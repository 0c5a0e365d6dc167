// MSHR file of the L2.
`include "wf_assert.svh"

module wf_l2_mshr
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input agent_t agent_id_i,
    output logic fill_issue_valid_o,
    input logic fill_issue_ready_i,
    output fill_issue_t fill_issue_o,
    input logic mshr_alloc_valid_i,
    input mshr_alloc_t mshr_alloc_i,
    input logic mshr_conv_valid_i,
    input mshr_t mshr_conv_i,
    input logic fill_installed_valid_i,
    input mshr_t fill_installed_i,
    output mshr_mask_t mshr_valid_o,
    output line_addr_t [NumMshr-1:0] mshr_addr_o,
    output l2_way_t [NumMshr-1:0] mshr_way_o,
    output mshr_mask_t mshr_upg_o,
    output mshr_gen_t [NumMshr-1:0] mshr_next_gen_o,
    output mshr_mask_t mshr_held_o,
    output line_addr_t [NumMshr-1:0] mshr_held_addr_o,
    output mshr_mask_t mshr_free_o,
    input wb_mask_t wb_valid_i,
    input line_addr_t [NumWb-1:0] wb_addr_i,
    input wb_mask_t putx_req_i,
    output wb_mask_t putx_sent_o,
    output logic fill_ready_valid_o,
    output mshr_t fill_ready_mshr_o,
    output grant_e fill_ready_grant_o,
    output logic fill_ready_error_o,
    output logic fill_ready_upg_o,
    input logic fill_done_valid_i,
    input mshr_t fill_done_mshr_i,
    input logic fill_done_stored_i,
    output logic fb_wr_valid_o,
    output mshr_t fb_wr_mshr_o,
    output logic fb_wr_beat_o,
    output logic fb_wr_poison_o,
    output data_t fb_wr_data_o,
    input logic fb_free_valid_i,
    input mshr_t fb_free_i,
    output logic cack_valid_o,
    input logic cack_ready_i,
    output home_tag_t cack_htag_o,
    output slice_id_t cack_slice_o,
    output logic req_valid_o,
    output req_flit_t req_o,
    input logic [NumReqClasses-1:0] req_crd_i,
    input logic rsp_in_valid_i,
    input rsp_out_flit_t rsp_in_i,
    input logic dat_in_valid_i,
    input l2_dat_in_t dat_in_i,
    output logic mshr_err_valid_o,
    output l2_err_evt_t mshr_err_o,
    input logic release_held_i
);

  localparam int unsigned NumReqSrc = NumMshr + NumWb;
  localparam int unsigned ReqSrcW = $clog2(NumReqSrc);
  localparam int unsigned HomeDatW = $bits(dat_out_flit_t);

  // FLIT REGISTERS
  // Flits that arrive before init_done are marked here and only logged.
  logic rsp_valid_q;
  logic rsp_early_q;
  rsp_out_flit_t rsp_q;
  logic dat_valid_q;
  logic dat_early_q;
  l2_dat_in_t dat_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_early_q <= 1'b0;
      dat_valid_q <= 1'b0;
      dat_early_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_in_valid_i;
      rsp_early_q <= !init_done_i;
      dat_valid_q <= dat_in_valid_i;
      dat_early_q <= !init_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_in_valid_i) begin
      rsp_q <= rsp_in_i;
    end
    if (dat_in_valid_i) begin
      dat_q <= dat_in_i;
    end
  end

  // FLIT DECODE
  // In fail-stop every flit is sunk without effect and without a log.
  logic rsp_live;
  logic dat_live;
  txn_kind_e rsp_kind;
  mshr_t rsp_mshr;
  dat_out_flit_t dat_home;
  fwd_dat_flit_t dat_fwd;
  txn_t dat_txn;
  mshr_t dat_mshr;
  logic dat_beat;
  logic dat_poison;

  assign rsp_live = rsp_valid_q && !rsp_early_q && !fatal_i;
  assign dat_live = dat_valid_q && !dat_early_q && !fatal_i;
  assign rsp_kind = txn_kind_e'(rsp_q.txn[TxnW-1]);
  assign rsp_mshr = rsp_q.txn[MshrGenW+:MshrW];
  assign dat_home = dat_out_flit_t'(dat_q.body[HomeDatW-1:0]);
  assign dat_fwd = fwd_dat_flit_t'(dat_q.body[FwdDatW-1:0]);
  assign dat_txn = (dat_q.kind == DAT_FWD) ? dat_fwd.txn : dat_home.txn;
  assign dat_mshr = dat_txn[MshrGenW+:MshrW];
  assign dat_beat = (dat_q.kind == DAT_FWD) ? dat_fwd.beat : dat_home.beat;
  assign dat_poison = (dat_q.kind == DAT_FWD) ? dat_fwd.poison : dat_home.poison;

  // ENTRIES
  mshr_mask_t alloc_hit;
  mshr_mask_t conv_hit;
  mshr_mask_t done_hit;
  mshr_mask_t installed_hit;
  mshr_mask_t fb_free_hit;
  mshr_mask_t ack_sent_hit;
  mshr_mask_t req_grant;
  mshr_mask_t ready_grant;
  mshr_mask_t issue_grant;
  mshr_mask_t ack_grant;
  mshr_mask_t busy;
  mshr_mask_t upg;
  mshr_mask_t held;
  mshr_mask_t free_pulse;
  mshr_mask_t req;
  mshr_mask_t ready_req;
  mshr_mask_t ready_error;
  mshr_mask_t ready_upg;
  mshr_mask_t issue_req;
  mshr_mask_t issue_poison;
  mshr_mask_t issue_upg;
  mshr_mask_t ack_req;
  mshr_mask_t rsp_take;
  mshr_mask_t dat_take;
  mshr_mask_t dat_late;
  mshr_mask_t poison_new;
  mshr_mask_t error_new;
  line_addr_t [NumMshr-1:0] addr;
  l2_way_t [NumMshr-1:0] way;
  mshr_gen_t [NumMshr-1:0] next_gen;
  line_addr_t [NumMshr-1:0] held_addr;
  req_op_e [NumMshr-1:0] req_op;
  mshr_gen_t [NumMshr-1:0] gen;
  grant_e [NumMshr-1:0] ready_grant_val;
  l2_state_e [NumMshr-1:0] issue_state;
  home_tag_t [NumMshr-1:0] ack_htag;

  logic ack_fire;
  mshr_t ack_idx_q;

  for (genvar m = 0; m < NumMshr; m++) begin : gen_entry
    assign alloc_hit[m] = mshr_alloc_valid_i && mshr_alloc_i.mshr == mshr_t'(m);
    assign conv_hit[m] = mshr_conv_valid_i && mshr_conv_i == mshr_t'(m);
    assign done_hit[m] = fill_done_valid_i && fill_done_mshr_i == mshr_t'(m);
    assign installed_hit[m] = fill_installed_valid_i && fill_installed_i == mshr_t'(m);
    assign fb_free_hit[m] = fb_free_valid_i && fb_free_i == mshr_t'(m);
    assign ack_sent_hit[m] = ack_fire && ack_idx_q == mshr_t'(m);

    wf_l2_mshr_entry #(
        .Idx(m)
    ) u_entry (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .alloc_i         (alloc_hit[m]),
        .alloc_req_i     (mshr_alloc_i),
        .conv_i          (conv_hit[m]),
        .rsp_valid_i     (rsp_live),
        .rsp_i           (rsp_q),
        .dat_valid_i     (dat_live),
        .dat_kind_i      (dat_q.kind),
        .dat_home_i      (dat_home),
        .dat_fwd_i       (dat_fwd),
        .release_held_i  (release_held_i),
        .req_grant_i     (req_grant[m]),
        .ready_grant_i   (ready_grant[m]),
        .done_i          (done_hit[m]),
        .done_stored_i   (fill_done_stored_i),
        .issue_grant_i   (issue_grant[m]),
        .installed_i     (installed_hit[m]),
        .ack_grant_i     (ack_grant[m]),
        .ack_sent_i      (ack_sent_hit[m]),
        .fb_free_i       (fb_free_hit[m]),
        .busy_o          (busy[m]),
        .addr_o          (addr[m]),
        .way_o           (way[m]),
        .upg_o           (upg[m]),
        .next_gen_o      (next_gen[m]),
        .next_held_o     (held[m]),
        .next_held_addr_o(held_addr[m]),
        .free_o          (free_pulse[m]),
        .req_o           (req[m]),
        .req_op_o        (req_op[m]),
        .gen_o           (gen[m]),
        .ready_req_o     (ready_req[m]),
        .ready_grant_o   (ready_grant_val[m]),
        .ready_error_o   (ready_error[m]),
        .ready_upg_o     (ready_upg[m]),
        .issue_req_o     (issue_req[m]),
        .issue_state_o   (issue_state[m]),
        .issue_poison_o  (issue_poison[m]),
        .issue_upg_o     (issue_upg[m]),
        .ack_req_o       (ack_req[m]),
        .ack_htag_o      (ack_htag[m]),
        .rsp_take_o      (rsp_take[m]),
        .dat_take_o      (dat_take[m]),
        .dat_late_o      (dat_late[m]),
        .poison_new_o    (poison_new[m]),
        .error_new_o     (error_new[m])
    );
  end

  // TABLE VIEW
  assign mshr_valid_o = busy;
  assign mshr_addr_o = addr;
  assign mshr_way_o = way;
  assign mshr_upg_o = upg;
  assign mshr_next_gen_o = next_gen;
  assign mshr_held_o = held;
  assign mshr_held_addr_o = held_addr;
  assign mshr_free_o = free_pulse;

  // FILL BUFFER WRITES
  assign fb_wr_valid_o = |dat_take;
  assign fb_wr_mshr_o = dat_mshr;
  assign fb_wr_beat_o = dat_beat;
  assign fb_wr_poison_o = dat_poison;
  assign fb_wr_data_o = (dat_q.kind == DAT_FWD) ? dat_fwd.data : dat_home.data;

  // REQ CREDITS
  logic [NumReqClasses-1:0] crd_avail;
  logic [NumReqClasses-1:0] crd_spend;

  for (genvar c = 0; c < NumReqClasses; c++) begin : gen_credit
    wf_credit_counter #(
        .Width(CreditW)
    ) u_credit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (req_crd_i[c]),
        .dec_i  (crd_spend[c]),
        .avail_o(crd_avail[c])
    );
  end

  // REQ ARBITER
  // MSHRs take the low indices and writeback entries the high ones, one arbiter for both classes.
  logic req_open;
  logic [NumReqSrc-1:0] req_elig;
  logic req_any;
  logic [NumReqSrc-1:0] req_gnt;
  logic [ReqSrcW-1:0] req_idx;
  logic req_is_wb;
  mshr_t req_mshr;
  wb_t req_wb;
  req_flit_t req_flit;
  logic req_valid_q;
  req_flit_t req_q;

  assign req_open = init_done_i && !fatal_i;
  assign req_elig[NumMshr-1:0] = (req_open && crd_avail[CLASS_READ]) ? req : '0;
  assign req_elig[NumReqSrc-1:NumMshr] = (req_open && crd_avail[CLASS_WB]) ?
      (putx_req_i & wb_valid_i) : '0;

  wf_rr_arb #(
      .N(NumReqSrc)
  ) u_req_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (req_elig),
      .advance_i(1'b1),
      .valid_o  (req_any),
      .gnt_o    (req_gnt),
      .idx_o    (req_idx)
  );

  assign req_grant = req_gnt[NumMshr-1:0];
  assign putx_sent_o = req_gnt[NumReqSrc-1:NumMshr];
  assign req_is_wb = req_idx >= ReqSrcW'(NumMshr);
  assign req_mshr = req_idx[MshrW-1:0];
  assign req_wb = WbW'(req_idx - ReqSrcW'(NumMshr));
  assign crd_spend[CLASS_READ] = req_any && !req_is_wb;
  assign crd_spend[CLASS_WB] = req_any && req_is_wb;

  always_comb begin
    req_flit.src = agent_id_i;
    if (req_is_wb) begin
      req_flit.op   = REQ_PUTX;
      req_flit.txn  = wb_txn_t'{kind: TXN_WB, zero: '0, wb: req_wb};
      req_flit.addr = wb_addr_i[req_wb];
    end else begin
      req_flit.op   = req_op[req_mshr];
      req_flit.txn  = mshr_txn_t'{kind: TXN_MSHR, mshr: req_mshr, gen: gen[req_mshr]};
      req_flit.addr = addr[req_mshr];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q <= '0;
    end else begin
      req_valid_q <= req_any;
      if (req_any) begin
        req_q <= req_flit;
      end
    end
  end

  assign req_valid_o = req_valid_q;
  assign req_o = req_q;

  // FILL READY
  // The core table takes fill_ready without a handshake, so one is sent per cycle.
  logic ready_any;
  logic [NumMshr-1:0] ready_gnt;
  mshr_t ready_idx;
  logic ready_valid_q;
  mshr_t ready_mshr_q;
  grant_e ready_grant_q;
  logic ready_error_q;
  logic ready_upg_q;

  wf_rr_arb #(
      .N(NumMshr)
  ) u_ready_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (fatal_i ? '0 : ready_req),
      .advance_i(1'b1),
      .valid_o  (ready_any),
      .gnt_o    (ready_gnt),
      .idx_o    (ready_idx)
  );

  assign ready_grant = ready_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_valid_q <= 1'b0;
      ready_mshr_q  <= '0;
      ready_grant_q <= GRANT_I;
      ready_error_q <= 1'b0;
      ready_upg_q   <= 1'b0;
    end else begin
      ready_valid_q <= ready_any;
      if (ready_any) begin
        ready_mshr_q  <= ready_idx;
        ready_grant_q <= ready_grant_val[ready_idx];
        ready_error_q <= ready_error[ready_idx];
        ready_upg_q   <= ready_upg[ready_idx];
      end
    end
  end

  assign fill_ready_valid_o = ready_valid_q;
  assign fill_ready_mshr_o  = ready_mshr_q;
  assign fill_ready_grant_o = ready_grant_q;
  assign fill_ready_error_o = ready_error_q;
  assign fill_ready_upg_o   = ready_upg_q;

  // FILL ISSUE
  logic issue_load;
  logic issue_any;
  logic [NumMshr-1:0] issue_gnt;
  mshr_t issue_idx;
  logic issue_valid_q;
  fill_issue_t issue_q;

  assign issue_load = !issue_valid_q || fill_issue_ready_i;

  wf_rr_arb #(
      .N(NumMshr)
  ) u_issue_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ((fatal_i || !issue_load) ? '0 : issue_req),
      .advance_i(1'b1),
      .valid_o  (issue_any),
      .gnt_o    (issue_gnt),
      .idx_o    (issue_idx)
  );

  assign issue_grant = issue_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
      issue_q <= '0;
    end else if (issue_load) begin
      issue_valid_q <= issue_any;
      if (issue_any) begin
        issue_q <= '{
            mshr: issue_idx,
            addr: addr[issue_idx],
            way: way[issue_idx],
            state: issue_state[issue_idx],
            poison: issue_poison[issue_idx],
            upg: issue_upg[issue_idx]
        };
      end
    end
  end

  assign fill_issue_valid_o = issue_valid_q;
  assign fill_issue_o = issue_q;

  // COMP_ACK
  logic ack_load;
  logic ack_any;
  logic [NumMshr-1:0] ack_gnt;
  mshr_t ack_idx;
  logic ack_valid_q;
  home_tag_t ack_htag_q;
  slice_id_t ack_slice_q;

  assign ack_fire = ack_valid_q && cack_ready_i;
  assign ack_load = !ack_valid_q || cack_ready_i;

  wf_rr_arb #(
      .N(NumMshr)
  ) u_ack_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    ((fatal_i || !ack_load) ? '0 : ack_req),
      .advance_i(1'b1),
      .valid_o  (ack_any),
      .gnt_o    (ack_gnt),
      .idx_o    (ack_idx)
  );

  assign ack_grant = ack_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_idx_q   <= '0;
      ack_htag_q  <= '0;
      ack_slice_q <= '0;
    end else if (ack_load) begin
      ack_valid_q <= ack_any;
      if (ack_any) begin
        ack_idx_q   <= ack_idx;
        ack_htag_q  <= ack_htag[ack_idx];
        ack_slice_q <= line_slice(mshr_addr_o[ack_idx]);
      end
    end
  end

  assign cack_valid_o = ack_valid_q;
  assign cack_htag_o  = ack_htag_q;
  assign cack_slice_o = ack_slice_q;

  // ERROR EVENTS
  // One event per channel and cycle, merged onto the port through a register per channel. An
  // event that finds its register still full is lost.
  logic rsp_evt_valid;
  logic rsp_early_drop;
  l2_err_evt_t rsp_evt;
  logic dat_evt_valid;
  logic dat_early_drop;
  logic dat_drop;
  logic dat_late_any;
  l2_err_evt_t dat_evt;
  line_addr_t dat_evt_addr;

  assign rsp_early_drop = rsp_valid_q && rsp_early_q && rsp_kind == TXN_MSHR;
  assign rsp_evt_valid  = rsp_early_drop || (rsp_live && rsp_kind == TXN_MSHR && rsp_take == '0);

  always_comb begin
    rsp_evt = '0;
    rsp_evt.cls = L2ERR_PROTOCOL;
    rsp_evt.array = L2ARR_NONE;
    rsp_evt.addr = addr[rsp_mshr];
    rsp_evt.set = line_set(addr[rsp_mshr]);
    rsp_evt.way = way[rsp_mshr];
    rsp_evt.syndrome = {1'b0, rsp_early_q, 3'b000, rsp_q.op};
    rsp_evt.txn = rsp_q.txn;
  end

  assign dat_early_drop = dat_valid_q && dat_early_q;
  assign dat_late_any = |dat_late;
  assign dat_drop = dat_live && dat_take == '0 && !dat_late_any;
  assign dat_evt_valid = dat_early_drop || dat_drop || dat_late_any || |error_new || |poison_new;
  assign dat_evt_addr = (dat_q.kind == DAT_FWD) ? dat_fwd.addr : addr[dat_mshr];

  always_comb begin
    dat_evt = '0;
    if (dat_early_drop || dat_drop || dat_late_any) begin
      dat_evt.cls = L2ERR_PROTOCOL;
    end else if (|error_new) begin
      dat_evt.cls = L2ERR_DAT_ERR;
    end else begin
      dat_evt.cls = L2ERR_POISON_IN;
    end
    dat_evt.array = L2ARR_NONE;
    dat_evt.addr = dat_evt_addr;
    dat_evt.set = line_set(dat_evt_addr);
    dat_evt.way = way[dat_mshr];
    dat_evt.syndrome = {1'b1, dat_early_q, 3'b000, dat_late_any, dat_q.kind, dat_beat};
    dat_evt.txn = dat_txn;
  end

  logic rsp_hold_q;
  logic dat_hold_q;
  l2_err_evt_t rsp_hold_evt_q;
  l2_err_evt_t dat_hold_evt_q;
  logic take_rsp_evt;
  logic take_dat_evt;
  logic last_dat_q;
  logic err_valid_q;
  l2_err_evt_t err_q;

  // Alternate when both channels hold an event.
  assign take_rsp_evt = rsp_hold_q && (!dat_hold_q || last_dat_q);
  assign take_dat_evt = dat_hold_q && !take_rsp_evt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_hold_q <= 1'b0;
      dat_hold_q <= 1'b0;
      rsp_hold_evt_q <= '0;
      dat_hold_evt_q <= '0;
      last_dat_q <= 1'b0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      if (rsp_evt_valid && (!rsp_hold_q || take_rsp_evt)) begin
        rsp_hold_q <= 1'b1;
        rsp_hold_evt_q <= rsp_evt;
      end else if (take_rsp_evt) begin
        rsp_hold_q <= 1'b0;
      end
      if (dat_evt_valid && (!dat_hold_q || take_dat_evt)) begin
        dat_hold_q <= 1'b1;
        dat_hold_evt_q <= dat_evt;
      end else if (take_dat_evt) begin
        dat_hold_q <= 1'b0;
      end
      err_valid_q <= take_rsp_evt || take_dat_evt;
      if (take_rsp_evt) begin
        err_q <= rsp_hold_evt_q;
        last_dat_q <= 1'b0;
      end else if (take_dat_evt) begin
        err_q <= dat_hold_evt_q;
        last_dat_q <= 1'b1;
      end
    end
  end

  assign mshr_err_valid_o = err_valid_q;
  assign mshr_err_o = err_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(AllocInFailStop_A, mshr_alloc_valid_i && fatal_i)
  `WF_ASSERT_NEVER(AllocBeforeInit_A, mshr_alloc_valid_i && !init_done_i)
  `WF_ASSERT(RspOneTaker_A, $countones(rsp_take) <= 1)
  `WF_ASSERT(DatOneTaker_A, $countones(dat_take | dat_late) <= 1)
  `WF_ASSERT_IMPLIES(PutxReqValid_A, putx_req_i != '0, (putx_req_i & ~wb_valid_i) == '0)
  `WF_ASSERT(PutxDropsAfterSent_A, putx_sent_o != '0 |=> (putx_req_i & $past(putx_sent_o)) == '0)
  `WF_ASSERT(IssueStable_A,
             fill_issue_valid_o && !fill_issue_ready_i |=> fill_issue_valid_o && $stable
             (fill_issue_o))
  `WF_ASSERT(AckStable_A, cack_valid_o && !cack_ready_i |=> cack_valid_o && $stable(cack_htag_o))
  `WF_ASSERT_NEVER(ReqInFailStop_A, req_any && fatal_i)
  `WF_ASSERT_KNOWN(ReqValidKnown_A, req_valid_o)
  `WF_ASSERT_KNOWN(FillIssueValidKnown_A, fill_issue_valid_o)
  `WF_ASSERT_KNOWN(FillReadyValidKnown_A, fill_ready_valid_o)
  `WF_ASSERT_KNOWN(CackValidKnown_A, cack_valid_o)
  `WF_ASSERT_KNOWN(FbWrValidKnown_A, fb_wr_valid_o)

  // COVERS
  `WF_COVER(RspAndDatSameEntry_C, (rsp_take & dat_take) != '0)
  `WF_COVER(ReqCreditStall_C, req != '0 && !crd_avail[CLASS_READ])
  `WF_COVER(PutxMeetsRead_C, (putx_req_i & wb_valid_i) != '0 && req != '0)
  `WF_COVER(
      ErrorEventLost_C,
      (rsp_evt_valid && rsp_hold_q && !take_rsp_evt) || (dat_evt_valid && dat_hold_q && !take_dat_evt))
  `WF_COVER(EarlyFlitDropped_C, rsp_early_drop || dat_early_drop)
  `WF_COVER(AllMshrBusy_C, busy == '1)

endmodule
