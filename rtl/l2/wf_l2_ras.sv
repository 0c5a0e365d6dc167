// Error capture, counters, injection and registers of the L2.
`include "wf_assert.svh"

module wf_l2_ras
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    output logic fatal_o,
    input logic tag_err_valid_i,
    input l2_err_evt_t tag_err_i,
    input logic data_err_valid_i,
    input l2_err_evt_t data_err_i,
    input logic mshr_err_valid_i,
    input l2_err_evt_t mshr_err_i,
    input logic wb_err_valid_i,
    input l2_err_evt_t wb_err_i,
    input logic snp_err_valid_i,
    input l2_err_evt_t snp_err_i,
    output l2_inject_t inject_tag_o,
    input logic inject_tag_taken_i,
    output l2_inject_t inject_data_o,
    input logic inject_data_taken_i,
    output logic release_held_o,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [ApbDataW-1:0] apb_pwdata_i,
    input logic [ApbDataW/8-1:0] apb_pstrb_i,
    input logic [2:0] apb_pprot_i,
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o,
    output logic irq_o
);

  assign fatal_o = '0;
  assign inject_tag_o = '0;
  assign inject_data_o = '0;
  assign release_held_o = '0;
  assign apb_prdata_o = '0;
  assign apb_pready_o = '0;
  assign apb_pslverr_o = '0;
  assign irq_o = '0;

endmodule
