// Snoop timeouts: the agents still pending on an expired tracker are declared failed.
`include "wf_assert.svh"

module wf_snp_timeout
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_snp_pkg::*;
(
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,

    // TRACKERS
    input  trk_mask_t                expired_i,
    input  agent_mask_t [NumTrk-1:0] pending_i,
    input  local_addr_t [NumTrk-1:0] addr_i,
    input  agent_mask_t              failed_mask_i,
    output trk_mask_t                timeout_o,

    // FAILURES AND ERRORS
    output agent_mask_t agent_fail_o,
    output logic        err_valid_o,
    input  logic        err_ready_i,
    output err_evt_t    err_o
);

  // TIMEOUT WALK
  // One expired tracker at a time: its pending agents are copied and cleared, set in the failed
  // mask together, then logged one per cycle. The mask must show them before the tracker can
  // be released, because a late BINV beat of the owner would otherwise meet a new wait. The tracker is taken and read through its one-hot mask, and only the
  // error index is encoded.
  agent_mask_t exp_mask_q;
  trk_t        exp_trk_q;
  local_addr_t exp_addr_q;
  logic        exp_start;
  trk_mask_t   exp_first;
  trk_t        exp_trk;
  agent_mask_t exp_pending;
  local_addr_t exp_addr;
  agent_t      exp_agent;
  logic        exp_step;
  trk_mask_t   timeout_d;

  assign exp_start = (exp_mask_q == '0) && (expired_i != '0);
  assign exp_first = trk_lowest(expired_i);
  assign exp_trk   = trk_index(exp_first);
  assign exp_agent = agent_first(exp_mask_q);
  assign exp_step  = (exp_mask_q != '0) && err_ready_i;
  assign timeout_d = exp_start ? exp_first : '0;

  always_comb begin
    exp_pending = '0;
    exp_addr    = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      exp_pending = exp_pending | (pending_i[t] & {NumAgents{exp_first[t]}});
      exp_addr    = exp_addr | (addr_i[t] & {$bits(local_addr_t) {exp_first[t]}});
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      exp_mask_q <= '0;
      exp_trk_q <= '0;
      exp_addr_q <= '0;
      agent_fail_o <= '0;
    end else begin
      agent_fail_o <= exp_start ? exp_pending & ~failed_mask_i : '0;
      if (exp_step) begin
        exp_mask_q[exp_agent] <= 1'b0;
      end
      if (exp_start) begin
        exp_mask_q <= exp_pending & ~failed_mask_i;
        exp_trk_q  <= exp_trk;
        exp_addr_q <= exp_addr;
      end
    end
  end

  assign timeout_o = timeout_d;

  // ERROR EVENT
  always_comb begin
    err_o       = '0;
    err_o.cls   = ERR_TIMEOUT;
    err_o.agent = exp_agent;
    err_o.idx   = home_idx_t'(exp_trk_q);
    err_o.addr  = local_line(exp_addr_q, slice_id_i);
  end

  assign err_valid_o = exp_step;

  // ASSERTIONS
  `WF_ASSERT_NEVER(TimeoutNotOneHot_A, !$onehot0(timeout_d))
  `WF_ASSERT_NEVER(TimeoutNotExpired_A, (timeout_d & ~expired_i) != '0)
  `WF_ASSERT_KNOWN(AgentFailKnown_A, agent_fail_o)

endmodule
