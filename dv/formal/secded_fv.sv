// Proof harness: SECDED round trip of every word width of the filter, clean and with one or two flipped bits.
`include "wf_assert.svh"

module wf_secded_fv
  import wf_pkg::*;
#(
    // Word widths of the tag, state and parity words of both builds
    parameter  int unsigned NumWidths          = 6,
    parameter  int unsigned Widths[NumWidths] = '{22, 28, 29, 32, 33, 37},
    localparam int unsigned MaxWidth           = 37
) (
    input logic [NumWidths-1:0][MaxWidth-1:0] data_i,
    input logic [NumWidths-1:0][         7:0] first_i,  // bit positions in the codeword
    input logic [NumWidths-1:0][         7:0] second_i
);

  // The proof reads the small build, whose widths must be in the list.
  function automatic bit listed(int unsigned width);
    for (int unsigned index = 0; index < NumWidths; index++) begin
      if (Widths[index] == width) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  if (!listed(TagWordW) || !listed(StateWordW) || !listed(ParityWordW)) begin : g_listed
    $error("wf_secded_fv: a word width of the build is not in the list");
  end

  for (genvar index = 0; index < NumWidths; index++) begin : g_width
    localparam int unsigned Width = Widths[index];
    localparam int unsigned CheckW = secded_check_bits(Width);
    localparam int unsigned CodeW = Width + CheckW;

    logic [ Width-1:0] data;
    logic [ CodeW-1:0] code;
    logic [ CodeW-1:0] first_bit;
    logic [ CodeW-1:0] second_bit;
    logic              first_ok;
    logic              pair_ok;
    logic [ Width-1:0] clean_data;
    logic [CheckW-1:0] clean_syndrome;
    logic              clean_ce;
    logic              clean_ue;
    logic [ Width-1:0] single_data;
    logic [CheckW-1:0] single_syndrome_unused;
    logic              single_ce;
    logic              single_ue;
    logic [ Width-1:0] double_data_unused;
    logic [CheckW-1:0] double_syndrome_unused;
    logic              double_ce;
    logic              double_ue;

    assign data       = data_i[index][Width-1:0];
    assign first_bit  = CodeW'(1) << first_i[index];
    assign second_bit = CodeW'(1) << second_i[index];
    assign first_ok   = 32'(first_i[index]) < CodeW;
    assign pair_ok    = first_ok && (32'(second_i[index]) < CodeW) && (first_i[index] != second_i[index]);

    wf_secded_enc #(
        .Width(Width)
    ) u_enc (
        .data_i(data),
        .code_o(code)
    );

    wf_secded_dec #(
        .Width(Width)
    ) u_clean (
        .code_i    (code),
        .data_o    (clean_data),
        .syndrome_o(clean_syndrome),
        .ce_o      (clean_ce),
        .ue_o      (clean_ue)
    );

    wf_secded_dec #(
        .Width(Width)
    ) u_single (
        .code_i    (code ^ first_bit),
        .data_o    (single_data),
        .syndrome_o(single_syndrome_unused),
        .ce_o      (single_ce),
        .ue_o      (single_ue)
    );

    wf_secded_dec #(
        .Width(Width)
    ) u_double (
        .code_i    (code ^ first_bit ^ second_bit),
        .data_o    (double_data_unused),
        .syndrome_o(double_syndrome_unused),
        .ce_o      (double_ce),
        .ue_o      (double_ue)
    );

    `WF_ASSERT_COMB(CleanUnchanged,
                    (clean_data == data) && (clean_syndrome == '0) && !clean_ce && !clean_ue)
    `WF_ASSERT_COMB_IMPLIES(SingleCorrected, first_ok, (single_data == data) && single_ce && !single_ue)
    `WF_ASSERT_COMB_IMPLIES(DoubleDetected, pair_ok, double_ue && !double_ce)
  end

endmodule
