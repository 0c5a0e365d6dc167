// Replay register and recovery contexts: QUERY start, stored answers and the rebuild replay.
`include "wf_assert.svh"

module wf_trk_replay
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  trk_mask_t                rpl_req_i,
    input  trk_mask_t                rebuild_req_i,
    input  trk_mask_t                qry_req_i,
    input  req_op_e     [NumTrk-1:0] op_i,
    input  agent_t      [NumTrk-1:0] agent_i,
    input  txn_t        [NumTrk-1:0] txn_i,
    input  local_addr_t [NumTrk-1:0] addr_i,
    input  trk_mask_t                qry_wait_i,         // waiting for the answers of its QUERY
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

  localparam int unsigned NumCtx = NumRcvTrk;  // as many as the snoop unit has
  localparam int unsigned CtxW = (NumCtx > 1) ? $clog2(NumCtx) : 1;

  function automatic trk_mask_t trk_decode(logic valid, trk_t idx);
    trk_mask_t onehot;
    onehot = '0;
    onehot[idx] = valid;
    return onehot;
  endfunction

  function automatic trk_t trk_first(trk_mask_t value);
    trk_mask_t acc;
    trk_mask_t lowest;
    trk_t idx;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    lowest = value & ~(acc << 1);
    idx = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (lowest[t]) begin
        idx = idx | trk_t'(t);
      end
    end
    return idx;
  endfunction

  // QUERY CONTEXTS
  // A context is held from the QUERY start until every answer is in, so a tracker that waits
  // for a way after its rebuild holds none.
  logic [NumCtx-1:0] ctx_busy_q;
  trk_t [NumCtx-1:0] ctx_trk_q;
  logic [NumCtx-1:0] ctx_done;
  logic ctx_any_free;
  logic [CtxW-1:0] ctx_free_idx;
  logic qry_arb_valid;
  trk_mask_t qry_gnt;
  trk_t qry_idx;
  logic qry_take;
  logic qry_valid_q;
  trk_t qry_trk_q;
  local_addr_t qry_addr_q;

  always_comb begin
    ctx_any_free = 1'b0;
    ctx_free_idx = '0;
    for (int i = NumCtx - 1; i >= 0; i--) begin
      ctx_done[i] = qry_done_valid_i && ctx_busy_q[i] && ctx_trk_q[i] == qry_done_trk_i;
      if (!ctx_busy_q[i]) begin
        ctx_any_free = 1'b1;
        ctx_free_idx = CtxW'(i);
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

  // The address is read through the one-hot grant, which avoids the encode of the index.
  local_addr_t qry_addr;

  always_comb begin
    qry_addr = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      qry_addr = qry_addr | (addr_i[t] & {$bits(local_addr_t) {qry_gnt[t]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctx_busy_q  <= '0;
      ctx_trk_q   <= '0;
      qry_valid_q <= 1'b0;
      qry_trk_q   <= '0;
      qry_addr_q  <= '0;
    end else begin
      qry_valid_q <= qry_take;
      ctx_busy_q  <= ctx_busy_q & ~ctx_done;
      if (qry_take) begin
        qry_trk_q                <= qry_idx;
        qry_addr_q               <= qry_addr;
        ctx_busy_q[ctx_free_idx] <= 1'b1;
        ctx_trk_q[ctx_free_idx]  <= qry_idx;
      end
    end
  end

  assign qry_start_valid_o = qry_valid_q;
  assign qry_start_trk_o   = qry_trk_q;
  assign qry_start_addr_o  = qry_addr_q;

  // REBUILT HOLDERS AND OWNER
  // The holder set of every tracker sits in a register file, written when its QUERY completes
  // and read when its rebuild replay is loaded. Its output holds until the next read, which
  // only comes with the next load of the replay register.
  logic rbld_take;
  trk_t rbld_idx_q;
  agent_mask_t holders_rdata;
  logic [NumTrk-1:0] owner_valid_q;
  agent_t [NumTrk-1:0] owner_q;
  logic [NumTrk-1:0] owner_dirty_q;

  wf_ram_1r1w #(
      .Depth(NumTrk),
      .Width(NumAgents)
  ) u_holders (
      .clk_i  (clk_i),
      .we_i   (qry_done_valid_i),
      .waddr_i(qry_done_trk_i),
      .wdata_i(qry_holders_i),
      .re_i   (rbld_take),
      .raddr_i(rbld_idx_q),
      .rdata_o(holders_rdata)
  );

  always_ff @(posedge clk_i) begin
    if (qry_done_valid_i) begin
      owner_valid_q[qry_done_trk_i] <= qry_owner_valid_i;
      owner_q[qry_done_trk_i]       <= qry_owner_i;
      owner_dirty_q[qry_done_trk_i] <= qry_owner_dirty_i;
    end
  end

  // REBUILD CANDIDATE
  // The next rebuild replay is picked a cycle ahead, so the replay path only checks that its
  // tracker still asks. A tracker sent back by a victim race drops out and is picked again.
  // The lowest tracker is picked, and a candidate keeps its place until it is taken, so none
  // starves.
  trk_mask_t rbld_next;
  logic rbld_pend_q;
  logic rbld_ok;

  assign rbld_next = rebuild_req_i & ~trk_decode(rbld_pend_q, rbld_idx_q);
  assign rbld_ok   = rbld_pend_q && rebuild_req_i[rbld_idx_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rbld_pend_q <= 1'b0;
      rbld_idx_q  <= '0;
    end else if (!rbld_ok || rbld_take) begin
      rbld_pend_q <= |rbld_next;
      rbld_idx_q  <= trk_first(rbld_next);
    end
  end

  // REPLAY
  // Rebuild replays go first, then round robin over the trackers ready to replay.
  logic rpl_arb_valid;
  trk_mask_t rpl_gnt;
  trk_t rpl_idx;
  logic rpl_take;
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
      .advance_i(rpl_take && !rbld_ok),
      .valid_o  (rpl_arb_valid),
      .gnt_o    (rpl_gnt),
      .idx_o    (rpl_idx)
  );

  assign rpl_take   = (rbld_ok || rpl_arb_valid) && (!rpl_valid_q || rpl_ready_i);
  assign rbld_take  = rpl_take && rbld_ok;
  assign rpl_pick   = rbld_ok ? rbld_idx_q : rpl_idx;
  assign rpl_load_o = trk_decode(rpl_take, rpl_pick);

  always_comb begin
    rpl_d       = '0;
    rpl_d.kind  = OP_REQ;
    rpl_d.trk   = rpl_pick;
    rpl_d.op    = op_i[rpl_pick];
    rpl_d.agent = agent_i[rpl_pick];
    rpl_d.txn   = txn_i[rpl_pick];
    rpl_d.addr  = addr_i[rpl_pick];
    if (rbld_take) begin
      rpl_d.kind                = OP_REBUILD;
      rpl_d.rebuild_owner_valid = owner_valid_q[rbld_idx_q];
      rpl_d.rebuild_owner       = owner_q[rbld_idx_q];
      rpl_d.rebuild_owner_dirty = owner_dirty_q[rbld_idx_q];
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

  always_comb begin
    rpl_op_o = rpl_q;
    if (rpl_q.kind == OP_REBUILD) begin
      rpl_op_o.rebuild_holders = holders_rdata;
    end
  end

  assign rpl_valid_o = rpl_valid_q;

  // ASSERTIONS
  `WF_ASSERT(a_rpl_stable, rpl_valid_o && !rpl_ready_i |=> rpl_valid_o && $stable(rpl_op_o))
  `WF_ASSERT_NEVER(a_qry_no_ctx, qry_done_valid_i && !(|ctx_done))
  `WF_ASSERT_NEVER(a_ctx_free_idle, qry_take && ctx_busy_q[ctx_free_idx])
  `WF_ASSERT_NEVER(a_qry_addr, qry_take && qry_addr != addr_i[qry_idx])
  `WF_ASSERT_NEVER(a_rbld_read_write, rbld_take && qry_done_valid_i && rbld_idx_q == qry_done_trk_i)
  `WF_ASSERT_NEVER(a_rbld_not_waiting, rbld_take && qry_wait_i[rbld_idx_q])

  // Only a tracker waiting for its QUERY answers holds a context.
  for (genvar c = 0; c < NumCtx; c++) begin : g_ctx_assert
    `WF_ASSERT_NEVER(a_ctx_holder, ctx_busy_q[c] && !qry_wait_i[ctx_trk_q[c]])
  end

  logic unused;
  assign unused = ^rpl_gnt;

endmodule
