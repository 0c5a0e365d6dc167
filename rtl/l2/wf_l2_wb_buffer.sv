// Writeback buffer of the L2.
`include "wf_assert.svh"

module wf_l2_wb_buffer
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input logic wb_alloc_valid_i,
    input wb_alloc_t wb_alloc_i,
    input logic wb_update_valid_i,
    input wb_update_t wb_update_i,
    output wb_mask_t wb_valid_o,
    output line_addr_t [NumWb-1:0] wb_addr_o,
    output l2_state_e [NumWb-1:0] wb_state_o,
    output wb_mask_t wb_copy_busy_o,
    output wb_mask_t wb_poison_o,
    output wb_mask_t wb_free_o,
    output wb_mask_t putx_req_o,
    input wb_mask_t putx_sent_i,
    input logic wb_copy_done_valid_i,
    input wb_t wb_copy_done_i,
    output logic wbgo_valid_o,
    input logic wbgo_ready_i,
    output wbgo_send_t wbgo_o,
    input logic rsp_in_valid_i,
    input rsp_out_flit_t rsp_in_i,
    output logic wb_err_valid_o,
    output l2_err_evt_t wb_err_o
);

  assign wb_valid_o = '0;
  assign wb_addr_o = '0;
  assign wb_state_o = '{default: L2_I};
  assign wb_copy_busy_o = '0;
  assign wb_poison_o = '0;
  assign wb_free_o = '0;
  assign putx_req_o = '0;
  assign wbgo_valid_o = '0;
  assign wbgo_o = '0;
  assign wb_err_valid_o = '0;
  assign wb_err_o = '0;

endmodule
