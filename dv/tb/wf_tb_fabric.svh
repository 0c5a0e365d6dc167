class wf_tb_fabric;

  typedef struct {
    longint    due;
    req_flit_t flit;
  } req_item_t;

  typedef struct {
    longint       due;
    rsp_in_flit_t flit;
    bit           forged;
  } rsp_in_item_t;

  typedef struct {
    longint       due;
    dat_in_flit_t flit;
    bit           forged;
  } dat_in_item_t;

  typedef struct {
    longint    due;
    int        agent;
    int        slot;
    snp_flit_t flit;
  } snp_item_t;

  typedef struct {
    longint        due;
    rsp_out_flit_t flit;
  } rsp_out_item_t;

  typedef struct {
    longint        due;
    dat_out_flit_t flit;
  } dat_out_item_t;

  typedef struct {
    longint   due;
    fwd_msg_t msg;
  } fwd_item_t;

  typedef struct {
    longint due;
    int     kind;  // 0 and 1 REQ classes, 2 DAT in
  } credit_item_t;

  wf_tb_cfg      cfg;
  wf_tb_rand     rng;
  wf_tb_agent    agents               [];
  longint        now;

  req_item_t     req_q                [$            ];
  rsp_in_item_t  rsp_in_q             [$            ];
  dat_in_item_t  dat_in_q             [$            ];
  snp_item_t     snp_q                [$            ];
  rsp_out_item_t rsp_out_q            [$            ];
  dat_out_item_t dat_out_q            [$            ];
  fwd_item_t     fwd_q                [$            ];
  credit_item_t  credit_q             [$            ];

  // CREDITS
  int            req_credits          [NumReqClasses];
  int            req_credits_seen     [NumReqClasses];
  int            dat_in_credits;
  int            dat_in_credits_seen;
  int            snp_home_credits;
  int            dat_out_home_credits;
  int            snp_to_return;
  int            dat_out_to_return;
  int            snp_slot_copies[int];
  int            next_slot;
  bit            started;
  longint        first_credit_cycle;
  int unsigned   snp_after_fail;  // SNP flits checked against the failed-agent mask

  // SNP AND DAT-OUT CREDITS FROM THE FIRST ALLOWED CYCLE
  // The fabric returns them from CreditFirstEdge clock edges after rst_ni rises, without waiting
  // for the REQ credits, and every reset ends an epoch in which the home must have used them all.
  localparam int CreditFirstEdge = 2;
  bit            early_credits = 0;
  longint        rise_cycle = -1;
  longint        early_cycle;
  int            snp_peak;  // SNP flits and DAT-out beats in flight at once
  int            dat_out_peak;
  int unsigned   epochs_idle = 0;
  int unsigned   epochs_mid = 0;

  // PARKED FLITS AND HELD CREDITS
  // Flits of one agent parked outside the queues, so they count as neither sent nor in flight.
  int                    park_dat_agent;  // -1 for none
  int                    park_dat_offset;  // cycles after the agent's WB_GO, 0 to keep them
  int                    park_dat_gap;  // further cycles before the second beat
  longint                park_dat_base;
  int                    park_ack_agent;
  int                    park_ack_count;  // COMP_ACKs still to park
  dat_in_item_t          parked_dat           [$            ];
  rsp_in_item_t          parked_ack           [$            ];
  bit                    hold_snp_credits;
  bit                    hold_dat_out_credits;

  // FORGED FLITS
  // Flits that no agent sent, so the model never sees them. The flags follow the last drive.
  logic [RspInLanes-1:0] rsp_forged;
  bit                    dat_forged;

  function new(wf_tb_cfg cfg, wf_tb_rand rng);
    this.cfg = cfg;
    this.rng = rng;
    reset();
  endfunction

  function void reset();
    if (early_credits && rise_cycle >= 0) end_epoch();
    rise_cycle = -1;
    early_cycle = -1;
    snp_peak = 0;
    dat_out_peak = 0;
    req_q.delete();
    rsp_in_q.delete();
    dat_in_q.delete();
    snp_q.delete();
    rsp_out_q.delete();
    dat_out_q.delete();
    fwd_q.delete();
    credit_q.delete();
    foreach (req_credits[c]) begin
      req_credits[c] = 0;
      req_credits_seen[c] = 0;
    end
    dat_in_credits = 0;
    dat_in_credits_seen = 0;
    snp_home_credits = 0;
    dat_out_home_credits = 0;
    snp_to_return = 0;
    dat_out_to_return = 0;
    snp_slot_copies.delete();
    next_slot = 0;
    started = 0;
    first_credit_cycle = -1;
    snp_after_fail = 0;
    rsp_forged = '0;
    dat_forged = 0;
    park_dat_agent = -1;
    park_dat_offset = 0;
    park_dat_gap = 0;
    park_dat_base = 0;
    park_ack_agent = -1;
    park_ack_count = 0;
    parked_dat.delete();
    parked_ack.delete();
    hold_snp_credits = 0;
    hold_dat_out_credits = 0;
  endfunction

  function void unpark_dat();
    foreach (parked_dat[k]) dat_in_q.push_back('{due: now, flit: parked_dat[k].flit, forged: 0});
    parked_dat.delete();
    park_dat_agent = -1;
  endfunction

  function void unpark_ack();
    foreach (parked_ack[k]) rsp_in_q.push_back('{due: now, flit: parked_ack[k].flit, forged: 0});
    parked_ack.delete();
    park_ack_count = 0;
  endfunction

  function longint due(bit urgent = 0);
    if (urgent) return now;
    if (cfg.jitter != 0 && rng.chance(cfg.jitter_pct))
      return now + cfg.delay + rng.below(cfg.jitter + 1);
    return now + cfg.delay;
  endfunction

  function bit idle();
    return req_q.size() == 0 && rsp_in_q.size() == 0 && dat_in_q.size() == 0 &&
        snp_q.size() == 0 && rsp_out_q.size() == 0 && dat_out_q.size() == 0 && fwd_q.size() == 0;
  endfunction

  // Every credit the home gave is back in the fabric's hands.
  function bit credits_home();
    return req_credits_seen[CLASS_READ] == ReqReadCredits && req_credits_seen[CLASS_WB] == ReqWbCredits &&
        dat_in_credits_seen == DatInCredits && snp_home_credits + snp_to_return == cfg.snp_credits &&
        dat_out_home_credits + dat_out_to_return == cfg.dat_out_credits;
  endfunction

  // AGENT OUTBOXES
  function void collect();
    foreach (agents[a]) begin
      wf_tb_agent ag;
      ag = agents[a];
      while (ag.req_q.size() != 0) begin
        bit urgent;
        urgent = ag.req_urgent_q.pop_front();
        req_q.push_back('{due: due(urgent), flit: ag.req_q.pop_front()});
      end
      while (ag.rsp_q.size() != 0) begin
        rsp_in_flit_t f;
        f = ag.rsp_q.pop_front();
        if (a == park_ack_agent && park_ack_count > 0 && f.op == RSP_COMP_ACK) begin
          park_ack_count--;
          parked_ack.push_back('{due: now, flit: f, forged: 0});
        end else begin
          rsp_in_q.push_back('{due: due(), flit: f, forged: 0});
        end
      end
      while (ag.dat_q.size() != 0) begin
        dat_in_flit_t f;
        f = ag.dat_q.pop_front();
        // With an offset the beats go straight to the queue, due that many cycles after WB_GO.
        if (a == park_dat_agent && park_dat_offset != 0)
          dat_in_q.push_back('{due: park_dat_base + park_dat_offset + (f.beat ? park_dat_gap : 0),
                               flit: f, forged: 0});
        else if (a == park_dat_agent) parked_dat.push_back('{due: now, flit: f, forged: 0});
        else dat_in_q.push_back('{due: due(), flit: f, forged: 0});
      end
      while (ag.fwd_q.size() != 0) fwd_q.push_back('{due: due(), msg: ag.fwd_q.pop_front()});
    end
  endfunction

  function void forge_rsp(rsp_in_flit_t f, int unsigned delay);
    rsp_in_q.push_back('{due: now + delay, flit: f, forged: 1});
  endfunction

  function void forge_dat(dat_in_flit_t f, int unsigned delay);
    dat_in_q.push_back('{due: now + delay, flit: f, forged: 1});
  endfunction

  // FROM THE HOME
  function void from_home(const ref dut_out_t o);
    for (int c = 0; c < NumReqClasses; c++)
    if (o.req_crd_rtn[c]) begin
      if (!started) first_credit_cycle = now;
      started = 1;
      req_credits_seen[c]++;
      if (req_credits_seen[c] > (c == CLASS_READ ? ReqReadCredits : ReqWbCredits))
        tb_error(now, $sformatf("REQ class %0d credits exceed the FIFO depth", c));
      credit_q.push_back(
          '{due: cfg.bp_req != 0 && rng.chance(cfg.bp_req) ? now + rng.below(20) : now, kind: c});
    end
    if (o.dat_in_crd_rtn) begin
      dat_in_credits_seen++;
      if (dat_in_credits_seen > DatInCredits)
        tb_error(now, "DAT-in credits exceed the buffer depth");
      credit_q.push_back(
          '{due: cfg.bp_dat_in != 0 && rng.chance(cfg.bp_dat_in) ? now + rng.below(20) : now,
          kind: 2});
    end
    if (!early_credits && started && snp_slot_copies.num() == 0 && snp_home_credits == 0 &&
        snp_to_return == 0 && dat_out_home_credits == 0 && dat_out_to_return == 0 &&
        next_slot == 0) begin
      snp_to_return = cfg.snp_credits;
      dat_out_to_return = cfg.dat_out_credits;
      next_slot = 1;
    end

    if (o.snp_valid) begin
      int copies;
      if (snp_home_credits == 0) tb_error(now, "SNP flit sent without a credit");
      else snp_home_credits--;
      copies = 0;
      foreach (agents[a])
      if (agents[a].hw_failed) begin
        snp_after_fail++;
        break;
      end
      for (int a = 0; a < NumAgents; a++)
      if (o.snp.dest[a] && agents[a].hw_failed)
        tb_error(now, $sformatf(
                 "snoop op %0d sent to agent %0d after the home declared it failed", o.snp.op, a));
      for (int a = 0; a < NumAgents; a++)
      if (o.snp.dest[a]) begin
        copies++;
        snp_q.push_back('{due: due(), agent: a, slot: next_slot, flit: o.snp});
      end
      if (copies == 0) begin
        tb_error(now, "SNP flit with an empty destination mask");
        snp_to_return++;
      end else begin
        snp_slot_copies[next_slot] = copies;
      end
      next_slot++;
    end
    if (o.rsp_out_valid) begin
      if (int'(o.rsp_out.dest) >= agents.size())
        tb_error(now, $sformatf("RSP out to agent %0d", o.rsp_out.dest));
      else rsp_out_q.push_back('{due: due(), flit: o.rsp_out});
    end
    if (o.dat_out_valid) begin
      if (dat_out_home_credits == 0) tb_error(now, "DAT-out beat sent without a credit");
      else dat_out_home_credits--;
      if (int'(o.dat_out.dest) >= agents.size())
        tb_error(now, $sformatf("DAT out to agent %0d", o.dat_out.dest));
      else dat_out_q.push_back('{due: due(), flit: o.dat_out});
    end
    if (early_credits && early_cycle >= 0) track_peaks();
  endfunction

  // TO THE AGENTS
  // Jitter reorders among the four oldest ready items only, so nothing waits unbounded behind
  // a long queue (a random pick over 200 queued requests starves some of them).
  function int pick(int n, bit in_order);
    return in_order ? 0 : rng.below(n < 4 ? n : 4);
  endfunction

  function void deliver();
    int ready[$];
    // snoops
    ready.delete();
    foreach (snp_q[k]) if (snp_q[k].due <= now) ready.push_back(k);
    if (cfg.jitter != 0) ready.shuffle();
    foreach (ready[k]) begin
      snp_item_t it;
      it = snp_q[ready[k]];
      agents[it.agent].on_snoop(it.flit);
      snp_slot_copies[it.slot]--;
      if (snp_slot_copies[it.slot] == 0) begin
        snp_slot_copies.delete(it.slot);
        snp_to_return++;
      end
    end
    for (int k = snp_q.size() - 1; k >= 0; k--) if (snp_q[k].due <= now) snp_q.delete(k);

    ready.delete();
    foreach (rsp_out_q[k]) if (rsp_out_q[k].due <= now) ready.push_back(k);
    if (cfg.jitter != 0) ready.shuffle();
    foreach (ready[k]) agents[rsp_out_q[ready[k]].flit.dest].on_rsp(rsp_out_q[ready[k]].flit);
    for (int k = rsp_out_q.size() - 1; k >= 0; k--)
    if (rsp_out_q[k].due <= now) rsp_out_q.delete(k);

    ready.delete();
    foreach (dat_out_q[k]) if (dat_out_q[k].due <= now) ready.push_back(k);
    if (cfg.jitter != 0) ready.shuffle();
    foreach (ready[k]) begin
      agents[dat_out_q[ready[k]].flit.dest].on_dat(dat_out_q[ready[k]].flit);
      dat_out_to_return++;
    end
    for (int k = dat_out_q.size() - 1; k >= 0; k--)
    if (dat_out_q[k].due <= now) dat_out_q.delete(k);

    ready.delete();
    foreach (fwd_q[k]) if (fwd_q[k].due <= now) ready.push_back(k);
    if (cfg.jitter != 0) ready.shuffle();
    foreach (ready[k]) agents[fwd_q[ready[k]].msg.dest].on_fwd(fwd_q[ready[k]].msg);
    for (int k = fwd_q.size() - 1; k >= 0; k--) if (fwd_q[k].due <= now) fwd_q.delete(k);
  endfunction

  // TO THE HOME
  function void drive(ref dut_in_t i);
    int ready [$];
    int lanes;

    for (int k = credit_q.size() - 1; k >= 0; k--)
    if (credit_q[k].due <= now) begin
      if (credit_q[k].kind == 2) dat_in_credits++;
      else req_credits[credit_q[k].kind]++;
      credit_q.delete(k);
    end

    // one REQ flit
    ready.delete();
    foreach (req_q[k]) begin
      int c;
      c = req_q[k].flit.op == REQ_PUTX ? CLASS_WB : CLASS_READ;
      if (req_q[k].due <= now && req_credits[c] > 0) ready.push_back(k);
    end
    if (ready.size() != 0) begin
      int k;
      int c;
      k = ready[pick(ready.size(), cfg.jitter==0)];
      c = req_q[k].flit.op == REQ_PUTX ? CLASS_WB : CLASS_READ;
      req_credits[c]--;
      req_credits_seen[c]--;
      i.req_valid = 1'b1;
      i.req = req_q[k].flit;
      req_q.delete(k);
    end

    // one DAT-in beat
    dat_forged = 0;
    ready.delete();
    if (dat_in_credits > 0) foreach (dat_in_q[k]) if (dat_in_q[k].due <= now) ready.push_back(k);
    if (ready.size() != 0) begin
      int k;
      k = ready[pick(ready.size(), cfg.jitter==0)];
      dat_in_credits--;
      dat_in_credits_seen--;
      i.dat_in_valid = 1'b1;
      i.dat_in = dat_in_q[k].flit;
      dat_forged = dat_in_q[k].forged;
      dat_in_q.delete(k);
    end

    // two RSP-in lanes
    rsp_forged = '0;
    lanes = 0;
    while (lanes < RspInLanes) begin
      int k;
      ready.delete();
      foreach (rsp_in_q[j]) if (rsp_in_q[j].due <= now) ready.push_back(j);
      if (ready.size() == 0) break;
      k = ready[pick(ready.size(), cfg.jitter==0)];
      i.rsp_in_valid[lanes] = 1'b1;
      i.rsp_in[lanes] = rsp_in_q[k].flit;
      rsp_forged[lanes] = rsp_in_q[k].forged;
      rsp_in_q.delete(k);
      lanes++;
    end

    // credits to the home
    if (early_credits && next_slot == 0 && rise_cycle >= 0 && now == rise_cycle + CreditFirstEdge)
    begin
      snp_to_return = cfg.snp_credits;
      dat_out_to_return = cfg.dat_out_credits;
      next_slot = 1;
      early_cycle = now;
    end
    if (snp_to_return > 0 && !hold_snp_credits && !(cfg.bp_snp != 0 && rng.chance(cfg.bp_snp))) begin
      snp_to_return--;
      snp_home_credits++;
      i.snp_crd = 1'b1;
    end
    if (dat_out_to_return > 0 && !hold_dat_out_credits &&
        !(cfg.bp_dat_out != 0 && rng.chance(cfg.bp_dat_out))) begin
      dat_out_to_return--;
      dat_out_home_credits++;
      i.dat_out_crd = 1'b1;
    end
  endfunction

  // EPOCHS OF EARLY CREDITS
  function void track_peaks();
    int in_flight;
    in_flight = cfg.snp_credits - snp_home_credits - snp_to_return;
    if (in_flight > snp_peak) snp_peak = in_flight;
    in_flight = cfg.dat_out_credits - dat_out_home_credits - dat_out_to_return;
    if (in_flight > dat_out_peak) dat_out_peak = in_flight;
  endfunction

  // Called at a reset and at the end of the test. A credit that the home dropped keeps the
  // count in flight below the grant. A reset in mid-traffic finds requests open at the home and
  // snoops or data in the fabric.
  function void end_epoch();
    bit mid;
    mid = ref_open() != 0 && snp_q.size() + dat_out_q.size() != 0;
    if (mid) epochs_mid++;
    else epochs_idle++;
    $display("note: credit epoch from cycle %0d (first SNP and DAT-out credit at cycle %0d) ended %s at cycle %0d, in flight at most %0d of %0d SNP and %0d of %0d DAT out",
             rise_cycle, early_cycle, mid ? "in mid-traffic" : "idle", now, snp_peak,
             cfg.snp_credits, dat_out_peak, cfg.dat_out_credits);
    if (early_cycle != rise_cycle + CreditFirstEdge)
      tb_error(now, $sformatf("SNP and DAT-out credits not returned from cycle %0d",
                              rise_cycle + CreditFirstEdge));
    if (snp_peak != cfg.snp_credits)
      tb_error(now, $sformatf("at most %0d SNP flits in flight, the fabric granted %0d", snp_peak,
                              cfg.snp_credits));
    if (dat_out_peak != cfg.dat_out_credits)
      tb_error(now, $sformatf("at most %0d DAT-out beats in flight, the fabric granted %0d",
                              dat_out_peak, cfg.dat_out_credits));
  endfunction

endclass
