// Reset synchronizer: asynchronous assertion, deassertion after two flops of clk_i.
`include "wf_assert.svh"

module wf_rst_sync (
  input  logic clk_i,
  input  logic rst_ni,
  output logic rst_no
);

  logic [1:0] sync_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sync_q <= '0;
    end else begin
      sync_q <= {sync_q[0], 1'b1};
    end
  end

  assign rst_no = sync_q[1];

  // ASSERTIONS
  `WF_ASSERT_NEVER(ReleaseInOrder, sync_q == 2'b10)
  `WF_ASSERT_KNOWN(ResetOutKnown, rst_no)

endmodule
