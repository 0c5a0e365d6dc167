// Hsiao SECDED encoder, codeword laid out as {check, data}.
`include "wf_assert.svh"

module wf_secded_enc
  import wf_pkg::*;
  import wf_secded_pkg::*;
#(
    parameter  int unsigned Width  = 32,
    localparam int unsigned CheckW = secded_check_bits(Width),
    localparam int unsigned CodeW  = Width + CheckW
) (
    input  logic [Width-1:0] data_i,
    output logic [CodeW-1:0] code_o
);

  // CHECK ROWS
  function automatic logic [CheckW-1:0][Width-1:0] check_rows();
    logic [CheckW-1:0][Width-1:0] rows;
    logic [MaxCheckW-1:0] column;
    rows = '0;
    for (int unsigned bit_idx = 0; bit_idx < Width; bit_idx++) begin
      column = secded_column(CheckW, bit_idx);
      for (int unsigned check = 0; check < CheckW; check++) begin
        rows[check][bit_idx] = column[check];
      end
    end
    return rows;
  endfunction

  localparam logic [CheckW-1:0][Width-1:0] CheckRows = check_rows();

  logic [CheckW-1:0] check;

  always_comb begin
    for (int unsigned row = 0; row < CheckW; row++) begin
      check[row] = ^(data_i & CheckRows[row]);
    end
  end

  assign code_o = {check, data_i};

  // ELABORATION CHECKS
  if (secded_capacity(CheckW) < Width) begin : g_too_wide
    $error("wf_secded_enc: %0d check bits cannot cover %0d data bits", CheckW, Width);
  end
  if (CheckW > MaxCheckW) begin : g_check_wide
    $error("wf_secded_enc: more than %0d check bits", MaxCheckW);
  end

  // ASSERTIONS
  // Every column has odd weight, so the check bits repeat the parity of the data bits.
  `WF_ASSERT_COMB(CodeCarriesData, code_o[Width-1:0] == data_i)
  `WF_ASSERT_COMB(CodeParityEven, ^code_o == 1'b0)

endmodule
