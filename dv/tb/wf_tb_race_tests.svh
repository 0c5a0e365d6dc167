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
    default: return 0;
  endcase
  return 1;
endfunction
