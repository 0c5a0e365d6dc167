// Snoop dispatch and response collection for every tracker of the slice.
`include "wf_assert.svh"

module wf_snoop_unit
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_snp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      init_done_i,

    // SNP
    output logic      snp_valid_o,
    output snp_flit_t snp_o,
    input  logic      snp_crd_i,

    // RSP IN
    input logic         [RspInLanes-1:0] rsp_in_valid_i,
    input rsp_in_flit_t [RspInLanes-1:0] rsp_in_i,

    // JOBS
    input logic                                     res_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The set, way, read and completion fields of the result belong to the tracker table.
    input sf_result_t                               res_i,
    // verilator lint_on UNUSEDSIGNAL
    input trk_mask_t                                snp_hold_i,
    input logic        [NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_t      [NumHomeIdx-1:0]             agents_i,
    input logic        [NumHomeIdx-1:0]             ack_wait_i,
    input agent_mask_t                              failed_mask_i,
    input logic        [          15:0]             timeout_cycles_i,

    // TRACKER EVENTS
    output trk_mask_t                  owner_fwded_o,
    output trk_mask_t                  owner_nodata_o,
    output trk_mask_t                  binv_dirty_o,
    output trk_mask_t                  snp_done_o,
    output trk_mask_t                  snp_timeout_o,
    output logic      [NumHomeIdx-1:0] comp_ack_o,

    // QUERY
    input  logic        qry_start_valid_i,
    input  trk_t        qry_start_trk_i,
    input  local_addr_t qry_start_addr_i,
    output logic        qry_done_valid_o,
    output trk_t        qry_done_trk_o,
    output agent_mask_t qry_holders_o,
    output logic        qry_owner_valid_o,
    output agent_t      qry_owner_o,
    output logic        qry_owner_dirty_o,

    // FAILURES AND ERRORS
    output agent_mask_t                     agent_fail_o,
    output logic                            err_valid_o,
    output err_evt_t                        err_o,
    output logic        [NumErrClasses-1:0] err_lost_o
);

  // LOCAL SIZES
  localparam int unsigned TimerW = 16;
  localparam int unsigned ErrTimeout = 0;
  localparam int unsigned ErrLane = 1;
  localparam int unsigned NumErrSrc = 1 + RspInLanes;

  // TRACKER STATE
  job_kind_e   [NumTrk-1:0]             kind_q;
  trk_mask_t                            fwd_todo_q;  // FWD flit still to send
  trk_mask_t                            mask_todo_q;  // INV, BINV or QUERY flit still to send
  trk_mask_t                            fwd_valid_q;  // the job has a forward target
  trk_mask_t                            owner_q;  // BINV job with an owner, kept in fwd_agent_q
  trk_mask_t                            lapse_q;  // owner left out as failed, times out at once
  agent_mask_t [NumTrk-1:0]             pending_q;
  logic        [NumTrk-1:0][TimerW-1:0] timer_q;
  snp_op_e     [NumTrk-1:0]             fwd_op_q;
  agent_t      [NumTrk-1:0]             fwd_agent_q;
  agent_t      [NumTrk-1:0]             req_agent_q;
  txn_t        [NumTrk-1:0]             req_txn_q;
  local_addr_t [NumTrk-1:0]             addr_q;

  trk_mask_t                            busy;
  trk_mask_t                            waiting;
  trk_mask_t                            expired;

  // An agent declared failed after its snoop left may still answer, so its pending bit stays and
  // the job runs to its own bound. A forward target or BINV owner that had failed before its flit
  // left was sent nothing, and the job times out as soon as every other answer is in.
  for (genvar t = 0; t < NumTrk; t++) begin : g_status
    assign busy[t] = fwd_todo_q[t] || mask_todo_q[t] || (pending_q[t] != '0) || lapse_q[t];
    assign waiting[t] = !fwd_todo_q[t] && !mask_todo_q[t] && (pending_q[t] != '0);
    assign expired[t] = !fwd_todo_q[t] && !mask_todo_q[t] &&
        ((waiting[t] && (timeout_cycles_i != '0) && (timer_q[t] >= timeout_cycles_i)) ||
         ((pending_q[t] == '0) && lapse_q[t]));
  end

  assign snp_done_o = ~busy;

  // JOB LOADS
  logic        res_load;
  logic        binv_load;
  logic        res_fwd;
  logic        res_lapse;
  logic        binv_lapse;
  agent_mask_t res_fwd_mask;
  agent_mask_t res_inv_mask;
  agent_mask_t binv_mask;
  agent_mask_t qry_mask;
  logic        res_inv;
  logic        binv_todo;
  logic        binv_direct_ok;

  assign res_load = res_valid_i && (res_i.outcome == RES_DONE) &&
      ((res_i.kind == OP_REQ) || (res_i.kind == OP_REBUILD));
  assign binv_load = res_valid_i && res_i.binv_valid;

  // A failed forward target or BINV owner is sent nothing and lapses instead
  assign res_fwd_mask = res_i.fwd_valid ? agent_onehot(res_i.fwd_agent) : '0;
  assign res_fwd = res_i.fwd_valid && !failed_mask_i[res_i.fwd_agent];
  assign res_lapse = res_i.fwd_valid && failed_mask_i[res_i.fwd_agent];
  assign res_inv_mask = res_i.inv_mask & ~failed_mask_i & ~res_fwd_mask;
  assign res_inv = (res_inv_mask != '0);
  assign binv_mask = res_i.binv_mask & ~failed_mask_i;
  assign binv_todo = (binv_mask != '0);
  assign binv_lapse = res_i.binv_owner_valid && failed_mask_i[res_i.binv_owner];
  assign qry_mask = ~failed_mask_i;

  // The hold from the tracker table is registered, so a BINV that needs a writeback reservation
  // never leaves in the cycle its result arrives.
  assign binv_direct_ok = binv_todo && !res_i.binv_owner_valid && !snp_hold_i[res_i.binv_trk];

  // SNOOP ISSUE
  logic                     direct_fwd;
  logic                     direct_inv;
  logic                     direct_binv;
  logic                     queued_issue;
  trk_mask_t                queued_grant;
  agent_mask_t [NumTrk-1:0] job_unsent;
  trk_mask_t                job_lapse;

  wf_snp_issue u_issue (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .slice_id_i      (slice_id_i),
      .snp_valid_o     (snp_valid_o),
      .snp_o           (snp_o),
      .snp_crd_i       (snp_crd_i),
      .res_i           (res_i),
      .res_load_i      (res_load),
      .res_fwd_i       (res_fwd),
      .res_inv_i       (res_inv),
      .res_fwd_mask_i  (res_fwd_mask),
      .res_inv_mask_i  (res_inv_mask),
      .binv_load_i     (binv_load),
      .binv_direct_ok_i(binv_direct_ok),
      .binv_mask_i     (binv_mask),
      .snp_hold_i      (snp_hold_i),
      .epochs_i        (epochs_i),
      .failed_mask_i   (failed_mask_i),
      .kind_i          (kind_q),
      .fwd_todo_i      (fwd_todo_q),
      .mask_todo_i     (mask_todo_q),
      .fwd_valid_i     (fwd_valid_q),
      .owner_i         (owner_q),
      .pending_i       (pending_q),
      .fwd_op_i        (fwd_op_q),
      .fwd_agent_i     (fwd_agent_q),
      .req_agent_i     (req_agent_q),
      .req_txn_i       (req_txn_q),
      .addr_i          (addr_q),
      .direct_fwd_o    (direct_fwd),
      .direct_inv_o    (direct_inv),
      .direct_binv_o   (direct_binv),
      .queued_issue_o  (queued_issue),
      .queued_grant_o  (queued_grant),
      .unsent_o        (job_unsent),
      .lapse_o         (job_lapse)
  );

  // RESPONSE CHECK
  rsp_in_flit_t [RspInLanes-1:0] lane_q;
  logic         [RspInLanes-1:0] lane_ack;
  logic         [RspInLanes-1:0] lane_ok;
  logic         [RspInLanes-1:0] lane_drop;
  trk_t         [RspInLanes-1:0] lane_trk;

  wf_snp_rsp_check u_rsp_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .rsp_in_valid_i(rsp_in_valid_i),
      .rsp_in_i      (rsp_in_i),
      .epochs_i      (epochs_i),
      .agents_i      (agents_i),
      .ack_wait_i    (ack_wait_i),
      .kind_i        (kind_q),
      .fwd_todo_i    (fwd_todo_q),
      .mask_todo_i   (mask_todo_q),
      .fwd_valid_i   (fwd_valid_q),
      .fwd_agent_i   (fwd_agent_q),
      .pending_i     (pending_q),
      .lane_o        (lane_q),
      .lane_ack_o    (lane_ack),
      .lane_ok_o     (lane_ok),
      .lane_drop_o   (lane_drop),
      .lane_trk_o    (lane_trk)
  );

  // RESPONSE EFFECTS
  agent_mask_t [    NumTrk-1:0] rsp_clear;
  trk_mask_t                    fwded_d;
  trk_mask_t                    nodata_d;
  trk_mask_t                    dirty_d;
  logic        [NumHomeIdx-1:0] comp_ack_d;

  always_comb begin
    rsp_clear = '0;
    fwded_d = '0;
    nodata_d = '0;
    dirty_d = '0;
    comp_ack_d = '0;
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      if (lane_ok[l]) begin
        rsp_clear[lane_trk[l]][lane_q[l].src] = 1'b1;
        fwded_d[lane_trk[l]] = fwded_d[lane_trk[l]] || (lane_q[l].op == RSP_FWDED);
        // A BINV owner's ACK is reported as NODATA: it held the line clean.
        nodata_d[lane_trk[l]] = nodata_d[lane_trk[l]] || (lane_q[l].op == RSP_NODATA) ||
            ((kind_q[lane_trk[l]] == JOB_BINV) && owner_q[lane_trk[l]] &&
             (fwd_agent_q[lane_trk[l]] == lane_q[l].src) && (lane_q[l].op == RSP_ACK));
        dirty_d[lane_trk[l]] = dirty_d[lane_trk[l]] || (lane_q[l].op == RSP_BINV_DATA);
      end
      if (lane_ack[l]) begin
        comp_ack_d[lane_q[l].htag.idx] = 1'b1;
      end
    end
  end

  // TIMEOUT WALK
  logic      [NumErrSrc-1:0] err_src_valid;
  logic      [NumErrSrc-1:0] err_src_ready;
  err_evt_t  [NumErrSrc-1:0] err_src;
  logic                      timeout_err_valid;
  err_evt_t                  timeout_err;
  trk_mask_t                 timeout_d;

  wf_snp_timeout u_timeout (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slice_id_i   (slice_id_i),
      .expired_i    (expired),
      .pending_i    (pending_q),
      .addr_i       (addr_q),
      .failed_mask_i(failed_mask_i),
      .timeout_o    (timeout_d),
      .agent_fail_o (agent_fail_o),
      .err_valid_o  (timeout_err_valid),
      .err_ready_i  (err_src_ready[ErrTimeout]),
      .err_o        (timeout_err)
  );

  // TRACKER UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      kind_q <= '0;
      fwd_todo_q <= '0;
      mask_todo_q <= '0;
      fwd_valid_q <= '0;
      owner_q <= '0;
      lapse_q <= '0;
      pending_q <= '0;
      timer_q <= '0;
    end else begin
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (res_load && (res_i.trk == trk_t'(t))) begin
          kind_q[t] <= JOB_REQ;
          fwd_valid_q[t] <= res_i.fwd_valid;
          owner_q[t] <= 1'b0;
          lapse_q[t] <= res_lapse;
          fwd_todo_q[t] <= res_fwd && !direct_fwd;
          mask_todo_q[t] <= res_inv && !direct_inv;
          pending_q[t] <= (res_fwd ? res_fwd_mask : '0) | res_inv_mask;
        end else if (binv_load && (res_i.binv_trk == trk_t'(t))) begin
          kind_q[t] <= JOB_BINV;
          fwd_valid_q[t] <= 1'b0;
          owner_q[t] <= res_i.binv_owner_valid;
          lapse_q[t] <= binv_lapse;
          fwd_todo_q[t] <= 1'b0;
          mask_todo_q[t] <= binv_todo && !direct_binv;
          pending_q[t] <= binv_mask;
        end else if (qry_start_valid_i && (qry_start_trk_i == trk_t'(t))) begin
          kind_q[t] <= JOB_QRY;
          fwd_valid_q[t] <= 1'b0;
          owner_q[t] <= 1'b0;
          lapse_q[t] <= 1'b0;
          fwd_todo_q[t] <= 1'b0;
          mask_todo_q[t] <= (qry_mask != '0);
          pending_q[t] <= qry_mask;
        end else if (timeout_d[t]) begin
          lapse_q[t]   <= 1'b0;
          pending_q[t] <= '0;
        end else if (queued_issue && queued_grant[t]) begin
          if (fwd_todo_q[t]) begin
            fwd_todo_q[t] <= 1'b0;
          end else begin
            mask_todo_q[t] <= 1'b0;
          end
          lapse_q[t]   <= lapse_q[t] || job_lapse[t];
          pending_q[t] <= pending_q[t] & ~rsp_clear[t] & ~job_unsent[t];
        end else begin
          pending_q[t] <= pending_q[t] & ~rsp_clear[t];
        end
        if (!waiting[t]) begin
          timer_q[t] <= '0;
        end else if (timer_q[t] != '1) begin
          timer_q[t] <= timer_q[t] + TimerW'(1'b1);
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (res_load && (res_i.trk == trk_t'(t))) begin
        fwd_op_q[t] <= res_i.fwd_op;
        fwd_agent_q[t] <= res_i.fwd_agent;
        req_agent_q[t] <= res_i.agent;
        req_txn_q[t] <= res_i.txn;
        addr_q[t] <= res_i.addr;
      end else if (binv_load && (res_i.binv_trk == trk_t'(t))) begin
        fwd_agent_q[t] <= res_i.binv_owner;
        req_agent_q[t] <= '0;
        req_txn_q[t] <= '0;
        addr_q[t] <= res_i.binv_addr;
      end else if (qry_start_valid_i && (qry_start_trk_i == trk_t'(t))) begin
        req_agent_q[t] <= '0;
        req_txn_q[t] <= '0;
        addr_q[t] <= qry_start_addr_i;
      end
    end
  end

  // QUERY CONTEXTS
  wf_snp_query u_query (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .qry_start_valid_i(qry_start_valid_i),
      .qry_start_trk_i  (qry_start_trk_i),
      .busy_i           (busy),
      .lane_i           (lane_q),
      .lane_ok_i        (lane_ok),
      .lane_trk_i       (lane_trk),
      .qry_done_valid_o (qry_done_valid_o),
      .qry_done_trk_o   (qry_done_trk_o),
      .qry_holders_o    (qry_holders_o),
      .qry_owner_valid_o(qry_owner_valid_o),
      .qry_owner_o      (qry_owner_o),
      .qry_owner_dirty_o(qry_owner_dirty_o)
  );

  // EVENT OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_fwded_o <= '0;
      owner_nodata_o <= '0;
      binv_dirty_o <= '0;
      snp_timeout_o <= '0;
      comp_ack_o <= '0;
    end else begin
      owner_fwded_o <= fwded_d;
      owner_nodata_o <= nodata_d;
      binv_dirty_o <= dirty_d;
      snp_timeout_o <= timeout_d;
      comp_ack_o <= comp_ack_d;
    end
  end

  // ERROR EVENTS
  always_comb begin
    err_src = '0;
    err_src_valid = '0;
    err_src_valid[ErrTimeout] = timeout_err_valid;
    err_src[ErrTimeout] = timeout_err;
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      err_src_valid[ErrLane+l] = lane_drop[l];
      err_src[ErrLane+l].cls   = ERR_RSP_DROP;
      err_src[ErrLane+l].agent = lane_q[l].src;
      err_src[ErrLane+l].idx   = lane_q[l].htag.idx;
    end
  end

  wf_err_merge #(
      .NumSrc(NumErrSrc)
  ) u_err_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_valid_i(err_src_valid),
      .src_ready_o(err_src_ready),
      .src_err_i  (err_src),
      .err_valid_o(err_valid_o),
      .err_o      (err_o),
      .lost_o     (err_lost_o)
  );

  // ASSERTIONS
  `WF_ASSERT_NEVER(LoadBusyReq_A, res_load && busy[res_i.trk])
  `WF_ASSERT_NEVER(LoadBusyBinv_A, binv_load && busy[res_i.binv_trk])
  `WF_ASSERT_NEVER(LoadBusyQry_A, qry_start_valid_i && busy[qry_start_trk_i])
  `WF_ASSERT_NEVER(LoadSameTrk_A, res_load && binv_load && (res_i.trk == res_i.binv_trk))
  `WF_ASSERT_NEVER(
      QryLoadClash_A,
      qry_start_valid_i && ((res_load && (res_i.trk == qry_start_trk_i)) || (binv_load && (res_i.binv_trk == qry_start_trk_i))))
  `WF_ASSERT_NEVER(FwdInInvMask_A, res_load && res_i.fwd_valid && res_i.inv_mask[res_i.fwd_agent])
  `WF_ASSERT_NEVER(ClearNotPending_A, rsp_clear != (rsp_clear & pending_q))
  `WF_ASSERT_KNOWN(ResValidKnown_A, res_valid_i)
  `WF_ASSERT(TimeoutClears_A, |snp_timeout_o |-> (snp_timeout_o & busy) == '0)
  for (genvar t = 0; t < NumTrk; t++) begin : g_job_check
    `WF_ASSERT_NEVER(LapseOnQuery_A, lapse_q[t] && (kind_q[t] == JOB_QRY))
    `WF_ASSERT_NEVER(OwnerOnlyBinv_A, owner_q[t] && (kind_q[t] != JOB_BINV))
    `WF_ASSERT(LapseTimesOut_A, lapse_q[t] |=> busy[t] || snp_timeout_o[t])
  end
  for (genvar l = 0; l < RspInLanes; l++) begin : g_lane_check
    `WF_COVER(FailedAnswerTaken_C, lane_ok[l] && failed_mask_i[lane_q[l].src])
  end

endmodule
