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
  logic             avail_q;  // count_q is not zero
  logic [Width-1:0] count_up;
  logic [Width-1:0] count_down;
  logic [Width-1:0] count_spent;
  logic [Width-1:0] count_kept;

  // A spend arrives late in the cycle, so both sums are formed beforehand and it only selects one
  assign count_up    = count_q + Width'(1'b1);
  assign count_down  = count_q - Width'(1'b1);
  assign count_spent = inc_i ? count_q : count_down;
  assign count_kept  = inc_i ? count_up : count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
      avail_q <= 1'b0;
    end else begin
      count_q <= dec_i ? count_spent : count_kept;
      avail_q <= inc_i || (dec_i ? (count_q > Width'(1'b1)) : avail_q);
    end
  end

  assign avail_o = avail_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(CreditUnderflow_A, dec_i && (count_q == '0))
  `WF_ASSERT_NEVER(CreditOverflow_A, inc_i && !dec_i && (count_q == Width'(MaxCount)))
  `WF_ASSERT(CreditMax_A, 32'(count_q) <= MaxCount)
  `WF_ASSERT_KNOWN(CreditCountKnown_A, count_q)
  `WF_ASSERT_NEVER(AvailMatchesCount_A, avail_q != (count_q != '0))

endmodule
