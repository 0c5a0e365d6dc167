// One-read one-write RAM of Depth words of Width bits, tiled onto the ASAP7 register-file macros.
`include "wf_assert.svh"

module wf_ram_1r1w #(
  parameter int unsigned Depth = 64,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] waddr_i,
  input  logic [Width-1:0] wdata_i,
  input  logic             re_i,
  input  logic [AddrW-1:0] raddr_i,
  output logic [Width-1:0] rdata_o
);

  // MACRO SHAPE
  localparam int unsigned MacroDepth = (Depth <= 32) ? 32 : (Depth <= 64) ? 64 : 128;
  localparam int unsigned MacroWidth = (Depth <= 32) ? 46 : 64;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;

  logic [Cols*MacroWidth-1:0] wdata_pad;
  logic [Rows-1:0][Cols*MacroWidth-1:0] rdata_row;
  logic [MacroAddrW-1:0] macro_waddr;
  logic [MacroAddrW-1:0] macro_raddr;
  logic [RowSelW-1:0] wrow_sel;
  logic [RowSelW-1:0] rrow_sel;
  logic [RowSelW-1:0] rrow_sel_q;

  assign wdata_pad = {{(Cols * MacroWidth - Width) {1'b0}}, wdata_i};
  assign macro_waddr = MacroAddrW'(waddr_i);
  assign macro_raddr = MacroAddrW'(raddr_i);

  if (Rows > 1) begin : g_row_sel
    assign wrow_sel = waddr_i[AddrW-1:MacroAddrW];
    assign rrow_sel = raddr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign wrow_sel = '0;
    assign rrow_sel = '0;
  end

  always_ff @(posedge clk_i) begin
    if (re_i) begin
      rrow_sel_q <= rrow_sel;
    end
  end

  // TILES
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_we;
    logic row_re;
    assign row_we = we_i && (wrow_sel == RowSelW'(r));
    assign row_re = re_i && (rrow_sel == RowSelW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroDepth == 32) begin : g_32x46
        fakeregfile_32x46 u_macro (
          .wclk      (clk_i),
          .wen_in    (row_we),
          .waddr_in  (macro_waddr),
          .wdata_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in  ({MacroWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (macro_raddr),
          .rdata_out (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : g_64x64
        fakeregfile_64x64 u_macro (
          .wclk      (clk_i),
          .wen_in    (row_we),
          .waddr_in  (macro_waddr),
          .wdata_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in  ({MacroWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (macro_raddr),
          .rdata_out (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_128x64
        fakeregfile_128x64 u_macro (
          .wclk      (clk_i),
          .wen_in    (row_we),
          .waddr_in  (macro_waddr),
          .wdata_in  (wdata_pad[c*MacroWidth+:MacroWidth]),
          .wmask_in  ({MacroWidth{1'b1}}),
          .rclk      (clk_i),
          .ren_in    (row_re),
          .raddr_in  (macro_raddr),
          .rdata_out (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  assign rdata_o = rdata_row[rrow_sel_q][Width-1:0];

  // ASSERTIONS
  // The wrapper has no reset, so its checks start at the second clock edge. The register files
  // do not define the read data of a word written on the same edge, so a word is never read
  // while it is written.
`ifndef FORMAL
  `WF_ASSERT(WriteKnown, 1'b1 |=> !$isunknown(we_i ? {1'b1, waddr_i} : '0), clk_i, 1'b1)
  `WF_ASSERT(ReadKnown, 1'b1 |=> !$isunknown(re_i ? {1'b1, raddr_i} : '0), clk_i, 1'b1)
  `WF_ASSERT(ReadWrittenWord, 1'b1 |=> !(we_i && re_i && (waddr_i == raddr_i)), clk_i, 1'b1)
  `WF_ASSERT(WriteAddrInRange, 1'b1 |=> !we_i || (32'(waddr_i) < Depth), clk_i, 1'b1)
  `WF_ASSERT(ReadAddrInRange, 1'b1 |=> !re_i || (32'(raddr_i) < Depth), clk_i, 1'b1)
`endif

endmodule
