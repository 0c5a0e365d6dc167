// Row write data: parity word, SECDED encode and injection.
`include "wf_assert.svh"

module wf_sf_encode
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned TagCodeW    = TagWordW + TagCheckW,
    localparam int unsigned StateCodeW  = StateWordW + StateCheckW,
    localparam int unsigned ParityCodeW = ParityWordW + ParityCheckW,
    localparam int unsigned TagRowW     = SfWays * TagCodeW + ParityCodeW,
    localparam int unsigned StateRowW   = SfWays * StateCodeW
) (
    input  sf_tag_word_t   [   SfWays-1:0] tags_i,
    input  sf_state_word_t [   SfWays-1:0] states_i,
    input  lost_count_t                    lost_count_i,
    input  logic                           inj_i,
    input  ecc_word_e                      inj_word_i,
    input  logic                           inj_double_i,
    input  way_t                           inj_way_i,
    output logic           [  TagRowW-1:0] tag_row_o,
    output logic           [StateRowW-1:0] state_row_o
);

  // PARITY WORD
  sf_parity_word_t parity;

  always_comb begin
    parity.lost_count = lost_count_i;
    parity.tag_xor    = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      parity.tag_xor ^= tags_i[way];
    end
  end

  // ENCODE
  logic [  TagRowW-1:0] tag_clean;
  logic [StateRowW-1:0] state_clean;
  logic [   TagCodeW-1:0] tag_flip;
  logic [ StateCodeW-1:0] state_flip;
  logic [ParityCodeW-1:0] parity_flip;

  for (genvar way = 0; way < SfWays; way++) begin : g_way
    wf_secded_enc #(
        .Width(TagWordW)
    ) u_tag_enc (
        .data_i(tags_i[way]),
        .code_o(tag_clean[way*TagCodeW+:TagCodeW])
    );

    wf_secded_enc #(
        .Width(StateWordW)
    ) u_state_enc (
        .data_i(states_i[way]),
        .code_o(state_clean[way*StateCodeW+:StateCodeW])
    );
  end

  wf_secded_enc #(
      .Width(ParityWordW)
  ) u_parity_enc (
      .data_i(parity),
      .code_o(tag_clean[SfWays*TagCodeW+:ParityCodeW])
  );

  // INJECTION
  // Data bit 0 of the named word flips, and bit 1 as well for a double error. The pair mode flips
  // the tag words of the named way and of its neighbour, so a double error leaves both ways LOST.
  way_t pair_way;

  assign pair_way = inj_way_i ^ way_t'(1);

  assign tag_flip    = TagCodeW'({inj_double_i, 1'b1});
  assign state_flip  = StateCodeW'({inj_double_i, 1'b1});
  assign parity_flip = ParityCodeW'({inj_double_i, 1'b1});

  always_comb begin
    tag_row_o   = tag_clean;
    state_row_o = state_clean;
    if (inj_i) begin
      unique case (inj_word_i)
        ECC_WORD_TAG:    tag_row_o[inj_way_i*TagCodeW+:TagCodeW] ^= tag_flip;
        ECC_WORD_STATE:  state_row_o[inj_way_i*StateCodeW+:StateCodeW] ^= state_flip;
        ECC_WORD_PARITY: tag_row_o[SfWays*TagCodeW+:ParityCodeW] ^= parity_flip;
        default: begin
          tag_row_o[inj_way_i*TagCodeW+:TagCodeW] ^= tag_flip;
          tag_row_o[pair_way*TagCodeW+:TagCodeW] ^= tag_flip;
        end
      endcase
    end
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  int unsigned flips;
  int unsigned flips_expected;

  assign flips = $countones(tag_row_o ^ tag_clean) + $countones(state_row_o ^ state_clean);
  assign flips_expected = (inj_double_i ? 2 : 1) * ((inj_word_i == ECC_WORD_PAIR) ? 2 : 1);
`endif

  `WF_ASSERT_COMB_IMPLIES(CleanWithoutInjection, !inj_i, flips == 0)
  `WF_ASSERT_COMB_IMPLIES(InjectionFlipCount, inj_i, flips == flips_expected)

endmodule
