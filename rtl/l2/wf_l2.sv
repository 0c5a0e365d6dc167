// Private L2 of one core: 1 MB, 16 ways, MOESI agent of the Wedgefield fabric.
`include "wf_assert.svh"

module wf_l2
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input agent_t agent_id_i,
    input logic core_req_valid_i,
    output logic core_req_ready_o,
    input core_req_t core_req_i,
    output logic core_rsp_valid_o,
    output core_rsp_t core_rsp_o,
    output logic req_valid_o,
    output req_flit_t req_o,
    input logic [NumReqClasses-1:0] req_crd_i,
    input logic snp_valid_i,
    input snp_flit_t snp_i,
    output logic snp_crd_rtn_o,
    output logic rsp_out_valid_o,
    output rsp_in_flit_t rsp_out_o,
    output slice_id_t rsp_out_slice_o,
    input logic rsp_in_valid_i,
    input rsp_out_flit_t rsp_in_i,
    output logic dat_out_valid_o,
    output l2_dat_out_t dat_out_o,
    output slice_id_t dat_out_slice_o,
    input logic dat_out_crd_i,
    input logic dat_in_valid_i,
    input l2_dat_in_t dat_in_i,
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

  logic rst_n;

  logic init_done;
  logic fatal;
  logic core_issue_valid;
  logic core_issue_ready;
  core_issue_t core_issue;
  logic snp_issue_valid;
  logic snp_issue_ready;
  snp_issue_t snp_issue;
  logic fill_issue_valid;
  logic fill_issue_ready;
  fill_issue_t fill_issue;
  logic poison_issue_valid;
  logic poison_issue_ready;
  poison_issue_t poison_issue;
  logic core_res_valid;
  core_res_t core_res;
  logic snp_res_valid;
  snp_res_t snp_res;
  logic mshr_alloc_valid;
  mshr_alloc_t mshr_alloc;
  logic mshr_conv_valid;
  mshr_t mshr_conv;
  logic fill_installed_valid;
  mshr_t fill_installed;
  logic wb_alloc_valid;
  wb_alloc_t wb_alloc;
  logic wb_update_valid;
  wb_update_t wb_update;
  logic dop_valid;
  dop_t dop;
  logic [L2Banks-1:0] bank_ready;
  mshr_mask_t mshr_valid;
  line_addr_t [NumMshr-1:0] mshr_addr;
  l2_way_t [NumMshr-1:0] mshr_way;
  mshr_mask_t mshr_upg;
  mshr_gen_t [NumMshr-1:0] mshr_next_gen;
  mshr_mask_t mshr_held;
  line_addr_t [NumMshr-1:0] mshr_held_addr;
  mshr_mask_t mshr_free;
  wb_mask_t wb_valid;
  line_addr_t [NumWb-1:0] wb_addr;
  l2_state_e [NumWb-1:0] wb_state;
  wb_mask_t wb_copy_busy;
  wb_mask_t wb_poison;
  logic wb_avail;
  wb_t wb_avail_idx;
  wb_mask_t wb_free;
  wb_mask_t putx_req;
  wb_mask_t putx_sent;
  logic wb_copy_done_valid;
  wb_t wb_copy_done;
  logic wb_read_done_valid;
  wb_t wb_read_done;
  logic wbgo_valid;
  logic wbgo_ready;
  wbgo_send_t wbgo;
  logic fill_ready_valid;
  mshr_t fill_ready_mshr;
  grant_e fill_ready_grant;
  logic fill_ready_error;
  logic fill_ready_upg;
  logic fill_done_valid;
  mshr_t fill_done_mshr;
  logic fill_done_stored;
  logic fbop_valid;
  logic fbop_ready;
  fbop_t fbop;
  logic fb_wr_valid;
  mshr_t fb_wr_mshr;
  logic fb_wr_beat;
  logic fb_wr_poison;
  data_t fb_wr_data;
  logic fb_free_valid;
  mshr_t fb_free;
  logic sd_rd_en;
  core_id_t sd_rd_id;
  data_t sd_rd_data;
  strobe_t sd_rd_strobe;
  logic dp_rsp_valid;
  core_rsp_t dp_rsp;
  logic cack_valid;
  logic cack_ready;
  home_tag_t cack_htag;
  slice_id_t cack_slice;
  logic tag_err_valid;
  l2_err_evt_t tag_err;
  logic data_err_valid;
  l2_err_evt_t data_err;
  logic mshr_err_valid;
  l2_err_evt_t mshr_err;
  logic wb_err_valid;
  l2_err_evt_t wb_err;
  logic snp_err_valid;
  l2_err_evt_t snp_err;
  l2_inject_t inject_tag;
  logic inject_tag_taken;
  l2_inject_t inject_data;
  logic inject_data_taken;
  logic release_held;

  // RESET
  wf_rst_sync u_rst_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_n)
  );

  wf_l2_core_req u_core_req (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_i(fatal),
      .core_req_valid_i(core_req_valid_i),
      .core_req_ready_o(core_req_ready_o),
      .core_req_i(core_req_i),
      .core_rsp_valid_o(core_rsp_valid_o),
      .core_rsp_o(core_rsp_o),
      .core_issue_valid_o(core_issue_valid),
      .core_issue_ready_i(core_issue_ready),
      .core_issue_o(core_issue),
      .core_res_valid_i(core_res_valid),
      .core_res_i(core_res),
      .mshr_alloc_valid_i(mshr_alloc_valid),
      .mshr_alloc_mshr_i(mshr_alloc.mshr),
      .mshr_free_i(mshr_free),
      .wb_free_i(wb_free),
      .fill_ready_valid_i(fill_ready_valid),
      .fill_ready_mshr_i(fill_ready_mshr),
      .fill_ready_grant_i(fill_ready_grant),
      .fill_ready_error_i(fill_ready_error),
      .fill_ready_upg_i(fill_ready_upg),
      .fill_done_valid_o(fill_done_valid),
      .fill_done_mshr_o(fill_done_mshr),
      .fill_done_stored_o(fill_done_stored),
      .fbop_valid_o(fbop_valid),
      .fbop_ready_i(fbop_ready),
      .fbop_o(fbop),
      .sd_rd_en_i(sd_rd_en),
      .sd_rd_id_i(sd_rd_id),
      .sd_rd_data_o(sd_rd_data),
      .sd_rd_strobe_o(sd_rd_strobe),
      .dp_rsp_valid_i(dp_rsp_valid),
      .dp_rsp_i(dp_rsp)
  );

  wf_l2_tag_pipe u_tag_pipe (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_o(init_done),
      .fatal_i(fatal),
      .core_issue_valid_i(core_issue_valid),
      .core_issue_ready_o(core_issue_ready),
      .core_issue_i(core_issue),
      .snp_issue_valid_i(snp_issue_valid),
      .snp_issue_ready_o(snp_issue_ready),
      .snp_issue_i(snp_issue),
      .fill_issue_valid_i(fill_issue_valid),
      .fill_issue_ready_o(fill_issue_ready),
      .fill_issue_i(fill_issue),
      .poison_issue_valid_i(poison_issue_valid),
      .poison_issue_ready_o(poison_issue_ready),
      .poison_issue_i(poison_issue),
      .core_res_valid_o(core_res_valid),
      .core_res_o(core_res),
      .snp_res_valid_o(snp_res_valid),
      .snp_res_o(snp_res),
      .mshr_alloc_valid_o(mshr_alloc_valid),
      .mshr_alloc_o(mshr_alloc),
      .mshr_conv_valid_o(mshr_conv_valid),
      .mshr_conv_o(mshr_conv),
      .fill_installed_valid_o(fill_installed_valid),
      .fill_installed_o(fill_installed),
      .wb_alloc_valid_o(wb_alloc_valid),
      .wb_alloc_o(wb_alloc),
      .wb_update_valid_o(wb_update_valid),
      .wb_update_o(wb_update),
      .dop_valid_o(dop_valid),
      .dop_o(dop),
      .bank_ready_i(bank_ready),
      .mshr_valid_i(mshr_valid),
      .mshr_addr_i(mshr_addr),
      .mshr_way_i(mshr_way),
      .mshr_upg_i(mshr_upg),
      .mshr_next_gen_i(mshr_next_gen),
      .mshr_held_i(mshr_held),
      .mshr_held_addr_i(mshr_held_addr),
      .wb_valid_i(wb_valid),
      .wb_addr_i(wb_addr),
      .wb_state_i(wb_state),
      .wb_copy_busy_i(wb_copy_busy),
      .wb_poison_i(wb_poison),
      .wb_avail_i(wb_avail),
      .wb_avail_idx_i(wb_avail_idx),
      .tag_err_valid_o(tag_err_valid),
      .tag_err_o(tag_err),
      .inject_tag_i(inject_tag),
      .inject_tag_taken_o(inject_tag_taken)
  );

  wf_l2_mshr u_mshr (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_i(fatal),
      .agent_id_i(agent_id_i),
      .fill_issue_valid_o(fill_issue_valid),
      .fill_issue_ready_i(fill_issue_ready),
      .fill_issue_o(fill_issue),
      .mshr_alloc_valid_i(mshr_alloc_valid),
      .mshr_alloc_i(mshr_alloc),
      .mshr_conv_valid_i(mshr_conv_valid),
      .mshr_conv_i(mshr_conv),
      .fill_installed_valid_i(fill_installed_valid),
      .fill_installed_i(fill_installed),
      .mshr_valid_o(mshr_valid),
      .mshr_addr_o(mshr_addr),
      .mshr_way_o(mshr_way),
      .mshr_upg_o(mshr_upg),
      .mshr_next_gen_o(mshr_next_gen),
      .mshr_held_o(mshr_held),
      .mshr_held_addr_o(mshr_held_addr),
      .mshr_free_o(mshr_free),
      .wb_valid_i(wb_valid),
      .wb_addr_i(wb_addr),
      .putx_req_i(putx_req),
      .putx_sent_o(putx_sent),
      .fill_ready_valid_o(fill_ready_valid),
      .fill_ready_mshr_o(fill_ready_mshr),
      .fill_ready_grant_o(fill_ready_grant),
      .fill_ready_error_o(fill_ready_error),
      .fill_ready_upg_o(fill_ready_upg),
      .fill_done_valid_i(fill_done_valid),
      .fill_done_mshr_i(fill_done_mshr),
      .fill_done_stored_i(fill_done_stored),
      .fb_wr_valid_o(fb_wr_valid),
      .fb_wr_mshr_o(fb_wr_mshr),
      .fb_wr_beat_o(fb_wr_beat),
      .fb_wr_poison_o(fb_wr_poison),
      .fb_wr_data_o(fb_wr_data),
      .fb_free_valid_i(fb_free_valid),
      .fb_free_i(fb_free),
      .cack_valid_o(cack_valid),
      .cack_ready_i(cack_ready),
      .cack_htag_o(cack_htag),
      .cack_slice_o(cack_slice),
      .req_valid_o(req_valid_o),
      .req_o(req_o),
      .req_crd_i(req_crd_i),
      .rsp_in_valid_i(rsp_in_valid_i),
      .rsp_in_i(rsp_in_i),
      .dat_in_valid_i(dat_in_valid_i),
      .dat_in_i(dat_in_i),
      .mshr_err_valid_o(mshr_err_valid),
      .mshr_err_o(mshr_err),
      .release_held_i(release_held)
  );

  wf_l2_wb_buffer u_wb (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_i(fatal),
      .wb_alloc_valid_i(wb_alloc_valid),
      .wb_alloc_i(wb_alloc),
      .wb_update_valid_i(wb_update_valid),
      .wb_update_i(wb_update),
      .wb_valid_o(wb_valid),
      .wb_addr_o(wb_addr),
      .wb_state_o(wb_state),
      .wb_copy_busy_o(wb_copy_busy),
      .wb_poison_o(wb_poison),
      .wb_avail_o(wb_avail),
      .wb_avail_idx_o(wb_avail_idx),
      .wb_free_o(wb_free),
      .putx_req_o(putx_req),
      .putx_sent_i(putx_sent),
      .wb_copy_done_valid_i(wb_copy_done_valid),
      .wb_copy_done_i(wb_copy_done),
      .dop_valid_i(dop_valid),
      .dop_i(dop),
      .wb_read_done_valid_i(wb_read_done_valid),
      .wb_read_done_i(wb_read_done),
      .wbgo_valid_o(wbgo_valid),
      .wbgo_ready_i(wbgo_ready),
      .wbgo_o(wbgo),
      .rsp_in_valid_i(rsp_in_valid_i),
      .rsp_in_i(rsp_in_i),
      .wb_err_valid_o(wb_err_valid),
      .wb_err_o(wb_err)
  );

  wf_l2_snoop u_snoop (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_i(fatal),
      .agent_id_i(agent_id_i),
      .snp_issue_valid_o(snp_issue_valid),
      .snp_issue_ready_i(snp_issue_ready),
      .snp_issue_o(snp_issue),
      .snp_res_valid_i(snp_res_valid),
      .snp_res_i(snp_res),
      .cack_valid_i(cack_valid),
      .cack_ready_o(cack_ready),
      .cack_htag_i(cack_htag),
      .cack_slice_i(cack_slice),
      .snp_valid_i(snp_valid_i),
      .snp_i(snp_i),
      .snp_crd_rtn_o(snp_crd_rtn_o),
      .rsp_out_valid_o(rsp_out_valid_o),
      .rsp_out_o(rsp_out_o),
      .rsp_out_slice_o(rsp_out_slice_o),
      .snp_err_valid_o(snp_err_valid),
      .snp_err_o(snp_err)
  );

  wf_l2_data u_data (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .agent_id_i(agent_id_i),
      .poison_issue_valid_o(poison_issue_valid),
      .poison_issue_ready_i(poison_issue_ready),
      .poison_issue_o(poison_issue),
      .dop_valid_i(dop_valid),
      .dop_i(dop),
      .bank_ready_o(bank_ready),
      .wb_copy_done_valid_o(wb_copy_done_valid),
      .wb_copy_done_o(wb_copy_done),
      .wb_read_done_valid_o(wb_read_done_valid),
      .wb_read_done_o(wb_read_done),
      .wbgo_valid_i(wbgo_valid),
      .wbgo_ready_o(wbgo_ready),
      .wbgo_i(wbgo),
      .fbop_valid_i(fbop_valid),
      .fbop_ready_o(fbop_ready),
      .fbop_i(fbop),
      .fb_wr_valid_i(fb_wr_valid),
      .fb_wr_mshr_i(fb_wr_mshr),
      .fb_wr_beat_i(fb_wr_beat),
      .fb_wr_poison_i(fb_wr_poison),
      .fb_wr_data_i(fb_wr_data),
      .fb_free_valid_o(fb_free_valid),
      .fb_free_o(fb_free),
      .sd_rd_en_o(sd_rd_en),
      .sd_rd_id_o(sd_rd_id),
      .sd_rd_data_i(sd_rd_data),
      .sd_rd_strobe_i(sd_rd_strobe),
      .dp_rsp_valid_o(dp_rsp_valid),
      .dp_rsp_o(dp_rsp),
      .dat_out_valid_o(dat_out_valid_o),
      .dat_out_o(dat_out_o),
      .dat_out_slice_o(dat_out_slice_o),
      .dat_out_crd_i(dat_out_crd_i),
      .data_err_valid_o(data_err_valid),
      .data_err_o(data_err),
      .inject_data_i(inject_data),
      .inject_data_taken_o(inject_data_taken)
  );

  wf_l2_ras u_ras (
      .clk_i(clk_i),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_o(fatal),
      .tag_err_valid_i(tag_err_valid),
      .tag_err_i(tag_err),
      .data_err_valid_i(data_err_valid),
      .data_err_i(data_err),
      .mshr_err_valid_i(mshr_err_valid),
      .mshr_err_i(mshr_err),
      .wb_err_valid_i(wb_err_valid),
      .wb_err_i(wb_err),
      .snp_err_valid_i(snp_err_valid),
      .snp_err_i(snp_err),
      .inject_tag_o(inject_tag),
      .inject_tag_taken_i(inject_tag_taken),
      .inject_data_o(inject_data),
      .inject_data_taken_i(inject_data_taken),
      .release_held_o(release_held),
      .apb_psel_i(apb_psel_i),
      .apb_penable_i(apb_penable_i),
      .apb_pwrite_i(apb_pwrite_i),
      .apb_paddr_i(apb_paddr_i),
      .apb_pwdata_i(apb_pwdata_i),
      .apb_pstrb_i(apb_pstrb_i),
      .apb_pprot_i(apb_pprot_i),
      .apb_prdata_o(apb_prdata_o),
      .apb_pready_o(apb_pready_o),
      .apb_pslverr_o(apb_pslverr_o),
      .irq_o(irq_o)
  );

endmodule
