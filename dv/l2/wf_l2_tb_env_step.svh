  // FLITS DRIVEN THIS CYCLE
  wf_l2_tb_txn snp_drv_t;
  wf_l2_tb_txn rsp_drv_t;
  wf_l2_tb_txn dat_drv_t;
  longint      dat_credit_rtn[$];

  // CYCLE
  // Outputs were sampled before this edge, and drv holds the inputs the L2 takes at it.
  function void step(dut_out_t o, bit rst_n);
    now++;
    if (!rst_n) begin
      if (phase != PH_RESET) system_reset();
      // a two-state simulator shows the outputs reset only from the first rising edge
      if (now > 2) check_quiet(o, "in reset");
      return;
    end
    reset_cycles++;
    if (!init_seen) begin
      if (o.snp_crd_rtn || o.core_req_ready) begin
        init_seen = 1;
        phase = PH_RUN;
        release_cycle = now;
        note($sformatf("L2 out of its initialization %0d cycles after reset", reset_cycles));
        if (reset_cycles < L2RowsPerBank)
          error($sformatf("the L2 left initialization %0d cycles after reset, before its %0d-cycle tag sweep",
                          reset_cycles, L2RowsPerBank));
        if (!early_credits) begin
          owed[0] = read_credits;
          owed[1] = wb_credits;
          owed_dat = dat_out_credits;
        end
      end else begin
        check_quiet(o, "during initialization");
        if (early_credits && reset_cycles == 1) begin
          owed[0] = read_credits;
          owed[1] = wb_credits;
          owed_dat = dat_out_credits;
        end
        if (reset_cycles == 4 * L2RowsPerBank + 100) begin
          error("the L2 returned no SNP credit and kept core_req_ready low long after reset");
          phase = PH_DONE;
        end
      end
    end

    irq_seen = o.irq === 1'b1;
    observe_core(o);
    if (o.req_valid) observe_req(o.req);
    if (o.snp_crd_rtn) begin
      snp_credits++;
      snp_crd_count++;
      if (snp_crd_count > SnpQueueDepth && snp_credits > SnpQueueDepth)
        error($sformatf("the L2 returned more than %0d SNP credits", SnpQueueDepth));
    end
    if (o.rsp_out_valid) observe_rsp(o.rsp_out, o.rsp_out_slice);
    if (o.dat_out_valid) observe_dat(o.dat_out, o.dat_out_slice);
    for (int c = 0; c < NumReqClasses; c++) if (drv.req_crd[c]) l2_credits[c]++;
    if (drv.dat_out_crd) l2_dat_credits++;
    delivered();

    run_events();
    run_home();
    if (phase == PH_RUN) other_activity();
    if (phase == PH_RUN || core_early) drive_core();
    drive_fabric();
    watchdogs();
    cover_cycle(o);
  endfunction

  function void check_quiet(dut_out_t o, string when);
    if (o.core_req_ready === 1'b1) error($sformatf("core_req_ready high %s", when));
    if (o.req_valid === 1'b1) error($sformatf("REQ valid %s", when));
    if (o.rsp_out_valid === 1'b1) error($sformatf("RSP out valid %s", when));
    if (o.dat_out_valid === 1'b1) error($sformatf("DAT out valid %s", when));
    if (o.core_rsp_valid === 1'b1) error($sformatf("core response valid %s", when));
    if (o.snp_crd_rtn === 1'b1 && when == "in reset") error("SNP credit returned in reset");
  endfunction

  // CORE PORT
  function void observe_core(dut_out_t o);
    if (drv.core_req_valid && o.core_req_ready === 1'b1) begin
      int id;
      line_addr_t line;
      longint key;
      id = int'(drv.core_req.id);
      line = half_line(drv.core_req.addr);
      key = longint'(line);
      core_busy[id] = 1;
      core_since[id] = now;
      core_ops[id] = drv.core_req.op;
      core_lines[id] = line;
      core_outstanding++;
      drv.core_req_valid = 0;
      last_core_in_set[set_of(line)] = now;
      foreach (shadow[k])
      if (line_set(line_addr_t'(k)) == line_set(line) && k != key && !l2_out_op.exists(k))
        may_drop[k] = 1;
      if (drv.core_req.op == CORE_STORE) begin
        last_store_at[key] = now;
        if (!l2_out_op.exists(key)) may_store[key] = 1;
      end
      if (core_outstanding == NumCoreReq) count("core_full");
    end
    if (o.core_rsp_valid === 1'b1) begin
      int id;
      id = int'(o.core_rsp.id);
      if (!core_busy[id]) begin
        error($sformatf("core response for id %0d, which has no request outstanding", id));
      end else begin
        if (l2m_core_response(now, id, int'(o.core_rsp.error), o.core_rsp.data[63:0],
                              o.core_rsp.data[127:64], o.core_rsp.data[191:128],
                              o.core_rsp.data[255:192]) != 0)
          error($sformatf("core response for id %0d (%s, line %h) is wrong", id,
                          core_ops[id].name(), core_lines[id]));
        if (o.core_rsp.error) core_errors++;
        core_busy[id] = 0;
        core_outstanding--;
        core_done++;
      end
    end
  endfunction

  function void core_push(core_op_e op, line_addr_t line, bit half = 0, strobe_t strobe = '1);
    core_op_t c;
    c.op = op;
    c.addr = {line, half};
    c.strobe = strobe;
    core_q.push_back(c);
  endfunction

  function strobe_t random_strobe();
    strobe_t s;
    case (rnd(4))
      0: s = '1;
      1: begin
        s = '0;
        s[rnd(StrobeW)] = 1'b1;
      end
      default: s = strobe_t'({$urandom, $urandom});
    endcase
    if (s == '0) s[0] = 1'b1;
    return s;
  endfunction

  function void drive_core();
    core_op_t c;
    int id;
    int free_ids[$];
    if (drv.core_req_valid) return;
    if (core_q.size() > 0) begin
      c = core_q[0];
    end else if (rand_ops > 0 && pool.size() > 0 && chance(core_rate)) begin
      c.op = chance(store_pct) ? CORE_STORE : CORE_LOAD;
      c.addr = {pick_line(), rnd(2) == 1};
      c.strobe = random_strobe();
    end else begin
      return;
    end
    foreach (core_busy[i]) if (!core_busy[i]) free_ids.push_back(i);
    if (free_ids.size() == 0) return;
    id = free_ids[rnd(free_ids.size())];
    if (core_q.size() > 0) void'(core_q.pop_front());
    else rand_ops--;
    l2m_core_accept(now, id, int'(c.op == CORE_STORE), longint'(c.addr), int'(c.strobe));
    drv.core_req_valid = 1;
    drv.core_req.id = core_id_t'(id);
    drv.core_req.op = c.op;
    drv.core_req.addr = c.addr;
    drv.core_req.strobe = (c.op == CORE_STORE) ? c.strobe : '0;
    for (int w = 0; w < 4; w++)
      drv.core_req.data[64*w+:64] = (c.op == CORE_STORE) ? l2m_store_word(id, w) : 64'h0;
    core_issued++;
  endfunction

  // REQ FROM THE L2
  function void observe_req(req_flit_t f);
    int cls;
    longint key;
    byte set;
    byte allowed;
    wf_l2_tb_txn t;
    ev_t e;
    mshr_txn_t mt;
    wb_txn_t wt;
    if ($isunknown(f)) error("REQ flit with unknown bits");
    key = longint'(f.addr);
    cls = (f.op == REQ_PUTX) ? 1 : 0;
    if (l2_credits[cls] <= 0) error($sformatf("REQ %s sent without a credit of its class", f.op.name()));
    else l2_credits[cls]--;
    if (f.src != l2_agent) error($sformatf("REQ carries src %0d, not the agent id %0d", f.src, l2_agent));
    if (!(f.op inside {REQ_GETS, REQ_GETX, REQ_UPG, REQ_PUTX})) begin
      error($sformatf("REQ with opcode %0d", f.op));
      return;
    end
    mt = mshr_txn_t'(f.txn);
    wt = wb_txn_t'(f.txn);
    if (f.op == REQ_PUTX && (wt.kind != TXN_WB || wt.zero != '0))
      error($sformatf("PUTX with transaction id %h, not a writeback entry id", f.txn));
    if (f.op != REQ_PUTX && mt.kind != TXN_MSHR)
      error($sformatf("%s with transaction id %h, not an MSHR id", f.op.name(), f.txn));
    if (l2_out_op.exists(key)) begin
      req_op_e out_op;
      out_op = req_op_e'(l2_out_op[key]);
      error($sformatf("%s for line %h while its %s is outstanding", f.op.name(), f.addr,
                      out_op.name()));
      return;
    end
    if (txn_busy.exists(int'(f.txn)))
      error($sformatf("%s reuses transaction id %h while it is outstanding", f.op.name(), f.txn));
    if (failstop_known) error($sformatf("%s sent in fail-stop", f.op.name()));
    if (f.op != REQ_PUTX && held.exists(held_key(f.addr, f.txn)))
      error($sformatf("%s for line %h uses transaction id %h, held back for that line by a poisoned DAT",
                      f.op.name(), f.addr, f.txn));
    else if (f.op != REQ_PUTX && held_count.exists(int'(f.txn)) && held_count[int'(f.txn)] > 0)
      count("held_reuse_other_line");
    set = l2_state(f.addr);
    case (f.op)
      REQ_GETS, REQ_GETX: allowed = StI;
      REQ_UPG: allowed = StS | StO;
      default: allowed = StM | StO | StE;
    endcase
    if ((set & allowed) == 0)
      error($sformatf("%s for line %h, which the L2 holds in %s", f.op.name(), f.addr, stname(set)));
    else l2_narrow(f.addr, set & allowed);
    note($sformatf("L2 %s line %h txn %h (state %s)", f.op.name(), f.addr, f.txn, stname(set)));

    if (f.op == REQ_GETS || f.op == REQ_GETX) begin
      // every S or E line of the set may now be dropped as the victim
      foreach (shadow[k]) if (line_set(line_addr_t'(k)) == line_set(f.addr) && k != key &&
                              !l2_out_op.exists(k)) may_drop[k] = 1;
      last_miss_in_set[set_of(f.addr)] = now;
    end
    if (f.op == REQ_PUTX) begin
      if (last_store_at.exists(key) && now - last_store_at[key] <= 12) count("victim_store");
      if (snoop_at.exists(key) && last_core_in_set.exists(set_of(f.addr)) &&
          snoop_at[key] >= last_core_in_set[set_of(f.addr)] - 4)
        count("victim_snoop");
    end

    t = new_txn(wf_l2_tb_txn::TK_L2, f.op, f.addr, -1);
    t.txn = f.txn;
    t.force_poison = (f.op != REQ_PUTX) && chance(poison_pct);
    t.force_error = (f.op != REQ_PUTX) && !t.force_poison && chance(error_pct);
    t.force_wb_err = (f.op == REQ_PUTX) && chance(wb_err_pct);
    l2_out_op[key] = int'(f.op);
    l2_out_txn[key] = f.txn;
    l2_out_since[key] = now;
    l2_txn_of[key] = t;
    txn_busy[int'(f.txn)] = 1;
    if (f.op == REQ_PUTX) begin
      wb_out++;
      if (wb_out == NumWb) count("wb_full");
      if (wb_out > NumWb) error($sformatf("%0d PUTX outstanding, more than %0d writeback entries", wb_out, NumWb));
    end else begin
      read_out++;
      if (!read_in_set.exists(set_of(f.addr))) read_in_set[set_of(f.addr)] = 0;
      read_in_set[set_of(f.addr)]++;
      if (read_out == NumMshr) count("mshr_full");
      if (read_out > NumMshr) error($sformatf("%0d read requests outstanding, more than %0d MSHRs", read_out, NumMshr));
      if (read_in_set[set_of(f.addr)] == L2Ways) count("set_full");
    end
    e.ready = now + fab_delay();
    e.kind = EV_REQ;
    e.t = t;
    ev_q.push_back(e);
  endfunction

  // RSP OUT FROM THE L2
  function void observe_rsp(rsp_in_flit_t f, slice_id_t slice);
    ev_t e;
    if ($isunknown(f)) error("RSP-out flit with unknown bits");
    if (f.src != l2_agent) error($sformatf("RSP out carries src %0d, not the agent id %0d", f.src, l2_agent));
    if (f.op == RSP_COMP_ACK) begin
      wf_l2_tb_txn t;
      t = null;
      foreach (txns[i])
      if (txns[i].kind == wf_l2_tb_txn::TK_L2 && txns[i].has_htag && txns[i].htag == f.htag &&
          txns[i].completion_sent && !txns[i].done)
        t = txns[i];
      if (t == null || !t.wait_ack) begin
        error($sformatf("COMP_ACK with htag %0d.%0d, which no completion waits for", f.htag.idx,
                        f.htag.epoch));
        return;
      end
      if (t.ack_seen) begin
        error($sformatf("second COMP_ACK for htag %0d.%0d", f.htag.idx, f.htag.epoch));
        return;
      end
      check_slice("COMP_ACK", t.line, slice);
      count("slice_checked_rsp");
      if (ack_check && t.ack_due != 0 && now - t.ack_due > ack_max) ack_max = now - t.ack_due;
      if (ack_check && t.ack_due != 0 && now - t.ack_due > ack_bound)
        error($sformatf("COMP_ACK for line %h left %0d cycles after its completion, more than %0d",
                        t.line, now - t.ack_due, ack_bound));
      if (t.pieces_left > 0)
        error($sformatf("COMP_ACK for line %h before its completion was delivered", t.line));
      t.ack_seen = 1;
      e.ready = now + fab_delay() + ack_delay;
      e.kind = EV_ACK;
      e.t = t;
      ev_q.push_back(e);
      return;
    end
    if (!snoop_of_htag.exists(htag_key(f.htag))) begin
      error($sformatf("snoop answer %s with htag %0d.%0d, which no snoop waits for", f.op.name(),
                      f.htag.idx, f.htag.epoch));
      return;
    end
    begin
      wf_l2_tb_txn t;
      t = snoop_of_htag[htag_key(f.htag)];
      if (!t.snp_sent) begin
        error($sformatf("snoop answer %s before its snoop was delivered", f.op.name()));
        return;
      end
      if (t.no_answer)
        error($sformatf("the L2 answered %s to a snoop that it must drop", f.op.name()));
      snoop_of_htag.delete(htag_key(f.htag));
      check_slice($sformatf("%s answer", f.op.name()), t.line, slice);
      count("slice_checked_rsp");
      foreach (txns[i])
      if (txns[i].kind == wf_l2_tb_txn::TK_L2 && txns[i].ack_due != 0 && !txns[i].ack_seen) begin
        count("ack_behind_answers");
        break;
      end
      if (f.op == RSP_BINV_DATA && t.home_ready == 0) t.home_ready = now + turn_allow;
      check_answer(t, f.op);
      t.answer = f.op;
      t.answered_at = now;
      e.ready = now + fab_delay();
      e.kind = EV_ANSWER;
      e.t = t;
      ev_q.push_back(e);
    end
  endfunction

  // The answer must fit a state the L2 can be in, and leaves it in the table's next state.
  function void check_answer(wf_l2_tb_txn t, rsp_in_op_e op);
    byte prior;
    byte ok;
    byte after;
    bit data;
    string name;
    int ei;
    prior = l2_state(t.line);
    ok = 0;
    after = StI;
    data = 0;
    case (t.snp_op)
      SNP_FWD_S: begin
        name = "fwd_s";
        if (op == RSP_FWDED) begin
          ok = prior & (StM | StO | StE);
          after = ((ok & (StM | StO)) ? StO : 8'h0) | ((ok & StE) ? StS : 8'h0);
          data = 1;
        end else if (op == RSP_NODATA) begin
          ok = prior & (StS | StI);
          after = ok;
        end
      end
      SNP_FWD_X: begin
        name = "fwd_x";
        if (op == RSP_FWDED) begin
          ok = prior & (StM | StO | StE);
          data = 1;
        end else if (op == RSP_NODATA) ok = prior & (StS | StI);
      end
      SNP_INV: begin
        name = "inv";
        if (op == RSP_ACK) ok = prior & (StO | StS | StI);
      end
      SNP_BINV: begin
        name = "binv";
        if (op == RSP_BINV_DATA) begin
          ok = prior & (StM | StO);
          data = 1;
        end else if (op == RSP_ACK) ok = prior & (StE | StS | StI);
      end
      default: begin
        name = "query";
        case (op)
          RSP_QRY_I: ok = prior & StI;
          RSP_QRY_S: ok = prior & StS;
          RSP_QRY_E: ok = prior & StE;
          RSP_QRY_O: ok = prior & StO;
          RSP_QRY_M: ok = prior & StM;
          default: ok = 0;
        endcase
        after = ok;
      end
    endcase
    if (ok == 0) begin
      error($sformatf("the L2 answered %s to %s for line %h, which it holds in %s", op.name(),
                      t.snp_op.name(), t.line, stname(prior)));
      ok = prior;
    end
    if (ok inside {StM, StO, StE, StS, StI} && !(t.snp_op == SNP_INV && (ok & (StM | StE))))
      count($sformatf("tbl_%s_%s", name, stname(ok)));
    if (l2_out_op.exists(longint'(t.line))) begin
      if (l2_out_op[longint'(t.line)] == int'(REQ_UPG) && after == StI && t.snp_op != SNP_QUERY) begin
        wf_l2_tb_txn u;
        u = l2_txn_of[longint'(t.line)];
        u.lost_line = 1;
        case (t.snp_op)
          SNP_INV: count("upg_lost_inv");
          SNP_FWD_X: count("upg_lost_fwd_x");
          default: count("upg_lost_binv");
        endcase
      end
      if (l2_out_op[longint'(t.line)] == int'(REQ_PUTX)) l2_txn_of[longint'(t.line)].crossed = 1;
    end
    l2_narrow(t.line, (after == 0) ? StI : after);

    ei = -1;
    foreach (expects[i]) if (expects[i].t == t) ei = i;
    // beats that are not all in yet hold the transaction
    if (data) begin
      if (ei >= 0) t.wait_l2_data = 1;
    end else if (ei >= 0) begin
      if (expects[ei].beats > 0)
        error($sformatf("the L2 sent data with its %s answer to %s", op.name(), t.snp_op.name()));
      expects.delete(ei);
    end
  endfunction

  // DAT OUT FROM THE L2
  function void check_slice(string what, line_addr_t line, slice_id_t slice);
    if (slice !== line_slice(line))
      error($sformatf("%s for line %h names home slice %0d, the line's slice is %0d", what, line,
                      slice, line_slice(line)));
  endfunction

  // A forwarded beat leaves while a home beat is ready: one turn of the forward class.
  function void forward_turn();
    bit waited;
    waited = 0;
    foreach (expects[i]) begin
      wf_l2_tb_txn t;
      t = expects[i].t;
      if (expects[i].fwd || t.home_ready == 0 || now < t.home_ready) continue;
      waited = 1;
      if (expects[i].beats == 0) t.fwd_waited++;
      else t.fwd_between++;
    end
    if (waited) count("home_beat_turn");
  endfunction

  function void check_turns(int ei, logic beat);
    wf_l2_tb_txn t;
    int n;
    t = expects[ei].t;
    if (!turn_check || t.home_ready == 0) return;
    n = (beat == 1'b0) ? t.fwd_waited : t.fwd_between;
    if (n > turn_max) turn_max = n;
    if (n > turn_bound)
      error($sformatf("home beat %0d of line %h left after %0d forwarded beats, at most %0d by the turns",
                      beat, expects[ei].line, n, turn_bound));
  endfunction

  function void observe_dat(l2_dat_out_t d, slice_id_t slice);
    int ei;
    if ($isunknown(d)) error("DAT-out beat with unknown bits");
    if (d.kind == DAT_HOME && d.body[L2DatOutBodyW-1:$bits(dat_in_flit_t)] !== '0)
      error("home beat with its zero bits not driven to 0");
    if (l2_dat_credits <= 0) error("DAT out beat without a credit");
    else l2_dat_credits--;
    dat_credit_rtn.push_back(now + fab_delay());
    ei = -1;
    if (d.kind == DAT_FWD) begin
      fwd_dat_flit_t f;
      f = fwd_dat_flit_t'(d.body[FwdDatW-1:0]);
      if (f.src != l2_agent) error($sformatf("forwarded beat carries src %0d", f.src));
      foreach (expects[i])
      if (ei < 0 && expects[i].fwd && expects[i].dest == int'(f.dest) && expects[i].txn == f.txn &&
          expects[i].line == f.addr)
        ei = i;
      if (ei < 0) begin
        error($sformatf("forwarded beat to agent %0d txn %h line %h that no snoop asked for",
                        f.dest, f.txn, f.addr));
        return;
      end
      if (f.grant != expects[ei].grant)
        error($sformatf("forwarded beat with grant %s, the snoop asks for %s", f.grant.name(),
                        expects[ei].grant.name()));
      if (irq_seen && failstop) count("failstop_fwd");
      forward_turn();
      take_beat(ei, f.beat, f.poison, 1'b1, f.data);
    end else begin
      dat_in_flit_t f;
      f = dat_in_flit_t'(d.body[$bits(dat_in_flit_t)-1:0]);
      if (f.src != l2_agent) error($sformatf("home beat carries src %0d", f.src));
      foreach (expects[i])
      if (ei < 0 && !expects[i].fwd && expects[i].htag == f.htag) ei = i;
      if (ei < 0) begin
        error($sformatf("home beat with htag %0d.%0d that no snoop or WB_GO asked for",
                        f.htag.idx, f.htag.epoch));
        return;
      end
      if (expects[ei].t.kind == wf_l2_tb_txn::TK_L2 && expects[ei].t.pieces_left > 0)
        error($sformatf("writeback beat of line %h prior its WB_GO", expects[ei].line));
      if (!expects[ei].data_valid_any && !f.data_valid)
        error("BINV data beat with data_valid 0");
      if (expects[ei].t.kind == wf_l2_tb_txn::TK_L2)
        foreach (expects[i])
        if (i != ei && !expects[i].fwd && expects[i].beats == 1 &&
            expects[i].t.kind == wf_l2_tb_txn::TK_L2)
          error($sformatf("writeback beat of line %h between the two beats of line %h",
                          expects[ei].line, expects[i].line));
      check_slice("home beat", expects[ei].line, slice);
      count("slice_checked_dat");
      check_turns(ei, f.beat);
      take_beat(ei, f.beat, f.poison, f.data_valid, f.data);
    end
  endfunction

  function void take_beat(int ei, logic beat, logic poison, logic data_valid, data_t data);
    expect_t e;
    e = expects[ei];
    if (must_poison.exists(longint'(e.line) * 2 + longint'(beat))) begin
      if (poison !== 1'b1)
        error($sformatf("%s beat %0d of line %h left without poison over an uncorrectable word",
                        e.fwd ? "forwarded" : "home", beat, e.line));
      else count(e.fwd ? "ue_store_fwd_poison" : "ue_store_wb_poison");
    end
    if (beat != e.beats[0])
      error($sformatf("beat %0d of line %h arrived as beat %0d", beat, e.line, e.beats));
    if (e.beats == 1 && e.data_valid != data_valid)
      error("the two beats of a line disagree on data_valid");
    for (int w = 0; w < 4; w++) e.t.fwd_words[4*e.beats+w] = data[64*w+:64];
    e.poison |= poison;
    e.data_valid = data_valid;
    e.beats++;
    expects[ei] = e;
    if (e.beats < 2) return;
    for (int w = 0; w < 8; w++) l2m_stage_word(w, e.t.fwd_words[w]);
    void'(l2m_l2_data(now, longint'(e.line), int'(e.poison), int'(!e.data_valid)));
    if (e.fwd) begin
      int o;
      o = other_index(e.dest);
      if (o >= 0) l2m_copy_from_latest(longint'(e.line), o);
    end else if (e.data_valid) begin
      l2m_mem_write_latest(longint'(e.line));
    end
    e.t.l2_data_in = 1;
    e.t.wait_l2_data = 0;
    expects.delete(ei);
  endfunction

  // DELIVERY
  // The flits in drv are taken by the L2 at this edge.
  function void delivered();
    if (drv.snp_valid && snp_drv_t != null) begin
      wf_l2_tb_txn t;
      longint key;
      t = snp_drv_t;
      key = longint'(t.line);
      t.snp_sent = 1;
      t.snp_at = now;
      snoop_at[key] = now;
      if (t.snp_op inside {SNP_FWD_S, SNP_FWD_X}) begin
        expect_t e;
        e = '{t: t, line: t.line, fwd: 1, dest: t.agent, txn: t.txn,
              grant: (t.snp_op == SNP_FWD_S) ? GRANT_S : GRANT_M, htag: t.htag,
              data_valid_any: 0, beats: 0, poison: 0, data_valid: 0};
        expects.push_back(e);
      end else if (t.snp_op == SNP_BINV) begin
        expect_t e;
        e = '{t: t, line: t.line, fwd: 0, dest: 0, txn: '0, grant: GRANT_I, htag: t.htag,
              data_valid_any: 0, beats: 0, poison: 0, data_valid: 0};
        expects.push_back(e);
      end
      if (l2_out_op.exists(key) && l2_out_op[key] == int'(REQ_PUTX)) begin
        case (t.snp_op)
          SNP_FWD_S: count("putx_fwd_s");
          SNP_FWD_X: count("putx_fwd_x");
          SNP_INV: count("putx_inv");
          SNP_BINV: count("putx_binv");
          default: count("putx_query");
        endcase
      end
      if (t.snp_op == SNP_FWD_X)
        foreach (core_busy[i])
        if (core_busy[i] && core_ops[i] == CORE_STORE && core_lines[i] == t.line) begin
          count("store_race");
          break;
        end
      note($sformatf("SNP %s line %h delivered", t.snp_op.name(), t.line));
    end
    if (drv.rsp_in_valid && rsp_drv_t != null) begin
      wf_l2_tb_txn t;
      t = rsp_drv_t;
      if (drv.rsp_in.op == RSPO_COMP) begin
        if (t.fwd_beats_driven == 0) count("comp_before_fwd");
        else count("fwd_before_comp");
      end
      if (drv.rsp_in.op == RSPO_WB_GO && t.crossed) count("wb_go_after_cross");
      if (drv.rsp_in.op == RSPO_WB_STALE && t.crossed) count("wb_stale_after_cross");
      if (drv.rsp_in.op == RSPO_WB_ERR) enter_failstop();
      if (drv.rsp_in.op == RSPO_WB_GO) t.home_ready = now + turn_allow;
      t.pieces_left--;
      if (t.pieces_left == 0 && t.op != REQ_PUTX && t.wait_ack) t.ack_due = now;
      if (t.pieces_left == 0) l2_completed(t, 0);
    end
    if (drv.dat_in_valid && dat_drv_t != null) begin
      wf_l2_tb_txn t;
      t = dat_drv_t;
      if (drv.dat_in.kind == DAT_FWD) t.fwd_beats_driven++;
      t.pieces_left--;
      if (t.pieces_left == 0 && t.wait_ack) t.ack_due = now;
      if (t.pieces_left == 0) l2_completed(t, t.force_error);
      // a DAT with error holds no pair
      if (drv.dat_in.kind == DAT_HOME && t.pieces_left == 0 && !t.force_error &&
          (t.force_poison || l2m_mem_poison(longint'(t.line)) != 0))
        hold_pair(t.line, t.txn);
    end
  endfunction

  // EVENTS
  function void run_events();
    for (int i = 0; i < ev_q.size(); i++) begin
      ev_t e;
      e = ev_q[i];
      if (e.ready > now) continue;
      ev_q.delete(i);
      i--;
      case (e.kind)
        EV_REQ: begin
          if (e.t.op == REQ_PUTX) owed[1]++;
          else owed[0]++;
          cross_request(e.t);
          enqueue(e.t);
        end
        EV_ANSWER: e.t.wait_answer = 0;
        EV_ACK: e.t.wait_ack = 0;
        default: ;
      endcase
    end
    while (dat_credit_rtn.size() > 0 && dat_credit_rtn[0] <= now) begin
      void'(dat_credit_rtn.pop_front());
      owed_dat++;
    end
  endfunction

  // Requests of modelled agents and home snoops put ahead of a PUTX or UPG of the L2, so that
  // their snoops meet it at the L2.
  function void cross_request(wf_l2_tb_txn t);
    int o;
    int kind;
    if (t.op == REQ_PUTX && chance(putx_cross_pct)) begin
      kind = rnd(5);
      if (kind == 4) begin
        // an exact sharer's UPG is the only INV an O owner gets
        longint key;
        key = longint'(t.line);
        o = -1;
        if (dir_state.exists(key) && dir_state[key] == DirO && dir_owner[key] == int'(l2_agent))
          for (int i = 0; i < num_others; i++)
          if (dir_sharers[key][others[i]] && other_state(t.line, i) == StS && !other_busy(t.line, i))
            o = i;
        if (o >= 0) void'(other_request(o, REQ_UPG, t.line));
        else kind = rnd(4);
      end
      case (kind)
        0, 1: begin
          o = pick_other(t.line, StI);
          if (o >= 0) void'(other_request(o, (kind == 0) ? REQ_GETS : REQ_GETX, t.line));
        end
        2: home_binv(t.line);
        3: home_query(t.line);
        default: ;
      endcase
    end
    if (t.op == REQ_UPG && chance(upg_cross_pct)) begin
      kind = (upg_cross_kind == 0) ? 1 + rnd(3) : upg_cross_kind;
      o = pick_other(t.line, StI);
      if (kind == 3) begin
        home_binv(t.line);
        if (o >= 0 && chance(50)) void'(other_request(o, REQ_GETX, t.line));
      end else if (o >= 0) begin
        if (other_request(o, REQ_GETX, t.line) && chance(50)) begin
          wf_l2_tb_txn p;
          p = new_txn(wf_l2_tb_txn::TK_OTHER, REQ_PUTX, t.line, o);
          enqueue(p);
        end
      end
    end
  endfunction

  function bit other_busy(line_addr_t line, int o);
    return obusy.exists(okey(line, o)) && obusy[okey(line, o)] > 0;
  endfunction

  // A modelled agent in one of the states, with no request of its own to the line.
  function int pick_other(line_addr_t line, byte states);
    int start;
    start = rnd(num_others);
    for (int i = 0; i < num_others; i++) begin
      int o;
      o = (start + i) % num_others;
      if ((other_state(line, o) & states) && !other_busy(line, o)) return o;
    end
    return -1;
  endfunction

  // HOME
  function void run_home();
    bit seen[longint];
    for (int i = 0; i < txns.size(); i++) begin
      wf_l2_tb_txn t;
      longint key;
      t = txns[i];
      key = longint'(t.line);
      if (t.started) begin
        advance(t);
        if (t.done) begin
          txns.delete(i);
          i--;
        end
        continue;
      end
      if (seen.exists(key)) continue;
      seen[key] = 1;
      if (line_active.exists(key)) continue;
      if (t.kind == wf_l2_tb_txn::TK_L2 && hold_l2_reqs) continue;
      if (t.kind == wf_l2_tb_txn::TK_OTHER && t.op inside {REQ_PUTX, REQ_UPG} &&
          !(other_state(t.line, t.other) inside {StM, StO, StE, StS})) begin
        // the agent lost the line while its request waited, so it asks afresh
        if (t.op == REQ_PUTX) begin
          finish(t);
          txns.delete(i);
          i--;
          continue;
        end
      end
      if (!alloc_htag(t)) continue;
      line_active[key] = t;
      lookup(t);
      advance(t);
    end
  endfunction

  // MODELLED AGENTS AND HOME SNOOPS
  function void other_activity();
    if (pool.size() == 0) return;
    if (other_rate > 0 && rnd(1000) < other_rate && txns.size() < 48) begin
      int o;
      line_addr_t line;
      byte st;
      o = rnd(num_others);
      line = pick_line();
      st = other_state(line, o);
      if (!(obusy.exists(okey(line, o)) && obusy[okey(line, o)] > 0)) begin
        case (st)
          StI: void'(other_request(o, chance(50) ? REQ_GETS : REQ_GETX, line));
          StS: begin
            if (chance(40)) void'(other_request(o, REQ_UPG, line));
            else if (chance(50)) set_other(line, o, StI);
          end
          StE: begin
            if (chance(40)) void'(other_store(o, line));
            else if (chance(30)) set_other(line, o, StI);
            else void'(other_request(o, REQ_PUTX, line));
          end
          StM: begin
            if (chance(60)) void'(other_store(o, line));
            else void'(other_request(o, REQ_PUTX, line));
          end
          default: begin
            if (chance(50)) void'(other_request(o, REQ_UPG, line));
            else void'(other_request(o, REQ_PUTX, line));
          end
        endcase
      end
    end
    if (binv_rate > 0 && rnd(1000) < binv_rate && txns.size() < 48) home_binv(pick_line());
    if (query_rate > 0 && rnd(1000) < query_rate && txns.size() < 48) home_query(pick_line());
  endfunction

  // FABRIC TO THE L2
  function void drive_fabric();
    int pick;
    drv.req_crd = '0;
    drv.dat_out_crd = 0;
    drv.snp_valid = 0;
    drv.rsp_in_valid = 0;
    drv.dat_in_valid = 0;
    snp_drv_t = null;
    rsp_drv_t = null;
    dat_drv_t = null;
    if (phase != PH_RUN && !(early_credits && reset_cycles >= 2)) return;
    if (owed[0] > 0 && !hold_read) begin
      drv.req_crd[0] = 1'b1;
      owed[0]--;
    end
    if (owed[1] > 0 && !hold_wb) begin
      drv.req_crd[1] = 1'b1;
      owed[1]--;
    end
    if (owed_dat > 0 && !hold_dat_out) begin
      drv.dat_out_crd = 1'b1;
      owed_dat--;
    end
    if (phase != PH_RUN) return;
    pick = -1;
    for (int i = 0; i < snp_q.size() && pick < 0; i++) if (snp_q[i].ready <= now) pick = i;
    if (pick >= 0 && snp_credits <= 0) count("snp_credit_zero");
    else if (pick >= 0) begin
      drv.snp_valid = 1;
      drv.snp = snp_q[pick].flit;
      snp_drv_t = snp_q[pick].t;
      snp_credits--;
      snp_q.delete(pick);
    end
    pick = -1;
    for (int i = 0; i < rsp_q.size() && pick < 0; i++) if (rsp_q[i].ready <= now) pick = i;
    if (pick >= 0) begin
      drv.rsp_in_valid = 1;
      drv.rsp_in = rsp_q[pick].flit;
      rsp_drv_t = rsp_q[pick].t;
      rsp_q.delete(pick);
    end
    pick = -1;
    for (int i = 0; i < dat_q.size() && pick < 0; i++) if (dat_q[i].ready <= now) pick = i;
    if (pick >= 0) begin
      drv.dat_in_valid = 1;
      drv.dat_in = dat_q[pick].flit;
      dat_drv_t = dat_q[pick].t;
      dat_q.delete(pick);
    end
  endfunction

  // Flits that no state of the L2 expects, with no transaction behind them.
  function void raw_rsp(rsp_out_flit_t f);
    rsp_item_t r;
    r.flit = f;
    r.ready = now;
    r.t = null;
    rsp_q.push_back(r);
  endfunction

  function void raw_dat(l2_dat_in_t f);
    dat_item_t d;
    d.flit = f;
    d.ready = now;
    d.t = null;
    dat_q.push_back(d);
  endfunction

  // WATCHDOGS
  function void watchdogs();
    if (phase != PH_RUN) return;
    foreach (core_busy[i])
    if (core_busy[i] && now - core_since[i] > watchdog) begin
      error($sformatf("core request id %0d (%s line %h) did not complete within %0d cycles", i,
                      core_ops[i].name(), core_lines[i], watchdog));
      core_busy[i] = 0;
      phase = PH_DONE;
    end
    foreach (txns[i]) begin
      wf_l2_tb_txn t;
      t = txns[i];
      if (t.snp_sent && t.wait_answer && t.no_answer && now - t.snp_at > 400) t.wait_answer = 0;
      if (failstop) continue;
      if (t.snp_sent && t.wait_answer && !t.no_answer && t.answered_at == 0 &&
          now - t.snp_at > snoop_bound) begin
        error($sformatf("no answer to %s for line %h within %0d cycles", t.snp_op.name(), t.line,
                        snoop_bound));
        t.answered_at = now;
        phase = PH_DONE;
      end
      if (now - t.created > 4 * watchdog) begin
        error($sformatf("home transaction %s of agent %0d on line %h stuck (answer %0d, data %0d, ack %0d, pieces %0d)",
                        t.op.name(), t.agent, t.line, t.wait_answer, t.wait_l2_data, t.wait_ack,
                        t.pieces_left));
        t.created = now;
        phase = PH_DONE;
      end
    end
  endfunction

  function void cover_cycle(dut_out_t o);
    if (phase != PH_RUN) return;
    if (l2_credits[0] == 0 && core_outstanding > 0 && owed[0] > 0) count("read_credit_zero");
    if (l2_credits[1] == 0 && owed[1] > 0) count("wb_credit_zero");
    if (l2_dat_credits == 0 && expects.size() > 0) count("dat_out_credit_zero");
  endfunction

  // TEST CONTROL
  function bit core_idle();
    return core_outstanding == 0 && core_q.size() == 0 && rand_ops == 0 && !drv.core_req_valid;
  endfunction

  function bit home_idle();
    if (failstop) return snp_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0;
    return txns.size() == 0 && snp_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 &&
        ev_q.size() == 0 && expects.size() == 0;
  endfunction

  function bit idle();
    return core_idle() && home_idle();
  endfunction
