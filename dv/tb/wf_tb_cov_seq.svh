// COVERAGE TESTS
function bit wf_tb_env::build_cov(string test);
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
    "timeout_fwd_x": begin
      // d owns the line in M and never answers FWD_X. The GETX gets memory data marked
      // poisoned with grant M, and a later read of the line is poisoned as well.
      apb_w(RegSnpTimeout, 32'd200);
      agent_cfg(d, AG_LATE_DELAY, 800);
      req(d, REQ_GETX, line);
      agent_cfg(d, AG_MUTE_SNP, 32'h02);
      req(r, REQ_GETX, line, 0);
      cmd(CMD_EXPECT_STATE, r, 0, line, int'(ST_M));
      cmd(CMD_EXPECT_POISON, r, 0, line, 1);
      poll(RegFailedLo, 32'(1) << d, 32'(1) << d, 3000);
      apb_r(reg_cap(ClsTimeout, 1), d, 32'h3F);
      cmd(CMD_MARK_FAILED, d);
      req(y, REQ_GETS, line, 0);
      cmd(CMD_EXPECT_POISON, y, 0, line, 1);
      wait_cycles(900);
      quiet_point();
      apb_cmd(CMD_APB_MIN, reg_count(ClsRspDrop), 1);
      expected_errors = (1 << ClsTimeout) | (1 << ClsRspDrop);
      cmd(CMD_DBG_CHECK);
    end
    "wb_class_stall": begin
      // Reads of lines whose owners answer FWD_S late take every general tracker, so eight
      // PUTX then wait in the WB class and the fabric is left without a WB credit.
      int reads;
      reads = NumGenTrk + 4;
      for (int k = 0; k < reads; k++)
      cmd(CMD_REQ, 1 + k % 4, int'(REQ_GETX), ln(3100 + k, 400 + k), 1);
      for (int a = 0; a < ReqWbCredits; a++)
      cmd(CMD_REQ, 5 + a, int'(REQ_GETX), ln(3200 + a, 450 + a), 1);
      quiet_point();
      for (int a = 1; a <= 4; a++) begin
        agent_cfg(a, AG_SNP_DELAY, 400);
        script[$].line = 8'h01;
      end
      for (int k = 0; k < reads; k++)
      cmd(CMD_REQ, 5 + k % (NumAgents - 5), int'(REQ_GETS), ln(3100 + k, 400 + k), 0);
      wait_cycles(40);
      for (int a = 0; a < ReqWbCredits; a++)
      cmd(CMD_REQ, 5 + a, int'(REQ_PUTX), ln(3200 + a, 450 + a), 0);
      quiet_point();
      expect_row("gets_em_x", reads);
      expect_row("putx_em_r", ReqWbCredits);
      cmd(CMD_DBG_CHECK);
    end
    default: return 0;
  endcase
  return 1;
endfunction
