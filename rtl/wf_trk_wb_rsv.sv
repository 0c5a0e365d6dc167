// Writeback-entry reservations and their cancels, each registered toward the memory path.
`include "wf_assert.svh"

module wf_trk_wb_rsv
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  trk_mask_t                rsv_req_i,
    input  trk_mask_t                cancel_req_i,
    input  local_addr_t [NumTrk-1:0] addr_i,
    output trk_mask_t                rsv_load_o,
    output trk_mask_t                rsv_fire_o,
    output trk_mask_t                cancel_load_o,
    output logic                     wb_rsv_valid_o,
    output trk_t                     wb_rsv_trk_o,
    output local_addr_t              wb_rsv_addr_o,
    input  logic                     wb_rsv_ready_i,
    output logic                     wb_cancel_valid_o,
    output trk_t                     wb_cancel_trk_o
);

  // WRITEBACK RESERVATIONS
  logic rsv_arb_valid;
  trk_mask_t rsv_gnt;
  trk_t rsv_idx;
  logic rsv_take;
  logic rsv_valid_q;
  trk_t rsv_trk_q;
  local_addr_t rsv_addr_q;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_rsv_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsv_req_i),
      .advance_i(rsv_take),
      .valid_o  (rsv_arb_valid),
      .gnt_o    (rsv_gnt),
      .idx_o    (rsv_idx)
  );

  assign rsv_take   = rsv_arb_valid && (!rsv_valid_q || wb_rsv_ready_i);
  assign rsv_load_o = rsv_take ? rsv_gnt : '0;

  always_comb begin
    rsv_fire_o = '0;
    rsv_fire_o[rsv_trk_q] = rsv_valid_q && wb_rsv_ready_i;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsv_valid_q <= 1'b0;
    end else if (rsv_take) begin
      rsv_valid_q <= 1'b1;
    end else if (wb_rsv_ready_i) begin
      rsv_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsv_take) begin
      rsv_trk_q  <= rsv_idx;
      rsv_addr_q <= addr_i[rsv_idx];
    end
  end

  assign wb_rsv_valid_o = rsv_valid_q;
  assign wb_rsv_trk_o   = rsv_trk_q;
  assign wb_rsv_addr_o  = rsv_addr_q;

  // RESERVATION CANCELS
  logic cancel_arb_valid;
  trk_mask_t cancel_gnt;
  trk_t cancel_idx;
  logic cancel_valid_q;
  trk_t cancel_trk_q;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_cancel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (cancel_req_i),
      .advance_i(1'b1),
      .valid_o  (cancel_arb_valid),
      .gnt_o    (cancel_gnt),
      .idx_o    (cancel_idx)
  );

  assign cancel_load_o = cancel_gnt;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cancel_valid_q <= 1'b0;
      cancel_trk_q   <= '0;
    end else begin
      cancel_valid_q <= cancel_arb_valid;
      cancel_trk_q   <= cancel_idx;
    end
  end

  assign wb_cancel_valid_o = cancel_valid_q;
  assign wb_cancel_trk_o   = cancel_trk_q;

  // ASSERTIONS
  `WF_ASSERT(a_rsv_stable, wb_rsv_valid_o && !wb_rsv_ready_i |=> wb_rsv_valid_o && $stable
                           (wb_rsv_trk_o) && $stable(wb_rsv_addr_o))

endmodule
