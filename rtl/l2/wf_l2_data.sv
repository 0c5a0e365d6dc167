// Data array and data path of the L2.
`include "wf_assert.svh"

module wf_l2_data
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input agent_t agent_id_i,
    output logic poison_issue_valid_o,
    input logic poison_issue_ready_i,
    output poison_issue_t poison_issue_o,
    input logic dop_valid_i,
    input dop_t dop_i,
    output logic [L2Banks-1:0] bank_ready_o,
    output logic wb_copy_done_valid_o,
    output wb_t wb_copy_done_o,
    input logic wbgo_valid_i,
    output logic wbgo_ready_o,
    input wbgo_send_t wbgo_i,
    input logic fbop_valid_i,
    output logic fbop_ready_o,
    input fbop_t fbop_i,
    input logic fb_wr_valid_i,
    input mshr_t fb_wr_mshr_i,
    input logic fb_wr_beat_i,
    input logic fb_wr_poison_i,
    input data_t fb_wr_data_i,
    output logic fb_free_valid_o,
    output mshr_t fb_free_o,
    output logic sd_rd_en_o,
    output core_id_t sd_rd_id_o,
    input data_t sd_rd_data_i,
    input strobe_t sd_rd_strobe_i,
    output logic dp_rsp_valid_o,
    output core_rsp_t dp_rsp_o,
    output logic dat_out_valid_o,
    output l2_dat_out_t dat_out_o,
    input logic dat_out_crd_i,
    output logic data_err_valid_o,
    output l2_err_evt_t data_err_o,
    input l2_inject_t inject_data_i,
    output logic inject_data_taken_o
);

  assign poison_issue_valid_o = '0;
  assign poison_issue_o = '0;
  assign bank_ready_o = '0;
  assign wb_copy_done_valid_o = '0;
  assign wb_copy_done_o = '0;
  assign wbgo_ready_o = '0;
  assign fbop_ready_o = '0;
  assign fb_free_valid_o = '0;
  assign fb_free_o = '0;
  assign sd_rd_en_o = '0;
  assign sd_rd_id_o = '0;
  assign dp_rsp_valid_o = '0;
  assign dp_rsp_o = '0;
  assign dat_out_valid_o = '0;
  assign dat_out_o = '0;
  assign data_err_valid_o = '0;
  assign data_err_o = '0;
  assign inject_data_taken_o = '0;

endmodule
