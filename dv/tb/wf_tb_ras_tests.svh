// RAS AND RECOVERY TESTS
function bit wf_tb_env::build_ras(string test);
  line_addr_t line;
  line_addr_t bad;
  int         r;
  int         x;
  int         y;
  r = 0;
  x = 1;
  y = 2;
  line = lines.make(5, 17);
  bad = local_line(line_local(line), slice_id_t'(cfg.slice + 1));
  case (test)
    // TIMEOUTS
    "timeout_fwd", "timeout_inv", "timeout_binv", "timeout_query", "timeout_wb_data",
    "timeout_comp_ack", "timeout_comp_ack_own": begin
      int d;
      d = 9;
      apb_w(RegSnpTimeout, 32'd200);
      apb_w(RegErrIrqEn, 32'h10);
      agent_cfg(d, AG_LATE_DELAY, 800);
      case (test)
        "timeout_fwd": begin
          req(d, REQ_GETX, line);
          agent_cfg(d, AG_MUTE_SNP, 32'h03);
          req(r, REQ_GETS, line, 0);
          cmd(CMD_EXPECT_POISON, r, 0, line, 1);
        end
        "timeout_inv": begin
          setup_shared(x, d, line);
          agent_cfg(d, AG_MUTE_SNP, 32'h04);
          req(r, REQ_GETX, line, 0);
        end
        "timeout_binv": begin
          for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(1400 + k, 47), 1);
          quiet_point();
          agent_cfg(d, AG_MUTE_SNP, 32'h08);
          req(r, REQ_GETS, ln(1500, 47), 0);
        end
        "timeout_query": begin
          inject(1, 1);
          req(x, REQ_GETX, line);
          poll(RegInjCount, '1, 1, 200);
          cmd(CMD_UNKNOWN, 0, 0, line);
          agent_cfg(d, AG_MUTE_SNP, 32'h10);
          req(r, REQ_GETS, line, 0);
          cmd(CMD_EXPECT_POISON, r, 0, line, 0);
          expected_errors |= 1 << ClsSfUe;
        end
        "timeout_wb_data": begin
          req(d, REQ_GETX, line);
          agent_cfg(d, AG_MUTE_WB, 1);
          req(d, REQ_PUTX, line);
        end
        "timeout_comp_ack_own": begin
          // Every completion-wait entry waits for a COMP_ACK 150 cycles late, within the bound,
          // so the completion to d goes out with its tracker's own home tag.
          for (int k = 0; k < NumCw; k++) begin
            agent_cfg((d + 1 + k) % NumAgents, AG_ACK_DELAY, 150);
            cmd(CMD_REQ, (d + 1 + k) % NumAgents, int'(REQ_GETS), ln(3500 + k, 56 + k), 0);
          end
          wait_cycles(20);
          agent_cfg(d, AG_MUTE_ACK, 1);
          hook(HK_NOTE_DAT, d);
          req(d, REQ_GETS, line);
          cmd(CMD_HOOK_CHECK, 0, 0, '0, 1);
        end
        default: begin
          agent_cfg(d, AG_MUTE_ACK, 1);
          req(d, REQ_GETS, line);
        end
      endcase

      // the agent is declared failed
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      poll(RegErrStatus, 32'h10, 32'h10, 100);
      wait_cycles(3);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
      apb_r(reg_cap(ClsTimeout, 1), d, 32'h3F);
      cmd(CMD_MARK_FAILED, d);
      cmd(CMD_NOTE_REG, 0, 0, '0, 0);
      script[$].addr = reg_count(ClsTimeout);

      // data the failed agent may hold dirty comes back poisoned
      case (test)
        "timeout_fwd": begin
          req(y, REQ_GETX, line, 0);
          cmd(CMD_EXPECT_POISON, y, 0, line, 1);
        end
        "timeout_binv": begin
          quiet_point();
          cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
          expected_errors |= 1 << ClsDatDrop;
          script.push_back('{kind: CMD_REQ, agent: y, op: int'(REQ_GETS), line: ln(1400, 47),
                           line2: ln(1401, 47), value: 0, addr: '0, data: '0, mask: '0,
                           strb: '1, err: 0});
          quiet_point();
          cmd(CMD_EXPECT_POISON, y, 0, '0, 3);
        end
        "timeout_wb_data", "timeout_comp_ack", "timeout_comp_ack_own": begin
          req(y, REQ_GETS, line, 0);
          cmd(CMD_EXPECT_POISON, y, 0, line, 1);
        end
        default: begin
          req(y, REQ_GETS, line, 0);
        end
      endcase

      // every other request completes and the late answer is dropped
      for (int k = 0; k < 8; k++)
      cmd(CMD_REQ, k == d ? 15 : k, int'(REQ_GETX), ln(1600 + k, 48 + k), 1);
      quiet_point();
      wait_cycles(900);
      quiet_point();
      case (test)
        "timeout_wb_data": begin
          apb_cmd(CMD_APB_MIN, reg_count(ClsDatDrop), 1);
          expected_errors |= 1 << ClsDatDrop;
        end
        default: begin
          apb_cmd(CMD_APB_MIN, reg_count(ClsRspDrop), 1);
          expected_errors |= 1 << ClsRspDrop;
        end
      endcase
      // the late COMP_ACK carries the home tag of d's own tracker
      if (test == "timeout_comp_ack_own") expect_hook_src(ClsRspDrop);
      expected_errors |= 1 << ClsTimeout;
      cmd(CMD_DBG_CHECK);
    end

    // REGISTERS
    "regs_access": begin
      logic [31:0] hwcfg;
      logic [31:0] set_mask;
      logic [31:0] way_mask;
      logic [11:0] unmapped [14];
      logic [11:0] zero_regs[17];
      hwcfg = {1'(LargeBuild), 3'd0, 4'(SetW), 8'(SfWays), 8'(NumTrk), 8'(NumAgents)};
      set_mask = (32'(1) << SetW) - 1;
      way_mask = ((32'(1) << WayW) - 1) << 16;
      unmapped = '{
          12'h008,
          12'h00C,
          12'h038,
          12'h03C,
          12'h060,
          12'h07C,
          12'h0A4,
          12'h0C0,
          12'h0FC,
          12'h190,
          12'h1FC,
          12'h200,
          12'h800,
          12'hFFC
      };

      // reset values, read during the initialization sweep
      apb_r(RegId, 32'h5746_0100);
      apb_r(RegHwcfg, hwcfg);
      apb_r(RegSnpTimeout, 32'h400);
      zero_regs = '{
          RegScrubInterval,
          RegScrubStatus,
          RegScrubPasses,
          RegErrStatus,
          RegErrIrqEn,
          RegErrOverflow,
          RegCntClear,
          RegFailedLo,
          RegFailedHi,
          RegDbgCtrl,
          RegDbgTag,
          RegDbgState,
          RegDbgSharers,
          RegInjCtrl,
          RegInjCount,
          RegRcvCount,
          RegEvtLost
      };
      foreach (zero_regs[k]) apb_r(zero_regs[k], 0);
      for (int c = 0; c < 9; c++) begin
        apb_r(reg_count(c), 0);
        for (int w = 0; w < 4; w++) apb_r(reg_cap(c, w), 0);
      end
      cmd(CMD_APB_IDLE);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
      wait_cycles(600);

      // read-only registers: PSLVERR on write, nothing changes
      apb_w(RegId, '1, '1, 1);
      apb_w(RegHwcfg, '1, '1, 1);
      apb_w(RegScrubStatus, '1, '1, 1);
      apb_w(RegScrubPasses, '1, '1, 1);
      apb_w(RegDbgTag, '1, '1, 1);
      apb_w(RegDbgState, '1, '1, 1);
      apb_w(RegDbgSharers, '1, '1, 1);
      apb_w(RegInjCount, '1, '1, 1);
      apb_w(RegRcvCount, '1, '1, 1);
      apb_w(RegEvtLost, '1, '1, 1);
      apb_w(RegFailedLo, '1, '1, 1);
      apb_w(RegFailedHi, '1, '1, 1);
      for (int c = 0; c < 9; c++) begin
        apb_w(reg_count(c), '1, '1, 1);
        for (int w = 0; w < 4; w++) apb_w(reg_cap(c, w), '1, '1, 1);
      end
      apb_r(RegId, 32'h5746_0100);
      apb_r(RegHwcfg, hwcfg);
      apb_r(RegScrubPasses, 0);
      apb_r(RegRcvCount, 0);
      apb_r(RegFailedLo, 0);
      apb_r(RegFailedHi, 0);
      apb_r(reg_count(4), 0);
      apb_r(reg_cap(4, 2), 0);

      // unmapped offsets
      foreach (unmapped[k]) begin
        apb_r(unmapped[k], 0, 0, 1);
        apb_w(unmapped[k], '1, '1, 1);
      end

      // read-write fields and PSTRB
      apb_w(RegSnpTimeout, '1);
      apb_r(RegSnpTimeout, 32'h0000_FFFF);
      apb_w(RegSnpTimeout, 32'h1234_5678, 4'b0001);
      apb_r(RegSnpTimeout, 32'h0000_FF78);
      apb_w(RegSnpTimeout + 12'h3, 32'h400);
      apb_r(RegSnpTimeout + 12'h1, 32'h400);
      apb_w(RegErrIrqEn, '1);
      apb_r(RegErrIrqEn, 32'h1FF);
      apb_w(RegErrIrqEn, 0);
      apb_w(RegScrubInterval, '1);
      apb_r(RegScrubInterval, '1);
      apb_w(RegScrubInterval, 0);
      apb_r(RegScrubInterval, 0);
      apb_r(RegScrubStatus, 1);
      apb_w(RegDbgCtrl, 32'h000F_07FF);
      apb_r(RegDbgCtrl, set_mask | way_mask, 32'h000F_07FF);
      apb_w(RegDbgCtrl, 0);
      apb_w(RegInjCtrl, 32'hFFFF_002F);
      apb_r(RegInjCtrl, 32'hFFFF_000F);
      apb_w(RegInjCtrl, 32'h0000_0002);
      apb_r(RegInjCtrl, 32'h0000_0002);
      apb_w(RegInjCtrl, 32'h0000_0003);
      apb_r(RegInjCtrl, 32'h0000_0003);
      apb_w(RegInjCtrl, 0);
      apb_r(RegInjCtrl, 0);

      // write-only and write-one-to-clear registers accept writes
      apb_w(RegCntClear, '1);
      apb_r(RegCntClear, 0);
      apb_w(RegErrStatus, '1);
      apb_w(RegErrOverflow, '1);
      apb_r(RegErrStatus, 0);
      apb_r(RegFailedLo, 0);
      apb_r(RegFailedHi, 0);

      // two misrouted reads: W1C with PSTRB, overflow, capture, counter clear and irq_o
      cmd(CMD_APB_IDLE);
      req(r, REQ_GETS, bad, 0);
      req(r, REQ_GETX, bad, 0);
      apb_r(RegErrStatus, 32'h4);
      apb_r(RegErrOverflow, 32'h4);
      apb_r(reg_count(ClsReq), 2);
      apb_r(reg_cap(ClsReq, 0), 32'h0800_0000, 32'hFF00_0000);
      apb_r(reg_cap(ClsReq, 2), 32'(bad[31:0]));
      apb_r(reg_cap(ClsReq, 3), 32'(bad[41:32]));
      cmd(CMD_APB_IDLE);
      wait_cycles(3);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
      apb_w(RegErrIrqEn, 32'h4);
      cmd(CMD_APB_IDLE);
      wait_cycles(3);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
      apb_w(RegErrStatus, 32'h4, 4'b0000);
      cmd(CMD_APB_IDLE);
      wait_cycles(3);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 1);
      apb_r(RegErrStatus, 32'h4);
      apb_w(RegErrStatus, 32'h4, 4'b0001);
      cmd(CMD_APB_IDLE);
      wait_cycles(3);
      cmd(CMD_EXPECT_IRQ, 0, 0, '0, 0);
      apb_r(RegErrStatus, 0);
      apb_w(RegErrOverflow, 32'h4);
      apb_r(RegErrOverflow, 0);
      apb_w(RegCntClear, 32'h4, 4'b0010);
      apb_r(reg_count(ClsReq), 2);
      apb_w(RegCntClear, 32'h4);
      apb_r(reg_count(ClsReq), 0);
      apb_r(RegId, 32'h5746_0100, '1, 0, 3'b111);
      apb_w(RegErrIrqEn, 0);
      cmd(CMD_APB_IDLE);
    end

    // FILTER ERRORS
    "ce_words": begin
      // One single-bit error on each word, each found by the next request to the set.
      for (int w = 0; w < 3; w++) begin
        inject(w, 0);
        req(x, REQ_GETS, ln(1700 + w, 80 + w));
        poll(RegInjCount, '1, w + 1, 200);
        apb_r(RegInjCtrl, 0, 32'h30);
        req(y, REQ_GETS, ln(1700 + w, 80 + w));
        apb_r(reg_count(ClsSfCe), w + 1);
      end
      apb_r(reg_cap(ClsSfCe, 0), 32'(80), 32'h0003_07FF);
      apb_r(RegErrOverflow, 32'h1);
      apb_r(reg_count(ClsSfUe), 0);
      expected_errors = 1 << ClsSfCe;
      cmd(CMD_DBG_CHECK);
    end
    "ue_state_m_line", "ue_state_scrub": begin
      // Double-bit error on the state word of the entry of a Modified line.
      inject(1, 1);
      req(x, REQ_GETX, line);
      poll(RegInjCount, '1, 1, 200);
      cmd(CMD_UNKNOWN, 0, 0, line);
      cmd(CMD_EXPECT_STATE, x, 0, line, int'(ST_M));
      if (test == "ue_state_scrub") begin
        apb_w(RegScrubInterval, 2);
        poll(RegScrubPasses, '1, 2, 12000);
        apb_w(RegScrubInterval, 0);
        apb_r(reg_count(ClsSfUe), 1);
        quiet_point();
        cmd(CMD_EXPECT_RECOVERED, 0, 0, line);
        expect_query(QM_RECOVERY, 1, line);
        expect_rcv(1);
        scan(line);
        scan_expect(SC_LINE_STATE, 1, line, x);
      end
      req(r, REQ_GETS, line);
      expect_query(QM_ALL, 1, line);
      if (test == "ue_state_scrub") expect_rcv(1);
      cmd(CMD_EXPECT_STATE, x, 0, line, int'(ST_O));
      cmd(CMD_EXPECT_POISON, r, 0, line, 0);
      apb_r(reg_count(ClsSfUe), 1);
      apb_r(reg_cap(ClsSfUe, 0), 32'h0001_0000 | 32'(17), 32'h0003_07FF);
      expect_row("gets_em_x");
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "ue_tag_one": begin
      // Double-bit error on one tag word: rebuilt from the parity word, no QUERY.
      inject(0, 1);
      req(x, REQ_GETX, line);
      poll(RegInjCount, '1, 1, 200);
      cmd(CMD_DAMAGE);
      req(r, REQ_GETS, line);
      apb_r(reg_count(ClsSfUe), 1);
      apb_r(reg_cap(ClsSfUe, 0), 32'(17), 32'h0003_07FF);
      expect_row("gets_em_x");
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "ue_tag_two": begin
      // Two tag words of one set damaged in one write (pair injection), then requests that
      // miss in the set broadcast.
      req(x, REQ_GETX, ln(1800, 90));
      inject(3, 1);
      req(y, REQ_GETX, ln(1801, 90));
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      scan(ln(1800, 90));
      scan_expect(SC_LOST_WAYS, 2);
      cmd(CMD_EXPECT_LOST, 0, 0, ln(1800, 90));
      req(3, REQ_GETS, ln(1800, 90));
      req(3, REQ_GETS, ln(1801, 90));
      req(3, REQ_GETS, ln(1802, 90));
      req(3, REQ_GETS, ln(1803, 90));
      expect_query(QM_REQUEST, 1, ln(1801, 90));
      apb_cmd(CMD_APB_MIN, RegRcvCount, 1);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end

    // LOST WAYS AND THE LOST-LINE COUNT
    "lost_pair": begin
      // A pair injection on one write of a full set leaves two LOST ways, and the QUERY of the
      // next request to each lost line puts it back into a LOST way.
      line_addr_t base;
      base = ln(1900, 91);
      fill_set(base, 1900, 1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 0);
      inject(3, 1);
      req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
      poll(RegInjCount, '1, 1, 300);
      apb_r(RegInjCtrl, 0, 32'h30);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      cmd(CMD_EXPECT_LOST, 0, 0, base);
      scan(base);
      scan_expect(SC_LOST_WAYS, 2);
      scan_expect(SC_LOST_COUNT, 0);
      expect_rcv(0);
      req_pick(0, REQ_GETS, 1);
      expect_rcv(1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 1);
      scan_expect(SC_LOST_COUNT, 0);
      req_pick(0, REQ_GETS, 1);
      expect_rcv(2);
      expect_query(QM_REQUEST, 2);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 0);
      // out of broadcast mode: a new line allocates with no QUERY
      req(0, REQ_GETS, ln(1950, 91), 0);
      expect_rcv(2);
      expect_query(QM_ALL, 2);
      // CNT_CLEAR bit 18 clears RCV_COUNT, and only with its byte lane
      apb_w(RegCntClear, 32'h0004_0000, 4'b1011);
      expect_rcv(2);
      apb_w(RegCntClear, 32'h0004_0000);
      expect_rcv(0);
      apb_w(RegCntClear, 32'h0008_0000);
      apb_expect(RegEvtLost, 0);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
      expect_row("binv", 1);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "lost_reuse": begin
      // A miss with no holder reuses a LOST way whose line is still held (count 1). The first
      // lost line then goes into the other LOST way, and the second allocates with a victim
      // and takes the count back to 0.
      line_addr_t base;
      base = ln(2000, 92);
      fill_set(base, 2000, 1);
      inject(3, 1);
      req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      cmd(CMD_EXPECT_LOST, 0, 0, base);
      scan(base);
      scan_expect(SC_LOST_WAYS, 2);
      scan_expect(SC_LOST_COUNT, 0);
      req(0, REQ_GETS, ln(2050, 92), 0);
      expect_rcv(1);
      expect_query(QM_REQUEST, 1, ln(2050, 92));
      scan(base);
      scan_expect(SC_LOST_WAYS, 1);
      scan_expect(SC_LOST_COUNT, 1);
      scan_expect(SC_LINE_STATE, 1, ln(2050, 92), 0);
      req_pick(NumAgents - 2, REQ_GETS, 1);
      expect_rcv(2);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 1);
      req_pick(NumAgents - 3, REQ_GETS, 1);
      expect_rcv(3);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 0);
      req(0, REQ_GETS, ln(2051, 92), 0);
      expect_rcv(3);
      expect_query(QM_ALL, 3);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
      expect_row("binv", 2);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "lost_count": begin
      // Count 0, then 1 after a LOST-way reuse whose new tag is damaged again with its LOST
      // partner, then 15 after a parity-word error while ways are LOST, sticky through
      // recoveries with holders and a miss with none.
      line_addr_t base;
      base = ln(2100, 93);
      fill_set(base, 2100, 1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 0);
      inject(3, 1);
      req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 2);
      scan_expect(SC_LOST_COUNT, 0);

      // reuse of a LOST way, then a pair injection on a hit of the reused way
      cand_lines.push_back(ln(2150, 93));
      picked[longint'(ln(2150, 93))] = 1;
      req(0, REQ_GETS, ln(2150, 93), 0);
      expect_rcv(1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 1);
      scan_expect(SC_LOST_COUNT, 1);
      inject(3, 1);
      req(0, REQ_GETS, ln(2150, 93), 0);
      poll(RegInjCount, '1, 2, 300);
      expect_rcv(1);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 2);
      scan_expect(SC_LOST_COUNT, 1);
      scan_expect(SC_LINE_PRESENT, 0, ln(2150, 93));
      picked.delete(longint'(ln(2150, 93)));

      // parity-word error while two ways are LOST
      cmd(CMD_RECOVERY_ANY, 0, 0, '0, 1);
      inject(2, 1);
      req_pick(NumAgents - 2, REQ_GETS, 0);
      poll(RegInjCount, '1, 3, 300);
      expect_rcv(1);
      scan(base);
      scan_expect(SC_LOST_WAYS, 2);
      scan_expect(SC_LOST_COUNT, 15);

      // three lost lines with holders, two into the LOST ways and the third allocated
      for (int k = 0; k < 3; k++) begin
        req_pick(NumAgents - 3 - k, REQ_GETS, 1);
        expect_rcv(2 + k);
        scan(base);
        scan_expect(SC_LOST_WAYS, k < 2 ? 1 - k : 0);
        scan_expect(SC_LOST_COUNT, 15);
      end

      // a miss with no holder still broadcasts, a hit does not
      req(0, REQ_GETS, ln(2160, 93), 0);
      expect_rcv(5);
      expect_query(QM_REQUEST, 1, ln(2160, 93));
      req(0, REQ_GETS, ln(2160, 93), 0);
      expect_rcv(5);
      scan(base);
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, 15);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 3);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "all_lost": begin
      // Pair injections on hits of even ways make every way of a full set LOST. Misses with no
      // holder are then issued together, and then the lost lines. In a second set every way
      // is UNKNOWN and held by nobody, so a miss posts and a recovery tracker frees a way.
      int set;
      int set2;
      int count;
      set = 94;
      set2 = 95;
      count = 0;
      cfg.max_cycles = 80000;
      fill_set(ln(2200, set), 2200, 1);
      scan(ln(2200, set));
      for (int k = 0; k < SfWays / 2; k++) begin
        inject(3, 1);
        cmd(CMD_REQ_WAY, 0, int'(REQ_GETS), ln(2200, set), 2 * k);
        quiet_point();
        poll(RegInjCount, '1, k + 1, 300);
        cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
        scan(ln(2200, set));
        scan_expect(SC_LOST_WAYS, 2 * (k + 1));
      end
      expect_rcv(0);
      for (int k = 0; k < SfWays; k++)
      cmd(CMD_REQ, (SfWays + 1 + k) % NumAgents, int'(REQ_GETS), ln(2300 + k, set), 0);
      quiet_point();
      count = SfWays > 15 ? 15 : SfWays;
      expect_rcv(SfWays);
      scan(ln(2200, set));
      scan_expect(SC_LOST_WAYS, 0);
      scan_expect(SC_LOST_COUNT, count);
      for (int k = 0; k < SfWays; k++) req_pick(NumAgents - 1, REQ_GETS, 1);
      expect_rcv(2 * SfWays);
      scan(ln(2200, set));
      scan_expect(SC_LOST_COUNT, count == 15 ? 15 : count - SfWays);

      // every way UNKNOWN, none held
      for (int k = 0; k < SfWays; k++) begin
        inject(1, 1);
        req(1 + k % (NumAgents - 1), REQ_GETS, ln(2400 + k, set2), 0);
        poll(RegInjCount, '1, SfWays / 2 + k + 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, ln(2400 + k, set2));
        if (k % 2 == 0) cmd(CMD_DROP, 1 + k % (NumAgents - 1), 0, ln(2400 + k, set2));
      end
      scan(ln(2400, set2));
      scan_expect(SC_UNKNOWN_WAYS, SfWays);
      cmd(CMD_NOTE_REG);
      script[$].addr = RegRcvCount;
      req(0, REQ_GETS, ln(2500, set2), 0);
      expect_query(QM_RECOVERY, 1);
      expect_rcv(2 * SfWays + 1);
      scan(ln(2400, set2));
      scan_expect(SC_UNKNOWN_WAYS, SfWays - 1);
      scan_expect(SC_LINE_STATE, 1, ln(2500, set2), 0);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), SfWays / 2 + SfWays);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end

    // FAILED OWNERS
    "failed_owner": begin
      // Agent 9 owns lines in M (one of them with a damaged state word) and in O, stops
      // answering and is declared failed through a forward on another line. Then recovery,
      // eviction and forwards of its lines, and an owner that fails before its COMP_ACK.
      int         d;
      int         w;
      int         z;
      line_addr_t damaged;
      line_addr_t fwd_line;
      line_addr_t getx_line;
      line_addr_t gets_line;
      line_addr_t acked;
      d         = 9;
      w         = 10;
      z         = 3;
      damaged   = ln(2700, 100);
      fwd_line  = ln(2701, 101);
      getx_line = ln(2702, 103);
      gets_line = ln(2703, 104);
      acked     = ln(2704, 105);
      apb_w(RegSnpTimeout, 32'd200);
      inject(1, 1);
      req(d, REQ_GETX, damaged);
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_UNKNOWN, 0, 0, damaged);
      req(d, REQ_GETX, fwd_line);
      req(d, REQ_GETX, getx_line);
      req(d, REQ_GETX, gets_line);
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(2800 + k, 102), 1);
      quiet_point();
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, y, int'(REQ_GETS), ln(2800 + k, 102), 0);
      quiet_point();

      // declared failed through a forward that is never answered
      agent_cfg(d, AG_MUTE_SNP, 32'h1F);
      req(r, REQ_GETS, fwd_line, 0);
      cmd(CMD_EXPECT_POISON, r, 0, fwd_line, 1);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);

      // (a) UNKNOWN entry with no owner answering, memory poisoned before the read
      req(y, REQ_GETS, damaged, 0);
      cmd(CMD_EXPECT_POISON, y, 0, damaged, 1);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, damaged);
      expect_query(QM_REQUEST, 1, damaged);
      expect_rcv(1);

      // (b) victim whose owner failed, BINV to the sharer only and the line poisoned
      req(r, REQ_GETS, ln(2900, 102), 0);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
      cmd(CMD_REQ_BINV, z, int'(REQ_GETS), '0, 0);
      quiet_point();
      cmd(CMD_EXPECT_POISON, z, 0, '0, 3);

      // (c) forwards to the failed owner are not sent, memory data comes poisoned
      req(y, REQ_GETX, getx_line, 0);
      cmd(CMD_EXPECT_POISON, y, 0, getx_line, 1);
      cmd(CMD_EXPECT_STATE, y, 0, getx_line, int'(ST_M));
      req(z, REQ_GETS, gets_line, 0);
      cmd(CMD_EXPECT_POISON, z, 0, gets_line, 1);
      cmd(CMD_EXPECT_STATE, z, 0, gets_line, int'(ST_S));

      // (d) requester of dirty forwarded data fails before COMP_ACK and stays owner
      req(11, REQ_GETX, acked);
      agent_cfg(w, AG_MUTE_ACK, 1);
      req(w, REQ_GETX, acked);
      poll(RegFailedLo, 32'(1) << w, 32'(1) << w, 3000);
      cmd(CMD_MARK_FAILED, w);
      req(y, REQ_GETS, acked, 0);
      cmd(CMD_EXPECT_POISON, y, 0, acked, 1);

      apb_expect(reg_count(ClsTimeout), 2);
      apb_expect(reg_count(ClsRspDrop), 0);
      expect_row("gets_em_x", 2);
      expect_row("getx_em_x", 2);
      expected_errors = (1 << ClsSfUe) | (1 << ClsTimeout);
      cmd(CMD_DBG_CHECK);
    end
    "binv_late_data": begin
      // Agent 9 owns every way of a set in M and is declared failed through a COMP_ACK that
      // never comes. A BINV sent to it 400 cycles before that is answered with dirty data
      // about 100 cycles after it, within the BINV's own bound, so the tracker takes the data.
      int         d;
      line_addr_t held;
      d    = 9;
      held = ln(3001, 111);
      apb_w(RegSnpTimeout, 32'd800);
      for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(3100 + k, 110), 1);
      quiet_point();
      agent_cfg(d, AG_ACK_DELAY, 60000);
      cmd(CMD_REQ, d, int'(REQ_GETX), held, 1);
      cmd(CMD_WAIT_AGENT, d);
      wait_cycles(400);
      agent_cfg(d, AG_SNP_DELAY, 680);
      script[$].line = 8'h08;
      cmd(CMD_REQ, r, int'(REQ_GETS), ln(3200, 110), 0);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_KILL, d);
      cmd(CMD_MARK_FAILED, d);
      wait_cycles(1500);
      quiet_point();
      cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, '0, 2);
      apb_expect(reg_count(ClsTimeout), 1);
      apb_expect(reg_count(ClsRspDrop), 0);
      apb_expect(reg_count(ClsDatDrop), 0);
      expect_row("binv", 1);
      expected_errors = 1 << ClsTimeout;
      cmd(CMD_DBG_CHECK);
    end

    // FAILED-AGENT MASK
    "regs_failed": begin
      int d;
      d = 9;
      apb_w(RegSnpTimeout, 32'd200);
      agent_cfg(d, AG_MUTE_ACK, 1);
      req(d, REQ_GETS, line);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      cmd(CMD_MARK_FAILED, d);
      apb_w(RegFailedLo, 0, '1, 1);
      apb_w(RegFailedLo, '1, '1, 1);
      apb_w(RegFailedHi, '1, '1, 1);
      apb_expect(RegFailedLo, 32'(1) << d);
      apb_expect(RegFailedHi, 0);
      apb_w(RegCntClear, '1);
      apb_w(RegErrStatus, '1);
      apb_w(RegErrOverflow, '1);
      apb_expect(RegFailedLo, 32'(1) << d);
      wait_cycles(100);
      apb_expect(RegFailedLo, 32'(1) << d);

      // only a reset clears the mask, and the agent works again after it
      cmd(CMD_RESET);
      apb_expect(RegFailedLo, 0);
      apb_expect(RegFailedHi, 0);
      req(d, REQ_GETX, ln(3300, 120));
      req(r, REQ_GETS, ln(3300, 120));
      expect_row("gets_em_x");
      cmd(CMD_DBG_CHECK);
    end

    "reset_recovery": begin
      // Reset while a recovery tracker's QUERY is open and the scrubber runs, then a request
      // to the recovered line in the first cycle the fabric may send one.
      agent_cfg(4, AG_SNP_DELAY, 300);
      script[$].line = 8'h10;
      inject(1, 1);
      req(x, REQ_GETX, ln(3400, 30));
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_UNKNOWN, 0, 0, ln(3400, 30));
      apb_w(RegScrubInterval, 1);
      wait_query(ln(3400, 30), 1);
      cmd(CMD_RESET, 0, 0, ln(3400, 30), 1);
      quiet_point();
      expect_query(QM_ALL, 1, ln(3400, 30));
      expect_rcv(0);
      apb_expect(RegScrubInterval, 0);
      expect_row("gets_miss");
      cmd(CMD_DBG_CHECK);
    end

    // COUNTER CLEARS MEETING AN EVENT
    "rcv_count_clear": begin
      // Two LOST ways keep the set in broadcast mode, so every request to a fresh line of it
      // starts a recovery.
      line_addr_t base;
      clear_set = 94;
      base = ln(3900, clear_set);
      fill_set(base, 3900, 1);
      inject(3, 1);
      req(NumAgents - 1, REQ_GETS, cand_lines[0], 0);
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_DBG_CHECK, 0, 0, '0, 1);
      cmd(CMD_EXPECT_LOST, 0, 0, base);
      clear_race = "rcv_start_meets_clear";
      clear_queries = 1;
      clear_sweep(CS_REQ, 32'h0004_0000, RegRcvCount, -24, 4);

      // The walk of the debug window does not read the lost-line count, so the two lost lines
      // are recovered to take it back to 0 first.
      req_pick(NumAgents - 2, REQ_GETS, 1);
      req_pick(NumAgents - 3, REQ_GETS, 1);
      scan(base);
      scan_expect(SC_LOST_COUNT, 0);
      apb_cmd(CMD_APB_MIN, reg_count(ClsSfUe), 1);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    "evt_lost_clear": begin
      // Unexpected COMP_ACKs on both lanes in two cycles are more than the snoop unit can pass on.
      clear_race = "lost_event_meets_clear";
      clear_events = 0;
      clear_sweep(CS_DROPS, 32'h0008_0000, RegEvtLost, -16, 8, 2);
      apb_cmd(CMD_APB_MIN, reg_count(ClsRspDrop), 1);
      expected_errors = 1 << ClsRspDrop;
    end

    // W1C OF A STATUS BIT MEETING AN EVENT
    "err_status_clear": begin
      clear_race = "err_event_meets_status_clear";
      apb_w(RegErrIrqEn, 32'(1) << ClsRspDrop);
      // RSP in is ignored until the initialization sweep is over
      wait_cycles(600);
      status_sweep(-10, 6);
      expected_errors = 1 << ClsRspDrop;
    end

    // WRITE AFTER A FAILED WRITE
    "wr_err_two": begin
      // The write W1 (owner x writes back from O) fails. W2 (sharer y upgrades, stores and
      // writes back) must wait for the poisoned rewrite of W1. B responses take 300 cycles.
      cfg.b_latency = 300;
      req(x, REQ_GETX, line);
      req(y, REQ_GETS, line);
      cmd(CMD_MEM_WR_ERR, 0, 0, line);
      cmd(CMD_REQ, x, int'(REQ_PUTX), line, 1);
      cmd(CMD_WAIT_AGENT, x);
      cmd(CMD_REQ, y, int'(REQ_UPG), line, 1);
      cmd(CMD_WAIT_AGENT, y);
      cmd(CMD_REQ, y, int'(REQ_PUTX), line, 1);
      cmd(CMD_WAIT_AGENT, y);
      quiet_point();
      cmd(CMD_WRITE_ORDER, 0, 0, line);
      cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, line);
      req(r, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, r, 0, line, 0);
      apb_expect(reg_count(ClsAxiWr), 1);
      expect_row("putx_o_r");
      expect_row("upg_s_exact");
      expect_row("putx_em_r");
      expected_errors = 1 << ClsAxiWr;
      cmd(CMD_DBG_CHECK);
    end

    // REWRITES AFTER REPEATED WRITE ERRORS
    "axi_wr_err_twice", "axi_wr_err_many": begin
      // Memory fails the writeback and its first rewrites and keeps the old line. The read of
      // y, asked for while the rewrites go on, must wait for the OKAY and return poison.
      int errors;
      errors = test == "axi_wr_err_twice" ? 2 : 4;
      req(x, REQ_GETX, line);
      cmd(CMD_MEM_WR_ERR, 0, 0, line, errors);
      cmd(CMD_REQ, x, int'(REQ_PUTX), line, 1);
      cmd(CMD_WAIT_AGENT, x);
      cmd(CMD_REQ, y, int'(REQ_GETS), line, 0);
      quiet_point();
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      cmd(CMD_EXPECT_MEM_POISON, 0, 0, line);
      cmd(CMD_REWRITE_CHECK, 0, 0, line, errors);
      apb_expect(reg_count(ClsAxiWr), errors);
      apb_expect(reg_cap(ClsAxiWr, 2), 32'(line));
      expect_row("putx_em_r");
      expect_row("gets_miss");
      expected_errors = 1 << ClsAxiWr;
      cmd(CMD_DBG_CHECK);
    end
    "wr_rewrite_stall": begin
      // Each round five owners write back at once under AW and W backpressure. The first
      // writeback fails, so that its B comes while the later writes are queued or in flight,
      // and the B delay of 5 to 30 cycles moves the rewrite along the queue's drain.
      int owners;
      owners = 5;
      for (int round = 0; round < int'(cfg.rounds); round++) begin
        line_addr_t round_lines[5];
        for (int k = 0; k < owners; k++) begin
          round_lines[k] = ln(3100 + 8 * round + k, 130 + k);
          cmd(CMD_REQ, 1 + k, int'(REQ_GETX), round_lines[k], 1);
        end
        quiet_point();
        cmd(CMD_MEM_WR_ERR, 0, 0, round_lines[0]);
        for (int k = 0; k < owners; k++) cmd(CMD_REQ, 1 + k, int'(REQ_PUTX), round_lines[k], 1);
        quiet_point();
        for (int k = 0; k < owners; k++) begin
          cmd(CMD_REQ, 1 + owners + k, int'(REQ_GETS), round_lines[k], 0);
          quiet_point();
          cmd(CMD_EXPECT_POISON, 1 + owners + k, 0, round_lines[k], int'(k == 0));
          cmd(k == 0 ? CMD_EXPECT_MEM_POISON : CMD_EXPECT_MEM_CLEAN, 0, 0, round_lines[k]);
        end
      end
      apb_expect(reg_count(ClsAxiWr), cfg.rounds);
      expect_row("putx_em_r", owners * cfg.rounds);
      expected_errors = 1 << ClsAxiWr;
      cmd(CMD_DBG_CHECK);
    end

    // SCRUB-STARTED RECOVERY MEETING A REQUEST
    "scrub_meet": begin
      // Agent 4 answers QUERY 300 cycles late, so each recovery is still open when the other
      // side reaches the line. First the request's QUERY is open when the scrubber finds the
      // way, then the recovery tracker's QUERY is open when the request arrives.
      line_addr_t first;
      line_addr_t second;
      first  = ln(2600, 5);
      second = ln(2601, 200);
      agent_cfg(4, AG_SNP_DELAY, 300);
      script[$].line = 8'h10;
      inject(1, 1);
      req(x, REQ_GETX, first);
      poll(RegInjCount, '1, 1, 300);
      cmd(CMD_UNKNOWN, 0, 0, first);
      inject(1, 1);
      req(x, REQ_GETX, second);
      poll(RegInjCount, '1, 2, 300);
      cmd(CMD_UNKNOWN, 0, 0, second);

      cmd(CMD_REQ, r, int'(REQ_GETS), first, 0);
      wait_query(first, 1);
      apb_w(RegScrubInterval, 1);
      wait_cycles(60);
      apb_w(RegScrubInterval, 0);
      quiet_point();
      expect_query(QM_REQUEST, 1, first);
      expect_query(QM_RECOVERY, 0, first);
      expect_rcv(1);

      apb_w(RegScrubInterval, 1);
      wait_query(second, 1, 4000);
      apb_w(RegScrubInterval, 0);
      cmd(CMD_REQ, y, int'(REQ_GETS), second, 0);
      quiet_point();
      expect_query(QM_RECOVERY, 1, second);
      expect_query(QM_ALL, 1, second);
      expect_rcv(2);
      scan(first);
      scan_expect(SC_LINE_STATE, 2, first, x);
      scan(second);
      scan_expect(SC_LINE_STATE, 2, second, x);
      expect_ue_count(2);
      expect_row("gets_em_x", 2);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end

    // UNEXPECTED COMP_ACK AND DAT IN
    "cack_unexpected": begin
      // A second COMP_ACK after the one that closed a read, then a COMP_ACK after an error
      // completion. Both carry the epoch and agent of their completion.
      int a;
      a = 3;
      hook(HK_ACK_AFTER_ACK, a);
      req(a, REQ_GETS, line);
      cmd(CMD_HOOK_CHECK);
      apb_expect(reg_count(ClsRspDrop), 1);
      expect_hook_src(ClsRspDrop);
      apb_w(RegErrStatus, 32'(1) << ClsRspDrop);
      req(x, REQ_GETX, line);
      hook(HK_ACK_AFTER_ERROR, a);
      req(a, REQ_GETS, bad, 0);
      cmd(CMD_HOOK_CHECK);
      apb_expect(reg_count(ClsRspDrop), 2);
      expect_hook_src(ClsRspDrop);
      req(y, REQ_GETS, line);
      apb_expect(reg_count(ClsRspDrop), 2);
      expect_row("gets_miss");
      expect_row("getx_em_x");
      expect_row("err_read");
      expect_row("gets_em_x");
      expected_errors = (1 << ClsReq) | (1 << ClsRspDrop);
      cmd(CMD_DBG_CHECK);
    end
    "dat_in_wrong_agent": begin
      // Agent y sends two DAT-in beats with another line's data on the home index that waits for
      // the writeback of x. They reach the home about ten cycles before the beats of x.
      req(x, REQ_GETX, line);
      hook(HK_DAT_ON_WB_GO, x, y);
      req(x, REQ_PUTX, line);
      cmd(CMD_HOOK_CHECK);
      cmd(CMD_EXPECT_MEM_CLEAN, 0, 0, line);
      req(r, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, r, 0, line, 0);
      apb_expect(reg_count(ClsDatDrop), 2);
      expect_hook_src(ClsDatDrop);
      apb_expect(reg_count(ClsRspDrop), 0);
      expect_row("putx_em_r");
      expect_row("gets_miss");
      expected_errors = 1 << ClsDatDrop;
      cmd(CMD_DBG_CHECK);
    end

    // RECOVERY QUEUE FULL OF HELD LINES
    "rcv_queue_held": begin
      // Agent 4 answers QUERY 150 cycles late. The scrubber posts the UNKNOWN line of set 0, which
      // the recovery tracker takes, and then those of sets 20 to 25, which fill the queue of four
      // while the tracker waits. Requests then hold every posted line, waiting for the QUERY
      // context, and a miss in a set whose ways are all UNKNOWN and unheld has its post refused.
      // The queued lines are dropped as held, and each drop must wake the miss.
      int         full;
      line_addr_t posted[7];
      line_addr_t miss;
      full = 200;
      miss = ln(3690, full);
      for (int k = 0; k < 7; k++) posted[k] = ln(3700 + k, k == 0 ? 0 : 19 + k);
      for (int k = 0; k < SfWays; k++) begin
        inject(1, 1);
        req(1 + k % (NumAgents - 1), REQ_GETS, ln(3600 + k, full), 0);
        poll(RegInjCount, '1, k + 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, ln(3600 + k, full));
        if (k % 2 == 0) cmd(CMD_DROP, 1 + k % (NumAgents - 1), 0, ln(3600 + k, full));
      end
      foreach (posted[k]) begin
        inject(1, 1);
        req(1 + k, REQ_GETS, posted[k], 0);
        poll(RegInjCount, '1, SfWays + k + 1, 300);
        cmd(CMD_UNKNOWN, 0, 0, posted[k]);
      end
      scan(ln(3600, full));
      scan_expect(SC_UNKNOWN_WAYS, SfWays);
      apb_expect(RegScrubStatus, 0);

      // scrub from set 0 until the tracker's QUERY is out and set 25 is passed
      agent_cfg(4, AG_SNP_DELAY, 150);
      script[$].line = 8'h10;
      apb_w(RegScrubInterval, 1);
      wait_query(posted[0], 1, 100);
      wait_cycles(40);
      apb_w(RegScrubInterval, 0);
      apb_cmd(CMD_APB_MIN, RegScrubStatus, 26);
      cmd(CMD_NOTE_REG);
      script[$].addr = RegScrubStatus;
      apb_expect(RegScrubStatus, 0, 32'hFFFF_FF80);

      // hold every posted line, then the miss
      for (int k = 1; k < 7; k++) cmd(CMD_REQ, 8 + k, int'(REQ_GETS), posted[k], 0);
      cmd(CMD_REQ, 0, int'(REQ_GETS), miss, 0);
      quiet_point();

      expect_query(QM_RECOVERY, 1, posted[0]);
      for (int k = 1; k < 7; k++) begin
        expect_query(QM_REQUEST, 1, posted[k]);
        expect_query(QM_RECOVERY, 0, posted[k]);
      end
      expect_query(QM_REQUEST, 0, miss);
      scan(miss);
      scan_expect(SC_UNKNOWN_WAYS, SfWays - 1);
      scan_expect(SC_LINE_STATE, 1, miss, 0);
      apb_expect(RegScrubPasses, 0);
      apb_expect(RegScrubStatus, 0, 32'hFFFF_FF80);
      expected_errors = 1 << ClsSfUe;
      cmd(CMD_DBG_CHECK);
    end
    default: return 0;
  endcase
  return 1;
endfunction
