// Timeout tick and the service of expired waits: error log and poisoned writebacks.
`include "wf_assert.svh"

module wf_trk_timeout
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                         clk_i,
    input  logic                         rst_ni,
    input  slice_id_t                    slice_id_i,
    input  logic        [          15:0] timeout_cycles_i,
    output logic                         tick_o,
    output logic                         timeout_en_o,
    // expired waits of the trackers and completion-wait entries
    input  logic        [NumHomeIdx-1:0] svc_req_i,
    input  trk_mask_t                    svc_poison_i,
    input  trk_mask_t                    svc_err_i,
    input  trk_mask_t                    svc_refused_i,
    input  local_addr_t [    NumTrk-1:0] addr_i,
    input  agent_t      [    NumTrk-1:0] agent_i,
    input  set_t        [    NumTrk-1:0] set_i,
    input  local_addr_t [     NumCw-1:0] cw_addr_i,
    input  agent_t      [     NumCw-1:0] cw_agent_i,
    output logic        [NumHomeIdx-1:0] svc_load_o,
    // poisoned writebacks and errors
    output logic                         wb_poison_valid_o,
    output trk_t                         wb_poison_trk_o,
    output logic                         err_valid_o,
    output err_evt_t                     err_o
);

  // TIMEOUT TICK
  logic [15:0] tick_cnt_q;
  logic [15:0] tick_period;

  assign timeout_en_o = timeout_cycles_i != '0;
  assign tick_period = (timeout_cycles_i[15:2] == '0) ? 16'd1 : {2'b0, timeout_cycles_i[15:2]};
  assign tick_o = timeout_en_o && tick_cnt_q + 16'd1 >= tick_period;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q <= '0;
    end else if (!timeout_en_o || tick_o) begin
      tick_cnt_q <= '0;
    end else begin
      tick_cnt_q <= tick_cnt_q + 16'd1;
    end
  end

  // TIMEOUT SERVICE
  // One expired wait per cycle is logged, and a writeback that never came is poisoned.
  logic svc_arb_valid;
  logic [NumHomeIdx-1:0] svc_gnt;
  home_idx_t svc_idx;
  trk_t svc_trk;
  logic poison_valid_q;
  trk_t poison_trk_q;
  logic err_valid_q;
  err_evt_t err_q;
  err_evt_t err_d;

  assign svc_load_o = svc_gnt;
  assign svc_trk = trk_t'(svc_idx);

  wf_rr_arb #(
      .N(NumHomeIdx)
  ) u_svc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (svc_req_i),
      .advance_i(1'b1),
      .valid_o  (svc_arb_valid),
      .gnt_o    (svc_gnt),
      .idx_o    (svc_idx)
  );

  // The expired entry is read through the one-hot grant.
  local_addr_t svc_addr;
  agent_t svc_agent;
  set_t svc_set;
  logic svc_poison_sel;
  logic svc_err_sel;
  logic svc_refused_sel;

  always_comb begin
    svc_addr        = '0;
    svc_agent       = '0;
    svc_set         = '0;
    svc_poison_sel  = 1'b0;
    svc_err_sel     = 1'b0;
    svc_refused_sel = 1'b0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      svc_addr        = svc_addr | (addr_i[t] & {LocalW{svc_gnt[t]}});
      svc_agent       = svc_agent | (agent_i[t] & {AgentW{svc_gnt[t]}});
      svc_set         = svc_set | (set_i[t] & {SetW{svc_gnt[t]}});
      svc_poison_sel  = svc_poison_sel | (svc_poison_i[t] && svc_gnt[t]);
      svc_err_sel     = svc_err_sel | (svc_err_i[t] && svc_gnt[t]);
      svc_refused_sel = svc_refused_sel | (svc_refused_i[t] && svc_gnt[t]);
    end
    for (int unsigned c = 0; c < NumCw; c++) begin
      svc_addr    = svc_addr | (cw_addr_i[c] & {LocalW{svc_gnt[NumTrk+c]}});
      svc_agent   = svc_agent | (cw_agent_i[c] & {AgentW{svc_gnt[NumTrk+c]}});
      svc_set     = svc_set | (local_set(cw_addr_i[c]) & {SetW{svc_gnt[NumTrk+c]}});
      svc_err_sel = svc_err_sel | svc_gnt[NumTrk+c];
    end
  end

  // A WB_GO refused for a failed agent poisons its line, and is logged as a REQ error with the
  // failed-requester bit so that the line is recorded.
  always_comb begin
    err_d          = '0;
    err_d.cls      = svc_refused_sel ? ERR_REQ : ERR_TIMEOUT;
    err_d.syndrome = svc_refused_sel ? {3'b0, 1'b1, 1'b0, 3'(REQ_PUTX)} : '0;
    err_d.idx      = svc_idx;
    err_d.addr     = local_line(svc_addr, slice_id_i);
    err_d.agent    = svc_agent;
    err_d.set      = svc_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_valid_q <= 1'b0;
      poison_trk_q   <= '0;
      err_valid_q    <= 1'b0;
    end else begin
      poison_valid_q <= svc_poison_sel;
      poison_trk_q   <= svc_trk;
      err_valid_q    <= svc_err_sel || svc_refused_sel;
    end
  end

  always_ff @(posedge clk_i) begin
    if (svc_arb_valid) begin
      err_q <= err_d;
    end
  end

  assign wb_poison_valid_o = poison_valid_q;
  assign wb_poison_trk_o = poison_trk_q;
  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_tick_disabled, tick_o && !timeout_en_o)
  `WF_ASSERT_NEVER(a_refused_not_timeout, svc_refused_sel && svc_err_sel)
  `WF_ASSERT_KNOWN(a_err_valid_known, err_valid_o)

endmodule
