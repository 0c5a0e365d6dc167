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
  function automatic trk_mask_t trk_prefix(trk_mask_t value);
    trk_mask_t acc;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  function automatic trk_mask_t trk_suffix(trk_mask_t value);
    trk_mask_t acc;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc >> shift);
    end
    return acc;
  endfunction

  function automatic trk_t trk_encode(trk_mask_t onehot);
    trk_t idx;
    idx = '0;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      if (onehot[i]) begin
        idx = idx | trk_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic trk_mask_t trk_decode(logic valid, trk_t idx);
    trk_mask_t onehot;
    onehot = '0;
    onehot[idx] = valid;
    return onehot;
  endfunction

  function automatic home_idx_t cw_home(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  localparam trk_mask_t GenMask = trk_mask_t'((64'd1 << NumGenTrk) - 64'd1);
  localparam trk_mask_t BinvMask = trk_mask_t'(((64'd1 << NumBinvTrk) - 64'd1) << BinvTrkBase);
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

  trk_mask_t gen_lowest;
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

  assign alloc_hit = alloc_valid_i ? alloc_slot : '0;
  assign issue_hit = trk_decode(issue_valid_i, issue_trk_i);
  assign qry_done = trk_decode(qry_done_valid_i, qry_done_trk_i);
  assign alloc_race = alloc_valid_i && alloc_kind_i != ALLOC_ERROR && res_valid_i &&
      res_i.binv_valid && line_local(
      alloc_req_i.addr
  ) == res_i.binv_addr;
  assign binv_race = |race_match;
  assign failed_any = |failed_mask_i;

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
        .ar_fire_i      (ar_fire_vec[t]),
        .dout_load_i    (dout_load[t]),
        .dout_cw_i      (dout_take_cw),
        .rsp_load_i     (rsp_load[t]),
        .rsp_cw_i       (rsp_take_cw),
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
      .fill_valid_i   (cw_fill),
      .fill_cw_i      (cw_fill_idx),
      .fill_agent_i   (cw_fill_agent),
      .fill_addr_i    (cw_fill_addr),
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

  // POOLS
  // The BINV spill candidate is the highest free general tracker, while ingress takes the
  // lowest, and it is withheld from ingress only when the reserved pool is empty.
  trk_mask_t res_binv_dec;
  trk_mask_t avail;
  trk_mask_t rsv_pool;
  trk_mask_t gen_avail;
  trk_mask_t spill;
  logic rsv_any;

  assign res_binv_dec = trk_decode(res_valid_i && res_i.binv_valid, res_i.binv_trk);
  assign avail = free & ~res_binv_dec;
  assign rsv_pool = avail & BinvMask;
  assign rsv_any = |rsv_pool;
  assign gen_avail = avail & GenMask;
  assign spill = gen_avail & ~(trk_suffix(gen_avail) >> 1);
  assign binv_avail_o = rsv_any || (|gen_avail);
  assign binv_trk_o = rsv_any ? trk_encode(
      rsv_pool & ~(trk_prefix(rsv_pool) << 1)
  ) : trk_encode(
      spill
  );
  assign gen_free_o = (|binv_need) ? '0 : gen_avail & ~(rsv_any ? '0 : spill);

  // ALLOCATED TRACKER
  // Ingress takes the lowest tracker of gen_free_o, else the hand-off tracker, or the releasing
  // tracker itself on reuse, and a recovery takes the lowest free recovery tracker. The same
  // pick is made here as a one-hot mask, so the allocation reaches the entries without an
  // encode and decode of alloc_trk_i. A recovery is told apart by its tracker index, because
  // alloc_kind_i settles late on an admission.
  trk_mask_t rcv_avail;
  trk_mask_t rcv_lowest;
  logic rcv_alloc;

  assign gen_lowest = gen_free_o & ~(trk_prefix(gen_free_o) << 1);
  assign rcv_avail  = free & RcvMask;
  assign rcv_lowest = rcv_avail & ~(trk_prefix(rcv_avail) << 1);
  assign rcv_free_o = rcv_avail[RcvTrkBase+:NumRcvTrk];
  assign rcv_alloc  = RcvMask[alloc_trk_i];

  always_comb begin
    if (rcv_alloc) begin
      alloc_slot = rcv_lowest;
    end else if (alloc_reuse_i) begin
      alloc_slot = trk_decode(1'b1, trk_t'(rel_idx_o));
    end else if (|gen_free_o) begin
      alloc_slot = gen_lowest;
    end else begin
      alloc_slot = trk_mask_t'(1) << HoffTrkBase;
    end
  end
  assign hoff_free_o = free[HoffTrkBase];
  assign parked_o = parked;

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

  // TIMEOUT TICK
  logic [15:0] tick_cnt_q;
  logic [15:0] tick_period;

  assign timeout_en = timeout_cycles_i != '0;
  assign tick_period = (timeout_cycles_i[15:2] == '0) ? 16'd1 : {2'b0, timeout_cycles_i[15:2]};
  assign tick = timeout_en && tick_cnt_q + 16'd1 >= tick_period;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q <= '0;
    end else if (!timeout_en || tick) begin
      tick_cnt_q <= '0;
    end else begin
      tick_cnt_q <= tick_cnt_q + 16'd1;
    end
  end

  // EPOCHS
  // A COMP_ACK wait that times out also moves its epoch on, because the entry may stay free
  // and the failed agent's late COMP_ACK must then be dropped.
  logic [NumHomeIdx-1:0][EpochW-1:0] epoch_q;
  logic [NumHomeIdx-1:0] ack_expire;

  assign ack_expire = svc_load & {{NumCw{1'b1}}, ack_wait};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumHomeIdx; i++) begin
        if (ack_expire[i]) begin
          epoch_q[i] <= epoch_q[i] + 1'b1;
        end
      end
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (alloc_hit[t] || res_binv_dec[t]) begin
          epoch_q[t] <= epoch_q[t] + 1'b1;
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (cw_alloc[k]) begin
          epoch_q[cw_home(cw_alloc_idx[k])] <= epoch_q[cw_home(cw_alloc_idx[k])] + 1'b1;
        end
      end
    end
  end

  assign epochs_o = epoch_q;

  // EXPECTED AGENTS
  // Both sources are request registers written at allocation, so the consumers compare against
  // flops.
  assign agents_o = {cw_agent, agent};

  // RELEASE WITH HAND-OFF
  // The chosen index is registered, so rel_valid_o reaches the ingress hand-off from a flop.
  logic [NumHomeIdx-1:0] rel_req;
  logic rel_arb_valid;
  logic [NumHomeIdx-1:0] rel_gnt;
  home_idx_t rel_arb_idx;
  logic rel_valid_q;
  home_idx_t rel_idx_q;

  assign rel_req = {cw_rel_req, trk_rel_req};
  assign rel_load = rel_gnt;
  assign rel_fast_o = {cw_rel_fast, trk_rel_fast};

  wf_rr_arb #(
      .N(NumHomeIdx)
  ) u_rel_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rel_req),
      .advance_i(1'b1),
      .valid_o  (rel_arb_valid),
      .gnt_o    (rel_gnt),
      .idx_o    (rel_arb_idx)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rel_valid_q <= 1'b0;
      rel_idx_q   <= '0;
    end else begin
      rel_valid_q <= rel_arb_valid;
      rel_idx_q   <= rel_arb_idx;
    end
  end

  always_comb begin
    rel_present = '0;
    rel_present[rel_idx_q] = rel_valid_q;
  end

  assign rel_valid_o = rel_valid_q;
  assign rel_idx_o   = rel_idx_q;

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
  assign any_pend = |rd_req;

  wf_rr_arb #(
      .N(NumTrk)
  ) u_rd_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (rd_req),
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
      rd_addr = rd_addr | (addr[t] & {LocalW{rd_gnt[t]}});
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
  assign direct_fire = direct_want && !ar_hold_q && !any_pend && ar_ready_i;
  assign ar_fire_vec = trk_decode(ar_fire, ar_trk_o);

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
      .epoch_i        (epoch_q),
      .cw_free_i      (cw_free),
      .rsp_load_o     (rsp_load),
      .rsp_take_cw_o  (rsp_take_cw),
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
      .req_i    (rsv_req),
      .advance_i(rsv_take),
      .valid_o  (rsv_arb_valid),
      .gnt_o    (rsv_gnt),
      .idx_o    (rsv_idx)
  );

  assign rsv_take = rsv_arb_valid && (!rsv_valid_q || wb_rsv_ready_i);
  assign rsv_load = rsv_take ? rsv_gnt : '0;
  assign rsv_fire = trk_decode(rsv_valid_q && wb_rsv_ready_i, rsv_trk_q);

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
      rsv_addr_q <= addr[rsv_idx];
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
      .req_i    (cancel_req),
      .advance_i(1'b1),
      .valid_o  (cancel_arb_valid),
      .gnt_o    (cancel_gnt),
      .idx_o    (cancel_idx)
  );

  assign cancel_load = cancel_gnt;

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

  // TIMEOUT SERVICE
  // One expired wait per cycle is logged, and a writeback that never came is poisoned.
  logic [NumHomeIdx-1:0] svc_req;
  logic svc_arb_valid;
  logic [NumHomeIdx-1:0] svc_gnt;
  home_idx_t svc_idx;
  trk_t svc_trk;
  logic poison_valid_q;
  trk_t poison_trk_q;
  logic err_valid_q;
  err_evt_t err_q;
  err_evt_t err_d;

  assign svc_req  = {cw_svc_req, trk_svc_req};
  assign svc_load = svc_gnt;
  assign svc_trk  = trk_t'(svc_idx);

  wf_rr_arb #(
      .N(NumHomeIdx)
  ) u_svc_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (svc_req),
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

  always_comb begin
    svc_addr       = '0;
    svc_agent      = '0;
    svc_set        = '0;
    svc_poison_sel = 1'b0;
    svc_err_sel    = 1'b0;
    for (int unsigned t = 0; t < NumTrk; t++) begin
      svc_addr       = svc_addr | (addr[t] & {LocalW{svc_gnt[t]}});
      svc_agent      = svc_agent | (agent[t] & {AgentW{svc_gnt[t]}});
      svc_set        = svc_set | (set[t] & {SetW{svc_gnt[t]}});
      svc_poison_sel = svc_poison_sel | (svc_poison[t] && svc_gnt[t]);
      svc_err_sel    = svc_err_sel | (svc_err[t] && svc_gnt[t]);
    end
    for (int unsigned c = 0; c < NumCw; c++) begin
      svc_addr    = svc_addr | (cw_addr[c] & {LocalW{svc_gnt[NumTrk+c]}});
      svc_agent   = svc_agent | (cw_agent[c] & {AgentW{svc_gnt[NumTrk+c]}});
      svc_set     = svc_set | (local_set(cw_addr[c]) & {SetW{svc_gnt[NumTrk+c]}});
      svc_err_sel = svc_err_sel | svc_gnt[NumTrk+c];
    end
  end

  always_comb begin
    err_d       = '0;
    err_d.cls   = ERR_TIMEOUT;
    err_d.idx   = svc_idx;
    err_d.addr  = local_line(svc_addr, slice_id_i);
    err_d.agent = svc_agent;
    err_d.set   = svc_set;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      poison_valid_q <= 1'b0;
      poison_trk_q   <= '0;
      err_valid_q    <= 1'b0;
    end else begin
      poison_valid_q <= svc_poison_sel;
      poison_trk_q   <= svc_trk;
      err_valid_q    <= svc_err_sel;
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
  `WF_ASSERT_NEVER(a_gen_free_busy, (gen_free_o & ~free) != '0)
  `WF_ASSERT_NEVER(a_alloc_slot, alloc_valid_i && alloc_slot != trk_decode(1'b1, alloc_trk_i))
  `WF_ASSERT_NEVER(a_gen_free_binv, binv_avail_o && gen_free_o[binv_trk_o])
  `WF_ASSERT_NEVER(a_binv_trk_busy, binv_avail_o && !avail[binv_trk_o])
  `WF_ASSERT_NEVER(a_res_binv_busy, res_valid_i && res_i.binv_valid && !free[res_i.binv_trk])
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
  `WF_ASSERT_NEVER(a_rcv_no_binv, res_valid_i && res_i.binv_valid && RcvMask[res_i.binv_trk])
  `WF_ASSERT_NEVER(a_ack_expire_alloc, (ack_expire[NumTrk-1:0] & (alloc_hit | res_binv_dec)) != '0)
  `WF_ASSERT_NEVER(a_rcv_no_rsp, (rsp_load & RcvMask) != '0)
  `WF_ASSERT_NEVER(a_rcv_no_dout, (dout_load & RcvMask) != '0)
  `WF_ASSERT_NEVER(a_rcv_no_read,
                   (ar_fire_vec & RcvMask) != '0 || (direct_want && RcvMask[res_i.trk]))
  `WF_ASSERT(a_rsv_stable, wb_rsv_valid_o && !wb_rsv_ready_i |=> wb_rsv_valid_o && $stable
                           (wb_rsv_trk_o) && $stable(wb_rsv_addr_o))
  `WF_ASSERT(a_ar_stable, ar_valid_o && !ar_ready_i |=> ar_valid_o && $stable(ar_trk_o) && $stable
                          (ar_addr_o))
  `WF_ASSERT_NEVER(a_rel_twice, rel_valid_o && (rel_fast_o[rel_idx_o] || rel_req[rel_idx_o]))
  `WF_ASSERT_NEVER(a_issue_before_init, issue_valid_i && !init_done_i)
  `WF_ASSERT_KNOWN(a_gen_free_known, gen_free_o)

  // Inputs that the table does not use: the CAM keeps way and way-valid, and the memory path
  // handles clean writebacks.
  logic unused;
  assign unused = ^{alloc_way_i, alloc_way_valid_i, wb_clean_i, wake_valid, wake_idx,
                    cancel_arb_valid};

endmodule
