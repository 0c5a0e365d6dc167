module wf_tb;

  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_tb_pkg::*;

  logic                              clk = 1'b0;
  logic                              rst_n = 1'b1;

  // DUT PORTS
  slice_id_t                         slice_id;
  logic                              req_valid = 1'b0;
  req_flit_t                         req;
  logic          [NumReqClasses-1:0] req_crd_rtn;
  logic                              snp_valid;
  snp_flit_t                         snp;
  logic                              snp_crd = 1'b0;
  logic          [   RspInLanes-1:0] rsp_in_valid = '0;
  rsp_in_flit_t  [   RspInLanes-1:0] rsp_in;
  logic                              rsp_out_valid;
  rsp_out_flit_t                     rsp_out;
  logic                              dat_in_valid = 1'b0;
  dat_in_flit_t                      dat_in;
  logic                              dat_in_crd_rtn;
  logic                              dat_out_valid;
  dat_out_flit_t                     dat_out;
  logic                              dat_out_crd = 1'b0;
  logic                              arvalid;
  logic                              arready = 1'b0;
  logic          [       AxiIdW-1:0] arid;
  logic          [     AxiAddrW-1:0] araddr;
  logic          [              7:0] arlen;
  logic          [              2:0] arsize;
  logic          [              1:0] arburst;
  logic                              rvalid = 1'b0;
  logic                              rready;
  logic          [       AxiIdW-1:0] rid;
  data_t                             rdata;
  logic          [              1:0] rresp;
  logic                              rlast;
  logic                              ruser;
  logic                              awvalid;
  logic                              awready = 1'b0;
  logic          [       AxiIdW-1:0] awid;
  logic          [     AxiAddrW-1:0] awaddr;
  logic          [              7:0] awlen;
  logic          [              2:0] awsize;
  logic          [              1:0] awburst;
  logic                              wvalid;
  logic                              wready = 1'b0;
  data_t                             wdata;
  logic          [      DataW/8-1:0] wstrb;
  logic                              wlast;
  logic                              wuser;
  logic                              bvalid = 1'b0;
  logic                              bready;
  logic          [       AxiIdW-1:0] bid;
  logic          [              1:0] bresp;
  logic                              psel = 1'b0;
  logic                              penable = 1'b0;
  logic                              pwrite;
  logic          [     ApbAddrW-1:0] paddr;
  logic          [     ApbDataW-1:0] pwdata;
  logic          [   ApbDataW/8-1:0] pstrb;
  logic          [              2:0] pprot;
  logic          [     ApbDataW-1:0] prdata;
  logic                              pready;
  logic                              pslverr;
  logic                              irq;

  wf_tb_env                          env;
  dut_out_t                          sampled;

  always #5 clk = ~clk;

  wf_home_node u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      (slice_id),
      .req_valid_i     (req_valid),
      .req_i           (req),
      .req_crd_rtn_o   (req_crd_rtn),
      .snp_valid_o     (snp_valid),
      .snp_o           (snp),
      .snp_crd_i       (snp_crd),
      .rsp_in_valid_i  (rsp_in_valid),
      .rsp_in_i        (rsp_in),
      .rsp_out_valid_o (rsp_out_valid),
      .rsp_out_o       (rsp_out),
      .dat_in_valid_i  (dat_in_valid),
      .dat_in_i        (dat_in),
      .dat_in_crd_rtn_o(dat_in_crd_rtn),
      .dat_out_valid_o (dat_out_valid),
      .dat_out_o       (dat_out),
      .dat_out_crd_i   (dat_out_crd),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (arready),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_rvalid_i  (rvalid),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     (rid),
      .m_axi_rdata_i   (rdata),
      .m_axi_rresp_i   (rresp),
      .m_axi_rlast_i   (rlast),
      .m_axi_ruser_i   (ruser),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (awready),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (wready),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wuser_o   (wuser),
      .m_axi_bvalid_i  (bvalid),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     (bid),
      .m_axi_bresp_i   (bresp),
      .apb_psel_i      (psel),
      .apb_penable_i   (penable),
      .apb_pwrite_i    (pwrite),
      .apb_paddr_i     (paddr),
      .apb_pwdata_i    (pwdata),
      .apb_pstrb_i     (pstrb),
      .apb_pprot_i     (pprot),
      .apb_prdata_o    (prdata),
      .apb_pready_o    (pready),
      .apb_pslverr_o   (pslverr),
      .irq_o           (irq)
  );

  // CYCLE
  // Outputs are read before the edge updates them and inputs change with nonblocking assignments.
  always @(posedge clk) begin
    dut_in_t d;
    sampled.req_crd_rtn = req_crd_rtn;
    sampled.snp_valid = snp_valid;
    sampled.snp = snp;
    sampled.rsp_out_valid = rsp_out_valid;
    sampled.rsp_out = rsp_out;
    sampled.dat_in_crd_rtn = dat_in_crd_rtn;
    sampled.dat_out_valid = dat_out_valid;
    sampled.dat_out = dat_out;
    sampled.arvalid = arvalid;
    sampled.arid = arid;
    sampled.araddr = araddr;
    sampled.arlen = arlen;
    sampled.arsize = arsize;
    sampled.arburst = arburst;
    sampled.rready = rready;
    sampled.awvalid = awvalid;
    sampled.awid = awid;
    sampled.awaddr = awaddr;
    sampled.awlen = awlen;
    sampled.awsize = awsize;
    sampled.awburst = awburst;
    sampled.wvalid = wvalid;
    sampled.wdata = wdata;
    sampled.wstrb = wstrb;
    sampled.wlast = wlast;
    sampled.wuser = wuser;
    sampled.bready = bready;
    sampled.prdata = prdata;
    sampled.pready = pready;
    sampled.pslverr = pslverr;
    sampled.irq = irq;

    env.step(sampled);
    d = env.drv;

    rst_n <= d.rst_n;
    req_valid <= d.req_valid;
    req <= d.req;
    snp_crd <= d.snp_crd;
    rsp_in_valid <= d.rsp_in_valid;
    rsp_in <= d.rsp_in;
    dat_in_valid <= d.dat_in_valid;
    dat_in <= d.dat_in;
    dat_out_crd <= d.dat_out_crd;
    arready <= d.arready;
    rvalid <= d.rvalid;
    rid <= d.rid;
    rdata <= d.rdata;
    rresp <= d.rresp;
    rlast <= d.rlast;
    ruser <= d.ruser;
    awready <= d.awready;
    wready <= d.wready;
    bvalid <= d.bvalid;
    bid <= d.bid;
    bresp <= d.bresp;
    psel <= d.psel;
    penable <= d.penable;
    pwrite <= d.pwrite;
    paddr <= d.paddr;
    pwdata <= d.pwdata;
    pstrb <= d.pstrb;
    pprot <= d.pprot;

    if (env.phase == wf_tb_env::PH_DONE) begin
      bit passed;
      passed = env.finish();
      $display("%s %s seed %0d", passed ? "PASS" : "FAIL", env.cfg.test, env.cfg.seed);
      if (!passed) $error("test %s failed", env.cfg.test);
      $finish;
    end
  end

  // RACE COUNTER OF A CLEAR SWEEP
  // Read between edges, so the count is settled. A netlist has no race counters bound into it.
