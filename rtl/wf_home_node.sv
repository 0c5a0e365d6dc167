// Home-node slice: snoop filter, trackers, snoop dispatch, memory path and RAS behind one clock.
`include "wf_assert.svh"

module wf_home_node
  import wf_pkg::*;
(
  input  logic                                clk_i,
  input  logic                                rst_ni,
  input  slice_id_t                           slice_id_i,

  // REQ
  input  logic                                req_valid_i,
  input  req_flit_t                           req_i,
  output logic          [NumReqClasses-1:0]   req_crd_rtn_o,

  // SNP
  output logic                                snp_valid_o,
  output snp_flit_t                           snp_o,
  input  logic                                snp_crd_i,

  // RSP IN
  input  logic          [RspInLanes-1:0]      rsp_in_valid_i,
  input  rsp_in_flit_t  [RspInLanes-1:0]      rsp_in_i,

  // RSP OUT
  output logic                                rsp_out_valid_o,
  output rsp_out_flit_t                       rsp_out_o,

  // DAT IN
  input  logic                                dat_in_valid_i,
  input  dat_in_flit_t                        dat_in_i,
  output logic                                dat_in_crd_rtn_o,

  // DAT OUT
  output logic                                dat_out_valid_o,
  output dat_out_flit_t                       dat_out_o,
  input  logic                                dat_out_crd_i,

  // AXI4 MASTER
  output logic                                m_axi_arvalid_o,
  input  logic                                m_axi_arready_i,
  output logic          [AxiIdW-1:0]          m_axi_arid_o,
  output logic          [AxiAddrW-1:0]        m_axi_araddr_o,
  output logic          [7:0]                 m_axi_arlen_o,
  output logic          [2:0]                 m_axi_arsize_o,
  output logic          [1:0]                 m_axi_arburst_o,
  input  logic                                m_axi_rvalid_i,
  output logic                                m_axi_rready_o,
  input  logic          [AxiIdW-1:0]          m_axi_rid_i,
  input  data_t                               m_axi_rdata_i,
  input  logic          [1:0]                 m_axi_rresp_i,
  input  logic                                m_axi_rlast_i,
  input  logic                                m_axi_ruser_i,
  output logic                                m_axi_awvalid_o,
  input  logic                                m_axi_awready_i,
  output logic          [AxiIdW-1:0]          m_axi_awid_o,
  output logic          [AxiAddrW-1:0]        m_axi_awaddr_o,
  output logic          [7:0]                 m_axi_awlen_o,
  output logic          [2:0]                 m_axi_awsize_o,
  output logic          [1:0]                 m_axi_awburst_o,
  output logic                                m_axi_wvalid_o,
  input  logic                                m_axi_wready_i,
  output data_t                               m_axi_wdata_o,
  output logic          [DataW/8-1:0]         m_axi_wstrb_o,
  output logic                                m_axi_wlast_o,
  output logic                                m_axi_wuser_o,
  input  logic                                m_axi_bvalid_i,
  output logic                                m_axi_bready_o,
  input  logic          [AxiIdW-1:0]          m_axi_bid_i,
  input  logic          [1:0]                 m_axi_bresp_i,

  // APB4 SLAVE
  input  logic                                apb_psel_i,
  input  logic                                apb_penable_i,
  input  logic                                apb_pwrite_i,
  input  logic          [ApbAddrW-1:0]        apb_paddr_i,
  input  logic          [ApbDataW-1:0]        apb_pwdata_i,
  input  logic          [ApbDataW/8-1:0]      apb_pstrb_i,
  input  logic          [2:0]                 apb_pprot_i,
  output logic          [ApbDataW-1:0]        apb_prdata_o,
  output logic                                apb_pready_o,
  output logic                                apb_pslverr_o,

  output logic                                irq_o
);

  // RESET
  logic rst_n;

  wf_rst_sync u_rst_sync (
    .clk_i  (clk_i),
    .rst_ni (rst_ni),
    .rst_no (rst_n)
  );

  // PIPELINE SIGNALS
  logic                                  init_done;
  logic                                  new_op_valid;
  sf_op_t                                new_op;
  logic                                  new_op_ready;
  logic                                  rpl_valid;
  sf_op_t                                rpl_op;
  logic                                  rpl_ready;
  logic                                  maint_valid;
  sf_op_t                                maint_op;
  logic                                  maint_ready;
  logic                                  issue_valid;
  trk_t                                  issue_trk;
  set_t                                  held_set;
  way_mask_t                             held_ways;
  logic                                  binv_avail;
  trk_t                                  binv_trk;
  trk_mask_t                             parked;
  logic                                  res_valid;
  sf_result_t                            res;
  agent_mask_t                           failed_mask;
  logic                                  pipe_err_valid;
  err_evt_t                              pipe_err;
  logic                                  dbg_valid;
  sf_debug_entry_t                       dbg_entry;
  logic                                  inj_valid;
  ecc_word_e                             inj_word;
  logic                                  inj_double;
  logic                                  inj_done;
  logic                                  sf_write;

  // INGRESS AND TRACKER SIGNALS
  trk_mask_t                             gen_free;
  logic                                  gen_any;
  logic                                  hoff_free;
  logic                                  alloc_valid;
  alloc_kind_e                           alloc_kind;
  trk_t                                  alloc_trk;
  req_flit_t                             alloc_req;
  set_t                                  alloc_set;
  way_t                                  alloc_way;
  logic                                  alloc_way_valid;
  logic                                  alloc_reuse;
  logic                                  rel_valid;
  home_idx_t                             rel_idx;
  logic          [NumHomeIdx-1:0]        rel_sel;
  logic          [NumHomeIdx-1:0]        rel_fast;
  logic          [NumHomeIdx-1:0]        holder_waiter;
  logic          [1:0]                   move_valid;
  trk_t          [1:0]                   move_trk;
  logic          [1:0][CwW-1:0]          move_cw;
  logic                                  ingress_err_valid;
  err_evt_t                              ingress_err;

  // SNOOP SIGNALS
  trk_mask_t                             snp_hold;
  logic          [NumHomeIdx-1:0][EpochW-1:0] epochs;
  agent_t        [NumHomeIdx-1:0]             expect_agents;
  logic          [NumHomeIdx-1:0]             ack_wait;
  trk_mask_t                             owner_fwded;
  trk_mask_t                             owner_nodata;
  trk_mask_t                             binv_dirty;
  trk_mask_t                             snp_done;
  trk_mask_t                             snp_timeout;
  logic          [NumHomeIdx-1:0]        comp_ack;
  logic                                  qry_start_valid;
  trk_t                                  qry_start_trk;
  local_addr_t                           qry_start_addr;
  logic                                  qry_done_valid;
  trk_t                                  qry_done_trk;
  agent_mask_t                           qry_holders;
  logic                                  qry_owner_valid;
  agent_t                                qry_owner;
  logic                                  qry_owner_dirty;
  logic          [15:0]                  snoop_timeout_cycles;
  agent_mask_t                           agent_fail;
  logic                                  snoop_err_valid;
  err_evt_t                              snoop_err;

  // MEMORY PATH SIGNALS
  logic                                  ar_valid;
  trk_t                                  ar_trk;
  local_addr_t                           ar_addr;
  logic                                  ar_ready;
  trk_mask_t                             rd_done;
  trk_mask_t                             rd_poison;
  logic                                  dout_valid;
  trk_t                                  dout_trk;
  dout_job_t                             dout_job;
  logic                                  dout_ready;
  trk_mask_t                             dout_done;
  logic                                  wb_rsv_valid;
  trk_t                                  wb_rsv_trk;
  local_addr_t                           wb_rsv_addr;
  logic                                  wb_rsv_ready;
  logic                                  wb_cancel_valid;
  trk_t                                  wb_cancel_trk;
  logic                                  wb_poison_valid;
  trk_t                                  wb_poison_trk;
  trk_mask_t                             wb_data;
  trk_mask_t                             wb_clean;
  trk_mask_t                             din_open;
  trk_mask_t                             wait_expired;
  logic                                  mem_err_valid;
  err_evt_t                              mem_err;
  logic                                  trk_err_valid;
  err_evt_t                              trk_err;
  logic        [NumErrClasses-1:0]       snoop_err_lost;
  logic        [NumErrClasses-1:0]       mem_err_lost;

  // RECOVERY POSTS AND TRACKERS
  logic                                  rcv_post_valid;
  local_addr_t                           rcv_post_addr;
  logic                                  rcv_req_valid;
  local_addr_t                           rcv_req_addr;
  logic                                  rcv_req_ready;
  logic        [wf_cfg_pkg::NumRcvTrk-1:0] rcv_free;

  // REQUEST INGRESS
  wf_req_ingress u_req_ingress (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .slice_id_i        (slice_id_i),
    .init_done_i       (init_done),
    .failed_mask_i     (failed_mask),
    .req_valid_i       (req_valid_i),
    .req_i             (req_i),
    .req_crd_rtn_o     (req_crd_rtn_o),
    .gen_free_i        (gen_free),
    .gen_any_i         (gen_any),
    .hoff_free_i       (hoff_free),
    .rcv_free_i        (rcv_free),
    .rcv_req_valid_i   (rcv_req_valid),
    .rcv_req_addr_i    (rcv_req_addr),
    .rcv_req_ready_o   (rcv_req_ready),
    .alloc_valid_o     (alloc_valid),
    .alloc_kind_o      (alloc_kind),
    .alloc_trk_o       (alloc_trk),
    .alloc_req_o       (alloc_req),
    .alloc_set_o       (alloc_set),
    .alloc_way_o       (alloc_way),
    .alloc_way_valid_o (alloc_way_valid),
    .alloc_reuse_o     (alloc_reuse),
    .new_op_valid_o    (new_op_valid),
    .new_op_o          (new_op),
    .new_op_ready_i    (new_op_ready),
    .res_valid_i       (res_valid),
    .res_i             (res),
    .held_set_i        (held_set),
    .held_ways_o       (held_ways),
    .rel_valid_i       (rel_valid),
    .rel_idx_i         (rel_idx),
    .rel_sel_i         (rel_sel),
    .rel_fast_i        (rel_fast),
    .holder_waiter_o   (holder_waiter),
    .move_valid_i      (move_valid),
    .move_trk_i        (move_trk),
    .move_cw_i         (move_cw),
    .err_valid_o       (ingress_err_valid),
    .err_o             (ingress_err)
  );

  // TRACKER TABLE
  wf_tracker_table u_tracker_table (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .slice_id_i        (slice_id_i),
    .init_done_i       (init_done),
    .gen_free_o        (gen_free),
    .gen_any_o         (gen_any),
    .hoff_free_o       (hoff_free),
    .rcv_free_o        (rcv_free),
    .alloc_valid_i     (alloc_valid),
    .alloc_kind_i      (alloc_kind),
    .alloc_trk_i       (alloc_trk),
    .alloc_req_i       (alloc_req),
    .alloc_set_i       (alloc_set),
    .alloc_way_i       (alloc_way),
    .alloc_way_valid_i (alloc_way_valid),
    .alloc_reuse_i     (alloc_reuse),
    .rel_valid_o       (rel_valid),
    .rel_idx_o         (rel_idx),
    .rel_sel_o         (rel_sel),
    .rel_fast_o        (rel_fast),
    .holder_waiter_i   (holder_waiter),
    .rcv_leave_i       (rcv_req_ready),
    .move_valid_o      (move_valid),
    .move_trk_o        (move_trk),
    .move_cw_o         (move_cw),
    .rpl_valid_o       (rpl_valid),
    .rpl_op_o          (rpl_op),
    .rpl_ready_i       (rpl_ready),
    .issue_valid_i     (issue_valid),
    .issue_trk_i       (issue_trk),
    .binv_avail_o      (binv_avail),
    .binv_trk_o        (binv_trk),
    .parked_o          (parked),
    .res_valid_i       (res_valid),
    .res_i             (res),
    .epochs_o          (epochs),
    .agents_o          (expect_agents),
    .ack_wait_o        (ack_wait),
    .snp_hold_o        (snp_hold),
    .owner_fwded_i     (owner_fwded),
    .owner_nodata_i    (owner_nodata),
    .binv_dirty_i      (binv_dirty),
    .snp_done_i        (snp_done),
    .snp_timeout_i     (snp_timeout),
    .comp_ack_i        (comp_ack),
    .qry_start_valid_o (qry_start_valid),
    .qry_start_trk_o   (qry_start_trk),
    .qry_start_addr_o  (qry_start_addr),
    .qry_done_valid_i  (qry_done_valid),
    .qry_done_trk_i    (qry_done_trk),
    .qry_holders_i     (qry_holders),
    .qry_owner_valid_i (qry_owner_valid),
    .qry_owner_i       (qry_owner),
    .qry_owner_dirty_i (qry_owner_dirty),
    .ar_valid_o        (ar_valid),
    .ar_trk_o          (ar_trk),
    .ar_addr_o         (ar_addr),
    .ar_ready_i        (ar_ready),
    .rd_done_i         (rd_done),
    .rd_poison_i       (rd_poison),
    .dout_valid_o      (dout_valid),
    .dout_trk_o        (dout_trk),
    .dout_job_o        (dout_job),
    .dout_ready_i      (dout_ready),
    .dout_done_i       (dout_done),
    .dout_agent_i      (dat_out_o.dest),
    .wb_rsv_valid_o    (wb_rsv_valid),
    .wb_rsv_trk_o      (wb_rsv_trk),
    .wb_rsv_addr_o     (wb_rsv_addr),
    .wb_rsv_ready_i    (wb_rsv_ready),
    .wb_cancel_valid_o (wb_cancel_valid),
    .wb_cancel_trk_o   (wb_cancel_trk),
    .wb_poison_valid_o (wb_poison_valid),
    .wb_poison_trk_o   (wb_poison_trk),
    .wb_data_i         (wb_data),
    .wb_clean_i        (wb_clean),
    .din_open_o        (din_open),
    .wait_expired_o    (wait_expired),
    .failed_mask_i     (failed_mask),
    .timeout_cycles_i  (snoop_timeout_cycles),
    .rsp_out_valid_o   (rsp_out_valid_o),
    .rsp_out_o         (rsp_out_o),
    .err_valid_o       (trk_err_valid),
    .err_o             (trk_err)
  );

  // SNOOP-FILTER PIPELINE
  wf_sf_pipeline u_sf_pipeline (
    .clk_i          (clk_i),
    .rst_ni         (rst_n),
    .init_done_o    (init_done),
    .new_op_valid_i (new_op_valid),
    .new_op_i       (new_op),
    .new_op_ready_o (new_op_ready),
    .rpl_valid_i    (rpl_valid),
    .rpl_op_i       (rpl_op),
    .rpl_ready_o    (rpl_ready),
    .maint_valid_i  (maint_valid),
    .maint_op_i     (maint_op),
    .maint_ready_o  (maint_ready),
    .issue_valid_o  (issue_valid),
    .issue_trk_o    (issue_trk),
    .held_set_o     (held_set),
    .held_ways_i    (held_ways),
    .binv_avail_i   (binv_avail),
    .binv_trk_i     (binv_trk),
    .parked_i       (parked),
    .failed_mask_i  (failed_mask),
    .res_valid_o    (res_valid),
    .res_o          (res),
    .dbg_valid_o    (dbg_valid),
    .dbg_entry_o    (dbg_entry),
    .inj_valid_i    (inj_valid),
    .inj_word_i     (inj_word),
    .inj_double_i   (inj_double),
    .inj_done_o     (inj_done),
    .sf_write_o     (sf_write),
    .err_valid_o    (pipe_err_valid),
    .err_o          (pipe_err),
    .rcv_post_valid_o(rcv_post_valid),
    .rcv_post_addr_o (rcv_post_addr)
  );

  // SNOOP DISPATCH AND RESPONSE COLLECTION
  wf_snoop_unit u_snoop_unit (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .slice_id_i        (slice_id_i),
    .init_done_i       (init_done),
    .snp_valid_o       (snp_valid_o),
    .snp_o             (snp_o),
    .snp_crd_i         (snp_crd_i),
    .rsp_in_valid_i    (rsp_in_valid_i),
    .rsp_in_i          (rsp_in_i),
    .res_valid_i       (res_valid),
    .res_i             (res),
    .snp_hold_i        (snp_hold),
    .epochs_i          (epochs),
    .agents_i          (expect_agents),
    .ack_wait_i        (ack_wait),
    .failed_mask_i     (failed_mask),
    .timeout_cycles_i  (snoop_timeout_cycles),
    .owner_fwded_o     (owner_fwded),
    .owner_nodata_o    (owner_nodata),
    .binv_dirty_o      (binv_dirty),
    .snp_done_o        (snp_done),
    .snp_timeout_o     (snp_timeout),
    .comp_ack_o        (comp_ack),
    .qry_start_valid_i (qry_start_valid),
    .qry_start_trk_i   (qry_start_trk),
    .qry_start_addr_i  (qry_start_addr),
    .qry_done_valid_o  (qry_done_valid),
    .qry_done_trk_o    (qry_done_trk),
    .qry_holders_o     (qry_holders),
    .qry_owner_valid_o (qry_owner_valid),
    .qry_owner_o       (qry_owner),
    .qry_owner_dirty_o (qry_owner_dirty),
    .agent_fail_o      (agent_fail),
    .err_valid_o       (snoop_err_valid),
    .err_o             (snoop_err),
    .err_lost_o        (snoop_err_lost)
  );

  // MEMORY AND DATA PATH
  wf_mem_path u_mem_path (
    .clk_i             (clk_i),
    .rst_ni            (rst_n),
    .slice_id_i        (slice_id_i),
    .init_done_i       (init_done),
    .epochs_i          (epochs),
    .agents_i          (expect_agents),
    .dat_in_valid_i    (dat_in_valid_i),
    .dat_in_i          (dat_in_i),
    .dat_in_crd_rtn_o  (dat_in_crd_rtn_o),
    .dat_out_valid_o   (dat_out_valid_o),
    .dat_out_o         (dat_out_o),
    .dat_out_crd_i     (dat_out_crd_i),
    .ar_valid_i        (ar_valid),
    .ar_trk_i          (ar_trk),
    .ar_addr_i         (ar_addr),
    .ar_ready_o        (ar_ready),
    .rd_done_o         (rd_done),
    .rd_poison_o       (rd_poison),
    .dout_valid_i      (dout_valid),
    .dout_trk_i        (dout_trk),
    .dout_job_i        (dout_job),
    .dout_ready_o      (dout_ready),
    .dout_done_o       (dout_done),
    .wb_rsv_valid_i    (wb_rsv_valid),
    .wb_rsv_trk_i      (wb_rsv_trk),
    .wb_rsv_addr_i     (wb_rsv_addr),
    .wb_rsv_ready_o    (wb_rsv_ready),
    .wb_cancel_valid_i (wb_cancel_valid),
    .wb_cancel_trk_i   (wb_cancel_trk),
    .wb_poison_valid_i (wb_poison_valid),
    .wb_poison_trk_i   (wb_poison_trk),
    .wb_data_o         (wb_data),
    .wb_clean_o        (wb_clean),
    .din_open_i        (din_open),
    .wait_expired_i    (wait_expired),
    .m_axi_arvalid_o   (m_axi_arvalid_o),
    .m_axi_arready_i   (m_axi_arready_i),
    .m_axi_arid_o      (m_axi_arid_o),
    .m_axi_araddr_o    (m_axi_araddr_o),
    .m_axi_arlen_o     (m_axi_arlen_o),
    .m_axi_arsize_o    (m_axi_arsize_o),
    .m_axi_arburst_o   (m_axi_arburst_o),
    .m_axi_rvalid_i    (m_axi_rvalid_i),
    .m_axi_rready_o    (m_axi_rready_o),
    .m_axi_rid_i       (m_axi_rid_i),
    .m_axi_rdata_i     (m_axi_rdata_i),
    .m_axi_rresp_i     (m_axi_rresp_i),
    .m_axi_rlast_i     (m_axi_rlast_i),
    .m_axi_ruser_i     (m_axi_ruser_i),
    .m_axi_awvalid_o   (m_axi_awvalid_o),
    .m_axi_awready_i   (m_axi_awready_i),
    .m_axi_awid_o      (m_axi_awid_o),
    .m_axi_awaddr_o    (m_axi_awaddr_o),
    .m_axi_awlen_o     (m_axi_awlen_o),
    .m_axi_awsize_o    (m_axi_awsize_o),
    .m_axi_awburst_o   (m_axi_awburst_o),
    .m_axi_wvalid_o    (m_axi_wvalid_o),
    .m_axi_wready_i    (m_axi_wready_i),
    .m_axi_wdata_o     (m_axi_wdata_o),
    .m_axi_wstrb_o     (m_axi_wstrb_o),
    .m_axi_wlast_o     (m_axi_wlast_o),
    .m_axi_wuser_o     (m_axi_wuser_o),
    .m_axi_bvalid_i    (m_axi_bvalid_i),
    .m_axi_bready_o    (m_axi_bready_o),
    .m_axi_bid_i       (m_axi_bid_i),
    .m_axi_bresp_i     (m_axi_bresp_i),
    .err_valid_o       (mem_err_valid),
    .err_o             (mem_err),
    .err_lost_o        (mem_err_lost)
  );

  // RAS AND REGISTERS
  wf_ras u_ras (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_n),
    .init_done_i            (init_done),
    .apb_psel_i             (apb_psel_i),
    .apb_penable_i          (apb_penable_i),
    .apb_pwrite_i           (apb_pwrite_i),
    .apb_paddr_i            (apb_paddr_i),
    .apb_pwdata_i           (apb_pwdata_i),
    .apb_pstrb_i            (apb_pstrb_i),
    .apb_pprot_i            (apb_pprot_i),
    .apb_prdata_o           (apb_prdata_o),
    .apb_pready_o           (apb_pready_o),
    .apb_pslverr_o          (apb_pslverr_o),
    .irq_o                  (irq_o),
    .maint_valid_o          (maint_valid),
    .maint_op_o             (maint_op),
    .maint_ready_i          (maint_ready),
    .dbg_valid_i            (dbg_valid),
    .dbg_entry_i            (dbg_entry),
    .inj_valid_o            (inj_valid),
    .inj_word_o             (inj_word),
    .inj_double_o           (inj_double),
    .inj_done_i             (inj_done),
    .sf_write_i             (sf_write),
    .snoop_timeout_cycles_o (snoop_timeout_cycles),
    .failed_mask_o          (failed_mask),
    .agent_fail_i           (agent_fail),
    .pipe_err_valid_i       (pipe_err_valid),
    .pipe_err_i             (pipe_err),
    .ingress_err_valid_i    (ingress_err_valid),
    .ingress_err_i          (ingress_err),
    .snoop_err_valid_i      (snoop_err_valid),
    .snoop_err_i            (snoop_err),
    .mem_err_valid_i        (mem_err_valid),
    .mem_err_i              (mem_err),
    .trk_err_valid_i        (trk_err_valid),
    .trk_err_i              (trk_err),
    .snoop_err_lost_i       (snoop_err_lost),
    .mem_err_lost_i         (mem_err_lost),
    .rcv_post_valid_i       (rcv_post_valid),
    .rcv_post_addr_i        (rcv_post_addr),
    .rcv_req_valid_o        (rcv_req_valid),
    .rcv_req_addr_o         (rcv_req_addr),
    .rcv_req_ready_i        (rcv_req_ready),
    .rcv_start_i            (qry_start_valid)
  );

  // PORT ASSERTIONS
  // Checks of inputs state what the fabric, the memory and the APB master owe the slice.
`ifndef SYNTHESIS
  localparam int unsigned FabricCreditW = 9;
  localparam int unsigned HomeCreditW = 5;
  localparam int unsigned MaxFabricCredits = 255;

  typedef logic [FabricCreditW-1:0] fabric_credit_t;
  typedef logic [HomeCreditW-1:0] home_credit_t;

  // Credits held by the slice (SNP, DAT out) and by the fabric (REQ, DAT in)
  fabric_credit_t snp_credits_q;
  fabric_credit_t dat_out_credits_q;
  home_credit_t   req_read_credits_q;
  home_credit_t   req_wb_credits_q;
  home_credit_t   dat_in_credits_q;
  home_credit_t   req_read_credits_d;
  home_credit_t   req_wb_credits_d;
  home_credit_t   dat_in_credits_d;
  logic           req_read;
  logic           req_wb;
  logic           w_last_due_q;
  logic           quiet;
  logic           any_valid;
  logic           any_accept;
  logic           ar_line;
  logic           aw_line;
  logic           init_seen_q;  // the sweep ended before this cycle

  assign req_wb   = req_valid_i && (req_i.op == REQ_PUTX);
  assign req_read = req_valid_i && (req_i.op != REQ_PUTX);

  assign req_read_credits_d = req_read_credits_q + home_credit_t'(req_crd_rtn_o[CLASS_READ]) -
      home_credit_t'(req_read);
  assign req_wb_credits_d = req_wb_credits_q + home_credit_t'(req_crd_rtn_o[CLASS_WB]) -
      home_credit_t'(req_wb);
  assign dat_in_credits_d = dat_in_credits_q + home_credit_t'(dat_in_crd_rtn_o) -
      home_credit_t'(dat_in_valid_i);

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      snp_credits_q      <= '0;
      dat_out_credits_q  <= '0;
      req_read_credits_q <= '0;
      req_wb_credits_q   <= '0;
      dat_in_credits_q   <= '0;
      w_last_due_q       <= 1'b0;
      init_seen_q        <= 1'b0;
    end else begin
      init_seen_q <= init_done;
      snp_credits_q <= snp_credits_q + fabric_credit_t'(snp_crd_i) - fabric_credit_t'(snp_valid_o);
      dat_out_credits_q <= dat_out_credits_q + fabric_credit_t'(dat_out_crd_i) -
          fabric_credit_t'(dat_out_valid_o);
      req_read_credits_q <= req_read_credits_d;
      req_wb_credits_q <= req_wb_credits_d;
      dat_in_credits_q <= dat_in_credits_d;
      if (m_axi_wvalid_o && m_axi_wready_i) begin
        w_last_due_q <= !w_last_due_q;
      end
    end
  end

  assign quiet = !rst_n || !init_done;
  assign any_valid = snp_valid_o || rsp_out_valid_o || dat_out_valid_o || m_axi_arvalid_o ||
      m_axi_awvalid_o || m_axi_wvalid_o;
  assign any_accept = m_axi_rready_o || m_axi_bready_o || (req_crd_rtn_o != '0) || dat_in_crd_rtn_o;
  assign ar_line = (m_axi_arlen_o == AxiLen) && (m_axi_arsize_o == AxiSize) &&
      (m_axi_arburst_o == AxiBurstIncr) && (m_axi_araddr_o[LineOffsetW-1:0] == '0);
  assign aw_line = (m_axi_awid_o == '0) && (m_axi_awlen_o == AxiLen) && (m_axi_awsize_o == AxiSize) &&
      (m_axi_awburst_o == AxiBurstIncr) && (m_axi_awaddr_o[LineOffsetW-1:0] == '0);
`endif

  // Reset and initialization sweep, checked from the release of rst_ni
  `WF_ASSERT_NEVER(ValidBeforeInit, quiet && any_valid, clk_i, rst_ni)
  `WF_ASSERT_NEVER(AcceptBeforeInit, quiet && any_accept, clk_i, rst_ni)
  `WF_ASSERT_NEVER(ApbReadyInReset, !rst_n && apb_pready_o, clk_i, rst_ni)
  `WF_ASSERT_IMPLIES(AxiReadyAfterInit, init_seen_q, m_axi_rready_o && m_axi_bready_o, clk_i, rst_n)
  `WF_ASSERT_KNOWN(ValidsKnown,
                   {snp_valid_o, rsp_out_valid_o, dat_out_valid_o, m_axi_arvalid_o,
                    m_axi_awvalid_o, m_axi_wvalid_o, req_crd_rtn_o, dat_in_crd_rtn_o},
                   clk_i, rst_ni)

  // Credits
  `WF_ASSERT_NEVER(SnpWithoutCredit, snp_valid_o && (snp_credits_q == '0), clk_i, rst_n)
  `WF_ASSERT_NEVER(DatOutWithoutCredit, dat_out_valid_o && (dat_out_credits_q == '0), clk_i, rst_n)
  `WF_ASSERT_NEVER(SnpCreditAboveLimit, snp_crd_i && !snp_valid_o &&
                   (snp_credits_q >= fabric_credit_t'(MaxFabricCredits)), clk_i, rst_n)
  `WF_ASSERT_NEVER(DatOutCreditAboveLimit, dat_out_crd_i && !dat_out_valid_o &&
                   (dat_out_credits_q >= fabric_credit_t'(MaxFabricCredits)), clk_i, rst_n)
  `WF_ASSERT_NEVER(ReqReadWithoutCredit, req_read && (req_read_credits_q == '0), clk_i, rst_n)
  `WF_ASSERT_NEVER(ReqWbWithoutCredit, req_wb && (req_wb_credits_q == '0), clk_i, rst_n)
  `WF_ASSERT_NEVER(DatInWithoutCredit, dat_in_valid_i && (dat_in_credits_q == '0), clk_i, rst_n)
  `WF_ASSERT(ReqReadCreditLimit, req_read_credits_d <= home_credit_t'(wf_cfg_pkg::ReqReadCredits),
             clk_i, rst_n)
  `WF_ASSERT(ReqWbCreditLimit, req_wb_credits_d <= home_credit_t'(wf_cfg_pkg::ReqWbCredits),
             clk_i, rst_n)
  `WF_ASSERT(DatInCreditLimit, dat_in_credits_d <= home_credit_t'(wf_cfg_pkg::DatInCredits),
             clk_i, rst_n)

  // AXI channels
  `WF_ASSERT(ArHeld, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable(
             {m_axi_arid_o, m_axi_araddr_o, m_axi_arlen_o, m_axi_arsize_o, m_axi_arburst_o}),
             clk_i, rst_n)
  `WF_ASSERT(AwHeld, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable(
             {m_axi_awid_o, m_axi_awaddr_o, m_axi_awlen_o, m_axi_awsize_o, m_axi_awburst_o}),
             clk_i, rst_n)
  `WF_ASSERT(WHeld, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable(
             {m_axi_wdata_o, m_axi_wstrb_o, m_axi_wlast_o, m_axi_wuser_o}), clk_i, rst_n)
  `WF_ASSERT(RHeld, m_axi_rvalid_i && !m_axi_rready_o |=> m_axi_rvalid_i && $stable(
             {m_axi_rid_i, m_axi_rdata_i, m_axi_rresp_i, m_axi_rlast_i, m_axi_ruser_i}),
             clk_i, rst_n)
  `WF_ASSERT(BHeld, m_axi_bvalid_i && !m_axi_bready_o |=> m_axi_bvalid_i && $stable(
             {m_axi_bid_i, m_axi_bresp_i}), clk_i, rst_n)
  `WF_ASSERT_IMPLIES(ArLineBurst, m_axi_arvalid_o, ar_line, clk_i, rst_n)
  `WF_ASSERT_IMPLIES(AwLineBurst, m_axi_awvalid_o, aw_line, clk_i, rst_n)
  `WF_ASSERT_IMPLIES(WBeat, m_axi_wvalid_o,
                     (m_axi_wstrb_o == '1) && (m_axi_wlast_o == w_last_due_q), clk_i, rst_n)

  // APB, with the master's rules on the inputs and the slave's on the outputs
  `WF_ASSERT_NEVER(ApbEnableWithoutSelect, apb_penable_i && !apb_psel_i, clk_i, rst_ni)
  `WF_ASSERT(ApbSetupThenAccess, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i &&
             $stable({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i}),
             clk_i, rst_ni)
  `WF_ASSERT(ApbAccessHeld, apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i &&
             apb_penable_i &&
             $stable({apb_pwrite_i, apb_paddr_i, apb_pwdata_i, apb_pstrb_i, apb_pprot_i}),
             clk_i, rst_ni)
  `WF_ASSERT(ApbAccessAfterSetup, apb_penable_i |-> $past(
             apb_psel_i && !(apb_penable_i && apb_pready_o)), clk_i, rst_ni)
  `WF_ASSERT_NEVER(ApbErrorOutsideCompletion,
                   apb_pslverr_o && !(apb_psel_i && apb_penable_i && apb_pready_o), clk_i, rst_ni)
  `WF_ASSERT(ApbReadyStays, apb_pready_o |=> apb_pready_o, clk_i, rst_ni)
  `WF_ASSERT_KNOWN(ApbReadDataKnown,
                   (apb_psel_i && apb_penable_i && apb_pready_o && !apb_pwrite_i) ?
                   apb_prdata_o : '0, clk_i, rst_ni)

endmodule
