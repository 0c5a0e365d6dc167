class wf_tb_env;

  typedef enum int {
    CMD_REQ,
    CMD_DROP,
    CMD_POISON_COPY,
    CMD_MEM_POISON,
    CMD_MEM_RD_ERR,
    CMD_MEM_WR_ERR,
    CMD_WAIT,
    CMD_QUIET,
    CMD_RANDOM,
    CMD_THROUGHPUT,
    CMD_EXPECT_POISON,
    CMD_EXPECT_STATE,
    CMD_LATENCY_AR,
    CMD_LATENCY_SNP,
    CMD_REGS
  } cmd_e;

  typedef struct {
    cmd_e       kind;
    int         agent;
    int         op;
    line_addr_t line;
    int         value;
  } cmd_t;

  typedef enum int {
    PH_RESET,
    PH_RUN,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  wf_tb_cfg     cfg;
  wf_tb_rand    rng;
  wf_tb_lines   lines;
  wf_tb_agent   agents                                                [];
  wf_tb_fabric  fabric;
  wf_tb_memory  mem;
  wf_tb_apb     apb;
  wf_tb_monitor mon;

  longint       now;
  phase_e       phase;
  dut_in_t      drv;
  int           reset_count;
  bit           reset_done_mid;
  bit           urgent_pending;
  int           quiet_count;
  int           wait_count;
  cmd_t         script                                                [$ ];
  string        rows                                                  [$ ];
  int unsigned  row_min                                               [$ ];
  string        notes                                                 [$ ];
  bit           outputs_busy;
  bit           test_ok;
  bit           traffic_started;
  int unsigned  tput_lines;
  bit           regs_started;
  int unsigned  expected_errors;  // ERR_STATUS bits the test provokes

  // ID, HWCFG, ERR_STATUS, FAILED_LO, FAILED_HI, ERR_COUNT[TIMEOUT], CAP_SRC[TIMEOUT], CAP_ADDR_LO[TIMEOUT]
  localparam int RegReads[8] = '{'h000, 'h004, 'h020, 'h030, 'h034, 'h090, 'h144, 'h148};

  function new();
    string test;
    cfg = new();
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    cfg.test = test;
    defaults(test);
    cfg.load();
    rng = new(cfg.seed);
    lines = new(slice_id_t'(cfg.slice));
    agents = new[NumAgents];
    foreach (agents[a]) agents[a] = new(a, cfg, rng, lines);
    fabric = new(cfg, rng);
    fabric.agents = agents;
    mem = new(cfg, rng);
    apb = new();
    mon = new(cfg);
    ref_init(NumAgents, int'(LargeBuild), int'(cfg.slice), SfSets, SfWays, int'(cfg.verbose));
    drv = idle_inputs();
    drv.rst_n = 1'b0;
    phase = PH_RESET;
    reset_count = 0;
    reset_done_mid = 0;
    urgent_pending = 0;
    quiet_count = 0;
    wait_count = 0;
    outputs_busy = 0;
    traffic_started = 0;
    tput_lines = 0;
    regs_started = 0;
    expected_errors = 0;
    now = 0;
    test_ok = build(test);
  endfunction

  function dut_in_t idle_inputs();
    dut_in_t i;
    i = '{default: '0};
    i.rst_n = 1'b1;
    i.rresp = AxiRespOkay;
    i.bresp = AxiRespOkay;
    return i;
  endfunction

  // TEST DEFAULTS
  function void defaults(string test);
    case (test)
      "smoke": begin
        cfg.num_requests = 400;
        cfg.num_lines = 16;
      end
      "random", "random_init": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 48;
        cfg.jitter = 12;
      end
      "random_bp": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 48;
        cfg.jitter = 12;
        cfg.bp_req = 30;
        cfg.bp_dat_in = 30;
        cfg.bp_snp = 30;
        cfg.bp_dat_out = 30;
        cfg.bp_axi = 30;
      end
      "hot_lines": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 4;
        cfg.jitter = 12;
        cfg.bp_snp = 10;
        cfg.bp_dat_out = 10;
        cfg.issue_pct = 20;
      end
      "set_conflict": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 40;
        cfg.num_sets = 2;
        cfg.jitter = 8;
        cfg.bp_snp = 10;
        cfg.bp_dat_in = 10;
      end
      "reset_mid": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 48;
        cfg.jitter = 12;
        cfg.reset_at = 3000;
      end
      "throughput": begin
        cfg.fresh = 1;
        cfg.num_sets = 128;
        cfg.issue_pct = 100;
        cfg.max_outstanding = 4;
        cfg.watchdog = 40000;
      end
      default: ;
    endcase
  endfunction

  // SCRIPT HELPERS
  function void cmd(cmd_e kind, int agent = 0, int op = 0, line_addr_t line = '0, int value = 0);
    script.push_back('{kind: kind, agent: agent, op: op, line: line, value: value});
  endfunction

  function void req(int agent, req_op_e op, line_addr_t line, bit store_after = 1);
    cmd(CMD_REQ, agent, int'(op), line, int'(store_after));
    cmd(CMD_QUIET);
  endfunction

  function void expect_row(string row, int unsigned count = 1);
    rows.push_back(row);
    row_min.push_back(count);
  endfunction

  // Entry S with sharer y: x writes, y reads (O owner x), x writes back (S).
  function void setup_shared(int x, int y, line_addr_t line);
    req(x, REQ_GETX, line);
    req(y, REQ_GETS, line);
    req(x, REQ_PUTX, line);
  endfunction

  // TESTS
  function bit build(string test);
    line_addr_t line;
    line_addr_t bad;
    int         r;
    int         x;
    int         y;
    r = 0;
    x = 1;
    y = 2;
    line = lines.make(5, 17);
    bad = local_line(line_local(line), slice_id_t'(cfg.slice + 1));
    for (int a = 0; a < NumAgents; a++) agents[a].directed = 1;
    case (test)
      "gets_miss": begin
        req(r, REQ_GETS, line);
        expect_row("gets_miss");
      end
      "gets_s": begin
        setup_shared(x, y, line);
        req(r, REQ_GETS, line);
        expect_row("gets_s");
      end
      "gets_ownr_e": begin
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(r, REQ_GETS, line);
        expect_row("gets_ownr_e");
      end
      "gets_ownr_s": begin
        req(r, REQ_GETS, line);
        req(y, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(r, REQ_GETS, line);
        expect_row("gets_ownr_s");
      end
      "gets_em_x": begin
        req(x, REQ_GETX, line);
        req(r, REQ_GETS, line);
        expect_row("gets_em_x");
      end
      "gets_o_x": begin
        req(x, REQ_GETX, line);
        req(y, REQ_GETS, line);
        req(r, REQ_GETS, line);
        expect_row("gets_o_x");
      end
      "getx_miss": begin
        req(r, REQ_GETX, line);
        expect_row("getx_miss");
      end
      "getx_s": begin
        setup_shared(x, y, line);
        req(r, REQ_GETX, line);
        expect_row("getx_s");
      end
      "getx_em_r": begin
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(r, REQ_GETX, line);
        expect_row("getx_em_r");
      end
      "getx_o_r": begin
        req(r, REQ_GETS, line);
        req(y, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(r, REQ_GETX, line);
        expect_row("getx_o_r");
      end
      "getx_em_x": begin
        req(x, REQ_GETX, line);
        req(r, REQ_GETX, line);
        expect_row("getx_em_x");
      end
      "getx_o_x": begin
        req(x, REQ_GETX, line);
        req(y, REQ_GETS, line);
        req(r, REQ_GETX, line);
        expect_row("getx_o_x");
      end
      "upg_s_exact": begin
        setup_shared(x, y, line);
        req(r, REQ_GETS, line);
        req(r, REQ_UPG, line);
        expect_row("upg_s_exact");
      end
      "upg_o_r": begin
        req(r, REQ_GETX, line);
        req(y, REQ_GETS, line);
        req(r, REQ_UPG, line);
        expect_row("upg_o_r");
      end
      "upg_o_sharer": begin
        req(x, REQ_GETX, line);
        req(y, REQ_GETS, line);
        req(y, REQ_UPG, line);
        expect_row("upg_o_sharer");
      end
      "upg_lost_race": begin
        setup_shared(x, y, line);
        req(r, REQ_GETS, line);
        cmd(CMD_REQ, y, int'(REQ_GETX), line, 1);
        cmd(CMD_WAIT, 0, 0, '0, 2);
        cmd(CMD_REQ, r, int'(REQ_UPG), line, 1);
        cmd(CMD_QUIET);
        expect_row("upg_em_x");
      end
      "putx_em_r": begin
        req(r, REQ_GETX, line);
        req(r, REQ_PUTX, line);
        expect_row("putx_em_r");
      end
      "putx_o_r": begin
        req(r, REQ_GETX, line);
        req(y, REQ_GETS, line);
        req(r, REQ_PUTX, line);
        expect_row("putx_o_r");
      end
      "putx_crossing": begin
        req(r, REQ_GETX, line);
        cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
        cmd(CMD_WAIT, 0, 0, '0, 2);
        cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
        cmd(CMD_QUIET);
        expect_row("putx_em_x");
      end
      "getx_getx": begin
        req(r, REQ_GETX, line);
        cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
        cmd(CMD_REQ, y, int'(REQ_GETX), line, 1);
        cmd(CMD_QUIET);
        expect_row("getx_em_x", 2);
      end
      "err_slice": begin
        req(r, REQ_GETS, bad);
        req(r, REQ_GETX, bad);
        req(r, REQ_UPG, bad);
        req(r, REQ_PUTX, bad);
        req(r, REQ_GETS, line);
        expect_row("err_read", 3);
        expect_row("err_putx");
        expect_row("gets_miss");
      end
      "err_opcode": begin
        for (int op = 4; op < 8; op++) begin
          cmd(CMD_REQ, r, op, line, 1);
          cmd(CMD_QUIET);
        end
        req(r, REQ_GETS, line);
        expect_row("err_read", 4);
        expect_row("gets_miss");
      end
      "poison_mem": begin
        cmd(CMD_MEM_POISON, 0, 0, line);
        req(r, REQ_GETS, line, 0);
        cmd(CMD_EXPECT_POISON, r, 0, line, 1);
        req(x, REQ_GETX, line, 0);
        cmd(CMD_EXPECT_POISON, x, 0, line, 1);
        req(x, REQ_PUTX, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      end
      "poison_wb": begin
        req(r, REQ_GETX, line);
        cmd(CMD_POISON_COPY, r, 0, line);
        req(r, REQ_PUTX, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      end
      "axi_rd_err": begin
        cmd(CMD_MEM_RD_ERR, 0, 0, line);
        req(r, REQ_GETS, line);
        cmd(CMD_EXPECT_POISON, r, 0, line, 1);
        cmd(CMD_DROP, r, 0, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_POISON, y, 0, line, 0);
      end
      "axi_wr_err": begin
        req(r, REQ_GETX, line);
        cmd(CMD_MEM_WR_ERR, 0, 0, line);
        req(r, REQ_PUTX, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      end
      "latency": begin
        req(r, REQ_GETS, line);
        cmd(CMD_LATENCY_AR);
        req(x, REQ_GETS, line);
        cmd(CMD_LATENCY_SNP);
        req(y, REQ_GETX, line);
        cmd(CMD_LATENCY_SNP);
      end
      "reset_async": begin
        req(r, REQ_GETS, line);
        expect_row("gets_miss");
      end
      "smoke", "random", "random_bp", "random_init", "hot_lines", "set_conflict", "reset_mid": begin
        for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
        lines.build(rng, cfg.num_lines, cfg.num_sets);
        cmd(CMD_RANDOM);
        cmd(CMD_QUIET);
      end
      "throughput": begin
        for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
        lines.build(rng, 1, cfg.num_sets);
        cmd(CMD_THROUGHPUT);
        cmd(CMD_QUIET);
      end
      default: return 0;
    endcase
    case (test)
      "err_slice", "err_opcode": expected_errors = 1 << 2;
      "poison_mem", "poison_wb": expected_errors = 1 << 8;
      "axi_rd_err": expected_errors = 1 << 5;
      "axi_wr_err": expected_errors = 1 << 6;
      default: ;
    endcase
    cmd(CMD_REGS);
    return 1;
  endfunction

  // QUIET: nothing in flight anywhere
  function bit quiet();
    foreach (agents[a]) if (!agents[a].idle()) return 0;
    return fabric.idle() && mem.idle() && apb.idle() && ref_open() == 0 && !outputs_busy &&
        !urgent_pending;
  endfunction

  function void traffic(bit on);
    for (int a = 0; a < NumAgents; a++) agents[a].traffic = on && a < cfg.active_agents;
  endfunction

  function int unsigned total_issued();
    int unsigned n;
    n = 0;
    foreach (agents[a]) n += agents[a].issued;
    return n;
  endfunction

  function void run_script();
    while (script.size() != 0) begin
      cmd_t c;
      c = script[0];
      case (c.kind)
        CMD_REQ: begin
          if (!agents[c.agent].issue_raw(3'(c.op), c.line, 0, c.value != 0))
            tb_error(now, $sformatf("script request of agent %0d refused", c.agent));
        end
        CMD_DROP: agents[c.agent].set_state(c.line, ST_I);
        CMD_POISON_COPY: agents[c.agent].poison_copy(c.line);
        CMD_MEM_POISON: begin
          mem.poisoned[c.line] = 1;
          ref_mem_poison(longint'(c.line));
        end
        CMD_MEM_RD_ERR: mem.rd_err_once[c.line] = 1;
        CMD_MEM_WR_ERR: mem.wr_err_once[c.line] = 1;
        CMD_WAIT: begin
          if (wait_count < c.value) begin
            wait_count++;
            return;
          end
          wait_count = 0;
        end
        CMD_QUIET: begin
          if (!quiet()) begin
            quiet_count = 0;
            return;
          end
          if (quiet_count < 30) begin
            quiet_count++;
            return;
          end
          quiet_count = 0;
        end
        CMD_RANDOM: begin
          if (traffic_started == 0) begin
            traffic_started = 1;
            traffic(1);
          end
          if (total_issued() < cfg.num_requests) return;
          traffic(0);
        end
        CMD_THROUGHPUT: begin
          if (traffic_started == 0) begin
            traffic_started = 1;
            traffic(1);
          end
          if (now == cfg.tput_warm) begin
            tput_lines = mon.lines_done;
          end
          if (now < cfg.tput_warm + cfg.tput_window) return;
          traffic(0);
          report_throughput();
        end
        CMD_EXPECT_POISON: begin
          if (agents[c.agent].state_of(c.line) == ST_I)
            tb_error(now, $sformatf("agent %0d lost line %h", c.agent, c.line));
          else if (agents[c.agent].copies[c.line].poison != c.value[0])
            tb_error(now, $sformatf(
                     "agent %0d copy of line %h poison %0d, expected %0d",
                     c.agent,
                     c.line,
                     agents[c.agent].copies[c.line].poison,
                     c.value
                     ));
        end
        CMD_LATENCY_AR: check_latency("filter miss to ARVALID", mon.last_req_ar);
        CMD_LATENCY_SNP: check_latency("filter hit to SNP", mon.last_req_snp);
        CMD_REGS: begin
          if (!regs_started) begin
            regs_started = 1;
            foreach (RegReads[k]) apb.read(RegReads[k]);
          end
          if (!apb.idle()) return;
          regs_started = 0;
          check_regs();
        end
        default: ;
      endcase
      void'(script.pop_front());
    end
  endfunction

  function void check_regs();
    logic [31:0] hwcfg;
    logic [31:0] expected_hwcfg;
    notes.push_back($sformatf(
                    "ERR_STATUS %h FAILED %h_%h TIMEOUT count %0d capture agent/index %h line[31:0] %h",
                    apb.results['h020],
                    apb.results['h034],
                    apb.results['h030],
                    apb.results['h090],
                    apb.results['h144],
                    apb.results['h148]
                    ));
    foreach (RegReads[k])
    if (!apb.results.exists(RegReads[k]) || apb.errors[RegReads[k]])
      tb_error(now, $sformatf("APB read of %h failed", RegReads[k]));
    // The first read starts while the reset synchronizer still holds the slice, the second after.
    notes.push_back($sformatf("ID read in the first cycle after reset returned %h", apb.history[0]
                    ));
    if (apb.history[1] !== 32'h5746_0100)
      tb_error(now, $sformatf(
               "ID read right after the reset synchronizer returned %h", apb.history[1]));
    if (apb.results['h000] !== 32'h5746_0100)
      tb_error(now, $sformatf("ID reads %h", apb.results['h000]));
    expected_hwcfg = {1'(LargeBuild), 3'd0, 4'(SetW), 8'(SfWays), 8'(NumTrk), 8'(NumAgents)};
    if (apb.results['h004] !== expected_hwcfg)
      tb_error(now, $sformatf("HWCFG reads %h, expected %h", apb.results['h004], expected_hwcfg));
    if (apb.results['h020] !== expected_errors)
      tb_error(now, $sformatf(
               "ERR_STATUS reads %h, expected %h", apb.results['h020], expected_errors));
    if (apb.results['h030] !== 0 || apb.results['h034] !== 0)
      tb_error(now, $sformatf(
               "failed agents %h_%h, timeouts %0d, first timeout agent/index %h line[31:0] %h",
               apb.results['h034],
               apb.results['h030],
               apb.results['h090],
               apb.results['h144],
               apb.results['h148]
               ));
  endfunction

  function void check_latency(string what, longint at);
    longint cycles;
    cycles = at - mon.last_req;
    if (at < 0) begin
      tb_error(now, $sformatf("latency %s: no output seen", what));
      return;
    end
    notes.push_back($sformatf("latency %s %0d cycles", what, cycles));
    if (cycles > 6) tb_error(now, $sformatf("latency %s is %0d cycles, more than 6", what, cycles));
  endfunction

  function void report_throughput();
    real rate;
    rate = real'(mon.lines_done - tput_lines) / real'(cfg.tput_window);
    notes.push_back($sformatf(
                    "throughput %0.3f lines per cycle over %0d cycles (%0d agents)",
                    rate,
                    cfg.tput_window,
                    cfg.active_agents
                    ));
    if (cfg.min_tput_permille != 0 && rate * 1000.0 < real'(cfg.min_tput_permille))
      tb_error(now, $sformatf(
               "throughput %0.3f below %0.3f", rate, real'(cfg.min_tput_permille) / 1000.0));
  endfunction

  // RESET OF THE HOME, AGENTS AND MEMORY
  function void reset_all();
    foreach (agents[a]) agents[a].reset();
    fabric.reset();
    mem.reset();
    apb.reset();
    mon.reset();
    ref_reset();
    reset_count = 0;
  endfunction

  function void after_reset();
    apb.read('0);
    apb.read('0);
    if (reset_done_mid) begin
      line_addr_t line;
      line = lines.pick(rng);
      void'(agents[0].issue(REQ_GETS, line, 1));
      urgent_pending  = 1;
      traffic_started = 0;
    end
  endfunction

  // ONE CLOCK
  function void step(const ref dut_out_t o);
    dut_in_t n;
    now++;
    foreach (agents[a]) agents[a].now = now;
    fabric.now = now;
    mem.now = now;
    apb.now = now;
    mon.now = now;
    n = idle_inputs();

    if (!drv.rst_n) begin
      // The first edge is skipped. A two-state simulator that starts the reset synchronizer at 0
      // sees no falling edge on the internal reset, so the slice's flops keep their random start
      // values until that edge, where silicon holds them in reset by level.
      if (reset_count > 0) mon.check_reset_quiet(o);
      reset_count++;
      if (reset_count >= cfg.reset_len) begin
        after_reset();
        apb.drive(n);
        phase = PH_RUN;
      end else begin
        n.rst_n = 1'b0;
      end
      drv = n;
      return;
    end

    mon.check_known(o);
    outputs_busy = o.snp_valid || o.rsp_out_valid || o.dat_out_valid || o.arvalid || o.awvalid ||
        o.wvalid;
    mon.outputs(o);
    mon.inputs(drv);
    fabric.from_home(o);
    mem.sample(o, drv);
    apb.sample(o);
    fabric.deliver();

    if (urgent_pending && mon.first_req >= 0) begin
      urgent_pending = 0;
      notes.push_back($sformatf(
                      "first REQ credit at cycle %0d, first request at cycle %0d",
                      fabric.first_credit_cycle,
                      mon.first_req
                      ));
      if (mon.first_req != fabric.first_credit_cycle + 1)
        tb_error(now, "request after reset not sent in the cycle after the first credit");
    end

    if (phase == PH_RUN) begin
      run_script();
      if (script.size() == 0) phase = PH_DRAIN;
    end
    foreach (agents[a]) agents[a].tick();
    fabric.collect();
    fabric.drive(n);
    mem.drive(n);
    apb.drive(n);

    if (now % 64 == 0) foreach (agents[a]) agents[a].check_age(cfg.watchdog);
    if (cfg.reset_at != 0 && !reset_done_mid && now >= cfg.reset_at) begin
      reset_done_mid = 1;
      notes.push_back($sformatf("reset at cycle %0d with %0d requests open", now, ref_open()));
      reset_all();
      n = idle_inputs();
      n.rst_n = 1'b0;
      phase = PH_RESET;
      script.delete();
      cmd(CMD_RANDOM);
      cmd(CMD_QUIET);
      cmd(CMD_REGS);
    end
    if (phase == PH_DRAIN) phase = PH_DONE;
    if (now >= cfg.max_cycles && phase != PH_DONE) begin
      tb_error(now, $sformatf(
               "test did not finish in %0d cycles (%0d requests open)", now, ref_open()));
      phase = PH_DONE;
    end
    drv = n;
  endfunction

  // RESULT
  function bit finish();
    bit quiet_end;
    quiet_end = quiet();
    if (!test_ok) tb_error(now, $sformatf("unknown test %s", cfg.test));
    ref_final_check(now, int'(quiet_end));
    if (quiet_end && !fabric.credits_home())
      tb_error(now, "credits not all returned at the end of the test");
    foreach (rows[k]) begin
      int idx;
      idx = ref_row_index(rows[k]);
      if (idx < 0 || ref_row_count(idx) < row_min[k])
        tb_error(now, $sformatf(
                 "protocol row %s seen %0d times, expected %0d",
                 rows[k],
                 idx < 0 ? 0 : ref_row_count(
                     idx
                 ),
                 row_min[k]
                 ));
    end
    foreach (notes[k]) $display("note: %s", notes[k]);
    if (cfg.verbose || rows.size() == 0) ref_print_rows();
    $display(
        "requests issued %0d, memory reads %0d (%0d errors), writes %0d (%0d errors), cycles %0d",
        total_issued(), mem.reads, mem.read_errors, mem.writes, mem.write_errors, now);
    return tb_errors == 0 && ref_errors() == 0;
  endfunction

endclass
