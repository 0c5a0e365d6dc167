// Memory and data path: AXI4 master, read and writeback buffers, DAT-in and DAT-out.
`include "wf_assert.svh"

module wf_mem_path
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input slice_id_t                              slice_id_i,
    input logic                                   init_done_i,
    input logic      [NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_t    [NumHomeIdx-1:0]             agents_i,

    // DAT IN
    input  logic         dat_in_valid_i,
    input  dat_in_flit_t dat_in_i,
    output logic         dat_in_crd_rtn_o,

    // DAT OUT
    output logic          dat_out_valid_o,
    output dat_out_flit_t dat_out_o,
    input  logic          dat_out_crd_i,

    // READS
    input  logic        ar_valid_i,
    input  trk_t        ar_trk_i,
    input  local_addr_t ar_addr_i,
    output logic        ar_ready_o,
    output trk_mask_t   rd_done_o,
    output trk_mask_t   rd_poison_o,

    // DAT-OUT JOBS
    input  logic      dout_valid_i,
    input  trk_t      dout_trk_i,
    input  dout_job_t dout_job_i,
    output logic      dout_ready_o,
    output trk_mask_t dout_done_o,

    // WRITEBACKS
    input  logic        wb_rsv_valid_i,
    input  trk_t        wb_rsv_trk_i,
    input  local_addr_t wb_rsv_addr_i,
    output logic        wb_rsv_ready_o,
    input  logic        wb_cancel_valid_i,
    input  trk_t        wb_cancel_trk_i,
    input  logic        wb_poison_valid_i,
    input  trk_t        wb_poison_trk_i,
    output trk_mask_t   wb_data_o,
    output trk_mask_t   wb_clean_o,
    input  trk_mask_t   din_open_i,
    input  trk_mask_t   wait_expired_i,

    // AXI4 MASTER
    output logic                 m_axi_arvalid_o,
    input  logic                 m_axi_arready_i,
    output logic  [  AxiIdW-1:0] m_axi_arid_o,
    output logic  [AxiAddrW-1:0] m_axi_araddr_o,
    output logic  [         7:0] m_axi_arlen_o,
    output logic  [         2:0] m_axi_arsize_o,
    output logic  [         1:0] m_axi_arburst_o,
    input  logic                 m_axi_rvalid_i,
    output logic                 m_axi_rready_o,
    input  logic  [  AxiIdW-1:0] m_axi_rid_i,
    input  data_t                m_axi_rdata_i,
    input  logic  [         1:0] m_axi_rresp_i,
    input  logic                 m_axi_rlast_i,
    input  logic                 m_axi_ruser_i,
    output logic                 m_axi_awvalid_o,
    input  logic                 m_axi_awready_i,
    output logic  [  AxiIdW-1:0] m_axi_awid_o,
    output logic  [AxiAddrW-1:0] m_axi_awaddr_o,
    output logic  [         7:0] m_axi_awlen_o,
    output logic  [         2:0] m_axi_awsize_o,
    output logic  [         1:0] m_axi_awburst_o,
    output logic                 m_axi_wvalid_o,
    input  logic                 m_axi_wready_i,
    output data_t                m_axi_wdata_o,
    output logic  [ DataW/8-1:0] m_axi_wstrb_o,
    output logic                 m_axi_wlast_o,
    output logic                 m_axi_wuser_o,
    input  logic                 m_axi_bvalid_i,
    output logic                 m_axi_bready_o,
    input  logic  [  AxiIdW-1:0] m_axi_bid_i,
    input  logic  [         1:0] m_axi_bresp_i,

    // ERRORS
    output logic     err_valid_o,
    output err_evt_t err_o,
    output logic [NumErrClasses-1:0] err_lost_o
);

  localparam int unsigned RbufAddrW = TrkW + 1;
  localparam int unsigned EntryW = (WbDepth > 1) ? $clog2(WbDepth) : 1;
  localparam int unsigned WbufAddrW = EntryW + 1;
  localparam int unsigned NumErrSrc = 3;

  // READ BUFFER
  logic                  rbuf_we;
  logic  [RbufAddrW-1:0] rbuf_waddr;
  data_t                 rbuf_wdata;
  logic                  rbuf_re;
  logic  [RbufAddrW-1:0] rbuf_raddr;
  data_t                 rbuf_rdata;

  wf_ram_1r1w #(
      .Depth(2 * NumTrk),
      .Width(DataW)
  ) u_read_buffer (
      .clk_i  (clk_i),
      .we_i   (rbuf_we),
      .waddr_i(rbuf_waddr),
      .wdata_i(rbuf_wdata),
      .re_i   (rbuf_re),
      .raddr_i(rbuf_raddr),
      .rdata_o(rbuf_rdata)
  );

  // READS
  logic                      ar_block;
  trk_mask_t                 slot_poison;
  logic      [NumErrSrc-1:0] err_src_valid;
  err_evt_t  [NumErrSrc-1:0] err_src;
  logic      [NumErrSrc-1:0] err_src_ready;

  wf_mem_read u_mem_read (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_id_i     (slice_id_i),
      .init_done_i    (init_done_i),
      .ar_valid_i     (ar_valid_i),
      .ar_trk_i       (ar_trk_i),
      .ar_addr_i      (ar_addr_i),
      .ar_block_i     (ar_block),
      .ar_ready_o     (ar_ready_o),
      .rd_done_o      (rd_done_o),
      .rd_poison_o    (rd_poison_o),
      .slot_poison_o  (slot_poison),
      .rbuf_we_o      (rbuf_we),
      .rbuf_waddr_o   (rbuf_waddr),
      .rbuf_wdata_o   (rbuf_wdata),
      .m_axi_arvalid_o(m_axi_arvalid_o),
      .m_axi_arready_i(m_axi_arready_i),
      .m_axi_arid_o   (m_axi_arid_o),
      .m_axi_araddr_o (m_axi_araddr_o),
      .m_axi_arlen_o  (m_axi_arlen_o),
      .m_axi_arsize_o (m_axi_arsize_o),
      .m_axi_arburst_o(m_axi_arburst_o),
      .m_axi_rvalid_i (m_axi_rvalid_i),
      .m_axi_rready_o (m_axi_rready_o),
      .m_axi_rid_i    (m_axi_rid_i),
      .m_axi_rdata_i  (m_axi_rdata_i),
      .m_axi_rresp_i  (m_axi_rresp_i),
      .m_axi_rlast_i  (m_axi_rlast_i),
      .m_axi_ruser_i  (m_axi_ruser_i),
      .err_valid_o    (err_src_valid[0]),
      .err_o          (err_src[0])
  );

  // DAT OUT
  wf_dat_out u_dat_out (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .dout_valid_i   (dout_valid_i),
      .dout_trk_i     (dout_trk_i),
      .dout_job_i     (dout_job_i),
      .dout_ready_o   (dout_ready_o),
      .dout_done_o    (dout_done_o),
      .slot_poison_i  (slot_poison),
      .rbuf_re_o      (rbuf_re),
      .rbuf_raddr_o   (rbuf_raddr),
      .rbuf_rdata_i   (rbuf_rdata),
      .dat_out_valid_o(dat_out_valid_o),
      .dat_out_o      (dat_out_o),
      .dat_out_crd_i  (dat_out_crd_i)
  );

  // WRITEBACK BUFFER
  logic                  wbuf_we;
  logic  [WbufAddrW-1:0] wbuf_waddr;
  data_t                 wbuf_wdata;
  logic                  wbuf_re;
  logic  [WbufAddrW-1:0] wbuf_raddr;
  data_t                 wbuf_rdata;

  wf_ram_1r1w #(
      .Depth(2 * WbDepth),
      .Width(DataW)
  ) u_wb_data (
      .clk_i  (clk_i),
      .we_i   (wbuf_we),
      .waddr_i(wbuf_waddr),
      .wdata_i(wbuf_wdata),
      .re_i   (wbuf_re),
      .raddr_i(wbuf_raddr),
      .rdata_o(wbuf_rdata)
  );

  logic                     wr_valid;
  logic                     wr_ready;
  logic        [EntryW-1:0] wr_entry;
  local_addr_t              wr_addr;
  logic                     wr_poison;
  logic                     wr_zero;
  logic                     b_valid;
  logic        [EntryW-1:0] b_entry;
  logic                     b_error;

  wf_wb_buffer u_wb_buffer (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .init_done_i      (init_done_i),
      .epochs_i         (epochs_i),
      .agents_i         (agents_i),
      .dat_in_valid_i   (dat_in_valid_i),
      .dat_in_i         (dat_in_i),
      .dat_in_crd_rtn_o (dat_in_crd_rtn_o),
      .wb_rsv_valid_i   (wb_rsv_valid_i),
      .wb_rsv_trk_i     (wb_rsv_trk_i),
      .wb_rsv_addr_i    (wb_rsv_addr_i),
      .wb_rsv_ready_o   (wb_rsv_ready_o),
      .wb_cancel_valid_i(wb_cancel_valid_i),
      .wb_cancel_trk_i  (wb_cancel_trk_i),
      .wb_poison_valid_i(wb_poison_valid_i),
      .wb_poison_trk_i  (wb_poison_trk_i),
      .wb_data_o        (wb_data_o),
      .wb_clean_o       (wb_clean_o),
      .din_open_i       (din_open_i),
      .wait_expired_i   (wait_expired_i),
      .ar_addr_i        (ar_addr_i),
      .ar_block_o       (ar_block),
      .wbuf_we_o        (wbuf_we),
      .wbuf_waddr_o     (wbuf_waddr),
      .wbuf_wdata_o     (wbuf_wdata),
      .wr_valid_o       (wr_valid),
      .wr_ready_i       (wr_ready),
      .wr_entry_o       (wr_entry),
      .wr_addr_o        (wr_addr),
      .wr_poison_o      (wr_poison),
      .wr_zero_o        (wr_zero),
      .b_valid_i        (b_valid),
      .b_entry_i        (b_entry),
      .b_error_i        (b_error),
      .dat_err_valid_o  (err_src_valid[1]),
      .dat_err_o        (err_src[1]),
      .wr_err_valid_o   (err_src_valid[2]),
      .wr_err_o         (err_src[2])
  );

  // WRITES
  wf_wb_write u_wb_write (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .slice_id_i     (slice_id_i),
      .init_done_i    (init_done_i),
      .wr_valid_i     (wr_valid),
      .wr_ready_o     (wr_ready),
      .wr_entry_i     (wr_entry),
      .wr_addr_i      (wr_addr),
      .wr_poison_i    (wr_poison),
      .wr_zero_i      (wr_zero),
      .b_valid_o      (b_valid),
      .b_entry_o      (b_entry),
      .b_error_o      (b_error),
      .wbuf_re_o      (wbuf_re),
      .wbuf_raddr_o   (wbuf_raddr),
      .wbuf_rdata_i   (wbuf_rdata),
      .m_axi_awvalid_o(m_axi_awvalid_o),
      .m_axi_awready_i(m_axi_awready_i),
      .m_axi_awid_o   (m_axi_awid_o),
      .m_axi_awaddr_o (m_axi_awaddr_o),
      .m_axi_awlen_o  (m_axi_awlen_o),
      .m_axi_awsize_o (m_axi_awsize_o),
      .m_axi_awburst_o(m_axi_awburst_o),
      .m_axi_wvalid_o (m_axi_wvalid_o),
      .m_axi_wready_i (m_axi_wready_i),
      .m_axi_wdata_o  (m_axi_wdata_o),
      .m_axi_wstrb_o  (m_axi_wstrb_o),
      .m_axi_wlast_o  (m_axi_wlast_o),
      .m_axi_wuser_o  (m_axi_wuser_o),
      .m_axi_bvalid_i (m_axi_bvalid_i),
      .m_axi_bready_o (m_axi_bready_o),
      .m_axi_bid_i    (m_axi_bid_i),
      .m_axi_bresp_i  (m_axi_bresp_i)
  );

  // ERROR EVENTS
  wf_err_merge #(
      .NumSrc(NumErrSrc)
  ) u_err_merge (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .src_valid_i(err_src_valid),
      .src_ready_o(err_src_ready),
      .src_err_i  (err_src),
      .err_valid_o(err_valid_o),
      .err_o      (err_o),
      .lost_o     (err_lost_o)
  );

  // ASSERTIONS
  // None of the error sources can wait, so an event that finds its holding register full is lost.
  `WF_COVER(ErrEventLost_C, |(err_src_valid & ~err_src_ready))
  `WF_ASSERT_KNOWN(ArValidKnown_A, ar_valid_i)
  `WF_ASSERT_KNOWN(DoutValidKnown_A, dout_valid_i)
  `WF_ASSERT_KNOWN(RsvValidKnown_A, wb_rsv_valid_i)
  `WF_ASSERT_KNOWN(CancelValidKnown_A, wb_cancel_valid_i)
  `WF_ASSERT_KNOWN(PoisonValidKnown_A, wb_poison_valid_i)

endmodule
