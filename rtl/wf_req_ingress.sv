// Request ingress: class FIFOs with credit return, hazard CAM, wait queue, tracker allocation and hand-off.
`include "wf_assert.svh"

module wf_req_ingress
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    input  slice_id_t                                slice_id_i,
    input  logic                                     init_done_i,
    input  agent_mask_t                              failed_mask_i,
    // REQ channel
    input  logic                                     req_valid_i,
    input  req_flit_t                                req_i,
    output logic        [NumReqClasses-1:0]          req_crd_rtn_o,
    // tracker allocation
    input  trk_mask_t                                gen_free_i,
    input  logic                                     gen_any_i,          // gen_free_i is not empty
    input  logic                                     hoff_free_i,
    input  logic        [    NumRcvTrk-1:0]          rcv_free_i,
    // recovery requests from the RAS unit
    input  logic                                     rcv_req_valid_i,
    input  local_addr_t                              rcv_req_addr_i,
    output logic                                     rcv_req_ready_o,
    output logic                                     alloc_valid_o,
    output alloc_kind_e                              alloc_kind_o,
    output trk_t                                     alloc_trk_o,
    output req_flit_t                                alloc_req_o,
    output set_t                                     alloc_set_o,
    output way_t                                     alloc_way_o,
    output logic                                     alloc_way_valid_o,
    output logic                                     alloc_reuse_o,
    // op register to the pipeline
    output logic                                     new_op_valid_o,
    output sf_op_t                                   new_op_o,
    input  logic                                     new_op_ready_i,
    // lookup results and held ways
    input  logic                                     res_valid_i,
    input  sf_result_t                               res_i,
    input  set_t                                     held_set_i,
    output way_mask_t                                held_ways_o,
    // releases and moves
    input  logic                                     rel_valid_i,
    input  home_idx_t                                rel_idx_i,
    input  logic        [   NumHomeIdx-1:0]          rel_sel_i,          // rel_idx_i, one-hot
    input  logic        [   NumHomeIdx-1:0]          rel_fast_i,
    output logic        [   NumHomeIdx-1:0]          holder_waiter_o,
    input  logic        [              1:0]          move_valid_i,
    input  trk_t        [              1:0]          move_trk_i,
    input  logic        [              1:0][CwW-1:0] move_cw_i,
    // errors
    output logic                                     err_valid_o,
    output err_evt_t                                 err_o
);

  localparam int unsigned MaxCredits = (ReqReadCredits > ReqWbCredits) ? ReqReadCredits : ReqWbCredits;
  localparam int unsigned CrdW = $clog2(MaxCredits + 1);
  localparam int unsigned WqIdxW = $clog2(WaitDepth);
  localparam int unsigned ClassW = 1;
  localparam int unsigned CamLookups = NumReqClasses;
  localparam int unsigned RcvPort = int'(CLASS_WB);  // CAM lookup port lent to the recovery line

  // PRIORITY HELPERS
  function automatic trk_mask_t trk_lowest(trk_mask_t value);
    trk_mask_t acc;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return value & ~(acc << 1);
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

  function automatic logic [WaitDepth-1:0] wq_lowest(logic [WaitDepth-1:0] value);
    logic [WaitDepth-1:0] acc;
    acc = value;
    for (int unsigned shift = 1; shift < WaitDepth; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return value & ~(acc << 1);
  endfunction

  function automatic logic [WaitDepth-1:0] wq_prefix(logic [WaitDepth-1:0] value);
    logic [WaitDepth-1:0] acc;
    acc = value;
    for (int unsigned shift = 1; shift < WaitDepth; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  function automatic logic [WqIdxW-1:0] wq_encode(logic [WaitDepth-1:0] onehot);
    logic [WqIdxW-1:0] idx;
    idx = '0;
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      if (onehot[i]) begin
        idx = idx | WqIdxW'(i);
      end
    end
    return idx;
  endfunction

  // CLASS FIFOS
  logic [NumReqClasses-1:0] fifo_push;
  logic [NumReqClasses-1:0] fifo_pop;
  logic [NumReqClasses-1:0] head_valid;
  req_flit_t [NumReqClasses-1:0] head;
  logic [NumReqClasses-1:0] fifo_full;
  local_addr_t [NumReqClasses-1:0] head_line_next;

  assign fifo_push[CLASS_READ] = req_valid_i && req_i.op != REQ_PUTX;
  assign fifo_push[CLASS_WB]   = req_valid_i && req_i.op == REQ_PUTX;

  wf_req_fifo #(
      .Depth(ReqReadCredits)
  ) u_read_fifo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (fifo_push[CLASS_READ]),
      .push_data_i     (req_i),
      .pop_i           (fifo_pop[CLASS_READ]),
      .valid_o         (head_valid[CLASS_READ]),
      .head_o          (head[CLASS_READ]),
      .head_line_next_o(head_line_next[CLASS_READ]),
      .full_o          (fifo_full[CLASS_READ])
  );

  wf_req_fifo #(
      .Depth(ReqWbCredits)
  ) u_wb_fifo (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .push_i          (fifo_push[CLASS_WB]),
      .push_data_i     (req_i),
      .pop_i           (fifo_pop[CLASS_WB]),
      .valid_o         (head_valid[CLASS_WB]),
      .head_o          (head[CLASS_WB]),
      .head_line_next_o(head_line_next[CLASS_WB]),
      .full_o          (fifo_full[CLASS_WB])
  );

  // CREDIT RETURN
  // Each class owes its full depth after reset and returns it one credit per cycle once the
  // filter is initialized, then one credit per entry popped.
  logic [NumReqClasses-1:0][CrdW-1:0] owed_q;
  logic [NumReqClasses-1:0] crd_rtn;

  always_comb begin
    for (int unsigned c = 0; c < NumReqClasses; c++) begin
      crd_rtn[c] = init_done_i && owed_q[c] != '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q[CLASS_READ] <= CrdW'(ReqReadCredits);
      owed_q[CLASS_WB]   <= CrdW'(ReqWbCredits);
    end else begin
      for (int unsigned c = 0; c < NumReqClasses; c++) begin
        owed_q[c] <= owed_q[c] - CrdW'(crd_rtn[c]) + CrdW'(fifo_pop[c]);
      end
    end
  end

  assign req_crd_rtn_o = crd_rtn;

  // RECOVERY TURN
  // A line from the RAS queue is looked up in the cycle after it is seen with a free recovery
  // tracker, on the CAM port of the WB class. Turns alternate with request cycles, so neither
  // waits long for the other.
  logic rcv_turn_d;
  logic rcv_turn_q;
  logic rcv_cycle;
  logic rcv_held;
  logic rcv_admit;
  logic rcv_drop;

  assign rcv_turn_d = init_done_i && rcv_req_valid_i && (|rcv_free_i) && !rcv_turn_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcv_turn_q <= 1'b0;
    end else begin
      rcv_turn_q <= rcv_turn_d;
    end
  end

  // LOOKUP LINES
  // The CAM and wait-queue compares read copies of the head lines, loaded a cycle ahead, so
  // that they start at a flop of their own. The shared port's copy takes the recovery line for
  // a turn, which cannot change in between, because the RAS queue holds a line that is not
  // taken. The copies are kept, because synthesis joins equal registers.
  (* keep *) local_addr_t [CamLookups-1:0] lookup_q;

  always_ff @(posedge clk_i) begin
    for (int unsigned c = 0; c < CamLookups; c++) begin
      lookup_q[c] <= head_line_next[c];
    end
    if (rcv_turn_d) begin
      lookup_q[RcvPort] <= rcv_req_addr_i;
    end
  end

  // HAZARD CAM AND WAIT QUEUE
  local_addr_t [CamLookups-1:0] head_line;
  local_addr_t [CamLookups-1:0] lookup_line;
  local_addr_t alloc_line;
  logic [CamLookups-1:0] cam_rel_hit;
  logic [1:0] cam_move;
  trk_t [1:0] cam_move_trk;
  logic [1:0][CwW-1:0] cam_move_cw;
  logic [WaitDepth-1:0] wq_rel_same;
  trk_mask_t alloc_slot;
  logic alloc_spec;
  logic [CamLookups-1:0][NumHomeIdx-1:0] cam_match;
  local_addr_t rel_line;
  set_t rel_set;
  way_t rel_way;
  logic rel_way_valid;
  way_mask_t cam_held_ways;
  logic [NumHomeIdx-1:0] waiter_set;

  logic [WaitDepth-1:0] wq_valid;
  logic [WaitDepth-1:0] wq_holding;
  req_flit_t [WaitDepth-1:0] wq_req;
  set_t [WaitDepth-1:0] wq_set;
  way_t [WaitDepth-1:0] wq_way;
  logic [WaitDepth-1:0] wq_way_valid;
  logic wq_full;
  logic wq_push;
  logic wq_remove;
  logic [WaitDepth-1:0] wq_remove_sel;
  logic wq_hold;

  always_comb begin
    for (int unsigned c = 0; c < CamLookups; c++) begin
      head_line[c]   = line_local(head[c].addr);
      lookup_line[c] = lookup_q[c];
    end
  end

  wf_hazard_cam u_hazard_cam (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (alloc_valid_o),
      .alloc_kind_i     (alloc_kind_o),
      .alloc_trk_i      (alloc_trk_o),
      .alloc_slot_i     (alloc_slot),
      .alloc_spec_i     (alloc_spec),
      .alloc_line_i     (alloc_line),
      .alloc_set_i      (alloc_set_o),
      .alloc_way_i      (alloc_way_o),
      .alloc_way_valid_i(alloc_way_valid_o),
      .res_valid_i      (res_valid_i),
      .res_i            (res_i),
      .move_valid_i     (move_valid_i),
      .move_trk_i       (move_trk_i),
      .move_cw_i        (move_cw_i),
      .rel_fast_i       (rel_fast_i),
      .rel_valid_i      (rel_valid_i),
      .rel_idx_i        (rel_idx_i),
      .rel_sel_i        (rel_sel_i),
      .waiter_set_i     (waiter_set),
      .lookup_line_i    (lookup_line),
      .match_o          (cam_match),
      .rel_hit_o        (cam_rel_hit),
      .rel_line_o       (rel_line),
      .rel_set_o        (rel_set),
      .rel_way_o        (rel_way),
      .rel_way_valid_o  (rel_way_valid),
      .held_set_i       (held_set_i),
      .held_ways_o      (cam_held_ways),
      .holder_waiter_o  (holder_waiter_o),
      .move_o           (cam_move),
      .move_trk_o       (cam_move_trk),
      .move_cw_o        (cam_move_cw)
  );

  // ADMISSION CHECKS
  logic gen_any;
  trk_mask_t gen_onehot;
  trk_t gen_pick;
  logic any_holding;
  logic block_alloc;
  logic op_reg_free;
  logic [NumReqClasses-1:0] head_bad;
  logic [NumReqClasses-1:0] head_failed;
  logic [NumReqClasses-1:0] head_held;
  logic [NumReqClasses-1:0] head_ok;
  logic [NumReqClasses-1:0][WaitDepth-1:0] wq_hit;

  assign gen_any = gen_any_i;
  assign gen_onehot = trk_lowest(gen_free_i);
  assign gen_pick = trk_encode(gen_onehot);
  assign any_holding = |wq_holding;
  // Hand-offs and line-holding waiters come first, so a new allocation waits for any cycle
  // with a release on rel_valid_i even when no waiter turns out to match.
  assign block_alloc = rel_valid_i || any_holding;
  assign op_reg_free = !new_op_valid_o || new_op_ready_i;

  always_comb begin
    for (int unsigned c = 0; c < NumReqClasses; c++) begin
      for (int unsigned w = 0; w < WaitDepth; w++) begin
        wq_hit[c][w] = wq_valid[w] && line_local(wq_req[w].addr) == lookup_line[c];
      end
      // A request from a failed agent is refused, because no snoop of another request covers
      // it, and a PUTX so that no writeback wait starts on the agent.
      head_failed[c] = failed_mask_i[head[c].src];
      head_bad[c] = line_slice(head[c].addr) != slice_id_i || head[c].op > REQ_PUTX ||
          head_failed[c];
      head_held[c] = (|cam_match[c]) || (|wq_hit[c]);
      if (!head_valid[c] || rcv_turn_q) begin
        head_ok[c] = 1'b0;
      end else if (head_bad[c]) begin
        head_ok[c] = gen_any && !block_alloc;
      end else if (head_held[c]) begin
        head_ok[c] = !wq_full;
      end else begin
        head_ok[c] = gen_any && !block_alloc && op_reg_free;
      end
    end
  end

  // CLASS ARBITER
  logic admit;
  logic [NumReqClasses-1:0] class_gnt;
  logic [ClassW-1:0] class_sel;
  logic admit_bad;
  logic admit_held;
  logic admit_new;
  req_flit_t admit_req;

  wf_rr_arb #(
      .N(NumReqClasses)
  ) u_class_arb (
      .clk_i    (clk_i),
      .rst_ni   (rst_ni),
      .req_i    (head_ok),
      .advance_i(admit),
      .valid_o  (admit),
      .gnt_o    (class_gnt),
      .idx_o    (class_sel)
  );

  assign fifo_pop = class_gnt;
  assign admit_req = head[class_sel];
  assign admit_bad = admit && head_bad[class_sel];
  assign admit_held = admit && !head_bad[class_sel] && head_held[class_sel];
  assign admit_new = admit && !head_bad[class_sel] && !head_held[class_sel];
  assign waiter_set = admit_held ? cam_match[class_sel] : '0;
  assign wq_push = admit_held;

  // PUSHED CLASS
  // Only a held head is pushed, so the holder mask of the tail waiter is taken from the held
  // heads and the arbiter's order alone. The grant itself waits for the free trackers, which
  // come late from the tracker table.
  logic [NumReqClasses-1:0] held_ok;
  logic [NumReqClasses-1:0] push_class;
  logic wb_first_q;  // the arbiter takes the WB head first when both request

  always_comb begin
    for (int unsigned c = 0; c < NumReqClasses; c++) begin
      held_ok[c] = head_valid[c] && !rcv_turn_q && !head_bad[c] && head_held[c];
    end
    push_class = held_ok;
    if (held_ok == '1) begin
      push_class[CLASS_READ] = !wb_first_q;
      push_class[CLASS_WB]   = wb_first_q;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_first_q <= 1'b0;
    end else if (admit) begin
      wb_first_q <= class_gnt[CLASS_READ];
    end
  end

  // RECOVERY ADMISSION
  // A recovery line held by anyone is dropped, because its holder's own lookup recovers it or
  // its holder's retirement wakes the request that posted it.
  trk_mask_t rcv_slot;
  trk_t rcv_pick;
  req_flit_t rcv_req;

  assign rcv_cycle = rcv_turn_q && rcv_req_valid_i && (|rcv_free_i) && !block_alloc;
  assign rcv_held = (|cam_match[RcvPort]) || (|wq_hit[RcvPort]);
  assign rcv_admit = rcv_cycle && !rcv_held && op_reg_free;
  assign rcv_drop = rcv_cycle && rcv_held;
  assign rcv_req_ready_o = rcv_admit || rcv_drop;

  always_comb begin
    rcv_pick = trk_t'(RcvTrkBase);
    for (int k = NumRcvTrk - 1; k >= 0; k--) begin
      if (rcv_free_i[k]) begin
        rcv_pick = trk_t'(RcvTrkBase + k);
      end
    end
  end

  assign rcv_slot = trk_mask_t'(1) << rcv_pick;

  always_comb begin
    rcv_req      = '0;
    rcv_req.op   = REQ_RCV;
    rcv_req.addr = local_line(rcv_req_addr_i, slice_id_i);
  end

  // HAND-OFF ON RELEASE
  logic [WaitDepth-1:0] rel_match;
  logic [WaitDepth-1:0] rel_onehot;
  logic rel_hit;
  logic rel_reuse;
  logic rel_take;

  always_comb begin
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      rel_match[w] = wq_valid[w] && !wq_holding[w] && wq_rel_same[w];
    end
  end

  assign rel_onehot = wq_lowest(rel_match);
  assign rel_hit = rel_valid_i && (|rel_match);
  assign rel_reuse = rel_idx_i < home_idx_t'(NumGenTrk);
  assign rel_take = rel_hit && (rel_reuse || gen_any || hoff_free_i);
  assign wq_hold = rel_hit && !rel_take;

  // LINE-HOLDING WAITER TAKES A TRACKER
  logic [WaitDepth-1:0] hold_onehot;
  logic hold_take;

  assign hold_onehot = wq_lowest(wq_holding);
  assign hold_take = !rel_valid_i && any_holding && (gen_any || hoff_free_i);

  assign wq_remove = rel_take || hold_take;
  assign wq_remove_sel = rel_valid_i ? rel_onehot : hold_onehot;

  // The entries that shift are found from the match masks themselves, which skips the pick of
  // the lowest entry.
  logic [WaitDepth-1:0] wq_remove_from;

  assign wq_remove_from = wq_prefix(rel_valid_i ? rel_match : wq_holding);

  // WAITER READS
  // The chosen waiters are read through their one-hot selects.
  req_flit_t rel_req;
  req_flit_t hold_req;
  set_t hold_set;
  way_t hold_way;
  logic hold_way_valid;

  always_comb begin
    rel_req        = '0;
    hold_req       = '0;
    hold_set       = '0;
    hold_way       = '0;
    hold_way_valid = 1'b0;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      rel_req        = rel_req | (wq_req[w] & {$bits(req_flit_t) {rel_onehot[w]}});
      hold_req       = hold_req | (wq_req[w] & {$bits(req_flit_t) {hold_onehot[w]}});
      hold_set       = hold_set | (wq_set[w] & {SetW{hold_onehot[w]}});
      hold_way       = hold_way | (wq_way[w] & {WayW{hold_onehot[w]}});
      hold_way_valid = hold_way_valid | (wq_way_valid[w] && hold_onehot[w]);
    end
  end

  wf_wait_queue u_wait_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .push_i           (wq_push),
      .push_req_i       (admit_req),
      .remove_i         (wq_remove),
      .remove_sel_i     (wq_remove_sel),
      .remove_from_i    (wq_remove_from),
      .hold_i           (wq_hold),
      .hold_sel_i       (rel_onehot),
      .hold_set_i       (rel_set),
      .hold_way_i       (rel_way),
      .hold_way_valid_i (rel_way_valid),
      .valid_o          (wq_valid),
      .holding_o        (wq_holding),
      .req_o            (wq_req),
      .set_o            (wq_set),
      .way_o            (wq_way),
      .way_valid_o      (wq_way_valid),
      .full_o           (wq_full),
      .slot_move_i      (cam_move),
      .slot_move_trk_i  (cam_move_trk),
      .slot_move_cw_i   (cam_move_cw),
      .slot_binv_i      (res_valid_i && res_i.binv_valid),
      .slot_binv_trk_i  (res_i.binv_trk),
      .slot_binv_line_i (res_i.binv_addr),
      .slot_alloc_i     (alloc_spec),
      .slot_alloc_sel_i (alloc_slot),
      .slot_alloc_rel_i (rel_valid_i),
      .slot_alloc_hold_i(!rel_valid_i && any_holding),
      .slot_alloc_line_i(line_local(hold_req.addr)),
      .push_slots_i     (cam_match),
      .push_lines_i     (head_line),
      .push_rel_same_i  (cam_rel_hit),
      .push_class_i     (push_class),
      .rel_sel_i        (rel_sel_i),
      .rel_same_o       (wq_rel_same)
  );

  // ALLOCATION
  // The source of every field is chosen by registered state: a release cycle can only hand
  // off, a holding waiter comes next, and admission last. Only alloc_valid_o waits for the
  // hand-off match. A hand-off on release gives the CAM the released line itself, which
  // equals the waiter's line.
  trk_t handoff_trk;
  trk_mask_t handoff_slot;

  assign handoff_trk  = gen_any ? gen_pick : trk_t'(HoffTrkBase);
  assign handoff_slot = gen_any ? gen_onehot : trk_mask_t'(1) << HoffTrkBase;
  assign alloc_line   = rel_valid_i ? rel_line : line_local(alloc_req_o.addr);

  always_comb begin
    alloc_kind_o  = ALLOC_HANDOFF;
    alloc_reuse_o = 1'b0;
    if (rel_valid_i) begin
      alloc_valid_o     = rel_take;
      alloc_trk_o       = rel_reuse ? trk_t'(rel_idx_i) : handoff_trk;
      alloc_slot        = rel_reuse ? trk_mask_t'(1) << rel_idx_i : handoff_slot;
      alloc_spec        = rel_reuse || gen_any || hoff_free_i;
      alloc_req_o       = rel_req;
      alloc_set_o       = rel_set;
      alloc_way_o       = rel_way;
      alloc_way_valid_o = rel_way_valid;
      alloc_reuse_o     = rel_reuse;
    end else if (any_holding) begin
      alloc_valid_o     = hold_take;
      alloc_trk_o       = handoff_trk;
      alloc_slot        = handoff_slot;
      alloc_spec        = gen_any || hoff_free_i;
      alloc_req_o       = hold_req;
      alloc_set_o       = hold_set;
      alloc_way_o       = hold_way;
      alloc_way_valid_o = hold_way_valid;
    end else if (rcv_turn_q) begin
      alloc_valid_o     = rcv_admit;
      alloc_kind_o      = ALLOC_RCV;
      alloc_trk_o       = rcv_pick;
      alloc_slot        = rcv_slot;
      alloc_spec        = rcv_cycle;
      alloc_req_o       = rcv_req;
      alloc_set_o       = local_set(rcv_req_addr_i);
      alloc_way_o       = '0;
      alloc_way_valid_o = 1'b0;
    end else begin
      alloc_valid_o     = admit_new || admit_bad;
      alloc_kind_o      = admit_bad ? ALLOC_ERROR : ALLOC_NEW;
      alloc_trk_o       = gen_pick;
      alloc_slot        = gen_onehot;
      alloc_spec        = gen_any;
      alloc_req_o       = admit_req;
      alloc_set_o       = local_set(line_local(admit_req.addr));
      alloc_way_o       = '0;
      alloc_way_valid_o = 1'b0;
    end
  end

  // OP REGISTER
  logic   new_op_valid_q;
  sf_op_t new_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      new_op_valid_q <= 1'b0;
    end else if (admit_new || rcv_admit) begin
      new_op_valid_q <= 1'b1;
    end else if (new_op_ready_i) begin
      new_op_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (admit_new || rcv_admit) begin
      new_op_q      <= '0;
      new_op_q.kind <= OP_REQ;
      if (rcv_turn_q) begin
        new_op_q.trk  <= rcv_pick;
        new_op_q.op   <= REQ_RCV;
        new_op_q.addr <= rcv_req_addr_i;
      end else begin
        new_op_q.trk   <= gen_pick;
        new_op_q.op    <= admit_req.op;
        new_op_q.agent <= admit_req.src;
        new_op_q.txn   <= admit_req.txn;
        new_op_q.addr  <= line_local(admit_req.addr);
      end
    end
  end

  assign new_op_valid_o = new_op_valid_q;
  assign new_op_o = new_op_q;

  // HELD WAYS
  always_comb begin
    held_ways_o = cam_held_ways;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      if (wq_holding[w] && wq_way_valid[w] && wq_set[w] == held_set_i) begin
        held_ways_o[wq_way[w]] = 1'b1;
      end
    end
  end

  // ERROR EVENT
  logic err_valid_q;
  err_evt_t err_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= admit_bad;
    end
  end

  // The syndrome holds the opcode in [2:0], a slice mismatch in bit 3 and a failed requester
  // in bit 4.
  always_ff @(posedge clk_i) begin
    if (admit_bad) begin
      err_q <= '0;
      err_q.cls <= ERR_REQ;
      err_q.syndrome <= {
        3'b0, head_failed[class_sel], line_slice(admit_req.addr) != slice_id_i, 3'(admit_req.op)
      };
      err_q.addr <= admit_req.addr;
      err_q.agent <= admit_req.src;
      err_q.idx <= home_idx_t'(gen_pick);
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic [WaitDepth-1:0] rel_match_line;
  logic [WaitDepth-1:0] older_same_line;
  logic [WqIdxW-1:0] wq_remove_idx;

  assign wq_remove_idx = wq_encode(wq_remove_sel);

  always_comb begin
    older_same_line = '0;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      older_same_line[w] = wq_valid[w] && WqIdxW'(w) < wq_remove_idx &&
          line_local(wq_req[w].addr) == line_local(wq_req[wq_remove_idx].addr);
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      rel_match_line[w] = wq_valid[w] && !wq_holding[w] && line_local(wq_req[w].addr) == rel_line;
    end
  end

  `WF_ASSERT_NEVER(a_rel_match_line, rel_valid_i && rel_match != rel_match_line)
  `WF_ASSERT_NEVER(a_push_alloc_line,
                   wq_push && !rel_valid_i && !any_holding && alloc_line != head_line[class_sel])
  `WF_ASSERT_NEVER(
      a_push_rel_same,
      rel_valid_i && wq_push && cam_rel_hit[class_sel] != (rel_line == head_line[class_sel]))
  `WF_ASSERT(a_one_alloc, $countones({rel_take, hold_take, admit_new, admit_bad, rcv_admit}) <= 1)
  `WF_ASSERT(a_one_admit, $countones(fifo_pop) <= 1)
  `WF_ASSERT_NEVER(
      a_alloc_not_free,
      alloc_valid_o && !alloc_reuse_o && alloc_kind_o != ALLOC_RCV && !gen_free_i[alloc_trk_o] && !(alloc_kind_o == ALLOC_HANDOFF && alloc_trk_o == trk_t'(HoffTrkBase) && hoff_free_i))
  `WF_ASSERT_NEVER(
      a_new_uses_general,
      alloc_valid_o && (alloc_kind_o == ALLOC_NEW || alloc_kind_o == ALLOC_ERROR) && alloc_trk_o >= trk_t'(NumGenTrk))
  `WF_ASSERT_NEVER(a_rcv_uses_rcv,
                   alloc_valid_o && alloc_kind_o == ALLOC_RCV && alloc_trk_o < trk_t'(RcvTrkBase))
  `WF_ASSERT_NEVER(a_failed_admitted, (admit_new || admit_held) && failed_mask_i[admit_req.src])
  `WF_ASSERT_NEVER(a_rcv_turn_admit, rcv_turn_q && fifo_pop != '0)
  `WF_ASSERT_NEVER(a_push_class, wq_push && push_class != class_gnt)
  `WF_ASSERT_NEVER(a_rcv_lookup,
                   rcv_turn_q && rcv_req_valid_i && lookup_q[RcvPort] != rcv_req_addr_i)
  `WF_ASSERT_NEVER(a_read_lookup,
                   head_valid[CLASS_READ] && lookup_q[CLASS_READ] != head_line[CLASS_READ])
  `WF_ASSERT_NEVER(a_wb_lookup,
                   !rcv_turn_q && head_valid[RcvPort] && lookup_q[RcvPort] != head_line[RcvPort])
  `WF_ASSERT_NEVER(a_rcv_ready_unseen, rcv_req_ready_o && !rcv_req_valid_i)
  `WF_ASSERT_NEVER(a_reuse_general, alloc_reuse_o && rel_idx_i >= home_idx_t'(NumGenTrk))
  `WF_ASSERT_NEVER(a_wq_order, wq_remove && (|older_same_line))
  `WF_ASSERT_NEVER(
      a_crd_owed,
      owed_q[CLASS_READ] > CrdW'(ReqReadCredits) || owed_q[CLASS_WB] > CrdW'(ReqWbCredits))
  `WF_ASSERT_NEVER(a_req_before_init, req_valid_i && !init_done_i)
`ifndef FORMAL
  `WF_ASSERT(a_new_op_stable, new_op_valid_o && !new_op_ready_i |=> new_op_valid_o && $stable
                              (new_op_o))
`endif
  `WF_ASSERT_NEVER(a_new_op_overwrite,
                   (admit_new || rcv_admit) && new_op_valid_o && !new_op_ready_i)
  `WF_ASSERT_NEVER(a_fifo_overflow, (fifo_push & fifo_full & ~fifo_pop) != '0)

  // WAITERS AND HOLDERS
  // A waiter that holds its line shares it with no CAM slot and no other waiter. A waiter that
  // does not is queued behind a slot of its line whose waiter flag is set, or behind an older
  // waiter that holds the line, so a release always hands the line on. Only a victim slot may
  // hold a waiter's line without the flag. The line masks of the waiters follow the CAM. These
  // checks read the CAM and the queue through the hierarchy.
  logic holder_shared;
  logic waiter_stranded;
  logic waiter_mask_wrong;
  logic waiter_unflagged;

  always_comb begin
    holder_shared     = 1'b0;
    waiter_stranded   = 1'b0;
    waiter_mask_wrong = 1'b0;
    waiter_unflagged  = 1'b0;
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      logic behind;
      behind = 1'b0;
      for (int unsigned s = 0; s < NumHomeIdx; s++) begin
        if (wq_valid[w] && u_hazard_cam.valid_q[s] &&
            u_wait_queue.slots_q[w][s] != (u_hazard_cam.line_q[s] == line_local(
                wq_req[w].addr
            ))) begin
          waiter_mask_wrong = 1'b1;
        end
        if (u_hazard_cam.valid_q[s] && u_hazard_cam.line_q[s] == line_local(wq_req[w].addr)) begin
          if (wq_holding[w]) begin
            holder_shared = 1'b1;
          end
          if (u_hazard_cam.waiter_q[s]) begin
            behind = 1'b1;
          end else if (wq_valid[w] && !wq_holding[w] && !u_hazard_cam.binv_q[s]) begin
            waiter_unflagged = 1'b1;
          end
        end
      end
      for (int unsigned v = 0; v < WaitDepth; v++) begin
        if (v != w && wq_holding[v] && line_local(
                wq_req[v].addr
            ) == line_local(
                wq_req[w].addr
            )) begin
          if (wq_holding[w]) begin
            holder_shared = 1'b1;
          end
          if (v < w) begin
            behind = 1'b1;
          end
        end
      end
      if (wq_valid[w] && !wq_holding[w] && !behind) begin
        waiter_stranded = 1'b1;
      end
    end
  end

  `WF_ASSERT_NEVER(a_holder_alone, holder_shared)
  `WF_ASSERT_NEVER(a_waiter_behind_holder, waiter_stranded)
  `WF_ASSERT_NEVER(a_waiter_mask, waiter_mask_wrong)
  `WF_ASSERT_NEVER(a_waiter_flagged, waiter_unflagged)
`endif

endmodule
