// MSHR file of the L2.
`include "wf_assert.svh"

module wf_l2_mshr
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input agent_t agent_id_i,
    output logic fill_issue_valid_o,
    input logic fill_issue_ready_i,
    output fill_issue_t fill_issue_o,
    input logic mshr_alloc_valid_i,
    input mshr_alloc_t mshr_alloc_i,
    input logic mshr_conv_valid_i,
    input mshr_t mshr_conv_i,
    input logic fill_installed_valid_i,
    input mshr_t fill_installed_i,
    output mshr_mask_t mshr_valid_o,
    output line_addr_t [NumMshr-1:0] mshr_addr_o,
    output l2_way_t [NumMshr-1:0] mshr_way_o,
    output mshr_mask_t mshr_upg_o,
    output mshr_gen_t [NumMshr-1:0] mshr_next_gen_o,
    output mshr_mask_t mshr_held_o,
    output line_addr_t [NumMshr-1:0] mshr_held_addr_o,
    output mshr_mask_t mshr_free_o,
    input wb_mask_t wb_valid_i,
    input line_addr_t [NumWb-1:0] wb_addr_i,
    input wb_mask_t putx_req_i,
    output wb_mask_t putx_sent_o,
    output logic fill_ready_valid_o,
    output mshr_t fill_ready_mshr_o,
    output grant_e fill_ready_grant_o,
    output logic fill_ready_error_o,
    output logic fill_ready_upg_o,
    input logic fill_done_valid_i,
    input mshr_t fill_done_mshr_i,
    input logic fill_done_stored_i,
    output logic fb_wr_valid_o,
    output mshr_t fb_wr_mshr_o,
    output logic fb_wr_beat_o,
    output logic fb_wr_poison_o,
    output data_t fb_wr_data_o,
    input logic fb_free_valid_i,
    input mshr_t fb_free_i,
    output logic cack_valid_o,
    input logic cack_ready_i,
    output home_tag_t cack_htag_o,
    output logic req_valid_o,
    output req_flit_t req_o,
    input logic [NumReqClasses-1:0] req_crd_i,
    input logic rsp_in_valid_i,
    input rsp_out_flit_t rsp_in_i,
    input logic dat_in_valid_i,
    input l2_dat_in_t dat_in_i,
    output logic mshr_err_valid_o,
    output l2_err_evt_t mshr_err_o,
    input logic release_held_i
);

  assign fill_issue_valid_o = '0;
  assign fill_issue_o = '0;
  assign mshr_valid_o = '0;
  assign mshr_addr_o = '0;
  assign mshr_way_o = '0;
  assign mshr_upg_o = '0;
  assign mshr_next_gen_o = '0;
  assign mshr_held_o = '0;
  assign mshr_held_addr_o = '0;
  assign mshr_free_o = '0;
  assign putx_sent_o = '0;
  assign fill_ready_valid_o = '0;
  assign fill_ready_mshr_o = '0;
  assign fill_ready_grant_o = GRANT_I;
  assign fill_ready_error_o = '0;
  assign fill_ready_upg_o = '0;
  assign fb_wr_valid_o = '0;
  assign fb_wr_mshr_o = '0;
  assign fb_wr_beat_o = '0;
  assign fb_wr_poison_o = '0;
  assign fb_wr_data_o = '0;
  assign cack_valid_o = '0;
  assign cack_htag_o = '0;
  assign req_valid_o = '0;
  assign req_o = '0;
  assign mshr_err_valid_o = '0;
  assign mshr_err_o = '0;

endmodule
