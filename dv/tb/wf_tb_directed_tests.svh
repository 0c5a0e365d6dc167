// DIRECTED PROTOCOL TESTS AND RACES
function bit wf_tb_env::build_directed(string test);
  line_addr_t line;
  line_addr_t bad;
  int         r;
  int         x;
  int         y;
  int         group_sharers[5];
  r = 0;
  x = 1;
  y = 2;
  group_sharers = '{5, 6, 7, 8, 12};
  line = lines.make(5, 17);
  bad = local_line(line_local(line), slice_id_t'(cfg.slice + 1));
  case (test)
    "gets_miss": begin
      req(r, REQ_GETS, line);
      expect_row("gets_miss");
    end
    "gets_s": begin
      setup_shared(x, y, line);
      req(r, REQ_GETS, line);
      expect_row("gets_s");
    end
    "gets_ownr_e": begin
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(r, REQ_GETS, line);
      expect_row("gets_ownr_e");
    end
    "gets_ownr_s": begin
      req(r, REQ_GETS, line);
      req(y, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(r, REQ_GETS, line);
      expect_row("gets_ownr_s");
    end
    "gets_em_x": begin
      req(x, REQ_GETX, line);
      req(r, REQ_GETS, line);
      expect_row("gets_em_x");
    end
    "gets_o_x": begin
      req(x, REQ_GETX, line);
      req(y, REQ_GETS, line);
      req(r, REQ_GETS, line);
      expect_row("gets_o_x");
    end
    "getx_miss": begin
      req(r, REQ_GETX, line);
      expect_row("getx_miss");
    end
    "getx_s": begin
      setup_shared(x, y, line);
      req(r, REQ_GETX, line);
      expect_row("getx_s");
    end
    "getx_em_r": begin
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(r, REQ_GETX, line);
      expect_row("getx_em_r");
    end
    "getx_o_r": begin
      req(r, REQ_GETS, line);
      req(y, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(r, REQ_GETX, line);
      expect_row("getx_o_r");
    end
    "getx_em_x": begin
      req(x, REQ_GETX, line);
      req(r, REQ_GETX, line);
      expect_row("getx_em_x");
    end
    "getx_o_x": begin
      req(x, REQ_GETX, line);
      req(y, REQ_GETS, line);
      req(r, REQ_GETX, line);
      expect_row("getx_o_x");
    end
    "upg_s_exact": begin
      setup_shared(x, y, line);
      req(r, REQ_GETS, line);
      req(r, REQ_UPG, line);
      expect_row("upg_s_exact");
    end
    "upg_o_r": begin
      req(r, REQ_GETX, line);
      req(y, REQ_GETS, line);
      req(r, REQ_UPG, line);
      expect_row("upg_o_r");
    end
    "upg_o_sharer": begin
      req(x, REQ_GETX, line);
      req(y, REQ_GETS, line);
      req(y, REQ_UPG, line);
      expect_row("upg_o_sharer");
    end
    "upg_lost_race": begin
      setup_shared(x, y, line);
      req(r, REQ_GETS, line);
      cmd(CMD_REQ, y, int'(REQ_GETX), line, 1);
      cmd(CMD_WAIT, 0, 0, '0, 2);
      cmd(CMD_REQ, r, int'(REQ_UPG), line, 1);
      cmd(CMD_QUIET);
      expect_row("upg_em_x");
    end
    "putx_em_r": begin
      req(r, REQ_GETX, line);
      req(r, REQ_PUTX, line);
      expect_row("putx_em_r");
    end
    "putx_o_r": begin
      req(r, REQ_GETX, line);
      req(y, REQ_GETS, line);
      req(r, REQ_PUTX, line);
      expect_row("putx_o_r");
    end
    "putx_crossing": begin
      req(r, REQ_GETX, line);
      cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
      cmd(CMD_WAIT, 0, 0, '0, 2);
      cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
      cmd(CMD_QUIET);
      expect_row("putx_em_x");
    end
    "getx_getx": begin
      req(r, REQ_GETX, line);
      cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
      cmd(CMD_REQ, y, int'(REQ_GETX), line, 1);
      cmd(CMD_QUIET);
      expect_row("getx_em_x", 2);
    end
    "err_slice": begin
      req(r, REQ_GETS, bad);
      req(r, REQ_GETX, bad);
      req(r, REQ_UPG, bad);
      req(r, REQ_PUTX, bad);
      req(r, REQ_GETS, line);
      expect_row("err_read", 3);
      expect_row("err_putx");
      expect_row("gets_miss");
    end
    "err_opcode": begin
      for (int op = 4; op < 8; op++) begin
        cmd(CMD_REQ, r, op, line, 1);
        cmd(CMD_QUIET);
      end
      req(r, REQ_GETS, line);
      expect_row("err_read", 4);
      expect_row("gets_miss");
    end
    "poison_mem": begin
      cmd(CMD_MEM_POISON, 0, 0, line);
      req(r, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, r, 0, line, 1);
      req(x, REQ_GETX, line, 0);
      cmd(CMD_EXPECT_POISON, x, 0, line, 1);
      req(x, REQ_PUTX, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
    end
    "poison_wb": begin
      req(r, REQ_GETX, line);
      cmd(CMD_POISON_COPY, r, 0, line);
      req(r, REQ_PUTX, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
    end
    "axi_rd_err": begin
      cmd(CMD_MEM_RD_ERR, 0, 0, line);
      req(r, REQ_GETS, line);
      cmd(CMD_EXPECT_POISON, r, 0, line, 1);
      cmd(CMD_DROP, r, 0, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_POISON, y, 0, line, 0);
    end
    "axi_wr_err": begin
      req(r, REQ_GETX, line);
      cmd(CMD_MEM_WR_ERR, 0, 0, line);
      req(r, REQ_PUTX, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
    end
    "latency": begin
      req(r, REQ_GETS, line);
      cmd(CMD_LATENCY_AR);
      req(x, REQ_GETS, line);
      cmd(CMD_LATENCY_SNP);
      req(y, REQ_GETX, line);
      cmd(CMD_LATENCY_SNP);
    end
    "reset_async": begin
      req(r, REQ_GETS, line);
      expect_row("gets_miss");
    end

    // SNP AND DAT-OUT CREDITS FROM THE FIRST ALLOWED CYCLE
    "credit_first_cycle": begin
      // Traffic, a reset from idle, traffic again and a reset in mid-traffic, then traffic.
      for (int a = 0; a < NumAgents; a++) agents[a].directed = 0;
      lines.build(rng, cfg.num_lines, cfg.num_sets);
      cmd(CMD_RANDOM);
      cmd(CMD_QUIET);
      cmd(CMD_RESET);
      cmd(CMD_RANDOM);
      cmd(CMD_RESET, 0, 0, '0, 2);
      cmd(CMD_RANDOM);
      cmd(CMD_QUIET);
      cmd(CMD_DBG_CHECK);
    end
    // RACES
    "victim_live_tracker": begin
      // L0 has a live tracker (slow FWD_X), L1 a completion-wait entry (slow COMP_ACK),
      // L2 a waiter behind a live tracker; the new lines must evict around them.
      int set;
      set = 40;
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, 1 + k % 6, int'(REQ_GETS), ln(100 + k, set), 0);
      quiet_point();
      agent_cfg(1, AG_SNP_DELAY, 300);
      script[$].line = 8'h02;
      agent_cfg(3, AG_SNP_DELAY, 300);
      script[$].line = 8'h02;
      agent_cfg(14, AG_ACK_DELAY, 400);
      cmd(CMD_REQ, 0, int'(REQ_GETX), ln(100, set), 1);
      cmd(CMD_REQ, 14, int'(REQ_GETX), ln(101, set), 1);
      cmd(CMD_REQ, 13, int'(REQ_GETX), ln(102, set), 1);
      wait_cycles(2);
      cmd(CMD_REQ, 12, int'(REQ_GETS), ln(102, set), 1);
      wait_cycles(40);
      for (int k = 0; k < SfWays - 1; k++)
      cmd(CMD_REQ, 7 + k % 5, int'(REQ_GETS), ln(200 + k, set), 0);
      quiet_point();
      expect_row("binv", SfWays - 1);
      cmd(CMD_DBG_CHECK);
    end
    "victim_race": begin
      // A new line and then requests to every resident line of its set, one per cycle, so that
      // some pass the CAM before the allocation commits its victim.
      for (int r = 0; r < 3; r++) begin
        int set;
        set = 50 + r;
        for (int k = 0; k < SfWays; k++)
        cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETX), ln(300 + k, set), 1);
        quiet_point();
        cmd(CMD_REQ, 0, int'(REQ_GETS), ln(400 + r, set), 0);
        for (int k = 0; k < SfWays; k++) begin
          int j;
          j = r == 1 ? SfWays - 1 - k : k;
          cmd(CMD_REQ, 5 + k % 8, r == 2 ? int'(REQ_GETX) : int'(REQ_GETS), ln(300 + j, set), 0);
        end
        quiet_point();
      end
      expect_row("binv", 3);
      expect_row("victim_race", 1);
      cmd(CMD_DBG_CHECK);
    end
    "set_all_held": begin
      // Every way of the set held by a completion-wait entry, then two allocations.
      int set;
      int first;
      set   = 44;
      first = NumAgents / 2;
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETS), ln(500 + k, set), 0);
      quiet_point();
      for (int k = 0; k < SfWays; k++) agent_cfg(first + k % (NumAgents / 2), AG_ACK_DELAY, 500);
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, first + k % (NumAgents / 2), int'(REQ_GETX), ln(500 + k, set), 0);
      wait_cycles(150);
      cmd(CMD_REQ, 0, int'(REQ_GETS), ln(600, set), 0);
      cmd(CMD_REQ, 5, int'(REQ_GETX), ln(601, set), 0);
      quiet_point();
      expect_row("binv", 2);
      cmd(CMD_DBG_CHECK);
    end
    "binv_all_busy": begin
      // Full sets owned by agents that answer BINV slowly, then a burst of allocations: every
      // back-invalidation tracker busy and the general pool full.
      int sets;
      int n;
      sets = LargeBuild ? 4 : 5;
      for (int a = 1; a <= 4; a++) begin
        agent_cfg(a, AG_SNP_DELAY, 300);
        script[$].line = 8'h08;
      end
      for (int t = 0; t < sets; t++)
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, 1 + (t * SfWays + k) % 4, int'(REQ_GETX), ln(700 + k, 60 + t), 1);
      quiet_point();
      n = 0;
      for (int k = 0; k < SfWays; k++)
      for (int t = 0; t < sets; t++) begin
        cmd(CMD_REQ, 5 + n % (NumAgents - 5), int'(REQ_GETS), ln(800 + k, 60 + t), 0);
        n++;
      end
      quiet_point();
      expect_row("binv", sets * SfWays);
      cmd(CMD_DBG_CHECK);
    end
    "ownr_drop_gets": begin
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_I));
      req(r, REQ_GETS, line);
      expect_row("gets_em_x");
      expect_row("gets_ownr_s");
      cmd(CMD_DBG_CHECK);
    end
    "ownr_drop_getx": begin
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(r, REQ_GETX, line);
      req(r, REQ_PUTX, line);
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(y, REQ_GETS, line);
      req(r, REQ_GETX, line);
      expect_row("getx_em_r");
      expect_row("getx_o_r");
      cmd(CMD_DBG_CHECK);
    end
    "ownr_drop_upg": begin
      // R listed as owner of an O entry while it holds S (its E went to S by FWD_S), R UPG;
      // then a dropped owner and an exact sharer's UPG.
      req(r, REQ_GETS, line);
      req(y, REQ_GETS, line);
      cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_S));
      req(r, REQ_UPG, line);
      cmd(CMD_EXPECT_STATE, y, 0, line, int'(ST_I));
      req(r, REQ_PUTX, line);
      req(r, REQ_GETS, line);
      cmd(CMD_DROP, r, 0, line);
      req(y, REQ_GETS, line);
      req(y, REQ_UPG, line);
      expect_row("upg_o_r");
      expect_row("upg_o_sharer");
      cmd(CMD_DBG_CHECK);
    end
    "stale_owner_fwd_s": begin
      // Owner downgraded from E by FWD_S is a stale owner for the next forwards.
      req(r, REQ_GETS, line);
      req(y, REQ_GETS, line);
      req(x, REQ_GETS, line);
      cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_S));
      req(3, REQ_GETX, line);
      expect_row("gets_em_x");
      expect_row("gets_o_x");
      expect_row("getx_o_x");
      cmd(CMD_DBG_CHECK);
    end
    "coarse_owner_group": begin
      // Owner 4 in group 1 with five sharers, so the vector is coarse and covers the owner.
      line_addr_t lines3[3];
      for (int v = 0; v < 3; v++) begin
        lines3[v] = ln(900 + v, 70);
        req(4, REQ_GETX, lines3[v]);
        foreach (group_sharers[k]) req(group_sharers[k], REQ_GETS, lines3[v]);
        cmd(CMD_EXPECT_STATE, 4, 0, lines3[v], int'(ST_O));
      end
      req(20, REQ_GETS, lines3[0]);
      req(20, REQ_UPG, lines3[0]);
      req(24, REQ_GETX, lines3[1]);
      req(4, REQ_PUTX, lines3[2]);
      req(30, REQ_GETX, lines3[2]);
      expect_row("upg_o_x");
      expect_row("getx_o_x");
      expect_row("putx_o_r");
      cmd(CMD_DBG_CHECK);
    end
    "upg_lost_race_coarse": begin
      // S entry with a coarse vector, a sharer's UPG loses to another sharer's GETX.
      req(x, REQ_GETX, line);
      foreach (group_sharers[k]) req(group_sharers[k], REQ_GETS, line);
      req(x, REQ_PUTX, line);
      cmd(CMD_REQ, 6, int'(REQ_GETX), line, 1);
      wait_cycles(2);
      cmd(CMD_REQ, 5, int'(REQ_UPG), line, 1);
      quiet_point();
      expect_row("getx_s");
      expect_row("upg_em_x");
      cmd(CMD_DBG_CHECK);
    end
    "putx_cross_fwd_s": begin
      req(r, REQ_GETX, line);
      cmd(CMD_REQ, y, int'(REQ_GETS), line, 1);
      wait_cycles(2);
      cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
      quiet_point();
      expect_row("gets_em_x");
      expect_row("putx_o_r");
      cmd(CMD_DBG_CHECK);
    end
    "putx_cross_fwd_x": begin
      req(r, REQ_GETX, line);
      cmd(CMD_REQ, x, int'(REQ_GETX), line, 1);
      wait_cycles(2);
      cmd(CMD_REQ, r, int'(REQ_PUTX), line, 1);
      quiet_point();
      expect_row("getx_em_x");
      expect_row("putx_em_x");
      cmd(CMD_DBG_CHECK);
    end
    "putx_cross_binv": begin
      // Every way but L0 held by a completion-wait entry, so the allocation must evict L0,
      // whose M owner sends PUTX just after the allocation commits.
      int set;
      int first;
      set   = 45;
      first = NumAgents / 2;
      req(r, REQ_GETX, ln(1000, set));
      for (int k = 1; k < SfWays; k++)
      cmd(CMD_REQ, 2 + k % 4, int'(REQ_GETS), ln(1000 + k, set), 0);
      quiet_point();
      for (int k = 1; k < SfWays; k++) begin
        agent_cfg(first + (k - 1) % (NumAgents / 2), AG_ACK_DELAY, 600);
        cmd(CMD_REQ, first + (k - 1) % (NumAgents / 2), int'(REQ_GETX), ln(1000 + k, set), 0);
      end
      wait_cycles(200);
      cmd(CMD_REQ, 1, int'(REQ_GETS), ln(1100, set), 0);
      wait_cycles(6);
      cmd(CMD_REQ, r, int'(REQ_PUTX), ln(1000, set), 1);
      quiet_point();
      expect_row("binv", 1);
      expect_row("putx_miss", 1);
      cmd(CMD_DBG_CHECK);
    end
    "handoff_deadlock": begin
      // Every way of one set held by a completion-wait entry, a waiter for each of those lines
      // (wait queue full), then requests to other lines of the set, then the COMP_ACKs.
      int set;
      set = 46;
      apb_w(RegSnpTimeout, 32'h0000_FFFF);
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, k % NumAgents, int'(REQ_GETS), ln(1200 + k, set), 0);
      wait_cycles(200);
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, (SfWays + k) % NumAgents, int'(REQ_GETS), ln(1200 + k, set), 0);
      wait_cycles(20);
      for (int k = 0; k < 3 * SfWays; k++)
      cmd(CMD_REQ, k % NumAgents, int'(REQ_GETS), ln(1300 + k, set), 0);
      quiet_point();
      expect_row("binv", 3 * SfWays);
      cmd(CMD_DBG_CHECK);
    end
    default: return 0;
  endcase
  return 1;
endfunction
