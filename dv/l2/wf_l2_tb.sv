module wf_l2_tb;

  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
  import wf_l2_tb_pkg::*;

  logic                                       clk = 1'b0;
  logic                                       rst_n = 1'b1;

  // DUT PORTS
  logic                                       core_req_valid = 1'b0;
  logic                                       core_req_ready;
  core_req_t                                  core_req;
  logic                                       core_rsp_valid;
  core_rsp_t                                  core_rsp;
  logic                                       req_valid;
  req_flit_t                                  req;
  logic                    [NumReqClasses-1:0] req_crd = '0;
  logic                                       snp_valid = 1'b0;
  snp_flit_t                                  snp;
  logic                                       snp_crd_rtn;
  logic                                       rsp_out_valid;
  rsp_in_flit_t                               rsp_out;
  slice_id_t                                  rsp_out_slice;
  logic                                       rsp_in_valid = 1'b0;
  rsp_out_flit_t                              rsp_in;
  logic                                       dat_out_valid;
  l2_dat_out_t                                dat_out;
  slice_id_t                                  dat_out_slice;
  logic                                       dat_out_crd = 1'b0;
  logic                                       dat_in_valid = 1'b0;
  l2_dat_in_t                                 dat_in;
  logic                                       psel = 1'b0;
  logic                                       penable = 1'b0;
  logic                                       pwrite = 1'b0;
  logic                    [     ApbAddrW-1:0] paddr = '0;
  logic                    [     ApbDataW-1:0] pwdata = '0;
  logic                    [   ApbDataW/8-1:0] pstrb = '0;
  logic                    [              2:0] pprot = '0;
  logic                    [     ApbDataW-1:0] prdata;
  logic                                       pready;
  logic                                       pslverr;
  logic                                       irq;

  wf_l2_tb_env                                env;
  dut_out_t                                   sampled;

  always #5 clk = ~clk;

  wf_l2 u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .agent_id_i      (env_agent()),
      .core_req_valid_i(core_req_valid),
      .core_req_ready_o(core_req_ready),
      .core_req_i      (core_req),
      .core_rsp_valid_o(core_rsp_valid),
      .core_rsp_o      (core_rsp),
      .req_valid_o     (req_valid),
      .req_o           (req),
      .req_crd_i       (req_crd),
      .snp_valid_i     (snp_valid),
      .snp_i           (snp),
      .snp_crd_rtn_o   (snp_crd_rtn),
      .rsp_out_valid_o (rsp_out_valid),
      .rsp_out_o       (rsp_out),
      .rsp_out_slice_o (rsp_out_slice),
      .rsp_in_valid_i  (rsp_in_valid),
      .rsp_in_i        (rsp_in),
      .dat_out_valid_o (dat_out_valid),
      .dat_out_o       (dat_out),
      .dat_out_slice_o (dat_out_slice),
      .dat_out_crd_i   (dat_out_crd),
      .dat_in_valid_i  (dat_in_valid),
      .dat_in_i        (dat_in),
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

  function automatic agent_t env_agent();
    return agent_t'(NumAgents > 16 ? 37 : 5);
  endfunction

  // CYCLE
  // Outputs are read before the edge updates them and inputs change with nonblocking assignments.
  always @(posedge clk) begin
    if (env != null) begin
      sampled.core_req_ready = core_req_ready;
      sampled.core_rsp_valid = core_rsp_valid;
      sampled.core_rsp = core_rsp;
      sampled.req_valid = req_valid;
      sampled.req = req;
      sampled.snp_crd_rtn = snp_crd_rtn;
      sampled.rsp_out_valid = rsp_out_valid;
      sampled.rsp_out = rsp_out;
      sampled.rsp_out_slice = rsp_out_slice;
      sampled.dat_out_valid = dat_out_valid;
      sampled.dat_out = dat_out;
      sampled.dat_out_slice = dat_out_slice;
      sampled.irq = irq;
      env.step(sampled, rst_n);
      core_req_valid <= env.drv.core_req_valid;
      core_req <= env.drv.core_req;
      req_crd <= env.drv.req_crd;
      snp_valid <= env.drv.snp_valid;
      snp <= env.drv.snp;
      rsp_in_valid <= env.drv.rsp_in_valid;
      rsp_in <= env.drv.rsp_in;
      dat_out_crd <= env.drv.dat_out_crd;
      dat_in_valid <= env.drv.dat_in_valid;
      dat_in <= env.drv.dat_in;
    end
  end

  // A real falling edge, so the asynchronous reset acts before the first clock.
  initial #1 rst_n = 1'b0;

  initial begin
    core_req = '0;
    snp = '0;
    rsp_in = '0;
    dat_in = '0;
  end

  // HANDSHAKES
  a_core_req_hold :
  assert property (@(posedge clk) disable iff (!rst_n) core_req_valid && !core_req_ready |=>
                   core_req_valid && $stable(core_req))
  else $error("the core model dropped or changed a request before it was accepted");

  a_apb_ready :
  assert property (@(posedge clk) disable iff (!rst_n) psel && penable |-> !$isunknown(pready))
  else $error("PREADY unknown in an access phase");

  a_apb_reset :
  assert property (@(posedge clk) !rst_n && $past(!rst_n) |-> pready !== 1'b1)
  else $error("PREADY high in reset");

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n)
                   !$isunknown({core_req_ready, core_rsp_valid, req_valid, snp_crd_rtn,
                                rsp_out_valid, dat_out_valid, irq}))
  else $error("an output valid of the L2 is unknown");

  `include "wf_l2_tb_apb.svh"
  `include "wf_l2_tb_tests.svh"

endmodule
