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
    CMD_INJ_PERIOD_CHECK,
    CMD_HOOK,
    CMD_HOOK_CHECK,
    CMD_CLEAR_SWEEP,
    CMD_PARK,
    CMD_UNPARK,
    CMD_CREDIT_HOLD,
    CMD_EPOCH_FILL,
    CMD_EXPIRED,
    CMD_EXPECT_LATE_HTAG,
    CMD_EXPECT_NOWHERE,
    CMD_EXPECT_BEAT_GAP,
    CMD_WB_OUTCOME,
    CMD_WB_SUMMARY,
    CMD_EXPECT_WRITE_PAIRS,
    CMD_REWRITE_CHECK
  } cmd_e;

  // Flits of CMD_PARK, CMD_UNPARK and CMD_CREDIT_HOLD
  typedef enum int {
    PARK_DAT,  // DAT-in beats
    PARK_ACK  // COMP_ACK
  } park_e;

  typedef enum int {
    HOLD_SNP,
    HOLD_DAT_OUT
  } hold_e;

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

  // Hooks of CMD_HOOK, each fired once by the next matching flit of the agent
  typedef enum int {
    HK_DAT_ON_WB_GO,  // DAT-in beats of another agent on the home index of a WB_GO
    HK_ACK_AFTER_ACK,  // a second COMP_ACK after the agent's own
    HK_ACK_AFTER_ERROR,  // a COMP_ACK after an error completion
    HK_NOTE_DAT  // notes the home tag of the next DAT out
  } hook_e;

  localparam longint unsigned ForgedToken = 64'hBAD0_F00D_0000_0001;

  // Fields of CMD_AGENT
  typedef enum int {
    AG_ACK_DELAY,
    AG_SNP_DELAY,
    AG_MUTE_SNP,
    AG_MUTE_WB,
    AG_MUTE_ACK,
    AG_LATE_DELAY,
    AG_WB_DELAY  // value: cycles to the first writeback beat, in bits 31:16 to the second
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

  // HOOK
  bit          hook_armed;
  bit          hook_fired;
  hook_e       hook_kind;
  int          hook_agent;
  int          hook_other;  // source of forged DAT-in beats
  home_tag_t   hook_htag;
  logic [31:0] hook_src;  // CAP_SRC of the hook's flit: home index and agent

  // LATE FLITS AND EPOCHS
  int          seen_epoch          [int];  // last epoch seen on a flit, by home index
  home_tag_t   last_htag_to        [int];  // of the last RSP out or DAT out, by agent
  longint      beat_at             [int];  // DAT-out beats to an agent, 2 * agent + beat
  home_tag_t   late_htag           [2];  // of the parked DAT-in beats and COMP_ACK
  bit          late_valid          [2];
  longint unsigned late_token;
  int          fill_count;
  int          fill_gap;
  int          fill_tag;
  bit          outcome_started;
  longint unsigned wb_token;
  int          wb_offset;
  int          wb_gap;
  int          wb_first_expired;
  int          wb_ranks            [3];
  string       wb_list;

  // WRITE ORDER
  typedef struct {
    line_addr_t      line;
    longint unsigned token;
    bit              poison;
    longint          cycle;
  } wb_done_t;

  line_addr_t      order_putx     [int];  // by agent and transaction id
  line_addr_t      order_line     [int];  // line of an awaited writeback, by agent and home tag
  bit        [1:0] order_beats    [int];
  longint unsigned order_token    [int];
  bit              order_poison   [int];
  wb_done_t        order_done     [$];  // data complete on DAT in, not yet written
  bit              order_rewrite  [line_addr_t];
  int              order_logged;  // writes of the memory's log already taken
  longint          order_latest;  // latest completion among the writes so far
  line_addr_t      order_latest_line;
  longint          order_latest_aw;
  int unsigned     order_pairs = 0;
  int unsigned     order_left_out = 0;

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

  // Filter bits per set of the tag, state and parity words with their check bits. The error-rate
  // run draws the word of each injection in proportion, from a generator of its own so that the
  // traffic of both windows comes from the same sequence.
  localparam int unsigned WordBits[3] = '{
      SfWays * (TagWordW + TagCheckW),
      SfWays * (StateWordW + StateCheckW),
      ParityWordW + ParityCheckW
  };
  wf_tb_rand   word_rng;
  int unsigned window_words[3];  // injections of the window with errors by word

  // TEST AREAS
  extern function bit build_directed(string test);
  extern function bit build_ras(string test);
  extern function bit build_traffic(string test);
  extern function bit build_race(string test);
  extern function bit build_cov(string test);

  // CHECKS
  extern function bit dbg_step(bit sync);
  extern function void check(bit ok, string what);
  extern function int query_count(query_mode_e mode, line_addr_t line);
  extern function bit scan_step(int set);
  extern function int scan_lost_ways();
  extern function int scan_unknown_ways();
  extern function int scan_way_of(line_addr_t line);
  extern function void scan_note(int set);
  extern function void scan_check(cmd_t c);
  extern function void line_writes(line_addr_t line, ref wf_tb_memory::write_rec_t w[$]);
  extern function void write_order_check(line_addr_t line);
  extern function void rewrite_check(line_addr_t line, int errors);
  extern function void inj_period_check();
  extern function void check_regs();
  extern function void check_latency(string what, longint at);
  extern function void report_throughput(bit with_errors = 0);
  extern function void order_reset();
  extern function void order_watch(const ref dut_out_t o);

  // RANDOM AND PERFORMANCE STEPS
  extern function void random_cmd(random_step_e step, int value = 0, int agent = 0);
  extern function logic [31:0] inj_ctrl_value(int slot, int unsigned period);
  extern function bit build_random(string test);
  extern function bit random_step(cmd_t c);
  extern function bit step_traffic(int unsigned target);
  extern function void fail_poll();
  extern function bit step_fail_wait();
  extern function bit step_fail_report();
  extern function void check_fail_reads();
  extern function bit step_walk(int final_walk);
  extern function bit step_scrub_end();
  extern function bit step_touch();
  extern function bit step_dmg_report();
  extern function bit step_fill();
  extern function bit step_window(int unsigned length, bit with_errors);
  extern function bit step_tput_report(bit with_errors);
  extern function int unsigned draw_word();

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
    fabric.early_credits = fabric_early;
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
    hook_armed = 0;
    hook_fired = 0;
    late_valid = '{0, 0};
    fill_count = 0;
    fill_gap = 0;
    fill_tag = 5000;
    outcome_started = 0;
    wb_first_expired = -1;
    wb_ranks = '{0, 0, 0};
    wb_list = "";
    order_reset();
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

  // EARLY SNP AND DAT-OUT CREDITS
  bit fabric_early = 0;

  function void credit_epoch_start();
    fabric.rise_cycle = now;
    traffic_started = 0;
  endfunction

  function void credit_final_check();
    fabric.end_epoch();
    if (fabric.epochs_idle < 2 || fabric.epochs_mid < 1)
      tb_error(now, $sformatf("credit epochs: %0d ended idle, %0d in mid-traffic, expected 2 and 1",
                              fabric.epochs_idle, fabric.epochs_mid));
  endfunction

  // SOFTWARE CLEAR MEETING AN EVENT
  // Each point of a sweep places one event at an offset from the CNT_CLEAR write and then reads
  // the counter. The race counter marks the point whose event met the clear.
  typedef enum int {
    CS_REQ,  // a request to a fresh line of the broadcast set
    CS_DROPS,  // unexpected COMP_ACKs on both RSP-in lanes for value cycles
    CS_RECORD,  // read the counter at addr and keep the point
    CS_ACK,  // one unexpected COMP_ACK from agent value
    CS_STATUS_START,  // start of a status point: race count and irq_o watch
    CS_STATUS_RECORD  // read ERR_STATUS, ERR_OVERFLOW and CAP_SRC of RSP_DROP, keep the point
  } clear_step_e;

  typedef struct {
    int              offset;
    logic [31:0]     count;
    longint unsigned race;
    int unsigned     queries;
  } clear_point_t;

  string           clear_race = "";  // race counter of the sweep, read by wf_tb
  longint unsigned clear_race_count = 0;
  clear_point_t    clear_points[$];
  bit              clear_read_issued = 0;
  int              clear_events = 1;  // counter events of one burst, 0 takes the last point's
  int              clear_queries = -1;  // QUERY flits of one point, -1 leaves them unchecked
  int              clear_next_tag = 0;
  int              clear_set;

  // W1C OF A STATUS BIT MEETING AN EVENT
  // Each point sets ERR_STATUS[RSP_DROP] by a first dropped COMP_ACK, then places a second one
  // from another agent at an offset from the W1C write of that bit.
  localparam int StatusFirstAgent = 1;
  localparam int StatusSecondAgent = 2;

  typedef struct {
    int              offset;
    logic [31:0]     status;
    logic [31:0]     overflow;
    logic [31:0]     source;    // CAP_SRC under its agent and home index fields
    logic            irq;
    bit              irq_fell;  // irq_o was low in some cycle of the point
    longint unsigned race;
  } status_point_t;

  status_point_t   status_points     [$];
  longint unsigned status_race_start;
  bit              status_watch           = 0;
  bit              status_irq_fell;

  function void clear_step(clear_step_e step, int value = 0, logic [11:0] addr = '0);
    script.push_back('{kind: CMD_CLEAR_SWEEP, agent: 0, op: int'(step), line: '0, line2: '0,
                     value: value, addr: addr, data: '0, mask: '0, strb: '1, err: 0});
  endfunction

  // One point per offset from first to last. A negative offset puts the event first.
  function void clear_sweep(clear_step_e event_step, logic [31:0] clear_bit, logic [11:0] addr,
                            int first, int last, int burst = 1);
    clear_step(CS_RECORD, first - 1, addr);
    for (int k = first; k <= last; k++) begin
      quiet_point();
      if (k < 0) begin
        clear_step(event_step, burst);
        wait_cycles(-k);
        apb_w(RegCntClear, clear_bit);
      end else begin
        apb_w(RegCntClear, clear_bit);
        wait_cycles(k);
        clear_step(event_step, burst);
      end
      quiet_point();
      clear_step(CS_RECORD, k, addr);
    end
  endfunction

  // One point per offset from first to last. A negative offset puts the second event first.
  function void status_sweep(int first, int last);
    logic [31:0] drop;
    drop = 32'(1) << ClsRspDrop;
    for (int k = first; k <= last; k++) begin
      // status bit set by the first event, overflow bit clear
      quiet_point();
      apb_w(RegErrStatus, drop);
      apb_w(RegErrOverflow, drop);
      cmd(CMD_APB_IDLE);
      clear_step(CS_ACK, StatusFirstAgent);
      quiet_point();
      apb_r(RegErrStatus, drop);
      apb_r(RegErrOverflow, 0);
      apb_r(reg_cap(ClsRspDrop, 1), StatusFirstAgent, 32'h0000_7F3F);
      cmd(CMD_APB_IDLE);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);

      // second event against the W1C
      clear_step(CS_STATUS_START);
      if (k < 0) begin
        clear_step(CS_ACK, StatusSecondAgent);
        wait_cycles(-k);
        apb_w(RegErrStatus, drop);
      end else begin
        apb_w(RegErrStatus, drop);
        wait_cycles(k);
        clear_step(CS_ACK, StatusSecondAgent);
      end
      quiet_point();
      clear_step(CS_STATUS_RECORD, k);
    end
  endfunction

  function bit clear_sweep_step(cmd_t c);
    case (clear_step_e'(c.op))
      CS_REQ: begin
        line_addr_t line;
        line = ln(4000 + clear_next_tag, clear_set);
        clear_next_tag++;
        if (!agents[0].issue_raw(REQ_GETS, line, 0, 0))
          tb_error(now, "request of the clear sweep refused");
      end
      CS_DROPS: begin
        rsp_in_flit_t ack;
        ack.op = RSP_COMP_ACK;
        ack.htag = '0;
        for (int k = 0; k < 2 * c.value; k++) begin
          ack.src = agent_t'(k % 2 + 1);
          fabric.forge_rsp(ack, k / 2);
        end
      end
      CS_ACK: begin
        rsp_in_flit_t ack;
        ack = '0;
        ack.op = RSP_COMP_ACK;
        ack.src = agent_t'(c.value);
        fabric.forge_rsp(ack, 0);
      end
      CS_STATUS_START: begin
        status_race_start = clear_race_count;
        status_watch = 1;
        status_irq_fell = 0;
      end
      CS_STATUS_RECORD: begin
        if (!clear_read_issued) begin
          clear_read_issued = 1;
          apb.read(RegErrStatus);
          apb.read(RegErrOverflow);
          apb.read(reg_cap(ClsRspDrop, 1));
        end
        if (!apb.idle()) return 0;
        clear_read_issued = 0;
        status_watch = 0;
        status_points.push_back('{offset: c.value, status: apb.results[int'(RegErrStatus)],
                                overflow: apb.results[int'(RegErrOverflow)],
                                source: apb.results[int'(reg_cap(ClsRspDrop, 1))] & 32'h0000_7F3F,
                                irq: last_irq, irq_fell: status_irq_fell,
                                race: clear_race_count - status_race_start});
      end
      default: begin
        if (!clear_read_issued) begin
          clear_read_issued = 1;
          apb.read(c.addr);
        end
        if (!apb.idle()) return 0;
        clear_read_issued = 0;
        clear_points.push_back('{offset: c.value, count: apb.rdata, race: clear_race_count,
                                 queries: mon.query_count});
      end
    endcase
    return 1;
  endfunction

  // Before the point whose event met the clear, the event fell before the clear and is cleared.
  // From that point on it is counted after the clear.
  function void clear_sweep_check();
    int meet;
    meet = 0;
    for (int k = 1; k < clear_points.size(); k++) begin
      clear_point_t p;
      int queries;
      p = clear_points[k];
      queries = int'(p.queries - clear_points[k-1].queries);
      notes.push_back($sformatf("clear sweep offset %0d reads %0d, %0d QUERY flits, race count %0d",
                                p.offset, p.count, queries, p.race - clear_points[k-1].race));
      if (p.race != clear_points[k-1].race) begin
        if (meet != 0) tb_error(now, $sformatf("the event met its clear at offsets %0d and %0d",
                                               clear_points[meet].offset, p.offset));
        meet = k;
      end
      if (clear_queries >= 0 && queries != clear_queries)
        tb_error(now, $sformatf(
                 "%0d QUERY flits at offset %0d, expected %0d", queries, p.offset, clear_queries));
    end
    if (meet == 0) begin
      tb_error(now, $sformatf("no point of the sweep reached race counter %s", clear_race));
      return;
    end

    // The burst of the last point ends long after the clear, so all of its events are counted.
    if (clear_events == 0) clear_events = int'(clear_points[$].count);
    if (clear_events == 0) tb_error(now, "the bursts of the sweep lost no event");
    for (int k = 1; k < clear_points.size(); k++)
    if (clear_points[k].count != (k >= meet ? clear_events : 0))
      tb_error(now, $sformatf(
               "counter reads %0d after a clear at offset %0d, expected %0d (the event meets the clear at offset %0d)",
               clear_points[k].count,
               clear_points[k].offset,
               k >= meet ? clear_events : 0,
               clear_points[meet].offset
               ));
  endfunction

  // Before the point whose event met the W1C, the event found the bit set and the write then
  // cleared it. At that point the event wins over the clear, so the bit stays set and only the
  // overflow bit records the event. After it, the event finds the bit clear and is captured.
  // irq_o follows the bit, so it is low for a while at every point but the meeting one.
  function void status_sweep_check();
    int          meet;
    logic [31:0] drop;
    drop = 32'(1) << ClsRspDrop;
    meet = -1;
    foreach (status_points[k]) begin
      status_point_t p;
      p = status_points[k];
      notes.push_back($sformatf(
                      "status sweep offset %0d: ERR_STATUS %h ERR_OVERFLOW %h CAP_SRC %h irq_o %b fell %0d, race count %0d",
                      p.offset,
                      p.status,
                      p.overflow,
                      p.source,
                      p.irq,
                      p.irq_fell,
                      p.race
                      ));
      if (p.race != 0) begin
        if (meet >= 0)
          tb_error(
              now, $sformatf(
              "the event met the W1C at offsets %0d and %0d", status_points[meet].offset, p.offset
              ));
        else meet = k;
      end
    end
    if (meet < 0) begin
      tb_error(now, $sformatf("no point of the status sweep reached race counter %s", clear_race));
      return;
    end
    if (meet < 3 || meet + 3 >= status_points.size())
      tb_error(now, $sformatf(
               "the event met the W1C at offset %0d, fewer than three points from an end of the sweep",
               status_points[meet].offset
               ));

    foreach (status_points[k]) begin
      status_point_t p;
      status_point_t e;
      p = status_points[k];
      e.status = k >= meet ? drop : 0;
      e.overflow = k <= meet ? drop : 0;
      e.source = k <= meet ? StatusFirstAgent : StatusSecondAgent;
      e.irq = k >= meet;
      e.irq_fell = k != meet;
      if (p.status !== e.status || p.overflow !== e.overflow || p.source !== e.source ||
          p.irq !== e.irq || p.irq_fell != e.irq_fell)
        tb_error(now, $sformatf(
                 "W1C at offset %0d (the event meets it at offset %0d): ERR_STATUS %h ERR_OVERFLOW %h CAP_SRC %h irq_o %b fell %0d, expected %h %h %h %b fell %0d",
                 p.offset,
                 status_points[meet].offset,
                 p.status,
                 p.overflow,
                 p.source,
                 p.irq,
                 p.irq_fell,
                 e.status,
                 e.overflow,
                 e.source,
                 e.irq,
                 e.irq_fell
                 ));
    end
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
      "credit_first_cycle": begin
        cfg.num_requests = 1200;
        cfg.num_lines = 24;
        cfg.jitter = 12;
        cfg.delay = 12;
        cfg.issue_pct = 40;
        cfg.snp_credits = 4;
        cfg.dat_out_credits = 8;
        fabric_early = 1;
      end
      "wb_order_binv", "wb_order_expiry": cfg.delay = 1;
      "axi_wr_err_twice", "axi_wr_err_many": begin
        cfg.b_latency = 20;
      end
      "wr_rewrite_stall": begin
        cfg.bp_aw     = 60;
        cfg.bp_w      = 50;
        cfg.b_latency = 5;
        cfg.b_jitter  = 25;
        cfg.rounds    = 40;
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

  // Arm a hook on the next flit of agent; other is the source of forged DAT-in beats.
  function void hook(hook_e kind, int agent, int other = 0);
    cmd(CMD_HOOK, agent, int'(kind), '0, other);
  endfunction

  // Expect a capture block's CAP_SRC to name the home index and agent of the hook's flit.
  function void expect_hook_src(int cls);
    apb_cmd(CMD_APB_EXPECT, reg_cap(cls, 1), '0, 32'h0000_7F3F, '1, 0, 1);
  endfunction


  // TESTS
  // A test is looked up in each area, and the directed ones end with the register checks.
  function bit build(string test);
    for (int a = 0; a < NumAgents; a++) agents[a].directed = 1;
    if (!(build_directed(test) || build_ras(test) || build_traffic(test) || build_race(test) ||
          build_cov(test)))
      return 0;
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
        // value: writes of the line to fail in a row, 0 for one
        CMD_MEM_WR_ERR: mem.wr_err_left[c.line] = c.value == 0 ? 1 : c.value;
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
        CMD_APB_WRITE: begin
          apb.write(c.addr, c.data, c.strb, c.err);
          if (c.addr == RegSnpTimeout) ref_wait_bound(int'(c.data));
        end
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
          // value 1: the home index and agent of the hook's flit
          if (c.kind == CMD_APB_EXPECT && c.value == 1) c.data = hook_src;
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
            AG_WB_DELAY: begin
              ag.wb_delay = c.value & 16'hFFFF;
              ag.wb_gap   = c.value >> 16;
            end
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
          // op 1: the line of the last BINV
          if (c.op == 1) c.line = mon.last_binv_line;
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
        CMD_REWRITE_CHECK: rewrite_check(c.line, c.value);
        CMD_RESET: begin
          // value bit 1 keeps the traffic going until requests are open and snoops and data are
          // in the fabric
          if (c.value[1] && !(ref_open() != 0 && fabric.snp_q.size() != 0 &&
                              fabric.dat_out_q.size() != 0)) begin
            traffic(1);
            return;
          end
          reset_request   = 1;
          first_req_valid = c.value[0];
          first_req_line  = c.line;
          void'(script.pop_front());
          return;
        end
        CMD_INJ_PERIOD_CHECK: inj_period_check();
        CMD_HOOK: begin
          hook_armed = 1;
          hook_fired = 0;
          hook_kind  = hook_e'(c.op);
          hook_agent = c.agent;
          hook_other = c.value;
        end
        CMD_CLEAR_SWEEP: if (!clear_sweep_step(c)) return;
        CMD_HOOK_CHECK: begin
          // value 1: the hook's home tag must be a tracker's own
          if (!hook_fired) tb_error(now, $sformatf("hook %s never fired", hook_kind.name()));
          else if (c.value[0])
            check(int'(hook_htag.idx) < NumTrk, $sformatf(
                  "completion sent with home index %0d, a tracker's own", hook_htag.idx));
        end
        CMD_PARK: begin
          // value: DAT-in beats due this many cycles after WB_GO, 0 to keep them parked, and
          // in bits 31:16 the further delay of the second beat
          if (park_e'(c.op) == PARK_DAT) begin
            fabric.park_dat_agent = c.agent;
            fabric.park_dat_offset = c.value & 16'hFFFF;
            fabric.park_dat_gap = c.value >> 16;
            wb_offset = c.value & 16'hFFFF;
            wb_gap = c.value >> 16;
            if (agents[c.agent].copies.exists(c.line))
              wb_token = agents[c.agent].copies[c.line].token;
          end else begin
            fabric.park_ack_agent = c.agent;
            fabric.park_ack_count = c.value;
          end
        end
        CMD_UNPARK:
        if (park_e'(c.op) == PARK_DAT) fabric.unpark_dat();
        else fabric.unpark_ack();
        CMD_CREDIT_HOLD:
        if (hold_e'(c.op) == HOLD_SNP) fabric.hold_snp_credits = c.value[0];
        else fabric.hold_dat_out_credits = c.value[0];
        CMD_EPOCH_FILL: if (!epoch_fill(c)) return;
        CMD_EXPIRED: ref_waits_expired(now, c.agent);
        CMD_EXPECT_LATE_HTAG:
        if (!late_valid[c.op] || !last_htag_to.exists(c.agent))
          tb_error(now, $sformatf("no late flit or no completion to agent %0d to compare", c.agent));
        else
          check(last_htag_to[c.agent] == late_htag[c.op], $sformatf(
                "completion to agent %0d has home index %0d epoch %0d, the late flit index %0d epoch %0d",
                c.agent,
                last_htag_to[c.agent].idx,
                last_htag_to[c.agent].epoch,
                late_htag[c.op].idx,
                late_htag[c.op].epoch
                ));
        CMD_EXPECT_NOWHERE:
        foreach (mem.content[l])
        if (l != c.line && mem.content[l][63:0] == late_token)
          tb_error(now, $sformatf("line %h holds the late writeback data of line %h", l, c.line));
        CMD_EXPECT_BEAT_GAP:
        if (!beat_at.exists(2 * c.agent) || !beat_at.exists(2 * c.agent + 1))
          tb_error(now, $sformatf("no DAT out to agent %0d", c.agent));
        else
          check(beat_at[2*c.agent+1] - beat_at[2*c.agent] >= c.value, $sformatf(
                "DAT-out beats to agent %0d %0d cycles apart, expected at least %0d",
                c.agent,
                beat_at[2*c.agent+1] - beat_at[2*c.agent],
                c.value
                ));
        CMD_WB_OUTCOME: begin
          if (!outcome_started) begin
            outcome_started = 1;
            apb.read(RegFailedLo);
            apb.read(RegFailedHi);
            apb.read(reg_count(ClsDatDrop));
            apb.read(reg_count(ClsTimeout));
          end
          if (!apb.idle()) return;
          outcome_started = 0;
          if (wb_outcome(c)) begin
            reset_request   = 1;
            first_req_valid = 0;
            void'(script.pop_front());
            return;
          end
        end
        CMD_WB_SUMMARY: wb_summary();
        CMD_EXPECT_WRITE_PAIRS:
        check(order_pairs == c.value, $sformatf(
              "%0d writes matched to the completion of their data on DAT in, expected %0d",
              order_pairs,
              c.value
              ));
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

  // RESET OF THE HOME, AGENTS AND MEMORY
  function void reset_all();
    foreach (agents[a]) agents[a].reset();
    fabric.reset();
    mem.reset();
    apb.reset();
    mon.reset();
    ref_reset();
    order_reset();
    reset_count = 0;
  endfunction

  function void after_reset();
    if (fabric.early_credits) credit_epoch_start();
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

  // HOOKS
  function void watch_hook(const ref dut_out_t o);
    home_tag_t    htag;
    int           agent;
    bit           fire;
    rsp_in_flit_t ack;
    dat_in_flit_t beat;
    line_data_t   data;
    if (!hook_armed) return;
    fire  = 0;
    agent = hook_agent;
    case (hook_kind)
      HK_DAT_ON_WB_GO:
      if (o.rsp_out_valid && o.rsp_out.op == RSPO_WB_GO && int'(o.rsp_out.dest) == hook_agent) begin
        fire  = 1;
        htag  = o.rsp_out.htag;
        agent = hook_other;
        data  = line_data(ForgedToken);
        for (int b = 0; b < 2; b++) begin
          beat.src        = agent_t'(hook_other);
          beat.htag       = htag;
          beat.beat       = 1'(b);
          beat.poison     = 1'b0;
          beat.data_valid = 1'b1;
          beat.data       = data[b*DataW+:DataW];
          fabric.forge_dat(beat, 0);
        end
      end
      HK_ACK_AFTER_ACK:
      for (int l = 0; l < RspInLanes; l++)
      if (!fire && drv.rsp_in_valid[l] && !fabric.rsp_forged[l] &&
          drv.rsp_in[l].op == RSP_COMP_ACK && int'(drv.rsp_in[l].src) == hook_agent) begin
        fire = 1;
        htag = drv.rsp_in[l].htag;
      end
      HK_ACK_AFTER_ERROR:
      if (o.dat_out_valid && o.dat_out.error && o.dat_out.beat &&
          int'(o.dat_out.dest) == hook_agent) begin
        fire = 1;
        htag = o.dat_out.htag;
      end
      default:
      if (o.dat_out_valid && o.dat_out.beat && int'(o.dat_out.dest) == hook_agent) begin
        fire = 1;
        htag = o.dat_out.htag;
      end
    endcase
    if (!fire) return;

    // A forged COMP_ACK reaches the home four cycles after the flit that fired the hook.
    if (hook_kind inside {HK_ACK_AFTER_ACK, HK_ACK_AFTER_ERROR}) begin
      ack.op   = RSP_COMP_ACK;
      ack.src  = agent_t'(hook_agent);
      ack.htag = htag;
      fabric.forge_rsp(ack, 4);
    end
    hook_armed = 0;
    hook_fired = 1;
    hook_htag  = htag;
    hook_src   = (32'(htag.idx) << 8) | 32'(agent);
    notes.push_back($sformatf(
                    "hook %s of agent %0d fired at cycle %0d, home index %0d epoch %0d",
                    hook_kind.name(),
                    hook_agent,
                    now,
                    htag.idx,
                    htag.epoch
                    ));
  endfunction

  // EPOCHS AND LATE FLITS
  function void watch_htags(const ref dut_out_t o);
    if (o.snp_valid) seen_epoch[int'(o.snp.htag.idx)] = int'(o.snp.htag.epoch);
    if (o.rsp_out_valid) begin
      seen_epoch[int'(o.rsp_out.htag.idx)] = int'(o.rsp_out.htag.epoch);
      last_htag_to[int'(o.rsp_out.dest)] = o.rsp_out.htag;
      if (o.rsp_out.op == RSPO_WB_GO && int'(o.rsp_out.dest) == fabric.park_dat_agent)
        fabric.park_dat_base = now;
    end
    if (o.dat_out_valid) begin
      seen_epoch[int'(o.dat_out.htag.idx)] = int'(o.dat_out.htag.epoch);
      last_htag_to[int'(o.dat_out.dest)] = o.dat_out.htag;
      beat_at[2*int'(o.dat_out.dest)+int'(o.dat_out.beat)] = now;
    end
    if (fabric.parked_dat.size() != 0) begin
      late_valid[int'(PARK_DAT)] = 1;
      late_htag[int'(PARK_DAT)] = fabric.parked_dat[0].flit.htag;
      late_token = beat_token(fabric.parked_dat[0].flit.data, fabric.parked_dat[0].flit.beat);
    end
    if (fabric.parked_ack.size() != 0) begin
      late_valid[int'(PARK_ACK)] = 1;
      late_htag[int'(PARK_ACK)] = fabric.parked_ack[0].flit.htag;
    end
  endfunction

  // Requests of a filler agent to new lines, one at a time in a quiet slice, until the home index
  // of the parked flit has shown the epoch that many steps past the flit's own. Kind PARK_DAT
  // fills a tracker with PUTX (its WB_STALE names the tracker), PARK_ACK a completion-wait entry
  // with GETS.
  function bit epoch_fill(cmd_t c);
    int target;
    int idx;
    if (!late_valid[c.op]) begin
      tb_error(now, "epoch fill with no parked flit");
      return 1;
    end
    idx = int'(late_htag[c.op].idx);
    target = (int'(late_htag[c.op].epoch) + c.value) % 4;
    if (!agents[c.agent].idle() || !fabric.idle() || !mem.idle() || outputs_busy) begin
      fill_gap = 0;
      return 0;
    end
    fill_gap++;
    if (fill_gap < 20) return 0;
    if (seen_epoch.exists(idx) && seen_epoch[idx] == target) begin
      notes.push_back($sformatf(
                      "home index %0d reached epoch %0d after %0d filler requests", idx, target,
                      fill_count));
      fill_count = 0;
      fill_gap = 0;
      return 1;
    end
    if (fill_count >= 8) begin
      tb_error(now, $sformatf("home index %0d did not reach epoch %0d in %0d requests", idx, target,
                              fill_count));
      fill_count = 0;
      fill_gap = 0;
      return 1;
    end
    fill_tag++;
    if (!agents[c.agent].issue_raw(park_e'(c.op) == PARK_DAT ? 3'(REQ_PUTX) : 3'(REQ_GETS),
                                   ln(fill_tag, 200 + fill_tag % 16), 0, 0))
      tb_error(now, $sformatf("filler request of agent %0d refused", c.agent));
    fill_count++;
    fill_gap = 0;
    return 0;
  endfunction

  // One writeback of the sweep: the line holds its data and the wait ended normally, or the
  // wait expired, the line was written poisoned and every beat checked from the expiry on was
  // dropped. A beat that arrives before the bound must be taken and one after 1.25 times the
  // bound dropped, with two cycles of slack for the check. Returns 1 when the agent failed, so
  // that the slice is reset for the next writeback.
  function bit wb_outcome(cmd_t c);
    bit          failed;
    bit          clean;
    bit          poisoned;
    int          drops;
    int          timeouts;
    int          rank;
    int          second;
    int          latest;
    logic [63:0] mask;
    mask = {apb.results[int'(RegFailedHi)], apb.results[int'(RegFailedLo)]};
    failed = mask[c.agent];
    drops = int'(apb.results[int'(reg_count(ClsDatDrop))]);
    timeouts = int'(apb.results[int'(reg_count(ClsTimeout))]);
    poisoned = mem.poisoned.exists(c.line) && mem.poisoned[c.line];
    clean = mem.content.exists(c.line) && !poisoned && mem.content[c.line][63:0] == wb_token;
    second = wb_offset + (wb_gap == 0 ? 1 : wb_gap);
    latest = c.value + c.value / 4 + 2;
    rank = -1;
    if (!failed && drops == 0 && timeouts == 0 && clean) rank = 0;
    else if (failed && timeouts == 1 && drops == 1 && poisoned) rank = 1;
    else if (failed && timeouts == 1 && drops == 2 && poisoned) rank = 2;
    wb_list = {wb_list, $sformatf(" %0d:%s", wb_offset, rank < 0 ? "?" : rank == 0 ? "taken" :
                                  rank == 1 ? "split" : "dropped")};
    if (rank < 0) begin
      tb_error(now, $sformatf(
               "writeback %0d and %0d cycles after WB_GO: failed %0d, timeouts %0d, dropped beats %0d, memory %s",
               wb_offset,
               second,
               failed,
               timeouts,
               drops,
               poisoned ? "poisoned" : clean ? "holds the data" : "holds other data"
               ));
      return failed;
    end
    wb_ranks[rank]++;
    if ((rank == 0 && second > latest) || (rank == 1 && (wb_offset > latest || second < c.value - 2))
        || (rank == 2 && wb_offset < c.value - 2))
      tb_error(now, $sformatf(
               "writeback %0d and %0d cycles after WB_GO with bound %0d: %0d beats dropped",
               wb_offset,
               second,
               c.value,
               rank
               ));
    if (rank != 0 && wb_first_expired < 0) wb_first_expired = rank == 1 ? second : wb_offset;
    return failed;
  endfunction

  // A sweep must take some writebacks whole and let others expire, and with the beats spread it
  // must also split one.
  function void wb_summary();
    notes.push_back($sformatf(
                    "writeback outcomes by cycles after WB_GO, second beat %0d cycles later:%s",
                    wb_gap == 0 ? 1 : wb_gap,
                    wb_list
                    ));
    notes.push_back($sformatf("first dropped beat %0d cycles after WB_GO", wb_first_expired));
    if (wb_ranks[0] == 0 || wb_ranks[1] + wb_ranks[2] == 0)
      tb_error(now, "the sweep did not straddle the expiry of the writeback wait");
    else if (wb_gap > 1 && wb_ranks[1] == 0)
      tb_error(now, "no writeback of the sweep had its first beat taken and its second dropped");
    wb_list = "";
    wb_ranks = '{0, 0, 0};
    wb_first_expired = -1;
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
    if (status_watch && o.irq !== 1'b1) status_irq_fell = 1;
    outputs_busy = o.snp_valid || o.rsp_out_valid || o.dat_out_valid || o.arvalid || o.awvalid ||
        o.wvalid;
    mon.outputs(o);
    mon.inputs(drv, fabric.rsp_forged, fabric.dat_forged);
    watch_recovery(o);
    watch_hook(o);
    watch_htags(o);
    fabric.from_home(o);
    mem.sample(o, drv);
    order_watch(o);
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
    if (fabric.early_credits) credit_final_check();
    if (clear_points.size() != 0) clear_sweep_check();
    if (status_points.size() != 0) status_sweep_check();
    notes.push_back($sformatf(
                    "write order: %0d writes checked against the order their data came in, %0d left out",
                    order_pairs,
                    order_left_out
                    ));
    foreach (notes[k]) $display("note: %s", notes[k]);
    if (cfg.verbose || rows.size() == 0) ref_print_rows();
    ref_print_queries();
    ref_print_fail_reads();
    $display(
        "requests issued %0d, memory reads %0d (%0d errors), writes %0d (%0d errors), cycles %0d",
        total_issued(), mem.reads, mem.read_errors, mem.writes, mem.write_errors, now);
    return tb_errors == 0 && ref_errors() == 0;
  endfunction

endclass
