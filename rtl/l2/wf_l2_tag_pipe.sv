// Tag pipeline of the L2.
`include "wf_assert.svh"

module wf_l2_tag_pipe
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    output logic init_done_o,
    input logic fatal_i,
    input logic core_issue_valid_i,
    output logic core_issue_ready_o,
    input core_issue_t core_issue_i,
    input logic snp_issue_valid_i,
    output logic snp_issue_ready_o,
    input snp_issue_t snp_issue_i,
    input logic fill_issue_valid_i,
    output logic fill_issue_ready_o,
    input fill_issue_t fill_issue_i,
    input logic poison_issue_valid_i,
    output logic poison_issue_ready_o,
    input poison_issue_t poison_issue_i,
    output logic core_res_valid_o,
    output core_res_t core_res_o,
    output logic snp_res_valid_o,
    output snp_res_t snp_res_o,
    output logic mshr_alloc_valid_o,
    output mshr_alloc_t mshr_alloc_o,
    output logic mshr_conv_valid_o,
    output mshr_t mshr_conv_o,
    output logic fill_installed_valid_o,
    output mshr_t fill_installed_o,
    output logic wb_alloc_valid_o,
    output wb_alloc_t wb_alloc_o,
    output logic wb_update_valid_o,
    output wb_update_t wb_update_o,
    output logic dop_valid_o,
    output dop_t dop_o,
    input logic [L2Banks-1:0] bank_ready_i,
    input mshr_mask_t mshr_valid_i,
    input line_addr_t [NumMshr-1:0] mshr_addr_i,
    input l2_way_t [NumMshr-1:0] mshr_way_i,
    input mshr_mask_t mshr_upg_i,
    input mshr_gen_t [NumMshr-1:0] mshr_next_gen_i,
    input mshr_mask_t mshr_held_i,
    input line_addr_t [NumMshr-1:0] mshr_held_addr_i,
    input wb_mask_t wb_valid_i,
    input line_addr_t [NumWb-1:0] wb_addr_i,
    input l2_state_e [NumWb-1:0] wb_state_i,
    input wb_mask_t wb_copy_busy_i,
    input wb_mask_t wb_poison_i,
    output logic tag_err_valid_o,
    output l2_err_evt_t tag_err_o,
    input l2_inject_t inject_tag_i,
    output logic inject_tag_taken_o
);

  assign init_done_o = '0;
  assign core_issue_ready_o = '0;
  assign snp_issue_ready_o = '0;
  assign fill_issue_ready_o = '0;
  assign poison_issue_ready_o = '0;
  assign core_res_valid_o = '0;
  assign core_res_o = '0;
  assign snp_res_valid_o = '0;
  assign snp_res_o = '0;
  assign mshr_alloc_valid_o = '0;
  assign mshr_alloc_o = '0;
  assign mshr_conv_valid_o = '0;
  assign mshr_conv_o = '0;
  assign fill_installed_valid_o = '0;
  assign fill_installed_o = '0;
  assign wb_alloc_valid_o = '0;
  assign wb_alloc_o = '0;
  assign wb_update_valid_o = '0;
  assign wb_update_o = '0;
  assign dop_valid_o = '0;
  assign dop_o = '0;
  assign tag_err_valid_o = '0;
  assign tag_err_o = '0;
  assign inject_tag_taken_o = '0;

endmodule
