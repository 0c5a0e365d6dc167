// Hsiao SECDED decoder: corrects one flipped bit and flags two.
`include "wf_assert.svh"

module wf_secded_dec
  import wf_pkg::*;
  import wf_secded_pkg::*;
#(
    parameter  int unsigned Width  = 32,
    localparam int unsigned CheckW = secded_check_bits(Width),
    localparam int unsigned CodeW  = Width + CheckW
) (
    input  logic [ CodeW-1:0] code_i,
    output logic [ Width-1:0] data_o,
    output logic [CheckW-1:0] syndrome_o,
    output logic              ce_o,        // one bit corrected, data or check
    output logic              ue_o         // uncorrectable, data_o not trusted
);

  // COLUMNS
  function automatic logic [Width-1:0][CheckW-1:0] data_columns();
    logic [Width-1:0][CheckW-1:0] columns;
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      columns[bit_idx] = CheckW'(secded_column(CheckW, bit_idx));
    end
    return columns;
  endfunction

  localparam logic [Width-1:0][CheckW-1:0] Columns = data_columns();

  logic [ Width-1:0] data;
  logic [CheckW-1:0] check;
  // Only the check half of the re-encoded word is compared.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [ CodeW-1:0] recoded;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [ Width-1:0] flip;
  logic              check_flip;

  assign data  = code_i[Width-1:0];
  assign check = code_i[CodeW-1:Width];

  wf_secded_enc #(
      .Width(Width)
  ) u_recode (
      .data_i(data),
      .code_o(recoded)
  );

  assign syndrome_o = check ^ recoded[CodeW-1:Width];

  // LOCATE
  always_comb begin
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      flip[bit_idx] = (syndrome_o == Columns[bit_idx]);
    end
  end

  assign check_flip = (syndrome_o != '0) && ((syndrome_o & (syndrome_o - CheckW'(1))) == '0);
  assign data_o     = data ^ flip;
  assign ce_o       = (|flip) || check_flip;
  assign ue_o       = (|syndrome_o) && !ce_o;

  // ASSERTIONS
  // A correction must land on the one codeword at distance one. With a minimum distance of four,
  // this also keeps a double error from being corrected into another codeword.
`ifndef SYNTHESIS
  logic [CodeW-1:0] corrected_code;
  logic [CodeW-1:0] corrected_diff;

  wf_secded_enc #(
      .Width(Width)
  ) u_check_recode (
      .data_i(data_o),
      .code_o(corrected_code)
  );

  assign corrected_diff = corrected_code ^ code_i;
`endif

  `WF_ASSERT_COMB(CorrectedOrUncorrectable, !(ce_o && ue_o))
  `WF_ASSERT_COMB_IMPLIES(ErrorFlagged, syndrome_o != '0, ce_o || ue_o)
  `WF_ASSERT_COMB_IMPLIES(CleanPassesThrough, syndrome_o == '0, (data_o == data) && !ce_o && !ue_o)
  `WF_ASSERT_COMB_IMPLIES(
      CorrectionOneBitAway, ce_o,
      (corrected_diff != '0) && ((corrected_diff & (corrected_diff - CodeW'(1))) == '0))
  `WF_ASSERT_COMB(OneBitFlipped,
                  ((flip & (flip - Width'(1))) == '0) && !(check_flip && (flip != '0)))

endmodule
