// Snoop issue: queued and direct flits sent one per cycle against SNP credits.
`include "wf_assert.svh"

module wf_snp_issue
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_snp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,

    // SNP
    output logic      snp_valid_o,
    output snp_flit_t snp_o,
    input  logic      snp_crd_i,

    // NEW JOBS
    // verilator lint_off UNUSEDSIGNAL
    // Only the request, forward and BINV fields of the result go into a flit.
    input sf_result_t                               res_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic                                     res_load_i,
    input logic                                     res_fwd_i,
    input logic                                     res_inv_i,
    input agent_mask_t                              res_fwd_mask_i,
    input agent_mask_t                              res_inv_mask_i,
    input logic                                     binv_load_i,
    input logic                                     binv_direct_ok_i,
    input agent_mask_t                              binv_mask_i,
    input trk_mask_t                                snp_hold_i,
    input logic        [NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_mask_t                              failed_mask_i,

    // JOB STATE
    input job_kind_e   [NumTrk-1:0] kind_i,
    input trk_mask_t                fwd_todo_i,
    input trk_mask_t                mask_todo_i,
    input trk_mask_t                fwd_valid_i,
    input trk_mask_t                owner_i,
    input agent_mask_t [NumTrk-1:0] pending_i,
    input snp_op_e     [NumTrk-1:0] fwd_op_i,
    input agent_t      [NumTrk-1:0] fwd_agent_i,
    input agent_t      [NumTrk-1:0] req_agent_i,
    input txn_t        [NumTrk-1:0] req_txn_i,
    input local_addr_t [NumTrk-1:0] addr_i,

    // ISSUE
    output logic                     direct_fwd_o,
    output logic                     direct_inv_o,
    output logic                     direct_binv_o,
    output logic                     queued_issue_o,
    output trk_mask_t                queued_grant_o,
    output agent_mask_t [NumTrk-1:0] unsent_o,        // per job, taken by the granted one
    output trk_mask_t                lapse_o
);

  localparam int unsigned SnpCreditW = 8;

  function automatic snp_op_e mask_op(job_kind_e kind);
    case (kind)
      JOB_REQ:  return SNP_INV;
      JOB_BINV: return SNP_BINV;
      JOB_QRY:  return SNP_QUERY;
      default:  return SNP_INV;
    endcase
  endfunction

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

  // QUEUED ISSUE ARBITER
  trk_mask_t eligible;
  trk_mask_t eligible_high;
  logic      queued_any;
  trk_t      queued_trk;
  trk_t      rr_last_q;

  for (genvar t = 0; t < NumTrk; t++) begin : g_eligible
    assign eligible[t] = fwd_todo_i[t] ||
        (mask_todo_i[t] && !((kind_i[t] == JOB_BINV) && snp_hold_i[t]));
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
  agent_mask_t [NumTrk-1:0] unsent;
  trk_mask_t lapse;

  // Agents that failed while the flit waited are left out and never answer, so their pending
  // bits go when the flit leaves. A left-out forward target or BINV owner lapses. Both are
  // worked out for every job ahead of the grant, which then only picks its own job's bits.
  for (genvar t = 0; t < NumTrk; t++) begin : g_targets
    agent_mask_t fwd_bit;
    agent_mask_t fwd_failed;

    assign fwd_bit = fwd_valid_i[t] ? agent_onehot(fwd_agent_i[t]) : '0;
    assign fwd_failed = agent_onehot(fwd_agent_i[t]) & failed_mask_i;
    assign has_targets[t] = (pending_i[t] & ~failed_mask_i & ~fwd_bit) != '0;
    assign sendable[t] = fwd_todo_i[t] ? !failed_mask_i[fwd_agent_i[t]] : has_targets[t];
    assign unsent[t] = fwd_todo_i[t] ? fwd_failed : pending_i[t] & failed_mask_i & ~fwd_bit;
    assign lapse[t] = (fwd_todo_i[t] || owner_i[t]) && unsent[t][fwd_agent_i[t]];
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
  assign res_sel_fwd = res_load_i && res_fwd_i;
  assign res_sel_inv = res_load_i && !res_fwd_i && res_inv_i;
  assign binv_sel = !res_sel_fwd && !res_sel_inv && binv_load_i && binv_direct_ok_i;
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
      kind_bits |= kind_i[t] & {2{queued_grant[t]}};
      op_bits |= fwd_op_i[t] & {$bits(snp_op_e) {queued_grant[t]}};
      queued_fwd_todo |= fwd_todo_i[t] && queued_grant[t];
      queued_fwd_valid |= fwd_valid_i[t] && queued_grant[t];
      queued_owner |= owner_i[t] && queued_grant[t];
      queued_fwd_agent |= fwd_agent_i[t] & {AgentW{queued_grant[t]}};
      queued_pending |= pending_i[t] & {NumAgents{queued_grant[t]}};
      queued_req_agent |= req_agent_i[t] & {AgentW{queued_grant[t]}};
      queued_req_txn |= req_txn_i[t] & {$bits(txn_t) {queued_grant[t]}};
      queued_addr |= addr_i[t] & {$bits(local_addr_t) {queued_grant[t]}};
    end
    queued_kind   = job_kind_e'(kind_bits);
    queued_fwd_op = snp_op_e'(op_bits);
  end

  agent_mask_t queued_fwd_dest;

  assign queued_fwd_dest = agent_onehot(queued_fwd_agent) & ~failed_mask_i;

  always_comb begin
    queued_dest = queued_pending & ~failed_mask_i;
    if (queued_fwd_valid) begin
      queued_dest[queued_fwd_agent] = 1'b0;
    end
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
      direct_flit.dest = res_sel_fwd ? res_fwd_mask_i : res_inv_mask_i;
      direct_flit.req_agent = res_i.agent;
      direct_flit.req_txn = res_i.txn;
      direct_flit.htag.idx = home_idx_t'(res_i.trk);
      direct_flit.htag.epoch = epochs_i[res_i.trk];
      direct_flit.addr = local_line(res_i.addr, slice_id_i);
    end else if (binv_sel) begin
      direct_flit.op = SNP_BINV;
      direct_flit.dest = binv_mask_i;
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

  assign direct_fwd_o   = direct_fwd;
  assign direct_inv_o   = direct_inv;
  assign direct_binv_o  = direct_binv;
  assign queued_issue_o = queued_issue;
  assign queued_grant_o = queued_grant;
  assign unsent_o       = unsent;
  assign lapse_o        = lapse;

  // ASSERTIONS
`ifndef SYNTHESIS
  agent_mask_t queued_unsent;
  logic        queued_lapse;

  always_comb begin
    queued_unsent = queued_pending & failed_mask_i;
    if (queued_fwd_valid) begin
      queued_unsent[queued_fwd_agent] = 1'b0;
    end
    if (queued_fwd_todo) begin
      queued_unsent = agent_onehot(queued_fwd_agent) & failed_mask_i;
    end
    queued_lapse = (queued_fwd_todo || queued_owner) && queued_unsent[queued_fwd_agent];
  end

  `WF_ASSERT_NEVER(UnsentPick_A, queued_issue && (unsent[queued_trk] != queued_unsent))
  `WF_ASSERT_NEVER(LapsePick_A, queued_issue && (lapse[queued_trk] != queued_lapse))
`endif
  `WF_ASSERT_NEVER(SendNoCredit_A, snp_send && !snp_credit)
  `WF_ASSERT(SendIsValid_A, snp_send == snp_valid_d)
  `WF_ASSERT_NEVER(SendEmpty_A, snp_valid_o && (snp_o.dest == '0))
  `WF_ASSERT_NEVER(SendToFailed_A, snp_valid_d && ((snp_d.dest & failed_mask_i) != '0))
  `WF_ASSERT_KNOWN(SnpValidKnown_A, snp_valid_o)

endmodule
