// Tracker table: tracker pools, completion-wait entries, arbiters and output registers.
`include "wf_assert.svh"

module wf_tracker_table
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                                       clk_i,
    input  logic                                       rst_ni,
    input  slice_id_t                                  slice_id_i,
    input  logic                                       init_done_i,
    // pools
    output trk_mask_t                                  gen_free_o,
    output logic                                       gen_any_o,
    output logic                                       hoff_free_o,
    output logic          [ NumRcvTrk-1:0]             rcv_free_o,
    // allocation from ingress
    input  logic                                       alloc_valid_i,
    input  alloc_kind_e                                alloc_kind_i,
    input  trk_t                                       alloc_trk_i,
    input  req_flit_t                                  alloc_req_i,
    input  set_t                                       alloc_set_i,
    input  way_t                                       alloc_way_i,
    input  logic                                       alloc_way_valid_i,
    input  logic                                       alloc_reuse_i,
    // releases and moves
    output logic                                       rel_valid_o,
    output home_idx_t                                  rel_idx_o,
    output logic          [NumHomeIdx-1:0]             rel_sel_o,          // rel_idx_o, one-hot
    output logic          [NumHomeIdx-1:0]             rel_fast_o,
    input  logic          [NumHomeIdx-1:0]             holder_waiter_i,
    input  logic                                       rcv_leave_i,
    output logic          [           1:0]             move_valid_o,
    output trk_t          [           1:0]             move_trk_o,
    output logic          [           1:0][   CwW-1:0] move_cw_o,
    // pipeline
    output logic                                       rpl_valid_o,
    output sf_op_t                                     rpl_op_o,
    input  logic                                       rpl_ready_i,
    input  logic                                       issue_valid_i,
    input  trk_t                                       issue_trk_i,
    output logic                                       binv_avail_o,
    output trk_t                                       binv_trk_o,
    output trk_mask_t                                  parked_o,
    input  logic                                       res_valid_i,
    input  sf_result_t                                 res_i,
    output logic          [NumHomeIdx-1:0][EpochW-1:0] epochs_o,
    output agent_t        [NumHomeIdx-1:0]             agents_o,
    output logic          [NumHomeIdx-1:0]             ack_wait_o,
    // snoop unit
    output trk_mask_t                                  snp_hold_o,
    input  trk_mask_t                                  owner_fwded_i,
    input  trk_mask_t                                  owner_nodata_i,
    input  trk_mask_t                                  binv_dirty_i,
    input  trk_mask_t                                  snp_done_i,
    input  trk_mask_t                                  snp_timeout_i,
    input  logic          [NumHomeIdx-1:0]             comp_ack_i,
    output logic                                       qry_start_valid_o,
    output trk_t                                       qry_start_trk_o,
    output local_addr_t                                qry_start_addr_o,
    input  logic                                       qry_done_valid_i,
    input  trk_t                                       qry_done_trk_i,
    input  agent_mask_t                                qry_holders_i,
    input  logic                                       qry_owner_valid_i,
    input  agent_t                                     qry_owner_i,
    input  logic                                       qry_owner_dirty_i,
    // memory path
    output logic                                       ar_valid_o,
    output trk_t                                       ar_trk_o,
    output local_addr_t                                ar_addr_o,
    input  logic                                       ar_ready_i,
    input  trk_mask_t                                  rd_done_i,
    input  trk_mask_t                                  rd_poison_i,
    output logic                                       dout_valid_o,
    output trk_t                                       dout_trk_o,
    output dout_job_t                                  dout_job_o,
    input  logic                                       dout_ready_i,
    input  trk_mask_t                                  dout_done_i,
    input  agent_t                                     dout_agent_i,       // of the beat leaving
    output logic                                       wb_rsv_valid_o,
    output trk_t                                       wb_rsv_trk_o,
    output local_addr_t                                wb_rsv_addr_o,
    input  logic                                       wb_rsv_ready_i,
    output logic                                       wb_cancel_valid_o,
    output trk_t                                       wb_cancel_trk_o,
    output logic                                       wb_poison_valid_o,
    output trk_t                                       wb_poison_trk_o,
    input  trk_mask_t                                  wb_data_i,
    input  trk_mask_t                                  wb_clean_i,
    output trk_mask_t                                  din_open_o,
    output trk_mask_t                                  wait_expired_o,
    // RAS
    input  agent_mask_t                                failed_mask_i,
    input  logic          [          15:0]             timeout_cycles_i,
    // RSP out
    output logic                                       rsp_out_valid_o,
    output rsp_out_flit_t                              rsp_out_o,
    // errors
    output logic                                       err_valid_o,
    output err_evt_t                                   err_o
);

  localparam int unsigned HashW = (SetW < 4) ? SetW : 4;
  localparam int unsigned NumHash = 1 << HashW;

  // MASK HELPERS
  function automatic trk_mask_t trk_decode(logic valid, trk_t idx);
    trk_mask_t onehot;
    onehot = '0;
    onehot[idx] = valid;
    return onehot;
  endfunction

  localparam trk_mask_t GenMask = trk_mask_t'((64'd1 << NumGenTrk) - 64'd1);
  localparam trk_mask_t RcvMask = trk_mask_t'(((64'd1 << NumRcvTrk) - 64'd1) << RcvTrkBase);

  // ENTRY SIGNALS
  trk_mask_t free;
  trk_mask_t busy_binv;
  trk_mask_t binv_need;
  trk_mask_t wait_binv;
  trk_mask_t ack_wait;
  trk_mask_t parked;
  trk_mask_t race_match;
  trk_mask_t entry_hold;
  trk_mask_t rpl_req;
  trk_mask_t rebuild_req;
  trk_mask_t rd_req;
  trk_mask_t dout_req;
  trk_mask_t dout_error;
  trk_mask_t dout_poison;
  trk_mask_t rsp_req;
  trk_mask_t rsp_cw;
  trk_mask_t rsv_req;
  trk_mask_t cancel_req;
  trk_mask_t trk_svc_req;
  trk_mask_t svc_poison;
  trk_mask_t svc_err;
  trk_mask_t svc_refused;
  trk_mask_t qry_req;
  trk_mask_t qry_wait;
  trk_mask_t trk_rel_req;
  trk_mask_t trk_rel_fast;
  trk_mask_t trk_set_rel;
  grant_e [NumTrk-1:0] grant;
  rsp_out_op_e [NumTrk-1:0] rsp_op;
  req_op_e [NumTrk-1:0] op;
  agent_t [NumTrk-1:0] agent;
  txn_t [NumTrk-1:0] txn;
  local_addr_t [NumTrk-1:0] addr;
  set_t [NumTrk-1:0] set;

  trk_mask_t alloc_slot;
  trk_mask_t alloc_hit;
  trk_mask_t issue_hit;
  trk_mask_t rpl_load;
  trk_mask_t binv_wake;
  trk_mask_t set_hit;
  trk_mask_t ar_fire_vec;
  trk_mask_t dout_load;
  trk_mask_t rsp_load;
  trk_mask_t rsv_load;
  trk_mask_t rsv_fire;
  trk_mask_t cancel_load;
  trk_mask_t qry_load;
  trk_mask_t qry_done;
  logic [NumHomeIdx-1:0] svc_load;
  logic [NumHomeIdx-1:0] rel_load;
  logic [NumHomeIdx-1:0] rel_present;
  logic alloc_race;
  logic alloc_race_q;
  trk_t alloc_race_trk_q;
  trk_t alloc_race_victim_q;
  trk_mask_t late_race;
  trk_mask_t late_race_binv;
  logic binv_race;
  logic direct_fire;
  logic dout_take_cw;
  logic rsp_take_cw;
  logic tick;
  logic timeout_en;
  logic failed_any;
  logic rsp_failed;
  logic dout_failed;
  logic binv_lapse;

  assign alloc_hit = alloc_valid_i ? alloc_slot : '0;
  assign issue_hit = trk_decode(issue_valid_i, issue_trk_i);
  assign qry_done = trk_decode(qry_done_valid_i, qry_done_trk_i);
  assign alloc_race = alloc_valid_i && alloc_kind_i != ALLOC_ERROR && res_valid_i &&
      res_i.binv_valid && line_local(
      alloc_req_i.addr
  ) == res_i.binv_addr;
  assign binv_race = |race_match;
  assign failed_any = |failed_mask_i;
  assign dout_failed = failed_mask_i[dout_agent_i];
  assign binv_lapse = failed_mask_i[res_i.binv_owner];

  // LATE VICTIM RACE
  // An allocation that takes the victim line committed in the same cycle is caught one cycle
  // later, from registers, which keeps the line compare off the allocation path. The tracker
  // is then still in its first phase and moves to WAIT_VICTIM exactly as an older holder
  // would, and the BINV tracker learns that the line is still held.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      alloc_race_q        <= 1'b0;
      alloc_race_trk_q    <= '0;
      alloc_race_victim_q <= '0;
    end else begin
      alloc_race_q        <= alloc_race;
      alloc_race_trk_q    <= alloc_trk_i;
      alloc_race_victim_q <= res_i.binv_trk;
    end
  end

  assign late_race = trk_decode(alloc_race_q, alloc_race_trk_q);
  assign late_race_binv = trk_decode(alloc_race_q, alloc_race_victim_q);

  // TRACKERS
  for (genvar t = 0; t < NumTrk; t++) begin : g_trk
    wf_trk_entry #(
        .Idx(t)
    ) u_entry (
        .clk_i          (clk_i),
        .rst_ni         (rst_ni),
        .alloc_hit_i    (alloc_hit[t]),
        .alloc_kind_i   (alloc_kind_i),
        .alloc_req_i    (alloc_req_i),
        .alloc_set_i    (alloc_set_i),
        .late_race_i    (late_race[t]),
        .late_victim_i  (alloc_race_victim_q),
        .late_binv_i    (late_race_binv[t]),
        .res_valid_i    (res_valid_i),
        .res_i          (res_i),
        .binv_race_i    (binv_race),
        .binv_lapse_i   (binv_lapse),
        .direct_fire_i  (direct_fire),
        .binv_busy_i    (busy_binv),
        .set_hit_i      (set_hit[t]),
        .binv_wake_i    (binv_wake[t]),
        .issue_hit_i    (issue_hit[t]),
        .rpl_load_i     (rpl_load[t]),
        .rd_done_i      (rd_done_i[t]),
        .rd_poison_i    (rd_poison_i[t]),
        .snp_done_i     (snp_done_i[t]),
        .owner_fwded_i  (owner_fwded_i[t]),
        .owner_nodata_i (owner_nodata_i[t]),
        .binv_dirty_i   (binv_dirty_i[t]),
        .snp_timeout_i  (snp_timeout_i[t]),
        .comp_ack_i     (comp_ack_i[t]),
        .wb_data_i      (wb_data_i[t]),
        .dout_done_i    (dout_done_i[t]),
        .dout_failed_i  (dout_failed),
        .ar_fire_i      (ar_fire_vec[t]),
        .dout_load_i    (dout_load[t]),
        .dout_cw_i      (dout_take_cw),
        .rsp_load_i     (rsp_load[t]),
        .rsp_cw_i       (rsp_take_cw),
        .rsp_failed_i   (rsp_failed),
        .rsv_load_i     (rsv_load[t]),
        .rsv_fire_i     (rsv_fire[t]),
        .cancel_load_i  (cancel_load[t]),
        .svc_load_i     (svc_load[t]),
        .qry_load_i     (qry_load[t]),
        .qry_done_i     (qry_done[t]),
        .qry_owned_i    (qry_owner_valid_i),
        .failed_any_i   (failed_any),
        .holder_waiter_i(holder_waiter_i[t]),
        .rel_load_i     (rel_load[t]),
        .rel_present_i  (rel_present[t]),
        .tick_i         (tick),
        .timeout_en_i   (timeout_en),
        .free_o         (free[t]),
        .busy_binv_o    (busy_binv[t]),
        .binv_need_o    (binv_need[t]),
        .wait_binv_o    (wait_binv[t]),
        .ack_wait_o     (ack_wait[t]),
        .din_open_o     (din_open_o[t]),
        .expired_o      (wait_expired_o[t]),
        .parked_o       (parked[t]),
        .race_match_o   (race_match[t]),
        .snp_hold_o     (entry_hold[t]),
        .rpl_req_o      (rpl_req[t]),
        .rebuild_req_o  (rebuild_req[t]),
        .rd_req_o       (rd_req[t]),
        .dout_req_o     (dout_req[t]),
        .dout_error_o   (dout_error[t]),
        .dout_poison_o  (dout_poison[t]),
        .grant_o        (grant[t]),
        .rsp_req_o      (rsp_req[t]),
        .rsp_op_o       (rsp_op[t]),
        .rsp_cw_o       (rsp_cw[t]),
        .rsv_req_o      (rsv_req[t]),
        .cancel_req_o   (cancel_req[t]),
        .svc_req_o      (trk_svc_req[t]),
        .svc_poison_o   (svc_poison[t]),
        .svc_err_o      (svc_err[t]),
        .svc_refused_o  (svc_refused[t]),
        .qry_req_o      (qry_req[t]),
        .qry_wait_o     (qry_wait[t]),
        .rel_req_o      (trk_rel_req[t]),
        .rel_fast_o     (trk_rel_fast[t]),
        .set_rel_o      (trk_set_rel[t]),
        .op_o           (op[t]),
        .agent_o        (agent[t]),
        .txn_o          (txn[t]),
        .addr_o         (addr[t]),
        .set_o          (set[t])
    );
  end

  // COMPLETION-WAIT ENTRIES
  logic [1:0] cw_alloc;
  logic [1:0][CwW-1:0] cw_alloc_idx;
  logic [1:0] cw_fill;
  logic [1:0][CwW-1:0] cw_fill_idx;
  agent_t [1:0] cw_fill_agent;
  local_addr_t [1:0] cw_fill_addr;
  logic [NumCw-1:0] cw_free;
  logic [NumCw-1:0] cw_rel_req;
  logic [NumCw-1:0] cw_rel_fast;
  logic [NumCw-1:0] cw_set_rel;
  logic [NumCw-1:0] cw_svc_req;
  logic [NumCw-1:0] cw_ack_wait;
  agent_t [NumCw-1:0] cw_agent;
  local_addr_t [NumCw-1:0] cw_addr;

  wf_cw_table u_cw_table (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_valid_i  (cw_alloc),
      .alloc_cw_i     (cw_alloc_idx),
      .rsp_failed_i   (rsp_failed),
      .fill_valid_i   (cw_fill),
      .fill_cw_i      (cw_fill_idx),
      .fill_agent_i   (cw_fill_agent),
      .fill_addr_i    (cw_fill_addr),
      .dout_trk_i     (move_trk_o[1]),
      .dout_done_i    (dout_done_i),
      .dout_failed_i  (dout_failed),
      .comp_ack_i     (comp_ack_i[NumHomeIdx-1:NumTrk]),
      .holder_waiter_i(holder_waiter_i[NumHomeIdx-1:NumTrk]),
      .rel_load_i     (rel_load[NumHomeIdx-1:NumTrk]),
      .rel_present_i  (rel_present[NumHomeIdx-1:NumTrk]),
      .svc_load_i     (svc_load[NumHomeIdx-1:NumTrk]),
      .tick_i         (tick),
      .timeout_en_i   (timeout_en),
      .free_o         (cw_free),
      .rel_req_o      (cw_rel_req),
      .rel_fast_o     (cw_rel_fast),
      .set_rel_o      (cw_set_rel),
      .svc_req_o      (cw_svc_req),
      .ack_wait_o     (cw_ack_wait),
      .agent_o        (cw_agent),
      .addr_o         (cw_addr)
  );

  assign ack_wait_o = {cw_ack_wait, ack_wait};

  // POOLS AND ALLOCATED TRACKER
  trk_mask_t res_binv_dec;

  wf_trk_pools u_pools (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .free_i       (free),
      .binv_need_i  (binv_need),
      .res_valid_i  (res_valid_i),
      .res_i        (res_i),
      .binv_alloc_o (res_binv_dec),
      .gen_free_o   (gen_free_o),
      .gen_any_o    (gen_any_o),
      .hoff_free_o  (hoff_free_o),
      .rcv_free_o   (rcv_free_o),
      .binv_avail_o (binv_avail_o),
      .binv_trk_o   (binv_trk_o),
      .alloc_trk_i  (alloc_trk_i),
      .alloc_reuse_i(alloc_reuse_i),
      .rel_trk_i    (trk_t'(rel_idx_o)),
      .alloc_slot_o (alloc_slot)
  );

  assign parked_o   = parked;

  // The hold comes from entry registers only. In the cycle a BINV with an owner arrives on
  // res_i its tracker is still idle, and the snoop unit never sends such a BINV directly.
  assign snp_hold_o = entry_hold;

  // BINV WAKE-UP
  // One op waiting for a BINV tracker replays at a time, and gen_free_o stays empty meanwhile.
  logic wake_valid;
  logic wake_ok;
  trk_mask_t wake_gnt;
  trk_t wake_idx;

  assign wake_ok   = binv_avail_o && !(|(binv_need & ~wait_binv));
  assign binv_wake = wake_ok ? wake_gnt : '0;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_wake_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (wait_binv),
      .advance_i(wake_ok),
      .valid_o  (wake_valid),
      .gnt_o    (wake_gnt),
      .idx_o    (wake_idx)
  );

  // SET RELEASE EVENTS
  // Releases are hashed on the low set bits, so a waiting op can wake for another set and
  // simply replays again. The release flags are registered and hashed in the next cycle, when
  // the releasing entry still holds its set, because an entry freed by a release is written
  // again one cycle later at the earliest. A recovery tracker that retires wakes every set,
  // because the request that posted its line may wait in any of them. So does a line leaving
  // the RAS queue, because a post refused by the full queue is only made again on a replay.
  trk_mask_t trk_set_rel_q;
  logic [NumCw-1:0] cw_set_rel_q;
  logic rcv_leave_q;
  logic [NumHash-1:0] set_hash;
  logic rcv_wake;

  assign rcv_wake = (|(trk_set_rel_q & RcvMask)) || rcv_leave_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      trk_set_rel_q <= '0;
      cw_set_rel_q  <= '0;
      rcv_leave_q   <= 1'b0;
    end else begin
      trk_set_rel_q <= trk_set_rel;
      cw_set_rel_q  <= cw_set_rel;
      rcv_leave_q   <= rcv_leave_i;
    end
  end

  always_comb begin
    set_hash = '0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (trk_set_rel_q[t]) begin
        set_hash[set[t][HashW-1:0]] = 1'b1;
      end
    end
    for (int unsigned c = 0; c < NumCw; c++) begin
      if (cw_set_rel_q[c]) begin
        set_hash[local_set(cw_addr[c]) [HashW-1:0]] = 1'b1;
      end
    end
    for (int unsigned t = 0; t < NumTrk; t++) begin
      set_hit[t] = set_hash[set[t][HashW-1:0]] || rcv_wake;
    end
  end

  // TIMEOUT SERVICE
  // One expired wait per cycle is logged, and a writeback that never came is poisoned.
  logic [NumHomeIdx-1:0] svc_req;

  assign svc_req = {cw_svc_req, trk_svc_req};

  wf_trk_timeout u_timeout (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (slice_id_i),
      .timeout_cycles_i (timeout_cycles_i),
      .tick_o           (tick),
      .timeout_en_o     (timeout_en),
      .svc_req_i        (svc_req),
      .svc_poison_i     (svc_poison),
      .svc_err_i        (svc_err),
      .svc_refused_i    (svc_refused),
      .addr_i           (addr),
      .agent_i          (agent),
      .set_i            (set),
      .cw_addr_i        (cw_addr),
      .cw_agent_i       (cw_agent),
      .svc_load_o       (svc_load),
      .wb_poison_valid_o(wb_poison_valid_o),
      .wb_poison_trk_o  (wb_poison_trk_o),
      .err_valid_o      (err_valid_o),
      .err_o            (err_o)
  );

  // EPOCHS
  logic [NumHomeIdx-1:0][EpochW-1:0] epochs;

  wf_trk_epochs u_epochs (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_hit_i   (alloc_hit),
      .binv_alloc_i  (res_binv_dec),
      .cw_alloc_i    (cw_alloc),
      .cw_alloc_idx_i(cw_alloc_idx),
      .svc_load_i    (svc_load),
      .epochs_o      (epochs)
  );

  assign epochs_o = epochs;

  // EXPECTED AGENTS
  // Both sources are request registers written at allocation, so the consumers compare against
  // flops.
  assign agents_o = {cw_agent, agent};

  // RELEASE WITH HAND-OFF
  logic [NumHomeIdx-1:0] rel_req;

  assign rel_req = {cw_rel_req, trk_rel_req};
  assign rel_fast_o = {cw_rel_fast, trk_rel_fast};
  assign rel_sel_o = rel_present;

  wf_trk_release u_release (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rel_req_i    (rel_req),
      .rel_fast_i   (rel_fast_o),
      .rel_load_o   (rel_load),
      .rel_present_o(rel_present),
      .rel_valid_o  (rel_valid_o),
      .rel_idx_o    (rel_idx_o)
  );

  // MEMORY READS
  wf_trk_read u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .rd_req_i     (rd_req),
      .addr_i       (addr),
      .res_valid_i  (res_valid_i),
      .res_i        (res_i),
      .ar_valid_o   (ar_valid_o),
      .ar_trk_o     (ar_trk_o),
      .ar_addr_o    (ar_addr_o),
      .ar_ready_i   (ar_ready_i),
      .ar_fire_o    (ar_fire_vec),
      .direct_fire_o(direct_fire)
  );

  // COMPLETION MESSAGES
  wf_trk_cpl u_cpl (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .rsp_req_i      (rsp_req),
      .rsp_cw_i       (rsp_cw),
      .rsp_op_i       (rsp_op),
      .dout_req_i     (dout_req),
      .dout_error_i   (dout_error),
      .dout_poison_i  (dout_poison),
      .grant_i        (grant),
      .agent_i        (agent),
      .txn_i          (txn),
      .addr_i         (addr),
      .epoch_i        (epochs),
      .cw_free_i      (cw_free),
      .failed_mask_i  (failed_mask_i),
      .rsp_load_o     (rsp_load),
      .rsp_take_cw_o  (rsp_take_cw),
      .rsp_failed_o   (rsp_failed),
      .dout_load_o    (dout_load),
      .dout_take_cw_o (dout_take_cw),
      .rsp_out_valid_o(rsp_out_valid_o),
      .rsp_out_o      (rsp_out_o),
      .dout_valid_o   (dout_valid_o),
      .dout_trk_o     (dout_trk_o),
      .dout_job_o     (dout_job_o),
      .dout_ready_i   (dout_ready_i),
      .cw_alloc_o     (cw_alloc),
      .cw_alloc_idx_o (cw_alloc_idx),
      .cw_fill_o      (cw_fill),
      .cw_fill_idx_o  (cw_fill_idx),
      .cw_fill_agent_o(cw_fill_agent),
      .cw_fill_addr_o (cw_fill_addr),
      .move_trk_o     (move_trk_o)
  );

  assign move_valid_o = cw_alloc;
  assign move_cw_o = cw_alloc_idx;

  // WRITEBACK RESERVATIONS AND CANCELS
  wf_trk_wb_rsv u_wb_rsv (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rsv_req_i        (rsv_req),
      .cancel_req_i     (cancel_req),
      .addr_i           (addr),
      .rsv_load_o       (rsv_load),
      .rsv_fire_o       (rsv_fire),
      .cancel_load_o    (cancel_load),
      .wb_rsv_valid_o   (wb_rsv_valid_o),
      .wb_rsv_trk_o     (wb_rsv_trk_o),
      .wb_rsv_addr_o    (wb_rsv_addr_o),
      .wb_rsv_ready_i   (wb_rsv_ready_i),
      .wb_cancel_valid_o(wb_cancel_valid_o),
      .wb_cancel_trk_o  (wb_cancel_trk_o)
  );

  // REPLAY AND RECOVERY
  wf_trk_replay u_replay (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .rpl_req_i        (rpl_req),
      .rebuild_req_i    (rebuild_req),
      .qry_req_i        (qry_req),
      .op_i             (op),
      .agent_i          (agent),
      .txn_i            (txn),
      .addr_i           (addr),
      .qry_wait_i       (qry_wait),
      .rpl_load_o       (rpl_load),
      .rpl_valid_o      (rpl_valid_o),
      .rpl_op_o         (rpl_op_o),
      .rpl_ready_i      (rpl_ready_i),
      .qry_load_o       (qry_load),
      .qry_start_valid_o(qry_start_valid_o),
      .qry_start_trk_o  (qry_start_trk_o),
      .qry_start_addr_o (qry_start_addr_o),
      .qry_done_valid_i (qry_done_valid_i),
      .qry_done_trk_i   (qry_done_trk_i),
      .qry_holders_i    (qry_holders_i),
      .qry_owner_valid_i(qry_owner_valid_i),
      .qry_owner_i      (qry_owner_i),
      .qry_owner_dirty_i(qry_owner_dirty_i)
  );

  // ASSERTIONS
  `WF_ASSERT(a_rcv_leave_wakes, rcv_leave_i |=> (&set_hit))
  `WF_ASSERT_NEVER(a_alloc_slot, alloc_valid_i && alloc_slot != trk_decode(1'b1, alloc_trk_i))
  `WF_ASSERT_NEVER(
      a_alloc_vs_binv,
      alloc_valid_i && res_valid_i && res_i.binv_valid && alloc_trk_i == res_i.binv_trk)
  `WF_ASSERT_NEVER(
      a_alloc_reuse_rel,
      alloc_valid_i && alloc_reuse_i && !(rel_valid_o && home_idx_t'(alloc_trk_i) == rel_idx_o))
  `WF_ASSERT_NEVER(
      a_hoff_general_only,
      alloc_valid_i && (alloc_kind_i == ALLOC_NEW || alloc_kind_i == ALLOC_ERROR) && !GenMask[alloc_trk_i])
  `WF_ASSERT_NEVER(a_rcv_alloc_only,
                   alloc_valid_i && ((alloc_kind_i == ALLOC_RCV) != RcvMask[alloc_trk_i]))
  `WF_ASSERT_NEVER(a_rcv_alloc_busy,
                   alloc_valid_i && alloc_kind_i == ALLOC_RCV && !free[alloc_trk_i])
  `WF_ASSERT_NEVER(a_rcv_no_rsp, (rsp_load & RcvMask) != '0)
  `WF_ASSERT_NEVER(a_rcv_no_dout, (dout_load & RcvMask) != '0)
  `WF_ASSERT_NEVER(a_issue_before_init, issue_valid_i && !init_done_i)

  // LATE FLIT FENCE
  // An index whose wait expired is allocated again only once the failed mask shows the agent of
  // that wait, so ingress and the next wait start on it both see the agent failed.
`ifndef SYNTHESIS
  logic   [NumHomeIdx-1:0] lapsed_q;
  agent_t [NumHomeIdx-1:0] lapsed_agent_q;
  logic   [NumHomeIdx-1:0] idx_alloc;
  logic   [NumHomeIdx-1:0] idx_lapse;

  always_comb begin
    idx_alloc = {{NumCw{1'b0}}, alloc_hit | res_binv_dec};
    for (int unsigned k = 0; k < 2; k++) begin
      if (cw_alloc[k]) begin
        idx_alloc[NumTrk+int'(cw_alloc_idx[k])] = 1'b1;
      end
    end
    idx_lapse = svc_load & {{NumCw{1'b1}}, svc_err};
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lapsed_q <= '0;
    end else begin
      lapsed_q <= lapsed_q | idx_lapse;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < NumHomeIdx; i++) begin
      if (idx_lapse[i]) begin
        lapsed_agent_q[i] <= agents_o[i];
      end
    end
  end

  for (genvar i = 0; i < NumHomeIdx; i++) begin : g_fence_check
    `WF_ASSERT_NEVER(a_reuse_before_fail,
                     idx_alloc[i] && lapsed_q[i] && !failed_mask_i[lapsed_agent_q[i]])
  end
`endif

  // Inputs that the table does not use: the CAM keeps way and way-valid, and the memory path
  // handles clean writebacks.
  logic unused;
  assign unused = ^{alloc_way_i, alloc_way_valid_i, wb_clean_i, wake_valid, wake_idx};

endmodule
