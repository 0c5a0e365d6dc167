// SECDED decode and tag compare of one tag row at T1.
`include "wf_assert.svh"

module wf_l2_tag_decode
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic [L2TagRowW-1:0] row_i,
    input l2_tag_t tag_i,
    output l2_tag_word_t [L2Ways-1:0] words_o,  // corrected
    output l2_way_mask_t hit_o,
    output l2_way_mask_t modified_o,  // hit ways in M
    output logic ce_o,
    output logic ue_o,
    output l2_way_t err_way_o,  // lowest uncorrectable way, else corrected
    output logic [L2TagCheckW-1:0] err_syndrome_o
);

  logic         [L2Ways-1:0][L2TagCheckW-1:0] syndrome;
  l2_way_mask_t                               ce_ways;
  l2_way_mask_t                               ue_ways;

  // DECODE
  for (genvar way = 0; way < L2Ways; way++) begin : g_way
    logic [L2TagWordW-1:0] data;

    wf_secded_dec #(
        .Width(L2TagWordW)
    ) u_dec (
        .code_i    (row_i[way*L2TagCodeW+:L2TagCodeW]),
        .data_o    (data),
        .syndrome_o(syndrome[way]),
        .ce_o      (ce_ways[way]),
        .ue_o      (ue_ways[way])
    );

    assign words_o[way]    = l2_tag_word_t'(data);
    assign hit_o[way]      = (words_o[way].state != L2_I) && (words_o[way].tag == tag_i);
    assign modified_o[way] = hit_o[way] && (words_o[way].state == L2_M);
  end

  assign ce_o = ce_ways != '0;
  assign ue_o = ue_ways != '0;

  // FIRST ERROR
  function automatic l2_way_mask_t way_lowest(l2_way_mask_t mask);
    l2_way_mask_t below;
    below = mask << 1;
    for (int unsigned shift = 1; shift < L2Ways; shift = shift * 2) begin
      below = below | (below << shift);
    end
    return mask & ~below;
  endfunction

  l2_way_mask_t                   first;
  logic         [L2TagCheckW-1:0] first_syndrome;

  assign first = way_lowest(ue_o ? ue_ways : ce_ways);

  always_comb begin
    err_way_o = '0;
    first_syndrome = '0;
    for (int unsigned way = 0; way < L2Ways; way++) begin
      if (first[way]) begin
        err_way_o = err_way_o | l2_way_t'(way);
      end
      first_syndrome |= syndrome[way] & {L2TagCheckW{first[way]}};
    end
  end

  assign err_syndrome_o = first_syndrome;

  // ASSERTIONS
  `WF_ASSERT_COMB(OneErrorWay, (first & (first - l2_way_mask_t'(1))) == '0)
  `WF_ASSERT_COMB(ErrorWayFound, (ce_o || ue_o) == (first != '0))

endmodule
