// RANDOM AND THROUGHPUT RUNS OF THE DIRECTED LIST
function bit wf_tb_env::build_traffic(string test);
  case (test)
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
    default: return 0;
  endcase
  return 1;
endfunction

function void wf_tb_env::random_cmd(random_step_e step, int value = 0, int agent = 0);
  script.push_back('{kind: CMD_RANDOM, agent: agent, op: int'(step), line: '0, line2: '0,
                   value: 1, addr: '0, data: 32'(value), mask: '0, strb: '1, err: 0});
endfunction

function logic [31:0] wf_tb_env::inj_ctrl_value(int slot, int unsigned period);
  return (32'(period) << InjPeriodShift) | InjRepeat | InjArm |
      (InjDoubles[slot] ? InjDouble : 32'd0) | 32'(InjWords[slot]);
endfunction

function bit wf_tb_env::build_random(string test);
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
      word_rng = new(cfg.seed ^ 64'h57F0_AD5E_ED00_0003);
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
function bit wf_tb_env::random_step(cmd_t c);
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
function bit wf_tb_env::step_traffic(int unsigned target);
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
function void wf_tb_env::fail_poll();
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

function bit wf_tb_env::step_fail_wait();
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

function bit wf_tb_env::step_fail_report();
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
function void wf_tb_env::check_fail_reads();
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
  if (errors != 0 && count != 0 && (!location[28] || int'(source[5:0]) != fail_agent))
    tb_error(now, $sformatf(
             "REQ capture location %h source %h, expected a request from failed agent %0d",
             location,
             source,
             fail_agent
             ));
endfunction

// DEBUG-WINDOW WALK OVER THE SETS OF THE LINE POOL
// Every way is read with its lost-line count, the model takes the damage it shows, and checks
// that every copy is covered by an entry, an UNKNOWN way or the set's broadcast mode.
function bit wf_tb_env::step_walk(int final_walk);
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
function bit wf_tb_env::step_scrub_end();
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
function bit wf_tb_env::step_touch();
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

function bit wf_tb_env::step_dmg_report();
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
function bit wf_tb_env::step_fill();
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
// PERIOD filter writes, and the word of the next one is drawn after every injection. WORD is
// taken when the unit raises a request, PERIOD writes after the last injection, so the poll every
// 64 cycles changes it in time.
function bit wf_tb_env::step_window(int unsigned length, bit with_errors);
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
      foreach (window_words[k]) window_words[k] = 0;
      inj_word = with_errors ? draw_word() : 1;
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
            window_words[inj_word] += apb.results[int'(RegInjCount)] - inj_seen;
            inj_seen = apb.results[int'(RegInjCount)];
            inj_word = draw_word();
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
      if (with_errors) begin
        apb.write(RegInjCtrl, 0);
        window_words[inj_word] += window_end_regs[0] - inj_seen;
      end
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

function bit wf_tb_env::step_tput_report(bit with_errors);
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
  notes.push_back($sformatf(
                  "filter bits per set with check bits: tag words %0d (%0.1f%%), state words %0d (%0.1f%%), parity word %0d (%0.1f%%)",
                  WordBits[0],
                  100.0 * WordBits[0] / (WordBits[0] + WordBits[1] + WordBits[2]),
                  WordBits[1],
                  100.0 * WordBits[1] / (WordBits[0] + WordBits[1] + WordBits[2]),
                  WordBits[2],
                  100.0 * WordBits[2] / (WordBits[0] + WordBits[1] + WordBits[2])
                  ));
  notes.push_back($sformatf(
                  "injections in the window with errors: %0d tag words, %0d state words, %0d parity words; %0d uncorrectable errors, %0d recoveries",
                  window_words[0],
                  window_words[1],
                  window_words[2],
                  window_ue[1],
                  window_recoveries[1]
                  ));
  if (window_words[0] + window_words[1] + window_words[2] != window_injections[1])
    tb_error(now, $sformatf(
             "%0d injections counted by word, INJ_COUNT shows %0d",
             window_words[0] + window_words[1] + window_words[2],
             window_injections[1]
             ));
  if (window_recoveries[1] == 0)
    tb_error(now, "no recovery ran in the window with errors, so the damaged words cost nothing");
  if (tput_rates[1] * 100.0 < clean * real'(cfg.min_err_pct))
    tb_error(now, $sformatf(
             "throughput with errors %0.3f is below %0d%% of the clean %0.3f",
             tput_rates[1],
             cfg.min_err_pct,
             clean
             ));
  return 1;
endfunction

// Word of the next injection: 0 tag, 1 state, 2 parity, weighted by their bits.
function int unsigned wf_tb_env::draw_word();
  int unsigned pick;
  pick = word_rng.below(WordBits[0] + WordBits[1] + WordBits[2]);
  if (pick < WordBits[0]) return 0;
  if (pick < WordBits[0] + WordBits[1]) return 1;
  return 2;
endfunction
