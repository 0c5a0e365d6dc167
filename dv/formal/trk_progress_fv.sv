// Proof harness of one general tracker with the timeout enabled, free answers from the agents
// and a tracker table that serves every request within a few cycles.
module wf_trk_progress_fv
  import wf_pkg::*;
  import wf_cfg_pkg::*;
  import wf_snp_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        alloc_hit_i,
    input alloc_kind_e alloc_kind_i,
    input req_flit_t   alloc_req_i,
    input set_t        alloc_set_i,
    input logic        late_race_i,
    input trk_t        late_victim_i,
    input logic        late_binv_i,
    input logic        res_valid_i,
    input sf_result_t  res_i,
    input logic        binv_race_i,
    input logic        binv_lapse_i,
    input logic        direct_fire_i,
    input trk_mask_t   binv_busy_i,
    input logic        set_hit_i,
    input logic        binv_wake_i,
    input logic        issue_hit_i,
    input logic        rpl_load_i,
    input logic        rd_done_i,
    input logic        rd_poison_i,
    input logic        snp_done_i,
    input logic        owner_fwded_i,
    input logic        owner_nodata_i,
    input logic        binv_dirty_i,
    input logic        snp_timeout_i,
    input logic        wb_data_i,
    input logic        dout_done_i,
    input logic        dout_failed_i,
    input logic        ar_fire_i,
    input logic        dout_load_i,
    input logic        dout_cw_i,
    input logic        rsp_load_i,
    input logic        rsp_cw_i,
    input logic        rsp_failed_i,
    input logic        rsv_load_i,
    input logic        rsv_fire_i,
    input logic        cancel_load_i,
    input logic        svc_load_i,
    input logic        qry_load_i,
    input logic        qry_done_i,
    input logic        qry_owned_i,
    input logic        failed_any_i,
    input logic        holder_waiter_i,
    input logic        rel_load_i,
    // RSP in and the snoop unit's state for the other indices
    input logic                                        init_done_i,
    input logic         [  RspInLanes-1:0]             rsp_in_valid_i,
    input rsp_in_flit_t [  RspInLanes-1:0]             rsp_in_i,
    input logic         [  NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_t       [  NumHomeIdx-1:0]             agents_i,
    input logic         [NumHomeIdx-1:1]               other_ack_wait_i,
    input job_kind_e    [      NumTrk-1:0]             kind_i,
    input trk_mask_t                                   fwd_todo_i,
    input trk_mask_t                                   mask_todo_i,
    input trk_mask_t                                   fwd_valid_i,
    input agent_t       [      NumTrk-1:0]             fwd_agent_i,
    input agent_mask_t  [      NumTrk-1:0]             pending_i
);

  // A bound of 8 cycles gives a tick every 2 cycles, and the table grants within 3 cycles.
  localparam int unsigned TickPeriod = 2;
  localparam int unsigned Grant = 3;
  localparam int unsigned WaitBound = 5 * TickPeriod + Grant;
  localparam int unsigned ReleaseBound = Grant + 1;
  localparam int unsigned CntW = 5;

  // Phases of the entry
  localparam logic [3:0] PhEntrance = 4'd1;
  localparam logic [3:0] PhRplReady = 4'd2;
  localparam logic [3:0] PhInPipe = 4'd3;
  localparam logic [3:0] PhWaitVictim = 4'd6;
  localparam logic [3:0] PhActive = 4'd8;
  localparam logic [3:0] PhRelease = 4'd11;

  logic        rel_present_q;
  logic        comp_ack_q;
  logic        tick;
  logic        free;
  logic        busy_binv;
  logic        binv_need;
  logic        wait_binv;
  logic        ack_wait;
  logic        din_open;
  logic        expired;
  logic        parked;
  logic        race_match;
  logic        snp_hold;
  logic        rpl_req;
  logic        rebuild_req;
  logic        rd_req;
  logic        dout_req;
  logic        dout_error;
  logic        dout_poison;
  grant_e      grant;
  logic        rsp_req;
  rsp_out_op_e rsp_op;
  logic        rsp_cw;
  logic        rsv_req;
  logic        cancel_req;
  logic        svc_req;
  logic        svc_poison;
  logic        svc_err;
  logic        svc_refused;
  logic        qry_req;
  logic        qry_wait;
  logic        rel_req;
  logic        rel_fast;
  logic        set_rel;
  req_op_e     op;
  agent_t      agent;
  txn_t        txn;
  local_addr_t addr;
  set_t        set;

  wf_trk_entry #(
      .Idx(0)
  ) u_entry (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .alloc_hit_i    (alloc_hit_i),
      .alloc_kind_i   (alloc_kind_i),
      .alloc_req_i    (alloc_req_i),
      .alloc_set_i    (alloc_set_i),
      .late_race_i    (late_race_i),
      .late_victim_i  (late_victim_i),
      .late_binv_i    (late_binv_i),
      .res_valid_i    (res_valid_i),
      .res_i          (res_i),
      .binv_race_i    (binv_race_i),
      .binv_lapse_i   (binv_lapse_i),
      .direct_fire_i  (direct_fire_i),
      .binv_busy_i    (binv_busy_i),
      .set_hit_i      (set_hit_i),
      .binv_wake_i    (binv_wake_i),
      .issue_hit_i    (issue_hit_i),
      .rpl_load_i     (rpl_load_i),
      .rd_done_i      (rd_done_i),
      .rd_poison_i    (rd_poison_i),
      .snp_done_i     (snp_done_i),
      .owner_fwded_i  (owner_fwded_i),
      .owner_nodata_i (owner_nodata_i),
      .binv_dirty_i   (binv_dirty_i),
      .snp_timeout_i  (snp_timeout_i),
      .comp_ack_i     (comp_ack_q),
      .wb_data_i      (wb_data_i),
      .dout_done_i    (dout_done_i),
      .dout_failed_i  (dout_failed_i),
      .ar_fire_i      (ar_fire_i),
      .dout_load_i    (dout_load_i),
      .dout_cw_i      (dout_cw_i),
      .rsp_load_i     (rsp_load_i),
      .rsp_cw_i       (rsp_cw_i),
      .rsp_failed_i   (rsp_failed_i),
      .rsv_load_i     (rsv_load_i),
      .rsv_fire_i     (rsv_fire_i),
      .cancel_load_i  (cancel_load_i),
      .svc_load_i     (svc_load_i),
      .qry_load_i     (qry_load_i),
      .qry_done_i     (qry_done_i),
      .qry_owned_i    (qry_owned_i),
      .failed_any_i   (failed_any_i),
      .holder_waiter_i(holder_waiter_i),
      .rel_load_i     (rel_load_i),
      .rel_present_i  (rel_present_q),
      .tick_i         (tick),
      .timeout_en_i   (1'b1),
      .free_o         (free),
      .busy_binv_o    (busy_binv),
      .binv_need_o    (binv_need),
      .wait_binv_o    (wait_binv),
      .ack_wait_o     (ack_wait),
      .din_open_o     (din_open),
      .expired_o      (expired),
      .parked_o       (parked),
      .race_match_o   (race_match),
      .snp_hold_o     (snp_hold),
      .rpl_req_o      (rpl_req),
      .rebuild_req_o  (rebuild_req),
      .rd_req_o       (rd_req),
      .dout_req_o     (dout_req),
      .dout_error_o   (dout_error),
      .dout_poison_o  (dout_poison),
      .grant_o        (grant),
      .rsp_req_o      (rsp_req),
      .rsp_op_o       (rsp_op),
      .rsp_cw_o       (rsp_cw),
      .rsv_req_o      (rsv_req),
      .cancel_req_o   (cancel_req),
      .svc_req_o      (svc_req),
      .svc_poison_o   (svc_poison),
      .svc_err_o      (svc_err),
      .svc_refused_o  (svc_refused),
      .qry_req_o      (qry_req),
      .qry_wait_o     (qry_wait),
      .rel_req_o      (rel_req),
      .rel_fast_o     (rel_fast),
      .set_rel_o      (set_rel),
      .op_o           (op),
      .agent_o        (agent),
      .txn_o          (txn),
      .addr_o         (addr),
      .set_o          (set)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // TABLE
  // The tick runs as in the tracker table, and a release is present in the cycle after its
  // grant, as the table registers it.
  logic [CntW-1:0] tick_cnt_q;
  logic [CntW-1:0] svc_pend_q;
  logic [CntW-1:0] rel_pend_q;
  logic [CntW-1:0] rsv_pend_q;
  logic [CntW-1:0] fire_pend_q;
  logic            snp_done_q;
  logic            dout_sent_q;

  assign tick = tick_cnt_q + 1'b1 >= CntW'(TickPeriod);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tick_cnt_q    <= '0;
      rel_present_q <= 1'b0;
      svc_pend_q    <= '0;
      rel_pend_q    <= '0;
      rsv_pend_q    <= '0;
      fire_pend_q   <= '0;
      snp_done_q    <= 1'b0;
      dout_sent_q   <= 1'b0;
    end else begin
      tick_cnt_q    <= tick ? '0 : tick_cnt_q + 1'b1;
      rel_present_q <= rel_load_i;
      svc_pend_q    <= (svc_req && !svc_load_i) ? svc_pend_q + 1'b1 : '0;
      rel_pend_q    <= (rel_req && !rel_load_i) ? rel_pend_q + 1'b1 : '0;
      rsv_pend_q    <= (rsv_req && !rsv_load_i) ? rsv_pend_q + 1'b1 : '0;
      fire_pend_q   <= (u_entry.rsv_sel_q && !rsv_fire_i) ? fire_pend_q + 1'b1 : '0;
      snp_done_q    <= snp_done_i && u_entry.phase_q == PhActive;
      dout_sent_q   <= !alloc_hit_i && !u_entry.binv_hit && (dout_sent_q || dout_load_i);
    end
  end

  // SNOOP UNIT
  // COMP_ACK reaches the entry only through the snoop unit's response check, which reads the
  // entry's ack_wait_o, and through the unit's event register, as in wf_snoop_unit.
  rsp_in_flit_t [RspInLanes-1:0] lane;
  logic         [RspInLanes-1:0] lane_ack;
  logic         [RspInLanes-1:0] lane_ok;
  logic         [RspInLanes-1:0] lane_drop;
  trk_t         [RspInLanes-1:0] lane_trk;
  logic                          comp_ack_d;

  wf_snp_rsp_check u_rsp_check (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .init_done_i   (init_done_i),
      .rsp_in_valid_i(rsp_in_valid_i),
      .rsp_in_i      (rsp_in_i),
      .epochs_i      (epochs_i),
      .agents_i      (agents_i),
      .ack_wait_i    ({other_ack_wait_i, ack_wait}),
      .kind_i        (kind_i),
      .fwd_todo_i    (fwd_todo_i),
      .mask_todo_i   (mask_todo_i),
      .fwd_valid_i   (fwd_valid_i),
      .fwd_agent_i   (fwd_agent_i),
      .pending_i     (pending_i),
      .lane_o        (lane),
      .lane_ack_o    (lane_ack),
      .lane_ok_o     (lane_ok),
      .lane_drop_o   (lane_drop),
      .lane_trk_o    (lane_trk)
  );

  always_comb begin
    comp_ack_d = 1'b0;
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      if (lane_ack[l] && lane[l].htag.idx == '0) begin
        comp_ack_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      comp_ack_q <= 1'b0;
    end else begin
      comp_ack_q <= comp_ack_d;
    end
  end

  // Grants come only for requests, and the timeout service, the release and the writeback
  // buffer within Grant cycles. A snoop that is done stays done, writeback data arrives only
  // with a writeback buffer entry reserved, and DAT out is done only after it was sent. The
  // contracts of the entry's own assertions hold.
  always_comb begin
    if (rst_ni) begin
      assume (!svc_load_i || svc_req);
      assume (!rel_load_i || rel_req);
      assume (!(svc_req && !svc_load_i && svc_pend_q == CntW'(Grant - 1)));
      assume (!(rel_req && !rel_load_i && rel_pend_q == CntW'(Grant - 1)));
      assume (!(rsv_req && !rsv_load_i && rsv_pend_q == CntW'(Grant - 1)));
      assume (!(u_entry.rsv_sel_q && !rsv_fire_i && fire_pend_q == CntW'(Grant - 1)));
      assume (!(snp_done_q && u_entry.phase_q == PhActive && !snp_done_i));
      assume (!wb_data_i || u_entry.rsv_q);
      assume (!dout_done_i || dout_sent_q);
      assume (!rsp_load_i || rsp_req);
      assume (!dout_load_i || dout_req);
      assume (!rsv_load_i || rsv_req);
      assume (!cancel_load_i || cancel_req);
      assume (!qry_load_i || qry_req);
      assume (!rpl_load_i || rpl_req || rebuild_req);
      assume (!rsv_fire_i || u_entry.rsv_sel_q);
      assume (!alloc_hit_i || free);
      assume (!(alloc_hit_i && alloc_kind_i == ALLOC_RCV));
      assume (!(alloc_hit_i && alloc_kind_i != ALLOC_ERROR && alloc_req_i.op > REQ_PUTX));
      assume (!(u_entry.binv_hit && !free));
      assume (!(alloc_hit_i && u_entry.binv_hit));
      assume (!(u_entry.binv_hit && res_i.binv_poison && res_i.binv_owner_valid));
      assume (!(u_entry.res_hit && u_entry.phase_q != PhInPipe &&
                !(u_entry.phase_q == PhWaitVictim && parked)));
      assume (!(u_entry.res_hit && parked && res_i.outcome != RES_WAIT_VICTIM));
      assume (!(issue_hit_i && u_entry.phase_q != PhEntrance &&
                u_entry.phase_q != PhRplReady &&
                !(u_entry.phase_q == PhWaitVictim && parked)));
      assume (!(dout_done_i && !u_entry.sent_q));
      assume (!(late_race_i && u_entry.phase_q != PhEntrance && u_entry.phase_q != PhRplReady));
      assume (!(late_race_i && (u_entry.rpl_sel_q || rpl_load_i)));
      assume (!(late_binv_i && !(u_entry.phase_q == PhActive && u_entry.binv_q)));
    end
  end

  // PROGRESS
  // An answer wait ends within five ticks and a grant, a release within a grant, and a tracker
  // that entered an answer wait retires within the sum.
  logic [CntW-1:0] wait_cycles_q;
  logic [CntW-1:0] release_cycles_q;
  logic [CntW-1:0] retire_cycles_q;
  logic            waited_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q    <= '0;
      release_cycles_q <= '0;
      retire_cycles_q  <= '0;
      waited_q         <= 1'b0;
    end else begin
      wait_cycles_q    <= u_entry.u_progress.running ? wait_cycles_q + 1'b1 : '0;
      release_cycles_q <= (u_entry.phase_q == PhRelease) ? release_cycles_q + 1'b1 : '0;
      waited_q         <= !free && (waited_q || u_entry.u_progress.running);
      retire_cycles_q  <= (!free && (waited_q || u_entry.u_progress.running)) ?
          retire_cycles_q + 1'b1 : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_wait_bound : assert (32'(wait_cycles_q) <= WaitBound);
      a_release_present : assert (u_entry.rel_sel_q == rel_present_q);
      a_release_bound : assert (32'(release_cycles_q) <= ReleaseBound);
      a_retire_bound : assert (32'(retire_cycles_q) <= WaitBound + ReleaseBound);
      c_wait_at_bound : cover (32'(wait_cycles_q) == WaitBound);
      c_retire_at_bound : cover (32'(retire_cycles_q) == WaitBound + ReleaseBound);
      c_ack_taken : cover (comp_ack_q);
    end
  end

endmodule
