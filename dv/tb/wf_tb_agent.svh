class wf_tb_agent;

  typedef struct {
    agent_state_e    state;
    longint unsigned token;
    bit              poison;
  } copy_t;

  typedef struct {
    logic [2:0] op;
    line_addr_t line;
    longint     issued;
    bit         error_expected;
    bit         store_after;
    bit         comp_seen;
    grant_e     comp_grant;
    home_tag_t  comp_htag;
    bit         fwd_seen;
    line_data_t fwd_data;
    bit         fwd_poison;
    bit [1:0]   beats;
    line_data_t dat_data;
    bit         dat_poison;
    bit         dat_error;
    grant_e     dat_grant;
    home_tag_t  dat_htag;
  } pend_t;

  int          id;
  wf_tb_cfg    cfg;
  wf_tb_rand   rng;
  wf_tb_lines  lines;
  slice_id_t   slice;
  longint      now;
  bit          traffic;
  bit          directed;
  int unsigned issued;
  int unsigned completed;

  copy_t       copies      [line_addr_t];
  pend_t       pend[int];
  int          busy        [line_addr_t];
  int          next_txn;
  longint      store_count;

  // SLOW AND FAILING AGENTS
  typedef struct {
    longint       due;
    rsp_in_flit_t flit;
  } held_rsp_t;

  typedef struct {
    longint       due;
    dat_in_flit_t flit;
  } held_dat_t;

  int unsigned        ack_delay;  // extra cycles before each COMP_ACK
  int unsigned        snp_delay;  // extra cycles before each snoop answer
  bit           [7:0] snp_delay_ops;  // snoop opcodes that snp_delay applies to
  bit           [7:0] mute_snp;  // snoop opcodes answered late or never
  bit                 mute_wb;  // no data after WB_GO or BINV_DATA
  bit                 mute_ack;  // no COMP_ACK
  int unsigned        late_delay;  // a withheld answer is sent this late, 0 for never
  int unsigned        wb_delay;  // cycles from WB_GO to the first writeback beat
  int unsigned        wb_gap;  // further cycles before the second beat
  bit                 dead;
  bit                 failing;  // COMP_ACK withheld, snoops still answered
  bit                 hw_failed;  // the home has reported this agent failed
  held_rsp_t          held_rsp                                                        [$];
  held_dat_t          held_dat                                                        [$];
  int unsigned        snoops_seen;
  int unsigned        poisoned_loads;
  longint             died_at;

  // OUTBOXES
  req_flit_t          req_q                                                           [$];
  bit                 req_urgent_q                                                    [$];
  rsp_in_flit_t       rsp_q                                                           [$];
  dat_in_flit_t       dat_q                                                           [$];
  fwd_msg_t           fwd_q                                                           [$];

  function new(int id, wf_tb_cfg cfg, wf_tb_rand rng, wf_tb_lines lines);
    this.id = id;
    this.cfg = cfg;
    this.rng = rng;
    this.lines = lines;
    slice = slice_id_t'(cfg.slice);
    reset();
  endfunction

  function void reset();
    copies.delete();
    pend.delete();
    busy.delete();
    req_q.delete();
    req_urgent_q.delete();
    rsp_q.delete();
    dat_q.delete();
    fwd_q.delete();
    next_txn = 0;
    store_count = 0;
    traffic = 0;
    issued = 0;
    completed = 0;
    held_rsp.delete();
    held_dat.delete();
    ack_delay = cfg.ack_delay;
    snp_delay = cfg.snp_delay;
    snp_delay_ops = cfg.snp_delay != 0 ? '1 : '0;
    mute_snp = '0;
    mute_wb = 0;
    mute_ack = 0;
    late_delay = 0;
    wb_delay = 0;
    wb_gap = 0;
    dead = 0;
    failing = 0;
    hw_failed = 0;
    snoops_seen = 0;
    poisoned_loads = 0;
    died_at = -1;
  endfunction

  function string name();
    return $sformatf("agent %0d", id);
  endfunction

  // COPIES
  function agent_state_e state_of(line_addr_t line);
    if (!copies.exists(line)) return ST_I;
    return copies[line].state;
  endfunction

  function void set_state(line_addr_t line, agent_state_e state);
    if (state == ST_I) begin
      if (!copies.exists(line)) return;
      copies.delete(line);
    end else begin
      if (copies[line].state == state) return;
      copies[line].state = state;
    end
    ref_state(now, id, longint'(line), int'(state));
  endfunction

  function void store(line_addr_t line);
    longint unsigned token;
    store_count++;
    token = {8'hA5, 8'(id), store_count[47:0]};
    if (state_of(line) == ST_E) set_state(line, ST_M);
    copies[line].token  = token;
    copies[line].poison = 0;
    ref_store(now, id, longint'(line), longint'(token));
  endfunction

  function void poison_copy(line_addr_t line);
    copies[line].poison = 1;
    ref_poison_copy(now, id, longint'(line));
  endfunction

  function bit idle();
    if (dead)
      return req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 && fwd_q.size() == 0;
    return pend.num() == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 &&
        fwd_q.size() == 0 && held_rsp.size() == 0 && held_dat.size() == 0;
  endfunction

  // A failed agent keeps nothing the checks could see: its copies leave the model and its
  // requests are abandoned.
  function void die();
    if (dead) return;
    dead = 1;
    died_at = now;
    traffic = 0;
    ref_agent_dead(now, id);
    copies.delete();
    pend.delete();
    busy.delete();
    if (cfg.verbose) $display("%0d: agent %0d stops answering", now, id);
  endfunction

  // From now on no snoop, COMP_ACK or writeback data; the first one withheld fails the agent.
  function void stop_answering(int unsigned late);
    mute_snp   = '1;
    mute_ack   = 1;
    mute_wb    = 1;
    late_delay = late;
  endfunction

  function void hold_rsp(rsp_in_op_e op, home_tag_t htag, int unsigned delay);
    rsp_in_flit_t f;
    f.op   = op;
    f.src  = agent_t'(id);
    f.htag = htag;
    held_rsp.push_back('{due: now + delay, flit: f});
  endfunction

  function void release_held();
    for (int k = held_rsp.size() - 1; k >= 0; k--)
    if (held_rsp[k].due <= now) begin
      rsp_q.push_back(held_rsp[k].flit);
      held_rsp.delete(k);
    end
    for (int k = 0; k < held_dat.size(); k++)
    if (held_dat[k].due <= now) begin
      dat_q.push_back(held_dat[k].flit);
      held_dat.delete(k);
      k--;
    end
  endfunction

  // REQUESTS
  function int alloc_txn();
    for (int k = 0; k < 256; k++) begin
      int t;
      t = (next_txn + k) % 256;
      if (!pend.exists(t)) begin
        next_txn = (t + 1) % 256;
        return t;
      end
    end
    return -1;
  endfunction

  function bit issue_raw(logic [2:0] op, line_addr_t line, bit urgent = 0, bit store_after = 1);
    int        txn;
    pend_t     p;
    req_flit_t f;
    if (busy.exists(line)) return 0;
    txn = alloc_txn();
    if (txn < 0) return 0;
    p.comp_seen = 0;
    p.comp_grant = GRANT_I;
    p.comp_htag = '0;
    p.fwd_seen = 0;
    p.fwd_data = '0;
    p.fwd_poison = 0;
    p.beats = '0;
    p.dat_data = '0;
    p.dat_poison = 0;
    p.dat_error = 0;
    p.dat_grant = GRANT_I;
    p.dat_htag = '0;
    p.op = op;
    p.line = line;
    p.issued = now;
    // A PUTX from an agent the home has failed is refused like a misrouted one.
    p.error_expected = op > 3'd3 || line_slice(line) != slice || (op == 3'(REQ_PUTX) && hw_failed);
    p.store_after = store_after;
    pend[txn] = p;
    busy[line] = txn;
    f.op = req_op_e'(op);
    f.src = agent_t'(id);
    f.txn = txn_t'(txn);
    f.addr = line;
    req_q.push_back(f);
    req_urgent_q.push_back(urgent);
    issued++;
    if (cfg.verbose)
      $display("%0d: agent %0d issues op %0d txn %0d line %h", now, id, op, txn, line);
    return 1;
  endfunction

  function bit issue(req_op_e op, line_addr_t line, bit urgent = 0, bit store_after = 1);
    return issue_raw(3'(op), line, urgent, store_after);
  endfunction

  // Random traffic: the action depends on the stable state of the picked line.
  function void tick();
    line_addr_t   line;
    agent_state_e st;
    int unsigned  r;
    release_held();
    if (dead) return;
    if (!traffic || pend.num() >= cfg.max_outstanding || !rng.chance(cfg.issue_pct)) return;
    if (cfg.fresh) begin
      void'(issue(REQ_GETS, lines.fresh(rng)));
      return;
    end
    line = lines.pick(rng);
    if (busy.exists(line)) return;
    st = state_of(line);
    r  = rng.below(100);
    case (st)
      ST_I: void'(issue(r < cfg.gets_pct ? REQ_GETS : REQ_GETX, line));
      ST_S:
      if (r < 40) void'(issue(REQ_UPG, line));
      else if (r < 70) set_state(line, ST_I);
      ST_E:
      if (r < 30) store(line);
      else if (r < 50) set_state(line, ST_I);
      else if (r < 70) void'(issue(REQ_PUTX, line));
      ST_O:
      if (r < 50) void'(issue(REQ_UPG, line));
      else void'(issue(REQ_PUTX, line));
      ST_M:
      if (r < 50) store(line);
      else void'(issue(REQ_PUTX, line));
      default: ;
    endcase
  endfunction

  // SNOOPS
  function void send_rsp(rsp_in_op_e op, home_tag_t htag, int unsigned delay = 0);
    rsp_in_flit_t f;
    if (delay != 0) begin
      hold_rsp(op, htag, delay);
      return;
    end
    f.op   = op;
    f.src  = agent_t'(id);
    f.htag = htag;
    rsp_q.push_back(f);
  endfunction

  // With failing_delay set, an agent that withholds its COMP_ACK keeps answering snoops until
  // the home declares it failed, and those answers reach the home failing_delay cycles late.
  // A dirty BINV answer can then be sent before the failure and arrive after it.
  function void send_ack(home_tag_t htag);
    if (mute_ack) begin
      if (late_delay != 0) hold_rsp(RSP_COMP_ACK, htag, late_delay);
      if (cfg.failing_delay != 0) begin
        failing = 1;
        traffic = 0;
        if (cfg.verbose) $display("%0d: agent %0d withholds its COMP_ACK and is failing", now, id);
      end else begin
        die();
      end
      return;
    end
    send_rsp(RSP_COMP_ACK, htag, ack_delay);
  endfunction

  function void send_line(home_tag_t htag, line_addr_t line, bit data_valid,
                          int unsigned delay = 0, int unsigned gap = 0);
    dat_in_flit_t f;
    line_data_t   d;
    bit           poison;
    int unsigned  after;
    poison = copies.exists(line) ? copies[line].poison : 0;
    d = copies.exists(line) ? line_data(copies[line].token) : '0;
    if (copies.exists(line))
      ref_copy_send(now, id, longint'(line), longint'(copies[line].token), int'(poison));
    for (int b = 0; b < 2; b++) begin
      f.src = agent_t'(id);
      f.htag = htag;
      f.beat = 1'(b);
      f.poison = poison;
      f.data_valid = data_valid;
      f.data = d[b*DataW+:DataW];
      after = b == 0 ? delay : delay + gap;
      if (after != 0) held_dat.push_back('{due: now + after, flit: f});
      else dat_q.push_back(f);
    end
  endfunction

  function void forward(snp_flit_t s);
    fwd_msg_t m;
    m.src = id;
    m.dest = int'(s.req_agent);
    m.txn = s.req_txn;
    m.line = s.addr;
    m.data = line_data(copies[s.addr].token);
    m.poison = copies[s.addr].poison;
    ref_copy_send(now, id, longint'(s.addr), longint'(copies[s.addr].token), int'(m.poison));
    fwd_q.push_back(m);
  endfunction

  function int unsigned sdelay(snp_op_e op);
    if (failing) return cfg.failing_delay;
    return snp_delay_ops[op] ? snp_delay : 0;
  endfunction

  function rsp_in_op_e query_answer(agent_state_e st);
    case (st)
      ST_S: return RSP_QRY_S;
      ST_E: return RSP_QRY_E;
      ST_O: return RSP_QRY_O;
      ST_M: return RSP_QRY_M;
      default: return RSP_QRY_I;
    endcase
  endfunction

  // A withheld snoop kills the agent. Its answer, if sent at all, carries no data to the
  // requester, and BINV data follows the answer equally late.
  function void on_snoop_withheld(snp_flit_t s, agent_state_e st);
    rsp_in_op_e op;
    case (s.op)
      SNP_FWD_S, SNP_FWD_X: op = st inside {ST_M, ST_O, ST_E} ? RSP_FWDED : RSP_NODATA;
      SNP_BINV: op = st inside {ST_M, ST_O} ? RSP_BINV_DATA : RSP_ACK;
      SNP_QUERY: op = query_answer(st);
      default: op = RSP_ACK;
    endcase
    if (cfg.verbose)
      $display(
          "%0d: agent %0d withholds snoop op %0d line %h state %s", now, id, s.op, s.addr, st.name()
      );
    if (late_delay != 0) begin
      hold_rsp(op, s.htag, late_delay);
      if (op == RSP_BINV_DATA) begin
        dat_in_flit_t f;
        for (int b = 0; b < 2; b++) begin
          f.src = agent_t'(id);
          f.htag = s.htag;
          f.beat = 1'(b);
          f.poison = 1'b0;
          f.data_valid = 1'b1;
          f.data = '0;
          held_dat.push_back('{due: now + late_delay, flit: f});
        end
      end
    end
    die();
  endfunction

  function void on_snoop(snp_flit_t s);
    agent_state_e st;
    line_addr_t   line;
    line = s.addr;
    st   = state_of(line);
    snoops_seen++;
    if (!s.dest[id]) tb_error(now, $sformatf("%s got a snoop not addressed to it", name()));
    if (dead || mute_snp[s.op]) begin
      on_snoop_withheld(s, st);
      return;
    end
    if (line_slice(line) != slice)
      tb_error(now, $sformatf("%s got a snoop for slice %0d", name(), line_slice(line)));
    if (cfg.verbose)
      $display(
          "%0d: agent %0d snoop op %0d line %h state %s htag %h",
          now,
          id,
          s.op,
          line,
          st.name(),
          s.htag
      );
    case (s.op)
      SNP_FWD_S: begin
        if (st inside {ST_M, ST_O, ST_E}) begin
          forward(s);
          set_state(line, st == ST_E ? ST_S : ST_O);
          send_rsp(RSP_FWDED, s.htag, sdelay(s.op));
        end else begin
          send_rsp(RSP_NODATA, s.htag, sdelay(s.op));
        end
      end
      SNP_FWD_X: begin
        if (st inside {ST_M, ST_O, ST_E}) begin
          forward(s);
          set_state(line, ST_I);
          send_rsp(RSP_FWDED, s.htag, sdelay(s.op));
        end else begin
          set_state(line, ST_I);
          send_rsp(RSP_NODATA, s.htag, sdelay(s.op));
        end
      end
      SNP_INV: begin
        if (st inside {ST_M, ST_E})
          tb_error(now, $sformatf("%s got INV for line %h held in %s", name(), line, st.name()));
        set_state(line, ST_I);
        send_rsp(RSP_ACK, s.htag, sdelay(s.op));
      end
      SNP_BINV: begin
        if (st inside {ST_M, ST_O}) begin
          send_rsp(RSP_BINV_DATA, s.htag, sdelay(s.op));
          // A muted writeback also withholds the data of BINV_DATA, which fails the agent.
          if (mute_wb) begin
            if (late_delay != 0) send_line(s.htag, line, 1'b1, late_delay);
            die();
            return;
          end
          send_line(s.htag, line, 1'b1, sdelay(s.op));
        end else begin
          send_rsp(RSP_ACK, s.htag, sdelay(s.op));
        end
        set_state(line, ST_I);
      end
      SNP_QUERY: send_rsp(query_answer(st), s.htag, sdelay(s.op));
      default:   tb_error(now, $sformatf("%s got snoop with opcode %0d", name(), s.op));
    endcase
  endfunction

  // COMPLETIONS
  function void finish(int txn);
    busy.delete(pend[txn].line);
    pend.delete(txn);
    completed++;
  endfunction

  function void install(int txn, grant_e grant, line_data_t data, bit poison, int src,
                        home_tag_t htag);
    pend_t        p;
    agent_state_e st;
    p = pend[txn];
    if (!poison && !line_data_ok(data))
      tb_error(now, $sformatf("%s line %h data pattern broken", name(), p.line));
    case (p.op)
      3'(REQ_GETS):
      if (!(grant inside {GRANT_S, GRANT_E}))
        tb_error(now, $sformatf("%s GETS line %h granted %s", name(), p.line, grant.name()));
      default:
      if (grant != GRANT_M)
        tb_error(now, $sformatf("%s op %0d line %h granted %s", name(), p.op, p.line, grant.name()
                 ));
    endcase
    st = grant == GRANT_M ? ST_M : grant == GRANT_E ? ST_E : ST_S;
    if (poison) poisoned_loads++;
    ref_install(now, id, longint'(p.line), int'(grant), longint'(data[63:0]), int'(poison), src);
    copies[p.line] = '{state: st, token: data[63:0], poison: poison};
    finish(txn);
    send_ack(htag);
    if (dead) return;
    if (st == ST_M && !poison && p.store_after && (directed || rng.chance(cfg.store_pct)))
      store(p.line);
    if (cfg.fresh && rng.chance(cfg.fresh_drop_pct)) set_state(p.line, ST_I);
  endfunction

  function bit check_txn(int txn, string what);
    if (!pend.exists(txn)) begin
      tb_error(now, $sformatf("%s got %s for txn %0d with no request outstanding", name(), what, txn
               ));
      return 0;
    end
    return 1;
  endfunction

  function void on_rsp(rsp_out_flit_t f);
    int           txn;
    pend_t        p;
    agent_state_e st;
    txn = int'(f.txn);
    if (cfg.verbose)
      $display(
          "%0d: agent %0d rsp op %0d txn %0d grant %0d htag %h", now, id, f.op, txn, f.grant, f.htag
      );
    if (dead) return;
    if (!check_txn(txn, $sformatf("RSP op %0d", f.op))) return;
    p  = pend[txn];
    st = state_of(p.line);
    case (f.op)
      RSPO_COMP: begin
        if (p.op == 3'(REQ_PUTX) || p.comp_seen || p.beats != 0) begin
          tb_error(now, $sformatf("%s unexpected COMP for op %0d line %h", name(), p.op, p.line));
          return;
        end
        pend[txn].comp_seen  = 1;
        pend[txn].comp_grant = f.grant;
        pend[txn].comp_htag  = f.htag;
        if (p.fwd_seen) install(txn, f.grant, p.fwd_data, p.fwd_poison, SrcFwd, f.htag);
      end
      RSPO_COMP_UPG: begin
        if (p.op != 3'(REQ_UPG) || !(st inside {ST_S, ST_O})) begin
          tb_error(now, $sformatf(
                   "%s COMP_UPG for op %0d line %h in state %s", name(), p.op, p.line, st.name()));
          finish(txn);
          return;
        end
        ref_install(now, id, longint'(p.line), int'(GRANT_M), longint'(copies[p.line].token),
                    int'(copies[p.line].poison), SrcUpg);
        copies[p.line].state = ST_M;
        finish(txn);
        send_ack(f.htag);
        if (dead) return;
        if (!copies[p.line].poison && p.store_after && (directed || rng.chance(cfg.store_pct)))
          store(p.line);
      end
      RSPO_WB_GO: begin
        if (p.op != 3'(REQ_PUTX)) tb_error(now, $sformatf("%s WB_GO for op %0d", name(), p.op));
        if (st == ST_I)
          tb_error(now, $sformatf("%s WB_GO for line %h it no longer holds", name(), p.line));
        if (mute_wb) begin
          if (late_delay != 0) send_line(f.htag, p.line, st != ST_E, late_delay);
          finish(txn);
          die();
          return;
        end
        send_line(f.htag, p.line, st != ST_E, wb_delay, wb_gap);
        set_state(p.line, ST_I);
        finish(txn);
      end
      RSPO_WB_STALE: begin
        if (p.op != 3'(REQ_PUTX)) tb_error(now, $sformatf("%s WB_STALE for op %0d", name(), p.op));
        // The copy was downgraded while the PUTX waited, and the clean S copy left is dropped.
        if (st == ST_S) set_state(p.line, ST_I);
        else if (st != ST_I)
          tb_error(now, $sformatf(
                   "%s WB_STALE for line %h still held in %s", name(), p.line, st.name()));
        finish(txn);
      end
      RSPO_WB_ERR: begin
        if (p.op != 3'(REQ_PUTX) || !p.error_expected)
          tb_error(now, $sformatf("%s WB_ERR for op %0d line %h", name(), p.op, p.line));
        finish(txn);
      end
      default: tb_error(now, $sformatf("%s RSP out opcode %0d", name(), f.op));
    endcase
  endfunction

  function void on_dat(dat_out_flit_t f);
    int    txn;
    pend_t p;
    txn = int'(f.txn);
    if (dead) return;
    if (!check_txn(txn, "DAT")) return;
    p = pend[txn];
    if (p.op == 3'(REQ_PUTX) || p.comp_seen || p.beats[f.beat]) begin
      tb_error(now, $sformatf(
               "%s unexpected DAT beat %0d for op %0d line %h", name(), f.beat, p.op, p.line));
      return;
    end
    if (p.beats != 0 && (p.dat_grant != f.grant || p.dat_htag != f.htag ||
                         p.dat_poison != f.poison || p.dat_error != f.error))
      tb_error(now, $sformatf("%s DAT beats for line %h disagree", name(), p.line));
    pend[txn].beats[f.beat] = 1'b1;
    pend[txn].dat_data[f.beat*DataW+:DataW] = f.data;
    pend[txn].dat_grant = f.grant;
    pend[txn].dat_htag = f.htag;
    pend[txn].dat_poison = f.poison;
    pend[txn].dat_error = f.error;
    if (pend[txn].beats != 2'b11) return;
    p = pend[txn];
    if (cfg.verbose)
      $display(
          "%0d: agent %0d DAT txn %0d grant %0d poison %0d error %0d",
          now,
          id,
          txn,
          f.grant,
          f.poison,
          f.error
      );
    if (p.error_expected || f.error) begin
      if (!p.error_expected || !f.error || !f.poison || f.grant != GRANT_I)
        tb_error(now, $sformatf(
                 "%s op %0d line %h: error completion expected %0d, got error %0d poison %0d grant %s",
                 name(),
                 p.op,
                 p.line,
                 p.error_expected,
                 f.error,
                 f.poison,
                 f.grant.name()
                 ));
      finish(txn);
      return;
    end
    install(txn, f.grant, p.dat_data, f.poison, SrcMem, f.htag);
  endfunction

  function void on_fwd(fwd_msg_t m);
    int    txn;
    pend_t p;
    txn = int'(m.txn);
    if (dead) return;
    if (!check_txn(txn, "forwarded data")) return;
    p = pend[txn];
    if (p.fwd_seen || p.line != m.line || p.op == 3'(REQ_PUTX) || p.beats != 0) begin
      tb_error(now, $sformatf(
               "%s unexpected forwarded data from agent %0d for line %h", name(), m.src, m.line));
      return;
    end
    pend[txn].fwd_seen   = 1;
    pend[txn].fwd_data   = m.data;
    pend[txn].fwd_poison = m.poison;
    if (p.comp_seen) install(txn, p.comp_grant, m.data, m.poison, SrcFwd, p.comp_htag);
  endfunction

  // WATCHDOG
  function void check_age(int unsigned bound);
    foreach (pend[t])
    if (now - pend[t].issued > bound) begin
      tb_error(now, $sformatf(
               "%s op %0d txn %0d line %h: no completion after %0d cycles",
               name(),
               pend[t].op,
               t,
               pend[t].line,
               now - pend[t].issued
               ));
      pend[t].issued = now;
    end
  endfunction

endclass
