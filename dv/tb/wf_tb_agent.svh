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

  int           id;
  wf_tb_cfg     cfg;
  wf_tb_rand    rng;
  wf_tb_lines   lines;
  slice_id_t    slice;
  longint       now;
  bit           traffic;
  bit           directed;
  int unsigned  issued;
  int unsigned  completed;

  copy_t        copies      [line_addr_t];
  pend_t        pend[int];
  int           busy        [line_addr_t];
  int           next_txn;
  longint       store_count;

  // OUTBOXES
  req_flit_t    req_q       [          $];
  bit           req_urgent_q[          $];
  rsp_in_flit_t rsp_q       [          $];
  dat_in_flit_t dat_q       [          $];
  fwd_msg_t     fwd_q       [          $];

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
    return pend.num() == 0 && req_q.size() == 0 && rsp_q.size() == 0 && dat_q.size() == 0 &&
        fwd_q.size() == 0;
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
    p.error_expected = op > 3'd3 || line_slice(line) != slice;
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
  function void send_rsp(rsp_in_op_e op, home_tag_t htag);
    rsp_in_flit_t f;
    f.op   = op;
    f.src  = agent_t'(id);
    f.htag = htag;
    rsp_q.push_back(f);
  endfunction

  function void send_line(home_tag_t htag, line_addr_t line, bit data_valid);
    dat_in_flit_t f;
    line_data_t   d;
    bit           poison;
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
      dat_q.push_back(f);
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

  function void on_snoop(snp_flit_t s);
    agent_state_e st;
    line_addr_t   line;
    line = s.addr;
    st   = state_of(line);
    if (!s.dest[id]) tb_error(now, $sformatf("%s got a snoop not addressed to it", name()));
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
          send_rsp(RSP_FWDED, s.htag);
        end else begin
          send_rsp(RSP_NODATA, s.htag);
        end
      end
      SNP_FWD_X: begin
        if (st inside {ST_M, ST_O, ST_E}) begin
          forward(s);
          set_state(line, ST_I);
          send_rsp(RSP_FWDED, s.htag);
        end else begin
          set_state(line, ST_I);
          send_rsp(RSP_NODATA, s.htag);
        end
      end
      SNP_INV: begin
        if (st inside {ST_M, ST_E})
          tb_error(now, $sformatf("%s got INV for line %h held in %s", name(), line, st.name()));
        set_state(line, ST_I);
        send_rsp(RSP_ACK, s.htag);
      end
      SNP_BINV: begin
        if (st inside {ST_M, ST_O}) begin
          send_rsp(RSP_BINV_DATA, s.htag);
          send_line(s.htag, line, 1'b1);
        end else begin
          send_rsp(RSP_ACK, s.htag);
        end
        set_state(line, ST_I);
      end
      SNP_QUERY: begin
        case (st)
          ST_S: send_rsp(RSP_QRY_S, s.htag);
          ST_E: send_rsp(RSP_QRY_E, s.htag);
          ST_O: send_rsp(RSP_QRY_O, s.htag);
          ST_M: send_rsp(RSP_QRY_M, s.htag);
          default: send_rsp(RSP_QRY_I, s.htag);
        endcase
      end
      default: tb_error(now, $sformatf("%s got snoop with opcode %0d", name(), s.op));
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
    ref_install(now, id, longint'(p.line), int'(grant), longint'(data[63:0]), int'(poison), src);
    copies[p.line] = '{state: st, token: data[63:0], poison: poison};
    send_rsp(RSP_COMP_ACK, htag);
    finish(txn);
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
        send_rsp(RSP_COMP_ACK, f.htag);
        finish(txn);
        if (!copies[p.line].poison && p.store_after && (directed || rng.chance(cfg.store_pct)))
          store(p.line);
      end
      RSPO_WB_GO: begin
        if (p.op != 3'(REQ_PUTX)) tb_error(now, $sformatf("%s WB_GO for op %0d", name(), p.op));
        if (st == ST_I)
          tb_error(now, $sformatf("%s WB_GO for line %h it no longer holds", name(), p.line));
        send_line(f.htag, p.line, st != ST_E);
        set_state(p.line, ST_I);
        finish(txn);
      end
      RSPO_WB_STALE: begin
        if (p.op != 3'(REQ_PUTX)) tb_error(now, $sformatf("%s WB_STALE for op %0d", name(), p.op));
        if (st != ST_I)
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
