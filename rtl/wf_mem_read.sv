// Memory reads: AR issue with a skid register, R beats into the read buffer and read completion.
`include "wf_assert.svh"

module wf_mem_read
  import wf_pkg::*;
#(
    localparam int unsigned RbufAddrW = TrkW + 1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      init_done_i,

    // READ REQUESTS
    input  logic        ar_valid_i,
    input  trk_t        ar_trk_i,
    input  local_addr_t ar_addr_i,
    input  logic        ar_block_i,    // line is in the writeback buffer
    output logic        ar_ready_o,
    output trk_mask_t   rd_done_o,
    output trk_mask_t   rd_poison_o,
    output trk_mask_t   slot_poison_o,

    // READ BUFFER WRITE PORT
    output logic                  rbuf_we_o,
    output logic  [RbufAddrW-1:0] rbuf_waddr_o,
    output data_t                 rbuf_wdata_o,

    // AXI AR AND R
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

    // ERRORS
    output logic     err_valid_o,
    output err_evt_t err_o
);

  // AR OUTPUT AND SKID
  logic                ar_accept;
  logic                ar_out_valid_q;
  trk_t                ar_out_trk_q;
  logic [AxiAddrW-1:0] ar_out_addr_q;
  logic                ar_skid_valid_q;
  trk_t                ar_skid_trk_q;
  logic [AxiAddrW-1:0] ar_skid_addr_q;
  logic [AxiAddrW-1:0] ar_in_addr;
  logic                ar_out_free;

  assign ar_ready_o  = !ar_skid_valid_q && !ar_block_i;
  assign ar_accept   = ar_valid_i && ar_ready_o;
  assign ar_in_addr  = {local_line(ar_addr_i, slice_id_i), LineOffsetW'(0)};
  assign ar_out_free = !ar_out_valid_q || m_axi_arready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_out_valid_q  <= 1'b0;
      ar_skid_valid_q <= 1'b0;
    end else if (ar_out_free) begin
      ar_out_valid_q  <= ar_skid_valid_q || ar_accept;
      ar_skid_valid_q <= 1'b0;
    end else if (ar_accept) begin
      ar_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ar_out_free) begin
      if (ar_skid_valid_q) begin
        ar_out_trk_q  <= ar_skid_trk_q;
        ar_out_addr_q <= ar_skid_addr_q;
      end else if (ar_accept) begin
        ar_out_trk_q  <= ar_trk_i;
        ar_out_addr_q <= ar_in_addr;
      end
    end else if (ar_accept) begin
      ar_skid_trk_q  <= ar_trk_i;
      ar_skid_addr_q <= ar_in_addr;
    end
  end

  assign m_axi_arvalid_o = ar_out_valid_q;
  assign m_axi_arid_o = AxiIdW'(ar_out_trk_q);
  assign m_axi_araddr_o = ar_out_addr_q;
  assign m_axi_arlen_o = AxiLen;
  assign m_axi_arsize_o = AxiSize;
  assign m_axi_arburst_o = AxiBurstIncr;

  // R REGISTER
  logic  r_valid_q;
  logic  r_ready_q;
  trk_t  r_trk_q;
  data_t r_data_q;
  logic  r_error_q;
  logic  r_poison_q;
  logic  r_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      r_ready_q <= 1'b0;
      r_valid_q <= 1'b0;
    end else begin
      r_ready_q <= init_done_i;
      r_valid_q <= m_axi_rvalid_i && r_ready_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (m_axi_rvalid_i && r_ready_q) begin
      r_trk_q <= trk_t'(m_axi_rid_i);
      r_data_q <= m_axi_rdata_i;
      r_error_q <= (m_axi_rresp_i != AxiRespOkay);
      r_poison_q <= m_axi_ruser_i || (m_axi_rresp_i != AxiRespOkay);
      r_last_q <= m_axi_rlast_i;
    end
  end

  assign m_axi_rready_o = r_ready_q;

  // READ SLOTS
  trk_mask_t outstanding_q;  // AR accepted, second beat not yet in
  trk_mask_t beat_q;  // next beat of the slot
  trk_mask_t acc_poison_q;
  trk_mask_t acc_error_q;
  trk_mask_t slot_poison_q;
  logic      r_second;

  assign r_second = r_valid_q && beat_q[r_trk_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
      beat_q <= '0;
      acc_poison_q <= '0;
      acc_error_q <= '0;
      slot_poison_q <= '0;
      rd_done_o <= '0;
      rd_poison_o <= '0;
    end else begin
      rd_done_o   <= '0;
      rd_poison_o <= '0;
      if (ar_accept) begin
        outstanding_q[ar_trk_i] <= 1'b1;
      end
      if (r_valid_q) begin
        beat_q[r_trk_q] <= !beat_q[r_trk_q];
        if (r_second) begin
          outstanding_q[r_trk_q] <= 1'b0;
          rd_done_o[r_trk_q] <= 1'b1;
          rd_poison_o[r_trk_q] <= acc_poison_q[r_trk_q] || r_poison_q;
          slot_poison_q[r_trk_q] <= acc_poison_q[r_trk_q] || r_poison_q;
        end else begin
          acc_poison_q[r_trk_q] <= r_poison_q;
          acc_error_q[r_trk_q]  <= r_error_q;
        end
      end
    end
  end

  assign slot_poison_o = slot_poison_q;
  assign rbuf_we_o = r_valid_q;
  assign rbuf_waddr_o = {r_trk_q, beat_q[r_trk_q]};
  assign rbuf_wdata_o = r_data_q;

  // READ ERROR EVENT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_o <= 1'b0;
      err_o <= '0;
    end else begin
      err_valid_o <= r_second && (acc_error_q[r_trk_q] || r_error_q);
      err_o <= '0;
      err_o.cls <= ERR_AXI_RD;
      err_o.idx <= home_idx_t'(r_trk_q);
    end
  end

  // ASSERTIONS
  `WF_ASSERT(ArStable_A, m_axi_arvalid_o && !m_axi_arready_i |=> m_axi_arvalid_o && $stable
                         (m_axi_arid_o) && $stable(m_axi_araddr_o))
  `WF_ASSERT_NEVER(ArWhileOutstanding_A, ar_accept && outstanding_q[ar_trk_i])
  `WF_ASSERT_NEVER(RBeatUnexpected_A, r_valid_q && !outstanding_q[r_trk_q])
  `WF_ASSERT_NEVER(RLastMismatch_A, r_valid_q && (r_last_q != beat_q[r_trk_q]))
  `WF_ASSERT_KNOWN(ArValidKnown_A, m_axi_arvalid_o)
  `WF_ASSERT_KNOWN(RValidKnown_A, m_axi_rvalid_i)

endmodule
