// Lost-event flags and counter, from the events that the merging units could not hold.
`include "wf_assert.svh"

module wf_err_lost
  import wf_pkg::*;
#(
    parameter  int unsigned CountW   = 32,
    localparam int unsigned LostSumW = $clog2(2 * NumErrClasses + 1)
) (
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  logic [NumErrClasses-1:0] snoop_lost_i,
    input  logic [NumErrClasses-1:0] mem_lost_i,
    input  logic                     clear_i,
    output logic [NumErrClasses-1:0] lost_o,        // classes lost in the last cycle
    output logic [       CountW-1:0] count_o
);

  // Both inputs come from deep logic in their units, so they are registered before they reach
  // the overflow bits and the counter adder. The clear is delayed by the same cycle, so an event
  // is still counted after a clear of its own cycle.
  logic [NumErrClasses-1:0] snoop_lost_q;
  logic [NumErrClasses-1:0] mem_lost_q;
  logic                     clear_q;
  logic [     LostSumW-1:0] lost_sum;
  logic [       CountW-1:0] count_q;
  logic [       CountW-1:0] count_base;
  logic [         CountW:0] count_next;

  always_comb begin
    lost_sum = '0;
    for (int unsigned c = 0; c < NumErrClasses; c++) begin
      lost_sum = lost_sum + LostSumW'(snoop_lost_q[c]) + LostSumW'(mem_lost_q[c]);
    end
  end

  assign count_base = clear_q ? '0 : count_q;
  assign count_next = {1'b0, count_base} + (CountW + 1)'(lost_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_lost_q <= '0;
      mem_lost_q   <= '0;
      clear_q      <= 1'b0;
      count_q      <= '0;
    end else begin
      snoop_lost_q <= snoop_lost_i;
      mem_lost_q   <= mem_lost_i;
      clear_q      <= clear_i;
      count_q      <= count_next[CountW] ? '1 : count_next[CountW-1:0];
    end
  end

  assign lost_o  = snoop_lost_q | mem_lost_q;
  assign count_o = count_base;

  // ASSERTIONS
  // Every lost flag reaches lost_o a cycle later and the count a cycle after that. A clear in
  // the cycle between drops the flags of the cycle before it from the count, because the input
  // register delays them by one cycle more than the clear.
`ifndef SYNTHESIS
  logic [NumErrClasses-1:0] lost_seen_q;
  logic [     LostSumW-1:0] lost_now;
  logic [       CountW-1:0] count_expect_q;
  logic [         CountW:0] expect_sum;
  logic                     clear_seen_q;

  always_comb begin
    lost_now = '0;
    for (int unsigned c = 0; c < NumErrClasses; c++) begin
      lost_now = lost_now + LostSumW'(snoop_lost_q[c]) + LostSumW'(mem_lost_q[c]);
    end
  end

  assign expect_sum = {1'b0, count_o} + (CountW + 1)'(lost_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_seen_q    <= '0;
      count_expect_q <= '0;
      clear_seen_q   <= 1'b0;
    end else begin
      lost_seen_q    <= snoop_lost_i | mem_lost_i;
      count_expect_q <= expect_sum[CountW] ? '1 : expect_sum[CountW-1:0];
      clear_seen_q   <= clear_i;
    end
  end

  `WF_ASSERT(LostFlagged_A, lost_o == lost_seen_q)
  `WF_ASSERT_IMPLIES(LostCounted_A, !clear_seen_q, count_o == count_expect_q)
  `WF_ASSERT_IMPLIES(LostCleared_A, clear_seen_q, count_o == '0)
  `WF_COVER(LostClearGap_C, clear_i && lost_now != '0)
`endif

endmodule
