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
  // the overflow bits and the counter adder. A clear loads the flags held in that register, which
  // the count does not show yet, to avoid losing them.
  logic [NumErrClasses-1:0] snoop_lost_q;
  logic [NumErrClasses-1:0] mem_lost_q;
  logic [     LostSumW-1:0] lost_sum;
  logic [       CountW-1:0] count_q;
  logic [         CountW:0] count_next;

  always_comb begin
    lost_sum = '0;
    for (int unsigned c = 0; c < NumErrClasses; c++) begin
      lost_sum = lost_sum + LostSumW'(snoop_lost_q[c]) + LostSumW'(mem_lost_q[c]);
    end
  end

  assign count_next = {1'b0, count_q} + (CountW + 1)'(lost_sum);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_lost_q <= '0;
      mem_lost_q   <= '0;
      count_q      <= '0;
    end else begin
      snoop_lost_q <= snoop_lost_i;
      mem_lost_q   <= mem_lost_i;
      if (clear_i) begin
        count_q <= CountW'(lost_sum);
      end else begin
        count_q <= count_next[CountW] ? '1 : count_next[CountW-1:0];
      end
    end
  end

  assign lost_o  = snoop_lost_q | mem_lost_q;
  assign count_o = count_q;

  // ASSERTIONS
  // Every lost flag reaches lost_o a cycle later and the count a cycle after that. A clear takes
  // away the count shown in its cycle and nothing else, so the flags on lost_o in that cycle are
  // counted after it.
`ifndef SYNTHESIS
  logic [NumErrClasses-1:0] lost_seen_q;
  logic [     LostSumW-1:0] lost_now;
  logic [     LostSumW-1:0] lost_now_q;
  logic [       CountW-1:0] count_expect_q;
  logic [         CountW:0] expect_sum;
  logic                     clear_seen_q;

  always_comb begin
    lost_now = '0;
    for (int unsigned c = 0; c < NumErrClasses; c++) begin
      lost_now = lost_now + LostSumW'(snoop_lost_q[c]) + LostSumW'(mem_lost_q[c]);
    end
  end

  assign expect_sum = {1'b0, clear_i ? CountW'(0) : count_o} + (CountW + 1)'(lost_now);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_seen_q    <= '0;
      lost_now_q     <= '0;
      count_expect_q <= '0;
      clear_seen_q   <= 1'b0;
    end else begin
      lost_seen_q    <= snoop_lost_i | mem_lost_i;
      lost_now_q     <= lost_now;
      count_expect_q <= expect_sum[CountW] ? '1 : expect_sum[CountW-1:0];
      clear_seen_q   <= clear_i;
    end
  end

  `WF_ASSERT(LostFlagged_A, lost_o == lost_seen_q)
  `WF_ASSERT(LostCounted_A, count_o == count_expect_q)
  `WF_ASSERT_IMPLIES(LostCleared_A, clear_seen_q, count_o == CountW'(lost_now_q))
  `WF_COVER(LostMeetsClear_C, clear_i && lost_now != '0)
`endif

endmodule
