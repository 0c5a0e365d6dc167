class wf_tb_memory;

  typedef struct {
    longint            due;
    logic [AxiIdW-1:0] id;
    line_addr_t        line;
  } rd_job_t;

  typedef struct {
    logic [AxiIdW-1:0] id;
    line_addr_t        line;
    longint            issued;
  } aw_t;

  typedef struct {
    data_t              data;
    logic [DataW/8-1:0] strb;
    logic               last;
    logic               user;
  } w_beat_t;

  typedef struct {
    longint            due;
    logic [AxiIdW-1:0] id;
    logic [1:0]        resp;
    int                write;  // index into the write log
  } b_job_t;

  // Every write in AW order, kept so that tests can check the order of writes to one line.
  typedef struct {
    line_addr_t line;
    longint     aw_cycle;
    longint     b_cycle;
    bit         poison;
    bit         error;
    longint     token;
  } write_rec_t;

  wf_tb_cfg          cfg;
  wf_tb_rand         rng;
  longint            now;
  slice_id_t         slice;

  line_data_t        content      [line_addr_t];
  bit                poisoned     [line_addr_t];
  bit                poison_once  [line_addr_t];
  bit                rd_err_once  [line_addr_t];
  int unsigned       wr_err_left  [line_addr_t];

  // Writes of a line with AW taken and no B yet, and lines whose last B was an error
  int unsigned       wr_open      [line_addr_t];
  bit                wr_failed    [line_addr_t];

  rd_job_t           rd_q         [          $];
  bit                rd_busy[int];
  aw_t               aw_q         [          $];
  w_beat_t           w_q          [          $];
  b_job_t            b_q          [          $];
  write_rec_t        write_log    [          $];

  // R and B channel state
  bit                r_active;
  rd_job_t           r_job;
  bit                r_beat;
  line_data_t        r_data;
  bit                r_poison;
  logic        [1:0] r_resp;
  bit                b_active;
  b_job_t            b_job;
  bit                arready,                    awready, wready;

  int unsigned       reads,                      writes,  read_errors, write_errors;

  function new(wf_tb_cfg cfg, wf_tb_rand rng);
    this.cfg = cfg;
    this.rng = rng;
    slice = slice_id_t'(cfg.slice);
    reset();
  endfunction

  function void reset();
    content.delete();
    poisoned.delete();
    poison_once.delete();
    rd_err_once.delete();
    wr_err_left.delete();
    wr_open.delete();
    wr_failed.delete();
    rd_q.delete();
    rd_busy.delete();
    aw_q.delete();
    w_q.delete();
    b_q.delete();
    write_log.delete();
    r_active = 0;
    b_active = 0;
    arready = 0;
    awready = 0;
    wready = 0;
    reads = 0;
    writes = 0;
    read_errors = 0;
    write_errors = 0;
  endfunction

  function bit idle();
    return rd_q.size() == 0 && !r_active && aw_q.size() == 0 && w_q.size() == 0 &&
        b_q.size() == 0 && !b_active;
  endfunction

  function line_data_t read_line(line_addr_t line);
    if (content.exists(line)) return content[line];
    return line_data(init_token(line));
  endfunction

  function bit check_addr(string ch, logic [AxiAddrW-1:0] addr, logic [7:0] len, logic [2:0] size,
                          logic [1:0] burst);
    bit ok;
    ok = 1;
    if (len != AxiLen || size != AxiSize || burst != AxiBurstIncr) begin
      tb_error(now, $sformatf("%s len %0d size %0d burst %0d", ch, len, size, burst));
      ok = 0;
    end
    if (addr[LineOffsetW-1:0] != 0 || line_slice(addr[PaW-1:LineOffsetW]) != slice) begin
      tb_error(now, $sformatf("%s address %h not a line of slice %0d", ch, addr, slice));
      ok = 0;
    end
    return ok;
  endfunction

  // HANDSHAKES OF THIS CYCLE
  function void sample (const ref dut_out_t o, const ref dut_in_t i);
    if (o.arvalid && i.arready) begin
      line_addr_t line;
      line = o.araddr[PaW-1:LineOffsetW];
      void'(check_addr("AR", o.araddr, o.arlen, o.arsize, o.arburst));
      if (wr_open.exists(line) || wr_failed.exists(line))
        tb_error(now, $sformatf(
                 "AR of line %h while a write of it is unanswered or its last B was an error", line
                 ));
      if (rd_busy.exists(int'(o.arid)))
        tb_error(now, $sformatf("ARID %0d reused in flight", o.arid));
      rd_busy[int'(o.arid)] = 1;
      rd_q.push_back('{due: now + cfg.mem_latency, id: o.arid, line: line});
      reads++;
    end

    if (i.rvalid && o.rready) begin
      if (r_beat) begin
        ref_mem_read(now, longint'(r_job.line), longint'(r_data[63:0]),
                     int'(r_poison || r_resp != AxiRespOkay));
        rd_busy.delete(int'(r_job.id));
        r_active = 0;
      end
      r_beat = 1;
    end

    if (o.awvalid && i.awready) begin
      void'(check_addr("AW", o.awaddr, o.awlen, o.awsize, o.awburst));
      aw_q.push_back('{id: o.awid, line: o.awaddr[PaW-1:LineOffsetW], issued: now});
      if (wr_open.exists(aw_q[$].line)) wr_open[aw_q[$].line]++;
      else wr_open[aw_q[$].line] = 1;
    end
    if (o.wvalid && i.wready)
      w_q.push_back('{data: o.wdata, strb: o.wstrb, last: o.wlast, user: o.wuser});
    while (aw_q.size() != 0 && w_q.size() >= 2) begin
      aw_t        aw;
      w_beat_t    w0;
      w_beat_t    w1;
      line_data_t d;
      bit         poison;
      bit         err;
      longint     due;
      aw = aw_q.pop_front();
      w0 = w_q.pop_front();
      w1 = w_q.pop_front();
      if (w0.last || !w1.last) tb_error(now, "W burst with WLAST on the wrong beat");
      if (!(&w0.strb) || !(&w1.strb)) tb_error(now, "W burst with partial WSTRB");
      d = {w1.data, w0.data};
      poison = w0.user || w1.user;
      if (!poison && !line_data_ok(d))
        tb_error(now, $sformatf("write of line %h with broken data pattern", aw.line));
      err = wr_err_left.exists(aw.line) ||
          (cfg.wr_err_permille != 0 && rng.below(1000) < cfg.wr_err_permille);
      if (wr_err_left.exists(aw.line)) begin
        wr_err_left[aw.line]--;
        if (wr_err_left[aw.line] == 0) wr_err_left.delete(aw.line);
      end
      writes++;
      if (err) begin
        write_errors++;
        ref_mem_write_error(now, longint'(aw.line));
      end else begin
        content[aw.line]  = d;
        poisoned[aw.line] = poison;
        ref_mem_write(now, longint'(aw.line), longint'(d[63:0]), int'(poison));
      end
      write_log.push_back('{line: aw.line, aw_cycle: aw.issued, b_cycle: -1, poison: poison,
                          error: err, token: longint'(d[63:0])});
      due = now + cfg.b_latency;
      if (cfg.b_jitter != 0) due += rng.below(cfg.b_jitter + 1);
      b_q.push_back('{due: due, id: aw.id, resp: err ? 2'b10 : AxiRespOkay,
                    write: write_log.size() - 1});
    end

    if (i.bvalid && o.bready) begin
      line_addr_t line;
      b_active = 0;
      write_log[b_job.write].b_cycle = now;
      line = write_log[b_job.write].line;
      if (wr_open.exists(line)) begin
        wr_open[line]--;
        if (wr_open[line] == 0) wr_open.delete(line);
      end
      if (b_job.resp != AxiRespOkay) wr_failed[line] = 1;
      else wr_failed.delete(line);
    end
  endfunction

  // NEXT CYCLE
  function void drive(ref dut_in_t i);
    int unsigned aw_pct;
    int unsigned w_pct;
    aw_pct = cfg.bp_aw < 0 ? cfg.bp_axi : cfg.bp_aw;
    w_pct  = cfg.bp_w < 0 ? cfg.bp_axi : cfg.bp_w;
    if (!r_active) begin
      int ready[$];
      foreach (rd_q[k]) if (rd_q[k].due <= now) ready.push_back(k);
      if (ready.size() != 0 && !(cfg.bp_axi != 0 && rng.chance(cfg.bp_axi))) begin
        int k;
        k = cfg.jitter != 0 ? ready[rng.below(ready.size())] : ready[0];
        r_job = rd_q[k];
        rd_q.delete(k);
        r_active = 1;
        r_beat = 0;
        r_data = read_line(r_job.line);
        r_poison = (poisoned.exists(r_job.line) && poisoned[r_job.line]) || poison_once.exists(
            r_job.line) || (cfg.ruser_permille != 0 && rng.below(1000) < cfg.ruser_permille);
        r_resp = AxiRespOkay;
        if (rd_err_once.exists(
                r_job.line
            ) || (cfg.rd_err_permille != 0 && rng.below(
                1000
            ) < cfg.rd_err_permille)) begin
          r_resp = 2'b10;
          read_errors++;
        end
        poison_once.delete(r_job.line);
        rd_err_once.delete(r_job.line);
      end
    end
    if (r_active) begin
      i.rvalid = 1'b1;
      i.rid = r_job.id;
      i.rdata = r_data[r_beat*DataW+:DataW];
      i.rresp = r_resp;
      i.rlast = r_beat;
      i.ruser = r_poison;
    end

    if (!b_active && b_q.size() != 0 && b_q[0].due <= now) begin
      b_job = b_q.pop_front();
      b_active = 1;
    end
    if (b_active) begin
      i.bvalid = 1'b1;
      i.bid = b_job.id;
      i.bresp = b_job.resp;
    end

    arready = !(cfg.bp_axi != 0 && rng.chance(cfg.bp_axi));
    awready = !(aw_pct != 0 && rng.chance(aw_pct));
    wready = !(w_pct != 0 && rng.chance(w_pct));
    i.arready = arready;
    i.awready = awready;
    i.wready = wready;
  endfunction

endclass
