  // COVERAGE TESTS
  function bit build_cov(string test);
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
      "timeout_comp_ack_tracker": begin
        // Every completion-wait entry is held by a slow COMP_ACK when d's read completes, so
        // its tracker waits for the COMP_ACK itself, which never comes.
        apb_w(RegSnpTimeout, 32'd200);
        agent_cfg(d, AG_LATE_DELAY, 800);
        for (int k = 0; k < NumCw; k++) agent_cfg(10 + k % 6, AG_ACK_DELAY, 150);
        agent_cfg(d, AG_MUTE_ACK, 1);
        for (int k = 0; k < NumCw; k++)
        cmd(CMD_REQ, 10 + k % 6, int'(REQ_GETS), ln(2700 + k, 60 + k), 0);
        cmd(CMD_REQ, d, int'(REQ_GETS), line, 0);
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        apb_r(reg_cap(ClsTimeout, 1), d, 32'h3F);
        cmd(CMD_MARK_FAILED, d);
        quiet_point();
        req(y, REQ_GETS, line, 0);
        cmd(CMD_EXPECT_POISON, y, 0, line, 1);
        wait_cycles(900);
        quiet_point();
        apb_cmd(CMD_APB_MIN, reg_count(ClsRspDrop), 1);
        expected_errors = (1 << ClsTimeout) | (1 << ClsRspDrop);
        cmd(CMD_DBG_CHECK);
      end
      "timeout_binv_data": begin
        // d owns every line of a set in M and answers the BINV of the victim with BINV_DATA but
        // sends no data. The victim is written poisoned, and d's other lines read poisoned.
        apb_w(RegSnpTimeout, 32'd200);
        agent_cfg(d, AG_LATE_DELAY, 800);
        for (int k = 0; k < SfWays; k++) cmd(CMD_REQ, d, int'(REQ_GETX), ln(2900 + k, 49), 1);
        quiet_point();
        agent_cfg(d, AG_MUTE_WB, 1);
        req(r, REQ_GETS, ln(3000, 49), 0);
        poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
        apb_r(reg_cap(ClsTimeout, 1), d, 32'h3F);
        cmd(CMD_MARK_FAILED, d);
        quiet_point();
        cmd(CMD_EXPECT_MEM_POISON, 0, 0, '0, 2);
        script.push_back('{kind: CMD_REQ, agent: y, op: int'(REQ_GETS), line: ln(2900, 49),
                         line2: ln(2901, 49), value: 0, addr: '0, data: '0, mask: '0, strb: '1,
                         err: 0});
        quiet_point();
        cmd(CMD_EXPECT_POISON, y, 0, '0, 3);
        wait_cycles(900);
        quiet_point();
        apb_cmd(CMD_APB_MIN, reg_count(ClsDatDrop), 1);
        expected_errors = (1 << ClsTimeout) | (1 << ClsDatDrop);
        cmd(CMD_DBG_CHECK);
      end
      "rcv_queue_full": begin
        // State words of six lines in neighbouring sets are damaged. Agent 4 answers QUERY late,
        // so while the recovery tracker works on the first line the scrubber posts the next
        // four, which fill the queue, and the post of the sixth is refused until later passes.
        int lines_damaged;
        lines_damaged = 6;
        agent_cfg(4, AG_SNP_DELAY, 300);
        script[$].line = 8'h10;
        for (int k = 0; k < lines_damaged; k++) begin
          inject(1, 1);
          req(x, REQ_GETX, ln(2800 + k, 300 + k));
          poll(RegInjCount, '1, k + 1, 300);
          cmd(CMD_UNKNOWN, 0, 0, ln(2800 + k, 300 + k));
        end
        apb_w(RegScrubInterval, 1);
        poll(RegRcvCount, '1, lines_damaged, 20000);
        apb_w(RegScrubInterval, 0);
        quiet_point();
        expect_rcv(lines_damaged);
        expect_ue_count(lines_damaged);
        for (int k = 0; k < lines_damaged; k++) begin
          cmd(CMD_EXPECT_RECOVERED, 0, 0, ln(2800 + k, 300 + k));
          expect_query(QM_RECOVERY, 1, ln(2800 + k, 300 + k));
          scan(ln(2800 + k, 300 + k));
          scan_expect(SC_LINE_STATE, 1, ln(2800 + k, 300 + k), x);
        end
        for (int k = 0; k < lines_damaged; k++) req(r, REQ_GETS, ln(2800 + k, 300 + k));
        expect_row("gets_em_x", lines_damaged);
        expected_errors = 1 << ClsSfUe;
        cmd(CMD_DBG_CHECK);
      end
      default: return 0;
    endcase
    return 1;
  endfunction
