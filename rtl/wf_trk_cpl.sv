// Completion messages: RSP-out and DAT-out arbitration, completion-wait picks and line moves.
`include "wf_assert.svh"

module wf_trk_cpl
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                                       clk_i,
    // The assertion macros sample rst_ni in disable iff, the logic resets asynchronously.
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  trk_mask_t                                  rsp_req_i,
    input  trk_mask_t                                  rsp_cw_i,
    input  rsp_out_op_e   [    NumTrk-1:0]             rsp_op_i,
    input  trk_mask_t                                  dout_req_i,
    input  trk_mask_t                                  dout_error_i,
    input  trk_mask_t                                  dout_poison_i,
    input  grant_e        [    NumTrk-1:0]             grant_i,
    input  agent_t        [    NumTrk-1:0]             agent_i,
    input  txn_t          [    NumTrk-1:0]             txn_i,
    input  local_addr_t   [    NumTrk-1:0]             addr_i,
    input  logic          [NumHomeIdx-1:0][EpochW-1:0] epoch_i,
    input  logic          [     NumCw-1:0]             cw_free_i,
    output trk_mask_t                                  rsp_load_o,
    output logic                                       rsp_take_cw_o,
    output trk_mask_t                                  dout_load_o,
    output logic                                       dout_take_cw_o,
    output logic                                       rsp_out_valid_o,
    output rsp_out_flit_t                              rsp_out_o,
    output logic                                       dout_valid_o,
    output trk_t                                       dout_trk_o,
    output dout_job_t                                  dout_job_o,
    input  logic                                       dout_ready_i,
    output logic          [           1:0]             cw_alloc_o,
    output logic          [           1:0][   CwW-1:0] cw_alloc_idx_o,
    output agent_t        [           1:0]             cw_alloc_agent_o,
    output local_addr_t   [           1:0]             cw_alloc_addr_o,
    output trk_t          [           1:0]             move_trk_o
);

  function automatic logic [CwW-1:0] cw_lowest(logic [NumCw-1:0] value);
    logic [CwW-1:0] idx;
    idx = '0;
    for (int i = NumCw - 1; i >= 0; i--) begin
      if (value[i]) begin
        idx = CwW'(i);
      end
    end
    return idx;
  endfunction

  function automatic logic [CwW-1:0] cw_highest(logic [NumCw-1:0] value);
    logic [CwW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < NumCw; i++) begin
      if (value[i]) begin
        idx = CwW'(i);
      end
    end
    return idx;
  endfunction

  function automatic home_idx_t cw_home(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  // COMPLETION-WAIT PICKS
  // RSP out takes the lowest free entry and DAT out the highest, so both can move a line in
  // one cycle.
  logic cw_any;
  logic [CwW-1:0] cw_lo;
  logic [CwW-1:0] cw_hi;

  assign cw_any = |cw_free_i;
  assign cw_lo  = cw_lowest(cw_free_i);
  assign cw_hi  = cw_highest(cw_free_i);

  // RSP OUT
  logic rsp_arb_valid;
  trk_mask_t rsp_gnt;
  trk_t rsp_idx;
  logic rsp_valid_q;
  rsp_out_flit_t rsp_q;
  rsp_out_flit_t rsp_d;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_rsp_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rsp_req_i),
      .advance_i(1'b1),
      .valid_o  (rsp_arb_valid),
      .gnt_o    (rsp_gnt),
      .idx_o    (rsp_idx)
  );

  assign rsp_load_o = rsp_gnt;
  assign rsp_take_cw_o = rsp_arb_valid && rsp_cw_i[rsp_idx] && cw_any;

  always_comb begin
    rsp_d       = '0;
    rsp_d.op    = rsp_op_i[rsp_idx];
    rsp_d.dest  = agent_i[rsp_idx];
    rsp_d.txn   = txn_i[rsp_idx];
    rsp_d.grant = rsp_cw_i[rsp_idx] ? grant_i[rsp_idx] : GRANT_I;
    if (rsp_take_cw_o) begin
      rsp_d.htag.idx   = cw_home(cw_lo);
      rsp_d.htag.epoch = epoch_i[cw_home(cw_lo)] + 1'b1;
    end else begin
      rsp_d.htag.idx   = home_idx_t'(rsp_idx);
      rsp_d.htag.epoch = epoch_i[rsp_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_arb_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_arb_valid) begin
      rsp_q <= rsp_d;
    end
  end

  assign rsp_out_valid_o = rsp_valid_q;
  assign rsp_out_o = rsp_q;

  // DAT-OUT JOBS
  logic dout_arb_valid;
  trk_mask_t dout_gnt;
  trk_t dout_idx;
  logic dout_take;
  logic dout_valid_q;
  trk_t dout_trk_q;
  dout_job_t dout_job_q;
  dout_job_t dout_job_d;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_dout_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (dout_req_i),
      .advance_i(dout_take),
      .valid_o  (dout_arb_valid),
      .gnt_o    (dout_gnt),
      .idx_o    (dout_idx)
  );

  assign dout_take = dout_arb_valid && (!dout_valid_q || dout_ready_i);
  assign dout_load_o = dout_take ? dout_gnt : '0;
  assign dout_take_cw_o = dout_take && !dout_error_i[dout_idx] && cw_any &&
      !(rsp_take_cw_o && cw_lo == cw_hi);

  always_comb begin
    dout_job_d         = '0;
    dout_job_d.dest    = agent_i[dout_idx];
    dout_job_d.txn     = txn_i[dout_idx];
    dout_job_d.grant   = grant_i[dout_idx];
    dout_job_d.error   = dout_error_i[dout_idx];
    dout_job_d.poison  = dout_poison_i[dout_idx];
    dout_job_d.no_data = dout_error_i[dout_idx];
    if (dout_take_cw_o) begin
      dout_job_d.htag.idx   = cw_home(cw_hi);
      dout_job_d.htag.epoch = epoch_i[cw_home(cw_hi)] + 1'b1;
    end else begin
      dout_job_d.htag.idx   = home_idx_t'(dout_idx);
      dout_job_d.htag.epoch = epoch_i[dout_idx];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dout_valid_q <= 1'b0;
    end else if (dout_take) begin
      dout_valid_q <= 1'b1;
    end else if (dout_ready_i) begin
      dout_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dout_take) begin
      dout_trk_q <= dout_idx;
      dout_job_q <= dout_job_d;
    end
  end

  assign dout_valid_o = dout_valid_q;
  assign dout_trk_o = dout_trk_q;
  assign dout_job_o = dout_job_q;

  // LINE MOVES TO COMPLETION WAIT
  assign cw_alloc_o = {dout_take_cw_o, rsp_take_cw_o};
  assign cw_alloc_idx_o = {cw_hi, cw_lo};
  assign cw_alloc_agent_o = {agent_i[dout_idx], agent_i[rsp_idx]};
  assign cw_alloc_addr_o = {addr_i[dout_idx], addr_i[rsp_idx]};
  assign move_trk_o = {dout_idx, rsp_idx};

  // ASSERTIONS
  `WF_ASSERT(a_dout_stable, dout_valid_o && !dout_ready_i |=> dout_valid_o && $stable(dout_trk_o)
                            && $stable(dout_job_o))
  `WF_ASSERT_NEVER(
      a_cw_alloc_busy,
      (cw_alloc_o[0] && !cw_free_i[cw_alloc_idx_o[0]]) || (cw_alloc_o[1] && !cw_free_i[cw_alloc_idx_o[1]]))
  `WF_ASSERT_NEVER(a_cw_alloc_twice, cw_alloc_o == 2'b11 && cw_alloc_idx_o[0] == cw_alloc_idx_o[1])

endmodule
