// Memory-read requests of the trackers, with the direct read of a lookup result.
`include "wf_assert.svh"

module wf_trk_read
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                     clk_i,
    input  logic                     rst_ni,
    input  trk_mask_t                rd_req_i,
    input  local_addr_t [NumTrk-1:0] addr_i,
    input  logic                     res_valid_i,
    // Only the trk, outcome, kind, read and address fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sf_result_t               res_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                     ar_valid_o,
    output trk_t                     ar_trk_o,
    output local_addr_t              ar_addr_o,
    input  logic                     ar_ready_i,
    output trk_mask_t                ar_fire_o,
    output logic                     direct_fire_o
);

  localparam trk_mask_t RcvMask = trk_mask_t'(((64'd1 << NumRcvTrk) - 64'd1) << RcvTrkBase);

  // MEMORY READS
  // A request not accepted stays on ar_* until it is, and the direct read from res_i goes
  // out only when no retry is waiting.
  logic direct_want;
  logic any_pend;
  logic rd_arb_valid;
  trk_mask_t rd_gnt;
  trk_t rd_idx;
  local_addr_t rd_addr;
  logic ar_hold_q;
  trk_t ar_hold_trk_q;
  local_addr_t ar_hold_addr_q;
  logic ar_fire;

  assign direct_want = res_valid_i && res_i.outcome == RES_DONE && res_i.mem_read &&
      (res_i.kind == OP_REQ || res_i.kind == OP_REBUILD);
  assign any_pend = |rd_req_i;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req_i),
      .advance_i(ar_fire && !ar_hold_q),
      .valid_o  (rd_arb_valid),
      .gnt_o    (rd_gnt),
      .idx_o    (rd_idx)
  );

  // The retry address is read through the one-hot grant, and a held request keeps its own
  // copy, so no encoded index drives the wide address mux.
  always_comb begin
    rd_addr = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      rd_addr = rd_addr | (addr_i[t] & {LocalW{rd_gnt[t]}});
    end
  end

  always_comb begin
    if (ar_hold_q) begin
      ar_trk_o  = ar_hold_trk_q;
      ar_addr_o = ar_hold_addr_q;
    end else if (rd_arb_valid) begin
      ar_trk_o  = rd_idx;
      ar_addr_o = rd_addr;
    end else begin
      ar_trk_o  = res_i.trk;
      ar_addr_o = res_i.addr;
    end
  end

  assign ar_valid_o = ar_hold_q || any_pend || direct_want;
  assign ar_fire = ar_valid_o && ar_ready_i;
  assign direct_fire_o = direct_want && !ar_hold_q && !any_pend && ar_ready_i;

  always_comb begin
    ar_fire_o = '0;
    ar_fire_o[ar_trk_o] = ar_fire;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_hold_q     <= 1'b0;
      ar_hold_trk_q <= '0;
    end else begin
      ar_hold_q     <= ar_valid_o && !ar_ready_i;
      ar_hold_trk_q <= ar_trk_o;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!ar_hold_q) begin
      ar_hold_addr_q <= ar_addr_o;
    end
  end

  // ASSERTIONS
  `WF_ASSERT(a_ar_stable, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_trk_o) && $stable
                          (ar_addr_o))
  `WF_ASSERT_NEVER(a_rcv_no_read,
                   (ar_fire_o & RcvMask) != '0 || (direct_want && RcvMask[res_i.trk]))

endmodule
