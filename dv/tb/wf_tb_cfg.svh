class wf_tb_cfg;

  // TEST
  string       test              = "smoke";
  longint      seed              = 1;
  bit          verbose           = 0;
  int unsigned slice             = 3;
  int unsigned max_cycles        = 400000;
  int unsigned watchdog          = 20000;

  // FABRIC
  int unsigned delay             = 6;
  int unsigned jitter            = 0;  // largest extra delay, 0 keeps every channel in order
  int unsigned jitter_pct        = 40;
  int unsigned snp_credits       = 4;
  int unsigned dat_out_credits   = 16;
  int unsigned bp_req            = 0;  // percent of cycles a credit is held back
  int unsigned bp_dat_in         = 0;
  int unsigned bp_snp            = 0;
  int unsigned bp_dat_out        = 0;
  int unsigned bp_axi            = 0;
  int          bp_aw             = -1;  // AWREADY alone, -1 follows bp_axi
  int          bp_w              = -1;  // WREADY alone, -1 follows bp_axi

  // MEMORY
  int unsigned mem_latency       = 80;
  int unsigned b_latency         = 10;
  int unsigned b_jitter          = 0;  // largest extra B delay, drawn for every write
  int unsigned rd_err_permille   = 0;
  int unsigned ruser_permille    = 0;
  int unsigned wr_err_permille   = 0;

  // TRAFFIC
  int unsigned num_requests      = 2000;
  int unsigned num_lines         = 32;
  int unsigned num_sets          = 0;  // 0 spreads the lines over every set
  int unsigned active_agents     = NumAgents;
  int unsigned issue_pct         = 10;
  int unsigned max_outstanding   = 4;
  int unsigned store_pct         = 70;
  int unsigned gets_pct          = 60;
  bit          fresh             = 0;  // every request to a new line
  int unsigned fresh_drop_pct    = 50;
  int unsigned hot_lines         = 0;  // the first lines of the pool, picked hot_pct of the time
  int unsigned hot_pct           = 0;
  int unsigned fill_lines        = 0;  // new lines handed out set by set before random ones

  // AGENTS
  int unsigned ack_delay         = 0;  // extra cycles before every COMP_ACK
  int unsigned snp_delay         = 0;  // extra cycles before every snoop answer
  int unsigned failing_delay     = 0;  // answers of an agent that withheld its COMP_ACK, 0 for none
  bit          dbg_check         = 0;  // read the filter through the debug window at the end

  // ERROR INJECTION DURING A THROUGHPUT RUN
  int unsigned inj_period        = 0;  // cycles between injections, 0 for a clean run
  int unsigned min_err_pct       = 90;  // throughput with errors as a share of the clean run
  bit          inj_check_period  = 0;  // expect one injection per PERIOD cycles

  // RANDOM RUNS WITH DAMAGE AND FAILING AGENTS
  int unsigned rounds            = 4;  // traffic rounds, each ended by a debug-window check
  int unsigned inj_rotate        = 400;  // cycles between changes of the injected word
  int unsigned scrub_interval    = 0;
  int unsigned snp_timeout       = 0;  // 0 keeps the reset value
  int unsigned fail_at_pct       = 30;  // share of the requests issued before an agent fails
  int unsigned min_inj_window    = 20;  // injections the error window must hold
  int unsigned min_evict_pct     = 98;  // allocations in a window that must evict

  // RESET AND MEASUREMENT
  int unsigned reset_at          = 0;  // cycle of a reset in mid-traffic, 0 for none
  int unsigned reset_len         = 8;
  int unsigned tput_warm         = 3000;
  int unsigned tput_window       = 8000;
  int unsigned min_tput_permille = 0;

  function void load();
    int unsigned v;
    void'($value$plusargs("test=%s", test));
    if (!$value$plusargs("seed=%d", seed)) seed = longint'($urandom());
    if ($test$plusargs("verbose")) verbose = 1;
    void'($value$plusargs("slice=%d", slice));
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("watchdog=%d", watchdog));
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("jitter=%d", jitter));
    void'($value$plusargs("snp_credits=%d", snp_credits));
    void'($value$plusargs("dat_out_credits=%d", dat_out_credits));
    if ($value$plusargs("bp=%d", v)) begin
      bp_req = v;
      bp_dat_in = v;
      bp_snp = v;
      bp_dat_out = v;
      bp_axi = v;
    end
    void'($value$plusargs("bp_req=%d", bp_req));
    void'($value$plusargs("bp_dat_in=%d", bp_dat_in));
    void'($value$plusargs("bp_snp=%d", bp_snp));
    void'($value$plusargs("bp_dat_out=%d", bp_dat_out));
    void'($value$plusargs("bp_axi=%d", bp_axi));
    void'($value$plusargs("bp_aw=%d", bp_aw));
    void'($value$plusargs("bp_w=%d", bp_w));
    void'($value$plusargs("mem_latency=%d", mem_latency));
    void'($value$plusargs("b_latency=%d", b_latency));
    void'($value$plusargs("b_jitter=%d", b_jitter));
    void'($value$plusargs("rd_err=%d", rd_err_permille));
    void'($value$plusargs("ruser=%d", ruser_permille));
    void'($value$plusargs("wr_err=%d", wr_err_permille));
    void'($value$plusargs("requests=%d", num_requests));
    void'($value$plusargs("lines=%d", num_lines));
    void'($value$plusargs("sets=%d", num_sets));
    void'($value$plusargs("agents=%d", active_agents));
    void'($value$plusargs("issue_pct=%d", issue_pct));
    void'($value$plusargs("outstanding=%d", max_outstanding));
    void'($value$plusargs("store_pct=%d", store_pct));
    void'($value$plusargs("gets_pct=%d", gets_pct));
    if ($test$plusargs("fresh")) fresh = 1;
    void'($value$plusargs("reset_at=%d", reset_at));
    void'($value$plusargs("tput_warm=%d", tput_warm));
    void'($value$plusargs("tput_window=%d", tput_window));
    void'($value$plusargs("min_tput=%d", min_tput_permille));
    void'($value$plusargs("ack_delay=%d", ack_delay));
    if ($test$plusargs("dbg_check")) dbg_check = 1;
    void'($value$plusargs("inj_period=%d", inj_period));
    void'($value$plusargs("min_err_pct=%d", min_err_pct));
    if ($test$plusargs("inj_check_period")) inj_check_period = 1;
    void'($value$plusargs("hot_lines=%d", hot_lines));
    void'($value$plusargs("hot_pct=%d", hot_pct));
    void'($value$plusargs("fill=%d", fill_lines));
    void'($value$plusargs("snp_delay=%d", snp_delay));
    void'($value$plusargs("failing_delay=%d", failing_delay));
    void'($value$plusargs("rounds=%d", rounds));
    void'($value$plusargs("inj_rotate=%d", inj_rotate));
    void'($value$plusargs("scrub=%d", scrub_interval));
    void'($value$plusargs("snp_timeout=%d", snp_timeout));
    void'($value$plusargs("fail_at=%d", fail_at_pct));
    void'($value$plusargs("min_inj=%d", min_inj_window));
    if (active_agents > NumAgents) active_agents = NumAgents;
  endfunction

