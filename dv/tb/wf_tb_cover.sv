// Cover points of the test plan at the ports and unit boundaries of the home node.
module wf_tb_cover
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input logic                                       clk_i,
    input logic                                       rst_ni,
    input logic                                       init_done_i,
    // channels
    input logic                                       req_valid_i,
    input req_flit_t                                  req_i,
    input logic          [NumReqClasses-1:0]          req_crd_rtn_i,
    input logic                                       snp_valid_i,
    input snp_flit_t                                  snp_i,
    input logic                                       snp_crd_i,
    input logic          [   RspInLanes-1:0]          rsp_in_valid_i,
    input rsp_in_flit_t  [   RspInLanes-1:0]          rsp_in_i,
    input logic                                       rsp_out_valid_i,
    input rsp_out_flit_t                              rsp_out_i,
    input logic                                       dat_in_valid_i,
    input logic                                       dat_in_crd_rtn_i,
    input logic                                       dat_out_valid_i,
    input dat_out_flit_t                              dat_out_i,
    input logic                                       dat_out_crd_i,
    // AXI
    input logic                                       arvalid_i,
    input logic                                       arready_i,
    input logic                                       rvalid_i,
    input logic          [              1:0]          rresp_i,
    input logic                                       ruser_i,
    input logic                                       awvalid_i,
    input logic                                       awready_i,
    input logic                                       wvalid_i,
    input logic                                       wready_i,
    input logic                                       bvalid_i,
    input logic          [              1:0]          bresp_i,
    // APB
    input logic                                       psel_i,
    input logic                                       penable_i,
    input logic                                       pwrite_i,
    input logic          [     ApbAddrW-1:0]          paddr_i,
    input logic                                       pready_i,
    input logic                                       pslverr_i,
    // allocation, release and commit
    input logic                                       alloc_valid_i,
    input alloc_kind_e                                alloc_kind_i,
    input logic                                       rel_valid_i,
    input home_idx_t                                  rel_idx_i,
    input logic          [   NumHomeIdx-1:0]          rel_fast_i,
    input logic          [              1:0]          move_valid_i,
    input logic          [              1:0][CwW-1:0] move_cw_i,
    input logic                                       res_valid_i,
    input sf_result_t                                 res_i,
    // pools
    input trk_mask_t                                  gen_free_i,
    input logic                                       hoff_free_i,
    input logic          [    NumRcvTrk-1:0]          rcv_free_i,
    input logic                                       binv_avail_i,
    input trk_t                                       binv_trk_i,
    // snoops, queries and timeouts
    input trk_mask_t                                  snp_timeout_i,
    input logic                                       trk_err_valid_i,
    input err_evt_t                                   trk_err_i,
    input logic                                       qry_start_valid_i,
    input logic                                       qry_done_valid_i,
    input logic                                       qry_owner_valid_i,
    // queues
    input logic                                       wait_full_i,
    input logic                                       rcv_post_valid_i,
    input logic                                       rcv_full_i,
    input logic                                       rcv_merge_i
);

  logic active;
  assign active = rst_ni && init_done_i;

  // COMMIT OUTCOMES
  covergroup cg_commit @(posedge clk_i);
    outcome: coverpoint res_i.outcome iff (active && res_valid_i && res_i.kind inside {OP_REQ, OP_REBUILD}) {
      bins done = {RES_DONE};
      bins wait_set = {RES_WAIT_SET};
      bins wait_binv = {RES_WAIT_BINV};
      bins wait_victim = {RES_WAIT_VICTIM};
      bins need_recover = {RES_NEED_RECOVER};
    }
  endgroup

  // ALLOCATION SOURCES
  alloc_new :
  cover property (@(posedge clk_i) active && alloc_valid_i && alloc_kind_i == ALLOC_NEW);
  alloc_handoff :
  cover property (@(posedge clk_i) active && alloc_valid_i && alloc_kind_i == ALLOC_HANDOFF && rel_valid_i);
  alloc_holding_waiter :
  cover property (@(posedge clk_i) active && alloc_valid_i && alloc_kind_i == ALLOC_HANDOFF && !rel_valid_i);
  alloc_recovery :
  cover property (@(posedge clk_i) active && alloc_valid_i && alloc_kind_i == ALLOC_RCV);
  alloc_error :
  cover property (@(posedge clk_i) active && alloc_valid_i && alloc_kind_i == ALLOC_ERROR);
  alloc_binv_spill :
  cover property (@(posedge clk_i) active && res_valid_i && res_i.binv_valid && res_i.binv_trk < trk_t'(BinvTrkBase));

  // TRACKER POOLS
  localparam int unsigned NumCtx = NumRcvTrk;

  logic        [NumCw-1:0] cw_held;
  int unsigned             queries;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      cw_held <= '0;
      queries <= 0;
    end else begin
      logic [NumCw-1:0] held;
      held = cw_held;
      for (int c = 0; c < NumCw; c++) begin
        if (rel_fast_i[NumTrk+c] || (rel_valid_i && rel_idx_i == home_idx_t'(NumTrk + c)))
          held[c] = 1'b0;
      end
      for (int m = 0; m < 2; m++) begin
        if (move_valid_i[m]) held[move_cw_i[m]] = 1'b1;
      end
      cw_held <= held;
      queries <= queries + int'(qry_start_valid_i) - int'(qry_done_valid_i);
    end
  end

  pool_general_empty :
  cover property (@(posedge clk_i) active && gen_free_i == '0);
  pool_handoff_empty :
  cover property (@(posedge clk_i) active && !hoff_free_i);
  pool_binv_reserved_empty :
  cover property (@(posedge clk_i) active && binv_avail_i && binv_trk_i < trk_t'(BinvTrkBase));
  pool_binv_empty :
  cover property (@(posedge clk_i) active && !binv_avail_i);
  pool_recovery_empty :
  cover property (@(posedge clk_i) active && rcv_free_i == '0);
  pool_cw_empty :
  cover property (@(posedge clk_i) active && &cw_held);
  pool_query_empty :
  cover property (@(posedge clk_i) active && queries == NumCtx);

  // QUEUES
  wait_queue_full :
  cover property (@(posedge clk_i) active && wait_full_i);
  recovery_queue_full :
  cover property (@(posedge clk_i) active && rcv_full_i);
  recovery_post_merged :
  cover property (@(posedge clk_i) active && rcv_post_valid_i && rcv_merge_i);
  recovery_post_refused :
  cover property (@(posedge clk_i) active && rcv_post_valid_i && !rcv_merge_i && rcv_full_i);

  // QUERIES
  query_owner :
  cover property (@(posedge clk_i) active && qry_done_valid_i && qry_owner_valid_i);
  query_no_owner :
  cover property (@(posedge clk_i) active && qry_done_valid_i && !qry_owner_valid_i);

  // TIMEOUTS
  // The kind of a timeout is the last thing its home index was seen to wait for at the ports.
  typedef enum logic [2:0] {
    WAIT_NONE,
    WAIT_WB_DATA,
    WAIT_BINV_DATA,
    WAIT_COMP_ACK
  } wait_e;

  snp_op_e [    NumTrk-1:0] snoop_op;
  logic    [    NumTrk-1:0] snoop_sent;
  wait_e   [NumHomeIdx-1:0] waiting;
  logic    [    NumTrk-1:0] timeout_fwd_s_hit;
  logic    [    NumTrk-1:0] timeout_fwd_x_hit;
  logic    [    NumTrk-1:0] timeout_inv_hit;
  logic    [    NumTrk-1:0] timeout_binv_hit;
  logic    [    NumTrk-1:0] timeout_query_hit;
  wait_e                    trk_wait;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      snoop_sent <= '0;
      waiting    <= '0;
    end else begin
      if (snp_valid_i && snp_i.htag.idx < home_idx_t'(NumTrk)) begin
        snoop_op[trk_t'(snp_i.htag.idx)]   <= snp_i.op;
        snoop_sent[trk_t'(snp_i.htag.idx)] <= 1'b1;
      end
      if (rsp_out_valid_i && rsp_out_i.op == RSPO_WB_GO)
        waiting[rsp_out_i.htag.idx] <= WAIT_WB_DATA;
      if (rsp_out_valid_i && rsp_out_i.op inside {RSPO_COMP, RSPO_COMP_UPG})
        waiting[rsp_out_i.htag.idx] <= WAIT_COMP_ACK;
      if (dat_out_valid_i && !dat_out_i.error) waiting[dat_out_i.htag.idx] <= WAIT_COMP_ACK;
      for (int l = 0; l < RspInLanes; l++) begin
        if (rsp_in_valid_i[l] && rsp_in_i[l].op == RSP_BINV_DATA)
          waiting[rsp_in_i[l].htag.idx] <= WAIT_BINV_DATA;
      end
    end
  end

  always_comb begin
    for (int t = 0; t < NumTrk; t++) begin
      timeout_fwd_s_hit[t] = snp_timeout_i[t] && snoop_sent[t] && snoop_op[t] == SNP_FWD_S;
      timeout_fwd_x_hit[t] = snp_timeout_i[t] && snoop_sent[t] && snoop_op[t] == SNP_FWD_X;
      timeout_inv_hit[t]   = snp_timeout_i[t] && snoop_sent[t] && snoop_op[t] == SNP_INV;
      timeout_binv_hit[t]  = snp_timeout_i[t] && snoop_sent[t] && snoop_op[t] == SNP_BINV;
      timeout_query_hit[t] = snp_timeout_i[t] && snoop_sent[t] && snoop_op[t] == SNP_QUERY;
    end
    trk_wait = waiting[trk_err_i.idx];
  end

  timeout_fwd_s :
  cover property (@(posedge clk_i) active && |timeout_fwd_s_hit);
  timeout_fwd_x :
  cover property (@(posedge clk_i) active && |timeout_fwd_x_hit);
  timeout_inv :
  cover property (@(posedge clk_i) active && |timeout_inv_hit);
  timeout_binv :
  cover property (@(posedge clk_i) active && |timeout_binv_hit);
  timeout_query :
  cover property (@(posedge clk_i) active && |timeout_query_hit);
  timeout_wb_data :
  cover property (@(posedge clk_i) active && trk_err_valid_i && trk_err_i.cls == ERR_TIMEOUT &&
                  trk_err_i.idx < home_idx_t'(NumTrk) && trk_wait == WAIT_WB_DATA);
  timeout_binv_data :
  cover property (@(posedge clk_i) active && trk_err_valid_i && trk_err_i.cls == ERR_TIMEOUT &&
                  trk_err_i.idx < home_idx_t'(NumTrk) && trk_wait == WAIT_BINV_DATA);
  timeout_comp_ack_tracker :
  cover property (@(posedge clk_i) active && trk_err_valid_i && trk_err_i.cls == ERR_TIMEOUT &&
                  trk_err_i.idx < home_idx_t'(NumTrk) && trk_wait == WAIT_COMP_ACK);
  timeout_comp_ack_cw :
  cover property (@(posedge clk_i) active && trk_err_valid_i && trk_err_i.cls == ERR_TIMEOUT &&
                  trk_err_i.idx >= home_idx_t'(NumTrk));

  // CREDITS
  // The sender of REQ and DAT in is the fabric, and of SNP and DAT out the home. A class is empty
  // when its sender holds no credit and full when the sender holds every credit of the class. The
  // fabric grants all its SNP and DAT-out credits after reset, so the most the home has held is
  // the class size. Empty counts only once the class was full since reset. DAT in has no empty
  // point, because the home returns each DAT-in credit a fixed three cycles after its beat, so
  // the fabric always keeps at least five of its eight.
  int  req_credits   [NumReqClasses];
  int  dat_in_credits;
  int  snp_credits;
  int  snp_most;
  int  dat_out_credits;
  int  dat_out_most;
  logic [NumReqClasses-1:0] req_filled;
  logic req_class;

  assign req_class = req_i.op == REQ_PUTX;

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      req_credits     <= '{default: 0};
      req_filled      <= '0;
      dat_in_credits  <= 0;
      snp_credits     <= 0;
      snp_most        <= 0;
      dat_out_credits <= 0;
      dat_out_most    <= 0;
    end else begin
      for (int c = 0; c < NumReqClasses; c++) begin
        req_credits[c] <= req_credits[c] + int'(req_crd_rtn_i[c]) -
            int'(req_valid_i && int'(req_class) == c);
      end
      if (req_credits[CLASS_READ] == ReqReadCredits) req_filled[CLASS_READ] <= 1'b1;
      if (req_credits[CLASS_WB] == ReqWbCredits) req_filled[CLASS_WB] <= 1'b1;
      dat_in_credits <= dat_in_credits + int'(dat_in_crd_rtn_i) - int'(dat_in_valid_i);
      snp_credits <= snp_credits + int'(snp_crd_i) - int'(snp_valid_i);
      if (snp_credits > snp_most) snp_most <= snp_credits;
      dat_out_credits <= dat_out_credits + int'(dat_out_crd_i) - int'(dat_out_valid_i);
      if (dat_out_credits > dat_out_most) dat_out_most <= dat_out_credits;
    end
  end

  credit_req_read_empty :
  cover property (@(posedge clk_i) active && req_filled[CLASS_READ] && req_credits[CLASS_READ] == 0);
  credit_req_read_full :
  cover property (@(posedge clk_i) active && req_credits[CLASS_READ] == ReqReadCredits);
  credit_req_wb_empty :
  cover property (@(posedge clk_i) active && req_filled[CLASS_WB] && req_credits[CLASS_WB] == 0);
  credit_req_wb_full :
  cover property (@(posedge clk_i) active && req_credits[CLASS_WB] == ReqWbCredits);
  credit_dat_in_full :
  cover property (@(posedge clk_i) active && dat_in_credits == DatInCredits);
  credit_snp_empty :
  cover property (@(posedge clk_i) active && snp_most > 0 && snp_credits == 0);
  credit_snp_full :
  cover property (@(posedge clk_i) active && snp_most > 0 && snp_credits == snp_most);
  credit_dat_out_empty :
  cover property (@(posedge clk_i) active && dat_out_most > 0 && dat_out_credits == 0);
  credit_dat_out_full :
  cover property (@(posedge clk_i) active && dat_out_most > 0 && dat_out_credits == dat_out_most);

  // AXI
  axi_ar_backpressure :
  cover property (@(posedge clk_i) active && arvalid_i && !arready_i);
  axi_aw_backpressure :
  cover property (@(posedge clk_i) active && awvalid_i && !awready_i);
  axi_w_backpressure :
  cover property (@(posedge clk_i) active && wvalid_i && !wready_i);
  axi_read_error :
  cover property (@(posedge clk_i) active && rvalid_i && rresp_i != AxiRespOkay);
  axi_read_poison :
  cover property (@(posedge clk_i) active && rvalid_i && ruser_i);
  axi_write_error :
  cover property (@(posedge clk_i) active && bvalid_i && bresp_i != AxiRespOkay);

  // APB REGISTERS
  // Sampled on the word address at the end of each access.
  logic [ApbAddrW-3:0] word;
  logic                apb_done;

  assign word     = paddr_i[ApbAddrW-1:2];
  assign apb_done = rst_ni && psel_i && penable_i && pready_i;

  covergroup cg_apb @(posedge clk_i);
    read: coverpoint word iff (apb_done && !pwrite_i) {
      bins id = {'h00};
      bins hwcfg = {'h01};
      bins snp_timeout = {'h04};
      bins scrub_interval = {'h05};
      bins scrub_status = {'h06};
      bins scrub_passes = {'h07};
      bins err_status = {'h08};
      bins err_irq_en = {'h09};
      bins err_overflow = {'h0A};
      bins cnt_clear = {'h0B};
      bins failed_lo = {'h0C};
      bins failed_hi = {'h0D};
      bins dbg_ctrl = {'h10};
      bins dbg_tag = {'h11};
      bins dbg_state = {'h12};
      bins dbg_sharers = {'h13};
      bins inj_ctrl = {'h14};
      bins inj_count = {'h15};
      bins rcv_count = {'h16};
      bins evt_lost = {'h17};
      bins err_count[] = {['h20 : 'h20 + NumErrClasses - 1]};
      bins cap_loc[] = {'h40, 'h44, 'h48, 'h4C, 'h50, 'h54, 'h58, 'h5C, 'h60};
      bins cap_src[] = {'h41, 'h45, 'h49, 'h4D, 'h51, 'h55, 'h59, 'h5D, 'h61};
      bins cap_addr_lo[] = {'h42, 'h46, 'h4A, 'h4E, 'h52, 'h56, 'h5A, 'h5E, 'h62};
      bins cap_addr_hi[] = {'h43, 'h47, 'h4B, 'h4F, 'h53, 'h57, 'h5B, 'h5F, 'h63};
    }
    write: coverpoint word iff (apb_done && pwrite_i) {
      bins id = {'h00};
      bins hwcfg = {'h01};
      bins snp_timeout = {'h04};
      bins scrub_interval = {'h05};
      bins scrub_status = {'h06};
      bins scrub_passes = {'h07};
      bins err_status = {'h08};
      bins err_irq_en = {'h09};
      bins err_overflow = {'h0A};
      bins cnt_clear = {'h0B};
      bins failed_lo = {'h0C};
      bins failed_hi = {'h0D};
      bins dbg_ctrl = {'h10};
      bins dbg_tag = {'h11};
      bins dbg_state = {'h12};
      bins dbg_sharers = {'h13};
      bins inj_ctrl = {'h14};
      bins inj_count = {'h15};
      bins rcv_count = {'h16};
      bins evt_lost = {'h17};
      bins err_count[] = {['h20 : 'h20 + NumErrClasses - 1]};
      bins cap_loc[] = {'h40, 'h44, 'h48, 'h4C, 'h50, 'h54, 'h58, 'h5C, 'h60};
      bins cap_src[] = {'h41, 'h45, 'h49, 'h4D, 'h51, 'h55, 'h59, 'h5D, 'h61};
      bins cap_addr_lo[] = {'h42, 'h46, 'h4A, 'h4E, 'h52, 'h56, 'h5A, 'h5E, 'h62};
      bins cap_addr_hi[] = {'h43, 'h47, 'h4B, 'h4F, 'h53, 'h57, 'h5B, 'h5F, 'h63};
    }
    error: coverpoint pwrite_i iff (apb_done && pslverr_i) {
      bins read = {1'b0}; bins write = {1'b1};
    }
  endgroup

  cg_commit commit_cover = new();
  cg_apb    apb_cover = new();

endmodule

bind wf_home_node wf_tb_cover u_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .init_done_i      (init_done),
    .req_valid_i      (req_valid_i),
    .req_i            (req_i),
    .req_crd_rtn_i    (req_crd_rtn_o),
    .snp_valid_i      (snp_valid_o),
    .snp_i            (snp_o),
    .snp_crd_i        (snp_crd_i),
    .rsp_in_valid_i   (rsp_in_valid_i),
    .rsp_in_i         (rsp_in_i),
    .rsp_out_valid_i  (rsp_out_valid_o),
    .rsp_out_i        (rsp_out_o),
    .dat_in_valid_i   (dat_in_valid_i),
    .dat_in_crd_rtn_i (dat_in_crd_rtn_o),
    .dat_out_valid_i  (dat_out_valid_o),
    .dat_out_i        (dat_out_o),
    .dat_out_crd_i    (dat_out_crd_i),
    .arvalid_i        (m_axi_arvalid_o),
    .arready_i        (m_axi_arready_i),
    .rvalid_i         (m_axi_rvalid_i),
    .rresp_i          (m_axi_rresp_i),
    .ruser_i          (m_axi_ruser_i),
    .awvalid_i        (m_axi_awvalid_o),
    .awready_i        (m_axi_awready_i),
    .wvalid_i         (m_axi_wvalid_o),
    .wready_i         (m_axi_wready_i),
    .bvalid_i         (m_axi_bvalid_i),
    .bresp_i          (m_axi_bresp_i),
    .psel_i           (apb_psel_i),
    .penable_i        (apb_penable_i),
    .pwrite_i         (apb_pwrite_i),
    .paddr_i          (apb_paddr_i),
    .pready_i         (apb_pready_o),
    .pslverr_i        (apb_pslverr_o),
    .alloc_valid_i    (alloc_valid),
    .alloc_kind_i     (alloc_kind),
    .rel_valid_i      (rel_valid),
    .rel_idx_i        (rel_idx),
    .rel_fast_i       (rel_fast),
    .move_valid_i     (move_valid),
    .move_cw_i        (move_cw),
    .res_valid_i      (res_valid),
    .res_i            (res),
    .gen_free_i       (gen_free),
    .hoff_free_i      (hoff_free),
    .rcv_free_i       (rcv_free),
    .binv_avail_i     (binv_avail),
    .binv_trk_i       (binv_trk),
    .snp_timeout_i    (snp_timeout),
    .trk_err_valid_i  (trk_err_valid),
    .trk_err_i        (trk_err),
    .qry_start_valid_i(qry_start_valid),
    .qry_done_valid_i (qry_done_valid),
    .qry_owner_valid_i(qry_owner_valid),
    // The queue states live inside the ingress and RAS units.
    .wait_full_i      (u_req_ingress.u_wait_queue.full_o),
    .rcv_post_valid_i (rcv_post_valid),
    .rcv_full_i       (u_ras.u_rcv_queue.full),
    .rcv_merge_i      (u_ras.u_rcv_queue.merge)
);
