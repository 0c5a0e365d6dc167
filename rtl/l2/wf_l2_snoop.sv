// Snoop queue with its SNP credits, snoop issue to the tag pipeline, and the RSP-out arbiter.
`include "wf_assert.svh"

module wf_l2_snoop
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input agent_t agent_id_i,
    output logic snp_issue_valid_o,
    input logic snp_issue_ready_i,
    output snp_issue_t snp_issue_o,
    input logic snp_res_valid_i,
    input snp_res_t snp_res_i,
    input logic cack_valid_i,
    output logic cack_ready_o,
    input home_tag_t cack_htag_i,
    input slice_id_t cack_slice_i,
    input logic snp_valid_i,
    // verilator lint_off UNUSEDSIGNAL
    // The fabric delivers a copy only to the agents named in the destination mask.
    input snp_flit_t snp_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic snp_crd_rtn_o,
    output logic rsp_out_valid_o,
    output rsp_in_flit_t rsp_out_o,
    output slice_id_t rsp_out_slice_o,
    output logic snp_err_valid_o,
    output l2_err_evt_t snp_err_o
);

  localparam int unsigned Depth = SnpQueueDepth;
  localparam int unsigned OwedW = $clog2(Depth + 1) + 1;

  typedef logic [Depth-1:0] slot_mask_t;

  // SLOTS
  slot_mask_t             valid_q;
  slot_mask_t             issued_q;  // in the issue register or the tag pipeline
  slot_mask_t [Depth-1:0] older_q;  // older_q[i][j]: slot j arrived before slot i
  slot_mask_t [Depth-1:0] wait_q;  // wait_q[i][j]: slot j is older and to the same line
  snp_op_e    [Depth-1:0] op_q;
  agent_t     [Depth-1:0] req_agent_q;
  txn_t       [Depth-1:0] req_txn_q;
  home_tag_t  [Depth-1:0] htag_q;
  line_addr_t [Depth-1:0] addr_q;

  slot_mask_t             free_now;
  slot_mask_t             enq_mask;
  slot_mask_t             same_line;

  // RESULTS
  logic                   res_live;
  slot_mask_t             res_mask;
  logic                   res_retry;
  logic                   res_drop;
  logic                   res_answer;

  assign res_live   = snp_res_valid_i && !fatal_i;
  assign res_mask   = res_live ? slot_mask_t'(1) << snp_res_i.slot : '0;
  assign res_retry  = res_live && snp_res_i.retry;
  assign res_drop   = res_live && !snp_res_i.retry && snp_res_i.drop;
  assign res_answer = res_live && !snp_res_i.retry && !snp_res_i.drop;

  // In fail-stop every slot is emptied at once and no result is taken.
  assign free_now   = fatal_i ? valid_q : (res_retry ? '0 : res_mask);

  // ENQUEUE
  // A snoop with a reserved opcode used a credit and is dropped. One that came without a credit
  // (before init_done or into a full queue) is dropped with nothing to return.
  logic      snp_op_ok;
  logic      snp_sink;
  logic      snp_bad_op;
  logic      snp_no_credit;
  logic      snp_take;
  logic      slot_any;
  snp_slot_t slot_pick;

  assign snp_op_ok = snp_i.op inside {SNP_FWD_S, SNP_FWD_X, SNP_INV, SNP_BINV, SNP_QUERY};
  assign slot_any = (valid_q != '1);
  assign snp_sink = snp_valid_i && init_done_i && fatal_i;
  assign snp_no_credit = snp_valid_i && (!init_done_i || (!fatal_i && !slot_any));
  assign snp_bad_op = snp_valid_i && init_done_i && !fatal_i && slot_any && !snp_op_ok;
  assign snp_take = snp_valid_i && init_done_i && !fatal_i && slot_any && snp_op_ok;

  always_comb begin
    slot_pick = '0;
    for (int s = Depth - 1; s >= 0; s--) begin
      if (!valid_q[s]) begin
        slot_pick = snp_slot_t'(s);
      end
    end
  end

  assign enq_mask = snp_take ? slot_mask_t'(1) << slot_pick : '0;

  for (genvar s = 0; s < Depth; s++) begin : g_same_line
    assign same_line[s] = valid_q[s] && !free_now[s] && (addr_q[s] == snp_i.addr);
  end

  // ISSUE ORDER
  // The oldest slot that is neither issued nor behind an older snoop to its line goes next. A
  // slot stays in the queue until its answer, so a retried snoop still holds back every later
  // snoop to its line.
  slot_mask_t ready;
  slot_mask_t pick;
  snp_slot_t  pick_slot;

  for (genvar s = 0; s < Depth; s++) begin : g_ready
    assign ready[s] = valid_q[s] && !issued_q[s] && (wait_q[s] == '0);
    assign pick[s]  = ready[s] && ((ready & older_q[s]) == '0);
  end

  always_comb begin
    pick_slot = '0;
    for (int unsigned s = 0; s < Depth; s++) begin
      if (pick[s]) begin
        pick_slot = pick_slot | snp_slot_t'(s);
      end
    end
  end

  // ISSUE REGISTER
  logic       issue_valid_q;
  snp_issue_t issue_q;
  logic       issue_load;

  // A COMP_ACK that has waited CackPatience cycles behind answers stops new snoops from
  // issuing, so that the answers of the ops in flight drain and it leaves within a bound.
  localparam int unsigned CackPatience = 2;
  logic [1:0] cack_wait_q;
  logic       cack_first;

  assign cack_first = (cack_wait_q == 2'(CackPatience));
  assign issue_load = !fatal_i && !cack_first && (pick != '0) && (!issue_valid_q || snp_issue_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cack_wait_q <= '0;
    end else if (!cack_valid_i || cack_ready_o) begin
      cack_wait_q <= '0;
    end else if (!cack_first) begin
      cack_wait_q <= cack_wait_q + 2'd1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      issue_valid_q <= 1'b0;
    end else if (fatal_i) begin
      issue_valid_q <= 1'b0;
    end else if (issue_load) begin
      issue_valid_q <= 1'b1;
    end else if (snp_issue_ready_i) begin
      issue_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue_load) begin
      issue_q.slot <= pick_slot;
      issue_q.op <= op_q[pick_slot];
      issue_q.req_agent <= req_agent_q[pick_slot];
      issue_q.req_txn <= req_txn_q[pick_slot];
      issue_q.htag <= htag_q[pick_slot];
      issue_q.addr <= addr_q[pick_slot];
    end
  end

  assign snp_issue_valid_o = issue_valid_q;
  assign snp_issue_o = issue_q;

  // SLOT UPDATE
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      issued_q <= '0;
      older_q  <= '0;
      wait_q   <= '0;
    end else begin
      valid_q  <= (valid_q & ~free_now) | enq_mask;
      issued_q <= (issued_q & ~free_now & ~(res_retry ? res_mask : '0)) | (issue_load ? pick : '0);
      for (int unsigned s = 0; s < Depth; s++) begin
        if (enq_mask[s]) begin
          older_q[s] <= valid_q & ~free_now;
          wait_q[s]  <= same_line;
        end else begin
          older_q[s] <= older_q[s] & ~enq_mask;
          wait_q[s]  <= wait_q[s] & ~free_now;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < Depth; s++) begin
      if (enq_mask[s]) begin
        op_q[s] <= snp_i.op;
        req_agent_q[s] <= snp_i.req_agent;
        req_txn_q[s] <= snp_i.req_txn;
        htag_q[s] <= snp_i.htag;
        addr_q[s] <= snp_i.addr;
      end
    end
  end

  // CREDITS
  // A credit per slot goes back one a cycle from the first cycle of init_done, then one for
  // every slot emptied and every snoop sunk or dropped on its opcode.
  logic             init_seen_q;
  logic [OwedW-1:0] owed_q;
  logic [OwedW-1:0] owed_add;

  always_comb begin
    owed_add = OwedW'($countones(free_now));
    if (snp_sink || snp_bad_op) begin
      owed_add = owed_add + OwedW'(1);
    end
    if (init_done_i && !init_seen_q) begin
      owed_add = owed_add + OwedW'(Depth);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_seen_q <= 1'b0;
      owed_q <= '0;
    end else begin
      init_seen_q <= init_seen_q || init_done_i;
      owed_q <= owed_q - OwedW'(owed_q != '0) + owed_add;
    end
  end

  assign snp_crd_rtn_o = (owed_q != '0);

  // RSP OUT
  // Snoop answers never wait, so COMP_ACK takes only the cycles without one.
  logic         rsp_valid_q;
  rsp_in_flit_t rsp_q;
  slice_id_t    rsp_slice_q;

  assign cack_ready_o = !res_answer;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= res_answer || cack_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_answer) begin
      rsp_q.op <= snp_res_i.answer;
      rsp_q.src <= agent_id_i;
      rsp_q.htag <= htag_q[snp_res_i.slot];
      rsp_slice_q <= line_slice(addr_q[snp_res_i.slot]);
    end else if (cack_valid_i) begin
      rsp_q.op <= RSP_COMP_ACK;
      rsp_q.src <= agent_id_i;
      rsp_q.htag <= cack_htag_i;
      rsp_slice_q <= cack_slice_i;
    end
  end

  assign rsp_out_valid_o = rsp_valid_q;
  assign rsp_out_o = rsp_q;
  assign rsp_out_slice_o = rsp_slice_q;

  // ERROR EVENTS
  // An unexpected snoop and a refused SNP flit can meet in one cycle. Only the unexpected snoop
  // is logged then, because the refused flit already broke the fabric's rules.
  logic        err_valid_q;
  l2_err_evt_t err_evt_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      err_valid_q <= 1'b0;
    end else begin
      err_valid_q <= res_drop || snp_no_credit || snp_bad_op;
    end
  end

  always_ff @(posedge clk_i) begin
    if (res_drop || snp_no_credit || snp_bad_op) begin
      err_evt_q <= '0;
      err_evt_q.cls <= L2ERR_PROTOCOL;
      err_evt_q.array <= L2ARR_NONE;
      if (res_drop) begin
        err_evt_q.set <= line_set(addr_q[snp_res_i.slot]);
        err_evt_q.addr <= addr_q[snp_res_i.slot];
        err_evt_q.txn <= req_txn_q[snp_res_i.slot];
        err_evt_q.syndrome <= {5'b00000, op_q[snp_res_i.slot]};
      end else begin
        err_evt_q.set <= line_set(snp_i.addr);
        err_evt_q.addr <= snp_i.addr;
        err_evt_q.txn <= snp_i.req_txn;
        err_evt_q.syndrome <= {1'b0, snp_no_credit, 3'b000, snp_i.op};
      end
    end
  end

  assign snp_err_valid_o = err_valid_q;
  assign snp_err_o = err_evt_q;

  // ASSERTIONS
`ifndef SYNTHESIS
  // Credits held by the fabric, for the checks only.
  logic [OwedW-1:0] fabric_q;
  logic [OwedW-1:0] occupied;
  logic             order_ok;

  assign occupied = OwedW'($countones(valid_q));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fabric_q <= '0;
    end else begin
      fabric_q <= fabric_q + OwedW'(snp_crd_rtn_o) - OwedW'(snp_valid_i && (fabric_q != '0));
    end
  end

  always_comb begin
    order_ok = 1'b1;
    for (int unsigned s = 0; s < Depth; s++) begin
      if (valid_q[s] && older_q[pick_slot][s] && (addr_q[s] == addr_q[pick_slot])) begin
        order_ok = 1'b0;
      end
    end
  end

  `WF_ASSERT_NEVER(SnpWithoutCredit_A, snp_valid_i && (fabric_q == '0))
  `WF_ASSERT_NEVER(QueueOverflow_A, snp_valid_i && init_done_i && !fatal_i && !slot_any)
  `WF_ASSERT(CreditMax_A, (32'(fabric_q) <= Depth) && (32'(owed_q) <= Depth))
  `WF_ASSERT_IMPLIES(CreditTotal_A, init_seen_q,
                     32'(fabric_q) + 32'(owed_q) + 32'(occupied) == Depth)
  `WF_ASSERT_NEVER(CreditBeforeInit_A, snp_crd_rtn_o && !init_seen_q)
`endif
  `WF_ASSERT_KNOWN(SnpValidKnown_A, snp_valid_i)
  `WF_ASSERT_KNOWN(ResValidKnown_A, snp_res_valid_i)
  `WF_ASSERT_KNOWN(CackValidKnown_A, cack_valid_i)
  `WF_ASSERT_KNOWN(IssueReadyKnown_A, snp_issue_ready_i)
  `WF_ASSERT(PickOne_A, $countones(pick) <= 1)
  `WF_ASSERT(PickWhenReady_A, (pick != '0) == (ready != '0))
  `WF_ASSERT_NEVER(IssuedNotValid_A, (issued_q & ~valid_q) != '0)
  `WF_ASSERT_NEVER(OlderSelf_A, (older_q[pick_slot][pick_slot]) && (pick != '0))
  `WF_ASSERT_IMPLIES(IssueSameLineOrder_A, issue_load, order_ok)
  `WF_ASSERT_IMPLIES(IssueSlotValid_A, snp_issue_valid_o,
                     valid_q[snp_issue_o.slot] && issued_q[snp_issue_o.slot])
  // A result names a slot that the pipeline holds, so every snoop gets exactly one answer
  `WF_ASSERT_IMPLIES(
      ResOfIssued_A, res_live,
      valid_q[snp_res_i.slot] && issued_q[snp_res_i.slot] && !(issue_valid_q && (issue_q.slot == snp_res_i.slot)))
  `WF_ASSERT_NEVER(ResRetryAndDrop_A, snp_res_valid_i && snp_res_i.retry && snp_res_i.drop)
  `WF_ASSERT_NEVER(AnswerInFailStop_A, res_answer && fatal_i)
`ifndef FORMAL
  `WF_ASSERT(IssueStable_A,
             snp_issue_valid_o && !snp_issue_ready_i && !fatal_i |=> snp_issue_valid_o && $stable
             (snp_issue_o))
  `WF_ASSERT(CackHeld_A, cack_valid_i && !cack_ready_o |=> cack_valid_i && $stable(cack_htag_i))
`endif

  // COVER
  `WF_COVER(SameLineWaits_C, (valid_q & ~issued_q & ~ready) != '0)
  `WF_COVER(RetryBehindSameLine_C, res_retry && ((valid_q & ~issued_q & ~ready) != '0))
  `WF_COVER(Retry_C, res_retry)
  `WF_COVER(Dropped_C, res_drop)
  `WF_COVER(QueueFull_C, valid_q == '1)
  `WF_COVER(AnswerBeforeCack_C, res_answer && cack_valid_i)
  `WF_COVER(CackHoldsIssue_C, cack_first && (pick != '0))
  `WF_COVER(FailStopFlush_C, fatal_i && (valid_q != '0))
  `WF_COVER(FailStopSink_C, snp_sink)
  `WF_COVER(EnqueueAndFree_C, snp_take && (free_now != '0))

endmodule
