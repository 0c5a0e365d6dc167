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

  // MEMORY
  int unsigned mem_latency       = 80;
  int unsigned b_latency         = 10;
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

  // AGENTS
  int unsigned ack_delay         = 0;  // extra cycles before every COMP_ACK
  bit          dbg_check         = 0;  // read the filter through the debug window at the end

  // ERROR INJECTION DURING A THROUGHPUT RUN
  int unsigned inj_period        = 0;  // cycles between injections, 0 for a clean run
  int unsigned min_err_pct       = 90;  // throughput with errors as a share of the clean run
  bit          inj_check_period  = 0;  // expect one injection per PERIOD cycles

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
    void'($value$plusargs("mem_latency=%d", mem_latency));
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
    if (active_agents > NumAgents) active_agents = NumAgents;
  endfunction

endclass

// Line pool of a random test, or a stream of new lines.
class wf_tb_lines;

  line_addr_t  pool     [$];
  int unsigned sets     [$];
  longint      next_tag;
  slice_id_t   slice;

  function new(slice_id_t slice);
    this.slice = slice;
    next_tag   = 1;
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
    if (num_sets != 0) for (int s = 0; s < num_sets; s++) sets.push_back(rng.below(SfSets));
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
    return pool[rng.below(pool.size())];
  endfunction

  function line_addr_t fresh(wf_tb_rand rng);
    int unsigned set;
    set = sets.size() != 0 ? sets[rng.below(sets.size())] : rng.below(SfSets);
    next_tag++;
    return make(next_tag, set);
  endfunction

endclass
