// Filter row check: SECDED decode of every word, tag rebuild from parity, and the tag compare.
module wf_sf_decode
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned TagCodeW    = TagWordW + TagCheckW,
    localparam int unsigned StateCodeW  = StateWordW + StateCheckW,
    localparam int unsigned ParityCodeW = ParityWordW + ParityCheckW,
    localparam int unsigned TagRowW     = SfWays * TagCodeW + ParityCodeW,
    localparam int unsigned StateRowW   = SfWays * StateCodeW
) (
    input  logic           [  TagRowW-1:0] tag_row_i,
    input  logic           [StateRowW-1:0] state_row_i,
    input  tag_t                           tag_i,
    output sf_tag_word_t   [   SfWays-1:0] tags_o,
    output sf_state_word_t [   SfWays-1:0] states_o,
    output way_mask_t                      hit_o,
    output way_mask_t                      ue_ways_o,      // tag or state word uncorrectable
    output logic                           fix_o,          // the row must be written back
    output logic                           err_valid_o,
    output err_class_e                     err_cls_o,
    output ecc_word_e                      err_word_o,
    output way_t                           err_way_o,
    output logic           [          7:0] err_syndrome_o
);

  typedef logic [ParityWordW-1:0] parity_word_t;

  sf_tag_word_t   [      SfWays-1:0]                  tag_dec;
  logic           [      SfWays-1:0][  TagCheckW-1:0] tag_syn;
  way_mask_t                                          tag_ce;
  way_mask_t                                          tag_ue;
  sf_state_word_t [      SfWays-1:0]                  state_dec;
  logic           [      SfWays-1:0][StateCheckW-1:0] state_syn;
  way_mask_t                                          state_ce;
  way_mask_t                                          state_ue;
  parity_word_t                                       parity_dec;
  logic           [ParityCheckW-1:0]                  parity_syn;
  logic                                               parity_ce;
  logic                                               parity_ue;

  // DECODE
  for (genvar way = 0; way < SfWays; way++) begin : g_way
    wf_secded_dec #(
        .Width(TagWordW)
    ) u_tag_dec (
        .code_i    (tag_row_i[way*TagCodeW+:TagCodeW]),
        .data_o    (tag_dec[way]),
        .syndrome_o(tag_syn[way]),
        .ce_o      (tag_ce[way]),
        .ue_o      (tag_ue[way])
    );

    wf_secded_dec #(
        .Width(StateWordW)
    ) u_state_dec (
        .code_i    (state_row_i[way*StateCodeW+:StateCodeW]),
        .data_o    (state_dec[way]),
        .syndrome_o(state_syn[way]),
        .ce_o      (state_ce[way]),
        .ue_o      (state_ue[way])
    );
  end

  wf_secded_dec #(
      .Width(ParityWordW)
  ) u_parity_dec (
      .code_i    (tag_row_i[SfWays*TagCodeW+:ParityCodeW]),
      .data_o    (parity_dec),
      .syndrome_o(parity_syn),
      .ce_o      (parity_ce),
      .ue_o      (parity_ue)
  );

  // TAG REBUILD
  // One lost tag word is the parity word XOR every other way's {valid, tag}. Two lost tags, or
  // one with a lost parity word, leave the ways LOST.
  logic         tag_ue_multi;
  logic         rebuild_ok;
  parity_word_t known_xor;
  parity_word_t rebuilt;

  assign tag_ue_multi = (tag_ue & (tag_ue - way_mask_t'(1))) != '0;
  assign rebuild_ok   = (tag_ue != '0) && !tag_ue_multi && !parity_ue;

  always_comb begin
    known_xor = parity_dec;
    for (int unsigned way = 0; way < SfWays; way++) begin
      if (!tag_ue[way]) begin
        known_xor ^= {tag_dec[way].valid, tag_dec[way].tag};
      end
    end
  end

  assign rebuilt = known_xor;

  // The parity word does not cover the lost flag, and a LOST way always stores state UNKNOWN.
  // A rebuilt tag whose state word is UNKNOWN or unreadable therefore comes back LOST.
  always_comb begin
    logic state_unknown;
    for (int unsigned way = 0; way < SfWays; way++) begin
      state_unknown = state_ue[way] || (state_dec[way].state == SF_UNKNOWN);
      tags_o[way]   = tag_dec[way];
      if (tag_ue[way]) begin
        if (rebuild_ok) begin
          tags_o[way].valid = rebuilt[TagW];
          tags_o[way].lost  = rebuilt[TagW] && state_unknown;
          tags_o[way].tag   = rebuilt[TagW-1:0];
        end else begin
          tags_o[way].valid = 1'b1;
          tags_o[way].lost  = 1'b1;
          tags_o[way].tag   = '0;
        end
      end

      states_o[way] = state_dec[way];
      if (tags_o[way].lost || (state_ue[way] && tags_o[way].valid)) begin
        states_o[way] = '{state: SF_UNKNOWN, owner: '0, sharers: '0};
      end else if (state_ue[way]) begin
        states_o[way] = '0;
      end

      hit_o[way] = tags_o[way].valid && !tags_o[way].lost && (tags_o[way].tag == tag_i);
    end
  end

  assign ue_ways_o = tag_ue | state_ue;
  assign fix_o = (tag_ce != '0) || (tag_ue != '0) || (state_ce != '0) || (state_ue != '0) ||
      parity_ce || parity_ue;

  // ERROR EVENT
  // Only one event per row is reported: uncorrectable before corrected, then tag, state and parity
  // words, lowest way first.
  way_t tag_ue_way;
  way_t state_ue_way;
  way_t tag_ce_way;
  way_t state_ce_way;

  always_comb begin
    tag_ue_way   = '0;
    state_ue_way = '0;
    tag_ce_way   = '0;
    state_ce_way = '0;
    for (int way = SfWays - 1; way >= 0; way--) begin
      if (tag_ue[way]) tag_ue_way = way_t'(way);
      if (state_ue[way]) state_ue_way = way_t'(way);
      if (tag_ce[way]) tag_ce_way = way_t'(way);
      if (state_ce[way]) state_ce_way = way_t'(way);
    end
  end

  always_comb begin
    err_valid_o    = fix_o;
    err_cls_o      = ERR_SF_CE;
    err_word_o     = ECC_WORD_TAG;
    err_way_o      = '0;
    err_syndrome_o = '0;
    if (tag_ue != '0) begin
      err_cls_o      = ERR_SF_UE;
      err_way_o      = tag_ue_way;
      err_syndrome_o = 8'(tag_syn[tag_ue_way]);
    end else if (state_ue != '0) begin
      err_cls_o      = ERR_SF_UE;
      err_word_o     = ECC_WORD_STATE;
      err_way_o      = state_ue_way;
      err_syndrome_o = 8'(state_syn[state_ue_way]);
    end else if (parity_ue) begin
      err_cls_o      = ERR_SF_UE;
      err_word_o     = ECC_WORD_PARITY;
      err_syndrome_o = 8'(parity_syn);
    end else if (tag_ce != '0) begin
      err_way_o      = tag_ce_way;
      err_syndrome_o = 8'(tag_syn[tag_ce_way]);
    end else if (state_ce != '0) begin
      err_word_o     = ECC_WORD_STATE;
      err_way_o      = state_ce_way;
      err_syndrome_o = 8'(state_syn[state_ce_way]);
    end else if (parity_ce) begin
      err_word_o     = ECC_WORD_PARITY;
      err_syndrome_o = 8'(parity_syn);
    end
  end

endmodule