endclass

// Line pool of a random test, or a stream of new lines.
class wf_tb_lines;

  line_addr_t  pool     [$];
  int unsigned sets     [$];
  longint      next_tag;
  slice_id_t   slice;
  int unsigned hot;
  int unsigned hot_pct;
  int unsigned fill_left;
  int unsigned fill_set;

  function new(slice_id_t slice);
    this.slice = slice;
    next_tag   = 1;
    hot        = 0;
    hot_pct    = 0;
    fill_left  = 0;
    fill_set   = 0;
  endfunction

  function line_addr_t make(longint tag, int unsigned set);
    local_addr_t local_addr;
    local_addr = {tag[TagW-1:0], set_t'(set)};
    return local_line(local_addr, slice);
  endfunction

  function void build(wf_tb_rand rng, int unsigned num_lines, int unsigned num_sets);
    int unsigned set;
    pool.delete();
    sets.delete();
    while (sets.size() < num_sets) begin
      int unsigned candidate;
      bit          dup;
      candidate = rng.below(SfSets);
      dup = 0;
      foreach (sets[k]) if (sets[k] == candidate) dup = 1;
      if (!dup) sets.push_back(candidate);
    end
    while (pool.size() < num_lines) begin
      line_addr_t line;
      bit         dup;
      set  = num_sets != 0 ? sets[rng.below(num_sets)] : rng.below(SfSets);
      line = make(longint'(rng.below(1 << 20)) + 1, set);
      dup  = 0;
      foreach (pool[i]) if (pool[i] == line) dup = 1;
      if (!dup) pool.push_back(line);
    end
  endfunction

  function line_addr_t pick(wf_tb_rand rng);
    if (hot != 0 && rng.chance(hot_pct)) return pool[rng.below(hot)];
    return pool[rng.below(pool.size())];
  endfunction

  // Fill lines go round the sets in order, so every set gets its share before the random ones.
  function line_addr_t fresh(wf_tb_rand rng);
    int unsigned set;
    if (fill_left != 0) begin
      fill_left--;
      set = sets.size() != 0 ? sets[fill_set % sets.size()] : fill_set % SfSets;
      fill_set++;
      next_tag++;
      return make(next_tag, set);
    end
    set = sets.size() != 0 ? sets[rng.below(sets.size())] : rng.below(SfSets);
    next_tag++;
    return make(next_tag, set);
  endfunction

endclass
