// Writeback buffer: reservations, DAT-in ingress, write ordering per line and poisoned rewrites.
`include "wf_assert.svh"

module wf_wb_buffer
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned EntryW = (WbDepth > 1) ? $clog2(WbDepth) : 1,
    localparam int unsigned WbufAddrW = EntryW + 1
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input slice_id_t                              slice_id_i,
    input logic                                   init_done_i,
    input logic      [NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_t    [NumHomeIdx-1:0]             agents_i,

    // DAT IN
    input  logic         dat_in_valid_i,
    input  dat_in_flit_t dat_in_i,
    output logic         dat_in_crd_rtn_o,

    // RESERVATIONS
    input  logic        wb_rsv_valid_i,
    input  trk_t        wb_rsv_trk_i,
    input  local_addr_t wb_rsv_addr_i,
    output logic        wb_rsv_ready_o,
    input  logic        wb_cancel_valid_i,
    input  trk_t        wb_cancel_trk_i,
    input  logic        wb_poison_valid_i,
    input  trk_t        wb_poison_trk_i,
    output trk_mask_t   wb_data_o,
    output trk_mask_t   wb_clean_o,
    input  trk_mask_t   din_open_i,         // the tracker waits for DAT-in beats
    input  trk_mask_t   wait_expired_i,

    // READ HAZARD
    input  local_addr_t ar_addr_i,
    output logic        ar_block_o,

    // WRITEBACK BUFFER WRITE PORT
    output logic                  wbuf_we_o,
    output logic  [WbufAddrW-1:0] wbuf_waddr_o,
    output data_t                 wbuf_wdata_o,

    // WRITE ENGINE
    output logic                     wr_valid_o,
    input  logic                     wr_ready_i,
    output logic        [EntryW-1:0] wr_entry_o,
    output local_addr_t              wr_addr_o,
    output logic                     wr_poison_o,
    output logic                     wr_zero_o,
    input  logic                     b_valid_i,
    input  logic        [EntryW-1:0] b_entry_i,
    input  logic                     b_error_i,

    // ERRORS
    output logic     dat_err_valid_o,
    output err_evt_t dat_err_o,
    output logic     wr_err_valid_o,
    output err_evt_t wr_err_o
);

  // LOCAL TYPES AND SIZES
  typedef enum logic [2:0] {
    ENT_FREE    = 3'd0,
    ENT_RSV     = 3'd1,  // waiting for DAT-in beats
    ENT_QUEUED  = 3'd2,
    ENT_WRITE   = 3'd3,  // AW and W issued, waiting for B
    ENT_REWRITE = 3'd4   // B error, poisoned rewrite queued
  } ent_state_e;

  typedef logic [WbDepth-1:0] ent_mask_t;

  localparam int unsigned CreditW = $clog2(DatInCredits + 1);

  // The write queue's pointers wrap at the buffer depth.
  if (WbDepth != (1 << EntryW)) begin : g_depth_check
    $error("WbDepth must be a power of two");
  end

  function automatic logic [EntryW-1:0] ent_first(ent_mask_t mask);
    logic [EntryW-1:0] idx;
    logic found;
    idx   = '0;
    found = 1'b0;
    for (int unsigned e = 0; e < WbDepth; e++) begin
      if (mask[e] && !found) begin
        idx   = EntryW'(e);
        found = 1'b1;
      end
    end
    return idx;
  endfunction

  // ENTRY STATE
  ent_state_e  [WbDepth-1:0]      state_q;
  logic        [WbDepth-1:0][1:0] beats_q;
  ent_mask_t                      dirty_q;
  ent_mask_t                      poison_q;
  ent_mask_t                      zero_q;
  ent_mask_t   [WbDepth-1:0]      same_q;  // other entries holding the same line
  ent_mask_t   [WbDepth-1:0]      dep_q;  // older writes of the same line still in flight
  local_addr_t [WbDepth-1:0]      addr_q;
  trk_t        [WbDepth-1:0]      trk_q;

  ent_mask_t                      live;
  ent_mask_t                      in_write;
  ent_mask_t                      awaiting_b;

  for (genvar e = 0; e < WbDepth; e++) begin : g_status
    assign live[e] = (state_q[e] != ENT_FREE);
    assign in_write[e] = state_q[e] inside {ENT_QUEUED, ENT_WRITE, ENT_REWRITE};
    assign awaiting_b[e] = state_q[e] inside {ENT_WRITE, ENT_REWRITE};
  end

  // TRACKER MAP
  trk_mask_t                          map_valid_q;
  logic      [NumTrk-1:0][EntryW-1:0] map_entry_q;

  // LINE MATCH
  ent_mask_t                          rsv_match;
  ent_mask_t                          ar_match;

  for (genvar e = 0; e < WbDepth; e++) begin : g_match
    assign rsv_match[e] = live[e] && (addr_q[e] == wb_rsv_addr_i);
    assign ar_match[e]  = live[e] && (addr_q[e] == ar_addr_i);
  end

  assign ar_block_o = (ar_match != '0);

  // RESERVATION
  logic              rsv_accept;
  logic [EntryW-1:0] rsv_entry;

  assign wb_rsv_ready_o = (live != '1);
  assign rsv_accept = wb_rsv_valid_i && wb_rsv_ready_o;
  assign rsv_entry = ent_first(~live);

  // CANCEL AND POISON
  logic              cancel;
  logic [EntryW-1:0] cancel_entry;
  logic              poison_fill;
  logic [EntryW-1:0] poison_entry;

  assign cancel = wb_cancel_valid_i && map_valid_q[wb_cancel_trk_i];
  assign cancel_entry = map_entry_q[wb_cancel_trk_i];
  assign poison_fill = wb_poison_valid_i && map_valid_q[wb_poison_trk_i];
  assign poison_entry = map_entry_q[wb_poison_trk_i];

  // DAT-IN REGISTER
  // The tag check and the map look-up are done as the beat is registered, from the map as it
  // will stand in the next cycle. The epoch can only move on in between when the wait is served
  // or its tracker allocated, and the tracker is then closed to beats in the check cycle.
  logic                      din_valid_q;
  dat_in_flit_t              din_q;
  logic                      din_ok_q;
  logic         [EntryW-1:0] din_entry_q;
  home_idx_t                 in_idx;
  trk_t                      in_trk;
  logic                      in_map_valid;
  logic         [EntryW-1:0] in_entry;
  logic                      in_ok;
  logic                      din_complete;
  trk_t                      din_trk;

  assign in_idx = dat_in_i.htag.idx;
  assign in_trk = trk_t'(in_idx);

  always_comb begin
    in_map_valid = map_valid_q[in_trk];
    in_entry     = map_entry_q[in_trk];
    if ((din_complete && (din_trk == in_trk)) || (cancel && (wb_cancel_trk_i == in_trk)) ||
        (poison_fill && (wb_poison_trk_i == in_trk))) begin
      in_map_valid = 1'b0;
    end
    if (rsv_accept && (wb_rsv_trk_i == in_trk)) begin
      in_map_valid = 1'b1;
      in_entry     = rsv_entry;
    end
  end

  // The beat must also come from the agent its index waits for, because a late beat of a failed
  // agent can match a wrapped epoch.
  assign in_ok = (in_idx < home_idx_t'(NumTrk)) && (epochs_i[in_trk] == dat_in_i.htag.epoch) &&
      (agents_i[in_trk] == dat_in_i.src) && in_map_valid;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      din_valid_q <= 1'b0;
    end else begin
      din_valid_q <= dat_in_valid_i && init_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (dat_in_valid_i) begin
      din_q       <= dat_in_i;
      din_ok_q    <= in_ok;
      din_entry_q <= in_entry;
    end
  end

  // DAT-IN CHECK
  home_idx_t              din_idx;
  logic      [EntryW-1:0] din_entry;
  logic                   din_accept;
  logic                   din_dirty;

  assign din_idx = din_q.htag.idx;
  assign din_trk = trk_t'(din_idx);
  assign din_entry = din_entry_q;
  assign din_accept = din_valid_q && din_ok_q && din_open_i[din_trk] &&
      !beats_q[din_entry][din_q.beat];
  assign din_complete = din_accept && beats_q[din_entry][!din_q.beat];
  assign din_dirty = dirty_q[din_entry] || din_q.data_valid;

  assign wbuf_we_o = din_accept;
  assign wbuf_waddr_o = {din_entry, din_q.beat};
  assign wbuf_wdata_o = din_q.data;

  // DAT-IN CREDITS
  // Credits owed to the fabric: the full pool once the sweep is done, then one per beat taken.
  logic [CreditW-1:0] owed_q;
  logic [CreditW-1:0] granted_q;  // credits the fabric holds
  logic               init_seen_q;
  logic               credit_rtn;

  assign credit_rtn = (owed_q != '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owed_q <= '0;
      granted_q <= '0;
      init_seen_q <= 1'b0;
      dat_in_crd_rtn_o <= 1'b0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
      owed_q <= owed_q - CreditW'(credit_rtn) + CreditW'(din_valid_q) +
          ((init_done_i && !init_seen_q) ? CreditW'(DatInCredits) : '0);
      granted_q <= granted_q + CreditW'(dat_in_crd_rtn_o) - CreditW'(dat_in_valid_i && init_done_i);
      dat_in_crd_rtn_o <= credit_rtn;
    end
  end

  // WRITE QUEUE
  // Entries join in the order their data became complete. A poisoned fill and a data completion
  // can land in the same cycle, so the queue takes two entries a cycle, the poisoned fill first.
  localparam int unsigned WqCountW = EntryW + 1;

  logic                                 data_fill;
  logic                                 push_first;
  logic                                 push_second;
  logic      [  EntryW-1:0]             push_first_entry;
  ent_mask_t                            push_first_mask;
  logic      [ WbDepth-1:0][EntryW-1:0] wq_mem_q;
  logic      [  EntryW-1:0]             wq_wr_ptr_q;
  logic      [  EntryW-1:0]             wq_rd_ptr_q;
  logic      [WqCountW-1:0]             wq_count_q;
  logic                                 wq_valid;
  logic      [  EntryW-1:0]             wq_head;
  logic                                 wq_offer;
  logic                                 wq_pop;

  assign data_fill = din_complete && din_dirty;
  assign push_first = poison_fill || data_fill;
  assign push_second = poison_fill && data_fill;
  assign push_first_entry = poison_fill ? poison_entry : din_entry;
  assign wq_valid = (wq_count_q != '0);
  assign wq_head = wq_mem_q[wq_rd_ptr_q];

  always_comb begin
    push_first_mask = '0;
    push_first_mask[push_first_entry] = push_first;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_wr_ptr_q <= '0;
      wq_rd_ptr_q <= '0;
      wq_count_q  <= '0;
    end else begin
      wq_wr_ptr_q <= wq_wr_ptr_q + EntryW'(push_first) + EntryW'(push_second);
      wq_rd_ptr_q <= wq_rd_ptr_q + EntryW'(wq_pop);
      wq_count_q <= wq_count_q + WqCountW'(push_first) + WqCountW'(push_second) - WqCountW'(wq_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (push_first) begin
      wq_mem_q[wq_wr_ptr_q] <= push_first_entry;
    end
    if (push_second) begin
      wq_mem_q[wq_wr_ptr_q+EntryW'(1)] <= din_entry;
    end
  end

  // REWRITE QUEUE
  // A poisoned rewrite goes ahead of the write queue because a younger write of the same line
  // may be waiting for it.
  logic                   rq_ready;
  logic                   rq_valid;
  logic      [EntryW-1:0] rq_head;
  logic                   rq_pop;
  logic                   rq_push;
  logic                   rewrite_now;
  logic                   free_after_b;
  ent_mask_t              freeing;

  wf_fifo #(
      .Width(EntryW),
      .Depth(WbDepth)
  ) u_rewrite_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (rq_push),
      .in_ready_o (rq_ready),
      .in_data_i  (b_entry_i),
      .out_valid_o(rq_valid),
      .out_ready_i(rq_pop),
      .out_data_o (rq_head)
  );

  // WRITE ISSUE
  // A write-queue head once presented is held until taken, so that a rewrite queued meanwhile
  // waits behind it and the request stays stable.
  logic              wq_held_q;
  logic              rq_first;
  logic [EntryW-1:0] wr_entry;

  assign rq_first = rq_valid && !wq_held_q;
  assign wq_offer = wq_valid && (dep_q[wq_head] == '0);
  assign wr_entry = rq_first ? rq_head : wq_head;
  assign wr_valid_o = rq_first || wq_offer;
  assign wr_entry_o = wr_entry;
  assign wr_addr_o = addr_q[wr_entry];
  assign wr_poison_o = poison_q[wr_entry];
  assign wr_zero_o = zero_q[wr_entry];
  assign rq_pop = wr_ready_i && rq_first;
  assign wq_pop = wr_ready_i && wq_offer && !rq_first;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wq_held_q <= 1'b0;
    end else begin
      wq_held_q <= wq_offer && !rq_first && !wr_ready_i;
    end
  end

  // B RESPONSE
  // Every write answered with an error is written again poisoned, and the entry keeps its line
  // until a write of it is answered OKAY, so reads and younger writes of the line wait.
  assign rewrite_now = b_valid_i && b_error_i;
  assign rq_push = rewrite_now;
  assign free_after_b = b_valid_i && !b_error_i;

  always_comb begin
    freeing = '0;
    if (free_after_b) begin
      freeing[b_entry_i] = 1'b1;
    end
    if (cancel) begin
      freeing[cancel_entry] = 1'b1;
    end
    if (din_complete && !din_dirty) begin
      freeing[din_entry] = 1'b1;
    end
  end

  // ENTRY UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= '0;
      beats_q <= '0;
      dirty_q <= '0;
      poison_q <= '0;
      zero_q <= '0;
      same_q <= '0;
      dep_q <= '0;
    end else begin
      for (int unsigned e = 0; e < WbDepth; e++) begin
        // line relations
        same_q[e] <= same_q[e] & ~freeing;
        dep_q[e]  <= dep_q[e] & ~freeing;
        if (rsv_accept && rsv_match[e]) begin
          same_q[e][rsv_entry] <= 1'b1;
        end

        if (rsv_accept && (rsv_entry == EntryW'(e))) begin
          state_q[e]  <= ENT_RSV;
          beats_q[e]  <= '0;
          dirty_q[e]  <= 1'b0;
          poison_q[e] <= 1'b0;
          zero_q[e]   <= 1'b0;
          same_q[e]   <= rsv_match & ~freeing;
        end

        if (din_accept && (din_entry == EntryW'(e))) begin
          beats_q[e][din_q.beat] <= 1'b1;
          dirty_q[e] <= din_dirty;
          poison_q[e] <= poison_q[e] || din_q.poison;
          if (din_complete) begin
            state_q[e] <= din_dirty ? ENT_QUEUED : ENT_FREE;
          end
        end

        if (poison_fill && (poison_entry == EntryW'(e))) begin
          state_q[e]  <= ENT_QUEUED;
          poison_q[e] <= 1'b1;
          zero_q[e]   <= 1'b1;
        end

        if (cancel && (cancel_entry == EntryW'(e))) begin
          state_q[e] <= ENT_FREE;
        end

        if (push_first && (push_first_entry == EntryW'(e))) begin
          dep_q[e] <= same_q[e] & in_write & ~freeing;
        end
        if (push_second && (din_entry == EntryW'(e))) begin
          dep_q[e] <= same_q[e] & (in_write | push_first_mask) & ~freeing;
        end

        if (wr_valid_o && wr_ready_i && (wr_entry == EntryW'(e))) begin
          state_q[e] <= ENT_WRITE;
        end

        if (b_valid_i && (b_entry_i == EntryW'(e))) begin
          if (rewrite_now) begin
            state_q[e]  <= ENT_REWRITE;
            poison_q[e] <= 1'b1;
          end else begin
            state_q[e] <= ENT_FREE;
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsv_accept) begin
      addr_q[rsv_entry] <= wb_rsv_addr_i;
      trk_q[rsv_entry]  <= wb_rsv_trk_i;
    end
  end

  // MAP UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      map_valid_q <= '0;
      map_entry_q <= '0;
    end else begin
      if (din_complete) begin
        map_valid_q[din_trk] <= 1'b0;
      end
      if (cancel) begin
        map_valid_q[wb_cancel_trk_i] <= 1'b0;
      end
      if (poison_fill) begin
        map_valid_q[wb_poison_trk_i] <= 1'b0;
      end
      if (rsv_accept) begin
        map_valid_q[wb_rsv_trk_i] <= 1'b1;
        map_entry_q[wb_rsv_trk_i] <= rsv_entry;
      end
    end
  end

  // TRACKER EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_data_o  <= '0;
      wb_clean_o <= '0;
    end else begin
      wb_data_o  <= '0;
      wb_clean_o <= '0;
      if (din_complete) begin
        wb_data_o[din_trk]  <= 1'b1;
        wb_clean_o[din_trk] <= !din_dirty;
      end
    end
  end

  // ERROR EVENTS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dat_err_valid_o <= 1'b0;
      dat_err_o <= '0;
      wr_err_valid_o <= 1'b0;
      wr_err_o <= '0;
    end else begin
      dat_err_valid_o <= din_valid_q && (!din_accept || din_q.poison);
      dat_err_o <= '0;
      dat_err_o.cls <= din_accept ? ERR_DAT_POISON : ERR_DAT_DROP;
      dat_err_o.agent <= din_q.src;
      dat_err_o.idx <= din_idx;
      if (din_accept) begin
        dat_err_o.addr <= local_line(addr_q[din_entry], slice_id_i);
      end
      wr_err_valid_o <= b_valid_i && b_error_i;
      wr_err_o <= '0;
      wr_err_o.cls <= ERR_AXI_WR;
      wr_err_o.addr <= local_line(addr_q[b_entry_i], slice_id_i);
      wr_err_o.idx <= home_idx_t'(trk_q[b_entry_i]);
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(RsvDouble_A, rsv_accept && live[rsv_entry])
  `WF_ASSERT_NEVER(RsvTrkBusy_A, rsv_accept && map_valid_q[wb_rsv_trk_i])
  `WF_ASSERT(RsvStable_A, wb_rsv_valid_i && !wb_rsv_ready_o |=> wb_rsv_valid_i && $stable
                          (wb_rsv_trk_i) && $stable(wb_rsv_addr_i))
  `WF_ASSERT_NEVER(CancelNoRsv_A, wb_cancel_valid_i && !map_valid_q[wb_cancel_trk_i])
  `WF_ASSERT_NEVER(CancelNotWaiting_A, cancel && (state_q[cancel_entry] != ENT_RSV))
  `WF_ASSERT_NEVER(PoisonNoRsv_A, wb_poison_valid_i && !map_valid_q[wb_poison_trk_i])
  `WF_ASSERT_NEVER(CancelAndData_A, cancel && din_accept && (cancel_entry == din_entry))
  `WF_ASSERT_NEVER(PoisonAndData_A, poison_fill && din_accept && (poison_entry == din_entry))
  `WF_ASSERT_NEVER(BeatAtExpiry_A, din_accept && wait_expired_i[din_trk])
  `WF_ASSERT_NEVER(MapNotReserved_A, din_accept && (state_q[din_entry] != ENT_RSV))
  `WF_ASSERT_NEVER(BNotWriting_A, b_valid_i && (state_q[b_entry_i] != ENT_WRITE))
  `WF_ASSERT_NEVER(WriteNotQueued_A, wr_valid_o && !in_write[wr_entry])
  `WF_ASSERT_NEVER(WriteAfterWrite_A,
                   wr_valid_o && !rq_first && ((same_q[wq_head] & awaiting_b) != '0))
  `WF_ASSERT_NEVER(CreditOverflow_A, owed_q > CreditW'(DatInCredits))
  `WF_ASSERT_NEVER(DatInNoCredit_A, dat_in_valid_i && init_done_i && (granted_q == '0))
  `WF_ASSERT_NEVER(GrantedOverflow_A, granted_q > CreditW'(DatInCredits))
  `WF_ASSERT_NEVER(
      WriteQueueFull_A,
      (wq_count_q + WqCountW'(push_first) + WqCountW'(push_second)) > WqCountW'(WbDepth))
  `WF_ASSERT_NEVER(PushTwiceSame_A, push_second && (poison_entry == din_entry))
  `WF_ASSERT_NEVER(QueueNotFilled_A, push_first && (state_q[push_first_entry] != ENT_RSV))
  `WF_ASSERT(WqHeadStable_A,
             wq_offer && !rq_first && !wr_ready_i |=> wq_offer && !rq_first && $stable(wq_head))
  `WF_ASSERT_NEVER(RewriteQueueFull_A, rq_push && !rq_ready)
  `WF_ASSERT_KNOWN(DatInValidKnown_A, dat_in_valid_i)
  `WF_ASSERT(
      DatInCheckCurrent_A,
      din_valid_q && din_open_i[din_trk] |-> din_ok_q == ((din_idx < home_idx_t'(NumTrk)) && (epochs_i[din_trk] == din_q.htag.epoch) && (agents_i[din_trk] == din_q.src) && map_valid_q[din_trk]))
  `WF_ASSERT(DatInEntryCurrent_A, din_valid_q && din_ok_q |-> din_entry_q == map_entry_q[din_trk])

endmodule
