// Core request table of the L2.
`include "wf_assert.svh"

module wf_l2_core_req
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input logic core_req_valid_i,
    output logic core_req_ready_o,
    input core_req_t core_req_i,
    output logic core_rsp_valid_o,
    output core_rsp_t core_rsp_o,
    output logic core_issue_valid_o,
    input logic core_issue_ready_i,
    output core_issue_t core_issue_o,
    input logic core_res_valid_i,
    input core_res_t core_res_i,
    input mshr_mask_t mshr_free_i,
    input wb_mask_t wb_free_i,
    input logic fill_ready_valid_i,
    input mshr_t fill_ready_mshr_i,
    input grant_e fill_ready_grant_i,
    input logic fill_ready_error_i,
    input logic fill_ready_upg_i,
    output logic fill_done_valid_o,
    output mshr_t fill_done_mshr_o,
    output logic fill_done_stored_o,
    output logic fbop_valid_o,
    input logic fbop_ready_i,
    output fbop_t fbop_o,
    input logic sd_rd_en_i,
    input core_id_t sd_rd_id_i,
    output data_t sd_rd_data_o,
    output strobe_t sd_rd_strobe_o,
    input logic dp_rsp_valid_i,
    input core_rsp_t dp_rsp_i
);

  assign core_req_ready_o = '0;
  assign core_rsp_valid_o = '0;
  assign core_rsp_o = '0;
  assign core_issue_valid_o = '0;
  assign core_issue_o = '0;
  assign fill_done_valid_o = '0;
  assign fill_done_mshr_o = '0;
  assign fill_done_stored_o = '0;
  assign fbop_valid_o = '0;
  assign fbop_o = '0;
  assign sd_rd_data_o = '0;
  assign sd_rd_strobe_o = '0;

endmodule
