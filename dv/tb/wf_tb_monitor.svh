class wf_tb_monitor;

  wf_tb_cfg    cfg;
  slice_id_t   slice;
  longint      now;

  // LATENCY
  longint      last_req;
  longint      last_req_ar;
  longint      last_req_snp;
  longint      first_req;

  // THROUGHPUT
  int unsigned lines_done;

  // SNOOP COUNTS
  int unsigned binv_count;
  int unsigned query_count;
  int unsigned query_recovery;  // QUERY flits of a recovery tracker (no requester)

  // LAST BACK-INVALIDATION
  bit          last_binv_valid;
  line_addr_t  last_binv_line;

  function new(wf_tb_cfg cfg);
    this.cfg = cfg;
    slice = slice_id_t'(cfg.slice);
    reset();
  endfunction

  function void reset();
    last_req = -1;
    last_req_ar = -1;
    last_req_snp = -1;
    first_req = -1;
    lines_done = 0;
    binv_count = 0;
    query_count = 0;
    query_recovery = 0;
    last_binv_valid = 0;
    last_binv_line = '0;
  endfunction

  function void check_known(const ref dut_out_t o);
    if ($isunknown(
            {
              o.req_crd_rtn,
              o.snp_valid,
              o.rsp_out_valid,
              o.dat_in_crd_rtn,
              o.dat_out_valid,
              o.arvalid,
              o.rready,
              o.awvalid,
              o.wvalid,
              o.bready,
              o.pready,
              o.irq
            }
        ))
      tb_error(now, "control output unknown after reset");
    if (o.snp_valid && $isunknown(o.snp)) tb_error(now, "SNP flit unknown");
    if (o.rsp_out_valid && $isunknown(o.rsp_out)) tb_error(now, "RSP-out flit unknown");
    if (o.dat_out_valid && $isunknown(
            {o.dat_out.dest, o.dat_out.txn, o.dat_out.htag,
                                       o.dat_out.beat, o.dat_out.grant, o.dat_out.poison,
                                       o.dat_out.error}
        ))
      tb_error(now, "DAT-out flit unknown");
  endfunction

  // Nothing leaves the home and no credit returns while it is in reset.
  function void check_reset_quiet(const ref dut_out_t o);
    if ({o.req_crd_rtn, o.snp_valid, o.rsp_out_valid, o.dat_in_crd_rtn, o.dat_out_valid,
         o.arvalid, o.awvalid, o.wvalid, o.rready, o.bready} !== '0)
      tb_error(now, $sformatf(
               "output asserted in reset: crd %b snp %b rsp %b dat_in_crd %b dat %b ar %b aw %b w %b r %b b %b",
               o.req_crd_rtn,
               o.snp_valid,
               o.rsp_out_valid,
               o.dat_in_crd_rtn,
               o.dat_out_valid,
               o.arvalid,
               o.awvalid,
               o.wvalid,
               o.rready,
               o.bready
               ));
  endfunction

  function void outputs(const ref dut_out_t o);
    if (o.snp_valid) begin
      if (last_req >= 0 && last_req_snp < 0) last_req_snp = now;
      if (o.snp.op == SNP_QUERY) begin
        query_count++;
        if (int'(o.snp.htag.idx) >= (LargeBuild ? 62 : 31) && int'(o.snp.htag.idx) < NumTrk)
          query_recovery++;
      end
      if (o.snp.op == SNP_BINV) begin
        binv_count++;
        last_binv_valid = 1;
        last_binv_line  = o.snp.addr;
      end
      ref_port_snp(now, int'(o.snp.op), longint'(o.snp.dest), int'(o.snp.req_agent),
                   int'(o.snp.req_txn), int'(o.snp.htag), longint'(o.snp.addr));
    end
    if (o.arvalid && last_req >= 0 && last_req_ar < 0) last_req_ar = now;
    if (o.rsp_out_valid) begin
      ref_port_rsp_out(now, int'(o.rsp_out.op), int'(o.rsp_out.dest), int'(o.rsp_out.txn),
                       int'(o.rsp_out.htag), int'(o.rsp_out.grant));
      if (o.rsp_out.op inside {RSPO_COMP, RSPO_COMP_UPG}) lines_done++;
    end
    if (o.dat_out_valid) begin
      ref_port_dat_out(now, int'(o.dat_out.dest), int'(o.dat_out.txn), int'(o.dat_out.htag),
                       int'(o.dat_out.beat), int'(o.dat_out.grant), int'(o.dat_out.poison),
                       int'(o.dat_out.error), longint'(beat_token(o.dat_out.data, o.dat_out.beat)));
      if (o.dat_out.beat) lines_done++;
    end
  endfunction

  // Forged flits are left out of the model, which takes every input as an agent's.
  function void inputs(const ref dut_in_t i, logic [RspInLanes-1:0] rsp_forged, bit dat_forged);
    if (i.req_valid) begin
      last_req = now;
      last_req_ar = -1;
      last_req_snp = -1;
      if (first_req < 0) first_req = now;
      ref_port_req(now, int'(i.req.src), int'(i.req.op), longint'(i.req.addr), int'(i.req.txn),
                   int'(line_slice(i.req.addr) != slice));
    end
    for (int l = 0; l < RspInLanes; l++)
    if (i.rsp_in_valid[l] && !rsp_forged[l])
      ref_port_rsp_in(now, int'(i.rsp_in[l].op), int'(i.rsp_in[l].src), int'(i.rsp_in[l].htag));
    if (i.dat_in_valid && !dat_forged)
      ref_port_dat_in(now, int'(i.dat_in.src), int'(i.dat_in.htag), int'(i.dat_in.beat),
                      int'(i.dat_in.poison), int'(i.dat_in.data_valid), longint'(beat_token(
                      i.dat_in.data, i.dat_in.beat)));
  endfunction

endclass
