// RACE TESTS
function bit wf_tb_env::build_race(string test);
  line_addr_t line;
  int         r;
  int         x;
  int         y;
  int         d;
  r    = 0;
  x    = 1;
  y    = 2;
  d    = 9;
  line = lines.make(5, 17);
  case (test)
    "victim_race_sweep": begin
      // Each round fills a set, asks for a new line, and after a delay of 0 to 5 cycles asks
      // for every resident line, so that the victim's line meets the commit at the CAM, at the
      // pipeline entrance and in the pipeline. The fabric takes requests in agent order, and
      // the victim's line (the first filled) is asked for by two agents in a row, so the second
      // request is queued behind the first.
      int rounds;
      int agent;
      rounds = 0;
      for (int delay = 0; delay < 6; delay++) begin
        for (int order = 0; order < 2; order++) begin
          int set;
          set = 100 + 2 * delay + order;
          for (int k = 0; k < SfWays; k++)
          cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETX), ln(2100 + k, set), 1);
          quiet_point();
          cmd(CMD_REQ, 0, int'(REQ_GETS), ln(2200, set), 0);
          if (delay != 0) wait_cycles(delay);
          agent = 5;
          for (int k = 0; k < SfWays; k++) begin
            int j;
            j = order == 1 ? SfWays - 1 - k : k;
            cmd(CMD_REQ, agent, int'(REQ_GETS), ln(2100 + j, set), 0);
            agent++;
            if (j == 0) begin
              cmd(CMD_REQ, agent, int'(REQ_GETS), ln(2100 + j, set), 0);
              agent++;
            end
          end
          quiet_point();
          rounds++;
        end
      end
      expect_row("binv", rounds);
      cmd(CMD_DBG_CHECK);
    end
    "binv_busy_waiters": begin
      // Full sets owned by agents that answer forwards and BINV slowly, a burst of allocations,
      // and four requests to every old line: victims' lines get waiters while the general pool
      // is full, and later requests meet a waiter that holds its line without a tracker.
      int sets;
      int n;
      sets = LargeBuild ? 4 : 5;
      for (int a = 1; a <= 4; a++) begin
        agent_cfg(a, AG_SNP_DELAY, 300);
        script[$].line = 8'h0B;
      end
      for (int t = 0; t < sets; t++)
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, 1 + (t * SfWays + k) % 4, int'(REQ_GETX), ln(2300 + k, 120 + t), 1);
      quiet_point();
      n = 0;
      for (int k = 0; k < SfWays; k++)
      for (int t = 0; t < sets; t++) begin
        cmd(CMD_REQ, 5 + n % (NumAgents - 5), int'(REQ_GETS), ln(2400 + k, 120 + t), 0);
        for (int copy = 1; copy <= 4; copy++)
        cmd(CMD_REQ, 5 + (n + 2 * copy) % (NumAgents - 5), int'(REQ_GETS), ln(2300 + k, 120 + t),
            0);
        n++;
      end
      for (int t = 0; t < sets; t++) begin
        wait_cycles(100);
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, 0, int'(REQ_GETS), ln(2300 + k, 120 + t), 0);
      end
      quiet_point();
      expect_row("binv", sets * SfWays);
      cmd(CMD_DBG_CHECK);
    end
    "binv_waiter_hold": begin
      // Two victims whose BINVs retire together while every general tracker waits on a slow
      // forward: the first waiter takes the hand-off tracker, the second keeps its line with no
      // tracker, and a later request to that line arrives behind it. The PLRU of a set filled
      // in way order gives way 0 and then the middle way as victims.
      int owner;
      int slow;
      int set;
      int first;
      int fillers;
      owner   = 1;
      slow    = 2;
      set     = 130;
      first   = 3 + SfWays;
      fillers = NumAgents - first;
      agent_cfg(owner, AG_SNP_DELAY, 300);
      script[$].line = 8'h08;
      agent_cfg(slow, AG_SNP_DELAY, 700);
      script[$].line = 8'h01;
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, owner, int'(REQ_GETX), ln(2700 + k, set), 1);
      for (int f = 0; f < NumGenTrk; f++)
      cmd(CMD_REQ, slow, int'(REQ_GETX), ln(2800 + f, 140 + f % 32), 1);
      quiet_point();
      cmd(CMD_REQ, 0, int'(REQ_GETS), ln(2750, set), 0);
      cmd(CMD_REQ, 0, int'(REQ_GETS), ln(2751, set), 0);
      wait_cycles(20);
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, 3 + k, int'(REQ_GETS), ln(2700 + k, set), 0);
      wait_cycles(100);
      for (int f = 0; f < NumGenTrk; f++)
      cmd(CMD_REQ, first + f % fillers, int'(REQ_GETS), ln(2800 + f, 140 + f % 32), 0);
      wait_cycles(250);
      cmd(CMD_REQ, 0, int'(REQ_GETS), ln(2700 + SfWays / 2, set), 0);
      quiet_point();
      expect_row("binv", 2);
      cmd(CMD_DBG_CHECK);
    end
    "putx_unknown_fwd_s", "putx_unknown_fwd_x": begin
      // The owner's PUTX crosses a forward, and the entry written by the forwarding request
      // is damaged, so the PUTX is answered after a QUERY and a rebuild.
      bit exclusive;
      exclusive = test == "putx_unknown_fwd_x";
      agent_cfg(y, AG_ACK_DELAY, 400);
      if (exclusive) req(r, REQ_GETX, line);
      else req(r, REQ_GETS, line, 0);
      inject(1, 1);
      cmd(CMD_REQ, y, exclusive ? int'(REQ_GETX) : int'(REQ_GETS), line, 1);
      wait_cycles(2);
      cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
      poll(RegInjCount, '1, 1, 200);
      cmd(CMD_UNKNOWN, 0, 0, line);
      quiet_point();
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "ack_fail_fwd": begin
      // A requester granted M with forwarded dirty data fails before its COMP_ACK.
      apb_w(RegSnpTimeout, 32'd200);
      req(x, REQ_GETX, line);
      agent_cfg(d, AG_MUTE_ACK, 1);
      req(d, REQ_GETX, line);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      req(y, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      expected_errors = 1 << ClsTimeout;
      cmd(CMD_DBG_CHECK);
    end
    "binv_answer_after_fail": begin
      // An agent owns a full set and is evicted from it while its COMP_ACK on another line
      // is overdue. The dirty BINV answer should arrive after the agent is declared failed and
      // before the BINV itself times out.
      apb_w(RegSnpTimeout, 32'd800);
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(2500 + k, 93), 1);
      quiet_point();
      agent_cfg(d, AG_LATE_DELAY, 1200);
      agent_cfg(d, AG_MUTE_ACK, 1);
      cmd(CMD_REQ, d, int'(REQ_GETX), ln(2600, 94), 1);
      wait_cycles(500);
      cmd(CMD_REQ, r, int'(REQ_GETS), ln(2700, 93), 0);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      wait_cycles(1500);
      quiet_point();
      expected_errors = (1 << ClsTimeout) | (1 << ClsRspDrop);
      cmd(CMD_DBG_CHECK);
    end
    "binv_owner_fail_unsent": begin
      // Every way of a set holds a line that d owns in O and x shares, so any victim has an
      // owner and another holder. The only SNP credit stays in the fabric, d stops
      // acknowledging, and a new line of the set takes a way while d is still alive. Its BINV
      // waits for the credit until d is declared failed, then leaves to x alone.
      int         set;
      line_addr_t fresh;
      line_addr_t drained;
      set     = 79;
      fresh   = ln(3870, set);
      drained = ln(3811, 77);
      apb_w(RegSnpTimeout, 32'd200);
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(3840 + k, set), 1);
      quiet_point();
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, x, int'(REQ_GETS), ln(3840 + k, set), 0);
      quiet_point();

      // the forward takes the only credit
      req(y, REQ_GETX, drained);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_SNP), '0, 1);
      req(3, REQ_GETS, drained, 0);

      // d fails on its COMP_ACK while the BINV waits
      agent_cfg(d, AG_MUTE_ACK, 1);
      cmd(CMD_REQ, d, int'(REQ_GETS), line, 0);
      wait_cycles(20);
      cmd(CMD_REQ, r, int'(REQ_GETS), fresh, 0);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      wait_cycles(50);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_SNP), '0, 0);

      // The BINV must end on the answer of x, not on its bound for d, so the poisoned write is
      // looked for at half the bound.
      wait_cycles(100);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
      quiet_point();

      // x took the BINV, the victim went to memory poisoned and the new line was served
      cmd(CMD_EXPECT_STATE, x, 1, '0, int'(ST_I));
      cmd(CMD_EXPECT_STATE, r, 0, fresh, int'(ST_E));
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
      apb_expect(RegFailedLo, 32'(1) << d);
      apb_cmd(CMD_APB_MIN, reg_count(ClsTimeout), 1);
      cmd(CMD_NOTE_REG, 0, 0, '0, 0);
      script[$].addr = reg_count(ClsTimeout);
      expect_row("binv", 1);

      // a later reader of the victim gets poison
      cmd(CMD_REQ_BINV, y, int'(REQ_GETS), '0, 0);
      quiet_point();
      cmd(CMD_EXPECT_POISON, y, 0, '0, 3);
      apb_expect(reg_count(ClsRspDrop), 0);
      apb_expect(reg_count(ClsDatDrop), 0);
      expected_errors = 1 << ClsTimeout;
      cmd(CMD_DBG_CHECK);
    end
    "comp_ack_wrap": begin
      // A failed requester's COMP_ACK arrives late, after four more completions have taken its
      // completion-wait entry and brought the entry's epoch round again, while the entry waits
      // for the COMP_ACK of another agent. Completions in a quiet slice take the same entry.
      // The bound is long enough for the other agent's slow COMP_ACK.
      apb_w(RegSnpTimeout, 32'd2000);
      agent_cfg(d, AG_LATE_DELAY, 3500);
      agent_cfg(d, AG_MUTE_ACK, 1);
      req(d, REQ_GETS, line);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 4000);
      cmd(CMD_MARK_FAILED, d);
      for (int k = 0; k < 3; k++) req(x, REQ_GETS, ln(3300 + k, 60 + k), 0);
      agent_cfg(y, AG_ACK_DELAY, 1500);
      req(y, REQ_GETS, ln(3310, 70), 0);
      wait_cycles(200);
      quiet_point();
      apb_expect(reg_count(ClsRspDrop), 1);
      apb_expect(reg_count(ClsTimeout), 1);
      expected_errors = (1 << ClsTimeout) | (1 << ClsRspDrop);
      cmd(CMD_DBG_CHECK);
    end
    "late_wb_beat_wrap": begin
      // The fabric holds the writeback beats of d past their wait, so d fails and its line is
      // written poisoned. Fillers bring the tracker round to the epoch of the held beats, and
      // the PUTX of d that would have taken that epoch is refused. The beats must then be
      // dropped, not written as the data of another line.
      line_addr_t kept;
      kept = ln(3800, 75);
      apb_w(RegSnpTimeout, 32'd200);
      req(d, REQ_GETX, line);
      req(d, REQ_GETX, kept);
      cmd(CMD_PARK, d, int'(PARK_DAT), line, 0);
      cmd(CMD_REQ, d, int'(REQ_PUTX), line, 0);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      cmd(CMD_EXPIRED, d);
      quiet_point();
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, line);

      // three steps past the expiry, the last one taken by the refused PUTX
      cmd(CMD_EPOCH_FILL, y, int'(PARK_DAT), '0, 3);
      req(d, REQ_PUTX, kept);
      cmd(CMD_EPOCH_FILL, y, int'(PARK_DAT), '0, 0);
      cmd(CMD_KILL, d);
      cmd(CMD_UNPARK, 0, int'(PARK_DAT));
      wait_cycles(50);
      quiet_point();
      apb_expect(reg_count(ClsDatDrop), 2);
      apb_expect(reg_count(ClsReq), 1);
      apb_expect(reg_cap(ClsReq, 0), 32'h1300_0000, 32'h1F00_0000);
      apb_expect(reg_cap(ClsReq, 1), d, 32'h3F);
      apb_expect(reg_count(ClsTimeout), 1);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, line);
      cmd(CMD_EXPECT_NOWHERE, 0, 0, line);

      // a reader of the failed owner's line gets memory data marked poisoned
      req(r, REQ_GETS, kept, 0);
      cmd(CMD_EXPECT_POISON, r, 0, kept, 1);
      expected_errors = (1 << ClsTimeout) | (1 << ClsDatDrop) | (1 << ClsReq);
      cmd(CMD_DBG_CHECK);
    end
    "wb_beat_expiry": begin
      // Each round writes a line back with its beats held until a set number of cycles after
      // WB_GO, stepping one cycle at a time across the window in which the wait expires. The
      // first sweep sends the beats back to back, the second eight cycles apart so that the
      // expiry falls between them. A round that fails its agent resets the slice for the next.
      int bound;
      int a;
      bound = 64;
      a = 1;
      for (int gap = 0; gap <= 8; gap += 8) begin
        for (int offset = bound - 4 - 2 * gap; offset <= bound + bound / 4 + 4; offset++) begin
          line_addr_t wb_line;
          wb_line = ln(3900 + offset, 80 + offset % 16);
          apb_w(RegSnpTimeout, 32'(bound));
          req(a, REQ_GETX, wb_line);
          cmd(CMD_PARK, a, int'(PARK_DAT), wb_line, offset | (gap << 16));
          cmd(CMD_REQ, a, int'(REQ_PUTX), wb_line, 0);
          wait_cycles(2 * bound);
          quiet_point();
          cmd(CMD_WB_OUTCOME, a, 0, wb_line, bound);
        end
        cmd(CMD_WB_SUMMARY);
      end
      req(a, REQ_GETS, ln(3990, 90), 0);
      cmd(CMD_DBG_CHECK);
    end
    "cack_wrap_same_agent": begin
      // The COMP_ACK of d is held past its wait while a read of d waits for a snoop credit with
      // its tracker. Fillers bring the completion-wait entry round to the epoch of the held
      // COMP_ACK, the credit is returned, and the read completes to d on that entry and epoch.
      // No wait starts, because d has failed, so the late COMP_ACK finds none. The owner of the
      // read's line has dropped its E copy, so the read completes with memory data, the same
      // path as the fillers and the first read of d.
      line_addr_t owned;
      line_addr_t drained;
      owned   = ln(3810, 76);
      drained = ln(3811, 77);
      apb_w(RegSnpTimeout, 32'd200);
      req(x, REQ_GETS, owned, 0);
      cmd(CMD_DROP, x, 0, owned);
      req(y, REQ_GETX, drained);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_SNP), '0, 1);
      req(3, REQ_GETS, drained, 0);
      cmd(CMD_PARK, d, int'(PARK_ACK), '0, 1);
      cmd(CMD_REQ, d, int'(REQ_GETS), line, 0);
      wait_cycles(60);
      cmd(CMD_REQ, d, int'(REQ_GETS), owned, 0);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      cmd(CMD_KILL, d);
      cmd(CMD_EPOCH_FILL, 4, int'(PARK_ACK), '0, 3);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_SNP), '0, 0);
      quiet_point();
      cmd(CMD_EXPECT_LATE_HTAG, d, int'(PARK_ACK));
      cmd(CMD_UNPARK, 0, int'(PARK_ACK));
      wait_cycles(50);
      quiet_point();
      apb_expect(reg_count(ClsRspDrop), 1);
      apb_expect(reg_count(ClsTimeout), 1);
      apb_expect(RegFailedLo, 32'(1) << d);
      req(5, REQ_GETS, owned, 0);
      expected_errors = (1 << ClsTimeout) | (1 << ClsRspDrop);
      cmd(CMD_DBG_CHECK);
    end
    "cack_dat_credit_stall": begin
      // With one DAT-out credit held back after the first beat, the second leaves more than the
      // bound later. The requester acknowledges 150 cycles after it, within the bound.
      apb_w(RegSnpTimeout, 32'd200);
      req(r, REQ_GETS, ln(3820, 78), 0);
      agent_cfg(d, AG_ACK_DELAY, 150);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_DAT_OUT), '0, 1);
      cmd(CMD_REQ, d, int'(REQ_GETS), line, 0);
      wait_cycles(500);
      cmd(CMD_CREDIT_HOLD, 0, int'(HOLD_DAT_OUT), '0, 0);
      quiet_point();
      cmd(CMD_EXPECT_BEAT_GAP, d, 0, '0, 300);
      cmd(CMD_EXPECT_STATE, d, 0, line, int'(ST_E));
      apb_expect(RegFailedLo, 0);
      apb_expect(reg_count(ClsTimeout), 0);
      apb_expect(reg_count(ClsRspDrop), 0);
      expect_row("gets_miss");
      cmd(CMD_DBG_CHECK);
    end
    "failed_requester": begin
      // A read from an agent already declared failed gets the error completion of a misrouted
      // read and is logged as a REQ error.
      apb_w(RegSnpTimeout, 32'd200);
      agent_cfg(d, AG_MUTE_ACK, 1);
      req(d, REQ_GETS, line);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      req(d, REQ_GETS, ln(3400, 72), 0);
      req(y, REQ_GETS, ln(3400, 72), 0);
      cmd(CMD_EXPECT_STATE, y, 0, ln(3400, 72), int'(ST_E));
      apb_expect(reg_count(ClsReq), 1);
      expected_errors = (1 << ClsTimeout) | (1 << ClsReq);
      cmd(CMD_DBG_CHECK);
    end
    "timeout_query_no_owner": begin
      // The owner of a line with a damaged state word stops answering QUERY. Nobody else
      // answers E, O or M, so the line is written poisoned before the request reads it.
      apb_w(RegSnpTimeout, 32'd200);
      inject(1, 1);
      req(d, REQ_GETX, line);
      poll(RegInjCount, '1, 1, 200);
      cmd(CMD_UNKNOWN, 0, 0, line);
      agent_cfg(d, AG_MUTE_SNP, 32'h10);
      req(r, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, r, 0, line, 1);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, line);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      expected_errors = (1 << ClsSfUe) | (1 << ClsTimeout);
      cmd(CMD_DBG_CHECK);
    end
    "wb_order_binv", "wb_order_expiry": begin
      // Agents a and b write back their lines while the home fills a third entry with poisoned
      // data, either the victim of z, which owns a full set and answers no BINV, or the line of
      // z, whose writeback data never comes. The bound is 8 cycles and the fabric takes one
      // cycle each way. The beats come in as a0 b0 b1 a1, and each round moves the PUTX of a and
      // b one cycle later against the BINV or the PUTX of z. At a spacing of four the last beat
      // of b is taken in the cycle of the poisoned fill and that of a in the next, and the
      // rounds around it cover a shift of the fill by a few cycles. Each round fails z, so the
      // slice is reset after it.
      bit         expiry;
      int         z;
      int         a;
      int         b;
      int         set;
      int         rounds;
      line_addr_t line_a;
      line_addr_t line_b;
      line_addr_t line_z;
      expiry = test == "wb_order_expiry";
      z      = 3;
      a      = 1;
      b      = 2;
      set    = 86;
      rounds = 0;
      line_a = ln(4300, 84);
      line_b = ln(4301, 85);
      line_z = ln(4302, 87);
      for (int space = 1; space <= 7; space++) begin
        if (!expiry) begin
          for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, z, int'(REQ_GETX), ln(4400 + k, set), 1);
          quiet_point();
        end
        req(a, REQ_GETX, line_a);
        req(b, REQ_GETX, line_b);
        if (expiry) req(z, REQ_GETX, line_z);
        apb_w(RegSnpTimeout, 32'd8);
        cmd(CMD_APB_IDLE);
        agent_cfg(a, AG_WB_DELAY, 3 << 16);

        // the poisoned fill
        if (expiry) begin
          agent_cfg(z, AG_MUTE_WB, 1);
          cmd(CMD_REQ, z, int'(REQ_PUTX), line_z, 0);
        end else begin
          agent_cfg(z, AG_MUTE_SNP, 32'h08);
          cmd(CMD_REQ, r, int'(REQ_GETS), ln(4500, set), 0);
        end

        // the two writebacks, PUTX of a and b in consecutive cycles
        wait_cycles(space);
        cmd(CMD_REQ, a, int'(REQ_PUTX), line_a, 0);
        cmd(CMD_REQ, b, int'(REQ_PUTX), line_b, 0);
        poll(RegFailedLo, 32'(1) << z, 32'(1) << z, 300);
        quiet_point();
        cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, line_a);
        cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, line_b);
        if (expiry) cmd(CMD_EXPECT_MEM_POISON, 0, 0, line_z);
        else cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
        cmd(CMD_RESET);
        rounds++;
      end
      cmd(CMD_EXPECT_WRITE_PAIRS, 0, 0, '0, 2 * rounds);
      req(r, REQ_GETS, line_a, 0);
      cmd(CMD_DBG_CHECK);
    end
    "wb_order_random": begin
      // Rounds of two to four writebacks with no poisoned write near them. Each writer sends its
      // first beat 0 to 11 cycles after its WB_GO and its second 0 to 9 cycles after that, with
      // 0 to 4 cycles between the PUTX flits, so the beats of the writebacks meet in every order
      // and spacing. The order of the writes is checked at the ports in every test.
      int writers[$];
      int total;
      total = 0;
      for (int round = 0; round < 120; round++) begin
        int         n;
        line_addr_t wb_lines[4];
        n = 2 + int'(rng.below(3));
        writers.delete();
        while (writers.size() < n) begin
          int w;
          bit taken;
          w = 1 + int'(rng.below(NumAgents - 1));
          taken = 0;
          foreach (writers[k]) if (writers[k] == w) taken = 1;
          if (!taken) writers.push_back(w);
        end
        for (int k = 0; k < n; k++) begin
          wb_lines[k] = ln(5000 + 4 * round + k, int'(rng.below(SfSets)));
          cmd(CMD_REQ, writers[k], int'(REQ_GETX), wb_lines[k], 1);
        end
        quiet_point();
        for (int k = 0; k < n; k++)
        agent_cfg(writers[k], AG_WB_DELAY, int'(rng.below(12)) | (int'(rng.below(10)) << 16));
        for (int k = 0; k < n; k++) begin
          cmd(CMD_REQ, writers[k], int'(REQ_PUTX), wb_lines[k], 0);
          wait_cycles(int'(rng.below(5)));
        end
        quiet_point();
        for (int k = 0; k < n; k++) cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, wb_lines[k]);
        total += n;
      end
      cmd(CMD_EXPECT_WRITE_PAIRS, 0, 0, '0, total);
      expect_row("putx_em_r", total);
      cmd(CMD_DBG_CHECK);
    end
    default: return 0;
  endcase
  return 1;
endfunction
