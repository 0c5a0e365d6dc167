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
    CMD_REGS,
    CMD_APB_WRITE,
    CMD_APB_READ,
    CMD_APB_MIN,
    CMD_APB_IDLE,
    CMD_POLL,
    CMD_AGENT,
    CMD_UNKNOWN,
    CMD_DAMAGE,
    CMD_DBG_CHECK,
    CMD_EXPECT_IRQ,
    CMD_WAIT_AGENT,
    CMD_MARK_FAILED,
    CMD_RECOVERY_ANY,
    CMD_NOTE_REG,
    CMD_TPUT_COMPARE,
    CMD_EXPECT_MEM_POISON,
    CMD_EXPECT_RECOVERED,
    CMD_EXPECT_LOST,
    CMD_APB_EXPECT,
    CMD_SCAN,
    CMD_SCAN_EXPECT,
    CMD_WAIT_QUERY,
    CMD_EXPECT_QUERY,
    CMD_REQ_PICK,
    CMD_REQ_BINV,
    CMD_REQ_WAY,
    CMD_STORE,
    CMD_KILL,
    CMD_EXPECT_MEM_CLEAN,
    CMD_WRITE_ORDER,
    CMD_RESET,
    CMD_INJ_PERIOD_CHECK
  } cmd_e;

  // Fields of CMD_SCAN_EXPECT
  typedef enum int {
    SC_LOST_WAYS,
    SC_LOST_COUNT,
    SC_UNKNOWN_WAYS,
    SC_LINE_PRESENT,
    SC_LINE_UNKNOWN,
    SC_LINE_STATE
  } scan_field_e;

  // Modes of CMD_EXPECT_QUERY
  typedef enum int {
    QM_ALL,
    QM_RECOVERY,
    QM_REQUEST
  } query_mode_e;

  typedef struct {
    longint     cycle;
    line_addr_t line;
    int         idx;
    longint     dest;
  } query_rec_t;

  typedef struct {
    cmd_e        kind;
    int          agent;
    int          op;
    line_addr_t  line;
    line_addr_t  line2;
    int          value;
    logic [11:0] addr;
    logic [31:0] data;
    logic [31:0] mask;
    logic [3:0]  strb;
    bit          err;
  } cmd_t;

  // Fields of CMD_AGENT
  typedef enum int {
    AG_ACK_DELAY,
    AG_SNP_DELAY,
    AG_MUTE_SNP,
    AG_MUTE_WB,
    AG_MUTE_ACK,
    AG_LATE_DELAY
  } agent_field_e;

  // REGISTER OFFSETS
  localparam logic [11:0] RegId = 12'h000;
  localparam logic [11:0] RegHwcfg = 12'h004;
  localparam logic [11:0] RegSnpTimeout = 12'h010;
  localparam logic [11:0] RegScrubInterval = 12'h014;
  localparam logic [11:0] RegScrubStatus = 12'h018;
  localparam logic [11:0] RegScrubPasses = 12'h01C;
  localparam logic [11:0] RegErrStatus = 12'h020;
  localparam logic [11:0] RegErrIrqEn = 12'h024;
  localparam logic [11:0] RegErrOverflow = 12'h028;
  localparam logic [11:0] RegCntClear = 12'h02C;
  localparam logic [11:0] RegFailedLo = 12'h030;
  localparam logic [11:0] RegFailedHi = 12'h034;
  localparam logic [11:0] RegDbgCtrl = 12'h040;
  localparam logic [11:0] RegDbgTag = 12'h044;
  localparam logic [11:0] RegDbgState = 12'h048;
  localparam logic [11:0] RegDbgSharers = 12'h04C;
  localparam logic [11:0] RegInjCtrl = 12'h050;
  localparam logic [11:0] RegInjCount = 12'h054;
  localparam logic [11:0] RegRcvCount = 12'h058;
  localparam logic [11:0] RegEvtLost = 12'h05C;
  localparam int ClsSfCe = 0;
  localparam int ClsSfUe = 1;
  localparam int ClsReq = 2;
  localparam int ClsRspDrop = 3;
  localparam int ClsTimeout = 4;
  localparam int ClsAxiWr = 6;
  localparam int ClsDatDrop = 7;
  localparam logic [31:0] InjArm = 32'h10;
  localparam logic [31:0] InjDouble = 32'h4;
  localparam logic [31:0] InjRepeat = 32'h8;

  function automatic logic [11:0] reg_count(int cls);
    return 12'h080 + 12'(4 * cls);
  endfunction

  function automatic logic [11:0] reg_cap(int cls, int word);
    return 12'h100 + 12'(16 * cls + 4 * word);
  endfunction

  typedef enum int {
    PH_RESET,
    PH_RUN,
    PH_DRAIN,
    PH_DONE
  } phase_e;

  wf_tb_cfg            cfg;
  wf_tb_rand           rng;
  wf_tb_lines          lines;
  wf_tb_agent          agents                                                 [];
  wf_tb_fabric         fabric;
  wf_tb_memory         mem;
  wf_tb_apb            apb;
  wf_tb_monitor        mon;

  longint              now;
  phase_e              phase;
  dut_in_t             drv;
  int                  reset_count;
  bit                  reset_done_mid;
  bit                  urgent_pending;
  int                  quiet_count;
  int                  wait_count;
  cmd_t                script                                                 [$ ];
  string               rows                                                   [$ ];
  int unsigned         row_min                                                [$ ];
  string               notes                                                  [$ ];
  bit                  outputs_busy;
  bit                  test_ok;
  bit                  traffic_started;
  int unsigned         tput_lines;
  bit                  regs_started;
  int unsigned         expected_errors;  // ERR_STATUS bits the test provokes
  logic         [63:0] expected_failed;  // FAILED_HI and FAILED_LO at the end
  bit                  last_irq;
  int                  poll_count;
  bit                  poll_issued;
  int                  dbg_phase;
  int                  dbg_sets;
  int                  dbg_index;
  int                  dbg_way;
  int                  dbg_polls;
  int unsigned         dbg_mismatches;
  int unsigned         dbg_entries;
  longint              tput_begin;
  real                 tput_rates                                             [$ ];
  int unsigned         inj_word;
  longint              inj_next;
  longint              poll_start;
  int unsigned         tput_window_lines;
  line_addr_t          chosen_line;

  // ID, HWCFG, ERR_STATUS, FAILED_LO, FAILED_HI, ERR_COUNT[TIMEOUT], CAP_SRC[TIMEOUT], CAP_ADDR_LO[TIMEOUT]
  localparam int RegReads[8] = '{'h000, 'h004, 'h020, 'h030, 'h034, 'h090, 'h144, 'h148};

  // DIRECTED RECOVERY CHECKS
  query_rec_t queries[$];
  line_addr_t cand_lines[$];  // lines of REQ_PICK
  bit picked[longint];
  int scan_phase;
  int scan_way;
  int scan_polls;
  logic [31:0] scan_tag[16];
  logic [31:0] scan_state[16];
  int unsigned checks_passed;
  longint wait_start;
  bit reset_request;
  bit inj_armed;
  bit first_req_valid;  // a request in the first cycle after CMD_RESET
  line_addr_t first_req_line;
  int unsigned inj_reqs;
  int unsigned inj_queries;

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
    expected_failed = '0;
    last_irq = 0;
    poll_count = 0;
    poll_issued = 0;
    dbg_phase = 0;
    dbg_mismatches = 0;
    dbg_entries = 0;
    tput_begin = -1;
    inj_word = 1;
    inj_next = -1;
    scan_phase = 0;
    checks_passed = 0;
    wait_start = -1;
    reset_request = 0;
    first_req_valid = 0;
    first_req_line = '0;
    inj_armed = 0;
    inj_reqs = 0;
    inj_queries = 0;
    now = 0;
    test_ok = build_random(test) || build(test);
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
      "handoff_deadlock": begin
        if (cfg.ack_delay == 0) cfg.ack_delay = 1500;
        cfg.watchdog = 40000;
      end
      "err_rate": begin
        cfg.fresh = 1;
        cfg.num_sets = 128;
        cfg.issue_pct = 100;
        cfg.max_outstanding = 4;
        cfg.watchdog = 40000;
        cfg.max_cycles = 800000;
        if (cfg.inj_period == 0) cfg.inj_period = 2000;
      end
      "reset_first_access": begin
        cfg.num_requests = 3000;
        cfg.num_lines = 48;
        cfg.jitter = 12;
        cfg.reset_at = 2500;
      end
      "throughput": begin
        cfg.fresh = 1;
        cfg.num_sets = 128;
        cfg.issue_pct = 100;
        cfg.max_outstanding = 4;
        cfg.watchdog = 40000;
      end
      "dmg_random": begin
        cfg.num_sets = 8;
        cfg.num_lines = LargeBuild ? 160 : 80;
        cfg.hot_lines = 4;
        cfg.hot_pct = 30;
        cfg.num_requests = 8000;
        cfg.jitter = 12;
        cfg.rounds = 4;
        cfg.inj_period = 40;
        cfg.inj_rotate = 300;
        cfg.scrub_interval = 8;
        cfg.watchdog = 40000;
        cfg.max_cycles = 1500000;
      end
      "fail_random": begin
        cfg.num_requests = 4000;
        cfg.num_lines = LargeBuild ? 120 : 48;
        cfg.num_sets = 6;
        cfg.hot_lines = 4;
        cfg.hot_pct = 20;
        cfg.jitter = 12;
        cfg.snp_timeout = 300;
        cfg.fail_at_pct = 30;
        cfg.watchdog = 40000;
      end
      "err_target": begin
        cfg.fresh = 1;
        cfg.issue_pct = 100;
        cfg.max_outstanding = 4;
        cfg.snp_delay = 4;
        cfg.ack_delay = 1;
        cfg.inj_period = 1000;
        cfg.scrub_interval = 16;
        cfg.snp_credits = 16;
        cfg.tput_window = 50000;
        cfg.watchdog = 40000;
        cfg.max_cycles = 2000000;
      end
      "throughput_all": begin
        cfg.fresh = 1;
        cfg.issue_pct = 100;
        cfg.max_outstanding = 4;
        cfg.snp_delay = 4;
        cfg.ack_delay = 1;
        cfg.snp_credits = 16;
        cfg.tput_warm = 5000;
        cfg.tput_window = 20000;
        cfg.min_tput_permille = 450;
        cfg.watchdog = 40000;
        cfg.max_cycles = 2000000;
      end
      default: ;
    endcase
  endfunction

  // SCRIPT HELPERS
  function void cmd(cmd_e kind, int agent = 0, int op = 0, line_addr_t line = '0, int value = 0);
    script.push_back('{kind: kind, agent: agent, op: op, line: line, line2: '0, value: value,
                     addr: '0, data: '0, mask: '0, strb: '1, err: 0});
  endfunction

  function void apb_cmd(cmd_e kind, logic [11:0] addr, logic [31:0] data = '0,
                        logic [31:0] mask = '1, logic [3:0] strb = '1, bit err = 0, int value = 0);
    script.push_back('{kind: kind, agent: 0, op: 0, line: '0, line2: '0, value: value,
                     addr: addr, data: data, mask: mask, strb: strb, err: err});
  endfunction

  function void apb_w(logic [11:0] addr, logic [31:0] data, logic [3:0] strb = '1, bit err = 0);
    apb_cmd(CMD_APB_WRITE, addr, data, '1, strb, err);
  endfunction

  function void apb_r(logic [11:0] addr, logic [31:0] expected, logic [31:0] mask = '1, bit err = 0,
                      logic [2:0] prot = '0);
    apb_cmd(CMD_APB_READ, addr, expected, mask, '1, err, int'(prot));
  endfunction

  // Poll until the masked register equals value, at most timeout cycles.
  function void poll(logic [11:0] addr, logic [31:0] mask, logic [31:0] value, int timeout);
    apb_cmd(CMD_POLL, addr, value, mask, '1, 0, timeout);
  endfunction

  function void agent_cfg(int agent, agent_field_e field, int value);
    cmd(CMD_AGENT, agent, int'(field), '0, value);
  endfunction

  function void wait_cycles(int n);
    cmd(CMD_WAIT, 0, 0, '0, n);
  endfunction

  function void quiet_point();
    cmd(CMD_QUIET);
  endfunction

  // Arm one injection: word 0 tag, 1 state, 2 parity.
  function void inject(int word, bit double_bit);
    if (double_bit) cmd(CMD_DAMAGE);
    apb_w(RegInjCtrl, InjArm | (double_bit ? InjDouble : 0) | 32'(word));
    cmd(CMD_APB_IDLE);
  endfunction

  function line_addr_t ln(int tag, int set);
    return lines.make(longint'(tag), set);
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

  // RECOVERY HELPERS
  function void apb_expect(logic [11:0] addr, logic [31:0] value, logic [31:0] mask = '1);
    apb_cmd(CMD_APB_EXPECT, addr, value, mask);
  endfunction

  function void expect_rcv(int count);
    apb_expect(RegRcvCount, count);
  endfunction

  function void expect_ue_count(int count);
    apb_expect(reg_count(ClsSfUe), count);
  endfunction

  function void scan(line_addr_t line);
    cmd(CMD_SCAN, 0, 0, line);
  endfunction

  function void scan_expect(scan_field_e field, int value, line_addr_t line = '0, int agent = 0);
    cmd(CMD_SCAN_EXPECT, agent, int'(field), line, value);
  endfunction

  function void wait_query(line_addr_t line, int count, int timeout = 2000);
    cmd(CMD_WAIT_QUERY, 0, timeout, line, count);
  endfunction

  function void expect_query(query_mode_e mode, int count, line_addr_t line = '0);
    cmd(CMD_EXPECT_QUERY, 0, int'(mode), line, count);
  endfunction

  // A request to the next unused line of cand_lines that the model holds as lost (or not lost).
  function void req_pick(int agent, req_op_e op, bit lost);
    cmd(CMD_REQ_PICK, agent, int'(op), '0, int'(lost));
    cmd(CMD_QUIET);
  endfunction

  // Arm an injection and let the next request of the script take it.
  function void inject_on(int word, int agent, req_op_e op, line_addr_t line, int count);
    inject(word, 1);
    req(agent, op, line);
    poll(RegInjCount, '1, count, 300);
  endfunction

  // Fill every way of the set of base with lines owned in M, agents from first up.
  function void fill_set(line_addr_t base, int tag, int first);
    for (int k = 0; k < SfWays; k++) begin
      line_addr_t l;
      l = ln(tag + k, int'(local_set(line_local(base))));
      cand_lines.push_back(l);
      cmd(CMD_REQ, (first + k) % NumAgents, int'(REQ_GETX), l, 1);
    end
    quiet_point();
  endfunction

  function int set_of(line_addr_t line);
    return int'(local_set(line_local(line)));
  endfunction

  // TESTS
  function bit build(string test);
    line_addr_t line;
    line_addr_t bad;
    int         r;
    int         x;
    int         y;
    int         group_sharers[5];
    r = 0;
    x = 1;
    y = 2;
    group_sharers = '{5, 6, 7, 8, 12};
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
      // RACES
      "victim_live_tracker": begin
        // L0 has a live tracker (slow FWD_X), L1 a completion-wait entry (slow COMP_ACK),
        // L2 a waiter behind a live tracker; the new lines must evict around them.
        int set;
        set = 40;
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, 1 + k % 6, int'(REQ_GETS), ln(100 + k, set), 0);
        quiet_point();
        agent_cfg(1, AG_SNP_DELAY, 300);
        script[$].line = 8'h02;
        agent_cfg(3, AG_SNP_DELAY, 300);
        script[$].line = 8'h02;
        agent_cfg(14, AG_ACK_DELAY, 400);
        cmd(CMD_REQ, 0, int'(REQ_GETX), ln(100, set), 1);
        cmd(CMD_REQ, 14, int'(REQ_GETX), ln(101, set), 1);
        cmd(CMD_REQ, 13, int'(REQ_GETX), ln(102, set), 1);
        wait_cycles(2);
        cmd(CMD_REQ, 12, int'(REQ_GETS), ln(102, set), 1);
        wait_cycles(40);
        for (int k = 0; k < SfWays - 1; k++)
        cmd(CMD_REQ, 7 + k % 5, int'(REQ_GETS), ln(200 + k, set), 0);
        quiet_point();
        expect_row("binv", SfWays - 1);
        cmd(CMD_DBG_CHECK);
      end
      "victim_race": begin
        // A new line and then requests to every resident line of its set, one per cycle, so that
        // some pass the CAM before the allocation commits its victim.
        for (int r = 0; r < 3; r++) begin
          int set;
          set = 50 + r;
          for (int k = 0; k < SfWays; k++)
          cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETX), ln(300 + k, set), 1);
          quiet_point();
          cmd(CMD_REQ, 0, int'(REQ_GETS), ln(400 + r, set), 0);
          for (int k = 0; k < SfWays; k++) begin
            int j;
            j = r == 1 ? SfWays - 1 - k : k;
            cmd(CMD_REQ, 5 + k % 8, r == 2 ? int'(REQ_GETX) : int'(REQ_GETS), ln(300 + j, set), 0);
          end
          quiet_point();
        end
        expect_row("binv", 3);
        expect_row("victim_race", 1);
        cmd(CMD_DBG_CHECK);
      end
      "set_all_held": begin
        // Every way of the set held by a completion-wait entry, then two allocations.
        int set;
        int first;
        set   = 44;
        first = NumAgents / 2;
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETS), ln(500 + k, set), 0);
        quiet_point();
        for (int k = 0; k < SfWays; k++) agent_cfg(first + k % (NumAgents / 2), AG_ACK_DELAY, 500);
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, first + k % (NumAgents / 2), int'(REQ_GETX), ln(500 + k, set), 0);
        wait_cycles(150);
        cmd(CMD_REQ, 0, int'(REQ_GETS), ln(600, set), 0);
        cmd(CMD_REQ, 5, int'(REQ_GETX), ln(601, set), 0);
        quiet_point();
        expect_row("binv", 2);
        cmd(CMD_DBG_CHECK);
      end
      "binv_all_busy": begin
        // Full sets owned by agents that answer BINV slowly, then a burst of allocations: every
        // back-invalidation tracker busy and the general pool full.
        int sets;
        int n;
        sets = LargeBuild ? 4 : 5;
        for (int a = 1; a <= 4; a++) begin
          agent_cfg(a, AG_SNP_DELAY, 300);
          script[$].line = 8'h08;
        end
        for (int t = 0; t < sets; t++)
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, 1 + (t * SfWays + k) % 4, int'(REQ_GETX), ln(700 + k, 60 + t), 1);
        quiet_point();
        n = 0;
        for (int k = 0; k < SfWays; k++)
        for (int t = 0; t < sets; t++) begin
          cmd(CMD_REQ, 5 + n % (NumAgents - 5), int'(REQ_GETS), ln(800 + k, 60 + t), 0);
          n++;
        end
        quiet_point();
        expect_row("binv", sets * SfWays);
        cmd(CMD_DBG_CHECK);
      end
      "ownr_drop_gets": begin
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_I));
        req(r, REQ_GETS, line);
        expect_row("gets_em_x");
        expect_row("gets_ownr_s");
        cmd(CMD_DBG_CHECK);
      end
      "ownr_drop_getx": begin
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(r, REQ_GETX, line);
        req(r, REQ_PUTX, line);
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(y, REQ_GETS, line);
        req(r, REQ_GETX, line);
        expect_row("getx_em_r");
        expect_row("getx_o_r");
        cmd(CMD_DBG_CHECK);
      end
      "ownr_drop_upg": begin
        // R listed as owner of an O entry while it holds S (its E went to S by FWD_S), R UPG;
        // then a dropped owner and an exact sharer's UPG.
        req(r, REQ_GETS, line);
        req(y, REQ_GETS, line);
        cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_S));
        req(r, REQ_UPG, line);
        cmd(CMD_EXPECT_STATE, y, 0, line, int'(ST_I));
        req(r, REQ_PUTX, line);
        req(r, REQ_GETS, line);
        cmd(CMD_DROP, r, 0, line);
        req(y, REQ_GETS, line);
        req(y, REQ_UPG, line);
        expect_row("upg_o_r");
        expect_row("upg_o_sharer");
        cmd(CMD_DBG_CHECK);
      end
      "stale_owner_fwd_s": begin
        // Owner downgraded from E by FWD_S is a stale owner for the next forwards.
        req(r, REQ_GETS, line);
        req(y, REQ_GETS, line);
        req(x, REQ_GETS, line);
        cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_S));
        req(3, REQ_GETX, line);
        expect_row("gets_em_x");
        expect_row("gets_o_x");
        expect_row("getx_o_x");
        cmd(CMD_DBG_CHECK);
      end
      "coarse_owner_group": begin
        // Owner 4 in group 1 with five sharers, so the vector is coarse and covers the owner.
        line_addr_t lines3[3];
        for (int v = 0; v < 3; v++) begin
          lines3[v] = ln(900 + v, 70);
          req(4, REQ_GETX, lines3[v]);
          foreach (group_sharers[k]) req(group_sharers[k], REQ_GETS, lines3[v]);
          cmd(CMD_EXPECT_STATE, 4, 0, lines3[v], int'(ST_O));
        end
        req(20, REQ_GETS, lines3[0]);
        req(20, REQ_UPG, lines3[0]);
        req(24, REQ_GETX, lines3[1]);
        req(4, REQ_PUTX, lines3[2]);
        req(30, REQ_GETX, lines3[2]);
        expect_row("upg_o_x");
        expect_row("getx_o_x");
        expect_row("putx_o_r");
        cmd(CMD_DBG_CHECK);
      end
      "upg_lost_race_coarse": begin
        // S entry with a coarse vector, a sharer's UPG loses to another sharer's GETX.
        req(x, REQ_GETX, line);
        foreach (group_sharers[k]) req(group_sharers[k], REQ_GETS, line);
        req(x, REQ_PUTX, line);
        cmd(CMD_REQ, 6, int'(REQ_GETX), line, 1);
        wait_cycles(2);
        cmd(CMD_REQ, 5, int'(REQ_UPG), line, 1);
        quiet_point();
        expect_row("getx_s");
        expect_row("upg_em_x");
        cmd(CMD_DBG_CHECK);
      end
      "putx_cross_fwd_s": begin
        req(r, REQ_GETX, line);
        cmd(CMD_REQ, y, int'(REQ_GETS), line, 1);
        wait_cycles(2);
        cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
        quiet_point();
        expect_row("gets_em_x");
        expect_row("putx_o_r");
        cmd(CMD_DBG_CHECK);
      end
      "putx_cross_fwd_x": begin
        req(r, REQ_GETX, line);
        cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
        wait_cycles(2);
        cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
        quiet_point();
        expect_row("getx_em_x");
        expect_row("putx_em_x");
        cmd(CMD_DBG_CHECK);
      end
      "putx_cross_binv": begin
        // Every way but L0 held by a completion-wait entry, so the allocation must evict L0,
        // whose M owner sends PUTX just after the allocation commits.
        int set;
        int first;
        set   = 45;
        first = NumAgents / 2;
        req(r, REQ_GETX, ln(1000, set));
        for (int k = 1; k < SfWays; k++)
        cmd(CMD_REQ, 2 + k % 4, int'(REQ_GETS), ln(1000 + k, set), 0);
        quiet_point();
        for (int k = 1; k < SfWays; k++) begin
          agent_cfg(first + (k - 1) % (NumAgents / 2), AG_ACK_DELAY, 600);
          cmd(CMD_REQ, first + (k - 1) % (NumAgents / 2), int'(REQ_GETX), ln(1000 + k, set), 0);
        end
        wait_cycles(200);
        cmd(CMD_REQ, 1, int'(REQ_GETS), ln(1100, set), 0);
        wait_cycles(6);
        cmd(CMD_REQ, r, int'(REQ_PUTX), ln(1000, set), 1);
        quiet_point();
        expect_row("binv", 1);
        expect_row("putx_miss", 1);
        cmd(CMD_DBG_CHECK);
      end
      "handoff_deadlock": begin
        // Every way of one set held by a completion-wait entry, a waiter for each of those lines
        // (wait queue full), then requests to other lines of the set, then the COMP_ACKs.
        int set;
        set = 46;
        apb_w(RegSnpTimeout, 32'h0000_FFFF);
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, k % NumAgents, int'(REQ_GETS), ln(1200 + k, set), 0);
        wait_cycles(200);
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, (SfWays + k) % NumAgents, int'(REQ_GETS), ln(1200 + k, set), 0);
        wait_cycles(20);
        for (int k = 0; k < 3 * SfWays; k++)
        cmd(CMD_REQ, k % NumAgents, int'(REQ_GETS), ln(1300 + k, set), 0);
        quiet_point();
        expect_row("binv", 3 * SfWays);
        cmd(CMD_DBG_CHECK);
      end

      // TIMEOUTS
      "timeout_fwd", "timeout_inv", "timeout_binv", "timeout_query", "timeout_wb_data",
      "timeout_comp_ack": begin
        int d;
        d = 9;
        apb_w(RegSnpTimeout, 32'd200);
        apb_w(RegErrIrqEn, 32'h10);
        agent_cfg(d, AG_LATE_DELAY, 800);
        case (test)
          "timeout_fwd": begin
            req(d, REQ_GETX, line);
            agent_cfg(d, AG_MUTE_SNP, 32'h03);
            req(r, REQ_GETS, line, 0);
            cmd(CMD_EXPECT_POISON, r, 0, line, 1);
          end
          "timeout_inv": begin
            setup_shared(x, d, line);
            agent_cfg(d, AG_MUTE_SNP, 32'h04);
            req(r, REQ_GETX, line, 0);
          end
          "timeout_binv": begin
            for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(1400 + k, 47), 1);
            quiet_point();
            agent_cfg(d, AG_MUTE_SNP, 32'h08);
            req(r, REQ_GETS, ln(1500, 47), 0);
          end
          "timeout_query": begin
            inject(1, 1);
            req(x, REQ_GETX, line);
            poll(RegInjCount, '1, 1, 200);
            cmd(CMD_UNKNOWN, 0, 0, line);
            agent_cfg(d, AG_MUTE_SNP, 32'h10);
            req(r, REQ_GETS, line, 0);
            cmd(CMD_EXPECT_POISON, r, 0, line, 0);
            expected_errors |= 1 << ClsSfUe;
          end
          "timeout_wb_data": begin
            req(d, REQ_GETX, line);
            agent_cfg(d, AG_MUTE_WB, 1);
            req(d, REQ_PUTX, line);
          end
          default: begin
            agent_cfg(d, AG_MUTE_ACK, 1);
            req(d, REQ_GETS, line);
          end
        endcase

        // the agent is declared failed
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        poll(RegErrStatus, 32'h10, 32'h10, 100);
        wait_cycles(3);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
        apb_r(reg_cap(ClsTimeout, 1), d, 32'h3F);
        cmd(CMD_MARK_FAILED, d);
        cmd(CMD_NOTE_REG, 0, 0, '0, 0);
        script[$].addr = reg_count(ClsTimeout);

        // data the failed agent may hold dirty comes back poisoned
        case (test)
          "timeout_fwd": begin
            req(y, REQ_GETX, line, 0);
            cmd(CMD_EXPECT_POISON, y, 0, line, 1);
          end
          "timeout_binv": begin
            quiet_point();
            cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
            expected_errors |= 1 << ClsDatDrop;
            script.push_back('{kind: CMD_REQ, agent: y, op: int'(REQ_GETS), line: ln(1400, 47),
                             line2: ln(1401, 47), value: 0, addr: '0, data: '0, mask: '0,
                             strb: '1, err: 0});
            quiet_point();
            cmd(CMD_EXPECT_POISON, y, 0, '0, 3);
          end
          "timeout_wb_data", "timeout_comp_ack": begin
            req(y, REQ_GETS, line, 0);
            cmd(CMD_EXPECT_POISON, y, 0, line, 1);
          end
          default: begin
            req(y, REQ_GETS, line, 0);
          end
        endcase

        // every other request completes and the late answer is dropped
        for (int k = 0; k < 8; k++)
        cmd(CMD_REQ, k == d ? 15 : k, int'(REQ_GETX), ln(1600 + k, 48 + k), 1);
        quiet_point();
        wait_cycles(900);
        quiet_point();
        case (test)
          "timeout_wb_data": begin
            apb_cmd(CMD_APB_MIN, reg_count(ClsDatDrop), 1);
            expected_errors |= 1 << ClsDatDrop;
          end
          default: begin
            apb_cmd(CMD_APB_MIN, reg_count(ClsRspDrop), 1);
            expected_errors |= 1 << ClsRspDrop;
          end
        endcase
        expected_errors |= 1 << ClsTimeout;
        cmd(CMD_DBG_CHECK);
      end

      // REGISTERS
      "regs_access": begin
        logic [31:0] hwcfg;
        logic [31:0] set_mask;
        logic [31:0] way_mask;
        logic [11:0] unmapped [14];
        logic [11:0] zero_regs[17];
        hwcfg = {1'(LargeBuild), 3'd0, 4'(SetW), 8'(SfWays), 8'(NumTrk), 8'(NumAgents)};
        set_mask = (32'(1) << SetW) - 1;
        way_mask = ((32'(1) << WayW) - 1) << 16;
        unmapped = '{
            12'h008,
            12'h00C,
            12'h038,
            12'h03C,
            12'h060,
            12'h07C,
            12'h0A4,
            12'h0C0,
            12'h0FC,
            12'h190,
            12'h1FC,
            12'h200,
            12'h800,
            12'hFFC
        };

        // reset values, read during the initialization sweep
        apb_r(RegId, 32'h5746_0100);
        apb_r(RegHwcfg, hwcfg);
        apb_r(RegSnpTimeout, 32'h400);
        zero_regs = '{
            RegScrubInterval,
            RegScrubStatus,
            RegScrubPasses,
            RegErrStatus,
            RegErrIrqEn,
            RegErrOverflow,
            RegCntClear,
            RegFailedLo,
            RegFailedHi,
            RegDbgCtrl,
            RegDbgTag,
            RegDbgState,
            RegDbgSharers,
            RegInjCtrl,
            RegInjCount,
            RegRcvCount,
            RegEvtLost
        };
        foreach (zero_regs[k]) apb_r(zero_regs[k], 0);
        for (int c = 0; c < 9; c++) begin
          apb_r(reg_count(c), 0);
          for (int w = 0; w < 4; w++) apb_r(reg_cap(c, w), 0);
        end
        cmd(CMD_APB_IDLE);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
        wait_cycles(600);

        // read-only registers: PSLVERR on write, nothing changes
        apb_w(RegId, '1, '1, 1);
        apb_w(RegHwcfg, '1, '1, 1);
        apb_w(RegScrubStatus, '1, '1, 1);
        apb_w(RegScrubPasses, '1, '1, 1);
        apb_w(RegDbgTag, '1, '1, 1);
        apb_w(RegDbgState, '1, '1, 1);
        apb_w(RegDbgSharers, '1, '1, 1);
        apb_w(RegInjCount, '1, '1, 1);
        apb_w(RegRcvCount, '1, '1, 1);
        apb_w(RegEvtLost, '1, '1, 1);
        apb_w(RegFailedLo, '1, '1, 1);
        apb_w(RegFailedHi, '1, '1, 1);
        for (int c = 0; c < 9; c++) begin
          apb_w(reg_count(c), '1, '1, 1);
          for (int w = 0; w < 4; w++) apb_w(reg_cap(c, w), '1, '1, 1);
        end
        apb_r(RegId, 32'h5746_0100);
        apb_r(RegHwcfg, hwcfg);
        apb_r(RegScrubPasses, 0);
        apb_r(RegRcvCount, 0);
        apb_r(RegFailedLo, 0);
        apb_r(RegFailedHi, 0);
        apb_r(reg_count(4), 0);
        apb_r(reg_cap(4, 2), 0);

        // unmapped offsets
        foreach (unmapped[k]) begin
          apb_r(unmapped[k], 0, 0, 1);
          apb_w(unmapped[k], '1, '1, 1);
        end

        // read-write fields and PSTRB
        apb_w(RegSnpTimeout, '1);
        apb_r(RegSnpTimeout, 32'h0000_FFFF);
        apb_w(RegSnpTimeout, 32'h1234_5678, 4'b0001);
        apb_r(RegSnpTimeout, 32'h0000_FF78);
        apb_w(RegSnpTimeout + 12'h3, 32'h400);
        apb_r(RegSnpTimeout + 12'h1, 32'h400);
        apb_w(RegErrIrqEn, '1);
        apb_r(RegErrIrqEn, 32'h1FF);
        apb_w(RegErrIrqEn, 0);
        apb_w(RegScrubInterval, '1);
        apb_r(RegScrubInterval, '1);
        apb_w(RegScrubInterval, 0);
        apb_r(RegScrubInterval, 0);
        apb_r(RegScrubStatus, 1);
        apb_w(RegDbgCtrl, 32'h000F_07FF);
        apb_r(RegDbgCtrl, set_mask | way_mask, 32'h000F_07FF);
        apb_w(RegDbgCtrl, 0);
        apb_w(RegInjCtrl, 32'hFFFF_002F);
        apb_r(RegInjCtrl, 32'hFFFF_000F);
        apb_w(RegInjCtrl, 32'h0000_0002);
        apb_r(RegInjCtrl, 32'h0000_0002);
        apb_w(RegInjCtrl, 32'h0000_0003);
        apb_r(RegInjCtrl, 32'h0000_0003);
        apb_w(RegInjCtrl, 0);
        apb_r(RegInjCtrl, 0);

        // write-only and write-one-to-clear registers accept writes
        apb_w(RegCntClear, '1);
        apb_r(RegCntClear, 0);
        apb_w(RegErrStatus, '1);
        apb_w(RegErrOverflow, '1);
        apb_r(RegErrStatus, 0);
        apb_r(RegFailedLo, 0);
        apb_r(RegFailedHi, 0);

        // two misrouted reads: W1C with PSTRB, overflow, capture, counter clear and irq_o
        cmd(CMD_APB_IDLE);
        req(r, REQ_GETS, bad, 0);
        req(r, REQ_GETX, bad, 0);
        apb_r(RegErrStatus, 32'h4);
        apb_r(RegErrOverflow, 32'h4);
        apb_r(reg_count(ClsReq), 2);
        apb_r(reg_cap(ClsReq, 0), 32'h0800_0000, 32'hFF00_0000);
        apb_r(reg_cap(ClsReq, 2), 32'(bad[31:0]));
        apb_r(reg_cap(ClsReq, 3), 32'(bad[41:32]));
        cmd(CMD_APB_IDLE);
        wait_cycles(3);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
        apb_w(RegErrIrqEn, 32'h4);
        cmd(CMD_APB_IDLE);
        wait_cycles(3);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
        apb_w(RegErrStatus, 32'h4, 4'b0000);
        cmd(CMD_APB_IDLE);
        wait_cycles(3);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
        apb_r(RegErrStatus, 32'h4);
        apb_w(RegErrStatus, 32'h4, 4'b0001);
        cmd(CMD_APB_IDLE);
        wait_cycles(3);
        cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
        apb_r(RegErrStatus, 0);
        apb_w(RegErrOverflow, 32'h4);
        apb_r(RegErrOverflow, 0);
        apb_w(RegCntClear, 32'h4, 4'b0010);
        apb_r(reg_count(ClsReq), 2);
        apb_w(RegCntClear, 32'h4);
        apb_r(reg_count(ClsReq), 0);
        apb_r(RegId, 32'h5746_0100, '1, 0, 3'b111);
        apb_w(RegErrIrqEn, 0);
        cmd(CMD_APB_IDLE);
      end

      // FILTER ERRORS
      "ce_words": begin
        // One single-bit error on each word, each found by the next request to the set.
        for (int w = 0; w < 3; w++) begin
          inject(w, 0);
          req(x, REQ_GETS, ln(1700 + w, 80 + w));
          poll(RegInjCount, '1, w + 1, 200);
          apb_r(RegInjCtrl, 0, 32'h30);
          req(y, REQ_GETS, ln(1700 + w, 80 + w));
          apb_r(reg_count(ClsSfCe), w + 1);
        end
        apb_r(reg_cap(ClsSfCe, 0), 32'(80), 32'h0003_07FF);
        apb_r(RegErrOverflow, 32'h1);
        apb_r(reg_count(ClsSfUe), 0);
        expected_errors = 1 << ClsSfCe;
        cmd(CMD_DBG_CHECK);
      end
      "ue_state_m_line", "ue_state_scrub": begin
        // Double-bit error on the state word of the entry of a Modified line.
        inject(1, 1);
        req(x, REQ_GETX, line);
        poll(RegInjCount, '1, 1, 200);
        cmd(CMD_UNKNOWN, 0, 0, line);
        cmd(CMD_EXPECT_STATE, x, 0, line, int'(ST_M));
        if (test == "ue_state_scrub") begin
          apb_w(RegScrubInterval, 2);
          poll(RegScrubPasses, '1, 2, 12000);
          apb_w(RegScrubInterval, 0);
          apb_r(reg_count(ClsSfUe), 1);
          quiet_point();
          cmd(CMD_EXPECT_RECOVERED, 0, 0, line);
          expect_query(QM_RECOVERY, 1, line);
          expect_rcv(1);
          scan(line);
          scan_expect(SC_LINE_STATE, 1, line, x);
        end
        req(r, REQ_GETS, line);
        expect_query(QM_ALL, 1, line);
        if (test == "ue_state_scrub") expect_rcv(1);
        cmd(CMD_EXPECT_STATE, x, 0, line, int'(ST_O));
        cmd(CMD_EXPECT_POISON, r, 0, line, 0);
        apb_r(reg_count(ClsSfUe), 1);
        apb_r(reg_cap(ClsSfUe, 0), 32'h0001_0000 | 32'(17), 32'h0003_07FF);
        expect_row("gets_em_x");
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      "ue_tag_one": begin
        // Double-bit error on one tag word: rebuilt from the parity word, no QUERY.
        inject(0, 1);
        req(x, REQ_GETX, line);
        poll(RegInjCount, '1, 1, 200);
        cmd(CMD_DAMAGE);
        req(r, REQ_GETS, line);
        apb_r(reg_count(ClsSfUe), 1);
        apb_r(reg_cap(ClsSfUe, 0), 32'(17), 32'h0003_07FF);
        expect_row("gets_em_x");
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      "ue_tag_two": begin
        // Two tag words of one set damaged in one write (pair injection), then requests that
        // miss in the set broadcast.
        req(x, REQ_GETX, ln(1800, 90));
        inject(3, 1);
        req(y, REQ_GETX, ln(1801, 90));
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        scan(ln(1800, 90));
        scan_expect(SC_LOST_WAYS, 2);
        cmd(CMD_EXPECT_LOST, 0, 0, ln(1800, 90));
        req(3, REQ_GETS, ln(1800, 90));
        req(3, REQ_GETS, ln(1801, 90));
        req(3, REQ_GETS, ln(1802, 90));
        req(3, REQ_GETS, ln(1803, 90));
        expect_query(QM_REQUEST, 1, ln(1801, 90));
        apb_cmd(CMD_APB_MIN, RegRcvCount, 1);
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end

      // LOST WAYS AND THE LOST-LINE COUNT
      "lost_pair": begin
        // A pair injection on one write of a full set leaves two LOST ways, and the QUERY of the
        // next request to each lost line puts it back into a LOST way.
        line_addr_t base;
        base = ln(1900, 91);
        fill_set(base, 1900, 1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 0);
        inject(3, 1);
        req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
        poll(RegInjCount, '1, 1, 300);
        apb_r(RegInjCtrl, 0, 32'h30);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        cmd(CMD_EXPECT_LOST, 0, 0, base);
        scan(base);
        scan_expect(SC_LOST_WAYS, 2);
        scan_expect(SC_LOST_COUNT, 0);
        expect_rcv(0);
        req_pick(0, REQ_GETS, 1);
        expect_rcv(1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 1);
        scan_expect(SC_LOST_COUNT, 0);
        req_pick(0, REQ_GETS, 1);
        expect_rcv(2);
        expect_query(QM_REQUEST, 2);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 0);
        // out of broadcast mode: a new line allocates with no QUERY
        req(0, REQ_GETS, ln(1950, 91), 0);
        expect_rcv(2);
        expect_query(QM_ALL, 2);
        // CNT_CLEAR bit 18 clears RCV_COUNT, and only with its byte lane
        apb_w(RegCntClear, 32'h0004_0000, 4'b1011);
        expect_rcv(2);
        apb_w(RegCntClear, 32'h0004_0000);
        expect_rcv(0);
        apb_w(RegCntClear, 32'h0008_0000);
        apb_expect(RegEvtLost, 0);
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
        expect_row("binv", 1);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      "lost_reuse": begin
        // A miss with no holder reuses a LOST way whose line is still held (count 1). The first
        // lost line then goes into the other LOST way, and the second allocates with a victim
        // and takes the count back to 0.
        line_addr_t base;
        base = ln(2000, 92);
        fill_set(base, 2000, 1);
        inject(3, 1);
        req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        cmd(CMD_EXPECT_LOST, 0, 0, base);
        scan(base);
        scan_expect(SC_LOST_WAYS, 2);
        scan_expect(SC_LOST_COUNT, 0);
        req(0, REQ_GETS, ln(2050, 92), 0);
        expect_rcv(1);
        expect_query(QM_REQUEST, 1, ln(2050, 92));
        scan(base);
        scan_expect(SC_LOST_WAYS, 1);
        scan_expect(SC_LOST_COUNT, 1);
        scan_expect(SC_LINE_STATE, 1, ln(2050, 92), 0);
        req_pick(NumAgents - 2, REQ_GETS, 1);
        expect_rcv(2);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 1);
        req_pick(NumAgents - 3, REQ_GETS, 1);
        expect_rcv(3);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 0);
        req(0, REQ_GETS, ln(2051, 92), 0);
        expect_rcv(3);
        expect_query(QM_ALL, 3);
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
        expect_row("binv", 2);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      "lost_count": begin
        // Count 0, then 1 after a LOST-way reuse whose new tag is damaged again with its LOST
        // partner, then 15 after a parity-word error while ways are LOST, sticky through
        // recoveries with holders and a miss with none.
        line_addr_t base;
        base = ln(2100, 93);
        fill_set(base, 2100, 1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 0);
        inject(3, 1);
        req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 2);
        scan_expect(SC_LOST_COUNT, 0);

        // reuse of a LOST way, then a pair injection on a hit of the reused way
        cand_lines.push_back(ln(2150, 93));
        picked[longint'(ln(2150, 93))] = 1;
        req(0, REQ_GETS, ln(2150, 93), 0);
        expect_rcv(1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 1);
        scan_expect(SC_LOST_COUNT, 1);
        inject(3, 1);
        req(0, REQ_GETS, ln(2150, 93), 0);
        poll(RegInjCount, '1, 2, 300);
        expect_rcv(1);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 2);
        scan_expect(SC_LOST_COUNT, 1);
        scan_expect(SC_LINE_PRESENT, 0, ln(2150, 93));
        picked.delete(longint'(ln(2150, 93)));

        // parity-word error while two ways are LOST
        cmd(CMD_RECOVERY_ANY, 0, 0, '0, 1);
        inject(2, 1);
        req_pick(NumAgents - 2, REQ_GETS, 0);
        poll(RegInjCount, '1, 3, 300);
        expect_rcv(1);
        scan(base);
        scan_expect(SC_LOST_WAYS, 2);
        scan_expect(SC_LOST_COUNT, 15);

        // three lost lines with holders, two into the LOST ways and the third allocated
        for (int k = 0; k < 3; k++) begin
          req_pick(NumAgents - 3 - k, REQ_GETS, 1);
          expect_rcv(2 + k);
          scan(base);
          scan_expect(SC_LOST_WAYS, k < 2 ? 1 - k : 0);
          scan_expect(SC_LOST_COUNT, 15);
        end

        // a miss with no holder still broadcasts, a hit does not
        req(0, REQ_GETS, ln(2160, 93), 0);
        expect_rcv(5);
        expect_query(QM_REQUEST, 1, ln(2160, 93));
        req(0, REQ_GETS, ln(2160, 93), 0);
        expect_rcv(5);
        scan(base);
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, 15);
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 3);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      "all_lost": begin
        // Pair injections on hits of even ways make every way of a full set LOST. Misses with no
        // holder are then issued together, and then the lost lines. In a second set every way
        // is UNKNOWN and held by nobody, so a miss posts and a recovery tracker frees a way.
        int set;
        int set2;
        int count;
        set = 94;
        set2 = 95;
        count = 0;
        cfg.max_cycles = 80000;
        fill_set(ln(2200, set), 2200, 1);
        scan(ln(2200, set));
        for (int k = 0; k < SfWays / 2; k++) begin
          inject(3, 1);
          cmd(CMD_REQ_WAY, 0, int'(REQ_GETS), ln(2200, set), 2 * k);
          quiet_point();
          poll(RegInjCount, '1, k + 1, 300);
          cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
          scan(ln(2200, set));
          scan_expect(SC_LOST_WAYS, 2 * (k + 1));
        end
        expect_rcv(0);
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, (SfWays + 1 + k) % NumAgents, int'(REQ_GETS), ln(2300 + k, set), 0);
        quiet_point();
        count = SfWays > 15 ? 15 : SfWays;
        expect_rcv(SfWays);
        scan(ln(2200, set));
        scan_expect(SC_LOST_WAYS, 0);
        scan_expect(SC_LOST_COUNT, count);
        for (int k = 0; k < SfWays; k++) req_pick(NumAgents - 1, REQ_GETS, 1);
        expect_rcv(2 * SfWays);
        scan(ln(2200, set));
        scan_expect(SC_LOST_COUNT, count == 15 ? 15 : count - SfWays);

        // every way UNKNOWN, none held
        for (int k = 0; k < SfWays; k++) begin
          inject(1, 1);
          req(1 + k % (NumAgents - 1), REQ_GETS, ln(2400 + k, set2), 0);
          poll(RegInjCount, '1, SfWays / 2 + k + 1, 300);
          cmd(CMD_UNKNOWN, 0, 0, ln(2400 + k, set2));
          if (k % 2 == 0) cmd(CMD_DROP, 1 + k % (NumAgents - 1), 0, ln(2400 + k, set2));
        end
        scan(ln(2400, set2));
        scan_expect(SC_UNKNOWN_WAYS, SfWays);
        cmd(CMD_NOTE_REG);
        script[$].addr = RegRcvCount;
        req(0, REQ_GETS, ln(2500, set2), 0);
        expect_query(QM_RECOVERY, 1);
        expect_rcv(2 * SfWays + 1);
        scan(ln(2400, set2));
        scan_expect(SC_UNKNOWN_WAYS, SfWays - 1);
        scan_expect(SC_LINE_STATE, 1, ln(2500, set2), 0);
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), SfWays / 2 + SfWays);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end

      // FAILED OWNERS
      "failed_owner": begin
        // Agent 9 owns lines in M (one of them with a damaged state word) and in O, stops
        // answering and is declared failed through a forward on another line. Then recovery,
        // eviction and forwards of its lines, and an owner that fails before its COMP_ACK.
        int         d;
        int         w;
        int         z;
        line_addr_t damaged;
        line_addr_t fwd_line;
        line_addr_t getx_line;
        line_addr_t gets_line;
        line_addr_t acked;
        d         = 9;
        w         = 10;
        z         = 3;
        damaged   = ln(2700, 100);
        fwd_line  = ln(2701, 101);
        getx_line = ln(2702, 103);
        gets_line = ln(2703, 104);
        acked     = ln(2704, 105);
        apb_w(RegSnpTimeout, 32'd200);
        inject(1, 1);
        req(d, REQ_GETX, damaged);
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, damaged);
        req(d, REQ_GETX, fwd_line);
        req(d, REQ_GETX, getx_line);
        req(d, REQ_GETX, gets_line);
        for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(2800 + k, 102), 1);
        quiet_point();
        for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, y, int'(REQ_GETS), ln(2800 + k, 102), 0);
        quiet_point();

        // declared failed through a forward that is never answered
        agent_cfg(d, AG_MUTE_SNP, 32'h1F);
        req(r, REQ_GETS, fwd_line, 0);
        cmd(CMD_EXPECT_POISON, r, 0, fwd_line, 1);
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        cmd(CMD_MARK_FAILED, d);

        // (a) UNKNOWN entry with no owner answering, memory poisoned before the read
        req(y, REQ_GETS, damaged, 0);
        cmd(CMD_EXPECT_POISON, y, 0, damaged, 1);
        cmd(CMD_EXPECT_MEM_POISON, 0, 0, damaged);
        expect_query(QM_REQUEST, 1, damaged);
        expect_rcv(1);

        // (b) victim whose owner failed, BINV to the sharer only and the line poisoned
        req(r, REQ_GETS, ln(2900, 102), 0);
        cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
        cmd(CMD_REQ_BINV, z, int'(REQ_GETS), '0, 0);
        quiet_point();
        cmd(CMD_EXPECT_POISON, z, 0, '0, 3);

        // (c) forwards to the failed owner are not sent, memory data comes poisoned
        req(y, REQ_GETX, getx_line, 0);
        cmd(CMD_EXPECT_POISON, y, 0, getx_line, 1);
        cmd(CMD_EXPECT_STATE, y, 0, getx_line, int'(ST_M));
        req(z, REQ_GETS, gets_line, 0);
        cmd(CMD_EXPECT_POISON, z, 0, gets_line, 1);
        cmd(CMD_EXPECT_STATE, z, 0, gets_line, int'(ST_S));

        // (d) requester of dirty forwarded data fails before COMP_ACK and stays owner
        req(11, REQ_GETX, acked);
        agent_cfg(w, AG_MUTE_ACK, 1);
        req(w, REQ_GETX, acked);
        poll(RegFailedLo, 32'(1) << w, 32'(1) << w, 3000);
        cmd(CMD_MARK_FAILED, w);
        req(y, REQ_GETS, acked, 0);
        cmd(CMD_EXPECT_POISON, y, 0, acked, 1);

        apb_expect(reg_count(ClsTimeout), 2);
        apb_expect(reg_count(ClsRspDrop), 0);
        expect_row("gets_em_x", 2);
        expect_row("getx_em_x", 2);
        expected_errors = (1 << ClsSfUe) | (1 << ClsTimeout);
        cmd(CMD_DBG_CHECK);
      end
      "binv_late_data": begin
        // Agent 9 owns every way of a set in M and is declared failed through a COMP_ACK that
        // never comes. A BINV sent to it 400 cycles before that is answered with dirty data
        // about 100 cycles after it, within the BINV's own bound, so the tracker takes the data.
        int         d;
        line_addr_t held;
        d    = 9;
        held = ln(3001, 111);
        apb_w(RegSnpTimeout, 32'd800);
        for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(3100 + k, 110), 1);
        quiet_point();
        agent_cfg(d, AG_ACK_DELAY, 60000);
        cmd(CMD_REQ, d, int'(REQ_GETX), held, 1);
        cmd(CMD_WAIT_AGENT, d);
        wait_cycles(400);
        agent_cfg(d, AG_SNP_DELAY, 680);
        script[$].line = 8'h08;
        cmd(CMD_REQ, r, int'(REQ_GETS), ln(3200, 110), 0);
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        cmd(CMD_KILL, d);
        cmd(CMD_MARK_FAILED, d);
        wait_cycles(1500);
        quiet_point();
        cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, '0, 2);
        apb_expect(reg_count(ClsTimeout), 1);
        apb_expect(reg_count(ClsRspDrop), 0);
        apb_expect(reg_count(ClsDatDrop), 0);
        expect_row("binv", 1);
        expected_errors = 1 << ClsTimeout;
        cmd(CMD_DBG_CHECK);
      end

      // FAILED-AGENT MASK
      "regs_failed": begin
        int d;
        d = 9;
        apb_w(RegSnpTimeout, 32'd200);
        agent_cfg(d, AG_MUTE_ACK, 1);
        req(d, REQ_GETS, line);
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        cmd(CMD_MARK_FAILED, d);
        apb_w(RegFailedLo, 0, '1, 1);
        apb_w(RegFailedLo, '1, '1, 1);
        apb_w(RegFailedHi, '1, '1, 1);
        apb_expect(RegFailedLo, 32'(1) << d);
        apb_expect(RegFailedHi, 0);
        apb_w(RegCntClear, '1);
        apb_w(RegErrStatus, '1);
        apb_w(RegErrOverflow, '1);
        apb_expect(RegFailedLo, 32'(1) << d);
        wait_cycles(100);
        apb_expect(RegFailedLo, 32'(1) << d);

        // only a reset clears the mask, and the agent works again after it
        cmd(CMD_RESET);
        apb_expect(RegFailedLo, 0);
        apb_expect(RegFailedHi, 0);
        req(d, REQ_GETX, ln(3300, 120));
        req(r, REQ_GETS, ln(3300, 120));
        expect_row("gets_em_x");
        cmd(CMD_DBG_CHECK);
      end

      "reset_recovery": begin
        // Reset while a recovery tracker's QUERY is open and the scrubber runs, then a request
        // to the recovered line in the first cycle the fabric may send one.
        agent_cfg(4, AG_SNP_DELAY, 300);
        script[$].line = 8'h10;
        inject(1, 1);
        req(x, REQ_GETX, ln(3400, 30));
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, ln(3400, 30));
        apb_w(RegScrubInterval, 1);
        wait_query(ln(3400, 30), 1);
        cmd(CMD_RESET, 0, 0, ln(3400, 30), 1);
        quiet_point();
        expect_query(QM_ALL, 1, ln(3400, 30));
        expect_rcv(0);
        apb_expect(RegScrubInterval, 0);
        expect_row("gets_miss");
        cmd(CMD_DBG_CHECK);
      end

      // WRITE AFTER A FAILED WRITE
      "wr_err_two": begin
        // The write W1 (owner x writes back from O) fails. W2 (sharer y upgrades, stores and
        // writes back) must wait for the poisoned rewrite of W1. B responses take 300 cycles.
        cfg.b_latency = 300;
        req(x, REQ_GETX, line);
        req(y, REQ_GETS, line);
        cmd(CMD_MEM_WR_ERR, 0, 0, line);
        cmd(CMD_REQ, x, int'(REQ_PUTX), line, 1);
        cmd(CMD_WAIT_AGENT, x);
        cmd(CMD_REQ, y, int'(REQ_UPG), line, 1);
        cmd(CMD_WAIT_AGENT, y);
        cmd(CMD_REQ, y, int'(REQ_PUTX), line, 1);
        cmd(CMD_WAIT_AGENT, y);
        quiet_point();
        cmd(CMD_WRITE_ORDER, 0, 0, line);
        cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, line);
        req(r, REQ_GETS, line, 0);
        cmd(CMD_EXPECT_POISON, r, 0, line, 0);
        apb_expect(reg_count(ClsAxiWr), 1);
        expect_row("putx_o_r");
        expect_row("upg_s_exact");
        expect_row("putx_em_r");
        expected_errors = 1 << ClsAxiWr;
        cmd(CMD_DBG_CHECK);
      end

      // SCRUB-STARTED RECOVERY MEETING A REQUEST
      "scrub_meet": begin
        // Agent 4 answers QUERY 300 cycles late, so each recovery is still open when the other
        // side reaches the line. First the request's QUERY is open when the scrubber finds the
        // way, then the recovery tracker's QUERY is open when the request arrives.
        line_addr_t first;
        line_addr_t second;
        first  = ln(2600, 5);
        second = ln(2601, 200);
        agent_cfg(4, AG_SNP_DELAY, 300);
        script[$].line = 8'h10;
        inject(1, 1);
        req(x, REQ_GETX, first);
        poll(RegInjCount, '1, 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, first);
        inject(1, 1);
        req(x, REQ_GETX, second);
        poll(RegInjCount, '1, 2, 300);
        cmd(CMD_UNKNOWN, 0, 0, second);

        cmd(CMD_REQ, r, int'(REQ_GETS), first, 0);
        wait_query(first, 1);
        apb_w(RegScrubInterval, 1);
        wait_cycles(60);
        apb_w(RegScrubInterval, 0);
        quiet_point();
        expect_query(QM_REQUEST, 1, first);
        expect_query(QM_RECOVERY, 0, first);
        expect_rcv(1);

        apb_w(RegScrubInterval, 1);
        wait_query(second, 1, 4000);
        apb_w(RegScrubInterval, 0);
        cmd(CMD_REQ, y, int'(REQ_GETS), second, 0);
        quiet_point();
        expect_query(QM_RECOVERY, 1, second);
        expect_query(QM_ALL, 1, second);
        expect_rcv(2);
        scan(first);
        scan_expect(SC_LINE_STATE, 2, first, x);
        scan(second);
        scan_expect(SC_LINE_STATE, 2, second, x);
        expect_ue_count(2);
        expect_row("gets_em_x", 2);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end

      "smoke", "random", "random_bp", "random_init", "hot_lines", "set_conflict", "reset_mid",
      "reset_first_access": begin
        for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
        lines.build(rng, cfg.num_lines, cfg.num_sets);
        cmd(CMD_RANDOM);
        cmd(CMD_QUIET);
        cmd(CMD_DBG_CHECK);
      end
      "throughput": begin
        for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
        lines.build(rng, 1, cfg.num_sets);
        cmd(CMD_THROUGHPUT);
        cmd(CMD_QUIET);
        if (cfg.dbg_check) cmd(CMD_DBG_CHECK);
      end
      "err_rate": begin
        for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
        lines.build(rng, 1, cfg.num_sets);
        cmd(CMD_THROUGHPUT, 0, 0, '0, 2);
        cmd(CMD_THROUGHPUT, 0, 0, '0, 1);
        cmd(CMD_TPUT_COMPARE);
        cmd(CMD_QUIET);
        apb_cmd(CMD_APB_MIN, RegInjCount, 0, '1, '1, 0, 1);
        if (cfg.inj_check_period) begin
          cmd(CMD_NOTE_REG);
          script[$].addr = RegInjCount;
          cmd(CMD_INJ_PERIOD_CHECK);
        end
        apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
        cmd(CMD_NOTE_REG);
        script[$].addr = RegInjCount;
        cmd(CMD_NOTE_REG);
        script[$].addr = reg_count(ClsSfUe);
        cmd(CMD_DBG_CHECK);
        expected_errors = 1 << ClsSfUe;
      end
      default: if (!build_race(test)) return 0;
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
          line_addr_t line;
          line = c.line;
          // line2 is the alternative when line was the last back-invalidated one
          if (c.line2 != '0 && mon.last_binv_valid && mon.last_binv_line == line) line = c.line2;
          chosen_line = line;
          if (!agents[c.agent].issue_raw(3'(c.op), line, 0, c.value != 0))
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
          if (c.value != 0) begin
            if (!random_step(c)) return;
          end else begin
            if (traffic_started == 0) begin
            traffic_started = 1;
              traffic(1);
            end
            if (total_issued() < cfg.num_requests) return;
            traffic(0);
          end
        end
        CMD_THROUGHPUT: begin
          // value bit 0 injects errors during the window, bit 1 keeps the traffic going after it
          if (tput_begin < 0) begin
            tput_begin = now + (tput_rates.size() == 0 ? cfg.tput_warm : 1000);
            if (traffic_started == 0) begin
              traffic_started = 1;
              traffic(1);
            end
            if (c.value[0]) begin
              ref_recovery_any(1);
              inj_word = 1;
              apb.write(RegInjCtrl,
                        (cfg.inj_period << 16) | InjRepeat | InjDouble | InjArm | inj_word);
              inj_next = tput_begin + cfg.tput_window / 2;
            end
          end
          if (now == tput_begin) tput_lines = mon.lines_done;
          // Switch to the tag word halfway; WORD is taken when the next request is raised.
          if (c.value[0] && now == inj_next) begin
            inj_word = 0;
            apb.write(RegInjCtrl,
                      (cfg.inj_period << 16) | InjRepeat | InjDouble | InjArm | inj_word);
          end
          if (now < tput_begin + cfg.tput_window) return;
          if (c.value[0]) apb.write(RegInjCtrl, '0);
          report_throughput(c.value[0]);
          tput_begin = -1;
          if (!c.value[1]) traffic(0);
        end
        CMD_TPUT_COMPARE: begin
          if (tput_rates.size() < 2) begin
            tb_error(now, "throughput comparison without two measured windows");
          end else begin
            notes.push_back($sformatf(
                            "throughput clean %0.3f, with errors %0.3f lines per cycle (%0.1f%%)",
                            tput_rates[0],
                            tput_rates[1],
                            100.0 * tput_rates[1] / tput_rates[0]
                            ));
            if (cfg.min_err_pct == 0)
              notes.push_back("throughput with errors not checked: no target is set for this run");
            else if (tput_rates[1] * 100.0 < tput_rates[0] * real'(cfg.min_err_pct))
              tb_error(now, $sformatf(
                       "throughput with errors %0.3f is below %0d%% of the clean %0.3f",
                       tput_rates[1],
                       cfg.min_err_pct,
                       tput_rates[0]
                       ));
          end
        end
        CMD_EXPECT_POISON: begin
          if (c.value[1]) c.line = chosen_line;
          if (agents[c.agent].state_of(c.line) == ST_I)
            tb_error(now, $sformatf("agent %0d lost line %h", c.agent, c.line));
          else if (agents[c.agent].copies[c.line].poison != c.value[0])
            tb_error(now, $sformatf(
                     "agent %0d copy of line %h poison %0d, expected %0d",
                     c.agent,
                     c.line,
                     agents[c.agent].copies[c.line].poison,
                     c.value[0]
                     ));
        end
        CMD_APB_WRITE: apb.write(c.addr, c.data, c.strb, c.err);
        CMD_APB_READ: apb.read_check(c.addr, c.data, c.mask, c.err, 3'(c.value));
        CMD_APB_IDLE: if (!apb.idle()) return;
        CMD_APB_MIN, CMD_NOTE_REG, CMD_POLL, CMD_APB_EXPECT: begin
          if (!poll_issued) begin
            if (poll_count == 0) poll_start = now;
            apb.read(c.addr);
            poll_issued = 1;
            return;
          end
          if (!apb.idle()) return;
          poll_issued = 0;
          // value 1: at least one injection per 1,000 requests of the last window
          if (c.kind == CMD_APB_MIN && c.value == 1) c.data = tput_window_lines / 1000;
          // value 2: one injection per PERIOD cycles of the last window
          if (c.kind == CMD_APB_MIN && c.value == 2) c.data = cfg.tput_window / cfg.inj_period;
          if (c.kind == CMD_APB_MIN && apb.rdata < c.data)
            tb_error(now, $sformatf(
                     "register %h reads %0d, expected at least %0d", c.addr, apb.rdata, c.data));
          if (c.kind == CMD_NOTE_REG)
            notes.push_back($sformatf("register %h reads %h", c.addr, apb.rdata));
          if (c.kind == CMD_APB_EXPECT)
            check((apb.rdata & c.mask) == c.data, $sformatf(
                  "register %h reads %0d under mask %h, expected %0d",
                  c.addr,
                  apb.rdata & c.mask,
                  c.mask,
                  c.data
                  ));
          if (c.kind == CMD_POLL && (apb.rdata & c.mask) != c.data) begin
            poll_count++;
            if (now - poll_start < c.value) return;
            tb_error(now, $sformatf(
                     "register %h reads %h after %0d cycles, expected %h under mask %h",
                     c.addr,
                     apb.rdata,
                     now - poll_start,
                     c.data,
                     c.mask
                     ));
          end
          poll_count = 0;
        end
        CMD_AGENT: begin
          wf_tb_agent ag;
          ag = agents[c.agent];
          case (agent_field_e'(c.op))
            AG_ACK_DELAY: ag.ack_delay = c.value;
            AG_SNP_DELAY: begin
              ag.snp_delay = c.value;
              ag.snp_delay_ops = c.line[7:0];
            end
            AG_MUTE_SNP: ag.mute_snp = 8'(c.value);
            AG_MUTE_WB: ag.mute_wb = c.value[0];
            AG_MUTE_ACK: ag.mute_ack = c.value[0];
            AG_LATE_DELAY: ag.late_delay = c.value;
            default: ;
          endcase
        end
        CMD_UNKNOWN: ref_sf_unknown(longint'(c.line));
        CMD_EXPECT_MEM_POISON: begin
          if (c.value[1]) c.line = mon.last_binv_line;
          if (!(mem.poisoned.exists(c.line) && mem.poisoned[c.line]))
            tb_error(now, $sformatf("memory holds line %h without poison", c.line));
        end
        CMD_EXPECT_LOST:
        if (ref_lost_count(longint'(c.line)) == 0)
          tb_error(now, $sformatf(
                   "no LOST way in the set of line %h, the broadcast path was not reached", c.line
                   ));
        CMD_EXPECT_RECOVERED:
        if (ref_line_unknown(longint'(c.line)) != 0)
          tb_error(now, $sformatf("entry of line %h was not rebuilt", c.line));
        CMD_DAMAGE: ref_damage_injected();
        CMD_RECOVERY_ANY: ref_recovery_any(c.value);
        CMD_DBG_CHECK: if (!dbg_step(c.value[0])) return;
        CMD_EXPECT_IRQ:
        if (last_irq !== c.value[0])
          tb_error(now, $sformatf("irq_o is %b, expected %b", last_irq, c.value[0]));
        CMD_WAIT_AGENT: if (agents[c.agent].pend.num() != 0) return;
        CMD_MARK_FAILED: begin
          agents[c.agent].hw_failed = 1;
          expected_failed[c.agent]  = 1'b1;
          if (agents[c.agent].failing) agents[c.agent].die();
          ref_agent_failed(c.agent);
        end
        CMD_EXPECT_STATE: begin
          if (agents[c.agent].state_of(c.line) != agent_state_e'(c.value))
            tb_error(now, $sformatf(
                     "agent %0d holds line %h in %s, expected %s",
                     c.agent,
                     c.line,
                     agents[c.agent].state_of(
                         c.line
                     ).name(),
                     agent_state_e'(c.value)
                     ));
        end
        CMD_SCAN: if (!scan_step(set_of(c.line))) return;
        CMD_SCAN_EXPECT: scan_check(c);
        CMD_WAIT_QUERY: begin
          if (wait_start < 0) wait_start = now;
          if (query_count(QM_ALL, c.line) < c.value) begin
            if (now - wait_start < c.op) return;
            tb_error(now, $sformatf(
                     "no QUERY number %0d for line %h within %0d cycles", c.value, c.line, c.op));
          end
          wait_start = -1;
        end
        CMD_EXPECT_QUERY: begin
          query_mode_e mode;
          mode = query_mode_e'(c.op);
          check(query_count(mode, c.line) == c.value, $sformatf(
                "%0d QUERY flits (%s) for line %h, expected %0d",
                query_count(
                    mode, c.line
                ),
                mode.name(),
                c.line,
                c.value
                ));
        end
        CMD_REQ_PICK: begin
          bit found;
          found = 0;
          foreach (cand_lines[k])
          if (!found && !picked.exists(
                  cand_lines[k]
              ) && (ref_line_unknown(
                  longint'(cand_lines[k])
              ) != 0) == c.value[0] && !agents[c.agent].busy.exists(
                  cand_lines[k]
              )) begin
            found = 1;
            chosen_line = cand_lines[k];
          end
          if (!found)
            tb_error(now, $sformatf("no %s line left to pick", c.value[0] ? "lost" : "kept"));
          else begin
            picked[longint'(chosen_line)] = 1;
            notes.push_back($sformatf(
                            "agent %0d op %0d to %s line %h",
                            c.agent,
                            c.op,
                            c.value[0] ? "lost" : "kept",
                            chosen_line
                            ));
            if (!agents[c.agent].issue_raw(3'(c.op), chosen_line, 0, 1))
              tb_error(now, $sformatf("script request of agent %0d refused", c.agent));
          end
        end
        CMD_REQ_BINV: begin
          chosen_line = mon.last_binv_line;
          if (!mon.last_binv_valid) tb_error(now, "no back-invalidation seen");
          else if (!agents[c.agent].issue_raw(3'(c.op), chosen_line, 0, c.value != 0))
            tb_error(now, $sformatf("script request of agent %0d refused", c.agent));
        end
        CMD_REQ_WAY: begin
          chosen_line = lines.make(longint'(scan_tag[c.value][TagW-1:0]), set_of(c.line));
          if (!scan_tag[c.value][28] || scan_tag[c.value][29])
            tb_error(now, $sformatf("way %0d of the last scan holds no tag", c.value));
          else if (!agents[c.agent].issue_raw(3'(c.op), chosen_line, 0, 0))
            tb_error(now, $sformatf("script request of agent %0d refused", c.agent));
        end
        CMD_STORE: begin
          if (c.value[1]) c.line = chosen_line;
          agents[c.agent].store(c.line);
        end
        CMD_KILL: agents[c.agent].die();
        CMD_EXPECT_MEM_CLEAN: begin
          if (c.value[1]) c.line = mon.last_binv_line;
          if (c.value[2]) c.line = chosen_line;
          check(mem.content.exists(c.line) && !(mem.poisoned.exists(c.line
                ) && mem.poisoned[c.line]), $sformatf(
                "memory holds line %h written without poison", c.line));
        end
        CMD_WRITE_ORDER: write_order_check(c.line);
        CMD_RESET: begin
          reset_request   = 1;
          first_req_valid = c.value[0];
          first_req_line  = c.line;
          void'(script.pop_front());
          return;
        end
        CMD_INJ_PERIOD_CHECK: inj_period_check();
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

  // DEBUG WINDOW WALK
  // Reads every way of every set that the model has a line in, and hands each set to the model.
  function bit dbg_step(bit sync);
    logic [31:0] tag;
    logic [31:0] state;
    logic [31:0] sharers;
    int          set;
    case (dbg_phase)
      0: begin
        dbg_sets  = ref_dbg_begin();
        dbg_index = 0;
        dbg_way   = 0;
        dbg_phase = 1;
        return 0;
      end
      1: begin
        if (dbg_index >= dbg_sets) begin
          notes.push_back($sformatf(
                          "debug window: %0d entries of %0d sets read, %0d mismatches",
                          dbg_entries,
                          dbg_sets,
                          dbg_mismatches
                          ));
          dbg_phase = 0;
          return 1;
        end
        set = ref_dbg_set(dbg_index);
        apb.write(RegDbgCtrl, 32'h8000_0000 | (32'(dbg_way) << 16) | 32'(set));
        apb.read(RegDbgCtrl);
        dbg_polls = 0;
        dbg_phase = 2;
        return 0;
      end
      2: begin
        if (!apb.idle()) return 0;
        if (apb.rdata[29] || !apb.rdata[30]) begin
          dbg_polls++;
          if (dbg_polls > 100) begin
            tb_error(
                now, $sformatf(
                "debug read of set %0d way %0d never completed", ref_dbg_set(dbg_index), dbg_way));
            dbg_phase = 0;
            return 1;
          end
          apb.read(RegDbgCtrl);
          return 0;
        end
        apb.read(RegDbgTag);
        apb.read(RegDbgState);
        apb.read(RegDbgSharers);
        dbg_phase = 3;
        return 0;
      end
      default: begin
        if (!apb.idle()) return 0;
        tag = apb.results[int'(RegDbgTag)];
        state = apb.results[int'(RegDbgState)];
        sharers = apb.results[int'(RegDbgSharers)];
        ref_dbg_way(dbg_way, int'(tag[28]), int'(tag[29]), longint'(tag[TagW-1:0]),
                    int'(state[1:0]), int'(state[13:8]), int'(sharers[28:0]), int'(tag[30]));
        dbg_entries++;
        dbg_way++;
        if (dbg_way == SfWays) begin
          dbg_mismatches += ref_dbg_check_set(now, ref_dbg_set(dbg_index), int'(sync));
          dbg_index++;
          dbg_way = 0;
        end
        dbg_phase = 1;
        return 0;
      end
    endcase
  endfunction

  // DIRECTED CHECKS
  function void check(bit ok, string what);
    if (!ok) begin
      tb_error(now, what);
      return;
    end
    checks_passed++;
    notes.push_back({"ok: ", what});
  endfunction

  function int query_count(query_mode_e mode, line_addr_t line);
    int n;
    n = 0;
    foreach (queries[k]) begin
      bit rcv;
      rcv = queries[k].idx >= RcvTrkBase && queries[k].idx < NumTrk;
      if (line != '0 && queries[k].line != line) continue;
      if (mode == QM_RECOVERY && !rcv) continue;
      if (mode == QM_REQUEST && rcv) continue;
      n++;
    end
    return n;
  endfunction

  // Reads every way of one set through the debug window.
  function bit scan_step(int set);
    case (scan_phase)
      0: begin
        scan_way   = 0;
        scan_phase = 1;
        return 0;
      end
      1: begin
        if (scan_way == SfWays) begin
          scan_phase = 0;
          scan_note(set);
          return 1;
        end
        apb.write(RegDbgCtrl, 32'h8000_0000 | (32'(scan_way) << 16) | 32'(set));
        apb.read(RegDbgCtrl);
        scan_polls = 0;
        scan_phase = 2;
        return 0;
      end
      2: begin
        if (!apb.idle()) return 0;
        if (apb.rdata[29] || !apb.rdata[30]) begin
          scan_polls++;
          if (scan_polls > 100) begin
            tb_error(now, $sformatf("debug read of set %0d way %0d never completed", set, scan_way
                     ));
            scan_phase = 0;
            return 1;
          end
          apb.read(RegDbgCtrl);
          return 0;
        end
        apb.read(RegDbgTag);
        apb.read(RegDbgState);
        scan_phase = 3;
        return 0;
      end
      default: begin
        if (!apb.idle()) return 0;
        scan_tag[scan_way]   = apb.results[int'(RegDbgTag)];
        scan_state[scan_way] = apb.results[int'(RegDbgState)];
        scan_way++;
        scan_phase = 1;
        return 0;
      end
    endcase
  endfunction

  function int scan_lost_ways();
    int n;
    n = 0;
    for (int w = 0; w < SfWays; w++) if (scan_tag[w][28] && scan_tag[w][29]) n++;
    return n;
  endfunction

  function int scan_unknown_ways();
    int n;
    n = 0;
    for (int w = 0; w < SfWays; w++)
    if (scan_tag[w][28] && !scan_tag[w][29] && scan_state[w][1:0] == 2'd3) n++;
    return n;
  endfunction

  function int scan_way_of(line_addr_t line);
    for (int w = 0; w < SfWays; w++)
    if (scan_tag[w][28] && !scan_tag[w][29] && scan_tag[w][TagW-1:0] == local_tag(line_local(line)))
      return w;
    return -1;
  endfunction

  function void scan_note(int set);
    string ways;
    ways = "";
    for (int w = 0; w < SfWays; w++)
    ways = {
      ways,
      !scan_tag[w][28] ? " -" : scan_tag[w][29] ? " LOST" : $sformatf(
          " %s",
          scan_state[w][1:0] == 2'd3 ? "UNKNOWN" : scan_state[w][1:0] == 2'd2 ? "O" :
                    scan_state[w][1:0] == 2'd1 ? "EM" : "S"
      )
    };
    notes.push_back($sformatf(
                    "set %0d ways:%s, lost-line count %0d", set, ways, scan_state[0][19:16]));
    for (int w = 1; w < SfWays; w++)
    if (scan_state[w][19:16] != scan_state[0][19:16])
      tb_error(now, $sformatf(
               "set %0d way %0d reports lost-line count %0d, way 0 reports %0d",
               set,
               w,
               scan_state[w][19:16],
               scan_state[0][19:16]
               ));
  endfunction

  function void scan_check(cmd_t c);
    int w;
    case (scan_field_e'(c.op))
      SC_LOST_WAYS:
      check(scan_lost_ways() == c.value, $sformatf(
            "%0d LOST ways, expected %0d", scan_lost_ways(), c.value));
      SC_LOST_COUNT:
      check(int'(scan_state[0][19:16]) == c.value, $sformatf(
            "lost-line count %0d, expected %0d", scan_state[0][19:16], c.value));
      SC_UNKNOWN_WAYS:
      check(scan_unknown_ways() == c.value, $sformatf(
            "%0d UNKNOWN ways, expected %0d", scan_unknown_ways(), c.value));
      SC_LINE_PRESENT: begin
        w = scan_way_of(c.line);
        check((w >= 0 && scan_state[w][1:0] != 2'd3) == c.value[0], $sformatf(
              "line %h %s a readable entry (way %0d)", c.line, c.value[0] ? "has" : "has no", w));
      end
      SC_LINE_UNKNOWN: begin
        w = scan_way_of(c.line);
        check((w >= 0 && scan_state[w][1:0] == 2'd3) == c.value[0], $sformatf(
              "line %h %s UNKNOWN (way %0d)", c.line, c.value[0] ? "is" : "is not", w));
      end
      default: begin
        w = scan_way_of(c.line);
        check(
            w >= 0 && int'(scan_state[w][1:0]) == c.value &&
              (c.value == 0 || int'(scan_state[w][13:8]) == c.agent),
            $sformatf(
            "line %h entry in state %0d owner %0d (way %0d), expected state %0d owner %0d",
            c.line,
            w < 0 ? -1 : int'(scan_state[w][1:0]),
            w < 0 ? -1 : int'(scan_state[w][13:8]),
            w,
            c.value,
            c.agent
            ));
      end
    endcase
  endfunction

  // The first write of the line fails, its poisoned rewrite follows, and the next write is
  // issued only after the rewrite's B response.
  function void write_order_check(line_addr_t line);
    wf_tb_memory::write_rec_t w[$];
    foreach (mem.write_log[k]) if (mem.write_log[k].line == line) w.push_back(mem.write_log[k]);
    foreach (w[k])
    notes.push_back($sformatf(
                    "write %0d of line %h: AW cycle %0d, B cycle %0d, error %0d, poison %0d",
                    k,
                    line,
                    w[k].aw_cycle,
                    w[k].b_cycle,
                    w[k].error,
                    w[k].poison
                    ));
    if (w.size() != 3) begin
      tb_error(now, $sformatf("line %h written %0d times, expected 3", line, w.size()));
      return;
    end
    check(w[0].error && !w[1].error && w[1].poison && !w[2].error && !w[2].poison, $sformatf(
          "line %h written as failed write, poisoned rewrite, good write", line));
    check(w[2].aw_cycle > w[1].b_cycle && w[1].b_cycle >= 0, $sformatf(
          "second write of line %h issued at cycle %0d, after the rewrite's B at cycle %0d",
          line,
          w[2].aw_cycle,
          w[1].b_cycle
          ));
  endfunction

  // Repeat mode counts filter row writes. Every request looks its set up once and writes it,
  // and a recovery adds at most two writes (the rebuild and the replay), so the injections
  // applied while armed lie between reqs / PERIOD and (reqs + 2 * queries) / PERIOD, widened
  // by two for the partial periods at either end and the rewrite of INJ_CTRL halfway.
  function void inj_period_check();
    int unsigned period;
    int unsigned low;
    int unsigned high;
    period = cfg.inj_period < 3 ? 3 : cfg.inj_period;
    low = inj_reqs / period;
    low = low > 2 ? low - 2 : 0;
    high = (inj_reqs + 2 * inj_queries + period - 1) / period + 2;
    notes.push_back($sformatf(
                    "while armed: %0d requests, %0d QUERY broadcasts, %0d injections applied",
                    inj_reqs,
                    inj_queries,
                    apb.rdata
                    ));
    check(apb.rdata >= low && apb.rdata <= high, $sformatf(
          "INJ_COUNT %0d within %0d to %0d for PERIOD %0d", apb.rdata, low, high, cfg.inj_period));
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
    notes.push_back($sformatf("directed checks passed: %0d", checks_passed));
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
    if ({apb.results['h034], apb.results['h030]} !== expected_failed)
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

  function void report_throughput(bit with_errors = 0);
    real rate;
    tput_window_lines = mon.lines_done - tput_lines;
    rate = real'(tput_window_lines) / real'(cfg.tput_window);
    tput_rates.push_back(rate);
    notes.push_back($sformatf(
                    "throughput %0.3f lines per cycle over %0d cycles (%0d agents)%s",
                    rate,
                    cfg.tput_window,
                    cfg.active_agents,
                    with_errors ? " with injected filter errors" : ""
                    ));
    if (cfg.num_sets != 0)
      notes.push_back($sformatf(
                      "throughput traffic confined to %0d of %0d sets, so only those %0d entries of the filter are full",
                      lines.sets.size(),
                      SfSets,
                      lines.sets.size() * SfWays
                      ));
    if (!with_errors && cfg.min_tput_permille != 0 && rate * 1000.0 < real'(cfg.min_tput_permille))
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
    if (cfg.test == "reset_first_access") apb.write(RegSnpTimeout, 32'h0000_0777);
    apb.read('0);
    apb.read('0);
    if (first_req_valid) begin
      first_req_valid = 0;
      void'(agents[0].issue(REQ_GETS, first_req_line, 1, 0));
      urgent_pending = 1;
    end
    if (reset_done_mid) begin
      line_addr_t line;
      line = lines.pick(rng);
      void'(agents[0].issue(REQ_GETS, line, 1));
      urgent_pending  = 1;
      traffic_started = 0;
    end
  endfunction

  // QUERY FLITS AND INJECTION WINDOW
  function void watch_recovery(const ref dut_out_t o);
    if (o.snp_valid && o.snp.op == SNP_QUERY) begin
      logic [63:0] need;
      need = '0;
      for (int a = 0; a < NumAgents; a++)
      if (!expected_failed[a] && !agents[a].dead) need[a] = 1'b1;
      queries.push_back('{cycle: now, line: o.snp.addr, idx: int'(o.snp.htag.idx),
                        dest: longint'(o.snp.dest)});
      if (inj_armed) inj_queries++;
      if ((64'(o.snp.dest) & need) != need)
        tb_error(now, $sformatf(
                 "QUERY for line %h to %h leaves out agents that have not failed (%h)",
                 o.snp.addr,
                 o.snp.dest,
                 need
                 ));
      if (cfg.verbose)
        $display(
            "%0d: QUERY line %h home index %0d dest %h", now, o.snp.addr, o.snp.htag.idx, o.snp.dest
        );
    end
    if (drv.req_valid && inj_armed) inj_reqs++;
    if (drv.psel && drv.penable && drv.pwrite && o.pready === 1'b1 &&
        drv.paddr[11:2] == RegInjCtrl[11:2] && drv.pstrb[0]) begin
      inj_armed = drv.pwdata[4];
      ref_inj_armed(int'(inj_armed));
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
    last_irq = o.irq;
    outputs_busy = o.snp_valid || o.rsp_out_valid || o.dat_out_valid || o.arvalid || o.awvalid ||
        o.wvalid;
    mon.outputs(o);
    mon.inputs(drv);
    watch_recovery(o);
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
    if (reset_request) begin
      reset_request = 0;
      notes.push_back($sformatf("reset at cycle %0d", now));
      reset_all();
      expected_failed = '0;
      n = idle_inputs();
      n.rst_n = 1'b0;
      phase = PH_RESET;
    end
    if (cfg.reset_at != 0 && !reset_done_mid && now >= cfg.reset_at) begin
      reset_done_mid = 1;
      notes.push_back($sformatf("reset at cycle %0d with %0d requests open", now, ref_open()));
      reset_all();
      n = idle_inputs();
      n.rst_n = 1'b0;
      phase = PH_RESET;
      script.delete();
      if (cfg.test == "reset_first_access") apb_r(RegSnpTimeout, 32'h0000_0777);
      cmd(CMD_RANDOM);
      cmd(CMD_QUIET);
      cmd(CMD_DBG_CHECK);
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
    ref_print_queries();
    ref_print_fail_reads();
    $display(
        "requests issued %0d, memory reads %0d (%0d errors), writes %0d (%0d errors), cycles %0d",
        total_issued(), mem.reads, mem.read_errors, mem.writes, mem.write_errors, now);
    return tb_errors == 0 && ref_errors() == 0;
  endfunction

  // RANDOM RUNS WITH DAMAGE, A FAILING AGENT AND THE THROUGHPUT TARGETS
  typedef enum int {
    RS_TRAFFIC,
    RS_WALK,
    RS_SCRUB_END,
    RS_TOUCH,
    RS_DMG_REPORT,
    RS_FAIL_WAIT,
    RS_FAIL_REPORT,
    RS_FILL,
    RS_WINDOW,
    RS_TPUT_REPORT
  } random_step_e;

  localparam logic [31:0] InjPeriodShift = 16;

  // Injected word (0 tag, 1 state, 2 parity, 3 pair) and double bit, in turn. Parity words get
  // one double-bit error per round of the list, because it saturates the lost-line count.
  localparam int InjWords[12] = '{1, 0, 3, 0, 1, 2, 1, 3, 0, 3, 1, 2};
  localparam bit InjDoubles[12] = '{1, 1, 1, 0, 0, 0, 1, 1, 1, 0, 1, 1};

  int          step_phase = 0;
  longint      step_start;
  longint      step_mark;
  int unsigned inj_slot = 0;
  bit          inj_on = 0;
  int          fail_agent = -1;
  longint      fail_seen_at = -1;
  bit          fail_poll_pending = 0;
  longint      fail_poll_last = 0;
  bit          fail_other_seen = 0;
  int          walk_set;
  int          walk_way;
  int          walk_polls;
  int          walk_count;
  int unsigned walk_unknown;
  int unsigned walk_lost;
  int unsigned walk_broadcast;
  int unsigned walk_saturated;
  int unsigned walk_uncorr;
  int unsigned walk_entries;
  int unsigned walk_total_unknown = 0;
  int unsigned walk_total_lost = 0;
  int unsigned walk_total_broadcast = 0;
  int unsigned walks_done = 0;
  int unsigned sorted_sets[$];
  logic [31:0] passes_start;
  logic [31:0] window_start_regs[3];
  logic [31:0] window_end_regs[3];
  int unsigned window_lines;
  int unsigned window_binv;
  int unsigned window_miss;
  int unsigned window_query;
  int unsigned window_injections[$];
  int unsigned window_recoveries[$];
  int unsigned window_ue[$];
  int unsigned window_requests[$];
  logic [31:0] inj_seen;
  bit          inj_poll_pending = 0;

  function void random_cmd(random_step_e step, int value = 0, int agent = 0);
    script.push_back('{kind: CMD_RANDOM, agent: agent, op: int'(step), line: '0, line2: '0,
                     value: 1, addr: '0, data: 32'(value), mask: '0, strb: '1, err: 0});
  endfunction

  function logic [31:0] inj_ctrl_value(int slot, int unsigned period);
    return (32'(period) << InjPeriodShift) | InjRepeat | InjArm |
        (InjDoubles[slot] ? InjDouble : 32'd0) | 32'(InjWords[slot]);
  endfunction

  function bit build_random(string test);
    case (test)
      "dmg_random", "fail_random", "err_target", "throughput_all": ;
      default: return 0;
    endcase
    for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
    lines.hot = cfg.hot_lines;
    lines.hot_pct = cfg.hot_pct;
    if (cfg.snp_timeout != 0) apb_w(RegSnpTimeout, cfg.snp_timeout);
    case (test)
      "dmg_random": begin
        lines.build(rng, cfg.num_lines, cfg.num_sets);
        sorted_sets = lines.sets;
        sorted_sets.sort();
        cmd(CMD_RECOVERY_ANY, 0, 0, '0, 1);
        for (int r = 0; r < cfg.rounds; r++) begin
          random_cmd(RS_TRAFFIC, (r + 1) * cfg.num_requests / cfg.rounds);
          quiet_point();
          random_cmd(RS_WALK, 0);
        end
        random_cmd(RS_SCRUB_END);
        quiet_point();
        random_cmd(RS_WALK, 1);
        random_cmd(RS_TOUCH);
        quiet_point();
        random_cmd(RS_WALK, 2);
        random_cmd(RS_DMG_REPORT);
      end
      "fail_random": begin
        lines.build(rng, cfg.num_lines, cfg.num_sets);
        random_cmd(RS_TRAFFIC, cfg.num_requests);
        random_cmd(RS_FAIL_WAIT);
        quiet_point();
        cmd(CMD_DBG_CHECK);
        random_cmd(RS_FAIL_REPORT);
      end
      "err_target": begin
        lines.build(rng, 1, cfg.num_sets);
        random_cmd(RS_FILL);
        random_cmd(RS_WINDOW, cfg.tput_window, 0);
        random_cmd(RS_WINDOW, cfg.tput_window, 1);
        random_cmd(RS_TPUT_REPORT, 1);
        quiet_point();
      end
      default: begin
        lines.build(rng, 1, cfg.num_sets);
        random_cmd(RS_FILL);
        random_cmd(RS_WINDOW, cfg.tput_window, 0);
        random_cmd(RS_TPUT_REPORT, 0);
        quiet_point();
      end
    endcase
    return 1;
  endfunction

  // One cycle of a step; returns 1 when the step is done.
  function bit random_step(cmd_t c);
    case (random_step_e'(c.op))
      RS_TRAFFIC: return step_traffic(int'(c.data));
      RS_WALK: return step_walk(int'(c.data));
      RS_SCRUB_END: return step_scrub_end();
      RS_TOUCH: return step_touch();
      RS_DMG_REPORT: return step_dmg_report();
      RS_FAIL_WAIT: return step_fail_wait();
      RS_FAIL_REPORT: return step_fail_report();
      RS_FILL: return step_fill();
      RS_WINDOW: return step_window(int'(c.data), c.agent != 0);
      RS_TPUT_REPORT: return step_tput_report(c.data[0]);
      default: return 1;
    endcase
  endfunction

  // TRAFFIC ROUND
  // Damage runs inject and scrub while the traffic runs, and fail-agent runs fail one agent.
  function bit step_traffic(int unsigned target);
    bit damage;
    bit failing;
    damage  = cfg.test == "dmg_random";
    failing = cfg.test == "fail_random";
    if (step_phase == 0) begin
      step_phase = 1;
      step_mark  = now;
      traffic(1);
      if (damage) begin
        apb.write(RegInjCtrl, inj_ctrl_value(inj_slot, cfg.inj_period));
        apb.write(RegScrubInterval, cfg.scrub_interval);
        inj_on = 1;
      end
    end

    if (damage && now - step_mark >= cfg.inj_rotate) begin
      step_mark = now;
      inj_slot  = (inj_slot + 1) % $size(InjWords);
      apb.write(RegInjCtrl, inj_ctrl_value(inj_slot, cfg.inj_period));
    end

    if (failing) begin
      if (fail_agent < 0 && total_issued() >= cfg.num_requests * cfg.fail_at_pct / 100) begin
        fail_agent = 1 + int'(rng.below(cfg.active_agents - 1));
        agents[fail_agent].stop_answering(3 * cfg.snp_timeout);
        notes.push_back($sformatf(
                        "agent %0d stops answering at cycle %0d after %0d requests",
                        fail_agent,
                        now,
                        total_issued()
                        ));
      end
      fail_poll();
    end

    if (total_issued() < target) return 0;
    traffic(0);
    if (damage) begin
      apb.write(RegInjCtrl, 0);
      apb.write(RegScrubInterval, 0);
      inj_on = 0;
    end
    step_phase = 0;
    return 1;
  endfunction

  // FAILED AGENTS
  // FAILED is read every 16 cycles. A snoop flit already queued when the bit rises may still
  // leave, so the fabric checks the destination masks from 32 cycles after the read saw it.
  function void fail_poll();
    logic [63:0] failed;
    if (fail_poll_pending) begin
      if (!apb.idle()) return;
      fail_poll_pending = 0;
      failed = {apb.results[int'(RegFailedHi)], apb.results[int'(RegFailedLo)]};
      if (fail_agent >= 0 && failed[fail_agent] && fail_seen_at < 0) begin
        fail_seen_at = now;
        if (agents[fail_agent].died_at < 0)
          tb_error(now, $sformatf("agent %0d declared failed before it stopped answering",
                                  fail_agent));
        else if (now - agents[fail_agent].died_at > 2 * cfg.snp_timeout + 200)
          tb_error(now, $sformatf(
                   "agent %0d declared failed %0d cycles after its first unanswered message, bound %0d",
                   fail_agent,
                   now - agents[fail_agent].died_at,
                   cfg.snp_timeout
                   ));
      end
      if (fail_agent >= 0) failed[fail_agent] = 1'b0;
      if (failed != 0 && !fail_other_seen) begin
        fail_other_seen = 1;
        tb_error(now, $sformatf("FAILED reads %h, only agent %0d stops answering", failed,
                                fail_agent));
      end
    end
    if (fail_seen_at >= 0 && !agents[fail_agent].hw_failed && now - fail_seen_at >= 32) begin
      agents[fail_agent].hw_failed = 1;
      expected_failed[fail_agent]  = 1'b1;
      ref_agent_failed(fail_agent);
    end
    if (!apb.idle() || now - fail_poll_last < 16) return;
    fail_poll_last = now;
    apb.read(RegFailedLo);
    apb.read(RegFailedHi);
    fail_poll_pending = 1;
  endfunction

  function bit step_fail_wait();
    if (step_phase == 0) begin
      step_phase = 1;
      step_start = now;
    end
    fail_poll();
    if (fail_agent >= 0 && !agents[fail_agent].hw_failed) begin
      if (now - step_start < 4 * cfg.snp_timeout + 2000) return 0;
      tb_error(now, $sformatf(
               "agent %0d stopped answering at cycle %0d but FAILED never showed it",
               fail_agent,
               agents[fail_agent].died_at
               ));
    end
    if (fail_poll_pending) return 0;
    step_phase = 0;
    return 1;
  endfunction

  function bit step_fail_report();
    logic [63:0] failed;
    int unsigned poisoned;
    if (step_phase == 0) begin
      step_phase = 1;
      apb.read(RegFailedLo);
      apb.read(RegFailedHi);
      apb.read(reg_count(ClsTimeout));
      apb.read(reg_count(ClsRspDrop));
      apb.read(reg_count(ClsDatDrop));
      apb.read(reg_cap(ClsTimeout, 1));
      apb.read(reg_count(ClsReq));
      apb.read(reg_cap(ClsReq, 0));
      apb.read(reg_cap(ClsReq, 1));
      apb.read(RegEvtLost);
      return 0;
    end
    if (!apb.idle()) return 0;
    step_phase = 0;
    check_fail_reads();
    failed = {apb.results[int'(RegFailedHi)], apb.results[int'(RegFailedLo)]};
    poisoned = 0;
    foreach (agents[a]) poisoned += agents[a].poisoned_loads;
    notes.push_back($sformatf(
                    "agent %0d stopped answering at cycle %0d and was seen failed at cycle %0d; FAILED %h",
                    fail_agent,
                    fail_agent >= 0 ? agents[fail_agent].died_at : -1,
                    fail_seen_at,
                    failed
                    ));
    notes.push_back($sformatf(
                    "timeouts %0d (first of agent %0d), dropped responses %0d, dropped DAT beats %0d, poisoned loads %0d, SNP flits checked to leave the failed agent out %0d",
                    apb.results[int'(reg_count(ClsTimeout))],
                    apb.results[int'(reg_cap(ClsTimeout, 1))] & 32'h3F,
                    apb.results[int'(reg_count(ClsRspDrop))],
                    apb.results[int'(reg_count(ClsDatDrop))],
                    poisoned,
                    fabric.snp_after_fail
                    ));
    if (fail_agent < 0) tb_error(now, "no agent was made to fail");
    else if (failed !== 64'(1) << fail_agent)
      tb_error(now, $sformatf("FAILED reads %h, expected only agent %0d", failed, fail_agent));
    if (apb.results[int'(reg_count(ClsTimeout))] == 0) tb_error(now, "no timeout was counted");
    else if (fail_agent >= 0 && (apb.results[int'(reg_cap(ClsTimeout, 1))] & 32'h3F) != fail_agent)
      tb_error(now, $sformatf(
               "the first timeout captured agent %0d, expected %0d",
               apb.results[int'(reg_cap(ClsTimeout, 1))] & 32'h3F,
               fail_agent
               ));
    if (fabric.snp_after_fail == 0) tb_error(now, "no snoop left the home after the agent was seen failed");
    return 1;
  endfunction

  // Random traffic sends no misrouted request, so every REQ error is a read of the failed agent
  // that got the error completion. An event lost before the counter leaves it short.
  function void check_fail_reads();
    int unsigned count;
    int unsigned lost;
    int unsigned errors;
    logic [31:0] location;
    logic [31:0] source;
    count = apb.results[int'(reg_count(ClsReq))];
    lost = apb.results[int'(RegEvtLost)];
    errors = int'(ref_fail_reads(0));
    location = apb.results[int'(reg_cap(ClsReq, 0))];
    source = apb.results[int'(reg_cap(ClsReq, 1))];
    notes.push_back($sformatf(
                    "REQ errors %0d, error completions of failed-agent reads %0d, events lost %0d, REQ capture %h %h",
                    count,
                    errors,
                    lost,
                    location,
                    source
                    ));
    if (count > errors || count + lost < errors)
      tb_error(now, $sformatf(
               "REQ error count %0d for %0d error completions (%0d events lost)",
               count,
               errors,
               lost
               ));
    if (errors != 0 && count != 0 && (!location[28] || location[26:24] == 3'(REQ_PUTX) ||
                                      int'(source[5:0]) != fail_agent))
      tb_error(now, $sformatf(
               "REQ capture location %h source %h, expected a read from failed agent %0d",
               location,
               source,
               fail_agent
               ));
  endfunction

  // DEBUG-WINDOW WALK OVER THE SETS OF THE LINE POOL
  // Every way is read with its lost-line count, the model takes the damage it shows, and checks
  // that every copy is covered by an entry, an UNKNOWN way or the set's broadcast mode.
  function bit step_walk(int final_walk);
    logic [31:0] tag;
    logic [31:0] state;
    logic [31:0] sharers;
    int          count;
    case (step_phase)
      0: begin
        walk_set = 0;
        walk_way = 0;
        walk_count = -1;
        walk_unknown = 0;
        walk_lost = 0;
        walk_broadcast = 0;
        walk_saturated = 0;
        walk_uncorr = 0;
        walk_entries = 0;
        ref_dbg_final(final_walk);
        step_phase = 1;
        return 0;
      end
      1: begin
        if (walk_set >= sorted_sets.size()) begin
          ref_dbg_final(0);
          walks_done++;
          walk_total_unknown += walk_unknown;
          walk_total_lost += walk_lost;
          walk_total_broadcast += walk_broadcast;
          notes.push_back($sformatf(
                          "%s walk %0d at cycle %0d: %0d entries of %0d sets, %0d UNKNOWN, %0d LOST, %0d sets in broadcast mode (%0d saturated), %0d reads found an uncorrectable error",
                          final_walk == 2 ? "last" : final_walk == 1 ? "final" : "debug",
                          walks_done,
                          now,
                          walk_entries,
                          sorted_sets.size(),
                          walk_unknown,
                          walk_lost,
                          walk_broadcast,
                          walk_saturated,
                          walk_uncorr
                          ));
          step_phase = 0;
          return 1;
        end
        apb.write(RegDbgCtrl, 32'h8000_0000 | (32'(walk_way) << 16) | 32'(sorted_sets[walk_set]));
        apb.read(RegDbgCtrl);
        walk_polls = 0;
        step_phase = 2;
        return 0;
      end
      2: begin
        if (!apb.idle()) return 0;
        if (apb.rdata[29] || !apb.rdata[30]) begin
          walk_polls++;
          if (walk_polls > 100) begin
            tb_error(now, $sformatf(
                     "debug read of set %0d way %0d never completed", sorted_sets[walk_set], walk_way
                     ));
            step_phase = 0;
            return 1;
          end
          apb.read(RegDbgCtrl);
          return 0;
        end
        apb.read(RegDbgTag);
        apb.read(RegDbgState);
        apb.read(RegDbgSharers);
        step_phase = 3;
        return 0;
      end
      default: begin
        if (!apb.idle()) return 0;
        tag = apb.results[int'(RegDbgTag)];
        state = apb.results[int'(RegDbgState)];
        sharers = apb.results[int'(RegDbgSharers)];
        count = int'(state[19:16]);
        ref_dbg_way(walk_way, int'(tag[28]), int'(tag[29]), longint'(tag[TagW-1:0]),
                    int'(state[1:0]), int'(state[13:8]), int'(sharers[28:0]), int'(tag[30]));
        walk_entries++;
        if (tag[28] && !tag[29] && state[1:0] == 2'd3) walk_unknown++;
        if (tag[28] && tag[29]) walk_lost++;
        if (tag[30]) walk_uncorr++;
        if (walk_way != 0 && count != walk_count)
          tb_error(now, $sformatf(
                   "set %0d reads lost-line count %0d at way %0d and %0d at way 0",
                   sorted_sets[walk_set],
                   count,
                   walk_way,
                   walk_count
                   ));
        walk_count = count;
        walk_way++;
        if (walk_way == SfWays) begin
          if (walk_count != 0) walk_broadcast++;
          if (walk_count == 15) walk_saturated++;
          ref_dbg_count(walk_count);
          dbg_mismatches += ref_dbg_check_set(now, sorted_sets[walk_set], 1);
          walk_set++;
          walk_way = 0;
        end
        step_phase = 1;
        return 0;
      end
    endcase
  endfunction

  // END OF A DAMAGE RUN
  // Two scrub passes after the last injection: a post that found the recovery queue full is
  // made again on the second one.
  function bit step_scrub_end();
    case (step_phase)
      0: begin
        apb.write(RegInjCtrl, 0);
        apb.read(RegScrubPasses);
        step_phase = 1;
        return 0;
      end
      1: begin
        if (!apb.idle()) return 0;
        passes_start = apb.rdata;
        step_start = now;
        apb.write(RegScrubInterval, 2);
        apb.read(RegScrubPasses);
        step_phase = 2;
        return 0;
      end
      default: begin
        if (!apb.idle()) return 0;
        if (apb.rdata < passes_start + 2) begin
          if (now - step_start > 8 * SfSets * 4 + 20000) begin
            tb_error(now, $sformatf(
                     "SCRUB_PASSES went from %0d to %0d in %0d cycles",
                     passes_start,
                     apb.rdata,
                     now - step_start
                     ));
          end else begin
            apb.read(RegScrubPasses);
            return 0;
          end
        end
        notes.push_back($sformatf(
                        "two scrub passes after the last injection took %0d cycles at interval 2",
                        now - step_start
                        ));
        apb.write(RegScrubInterval, 0);
        step_phase = 0;
        return 1;
      end
    endcase
  endfunction

  // One GETS to every line of the pool, from an agent that does not hold it, so that every
  // lost line with holders is recovered into an entry.
  function bit step_touch();
    line_addr_t line;
    if (step_phase == 0) begin
      walk_set   = 0;
      step_phase = 1;
    end
    if (walk_set >= lines.pool.size()) begin
      notes.push_back($sformatf("one GETS to each of the %0d lines of the pool", lines.pool.size()));
      step_phase = 0;
      return 1;
    end
    line = lines.pool[walk_set];
    for (int k = 0; k < cfg.active_agents; k++) begin
      int a;
      a = (walk_set + k) % cfg.active_agents;
      if (agents[a].state_of(line) == ST_I && !agents[a].busy.exists(line)) begin
        void'(agents[a].issue(REQ_GETS, line, 0, 0));
        break;
      end
    end
    walk_set++;
    return 0;
  endfunction

  function bit step_dmg_report();
    logic [31:0] injected;
    logic [31:0] corrected;
    logic [31:0] uncorrectable;
    logic [31:0] recoveries;
    logic [31:0] timeouts;
    logic [31:0] lost_events;
    logic [63:0] failed;
    if (step_phase == 0) begin
      step_phase = 1;
      apb.read(RegInjCount);
      apb.read(reg_count(ClsSfCe));
      apb.read(reg_count(ClsSfUe));
      apb.read(RegRcvCount);
      apb.read(reg_count(ClsTimeout));
      apb.read(RegEvtLost);
      apb.read(RegFailedLo);
      apb.read(RegFailedHi);
      return 0;
    end
    if (!apb.idle()) return 0;
    step_phase = 0;
    injected = apb.results[int'(RegInjCount)];
    corrected = apb.results[int'(reg_count(ClsSfCe))];
    uncorrectable = apb.results[int'(reg_count(ClsSfUe))];
    recoveries = apb.results[int'(RegRcvCount)];
    timeouts = apb.results[int'(reg_count(ClsTimeout))];
    lost_events = apb.results[int'(RegEvtLost)];
    failed = {apb.results[int'(RegFailedHi)], apb.results[int'(RegFailedLo)]};
    notes.push_back($sformatf(
                    "injections %0d, corrected errors %0d, uncorrectable errors %0d, recoveries %0d (%0d QUERY flits, %0d from recovery trackers), lost events %0d",
                    injected,
                    corrected,
                    uncorrectable,
                    recoveries,
                    mon.query_count,
                    mon.query_recovery,
                    lost_events
                    ));
    notes.push_back($sformatf(
                    "over %0d walks: %0d UNKNOWN ways, %0d LOST ways, %0d sets in broadcast mode",
                    walks_done,
                    walk_total_unknown,
                    walk_total_lost,
                    walk_total_broadcast
                    ));
    if (injected == 0) tb_error(now, "no injection was applied");
    if (recoveries == 0) tb_error(now, "no recovery ran");
    if (uncorrectable == 0) tb_error(now, "no uncorrectable error was counted");
    if (timeouts != 0) tb_error(now, $sformatf("%0d timeouts in a run where every agent answers", timeouts));
    if (failed != 0) tb_error(now, $sformatf("FAILED reads %h in a run where every agent answers", failed));
    return 1;
  endfunction

  // THROUGHPUT WINDOWS
  // The fill hands out new lines set by set until every way of every set in use is taken, so
  // from then on every allocation evicts.
  function bit step_fill();
    int unsigned sets;
    if (step_phase == 0) begin
      sets = lines.sets.size() != 0 ? lines.sets.size() : SfSets;
      lines.fill_left = sets * SfWays;
      lines.fill_set = 0;
      apb.write(RegScrubInterval, cfg.scrub_interval);
      traffic(1);
      traffic_started = 1;
      step_phase = 1;
      return 0;
    end
    if (step_phase == 1) begin
      if (lines.fill_left != 0) return 0;
      step_start = now;
      step_phase = 2;
      return 0;
    end
    if (now - step_start < cfg.tput_warm) return 0;
    notes.push_back($sformatf(
                    "filter filled with %0d lines over %0d sets by cycle %0d",
                    (lines.sets.size() != 0 ? lines.sets.size() : SfSets) * SfWays,
                    lines.sets.size() != 0 ? lines.sets.size() : SfSets,
                    now
                    ));
    step_phase = 0;
    return 1;
  endfunction

  // A window counts completed lines, back-invalidations and allocations, and reads INJ_COUNT,
  // RCV_COUNT and ERR_COUNT[SF_UE] at both ends. With errors, one double-bit error is armed per
  // PERIOD filter writes, and the word changes between state and tag after every injection.
  function bit step_window(int unsigned length, bit with_errors);
    logic [11:0] regs[3];
    regs = '{RegInjCount, RegRcvCount, reg_count(ClsSfUe)};
    case (step_phase)
      0: begin
        if (!apb.idle()) return 0;
        foreach (regs[k]) apb.read(regs[k]);
        tput_begin = now;
        tput_lines = mon.lines_done;
        window_binv = mon.binv_count;
        window_miss = ref_row_count(ref_row_index("gets_miss"));
        window_query = mon.query_count;
        window_requests.push_back(total_issued());
        inj_word = 1;
        step_phase = 1;
        return 0;
      end
      1: begin
        if (!apb.idle()) return 0;
        foreach (regs[k]) window_start_regs[k] = apb.results[int'(regs[k])];
        inj_seen = window_start_regs[0];
        if (with_errors)
          apb.write(RegInjCtrl, (32'(cfg.inj_period) << InjPeriodShift) | InjRepeat | InjDouble |
                    InjArm | inj_word);
        step_mark  = now;
        step_phase = 2;
        return 0;
      end
      2: begin
        if (with_errors) begin
          if (inj_poll_pending && apb.idle()) begin
            inj_poll_pending = 0;
            if (apb.results[int'(RegInjCount)] != inj_seen) begin
              inj_seen = apb.results[int'(RegInjCount)];
              inj_word = inj_word == 1 ? 0 : 1;
              apb.write(RegInjCtrl, (32'(cfg.inj_period) << InjPeriodShift) | InjRepeat |
                        InjDouble | InjArm | inj_word);
            end
          end
          if (!inj_poll_pending && apb.idle() && now - step_mark >= 64) begin
            step_mark = now;
            apb.read(RegInjCount);
            inj_poll_pending = 1;
          end
        end
        if (now < tput_begin + length) return 0;
        window_lines = mon.lines_done - tput_lines;
        window_binv = mon.binv_count - window_binv;
        window_miss = ref_row_count(ref_row_index("gets_miss")) - window_miss;
        window_query = mon.query_count - window_query;
        window_requests[$] = total_issued() - window_requests[$];
        step_phase = 3;
        return 0;
      end
      3: begin
        if (!apb.idle()) return 0;
        inj_poll_pending = 0;
        foreach (regs[k]) apb.read(regs[k]);
        step_phase = 4;
        return 0;
      end
      default: begin
        real rate;
        if (!apb.idle()) return 0;
        foreach (regs[k]) window_end_regs[k] = apb.results[int'(regs[k])];
        if (with_errors) apb.write(RegInjCtrl, 0);
        rate = real'(window_lines) / real'(length);
        tput_rates.push_back(rate);
        window_injections.push_back(window_end_regs[0] - window_start_regs[0]);
        window_recoveries.push_back(window_end_regs[1] - window_start_regs[1]);
        window_ue.push_back(window_end_regs[2] - window_start_regs[2]);
        notes.push_back($sformatf(
                        "window %0d%s: throughput %0.3f lines per cycle over %0d cycles (%0d lines, %0d requests, %0d agents)",
                        tput_rates.size(),
                        with_errors ? " with errors" : " clean",
                        rate,
                        length,
                        window_lines,
                        window_requests[$],
                        cfg.active_agents
                        ));
        notes.push_back($sformatf(
                        "window %0d: %0d allocations, %0d back-invalidations, %0d injections, %0d uncorrectable errors, %0d recoveries (%0d QUERY flits)",
                        tput_rates.size(),
                        window_miss,
                        window_binv,
                        window_injections[$],
                        window_ue[$],
                        window_recoveries[$],
                        window_query
                        ));
        if (window_binv * 100 < window_miss * cfg.min_evict_pct)
          tb_error(now, $sformatf(
                   "only %0d of %0d allocations in the window evicted, so the filter was not full",
                   window_binv,
                   window_miss
                   ));
        step_phase = 0;
        return 1;
      end
    endcase
  endfunction

  function bit step_tput_report(bit with_errors);
    real clean;
    traffic(0);
    notes.push_back($sformatf(
                    "memory latency %0d cycles, fabric %0d cycles each way, snoop answer %0d, COMP_ACK %0d, SNP credits %0d, DAT-out credits %0d, scrub interval %0d",
                    cfg.mem_latency,
                    cfg.delay,
                    cfg.snp_delay,
                    cfg.ack_delay,
                    cfg.snp_credits,
                    cfg.dat_out_credits,
                    cfg.scrub_interval
                    ));
    if (tput_rates.size() < (with_errors ? 2 : 1)) begin
      tb_error(now, "throughput report without its measured windows");
      return 1;
    end
    clean = tput_rates[0];
    if (!with_errors) begin
      if (clean * 1000.0 < real'(cfg.min_tput_permille))
        tb_error(now, $sformatf(
                 "throughput %0.3f below %0.3f", clean, real'(cfg.min_tput_permille) / 1000.0));
      return 1;
    end
    notes.push_back($sformatf(
                    "throughput with errors %0.3f, clean %0.3f lines per cycle (%0.1f%%); %0d double-bit errors injected in the window, one per %0d requests; %0d recoveries",
                    tput_rates[1],
                    clean,
                    100.0 * tput_rates[1] / clean,
                    window_injections[1],
                    window_injections[1] != 0 ? window_requests[1] / window_injections[1] : 0,
                    window_recoveries[1]
                    ));
    if (window_injections[1] < cfg.min_inj_window)
      tb_error(now, $sformatf(
               "the window with errors holds %0d injections, fewer than %0d",
               window_injections[1],
               cfg.min_inj_window
               ));
    if (window_injections[0] != 0)
      tb_error(now, $sformatf("%0d injections in the clean window", window_injections[0]));
    if (window_recoveries[1] == 0)
      tb_error(now, "no recovery ran in the window with errors, so the state-word errors cost nothing");
    if (tput_rates[1] * 100.0 < clean * real'(cfg.min_err_pct))
      tb_error(now, $sformatf(
               "throughput with errors %0.3f is below %0d%% of the clean %0.3f",
               tput_rates[1],
               cfg.min_err_pct,
               clean
               ));
    return 1;
  endfunction
  `include "wf_tb_race_tests.svh"
  `include "wf_tb_cov_seq.svh"

endclass
