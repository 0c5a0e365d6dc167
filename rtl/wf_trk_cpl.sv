// Completion messages: RSP-out and DAT-out arbitration, completion-wait picks and line moves.
`include "wf_assert.svh"

module wf_trk_cpl
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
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
    input  agent_mask_t                                failed_mask_i,
    output trk_mask_t                                  rsp_load_o,
    output logic                                       rsp_take_cw_o,
    output logic                                       rsp_failed_o,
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
    output logic          [           1:0]             cw_fill_o,
    output logic          [           1:0][   CwW-1:0] cw_fill_idx_o,
    output agent_t        [           1:0]             cw_fill_agent_o,
    output local_addr_t   [           1:0]             cw_fill_addr_o,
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

  // GRANTED TRACKER READS
  // The fields of both granted trackers are read through the one-hot grants, which keeps the
  // index encode out of the wide muxes into the output and completion-wait registers.
  trk_mask_t rsp_gnt;
  trk_mask_t dout_gnt;
  agent_t rsp_agent;
  agent_t dout_agent;
  txn_t rsp_txn;
  txn_t dout_txn;
  grant_e rsp_grant;
  grant_e dout_grant;
  rsp_out_op_e rsp_op;
  logic rsp_cw;
  logic dout_error;
  logic dout_poison;

  always_comb begin
    logic [$bits(grant_e)-1:0] rsp_grant_bits;
    logic [$bits(grant_e)-1:0] dout_grant_bits;
    logic [$bits(rsp_out_op_e)-1:0] rsp_op_bits;
    rsp_agent       = '0;
    dout_agent      = '0;
    rsp_txn         = '0;
    dout_txn        = '0;
    rsp_grant_bits  = '0;
    dout_grant_bits = '0;
    rsp_op_bits     = '0;
    rsp_cw          = 1'b0;
    dout_error      = 1'b0;
    dout_poison     = 1'b0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      rsp_agent       = rsp_agent | (agent_i[t] & {AgentW{rsp_gnt[t]}});
      dout_agent      = dout_agent | (agent_i[t] & {AgentW{dout_gnt[t]}});
      rsp_txn         = rsp_txn | (txn_i[t] & {TxnW{rsp_gnt[t]}});
      dout_txn        = dout_txn | (txn_i[t] & {TxnW{dout_gnt[t]}});
      rsp_grant_bits  = rsp_grant_bits | (grant_i[t] & {$bits(grant_e) {rsp_gnt[t]}});
      dout_grant_bits = dout_grant_bits | (grant_i[t] & {$bits(grant_e) {dout_gnt[t]}});
      rsp_op_bits     = rsp_op_bits | (rsp_op_i[t] & {$bits(rsp_out_op_e) {rsp_gnt[t]}});
      rsp_cw          = rsp_cw | (rsp_cw_i[t] && rsp_gnt[t]);
      dout_error      = dout_error | (dout_error_i[t] && dout_gnt[t]);
      dout_poison     = dout_poison | (dout_poison_i[t] && dout_gnt[t]);
    end
    rsp_grant  = grant_e'(rsp_grant_bits);
    dout_grant = grant_e'(dout_grant_bits);
    rsp_op     = rsp_out_op_e'(rsp_op_bits);
  end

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
  assign rsp_take_cw_o = rsp_arb_valid && rsp_cw && cw_any;

  // A message to a failed agent starts no wait, so its WB_GO goes out as WB_ERR.
  assign rsp_failed_o = failed_mask_i[rsp_agent];

  always_comb begin
    rsp_d       = '0;
    rsp_d.op    = (rsp_op == RSPO_WB_GO && rsp_failed_o) ? RSPO_WB_ERR : rsp_op;
    rsp_d.dest  = rsp_agent;
    rsp_d.txn   = rsp_txn;
    rsp_d.grant = rsp_cw ? rsp_grant : GRANT_I;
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
  assign dout_take_cw_o = dout_take && !dout_error && cw_any && !(rsp_take_cw_o && cw_lo == cw_hi);

  always_comb begin
    dout_job_d         = '0;
    dout_job_d.dest    = dout_agent;
    dout_job_d.txn     = dout_txn;
    dout_job_d.grant   = dout_grant;
    dout_job_d.error   = dout_error;
    dout_job_d.poison  = dout_poison;
    dout_job_d.no_data = dout_error;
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

  // COMPLETION-WAIT FILL
  // The agent and line are written one cycle after the allocation, read through the registered
  // grants. The tracker keeps both until it is allocated again, one cycle later at the
  // earliest, and the new entry only waits for COMP_ACK meanwhile.
  logic [1:0] fill_q;
  logic [1:0][CwW-1:0] fill_idx_q;
  trk_mask_t rsp_fill_gnt_q;
  trk_mask_t dout_fill_gnt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= cw_alloc_o;
    end
  end

  always_ff @(posedge clk_i) begin
    fill_idx_q      <= cw_alloc_idx_o;
    rsp_fill_gnt_q  <= rsp_gnt;
    dout_fill_gnt_q <= dout_gnt;
  end

  always_comb begin
    cw_fill_agent_o = '0;
    cw_fill_addr_o  = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      cw_fill_agent_o[0] = cw_fill_agent_o[0] | (agent_i[t] & {AgentW{rsp_fill_gnt_q[t]}});
      cw_fill_agent_o[1] = cw_fill_agent_o[1] | (agent_i[t] & {AgentW{dout_fill_gnt_q[t]}});
      cw_fill_addr_o[0]  = cw_fill_addr_o[0] | (addr_i[t] & {LocalW{rsp_fill_gnt_q[t]}});
      cw_fill_addr_o[1]  = cw_fill_addr_o[1] | (addr_i[t] & {LocalW{dout_fill_gnt_q[t]}});
    end
  end

  assign cw_fill_o     = fill_q;
  assign cw_fill_idx_o = fill_idx_q;
  assign move_trk_o    = {dout_idx, rsp_idx};

  // ASSERTIONS
  `WF_ASSERT(a_dout_stable, dout_valid_o && !dout_ready_i |=> dout_valid_o && $stable(dout_trk_o)
                            && $stable(dout_job_o))
  `WF_ASSERT_NEVER(
      a_cw_alloc_busy,
      (cw_alloc_o[0] && !cw_free_i[cw_alloc_idx_o[0]]) || (cw_alloc_o[1] && !cw_free_i[cw_alloc_idx_o[1]]))
  `WF_ASSERT_NEVER(a_cw_alloc_twice, cw_alloc_o == 2'b11 && cw_alloc_idx_o[0] == cw_alloc_idx_o[1])

endmodule
