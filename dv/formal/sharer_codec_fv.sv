// Proof harness: a sharer field under any sequence of adds, removes and encodes lists every agent it still holds.
`include "wf_assert.svh"

module wf_sharer_codec_fv
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input logic              clk_i,
    input logic        [1:0] step_i,
    input agent_t            agent_i,
    input agent_mask_t       mask_i
);

  localparam logic [1:0] StepAdd = 2'd1;
  localparam logic [1:0] StepRemove = 2'd2;
  localparam logic [1:0] StepEncode = 2'd3;

  // The field and the exact set of agents added or encoded and not removed since
  sharer_t     field_q = '0;
  agent_mask_t held_q = '0;

  sharer_t     added;
  sharer_t     removed;
  logic        listed_unused;
  agent_mask_t expanded;
  agent_mask_t broadcast_unused;
  sharer_t     encoded;
  agent_mask_t agent_bit;

  wf_sharer_codec u_codec (
      .sharers_i  (field_q),
      .agent_i    (agent_i),
      .mask_i     (mask_i),
      .add_o      (added),
      .remove_o   (removed),
      .listed_o   (listed_unused),
      .expand_o   (expanded),
      .broadcast_o(broadcast_unused),
      .encode_o   (encoded)
  );

  assign agent_bit = agent_mask_t'(1) << agent_i;

  always_ff @(posedge clk_i) begin
    unique case (step_i)
      StepAdd: begin
        field_q <= added;
        held_q  <= held_q | agent_bit;
      end
      StepRemove: begin
        field_q <= removed;
        held_q  <= held_q & ~agent_bit;
      end
      StepEncode: begin
        field_q <= encoded;
        held_q  <= mask_i;
      end
      default: ;
    endcase
  end

  `WF_ASSERT_COMB(HoldersListed, (held_q & ~expanded) == '0)

endmodule
