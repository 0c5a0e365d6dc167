// Credit counter that starts empty after reset and counts credits granted by the far side.
`include "wf_assert.svh"

module wf_credit_counter #(
    parameter int unsigned Width = 8,
    parameter int unsigned MaxCount = (1 << Width) - 1
) (
    input  logic clk_i,
    input  logic rst_ni,
    input  logic inc_i,   // credit returned
    input  logic dec_i,   // credit spent, only while avail_o
    output logic avail_o
);

  logic [Width-1:0] count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (inc_i != dec_i) begin
      count_q <= inc_i ? count_q + Width'(1'b1) : count_q - Width'(1'b1);
    end
  end

  assign avail_o = (count_q != '0);

  // ASSERTIONS
  `WF_ASSERT_NEVER(CreditUnderflow_A, dec_i && (count_q == '0))
  `WF_ASSERT_NEVER(CreditOverflow_A, inc_i && !dec_i && (count_q == Width'(MaxCount)))
  `WF_ASSERT_KNOWN(CreditCountKnown_A, count_q)

endmodule
