// Snoop queue and RSP-out arbiter of the L2.
`include "wf_assert.svh"

module wf_l2_snoop
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input agent_t agent_id_i,
    output logic snp_issue_valid_o,
    input logic snp_issue_ready_i,
    output snp_issue_t snp_issue_o,
    input logic snp_res_valid_i,
    input snp_res_t snp_res_i,
    input logic cack_valid_i,
    output logic cack_ready_o,
    input home_tag_t cack_htag_i,
    input logic snp_valid_i,
    input snp_flit_t snp_i,
    output logic snp_crd_rtn_o,
    output logic rsp_out_valid_o,
    output rsp_in_flit_t rsp_out_o,
    output logic snp_err_valid_o,
    output l2_err_evt_t snp_err_o
);

  assign snp_issue_valid_o = '0;
  assign snp_issue_o = '0;
  assign cack_ready_o = '0;
  assign snp_crd_rtn_o = '0;
  assign rsp_out_valid_o = '0;
  assign rsp_out_o = '0;
  assign snp_err_valid_o = '0;
  assign snp_err_o = '0;

endmodule