`ifndef WF_TB_NETLIST
  function automatic longint unsigned race_count(string name);
    foreach (u_dut.u_race_cover.count[n])
    if (u_dut.u_race_cover.Names[n] == name) return u_dut.u_race_cover.count[n];
    return 0;
  endfunction
`else
  function automatic longint unsigned race_count(string name);
    return 0;
  endfunction
`endif

  always @(negedge clk) begin
    if (env != null && env.clear_race != "") env.clear_race_count = race_count(env.clear_race);
  end

  // A real falling edge, so the asynchronous reset acts before the first clock.
  initial #1 rst_n = 1'b0;

  initial begin
    env = new();
    slice_id = slice_id_t'(env.cfg.slice);
    req = '0;
    rsp_in = '0;
    dat_in = '0;
    rid = '0;
    rdata = '0;
    rresp = '0;
    rlast = 1'b0;
    ruser = 1'b0;
    bid = '0;
    bresp = '0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    pprot = '0;
  end

  // AXI HANDSHAKES
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst}
  ))
  else $error("ARVALID dropped or AR changed before ARREADY");

  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst}
  ))
  else $error("AWVALID dropped or AW changed before AWREADY");

  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast, wuser}
  ))
  else $error("WVALID dropped or W changed before WREADY");

  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("PREADY unknown in an access phase");

  // COVERAGE
  covergroup cg_completion @(posedge clk);
    option.per_instance = 1;
    cp_rsp_op: coverpoint rsp_out.op iff (rsp_out_valid && rst_n) {
      bins comp = {RSPO_COMP};
      bins comp_upg = {RSPO_COMP_UPG};
      bins wb_go = {RSPO_WB_GO};
      bins wb_stale = {RSPO_WB_STALE};
      bins wb_err = {RSPO_WB_ERR};
    }
    cp_dat_grant: coverpoint dat_out.grant iff (dat_out_valid && rst_n);
    cp_dat_poison: coverpoint dat_out.poison iff (dat_out_valid && rst_n);
    x_grant_poison: cross cp_dat_grant, cp_dat_poison;
    cp_snp_op: coverpoint snp.op iff (snp_valid && rst_n) {
      bins fwd_s = {SNP_FWD_S};
      bins fwd_x = {SNP_FWD_X};
      bins inv = {SNP_INV};
      bins binv = {SNP_BINV};
    }
  endgroup

  cg_completion cg = new();

endmodule
