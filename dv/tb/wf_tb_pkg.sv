package wf_tb_pkg;

  import wf_cfg_pkg::*;
  import wf_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void ref_init(
    int agents,
    int large_build,
    int slice,
    int sets,
    int ways,
    int verb
  );
  import "DPI-C" function void ref_reset();
  import "DPI-C" function int ref_errors();
  import "DPI-C" function int ref_row_count(int row);
  import "DPI-C" function int ref_row_index(string name);
  import "DPI-C" function void ref_print_rows();
  import "DPI-C" function void ref_print_queries();
  import "DPI-C" function int ref_open();
  import "DPI-C" function void ref_state(
    longint cycle,
    int agent,
    longint line,
    int state
  );
  import "DPI-C" function void ref_install(
    longint cycle,
    int agent,
    longint line,
    int grant,
    longint token,
    int poison,
    int src
  );
  import "DPI-C" function void ref_store(
    longint cycle,
    int agent,
    longint line,
    longint token
  );
  import "DPI-C" function void ref_poison_copy(
    longint cycle,
    int agent,
    longint line
  );
  import "DPI-C" function void ref_copy_send(
    longint cycle,
    int agent,
    longint line,
    longint token,
    int poison
  );
  import "DPI-C" function void ref_mem_poison(longint line);
  import "DPI-C" function void ref_mem_write_error(
    longint cycle,
    longint line
  );
  import "DPI-C" function void ref_mem_read(
    longint cycle,
    longint line,
    longint token,
    int poison
  );
  import "DPI-C" function void ref_mem_write(
    longint cycle,
    longint line,
    longint token,
    int poison
  );
  import "DPI-C" function void ref_port_req(
    longint cycle,
    int agent,
    int op,
    longint line,
    int txn,
    int misrouted
  );
  import "DPI-C" function void ref_port_snp(
    longint cycle,
    int op,
    longint dest,
    int req_agent,
    int req_txn,
    int htag,
    longint line
  );
  import "DPI-C" function void ref_port_rsp_in(
    longint cycle,
    int op,
    int src,
    int htag
  );
  import "DPI-C" function void ref_port_rsp_out(
    longint cycle,
    int op,
    int dest,
    int txn,
    int htag,
    int grant
  );
  import "DPI-C" function void ref_port_dat_out(
    longint cycle,
    int dest,
    int txn,
    int htag,
    int beat,
    int grant,
    int poison,
    int error,
    longint token
  );
  import "DPI-C" function void ref_port_dat_in(
    longint cycle,
    int src,
    int htag,
    int beat,
    int poison,
    int data_valid,
    longint token
  );
  import "DPI-C" function void ref_agent_dead(
    longint cycle,
    int agent
  );
  import "DPI-C" function void ref_agent_failed(int agent);
  import "DPI-C" function void ref_waits_expired(
    longint cycle,
    int agent
  );
  import "DPI-C" function void ref_wait_bound(int cycles);
  import "DPI-C" function int ref_fail_reads(int kind);
  import "DPI-C" function void ref_print_fail_reads();
  import "DPI-C" function void ref_sf_unknown(longint line);
  import "DPI-C" function void ref_damage_injected();
  import "DPI-C" function int ref_line_unknown(longint line);
  import "DPI-C" function int ref_lost_count(longint line);
  import "DPI-C" function void ref_recovery_any(int on);
  import "DPI-C" function void ref_inj_armed(int on);
  import "DPI-C" function int ref_dbg_begin();
  import "DPI-C" function int ref_dbg_set(int i);
  import "DPI-C" function void ref_dbg_way(
    int way,
    int valid,
    int lost,
    longint tag,
    int state,
    int owner,
    int sharers,
    int uncorr
  );
  import "DPI-C" function int ref_dbg_check_set(
    longint cycle,
    int set,
    int sync
  );
  import "DPI-C" function void ref_dbg_count(int count);
  import "DPI-C" function void ref_dbg_final(int on);
  import "DPI-C" function void ref_final_check(
    longint cycle,
    int quiet
  );

  // AGENT STATES AND MODEL CODES
  typedef enum int {
    ST_I = 0,
    ST_S = 1,
    ST_E = 2,
    ST_O = 3,
    ST_M = 4
  } agent_state_e;

  localparam int SrcMem = 0;
  localparam int SrcFwd = 1;
  localparam int SrcUpg = 2;

  // LINE DATA
  typedef logic [2*DataW-1:0] line_data_t;
  localparam longint unsigned Golden = 64'h9E37_79B9_7F4A_7C15;

  function automatic line_data_t line_data(longint unsigned token);
    line_data_t d;
    for (int k = 0; k < 8; k++) d[k*64+:64] = token ^ (longint'(k) * Golden);
    return d;
  endfunction

  function automatic longint unsigned beat_token(data_t d, logic beat);
    return d[63:0] ^ (beat ? 4 * Golden : 64'd0);
  endfunction

  function automatic bit line_data_ok(line_data_t d);
    return d == line_data(d[63:0]);
  endfunction

  function automatic longint unsigned init_token(line_addr_t line);
    return {8'h1F, 6'd0, line, 8'h3C};
  endfunction

  // MESSAGES BETWEEN AGENTS
  typedef struct {
    int         src;
    int         dest;
    txn_t       txn;
    line_addr_t line;
    line_data_t data;
    bit         poison;
  } fwd_msg_t;

  // PORT VALUES
  typedef struct {
    logic [NumReqClasses-1:0] req_crd_rtn;
    logic                     snp_valid;
    snp_flit_t                snp;
    logic                     rsp_out_valid;
    rsp_out_flit_t            rsp_out;
    logic                     dat_in_crd_rtn;
    logic                     dat_out_valid;
    dat_out_flit_t            dat_out;
    logic                     arvalid;
    logic [AxiIdW-1:0]        arid;
    logic [AxiAddrW-1:0]      araddr;
    logic [7:0]               arlen;
    logic [2:0]               arsize;
    logic [1:0]               arburst;
    logic                     rready;
    logic                     awvalid;
    logic [AxiIdW-1:0]        awid;
    logic [AxiAddrW-1:0]      awaddr;
    logic [7:0]               awlen;
    logic [2:0]               awsize;
    logic [1:0]               awburst;
    logic                     wvalid;
    data_t                    wdata;
    logic [DataW/8-1:0]       wstrb;
    logic                     wlast;
    logic                     wuser;
    logic                     bready;
    logic [ApbDataW-1:0]      prdata;
    logic                     pready;
    logic                     pslverr;
    logic                     irq;
  } dut_out_t;

  typedef struct {
    logic                          rst_n;
    logic                          req_valid;
    req_flit_t                     req;
    logic                          snp_crd;
    logic [RspInLanes-1:0]         rsp_in_valid;
    rsp_in_flit_t [RspInLanes-1:0] rsp_in;
    logic                          dat_in_valid;
    dat_in_flit_t                  dat_in;
    logic                          dat_out_crd;
    logic                          arready;
    logic                          rvalid;
    logic [AxiIdW-1:0]             rid;
    data_t                         rdata;
    logic [1:0]                    rresp;
    logic                          rlast;
    logic                          ruser;
    logic                          awready;
    logic                          wready;
    logic                          bvalid;
    logic [AxiIdW-1:0]             bid;
    logic [1:0]                    bresp;
    logic                          psel;
    logic                          penable;
    logic                          pwrite;
    logic [ApbAddrW-1:0]           paddr;
    logic [ApbDataW-1:0]           pwdata;
    logic [ApbDataW/8-1:0]         pstrb;
    logic [2:0]                    pprot;
  } dut_in_t;

  // ERRORS
  int unsigned tb_errors = 0;
  int unsigned tb_printed = 0;

  function automatic void tb_error(longint cycle, string msg);
    tb_errors++;
    if (tb_printed < 40) begin
      tb_printed++;
      $display("TB-ERROR cycle %0d: %s", cycle, msg);
    end
  endfunction

  `include "wf_tb_rand.svh"
  `include "wf_tb_cfg.svh"
  `include "wf_tb_agent.svh"
  `include "wf_tb_fabric.svh"
  `include "wf_tb_memory.svh"
  `include "wf_tb_apb.svh"
  `include "wf_tb_monitor.svh"
  `include "wf_tb_env.svh"
  `include "wf_tb_env_checks.svh"
  `include "wf_tb_directed_tests.svh"
  `include "wf_tb_race_tests.svh"
  `include "wf_tb_ras_tests.svh"
  `include "wf_tb_random_tests.svh"
  `include "wf_tb_cov_seq.svh"

endpackage
