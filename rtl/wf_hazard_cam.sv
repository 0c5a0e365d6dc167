// Hazard CAM with one slot per home index: line, set and way of every tracker and completion-wait entry.
`include "wf_assert.svh"

module wf_hazard_cam
  import wf_pkg::*;
  import wf_cfg_pkg::*;
#(
    localparam int unsigned NumLookups = NumReqClasses
) (
    input  logic                                         clk_i,
    input  logic                                         rst_ni,
    // allocation from ingress
    input  logic                                         alloc_valid_i,
    input  alloc_kind_e                                  alloc_kind_i,
    input  trk_t                                         alloc_trk_i,
    input  trk_mask_t                                    alloc_slot_i,       // alloc_trk_i, one-hot
    input  logic                                         alloc_spec_i,       // alloc_slot_i is free
    input  local_addr_t                                  alloc_line_i,
    input  set_t                                         alloc_set_i,
    input  way_t                                         alloc_way_i,
    input  logic                                         alloc_way_valid_i,
    // lookup results
    input  logic                                         res_valid_i,
    // Only the slot fields of a result are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sf_result_t                                   res_i,
    // verilator lint_on UNUSEDSIGNAL
    // moves, releases and new waiters
    input  logic        [           1:0]                 move_valid_i,
    input  trk_t        [           1:0]                 move_trk_i,
    input  logic        [           1:0][       CwW-1:0] move_cw_i,
    input  logic        [NumHomeIdx-1:0]                 rel_fast_i,
    input  logic                                         rel_valid_i,
    input  home_idx_t                                    rel_idx_i,
    input  logic        [NumHomeIdx-1:0]                 rel_sel_i,          // rel_idx_i, one-hot
    input  logic        [NumHomeIdx-1:0]                 waiter_set_i,
    // lookups
    input  local_addr_t [NumLookups-1:0]                 lookup_line_i,
    output logic        [NumLookups-1:0][NumHomeIdx-1:0] match_o,
    output logic        [NumLookups-1:0]                 rel_hit_o,          // line at rel_sel_i
    // released slot
    output local_addr_t                                  rel_line_o,
    output set_t                                         rel_set_o,
    output way_t                                         rel_way_o,
    output logic                                         rel_way_valid_o,
    // held ways
    input  set_t                                         held_set_i,
    output way_mask_t                                    held_ways_o,
    output logic        [NumHomeIdx-1:0]                 holder_waiter_o,
    // slot updates for the wait queue
    output logic        [           1:0]                 move_o,
    output trk_t        [           1:0]                 move_trk_o,
    output logic        [           1:0][       CwW-1:0] move_cw_o
);

  function automatic home_idx_t trk_slot(trk_t trk);
    return home_idx_t'(trk);
  endfunction

  function automatic home_idx_t cw_slot(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  logic [NumHomeIdx-1:0] valid_q;
  logic [NumHomeIdx-1:0] valid_d;
  logic [NumHomeIdx-1:0] way_valid_q;
  logic [NumHomeIdx-1:0] way_valid_d;
  logic [NumHomeIdx-1:0] binv_q;  // slot holds a victim line for back-invalidation
  logic [NumHomeIdx-1:0] binv_d;
  logic [NumHomeIdx-1:0] waiter_q;
  logic [NumHomeIdx-1:0] waiter_d;
  local_addr_t [NumHomeIdx-1:0] line_q;
  local_addr_t [NumHomeIdx-1:0] line_d;
  set_t [NumHomeIdx-1:0] set_q;
  set_t [NumHomeIdx-1:0] set_d;
  way_t [NumHomeIdx-1:0] way_q;
  way_t [NumHomeIdx-1:0] way_d;

  logic [NumHomeIdx-1:0] released;
  logic [NumHomeIdx-1:0] cleared;
  logic [1:0] move_pend_q;
  trk_t [1:0] move_trk_q;
  logic [1:0][CwW-1:0] move_cw_q;
  logic res_done;
  logic alloc_write;

  assign res_done = res_valid_i && res_i.outcome == RES_DONE &&
      (res_i.kind == OP_REQ || res_i.kind == OP_REBUILD);
  assign alloc_write = alloc_valid_i && alloc_kind_i != ALLOC_ERROR;

  // RELEASES THIS CYCLE
  // A slot released this cycle no longer matches, so a request admitted now sees its line free
  // instead of queueing behind a holder that is leaving.
  always_comb begin
    released = rel_fast_i | rel_sel_i;
    cleared  = released;
    for (int unsigned k = 0; k < 2; k++) begin
      if (move_pend_q[k]) begin
        cleared[trk_slot(move_trk_q[k])] = 1'b1;
      end
    end
  end

  // LOOKUPS
  // The line compare of the released slot is read out before the valid and release masks, so
  // the wait queue learns whether a lookup line is the released one without a compare after
  // the wide read of rel_line_o.
  logic [NumLookups-1:0][NumHomeIdx-1:0] line_hit;

  always_comb begin
    for (int unsigned l = 0; l < NumLookups; l++) begin
      rel_hit_o[l] = 1'b0;
      for (int unsigned s = 0; s < NumHomeIdx; s++) begin
        line_hit[l][s] = line_q[s] == lookup_line_i[l];
        match_o[l][s]  = valid_q[s] && !released[s] && line_hit[l][s];
        rel_hit_o[l]   = rel_hit_o[l] | (line_hit[l][s] && rel_sel_i[s]);
      end
    end
  end

  // RELEASED SLOT READ
  always_comb begin
    rel_line_o      = '0;
    rel_set_o       = '0;
    rel_way_o       = '0;
    rel_way_valid_o = 1'b0;
    for (int unsigned s = 0; s < NumHomeIdx; s++) begin
      if (rel_sel_i[s]) begin
        rel_line_o      = rel_line_o | line_q[s];
        rel_set_o       = rel_set_o | set_q[s];
        rel_way_o       = rel_way_o | way_q[s];
        rel_way_valid_o = rel_way_valid_o | way_valid_q[s];
      end
    end
  end

  assign holder_waiter_o = waiter_q & valid_q;
  assign move_o = move_pend_q;
  assign move_trk_o = move_trk_q;
  assign move_cw_o = move_cw_q;

  // HELD WAYS
  always_comb begin
    held_ways_o = '0;
    for (int unsigned s = 0; s < NumHomeIdx; s++) begin
      if (valid_q[s] && way_valid_q[s] && set_q[s] == held_set_i) begin
        held_ways_o[way_q[s]] = 1'b1;
      end
    end
  end

  // SLOT UPDATE
  always_comb begin
    valid_d     = valid_q & ~cleared;
    way_valid_d = way_valid_q;
    binv_d      = binv_q;
    waiter_d    = (waiter_q | waiter_set_i) & ~cleared;
    line_d      = line_q;
    set_d       = set_q;
    way_d       = way_q;

    if (res_done) begin
      set_d[trk_slot(res_i.trk)]       = res_i.set;
      way_d[trk_slot(res_i.trk)]       = res_i.way;
      way_valid_d[trk_slot(res_i.trk)] = res_i.way_valid;
    end

    if (res_valid_i && res_i.binv_valid) begin
      valid_d[trk_slot(res_i.binv_trk)]     = 1'b1;
      binv_d[trk_slot(res_i.binv_trk)]      = 1'b1;
      waiter_d[trk_slot(res_i.binv_trk)]    = 1'b0;
      line_d[trk_slot(res_i.binv_trk)]      = res_i.binv_addr;
      set_d[trk_slot(res_i.binv_trk)]       = res_i.set;
      way_valid_d[trk_slot(res_i.binv_trk)] = 1'b0;
    end

    for (int unsigned k = 0; k < 2; k++) begin
      if (move_pend_q[k]) begin
        valid_d[cw_slot(move_cw_q[k])] = 1'b1;
        binv_d[cw_slot(move_cw_q[k])] = 1'b0;
        waiter_d[cw_slot(move_cw_q[k])] = waiter_q[trk_slot(move_trk_q[k])] |
            waiter_set_i[trk_slot(move_trk_q[k])];
        line_d[cw_slot(move_cw_q[k])] = line_q[trk_slot(move_trk_q[k])];
        set_d[cw_slot(move_cw_q[k])] = set_q[trk_slot(move_trk_q[k])];
        way_d[cw_slot(move_cw_q[k])] = way_q[trk_slot(move_trk_q[k])];
        way_valid_d[cw_slot(move_cw_q[k])] = way_valid_q[trk_slot(move_trk_q[k])];
      end
    end

    // A line taken by hand-off may still have waiters behind it, so its waiter flag is set.
    // The slot is written through the one-hot select, which avoids decoding the index. Its
    // line, set and way are written whenever the selected slot is free (or is the releasing
    // slot, which gets its own values back), so the wide write does not wait for the
    // admission or hand-off decision. A slot not taken stays invalid.
    for (int unsigned t = 0; t < NumTrk; t++) begin
      if (alloc_spec_i && alloc_slot_i[t]) begin
        line_d[t] = alloc_line_i;
        set_d[t]  = alloc_set_i;
        way_d[t]  = alloc_way_i;
      end
      if (alloc_write && alloc_slot_i[t]) begin
        valid_d[t]     = 1'b1;
        binv_d[t]      = 1'b0;
        waiter_d[t]    = alloc_kind_i == ALLOC_HANDOFF;
        way_valid_d[t] = alloc_way_valid_i;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q     <= '0;
      way_valid_q <= '0;
      binv_q      <= '0;
      waiter_q    <= '0;
    end else begin
      valid_q     <= valid_d;
      way_valid_q <= way_valid_d;
      binv_q      <= binv_d;
      waiter_q    <= waiter_d;
    end
  end

  // MOVES
  // A move is applied one cycle after move_valid_i, from registers. Meanwhile the tracker slot
  // keeps matching for the completion-wait entry, which only waits for COMP_ACK then, and a
  // tracker freed by the move may take its slot again in that cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      move_pend_q <= '0;
      move_trk_q  <= '0;
      move_cw_q   <= '0;
    end else begin
      move_pend_q <= move_valid_i;
      move_trk_q  <= move_trk_i;
      move_cw_q   <= move_cw_i;
    end
  end

  always_ff @(posedge clk_i) begin
    line_q <= line_d;
    set_q  <= set_d;
    way_q  <= way_d;
  end

  // ASSERTIONS
`ifndef SYNTHESIS
  logic alloc_dup_line;
  logic alloc_busy_slot;
  always_comb begin
    alloc_dup_line = 1'b0;
    for (int unsigned s = 0; s < NumHomeIdx; s++) begin
      if (valid_q[s] && !cleared[s] && !binv_q[s] && line_q[s] == alloc_line_i &&
          home_idx_t'(s) != home_idx_t'(alloc_trk_i)) begin
        alloc_dup_line = 1'b1;
      end
    end
    alloc_busy_slot = valid_q[trk_slot(alloc_trk_i)] && !cleared[trk_slot(alloc_trk_i)] &&
        !(rel_valid_i && rel_idx_i == home_idx_t'(alloc_trk_i));
  end

  `WF_ASSERT_NEVER(
      a_alloc_dup_line,
      alloc_write && alloc_dup_line && !(res_valid_i && res_i.binv_valid && res_i.binv_addr == alloc_line_i))
  `WF_ASSERT_NEVER(a_alloc_busy_slot, alloc_write && alloc_busy_slot)
  `WF_ASSERT_NEVER(a_alloc_slot, alloc_write && alloc_slot_i != (trk_mask_t'(1) << alloc_trk_i))
  `WF_ASSERT_NEVER(a_alloc_spec, alloc_write && !alloc_spec_i)
  `WF_ASSERT_NEVER(a_rel_sel, rel_sel_i != ({{(NumHomeIdx - 1) {1'b0}}, rel_valid_i} << rel_idx_i))
  `WF_ASSERT_NEVER(
      a_spec_busy_slot,
      alloc_spec_i && (alloc_slot_i & valid_q[NumTrk-1:0] & ~cleared[NumTrk-1:0]) != '0)
  `WF_ASSERT_NEVER(a_binv_busy_slot, res_valid_i && res_i.binv_valid && valid_q[trk_slot(
                   res_i.binv_trk)] && !cleared[trk_slot(res_i.binv_trk)])
  `WF_ASSERT_NEVER(a_move_to_busy, move_valid_i[0] && valid_q[cw_slot(move_cw_i[0])])
  `WF_ASSERT_NEVER(a_move_to_busy1, move_valid_i[1] && valid_q[cw_slot(move_cw_i[1])])
  `WF_ASSERT_NEVER(a_move_same_cw, move_valid_i == 2'b11 && move_cw_i[0] == move_cw_i[1])
  `WF_ASSERT_NEVER(a_move_pend_to_busy, (move_pend_q[0] && valid_q[cw_slot(move_cw_q[0]
                   )]) || (move_pend_q[1] && valid_q[cw_slot(move_cw_q[1])]))
  `WF_ASSERT_NEVER(a_move_pend_lost, (move_pend_q[0] && !valid_q[trk_slot(move_trk_q[0]
                   )]) || (move_pend_q[1] && !valid_q[trk_slot(move_trk_q[1])]))
  `WF_ASSERT_NEVER(a_move_pend_released, (move_pend_q[0] && released[trk_slot(move_trk_q[0]
                   )]) || (move_pend_q[1] && released[trk_slot(move_trk_q[1])]))
  `WF_ASSERT_NEVER(a_move_pend_binv, (move_pend_q[0] && binv_q[trk_slot(move_trk_q[0]
                   )]) || (move_pend_q[1] && binv_q[trk_slot(move_trk_q[1])]))
  `WF_ASSERT_NEVER(
      a_move_pend_same,
      move_pend_q == 2'b11 && (move_trk_q[0] == move_trk_q[1] || move_cw_q[0] == move_cw_q[1]))
  `WF_ASSERT_NEVER(a_move_from_empty, (move_valid_i[0] && !valid_q[trk_slot(move_trk_i[0]
                   )]) || (move_valid_i[1] && !valid_q[trk_slot(move_trk_i[1])]))

  // LINE OWNERSHIP
  // No two request or completion-wait slots hold one line, and no two victims do. A victim can
  // share its line with a request that passed the CAM before the victim was chosen, and the
  // pipeline sends that request back until the back-invalidation retires.
  logic line_twice;

  always_comb begin
    line_twice = 1'b0;
    for (int unsigned s = 0; s < NumHomeIdx; s++) begin
      for (int unsigned t = s + 1; t < NumHomeIdx; t++) begin
        if (valid_q[s] && valid_q[t] && binv_q[s] == binv_q[t] && line_q[s] == line_q[t]) begin
          line_twice = 1'b1;
        end
      end
    end
  end

  `WF_ASSERT_NEVER(a_line_once, line_twice)
`endif

endmodule
