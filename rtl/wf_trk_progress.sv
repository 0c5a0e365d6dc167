// Completion progress of one tracker: snoop and writeback flags, message requests and timeout age.
`include "wf_assert.svh"

module wf_trk_progress
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic        clk_i,
    input  logic        rst_ni,
    // phase and stored request
    input  logic        error_i,         // misrouted or reserved request
    input  logic        active_i,
    input  logic        wait_ack_i,
    input  logic        rcv_poison_i,
    input  req_op_e     op_i,
    input  cpl_kind_e   cpl_i,
    input  grant_e      grant_i,
    input  logic        binv_i,
    input  logic        bpoison_i,
    input  logic        owner_i,
    // progress flags kept by the entry
    input  logic        sent_i,
    input  logic        rd_started_i,
    input  logic        rd_data_i,
    input  logic        poison_i,
    input  logic        rsv_i,
    input  logic        rsv_sel_i,
    input  logic        refused_i,       // WB_GO became WB_ERR, its agent had failed
    input  logic        snp_to_seen_i,
    input  logic        fresh_i,         // a new transaction starts, flags clear
    // snoop and memory events
    input  logic        snp_done_i,
    input  logic        owner_fwded_i,
    input  logic        owner_nodata_i,
    input  logic        binv_dirty_i,
    input  logic        wb_data_i,
    input  logic        comp_ack_i,
    // timeout
    input  logic        tick_i,
    input  logic        timeout_en_i,
    // flags with this cycle's events
    output logic        fwded_seen_o,
    output logic        nodata_seen_o,
    output logic        dirty_seen_o,
    output logic        wbd_seen_o,
    output logic        ack_seen_o,
    output logic        binv_rsv_o,
    // requests to the table arbiters
    output logic        dout_req_o,
    output logic        dout_error_o,
    output logic        dout_poison_o,
    output grant_e      grant_o,
    output logic        rsp_req_o,
    output rsp_out_op_e rsp_op_o,
    output logic        rsp_cw_o,
    output logic        rsv_req_o,
    output logic        cancel_req_o,
    output logic        snp_hold_o,
    output logic        svc_req_o,
    output logic        svc_poison_o,
    output logic        svc_err_o,
    output logic        expired_o,
    output logic        din_open_o       // DAT-in beats of the awaited agent are taken
);

  localparam int unsigned AgeW = 3;
  localparam logic [AgeW-1:0] AgeExpire = AgeW'(5);

  // SNOOP AND WRITEBACK FLAGS
  logic fwded_q;
  logic nodata_q;
  logic dirty_q;
  logic wbd_q;
  logic ack_q;

  assign fwded_seen_o = fwded_q || owner_fwded_i;
  assign nodata_seen_o = nodata_q || owner_nodata_i;
  assign dirty_seen_o = dirty_q || binv_dirty_i;
  assign wbd_seen_o = wbd_q || wb_data_i;
  assign ack_seen_o = ack_q || comp_ack_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fwded_q  <= 1'b0;
      nodata_q <= 1'b0;
      dirty_q  <= 1'b0;
      wbd_q    <= 1'b0;
      ack_q    <= 1'b0;
    end else begin
      fwded_q  <= fwded_seen_o && !fresh_i;
      nodata_q <= nodata_seen_o && !fresh_i;
      dirty_q  <= dirty_seen_o && !fresh_i;
      wbd_q    <= wbd_seen_o && !fresh_i;
      ack_q    <= ack_seen_o && !fresh_i;
    end
  end

  // PROGRESS REQUESTS
  logic active_req;
  logic active_binv;
  logic wbgo_wait;
  logic binv_data_wait;
  logic binv_owner_to;
  logic binv_poison_want;
  logic rcv_poison_want;
  logic refused_poison_want;

  assign active_req = active_i && !binv_i;
  assign active_binv = active_i && binv_i;
  assign binv_rsv_o = owner_i || bpoison_i;
  assign wbgo_wait = active_req && cpl_i == CPL_WB_GO && sent_i && !refused_i;
  assign binv_data_wait = active_binv && dirty_q && snp_done_i;
  // A BINV owner that answered ACK held the line clean, so a timeout of a sharer poisons nothing.
  assign binv_owner_to = snp_to_seen_i && !nodata_seen_o;
  // Both beats taken before the owner timed out are written as they are.
  assign binv_poison_want = active_binv && snp_done_i && rsv_i && !dirty_seen_o && !wbd_seen_o &&
      (binv_owner_to || bpoison_i);
  assign rcv_poison_want = rcv_poison_i && rsv_i;
  // The lookup took the line from the agent, so a refused WB_GO still leaves a poisoned write.
  assign refused_poison_want = active_req && cpl_i == CPL_WB_GO && sent_i && refused_i && rsv_i;

  always_comb begin
    dout_req_o = 1'b0;
    rsp_req_o  = 1'b0;
    rsp_op_o   = RSPO_COMP;
    rsv_req_o  = 1'b0;
    if (error_i && !sent_i) begin
      if (op_i == REQ_PUTX) begin
        rsp_req_o = 1'b1;
        rsp_op_o  = RSPO_WB_ERR;
      end else begin
        dout_req_o = 1'b1;
      end
    end else if (active_req && !sent_i) begin
      unique case (cpl_i)
        CPL_DAT: dout_req_o = rd_data_i && snp_done_i;
        CPL_FWD: begin
          rsp_req_o  = fwded_q && snp_done_i;
          dout_req_o = rd_started_i && rd_data_i && snp_done_i;
        end
        CPL_COMP_UPG: begin
          rsp_req_o = snp_done_i;
          rsp_op_o  = RSPO_COMP_UPG;
        end
        CPL_WB_GO: begin
          rsv_req_o = !rsv_i && !rsv_sel_i;
          rsp_req_o = rsv_i;
          rsp_op_o  = RSPO_WB_GO;
        end
        CPL_WB_STALE: begin
          rsp_req_o = 1'b1;
          rsp_op_o  = RSPO_WB_STALE;
        end
        default: ;
      endcase
    end else if (active_binv) begin
      rsv_req_o = binv_rsv_o && !rsv_i && !rsv_sel_i;
    end else if (rcv_poison_i) begin
      rsv_req_o = !rsv_i && !rsv_sel_i;
    end
  end

  assign rsp_cw_o = rsp_op_o == RSPO_COMP || rsp_op_o == RSPO_COMP_UPG;
  assign cancel_req_o = active_binv && snp_done_i && rsv_i && !dirty_seen_o && !binv_owner_to &&
      !bpoison_i;
  assign dout_error_o = error_i;
  assign dout_poison_o = error_i || poison_i;
  assign grant_o = error_i ? GRANT_I : grant_i;
  assign snp_hold_o = active_binv && owner_i && !rsv_i;

  // TIMEOUT
  // Ages count ticks of a quarter of the bound, so expiry at five ticks lands between one and
  // one and a quarter bounds after the wait started.
  logic [AgeW-1:0] age_q;
  logic [AgeW-1:0] age_d;
  logic running;
  logic expired;

  assign running = wait_ack_i || (wbgo_wait && !wbd_q) || (binv_data_wait && !wbd_q);
  assign expired = age_q == AgeExpire;
  assign svc_err_o = running && expired;
  assign expired_o = expired;
  assign svc_poison_o = (running && expired && active_i) || binv_poison_want || rcv_poison_want ||
      refused_poison_want;
  assign svc_req_o = (running && expired && !wbd_seen_o && !ack_seen_o) || binv_poison_want ||
      rcv_poison_want || refused_poison_want;

  // DAT-IN WINDOW
  // Beats are taken only before the expiry cycle, so a beat never meets the poisoned write of
  // its own wait. A BINV owner that timed out without an answer gets its line poisoned instead.
  assign din_open_o = !expired && (wbgo_wait ||
      (active_binv && owner_i && !(binv_owner_to && !dirty_seen_o)));

  always_comb begin
    age_d = age_q;
    if (!running || !timeout_en_i) begin
      age_d = '0;
    end else if (tick_i && !expired) begin
      age_d = age_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      age_q <= '0;
    end else begin
      age_q <= age_d;
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_age_past_expiry, age_q > AgeExpire)

  // A wait for COMP_ACK or writeback data asks for its timeout service once five ticks have
  // passed, whatever the agent sends.
  `WF_ASSERT_IMPLIES(a_wait_asks_service, running && expired && timeout_en_i,
                     svc_req_o || wbd_seen_o || ack_seen_o)
  `WF_ASSERT_NEVER(a_rsp_and_rsv, rsp_req_o && rsv_req_o)
  `WF_ASSERT_NEVER(a_cancel_and_poison, cancel_req_o && binv_poison_want)
  `WF_ASSERT_NEVER(a_open_at_expiry, din_open_o && expired)

endmodule
