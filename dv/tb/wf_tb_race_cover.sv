// Race-cycle counters bound into the home node, with a check of the counters a test names.
module wf_tb_race_cover
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    parameter int unsigned RcvDepth = 4  // entries of the recovery queue
) (
    input logic                                       clk_i,
    input logic                                       rst_ni,
    // credits after reset, counter and status clears
    input logic                                       snp_crd_i,
    input logic                                       dat_out_crd_i,
    input logic          [NumErrClasses-1:0]          lost_i,
    input logic                                       lost_clear_i,
    input logic                                       rcv_start_i,
    input logic                                       rcv_clear_i,
    input logic          [NumErrClasses-1:0]          status_i,
    input logic          [NumErrClasses-1:0]          status_clear_i,
    input logic          [NumErrClasses-1:0]          err_hit_i,
    // requests and snoops
    input logic                                       req_valid_i,
    input req_flit_t                                  req_i,
    input logic                                       snp_valid_i,
    input snp_flit_t                                  snp_i,
    input logic          [   RspInLanes-1:0]          rsp_in_valid_i,
    input rsp_in_flit_t  [   RspInLanes-1:0]          rsp_in_i,
    input logic                                       rsp_out_valid_i,
    input rsp_out_flit_t                              rsp_out_i,
    input agent_mask_t                                failed_mask_i,
    input logic          [             15:0]          timeout_cycles_i,
    // allocation, releases and moves
    input trk_mask_t                                  gen_free_i,
    input logic                                       alloc_valid_i,
    input alloc_kind_e                                alloc_kind_i,
    input trk_t                                       alloc_trk_i,
    input req_flit_t                                  alloc_req_i,
    input way_t                                       alloc_way_i,
    input logic                                       alloc_way_valid_i,
    input logic                                       rel_valid_i,
    input home_idx_t                                  rel_idx_i,
    input logic          [   NumHomeIdx-1:0]          rel_fast_i,
    input logic          [              1:0]          move_valid_i,
    input trk_t          [              1:0]          move_trk_i,
    input logic          [              1:0][CwW-1:0] move_cw_i,
    // pipeline
    input logic                                       new_op_valid_i,
    input sf_op_t                                     new_op_i,
    input logic                                       rpl_valid_i,
    input sf_op_t                                     rpl_op_i,
    input logic                                       res_valid_i,
    input sf_result_t                                 res_i,
    input logic                                       sf_write_i,
    // class FIFO heads and wait queue
    input logic          [NumReqClasses-1:0]          head_valid_i,
    input req_flit_t     [NumReqClasses-1:0]          head_i,
    input logic          [    WaitDepth-1:0]          wq_valid_i,
    input logic          [    WaitDepth-1:0]          wq_holding_i,
    input req_flit_t     [    WaitDepth-1:0]          wq_req_i,
    input set_t          [    WaitDepth-1:0]          wq_set_i,
    input logic          [    WaitDepth-1:0]          wq_way_valid_i,
    // expired COMP_ACK waits and epochs of the tracker table
    input trk_mask_t                                  ack_expired_i,
    input logic          [   NumHomeIdx-1:0]          svc_load_i,
    input epoch_t        [   NumHomeIdx-1:0]          epochs_i,
    input agent_t        [   NumHomeIdx-1:0]          agents_i,
    input trk_mask_t                                  svc_err_i,
    input trk_mask_t                                  wb_expired_i,
    // DAT-in check, DAT out, COMP_ACK lanes and skipped waits
    input logic                                       din_valid_i,
    input dat_in_flit_t                               din_i,
    input logic                                       din_accept_i,
    input logic                                       poison_fill_i,
    input logic                                       din_complete_i,
    input logic                                       dat_out_valid_i,
    input dat_out_flit_t                              dat_out_i,
    input trk_mask_t                                  dout_done_i,
    input rsp_in_flit_t  [   RspInLanes-1:0]          lane_i,
    input logic          [   RspInLanes-1:0]          lane_ack_i,
    input logic          [   RspInLanes-1:0]          lane_drop_i,
    input logic                                       rsp_skip_i,
    // recovery queue
    input logic                                       rcv_post_valid_i,
    input local_addr_t                                rcv_post_addr_i,
    input logic          [      RcvDepth-1:0]    rcv_queued_i,
    input local_addr_t   [      RcvDepth-1:0]    rcv_queued_addr_i,
    input logic                                       rcv_leave_i,
    // write requests of the writeback buffer
    input logic                                       wb_wr_valid_i,
    input logic                                       wb_wr_ready_i,
    input logic                                       wb_rq_push_i,
    input logic                                       wb_rq_valid_i
);

  // COUNTERS
  typedef enum int {
    // credits after reset, counter and status clears
    CntCreditFirstCycle,
    CntLostEventMeetsClear,
    CntRcvStartMeetsClear,
    CntErrEventMeetsStatusClear,
    // hazard CAM, wait queue and hand-off
    CntHeadOnRelease,
    CntHandoff,
    CntWaiterHoldsLine,
    CntWaiterHoldsBinvLine,
    CntHandoffFromBinv,
    CntHandoffTracker,
    CntHoldingWaiterTakes,
    CntReqBehindHoldingWaiter,
    CntWaitQueueFull,
    // victims
    CntVictimCamSameCycle,
    CntVictimEntrance,
    CntVictimRacePark,
    CntVictimParkAfterBinv,
    CntVictimParkWithWaiter,
    CntVictimBesideTracker,
    CntVictimBesideCw,
    CntVictimBesideWaiter,
    CntVictimBesideHoldingWaiter,
    // sets and back-invalidation trackers
    CntSentBackWithWaiter,
    CntSetAllHeld,
    CntSetAllHeldOnRetire,
    CntBinvWaitPoolFull,
    CntBinvFromGeneral,
    // bypass
    CntBypassW,
    CntBypassLast,
    // protocol races
    CntGetxGetxM,
    CntUpgLost,
    CntUpgLostCoarse,
    CntPutxCrossFwdS,
    CntPutxCrossFwdX,
    CntPutxCrossBinv,
    CntPutxRebuildFwdS,
    CntPutxRebuildFwdX,
    CntFailBeforeAckFwd,
    CntBinvDataAfterOtherFail,
    CntCackEpochStep,
    CntRcvPostRefused,
    CntWbBeatPreExpiry,
    CntWbBeatAtExpiry,
    CntWbBeatPostExpiry,
    CntLateBeatEpochMatch,
    CntPutxFailedRefused,
    CntCackLateEpochMatch,
    CntCackWaitSkippedFailed,
    CntCackWaitDatCreditStall,
    CntBinvOwnerFailUnsent,
    CntPoisonFillMeetsDin,
    CntRewriteMeetsWaitingWrite,
    NumCounters
  } counter_e;

  localparam string Names[NumCounters] = '{
      "credit_first_cycle",
      "lost_event_meets_clear",
      "rcv_start_meets_clear",
      "err_event_meets_status_clear",
      "head_on_release",
      "handoff",
      "waiter_holds_line",
      "waiter_holds_binv_line",
      "handoff_from_binv",
      "handoff_tracker",
      "holding_waiter_takes",
      "req_behind_holding_waiter",
      "wait_queue_full",
      "victim_cam_same_cycle",
      "victim_entrance",
      "victim_race_park",
      "victim_park_after_binv",
      "victim_park_with_waiter",
      "victim_beside_tracker",
      "victim_beside_cw",
      "victim_beside_waiter",
      "victim_beside_holding_waiter",
      "sent_back_with_waiter",
      "set_all_held",
      "set_all_held_on_retire",
      "binv_wait_pool_full",
      "binv_from_general",
      "bypass_w",
      "bypass_last",
      "getx_getx_m",
      "upg_lost",
      "upg_lost_coarse",
      "putx_cross_fwd_s",
      "putx_cross_fwd_x",
      "putx_cross_binv",
      "putx_rebuild_fwd_s",
      "putx_rebuild_fwd_x",
      "fail_before_ack_fwd",
      "binv_data_after_other_fail",
      "cack_epoch_step",
      "rcv_post_refused",
      "wb_beat_pre_expiry",
      "wb_beat_at_expiry",
      "wb_beat_post_expiry",
      "late_beat_epoch_match",
      "putx_failed_refused",
      "cack_late_epoch_match",
      "cack_wait_skipped_failed",
      "cack_wait_dat_credit_stall",
      "binv_owner_fail_unsent",
      "poison_fill_meets_din",
      "rewrite_meets_waiting_write"
  };

  // Pipeline cycles from issue at E to the result, the window in which a retirement must wake an
  // op that finds no way.
  localparam int unsigned PipeWindow = 3;

  longint unsigned count        [NumCounters];
  longint          cycle;

  // HOME INDEX MODEL
  // Line and way of every tracker and completion-wait entry, kept from the unit ports.
  local_addr_t     idx_line     [ NumHomeIdx];
  bit              idx_held     [ NumHomeIdx];
  bit              idx_way_valid[ NumHomeIdx];
  bit              idx_binv     [ NumHomeIdx];

  // LINE HISTORY
  // Cycle of the last read request of an agent to a line, and of the last snoop that took or
  // downgraded its copy, keyed by {agent, line}.
  typedef struct {
    longint read;
    longint putx;
    longint fwd_s;
    longint fwd_x;
    longint inv;
    longint binv;
    bit     inv_coarse;
  } line_history_t;

  localparam line_history_t NoHistory = '{
      read: -1,
      putx: -1,
      fwd_s: -1,
      fwd_x: -1,
      inv: -1,
      binv: -1,
      inv_coarse: 0
  };

  line_history_t history[longint];
  longint last_release[SfSets];  // by set
  bit owned_fwd[NumAgents];  // COMP with forwarded ownership, COMP_ACK not seen
  longint failed_at[NumAgents];
  longint binv_sent[NumAgents][NumHomeIdx];
  bit binv_hold[NumHomeIdx];  // released BINV line, no tracker for its waiter
  local_addr_t binv_hold_line[NumHomeIdx];

  // PREVIOUS RESULTS
  agent_mask_t failed_q;
  logic res_valid_q;
  logic res_valid_qq;
  set_t res_set_q;
  set_t res_set_qq;
  logic write_q;
  logic write_qq;
  trk_mask_t ack_expire_q;
  epoch_t [NumTrk-1:0] ack_epoch_q;

  // WAIT EXPIRIES
  // Expiry cycle of a writeback-data wait, with its epoch and agent, the beat a tracker took
  // last cycle, the agent of the last expired wait of every index, and the beats of every DAT
  // that moved to a completion-wait entry.
  trk_mask_t wb_expired_q;
  trk_mask_t wb_rise_q;
  epoch_t [NumTrk-1:0] wb_rise_epoch_q;
  agent_t [NumTrk-1:0] wb_rise_agent_q;
  trk_mask_t beat_taken_q;
  bit lapsed[NumHomeIdx];
  agent_t lapsed_agent[NumHomeIdx];
  longint cw_beat0[NumHomeIdx];
  bit binv_owner_live[NumTrk];  // BINV owner alive at lookup, flit not sent yet
  agent_t binv_owner_of[NumTrk];
  bit cw_stalled[NumHomeIdx];

  function automatic longint key(int agent, local_addr_t line);
    return (longint'(agent) << LocalW) | longint'(line);
  endfunction

  function automatic line_history_t lookup(longint k);
    if (history.exists(k)) return history[k];
    return NoHistory;
  endfunction

  function automatic bit line_queued(local_addr_t line);
    for (int w = 0; w < WaitDepth; w++) begin
      if (wq_valid_i[w] && line_local(wq_req_i[w].addr) == line) return 1;
    end
    return 0;
  endfunction

  function automatic bit line_resident_held(local_addr_t line);
    for (int s = 0; s < NumHomeIdx; s++) begin
      if (idx_held[s] && idx_way_valid[s] && idx_line[s] == line) return 1;
    end
    return 0;
  endfunction

  // RESET AND CLEAR HISTORY
  // A lost flag or recovery start in the cycle before a clear is still in the counter's input
  // register when the clear acts.
  logic                     reset_q = 1'b1;
  logic [NumErrClasses-1:0] lost_q;
  logic                     rcv_start_q;

  always @(posedge clk_i) begin
    reset_q     <= !rst_ni;
    lost_q      <= rst_ni ? lost_i : '0;
    rcv_start_q <= rst_ni && rcv_start_i;
  end

  // ONE CYCLE
  always @(posedge clk_i) begin
    if (rst_ni) begin
      logic          [NumHomeIdx-1:0] released;
      local_addr_t                    line;
      longint                         k;
      line_history_t                  h;
      bit                             stepped;
      cycle++;

      // FIRST CREDITS, COUNTER AND STATUS CLEARS
      if (reset_q && (snp_crd_i || dat_out_crd_i)) count[CntCreditFirstCycle]++;
      if (lost_clear_i && lost_q != '0) count[CntLostEventMeetsClear]++;
      if (rcv_clear_i && rcv_start_q) count[CntRcvStartMeetsClear]++;
      // An event of a class whose status bit is set, in the access phase of the W1C of that bit
      if ((status_i & status_clear_i & err_hit_i) != '0) count[CntErrEventMeetsStatusClear]++;

      released = rel_fast_i;
      if (rel_valid_i) released[rel_idx_i] = 1'b1;

      // RETIREMENT MEETS A REQUEST AT THE HEAD
      for (int s = 0; s < NumHomeIdx; s++) begin
        if (released[s] && idx_held[s]) begin
          last_release[local_set(idx_line[s])] = cycle;
          for (int c = 0; c < NumReqClasses; c++) begin
            if (head_valid_i[c] && line_local(
                    head_i[c].addr
                ) == idx_line[s] && !line_queued(
                    idx_line[s]
                ))
              count[CntHeadOnRelease]++;
          end
        end
      end

      // HAND-OFF
      if (rel_valid_i && alloc_valid_i) count[CntHandoff]++;
      if (|(wq_valid_i & wq_holding_i)) count[CntWaiterHoldsLine]++;
      for (int s = 0; s < NumHomeIdx; s++) begin
        if (binv_hold[s]) begin
          for (int w = 0; w < WaitDepth; w++) begin
            if (wq_valid_i[w] && wq_holding_i[w] && line_local(
                    wq_req_i[w].addr
                ) == binv_hold_line[s])
              count[CntWaiterHoldsBinvLine]++;
          end
          binv_hold[s] = 0;
        end
      end
      if (rel_valid_i && !alloc_valid_i && idx_binv[rel_idx_i]) begin
        binv_hold[rel_idx_i]      = 1;
        binv_hold_line[rel_idx_i] = idx_line[rel_idx_i];
      end
      if (rel_valid_i && alloc_valid_i && idx_binv[rel_idx_i]) count[CntHandoffFromBinv]++;
      if (alloc_valid_i && alloc_kind_i == ALLOC_HANDOFF && alloc_trk_i == trk_t'(HoffTrkBase))
        count[CntHandoffTracker]++;
      if (!rel_valid_i && alloc_valid_i && alloc_kind_i == ALLOC_HANDOFF)
        count[CntHoldingWaiterTakes]++;
      for (int c = 0; c < NumReqClasses; c++) begin
        for (int w = 0; w < WaitDepth; w++) begin
          if (head_valid_i[c] && wq_valid_i[w] && wq_holding_i[w] && line_local(
                  wq_req_i[w].addr
              ) == line_local(
                  head_i[c].addr
              ))
            count[CntReqBehindHoldingWaiter]++;
        end
      end
      if (&wq_valid_i) count[CntWaitQueueFull]++;

      // VICTIMS
      if (res_valid_i && res_i.binv_valid) begin
        if (alloc_valid_i && alloc_kind_i == ALLOC_NEW && line_local(
                alloc_req_i.addr
            ) == res_i.binv_addr)
          count[CntVictimCamSameCycle]++;
        if ((new_op_valid_i && new_op_i.addr == res_i.binv_addr) ||
            (rpl_valid_i && rpl_op_i.addr == res_i.binv_addr))
          count[CntVictimEntrance]++;
        for (int s = 0; s < NumHomeIdx; s++) begin
          if (idx_held[s] && idx_way_valid[s] && !idx_binv[s] && local_set(
                  idx_line[s]
              ) == res_i.set && s != int'(res_i.trk)) begin
            if (s < NumTrk) count[CntVictimBesideTracker]++;
            else count[CntVictimBesideCw]++;
          end
        end
        for (int w = 0; w < WaitDepth; w++) begin
          line = line_local(wq_req_i[w].addr);
          if (wq_valid_i[w] && wq_holding_i[w] && wq_way_valid_i[w] && wq_set_i[w] == res_i.set)
            count[CntVictimBesideHoldingWaiter]++;
          if (wq_valid_i[w] && !wq_holding_i[w] && local_set(
                  line
              ) == res_i.set && line_resident_held(
                  line
              ))
            count[CntVictimBesideWaiter]++;
        end
      end
      if (res_valid_i && res_i.outcome == RES_WAIT_VICTIM) begin
        count[CntVictimRacePark]++;
        if (!idx_held[int'(res_i.wait_trk)] || released[home_idx_t'(res_i.wait_trk)])
          count[CntVictimParkAfterBinv]++;
        if (line_queued(res_i.addr)) count[CntVictimParkWithWaiter]++;
      end

      // SETS AND BACK-INVALIDATION TRACKERS
      if (res_valid_i && res_i.outcome inside {RES_WAIT_SET, RES_WAIT_BINV, RES_WAIT_VICTIM} &&
          line_queued(
              res_i.addr
          ))
        count[CntSentBackWithWaiter]++;
      if (res_valid_i && res_i.outcome == RES_WAIT_SET) begin
        count[CntSetAllHeld]++;
        if (last_release[res_i.set] != 0 && cycle - last_release[res_i.set] <= longint'(PipeWindow))
          count[CntSetAllHeldOnRetire]++;
      end
      if (res_valid_i && res_i.outcome == RES_WAIT_BINV && gen_free_i == '0)
        count[CntBinvWaitPoolFull]++;
      if (res_valid_i && res_i.binv_valid && res_i.binv_trk < trk_t'(NumGenTrk))
        count[CntBinvFromGeneral]++;

      // BYPASS
      // A result follows its commit by one cycle and the row write by none, so a commit in C
      // reads the W row when the result before it wrote the same set, and the row written the
      // cycle before when the result two cycles earlier did.
      if (res_valid_i && res_valid_q && write_q && res_set_q == res_i.set) count[CntBypassW]++;
      else if (res_valid_i && res_valid_qq && write_qq && res_set_qq == res_i.set)
        count[CntBypassLast]++;

      // PROTOCOL RACES
      if (res_valid_i && res_i.outcome == RES_DONE && res_i.kind inside {OP_REQ, OP_REBUILD}) begin
        h = lookup(key(int'(res_i.agent), res_i.addr));
        if (res_i.op == REQ_GETX && res_i.fwd_valid && res_i.fwd_op == SNP_FWD_X) begin
          for (int w = 0; w < WaitDepth; w++) begin
            if (wq_valid_i[w] && wq_req_i[w].op == REQ_GETX && wq_req_i[w].src != res_i.agent &&
                line_local(
                    wq_req_i[w].addr
                ) == res_i.addr)
              count[CntGetxGetxM]++;
          end
        end
        if (res_i.op == REQ_UPG && res_i.cpl != CPL_COMP_UPG &&
            (h.inv > h.read || h.fwd_x > h.read)) begin
          count[CntUpgLost]++;
          if (LargeBuild && h.inv > h.read && h.inv_coarse) count[CntUpgLostCoarse]++;
        end
        if (res_i.op == REQ_PUTX) begin
          // An agent downgraded by FWD_S keeps its copy, so only a snoop sent after the PUTX
          // arrived shows a crossing.
          if (h.fwd_s > h.putx && h.putx > h.read) begin
            count[CntPutxCrossFwdS]++;
            if (res_i.kind == OP_REBUILD) count[CntPutxRebuildFwdS]++;
          end
          if (h.fwd_x > h.read) begin
            count[CntPutxCrossFwdX]++;
            if (res_i.kind == OP_REBUILD) count[CntPutxRebuildFwdX]++;
          end
          if (h.binv > h.read) count[CntPutxCrossBinv]++;
        end
      end

      // FAILURES
      for (int a = 0; a < NumAgents; a++) begin
        if (failed_mask_i[a] && !failed_q[a]) begin
          failed_at[a] = cycle;
          if (owned_fwd[a]) count[CntFailBeforeAckFwd]++;
        end
      end
      // The BINV's own timeout cannot have fired within half the timeout of sending it, so an
      // earlier failure came from another transaction.
      for (int l = 0; l < RspInLanes; l++) begin
        if (rsp_in_valid_i[l] && rsp_in_i[l].op == RSP_BINV_DATA &&
            failed_mask_i[rsp_in_i[l].src] &&
            failed_at[rsp_in_i[l].src] - binv_sent[rsp_in_i[l].src][rsp_in_i[l].htag.idx] <
                longint'(timeout_cycles_i) / 2)
          count[CntBinvDataAfterOtherFail]++;
      end

      // COMP_ACK TIMEOUTS
      // A tracker kept for its own COMP_ACK, whose wait the timeout service takes, is counted
      // once its epoch is seen one step on in the next cycle.
      stepped = 0;
      for (int t = 0; t < NumTrk; t++) begin
        if (ack_expire_q[t] && epochs_i[t] == epoch_t'(ack_epoch_q[t] + 1'b1)) stepped = 1;
      end
      if (stepped) count[CntCackEpochStep]++;

      // DAT-IN BEATS AGAINST THE EXPIRY OF THEIR WAIT
      // A beat is checked in the cycle after it arrives. The expiry cycle is the first in which
      // a running writeback-data wait has reached its bound.
      begin : dat_in_race
        trk_mask_t rise;
        trk_t      t;
        rise = wb_expired_i & ~wb_expired_q;
        t    = trk_t'(din_i.htag.idx);
        count[CntWbBeatPreExpiry] += $countones(rise & beat_taken_q);
        if (din_valid_i && din_i.htag.idx < home_idx_t'(NumTrk) && !din_accept_i) begin
          if (rise[t] && din_i.htag.epoch == epochs_i[t] && din_i.src == agents_i[t])
            count[CntWbBeatAtExpiry]++;
          if (wb_rise_q[t] && din_i.htag.epoch == wb_rise_epoch_q[t] &&
              din_i.src == wb_rise_agent_q[t])
            count[CntWbBeatPostExpiry]++;
          if (din_i.htag.epoch == epochs_i[t]) count[CntLateBeatEpochMatch]++;
        end
        wb_expired_q    <= wb_expired_i;
        wb_rise_q       <= rise;
        wb_rise_epoch_q <= epochs_i[NumTrk-1:0];
        wb_rise_agent_q <= agents_i[NumTrk-1:0];
        beat_taken_q    <= din_accept_i ? trk_mask_t'(1) << t : '0;
      end

      // POISONED FILL BESIDE A DATA COMPLETION
      // A poisoned fill and a second DAT-in beat complete two buffer entries in one cycle, and
      // the entry that waits must still be written before entries that complete after it.
      if (poison_fill_i && din_complete_i) count[CntPoisonFillMeetsDin]++;

      // BINV OWNER FAILING BEFORE ITS FLIT
      // The owner was alive at lookup and is left out of the flit that still goes to others.
      if (snp_valid_i && snp_i.op == SNP_BINV && snp_i.htag.idx < home_idx_t'(NumTrk) &&
          binv_owner_live[int'(snp_i.htag.idx)]) begin
        if (!snp_i.dest[binv_owner_of[int'(snp_i.htag.idx)]]) count[CntBinvOwnerFailUnsent]++;
        binv_owner_live[int'(snp_i.htag.idx)] = 0;
      end
      if (res_valid_i && res_i.binv_valid) begin
        agent_mask_t others;
        others = res_i.binv_mask & ~failed_mask_i;
        others[res_i.binv_owner] = 1'b0;
        binv_owner_live[int'(res_i.binv_trk)] = res_i.binv_owner_valid &&
            !failed_mask_i[res_i.binv_owner] && others != '0;
        binv_owner_of[int'(res_i.binv_trk)] = res_i.binv_owner;
      end

      // REFUSALS AND SKIPPED WAITS OF FAILED AGENTS
      if (alloc_valid_i && alloc_kind_i == ALLOC_ERROR && alloc_req_i.op == REQ_PUTX &&
          failed_mask_i[alloc_req_i.src])
        count[CntPutxFailedRefused]++;
      if (rsp_skip_i) count[CntCackWaitSkippedFailed]++;
      if (dout_done_i != '0 && failed_mask_i[dat_out_i.dest] && !dat_out_i.error)
        count[CntCackWaitSkippedFailed]++;

      // LATE COMP_ACKS
      for (int l = 0; l < RspInLanes; l++) begin
        if (lane_drop_i[l] && lane_i[l].op == RSP_COMP_ACK &&
            lane_i[l].htag.idx < home_idx_t'(NumHomeIdx)) begin
          int i;
          i = int'(lane_i[l].htag.idx);
          if (lapsed[i] && lane_i[l].htag.epoch == epochs_i[i] && lane_i[l].src == lapsed_agent[i])
            count[CntCackLateEpochMatch]++;
        end
      end
      for (int i = 0; i < NumHomeIdx; i++) begin
        if (svc_load_i[i] && (i >= NumTrk || svc_err_i[i])) begin
          lapsed[i]       = 1;
          lapsed_agent[i] = agents_i[i];
        end
      end

      // DAT BEATS SPREAD BY DAT-OUT CREDITS
      // A completion-wait entry whose DAT beats left more than the bound apart, counted when its
      // COMP_ACK is taken.
      for (int l = 0; l < RspInLanes; l++) begin
        if (lane_ack_i[l] && lane_i[l].htag.idx >= home_idx_t'(NumTrk) &&
            cw_stalled[int'(lane_i[l].htag.idx)])
          count[CntCackWaitDatCreditStall]++;
      end
      for (int m = 0; m < 2; m++) begin
        if (move_valid_i[m]) cw_stalled[NumTrk+int'(move_cw_i[m])] = 0;
      end
      if (dat_out_valid_i && dat_out_i.htag.idx >= home_idx_t'(NumTrk) &&
          dat_out_i.htag.idx < home_idx_t'(NumHomeIdx)) begin
        if (!dat_out_i.beat) cw_beat0[int'(dat_out_i.htag.idx)] = cycle;
        else if (cycle - cw_beat0[int'(dat_out_i.htag.idx)] > longint'(timeout_cycles_i))
          cw_stalled[int'(dat_out_i.htag.idx)] = 1;
      end

      // REFUSED RECOVERY POSTS
      // A post of a new line that finds every entry of the recovery queue taken, none leaving.
      if (rcv_post_valid_i && (&rcv_queued_i) && !rcv_leave_i) begin
        bit queued;
        queued = 0;
        for (int e = 0; e < RcvDepth; e++) begin
          if (rcv_queued_addr_i[e] == rcv_post_addr_i) queued = 1;
        end
        if (!queued) count[CntRcvPostRefused]++;
      end

      // REWRITE MEETING A WAITING WRITE
      // A write-queue head presented to the write engine and not taken, in the cycle a B error
      // queues a poisoned rewrite.
      if (wb_wr_valid_i && !wb_wr_ready_i && !wb_rq_valid_i && wb_rq_push_i)
        count[CntRewriteMeetsWaitingWrite]++;

      // HISTORY UPDATES
      if (req_valid_i && req_i.op inside {REQ_GETS, REQ_GETX, REQ_PUTX}) begin
        k = key(int'(req_i.src), line_local(req_i.addr));
        h = lookup(k);
        if (req_i.op == REQ_PUTX) h.putx = cycle;
        else h.read = cycle;
        history[k] = h;
      end
      if (snp_valid_i) begin
        line = line_local(snp_i.addr);
        for (int a = 0; a < NumAgents; a++) begin
          if (snp_i.dest[a]) begin
            k = key(a, line);
            h = lookup(k);
            case (snp_i.op)
              SNP_FWD_S: h.fwd_s = cycle;
              SNP_FWD_X: h.fwd_x = cycle;
              SNP_INV: begin
                h.inv        = cycle;
                h.inv_coarse = $countones(snp_i.dest) > NumSharerPtrs;
              end
              SNP_BINV: begin
                h.binv = cycle;
                binv_sent[a][snp_i.htag.idx] = cycle;
              end
              default:   ;
            endcase
            history[k] = h;
          end
        end
      end
      if (rsp_out_valid_i && rsp_out_i.op == RSPO_COMP && rsp_out_i.grant == GRANT_M)
        owned_fwd[rsp_out_i.dest] = 1;
      for (int l = 0; l < RspInLanes; l++) begin
        if (rsp_in_valid_i[l] && rsp_in_i[l].op == RSP_COMP_ACK) owned_fwd[rsp_in_i[l].src] = 0;
      end

      for (int s = 0; s < NumHomeIdx; s++) begin
        if (released[s]) begin
          idx_held[s]      = 0;
          idx_way_valid[s] = 0;
          idx_binv[s]      = 0;
        end
      end
      for (int m = 0; m < 2; m++) begin
        if (move_valid_i[m]) begin
          int cw;
          cw                                 = NumTrk + int'(move_cw_i[m]);
          idx_line[cw]                       = idx_line[int'(move_trk_i[m])];
          idx_held[cw]                       = 1;
          idx_way_valid[cw]                  = idx_way_valid[int'(move_trk_i[m])];
          idx_binv[cw]                       = 0;
          idx_held[int'(move_trk_i[m])]      = 0;
          idx_way_valid[int'(move_trk_i[m])] = 0;
        end
      end
      if (alloc_valid_i && alloc_kind_i inside {ALLOC_NEW, ALLOC_HANDOFF, ALLOC_RCV}) begin
        idx_line[int'(alloc_trk_i)]      = line_local(alloc_req_i.addr);
        idx_held[int'(alloc_trk_i)]      = 1;
        idx_way_valid[int'(alloc_trk_i)] = alloc_kind_i == ALLOC_HANDOFF && alloc_way_valid_i;
        idx_binv[int'(alloc_trk_i)]      = 0;
      end
      if (res_valid_i && res_i.kind inside {OP_REQ, OP_REBUILD} && res_i.outcome == RES_DONE)
        idx_way_valid[int'(res_i.trk)] = res_i.way_valid;
      if (res_valid_i && res_i.binv_valid) begin
        idx_line[int'(res_i.binv_trk)]      = res_i.binv_addr;
        idx_held[int'(res_i.binv_trk)]      = 1;
        idx_way_valid[int'(res_i.binv_trk)] = 0;
        idx_binv[int'(res_i.binv_trk)]      = 1;
      end

      failed_q     <= failed_mask_i;
      res_valid_qq <= res_valid_q;
      res_set_qq   <= res_set_q;
      write_qq     <= write_q;
      res_valid_q  <= res_valid_i;
      res_set_q    <= res_i.set;
      write_q      <= sf_write_i && res_valid_i;
      ack_expire_q <= ack_expired_i & svc_load_i[NumTrk-1:0];
      ack_epoch_q  <= epochs_i[NumTrk-1:0];
    end else begin
      // The counters survive a reset in mid-test, the model of the home does not.
      foreach (idx_held[s]) begin
        idx_held[s]  = 0;
        binv_hold[s] = 0;
      end
      foreach (owned_fwd[a]) owned_fwd[a] = 0;
      foreach (lapsed[i]) begin
        lapsed[i]     = 0;
        cw_stalled[i] = 0;
      end
      foreach (binv_owner_live[t]) binv_owner_live[t] = 0;
      history.delete();
      wb_expired_q <= '0;
      wb_rise_q    <= '0;
      beat_taken_q <= '0;
      failed_q    <= '0;
      res_valid_q <= 1'b0;
      res_valid_qq <= 1'b0;
      ack_expire_q <= '0;
    end
  end

  // REPORT AND CHECK
  final begin
    string need;
    string name;
    bit    known;
    int    start;
    for (int n = 0; n < NumCounters; n++) $display("race cover %s %0d", Names[n], count[n]);
    if ($value$plusargs("need_cover=%s", need)) begin
      start = 0;
      for (int i = 0; i <= need.len(); i++) begin
        if (i == need.len() || need[i] == ",") begin
          name  = need.substr(start, i - 1);
          start = i + 1;
          if (name == "") continue;
          known = 0;
          for (int n = 0; n < NumCounters; n++) begin
            if (Names[n] == name) begin
              known = 1;
              if (count[n] == 0) $error("race cover %s was not reached", name);
            end
          end
          if (!known) $error("race cover %s is not a counter", name);
        end
      end
    end
  end

endmodule

bind wf_home_node wf_tb_race_cover u_race_cover (
    .clk_i            (clk_i),
    .rst_ni           (rst_n),
    .snp_crd_i        (snp_crd_i),
    .dat_out_crd_i    (dat_out_crd_i),
    .lost_i           (snoop_err_lost | mem_err_lost),
    .lost_clear_i     (u_ras.evt_lost_clear),
    .rcv_start_i      (qry_start_valid),
    .rcv_clear_i      (u_ras.rcv_count_clear),
    .status_i         (u_ras.status),
    .status_clear_i   (u_ras.status_clear),
    .err_hit_i        (u_ras.u_err_log.class_hit),
    .req_valid_i      (req_valid_i),
    .req_i            (req_i),
    .snp_valid_i      (snp_valid_o),
    .snp_i            (snp_o),
    .rsp_in_valid_i   (rsp_in_valid_i),
    .rsp_in_i         (rsp_in_i),
    .rsp_out_valid_i  (rsp_out_valid_o),
    .rsp_out_i        (rsp_out_o),
    .failed_mask_i    (failed_mask),
    .timeout_cycles_i (snoop_timeout_cycles),
    .gen_free_i       (gen_free),
    .alloc_valid_i    (alloc_valid),
    .alloc_kind_i     (alloc_kind),
    .alloc_trk_i      (alloc_trk),
    .alloc_req_i      (alloc_req),
    .alloc_way_i      (alloc_way),
    .alloc_way_valid_i(alloc_way_valid),
    .rel_valid_i      (rel_valid),
    .rel_idx_i        (rel_idx),
    .rel_fast_i       (rel_fast),
    .move_valid_i     (move_valid),
    .move_trk_i       (move_trk),
    .move_cw_i        (move_cw),
    .new_op_valid_i   (new_op_valid),
    .new_op_i         (new_op),
    .rpl_valid_i      (rpl_valid),
    .rpl_op_i         (rpl_op),
    .res_valid_i      (res_valid),
    .res_i            (res),
    .sf_write_i       (sf_write),
    // The only references below the home node's own signals: the counter clears, the ERR_STATUS
    // bits and clears and the class hits of the error log in the RAS unit above, the class FIFO
    // and wait-queue ports inside ingress, the timeout flags, epochs, agents and RSP-out grant of
    // the tracker table, the DAT-in check, poisoned fills, data completions and write requests of
    // the writeback buffer and the RSP-in lanes of the snoop unit. An expired wait that poisons
    // nothing is a COMP_ACK wait, one that poisons is a writeback-data wait.
    .head_valid_i     ({u_req_ingress.u_wb_fifo.valid_o, u_req_ingress.u_read_fifo.valid_o}),
    .head_i           ({u_req_ingress.u_wb_fifo.head_o, u_req_ingress.u_read_fifo.head_o}),
    .wq_valid_i       (u_req_ingress.u_wait_queue.valid_o),
    .wq_holding_i     (u_req_ingress.u_wait_queue.holding_o),
    .wq_req_i         (u_req_ingress.u_wait_queue.req_o),
    .wq_set_i         (u_req_ingress.u_wait_queue.set_o),
    .wq_way_valid_i   (u_req_ingress.u_wait_queue.way_valid_o),
    .ack_expired_i    (u_tracker_table.svc_err & ~u_tracker_table.svc_poison),
    .svc_load_i       (u_tracker_table.u_epochs.svc_load_i),
    .epochs_i         (u_tracker_table.u_epochs.epochs_o),
    .agents_i         (u_tracker_table.agents_o),
    .svc_err_i        (u_tracker_table.svc_err),
    .wb_expired_i     (u_tracker_table.svc_err & u_tracker_table.svc_poison),
    .din_valid_i      (u_mem_path.u_wb_buffer.din_valid_q),
    .din_i            (u_mem_path.u_wb_buffer.din_q),
    .din_accept_i     (u_mem_path.u_wb_buffer.din_accept),
    .poison_fill_i    (|u_mem_path.u_wb_buffer.poison_fill),
    .din_complete_i   (|u_mem_path.u_wb_buffer.din_complete),
    .dat_out_valid_i  (dat_out_valid_o),
    .dat_out_i        (dat_out_o),
    .dout_done_i      (dout_done),
    .lane_i           (u_snoop_unit.lane_q),
    .lane_ack_i       (u_snoop_unit.lane_ack),
    .lane_drop_i      (u_snoop_unit.lane_drop),
    .rsp_skip_i       (u_tracker_table.u_cpl.rsp_arb_valid && u_tracker_table.u_cpl.rsp_cw &&
                       u_tracker_table.u_cpl.rsp_failed_o),
    .rcv_post_valid_i (u_ras.u_rcv_queue.post_valid_i),
    .rcv_post_addr_i  (u_ras.u_rcv_queue.post_addr_i),
    .rcv_queued_i     (u_ras.u_rcv_queue.valid_q),
    .rcv_queued_addr_i(u_ras.u_rcv_queue.addr_q),
    .rcv_leave_i      (u_ras.u_rcv_queue.req_ready_i),
    .wb_wr_valid_i    (u_mem_path.u_wb_buffer.wr_valid_o),
    .wb_wr_ready_i    (u_mem_path.u_wb_buffer.wr_ready_i),
    .wb_rq_push_i     (u_mem_path.u_wb_buffer.rq_push),
    .wb_rq_valid_i    (u_mem_path.u_wb_buffer.rq_valid)
);
