// One filter bank: tag, state and PLRU RAMs sharing one address and one enable.
`include "wf_assert.svh"

module wf_sf_bank
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    parameter int unsigned TagRowW   = 64,
    parameter int unsigned StateRowW = 64,
    parameter int unsigned PlruW     = 7
) (
    input  logic                 clk_i,
    input  logic                 en_i,
    input  logic                 we_i,
    input  logic [     RowW-1:0] row_i,
    input  logic [  TagRowW-1:0] tag_wdata_i,
    input  logic [StateRowW-1:0] state_wdata_i,
    input  logic [    PlruW-1:0] plru_wdata_i,
    output logic [  TagRowW-1:0] tag_rdata_o,
    output logic [StateRowW-1:0] state_rdata_o,
    output logic [    PlruW-1:0] plru_rdata_o
);

  wf_ram_1p #(
      .Depth(RowsPerBank),
      .Width(TagRowW)
  ) u_tag_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (row_i),
      .wdata_i(tag_wdata_i),
      .rdata_o(tag_rdata_o)
  );

  wf_ram_1p #(
      .Depth(RowsPerBank),
      .Width(StateRowW)
  ) u_state_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (row_i),
      .wdata_i(state_wdata_i),
      .rdata_o(state_rdata_o)
  );

  wf_ram_1p #(
      .Depth(RowsPerBank),
      .Width(PlruW)
  ) u_plru_ram (
      .clk_i  (clk_i),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (row_i),
      .wdata_i(plru_wdata_i),
      .rdata_o(plru_rdata_o)
  );

  // ASSERTIONS
  // The bank has no reset, so its checks start at the second clock edge.
`ifndef FORMAL
  `WF_ASSERT(AccessKnown, 1'b1 |=> !$isunknown(en_i ? {1'b1, we_i, row_i} : '0), clk_i, 1'b1)
  `WF_ASSERT(WriteNeedsEnable, 1'b1 |=> !we_i || en_i, clk_i, 1'b1)
`endif

endmodule
