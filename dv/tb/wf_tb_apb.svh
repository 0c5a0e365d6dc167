class wf_tb_apb;

  typedef struct {
    bit                    write;
    logic [ApbAddrW-1:0]   addr;
    logic [ApbDataW-1:0]   data;
    logic [ApbDataW/8-1:0] strb;
    logic [2:0]            prot;
    bit                    check;         // compare read data under mask and PSLVERR
    logic [ApbDataW-1:0]   mask;
    logic [ApbDataW-1:0]   expected;
    bit                    expected_err;
  } apb_op_t;

  longint now;
  apb_op_t q[$];
  apb_op_t cur;
  int phase;  // 0 idle, 1 setup, 2 access
  longint started;
  int unsigned done;
  logic [ApbDataW-1:0] rdata;
  logic slverr;
  logic [ApbDataW-1:0] results[int];
  bit errors[int];
  logic [ApbDataW-1:0] history[$];  // read data in order since reset

  function new();
    reset();
  endfunction

  function void reset();
    q.delete();
    results.delete();
    history.delete();
    errors.delete();
    phase = 0;
    done = 0;
    cur = '{
        write: 0,
        addr: '0,
        data: '0,
        strb: '1,
        prot: '0,
        check: 0,
        mask: '0,
        expected: '0,
        expected_err: 0
    };
    started = 0;
    rdata = '0;
    slverr = 0;
  endfunction

  function void read(logic [ApbAddrW-1:0] addr);
    q.push_back('{write: 0, addr: addr, data: '0, strb: '0, prot: '0, check: 0, mask: '0,
                expected: '0, expected_err: 0});
  endfunction

  function void write(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] data,
                      logic [ApbDataW/8-1:0] strb = '1, bit expected_err = 0);
    q.push_back('{write: 1, addr: addr, data: data, strb: strb, prot: '0, check: 1, mask: '0,
                expected: '0, expected_err: expected_err});
  endfunction

  function void read_check(logic [ApbAddrW-1:0] addr, logic [ApbDataW-1:0] expected,
                           logic [ApbDataW-1:0] mask = '1, bit expected_err = 0,
                           logic [2:0] prot = '0);
    q.push_back('{write: 0, addr: addr, data: '0, strb: '0, prot: prot, check: 1, mask: mask,
                expected: expected, expected_err: expected_err});
  endfunction

  function bit idle();
    return phase == 0 && q.size() == 0;
  endfunction

  function void sample (const ref dut_out_t o);
    if (phase != 2) return;
    if ($isunknown(o.pready)) tb_error(now, "PREADY unknown");
    if (o.pready !== 1'b1) begin
      if (now - started > 16) tb_error(now, $sformatf("APB transfer to %h not ready", cur.addr));
      return;
    end
    if (!cur.write && $isunknown(o.prdata))
      tb_error(now, $sformatf("APB read of %h returned unknown data", cur.addr));
    if ($isunknown(o.pslverr)) tb_error(now, "PSLVERR unknown");
    rdata  = o.prdata;
    slverr = o.pslverr;
    if (!cur.write) history.push_back(o.prdata);
    if (!cur.write) begin
      results[int'(cur.addr)] = o.prdata;
      errors[int'(cur.addr)]  = o.pslverr;
    end
    if (cur.check) begin
      if (o.pslverr !== cur.expected_err)
        tb_error(now, $sformatf(
                 "APB %s of %h: PSLVERR %b, expected %b",
                 cur.write ? "write" : "read",
                 cur.addr,
                 o.pslverr,
                 cur.expected_err
                 ));
      if (!cur.write && !cur.expected_err && (o.prdata & cur.mask) !== (cur.expected & cur.mask))
        tb_error(now, $sformatf(
                 "APB read of %h returned %h, expected %h under mask %h",
                 cur.addr,
                 o.prdata,
                 cur.expected,
                 cur.mask
                 ));
    end
    done++;
    phase = 0;
  endfunction

  function void drive(ref dut_in_t i);
    if (phase == 0 && q.size() != 0) begin
      cur = q.pop_front();
      phase = 1;
      started = now;
    end else if (phase == 1) begin
      phase = 2;
    end
    i.psel = phase != 0;
    i.penable = phase == 2;
    i.pwrite = cur.write;
    i.paddr = cur.addr;
    i.pwdata = cur.data;
    i.pstrb = cur.write ? cur.strb : '0;
    i.pprot = cur.prot;
  endfunction

endclass
