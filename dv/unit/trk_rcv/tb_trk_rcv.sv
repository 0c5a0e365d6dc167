// Unit testbench of the request ingress and tracker table for recovery trackers and failed owners.

module tb_trk_rcv;
  import wf_cfg_pkg::*;
  import wf_pkg::*;

  localparam int unsigned PipeDepth = 3;
  localparam int unsigned ReadDelay = 5;
  localparam int unsigned AckDelay = 3;
  localparam int unsigned AckWaitLimit = 8;
  localparam trk_mask_t RcvMask = trk_mask_t'(((64'd1 << NumRcvTrk) - 64'd1) << RcvTrkBase);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cycle = 0;

  always #1 clk = ~clk;

  always @(posedge clk) cycle <= cycle + 1;

  // DUT SIGNALS
  slice_id_t slice_id;
  logic init_done;
  logic req_valid;
  req_flit_t req;
  logic [NumReqClasses-1:0] req_crd_rtn;
  trk_mask_t gen_free;
  logic gen_any;
  logic hoff_free;
  logic [NumRcvTrk-1:0] rcv_free;
  logic rcv_req_valid;
  local_addr_t rcv_req_addr;
  logic rcv_req_ready;
  logic alloc_valid;
  alloc_kind_e alloc_kind;
  trk_t alloc_trk;
  req_flit_t alloc_req;
  set_t alloc_set;
  way_t alloc_way;
  logic alloc_way_valid;
  logic alloc_reuse;
  logic new_op_valid;
  sf_op_t new_op;
  logic new_op_ready;
  logic res_valid;
  sf_result_t res;
  way_mask_t held_ways;
  logic rel_valid;
  home_idx_t rel_idx;
  logic [NumHomeIdx-1:0] rel_sel;
  logic [NumHomeIdx-1:0] rel_fast;
  logic [NumHomeIdx-1:0] holder_waiter;
  logic [1:0] move_valid;
  trk_t [1:0] move_trk;
  logic [1:0][CwW-1:0] move_cw;
  logic ingress_err_valid;
  err_evt_t ingress_err;
  logic rpl_valid;
  sf_op_t rpl_op;
  logic rpl_ready;
  logic issue_valid;
  trk_t issue_trk;
  logic binv_avail;
  trk_t binv_trk;
  trk_mask_t parked;
  logic [NumHomeIdx-1:0][EpochW-1:0] epochs;
  agent_t [NumHomeIdx-1:0] expect_agents;
  trk_mask_t snp_timeout;
  trk_mask_t snp_hold;
  trk_mask_t snp_done;
  logic [NumHomeIdx-1:0] comp_ack;
  logic [NumHomeIdx-1:0] ack_wait;
  logic qry_start_valid;
  trk_t qry_start_trk;
  local_addr_t qry_start_addr;
  logic qry_done_valid;
  trk_t qry_done_trk;
  agent_mask_t qry_holders;
  logic qry_owner_valid;
  agent_t qry_owner;
  logic qry_owner_dirty;
  logic ar_valid;
  trk_t ar_trk;
  local_addr_t ar_addr;
  logic ar_ready;
  trk_mask_t rd_done;
  trk_mask_t rd_poison;
  logic dout_valid;
  trk_t dout_trk;
  dout_job_t dout_job;
  trk_mask_t dout_done;
  agent_t dout_agent;
  logic wb_rsv_valid;
  trk_t wb_rsv_trk;
  local_addr_t wb_rsv_addr;
  logic wb_cancel_valid;
  trk_t wb_cancel_trk;
  logic wb_poison_valid;
  trk_t wb_poison_trk;
  agent_mask_t failed_mask;
  logic rsp_out_valid;
  rsp_out_flit_t rsp_out;
  logic trk_err_valid;
  err_evt_t trk_err;

  // DUT
  wf_req_ingress u_ingress (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slice_id_i       (slice_id),
      .init_done_i      (init_done),
      .failed_mask_i    (failed_mask),
      .req_valid_i      (req_valid),
      .req_i            (req),
      .req_crd_rtn_o    (req_crd_rtn),
      .gen_free_i       (gen_free),
      .gen_any_i        (gen_any),
      .hoff_free_i      (hoff_free),
      .rcv_free_i       (rcv_free),
      .rcv_req_valid_i  (rcv_req_valid),
      .rcv_req_addr_i   (rcv_req_addr),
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
      .new_op_ready_i   (new_op_ready),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .held_set_i       ('0),
      .held_ways_o      (held_ways),
      .rel_valid_i      (rel_valid),
      .rel_idx_i        (rel_idx),
      .rel_sel_i        (rel_sel),
      .rel_fast_i       (rel_fast),
      .holder_waiter_o  (holder_waiter),
      .move_valid_i     (move_valid),
      .move_trk_i       (move_trk),
      .move_cw_i        (move_cw),
      .err_valid_o      (ingress_err_valid),
      .err_o            (ingress_err)
  );

  wf_tracker_table u_table (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .slice_id_i       (slice_id),
      .init_done_i      (init_done),
      .gen_free_o       (gen_free),
      .gen_any_o        (gen_any),
      .hoff_free_o      (hoff_free),
      .rcv_free_o       (rcv_free),
      .alloc_valid_i    (alloc_valid),
      .alloc_kind_i     (alloc_kind),
      .alloc_trk_i      (alloc_trk),
      .alloc_req_i      (alloc_req),
      .alloc_set_i      (alloc_set),
      .alloc_way_i      (alloc_way),
      .alloc_way_valid_i(alloc_way_valid),
      .alloc_reuse_i    (alloc_reuse),
      .rel_valid_o      (rel_valid),
      .rel_idx_o        (rel_idx),
      .rel_sel_o        (rel_sel),
      .rel_fast_o       (rel_fast),
      .holder_waiter_i  (holder_waiter),
      .rcv_leave_i      (rcv_req_ready),
      .move_valid_o     (move_valid),
      .move_trk_o       (move_trk),
      .move_cw_o        (move_cw),
      .rpl_valid_o      (rpl_valid),
      .rpl_op_o         (rpl_op),
      .rpl_ready_i      (rpl_ready),
      .issue_valid_i    (issue_valid),
      .issue_trk_i      (issue_trk),
      .binv_avail_o     (binv_avail),
      .binv_trk_o       (binv_trk),
      .parked_o         (parked),
      .res_valid_i      (res_valid),
      .res_i            (res),
      .epochs_o         (epochs),
      .agents_o         (expect_agents),
      .snp_hold_o       (snp_hold),
      .owner_fwded_i    ('0),
      .owner_nodata_i   ('0),
      .binv_dirty_i     ('0),
      .snp_done_i       (snp_done),
      .snp_timeout_i    (snp_timeout),
      .comp_ack_i       (comp_ack),
      .ack_wait_o       (ack_wait),
      .qry_start_valid_o(qry_start_valid),
      .qry_start_trk_o  (qry_start_trk),
      .qry_start_addr_o (qry_start_addr),
      .qry_done_valid_i (qry_done_valid),
      .qry_done_trk_i   (qry_done_trk),
      .qry_holders_i    (qry_holders),
      .qry_owner_valid_i(qry_owner_valid),
      .qry_owner_i      (qry_owner),
      .qry_owner_dirty_i(qry_owner_dirty),
      .ar_valid_o       (ar_valid),
      .ar_trk_o         (ar_trk),
      .ar_addr_o        (ar_addr),
      .ar_ready_i       (ar_ready),
      .rd_done_i        (rd_done),
      .rd_poison_i      (rd_poison),
      .dout_valid_o     (dout_valid),
      .dout_trk_o       (dout_trk),
      .dout_job_o       (dout_job),
      .dout_ready_i     (1'b1),
      .dout_done_i      (dout_done),
      .dout_agent_i     (dout_agent),
      .wb_rsv_valid_o   (wb_rsv_valid),
      .wb_rsv_trk_o     (wb_rsv_trk),
      .wb_rsv_addr_o    (wb_rsv_addr),
      .wb_rsv_ready_i   (1'b1),
      .wb_cancel_valid_o(wb_cancel_valid),
      .wb_cancel_trk_o  (wb_cancel_trk),
      .wb_poison_valid_o(wb_poison_valid),
      .wb_poison_trk_o  (wb_poison_trk),
      .wb_data_i        ('0),
      .wb_clean_i       ('0),
      .din_open_o       (),
      .wait_expired_o   (),
      .failed_mask_i    (failed_mask),
      .timeout_cycles_i (16'd0),
      .rsp_out_valid_o  (rsp_out_valid),
      .rsp_out_o        (rsp_out),
      .err_valid_o      (trk_err_valid),
      .err_o            (trk_err)
  );

  // SCORE
  int unsigned passed = 0;
  int unsigned failed = 0;
  string test_name = "reset";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] %s", test_name, what);
    end
  endfunction

  function automatic local_addr_t la(int set, int tag);
    return local_addr_t'({tag_t'(tag), set_t'(set)});
  endfunction

  function automatic agent_mask_t agent_bit(int agent);
    return agent_mask_t'(1) << agent;
  endfunction

  // PIPELINE MODEL
  // Every op of a line takes the next result planned for that line, else a plain completion.
  typedef struct {
    sf_outcome_e outcome;
    cpl_kind_e   cpl;
    bit          mem_read;
    grant_e      grant;
    bit          poison;
    bit          binv;
    local_addr_t binv_addr;
    agent_mask_t binv_mask;
    bit          binv_poison;
  } plan_t;

  typedef struct {
    int unsigned when;
    sf_op_t      op;
  } op_log_t;

  plan_t plans[local_addr_t][$];
  op_log_t ops_seen[$];
  sf_op_t pipe_op[PipeDepth];
  logic pipe_valid[PipeDepth];

  function automatic plan_t plan_done(cpl_kind_e cpl, bit mem_read);
    plan_t p;
    p.outcome = RES_DONE;
    p.cpl = cpl;
    p.mem_read = mem_read;
    p.grant = GRANT_E;
    p.poison = 0;
    p.binv = 0;
    p.binv_addr = '0;
    p.binv_mask = '0;
    p.binv_poison = 0;
    return p;
  endfunction

  function automatic plan_t plan_wait(sf_outcome_e outcome);
    plan_t p;
    p = plan_done(CPL_NONE, 0);
    p.outcome = outcome;
    return p;
  endfunction

  function automatic sf_result_t decide(sf_op_t op);
    sf_result_t r;
    plan_t p;
    if (plans.exists(op.addr) && plans[op.addr].size() > 0) begin
      p = plans[op.addr].pop_front();
    end else begin
      p = plan_done(op.op == REQ_RCV ? CPL_NONE : CPL_DAT, op.op != REQ_RCV);
    end
    r = '0;
    r.kind = op.kind;
    r.trk = op.trk;
    r.outcome = p.outcome;
    r.op = op.op;
    r.agent = op.agent;
    r.txn = op.txn;
    r.addr = op.addr;
    r.set = local_set(op.addr);
    r.way = '0;
    r.way_valid = p.outcome == RES_DONE;
    r.mem_read = p.mem_read;
    r.cpl = p.cpl;
    r.grant = p.grant;
    r.poison = p.poison;
    if (p.binv) begin
      r.binv_valid = 1'b1;
      r.binv_trk = binv_trk;
      r.binv_addr = p.binv_addr;
      r.binv_mask = p.binv_mask;
      r.binv_poison = p.binv_poison;
    end
    return r;
  endfunction

  // The entrance stalls one cycle in three, so ops wait in the replay and op registers.
  logic pipe_ready;

  assign pipe_ready = cycle % 3 != 0;
  assign rpl_ready = pipe_ready;
  assign new_op_ready = pipe_ready && !rpl_valid;
  assign issue_valid = pipe_ready && (rpl_valid || new_op_valid);
  assign issue_trk = rpl_valid ? rpl_op.trk : new_op.trk;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < PipeDepth; s++) pipe_valid[s] <= 1'b0;
      res_valid <= 1'b0;
      res <= '0;
    end else begin
      pipe_valid[0] <= issue_valid;
      pipe_op[0] <= rpl_valid ? rpl_op : new_op;
      if (issue_valid) ops_seen.push_back('{cycle, rpl_valid ? rpl_op : new_op});
      for (int s = 1; s < PipeDepth; s++) begin
        pipe_valid[s] <= pipe_valid[s-1];
        pipe_op[s] <= pipe_op[s-1];
      end
      res_valid <= pipe_valid[PipeDepth-1];
      if (pipe_valid[PipeDepth-1]) res <= decide(pipe_op[PipeDepth-1]);
    end
  end

  // SNOOP MODEL
  // QUERY answers are planned per line. A BINV keeps its tracker busy for binv_delay cycles.
  typedef struct {
    agent_mask_t holders;
    bit          owner_valid;
    agent_t      owner;
    bit          dirty;
  } answer_t;

  typedef struct {
    int unsigned when;
    trk_t        trk;
    local_addr_t addr;
  } qry_log_t;

  answer_t answers[local_addr_t];
  bit qry_timeout[local_addr_t];  // the QUERY of the line ends by a timeout
  qry_log_t qry_seen[$];
  qry_log_t qry_pending[$];
  int unsigned qry_delay = 8;
  int unsigned binv_delay = 0;
  int unsigned snp_busy[NumTrk];
  int unsigned binv_load_when[NumTrk];

  always_comb begin
    for (int t = 0; t < NumTrk; t++) snp_done[t] = snp_busy[t] == 0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int t = 0; t < NumTrk; t++) snp_busy[t] <= 0;
      qry_done_valid <= 1'b0;
      snp_timeout <= '0;
    end else begin
      for (int t = 0; t < NumTrk; t++) if (snp_busy[t] != 0) snp_busy[t] <= snp_busy[t] - 1;
      if (res_valid && res.binv_valid) begin
        snp_busy[res.binv_trk] <= binv_delay;
        binv_load_when[res.binv_trk] <= cycle;
      end
      if (qry_start_valid) begin
        qry_seen.push_back('{cycle, qry_start_trk, qry_start_addr});
        qry_pending.push_back('{cycle + qry_delay, qry_start_trk, qry_start_addr});
      end
      qry_done_valid <= 1'b0;
      snp_timeout <= '0;
      if (qry_pending.size() > 0 && qry_pending[0].when <= cycle) begin
        answer_t a;
        a = answers.exists(qry_pending[0].addr) ? answers[qry_pending[0].addr] : '{'0, 0, '0, 0};
        if (qry_timeout.exists(qry_pending[0].addr)) snp_timeout[qry_pending[0].trk] <= 1'b1;
        qry_done_valid  <= 1'b1;
        qry_done_trk    <= qry_pending[0].trk;
        qry_holders     <= a.holders;
        qry_owner_valid <= a.owner_valid;
        qry_owner       <= a.owner;
        qry_owner_dirty <= a.dirty;
        void'(qry_pending.pop_front());
      end
    end
  end

  // MEMORY MODEL
  // A poisoned write of a line stays in the writeback buffer for a while and holds reads of
  // that line, and later reads of the line return poison.
  typedef struct {
    int unsigned when;
    trk_t        trk;
    local_addr_t addr;
  } mem_log_t;

  mem_log_t ar_seen[$];
  mem_log_t rsv_seen[$];
  mem_log_t poison_seen[$];
  mem_log_t reads[$];
  mem_log_t douts_done[$];
  agent_t dout_dests[$];
  typedef struct {
    int unsigned when;
    trk_t        trk;
    dout_job_t   job;
  } dout_log_t;
  dout_log_t dout_seen[$];
  typedef struct {
    int unsigned when;
    home_idx_t   idx;
  } ack_log_t;
  ack_log_t acks[$];
  bit mem_poisoned[local_addr_t];
  int unsigned wb_until[local_addr_t];
  local_addr_t rsv_line[NumTrk];
  int unsigned rcv_outputs = 0;
  int unsigned err_events = 0;
  int unsigned err_expected = 0;
  int unsigned wb_errs = 0;
  err_evt_t ingress_err_seen;

  always_comb begin
    ar_ready = 1'b1;
    if (wb_until.exists(ar_addr) && wb_until[ar_addr] > cycle) ar_ready = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_done   <= '0;
      rd_poison <= '0;
      dout_done <= '0;
      comp_ack  <= '0;
    end else begin
      rd_done   <= '0;
      rd_poison <= '0;
      dout_done <= '0;
      comp_ack  <= '0;
      if (ar_valid && ar_ready) begin
        ar_seen.push_back('{cycle, ar_trk, ar_addr});
        reads.push_back('{cycle + ReadDelay, ar_trk, ar_addr});
      end
      if (reads.size() > 0 && reads[0].when <= cycle) begin
        rd_done[reads[0].trk]   <= 1'b1;
        rd_poison[reads[0].trk] <= mem_poisoned.exists(reads[0].addr);
        void'(reads.pop_front());
      end
      if (dout_valid) begin
        dout_seen.push_back('{cycle, dout_trk, dout_job});
        douts_done.push_back('{cycle + 2, dout_trk, '0});
        dout_dests.push_back(dout_job.dest);
        acks.push_back('{cycle + AckDelay, dout_job.htag.idx});
      end
      if (douts_done.size() > 0 && douts_done[0].when <= cycle) begin
        dout_done[douts_done[0].trk] <= 1'b1;
        dout_agent <= dout_dests.pop_front();
        void'(douts_done.pop_front());
      end
      // The snoop unit passes a COMP_ACK only to an index that waits for one, and an error
      // completion needs none, so an ACK that finds no wait within a few cycles is dropped.
      if (acks.size() > 0 && acks[0].when <= cycle) begin
        if (ack_wait[acks[0].idx]) begin
          comp_ack[acks[0].idx] <= 1'b1;
          void'(acks.pop_front());
        end else if (cycle > acks[0].when + AckWaitLimit) begin
          void'(acks.pop_front());
        end
      end
      if (wb_rsv_valid) begin
        rsv_seen.push_back('{cycle, wb_rsv_trk, wb_rsv_addr});
        rsv_line[wb_rsv_trk]  = wb_rsv_addr;
        wb_until[wb_rsv_addr] = cycle + 1000000;
      end
      if (wb_cancel_valid) wb_until.delete(rsv_line[wb_cancel_trk]);
      if (wb_poison_valid) begin
        poison_seen.push_back('{cycle, wb_poison_trk, rsv_line[wb_poison_trk]});
        mem_poisoned[rsv_line[wb_poison_trk]] = 1'b1;
        wb_until[rsv_line[wb_poison_trk]] = cycle + 20;
      end
      if ((ar_valid && ar_ready && RcvMask[ar_trk]) || (dout_valid && RcvMask[dout_trk]) ||
          (rsp_out_valid && rsp_out.htag.idx < home_idx_t'(NumTrk) &&
           RcvMask[trk_t'(rsp_out.htag.idx)])) begin
        rcv_outputs++;
      end
      if (trk_err_valid || ingress_err_valid) err_events++;
      if (rsp_out_valid && rsp_out.op == RSPO_WB_ERR && rsp_out.dest == agent_t'(5)) wb_errs++;
      if (ingress_err_valid) ingress_err_seen <= ingress_err;
    end
  end

  // RAS QUEUE AND REQUEST CHANNEL
  typedef struct {
    int unsigned when;
    alloc_kind_e kind;
    trk_t        trk;
    req_flit_t   req;
  } alloc_log_t;

  local_addr_t rcv_queue[$];
  int unsigned rcv_taken = 0;
  alloc_log_t allocs[$];
  req_flit_t req_queue[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rcv_req_valid <= 1'b0;
      rcv_req_addr <= '0;
      req_valid <= 1'b0;
      req <= '0;
    end else begin
      if (rcv_req_valid && rcv_req_ready) begin
        void'(rcv_queue.pop_front());
        rcv_taken++;
      end
      rcv_req_valid <= rcv_queue.size() > 0;
      rcv_req_addr  <= rcv_queue.size() > 0 ? rcv_queue[0] : '0;
      if (alloc_valid) allocs.push_back('{cycle, alloc_kind, alloc_trk, alloc_req});
      req_valid <= req_queue.size() > 0;
      if (req_queue.size() > 0) req <= req_queue.pop_front();
    end
  end

  // HELPERS
  task automatic start(string name);
    test_name = name;
    $display("[%0d] %s", cycle, name);
  endtask

  task automatic send(req_op_e op, int agent, local_addr_t addr);
    req_flit_t flit;
    flit.op   = op;
    flit.src  = agent_t'(agent);
    flit.txn  = txn_t'(agent);
    flit.addr = local_line(addr, slice_id);
    req_queue.push_back(flit);
  endtask

  // Waits until every tracker and completion-wait entry is free and nothing is queued.
  task automatic drain(int unsigned limit = 2000);
    int unsigned n = 0;
    while (n < limit && !(u_table.free == '1 && rcv_queue.size() == 0 && req_queue.size() == 0 &&
           !req_valid && u_ingress.head_valid == '0 && u_table.cw_free == '1 &&
           !u_ingress.new_op_valid_o)) begin
      @(posedge clk);
      n++;
    end
    check(n < limit, "every tracker frees");
    repeat (4) @(posedge clk);
  endtask

  function automatic int count_ops(sf_op_kind_e kind, local_addr_t addr);
    int c = 0;
    foreach (ops_seen[i]) if (ops_seen[i].op.kind == kind && ops_seen[i].op.addr == addr) c++;
    return c;
  endfunction

  function automatic int first_op(sf_op_kind_e kind, local_addr_t addr);
    foreach (ops_seen[i]) if (ops_seen[i].op.kind == kind && ops_seen[i].op.addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_poison(local_addr_t addr);
    foreach (poison_seen[i]) if (poison_seen[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_rsv(local_addr_t addr);
    foreach (rsv_seen[i]) if (rsv_seen[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_ar(local_addr_t addr);
    foreach (ar_seen[i]) if (ar_seen[i].addr == addr) return i;
    return -1;
  endfunction

  function automatic int find_dout(trk_t trk, int unsigned after);
    foreach (dout_seen[i]) if (dout_seen[i].trk == trk && dout_seen[i].when >= after) return i;
    return -1;
  endfunction

  // TESTS
  task automatic test_rcv_done();
    local_addr_t a;
    int i;
    int unsigned allocs_before;
    start("recovery line whose way is known");
    a = la(5, 100);
    allocs_before = allocs.size();
    rcv_queue.push_back(a);
    drain();
    check(allocs.size() == allocs_before + 1, "one allocation");
    if (allocs.size() == allocs_before + 1) begin
      alloc_log_t al;
      al = allocs[allocs_before];
      check(al.kind == ALLOC_RCV, "allocation kind is ALLOC_RCV");
      check(al.trk == trk_t'(RcvTrkBase), $sformatf("lowest recovery tracker taken (%0d)", al.trk));
      check(
          al.req.op == REQ_RCV && al.req.src == '0 && al.req.txn == '0 && al.req.addr == local_line(
          a, slice_id), "allocated request is REQ_RCV of the line");
    end
    i = first_op(OP_REQ, a);
    check(i >= 0, "lookup issued");
    if (i >= 0) begin
      check(
          ops_seen[i].op.op == REQ_RCV && RcvMask[ops_seen[i].op.trk] &&
            ops_seen[i].op.agent == '0 && ops_seen[i].op.txn == '0,
          "lookup is REQ_RCV");
    end
    check(count_ops(OP_REQ, a) == 1 && count_ops(OP_REBUILD, a) == 0, "one lookup, no rebuild");
    check(qry_seen.size() == 0, "no QUERY");
  endtask

  task automatic test_rcv_recover(bit owner, bit fail);
    local_addr_t a;
    int lookup;
    int rebuild;
    int poison;
    int unsigned qry_before;
    start($sformatf("recovery tracker rebuild, owner %0d, failed agent %0d", owner, fail));
    a = la(6, 101 + 2 * owner + fail);
    plans[a] = '{plan_wait(RES_NEED_RECOVER), plan_done(CPL_NONE, 0)};
    answers[a] = '{agent_bit(2) | agent_bit(3), owner, agent_t'(3), 1'b1};
    failed_mask = fail ? agent_bit(7) : '0;
    qry_before = qry_seen.size();
    rcv_queue.push_back(a);
    drain();
    check(qry_seen.size() == qry_before + 1, "one QUERY");
    if (qry_seen.size() == qry_before + 1) begin
      check(RcvMask[qry_seen[qry_before].trk] && qry_seen[qry_before].addr == a,
            "QUERY of the recovery tracker for its line");
    end
    rebuild = first_op(OP_REBUILD, a);
    check(rebuild >= 0 && count_ops(OP_REBUILD, a) == 1, "one rebuild replay");
    if (rebuild >= 0) begin
      check(ops_seen[rebuild].op.rebuild_holders == (agent_bit(2) | agent_bit(3)),
            "rebuild holders from the answers");
      check(
          ops_seen[rebuild].op.rebuild_owner_valid == owner &&
            (!owner || (ops_seen[rebuild].op.rebuild_owner == agent_t'(3) &&
                        ops_seen[rebuild].op.rebuild_owner_dirty)),
          "rebuild owner from the answers");
      check(ops_seen[rebuild].op.op == REQ_RCV, "rebuild keeps REQ_RCV");
    end
    poison = find_poison(a);
    if (!owner && fail) begin
      check(find_rsv(a) >= 0 && poison >= 0, "line written poisoned");
      if (poison >= 0 && rebuild >= 0) begin
        check(poison_seen[poison].when < ops_seen[rebuild].when, "poison write before the rebuild");
      end
    end else begin
      check(find_rsv(a) < 0 && poison < 0, "line not written");
    end
    failed_mask = '0;
  endtask

  // A held line is dropped and wakes the request waiting for a way, and so does a line taken
  // by a recovery tracker in another set.
  task automatic test_held_drop_and_wake();
    local_addr_t c;
    local_addr_t d;
    int unsigned allocs_before;
    int unsigned taken_before;
    start("held recovery line dropped, leaving lines wake a waiting request");
    c = la(7, 102);
    d = la(9, 103);
    plans[c] = '{plan_wait(RES_WAIT_SET), plan_wait(RES_WAIT_SET)};
    send(REQ_GETS, 1, c);
    while (count_ops(OP_REQ, c) == 0) @(posedge clk);
    repeat (PipeDepth + 4) @(posedge clk);
    check(count_ops(OP_REQ, c) == 1, "request waits for a way");
    allocs_before = allocs.size();
    taken_before  = rcv_taken;
    rcv_queue.push_back(c);
    repeat (20) @(posedge clk);
    check(rcv_taken == taken_before + 1, "held line consumed");
    check(allocs.size() == allocs_before, "held line not allocated");
    check(rcv_free == '1, "recovery trackers stay free");
    check(count_ops(OP_REQ, c) == 2, "waiting request replayed after the drop");
    rcv_queue.push_back(d);
    drain();
    check(first_op(OP_REQ, d) >= 0, "recovery lookup issued");
    check(count_ops(OP_REQ, c) == 3, "waiting request replayed after the recovery line left");
    check(find_ar(c) >= 0, "request served");
  endtask

  // A read from a failed agent gets the error completion of a misrouted read and a PUTX from it
  // gets WB_ERR. Both are refused without a lookup and logged.
  task automatic test_failed_requester();
    local_addr_t e;
    local_addr_t f;
    int unsigned allocs_before;
    int unsigned errors_before;
    int unsigned wb_errs_before;
    int unsigned since;
    int idx;
    start("read and PUTX from a failed agent");
    e = la(16, 160);
    f = la(16, 161);
    failed_mask = agent_bit(5);
    allocs_before = allocs.size();
    errors_before = err_events;
    since = cycle;
    send(REQ_GETS, 5, e);
    drain();
    check(allocs.size() == allocs_before + 1 && allocs[allocs_before].kind == ALLOC_ERROR,
          "read allocated as an error");
    check(count_ops(OP_REQ, e) == 0, "filter not looked up");
    check(find_ar(e) < 0, "memory not read");
    check(err_events == errors_before + 1, "one error event");
    check(
        ingress_err_seen.cls == ERR_REQ && ingress_err_seen.agent == agent_t'(5) &&
            ingress_err_seen.syndrome[4],
        "REQ error with the failed-requester bit");
    idx = -1;
    foreach (dout_seen[i])
      if (dout_seen[i].when >= since && dout_seen[i].job.dest == agent_t'(5)) idx = i;
    check(idx >= 0, "DAT-out job sent");
    if (idx >= 0) begin
      check(
          dout_seen[idx].job.error && dout_seen[idx].job.poison &&
              dout_seen[idx].job.grant == GRANT_I,
          "DAT with error, poison and grant I");
    end
    err_expected++;
    allocs_before = allocs.size();
    errors_before = err_events;
    wb_errs_before = wb_errs;
    send(REQ_PUTX, 5, f);
    drain();
    check(allocs.size() == allocs_before + 1 && allocs[allocs_before].kind == ALLOC_ERROR,
          "PUTX allocated as an error");
    check(count_ops(OP_REQ, f) == 0, "PUTX not looked up");
    check(wb_errs == wb_errs_before + 1, "WB_ERR sent");
    check(err_events == errors_before + 1, "one error event for the PUTX");
    check(
        ingress_err_seen.cls == ERR_REQ && ingress_err_seen.agent == agent_t'(5) &&
            ingress_err_seen.syndrome[4] && ingress_err_seen.syndrome[2:0] == 3'(REQ_PUTX),
        "PUTX logged as a REQ error with the failed-requester bit");
    err_expected++;
    failed_mask = '0;
  endtask

  // One request more than there are QUERY contexts each recovers and then waits for a way. Every
  // QUERY must start while the earlier requests wait, so a waiting request holds no context.
  task automatic test_contexts();
    local_addr_t lines[NumRcvTrk+1];
    local_addr_t f;
    int unsigned qry_before;
    int first;
    start("QUERY context freed when the answers are in");
    f = la(12, 120);
    qry_before = qry_seen.size();
    for (int i = 0; i <= NumRcvTrk; i++) begin
      lines[i] = la(11, 110 + i);
      plans[lines[i]] = '{
          plan_wait(RES_NEED_RECOVER),
          plan_wait(RES_WAIT_SET),
          plan_done(CPL_DAT, 1)
      };
      answers[lines[i]] = '{agent_bit(i + 1) | agent_bit(i + 4), 1'b1, agent_t'(i + 1), 1'b0};
      send(REQ_GETS, i + 1, lines[i]);
    end
    for (int n = 0; n < 400; n++) begin
      int waiting;
      waiting = 0;
      for (int i = 0; i <= NumRcvTrk; i++) waiting += count_ops(OP_REBUILD, lines[i]);
      if (waiting == NumRcvTrk + 1) break;
      @(posedge clk);
    end
    repeat (PipeDepth + 4) @(posedge clk);
    check(qry_seen.size() == qry_before + NumRcvTrk + 1, "every QUERY started");
    for (int i = 0; i <= NumRcvTrk; i++) begin
      check(count_ops(OP_REBUILD, lines[i]) == 1, $sformatf("request %0d waits after its rebuild", i
            ));
    end
    rcv_queue.push_back(f);
    drain();
    for (int i = 0; i <= NumRcvTrk; i++) begin
      int k;
      k = 0;
      check(count_ops(OP_REBUILD, lines[i]) == 2, $sformatf("request %0d replayed its rebuild", i));
      foreach (ops_seen[j]) begin
        if (ops_seen[j].op.kind == OP_REBUILD && ops_seen[j].op.addr == lines[i]) begin
          check(ops_seen[j].op.rebuild_holders == (agent_bit(i + 1) | agent_bit(i + 4
                )) && ops_seen[j].op.rebuild_owner_valid && ops_seen[j].op.rebuild_owner ==
                    agent_t'(i + 1) && !ops_seen[j].op.rebuild_owner_dirty,
                $sformatf("request %0d rebuild %0d carries its own answers", i, k));
          k++;
        end
      end
      check(find_ar(lines[i]) >= 0, $sformatf("request %0d read memory", i));
    end
    first = first_op(OP_REQ, f);
    check(first >= 0, "recovery lookup issued");
  endtask

  task automatic test_failed_forward();
    local_addr_t g;
    plan_t p;
    int unsigned since;
    int idx;
    start("read whose forward owner failed");
    g = la(13, 130);
    p = plan_done(CPL_DAT, 1);
    p.grant = GRANT_S;
    p.poison = 1;
    plans[g] = '{p};
    since = cycle;
    send(REQ_GETS, 2, g);
    drain();
    idx = -1;
    foreach (dout_seen[i])
      if (dout_seen[i].when >= since && dout_seen[i].job.dest == agent_t'(2)) idx = i;
    check(idx >= 0, "DAT-out job sent");
    if (idx >= 0) begin
      check(
          dout_seen[idx].job.poison && !dout_seen[idx].job.error &&
            dout_seen[idx].job.grant == GRANT_S,
          "DAT poisoned with the planned grant");
    end
    check(find_ar(g) >= 0, "served from memory");
  endtask

  task automatic test_victim_owner_failed(bit poison);
    local_addr_t h;
    local_addr_t v;
    plan_t p;
    int rsv;
    int pz;
    trk_t btrk;
    start($sformatf("victim whose owner failed, poison %0d", poison));
    h = la(14, 140 + 2 * poison);
    v = la(14, 141 + 2 * poison);
    p = plan_done(CPL_DAT, 1);
    p.binv = 1;
    p.binv_addr = v;
    p.binv_mask = agent_bit(4) | agent_bit(5);
    p.binv_poison = poison;
    plans[h] = '{p};
    binv_delay = 30;
    send(REQ_GETS, 3, h);
    drain();
    binv_delay = 0;
    rsv = find_rsv(v);
    pz = find_poison(v);
    if (poison) begin
      check(rsv >= 0 && pz >= 0, "victim written poisoned");
      if (rsv >= 0 && pz >= 0) begin
        btrk = rsv_seen[rsv].trk;
        check(poison_seen[pz].trk == btrk, "poison from the BINV tracker");
        check(poison_seen[pz].when >= binv_load_when[btrk] + 30, "poison after the BINV answers");
      end
    end else begin
      check(rsv < 0 && pz < 0, "victim not written");
    end
  endtask

  task automatic test_request_recovery_poison();
    local_addr_t k;
    int pz;
    int rebuild;
    int ar;
    int unsigned since;
    start("request recovery with no owner while an agent is failed");
    k = la(15, 150);
    plans[k] = '{plan_wait(RES_NEED_RECOVER), plan_done(CPL_DAT, 1)};
    answers[k] = '{agent_bit(6), 1'b0, '0, 1'b0};
    failed_mask = agent_bit(9);
    since = cycle;
    send(REQ_GETS, 6, k);
    drain();
    failed_mask = '0;
    pz = find_poison(k);
    rebuild = first_op(OP_REBUILD, k);
    ar = find_ar(k);
    check(find_rsv(k) >= 0 && pz >= 0, "line written poisoned");
    check(rebuild >= 0 && ar >= 0, "rebuild replay and read");
    if (pz >= 0 && rebuild >= 0 && ar >= 0) begin
      check(poison_seen[pz].when < ops_seen[rebuild].when, "poison before the rebuild replay");
      check(poison_seen[pz].when < ar_seen[ar].when, "poison before the read");
    end
    foreach (dout_seen[i]) begin
      if (dout_seen[i].when >= since && dout_seen[i].job.dest == agent_t'(6)) begin
        check(dout_seen[i].job.poison, "DAT poisoned");
      end
    end
  endtask

  // A QUERY that times out poisons the line only when nobody answered E, O or M.
  task automatic test_qry_timeout(bit owner);
    local_addr_t a;
    int rebuild;
    int poison;
    start($sformatf("recovery QUERY timed out, owner %0d", owner));
    a = la(17, 170 + owner);
    plans[a] = '{plan_wait(RES_NEED_RECOVER), plan_done(CPL_NONE, 0)};
    answers[a] = '{agent_bit(2) | agent_bit(3), owner, agent_t'(3), 1'b1};
    qry_timeout[a] = 1'b1;
    rcv_queue.push_back(a);
    drain();
    rebuild = first_op(OP_REBUILD, a);
    check(rebuild >= 0, "rebuild replay");
    if (rebuild >= 0) begin
      check(ops_seen[rebuild].op.rebuild_holders == (agent_bit(2) | agent_bit(3
            )) && ops_seen[rebuild].op.rebuild_owner_valid == owner,
            "rebuild with the answers received");
    end
    poison = find_poison(a);
    if (owner) begin
      check(find_rsv(a) < 0 && poison < 0, "line not written");
    end else begin
      check(find_rsv(a) >= 0 && poison >= 0, "line written poisoned");
      if (poison >= 0 && rebuild >= 0) begin
        check(poison_seen[poison].when < ops_seen[rebuild].when, "poison write before the rebuild");
      end
    end
  endtask

  // MAIN
  initial begin
    slice_id = slice_id_t'(3);
    failed_mask = '0;
    init_done = 1'b0;
    repeat (4) @(posedge clk);
    rst_n = 1'b1;
    repeat (4) @(posedge clk);
    init_done = 1'b1;
    repeat (ReqReadCredits + 4) @(posedge clk);

    test_rcv_done();
    test_rcv_recover(1, 0);
    test_rcv_recover(0, 0);
    test_rcv_recover(1, 1);
    test_rcv_recover(0, 1);
    test_held_drop_and_wake();
    test_contexts();
    test_failed_forward();
    test_victim_owner_failed(1);
    test_victim_owner_failed(0);
    test_request_recovery_poison();
    test_qry_timeout(1);
    test_qry_timeout(0);
    test_failed_requester();

    start("end");
    check(rcv_outputs == 0, "recovery trackers sent no RSP-out, DAT-out or read");
    check(err_events == err_expected, "no other error event logged");
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #200000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
