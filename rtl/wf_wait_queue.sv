// Shared wait queue for requests to held lines, kept in arrival order with the oldest at entry 0.
`include "wf_assert.svh"

module wf_wait_queue
  import wf_pkg::*;
  import wf_cfg_pkg::*;
#(
    localparam int unsigned CntW = $clog2(WaitDepth + 1)
) (
    input logic clk_i,
    input logic rst_ni,
    input logic push_i,
    input req_flit_t push_req_i,
    input logic remove_i,
    input logic [WaitDepth-1:0] remove_sel_i,  // one-hot
    input logic [WaitDepth-1:0] remove_from_i,  // removed entry and those above
    input logic hold_i,
    input logic [WaitDepth-1:0] hold_sel_i,  // one-hot
    input set_t hold_set_i,
    input way_t hold_way_i,
    input logic hold_way_valid_i,
    output logic [WaitDepth-1:0] valid_o,
    output logic [WaitDepth-1:0] holding_o,
    output req_flit_t [WaitDepth-1:0] req_o,
    output set_t [WaitDepth-1:0] set_o,
    output way_t [WaitDepth-1:0] way_o,
    output logic [WaitDepth-1:0] way_valid_o,
    output logic full_o,
    // CAM slots that hold each waiter's line, updated like the CAM
    input logic [1:0] slot_move_i,
    input trk_t [1:0] slot_move_trk_i,
    input logic [1:0][CwW-1:0] slot_move_cw_i,
    input logic slot_binv_i,
    input trk_t slot_binv_trk_i,
    input local_addr_t slot_binv_line_i,
    input logic slot_alloc_i,
    input trk_mask_t slot_alloc_sel_i,
    input logic slot_alloc_rel_i,  // the released slot's line
    input logic slot_alloc_hold_i,  // the oldest holding waiter's line
    input local_addr_t slot_alloc_line_i,  // the oldest holding waiter's line
    input logic [NumReqClasses-1:0][NumHomeIdx-1:0] push_slots_i,  // per class head
    input local_addr_t [NumReqClasses-1:0] push_lines_i,
    input logic [NumReqClasses-1:0] push_rel_same_i,  // head line is the released line
    input logic [NumReqClasses-1:0] push_class_i,  // one-hot
    input logic [NumHomeIdx-1:0] rel_sel_i,  // one-hot
    output logic [WaitDepth-1:0] rel_same_o
);

  logic [CntW-1:0] count_q;
  logic [WaitDepth-1:0] shift;
  logic [WaitDepth-1:0] tail_sel;
  logic [WaitDepth-1:0] push_sel;
  logic [WaitDepth-1:0] holding_q;
  logic [WaitDepth-1:0] holding_d;
  req_flit_t [WaitDepth-1:0] req_q;
  req_flit_t [WaitDepth-1:0] req_d;
  set_t [WaitDepth-1:0] set_q;
  set_t [WaitDepth-1:0] set_d;
  way_t [WaitDepth-1:0] way_q;
  way_t [WaitDepth-1:0] way_d;
  logic [WaitDepth-1:0] way_valid_q;
  logic [WaitDepth-1:0] way_valid_d;

  assign full_o = count_q == CntW'(WaitDepth);
  assign holding_o = holding_q & valid_o;
  assign req_o = req_q;
  assign set_o = set_q;
  assign way_o = way_q;
  assign way_valid_o = way_valid_q;

  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      valid_o[i] = CntW'(i) < count_q;
    end
  end

  // COLLAPSE, HOLD AND PUSH
  // Entries from the removed one up shift down by one, so entry order stays arrival order.
  // The shift mask and the push slot come from masks and the count, not from an encoded index.
  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      shift[i] = remove_i && remove_from_i[i];
      tail_sel[i] = remove_i ? count_q == CntW'(i + 1) : count_q == CntW'(i);
      push_sel[i] = push_i && tail_sel[i];
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      if (shift[i] && i + 1 < WaitDepth) begin
        holding_d[i]   = holding_q[i+1];
        req_d[i]       = req_q[i+1];
        set_d[i]       = set_q[i+1];
        way_d[i]       = way_q[i+1];
        way_valid_d[i] = way_valid_q[i+1];
      end else begin
        holding_d[i]   = holding_q[i];
        req_d[i]       = req_q[i];
        set_d[i]       = set_q[i];
        way_d[i]       = way_q[i];
        way_valid_d[i] = way_valid_q[i];
      end

      if (hold_i && hold_sel_i[i]) begin
        holding_d[i]   = 1'b1;
        set_d[i]       = hold_set_i;
        way_d[i]       = hold_way_i;
        way_valid_d[i] = hold_way_valid_i;
      end

      if (push_sel[i]) begin
        holding_d[i]   = 1'b0;
        req_d[i]       = push_req_i;
        set_d[i]       = local_set(line_local(push_req_i.addr));
        way_d[i]       = '0;
        way_valid_d[i] = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q   <= '0;
      holding_q <= '0;
    end else begin
      count_q   <= count_q - CntW'(remove_i) + CntW'(push_i);
      holding_q <= holding_d;
    end
  end

  always_ff @(posedge clk_i) begin
    req_q       <= req_d;
    set_q       <= set_d;
    way_q       <= way_d;
    way_valid_q <= way_valid_d;
  end

  // LINE HOLDERS
  // Each waiter keeps a mask of the CAM slots that hold its line, so a hand-off reads one bit
  // per waiter at the released index instead of comparing lines after the CAM read. The mask
  // follows every CAM write (moves, BINV victims and allocations). Bits of a free slot are
  // left as they are, because a slot is always written again before it can match, and the
  // tail entry takes the pushed mask even without a push, because it is empty then.
  typedef logic [NumHomeIdx-1:0] slot_mask_t;

  slot_mask_t [WaitDepth-1:0] slots_q;
  slot_mask_t [WaitDepth-1:0] slots_d;
  local_addr_t [WaitDepth-1:0] line;
  logic [WaitDepth-1:0] binv_same;
  logic [WaitDepth-1:0] alloc_same;
  slot_mask_t push_slots;

  function automatic slot_mask_t slot_update(slot_mask_t held, logic binv_same_line,
                                             logic alloc_same_line);
    slot_mask_t next;
    next = held;
    for (int unsigned k = 0; k < 2; k++) begin
      if (slot_move_i[k]) begin
        next[home_idx_t'(NumTrk)+home_idx_t'(slot_move_cw_i[k])] =
            held[home_idx_t'(slot_move_trk_i[k])];
      end
    end
    if (slot_binv_i) begin
      next[home_idx_t'(slot_binv_trk_i)] = binv_same_line;
    end
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (slot_alloc_i && slot_alloc_sel_i[t]) begin
        next[t] = alloc_same_line;
      end
    end
    return next;
  endfunction

  // The mask of each class head is updated first and the admitted class picked last. On a
  // release the CAM compares the head lines with the released slot itself, so the wide read of
  // the released line is not compared here. An admission cycle that pushes writes the pushed
  // head's own line into the allocation slot, so its bit is set without waiting for the
  // class grant. The slot stays free then, and the bit is written again when it is taken.
  logic [NumReqClasses-1:0] push_alloc_same;

  always_comb begin
    push_slots = '0;
    for (int unsigned c = 0; c < NumReqClasses; c++) begin
      if (slot_alloc_rel_i) begin
        push_alloc_same[c] = push_rel_same_i[c];
      end else if (slot_alloc_hold_i) begin
        push_alloc_same[c] = slot_alloc_line_i == push_lines_i[c];
      end else begin
        push_alloc_same[c] = 1'b1;
      end
      push_slots = push_slots | (slot_update(push_slots_i[c], slot_binv_line_i == push_lines_i[c],
                                             push_alloc_same[c]) & {NumHomeIdx{push_class_i[c]}});
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      line[w] = line_local(req_q[w].addr);
      rel_same_o[w] = (slots_q[w] & rel_sel_i) != '0;
    end
  end

  always_comb begin
    for (int unsigned w = 0; w < WaitDepth; w++) begin
      binv_same[w] = slot_binv_line_i == line[w];
      if (slot_alloc_rel_i) begin
        alloc_same[w] = rel_same_o[w];
      end else if (slot_alloc_hold_i) begin
        alloc_same[w] = slot_alloc_line_i == line[w];
      end else begin
        alloc_same[w] = 1'b0;
      end
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      if (tail_sel[i]) begin
        slots_d[i] = push_slots;
      end else if (shift[i] && i + 1 < WaitDepth) begin
        slots_d[i] = slot_update(slots_q[i+1], binv_same[i+1], alloc_same[i+1]);
      end else begin
        slots_d[i] = slot_update(slots_q[i], binv_same[i], alloc_same[i]);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    slots_q <= slots_d;
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_overflow, push_i && full_o)
  `WF_ASSERT(a_count_range, count_q <= CntW'(WaitDepth))
  `WF_ASSERT_IMPLIES(a_remove_onehot, remove_i, $countones(remove_sel_i) == 1)
  `WF_ASSERT_IMPLIES(a_hold_onehot, hold_i, $countones(hold_sel_i) == 1)
  `WF_ASSERT_NEVER(a_remove_empty, remove_i && (remove_sel_i & ~valid_o) != '0)
  `WF_ASSERT_NEVER(a_hold_empty, hold_i && (hold_sel_i & ~valid_o) != '0)
  `WF_ASSERT_NEVER(a_hold_and_remove, hold_i && remove_i)
  `WF_ASSERT_NEVER(a_hold_twice, hold_i && (hold_sel_i & holding_q) != '0)

  // ORDER CHECK
  // One waiter at a time is followed from push to removal with the number of waiters ahead of
  // it. It must stay at that entry, moving down only when a waiter ahead leaves, and must keep
  // its request. Simulation follows the next waiter pushed while idle, and the proof lets the
  // solver pick the waiter.
`ifndef SYNTHESIS
  localparam int unsigned IdxW = $clog2(WaitDepth);

  logic                 watch_pick;
  logic                 watch_q;
  logic      [IdxW-1:0] watch_idx_q;
  req_flit_t            watch_req_q;
  logic      [IdxW-1:0] push_idx;
  logic      [IdxW-1:0] remove_idx;

`ifdef FORMAL
  // The free choice passes a register, so that every read of it sees one value.
  (* anyseq *)logic watch_choice;
  logic watch_choice_q;

  always_ff @(posedge clk_i) begin
    watch_choice_q <= watch_choice;
  end

  assign watch_pick = watch_choice_q;
`else
  assign watch_pick = 1'b1;
`endif

  always_comb begin
    push_idx   = '0;
    remove_idx = '0;
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      if (push_sel[i]) begin
        push_idx = IdxW'(i);
      end
      if (remove_sel_i[i]) begin
        remove_idx = IdxW'(i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q     <= 1'b0;
      watch_idx_q <= '0;
      watch_req_q <= '0;
    end else if (!watch_q) begin
      if (push_i && watch_pick) begin
        watch_q     <= 1'b1;
        watch_idx_q <= push_idx;
        watch_req_q <= push_req_i;
      end
    end else if (remove_i) begin
      if (remove_idx == watch_idx_q) begin
        watch_q <= 1'b0;
      end else if (remove_idx < watch_idx_q) begin
        watch_idx_q <= watch_idx_q - 1'b1;
      end
    end
  end

  `WF_ASSERT_IMPLIES(a_watch_queued, watch_q,
                     CntW'(watch_idx_q) < count_q && req_q[watch_idx_q] == watch_req_q)

  logic [WaitDepth-1:0] remove_above;

  always_comb begin
    logic above;
    above = 1'b0;
    for (int unsigned i = 0; i < WaitDepth; i++) begin
      above = above || remove_sel_i[i];
      remove_above[i] = above;
    end
  end

  `WF_ASSERT_NEVER(a_remove_from, remove_i && remove_from_i != remove_above)
`endif

endmodule
