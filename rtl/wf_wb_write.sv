// Memory writes: AW and two W beats per writeback entry on one AWID, and B responses in order.
`include "wf_assert.svh"

module wf_wb_write
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned EntryW = (WbDepth > 1) ? $clog2(WbDepth) : 1,
    localparam int unsigned WbufAddrW = EntryW + 1
) (
    input logic      clk_i,
    input logic      rst_ni,
    input slice_id_t slice_id_i,
    input logic      init_done_i,

    // WRITE REQUESTS
    input  logic                     wr_valid_i,
    output logic                     wr_ready_o,
    input  logic        [EntryW-1:0] wr_entry_i,
    input  local_addr_t              wr_addr_i,
    input  logic                     wr_poison_i,
    input  logic                     wr_zero_i,    // send zero data
    output logic                     b_valid_o,
    output logic        [EntryW-1:0] b_entry_o,
    output logic                     b_error_o,

    // WRITEBACK BUFFER READ PORT
    output logic                  wbuf_re_o,
    output logic  [WbufAddrW-1:0] wbuf_raddr_o,
    input  data_t                 wbuf_rdata_i,

    // AXI AW, W AND B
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
    input  logic  [         1:0] m_axi_bresp_i
);

  // WRITE ACCEPT
  logic                aw_valid_q;
  logic [AxiAddrW-1:0] aw_addr_q;
  logic                job_valid_q;  // beats of the current write still to read
  logic [  EntryW-1:0] job_entry_q;
  logic                job_beat_q;
  logic                job_poison_q;
  logic                job_zero_q;
  logic                beat_read;
  logic                wr_accept;
  logic                bq_ready;

  assign wr_ready_o = (!aw_valid_q || m_axi_awready_i) &&
      (!job_valid_q || (beat_read && job_beat_q)) && bq_ready;
  assign wr_accept = wr_valid_i && wr_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_valid_q  <= 1'b0;
      job_valid_q <= 1'b0;
      job_beat_q  <= 1'b0;
    end else begin
      if (wr_accept) begin
        aw_valid_q <= 1'b1;
      end else if (m_axi_awready_i) begin
        aw_valid_q <= 1'b0;
      end
      if (wr_accept) begin
        job_valid_q <= 1'b1;
        job_beat_q  <= 1'b0;
      end else if (beat_read) begin
        job_valid_q <= !job_beat_q;
        job_beat_q  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (wr_accept) begin
      aw_addr_q <= {local_line(wr_addr_i, slice_id_i), LineOffsetW'(0)};
      job_entry_q <= wr_entry_i;
      job_poison_q <= wr_poison_i;
      job_zero_q <= wr_zero_i;
    end
  end

  assign m_axi_awvalid_o = aw_valid_q;
  assign m_axi_awid_o = '0;
  assign m_axi_awaddr_o = aw_addr_q;
  assign m_axi_awlen_o = AxiLen;
  assign m_axi_awsize_o = AxiSize;
  assign m_axi_awburst_o = AxiBurstIncr;

  // BEAT READ
  // A beat is read only when the two W registers can take it a cycle later, counting a beat
  // that leaves on the port this cycle.
  logic read_valid_q;
  logic read_last_q;
  logic read_poison_q;
  logic read_zero_q;
  logic w_out_valid_q;
  logic w_skid_valid_q;
  logic w_out_take;
  logic [1:0] w_used;

  assign w_out_take = w_out_valid_q && m_axi_wready_i;
  assign w_used = 2'(w_out_valid_q) + 2'(w_skid_valid_q) + 2'(read_valid_q) - 2'(w_out_take);
  assign beat_read = job_valid_q && (w_used < 2'd2);
  assign wbuf_re_o = beat_read && !job_zero_q;
  assign wbuf_raddr_o = {job_entry_q, job_beat_q};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= 1'b0;
    end else begin
      read_valid_q <= beat_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat_read) begin
      read_last_q   <= job_beat_q;
      read_poison_q <= job_poison_q;
      read_zero_q   <= job_zero_q;
    end
  end

  // W OUTPUT AND SKID
  typedef struct packed {
    logic  last;
    logic  poison;
    data_t data;
  } w_beat_t;

  w_beat_t read_beat;
  w_beat_t w_out_q;
  w_beat_t w_skid_q;
  logic    w_out_free;

  assign read_beat.last = read_last_q;
  assign read_beat.poison = read_poison_q;
  assign read_beat.data = read_zero_q ? '0 : wbuf_rdata_i;
  assign w_out_free = !w_out_valid_q || m_axi_wready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_out_valid_q  <= 1'b0;
      w_skid_valid_q <= 1'b0;
    end else if (w_out_free) begin
      w_out_valid_q  <= w_skid_valid_q || read_valid_q;
      w_skid_valid_q <= w_skid_valid_q && read_valid_q;
    end else if (read_valid_q) begin
      w_skid_valid_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_out_free) begin
      if (w_skid_valid_q) begin
        w_out_q <= w_skid_q;
        if (read_valid_q) begin
          w_skid_q <= read_beat;
        end
      end else if (read_valid_q) begin
        w_out_q <= read_beat;
      end
    end else if (read_valid_q) begin
      w_skid_q <= read_beat;
    end
  end

  assign m_axi_wvalid_o = w_out_valid_q;
  assign m_axi_wdata_o  = w_out_q.data;
  assign m_axi_wstrb_o  = '1;
  assign m_axi_wlast_o  = w_out_q.last;
  assign m_axi_wuser_o  = w_out_q.poison;

  // B RESPONSES
  logic              b_valid_q;
  logic              b_ready_q;
  logic              b_error_q;
  logic              bq_valid;
  logic [EntryW-1:0] bq_head;

  wf_fifo #(
      .Width(EntryW),
      .Depth(WbDepth)
  ) u_b_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (wr_accept),
      .in_ready_o (bq_ready),
      .in_data_i  (wr_entry_i),
      .out_valid_o(bq_valid),
      .out_ready_i(b_valid_q),
      .out_data_o (bq_head)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_ready_q <= 1'b0;
      b_valid_q <= 1'b0;
      b_error_q <= 1'b0;
    end else begin
      b_ready_q <= init_done_i;
      b_valid_q <= m_axi_bvalid_i && b_ready_q;
      b_error_q <= m_axi_bresp_i != AxiRespOkay;
    end
  end

  assign m_axi_bready_o = b_ready_q;
  assign b_valid_o = b_valid_q;
  assign b_entry_o = bq_head;
  assign b_error_o = b_error_q;

  // ASSERTIONS
  `WF_ASSERT(AwStable_A, m_axi_awvalid_o && !m_axi_awready_i |=> m_axi_awvalid_o && $stable
                         (m_axi_awaddr_o))
  `WF_ASSERT(WStable_A, m_axi_wvalid_o && !m_axi_wready_i |=> m_axi_wvalid_o && $stable
                        (m_axi_wdata_o) && $stable(m_axi_wlast_o) && $stable(m_axi_wuser_o))
  `WF_ASSERT(WrReqStable_A, wr_valid_i && !wr_ready_o |=> wr_valid_i && $stable(wr_entry_i))
  `WF_ASSERT_NEVER(BWithoutWrite_A, b_valid_q && !bq_valid)
  `WF_ASSERT_NEVER(BidNonZero_A, m_axi_bvalid_i && b_ready_q && (m_axi_bid_i != '0))
  `WF_ASSERT_NEVER(WOverrun_A, read_valid_q && w_skid_valid_q && !w_out_free)
  `WF_ASSERT_KNOWN(AwValidKnown_A, m_axi_awvalid_o)
  `WF_ASSERT_KNOWN(WValidKnown_A, m_axi_wvalid_o)

endmodule
