// One tag bank of the L2, with the tag row RAM and the PLRU RAM of its sets.
`include "wf_assert.svh"

module wf_l2_tag_bank
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input  logic                    clk_i,
    input  logic                    row_en_i,
    input  logic                    row_we_i,
    input  l2_row_t                 row_addr_i,
    input  logic    [L2TagRowW-1:0] row_wdata_i,
    output logic    [L2TagRowW-1:0] row_rdata_o,
    input  logic                    plru_re_i,
    input  l2_row_t                 plru_raddr_i,
    output logic    [    PlruW-1:0] plru_rdata_o,
    input  logic                    plru_we_i,
    input  l2_row_t                 plru_waddr_i,
    input  logic    [    PlruW-1:0] plru_wdata_i
);

  wf_ram_1p #(
      .Depth(L2RowsPerBank),
      .Width(L2TagRowW)
  ) u_row_ram (
      .clk_i  (clk_i),
      .en_i   (row_en_i),
      .we_i   (row_we_i),
      .addr_i (row_addr_i),
      .wdata_i(row_wdata_i),
      .rdata_o(row_rdata_o)
  );

  wf_ram_1r1w #(
      .Depth(L2RowsPerBank),
      .Width(PlruW)
  ) u_plru_ram (
      .clk_i  (clk_i),
      .we_i   (plru_we_i),
      .waddr_i(plru_waddr_i),
      .wdata_i(plru_wdata_i),
      .re_i   (plru_re_i),
      .raddr_i(plru_raddr_i),
      .rdata_o(plru_rdata_o)
  );

  // ASSERTIONS
  // The bank has no reset, so its checks start at the second clock edge.
`ifndef FORMAL
  `WF_ASSERT(RowAccessKnown, 1'b1 |=> !$isunknown(row_en_i ? {1'b1, row_we_i, row_addr_i} : '0),
             clk_i, 1'b1)
  `WF_ASSERT(RowWriteNeedsEnable, 1'b1 |=> !row_we_i || row_en_i, clk_i, 1'b1)
  `WF_ASSERT(PlruReadNotWritten,
             1'b1 |=> !(plru_re_i && plru_we_i && (plru_raddr_i == plru_waddr_i)), clk_i, 1'b1)
`endif

endmodule
