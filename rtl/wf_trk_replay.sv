// Replay register and recovery contexts: QUERY start, rebuilt holders and the rebuild replay.
`include "wf_assert.svh"

module wf_trk_replay
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                     clk_i,
    // The assertion macros sample rst_ni in disable iff, the logic resets asynchronously.
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  trk_mask_t                rpl_req_i,
    input  trk_mask_t                rebuild_req_i,
    input  trk_mask_t                qry_req_i,
    input  req_op_e     [NumTrk-1:0] op_i,
    input  agent_t      [NumTrk-1:0] agent_i,
    input  txn_t        [NumTrk-1:0] txn_i,
    input  local_addr_t [NumTrk-1:0] addr_i,
    // Only the kind, trk and outcome fields of a result are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  logic                     res_valid_i,
    input  sf_result_t               res_i,
    // verilator lint_on UNUSEDSIGNAL
    output trk_mask_t                rpl_load_o,
    output logic                     rpl_valid_o,
    output sf_op_t                   rpl_op_o,
    input  logic                     rpl_ready_i,
    output trk_mask_t                qry_load_o,
    output logic                     qry_start_valid_o,
    output trk_t                     qry_start_trk_o,
    output local_addr_t              qry_start_addr_o,
    input  logic                     qry_done_valid_i,
    input  trk_t                     qry_done_trk_i,
    input  agent_mask_t              qry_holders_i,
    input  logic                     qry_owner_valid_i,
    input  agent_t                   qry_owner_i,
    input  logic                     qry_owner_dirty_i
);

  localparam int unsigned CtxW = (NumRcvTrk > 1) ? $clog2(NumRcvTrk) : 1;

  function automatic trk_mask_t trk_decode(logic valid, trk_t idx);
    trk_mask_t onehot;
    onehot = '0;
    onehot[idx] = valid;
    return onehot;
  endfunction

  // RECOVERY CONTEXTS
  // Each context runs one QUERY broadcast and holds the rebuilt holders until the rebuild
  // replay commits.
  logic [NumRcvTrk-1:0] ctx_busy_q;
  logic [NumRcvTrk-1:0] ctx_done_q;
  trk_t [NumRcvTrk-1:0] ctx_trk_q;
  agent_mask_t [NumRcvTrk-1:0] ctx_holders_q;
  logic [NumRcvTrk-1:0] ctx_owner_valid_q;
  agent_t [NumRcvTrk-1:0] ctx_owner_q;
  logic [NumRcvTrk-1:0] ctx_owner_dirty_q;
  logic ctx_any_free;
  logic [CtxW-1:0] ctx_free_idx;
  logic [NumRcvTrk-1:0] ctx_ready;
  logic ctx_any_ready;
  logic [CtxW-1:0] ctx_ready_idx;
  logic qry_arb_valid;
  trk_mask_t qry_gnt;
  trk_t qry_idx;
  logic qry_take;
  logic qry_valid_q;
  trk_t qry_trk_q;
  local_addr_t qry_addr_q;

  always_comb begin
    ctx_any_free  = 1'b0;
    ctx_free_idx  = '0;
    ctx_any_ready = 1'b0;
    ctx_ready_idx = '0;
    for (int i = NumRcvTrk - 1; i >= 0; i--) begin
      ctx_ready[i] = ctx_busy_q[i] && ctx_done_q[i] && rebuild_req_i[ctx_trk_q[i]];
      if (!ctx_busy_q[i]) begin
        ctx_any_free = 1'b1;
        ctx_free_idx = CtxW'(i);
      end
      if (ctx_ready[i]) begin
        ctx_any_ready = 1'b1;
        ctx_ready_idx = CtxW'(i);
      end
    end
  end

  wf_rr_arb #(
      .N(NumTrk)
  ) u_qry_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (qry_req_i),
      .advance_i(qry_take),
      .valid_o  (qry_arb_valid),
      .gnt_o    (qry_gnt),
      .idx_o    (qry_idx)
  );

  assign qry_take   = qry_arb_valid && ctx_any_free;
  assign qry_load_o = qry_take ? qry_gnt : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q        <= '0;
      ctx_done_q        <= '0;
      ctx_trk_q         <= '0;
      ctx_holders_q     <= '0;
      ctx_owner_valid_q <= '0;
      ctx_owner_q       <= '0;
      ctx_owner_dirty_q <= '0;
      qry_valid_q       <= 1'b0;
      qry_trk_q         <= '0;
      qry_addr_q        <= '0;
    end else begin
      qry_valid_q <= qry_take;
      if (qry_take) begin
        qry_trk_q                <= qry_idx;
        qry_addr_q               <= addr_i[qry_idx];
        ctx_busy_q[ctx_free_idx] <= 1'b1;
        ctx_done_q[ctx_free_idx] <= 1'b0;
        ctx_trk_q[ctx_free_idx]  <= qry_idx;
      end
      for (int unsigned i = 0; i < NumRcvTrk; i++) begin
        if (qry_done_valid_i && ctx_busy_q[i] && !ctx_done_q[i] && ctx_trk_q[i] == qry_done_trk_i) begin
          ctx_done_q[i]        <= 1'b1;
          ctx_holders_q[i]     <= qry_holders_i;
          ctx_owner_valid_q[i] <= qry_owner_valid_i;
          ctx_owner_q[i]       <= qry_owner_i;
          ctx_owner_dirty_q[i] <= qry_owner_dirty_i;
        end
        if (res_valid_i && res_i.kind == OP_REBUILD && ctx_busy_q[i] && ctx_done_q[i] &&
            res_i.trk == ctx_trk_q[i] &&
            (res_i.outcome == RES_DONE || res_i.outcome == RES_NEED_RECOVER)) begin
          ctx_busy_q[i] <= 1'b0;
        end
      end
    end
  end

  assign qry_start_valid_o = qry_valid_q;
  assign qry_start_trk_o   = qry_trk_q;
  assign qry_start_addr_o  = qry_addr_q;

  // REPLAY
  // Rebuild replays go first, then round robin over the trackers ready to replay.
  logic rpl_arb_valid;
  trk_mask_t rpl_gnt;
  trk_t rpl_idx;
  logic rpl_take;
  logic rpl_take_rebuild;
  trk_t rpl_pick;
  logic rpl_valid_q;
  sf_op_t rpl_q;
  sf_op_t rpl_d;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_rpl_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rpl_req_i),
      .advance_i(rpl_take && !ctx_any_ready),
      .valid_o  (rpl_arb_valid),
      .gnt_o    (rpl_gnt),
      .idx_o    (rpl_idx)
  );

  assign rpl_take = (ctx_any_ready || rpl_arb_valid) && (!rpl_valid_q || rpl_ready_i);
  assign rpl_take_rebuild = rpl_take && ctx_any_ready;
  assign rpl_pick = ctx_any_ready ? ctx_trk_q[ctx_ready_idx] : rpl_idx;
  assign rpl_load_o = trk_decode(rpl_take, rpl_pick);

  always_comb begin
    rpl_d       = '0;
    rpl_d.kind  = OP_REQ;
    rpl_d.trk   = rpl_pick;
    rpl_d.op    = op_i[rpl_pick];
    rpl_d.agent = agent_i[rpl_pick];
    rpl_d.txn   = txn_i[rpl_pick];
    rpl_d.addr  = addr_i[rpl_pick];
    if (rpl_take_rebuild) begin
      rpl_d.kind                = OP_REBUILD;
      rpl_d.rebuild_holders     = ctx_holders_q[ctx_ready_idx];
      rpl_d.rebuild_owner_valid = ctx_owner_valid_q[ctx_ready_idx];
      rpl_d.rebuild_owner       = ctx_owner_q[ctx_ready_idx];
      rpl_d.rebuild_owner_dirty = ctx_owner_dirty_q[ctx_ready_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rpl_valid_q <= 1'b0;
    end else if (rpl_take) begin
      rpl_valid_q <= 1'b1;
    end else if (rpl_ready_i) begin
      rpl_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rpl_take) begin
      rpl_q <= rpl_d;
    end
  end

  assign rpl_valid_o = rpl_valid_q;
  assign rpl_op_o = rpl_q;

  // ASSERTIONS
  `WF_ASSERT(a_rpl_stable, rpl_valid_o && !rpl_ready_i |=> rpl_valid_o && $stable(rpl_op_o))
  `WF_ASSERT_NEVER(a_qry_no_ctx, qry_done_valid_i && !(|(ctx_busy_q & ~ctx_done_q)))
  `WF_ASSERT_NEVER(a_ctx_free_idle, qry_take && ctx_busy_q[ctx_free_idx])

  logic unused;
  assign unused = ^rpl_gnt;

endmodule
