// Snoop dispatch and response collection for every tracker of the slice.
`include "wf_assert.svh"

module wf_snoop_unit
  import wf_cfg_pkg::*;
  import wf_pkg::*;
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
    output logic                         agent_fail_valid_o,
    output agent_t                       agent_fail_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o,
    output logic     [NumErrClasses-1:0] err_lost_o
);

  // LOCAL TYPES AND SIZES
  typedef enum logic [1:0] {
    JOB_REQ  = 2'd0,  // optional FWD, then INV
    JOB_BINV = 2'd1,
    JOB_QRY  = 2'd2
  } job_kind_e;

  localparam int unsigned TimerW = 16;
  localparam int unsigned SnpCreditW = 8;
  localparam int unsigned NumCtx = NumRcvTrk;
  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;
  localparam int unsigned ErrTimeout = 0;
  localparam int unsigned ErrLane = 1;
  localparam int unsigned NumErrSrc = 1 + RspInLanes;

  // Lowest set bit by a prefix OR, so the depth grows with the log of the tracker count
  function automatic trk_mask_t trk_lowest(trk_mask_t mask);
    trk_mask_t below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  function automatic trk_t trk_index(trk_mask_t onehot);
    trk_t idx;
    idx = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (onehot[t]) begin
        idx = idx | trk_t'(t);
      end
    end
    return idx;
  endfunction

  function automatic trk_t trk_first(trk_mask_t mask);
    return trk_index(trk_lowest(mask));
  endfunction

  function automatic agent_t agent_first(agent_mask_t mask);
    agent_t idx;
    logic   found;
    idx   = '0;
    found = 1'b0;
    for (int unsigned a = 0; a < NumAgents; a++) begin
      if (mask[a] && !found) begin
        idx   = agent_t'(a);
        found = 1'b1;
      end
    end
    return idx;
  endfunction

  function automatic agent_mask_t agent_onehot(agent_t agent);
    agent_mask_t mask;
    mask = '0;
    mask[agent] = 1'b1;
    return mask;
  endfunction

  function automatic snp_op_e mask_op(job_kind_e kind);
    case (kind)
      JOB_REQ:  return SNP_INV;
      JOB_BINV: return SNP_BINV;
      JOB_QRY:  return SNP_QUERY;
      default:  return SNP_INV;
    endcase
  endfunction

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

  // CREDITS
  logic snp_credit;
  logic snp_send;

  wf_credit_counter #(
      .Width(SnpCreditW)
  ) u_snp_credit (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .inc_i  (snp_crd_i),
      .dec_i  (snp_send),
      .avail_o(snp_credit)
  );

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

  // QUEUED ISSUE ARBITER
  trk_mask_t eligible;
  trk_mask_t eligible_high;
  logic      queued_any;
  trk_t      queued_trk;
  trk_t      rr_last_q;

  for (genvar t = 0; t < NumTrk; t++) begin : g_eligible
    assign eligible[t] = fwd_todo_q[t] ||
        (mask_todo_q[t] && !((kind_q[t] == JOB_BINV) && snp_hold_i[t]));
  end

  assign eligible_high = eligible & (trk_mask_t'('1) << ({1'b0, rr_last_q} + (TrkW + 1)'(1'b1)));

  trk_mask_t queued_grant;

  assign queued_any   = (eligible != '0);
  assign queued_grant = (eligible_high != '0) ? trk_lowest(eligible_high) : trk_lowest(eligible);
  assign queued_trk   = trk_index(queued_grant);

  // TARGETS PER JOB
  // A queued INV, BINV or QUERY goes to the pending agents that have not failed, without the
  // forward target. Each job's bit is ready from registers, so the send decision only has to
  // pick the granted one.
  trk_mask_t has_targets;
  trk_mask_t sendable;

  for (genvar t = 0; t < NumTrk; t++) begin : g_targets
    agent_mask_t fwd_bit;

    assign fwd_bit = fwd_valid_q[t] ? agent_onehot(fwd_agent_q[t]) : '0;
    assign has_targets[t] = (pending_q[t] & ~failed_mask_i & ~fwd_bit) != '0;
    assign sendable[t] = fwd_todo_q[t] ? !failed_mask_i[fwd_agent_q[t]] : has_targets[t];
  end

  // ISSUE SELECT
  // Both flits are built from the job state alone. The credit and the queue state pick one late,
  // so they do not reach the wide flit muxes through the direct decision.
  logic        queued_issue;
  logic        direct_gate;
  logic        res_sel_fwd;
  logic        res_sel_inv;
  logic        binv_sel;
  logic        direct_issue;
  logic        direct_fwd;
  logic        direct_inv;
  logic        direct_binv;
  agent_mask_t queued_dest;
  snp_flit_t   queued_flit;
  snp_flit_t   direct_flit;
  snp_flit_t   snp_d;
  logic        snp_valid_d;

  assign queued_issue = queued_any && snp_credit;
  assign direct_gate = !queued_any && snp_credit;
  assign res_sel_fwd = res_load && res_fwd;
  assign res_sel_inv = res_load && !res_fwd && res_inv;
  assign binv_sel = !res_sel_fwd && !res_sel_inv && binv_load && binv_direct_ok;
  assign direct_fwd = direct_gate && res_sel_fwd;
  assign direct_inv = direct_gate && res_sel_inv;
  assign direct_binv = direct_gate && binv_sel;
  assign direct_issue = direct_fwd || direct_inv || direct_binv;

  // The granted job is read through its one-hot grant, which avoids an encode and decode
  job_kind_e   queued_kind;
  logic        queued_fwd_todo;
  logic        queued_fwd_valid;
  logic        queued_owner;
  snp_op_e     queued_fwd_op;
  agent_t      queued_fwd_agent;
  agent_mask_t queued_pending;
  agent_t      queued_req_agent;
  txn_t        queued_req_txn;
  local_addr_t queued_addr;

  always_comb begin
    logic [1:0] kind_bits;
    logic [$bits(snp_op_e)-1:0] op_bits;
    kind_bits        = '0;
    op_bits          = '0;
    queued_fwd_todo  = 1'b0;
    queued_fwd_valid = 1'b0;
    queued_owner     = 1'b0;
    queued_fwd_agent = '0;
    queued_pending   = '0;
    queued_req_agent = '0;
    queued_req_txn   = '0;
    queued_addr      = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      kind_bits |= kind_q[t] & {2{queued_grant[t]}};
      op_bits |= fwd_op_q[t] & {$bits(snp_op_e) {queued_grant[t]}};
      queued_fwd_todo |= fwd_todo_q[t] && queued_grant[t];
      queued_fwd_valid |= fwd_valid_q[t] && queued_grant[t];
      queued_owner |= owner_q[t] && queued_grant[t];
      queued_fwd_agent |= fwd_agent_q[t] & {AgentW{queued_grant[t]}};
      queued_pending |= pending_q[t] & {NumAgents{queued_grant[t]}};
      queued_req_agent |= req_agent_q[t] & {AgentW{queued_grant[t]}};
      queued_req_txn |= req_txn_q[t] & {$bits(txn_t) {queued_grant[t]}};
      queued_addr |= addr_q[t] & {$bits(local_addr_t) {queued_grant[t]}};
    end
    queued_kind   = job_kind_e'(kind_bits);
    queued_fwd_op = snp_op_e'(op_bits);
  end

  // Agents that failed while the flit waited are left out and never answer, so their pending
  // bits go when the flit leaves. A left-out forward target or BINV owner lapses.
  agent_mask_t queued_fwd_dest;
  agent_mask_t queued_unsent;
  logic        queued_lapse;

  assign queued_fwd_dest = agent_onehot(queued_fwd_agent) & ~failed_mask_i;

  always_comb begin
    queued_dest   = queued_pending & ~failed_mask_i;
    queued_unsent = queued_pending & failed_mask_i;
    if (queued_fwd_valid) begin
      queued_dest[queued_fwd_agent]   = 1'b0;
      queued_unsent[queued_fwd_agent] = 1'b0;
    end
    if (queued_fwd_todo) begin
      queued_unsent = agent_onehot(queued_fwd_agent) & failed_mask_i;
    end
    queued_lapse = (queued_fwd_todo || queued_owner) && queued_unsent[queued_fwd_agent];
  end

  always_comb begin
    queued_flit = '0;
    if (queued_fwd_todo) begin
      queued_flit.op   = queued_fwd_op;
      queued_flit.dest = queued_fwd_dest;
    end else begin
      queued_flit.op   = mask_op(queued_kind);
      queued_flit.dest = queued_dest;
    end
    queued_flit.req_agent = queued_req_agent;
    queued_flit.req_txn = queued_req_txn;
    queued_flit.htag.idx = home_idx_t'(queued_trk);
    queued_flit.htag.epoch = epochs_i[queued_trk];
    queued_flit.addr = local_line(queued_addr, slice_id_i);
  end

  always_comb begin
    direct_flit = '0;
    if (res_sel_fwd || res_sel_inv) begin
      direct_flit.op = res_sel_fwd ? res_i.fwd_op : SNP_INV;
      direct_flit.dest = res_sel_fwd ? res_fwd_mask : res_inv_mask;
      direct_flit.req_agent = res_i.agent;
      direct_flit.req_txn = res_i.txn;
      direct_flit.htag.idx = home_idx_t'(res_i.trk);
      direct_flit.htag.epoch = epochs_i[res_i.trk];
      direct_flit.addr = local_line(res_i.addr, slice_id_i);
    end else if (binv_sel) begin
      direct_flit.op = SNP_BINV;
      direct_flit.dest = binv_mask;
      direct_flit.htag.idx = home_idx_t'(res_i.binv_trk);
      // The tracker table advances this epoch in the same cycle it allocates the tracker.
      direct_flit.htag.epoch = epochs_i[res_i.binv_trk] + 1'b1;
      direct_flit.addr = local_line(res_i.binv_addr, slice_id_i);
    end
  end

  always_comb begin
    snp_d = '0;
    snp_valid_d = 1'b0;
    if (queued_issue) begin
      snp_d = queued_flit;
      snp_valid_d = (queued_flit.dest != '0);
    end else if (direct_gate) begin
      snp_d = direct_flit;
      snp_valid_d = direct_issue;
    end
  end

  assign snp_send = (queued_issue && ((queued_grant & sendable) != '0)) || direct_issue;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snp_valid_o <= 1'b0;
      snp_o <= '0;
      rr_last_q <= '0;
    end else begin
      snp_valid_o <= snp_send;
      snp_o <= snp_d;
      if (queued_issue) begin
        rr_last_q <= queued_trk;
      end
    end
  end

  // RSP IN REGISTER
  logic         [RspInLanes-1:0] lane_valid_q;
  rsp_in_flit_t [RspInLanes-1:0] lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= init_done_i ? rsp_in_valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      if (rsp_in_valid_i[l]) begin
        lane_q[l] <= rsp_in_i[l];
      end
    end
  end

  // RESPONSE CHECK
  logic [RspInLanes-1:0] lane_ack;  // COMP_ACK with a current epoch from the completed agent
  logic [RspInLanes-1:0] lane_ok;  // snoop response accepted
  logic [RspInLanes-1:0] lane_drop;
  trk_t [RspInLanes-1:0] lane_trk;

  always_comb begin
    lane_ack  = '0;
    lane_ok   = '0;
    lane_drop = '0;
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      home_idx_t idx;
      trk_t      trk;
      agent_t    src;
      logic      idx_valid;
      logic      epoch_ok;
      logic      ack_src_ok;
      logic      fwd_target;
      logic      sent;
      logic      op_ok;
      logic      duplicate;
      idx = lane_q[l].htag.idx;
      src = lane_q[l].src;
      trk = trk_t'(idx);
      lane_trk[l] = trk;
      idx_valid = (idx < home_idx_t'(NumHomeIdx));
      epoch_ok = idx_valid && (epochs_i[idx_valid?idx : '0] == lane_q[l].htag.epoch);
      ack_src_ok = agents_i[idx_valid?idx : '0] == src;
      fwd_target = fwd_valid_q[trk] && (fwd_agent_q[trk] == src);
      sent = fwd_target ? !fwd_todo_q[trk] : !mask_todo_q[trk];
      case (kind_q[trk])
        JOB_REQ: begin
          op_ok = fwd_target ? (lane_q[l].op inside {RSP_FWDED, RSP_NODATA}) :
              (lane_q[l].op == RSP_ACK);
        end
        JOB_BINV: op_ok = lane_q[l].op inside {RSP_ACK, RSP_BINV_DATA};
        JOB_QRY:
        op_ok = lane_q[l].op inside {RSP_QRY_I, RSP_QRY_S, RSP_QRY_E, RSP_QRY_O, RSP_QRY_M};
        default: op_ok = 1'b0;
      endcase
      duplicate = 1'b0;
      for (int unsigned k = 0; k < l; k++) begin
        if (lane_ok[k] && (lane_trk[k] == trk) && (lane_q[k].src == src)) begin
          duplicate = 1'b1;
        end
      end
      if (lane_valid_q[l]) begin
        if (lane_q[l].op == RSP_COMP_ACK) begin
          lane_ack[l]  = epoch_ok && ack_src_ok;
          lane_drop[l] = !lane_ack[l];
        end else begin
          lane_ok[l] = (idx < home_idx_t'(NumTrk)) && epoch_ok && pending_q[trk][src] && sent &&
              op_ok && !duplicate;
          lane_drop[l] = !lane_ok[l];
        end
      end
    end
  end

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
  // One expired tracker at a time: its pending agents are copied and cleared, then declared
  // failed one per cycle.
  agent_mask_t                 exp_mask_q;
  trk_t                        exp_trk_q;
  local_addr_t                 exp_addr_q;
  logic                        exp_start;
  trk_t                        exp_trk;
  agent_t                      exp_agent;
  logic                        exp_step;
  logic        [NumErrSrc-1:0] err_src_valid;
  logic        [NumErrSrc-1:0] err_src_ready;
  err_evt_t    [NumErrSrc-1:0] err_src;
  trk_mask_t                   timeout_d;

  assign exp_start = (exp_mask_q == '0) && (expired != '0);
  assign exp_trk   = trk_first(expired);
  assign exp_agent = agent_first(exp_mask_q);
  assign exp_step  = (exp_mask_q != '0) && err_src_ready[ErrTimeout];

  always_comb begin
    timeout_d = '0;
    if (exp_start) begin
      timeout_d[exp_trk] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_mask_q <= '0;
      exp_trk_q <= '0;
      exp_addr_q <= '0;
      agent_fail_valid_o <= 1'b0;
      agent_fail_o <= '0;
    end else begin
      agent_fail_valid_o <= exp_step;
      if (exp_step) begin
        agent_fail_o <= exp_agent;
        exp_mask_q[exp_agent] <= 1'b0;
      end
      if (exp_start) begin
        exp_mask_q <= pending_q[exp_trk] & ~failed_mask_i;
        exp_trk_q  <= exp_trk;
        exp_addr_q <= addr_q[exp_trk];
      end
    end
  end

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
          lapse_q[t]   <= lapse_q[t] || queued_lapse;
          pending_q[t] <= pending_q[t] & ~rsp_clear[t] & ~queued_unsent;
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
  logic        [NumCtx-1:0] ctx_valid_q;
  trk_t        [NumCtx-1:0] ctx_trk_q;
  agent_mask_t [NumCtx-1:0] ctx_holders_q;
  logic        [NumCtx-1:0] ctx_owner_valid_q;
  agent_t      [NumCtx-1:0] ctx_owner_q;
  logic        [NumCtx-1:0] ctx_dirty_q;
  logic        [NumCtx-1:0] ctx_free;
  logic        [NumCtx-1:0] ctx_done;
  logic                     ctx_alloc;
  logic        [  CtxW-1:0] ctx_alloc_idx;
  logic                     ctx_report;
  logic        [  CtxW-1:0] ctx_report_idx;

  always_comb begin
    ctx_alloc = 1'b0;
    ctx_alloc_idx = '0;
    ctx_report = 1'b0;
    ctx_report_idx = '0;
    for (int unsigned c = 0; c < NumCtx; c++) begin
      ctx_free[c] = !ctx_valid_q[c];
      ctx_done[c] = ctx_valid_q[c] && !busy[ctx_trk_q[c]];
      if (qry_start_valid_i && ctx_free[c] && !ctx_alloc) begin
        ctx_alloc = 1'b1;
        ctx_alloc_idx = CtxW'(c);
      end
      if (ctx_done[c] && !ctx_report) begin
        ctx_report = 1'b1;
        ctx_report_idx = CtxW'(c);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_valid_q <= '0;
      ctx_trk_q <= '0;
      ctx_holders_q <= '0;
      ctx_owner_valid_q <= '0;
      ctx_owner_q <= '0;
      ctx_dirty_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_alloc && (ctx_alloc_idx == CtxW'(c))) begin
          ctx_valid_q[c] <= 1'b1;
          ctx_trk_q[c] <= qry_start_trk_i;
          ctx_holders_q[c] <= '0;
          ctx_owner_valid_q[c] <= 1'b0;
          ctx_dirty_q[c] <= 1'b0;
        end else if (ctx_valid_q[c]) begin
          if (ctx_report && (ctx_report_idx == CtxW'(c))) begin
            ctx_valid_q[c] <= 1'b0;
          end
          for (int l = RspInLanes - 1; l >= 0; l--) begin
            if (lane_ok[l] && (lane_trk[l] == ctx_trk_q[c]) && (lane_q[l].op != RSP_QRY_I)) begin
              ctx_holders_q[c][lane_q[l].src] <= 1'b1;
            end
          end
          // Lane 0 wins when two lanes claim ownership in one cycle, and the first owner stays.
          if (!ctx_owner_valid_q[c]) begin
            for (int l = RspInLanes - 1; l >= 0; l--) begin
              if (lane_ok[l] && (lane_trk[l] == ctx_trk_q[c]) &&
                  (lane_q[l].op inside {RSP_QRY_E, RSP_QRY_O, RSP_QRY_M})) begin
                ctx_owner_valid_q[c] <= 1'b1;
                ctx_owner_q[c] <= lane_q[l].src;
                ctx_dirty_q[c] <= (lane_q[l].op != RSP_QRY_E);
              end
            end
          end
        end
      end
    end
  end

  // EVENT OUTPUTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_fwded_o <= '0;
      owner_nodata_o <= '0;
      binv_dirty_o <= '0;
      snp_timeout_o <= '0;
      comp_ack_o <= '0;
      qry_done_valid_o <= 1'b0;
      qry_done_trk_o <= '0;
      qry_holders_o <= '0;
      qry_owner_valid_o <= 1'b0;
      qry_owner_o <= '0;
      qry_owner_dirty_o <= 1'b0;
    end else begin
      owner_fwded_o <= fwded_d;
      owner_nodata_o <= nodata_d;
      binv_dirty_o <= dirty_d;
      snp_timeout_o <= timeout_d;
      comp_ack_o <= comp_ack_d;
      qry_done_valid_o <= ctx_report;
      for (int unsigned c = 0; c < NumCtx; c++) begin
        if (ctx_report && (ctx_report_idx == CtxW'(c))) begin
          qry_done_trk_o <= ctx_trk_q[c];
          qry_holders_o <= ctx_holders_q[c];
          qry_owner_valid_o <= ctx_owner_valid_q[c];
          qry_owner_o <= ctx_owner_q[c];
          qry_owner_dirty_o <= ctx_dirty_q[c];
        end
      end
    end
  end

  // ERROR EVENTS
  always_comb begin
    err_src = '0;
    err_src_valid = '0;
    err_src_valid[ErrTimeout] = exp_step;
    err_src[ErrTimeout].cls = ERR_TIMEOUT;
    err_src[ErrTimeout].agent = exp_agent;
    err_src[ErrTimeout].idx = home_idx_t'(exp_trk_q);
    err_src[ErrTimeout].addr = local_line(exp_addr_q, slice_id_i);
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
  `WF_ASSERT_NEVER(QryNoContext_A, qry_start_valid_i && !ctx_alloc)
  `WF_ASSERT_NEVER(FwdInInvMask_A, res_load && res_i.fwd_valid && res_i.inv_mask[res_i.fwd_agent])
  `WF_ASSERT_NEVER(SendNoCredit_A, snp_send && !snp_credit)
  `WF_ASSERT(SendIsValid_A, snp_send == snp_valid_d)
  `WF_ASSERT_NEVER(SendEmpty_A, snp_valid_o && (snp_o.dest == '0))
  `WF_ASSERT_NEVER(ClearNotPending_A, rsp_clear != (rsp_clear & pending_q))
  `WF_ASSERT_NEVER(LaneBothWays_A, |(lane_ok & lane_drop))
  `WF_ASSERT_NEVER(LaneAckAndRsp_A, |(lane_ok & lane_ack))
  `WF_ASSERT_KNOWN(SnpValidKnown_A, snp_valid_o)
  `WF_ASSERT_KNOWN(ResValidKnown_A, res_valid_i)
  `WF_ASSERT_KNOWN(LaneValidKnown_A, lane_valid_q)
  `WF_ASSERT(TimeoutClears_A, |snp_timeout_o |-> (snp_timeout_o & busy) == '0)
  `WF_ASSERT_NEVER(SendToFailed_A, snp_valid_d && ((snp_d.dest & failed_mask_i) != '0))
  for (genvar t = 0; t < NumTrk; t++) begin : g_job_check
    `WF_ASSERT_NEVER(LapseOnQuery_A, lapse_q[t] && (kind_q[t] == JOB_QRY))
    `WF_ASSERT_NEVER(OwnerOnlyBinv_A, owner_q[t] && (kind_q[t] != JOB_BINV))
    `WF_ASSERT(LapseTimesOut_A, lapse_q[t] |=> busy[t] || snp_timeout_o[t])
  end
  for (genvar l = 0; l < RspInLanes; l++) begin : g_lane_check
    `WF_COVER(FailedAnswerTaken_C, lane_ok[l] && failed_mask_i[lane_q[l].src])
    `WF_ASSERT_NEVER(AckOtherAgent_A,
                     lane_ack[l] && (agents_i[lane_q[l].htag.idx] != lane_q[l].src))
    `WF_ASSERT_NEVER(AckOldEpoch_A,
                     lane_ack[l] && (epochs_i[lane_q[l].htag.idx] != lane_q[l].htag.epoch))
  end

endmodule
