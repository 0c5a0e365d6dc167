// Round-robin arbiter with a registered priority mask and log-depth priority logic.
`include "wf_assert.svh"

module wf_rr_arb #(
    parameter  int unsigned N    = 4,
    localparam int unsigned IdxW = (N > 1) ? $clog2(N) : 1
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic [   N-1:0] req_i,
    input  logic            advance_i,  // grant used this cycle
    output logic            valid_o,
    output logic [   N-1:0] gnt_o,
    output logic [IdxW-1:0] idx_o
);

  // PREFIX OR
  // Bit i of the result is the OR of bits i..0, built in log2(N) levels.
  function automatic logic [N-1:0] prefix_or(logic [N-1:0] value);
    logic [N-1:0] acc;
    acc = value;
    for (int unsigned shift = 1; shift < N; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  function automatic logic [N-1:0] lowest(logic [N-1:0] value);
    return value & ~(prefix_or(value) << 1);
  endfunction

  logic [N-1:0] mask_q;  // requesters above the last grant
  logic [N-1:0] masked;
  logic [N-1:0] gnt;

  assign masked = req_i & mask_q;
  assign gnt = (|masked) ? lowest(masked) : lowest(req_i);
  assign valid_o = |req_i;
  assign gnt_o = gnt;

  // INDEX
  always_comb begin
    idx_o = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (gnt[i]) begin
        idx_o = idx_o | IdxW'(i);
      end
    end
  end

  // PRIORITY MASK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mask_q <= '0;
    end else if (advance_i && valid_o) begin
      mask_q <= prefix_or(gnt) << 1;
    end
  end

  // ASSERTIONS
  `WF_ASSERT(a_gnt_onehot, $countones(gnt_o) <= 1)
  `WF_ASSERT(a_gnt_in_req, (gnt_o & ~req_i) == '0)
  `WF_ASSERT(a_gnt_when_req, valid_o == (gnt_o != '0))
  `WF_ASSERT(a_mask_form, !mask_q[0] && prefix_or(mask_q) == mask_q)

endmodule
