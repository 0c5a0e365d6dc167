// Writeback buffer of the L2: victims with PUTX outstanding, their snoop state and WB_GO.
`include "wf_assert.svh"

module wf_l2_wb_buffer
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input logic wb_alloc_valid_i,
    input wb_alloc_t wb_alloc_i,
    input logic wb_update_valid_i,
    input wb_update_t wb_update_i,
    output wb_mask_t wb_valid_o,
    output line_addr_t [NumWb-1:0] wb_addr_o,
    output l2_state_e [NumWb-1:0] wb_state_o,
    output wb_mask_t wb_copy_busy_o,
    output wb_mask_t wb_poison_o,
    output logic wb_avail_o,
    output wb_t wb_avail_idx_o,
    output wb_mask_t wb_free_o,
    output wb_mask_t putx_req_o,
    input wb_mask_t putx_sent_i,
    input logic wb_copy_done_valid_i,
    input wb_t wb_copy_done_i,
    input logic dop_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    input dop_t dop_i,  // the kind and entry of forwards and BINV from an entry
    // verilator lint_on UNUSEDSIGNAL
    input logic wb_read_done_valid_i,
    input wb_t wb_read_done_i,
    output logic wbgo_valid_o,
    input logic wbgo_ready_i,
    output wbgo_send_t wbgo_o,
    input logic rsp_in_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The fabric delivers only flits for this agent, and WB responses carry grant I.
    input rsp_out_flit_t rsp_in_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic wb_err_valid_o,
    output l2_err_evt_t wb_err_o
);

  // ENTRIES
  wb_mask_t               valid_q;
  line_addr_t [NumWb-1:0] addr_q;
  l2_state_e  [NumWb-1:0] state_q;
  wb_mask_t               poison_q;
  wb_mask_t               copy_busy_q;
  wb_mask_t               putx_sent_q;
  wb_mask_t               go_q;  // WB_GO taken, beats still to hand over
  wb_mask_t               stale_q;  // WB_STALE taken, freed once the copy is in
  wb_mask_t               err_q;  // WB_ERR taken, kept until reset
  wb_mask_t               sending_q;  // in the WB_GO output register
  wb_mask_t               done_q;  // WB_GO beats read, free once no other read is pending
  home_tag_t  [NumWb-1:0] htag_q;

  wb_mask_t               alloc_mask;
  wb_mask_t               update_mask;
  wb_mask_t               copy_done_mask;
  wb_mask_t               free_now;
  wb_mask_t               valid_d;

  assign alloc_mask = wb_alloc_valid_i ? wb_mask_t'(1) << wb_alloc_i.wb : '0;
  assign update_mask = wb_update_valid_i ? wb_mask_t'(1) << wb_update_i.wb : '0;
  assign copy_done_mask = wb_copy_done_valid_i ? wb_mask_t'(1) << wb_copy_done_i : '0;

  // RSP IN REGISTER
  // Every flit whose transaction id names a writeback entry is this unit's, whatever its
  // opcode, and the MSHR file takes the others. The flit is registered before its check.
  logic        rsp_valid_q;
  logic        rsp_early_q;
  rsp_out_op_e rsp_op_q;
  txn_t        rsp_txn_q;
  home_tag_t   rsp_htag_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_early_q <= 1'b0;
    end else begin
      rsp_valid_q <= rsp_in_valid_i && (txn_kind_e'(rsp_in_i.txn[TxnW-1]) == TXN_WB);
      rsp_early_q <= !init_done_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_in_valid_i) begin
      rsp_op_q   <= rsp_in_i.op;
      rsp_txn_q  <= rsp_in_i.txn;
      rsp_htag_q <= rsp_in_i.htag;
    end
  end

  // RESPONSE CHECK
  wb_txn_t rsp_txn;
  wb_t     rsp_wb;
  logic    rsp_txn_ok;
  logic    rsp_waited;
  logic    rsp_live;
  logic    rsp_accept;
  logic    rsp_go;
  logic    rsp_stale;
  logic    rsp_err;
  logic    rsp_drop;

  assign rsp_txn = wb_txn_t'(rsp_txn_q);
  assign rsp_wb = rsp_txn.wb;
  assign rsp_txn_ok = (rsp_txn.kind == TXN_WB) && (rsp_txn.zero == '0);

  // Each PUTX is answered once, so the entry must have sent it and have no answer yet
  assign rsp_waited = rsp_txn_ok && valid_q[rsp_wb] && putx_sent_q[rsp_wb] &&
      !go_q[rsp_wb] && !stale_q[rsp_wb] && !err_q[rsp_wb];

  assign rsp_live = rsp_valid_q && !rsp_early_q && !fatal_i;
  assign rsp_accept = rsp_waited && (rsp_op_q inside {RSPO_WB_GO, RSPO_WB_STALE, RSPO_WB_ERR}) &&
      ((rsp_op_q != RSPO_WB_GO) || (state_q[rsp_wb] inside {L2_M, L2_O}));
  assign rsp_go = rsp_live && rsp_accept && (rsp_op_q == RSPO_WB_GO);
  assign rsp_stale = rsp_live && rsp_accept && (rsp_op_q == RSPO_WB_STALE);
  assign rsp_err = rsp_live && rsp_accept && (rsp_op_q == RSPO_WB_ERR);
  assign rsp_drop = rsp_valid_q && (rsp_early_q || (!fatal_i && !rsp_accept));

  // WB_GO OUTPUT
  // A held WB_GO leaves once the victim copy is in. The entry is freed when the data path
  // takes it.
  logic       wbgo_valid_q;
  wbgo_send_t wbgo_q;
  wb_mask_t   go_ready;
  logic       go_load;
  wb_t        go_pick;
  logic       go_taken;

  assign go_ready = valid_q & go_q & ~copy_busy_q & ~sending_q & ~done_q;
  assign go_load  = (go_ready != '0) && (!wbgo_valid_q || wbgo_ready_i);
  assign go_taken = wbgo_valid_q && wbgo_ready_i;

  always_comb begin
    go_pick = '0;
    for (int w = NumWb - 1; w >= 0; w--) begin
      if (go_ready[w]) begin
        go_pick = wb_t'(w);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wbgo_valid_q <= 1'b0;
    end else if (go_load) begin
      wbgo_valid_q <= 1'b1;
    end else if (go_taken) begin
      wbgo_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (go_load) begin
      wbgo_q.wb <= go_pick;
      wbgo_q.data_valid <= state_q[go_pick] inside {L2_M, L2_O};
      wbgo_q.poison <= poison_q[go_pick];
      wbgo_q.htag <= htag_q[go_pick];
      wbgo_q.addr <= addr_q[go_pick];
    end
  end

  assign wbgo_valid_o = wbgo_valid_q;
  assign wbgo_o = wbgo_q;

  // READS OF FORWARDS AND BINV
  // A forward or BINV answered from an entry reads its data later, from the queue of its bank,
  // so the entry is not freed before that read, or a new victim copy could overwrite the data.
  localparam int unsigned ReadCountW = 3;
  logic [NumWb-1:0][ReadCountW-1:0] reads_q;
  wb_mask_t reads_idle;
  wb_mask_t read_start;
  wb_mask_t read_done;

  always_comb begin
    read_start = '0;
    read_done  = '0;
    if (dop_valid_i && dop_i.from_wb && (dop_i.kind inside {DOP_FWD, DOP_BINV})) begin
      read_start[dop_i.wb] = 1'b1;
    end
    if (wb_read_done_valid_i) begin
      read_done[wb_read_done_i] = 1'b1;
    end
    for (int unsigned w = 0; w < NumWb; w++) begin
      reads_idle[w] = (reads_q[w] == '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reads_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWb; w++) begin
        if (read_start[w] != read_done[w]) begin
          reads_q[w] <= read_start[w] ? reads_q[w] + ReadCountW'(1) : reads_q[w] - ReadCountW'(1);
        end
      end
    end
  end

  // ENTRY UPDATE
  // An entry is never freed while its victim copy is under way, because the copy done of the
  // old line would otherwise be taken for the next allocation of the entry.
  // An entry whose line a snoop took before its PUTX left sends no PUTX and is freed.
  wb_mask_t taken;

  always_comb begin
    for (int unsigned w = 0; w < NumWb; w++) begin
      taken[w] = (state_q[w] == L2_I) && !putx_sent_q[w];
    end
  end

  assign free_now = valid_q & reads_idle & ~read_start & ~copy_busy_q & (done_q | stale_q | taken);
  assign valid_d  = (valid_q & ~free_now) | alloc_mask;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      copy_busy_q <= '0;
      putx_sent_q <= '0;
      go_q <= '0;
      stale_q <= '0;
      err_q <= '0;
      sending_q <= '0;
      done_q <= '0;
    end else begin
      done_q <= (done_q & ~free_now) | (go_taken ? wb_mask_t'(1) << wbgo_q.wb : '0);
      valid_q <= valid_d;
      copy_busy_q <= (copy_busy_q & ~copy_done_mask) | alloc_mask;
      putx_sent_q <= (putx_sent_q | putx_sent_i) & ~free_now;
      go_q <= (go_q & ~free_now) | (rsp_go ? wb_mask_t'(1) << rsp_wb : '0);
      stale_q <= (stale_q & ~free_now) | (rsp_stale ? wb_mask_t'(1) << rsp_wb : '0);
      err_q <= err_q | (rsp_err ? wb_mask_t'(1) << rsp_wb : '0);
      sending_q <= (sending_q & ~free_now & ~(go_taken ? wb_mask_t'(1) << wbgo_q.wb : '0)) |
          (go_load ? wb_mask_t'(1) << go_pick : '0);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q  <= '{default: L2_I};
      poison_q <= '0;
    end else begin
      for (int unsigned w = 0; w < NumWb; w++) begin
        if (alloc_mask[w]) begin
          state_q[w]  <= wb_alloc_i.state;
          poison_q[w] <= wb_alloc_i.poison;
        end else if (update_mask[w]) begin
          state_q[w] <= wb_update_i.state;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned w = 0; w < NumWb; w++) begin
      if (alloc_mask[w]) begin
        addr_q[w] <= wb_alloc_i.addr;
      end
      if (rsp_go && (rsp_wb == wb_t'(w))) begin
        htag_q[w] <= rsp_htag_q;
      end
    end
  end

  // PIPELINE VIEW
  logic     avail_q;
  wb_t      avail_idx_q;
  wb_mask_t freed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      avail_q <= 1'b1;
      avail_idx_q <= '0;
      freed_q <= '0;
    end else begin
      avail_q <= (valid_d != '1);
      avail_idx_q <= '0;
      for (int w = NumWb - 1; w >= 0; w--) begin
        if (!valid_d[w]) begin
          avail_idx_q <= wb_t'(w);
        end
      end
      freed_q <= free_now;
    end
  end

  assign wb_valid_o = valid_q;
  assign wb_addr_o = addr_q;
  assign wb_state_o = state_q;
  assign wb_copy_busy_o = copy_busy_q;
  assign wb_poison_o = poison_q;
  assign wb_avail_o = avail_q;
  assign wb_avail_idx_o = avail_idx_q;
  assign wb_free_o = freed_q;

  // PUTX
  assign putx_req_o = valid_q & ~putx_sent_q & ~taken;

  // ERROR EVENTS
  logic        err_valid_q;
  l2_err_evt_t err_evt_q;
  line_addr_t  err_addr;

  assign err_addr = (rsp_txn_ok && valid_q[rsp_wb]) ? addr_q[rsp_wb] : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= rsp_err || rsp_drop;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rsp_err || rsp_drop) begin
      err_evt_q <= '0;
      err_evt_q.cls <= rsp_err ? L2ERR_WB_ERR : L2ERR_PROTOCOL;
      err_evt_q.array <= L2ARR_NONE;
      err_evt_q.set <= line_set(err_addr);
      err_evt_q.addr <= err_addr;
      err_evt_q.syndrome <= {1'b0, rsp_early_q, 3'b000, rsp_op_q};
      err_evt_q.txn <= rsp_txn_q;
    end
  end

  assign wb_err_valid_o = err_valid_q;
  assign wb_err_o = err_evt_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(ReadCountWraps_A,
                   read_start[dop_i.wb] && !read_done[dop_i.wb] && (reads_q[dop_i.wb] == '1))
  `WF_ASSERT_NEVER(ReadDoneUnstarted_A, (read_done & ~read_start & reads_idle) != '0)
  `WF_COVER(FreeWaitsForRead_C, (valid_q & ~reads_idle & (done_q | stale_q)) != '0)
  `WF_ASSERT_KNOWN(AllocValidKnown_A, wb_alloc_valid_i)
  `WF_ASSERT_KNOWN(UpdateValidKnown_A, wb_update_valid_i)
  `WF_ASSERT_KNOWN(CopyDoneValidKnown_A, wb_copy_done_valid_i)
  `WF_ASSERT_KNOWN(PutxSentKnown_A, putx_sent_i)
  `WF_ASSERT_KNOWN(WbgoReadyKnown_A, wbgo_ready_i)
  `WF_ASSERT_KNOWN(RspValidKnown_A, rsp_in_valid_i)
  `WF_ASSERT_IMPLIES(AllocIntoFree_A, wb_alloc_valid_i, !valid_q[wb_alloc_i.wb])
  `WF_ASSERT_IMPLIES(AllocDirty_A, wb_alloc_valid_i, wb_alloc_i.state inside {L2_M, L2_O})
  `WF_ASSERT_IMPLIES(UpdateValid_A, wb_update_valid_i, valid_q[wb_update_i.wb])
  `WF_ASSERT_IMPLIES(UpdateState_A, wb_update_valid_i, wb_update_i.state inside {L2_M, L2_O, L2_I})
  `WF_ASSERT_IMPLIES(UpdateAfterCopy_A, wb_update_valid_i, !copy_busy_q[wb_update_i.wb])
  `WF_ASSERT_IMPLIES(CopyDoneBusy_A, wb_copy_done_valid_i,
                     valid_q[wb_copy_done_i] && copy_busy_q[wb_copy_done_i])
  `WF_ASSERT_NEVER(PutxSentUnasked_A, (putx_sent_i & ~putx_req_o) != '0)
  `WF_ASSERT(PutxSentOne_A, $countones(putx_sent_i) <= 1)
`ifndef FORMAL
  `WF_ASSERT(WbgoStable_A, wbgo_valid_o && !wbgo_ready_i |=> wbgo_valid_o && $stable(wbgo_o))
`endif
  `WF_ASSERT_IMPLIES(WbgoCopied_A, wbgo_valid_o,
                     valid_q[wbgo_o.wb] && go_q[wbgo_o.wb] && !copy_busy_q[wbgo_o.wb])
  `WF_ASSERT(SendingOne_A, $countones(sending_q) <= 1)
  `WF_ASSERT_NEVER(SendingNotOut_A, (sending_q != '0) && !wbgo_valid_q)
  `WF_ASSERT_NEVER(ErrEntryFreed_A, (free_now & err_q) != '0)
  `WF_ASSERT_NEVER(
      FlagsOfFreeEntry_A,
      ((go_q | stale_q | err_q | sending_q | putx_sent_q | copy_busy_q) & ~valid_q) != '0)
  `WF_ASSERT_NEVER(OneAnswer_A, ((go_q & stale_q) | (go_q & err_q) | (stale_q & err_q)) != '0)
  `WF_ASSERT_IMPLIES(FreePulse_A, wb_free_o != '0, (wb_free_o & valid_q) == '0)
  `WF_ASSERT_IMPLIES(AvailFree_A, wb_avail_o, !valid_q[wb_avail_idx_o])
  `WF_ASSERT(AvailAny_A, wb_avail_o == (valid_q != '1))

  // COVER
  `WF_COVER(GoWaitsForCopy_C, rsp_go && copy_busy_q[rsp_wb])
  `WF_COVER(StaleWaitsForCopy_C, rsp_stale && copy_busy_q[rsp_wb])
  `WF_COVER(TakenBeforePutx_C, (valid_q & taken) != '0)
  `WF_COVER(GoAfterForward_C, rsp_go && (state_q[rsp_wb] == L2_O))
  `WF_COVER(StaleAfterTaken_C, rsp_stale && (state_q[rsp_wb] == L2_I))
  `WF_COVER(StaleWhileDirty_C, rsp_stale && (state_q[rsp_wb] inside {L2_M, L2_O}))
  `WF_COVER(WbErr_C, rsp_err)
  `WF_COVER(
      GoToTakenEntry_C,
      rsp_valid_q && !fatal_i && (rsp_op_q == RSPO_WB_GO) && rsp_waited && (state_q[rsp_wb] == L2_I))
  `WF_COVER(UpdateBeforePutx_C, wb_update_valid_i && !putx_sent_q[wb_update_i.wb])
  `WF_COVER(ReuseAfterFree_C, wb_alloc_valid_i && (wb_free_o == alloc_mask))
  `WF_COVER(Full_C, valid_q == '1)
  `WF_COVER(TwoFrees_C, $countones(free_now) == 2)
  `WF_COVER(GoBackToBack_C, go_taken && go_load)

endmodule
