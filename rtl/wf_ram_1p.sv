// One-port RAM of Depth words of Width bits, tiled onto the ASAP7 one-port macros.
`include "wf_assert.svh"

module wf_ram_1p #(
  parameter int unsigned Depth = 256,
  parameter int unsigned Width = 256,
  localparam int unsigned AddrW = $clog2(Depth)
) (
  input  logic             clk_i,
  input  logic             en_i,
  input  logic             we_i,
  input  logic [AddrW-1:0] addr_i,
  input  logic [Width-1:0] wdata_i,
  output logic [Width-1:0] rdata_o
);

  // MACRO SHAPE
  // Narrow words go to the 256x32 macro and shallow ones to 64x256; everything else uses 256x256.
  localparam int unsigned MacroDepth = (Width <= 32) ? 256 : (Depth <= 64) ? 64 : 256;
  localparam int unsigned MacroWidth = (Width <= 32) ? 32 : 256;
  localparam int unsigned MacroAddrW = $clog2(MacroDepth);
  localparam int unsigned Rows = (Depth + MacroDepth - 1) / MacroDepth;
  localparam int unsigned Cols = (Width + MacroWidth - 1) / MacroWidth;
  localparam int unsigned RowSelW = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned SelW = 64;  // read data bits behind one copy of the row select
  localparam int unsigned SelCopies = (Width + SelW - 1) / SelW;

  logic [Cols*MacroWidth-1:0] wdata_pad;
  logic [Rows-1:0][Cols*MacroWidth-1:0] rdata_row;
  logic [MacroAddrW-1:0] macro_addr;
  logic [RowSelW-1:0] row_sel;
  logic [Rows-1:0] rd_row;

  assign wdata_pad = {{(Cols * MacroWidth - Width) {1'b0}}, wdata_i};
  assign macro_addr = MacroAddrW'(addr_i);

  if (Rows > 1) begin : g_row_sel
    assign row_sel = addr_i[AddrW-1:MacroAddrW];
  end else begin : g_one_row
    assign row_sel = '0;
  end

  // TILES
  for (genvar r = 0; r < Rows; r++) begin : g_row
    logic row_en;
    assign row_en = en_i && (row_sel == RowSelW'(r));
    for (genvar c = 0; c < Cols; c++) begin : g_col
      if (MacroWidth == 32) begin : g_256x32
        fakeram7_256x32 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en),
          .we_in   (we_i),
          .addr_in (macro_addr),
          .wd_in   (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out  (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end else if (MacroDepth == 64) begin : g_64x256
        fakeram7_64x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en),
          .we_in   (we_i),
          .addr_in (macro_addr),
          .wd_in   (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out  (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end else begin : g_256x256
        fakeram7_256x256 u_macro (
          .clk     (clk_i),
          .ce_in   (row_en),
          .we_in   (we_i),
          .addr_in (macro_addr),
          .wd_in   (wdata_pad[c*MacroWidth+:MacroWidth]),
          .rd_out  (rdata_row[r][c*MacroWidth+:MacroWidth])
        );
      end
    end
  end

  // READ SELECT
  // The row read is registered one-hot, in one copy for every SelW bits of read data, and a
  // RAM that was not read gives zero, so that a reader can OR several RAMs without a select of
  // its own. The copies are kept apart, because synthesis joins equal registers, and a single
  // select would reach the whole word late, after the macros' clock-to-output time.
  for (genvar r = 0; r < Rows; r++) begin : g_rd_row
    assign rd_row[r] = en_i && !we_i && (row_sel == RowSelW'(r));
  end

  for (genvar copy = 0; copy < SelCopies; copy++) begin : g_rd_sel
    localparam int unsigned Lsb = copy * SelW;
    localparam int unsigned Bits = (Width - Lsb < SelW) ? Width - Lsb : SelW;

    (* keep *) logic [Rows-1:0] rd_sel_q;
    logic [Bits-1:0] rdata;

    always_ff @(posedge clk_i) begin
      rd_sel_q <= rd_row;
    end

    always_comb begin
      rdata = '0;
      for (int unsigned r = 0; r < Rows; r++) begin
        rdata |= rdata_row[r][Lsb+:Bits] & {Bits{rd_sel_q[r]}};
      end
    end

    assign rdata_o[Lsb+:Bits] = rdata;
  end

  // ASSERTIONS
  // The wrapper has no reset, so its checks start at the second clock edge, when the controls
  // come from flops that have seen the reset. The macro corrupts its whole array on an enabled
  // access with an unknown address or write enable.
`ifndef FORMAL
  `WF_ASSERT(AccessKnown, 1'b1 |=> !$isunknown(en_i ? {1'b1, we_i, addr_i} : '0), clk_i, 1'b1)
  `WF_ASSERT(WriteNeedsEnable, 1'b1 |=> !we_i || en_i, clk_i, 1'b1)
  `WF_ASSERT(AddrInRange, 1'b1 |=> !en_i || (32'(addr_i) < Depth), clk_i, 1'b1)
`endif

endmodule
