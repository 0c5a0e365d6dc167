// Unit testbench of the L2 snoop unit: issue order, retries, credits, answers and fail-stop.

module tb_l2_snoop;
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;

  localparam int unsigned Depth = SnpQueueDepth;
  localparam int unsigned NumLines = 4;
  localparam line_addr_t LineBase = line_addr_t'(42'h0_1234_5600);
  localparam agent_t AgentId = agent_t'(NumAgents - 3);

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  int unsigned cyc = 0;

  always #5 clk = ~clk;

  always @(posedge clk) cyc <= cyc + 1;

  // DUT
  logic         init_done;
  logic         fatal;
  logic         snp_issue_valid;
  logic         snp_issue_ready;
  snp_issue_t   snp_issue;
  logic         snp_res_valid;
  snp_res_t     snp_res;
  logic         cack_valid;
  logic         cack_ready;
  home_tag_t    cack_htag;
  slice_id_t    cack_slice;
  slice_id_t    rsp_out_slice;
  logic         snp_valid;
  snp_flit_t    snp;
  logic         snp_crd_rtn;
  logic         rsp_out_valid;
  rsp_in_flit_t rsp_out;
  logic         snp_err_valid;
  l2_err_evt_t  snp_err;

  wf_l2_snoop u_dut (
      .clk_i(clk),
      .rst_ni(rst_n),
      .init_done_i(init_done),
      .fatal_i(fatal),
      .agent_id_i(AgentId),
      .snp_issue_valid_o(snp_issue_valid),
      .snp_issue_ready_i(snp_issue_ready),
      .snp_issue_o(snp_issue),
      .snp_res_valid_i(snp_res_valid),
      .snp_res_i(snp_res),
      .cack_valid_i(cack_valid),
      .cack_ready_o(cack_ready),
      .cack_htag_i(cack_htag),
      .cack_slice_i(cack_slice),
      .snp_valid_i(snp_valid),
      .snp_i(snp),
      .snp_crd_rtn_o(snp_crd_rtn),
      .rsp_out_valid_o(rsp_out_valid),
      .rsp_out_o(rsp_out),
      .rsp_out_slice_o(rsp_out_slice),
      .snp_err_valid_o(snp_err_valid),
      .snp_err_o(snp_err)
  );

  // SCORE
  int unsigned passed = 0;
  int unsigned failed = 0;
  string       test_name = "reset";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] cycle %0d: %s", test_name, cyc, what);
    end
  endfunction

  // MODEL
  // The queue is kept in arrival order. A snoop is ready when it is not issued and no older
  // snoop to its line is still queued, and the oldest ready snoop is issued next.
  typedef struct {
    snp_flit_t   flit;
    bit          issued;
    bit          slot_known;
    int unsigned slot;
  } entry_t;

  typedef struct {
    int unsigned slot;
    home_tag_t   htag;
    int unsigned due;
  } pipe_t;

  entry_t queue[$];
  pipe_t pipe[$];
  int unsigned owed;
  int unsigned fabric;
  bit init_seen;
  bit fatal_seen;
  int unsigned last_due;

  // outputs expected in the next cycle
  bit exp_rsp_valid;
  rsp_in_flit_t exp_rsp;
  bit exp_err_valid;
  line_addr_t exp_err_addr;
  bit exp_load;
  int unsigned cack_wait;  // cycles the offered COMP_ACK has waited behind answers
  bit cack_hold;
  home_tag_t exp_load_htag;
  bit hold_issue;
  snp_issue_t held_issue;

  // planned outcomes by home tag: retries before the answer
  int unsigned plan_retries[home_tag_t];
  home_tag_t issue_log[$];
  snp_flit_t script[$];  // sent ahead of random snoops

  // knobs
  int unsigned p_snp;
  int unsigned p_ready;
  int unsigned p_retry;
  int unsigned p_drop;
  int unsigned p_cack;
  bit send_on;
  bit bad_op_next;
  bit res_on;

  // cover counts
  int unsigned n_blocked;
  int unsigned n_retry;
  int unsigned n_drop;
  int unsigned n_answer;
  int unsigned n_collide;
  int unsigned n_full;
  int unsigned n_cack_hold;
  slice_id_t exp_slice;
  int unsigned n_sunk;

  home_tag_t next_htag;
  home_tag_t next_cack;
  int unsigned seed;

  function automatic int find_htag(home_tag_t htag);
    for (int i = 0; i < queue.size(); i++) begin
      if (queue[i].flit.htag == htag) return i;
    end
    return -1;
  endfunction

  function automatic bit blocked(int i);
    for (int k = 0; k < i; k++) begin
      if (queue[k].flit.addr == queue[i].flit.addr) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int oldest_ready();
    for (int i = 0; i < queue.size(); i++) begin
      if (!queue[i].issued && !blocked(i)) return i;
    end
    return -1;
  endfunction

  function automatic void model_reset();
    queue.delete();
    pipe.delete();
    owed = 0;
    fabric = 0;
    init_seen = 1'b0;
    fatal_seen = 1'b0;
    last_due = 0;
    exp_rsp_valid = 1'b0;
    exp_err_valid = 1'b0;
    exp_load = 1'b0;
    cack_wait = 0;
    hold_issue = 1'b0;
  endfunction

  // DRIVE
  // Inputs change at the falling edge, from the model state of the cycle before.
  snp_res_t  res_drv;
  bit        res_drv_valid;
  home_tag_t res_drv_htag;

  bit        init_want;
  bit        fatal_want;

  task automatic drive();
    init_done = init_want;
    fatal = fatal_want;
    snp_valid = 1'b0;
    snp = '0;
    if (init_done && (fabric > 0) && (script.size() > 0)) begin
      snp_valid = 1'b1;
      snp = script.pop_front();
      snp.htag = next_htag;
      next_htag = next_htag + 1'b1;
    end else if (send_on && init_done && (fabric > 0) &&
                 (($urandom % 100) < p_snp || bad_op_next)) begin
      snp_valid = 1'b1;
      snp.op = bad_op_next ? snp_op_e'(3'd5) : snp_op_e'($urandom % 5);
      snp.dest = agent_mask_t'(1) << AgentId;
      snp.req_agent = agent_t'($urandom);
      snp.req_txn = txn_t'($urandom);
      snp.htag = next_htag;
      snp.addr = LineBase + line_addr_t'(($urandom % NumLines) << L2SetW);
      next_htag = next_htag + 1'b1;
      bad_op_next = 1'b0;
    end

    snp_issue_ready = ($urandom % 100) < p_ready;

    res_drv_valid = 1'b0;
    res_drv = '0;
    if (res_on && (pipe.size() > 0) && (pipe[0].due <= cyc)) begin
      res_drv_valid  = 1'b1;
      res_drv_htag   = pipe[0].htag;
      res_drv.slot   = snp_slot_t'(pipe[0].slot);
      res_drv.answer = rsp_in_op_e'($urandom % 9);
      if (plan_retries.exists(pipe[0].htag)) begin
        if (plan_retries[pipe[0].htag] > 0) begin
          res_drv.retry = 1'b1;
          plan_retries[pipe[0].htag]--;
        end
      end else if (($urandom % 100) < p_retry) begin
        res_drv.retry = 1'b1;
      end else if (($urandom % 100) < p_drop) begin
        res_drv.drop = 1'b1;
      end
    end
    snp_res_valid = res_drv_valid;
    snp_res = res_drv;

    if (!cack_valid || cack_ready) begin
      cack_valid = ($urandom % 100) < p_cack;
      cack_htag  = next_cack;
      cack_slice = slice_id_t'($urandom);
      if (cack_valid) next_cack = next_cack + 1'b1;
    end
  endtask

  // CHECK AND STEP
  task automatic step();
    int        pick;
    home_tag_t pick_htag;
    bit        answer;
    bit        can_load;
    int        idx;
    bit        cack_taken;

    // registered outputs from the cycle before
    check(rsp_out_valid == exp_rsp_valid, $sformatf(
          "RSP out valid %0b, expected %0b", rsp_out_valid, exp_rsp_valid));
    if (rsp_out_valid && exp_rsp_valid) begin
      check(rsp_out == exp_rsp, $sformatf("RSP out %p, expected %p", rsp_out, exp_rsp));
      check(rsp_out_slice == exp_slice, $sformatf(
            "RSP out slice %h, expected %h", rsp_out_slice, exp_slice));
    end
    check(snp_err_valid == exp_err_valid, $sformatf(
          "error event %0b, expected %0b", snp_err_valid, exp_err_valid));
    if (snp_err_valid && exp_err_valid) begin
      check(snp_err.cls == L2ERR_PROTOCOL && snp_err.addr == exp_err_addr, $sformatf(
            "error event %p, expected protocol error on line %h", snp_err, exp_err_addr));
    end
    check(snp_crd_rtn == (owed > 0), $sformatf(
          "credit return %0b with %0d credits owed", snp_crd_rtn, owed));

    // issue register
    if (exp_load) begin
      idx = find_htag(exp_load_htag);
      check(snp_issue_valid && (snp_issue.htag == exp_load_htag), $sformatf(
            "issue valid %0b htag %h, expected htag %h",
            snp_issue_valid,
            snp_issue.htag,
            exp_load_htag
            ));
      if (snp_issue_valid && (idx >= 0)) begin
        check(
            snp_issue.op == queue[idx].flit.op && snp_issue.addr == queue[idx].flit.addr &&
              snp_issue.req_agent == queue[idx].flit.req_agent &&
              snp_issue.req_txn == queue[idx].flit.req_txn,
            "issued fields match the snoop");
        if (queue[idx].slot_known) begin
          check(queue[idx].slot == 32'(snp_issue.slot), "a retried snoop keeps its slot");
        end
        for (int i = 0; i < queue.size(); i++) begin
          if (i != idx && queue[i].slot_known) begin
            check(queue[i].slot != 32'(snp_issue.slot), "two queued snoops share a slot");
          end
        end
        for (int i = 0; i < idx; i++) begin
          check(queue[i].flit.addr != snp_issue.addr, "issued behind an older snoop to its line");
        end
        queue[idx].slot_known = 1'b1;
        queue[idx].slot = snp_issue.slot;
        issue_log.push_back(exp_load_htag);
      end
    end else begin
      check(snp_issue_valid == hold_issue, $sformatf(
            "issue valid %0b, expected %0b", snp_issue_valid, hold_issue));
      if (snp_issue_valid && hold_issue) begin
        check(snp_issue == held_issue, "issue held stable");
      end
    end

    // expectations for the next cycle
    answer = snp_res_valid && !fatal && !snp_res.retry && !snp_res.drop;
    check(cack_ready == !answer, $sformatf("cack ready %0b with answer %0b", cack_ready, answer));
    if (answer && cack_valid) n_collide++;
    cack_taken = cack_valid && cack_ready;
    cack_hold  = (cack_wait == 2);
    if (!cack_valid || cack_ready) cack_wait = 0;
    else if (!cack_hold) cack_wait++;
    if (cack_hold && (oldest_ready() >= 0)) n_cack_hold++;
    exp_rsp_valid = answer || cack_taken;
    exp_rsp.src   = AgentId;
    if (answer) begin
      exp_rsp.op = snp_res.answer;
      exp_rsp.htag = res_drv_htag;
      idx = find_htag(res_drv_htag);
      if (idx >= 0) exp_slice = line_slice(queue[idx].flit.addr);
    end else begin
      exp_rsp.op   = RSP_COMP_ACK;
      exp_rsp.htag = cack_htag;
      exp_slice    = cack_slice;
    end
    exp_err_valid = 1'b0;

    pick = fatal ? -1 : oldest_ready();
    if (pick >= 0) pick_htag = queue[pick].flit.htag;
    can_load   = !snp_issue_valid || snp_issue_ready;
    hold_issue = snp_issue_valid && !snp_issue_ready && !fatal;
    held_issue = snp_issue;
    for (int i = 0; i < queue.size(); i++) begin
      if (!queue[i].issued && blocked(i)) begin
        n_blocked++;
        break;
      end
    end
    if (queue.size() == Depth) n_full++;

    // credits
    if (snp_crd_rtn) begin
      fabric++;
      owed--;
    end
    check(fabric <= Depth, $sformatf("fabric holds %0d credits", fabric));

    // pipeline accepts
    if (snp_issue_valid && snp_issue_ready && !fatal) begin
      int unsigned due = cyc + 2 + $urandom % 3;
      if (due <= last_due) due = last_due + 1;
      last_due = due;
      pipe.push_back('{slot: snp_issue.slot, htag: snp_issue.htag, due: due});
    end

    // results
    if (snp_res_valid) begin
      void'(pipe.pop_front());
      if (!fatal) begin
        idx = find_htag(res_drv_htag);
        check(idx >= 0, "result for a snoop in the queue");
        if (idx >= 0) begin
          if (snp_res.retry) begin
            queue[idx].issued = 1'b0;
            n_retry++;
          end else begin
            if (snp_res.drop) begin
              exp_err_valid = 1'b1;
              exp_err_addr  = queue[idx].flit.addr;
              n_drop++;
            end else begin
              n_answer++;
            end
            queue.delete(idx);
            owed++;
          end
        end
      end
    end

    // fail-stop empties the queue
    if (fatal && !fatal_seen) begin
      owed += queue.size();
      queue.delete();
      pipe.delete();
      fatal_seen = 1'b1;
      pick = -1;
    end

    // arrivals
    if (snp_valid) begin
      check(fabric > 0, "fabric sent without a credit");
      fabric--;
      if (fatal) begin
        owed++;
        n_sunk++;
      end else if (snp.op > SNP_QUERY) begin
        owed++;
        exp_err_valid = 1'b1;
        exp_err_addr  = snp.addr;
      end else begin
        queue.push_back('{flit: snp, issued: 1'b0, slot_known: 1'b0, slot: 0});
      end
    end

    // the load of this cycle, seen on the port in the next
    exp_load  = 1'b0;
    if (pick >= 0 && can_load && !cack_hold) begin
      // the pick was made before this cycle's results and arrivals, so find it again
      exp_load = 1'b1;
      exp_load_htag = pick_htag;
      idx = find_htag(exp_load_htag);
      if (idx >= 0) queue[idx].issued = 1'b1;
    end

    if (init_done && !init_seen) begin
      owed += Depth;
      init_seen = 1'b1;
    end
    if (init_seen) begin
      check(fabric + owed + queue.size() == Depth, $sformatf(
            "credits: fabric %0d, owed %0d, queued %0d", fabric, owed, queue.size()));
    end
  endtask

  task automatic cycle_once();
    @(negedge clk);
    drive();
    #1;
    step();
  endtask

  task automatic run(int unsigned cycles);
    repeat (cycles) cycle_once();
  endtask

  task automatic drain();
    int unsigned waited = 0;
    send_on = 1'b0;
    p_ready = 100;
    p_cack  = 0;
    while ((script.size() != 0 || queue.size() != 0 || pipe.size() != 0 || owed != 0 || cack_valid ||
            rsp_out_valid || snp_err_valid) && waited < 500) begin
      cycle_once();
      waited++;
    end
    check(waited < 500, $sformatf(
          "drained: %0d queued, %0d in the pipeline, %0d owed", queue.size(), pipe.size(), owed));
    if (!fatal_seen) begin
      check(fabric == Depth, $sformatf("fabric holds all %0d credits, has %0d", Depth, fabric));
    end
  endtask

  task automatic start(string name);
    test_name = name;
    $display("[%0d] %s", cyc, name);
  endtask

  task automatic defaults();
    p_snp   = 50;
    p_ready = 70;
    p_retry = 15;
    p_drop  = 5;
    p_cack  = 30;
    send_on = 1'b1;
    res_on  = 1'b1;
  endtask

  task automatic do_reset(int unsigned sweep);
    int unsigned returned = 0;
    @(negedge clk);
    rst_n = 1'b0;
    init_done = 1'b0;
    fatal = 1'b0;
    init_want = 1'b0;
    fatal_want = 1'b0;
    snp_valid = 1'b0;
    snp_res_valid = 1'b0;
    cack_valid = 1'b0;
    snp_issue_ready = 1'b0;
    model_reset();
    repeat (3) @(negedge clk);
    rst_n   = 1'b1;
    send_on = 1'b0;
    p_cack  = 0;
    repeat (sweep) begin
      cycle_once();
      if (snp_crd_rtn) returned++;
    end
    check(returned == 0, "no SNP credit before init_done");
    init_want = 1'b1;
    returned  = 0;
    repeat (Depth + 2) begin
      cycle_once();
      if (snp_crd_rtn) returned++;
    end
    check(returned == Depth && fabric == Depth, $sformatf(
          "%0d credits after init_done, expected %0d", returned, Depth));
  endtask

  // TESTS
  task automatic test_same_line();
    home_tag_t first;
    home_tag_t expected[$];
    snp_flit_t flit;
    start("same-line order with retries");
    defaults();
    send_on = 1'b0;
    p_ready = 100;
    p_retry = 0;
    p_drop  = 0;
    p_cack  = 0;
    issue_log.delete();
    first = next_htag;
    plan_retries[first] = 2;
    // S0, S1 and S3 to one line, S2 to another, sent back to back
    for (int s = 0; s < 4; s++) begin
      flit = '0;
      flit.op = SNP_FWD_S;
      flit.addr = (s == 2) ? LineBase + line_addr_t'(1) : LineBase;
      script.push_back(flit);
    end
    drain();
    expected = '{first, first + 2, first, first, first + 1, first + 3};
    check(issue_log == expected, $sformatf("issue order %p, expected %p", issue_log, expected));
    plan_retries.delete();
  endtask

  task automatic test_random(int unsigned cycles, int unsigned ready);
    start($sformatf("random traffic, pipeline ready %0d%%", ready));
    defaults();
    p_ready = ready;
    run(cycles);
    drain();
  endtask

  task automatic test_full();
    start("full queue under a stalled pipeline");
    defaults();
    p_snp   = 100;
    p_ready = 0;
    run(40);
    check(queue.size() == Depth && fabric == 0, $sformatf(
          "queue holds %0d, fabric %0d credits", queue.size(), fabric));
    drain();
  endtask

  task automatic test_bad_op();
    start("reserved snoop opcode");
    defaults();
    p_snp = 0;
    issue_log.delete();
    bad_op_next = 1'b1;
    run(4);
    drain();
    check(issue_log.size() == 0, "a snoop with a reserved opcode is not issued");
  endtask

  task automatic test_fail_stop();
    start("fail-stop with snoops queued and in the pipeline");
    defaults();
    p_snp   = 80;
    p_ready = 60;
    run(300);
    fatal_want = 1'b1;
    run(200);
    check(n_sunk > 0, "snoops sunk in fail-stop");
    drain();
    check(fabric == Depth, $sformatf("fail-stop returns every credit, fabric has %0d", fabric));
  endtask

  // MAIN
  initial begin
    int unsigned plusarg_seed;
    seed = 1;
    if ($value$plusargs("seed=%d", plusarg_seed)) seed = plusarg_seed;
    void'($urandom(seed));
    next_htag = '0;
    next_cack = '0;
    bad_op_next = 1'b0;
    n_blocked = 0;
    n_retry = 0;
    n_drop = 0;
    n_answer = 0;
    n_collide = 0;
    n_full = 0;
    n_cack_hold = 0;
    n_sunk = 0;
    defaults();

    start("reset and credits");
    do_reset(30);

    test_same_line();
    test_random(3000, 70);
    test_full();
    test_random(2000, 30);
    test_bad_op();
    test_fail_stop();

    start("reset after fail-stop");
    do_reset(12);
    test_random(1500, 90);

    start("end");
    check(
        n_blocked > 0 && n_retry > 0 && n_drop > 0 && n_answer > 0 && n_collide > 0 && n_full > 0 &&
            n_cack_hold > 0,
        $sformatf(
        "cover: blocked %0d, retry %0d, drop %0d, answer %0d, collide %0d, full %0d, cack hold %0d",
        n_blocked,
        n_retry,
        n_drop,
        n_answer,
        n_collide,
        n_full,
        n_cack_hold
        ));
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
