  // TEST HELPERS
  int unsigned next_tag = 100;
  int unsigned next_set = 3;

  function automatic line_addr_t fresh_line(int unsigned set = 1024);
    next_tag++;
    if (set == 1024) begin
      next_set = (next_set + 53) % L2Sets;
      set = next_set;
    end
    return make_line(set, next_tag);
  endfunction

  task automatic cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  task automatic wait_idle(int bound = 20000);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!env.idle() && !env.failed && env.phase != wf_l2_tb_env::PH_DONE) begin
      waited++;
      if (waited > bound) begin
        $display("ERROR the L2 and the home did not go idle within %0d cycles", bound);
        env.failed = 1;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_core_idle(int bound = 100000);
    int waited;
    waited = 0;
    @(negedge clk);
    while (!env.core_idle() && !env.failed && env.phase != wf_l2_tb_env::PH_DONE) begin
      waited++;
      if (waited > bound) begin
        $display("ERROR the core's requests did not complete within %0d cycles", bound);
        env.failed = 1;
        break;
      end
      @(negedge clk);
    end
  endtask

  task automatic wait_until_out(int reads, int bound = 4000);
    int waited;
    waited = 0;
    while (env.read_out < reads && waited < bound && !env.failed) begin
      waited++;
      @(negedge clk);
    end
  endtask

  task automatic load(line_addr_t line, bit half = 0);
    env.core_push(CORE_LOAD, line, half);
  endtask

  task automatic store(line_addr_t line, bit half = 0, strobe_t strobe = '1);
    env.core_push(CORE_STORE, line, half, strobe);
  endtask

  task automatic other(int o, req_op_e op, line_addr_t line);
    if (!env.other_request(o, op, line)) begin
      $display("ERROR the test asks agent %0d for %s of line %h while it is busy", env.others[o],
               op.name(), line);
      env.failed = 1;
    end
  endtask

  task automatic reset_pulse(int low_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    cycles(low_cycles);
    rst_n = 1'b1;
  endtask

  task automatic wait_init(int bound = 2000);
    int waited;
    waited = 0;
    while (!env.init_seen && waited < bound) begin
      waited++;
      @(negedge clk);
    end
    if (!env.init_seen) begin
      $display("ERROR the L2 did not leave initialization within %0d cycles", bound);
      env.failed = 1;
    end
  endtask

  // REGISTERS
  localparam logic [ApbAddrW-1:0] RegId = 12'h000;
  localparam logic [ApbAddrW-1:0] RegHwcfg = 12'h004;
  localparam logic [ApbAddrW-1:0] RegFatal = 12'h010;
  localparam logic [ApbAddrW-1:0] RegRelease = 12'h014;
  localparam logic [ApbAddrW-1:0] RegErrStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] RegErrIrqEn = 12'h024;
  localparam logic [ApbAddrW-1:0] RegErrOverflow = 12'h028;
  localparam logic [ApbAddrW-1:0] RegCntClear = 12'h02C;
  localparam logic [ApbAddrW-1:0] RegInjTag = 12'h040;
  localparam logic [ApbAddrW-1:0] RegInjData = 12'h044;
  localparam logic [31:0] InjArm = 32'h8000_0000;
  localparam logic [31:0] InjTwo = 32'h0001_0000;
  localparam logic [31:0] FatalStopped = 32'h8000_0000;

  localparam int ClsTagCe = 0;
  localparam int ClsTagUe = 1;
  localparam int ClsDataCe = 2;
  localparam int ClsDataUe = 3;
  localparam int ClsPoisonIn = 4;
  localparam int ClsDatErr = 5;
  localparam int ClsWbErr = 6;
  localparam int ClsProtocol = 7;

  function automatic logic [ApbAddrW-1:0] reg_count(int cls);
    return 12'h080 + 12'(4 * cls);
  endfunction

  function automatic logic [ApbAddrW-1:0] reg_cap(int cls, int word);
    return 12'h100 + 12'(16 * cls + 4 * word);
  endfunction

  task automatic expect_count(int cls, int expected, bit at_least = 0);
    logic [31:0] data;
    apb_read(reg_count(cls), data);
    if (at_least ? (data < expected) : (data != expected)) begin
      $display("ERROR ERR_COUNT[%0d] reads %0d, expected %s%0d", cls, data, at_least ? "at least " : "",
               expected);
      env.failed = 1;
    end
  endtask

  task automatic expect_status(logic [7:0] bits, logic [7:0] mask = 8'hff);
    apb_expect(RegErrStatus, {24'h0, mask}, {24'h0, bits}, "ERR_STATUS");
  endtask

  // The capture of an array error names its array and set.
  task automatic expect_capture(int cls, line_addr_t line, int array);
    logic [31:0] loc;
    apb_read(reg_cap(cls, 0), loc);
    if (loc[21:20] != 2'(array)) begin
      $display("ERROR CAP_LOC[%0d].ARRAY is %0d, expected %0d", cls, loc[21:20], array);
      env.failed = 1;
    end
    if (array != 2 && loc[9:0] != 10'(line_set(line))) begin
      $display("ERROR CAP_LOC[%0d].SET is %0d, expected %0d", cls, loc[9:0], line_set(line));
      env.failed = 1;
    end
  endtask

  task automatic apb_expect_err(input bit write, input logic [ApbAddrW-1:0] addr);
    logic [31:0] data;
    logic err;
    apb_access(write, addr, 32'hffff_ffff, data, err);
    if (!err) begin
      $display("ERROR %s of %h should answer PSLVERR", write ? "write" : "read", addr);
      env.failed = 1;
    end
  endtask

  // Reset values, read-write fields, strobes and the bus errors of the map.
  task automatic test_regs();
    logic [31:0] data;
    apb_expect(RegId, '1, 32'h574C_0100, "ID");
    apb_expect(RegHwcfg, '1, {LargeBuild, 3'h0, 4'd10, 8'd16, 8'd8, 8'd16}, "HWCFG");
    apb_expect(RegFatal, '1, 32'h0, "FATAL");
    apb_expect(RegErrStatus, '1, 32'h0, "ERR_STATUS");
    apb_expect(RegErrIrqEn, '1, 32'h0, "ERR_IRQ_EN");
    apb_expect(RegErrOverflow, '1, 32'h0, "ERR_OVERFLOW");
    apb_expect(RegInjTag, '1, 32'h0, "INJ_TAG");
    apb_expect(RegInjData, '1, 32'h0, "INJ_DATA");
    for (int c = 0; c < NumL2ErrClasses; c++) begin
      apb_expect(reg_count(c), '1, 32'h0, $sformatf("ERR_COUNT[%0d]", c));
      for (int w = 0; w < 4; w++) apb_expect(reg_cap(c, w), '1, 32'h0, $sformatf("capture %0d word %0d", c, w));
    end
    // write-only registers read 0 without an error
    apb_expect(RegRelease, '1, 32'h0, "RELEASE");
    apb_expect(RegCntClear, '1, 32'h0, "CNT_CLEAR");
    // read-write fields and strobes
    apb_write(RegErrIrqEn, 32'hffff_ffff);
    apb_expect(RegErrIrqEn, '1, 32'h0000_00ff, "ERR_IRQ_EN after writing ones");
    apb_write(RegInjTag, 32'h0001_012a);
    apb_expect(RegInjTag, '1, 32'h0001_012a, "INJ_TAG");
    apb_write(RegInjData, 32'h0000_00ff);
    apb_expect(RegInjData, '1, 32'h0000_00ff, "INJ_DATA");
    begin
      logic err;
      @(negedge clk);
      apb_access_strb(RegErrIrqEn, 32'h0, 4'b0000, err);
    end
    apb_expect(RegErrIrqEn, '1, 32'h0000_00ff, "ERR_IRQ_EN after a write with no strobe");
    apb_write(RegErrIrqEn, 32'h0);
    apb_write(RegInjTag, 32'h0);
    apb_write(RegInjData, 32'h0);
    // read-only and unmapped offsets
    apb_expect_err(1'b1, RegId);
    apb_expect(RegId, '1, 32'h574C_0100, "ID after a write");
    apb_expect_err(1'b1, RegHwcfg);
    apb_expect_err(1'b1, reg_count(3));
    apb_expect_err(1'b0, 12'h008);
    apb_expect_err(1'b0, 12'h0A0);
    apb_expect_err(1'b0, 12'h180);
    apb_expect_err(1'b0, 12'hFFC);
    // an error raises its status, capture, count and, when enabled, irq_o
    begin
      line_addr_t x;
      x = fresh_line();
      load(x);
      wait_idle();
      send_stray_comp();
      cycles(20);
      expect_status(8'h80);
      expect_count(ClsProtocol, 1);
      if (irq !== 1'b0) begin
        $display("ERROR irq_o is high with no interrupt enabled");
        env.failed = 1;
      end
      apb_write(RegErrIrqEn, 32'h80);
      cycles(3);
      if (irq !== 1'b1) begin
        $display("ERROR irq_o is low with PROTOCOL status and enable set");
        env.failed = 1;
      end
      send_stray_comp();
      cycles(20);
      apb_expect(RegErrOverflow, '1, 32'h80, "ERR_OVERFLOW");
      expect_count(ClsProtocol, 2);
      apb_write(RegErrStatus, 32'h80);
      apb_write(RegErrOverflow, 32'h80);
      cycles(3);
      if (irq !== 1'b0) begin
        $display("ERROR irq_o stays high after its status was cleared");
        env.failed = 1;
      end
      expect_status(8'h00);
      apb_write(RegCntClear, 32'h80);
      expect_count(ClsProtocol, 0);
      apb_write(RegErrIrqEn, 32'h0);
    end
  endtask

  task automatic apb_access_strb(input logic [ApbAddrW-1:0] addr, input logic [31:0] data,
                                 input logic [3:0] strb, output logic err);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, err, strb);
  endtask

  // A COMP for an MSHR id that waits for nothing.
  task automatic send_stray_comp();
    rsp_out_flit_t r;
    r = '0;
    r.op = RSPO_COMP;
    r.dest = env.l2_agent;
    r.txn = txn_t'({1'b0, 4'd15, 3'd6});
    r.grant = GRANT_M;
    env.raw_rsp(r);
    env.protocol_drops++;
  endtask

  // ERROR INJECTION
  task automatic arm(logic [ApbAddrW-1:0] reg_addr, int bit_pos, bit two);
    apb_write(reg_addr, InjArm | (two ? InjTwo : 32'h0) | 32'(bit_pos));
  endtask

  task automatic expect_disarmed(logic [ApbAddrW-1:0] reg_addr, string what);
    apb_expect(reg_addr, InjArm, 32'h0, {what, ".ARM after the write that took it"});
  endtask

  // One or two flipped bits in a tag word, found by the next op on its set.
  task automatic test_tag_inject(bit two);
    line_addr_t x;
    line_addr_t y;
    x = fresh_line();
    y = make_line(int'(line_set(x)), next_tag + 1000);
    store(x, 0);
    wait_idle();
    apb_write(RegErrIrqEn, 32'h0000_00ff);
    arm(RegInjTag, two ? 3 : 5, two);
    // the fill of this miss reads the row that its own allocation wrote with the injection
    if (two) env.enter_failstop(0);
    load(y, 0);
    wait_idle();
    expect_disarmed(RegInjTag, "INJ_TAG");
    load(x, 1);
    load(y, 1);
    store(x, 1, env.random_strobe());
    if (two) begin
      wait_core_idle();
      cycles(50);
      expect_status(8'h02, 8'h02);
      expect_count(ClsTagUe, 1, 1);
      apb_expect(RegFatal, '1, FatalStopped | 32'h2, "FATAL");
      env.enter_failstop();
      if (irq !== 1'b1) begin
        $display("ERROR irq_o is low after TAG_UE with every interrupt enabled");
        env.failed = 1;
      end
      // fail-stop: core requests complete with errors, snoops are taken and not answered
      load(fresh_line());
      store(x, 0);
      env.raw_snoop(SNP_QUERY, x);
      wait_core_idle();
      cycles(500);
      if (env.snp_credits != SnpQueueDepth) begin
        $display("ERROR the L2 holds %0d SNP credits in fail-stop, all %0d should be back",
                 SnpQueueDepth - env.snp_credits, SnpQueueDepth);
        env.failed = 1;
      end
    end else begin
      wait_idle();
      expect_status(8'h01);
      expect_count(ClsTagCe, 1, 1);
      expect_capture(ClsTagCe, y, 0);
      apb_expect(RegFatal, '1, 32'h0, "FATAL");
      env.rand_ops = 200;
      wait_core_idle();
    end
  endtask

  // One or two flipped bits in the beat that a STORE writes, found by the next LOAD of it.
  task automatic test_data_inject(bit two);
    line_addr_t x;
    x = fresh_line();
    store(x, 0);
    load(x, 1);
    wait_idle();
    if (two) l2m_allow_error(longint'(x), 1);
    arm(RegInjData, two ? 20 : 70, two);
    store(x, 1, 32'h0000_000f);
    wait_idle();
    expect_disarmed(RegInjData, "INJ_DATA");
    load(x, 1);
    load(x, 0);
    wait_idle();
    if (two) begin
      expect_status(8'h08, 8'h0c);
      expect_count(ClsDataUe, 1, 1);
      expect_capture(ClsDataUe, x, 1);
      if (env.core_errors == 0) begin
        $display("ERROR no LOAD of the poisoned line completed with an error");
        env.failed = 1;
      end
      // the poisoned line leaves with poison
      other(0, REQ_GETX, x);
      wait_idle();
    end else begin
      expect_status(8'h04);
      expect_count(ClsDataCe, 1, 1);
      expect_capture(ClsDataCe, x, 1);
      if (env.core_errors != 0) begin
        $display("ERROR a corrected data error gave the core an error");
        env.failed = 1;
      end
    end
  endtask

  // DAT-OUT TURNS AND COMP_ACK WAIT
  // Lines of one bank, so that the stream's reads never queue behind the home ops' reads.
  function automatic line_addr_t bank_line(int bank, int index);
    return make_line((40 + 8 * index) * L2Banks % L2Sets + bank, 7000 + index);
  endfunction

  // One FWD_S a cycle at most to every stream line that the home has free, each from an agent
  // that dropped its S copy silently, so the L2 keeps forwarding its O lines.
  task automatic forward_stream(line_addr_t lines[$], int n);
    for (int c = 0; c < n && !env.failed; c++) begin
      foreach (lines[i]) begin
        int o;
        o = (c + i) % env.num_others;
        if (env.line_active.exists(longint'(lines[i])) || env.other_busy(lines[i], o)) continue;
        env.set_other(lines[i], o, StI);
        void'(env.other_request(o, REQ_GETS, lines[i]));
      end
      cycles(1);
    end
  endtask

  task automatic test_dat_out_turns();
    line_addr_t stream[$];
    line_addr_t dirty[$];
    line_addr_t binv[$];
    int set;
    int errs;

    // dirty lines, the stream's in banks 0 and 1
    for (int i = 0; i < 12; i++) begin
      stream.push_back(bank_line(i % 2, i));
      store(stream[i], 0);
    end
    set = int'(line_set(bank_line(2, 0)));
    for (int i = 0; i < L2Ways; i++) begin
      dirty.push_back(make_line(set, 8000 + i));
      store(dirty[i], 1);
    end
    for (int i = 0; i < 4; i++) begin
      binv.push_back(bank_line(3, 20 + i));
      store(binv[i], 1);
    end
    wait_idle();

    // writebacks and BINVs of dirty lines under the stream
    env.turn_check = 1;
    forward_stream(stream, 60);
    for (int k = 0; k < 4; k++) begin
      store(make_line(set, 9000 + k), 0);
      forward_stream(stream, 150);
      env.home_binv(binv[k], 1);
      forward_stream(stream, 150);
    end
    wait_idle();
    env.turn_check = 0;
    if (env.races["home_beat_turn"] == 0) begin
      $display("ERROR no writeback or BINV beat waited while forwarded beats left");
      env.failed = 1;
    end

    // COMP_ACKs due while QUERY answers stream
    env.ack_check = 1;
    env.fabric_delay = 1;
    for (int k = 0; k < 8; k++) begin
      line_addr_t x;
      x = fresh_line();
      for (int r = 0; r < 4; r++) foreach (stream[i]) env.home_query(stream[i]);
      cycles(10 + k);
      load(x, k % 2);
      store(fresh_line(), 0);
      wait_idle();
    end
    env.ack_check = 0;
    $display("most forwarded beats ahead of a ready home beat %0d (bound %0d), longest COMP_ACK wait %0d cycles (bound %0d)",
             env.turn_max, env.turn_bound, env.ack_max, env.ack_bound);
    errs = env.core_errors;
    if (errs != 0) begin
      $display("ERROR %0d core requests completed with an error", errs);
      env.failed = 1;
    end
  endtask

  // A STORE under S sends UPG, and the home serves it as GETX without a snoop to the L2.
  task automatic test_upg_as_getx(bit comp);
    env.upg_not_exact = 1;
    for (int round = 0; round < 8; round++) begin
      line_addr_t x;
      x = fresh_line();
      if (comp) begin
        // S with another agent in O: COMP M and forwarded beats
        other(0, REQ_GETX, x);
        wait_idle();
        void'(env.other_store(0, x));
        load(x, round % 2);
        wait_idle();
      end else begin
        // S as the only sharer: DAT M from memory
        other(0, REQ_GETS, x);
        wait_idle();
        load(x, round % 2);
        wait_idle();
        other(0, REQ_PUTX, x);
        wait_idle();
      end
      store(x, round % 2, env.random_strobe());
      store(x, 1 - round % 2, env.random_strobe());
      load(x, 0);
      store(x, round % 2, env.random_strobe());
      wait_idle();
      store(x, 1, env.random_strobe());
      wait_idle();

      // the line leaves by a forward or a BINV, checked against the reference model
      if (round % 2 == 0) other(1, REQ_GETS, x);
      else env.home_binv(x, 1);
      wait_idle();
      load(x, 1);
      wait_idle();
    end
    env.upg_not_exact = 0;
  endtask

  // A STORE over an uncorrectable word, then the line leaves by FWD_X and by a writeback.
  task automatic test_data_ue_store();
    line_addr_t x;
    int errs;
    for (int leave = 0; leave < 2; leave++) begin
      x = fresh_line();
      store(x, 0);
      load(x, 1);
      wait_idle();
      l2m_allow_error(longint'(x), 1);
      arm(RegInjData, 20, 1);
      store(x, 1, 32'h0000_000f);
      wait_idle();
      expect_disarmed(RegInjData, "INJ_DATA");
      errs = env.core_errors;
      store(x, 1, 32'hffff_ffff);
      wait_idle();
      if (env.core_errors == errs) begin
        $display("ERROR a STORE over an uncorrectable word completed without an error");
        env.failed = 1;
      end
      env.must_poison[longint'(x) * 2 + 1] = 1;
      if (leave == 0) begin
        other(0, REQ_GETX, x);
      end else begin
        for (int i = 0; i < L2Ways; i++) load(make_line(int'(line_set(x)), 6000 + i));
      end
      wait_idle();
    end
    expect_status(8'h08, 8'h08);
    expect_count(ClsDataUe, 1, 1);
  endtask

  // Reads refused with DAT error on one line, then misses to it are still served.
  task automatic test_held_ids_error();
    line_addr_t x;
    int errs;
    x = fresh_line();
    env.error_pct = 100;
    for (int i = 0; i < 140; i++) begin
      load(x, i % 2);
      wait_idle();
    end
    env.error_pct = 0;
    if (env.error_dats <= 128) begin
      $display("ERROR only %0d reads completed by a DAT with error, the test needs more than 128",
               env.error_dats);
      env.failed = 1;
    end
    errs = env.core_errors;
    load(x, 0);
    wait_idle();
    store(x, 1);
    for (int i = 0; i < 24; i++) load(fresh_line(), i % 2);
    wait_idle();
    load(x, 1);
    wait_idle();
    if (env.core_errors != errs) begin
      $display("ERROR %0d requests after the DATs with error completed with an error",
               env.core_errors - errs);
      env.failed = 1;
    end
    expect_count(ClsDatErr, env.error_dats);
    apb_expect(RegFatal, '1, 32'h0, "FATAL");
  endtask

  // CONFIGURATION
  task automatic configure();
    case (env.test)
      "smoke": begin
        env.add_lines(5, 2, 4);
      end
      "random_small", "random_large": begin
        if (env.test == "random_small") begin
          env.add_lines(11, 3, 20);
          env.add_lines(200, 6, 3);
        end else begin
          env.add_lines(17, 48, 4);
          env.add_lines(300, 2, 22);
        end
        env.other_rate = 40;
        env.binv_rate = 4;
        env.query_rate = 4;
        env.putx_cross_pct = 25;
        env.upg_cross_pct = 25;
        env.core_rate = 60;
      end
      "snoop_wb": begin
        env.add_lines(40, 1, 24);
        env.putx_cross_pct = 100;
        env.other_rate = 30;
        env.store_pct = 80;
      end
      "credits_held": begin
        env.add_lines(60, 4, 6);
        env.add_lines(90, 1, 20);
        env.read_credits = 2;
        env.wb_credits = 1;
        env.dat_out_credits = 2;
        env.other_rate = 40;
      end
      "poison_in": begin
        env.add_lines(70, 4, 6);
        env.poison_pct = 25;
        env.other_rate = 30;
      end
      "dat_error": begin
        env.add_lines(80, 4, 6);
        env.error_pct = 25;
      end
      "reset_mid": begin
        env.add_lines(11, 2, 20);
        env.other_rate = 30;
        env.putx_cross_pct = 20;
      end
      "row_l4_failstop_fwd": begin
        env.dat_out_credits = 0;
      end
      "dat_out_turns": begin
        env.dat_out_credits = 2;
      end
      "tag_ce", "tag_ue", "data_ce", "data_ue": begin
        env.add_lines(500, 3, 6);
      end
      "reset_first_access": begin
        env.add_lines(30, 2, 4);
        env.early_credits = 1;
        env.core_early = 1;
      end
      default: ;
    endcase
  endtask

  // SCRIPTS
  task automatic run_test();
    int n;
    case (env.test)
      "smoke": test_smoke();
      "random_small", "random_large": begin
        n = 3000;
        void'($value$plusargs("ops=%d", n));
        env.rand_ops = n;
        wait_core_idle(200 * n);
      end
      "snoop_table": test_snoop_table();
      "snoop_wb": begin
        env.rand_ops = 600;
        wait_core_idle();
      end
      "upg_lost_inv": test_upg_lost(1);
      "upg_lost_fwdx": test_upg_lost(2);
      "upg_lost_binv": test_upg_lost(3);
      "comp_before_fwd": test_comp_order(1);
      "fwd_before_comp": test_comp_order(2);
      "secondary_s": test_secondary(1);
      "secondary_e": test_secondary(0);
      "row_l1_victim_snoop": test_victim_snoop();
      "row_l2_victim_store": test_victim_store();
      "row_l4_failstop_fwd": test_failstop_fwd();
      "row_l5_store_race": test_store_race();
      "row_l6_held_ids": test_held_ids();
      "full_mshr": test_full_mshr();
      "full_wb": test_full_wb();
      "full_set": test_full_set();
      "full_core": test_full_core();
      "credits_held": test_credits_held();
      "poison_in", "dat_error": begin
        env.rand_ops = 800;
        wait_core_idle();
        wait_idle();
        if (env.test == "poison_in") begin
          expect_status(8'h10, 8'h10);
          expect_count(ClsPoisonIn, env.poisoned_dats, 1);
        end else begin
          expect_status(8'h20, 8'h20);
          expect_count(ClsDatErr, env.error_dats);
        end
      end
      "wb_err": test_wb_err();
      "dat_out_turns": test_dat_out_turns();
      "upg_as_getx_dat": test_upg_as_getx(0);
      "upg_as_getx_comp": test_upg_as_getx(1);
      "data_ue_store": test_data_ue_store();
      "held_ids_error": test_held_ids_error();
      "protocol_err": test_protocol_err();
      "tag_ce": test_tag_inject(0);
      "tag_ue": test_tag_inject(1);
      "data_ce": test_data_inject(0);
      "data_ue": test_data_inject(1);
      "regs": test_regs();
      "reset_mid": test_reset_mid();
      "reset_first_access": test_reset_first_access();
      default: begin
        $display("ERROR unknown test %s", env.test);
        env.failed = 1;
      end
    endcase
  endtask

  task automatic test_smoke();
    line_addr_t a;
    line_addr_t b;
    a = env.pool[0];
    b = env.pool[1];
    load(a, 0);
    wait_idle();
    store(a, 1, 32'h0000_ff0f);
    load(a, 1);
    wait_idle();
    store(b, 0);
    load(b, 0);
    load(b, 1);
    wait_idle();
    other(0, REQ_GETS, a);
    wait_idle();
    other(1, REQ_GETX, b);
    wait_idle();
    load(b, 0);
    wait_idle();
    env.other_rate = 20;
    env.rand_ops = 200;
    wait_core_idle();
  endtask

  // Every snoop kind reaches the L2 in every stable state, one fresh line a case.
  task automatic snoop_case(int state, int kind);
    line_addr_t x;
    int set;
    x = fresh_line();
    set = int'(line_set(x));
    case (state)
      0: begin  // M
        store(x);
        wait_idle();
      end
      1: begin  // O, with agent 0 an exact sharer
        store(x);
        wait_idle();
        other(0, REQ_GETS, x);
        wait_idle();
      end
      2: begin  // E
        load(x);
        wait_idle();
      end
      3: begin  // S, listed as the owner after FWD_S took E
        load(x);
        wait_idle();
        other(0, REQ_GETS, x);
        wait_idle();
      end
      4: begin  // S, listed as a sharer
        other(0, REQ_GETS, x);
        wait_idle();
        load(x);
        wait_idle();
      end
      default: begin  // I, listed as the owner of an E line dropped as a victim
        load(x);
        wait_idle();
        for (int i = 0; i < L2Ways; i++) load(make_line(set, 5000 + 16 * kind + i));
        wait_idle();
        env.home_query(x);
        wait_idle();
      end
    endcase
    case (kind)
      0: other(1, REQ_GETS, x);
      1: other(1, REQ_GETX, x);
      2: begin
        // INV reaches an O owner from an exact sharer's UPG and an S or I sharer from a GETX
        if (state == 1) other(0, REQ_UPG, x);
        else if (state == 4) other(1, REQ_GETX, x);
        else if (state == 5) begin
          line_addr_t y;
          y = fresh_line();
          other(0, REQ_GETS, y);
          wait_idle();
          load(y);
          wait_idle();
          for (int i = 0; i < L2Ways; i++) load(make_line(int'(line_set(y)), 6000 + i));
          wait_idle();
          env.home_query(y);
          wait_idle();
          other(1, REQ_GETX, y);
        end
      end
      3: env.home_binv(x, 1);
      default: env.home_query(x);
    endcase
    wait_idle();
  endtask

  task automatic test_snoop_table();
    for (int state = 0; state < 6; state++)
      for (int kind = 0; kind < 5; kind++) begin
        if (kind == 2 && (state == 0 || state == 2 || state == 3)) continue;
        snoop_case(state, kind);
      end
    // the same in traffic
    env.add_lines(123, 1, 20);
    env.other_rate = 60;
    env.binv_rate = 6;
    env.query_rate = 10;
    env.rand_ops = 400;
    wait_core_idle();
  endtask

  // A UPG of the L2 loses its line to a snoop that the home serves first.
  task automatic test_upg_lost(int kind);
    env.upg_cross_pct = 100;
    env.upg_cross_kind = kind;
    for (int round = 0; round < 12; round++) begin
      line_addr_t x;
      x = fresh_line();
      if (kind == 2 || (kind == 3 && round % 2 == 1)) begin
        store(x);
        wait_idle();
        other(0, REQ_GETS, x);
      end else begin
        other(0, REQ_GETS, x);
        wait_idle();
        load(x);
      end
      wait_idle();
      store(x, round % 2, env.random_strobe());
      load(x, round % 2);
      wait_idle();
    end
  endtask

  task automatic test_comp_order(int mode);
    env.order_mode = mode;
    for (int round = 0; round < 10; round++) begin
      line_addr_t x;
      x = fresh_line();
      other(round % 3, REQ_GETX, x);
      wait_idle();
      void'(env.other_store(round % 3, x));
      if (round % 2 == 0) load(x, 1);
      else store(x, 0, env.random_strobe());
      load(x, 0);
      wait_idle();
    end
  endtask

  // Secondary requests park on the MSHR of a miss that the home holds back.
  task automatic test_secondary(bit grant_s);
    for (int round = 0; round < 6; round++) begin
      line_addr_t x;
      x = fresh_line();
      if (grant_s) begin
        other(round % 3, REQ_GETX, x);
        wait_idle();
        void'(env.other_store(round % 3, x));
      end
      env.hold_l2_reqs = 1;
      if (round % 2 == 0) load(x, 0);
      else store(x, 0, env.random_strobe());
      load(x, 1);
      store(x, 1, env.random_strobe());
      load(x, 0);
      store(x, 0, env.random_strobe());
      load(x, 1);
      cycles(60);
      env.hold_l2_reqs = 0;
      wait_idle();
    end
  endtask

  // Snoops meet the dirty victim of a miss in their set.
  task automatic test_victim_snoop();
    int set;
    line_addr_t held[$];
    set = 77;
    for (int i = 0; i < L2Ways; i++) begin
      held.push_back(make_line(set, 700 + i));
      store(held[i], 0);
    end
    wait_idle();
    for (int round = 0; round < 24; round++) begin
      line_addr_t y;
      y = make_line(set, 800 + round);
      env.fabric_delay = round % 6;
      store(y, 1);
      for (int i = 0; i < held.size(); i++) begin
        int o;
        o = env.pick_other(held[i], StI);
        if (o >= 0) void'(env.other_request(o, (round % 2 == 0) ? REQ_GETS : REQ_GETX, held[i]));
      end
      wait_idle();
      held.delete();
      for (int i = 0; i < L2Ways; i++) held.push_back(make_line(set, 800 + round - i));
      foreach (held[i]) store(held[i], 0, 32'h1);
      wait_idle();
    end
    env.fabric_delay = 6;
  endtask

  // A STORE hits the one way that is not reserved, and the next miss takes it as the victim.
  task automatic test_victim_store();
    for (int round = 0; round < 6; round++) begin
      int set;
      line_addr_t lines[$];
      line_addr_t victim;
      bit found;
      set = 150 + 7 * round;
      for (int i = 0; i < L2Ways; i++) begin
        lines.push_back(make_line(set, 900 + i));
        load(lines[i]);
      end
      wait_idle();
      env.hold_l2_reqs = 1;
      for (int i = 0; i < L2Ways - 1; i++) load(make_line(set, 1000 + i));
      wait_until_out(L2Ways - 1);
      cycles(20);
      foreach (lines[i]) env.home_query(lines[i]);
      cycles(200);
      found = 0;
      foreach (lines[i])
      if (env.shadow.exists(longint'(lines[i])) && env.shadow[longint'(lines[i])] == StE) begin
        victim = lines[i];
        found = 1;
      end
      if (!found) begin
        $display("ERROR no line of set %0d answered QRY_E with fifteen ways reserved", set);
        env.failed = 1;
        break;
      end
      cycles(round % 3);
      store(victim, round % 2, env.random_strobe());
      load(make_line(set, 1100));
      cycles(100);
      env.hold_l2_reqs = 0;
      wait_idle();
      for (int i = 0; i < L2Ways; i++) void'(env.other_request(0, REQ_GETX, make_line(set, 1000 + i)));
      void'(env.other_request(1, REQ_GETX, make_line(set, 1100)));
      wait_idle();
    end
  endtask

  // Two agents store to one line in turn, and every STORE of the core completes.
  task automatic test_store_race();
    line_addr_t x;
    x = fresh_line();
    env.watchdog = 3000;
    for (int round = 0; round < 60; round++) begin
      store(x, round % 2, env.random_strobe());
      if (env.other_state(x, 0) inside {StM, StE}) void'(env.other_store(0, x));
      else if (env.other_state(x, 0) inside {StS, StO}) void'(env.other_request(0, REQ_UPG, x));
      else void'(env.other_request(0, REQ_GETX, x));
      cycles(2 + env.rnd(30));
      if (round % 5 == 0) load(x, 0);
    end
    wait_idle(60 * 3000);
  endtask

  // Poisoned reads hold (MSHR, generation) pairs, and late forwarded data is dropped.
  task automatic test_held_ids();
    line_addr_t held[$];
    int unsigned held_txn[$];
    env.poison_pct = 100;
    for (int i = 0; i < 140; i++) begin
      line_addr_t x;
      x = fresh_line();
      held.push_back(x);
      load(x, i % 2);
      if (i % 16 == 15) wait_idle();
    end
    wait_idle();
    env.poison_pct = 0;
    for (int i = 0; i < 40; i++) begin
      load(fresh_line(), 0);
      store(fresh_line(), 1);
    end
    wait_idle();
    // take a held line away, ask for it again and send the late data while the miss waits
    for (int k = 0; k < 4; k++) begin
      line_addr_t p;
      int txn;
      p = held[k];
      txn = -1;
      foreach (env.held[h]) if ((h >> 8) == longint'(p)) txn = int'(h & 255);
      if (txn < 0) begin
        $display("ERROR no held transaction id for line %h", p);
        env.failed = 1;
        break;
      end
      other(k % 3, REQ_GETX, p);
      wait_idle();
      env.hold_l2_reqs = 1;
      load(p, 0);
      cycles(40);
      late_forward(p, txn_t'(txn), k % 3);
      cycles(40);
      env.hold_l2_reqs = 0;
      wait_idle();
    end
    // both beats of every late forward are dropped and logged
    expect_count(ClsProtocol, 8);
    expect_count(ClsPoisonIn, 140, 1);
    apb_expect(RegFatal, '1, 32'h0, "FATAL");
  endtask

  // A FWDED answer whose beats wait for DAT-out credits, then a tag UE stops the L2: the beats
  // still leave once credits come.
  task automatic test_failstop_fwd();
    line_addr_t x;
    line_addr_t y;
    x = fresh_line();
    y = make_line(int'(line_set(x)), next_tag + 2000);
    store(x, 0);
    wait_idle();
    apb_write(RegErrIrqEn, 32'h0000_00ff);
    env.hold_dat_out = 1;
    arm(RegInjTag, 4, 1);
    other(0, REQ_GETX, x);
    cycles(60);
    expect_disarmed(RegInjTag, "INJ_TAG");
    env.enter_failstop(0);
    load(y, 0);
    cycles(60);
    apb_expect(RegFatal, '1, FatalStopped | 32'h2, "FATAL");
    env.enter_failstop();
    if (env.l2_dat_credits != 0) begin
      $display("ERROR the test expects the L2 to hold no DAT-out credit, it holds %0d", env.l2_dat_credits);
      env.failed = 1;
    end
    env.hold_dat_out = 0;
    env.owed_dat = 4;
    wait_core_idle();
    cycles(200);
    if (env.expects.size() != 0) begin
      $display("ERROR the forwarded beats of an answer decided before fail-stop did not leave");
      env.failed = 1;
    end
  endtask

  task automatic late_forward(line_addr_t line, txn_t txn, int o);
    l2_dat_in_t d;
    fwd_dat_flit_t f;
    for (int b = 0; b < 2; b++) begin
      f.src = agent_t'(env.others[o]);
      f.dest = env.l2_agent;
      f.txn = txn;
      f.addr = line;
      f.beat = b[0];
      f.grant = GRANT_M;
      f.poison = 1'b0;
      f.data = {$urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom};
      d = '0;
      d.kind = DAT_FWD;
      d.body = L2DatInBodyW'(f);
      env.raw_dat(d);
    end
    env.count("held_late_fwd");
    env.release_pair(line, txn);
  endtask

  task automatic test_full_mshr();
    env.hold_l2_reqs = 1;
    for (int i = 0; i < 24; i++) load(fresh_line(), i % 2);
    wait_until_out(NumMshr);
    cycles(300);
    env.hold_l2_reqs = 0;
    wait_idle();
  endtask

  task automatic test_full_wb();
    int set;
    set = 333;
    for (int i = 0; i < L2Ways; i++) store(make_line(set, 400 + i));
    wait_idle();
    env.hold_l2_reqs = 1;
    for (int i = 0; i < 12; i++) store(make_line(set, 500 + i), 1);
    cycles(400);
    env.hold_l2_reqs = 0;
    wait_idle();
  endtask

  task automatic test_full_set();
    int set;
    set = 444;
    env.hold_l2_reqs = 1;
    for (int i = 0; i < L2Ways + 2; i++) load(make_line(set, 600 + i), i % 2);
    wait_until_out(L2Ways);
    cycles(300);
    env.hold_l2_reqs = 0;
    wait_idle();
  endtask

  task automatic test_full_core();
    env.hold_l2_reqs = 1;
    for (int i = 0; i < 48; i++) load(fresh_line(), i % 2);
    cycles(500);
    env.hold_l2_reqs = 0;
    wait_idle();
  endtask

  task automatic test_credits_held();
    env.rand_ops = 1500;
    while (!env.core_idle() && !env.failed && env.phase != wf_l2_tb_env::PH_DONE) begin
      env.hold_read = env.rnd(3) == 0;
      env.hold_wb = env.rnd(3) == 0;
      env.hold_dat_out = env.rnd(3) == 0;
      cycles(50 + env.rnd(300));
    end
    env.hold_read = 0;
    env.hold_wb = 0;
    env.hold_dat_out = 0;
    wait_idle();
  endtask

  // A refused PUTX leaves the line in its writeback entry, which still answers snoops.
  task automatic test_wb_err();
    int set;
    line_addr_t lines[$];
    set = 555;
    for (int i = 0; i < L2Ways; i++) begin
      lines.push_back(make_line(set, 300 + i));
      store(lines[i]);
    end
    wait_idle();
    env.wb_err_pct = 100;
    store(make_line(set, 350));
    wait_core_idle();
    cycles(100);
    env.wb_err_pct = 0;
    if (!env.failstop) begin
      $display("ERROR no PUTX was refused with WB_ERR");
      env.failed = 1;
    end
    apb_expect(RegFatal, '1, FatalStopped | 32'h40, "FATAL");
    expect_status(8'h40, 8'h40);
    expect_count(ClsWbErr, 1);
    // fail-stop: snoops are taken without an answer, core requests complete with errors
    foreach (lines[i]) if (env.l2_out_op.exists(longint'(lines[i]))) env.raw_snoop(SNP_QUERY, lines[i]);
    load(lines[0], 0);
    store(lines[1], 0);
    load(fresh_line(), 1);
    wait_core_idle();
    cycles(500);
    if (env.snp_credits != SnpQueueDepth) begin
      $display("ERROR the L2 holds %0d SNP credits in fail-stop", SnpQueueDepth - env.snp_credits);
      env.failed = 1;
    end
  endtask

  // Flits that no state expects are dropped, and the L2 goes on working.
  task automatic test_protocol_err();
    rsp_out_flit_t r;
    l2_dat_in_t d;
    dat_out_flit_t h;
    fwd_dat_flit_t f;
    line_addr_t x;
    x = fresh_line();
    store(x);
    wait_idle();
    r = '0;
    r.op = RSPO_COMP;
    r.dest = env.l2_agent;
    r.txn = txn_t'({1'b0, 4'd15, 3'd6});
    r.grant = GRANT_M;
    env.raw_rsp(r);
    r.op = RSPO_WB_GO;
    r.txn = txn_t'({1'b1, 4'd0, 3'd7});
    r.grant = GRANT_I;
    env.raw_rsp(r);
    h = '0;
    h.dest = env.l2_agent;
    h.txn = txn_t'({1'b0, 4'd14, 3'd5});
    h.grant = GRANT_E;
    d = '0;
    d.kind = DAT_HOME;
    d.body = L2DatInBodyW'(h);
    env.raw_dat(d);
    f = '0;
    f.src = agent_t'(env.others[0]);
    f.dest = env.l2_agent;
    f.txn = txn_t'({1'b0, 4'd13, 3'd4});
    f.addr = x;
    f.grant = GRANT_M;
    d.kind = DAT_FWD;
    d.body = L2DatInBodyW'(f);
    env.raw_dat(d);
    cycles(50);
    env.raw_snoop(SNP_INV, x);
    wait_idle();
    expect_count(ClsProtocol, 5);
    expect_status(8'h80);
    apb_expect(RegFatal, '1, 32'h0, "FATAL");
    load(x, 0);
    load(x, 1);
    wait_idle();
    env.add_lines(700, 2, 6);
    env.other_rate = 30;
    env.rand_ops = 300;
    wait_core_idle();
    wait_idle();
    expect_count(ClsProtocol, 5);
  endtask

  task automatic test_reset_mid();
    env.rand_ops = 4000;
    cycles(2500);
    reset_pulse(3);
    wait_init();
    env.rand_ops = 1000;
    wait_core_idle();
    wait_idle();
    reset_pulse(1);
    wait_init();
    env.rand_ops = 500;
    wait_core_idle();
  endtask

  // A core request waits from reset, and is taken in the first cycle the L2 is ready.
  task automatic test_reset_first_access();
    logic [ApbDataW-1:0] data;
    for (int round = 0; round < 2; round++) begin
      load(env.pool[round]);
      store(env.pool[2 + round], 1);
      wait_idle();
      env.rand_ops = 100;
      wait_core_idle();
      wait_idle();
      load(env.pool[round + 4]);
      // an APB read started in reset waits for PREADY, and a core request waits for ready
      @(negedge clk);
      rst_n = 1'b0;
      cycles(2);
      fork
        apb_read(RegId, data);
        begin
          cycles(2);
          rst_n = 1'b1;
        end
      join
      if (data !== 32'h574C_0100) begin
        $display("ERROR ID read %h in the first access after reset", data);
        env.failed = 1;
      end
      wait_init();
    end
    wait_idle();
  endtask

  // CLOSING
  // Race counters named by +need_cover= must have counted.
  task automatic finish_test();
    string need;
    string name;
    int start;
    bit passed;
    wait_idle();
    foreach (env.cover_names[i])
      $display("race cover %s %0d", env.cover_names[i], env.races[env.cover_names[i]]);
    if ($value$plusargs("need_cover=%s", need)) begin
      start = 0;
      for (int i = 0; i <= need.len(); i++) begin
        if (i == need.len() || need[i] == ",") begin
          name  = need.substr(start, i - 1);
          start = i + 1;
          if (name == "") continue;
          if (!env.races.exists(name)) begin
            $display("ERROR race cover %s is not a counter", name);
            env.failed = 1;
          end else if (env.races[name] == 0) begin
            $display("ERROR race cover %s was not reached", name);
            env.failed = 1;
          end
        end
      end
    end
    l2m_summary();
    $display("core: %0d requests issued, %0d completed, %0d with an error", env.core_issued,
             env.core_done, env.core_errors);
    passed = !env.failed && l2m_errors() == 0;
    $display("%s %s seed %0d", passed ? "PASS" : "FAIL", env.test, env.seed);
    if (!passed) $error("test %s failed", env.test);
    $finish;
  endtask

  initial begin
    env = new();
    configure();
    cycles(6);
    rst_n = 1'b1;
    wait_init();
    run_test();
    finish_test();
  end

  // A test that stops early on a watchdog still closes.
  always @(negedge clk) begin
    if (env != null && env.phase == wf_l2_tb_env::PH_DONE) finish_test();
  end
