// One request, snoop or eviction at the behavioral home.
class wf_l2_tb_txn;

  typedef enum int {
    TK_L2,     // a REQ of the L2
    TK_OTHER,  // a request of an agent played by the testbench
    TK_BINV,   // back-invalidation of a filter victim
    TK_QUERY   // recovery query
  } kind_e;

  kind_e        kind;
  req_op_e      op;
  line_addr_t   line;
  int           agent;      // requester's agent id
  int           other;      // index of the requester among the modelled agents
  txn_t         txn;        // requester's transaction id
  home_tag_t    htag;
  bit           has_htag;
  longint       order;
  longint       created;
  bit           arrived;    // REQ of the L2 has crossed the fabric
  bit           started;
  bit           done;

  // snoop to the L2
  bit           snp_sent;
  bit           snp_queued;
  snp_op_e      snp_op;
  bit           wait_answer;
  rsp_in_op_e   answer;
  bit           wait_l2_data;  // forwarded beats, BINV data or writeback beats from the L2
  bit           l2_data_in;

  // completion
  bit           from_mem;
  int           fwd_from;    // modelled agent that forwards, -1 for none
  snp_op_e      fwd_op;
  grant_e       grant;
  bit           upg_ok;      // COMP_UPG
  bit           putx_ok;     // WB_GO
  bit           force_poison;
  bit           force_error;
  bit           force_wb_err;
  int           order_mode;  // 0 free, 1 COMP before the forwarded beats, 2 beats first
  longint       fwd_words[8];
  bit           fwd_poison;
  bit           wait_ack;
  int           pieces_left;  // completion flits not yet driven to the L2
  bit           lost_line;    // a UPG whose line was taken while it waited
  bit           completion_sent;
  bit           crossed;      // a snoop met this request of the L2 at the L2
  bit           ack_seen;
  int           fwd_beats_driven;
  longint       snp_at;
  longint       answered_at;
  bit           no_answer;    // a snoop that no state expects, which the L2 drops
  bit           raw;          // a snoop of the testbench's choice, outside the protocol table
  snp_op_e      raw_op;
  bit           binv_l2;      // a BINV that goes to the L2 even when it is not listed
  bit           as_getx;      // a UPG of the L2 that the home serves as GETX without a snoop

  // DAT-out turns and the COMP_ACK wait
  longint       home_ready;   // WB_GO taken or BINV answered, plus the allowance
  int           fwd_waited;   // forwarded beats since home_ready, before beat 0
  int           fwd_between;  // forwarded beats between beat 0 and beat 1
  longint       ack_due;      // last completion piece driven

  function new();
    fwd_from = -1;
  endfunction

endclass

