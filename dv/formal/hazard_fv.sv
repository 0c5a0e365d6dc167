// Proof harness of ingress: class FIFOs, hazard CAM, wait queue, allocation and hand-off, with the
// tracker table, the pipeline and the RAS queue left free within their rules.
module wf_hazard_fv
  import wf_pkg::*;
  import wf_cfg_pkg::*;
#(
    // Lines take four values, so that every slot and waiter can meet any other. The lines are
    // only compared, so their values matter no further.
    localparam int unsigned NumLines = 4,
    localparam type line_sel_t = logic [$clog2(NumLines)-1:0]
) (
    input logic                                  clk_i,
    input logic                                  rst_ni,
    input agent_mask_t                           failed_mask_i,
    input logic                                  req_valid_i,
    input req_op_e                               req_op_i,
    input slice_id_t                             req_slice_i,
    input line_sel_t                             req_line_i,
    input trk_mask_t                             gen_free_i,
    input logic                                  hoff_free_i,
    input logic        [ NumRcvTrk-1:0]          rcv_free_i,
    input logic                                  rcv_req_valid_i,
    input line_sel_t                             rcv_req_line_i,
    input logic                                  new_op_ready_i,
    input logic                                  res_valid_i,
    input sf_result_t                            res_free_i,
    input line_sel_t                             res_binv_line_i,
    input set_t                                  held_set_i,
    input logic                                  rel_valid_i,
    input home_idx_t                             rel_idx_i,
    input logic        [NumHomeIdx-1:0]          rel_fast_i,
    input logic        [           1:0]          move_valid_i,
    input trk_t        [           1:0]          move_trk_i,
    input logic        [           1:0][CwW-1:0] move_cw_i
);

  localparam slice_id_t SliceId = '0;

  // LINES
  // Lines are driven from a narrow free value, so that the solvers see constant upper bits.
  req_flit_t   req_i;
  local_addr_t rcv_req_addr_i;
  sf_result_t  res_i;

  always_comb begin
    req_i           = '0;
    req_i.op        = req_op_i;
    req_i.addr      = local_line(local_addr_t'(req_line_i), req_slice_i);
    rcv_req_addr_i  = local_addr_t'(rcv_req_line_i);
    res_i           = res_free_i;
    res_i.binv_addr = local_addr_t'(res_binv_line_i);
  end

  logic        [NumReqClasses-1:0] crd_rtn;
  logic                            rcv_req_ready;
  logic                            alloc_valid;
  alloc_kind_e                     alloc_kind;
  trk_t                            alloc_trk;
  req_flit_t                       alloc_req;
  set_t                            alloc_set;
  way_t                            alloc_way;
  logic                            alloc_way_valid;
  logic                            alloc_reuse;
  logic                            new_op_valid;
  sf_op_t                          new_op;
  way_mask_t                       held_ways;
  logic        [   NumHomeIdx-1:0] holder_waiter;
  logic                            err_valid;
  err_evt_t                        err;

  wf_req_ingress u_ingress (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .slice_id_i       (SliceId),
      .init_done_i      (1'b1),
      .failed_mask_i    (failed_mask_i),
      .req_valid_i      (req_valid_i),
      .req_i            (req_i),
      .req_crd_rtn_o    (crd_rtn),
      .gen_free_i       (gen_free_i),
      .gen_any_i        (gen_free_i != '0),
      .hoff_free_i      (hoff_free_i),
      .rcv_free_i       (rcv_free_i),
      .rcv_req_valid_i  (rcv_req_valid_i),
      .rcv_req_addr_i   (rcv_req_addr_i),
      .rcv_req_ready_o  (rcv_req_ready),
      .alloc_valid_o    (alloc_valid),
      .alloc_kind_o     (alloc_kind),
      .alloc_trk_o      (alloc_trk),
      .alloc_req_o      (alloc_req),
      .alloc_set_o      (alloc_set),
      .alloc_way_o      (alloc_way),
      .alloc_way_valid_o(alloc_way_valid),
      .alloc_reuse_o    (alloc_reuse),
      .new_op_valid_o   (new_op_valid),
      .new_op_o         (new_op),
      .new_op_ready_i   (new_op_ready_i),
      .res_valid_i      (res_valid_i),
      .res_i            (res_i),
      .held_set_i       (held_set_i),
      .held_ways_o      (held_ways),
      .rel_valid_i      (rel_valid_i),
      .rel_idx_i        (rel_idx_i),
      .rel_sel_i        (rel_valid_i ? (NumHomeIdx'(1) << rel_idx_i) : '0),
      .rel_fast_i       (rel_fast_i),
      .holder_waiter_o  (holder_waiter),
      .move_valid_i     (move_valid_i),
      .move_trk_i       (move_trk_i),
      .move_cw_i        (move_cw_i),
      .err_valid_o      (err_valid),
      .err_o            (err)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // CAM STATE
  logic        [NumHomeIdx-1:0]          valid;
  logic        [NumHomeIdx-1:0]          cleared;
  logic        [NumHomeIdx-1:0]          released;
  logic        [NumHomeIdx-1:0]          binv;
  logic        [NumHomeIdx-1:0]          way_valid;
  logic        [NumHomeIdx-1:0]          waiter;
  local_addr_t [NumHomeIdx-1:0]          line;
  logic        [           1:0]          move_pend;
  trk_t        [           1:0]          move_pend_trk;
  logic        [           1:0][CwW-1:0] move_pend_cw;

  assign valid         = u_ingress.u_hazard_cam.valid_q;
  assign cleared       = u_ingress.u_hazard_cam.cleared;
  assign released      = u_ingress.u_hazard_cam.released;
  assign binv          = u_ingress.u_hazard_cam.binv_q;
  assign way_valid     = u_ingress.u_hazard_cam.way_valid_q;
  assign waiter        = u_ingress.u_hazard_cam.waiter_q;
  assign line          = u_ingress.u_hazard_cam.line_q;
  assign move_pend     = u_ingress.u_hazard_cam.move_pend_q;
  assign move_pend_trk = u_ingress.u_hazard_cam.move_trk_q;
  assign move_pend_cw  = u_ingress.u_hazard_cam.move_cw_q;

  function automatic home_idx_t cw_home(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  // Lines held by a waiter that already has its line.
  logic [WaitDepth-1:0] wq_holding;
  req_flit_t [WaitDepth-1:0] wq_req;

  assign wq_holding = u_ingress.u_wait_queue.holding_o;
  assign wq_req     = u_ingress.u_wait_queue.req_q;

  // ENVIRONMENT
  // The agents keep to their credits, and the tracker table frees only trackers whose slot is
  // empty or leaving. A release names a slot that holds a line and has no move pending. It
  // hands off only when waiters are flagged and no other slot holds the line. A victim raced by
  // a request that stays is released without hand-off even with waiters flagged. A move takes a
  // request slot to an empty completion-wait slot. A victim is a line of the filter whose way
  // is not held, so it is never the line of a slot with a way, of a victim, of a waiter that
  // holds its line or of a slot being released, whose line is held with its way or is not in
  // the filter.
  // The recovery queue keeps its head line until ingress takes it.
  logic      rcv_wait_q;
  line_sel_t rcv_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcv_wait_q <= 1'b0;
      rcv_addr_q <= '0;
    end else begin
      rcv_wait_q <= rcv_req_valid_i && !rcv_req_ready;
      rcv_addr_q <= rcv_req_line_i;
    end
  end

  always_comb begin
    if (rst_ni && rcv_wait_q) begin
      assume (rcv_req_valid_i && rcv_req_line_i == rcv_addr_q);
    end
  end

  always_comb begin
    if (rst_ni) begin
      assume (!(req_valid_i && req_i.op != REQ_PUTX && u_ingress.fifo_full[CLASS_READ]));
      assume (!(req_valid_i && req_i.op == REQ_PUTX && u_ingress.fifo_full[CLASS_WB]));

      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (gen_free_i[t]) begin
          assume (t < NumGenTrk && (!valid[t] || cleared[t]));
        end
      end
      if (hoff_free_i) begin
        assume (!valid[HoffTrkBase] || cleared[HoffTrkBase]);
      end
      for (int unsigned k = 0; k < NumRcvTrk; k++) begin
        if (rcv_free_i[k]) begin
          assume (!valid[RcvTrkBase+k] || cleared[RcvTrkBase+k]);
        end
      end

      for (int unsigned s = 0; s < NumHomeIdx; s++) begin
        logic shared;
        logic shared_request;
        shared = 1'b0;
        shared_request = 1'b0;
        for (int unsigned t = 0; t < NumHomeIdx; t++) begin
          if (t != s && valid[t] && !released[t] && line[t] == line[s]) begin
            shared = 1'b1;
            shared_request = shared_request || !binv[t];
          end
        end
        if (rel_fast_i[s]) begin
          assume (valid[s] && (!waiter[s] || (binv[s] && shared_request)));
        end
        if (rel_valid_i && rel_idx_i == home_idx_t'(s)) begin
          assume (valid[s] && waiter[s] && !shared && !rel_fast_i[s]);
        end
        for (int unsigned k = 0; k < 2; k++) begin
          if ((move_pend[k] && home_idx_t'(move_pend_trk[k]) == home_idx_t'(s)) ||
              (move_valid_i[k] && home_idx_t'(move_trk_i[k]) == home_idx_t'(s))) begin
            assume (!rel_fast_i[s] && !(rel_valid_i && rel_idx_i == home_idx_t'(s)));
          end
        end
      end
      assume (32'(rel_idx_i) < NumHomeIdx || !rel_valid_i);

      for (int unsigned k = 0; k < 2; k++) begin
        if (move_valid_i[k]) begin
          assume (valid[move_trk_i[k]] && !binv[move_trk_i[k]] && !valid[cw_home(move_cw_i[k])]);
          assume (32'(move_cw_i[k]) < NumCw);
          for (int unsigned j = 0; j < 2; j++) begin
            assume (!(move_pend[j] && (move_pend_trk[j] == move_trk_i[k] ||
                                       move_pend_cw[j] == move_cw_i[k])));
          end
        end
      end
      if (move_valid_i == 2'b11) begin
        assume (move_trk_i[0] != move_trk_i[1] && move_cw_i[0] != move_cw_i[1]);
      end

      if (res_valid_i && res_i.binv_valid) begin
        assume (32'(res_i.binv_trk) < NumGenTrk ||
                (32'(res_i.binv_trk) >= BinvTrkBase && 32'(res_i.binv_trk) < RcvTrkBase));
        assume (!gen_free_i[res_i.binv_trk]);
        assume (!valid[res_i.binv_trk] || cleared[res_i.binv_trk]);
        for (int unsigned s = 0; s < NumHomeIdx; s++) begin
          if (valid[s] && (binv[s] || way_valid[s] || released[s])) begin
            assume (line[s] != res_i.binv_addr);
          end
        end
        for (int unsigned w = 0; w < WaitDepth; w++) begin
          if (wq_holding[w]) begin
            assume (line_local(wq_req[w].addr) != res_i.binv_addr);
          end
        end
      end
    end
  end

  // HARNESS INVARIANTS
  // A recovery turn starts only on a line that the queue offers and ingress has not taken.
  local_addr_t rcv_lookup;

  assign rcv_lookup = u_ingress.lookup_q[CLASS_WB];

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_rcv_turn_line :
      assert (!u_ingress.rcv_turn_q || (rcv_wait_q && rcv_lookup == local_addr_t'(rcv_addr_q)));
    end
  end

  // REACH
  // Covers that show how far a run gets: a full wait queue, a hand-off on release, a waiter
  // that takes its line without a tracker, and a full queue whose every waiter is queued
  // behind a flagged slot.
  logic all_behind_flagged;

  always_comb begin
    all_behind_flagged = u_ingress.wq_full;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      logic flagged;
      flagged = 1'b0;
      for (int unsigned s = 0; s < NumHomeIdx; s++) begin
        if (valid[s] && waiter[s] && line[s] == line_local(wq_req[w].addr)) begin
          flagged = 1'b1;
        end
      end
      all_behind_flagged = all_behind_flagged && flagged && !wq_holding[w];
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_queue_full : cover (u_ingress.wq_full);
      c_handoff : cover (u_ingress.rel_take);
      c_waiter_holds : cover (u_ingress.wq_hold);
      c_holder_takes : cover (u_ingress.hold_take);
      c_full_behind_flagged : cover (all_behind_flagged);
      c_full_handoff : cover (u_ingress.wq_full && u_ingress.rel_take);
    end
  end

endmodule
