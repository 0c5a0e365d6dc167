// Saturating count of the recoveries started, for RCV_COUNT.
`include "wf_assert.svh"

module wf_rcv_count #(
    parameter int unsigned CountW = 32
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  logic              start_i,
    input  logic              clear_i,
    output logic [CountW-1:0] count_o
);

  // The start comes from deep logic in the snoop unit, so it is registered before the counter
  // adder. A clear loads a start held in that register, which the count does not show yet, to avoid
  // losing it.
  logic              start_q;
  logic [CountW-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_q <= 1'b0;
      count_q <= '0;
    end else begin
      start_q <= start_i;
      if (clear_i) begin
        count_q <= CountW'(start_q);
      end else if (start_q && (count_q != '1)) begin
        count_q <= count_q + CountW'(1'b1);
      end
    end
  end

  assign count_o = count_q;

  // ASSERTIONS
  // Every start reaches the count two cycles later. A clear takes away the count shown in its
  // cycle and nothing else, so a start of the cycle before it is counted after it.
`ifndef SYNTHESIS
  logic              start_seen_q;
  logic              start_seen_qq;
  logic              clear_seen_q;
  logic [CountW-1:0] count_expect_q;
  logic [  CountW:0] expect_sum;

  assign expect_sum = {1'b0, clear_i ? CountW'(0) : count_o} + (CountW + 1)'(start_seen_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      start_seen_q   <= 1'b0;
      start_seen_qq  <= 1'b0;
      clear_seen_q   <= 1'b0;
      count_expect_q <= '0;
    end else begin
      start_seen_q   <= start_i;
      start_seen_qq  <= start_seen_q;
      clear_seen_q   <= clear_i;
      count_expect_q <= expect_sum[CountW] ? '1 : expect_sum[CountW-1:0];
    end
  end

  `WF_ASSERT(RcvCounted_A, count_o == count_expect_q)
  `WF_ASSERT_IMPLIES(RcvCleared_A, clear_seen_q, count_o == CountW'(start_seen_qq))
  `WF_COVER(RcvMeetsClear_C, clear_i && start_seen_q)
`endif

endmodule
