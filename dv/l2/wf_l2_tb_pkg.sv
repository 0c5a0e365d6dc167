package wf_l2_tb_pkg;

  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void l2m_init(
    int verb,
    int seed
  );
  import "DPI-C" function int l2m_errors();
  import "DPI-C" function void l2m_summary();
  import "DPI-C" function void l2m_reset(longint cycle);
  import "DPI-C" function void l2m_core_accept(
    longint cycle,
    int id,
    int store,
    longint half_addr,
    int strobe
  );
  import "DPI-C" function longint l2m_store_word(
    int id,
    int w
  );
  import "DPI-C" function int l2m_core_outstanding();
  import "DPI-C" function int l2m_core_response(
    longint cycle,
    int id,
    int error,
    longint d0,
    longint d1,
    longint d2,
    longint d3
  );
  import "DPI-C" function void l2m_stage_word(
    int w,
    longint value
  );
  import "DPI-C" function int l2m_l2_data(
    longint cycle,
    longint addr,
    int poison,
    int clean
  );
  import "DPI-C" function longint l2m_mem_word(
    longint addr,
    int w
  );
  import "DPI-C" function int l2m_mem_poison(longint addr);
  import "DPI-C" function void l2m_mem_read(
    longint cycle,
    longint addr
  );
  import "DPI-C" function void l2m_mem_write_latest(longint addr);
  import "DPI-C" function void l2m_poison_line(
    longint cycle,
    longint addr
  );
  import "DPI-C" function void l2m_allow_all_errors(int on);
  import "DPI-C" function void l2m_allow_error(
    longint addr,
    int on
  );
  import "DPI-C" function void l2m_copy_from_mem(
    longint cycle,
    longint addr,
    int agent
  );
  import "DPI-C" function void l2m_copy_from_latest(
    longint addr,
    int agent
  );
  import "DPI-C" function void l2m_copy_from_copy(
    longint addr,
    int agent,
    int from
  );
  import "DPI-C" function void l2m_copy_drop(
    longint addr,
    int agent
  );
  import "DPI-C" function longint l2m_copy_word(
    longint addr,
    int agent,
    int w
  );
  import "DPI-C" function int l2m_copy_poison(
    longint addr,
    int agent
  );
  import "DPI-C" function void l2m_copy_check(
    longint cycle,
    longint addr,
    int agent
  );
  import "DPI-C" function void l2m_copy_writeback(
    longint cycle,
    longint addr,
    int agent
  );
  import "DPI-C" function void l2m_other_store(
    longint cycle,
    longint addr,
    int agent
  );
  import "DPI-C" function longint l2m_latest_word(
    longint addr,
    int w
  );
  import "DPI-C" function int l2m_latest_poison(longint addr);

  // PORTS
  typedef struct {
    logic         core_req_ready;
    logic         core_rsp_valid;
    core_rsp_t    core_rsp;
    logic         req_valid;
    req_flit_t    req;
    logic         snp_crd_rtn;
    logic         rsp_out_valid;
    rsp_in_flit_t rsp_out;
    slice_id_t    rsp_out_slice;
    logic         dat_out_valid;
    l2_dat_out_t  dat_out;
    slice_id_t    dat_out_slice;
    logic         irq;
  } dut_out_t;

  typedef struct {
    logic                     core_req_valid;
    core_req_t                core_req;
    logic [NumReqClasses-1:0] req_crd;
    logic                     snp_valid;
    snp_flit_t                snp;
    logic                     rsp_in_valid;
    rsp_out_flit_t            rsp_in;
    logic                     dat_out_crd;
    logic                     dat_in_valid;
    l2_dat_in_t               dat_in;
  } dut_in_t;

  // LINE STATES OF AN AGENT, AS A SET
  localparam byte StI = 8'h01;
  localparam byte StS = 8'h02;
  localparam byte StE = 8'h04;
  localparam byte StO = 8'h08;
  localparam byte StM = 8'h10;

  function automatic string state_set_name(byte set);
    string s;
    s = "";
    if (set & StI) s = {s, "I"};
    if (set & StS) s = {s, "S"};
    if (set & StE) s = {s, "E"};
    if (set & StO) s = {s, "O"};
    if (set & StM) s = {s, "M"};
    return (s == "") ? "none" : s;
  endfunction

  // Silent changes of an agent with no request outstanding: S and E drop, E becomes M.
  function automatic byte state_closure(byte set);
    byte c;
    c = set;
    if (set & (StS | StE)) c |= StI;
    if (set & StE) c |= StM;
    return c;
  endfunction

  function automatic line_addr_t make_line(int unsigned set, int unsigned tag);
    return line_addr_t'({32'(tag), 10'(set)});
  endfunction

  `include "wf_l2_tb_env.svh"

endpackage
