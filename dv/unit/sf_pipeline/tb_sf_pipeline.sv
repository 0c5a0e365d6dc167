// Unit testbench of the snoop-filter pipeline against a transaction-level model of the filter.

module tb_sf_pipeline;
  import wf_cfg_pkg::*;
  import wf_pkg::*;

  localparam int unsigned PtrW = 1 + AgentW;
  localparam int unsigned GroupSize = NumAgents / CoarseW;
  localparam int unsigned TagCodeW = TagWordW + TagCheckW;
  localparam int unsigned TagRowW = SfWays * TagCodeW + ParityWordW + ParityCheckW;
  localparam int unsigned Hist = 16;
  localparam int unsigned RplCh = 0;
  localparam int unsigned NewCh = 1;
  localparam int unsigned MaintCh = 2;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #1 clk = ~clk;

  // DUT
  logic            init_done;
  logic            ch_valid     [     3];
  sf_op_t          ch_op        [     3];
  logic            new_op_ready;
  logic            rpl_ready;
  logic            maint_ready;
  logic            issue_valid;
  trk_t            issue_trk;
  set_t            held_set;
  way_mask_t       held_ways;
  logic            binv_avail;
  trk_t            binv_trk;
  trk_mask_t       parked;
  agent_mask_t     failed_mask;
  logic            res_valid;
  sf_result_t      res;
  logic            dbg_valid;
  sf_debug_entry_t dbg_entry;
  logic            inj_valid;
  ecc_word_e       inj_word;
  logic            inj_double;
  logic            inj_done;
  logic            err_valid;
  err_evt_t        err;
  logic            post_valid;
  local_addr_t     post_addr;
  way_mask_t       held_tb      [SfSets];

  assign held_ways = held_tb[held_set];

  wf_sf_pipeline u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .init_done_o     (init_done),
      .new_op_valid_i  (ch_valid[NewCh]),
      .new_op_i        (ch_op[NewCh]),
      .new_op_ready_o  (new_op_ready),
      .rpl_valid_i     (ch_valid[RplCh]),
      .rpl_op_i        (ch_op[RplCh]),
      .rpl_ready_o     (rpl_ready),
      .maint_valid_i   (ch_valid[MaintCh]),
      .maint_op_i      (ch_op[MaintCh]),
      .maint_ready_o   (maint_ready),
      .issue_valid_o   (issue_valid),
      .issue_trk_o     (issue_trk),
      .held_set_o      (held_set),
      .held_ways_i     (held_ways),
      .binv_avail_i    (binv_avail),
      .binv_trk_i      (binv_trk),
      .parked_i        (parked),
      .failed_mask_i   (failed_mask),
      .res_valid_o     (res_valid),
      .res_o           (res),
      .dbg_valid_o     (dbg_valid),
      .dbg_entry_o     (dbg_entry),
      .inj_valid_i     (inj_valid),
      .inj_word_i      (inj_word),
      .inj_double_i    (inj_double),
      .inj_done_o      (inj_done),
      .sf_write_o      (),
      .err_valid_o     (err_valid),
      .err_o           (err),
      .rcv_post_valid_o(post_valid),
      .rcv_post_addr_o (post_addr)
  );

  // SCORE
  int unsigned passed = 0;
  int unsigned failed = 0;
  string       test_name = "reset";

  function automatic void check(bit ok, string what);
    if (ok) begin
      passed++;
    end else begin
      failed++;
      $display("FAIL [%s] %s", test_name, what);
    end
  endfunction

  // MODEL ENTRY
  // Sharers are kept as an exact agent set, or as coarse group bits once the large build's
  // four pointers overflow.
  typedef struct packed {
    bit          valid;
    bit          lost;
    tag_t        tag;
    sf_state_e   state;
    agent_t      owner;
    bit          coarse;
    agent_mask_t mask;
  } entry_t;

  entry_t                   model_row  [SfSets]                                            [SfWays];
  bit          [SfWays-2:0] model_plru [SfSets];
  int unsigned              model_count[SfSets];  // lost-line count, sticky at its maximum
  localparam int unsigned CountMax = 15;

  function automatic entry_t empty_entry();
    entry_t e;
    e.valid = 0;
    e.lost = 0;
    e.tag = '0;
    e.state = SF_S;
    e.owner = '0;
    e.coarse = 0;
    e.mask = '0;
    return e;
  endfunction

  function automatic agent_mask_t group_expand(agent_mask_t groups);
    agent_mask_t m = '0;
    for (int a = 0; a < NumAgents; a++) m[a] = groups[a/int'(GroupSize)];
    return m;
  endfunction

  function automatic agent_mask_t groups_of(agent_mask_t m);
    agent_mask_t g = '0;
    for (int a = 0; a < NumAgents; a++) if (m[a]) g[a/GroupSize] = 1'b1;
    return g;
  endfunction

  function automatic agent_mask_t holders_of(entry_t e);
    return e.coarse ? group_expand(e.mask) : e.mask;
  endfunction

  function automatic entry_t add_sharer(entry_t e, agent_t a);
    if (e.coarse) begin
      e.mask[int'(a)/int'(GroupSize)] = 1'b1;
    end else if (!LargeBuild || e.mask[a] || $countones(e.mask) < NumSharerPtrs) begin
      e.mask[a] = 1'b1;
    end else begin
      e.coarse = 1;
      e.mask   = groups_of(e.mask | (agent_mask_t'(1) << a));
    end
    return e;
  endfunction

  function automatic entry_t sharers_from(entry_t e, agent_mask_t m);
    e.coarse = LargeBuild && $countones(m) > 2;
    e.mask   = e.coarse ? groups_of(m) : m;
    return e;
  endfunction

  // Sharer field as stored, decoded from its documented layout.
  function automatic entry_t decode_field(entry_t e, sharer_t s);
    e.coarse = 0;
    e.mask   = '0;
    if (!LargeBuild) begin
      e.mask = agent_mask_t'(s);
    end else if (s[SharerW-1]) begin
      e.coarse = 1;
      e.mask   = agent_mask_t'(s[CoarseW-1:0]);
    end else begin
      for (int k = 0; k < NumSharerPtrs; k++) begin
        if (s[k*PtrW+AgentW]) e.mask[s[k*PtrW+:AgentW]] = 1'b1;
      end
    end
    return e;
  endfunction

  // MODEL PLRU
  function automatic int plru_pick(bit [SfWays-2:0] bits, way_mask_t eligible);
    int node = 0;
    int low = 0;
    int size = SfWays;
    bit left_any;
    bit right_any;
    if (eligible == '0) return -1;
    while (size > 1) begin
      left_any  = 0;
      right_any = 0;
      for (int w = low; w < low + size / 2; w++) left_any |= eligible[w];
      for (int w = low + size / 2; w < low + size; w++) right_any |= eligible[w];
      if (right_any && (bits[node] || !left_any)) begin
        low += size / 2;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size /= 2;
    end
    return low;
  endfunction

  function automatic bit [SfWays-2:0] plru_touch(bit [SfWays-2:0] bits, int way);
    int node = 0;
    int low = 0;
    int size = SfWays;
    while (size > 1) begin
      if (way >= low + size / 2) begin
        bits[node] = 0;
        low += size / 2;
        node = 2 * node + 2;
      end else begin
        bits[node] = 1;
        node = 2 * node + 1;
      end
      size /= 2;
    end
    return bits;
  endfunction

  // MODEL RAM DAMAGE
  // Bit flips present in the stored row of a set, as single (1) or double (2) flips per word.
  typedef struct {
    way_mask_t tag1;
    way_mask_t tag2;
    way_mask_t state1;
    way_mask_t state2;
    bit        parity1;
    bit        parity2;
  } damage_t;

  damage_t damage[SfSets];

  function automatic bit damaged(int set);
    damage_t d = damage[set];
    return d.tag1 != 0 || d.tag2 != 0 || d.state1 != 0 || d.state2 != 0 || d.parity1 || d.parity2;
  endfunction

  // PIPELINE BOOKKEEPING
  typedef struct {
    sf_op_t      op;
    int unsigned e;
  } inflight_t;

  typedef struct {
    bit          valid;
    int unsigned set;
    bit          hold;
    int unsigned way;
  } write_t;

  typedef struct {
    bit          valid;
    local_addr_t line;
    trk_t        trk;
  } victim_t;

  inflight_t   inflight      [   $];
  write_t      writes        [Hist];  // by write cycle
  victim_t     victims       [Hist];  // by commit cycle
  way_mask_t   held_at_d     [Hist];  // by D cycle
  int unsigned cyc = 0;
  bit          inj_block = 0;

  // EXPECTATIONS
  typedef struct {
    int unsigned due;
    sf_result_t  res;
  } exp_res_t;

  typedef struct {
    int unsigned due;
    err_evt_t    err;
  } exp_err_t;

  typedef struct {
    int unsigned due;
    entry_t      entry;
    bit          uncorrectable;
    int unsigned count;
  } exp_dbg_t;

  typedef struct {
    int unsigned due;
    local_addr_t addr;
  } exp_post_t;

  exp_res_t    exp_res[$];
  exp_err_t    exp_err[$];
  exp_dbg_t    exp_dbg[$];
  exp_post_t   exp_post[$];
  local_addr_t post_log[$];
  int unsigned exp_inj[$];
  sf_result_t  last_res;
  sf_result_t  res_log[$];
  err_evt_t    err_log[$];

  // MODEL: READ OF A DAMAGED ROW
  task automatic apply_read_damage(input int set, output bit fix, output way_mask_t ue_ways,
                                   output bit err_valid, output err_evt_t ev);
    damage_t d = damage[set];
    int n_tag = $countones(d.tag2);
    int first;
    fix = damaged(set);
    ue_ways = d.tag2 | d.state2;
    err_valid = fix;
    ev = '0;
    ev.set = set_t'(set);

    // A single lost tag word comes back as it was stored, LOST or not.
    for (int w = 0; w < SfWays; w++) begin
      if (d.tag2[w] && (n_tag >= 2 || d.parity2)) begin
        model_row[set][w] = empty_entry();
        model_row[set][w].valid = 1;
        model_row[set][w].lost = 1;
        model_row[set][w].state = SF_UNKNOWN;
      end
      if (model_row[set][w].lost || (d.state2[w] && model_row[set][w].valid)) begin
        model_row[set][w].state  = SF_UNKNOWN;
        model_row[set][w].owner  = '0;
        model_row[set][w].coarse = 0;
        model_row[set][w].mask   = '0;
      end
    end
    if (d.parity2) model_count[set] = CountMax;

    first = -1;
    if (d.tag2 != 0) begin
      ev.cls  = ERR_SF_UE;
      ev.word = ECC_WORD_TAG;
      for (int w = SfWays - 1; w >= 0; w--) if (d.tag2[w]) first = w;
    end else if (d.state2 != 0) begin
      ev.cls  = ERR_SF_UE;
      ev.word = ECC_WORD_STATE;
      for (int w = SfWays - 1; w >= 0; w--) if (d.state2[w]) first = w;
    end else if (d.parity2) begin
      ev.cls  = ERR_SF_UE;
      ev.word = ECC_WORD_PARITY;
    end else if (d.tag1 != 0) begin
      ev.cls  = ERR_SF_CE;
      ev.word = ECC_WORD_TAG;
      for (int w = SfWays - 1; w >= 0; w--) if (d.tag1[w]) first = w;
    end else if (d.state1 != 0) begin
      ev.cls  = ERR_SF_CE;
      ev.word = ECC_WORD_STATE;
      for (int w = SfWays - 1; w >= 0; w--) if (d.state1[w]) first = w;
    end else begin
      ev.cls  = ERR_SF_CE;
      ev.word = ECC_WORD_PARITY;
    end
    if (first < 0) first = 0;
    ev.way  = way_t'(first);
    ev.addr = local_line({model_row[set][first].tag, set_t'(set)}, '0);
  endtask

  // MODEL: COMMIT STAGE
  task automatic model_commit(input inflight_t f, input int unsigned c);
    sf_op_t     op = f.op;
    int         set = int'(local_set(op.addr));
    tag_t       tag = local_tag(op.addr);
    bit         bypassed;
    bit         fix = 0;
    way_mask_t  ue_ways = '0;
    bit         ev_valid = 0;
    err_evt_t   ev;
    way_mask_t  excluded;
    bit         write;
    bit         hold = 0;
    int         target = 0;
    write_t     wr;
    sf_result_t r;

    wr = writes[c%Hist];
    bypassed = wr.valid && wr.set == set;
    excluded = held_at_d[(c-1)%Hist];
    if (bypassed && wr.hold) excluded[wr.way] = 1'b1;
    wr = writes[(c-1)%Hist];
    if (wr.valid && wr.set == set) begin
      bypassed = 1;
      if (wr.hold) excluded[wr.way] = 1'b1;
    end

    if (!bypassed) apply_read_damage(set, fix, ue_ways, ev_valid, ev);
    if (ev_valid) begin
      ev.agent = op.agent;
      ev.idx   = home_idx_t'(op.trk);
      exp_err.push_back('{due: c + 1, err: ev});
    end

    victims[c%Hist].valid = 0;
    write = fix;

    if (op.kind == OP_DEBUG) begin
      int w = int'(op.trk[WayW-1:0]);
      exp_dbg.push_back('{due: c + 1, entry: model_row[set][w], uncorrectable: ue_ways[w],
                        count: model_count[set]});
    end else if (op.kind == OP_SCRUB) begin
      int post_way = -1;
      for (int w = SfWays - 1; w >= 0; w--) begin
        entry_t e = model_row[set][w];
        if (e.valid && !e.lost && e.state == SF_UNKNOWN && !excluded[w]) post_way = w;
      end
      if (post_way >= 0) begin
        exp_post.push_back('{due: c + 1, addr: {model_row[set][post_way].tag, set_t'(set)}});
      end
    end else if (op.kind == OP_REQ || op.kind == OP_REBUILD) begin
      int          hit = -1;
      int          lost_way = -1;
      int          invalid_way = -1;
      int          reuse_way = -1;
      int          post_way = -1;
      bit          rcv = op.op == REQ_RCV;
      bit          broadcast;
      bit          found;
      bit          reuse = 0;
      bit          unknown_hit;
      bit          rb_valid;
      entry_t      rb;
      entry_t      cur;
      bit          have;
      bit          owned;
      agent_mask_t holders;
      agent_mask_t rbit = agent_mask_t'(1) << op.agent;
      agent_mask_t obit;
      entry_t      nxt;
      bit          nxt_valid;
      int          victim = -1;
      bit          race = 0;

      r = '0;
      r.kind = op.kind;
      r.trk = op.trk;
      r.op = op.op;
      r.agent = op.agent;
      r.txn = op.txn;
      r.addr = op.addr;
      r.set = set_t'(set);
      r.cpl = CPL_NONE;
      r.grant = GRANT_I;

      for (int w = SfWays - 1; w >= 0; w--) begin
        entry_t e = model_row[set][w];
        if (e.valid && !e.lost && e.tag == tag) hit = w;
        if (e.valid && e.lost) lost_way = w;
        if (!e.valid) invalid_way = w;
        if (e.valid && e.lost && !excluded[w]) reuse_way = w;
        if (e.valid && !e.lost && e.state == SF_UNKNOWN && !excluded[w]) post_way = w;
      end
      unknown_hit = hit >= 0 && model_row[set][hit].state == SF_UNKNOWN;
      broadcast = lost_way >= 0 || model_count[set] != 0;

      // rebuilt entry
      rb = empty_entry();
      rb_valid = op.rebuild_holders != 0 || op.rebuild_owner_valid;
      if (rb_valid) begin
        agent_mask_t others = op.rebuild_holders;
        rb.valid = 1;
        rb.tag   = tag;
        if (op.rebuild_owner_valid) begin
          others[op.rebuild_owner] = 1'b0;
          rb.owner = op.rebuild_owner;
          rb.state = others != 0 ? SF_O : SF_EM;
        end else begin
          rb.state = SF_S;
        end
        rb = sharers_from(rb, others);
      end
      found = op.kind == OP_REBUILD && !rcv && hit < 0 && rb_valid;

      // victim race
      for (int back = 2; back >= 1; back--) begin
        victim_t v = victims[(c-back)%Hist];
        if (!race && v.valid && v.line == op.addr) begin
          race = 1;
          r.wait_trk = v.trk;
        end
      end

      if (race || parked[op.trk]) begin
        r.outcome = RES_WAIT_VICTIM;
      end else if (op.kind == OP_REQ && (unknown_hit || (hit < 0 && broadcast && !rcv))) begin
        r.outcome = RES_NEED_RECOVER;
      end else if (rcv) begin
        // recovery tracker: rewrites a way that is still UNKNOWN, and nothing else
        r.outcome = RES_DONE;
        if (op.kind == OP_REBUILD && unknown_hit) begin
          write = 1;
          hold = 1;
          target = hit;
          r.way = way_t'(hit);
          r.way_valid = rb_valid;
          model_row[set][hit] = rb_valid ? rb : empty_entry();
        end
      end else begin
        if (op.kind == OP_REBUILD && (unknown_hit || (hit < 0 && rb_valid))) begin
          cur = rb;
        end else if (hit >= 0) begin
          cur = model_row[set][hit];
        end else begin
          cur = empty_entry();
        end
        have = cur.valid;
        owned = have && (cur.state == SF_EM || cur.state == SF_O);
        holders = have ? holders_of(cur) : '0;
        obit = agent_mask_t'(1) << cur.owner;

        // protocol table
        nxt = cur;
        nxt.valid = 1;
        nxt.lost = 0;
        nxt.tag = tag;
        nxt_valid = 1;
        r.cpl = CPL_DAT;
        case (op.op)
          REQ_GETS: begin
            if (!have) begin
              r.mem_read = 1;
              r.grant = GRANT_E;
              nxt.state = SF_EM;
              nxt.owner = op.agent;
              nxt.coarse = 0;
              nxt.mask = '0;
            end else if (cur.state == SF_S) begin
              r.mem_read = 1;
              r.grant = GRANT_S;
              nxt = add_sharer(nxt, op.agent);
            end else if (cur.owner == op.agent) begin
              r.mem_read = 1;
              if (holders == 0) begin
                r.grant   = GRANT_E;
                nxt.state = SF_EM;
              end else begin
                r.grant = GRANT_S;
                nxt.state = SF_S;
                nxt.owner = '0;
                nxt = add_sharer(nxt, op.agent);
              end
            end else begin
              r.fwd_valid = 1;
              r.fwd_op = SNP_FWD_S;
              r.fwd_agent = cur.owner;
              r.cpl = CPL_FWD;
              r.grant = GRANT_S;
              nxt.state = SF_O;
              nxt = add_sharer(nxt, op.agent);
            end
          end
          REQ_PUTX: begin
            r.grant = GRANT_I;
            if (owned && cur.owner == op.agent) begin
              r.cpl = CPL_WB_GO;
              if (cur.state == SF_EM) begin
                nxt_valid = 0;
              end else begin
                nxt.state = SF_S;
                nxt.owner = '0;
              end
            end else begin
              r.cpl = CPL_WB_STALE;
              nxt_valid = have;
            end
          end
          default: begin
            r.grant = GRANT_M;
            if (op.op == REQ_UPG && have &&
                ((owned && cur.owner == op.agent) || (!cur.coarse && cur.mask[op.agent]))) begin
              r.cpl = CPL_COMP_UPG;
              r.inv_mask = (holders | (owned ? obit : '0)) & ~rbit;
            end else if (!have || cur.state == SF_S || cur.owner == op.agent) begin
              r.mem_read = 1;
              r.inv_mask = holders & ~rbit;
            end else begin
              r.fwd_valid = 1;
              r.fwd_op = SNP_FWD_X;
              r.fwd_agent = cur.owner;
              r.cpl = CPL_FWD;
              r.inv_mask = holders & ~rbit & ~obit;
            end
            nxt.state  = SF_EM;
            nxt.owner  = op.agent;
            nxt.coarse = 0;
            nxt.mask   = '0;
          end
        endcase
        r.inv_mask &= ~failed_mask;
        if (nxt.state == SF_S) nxt.owner = '0;

        // failed forward owner: memory data, poisoned
        if (r.fwd_valid && failed_mask[r.fwd_agent]) begin
          r.fwd_valid = 0;
          r.mem_read = 1;
          r.cpl = CPL_DAT;
          r.poison = 1;
        end

        // way: hit, LOST way for a found line, invalid, unheld LOST, PLRU
        r.outcome = RES_DONE;
        if (hit >= 0) begin
          target = hit;
        end else if (found && lost_way >= 0) begin
          target = lost_way;
        end else if (!nxt_valid) begin
          target = -1;
        end else if (invalid_way >= 0) begin
          target = invalid_way;
        end else if (reuse_way >= 0) begin
          target = reuse_way;
          reuse  = 1;
        end else begin
          way_mask_t eligible = '0;
          for (int w = 0; w < SfWays; w++) begin
            entry_t e = model_row[set][w];
            eligible[w] = e.valid && !e.lost && e.state != SF_UNKNOWN && !excluded[w];
          end
          victim = plru_pick(model_plru[set], eligible);
          if (victim < 0) begin
            r.outcome = RES_WAIT_SET;
            if (post_way >= 0) begin
              exp_post.push_back('{due: c + 1, addr: {model_row[set][post_way].tag, set_t'(set)}
                                 });
            end
          end else if (!binv_avail) begin
            r.outcome = RES_WAIT_BINV;
          end else begin
            entry_t ve = model_row[set][victim];
            bit vowned = ve.state == SF_EM || ve.state == SF_O;
            target = victim;
            r.binv_valid = 1;
            r.binv_trk = binv_trk;
            r.binv_addr = {ve.tag, set_t'(set)};
            r.binv_mask = (holders_of(ve) |
                           (vowned ? agent_mask_t'(1) << ve.owner : '0)) & ~failed_mask;
            r.binv_owner_valid = vowned && !failed_mask[ve.owner];
            r.binv_poison = vowned && failed_mask[ve.owner];
            r.binv_owner = vowned ? ve.owner : '0;
            victims[c%Hist] = '{valid: 1, line: r.binv_addr, trk: binv_trk};
          end
        end

        if (r.outcome != RES_DONE) begin
          r.fwd_valid = 0;
          r.fwd_agent = '0;
          r.inv_mask = '0;
          r.mem_read = 0;
          r.cpl = CPL_NONE;
          r.grant = GRANT_I;
          r.poison = 0;
        end else begin
          write = 1;
          if (reuse && model_count[set] != CountMax) begin
            model_count[set]++;
          end else if (found && lost_way < 0 && model_count[set] != 0 &&
                       model_count[set] != CountMax) begin
            model_count[set]--;
          end
          if (target >= 0) begin
            hold = 1;
            r.way = way_t'(target);
            r.way_valid = nxt_valid;
            model_row[set][target] = nxt_valid ? nxt : empty_entry();
            if (nxt_valid && op.op != REQ_PUTX) begin
              model_plru[set] = plru_touch(model_plru[set], target);
            end
          end
        end
      end
      exp_res.push_back('{due: c + 1, res: r});
    end

    writes[(c+1)%Hist] = '{valid: write, set: set, hold: hold, way: hold ? target : 0};
  endtask

  // MODEL: ROW WRITE AND INJECTION
  task automatic model_write(input int unsigned k);
    write_t wr = writes[k%Hist];
    bit apply = inj_valid && !inj_block && wr.valid;
    if (wr.valid) begin
      damage[wr.set] = '{default: '0};
    end
    if (apply) begin
      int w = wr.hold ? int'(wr.way) : 0;
      case (inj_word)
        ECC_WORD_TAG:
        if (inj_double) damage[wr.set].tag2[w] = 1;
        else damage[wr.set].tag1[w] = 1;
        ECC_WORD_STATE:
        if (inj_double) damage[wr.set].state2[w] = 1;
        else damage[wr.set].state1[w] = 1;
        ECC_WORD_PAIR:
        if (inj_double) begin
          damage[wr.set].tag2[w]   = 1;
          damage[wr.set].tag2[w^1] = 1;
        end else begin
          damage[wr.set].tag1[w]   = 1;
          damage[wr.set].tag1[w^1] = 1;
        end
        default:
        if (inj_double) damage[wr.set].parity2 = 1;
        else damage[wr.set].parity1 = 1;
      endcase
      exp_inj.push_back(k + 1);
      inj_block = 1;
    end else if (!inj_valid) begin
      inj_block = 0;
    end
  endtask

  // OUTPUT CHECKS
  function automatic bit same_res(sf_result_t a, sf_result_t e);
    bit ok = a.kind == e.kind && a.trk == e.trk && a.outcome == e.outcome && a.op == e.op &&
        a.agent == e.agent && a.txn == e.txn && a.addr == e.addr && a.set == e.set &&
        a.way_valid == e.way_valid && a.fwd_valid == e.fwd_valid && a.inv_mask == e.inv_mask &&
        a.mem_read == e.mem_read && a.cpl == e.cpl && a.grant == e.grant &&
        a.binv_valid == e.binv_valid && a.poison == e.poison;
    if (e.way_valid) ok &= a.way == e.way;
    if (e.fwd_valid) ok &= a.fwd_op == e.fwd_op && a.fwd_agent == e.fwd_agent;
    if (e.binv_valid) begin
      ok &= a.binv_trk == e.binv_trk && a.binv_addr == e.binv_addr &&
          a.binv_mask == e.binv_mask && a.binv_owner_valid == e.binv_owner_valid &&
          a.binv_poison == e.binv_poison;
      if (e.binv_owner_valid) ok &= a.binv_owner == e.binv_owner;
    end
    if (e.outcome == RES_WAIT_VICTIM && !parked[e.trk]) ok &= a.wait_trk == e.wait_trk;
    return ok;
  endfunction

  function automatic bit same_entry(sf_debug_entry_t a, entry_t e, bit ue, int unsigned count);
    entry_t got;
    bit ok = a.tag_valid == e.valid && a.uncorrectable == ue && a.lost_count == count;
    if (!e.valid) return ok;
    got = decode_field(e, a.state.sharers);
    ok &= a.tag_lost == e.lost && a.tag == e.tag && a.state.state == e.state;
    if (e.state == SF_EM || e.state == SF_O) ok &= a.state.owner == e.owner;
    ok &= got.coarse == e.coarse && got.mask == e.mask;
    return ok;
  endfunction

  task automatic check_outputs(input int unsigned k);
    if (res_valid) begin
      res_log.push_back(res);
      last_res = res;
      if (exp_res.size() == 0 || exp_res[0].due != k) begin
        check(0, $sformatf("unexpected result at cycle %0d", k));
      end else begin
        check(same_res(res, exp_res[0].res), $sformatf(
              "result cycle %0d trk %0d: got %p, expected %p", k, res.trk, res, exp_res[0].res));
        void'(exp_res.pop_front());
      end
    end else if (exp_res.size() != 0 && exp_res[0].due == k) begin
      check(0, $sformatf("missing result at cycle %0d", k));
      void'(exp_res.pop_front());
    end

    if (err_valid) begin
      err_log.push_back(err);
      if (exp_err.size() == 0 || exp_err[0].due != k) begin
        check(0, $sformatf("unexpected error event %p at cycle %0d", err, k));
      end else begin
        err_evt_t e = exp_err[0].err;
        check(
            err.cls == e.cls && err.word == e.word && err.set == e.set && err.way == e.way &&
                  err.syndrome != 0 && err.addr == e.addr && err.agent == e.agent &&
                  err.idx == e.idx,
            $sformatf("error event cycle %0d: got %p, expected %p", k, err, e));
        void'(exp_err.pop_front());
      end
    end else if (exp_err.size() != 0 && exp_err[0].due == k) begin
      check(0, $sformatf("missing error event at cycle %0d", k));
      void'(exp_err.pop_front());
    end

    if (dbg_valid) begin
      if (exp_dbg.size() == 0 || exp_dbg[0].due != k) begin
        check(0, $sformatf("unexpected debug entry at cycle %0d", k));
      end else begin
        check(same_entry(dbg_entry, exp_dbg[0].entry, exp_dbg[0].uncorrectable, exp_dbg[0].count),
              $sformatf(
              "debug entry cycle %0d: got %p, expected %p count %0d",
              k,
              dbg_entry,
              exp_dbg[0].entry,
              exp_dbg[0].count
              ));
        void'(exp_dbg.pop_front());
      end
    end else if (exp_dbg.size() != 0 && exp_dbg[0].due == k) begin
      check(0, $sformatf("missing debug entry at cycle %0d", k));
      void'(exp_dbg.pop_front());
    end

    if (post_valid) begin
      post_log.push_back(post_addr);
      if (exp_post.size() == 0 || exp_post[0].due != k) begin
        check(0, $sformatf("unexpected post of line %0h at cycle %0d", post_addr, k));
      end else begin
        check(post_addr == exp_post[0].addr, $sformatf(
              "post cycle %0d: got line %0h, expected %0h", k, post_addr, exp_post[0].addr));
        void'(exp_post.pop_front());
      end
    end else if (exp_post.size() != 0 && exp_post[0].due == k) begin
      check(0, $sformatf("missing post at cycle %0d", k));
      void'(exp_post.pop_front());
    end

    if (inj_done) begin
      check(exp_inj.size() != 0 && exp_inj[0] == k, $sformatf("unexpected inj_done at %0d", k));
      if (exp_inj.size() != 0) void'(exp_inj.pop_front());
    end else if (exp_inj.size() != 0 && exp_inj[0] == k) begin
      check(0, $sformatf("missing inj_done at cycle %0d", k));
      void'(exp_inj.pop_front());
    end
  endtask

  // DRIVERS
  sf_op_t      queue_op [3] [$];
  int unsigned queue_gap[3] [$];
  int unsigned idle     [3];
  int unsigned accepted [3];

  initial begin
    for (int ch = 0; ch < 3; ch++) begin
      ch_valid[ch] = 1'b0;
      ch_op[ch] = '0;
      idle[ch] = 0;
      accepted[ch] = 0;
    end
    for (int s = 0; s < SfSets; s++) begin
      held_tb[s] = '0;
      damage[s] = '{default: '0};
      model_plru[s] = '0;
      model_count[s] = 0;
      for (int w = 0; w < SfWays; w++) model_row[s][w] = empty_entry();
    end
    for (int h = 0; h < Hist; h++) begin
      writes[h] = '{valid: 0, set: 0, hold: 0, way: 0};
      victims[h] = '{valid: 0, line: '0, trk: '0};
      held_at_d[h] = '0;
    end
  end

  // CYCLE LOOP
  always @(posedge clk) begin
    logic ready[3];
    bit took[3];
    bit busy[NumBanks];

    if (rst_n) begin
      ready[RplCh]   = rpl_ready;
      ready[NewCh]   = new_op_ready;
      ready[MaintCh] = maint_ready;

      // entrance rule
      for (int b = 0; b < NumBanks; b++) busy[b] = 0;
      if (writes[cyc%Hist].valid) busy[writes[cyc%Hist].set%NumBanks] = 1;
      begin
        bit exp_rpl;
        bit rpl_go;
        bit exp_new;
        bit new_go;
        bit exp_maint;
        exp_rpl = init_done && !busy[set_bank(local_set(ch_op[RplCh].addr))];
        rpl_go = ch_valid[RplCh] && exp_rpl;
        exp_new = init_done && !rpl_go && !busy[set_bank(local_set(ch_op[NewCh].addr))];
        new_go = ch_valid[NewCh] && exp_new;
        exp_maint = init_done && !rpl_go && !new_go &&
            !busy[set_bank(local_set(ch_op[MaintCh].addr))];
        if (rpl_ready != exp_rpl || new_op_ready != exp_new || maint_ready != exp_maint) begin
          check(0, $sformatf(
                "ready rpl %0b new %0b maint %0b at cycle %0d, expected %0b %0b %0b",
                rpl_ready,
                new_op_ready,
                maint_ready,
                cyc,
                exp_rpl,
                exp_new,
                exp_maint
                ));
        end
        if (issue_valid != (rpl_go || new_go) ||
            (issue_valid && issue_trk != (rpl_go ? ch_op[RplCh].trk : ch_op[NewCh].trk))) begin
          check(0, $sformatf("issue at cycle %0d", cyc));
        end
      end

      // accepted ops
      for (int ch = 0; ch < 3; ch++) begin
        took[ch] = ch_valid[ch] && ready[ch];
        if (took[ch]) begin
          inflight.push_back('{op: ch_op[ch], e: cyc});
          accepted[ch]++;
        end
      end

      model_write(cyc);

      held_at_d[cyc%Hist] = '0;
      foreach (inflight[i]) begin
        if (inflight[i].e + 1 == cyc) held_at_d[cyc%Hist] = held_tb[local_set(inflight[i].op.addr)];
      end

      writes[(cyc+1)%Hist].valid = 0;
      if (inflight.size() != 0 && inflight[0].e + 2 == cyc) begin
        model_commit(inflight[0], cyc);
        void'(inflight.pop_front());
      end else begin
        victims[cyc%Hist].valid = 0;
      end

      check_outputs(cyc);

      // next inputs
      for (int ch = 0; ch < 3; ch++) begin
        if (took[ch] || !ch_valid[ch]) begin
          if (took[ch]) idle[ch] = 0;
          if (queue_op[ch].size() != 0 && idle[ch] >= queue_gap[ch][0]) begin
            ch_valid[ch] <= 1'b1;
            ch_op[ch] <= queue_op[ch].pop_front();
            void'(queue_gap[ch].pop_front());
          end else begin
            ch_valid[ch] <= 1'b0;
            idle[ch]++;
          end
        end
      end
      cyc++;
    end
  end

  // STIMULUS HELPERS
  int unsigned txn_count = 0;
  int unsigned trk_count = 0;

  function automatic local_addr_t line(int unsigned set, int unsigned tag);
    return {tag_t'(tag), set_t'(set)};
  endfunction

  function automatic sf_op_t req(req_op_e kind, int unsigned agent, local_addr_t addr);
    sf_op_t o = '0;
    o.kind = OP_REQ;
    o.trk = trk_t'(trk_count % NumTrk);
    o.op = kind;
    o.agent = agent_t'(agent);
    o.txn = txn_t'(txn_count);
    o.addr = addr;
    trk_count++;
    txn_count++;
    return o;
  endfunction

  function automatic sf_op_t rebuild(req_op_e kind, int unsigned agent, local_addr_t addr,
                                     agent_mask_t holders, bit owner_valid, int unsigned owner);
    sf_op_t o = req(kind, agent, addr);
    o.kind = OP_REBUILD;
    o.rebuild_holders = holders;
    o.rebuild_owner_valid = owner_valid;
    o.rebuild_owner = agent_t'(owner);
    o.rebuild_owner_dirty = owner_valid;
    return o;
  endfunction

  function automatic sf_op_t maint(sf_op_kind_e kind, int unsigned set, int unsigned way);
    sf_op_t o = '0;
    o.kind = kind;
    o.addr = local_addr_t'(set);
    o.trk  = trk_t'(way);
    return o;
  endfunction

  task automatic send(int ch, sf_op_t op, int unsigned gap = 3);
    queue_op[ch].push_back(op);
    queue_gap[ch].push_back(gap);
  endtask

  task automatic drain();
    int quiet = 0;
    while (quiet < 8) begin
      @(negedge clk);
      if (queue_op[0].size() == 0 && queue_op[1].size() == 0 && queue_op[2].size() == 0 &&
          !ch_valid[0] && !ch_valid[1] && !ch_valid[2] && inflight.size() == 0 &&
          exp_res.size() == 0 && exp_err.size() == 0 && exp_dbg.size() == 0 &&
          exp_post.size() == 0 && exp_inj.size() == 0) begin
        quiet++;
      end else begin
        quiet = 0;
      end
    end
  endtask

  task automatic start(string name);
    drain();
    test_name = name;
    $display("[%0d] %s", cyc, name);
    res_log.delete();
    err_log.delete();
    post_log.delete();
    binv_avail = 1'b1;
    binv_trk = trk_t'(NumTrk - 1);
    parked = '0;
    failed_mask = '0;
    inj_valid = 1'b0;
    for (int s = 0; s < SfSets; s++) held_tb[s] = '0;
  endtask

  // One-shot op and its result, after the pipeline has drained.
  task automatic run(int ch, sf_op_t op);
    send(ch, op, 0);
    drain();
  endtask

  bit inj_seen = 0;

  always @(posedge clk) if (inj_done) inj_seen <= 1'b1;

  task automatic inject(ecc_word_e word, bit double_bit);
    @(negedge clk);
    inj_seen   = 0;
    inj_word   = word;
    inj_double = double_bit;
    inj_valid  = 1'b1;
  endtask

  task automatic inject_wait();
    while (!inj_seen) @(negedge clk);
    inj_valid = 1'b0;
  endtask

  // READ DAMAGE
  // Flips bits of one read of a tag row by forcing the RAM wrapper output during the op's D cycle.
  logic        [TagRowW-1:0] bank_tag_rdata[NumBanks];
  logic        [TagRowW-1:0] force_value;
  int unsigned               force_bank;
  event                      force_on;
  event                      force_off;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_force
    assign bank_tag_rdata[bank] = u_dut.g_bank[bank].u_bank.u_tag_ram.rdata_o;

    always @(force_on) begin
      if (force_bank == bank) force u_dut.g_bank[bank].u_bank.u_tag_ram.rdata_o = force_value;
    end

    always @(force_off) begin
      if (force_bank == bank) release u_dut.g_bank[bank].u_bank.u_tag_ram.rdata_o;
    end
  end

  task automatic run_damaged(int ch, sf_op_t op, logic [TagRowW-1:0] flips);
    int unsigned set = int'(local_set(op.addr));
    int unsigned count = accepted[ch];
    send(ch, op, 0);
    while (accepted[ch] == count) @(negedge clk);
    force_bank  = set % NumBanks;
    force_value = bank_tag_rdata[force_bank] ^ flips;
    ->force_on;
    for (int w = 0; w < SfWays; w++) begin
      if (flips[w*TagCodeW+:TagCodeW] != 0) damage[set].tag2[w] = 1;
    end
    if (flips[TagRowW-1:SfWays*TagCodeW] != 0) damage[set].parity2 = 1;
    @(negedge clk);
    ->force_off;
    drain();
  endtask

  function automatic logic [TagRowW-1:0] double_flip(int unsigned way);
    return TagRowW'(3) << (way * TagCodeW);
  endfunction

  // Fills ways of one set with lines owned by distinct agents, tags base..base+count-1.
  task automatic fill_set(int unsigned set, int unsigned base, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      send(NewCh, req(REQ_GETX, i % NumAgents, line(set, base + i)), 0);
    end
    drain();
  endtask


  // BACKDOOR PREDICTIONS
  function automatic int predict_victim(int unsigned set);
    way_mask_t eligible;
    for (int w = 0; w < SfWays; w++) begin
      entry_t e = model_row[set][w];
      eligible[w] = e.valid && !e.lost && e.state != SF_UNKNOWN && !held_tb[set][w];
    end
    return plru_pick(model_plru[set], eligible);
  endfunction


  function automatic bit res_seen(sf_outcome_e outcome);
    foreach (res_log[i]) if (res_log[i].outcome == outcome) return 1;
    return 0;
  endfunction

  // TESTS
  int unsigned agents_all;
  int unsigned steered = 0;

  task automatic test_protocol();
    local_addr_t l1 = line(8, 100);
    local_addr_t l2 = line(8, 101);
    local_addr_t l3 = line(8, 102);
    local_addr_t l4 = line(8, 103);
    start("protocol table");
    run(NewCh, req(REQ_GETS, 1, l1));  // miss: E
    run(NewCh, req(REQ_GETS, 1, l1));  // owner R, no sharers: E
    run(NewCh, req(REQ_GETS, 2, l1));  // owner X: FWD_S, O
    run(NewCh, req(REQ_GETS, 1, l1));  // owner R with sharers: S
    run(NewCh, req(REQ_GETS, 3, l1));  // S: add
    run(NewCh, req(REQ_UPG, 2, l1));  // exact sharer: COMP_UPG
    run(NewCh, req(REQ_GETS, 4, l1));  // FWD_S from 2
    run(NewCh, req(REQ_UPG, 4, l1));  // exact sharer with owner: INV to owner
    run(NewCh, req(REQ_GETS, 5, l1));
    run(NewCh, req(REQ_UPG, 4, l1));  // owner R in O: INV sharers
    run(NewCh, req(REQ_GETX, 6, l1));  // FWD_X, no sharers
    run(NewCh, req(REQ_GETS, 7, l1));
    run(NewCh, req(REQ_GETS, 8, l1));
    run(NewCh, req(REQ_GETX, 9, l1));  // FWD_X and INV minus owner
    run(NewCh, req(REQ_GETS, 10, l1));
    run(NewCh, req(REQ_GETX, 9, l1));  // owner R with sharers: memory, INV
    run(NewCh, req(REQ_PUTX, 3, l1));  // stale
    run(NewCh, req(REQ_PUTX, 9, l1));  // owner in EM: invalid
    run(NewCh, req(REQ_PUTX, 9, l1));  // miss: stale, no allocation
    run(NewCh, req(REQ_GETS, 1, l2));
    run(NewCh, req(REQ_GETS, 2, l2));
    run(NewCh, req(REQ_PUTX, 1, l2));  // owner in O: S with sharers kept
    run(NewCh, req(REQ_GETX, 3, l2));  // S: INV sharers
    run(NewCh, req(REQ_UPG, 4, l3));  // miss: as GETX
    run(NewCh, req(REQ_GETS, 5, l3));
    run(NewCh, req(REQ_UPG, 6, l3));  // not listed: as GETX with forward
    run(NewCh, req(REQ_GETX, 7, l4));  // miss: M
    run(NewCh, req(REQ_UPG, 7, l4));  // owner R in EM
    for (int a = 4; a < 10; a++) if (a != 7) run(NewCh, req(REQ_GETS, a, l4));
    run(NewCh, req(REQ_UPG, 7, l4));  // owner R, coarse sharers covering it (large)
    for (int a = 4; a < 10; a++) if (a != 7) run(NewCh, req(REQ_GETS, a, l4));
    run(NewCh, req(REQ_GETX, 12, l4));  // forward, INV leaves out the owner's own group bit
    for (int a = 0; a < 7; a++) run(NewCh, req(REQ_GETS, a, l2));  // overflow to coarse (large)
    run(NewCh, req(REQ_UPG, 3, l2));  // coarse never lists: as GETX (large)
    for (int a = 8; a < 11; a++) run(NewCh, req(REQ_GETS, a, l2));
    @(negedge clk);
    failed_mask = agent_mask_t'('b100100);
    run(NewCh, req(REQ_GETS, 1, l2));
    run(NewCh, req(REQ_GETX, 0, l2));  // INV without failed agents
    run(NewCh, req(REQ_GETS, 2, l2));  // forward to a live owner, failed requester
    run(NewCh, req(REQ_UPG, 5, l2));
    check(res_log.size() == 55, $sformatf("protocol results %0d", res_log.size()));
  endtask

  task automatic test_bypass();
    start("same-set bypass");
    // Misses one, two and three cycles apart to one set must take distinct ways.
    send(NewCh, req(REQ_GETS, 1, line(12, 1)), 0);
    send(NewCh, req(REQ_GETS, 2, line(12, 2)), 0);
    send(NewCh, req(REQ_GETS, 3, line(12, 3)), 1);
    send(NewCh, req(REQ_GETS, 4, line(12, 4)), 2);
    drain();
    // The same line one, two and three cycles apart sees every earlier commit.
    send(NewCh, req(REQ_GETS, 5, line(12, 1)), 0);
    send(NewCh, req(REQ_GETS, 6, line(12, 1)), 0);
    send(NewCh, req(REQ_GETS, 7, line(12, 1)), 1);
    send(NewCh, req(REQ_GETX, 8, line(12, 1)), 2);
    send(NewCh, req(REQ_GETS, 9, line(12, 1)), 0);
    send(NewCh, req(REQ_PUTX, 9, line(12, 1)), 1);
    send(NewCh, req(REQ_GETS, 10, line(12, 1)), 0);
    drain();
    // Back-to-back fill of a whole set, then evictions one and two cycles apart.
    for (int i = 0; i < SfWays; i++) send(NewCh, req(REQ_GETX, i % NumAgents, line(16, 20 + i)), 0);
    for (int i = 0; i < 6; i++) send(NewCh, req(REQ_GETS, 1, line(16, 40 + i)), i % 2);
    drain();
    check(res_seen(RES_DONE), "bypass results");
  endtask

  task automatic test_banks();
    int unsigned blocked = 0;
    start("bank conflicts and priority");
    for (int i = 0; i < 40; i++) begin
      send(RplCh, req(REQ_GETS, i % NumAgents, line(4 * (i % 3) + (i % 2), 200 + i)), i % 2);
      send(NewCh, req(REQ_GETS, (i + 1) % NumAgents, line(4 * (i % 5) + (i % 4), 300 + i)), 0);
      send(MaintCh, maint((i % 2) != 0 ? OP_SCRUB : OP_DEBUG, i % 8, i % SfWays), 0);
    end
    fork
      begin
        drain();
      end
      begin
        for (int c = 0; c < 200; c++) begin
          @(posedge clk);
          if (ch_valid[RplCh] && !rpl_ready && init_done && (new_op_ready || maint_ready))
            blocked++;
        end
      end
    join
    check(blocked > 0, $sformatf("a lower-priority op passed a blocked one (%0d times)", blocked));
    check(accepted[RplCh] >= 40 && accepted[NewCh] >= 40, "all ops accepted");
  endtask

  task automatic test_victims();
    int v;
    start("victim choice");
    fill_set(20, 500, SfWays);
    run(NewCh, req(REQ_PUTX, 3, line(20, 503)));  // way 3 invalid
    run(NewCh, req(REQ_GETS, 1, line(20, 600)));  // takes the invalid way
    check(last_res.way == 3 && !last_res.binv_valid, "invalid way first");
    run(NewCh, req(REQ_GETS, 2, line(20, 601)));  // PLRU victim with an owner
    check(last_res.binv_valid && last_res.binv_owner_valid, "PLRU victim with owner");
    // S victim: make every way shared, then evict
    for (int w = 0; w < SfWays; w++) begin
      if (model_row[20][w].valid)
        run(NewCh, req(REQ_PUTX, int'(model_row[20][w].owner), {model_row[20][w].tag, set_t'(20)}));
    end
    fill_set(20, 700, SfWays);
    for (int w = 0; w < SfWays; w++) begin
      run(NewCh, req(REQ_GETS, (w + 5) % NumAgents, {model_row[20][w].tag, set_t'(20)}));
      run(NewCh, req(REQ_PUTX, int'(model_row[20][w].owner), {model_row[20][w].tag, set_t'(20)}));
    end
    @(negedge clk);
    failed_mask = agent_mask_t'(1) << 5;
    run(NewCh, req(REQ_GETS, 1, line(20, 800)));
    check(last_res.binv_valid && !last_res.binv_owner_valid, "shared victim");
    @(negedge clk);
    failed_mask = '0;
    // held ways steer the victim
    v = predict_victim(20);
    @(negedge clk);
    held_tb[20][v] = 1'b1;
    run(NewCh, req(REQ_GETS, 2, line(20, 801)));
    check(last_res.binv_valid && last_res.way != way_t'(v), "held way skipped");
    @(negedge clk);
    held_tb[20] = '1;
    run(NewCh, req(REQ_GETS, 3, line(20, 802)));
    check(last_res.outcome == RES_WAIT_SET, "all ways held: WAIT_SET");
    @(negedge clk);
    held_tb[20] = '0;
    binv_avail  = 1'b0;
    run(NewCh, req(REQ_GETS, 3, line(20, 802)));
    check(last_res.outcome == RES_WAIT_BINV, "no BINV tracker: WAIT_BINV");
    @(negedge clk);
    binv_avail = 1'b1;
    binv_trk   = trk_t'(NumTrk - 3);
    run(NewCh, req(REQ_GETS, 3, line(20, 802)));
    check(last_res.binv_valid && last_res.binv_trk == trk_t'(NumTrk - 3), "BINV tracker named");
    // With one eligible way, a second miss one or two cycles later must not take it again.
    for (int gap = 0; gap < 2; gap++) begin
      v = predict_victim(20);
      @(negedge clk);
      held_tb[20] = ~(way_mask_t'(1) << v);
      send(NewCh, req(REQ_GETX, 1, line(20, 850 + 2 * gap)), 0);
      send(NewCh, req(REQ_GETX, 2, line(20, 851 + 2 * gap)), gap);
      drain();
      check(last_res.outcome == RES_WAIT_SET, $sformatf(
            "way just committed is not eligible, gap %0d", gap));
      @(negedge clk);
      held_tb[20] = '0;
    end
    // evictions back to back and two apart exclude the way just committed
    for (int i = 0; i < 8; i++) send(NewCh, req(REQ_GETX, i, line(20, 900 + i)), i / 4);
    drain();
  endtask

  task automatic test_race();
    int v;
    local_addr_t victim_line;
    start("victim race");
    fill_set(24, 1000, SfWays);
    for (int gap = 0; gap < 2; gap++) begin
      v = predict_victim(24);
      victim_line = {model_row[24][v].tag, set_t'(24)};
      @(negedge clk);
      binv_trk = trk_t'(NumTrk - 2 - gap);
      send(NewCh, req(REQ_GETX, 1, line(24, 1100 + gap)), 0);
      send(NewCh, req(REQ_GETS, 2, victim_line), gap);
      drain();
      check(last_res.outcome == RES_WAIT_VICTIM && last_res.wait_trk == trk_t'(NumTrk - 2 - gap),
            $sformatf("victim line in E or D, gap %0d", gap));
    end
    begin
      sf_op_t op = req(REQ_GETS, 3, line(24, 1200));
      @(negedge clk);
      parked[op.trk] = 1'b1;
      run(NewCh, op);
      check(last_res.outcome == RES_WAIT_VICTIM, "parked tracker");
      @(negedge clk);
      parked = '0;
    end
  endtask

  task automatic test_ecc();
    local_addr_t la = line(28, 1300);
    local_addr_t lb = line(28, 1301);
    int unsigned err_count;
    start("ECC single-bit correction");
    for (int word = 0; word < 3; word++) begin
      inject(ecc_word_e'(word), 1'b0);
      run(NewCh, req(REQ_GETS, 1, line(28, 1310 + word)));
      inject_wait();
      err_count = err_log.size();
      run(NewCh, req(REQ_GETS, 2, line(28, 1310 + word)));
      check(
          err_log.size() == err_count + 1 && err_log[err_count].cls == ERR_SF_CE &&
                err_log[err_count].word == ecc_word_e'(word),
          $sformatf("CE word %0d", word));
      run(NewCh, req(REQ_GETS, 3, line(28, 1310 + word)));
      check(err_log.size() == err_count + 1, "corrected row written back");
    end

    start("ECC double-bit state word");
    inject(ECC_WORD_STATE, 1'b1);
    run(NewCh, req(REQ_GETX, 4, la));
    inject_wait();
    run(NewCh, req(REQ_GETS, 5, la));
    check(last_res.outcome == RES_NEED_RECOVER, "hit on UNKNOWN needs recovery");
    run(MaintCh, maint(OP_DEBUG, 28, int'(last_res.way)));
    run(RplCh, rebuild(REQ_GETS, 5, la, agent_mask_t'(1) << 4, 1'b1, 4));
    check(last_res.outcome == RES_DONE && last_res.fwd_valid, "rebuild into the UNKNOWN way");
    inject(ECC_WORD_STATE, 1'b1);
    run(NewCh, req(REQ_GETX, 6, lb));
    inject_wait();
    run(RplCh, rebuild(REQ_PUTX, 6, lb, agent_mask_t'(1) << 6, 1'b1, 6));
    check(last_res.cpl == CPL_WB_GO, "rebuilt PUTX from the owner");
    inject(ECC_WORD_STATE, 1'b1);
    run(NewCh, req(REQ_GETS, 7, line(28, 1302)));
    inject_wait();
    run(RplCh, rebuild(REQ_GETS, 7, line(28, 1302), '0, 1'b0, 0));
    check(last_res.grant == GRANT_E, "rebuild with no holders");

    start("ECC double-bit tag word");
    inject(ECC_WORD_TAG, 1'b1);
    run(NewCh, req(REQ_GETX, 8, line(28, 1303)));
    inject_wait();
    run(NewCh, req(REQ_GETS, 9, line(28, 1303)));
    check(last_res.outcome == RES_DONE && last_res.fwd_valid, "tag rebuilt from parity");
    inject(ECC_WORD_PARITY, 1'b1);
    run(NewCh, req(REQ_GETS, 10, line(28, 1303)));
    inject_wait();
    run(NewCh, req(REQ_GETS, 11, line(28, 1303)));
    run(NewCh, req(REQ_GETS, 12, line(28, 1303)));

    start("two tag words lost");
    fill_set(32, 1400, SfWays);
    run_damaged(NewCh, req(REQ_GETS, 1, line(32, 1500)), double_flip(1) | (double_flip(4) << 2));
    check(last_res.outcome == RES_NEED_RECOVER, "miss in a set with LOST ways");
    run(MaintCh, maint(OP_DEBUG, 32, 1));
    run(NewCh, req(REQ_GETS, 2, line(32, 1402)));
    check(last_res.outcome == RES_DONE, "hit beside LOST ways");
    run(RplCh, rebuild(REQ_GETS, 3, line(32, 1404), agent_mask_t'(1) << 4, 1'b1, 4));
    check(last_res.outcome == RES_DONE && last_res.way == 1, "rebuild into a LOST way");
    run(RplCh, rebuild(REQ_GETS, 3, line(32, 1501), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE, "rebuild with no holders allocates");
    run(RplCh, rebuild(REQ_GETX, 5, line(32, 1401), 'b1110, 1'b0, 0));
    run(MaintCh, maint(OP_DEBUG, 32, 4));
    run(NewCh, req(REQ_GETS, 1, line(32, 1500)));

    start("tag and parity lost");
    fill_set(36, 1600, 3);
    run_damaged(MaintCh, maint(OP_DEBUG, 36, 2), double_flip(2) | double_flip(SfWays));
    run(NewCh, req(REQ_GETS, 1, line(36, 1602)));
    check(last_res.outcome == RES_NEED_RECOVER, "tag lost with its parity word");

    start("tag lost on an UNKNOWN way");
    inject(ECC_WORD_STATE, 1'b1);
    run(NewCh, req(REQ_GETX, 1, line(44, 1800)));
    inject_wait();
    run(NewCh, req(REQ_GETS, 2, line(44, 1800)));
    run_damaged(NewCh, req(REQ_GETS, 3, line(44, 1801)), double_flip(0));
    check(last_res.outcome == RES_DONE,
          "rebuilt UNKNOWN way keeps its tag, the set is not in broadcast");
    run(MaintCh, maint(OP_DEBUG, 44, 0));
    check(
        dbg_entry.tag_valid && !dbg_entry.tag_lost && dbg_entry.tag == tag_t'(1800) &&
              dbg_entry.state.state == SF_UNKNOWN,
        "UNKNOWN way rebuilt with its tag");
    run(NewCh, req(REQ_GETS, 4, line(44, 1800)));
    check(last_res.outcome == RES_NEED_RECOVER, "rebuilt UNKNOWN way still needs recovery");
    run(RplCh, rebuild(REQ_GETS, 5, line(44, 1800), 'b1100, 1'b0, 0));
    run(MaintCh, maint(OP_DEBUG, 44, 0));

    start("scrub and debug");
    inject(ECC_WORD_STATE, 1'b0);
    run(NewCh, req(REQ_GETS, 1, line(40, 1700)));
    inject_wait();
    err_count = err_log.size();
    run(MaintCh, maint(OP_SCRUB, 40, 0));
    run(MaintCh, maint(OP_SCRUB, 40, 0));
    check(err_log.size() == err_count + 1, "scrub corrects once");
    for (int w = 0; w < SfWays; w++) send(MaintCh, maint(OP_DEBUG, 40, w), w % 3);
    send(NewCh, req(REQ_GETS, 2, line(40, 1700)), 0);
    send(MaintCh, maint(OP_DEBUG, 40, 0), 0);
    drain();
  endtask

  // LOST WAYS AND THE LOST-LINE COUNT
  function automatic sf_op_t rcv_req(local_addr_t addr);
    return req(REQ_RCV, 0, addr);
  endfunction

  function automatic sf_op_t rcv_rebuild(local_addr_t addr, agent_mask_t holders, bit owner_valid,
                                         int unsigned owner);
    return rebuild(REQ_RCV, 0, addr, holders, owner_valid, owner);
  endfunction

  // One op whose row write carries an injection.
  task automatic run_injected(int ch, sf_op_t op, ecc_word_e word, bit double_bit);
    inject(word, double_bit);
    run(ch, op);
    check(inj_seen, $sformatf("op on line %0h wrote no row for the injection", op.addr));
    inj_valid = 1'b0;
    @(negedge clk);
  endtask

  // Line of a known way of the set, for an op that hits and writes that way.
  function automatic local_addr_t way_line(int unsigned set, int unsigned way);
    check(
        model_row[set][way].valid && !model_row[set][way].lost &&
              model_row[set][way].state != SF_UNKNOWN,
        $sformatf("way %0d of set %0d known", way, set));
    return {model_row[set][way].tag, set_t'(set)};
  endfunction

  task automatic debug_way(int unsigned set, int unsigned way);
    run(MaintCh, maint(OP_DEBUG, set, way));
  endtask

  task automatic test_lost_count();
    int unsigned set = 48;
    local_addr_t lost_line;
    start("lost-line count");
    fill_set(set, 3000, SfWays);
    run_injected(NewCh, req(REQ_GETS, 2, line(set, 3002)), ECC_WORD_PAIR, 1'b1);
    debug_way(set, 2);
    check(dbg_entry.tag_valid && dbg_entry.tag_lost && dbg_entry.lost_count == 0,
          "pair injection: way 2 LOST, count 0");
    debug_way(set, 3);
    check(dbg_entry.tag_lost && dbg_entry.state.state == SF_UNKNOWN, "pair injection: way 3 LOST");

    run(NewCh, req(REQ_GETS, 5, line(set, 3100)));
    check(last_res.outcome == RES_NEED_RECOVER, "miss beside LOST ways at count 0 is recovered");
    run(NewCh, req(REQ_PUTX, 5, line(set, 3101)));
    check(last_res.outcome == RES_NEED_RECOVER, "PUTX miss in broadcast mode is recovered");
    run(NewCh, req(REQ_GETS, 6, line(set, 3000)));
    check(last_res.outcome == RES_DONE, "hit beside LOST ways");

    run(RplCh, rebuild(REQ_GETS, 5, line(set, 3100), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE && last_res.way == 2 && !last_res.binv_valid,
          "LOST way reused without a snoop");
    debug_way(set, 2);
    check(dbg_entry.lost_count == 1 && !dbg_entry.tag_lost, "reuse counts the line: count 1");
    run(RplCh, rebuild(REQ_GETX, 7, line(set, 3102), '0, 1'b0, 0));
    check(last_res.way == 3 && !last_res.binv_valid, "second LOST way reused");
    debug_way(set, 3);
    check(dbg_entry.lost_count == 2, "count 2");

    run(NewCh, req(REQ_GETS, 8, line(set, 3103)));
    check(last_res.outcome == RES_NEED_RECOVER, "count alone keeps the set in broadcast");
    run(RplCh, rebuild(REQ_GETS, 8, line(set, 3002), agent_mask_t'(1) << 2, 1'b1, 2));
    check(last_res.outcome == RES_DONE && last_res.binv_valid && last_res.fwd_valid,
          "line found with holders and no LOST way allocates normally");
    debug_way(set, 0);
    check(dbg_entry.lost_count == 1, "found line leaves the count: count 1");
    run(RplCh, rebuild(REQ_GETS, 9, line(set, 3003), agent_mask_t'(1) << 3, 1'b1, 3));
    debug_way(set, 0);
    check(dbg_entry.lost_count == 0, "count back to 0");
    run(NewCh, req(REQ_GETS, 10, line(set, 3104)));
    check(last_res.outcome == RES_DONE, "miss at count 0 without LOST ways allocates");
    run(RplCh, rebuild(REQ_GETS, 11, line(set, 3105), agent_mask_t'(1) << 4, 1'b0, 0));
    debug_way(set, 0);
    check(dbg_entry.lost_count == 0, "count does not wrap below 0");

    // the parity word of the set fails: count saturates and stays
    run_injected(NewCh, req(REQ_GETS, 12, way_line(set, 0)), ECC_WORD_PARITY, 1'b1);
    debug_way(set, 0);
    check(dbg_entry.lost_count == LostCountMax, "parity-word error sets the count to its maximum");
    run(NewCh, req(REQ_GETS, 12, line(set, 3106)));
    check(last_res.outcome == RES_NEED_RECOVER, "miss at maximum count is recovered");
    run(RplCh, rebuild(REQ_GETS, 12, line(set, 3106), agent_mask_t'(1) << 13, 1'b0, 0));
    debug_way(set, 0);
    check(dbg_entry.lost_count == LostCountMax, "maximum is never decremented");
    lost_line = way_line(set, 4);
    run_injected(NewCh, req(REQ_GETS, 6, lost_line), ECC_WORD_PAIR, 1'b1);
    run(NewCh, req(REQ_GETS, 14, lost_line));
    check(last_res.outcome == RES_NEED_RECOVER, "line of a LOST way misses");
    run(RplCh, rebuild(REQ_GETS, 14, line(set, 3107), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE && !last_res.binv_valid, "LOST reuse at the maximum");
    run(RplCh, rebuild(REQ_GETS, 14, lost_line, 'b1000001, 1'b0, 0));
    check(last_res.outcome == RES_DONE && !last_res.binv_valid, "found line goes into a LOST way");
    debug_way(set, 0);
    check(dbg_entry.lost_count == LostCountMax, "count stays at its maximum");
  endtask

  task automatic test_lost_rewrites();
    int unsigned set = 52;
    start("parity and tag errors on LOST ways");
    fill_set(set, 3200, SfWays);
    run_injected(NewCh, req(REQ_GETS, 4, line(set, 3204)), ECC_WORD_PAIR, 1'b1);
    debug_way(set, 4);
    run_injected(NewCh, req(REQ_GETS, 0, line(set, 3200)), ECC_WORD_PARITY, 1'b1);
    debug_way(set, 4);
    check(dbg_entry.tag_lost && dbg_entry.lost_count == LostCountMax,
          "parity-word error keeps LOST ways and sets the count");
    debug_way(set, 5);
    check(dbg_entry.tag_lost, "both LOST ways kept");
    run_damaged(MaintCh, maint(OP_DEBUG, set, 4), double_flip(4));
    check(dbg_entry.tag_lost && dbg_entry.uncorrectable, "LOST way rebuilt from parity stays LOST");
    run_damaged(MaintCh, maint(OP_DEBUG, set, 6), double_flip(4) | double_flip(6));
    check(dbg_entry.tag_lost, "two tag words fail: second way LOST");
    debug_way(set, 4);
    check(dbg_entry.tag_lost, "two tag words fail: LOST way stays LOST");
    run_damaged(MaintCh, maint(OP_DEBUG, set, 0), double_flip(0) | double_flip(1));
    debug_way(set, 1);
    check(dbg_entry.tag_lost, "two tag words fail: both LOST");

    start("pair injection, single bits");
    fill_set(set + 1, 3300, 4);
    run_injected(NewCh, req(REQ_GETS, 2, line(set + 1, 3302)), ECC_WORD_PAIR, 1'b0);
    run(NewCh, req(REQ_GETS, 9, line(set + 1, 3303)));
    check(
        err_log.size() == 1 && err_log[0].cls == ERR_SF_CE && err_log[0].word == ECC_WORD_TAG &&
              err_log[0].way == 2,
        "pair of single-bit errors corrected");
    check(last_res.outcome == RES_DONE && last_res.fwd_valid, "hit on the corrected neighbour");
    run_injected(NewCh, req(REQ_PUTX, 9, line(set + 1, 3310)), ECC_WORD_PAIR, 1'b1);
    debug_way(set + 1, 0);
    check(dbg_entry.tag_lost, "write that commits no way injects into ways 0 and 1");
    debug_way(set + 1, 1);
    check(dbg_entry.tag_lost, "way 1 LOST");
  endtask

  task automatic test_full_of_unknown();
    int unsigned set = 56;
    start("set of UNKNOWN ways: posts");
    fill_set(set, 4000, SfWays);
    for (int unsigned w = 0; w < SfWays; w++) begin
      run_injected(NewCh, req(REQ_GETS, w % NumAgents, line(set, 4000 + w)), ECC_WORD_STATE, 1'b1);
    end
    post_log.delete();
    run(NewCh, req(REQ_GETS, 1, line(set, 4100)));
    check(last_res.outcome == RES_WAIT_SET, "no way but UNKNOWN ones: WAIT_SET");
    check(post_log.size() == 1 && post_log[0] == line(set, 4000), "lowest UNKNOWN way posted");
    @(negedge clk);
    held_tb[set][0] = 1'b1;
    post_log.delete();
    run(RplCh, req(REQ_GETS, 1, line(set, 4100)));
    check(post_log.size() == 1 && post_log[0] == line(set, 4001), "held UNKNOWN way not posted");
    @(negedge clk);
    held_tb[set] = '1;
    post_log.delete();
    run(RplCh, req(REQ_GETS, 1, line(set, 4100)));
    check(last_res.outcome == RES_WAIT_SET && post_log.size() == 0, "no post when all are held");
    post_log.delete();
    run(MaintCh, maint(OP_SCRUB, set, 0));
    check(post_log.size() == 0, "scrub posts no held way");
    @(negedge clk);
    held_tb[set] = 'b11;
    run(MaintCh, maint(OP_SCRUB, set, 0));
    check(post_log.size() == 1 && post_log[0] == line(set, 4002),
          "scrub posts an unheld UNKNOWN way");
    @(negedge clk);
    held_tb[set] = '0;
    // the posts are served on recovery trackers
    send(MaintCh, maint(OP_SCRUB, set, 0), 0);
    send(NewCh, req(REQ_GETS, 3, line(set, 4100)), 0);
    drain();

    start("recovery tracker ops");
    run(NewCh, rcv_req(line(set, 4000)));
    check(last_res.outcome == RES_NEED_RECOVER, "REQ_RCV hit on UNKNOWN needs recovery");
    run(RplCh, rcv_rebuild(line(set, 4000), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE && !last_res.way_valid && last_res.cpl == CPL_NONE,
          "REQ_RCV rebuild without holders invalidates the way");
    debug_way(set, 0);
    check(!dbg_entry.tag_valid, "way 0 invalid");
    run(RplCh, rcv_rebuild(line(set, 4001), agent_mask_t'(1) << 1, 1'b1, 1));
    check(last_res.outcome == RES_DONE && last_res.way_valid && last_res.way == 1,
          "REQ_RCV rebuild writes the rebuilt entry");
    debug_way(set, 1);
    check(dbg_entry.state.state == SF_EM && dbg_entry.state.owner == agent_t'(1),
          "rebuilt entry EM, owner 1");
    run(RplCh, rcv_rebuild(line(set, 4001), agent_mask_t'(1) << 2, 1'b0, 0));
    check(last_res.outcome == RES_DONE && !last_res.way_valid, "REQ_RCV rebuild of a known way");
    run(NewCh, rcv_req(line(set, 4001)));
    check(last_res.outcome == RES_DONE && last_res.cpl == CPL_NONE && !last_res.mem_read,
          "REQ_RCV hit on a known way");
    run(NewCh, rcv_req(line(set, 4200)));
    check(last_res.outcome == RES_DONE && !last_res.way_valid, "REQ_RCV miss");
    run(RplCh, rcv_rebuild(line(set, 4200), agent_mask_t'(1) << 2, 1'b0, 0));
    check(last_res.outcome == RES_DONE && !last_res.way_valid,
          "REQ_RCV rebuild miss never allocates");
    run(RplCh, req(REQ_GETS, 1, line(set, 4100)));
    check(last_res.outcome == RES_DONE && last_res.way == 0, "waiting request takes the freed way");

    start("LOST and UNKNOWN ways");
    run_injected(RplCh, rebuild(REQ_GETS, 2, line(set, 4002), agent_mask_t'(1) << 2, 1'b1, 2),
                 ECC_WORD_PAIR, 1'b1);
    run(NewCh, req(REQ_GETS, 5, line(set, 4300)));
    check(last_res.outcome == RES_NEED_RECOVER, "miss beside LOST ways");
    run(NewCh, rcv_req(line(set, 4300)));
    check(last_res.outcome == RES_DONE && !last_res.way_valid, "REQ_RCV miss in broadcast mode");
    @(negedge clk);
    held_tb[set][2] = 1'b1;
    run(RplCh, rebuild(REQ_GETS, 5, line(set, 4300), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE && last_res.way == 3 && !last_res.binv_valid,
          "unheld LOST way reused");
    @(negedge clk);
    held_tb[set] = 'b1111;
    post_log.delete();
    run(RplCh, rebuild(REQ_GETX, 6, line(set, 4301), '0, 1'b0, 0));
    check(last_res.outcome == RES_WAIT_SET && post_log.size() == 1 && post_log[0] == line(set, 4004
          ), "held LOST way not reused, UNKNOWN way posted");
    @(negedge clk);
    held_tb[set] = '0;
    run(RplCh, rebuild(REQ_GETX, 6, line(set, 4301), '0, 1'b0, 0));
    check(last_res.outcome == RES_DONE && last_res.way == 2, "LOST way reused once free");
    debug_way(set, 2);
    check(dbg_entry.lost_count == 2, "two reuses counted");
  endtask

  task automatic test_failed_owner();
    int unsigned set = 60;
    int v;
    agent_t owner;
    start("failed owners");
    run(NewCh, req(REQ_GETX, 3, line(set, 4400)));
    run(NewCh, req(REQ_GETS, 6, line(set, 4400)));
    @(negedge clk);
    failed_mask = agent_mask_t'(1) << 3;
    run(NewCh, req(REQ_GETS, 4, line(set, 4400)));
    check(
        !last_res.fwd_valid && last_res.mem_read && last_res.poison && last_res.cpl == CPL_DAT &&
              last_res.grant == GRANT_S,
        "GETS: no forward to a failed owner, poisoned memory data");
    run(NewCh, req(REQ_GETX, 5, line(set, 4400)));
    check(
        !last_res.fwd_valid && last_res.mem_read && last_res.poison && last_res.cpl == CPL_DAT &&
              last_res.grant == GRANT_M && last_res.inv_mask == ((agent_mask_t'(1) << 4) |
              (agent_mask_t'(1) << 6)),
        "GETX: no forward, INV to the other sharers");
    run(NewCh, req(REQ_GETS, 7, line(set, 4400)));
    check(last_res.fwd_valid && !last_res.poison, "forward to a live owner");
    @(negedge clk);
    failed_mask = '0;
    fill_set(set, 4500, SfWays);
    v = predict_victim(set);
    owner = model_row[set][v].owner;
    @(negedge clk);
    failed_mask = agent_mask_t'(1) << owner;
    run(NewCh, req(REQ_GETS, 9, line(set, 4600)));
    check(
        last_res.binv_valid && !last_res.binv_owner_valid && last_res.binv_poison &&
              !last_res.binv_mask[owner],
        "victim of a failed owner is poisoned");
    run(NewCh, req(REQ_GETS, 9, line(set, 4601)));
    check(last_res.binv_valid && !last_res.binv_poison, "victim of a live owner");
  endtask

  // Count carried by the bypass from W and from the row written the cycle before
  int unsigned count_from_w = 0;
  int unsigned count_from_last = 0;

  always @(posedge clk) begin
    if (u_dut.c_valid_q && u_dut.u_bypass.from_w && u_dut.w_count_q != 0) count_from_w++;
    if (u_dut.c_valid_q && !u_dut.u_bypass.from_w && u_dut.u_bypass.from_last &&
        u_dut.u_bypass.last_count_q != 0)
      count_from_last++;
  end

  task automatic test_bypass_count();
    int unsigned set = 84;
    start("bypass carries the count");
    for (int round = 0; round < 2; round++) begin
      fill_set(set + 4 * round, 5000, SfWays);
      run_injected(NewCh, req(REQ_GETS, 0, line(set + 4 * round, 5000)), ECC_WORD_PAIR, 1'b1);
      debug_way(set + 4 * round, 0);
      send(RplCh, rebuild(REQ_GETS, 1, line(set + 4 * round, 5100), '0, 1'b0, 0), 0);
      send(RplCh, rebuild(REQ_GETS, 2, line(set + 4 * round, 5101), '0, 1'b0, 0), round);
      send(RplCh, rebuild(REQ_GETS, 3, line(set + 4 * round, 5102), '0, 1'b0, 0), round);
      send(RplCh, rebuild(REQ_GETS, 4, line(set + 4 * round, 5000), 'b10001, 1'b0, 0), round);
      send(RplCh, rebuild(REQ_GETS, 5, line(set + 4 * round, 5001), 'b100001, 1'b0, 0), round);
      send(NewCh, req(REQ_GETS, 6, line(set + 4 * round, 5103)), 2);
      send(MaintCh, maint(OP_DEBUG, set + 4 * round, 0), 0);
      drain();
      debug_way(set + 4 * round, 1);
      check(dbg_entry.lost_count == 0, $sformatf("count back to 0, round %0d", round));
    end
    check(count_from_w > 0 && count_from_last > 0, $sformatf(
          "count bypassed from W %0d times and from the last row %0d times",
          count_from_w,
          count_from_last
          ));
  endtask

  task automatic test_random(int unsigned count);
    int unsigned seed = 32'h5eed_0001;
    int unsigned plusarg_seed;
    if ($value$plusargs("seed=%d", plusarg_seed)) seed = seed ^ plusarg_seed;
    start("random traffic");
    for (int unsigned i = 0; i < count; i++) begin
      int unsigned pick = $urandom(seed) % 100;
      int unsigned set = 64 + ($urandom % 6) * 3;
      local_addr_t addr = line(set, 2000 + $urandom % (SfWays + 6));
      req_op_e kind = req_op_e'($urandom % 4);
      int unsigned agent = $urandom % NumAgents;
      seed = 0;
      if ($urandom % 16 == 0) begin
        kind  = REQ_RCV;
        agent = 0;
      end
      if (pick < 70) begin
        send(NewCh, req(kind, agent, addr), $urandom % 3);
      end else if (pick < 85) begin
        agent_mask_t holders = '0;
        for (int k = 0; k < 4; k++) if (($urandom % 2) != 0) holders[$urandom%NumAgents] = 1'b1;
        send(RplCh, (pick < 80) ? req(kind, agent, addr) : rebuild(
             kind, agent, addr, holders, holders[agent], agent), $urandom % 4);
      end else begin
        send(MaintCh, maint((pick < 92) ? OP_SCRUB : OP_DEBUG, set, $urandom % SfWays),
             $urandom % 4);
      end
      if (i % 16 == 0) begin
        @(negedge clk);
        binv_avail = ($urandom % 4) != 0;
        binv_trk = trk_t'($urandom % NumTrk);
        parked = '0;
        if ($urandom % 8 == 0) parked[$urandom%NumTrk] = 1'b1;
        failed_mask  = ($urandom % 4 == 0) ? agent_mask_t'(1) << ($urandom % NumAgents) : '0;
        held_tb[set] = ($urandom % 3 == 0) ? way_mask_t'($urandom) : '0;
      end
      if (i % 97 == 0) begin
        drain();
        parked = '0;
        binv_avail = 1'b1;
        inject(ecc_word_e'($urandom % 4), ($urandom % 2) == 1);
        // An op that writes nothing leaves the injection armed, so keep trying, last with rebuilds,
        // which allocate even in a set in broadcast mode.
        for (int try_count = 0; try_count < 8 && !inj_seen; try_count++) begin
          if (try_count < 6) begin
            send(NewCh, req(REQ_GETS, agent, line(set, 2000 + $urandom % 40)), 0);
          end else begin
            send(RplCh, rebuild(
                 REQ_GETS, agent, line(100 + try_count, 2000 + $urandom % 40), '0, 1'b0, 0), 0);
          end
          drain();
        end
        inject_wait();
      end
      if (i % 200 == 199) drain();
    end
    drain();
  endtask

  // MAIN
  initial begin
    int unsigned sweep_cycles;
    binv_avail = 1'b1;
    binv_trk = trk_t'(NumTrk - 1);
    parked = '0;
    failed_mask = '0;
    inj_valid = 1'b0;
    inj_word = ECC_WORD_TAG;
    inj_double = 1'b0;
    repeat (4) @(negedge clk);
    send(NewCh, req(REQ_GETS, 1, line(5, 7)), 0);
    send(MaintCh, maint(OP_DEBUG, 5, 0), 0);
    rst_n = 1'b1;
    sweep_cycles = 0;
    while (!init_done) begin
      @(negedge clk);
      sweep_cycles++;
    end
    test_name = "initialization sweep";
    check(sweep_cycles == RowsPerBank, $sformatf("sweep took %0d cycles", sweep_cycles));
    check(accepted[NewCh] == 0 && accepted[MaintCh] == 0, "no op accepted during the sweep");
    drain();
    check(accepted[NewCh] == 1 && accepted[MaintCh] == 1, "ops accepted after the sweep");

    test_protocol();
    test_bypass();
    test_banks();
    test_victims();
    test_race();
    test_ecc();
    test_lost_count();
    test_lost_rewrites();
    test_full_of_unknown();
    test_failed_owner();
    test_bypass_count();
    test_random(4000);
    start("end");

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "%0d passed, %0d failed", passed, failed);
    $finish;
  end

  initial begin
    #2000000;
    $display("%0d passed, %0d failed", passed, failed + 1);
    $fatal(1, "watchdog expired");
  end

endmodule
