// Release arbiter of the trackers and completion-wait entries, registered toward the hand-off.
`include "wf_assert.svh"

module wf_trk_release
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  logic      [NumHomeIdx-1:0] rel_req_i,
    input  logic      [NumHomeIdx-1:0] rel_fast_i,
    output logic      [NumHomeIdx-1:0] rel_load_o,
    output logic      [NumHomeIdx-1:0] rel_present_o,
    output logic                       rel_valid_o,
    output home_idx_t                  rel_idx_o
);

  // RELEASE WITH HAND-OFF
  // The chosen index is registered, so rel_valid_o reaches the ingress hand-off from a flop.
  // The grant is registered too, so the slot selects by the released index need no decode.
  logic rel_arb_valid;
  logic [NumHomeIdx-1:0] rel_gnt;
  home_idx_t rel_arb_idx;
  logic rel_valid_q;
  home_idx_t rel_idx_q;
  logic [NumHomeIdx-1:0] rel_present_q;

  assign rel_load_o = rel_gnt;

  wf_rr_arb #(
      .N(NumHomeIdx)
  ) u_rel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rel_req_i),
      .advance_i(1'b1),
      .valid_o  (rel_arb_valid),
      .gnt_o    (rel_gnt),
      .idx_o    (rel_arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_idx_q   <= '0;
    end else begin
      rel_valid_q <= rel_arb_valid;
      rel_idx_q   <= rel_arb_idx;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_present_q <= '0;
    end else begin
      rel_present_q <= rel_gnt;
    end
  end

  assign rel_present_o = rel_present_q;
  assign rel_valid_o   = rel_valid_q;
  assign rel_idx_o     = rel_idx_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_rel_twice, rel_valid_o && (rel_fast_i[rel_idx_o] || rel_req_i[rel_idx_o]))
  `WF_ASSERT_NEVER(a_rel_present,
                   rel_present_o != ({{(NumHomeIdx - 1) {1'b0}}, rel_valid_q} << rel_idx_q))

endmodule
