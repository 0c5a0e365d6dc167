// Netlist bench that leaves reset from unknown state with idle inputs and checks the control outputs.

module wf_reset_x_tb;
  import wf_cfg_pkg::*;
  import wf_pkg::*;

  localparam int unsigned ResetCycles = 8;
  localparam int unsigned CheckCycles = 3000;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'bx;
  int unsigned unknown_count = 0;

  always #5 clk = ~clk;

  // DUT PORTS
  logic [NumReqClasses-1:0] req_crd_rtn;
  logic snp_valid;
  snp_flit_t snp;
  logic rsp_out_valid;
  rsp_out_flit_t rsp_out;
  logic dat_in_crd_rtn;
  logic dat_out_valid;
  dat_out_flit_t dat_out;
  logic arvalid;
  logic [AxiIdW-1:0] arid;
  logic [AxiAddrW-1:0] araddr;
  logic [7:0] arlen;
  logic [2:0] arsize;
  logic [1:0] arburst;
  logic rready;
  logic awvalid;
  logic [AxiIdW-1:0] awid;
  logic [AxiAddrW-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic wvalid;
  data_t wdata;
  logic [DataW/8-1:0] wstrb;
  logic wlast;
  logic wuser;
  logic bready;
  logic [ApbDataW-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  wf_home_node u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .slice_id_i      ('0),
      .req_valid_i     (1'b0),
      .req_i           ('0),
      .req_crd_rtn_o   (req_crd_rtn),
      .snp_valid_o     (snp_valid),
      .snp_o           (snp),
      .snp_crd_i       (1'b0),
      .rsp_in_valid_i  ('0),
      .rsp_in_i        ('0),
      .rsp_out_valid_o (rsp_out_valid),
      .rsp_out_o       (rsp_out),
      .dat_in_valid_i  (1'b0),
      .dat_in_i        ('0),
      .dat_in_crd_rtn_o(dat_in_crd_rtn),
      .dat_out_valid_o (dat_out_valid),
      .dat_out_o       (dat_out),
      .dat_out_crd_i   (1'b0),
      .m_axi_arvalid_o (arvalid),
      .m_axi_arready_i (1'b0),
      .m_axi_arid_o    (arid),
      .m_axi_araddr_o  (araddr),
      .m_axi_arlen_o   (arlen),
      .m_axi_arsize_o  (arsize),
      .m_axi_arburst_o (arburst),
      .m_axi_rvalid_i  (1'b0),
      .m_axi_rready_o  (rready),
      .m_axi_rid_i     ('0),
      .m_axi_rdata_i   ('0),
      .m_axi_rresp_i   ('0),
      .m_axi_rlast_i   (1'b0),
      .m_axi_ruser_i   (1'b0),
      .m_axi_awvalid_o (awvalid),
      .m_axi_awready_i (1'b0),
      .m_axi_awid_o    (awid),
      .m_axi_awaddr_o  (awaddr),
      .m_axi_awlen_o   (awlen),
      .m_axi_awsize_o  (awsize),
      .m_axi_awburst_o (awburst),
      .m_axi_wvalid_o  (wvalid),
      .m_axi_wready_i  (1'b0),
      .m_axi_wdata_o   (wdata),
      .m_axi_wstrb_o   (wstrb),
      .m_axi_wlast_o   (wlast),
      .m_axi_wuser_o   (wuser),
      .m_axi_bvalid_i  (1'b0),
      .m_axi_bready_o  (bready),
      .m_axi_bid_i     ('0),
      .m_axi_bresp_i   ('0),
      .apb_psel_i      (1'b0),
      .apb_penable_i   (1'b0),
      .apb_pwrite_i    (1'b0),
      .apb_paddr_i     ('0),
      .apb_pwdata_i    ('0),
      .apb_pstrb_i     ('0),
      .apb_pprot_i     ('0),
      .apb_prdata_o    (prdata),
      .apb_pready_o    (pready),
      .apb_pslverr_o   (pslverr),
      .irq_o           (irq)
  );

  // CONTROL OUTPUTS
  typedef struct {
    string name;
    logic  value;
  } control_t;

  function automatic void check_controls(int unsigned cycle, ref int unsigned unknown_count);
    control_t controls[$];
    for (int unsigned index = 0; index < NumReqClasses; index++) begin
      controls.push_back('{$sformatf("req_crd_rtn_o[%0d]", index), req_crd_rtn[index]});
    end
    controls.push_back('{"snp_valid_o", snp_valid});
    controls.push_back('{"rsp_out_valid_o", rsp_out_valid});
    controls.push_back('{"dat_in_crd_rtn_o", dat_in_crd_rtn});
    controls.push_back('{"dat_out_valid_o", dat_out_valid});
    controls.push_back('{"m_axi_arvalid_o", arvalid});
    controls.push_back('{"m_axi_rready_o", rready});
    controls.push_back('{"m_axi_awvalid_o", awvalid});
    controls.push_back('{"m_axi_wvalid_o", wvalid});
    controls.push_back('{"m_axi_bready_o", bready});
    controls.push_back('{"apb_pready_o", pready});
    controls.push_back('{"apb_pslverr_o", pslverr});
    controls.push_back('{"irq_o", irq});
    foreach (controls[index]) begin
      if ($isunknown(controls[index].value)) begin
        unknown_count++;
        if (unknown_count <= 20) begin
          $error("%s is %b %0d cycles after reset", controls[index].name, controls[index].value,
                 cycle);
        end
      end
    end
  endfunction

  // SEQUENCE
  // Reset falls from unknown before the first clock, so the asynchronous clears act at once.
  initial begin
    #1 rst_n = 1'b0;
    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;
    for (int unsigned cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      check_controls(cycle, unknown_count);
    end
    if (unknown_count == 0) begin
      $display("PASS reset from unknown state, %0d cycles with every control output known",
               CheckCycles);
    end else begin
      $error("%0d unknown control outputs in %0d cycles after reset", unknown_count, CheckCycles);
    end
    $finish;
  end

endmodule