class wf_l2_tb_env;

  // DIRECTORY STATES
  localparam int DirNone = 0;
  localparam int DirS = 1;
  localparam int DirEM = 2;
  localparam int DirO = 3;

  localparam int MaxOthers = 4;

  typedef enum int {
    PH_RESET,
    PH_RUN,
    PH_DONE
  } phase_e;

  typedef struct {
    longint        ready;
    snp_flit_t     flit;
    wf_l2_tb_txn   t;
  } snp_item_t;

  typedef struct {
    longint        ready;
    rsp_out_flit_t flit;
    wf_l2_tb_txn   t;
  } rsp_item_t;

  typedef struct {
    longint        ready;
    l2_dat_in_t    flit;
    wf_l2_tb_txn   t;
  } dat_item_t;

  typedef enum int {
    EV_REQ,
    EV_ANSWER,
    EV_L2_DATA,
    EV_ACK,
    EV_CREDIT_READ,
    EV_CREDIT_WB,
    EV_CREDIT_DAT
  } ev_kind_e;

  typedef struct {
    longint      ready;
    ev_kind_e    kind;
    wf_l2_tb_txn t;
  } ev_t;

  typedef struct {
    core_op_e   op;
    half_addr_t addr;
    strobe_t    strobe;
  } core_op_t;

  // Data expected from the L2 after a snoop or WB_GO.
  typedef struct {
    wf_l2_tb_txn t;
    line_addr_t  line;
    bit          fwd;        // forwarded beats, else home beats
    int          dest;
    txn_t        txn;
    grant_e      grant;
    home_tag_t   htag;
    bit          data_valid_any;  // writeback beats may be clean
    int          beats;
    bit          poison;
    bit          data_valid;
  } expect_t;

  // CONFIGURATION
  string          test;
  int             seed;
  int             verbose;
  agent_t         l2_agent;
  int             num_others;
  int             others       [MaxOthers];
  int             watchdog;
  int             snoop_bound;
  int             core_rate;
  int             store_pct;
  int             rand_ops;
  line_addr_t     pool         [$];
  int             fabric_delay;
  int             mem_delay;
  int             other_rate;  // per 1000 cycles
  int             binv_rate;
  int             query_rate;
  int             putx_cross_pct;
  int             upg_cross_pct;
  int             upg_cross_kind;  // 0 any, 1 INV, 2 FWD_X, 3 BINV
  int             order_mode;
  int             poison_pct;
  int             error_pct;
  int             wb_err_pct;
  int             read_credits;
  int             wb_credits;
  int             dat_out_credits;
  int             hold_read;     // REQ credits are not returned while set
  int             hold_wb;
  int             hold_dat_out;
  int             hold_l2_reqs;  // REQs of the L2 wait at the home while set
  int             ack_delay;
  int             early_credits;  // fabric credits from the first cycle out of reset
  bit             upg_not_exact;  // the home does not list the L2 exactly for its UPG
  bit             turn_check;
  int             turn_allow;
  int             turn_bound;
  bit             ack_check;
  int             ack_bound;
  int             turn_max;       // most forwarded beats seen ahead of a ready home beat
  longint         ack_max;        // longest COMP_ACK wait seen

  // STATE
  longint         now;
  phase_e         phase;
  dut_in_t        drv;
  bit             failed;
  bit             finish_request;
  int             reset_cycles;   // cycles since the synchronized reset ended
  bit             init_seen;
  longint         release_cycle;
  int             snp_credits;
  int             l2_credits    [NumReqClasses];
  int             l2_dat_credits;
  int             owed          [NumReqClasses];
  int             owed_dat;
  int             snp_crd_count;

  // core
  bit             core_busy     [NumCoreReq];
  longint         core_since    [NumCoreReq];
  core_op_e       core_ops      [NumCoreReq];
  line_addr_t     core_lines    [NumCoreReq];
  int             core_outstanding;
  core_op_t       core_q        [$];
  int             core_issued;
  int             core_done;
  int             core_errors;

  // home
  int             dir_state     [longint];
  int             dir_owner     [longint];
  longint         dir_sharers   [longint];
  byte            ost           [longint];    // state of a modelled agent, key line*8+agent
  int             obusy         [longint];
  wf_l2_tb_txn    txns          [$];
  wf_l2_tb_txn    line_active   [longint];
  bit             idx_busy      [];
  epoch_t         idx_epoch     [];
  longint         order_count;
  int             other_txn_count;
  snp_item_t      snp_q         [$];
  rsp_item_t      rsp_q         [$];
  dat_item_t      dat_q         [$];
  ev_t            ev_q          [$];
  expect_t        expects       [$];
  wf_l2_tb_txn    snoop_of_htag [int];

  // L2 as seen at its ports
  byte            shadow        [longint];
  bit             may_drop      [longint];
  bit             may_store     [longint];
  int             l2_out_op     [longint];
  txn_t           l2_out_txn    [longint];
  longint         l2_out_since  [longint];
  wf_l2_tb_txn    l2_txn_of     [longint];
  bit             txn_busy      [int];
  bit             held          [longint];    // (line, txn) pairs held back by a poisoned DAT
  bit             must_poison   [longint];    // (line, beat) with an uncorrectable word
  int             held_count    [int];        // held pairs of each txn
  bit             failstop;       // the L2 was stopped by a fatal error, or will be
  bit             failstop_known;  // the fatal error has happened
  bit             irq_seen;
  int             protocol_drops;  // flits the test sent that no state expects
  int             poisoned_dats;
  int             error_dats;
  int             read_out;
  int             wb_out;
  int             read_in_set   [int];
  longint         last_miss_in_set [int];
  longint         last_store_at [longint];
  longint         last_core_in_set [int];
  bit             core_early;    // the core drives its request during initialization
  longint         snoop_at      [longint];

  // race counters
  string          cover_names   [$];
  longint         races         [string];

  function new();
    int v;
    test = "smoke";
    void'($value$plusargs("test=%s", test));
    seed = 1;
    void'($value$plusargs("seed=%d", seed));
    verbose = 0;
    void'($value$plusargs("verbose=%d", verbose));
    l2_agent = agent_t'(NumAgents > 16 ? 37 : 5);
    num_others = 3;
    others[0] = 1;
    others[1] = (NumAgents > 16) ? 22 : 9;
    others[2] = (NumAgents > 16) ? 63 : 14;
    others[3] = 0;
    watchdog = 20000;
    snoop_bound = 3000;
    core_rate = 40;
    store_pct = 50;
    rand_ops = 0;
    fabric_delay = 6;
    mem_delay = 12;
    other_rate = 0;
    binv_rate = 0;
    query_rate = 0;
    putx_cross_pct = 0;
    upg_cross_pct = 0;
    upg_cross_kind = 0;
    order_mode = 0;
    poison_pct = 0;
    error_pct = 0;
    wb_err_pct = 0;
    read_credits = ReqReadCredits;
    wb_credits = ReqWbCredits;
    dat_out_credits = 16;
    hold_read = 0;
    hold_wb = 0;
    hold_dat_out = 0;
    hold_l2_reqs = 0;
    ack_delay = 0;
    early_credits = 0;
    upg_not_exact = 0;
    turn_check = 0;
    turn_allow = 8;
    turn_bound = 2;
    ack_check = 0;
    ack_bound = 24;
    turn_max = 0;
    ack_max = 0;
    idx_busy = new[NumHomeIdx];
    idx_epoch = new[NumHomeIdx];
    cover_names = '{
        "putx_fwd_s", "putx_fwd_x", "putx_inv", "putx_binv", "putx_query",
        "wb_go_after_cross", "wb_stale_after_cross", "wb_err",
        "upg_lost_inv", "upg_lost_fwd_x", "upg_lost_binv", "upg_lost_dat", "upg_lost_comp",
        "comp_before_fwd", "fwd_before_comp", "comp_upg",
        "secondary_load_s", "secondary_store_s", "secondary_load_e", "secondary_store_e",
        "victim_snoop", "victim_store", "store_race", "failstop_fwd",
        "held_late_fwd", "held_reuse_other_line", "poisoned_dat",
        "mshr_full", "wb_full", "set_full", "core_full",
        "read_credit_zero", "wb_credit_zero", "dat_out_credit_zero", "snp_credit_zero",
        "error_dat", "silent_drop",
        "slice_checked_rsp", "slice_checked_dat", "home_beat_turn", "ack_behind_answers",
        "upg_as_getx_dat", "upg_as_getx_comp", "ue_store_fwd_poison", "ue_store_wb_poison",
        "tbl_fwd_s_M", "tbl_fwd_s_O", "tbl_fwd_s_E", "tbl_fwd_s_S", "tbl_fwd_s_I",
        "tbl_fwd_x_M", "tbl_fwd_x_O", "tbl_fwd_x_E", "tbl_fwd_x_S", "tbl_fwd_x_I",
        "tbl_inv_O", "tbl_inv_S", "tbl_inv_I",
        "tbl_binv_M", "tbl_binv_O", "tbl_binv_E", "tbl_binv_S", "tbl_binv_I",
        "tbl_query_M", "tbl_query_O", "tbl_query_E", "tbl_query_S", "tbl_query_I"
    };
    foreach (cover_names[i]) races[cover_names[i]] = 0;
    l2m_init(verbose, seed);
    reset_state();
    if ($value$plusargs("watchdog=%d", v)) watchdog = v;
  endfunction

  // MESSAGES
  function void error(string msg);
    $display("ERROR cycle %0d: %s", now, msg);
    failed = 1;
  endfunction

  function void note(string msg);
    if (verbose > 0) $display("cycle %0d: %s", now, msg);
  endfunction

  function void count(string name);
    if (!races.exists(name)) begin
      error($sformatf("race counter %s is not declared", name));
      return;
    end
    races[name]++;
  endfunction

  // A reset of the L2 together with the home and the fabric.
  function void reset_state();
    phase = PH_RESET;
    drv = '{default: '0};
    reset_cycles = 0;
    init_seen = 0;
    snp_credits = 0;
    snp_crd_count = 0;
    l2_credits[0] = 0;
    l2_credits[1] = 0;
    l2_dat_credits = 0;
    owed[0] = 0;
    owed[1] = 0;
    owed_dat = 0;
    foreach (core_busy[i]) core_busy[i] = 0;
    core_outstanding = 0;
    core_q.delete();
    dir_state.delete();
    dir_owner.delete();
    dir_sharers.delete();
    ost.delete();
    obusy.delete();
    txns.delete();
    line_active.delete();
    foreach (idx_busy[i]) begin
      idx_busy[i] = 0;
      idx_epoch[i] = '0;
    end
    snp_q.delete();
    rsp_q.delete();
    dat_q.delete();
    ev_q.delete();
    expects.delete();
    snoop_of_htag.delete();
    shadow.delete();
    may_drop.delete();
    may_store.delete();
    l2_out_op.delete();
    l2_out_txn.delete();
    l2_out_since.delete();
    l2_txn_of.delete();
    txn_busy.delete();
    held.delete();
    held_count.delete();
    must_poison.delete();
    failstop = 0;
    failstop_known = 0;
    read_out = 0;
    wb_out = 0;
    read_in_set.delete();
    last_miss_in_set.delete();
    last_store_at.delete();
    snoop_at.delete();
  endfunction

  function void system_reset();
    reset_state();
    l2m_reset(now);
  endfunction

  // RANDOM
  function int unsigned rnd(int unsigned n);
    return (n == 0) ? 0 : ($urandom % n);
  endfunction

  function bit chance(int pct);
    return rnd(100) < pct;
  endfunction

  function int fab_delay();
    return 1 + rnd(fabric_delay + 1);
  endfunction

  // ADDRESS POOLS
  function void add_lines(int unsigned first_set, int unsigned sets, int unsigned tags,
                          int unsigned tag_base = 1);
    for (int unsigned s = 0; s < sets; s++)
      for (int unsigned t = 0; t < tags; t++)
        pool.push_back(make_line((first_set + s * 37) % L2Sets, tag_base + t * 3));
  endfunction

  function line_addr_t pick_line();
    return pool[rnd(pool.size())];
  endfunction

  function int set_of(line_addr_t line);
    return int'(line_set(line));
  endfunction

  function longint okey(line_addr_t line, int other);
    return longint'(line) * 8 + other;
  endfunction

  // L2 STATE AS SEEN AT THE PORTS
  function byte l2_state(line_addr_t line);
    byte set;
    longint key;
    key = longint'(line);
    set = shadow.exists(key) ? shadow[key] : StI;
    if (l2_out_op.exists(key)) return set;
    if ((set & (StS | StE)) && ((may_drop.exists(key) && may_drop[key]) || set_busy(line)))
      set |= StI;
    if ((set & StE) && ((may_store.exists(key) && may_store[key]) || store_busy(line)))
      set |= StM;
    return set;
  endfunction

  // A core request to another line of the set may still choose this line as its victim.
  function bit set_busy(line_addr_t line);
    foreach (core_busy[i])
    if (core_busy[i] && core_lines[i] != line && line_set(core_lines[i]) == line_set(line))
      return 1;
    return 0;
  endfunction

  function bit store_busy(line_addr_t line);
    foreach (core_busy[i])
    if (core_busy[i] && core_ops[i] == CORE_STORE && core_lines[i] == line) return 1;
    return 0;
  endfunction

  function longint held_key(line_addr_t line, txn_t txn);
    return (longint'(line) << 8) | longint'(txn);
  endfunction

  function void hold_pair(line_addr_t line, txn_t txn);
    if (held.exists(held_key(line, txn))) return;
    held[held_key(line, txn)] = 1;
    held_count[int'(txn)] = held_count.exists(int'(txn)) ? held_count[int'(txn)] + 1 : 1;
  endfunction

  function void release_pair(line_addr_t line, txn_t txn);
    if (!held.exists(held_key(line, txn))) return;
    held.delete(held_key(line, txn));
    held_count[int'(txn)]--;
  endfunction

  // Fail-stop: every request not yet performed completes with an error, and snoop answers and
  // COMP_ACKs that were due may or may not leave.
  function void enter_failstop(bit known = 1);
    failstop_known |= known;
    if (failstop) return;
    failstop = 1;
    l2m_allow_all_errors(1);
    note("the L2 is in fail-stop");
  endfunction

  function void l2_narrow(line_addr_t line, byte set);
    longint key;
    key = longint'(line);
    shadow[key] = set;
    may_drop[key] = set_busy(line);
    may_store[key] = store_busy(line);
  endfunction

  function string stname(byte set);
    return state_set_name(set);
  endfunction

  function bit l2_listed(line_addr_t line);
    longint key;
    key = longint'(line);
    if (!dir_state.exists(key) || dir_state[key] == DirNone) return 0;
    if (dir_state[key] != DirS && dir_owner[key] == int'(l2_agent)) return 1;
    return dir_sharers[key][l2_agent];
  endfunction

  // HOME TAGS
  function bit alloc_htag(wf_l2_tb_txn t);
    int start;
    start = rnd(NumHomeIdx);
    for (int i = 0; i < NumHomeIdx; i++) begin
      int idx;
      idx = (start + i) % NumHomeIdx;
      if (!idx_busy[idx]) begin
        idx_busy[idx] = 1;
        idx_epoch[idx] = idx_epoch[idx] + 1;
        t.htag.idx = home_idx_t'(idx);
        t.htag.epoch = idx_epoch[idx];
        t.has_htag = 1;
        return 1;
      end
    end
    return 0;
  endfunction

  function int htag_key(home_tag_t h);
    return int'({h.idx, h.epoch});
  endfunction

  // TRANSACTIONS
  function wf_l2_tb_txn new_txn(wf_l2_tb_txn::kind_e kind, req_op_e op, line_addr_t line,
                                int other);
    wf_l2_tb_txn t;
    t = new();
    t.kind = kind;
    t.op = op;
    t.line = line;
    t.other = other;
    t.agent = (kind == wf_l2_tb_txn::TK_OTHER) ? others[other] : int'(l2_agent);
    t.created = now;
    t.order = order_count++;
    t.order_mode = order_mode;
    if (kind == wf_l2_tb_txn::TK_OTHER) begin
      t.txn = txn_t'(other_txn_count++);
      obusy[okey(line, other)] = obusy.exists(okey(line, other)) ? obusy[okey(line, other)] + 1 : 1;
    end
    return t;
  endfunction

  function void enqueue(wf_l2_tb_txn t);
    t.arrived = 1;
    txns.push_back(t);
  endfunction

  // An agent played by the testbench asks for a line. Returns 0 when it is busy on it.
  function bit other_request(int o, req_op_e op, line_addr_t line);
    wf_l2_tb_txn t;
    if (obusy.exists(okey(line, o)) && obusy[okey(line, o)] > 0) return 0;
    t = new_txn(wf_l2_tb_txn::TK_OTHER, op, line, o);
    enqueue(t);
    note($sformatf("agent %0d %s line %h", others[o], op.name(), line));
    return 1;
  endfunction

  function void home_binv(line_addr_t line, bit to_l2 = 0);
    wf_l2_tb_txn t;
    t = new_txn(wf_l2_tb_txn::TK_BINV, REQ_GETX, line, -1);
    t.binv_l2 = to_l2;
    enqueue(t);
  endfunction

  // A snoop outside the protocol table, which the L2 must drop without an answer.
  function void raw_snoop(snp_op_e op, line_addr_t line);
    wf_l2_tb_txn t;
    t = new_txn(wf_l2_tb_txn::TK_QUERY, REQ_GETS, line, -1);
    t.raw = 1;
    t.raw_op = op;
    t.no_answer = 1;
    enqueue(t);
  endfunction

  function void home_query(line_addr_t line);
    wf_l2_tb_txn t;
    t = new_txn(wf_l2_tb_txn::TK_QUERY, REQ_GETS, line, -1);
    enqueue(t);
  endfunction

  function byte other_state(line_addr_t line, int o);
    return ost.exists(okey(line, o)) ? ost[okey(line, o)] : StI;
  endfunction

  function void set_other(line_addr_t line, int o, byte st);
    ost[okey(line, o)] = st;
    if (st == StI) l2m_copy_drop(longint'(line), o);
  endfunction

  function int other_index(int agent);
    for (int o = 0; o < num_others; o++) if (others[o] == agent) return o;
    return -1;
  endfunction

  // The store of an owner right after its completion, while the home still holds its line.
  function bit store_now(int o, line_addr_t line);
    ost[okey(line, o)] = StM;
    l2m_other_store(now, longint'(line), o);
    note($sformatf("agent %0d stores to line %h", others[o], line));
    return 1;
  endfunction

  // A store of a modelled owner: E becomes M.
  function bit other_store(int o, line_addr_t line);
    byte st;
    st = other_state(line, o);
    if (obusy.exists(okey(line, o)) && obusy[okey(line, o)] > 0) return 0;
    if (st != StM && st != StE) return 0;
    ost[okey(line, o)] = StM;
    l2m_other_store(now, longint'(line), o);
    note($sformatf("agent %0d stores to line %h", others[o], line));
    return 1;
  endfunction

  // SNOOPS TO THE L2
  function void snoop_l2(wf_l2_tb_txn t, snp_op_e op, int req_agent, txn_t req_txn);
    snp_item_t it;
    it.flit = '0;
    it.flit.op = op;
    it.flit.dest = '0;
    it.flit.dest[l2_agent] = 1'b1;
    it.flit.req_agent = agent_t'(req_agent);
    it.flit.req_txn = req_txn;
    it.flit.htag = t.htag;
    it.flit.addr = t.line;
    it.ready = now + fab_delay();
    it.t = t;
    t.snp_op = op;
    t.snp_queued = 1;
    t.wait_answer = 1;
    snoop_of_htag[htag_key(t.htag)] = t;
    snp_q.push_back(it);
  endfunction

  // LOOKUP
  // The entry is written with its final state here, as the home's protocol table says.
  function void lookup(wf_l2_tb_txn t);
    longint key;
    int st;
    int owner;
    longint sharers;
    int r;
    bit l2_req;
    key = longint'(t.line);
    st = dir_state.exists(key) ? dir_state[key] : DirNone;
    owner = dir_owner.exists(key) ? dir_owner[key] : 0;
    sharers = dir_sharers.exists(key) ? dir_sharers[key] : 0;
    r = t.agent;
    l2_req = (t.kind == wf_l2_tb_txn::TK_L2);
    t.started = 1;

    if (t.kind == wf_l2_tb_txn::TK_BINV) begin
      longint holders;
      holders = sharers;
      if (st == DirEM || st == DirO) holders[owner] = 1'b1;
      for (int o = 0; o < num_others; o++) begin
        byte s;
        s = other_state(t.line, o);
        if (s == StM || s == StO) l2m_copy_writeback(now, key, o);
        if (s != StI) set_other(t.line, o, StI);
      end
      dir_state[key] = DirNone;
      dir_sharers[key] = 0;
      if (holders[l2_agent] || t.binv_l2 || chance(30)) snoop_l2(t, SNP_BINV, 0, '0);
      return;
    end

    if (t.kind == wf_l2_tb_txn::TK_QUERY) begin
      snoop_l2(t, t.raw ? t.raw_op : SNP_QUERY, 0, '0);
      return;
    end

    // a misrouted or refused request leaves the entry alone
    if (l2_req && (t.force_error || t.force_wb_err)) begin
      t.grant = GRANT_I;
      t.from_mem = 1;
      return;
    end

    if (t.op == REQ_PUTX) begin
      if ((st == DirEM || st == DirO) && owner == r && !t.force_wb_err) begin
        t.putx_ok = 1;
        if (st == DirEM) begin
          dir_state[key] = DirNone;
          dir_sharers[key] = 0;
        end else begin
          dir_state[key] = (sharers != 0) ? DirS : DirNone;
        end
      end
      return;
    end

    if (t.op == REQ_UPG) begin
      bit exact;
      exact = ((st == DirEM || st == DirO) && owner == r) || ((st == DirS || st == DirO) &&
                                                             sharers[r]);
      if (exact && l2_req && upg_not_exact) begin
        exact = 0;
        t.as_getx = 1;
      end
      if (exact) begin
        longint inv;
        inv = sharers;
        if ((st == DirEM || st == DirO) && owner != r) inv[owner] = 1'b1;
        inv[r] = 1'b0;
        invalidate(t, inv);
        t.upg_ok = 1;
        dir_state[key] = DirEM;
        dir_owner[key] = r;
        dir_sharers[key] = 0;
        return;
      end
      t.lost_line = l2_req;
    end

    if (t.op == REQ_GETS) begin
      t.from_mem = 1;
      if (st == DirNone) begin
        t.grant = GRANT_E;
        dir_state[key] = DirEM;
        dir_owner[key] = r;
        dir_sharers[key] = 0;
      end else if (st == DirS) begin
        t.grant = GRANT_S;
        sharers[r] = 1'b1;
        dir_sharers[key] = sharers;
      end else if (owner == r) begin
        longint rest;
        rest = sharers;
        rest[r] = 1'b0;
        if (rest == 0) begin
          t.grant = GRANT_E;
          dir_state[key] = DirEM;
          dir_sharers[key] = 0;
        end else begin
          t.grant = GRANT_S;
          rest[r] = 1'b1;
          dir_state[key] = DirS;
          dir_sharers[key] = rest;
        end
      end else begin
        t.grant = GRANT_S;
        forward(t, SNP_FWD_S, owner);
        sharers[r] = 1'b1;
        dir_state[key] = DirO;
        dir_sharers[key] = sharers;
      end
      return;
    end

    // GETX, and a UPG whose requester is not listed exactly
    t.grant = GRANT_M;
    t.from_mem = 1;
    if (st == DirNone) begin
    end else if (st == DirS || owner == r) begin
      longint inv;
      inv = sharers;
      inv[r] = 1'b0;
      invalidate(t, inv);
    end else begin
      longint inv;
      inv = sharers;
      inv[r] = 1'b0;
      inv[owner] = 1'b0;
      invalidate(t, inv);
      forward(t, SNP_FWD_X, owner);
    end
    dir_state[key] = DirEM;
    dir_owner[key] = r;
    dir_sharers[key] = 0;
  endfunction

  function void invalidate(wf_l2_tb_txn t, longint mask);
    for (int o = 0; o < num_others; o++)
      if (mask[others[o]] && others[o] != t.agent) set_other(t.line, o, StI);
    if (mask[l2_agent] && t.kind != wf_l2_tb_txn::TK_L2) snoop_l2(t, SNP_INV, 0, '0);
  endfunction

  function void forward(wf_l2_tb_txn t, snp_op_e op, int owner);
    int o;
    t.fwd_op = op;
    if (owner == int'(l2_agent)) begin
      snoop_l2(t, op, t.agent, t.txn);
      return;
    end
    o = other_index(owner);
    if (o < 0) return;
    if (other_state(t.line, o) inside {StM, StO, StE}) begin
      l2m_copy_check(now, longint'(t.line), o);
      if (t.kind == wf_l2_tb_txn::TK_OTHER) l2m_copy_from_copy(longint'(t.line), t.other, o);
      t.fwd_from = o;
      t.from_mem = 0;
      for (int w = 0; w < 8; w++) t.fwd_words[w] = l2m_copy_word(longint'(t.line), o, w);
      t.fwd_poison = l2m_copy_poison(longint'(t.line), o) != 0;
      if (op == SNP_FWD_S) set_other(t.line, o, (other_state(t.line, o) == StE) ? StS : StO);
      else set_other(t.line, o, StI);
    end else if (op == SNP_FWD_X) begin
      set_other(t.line, o, StI);
    end
  endfunction

  // COMPLETION
  // Runs once every answer is in.
  function void complete(wf_l2_tb_txn t);
    longint key;
    key = longint'(t.line);
    case (t.kind)
      wf_l2_tb_txn::TK_BINV: begin
        finish(t);
      end
      wf_l2_tb_txn::TK_QUERY: begin
        finish(t);
      end
      wf_l2_tb_txn::TK_OTHER: begin
        int o;
        o = t.other;
        if (t.op == REQ_PUTX) begin
          if (t.putx_ok) l2m_copy_writeback(now, key, o);
          set_other(t.line, o, StI);
        end else if (t.upg_ok) begin
          set_other(t.line, o, StM);
          if (chance(70)) void'(store_now(o, t.line));
        end else if (t.fwd_from >= 0) begin
          set_other(t.line, o, (t.grant == GRANT_S) ? StS : StM);
          if (t.grant == GRANT_M && chance(70)) void'(store_now(o, t.line));
        end else if (t.snp_sent && t.answer == RSP_FWDED &&
                     (t.snp_op == SNP_FWD_S || t.snp_op == SNP_FWD_X)) begin
          // the L2's beats already set the copy
          set_other(t.line, o, (t.grant == GRANT_S) ? StS : StM);
          if (t.grant == GRANT_M && chance(70)) void'(store_now(o, t.line));
        end else begin
          l2m_copy_from_mem(now, key, o);
          set_other(t.line, o, (t.grant == GRANT_S) ? StS : (t.grant == GRANT_E) ? StE : StM);
          if (t.grant != GRANT_S && chance(70)) void'(store_now(o, t.line));
        end
        finish(t);
      end
      default: begin
        complete_l2(t);
      end
    endcase
  endfunction

  function void complete_l2(wf_l2_tb_txn t);
    rsp_item_t r;
    longint key;
    int base;
    bit swap;  // the fabric may deliver beat 1 of a line before beat 0
    key = longint'(t.line);
    swap = chance(20);
    r.flit = '0;
    r.flit.dest = l2_agent;
    r.flit.txn = t.txn;
    r.flit.htag = t.htag;
    r.flit.grant = GRANT_I;
    r.t = t;
    base = now + fab_delay();
    if (t.op == REQ_PUTX) begin
      if (t.force_wb_err) begin
        r.flit.op = RSPO_WB_ERR;
        count("wb_err");
      end else r.flit.op = t.putx_ok ? RSPO_WB_GO : RSPO_WB_STALE;
      r.ready = base;
      rsp_q.push_back(r);
      t.pieces_left = 1;
      if (t.putx_ok) begin
        expect_t e;
        e = '{t: t, line: t.line, fwd: 0, dest: 0, txn: '0, grant: GRANT_I, htag: t.htag,
              data_valid_any: 1, beats: 0, poison: 0, data_valid: 0};
        expects.push_back(e);
        t.wait_l2_data = 1;
      end
      return;
    end
    if (t.upg_ok) begin
      r.flit.op = RSPO_COMP_UPG;
      r.flit.grant = GRANT_M;
      r.ready = base;
      rsp_q.push_back(r);
      t.pieces_left = 1;
      t.wait_ack = 1;
      count("comp_upg");
      return;
    end
    if (t.fwd_from >= 0) begin
      int comp_at;
      int data_at;
      comp_at = base;
      data_at = base + rnd(3);
      if (t.order_mode == 1) data_at = comp_at + 3 + rnd(8);
      else if (t.order_mode == 2) comp_at = data_at + 3 + rnd(8);
      else if (chance(50)) comp_at = data_at + rnd(6);
      else data_at = comp_at + rnd(6);
      r.flit.op = RSPO_COMP;
      r.flit.grant = t.grant;
      r.ready = comp_at;
      rsp_q.push_back(r);
      for (int b = 0; b < 2; b++) begin
        dat_item_t d;
        fwd_dat_flit_t f;
        f.src = agent_t'(others[t.fwd_from]);
        f.dest = l2_agent;
        f.txn = t.txn;
        f.addr = t.line;
        f.beat = b[0];
        f.grant = t.grant;
        f.poison = t.fwd_poison;
        f.data = {t.fwd_words[4*b+3], t.fwd_words[4*b+2], t.fwd_words[4*b+1], t.fwd_words[4*b]};
        d.flit = '0;
        d.flit.kind = DAT_FWD;
        d.flit.body = L2DatInBodyW'(f);
        d.ready = data_at + (swap ? 1 - b : b);
        d.t = t;
        dat_q.push_back(d);
      end
      t.pieces_left = 3;
      t.wait_ack = 1;
      if (t.as_getx) count("upg_as_getx_comp");
      else if (t.lost_line) count("upg_lost_comp");
      return;
    end
    // data from memory, once every ack is in
    begin
      bit poison;
      bit err;
      err = t.force_error;
      poison = err || t.force_poison || (l2m_mem_poison(key) != 0);
      if (!err) l2m_mem_read(now, key);
      if (t.force_poison && !err) begin
        l2m_poison_line(now, key);
        count("poisoned_dat");
        poisoned_dats++;
      end
      if (err) begin
        l2m_allow_error(key, 1);
        count("error_dat");
        error_dats++;
      end
      for (int b = 0; b < 2; b++) begin
        dat_item_t d;
        dat_out_flit_t f;
        f.dest = l2_agent;
        f.txn = t.txn;
        f.htag = t.htag;
        f.beat = b[0];
        f.grant = err ? GRANT_I : t.grant;
        f.poison = poison;
        f.error = err;
        f.data = {l2m_mem_word(key, 4 * b + 3), l2m_mem_word(key, 4 * b + 2),
                  l2m_mem_word(key, 4 * b + 1), l2m_mem_word(key, 4 * b)};
        d.flit = '0;
        d.flit.kind = DAT_HOME;
        d.flit.body = L2DatInBodyW'(f);
        d.ready = base + mem_delay + (swap ? 1 - b : b);
        d.t = t;
        dat_q.push_back(d);
      end
      t.pieces_left = 2;
      t.wait_ack = !err;
      if (t.as_getx && !err) count("upg_as_getx_dat");
      else if (t.lost_line) count("upg_lost_dat");
    end
  endfunction

  // The L2's own view: a completion changes its state once every piece is driven.
  function void l2_completed(wf_l2_tb_txn t, bit error_dat);
    longint key;
    key = longint'(t.line);
    if (t.op == REQ_PUTX) begin
      if (t.putx_ok) begin
        if (!error_dat) l2_narrow(t.line, StI);
      end else if (!t.force_wb_err) begin
        l2_narrow(t.line, StI);
      end
    end else if (error_dat) begin
      l2_narrow(t.line, l2_state(t.line) | StI);
    end else if (t.upg_ok) begin
      l2_narrow(t.line, StM);
    end else begin
      l2_narrow(t.line, (t.grant == GRANT_S) ? StS : (t.grant == GRANT_E) ? StE : StM);
    end
    secondaries(t);
    if (t.op == REQ_PUTX && t.force_wb_err) begin
      // the entry keeps its line until reset, so the line stays outstanding
      return;
    end
    l2_out_op.delete(key);
    l2_out_txn.delete(key);
    l2_out_since.delete(key);
    l2_txn_of.delete(key);
    txn_busy.delete(int'(t.txn));
    if (t.op == REQ_PUTX) wb_out--;
    else begin
      read_out--;
      read_in_set[set_of(t.line)]--;
    end
  endfunction

  function void secondaries(wf_l2_tb_txn t);
    int loads;
    int stores;
    if (t.op != REQ_GETS && t.op != REQ_GETX) return;
    loads = 0;
    stores = 0;
    foreach (core_busy[i])
    if (core_busy[i] && core_lines[i] == t.line) begin
      if (core_ops[i] == CORE_LOAD) loads++;
      else stores++;
    end
    if (loads + stores < 2) return;
    if (t.grant == GRANT_S) begin
      if (loads > 1 || (loads > 0 && stores > 0)) count("secondary_load_s");
      if (stores > 0 && loads + stores > 1) count("secondary_store_s");
    end else if (t.grant == GRANT_E) begin
      if (loads > 1 || (loads > 0 && stores > 0)) count("secondary_load_e");
      if (stores > 0 && loads + stores > 1) count("secondary_store_e");
    end
  endfunction

  function void finish(wf_l2_tb_txn t);
    home_tag_t h;
    int idx;
    h = t.htag;
    idx = int'(h.idx);
    t.done = 1;
    if (t.has_htag) idx_busy[idx] = 0;
    if (line_active.exists(longint'(t.line)) && line_active[longint'(t.line)] == t)
      line_active.delete(longint'(t.line));
    if (t.kind == wf_l2_tb_txn::TK_OTHER) obusy[okey(t.line, t.other)]--;
  endfunction

  // Moves a transaction on once nothing is outstanding.
  function void advance(wf_l2_tb_txn t);
    if (t.done || !t.started) return;
    if (t.wait_answer || t.wait_l2_data) return;
    if (!t.completion_sent) begin
      t.completion_sent = 1;
      if (t.kind == wf_l2_tb_txn::TK_L2) complete_l2(t);
      else complete(t);
      return;
    end
    if (t.pieces_left == 0 && !t.wait_ack) finish(t);
  endfunction

  `include "wf_l2_tb_env_step.svh"

endclass
