// Core request table of the L2.
`include "wf_assert.svh"

module wf_l2_core_req
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,
    input logic fatal_i,
    input logic core_req_valid_i,
    output logic core_req_ready_o,
    input core_req_t core_req_i,
    output logic core_rsp_valid_o,
    output core_rsp_t core_rsp_o,
    output logic core_issue_valid_o,
    input logic core_issue_ready_i,
    output core_issue_t core_issue_o,
    input logic core_res_valid_i,
    input core_res_t core_res_i,
    input logic mshr_alloc_valid_i,  // with core_res_i, a miss that took this MSHR
    input mshr_t mshr_alloc_mshr_i,
    input mshr_mask_t mshr_free_i,
    input wb_mask_t wb_free_i,
    input logic fill_ready_valid_i,
    input mshr_t fill_ready_mshr_i,
    input grant_e fill_ready_grant_i,
    input logic fill_ready_error_i,
    input logic fill_ready_upg_i,
    output logic fill_done_valid_o,
    output mshr_t fill_done_mshr_o,
    output logic fill_done_stored_o,
    output logic fbop_valid_o,
    input logic fbop_ready_i,
    output fbop_t fbop_o,
    input logic sd_rd_en_i,
    input core_id_t sd_rd_id_i,
    output data_t sd_rd_data_o,
    output strobe_t sd_rd_strobe_o,
    input logic dp_rsp_valid_i,
    input core_rsp_t dp_rsp_i
);

  localparam int unsigned StoreW = DataW + StrobeW;
  localparam int unsigned PickIssue = 0;
  localparam int unsigned PickError = 1;

  typedef enum logic [2:0] {
    ENT_WAIT      = 3'd0,  // waits for its turn in the pipeline
    ENT_ISSUED    = 3'd1,
    ENT_PARK_MSHR = 3'd2,
    ENT_PARK_WB   = 3'd3,
    ENT_PARK_RES  = 3'd4,
    ENT_PENDING   = 3'd5,  // the data path answers
    ENT_ERROR     = 3'd6   // the table answers with an error
  } entry_state_e;

  function automatic core_id_t onehot_id(core_mask_t mask);
    core_id_t id;
    id = '0;
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      if (mask[i]) begin
        id = id | core_id_t'(i);
      end
    end
    return id;
  endfunction

  // ENTRIES
  // An entry is linked to the requests of its line that came just before and just after it.
  // It may issue only without a predecessor, and the youngest of a line has no successor.
  core_mask_t valid_q;
  core_mask_t valid_d;
  entry_state_e [NumCoreReq-1:0] state_q;
  entry_state_e [NumCoreReq-1:0] state_d;
  core_mask_t has_pred_q;
  core_mask_t has_pred_d;
  core_id_t [NumCoreReq-1:0] pred_q;
  core_id_t [NumCoreReq-1:0] pred_d;
  core_mask_t has_succ_q;
  core_mask_t has_succ_d;
  core_id_t [NumCoreReq-1:0] succ_q;
  core_id_t [NumCoreReq-1:0] succ_d;
  mshr_t [NumCoreReq-1:0] park_q;  // MSHR, or writeback entry in the low bits
  mshr_t [NumCoreReq-1:0] park_d;
  core_op_e [NumCoreReq-1:0] op_q;
  half_addr_t [NumCoreReq-1:0] addr_q;

  // ACCEPT REGISTER
  logic accept;
  logic acc_valid_q;
  core_issue_t acc_q;
  core_mask_t acc_mask;

  assign accept = core_req_valid_i && core_req_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      acc_valid_q <= 1'b0;
      acc_q <= '0;
    end else begin
      acc_valid_q <= accept;
      if (accept) begin
        acc_q <= '{id: core_req_i.id, op: core_req_i.op, addr: core_req_i.addr};
      end
    end
  end

  always_comb begin
    acc_mask = '0;
    acc_mask[acc_q.id] = acc_valid_q;
  end

  assign core_req_ready_o = init_done_i && !(&(valid_q | acc_mask));

  // STORE DATA
  logic [StoreW-1:0] store_rdata;

  wf_ram_1r1w #(
      .Depth(NumCoreReq),
      .Width(StoreW)
  ) u_store_data (
      .clk_i  (clk_i),
      .we_i   (accept && (core_req_i.op == CORE_STORE)),
      .waddr_i(core_req_i.id),
      .wdata_i({core_req_i.strobe, core_req_i.data}),
      .re_i   (sd_rd_en_i),
      .raddr_i(sd_rd_id_i),
      .rdata_o(store_rdata)
  );

  assign {sd_rd_strobe_o, sd_rd_data_o} = store_rdata;

  // SAME-LINE CHAIN
  line_addr_t acc_line;
  core_mask_t tail_match;
  logic tail_found;
  core_id_t tail_id;

  assign acc_line = half_line(acc_q.addr);

  always_comb begin
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      tail_match[i] = valid_q[i] && !has_succ_q[i] && (half_line(addr_q[i]) == acc_line);
    end
  end

  assign tail_found = acc_valid_q && (tail_match != '0);
  assign tail_id = onehot_id(tail_match);

  // AGE ORDER
  core_mask_t [1:0] pick_req;
  core_mask_t [1:0] pick;

  wf_l2_core_req_age #(
      .NumPick(2)
  ) u_age (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .alloc_i(acc_valid_q),
      .alloc_id_i(acc_q.id),
      .req_i(pick_req),
      .oldest_o(pick)
  );

  // FILL WALK
  core_mask_t parked;
  core_mask_t waiting;
  core_mask_t issued;
  core_mask_t store;
  core_mask_t half;
  core_mask_t walk_cur;
  core_mask_t walk_take;
  core_mask_t walk_perform;
  core_mask_t walk_fail;

  always_comb begin
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      parked[i]  = valid_q[i] && (state_q[i] == ENT_PARK_MSHR);
      waiting[i] = valid_q[i] && (state_q[i] == ENT_WAIT);
      issued[i]  = valid_q[i] && (state_q[i] == ENT_ISSUED);
      store[i]   = op_q[i] == CORE_STORE;
      half[i]    = addr_q[i][0];
    end
  end

  wf_l2_core_req_walk u_walk (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .fatal_i(fatal_i),
      .fill_ready_valid_i(fill_ready_valid_i),
      .fill_ready_mshr_i(fill_ready_mshr_i),
      .fill_ready_grant_i(fill_ready_grant_i),
      .fill_ready_error_i(fill_ready_error_i),
      .fill_ready_upg_i(fill_ready_upg_i),
      .fill_done_valid_o(fill_done_valid_o),
      .fill_done_mshr_o(fill_done_mshr_o),
      .fill_done_stored_o(fill_done_stored_o),
      .fbop_valid_o(fbop_valid_o),
      .fbop_ready_i(fbop_ready_i),
      .fbop_o(fbop_o),
      .parked_i(parked),
      .park_mshr_i(park_q),
      .waiting_i(waiting),
      .issued_i(issued),
      .store_i(store),
      .half_i(half),
      .has_succ_i(has_succ_q),
      .succ_i(succ_q),
      .cur_o(walk_cur),
      .take_o(walk_take),
      .perform_o(walk_perform),
      .fail_o(walk_fail)
  );

  // ISSUE
  // A request accepted in the last cycle goes straight from the accept register when it has no
  // predecessor and no table entry is ready. It is the youngest, so age order holds.
  core_mask_t eligible;
  logic issue_any;
  logic bypass;
  logic issue_fire;
  core_issue_t issue_entry;

  always_comb begin
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      eligible[i] = waiting[i] && !has_pred_q[i] && !walk_cur[i] && !fatal_i;
    end
  end

  assign pick_req[PickIssue] = eligible;
  assign issue_any = eligible != '0;
  assign bypass = acc_valid_q && !tail_found && !issue_any && !fatal_i;

  always_comb begin
    issue_entry = '0;
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      if (pick[PickIssue][i]) begin
        issue_entry.id   = issue_entry.id | core_id_t'(i);
        issue_entry.op   = core_op_e'(issue_entry.op | op_q[i]);
        issue_entry.addr = issue_entry.addr | addr_q[i];
      end
    end
  end

  assign core_issue_valid_o = issue_any || bypass;
  assign core_issue_o = issue_any ? issue_entry : acc_q;
  assign issue_fire = core_issue_valid_o && core_issue_ready_i;

  // CORE RESPONSES
  // Data path responses cannot be stalled, so the table's own error answers take free cycles.
  core_mask_t error_ready;
  logic error_any;
  core_id_t error_id;
  logic done;
  core_id_t done_id;

  always_comb begin
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      error_ready[i] = valid_q[i] && (state_q[i] == ENT_ERROR);
    end
  end

  assign pick_req[PickError] = error_ready;
  assign error_any = error_ready != '0;
  assign error_id = onehot_id(pick[PickError]);

  assign done = dp_rsp_valid_i || error_any;
  assign done_id = dp_rsp_valid_i ? dp_rsp_i.id : error_id;

  assign core_rsp_valid_o = done;
  assign core_rsp_o = dp_rsp_valid_i ? dp_rsp_i : '{id: error_id, error: 1'b1, data: '0};

  // RECENT FREES
  // A park decided on a resource that was freed while the result was on its way would wait for
  // a wake-up that has passed, so the result is taken as a wake-up instead. The window covers a
  // check up to two cycles before the result. An MSHR that the result itself allocated is new,
  // whatever an earlier use of it did.
  mshr_mask_t mshr_free_q1;
  mshr_mask_t mshr_free_q2;
  wb_mask_t   wb_free_q1;
  wb_mask_t   wb_free_q2;
  mshr_mask_t mshr_recent;
  wb_mask_t   wb_recent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_free_q1 <= '0;
      mshr_free_q2 <= '0;
      wb_free_q1   <= '0;
      wb_free_q2   <= '0;
    end else begin
      mshr_free_q1 <= mshr_free_i;
      mshr_free_q2 <= mshr_free_q1;
      wb_free_q1   <= wb_free_i;
      wb_free_q2   <= wb_free_q1;
    end
  end

  assign mshr_recent = mshr_free_i | mshr_free_q1 | mshr_free_q2;
  assign wb_recent   = wb_free_i | wb_free_q1 | wb_free_q2;

  // PIPELINE RESULT
  entry_state_e res_state;
  logic res_park;
  logic res_alloc;
  logic any_free;

  assign any_free  = (mshr_free_i != '0) || (wb_free_i != '0);
  assign res_alloc = mshr_alloc_valid_i && (mshr_alloc_mshr_i == core_res_i.mshr);
  assign res_park  = core_res_i.outcome inside {CRES_PARK_MSHR, CRES_PARK_WB, CRES_PARK_RES};

  always_comb begin
    unique case (core_res_i.outcome)
      CRES_HIT: res_state = ENT_PENDING;
      CRES_PARK_MSHR: begin
        res_state = (mshr_recent[core_res_i.mshr] && !res_alloc) ? ENT_WAIT : ENT_PARK_MSHR;
      end
      CRES_PARK_WB: res_state = wb_recent[core_res_i.wb] ? ENT_WAIT : ENT_PARK_WB;
      CRES_PARK_RES:
      res_state = ((mshr_recent != '0) || (wb_recent != '0)) ? ENT_WAIT : ENT_PARK_RES;
      CRES_RETRY: res_state = ENT_WAIT;
      default: res_state = ENT_ERROR;
    endcase
    if (fatal_i && (core_res_i.outcome != CRES_HIT)) begin
      res_state = ENT_ERROR;
    end
  end

  // LINKS OF A NEW REQUEST
  // A predecessor answered in this cycle is skipped, and the new request takes its predecessor.
  logic tail_done;
  logic new_has_pred;
  core_id_t new_pred;

  assign tail_done = done && (done_id == tail_id);
  assign new_has_pred = tail_found && (!tail_done || has_pred_q[tail_id]);
  assign new_pred = tail_done ? pred_q[tail_id] : tail_id;

  // NEXT STATE
  always_comb begin
    valid_d = valid_q;
    state_d = state_q;
    has_pred_d = has_pred_q;
    pred_d = pred_q;
    has_succ_d = has_succ_q;
    succ_d = succ_q;
    park_d = park_q;

    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      // Pipeline result
      if (core_res_valid_i && (core_res_i.id == core_id_t'(i))) begin
        state_d[i] = res_state;
        park_d[i] = (core_res_i.outcome == CRES_PARK_WB) ? mshr_t'(core_res_i.wb) : core_res_i.mshr;
      end

      // Wake-ups
      unique case (state_q[i])
        ENT_PARK_MSHR: begin
          if (mshr_free_i[park_q[i]]) begin
            state_d[i] = ENT_WAIT;
          end
        end
        ENT_PARK_WB: begin
          if (wb_free_i[wb_t'(park_q[i])]) begin
            state_d[i] = ENT_WAIT;
          end
        end
        ENT_PARK_RES: begin
          if (any_free) begin
            state_d[i] = ENT_WAIT;
          end
        end
        default: ;
      endcase

      // Issue and walk
      if (issue_fire && issue_any && pick[PickIssue][i]) begin
        state_d[i] = ENT_ISSUED;
      end
      if (walk_take[i]) begin
        state_d[i] = ENT_WAIT;
      end
      if (walk_perform[i]) begin
        state_d[i] = ENT_PENDING;
      end
      if (walk_fail[i]) begin
        state_d[i] = ENT_ERROR;
      end

      // Fail-stop answers every request that is not in the pipeline, the data path or the walk
      if (fatal_i && !walk_cur[i]
          && (state_q[i] inside {ENT_WAIT, ENT_PARK_MSHR, ENT_PARK_WB, ENT_PARK_RES})) begin
        state_d[i] = ENT_ERROR;
      end

      // Answered request leaves its chain
      if (done && (done_id == core_id_t'(i))) begin
        valid_d[i] = 1'b0;
      end
      if (done && has_succ_q[done_id] && (succ_q[done_id] == core_id_t'(i))) begin
        has_pred_d[i] = has_pred_q[done_id];
        pred_d[i] = pred_q[done_id];
      end
      if (done && has_pred_q[done_id] && (pred_q[done_id] == core_id_t'(i))) begin
        has_succ_d[i] = has_succ_q[done_id];
        succ_d[i] = succ_q[done_id];
      end

      // New request joins the tail of its line
      if (acc_valid_q && new_has_pred && (new_pred == core_id_t'(i))) begin
        has_succ_d[i] = 1'b1;
        succ_d[i] = acc_q.id;
      end
      if (acc_mask[i]) begin
        valid_d[i] = 1'b1;
        state_d[i] = (bypass && issue_fire) ? ENT_ISSUED : fatal_i ? ENT_ERROR : ENT_WAIT;
        has_pred_d[i] = new_has_pred;
        pred_d[i] = new_pred;
        has_succ_d[i] = 1'b0;
        succ_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      state_q <= '0;
      has_pred_q <= '0;
      pred_q <= '0;
      has_succ_q <= '0;
      succ_q <= '0;
      park_q <= '0;
    end else begin
      valid_q <= valid_d;
      state_q <= state_d;
      has_pred_q <= has_pred_d;
      pred_q <= pred_d;
      has_succ_q <= has_succ_d;
      succ_q <= succ_d;
      park_q <= park_d;
    end
  end

  always_ff @(posedge clk_i) begin
    if (acc_valid_q) begin
      op_q[acc_q.id]   <= acc_q.op;
      addr_q[acc_q.id] <= acc_q.addr;
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(AcceptBeforeInit_A, core_req_ready_o && !init_done_i)
  `WF_ASSERT_NEVER(AcceptBusyId_A,
                   accept && ((valid_q | acc_mask) & (core_mask_t'(1) << core_req_i.id)) != '0)
  `WF_ASSERT_IMPLIES(ResultForIssued_A, core_res_valid_i,
                     valid_q[core_res_i.id] && (state_q[core_res_i.id] == ENT_ISSUED))
  `WF_ASSERT_IMPLIES(ResponseForPending_A, dp_rsp_valid_i,
                     valid_q[dp_rsp_i.id] && (state_q[dp_rsp_i.id] == ENT_PENDING))
  `WF_ASSERT(OneTailPerLine_A, $onehot0(tail_match))
  `WF_ASSERT_IMPLIES(WalkOnWaiting_A, walk_take != '0, (walk_take & ~parked) == '0)
  `WF_ASSERT_NEVER(IssueWhileFatal_A, core_issue_valid_o && fatal_i)
  `WF_ASSERT_KNOWN(ReqValidKnown_A, core_req_valid_i)
  `WF_ASSERT_KNOWN(ResValidKnown_A, core_res_valid_i)
  `WF_ASSERT_IMPLIES(AllocWithPark_A, mshr_alloc_valid_i,
                     core_res_valid_i && (core_res_i.outcome inside {CRES_PARK_MSHR, CRES_ERROR}))
  `WF_ASSERT_KNOWN(DpRspValidKnown_A, dp_rsp_valid_i)
  `WF_ASSERT_KNOWN(RspKnown_A, core_rsp_valid_o ? core_rsp_o : '0)

  for (genvar i = 0; i < NumCoreReq; i++) begin : g_entry_check
    `WF_ASSERT_IMPLIES(
        PredLinked_A, valid_q[i] && has_pred_q[i],
        valid_q[pred_q[i]] && has_succ_q[pred_q[i]] && (succ_q[pred_q[i]] == core_id_t'(i)))
    `WF_ASSERT_IMPLIES(
        SuccLinked_A, valid_q[i] && has_succ_q[i],
        valid_q[succ_q[i]] && has_pred_q[succ_q[i]] && (pred_q[succ_q[i]] == core_id_t'(i)))
  end

  // COVERAGE
  `WF_COVER(BypassIssue_C, bypass && issue_fire)
  `WF_COVER(JoinAnsweredTail_C, acc_valid_q && tail_done)
  `WF_COVER(ParkAfterFree_C, core_res_valid_i && res_park && (res_state == ENT_WAIT))
  `WF_COVER(ErrorWaitsForData_C, dp_rsp_valid_i && error_any)
  `WF_COVER(FatalWithParked_C, fatal_i && (parked != '0))
  `WF_COVER(TableFull_C, &valid_q)

endmodule
