// Filter row check: SECDED decode of every word, tag rebuild from parity, and the tag compare.
`include "wf_assert.svh"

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
    output way_mask_t                      hit_o,          // clean ways only
    output way_mask_t                      tag_clean_o,    // tag word read without error
    output way_mask_t                      ue_ways_o,      // tag or state word uncorrectable
    output lost_count_t                    lost_count_o,
    output logic                           fix_o,          // the row must be written back
    output logic                           err_valid_o,
    output err_class_e                     err_cls_o,
    output ecc_word_e                      err_word_o,
    output way_t                           err_way_o,
    output logic           [          7:0] err_syndrome_o
);


  sf_tag_word_t    [      SfWays-1:0]                  tag_dec;
  logic            [      SfWays-1:0][  TagCheckW-1:0] tag_syn;
  way_mask_t                                           tag_ce;
  way_mask_t                                           tag_ue;
  sf_state_word_t  [      SfWays-1:0]                  state_dec;
  logic            [      SfWays-1:0][StateCheckW-1:0] state_syn;
  way_mask_t                                           state_ce;
  way_mask_t                                           state_ue;
  sf_parity_word_t                                     parity_dec;
  logic            [ParityCheckW-1:0]                  parity_syn;
  logic                                                parity_ce;
  logic                                                parity_ue;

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
  // One unreadable tag word is the parity word XOR every other way's tag word, lost flag included.
  // Two of them, or one with an unreadable parity word, leave those ways LOST.
  logic         tag_ue_multi;
  logic         rebuild_ok;
  sf_tag_word_t rebuilt;

  assign tag_ue_multi = (tag_ue & (tag_ue - way_mask_t'(1))) != '0;
  assign rebuild_ok   = !tag_ue_multi && !parity_ue;

  always_comb begin
    rebuilt = parity_dec.tag_xor;
    for (int unsigned way = 0; way < SfWays; way++) begin
      if (!tag_ue[way]) begin
        rebuilt ^= tag_dec[way];
      end
    end
  end

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      tags_o[way] = tag_dec[way];
      if (tag_ue[way]) begin
        if (rebuild_ok) begin
          tags_o[way] = rebuilt;
        end else begin
          tags_o[way] = '{valid: 1'b1, lost: 1'b1, tag: '0};
        end
      end

      states_o[way] = state_dec[way];
      if (tags_o[way].lost || (state_ue[way] && tags_o[way].valid)) begin
        states_o[way] = '{state: SF_UNKNOWN, owner: '0, sharers: '0};
      end else if (state_ue[way]) begin
        states_o[way] = '0;
      end
    end
  end

  // LOST-LINE COUNT
  // A lost parity word forgets which lines the count stood for, so the set stays in broadcast.
  assign lost_count_o = parity_ue ? LostCountMax : parity_dec.lost_count;

  // RAW TAG COMPARE
  // The compare runs on the word as read, beside the syndrome. A way whose tag word has a
  // non-zero syndrome is compared after correction in the next stage.
  sf_tag_word_t [SfWays-1:0] tag_raw;

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      tag_raw[way] = tag_row_i[way*TagCodeW+:TagWordW];
      tag_clean_o[way] = (tag_syn[way] == '0);
      hit_o[way] = tag_clean_o[way] && tag_raw[way].valid && !tag_raw[way].lost &&
          (tag_raw[way].tag == tag_i);
    end
  end

  assign ue_ways_o = tag_ue | state_ue;
  assign fix_o = (tag_ce != '0) || (tag_ue != '0) || (state_ce != '0) || (state_ue != '0) ||
      parity_ce || parity_ue;

  // ERROR EVENT
  // Only one event per row is reported: uncorrectable before corrected, then tag, state and parity
  // words, lowest way first.
  // Lowest flagged way by a prefix OR, and its syndrome through the one-hot select
  function automatic way_mask_t way_lowest(way_mask_t mask);
    way_mask_t below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < SfWays; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  function automatic way_t way_index(way_mask_t onehot);
    way_t idx;
    idx = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      if (onehot[way]) begin
        idx = idx | way_t'(way);
      end
    end
    return idx;
  endfunction

  way_mask_t                   tag_ue_first;
  way_mask_t                   state_ue_first;
  way_mask_t                   tag_ce_first;
  way_mask_t                   state_ce_first;
  way_t                        tag_ue_way;
  way_t                        state_ue_way;
  way_t                        tag_ce_way;
  way_t                        state_ce_way;
  logic      [  TagCheckW-1:0] tag_ue_syn;
  logic      [StateCheckW-1:0] state_ue_syn;
  logic      [  TagCheckW-1:0] tag_ce_syn;
  logic      [StateCheckW-1:0] state_ce_syn;

  assign tag_ue_first   = way_lowest(tag_ue);
  assign state_ue_first = way_lowest(state_ue);
  assign tag_ce_first   = way_lowest(tag_ce);
  assign state_ce_first = way_lowest(state_ce);
  assign tag_ue_way     = way_index(tag_ue_first);
  assign state_ue_way   = way_index(state_ue_first);
  assign tag_ce_way     = way_index(tag_ce_first);
  assign state_ce_way   = way_index(state_ce_first);

  always_comb begin
    tag_ue_syn   = '0;
    state_ue_syn = '0;
    tag_ce_syn   = '0;
    state_ce_syn = '0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      tag_ue_syn |= tag_syn[way] & {TagCheckW{tag_ue_first[way]}};
      state_ue_syn |= state_syn[way] & {StateCheckW{state_ue_first[way]}};
      tag_ce_syn |= tag_syn[way] & {TagCheckW{tag_ce_first[way]}};
      state_ce_syn |= state_syn[way] & {StateCheckW{state_ce_first[way]}};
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
      err_syndrome_o = 8'(tag_ue_syn);
    end else if (state_ue != '0) begin
      err_cls_o      = ERR_SF_UE;
      err_word_o     = ECC_WORD_STATE;
      err_way_o      = state_ue_way;
      err_syndrome_o = 8'(state_ue_syn);
    end else if (parity_ue) begin
      err_cls_o      = ERR_SF_UE;
      err_word_o     = ECC_WORD_PARITY;
      err_syndrome_o = 8'(parity_syn);
    end else if (tag_ce != '0) begin
      err_way_o      = tag_ce_way;
      err_syndrome_o = 8'(tag_ce_syn);
    end else if (state_ce != '0) begin
      err_word_o     = ECC_WORD_STATE;
      err_way_o      = state_ce_way;
      err_syndrome_o = 8'(state_ce_syn);
    end else if (parity_ce) begin
      err_word_o     = ECC_WORD_PARITY;
      err_syndrome_o = 8'(parity_syn);
    end
  end

  // ASSERTIONS
  // Two clean ways never carry one valid tag, so at most one way hits.
  `WF_ASSERT_COMB(HitOnCleanTag, (hit_o & ~tag_clean_o) == '0)
  `WF_ASSERT_COMB(OneHitWay, (hit_o & (hit_o - way_mask_t'(1))) == '0)
  `WF_ASSERT_COMB_IMPLIES(CleanRowNeedsNoFix, !fix_o,
                          (ue_ways_o == '0) && (tag_clean_o == '1) && !err_valid_o)
  `WF_ASSERT_COMB_IMPLIES(ParityLossSaturates, parity_ue, lost_count_o == LostCountMax)
  `WF_ASSERT_COMB_IMPLIES(UncorrectableReported, (ue_ways_o != '0) || parity_ue,
                          err_valid_o && (err_cls_o == ERR_SF_UE))

  for (genvar way = 0; way < SfWays; way++) begin : g_check
    `WF_ASSERT_COMB_IMPLIES(HitWayMatches, hit_o[way],
                            tags_o[way].valid && !tags_o[way].lost && (tags_o[way].tag == tag_i))
    `WF_ASSERT_COMB_IMPLIES(LostWayUnknown, tags_o[way].valid && tags_o[way].lost,
                            states_o[way].state == SF_UNKNOWN)
  end

endmodule
