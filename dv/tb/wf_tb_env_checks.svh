// DEBUG WINDOW WALK
// Reads every way of every set that the model has a line in, and hands each set to the model.
function bit wf_tb_env::dbg_step(bit sync);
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
function void wf_tb_env::check(bit ok, string what);
  if (!ok) begin
    tb_error(now, what);
    return;
  end
  checks_passed++;
  notes.push_back({"ok: ", what});
endfunction

function int wf_tb_env::query_count(query_mode_e mode, line_addr_t line);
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
function bit wf_tb_env::scan_step(int set);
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

function int wf_tb_env::scan_lost_ways();
  int n;
  n = 0;
  for (int w = 0; w < SfWays; w++) if (scan_tag[w][28] && scan_tag[w][29]) n++;
  return n;
endfunction

function int wf_tb_env::scan_unknown_ways();
  int n;
  n = 0;
  for (int w = 0; w < SfWays; w++)
  if (scan_tag[w][28] && !scan_tag[w][29] && scan_state[w][1:0] == 2'd3) n++;
  return n;
endfunction

function int wf_tb_env::scan_way_of(line_addr_t line);
  for (int w = 0; w < SfWays; w++)
  if (scan_tag[w][28] && !scan_tag[w][29] && scan_tag[w][TagW-1:0] == local_tag(line_local(line)))
    return w;
  return -1;
endfunction

function void wf_tb_env::scan_note(int set);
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

function void wf_tb_env::scan_check(cmd_t c);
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

// Writes of one line in issue order, each also kept as a note
function void wf_tb_env::line_writes(line_addr_t line, ref wf_tb_memory::write_rec_t w[$]);
  foreach (mem.write_log[i]) if (mem.write_log[i].line == line) w.push_back(mem.write_log[i]);
  foreach (w[i])
  notes.push_back($sformatf(
                  "write %0d of line %h: AW cycle %0d, B cycle %0d, error %0d, poison %0d",
                  i,
                  line,
                  w[i].aw_cycle,
                  w[i].b_cycle,
                  w[i].error,
                  w[i].poison
                  ));
endfunction

// The first write of the line fails, its poisoned rewrite follows, and the next write is
// issued only after the rewrite's B response.
function void wf_tb_env::write_order_check(line_addr_t line);
  wf_tb_memory::write_rec_t w[$];
  line_writes(line, w);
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

// The first errors writes of the line fail. Each failure is followed by a poisoned rewrite,
// issued after the B of the write before, and the last write is answered OKAY.
function void wf_tb_env::rewrite_check(line_addr_t line, int errors);
  wf_tb_memory::write_rec_t w[$];
  line_writes(line, w);
  if (w.size() != errors + 1) begin
    tb_error(now, $sformatf(
             "line %h written %0d times after %0d write errors, expected %0d",
             line,
             w.size(),
             errors,
             errors + 1
             ));
    return;
  end
  check(!w[0].poison, $sformatf("first write of line %h without poison", line));
  for (int k = 1; k <= errors; k++) begin
    check(w[k-1].error && w[k].poison, $sformatf(
          "write %0d of line %h failed and write %0d is poisoned", k - 1, line, k));
    check(w[k-1].b_cycle >= 0 && w[k].aw_cycle > w[k-1].b_cycle, $sformatf(
          "write %0d of line %h issued at cycle %0d, after the B of write %0d at cycle %0d",
          k,
          line,
          w[k].aw_cycle,
          k - 1,
          w[k-1].b_cycle
          ));
  end
  check(!w[errors].error && w[errors].b_cycle >= 0, $sformatf(
        "last write of line %h answered OKAY", line));

  // The read of the line is the test's last request, and it must meet the failed write.
  check(mon.last_req >= 0 && mon.last_req < w[0].b_cycle, $sformatf(
        "last request reached the home at cycle %0d, before the first B of line %h at cycle %0d",
        mon.last_req,
        line,
        w[0].b_cycle
        ));
endfunction

// Repeat mode counts filter row writes. Every request looks its set up once and writes it,
// and a recovery adds at most two writes (the rebuild and the replay), so the injections
// applied while armed lie between reqs / PERIOD and (reqs + 2 * queries) / PERIOD, widened
// by two for the partial periods at either end and the rewrite of INJ_CTRL halfway.
function void wf_tb_env::inj_period_check();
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

function void wf_tb_env::check_regs();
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

function void wf_tb_env::check_latency(string what, longint at);
  longint cycles;
  cycles = at - mon.last_req;
  if (at < 0) begin
    tb_error(now, $sformatf("latency %s: no output seen", what));
    return;
  end
  notes.push_back($sformatf("latency %s %0d cycles", what, cycles));
  if (cycles > 6) tb_error(now, $sformatf("latency %s is %0d cycles, more than 6", what, cycles));
endfunction

function void wf_tb_env::report_throughput(bit with_errors = 0);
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

// WRITE ORDER
// Two writebacks whose data came whole on DAT in are written in the order of their last beats
// at the port. A write is matched to its completion by line and data. The poisoned write of an
// expired writeback wait or of a BINV owner that timed out holds data made by the home, and so
// does the poisoned rewrite after a B error, so these writes have no completion cycle at the
// ports and are left out.
function void wf_tb_env::order_reset();
  order_putx.delete();
  order_line.delete();
  order_beats.delete();
  order_token.delete();
  order_poison.delete();
  order_done.delete();
  order_rewrite.delete();
  order_logged = 0;
  order_latest = -1;
  order_latest_line = '0;
  order_latest_aw = -1;
endfunction

function void wf_tb_env::order_watch(const ref dut_out_t o);
  int key;
  int src;

  // line of every writeback the home waits for
  if (drv.req_valid && drv.req.op == REQ_PUTX)
    order_putx[(int'(drv.req.src) << 8) | int'(drv.req.txn)] = drv.req.addr;
  if (o.rsp_out_valid && o.rsp_out.op == RSPO_WB_GO) begin
    key = (int'(o.rsp_out.dest) << 16) | int'(o.rsp_out.htag);
    order_beats.delete(key);
    if (order_putx.exists((int'(o.rsp_out.dest) << 8) | int'(o.rsp_out.txn)))
      order_line[key] = order_putx[(int'(o.rsp_out.dest) << 8) | int'(o.rsp_out.txn)];
    else order_line.delete(key);
  end
  if (o.snp_valid && o.snp.op == SNP_BINV)
    for (int a = 0; a < NumAgents; a++)
    if (o.snp.dest[a]) begin
      key = (a << 16) | int'(o.snp.htag);
      order_beats.delete(key);
      order_line[key] = o.snp.addr;
    end

  // dirty data complete on DAT in, without the late beats of an agent that stopped answering
  src = int'(drv.dat_in.src);
  if (drv.dat_in_valid && drv.dat_in.data_valid && !fabric.dat_forged && !agents[src].dead) begin
    key = (src << 16) | int'(drv.dat_in.htag);
    if (order_line.exists(key)) begin
      if (!order_beats.exists(key)) begin
        order_beats[key]  = 2'b00;
        order_poison[key] = 1'b0;
      end
      if (!drv.dat_in.beat) order_token[key] = drv.dat_in.data[63:0];
      order_beats[key][drv.dat_in.beat] = 1'b1;
      order_poison[key] |= drv.dat_in.poison;
      if (order_beats[key] == 2'b11) begin
        order_done.push_back('{line: order_line[key], token: order_token[key],
                               poison: order_poison[key], cycle: now});
        order_beats.delete(key);
      end
    end
  end

  // writes in AW order
  while (order_logged < mem.write_log.size()) begin
    wf_tb_memory::write_rec_t w;
    bit     rewrite;
    int     match;
    longint done;
    w = mem.write_log[order_logged];
    order_logged++;
    rewrite = order_rewrite.exists(w.line);
    if (w.error) order_rewrite[w.line] = 1;
    else order_rewrite.delete(w.line);
    match = -1;
    if (!rewrite)
      foreach (order_done[k])
      if (match < 0 && order_done[k].line == w.line && order_done[k].token == w.token &&
          order_done[k].poison == w.poison)
        match = k;
    if (match < 0) begin
      order_left_out++;
      continue;
    end
    done = order_done[match].cycle;
    order_done.delete(match);
    order_pairs++;
    if (done < order_latest) begin
      tb_error(now, $sformatf(
               "line %h written at cycle %0d, its last beat in at cycle %0d, after line %h written at cycle %0d, its last beat in at cycle %0d",
               w.line,
               w.aw_cycle,
               done,
               order_latest_line,
               order_latest_aw,
               order_latest
               ));
    end else begin
      order_latest      = done;
      order_latest_line = w.line;
      order_latest_aw   = w.aw_cycle;
    end
  end
endfunction
