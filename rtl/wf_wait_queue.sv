// Shared wait queue for requests to held lines, kept in arrival order with the oldest at entry 0.
`include "wf_assert.svh"

module wf_wait_queue
  import wf_pkg::*;
  import wf_cfg_pkg::*;
#(
    localparam int unsigned IdxW = $clog2(WaitDepth),
    localparam int unsigned CntW = $clog2(WaitDepth + 1)
) (
    input  logic                      clk_i,
    // The assertion macros sample rst_ni in disable iff, the logic resets asynchronously.
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                      push_i,
    input  req_flit_t                 push_req_i,
    input  logic                      remove_i,
    input  logic      [     IdxW-1:0] remove_idx_i,
    input  logic                      hold_i,
    input  logic      [     IdxW-1:0] hold_idx_i,
    input  set_t                      hold_set_i,
    input  way_t                      hold_way_i,
    input  logic                      hold_way_valid_i,
    output logic      [WaitDepth-1:0] valid_o,
    output logic      [WaitDepth-1:0] holding_o,
    output req_flit_t [WaitDepth-1:0] req_o,
    output set_t      [WaitDepth-1:0] set_o,
    output way_t      [WaitDepth-1:0] way_o,
    output logic      [WaitDepth-1:0] way_valid_o,
    output logic                      full_o
);

  logic [CntW-1:0] count_q;
  logic [CntW-1:0] count_kept;
  logic [WaitDepth-1:0] holding_q;
  logic [WaitDepth-1:0] holding_d;
  req_flit_t [WaitDepth-1:0] req_q;
  req_flit_t [WaitDepth-1:0] req_d;
  set_t [WaitDepth-1:0] set_q;
  set_t [WaitDepth-1:0] set_d;
  way_t [WaitDepth-1:0] way_q;
  way_t [WaitDepth-1:0] way_d;
  logic [WaitDepth-1:0] way_valid_q;
  logic [WaitDepth-1:0] way_valid_d;

  assign count_kept = count_q - CntW'(remove_i);
  assign full_o = count_q == CntW'(WaitDepth);
  assign holding_o = holding_q & valid_o;
  assign req_o = req_q;
  assign set_o = set_q;
  assign way_o = way_q;
  assign way_valid_o = way_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      valid_o[i] = CntW'(i) < count_q;
    end
  end

  // COLLAPSE, HOLD AND PUSH
  // Entries above a removed one shift down by one, so entry order stays arrival order.
  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      if (remove_i && IdxW'(i) >= remove_idx_i && i + 1 < WaitDepth) begin
        holding_d[i]   = holding_q[i+1];
        req_d[i]       = req_q[i+1];
        set_d[i]       = set_q[i+1];
        way_d[i]       = way_q[i+1];
        way_valid_d[i] = way_valid_q[i+1];
      end else begin
        holding_d[i]   = holding_q[i];
        req_d[i]       = req_q[i];
        set_d[i]       = set_q[i];
        way_d[i]       = way_q[i];
        way_valid_d[i] = way_valid_q[i];
      end

      if (hold_i && hold_idx_i == IdxW'(i)) begin
        holding_d[i]   = 1'b1;
        set_d[i]       = hold_set_i;
        way_d[i]       = hold_way_i;
        way_valid_d[i] = hold_way_valid_i;
      end

      if (push_i && count_kept == CntW'(i)) begin
        holding_d[i]   = 1'b0;
        req_d[i]       = push_req_i;
        set_d[i]       = local_set(line_local(push_req_i.addr));
        way_d[i]       = '0;
        way_valid_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      holding_q <= '0;
    end else begin
      count_q   <= count_kept + CntW'(push_i);
      holding_q <= holding_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q       <= req_d;
    set_q       <= set_d;
    way_q       <= way_d;
    way_valid_q <= way_valid_d;
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_overflow, push_i && full_o)
  `WF_ASSERT_NEVER(a_remove_empty, remove_i && !valid_o[remove_idx_i])
  `WF_ASSERT_NEVER(a_hold_empty, hold_i && !valid_o[hold_idx_i])
  `WF_ASSERT_NEVER(a_hold_and_remove, hold_i && remove_i)
  `WF_ASSERT_NEVER(a_hold_twice, hold_i && holding_q[hold_idx_i])

endmodule
