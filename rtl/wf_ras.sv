// RAS unit: APB registers, error logging, failed-agent mask, scrubber, debug window, injection
// and the recovery queue.
`include "wf_assert.svh"

module wf_ras
  import wf_pkg::*;
(
  input logic clk_i,
  input logic rst_ni,      // also disables the assertions
  input logic init_done_i,

  // APB4 SLAVE
  input  logic                  apb_psel_i,
  input  logic                  apb_penable_i,
  input  logic                  apb_pwrite_i,
  input  logic [  ApbAddrW-1:0] apb_paddr_i,
  input  logic [  ApbDataW-1:0] apb_pwdata_i,
  input  logic [ApbDataW/8-1:0] apb_pstrb_i,
  // verilator lint_off UNUSEDSIGNAL
  input  logic [           2:0] apb_pprot_i,    // every access is accepted
  // verilator lint_on UNUSEDSIGNAL
  output logic [  ApbDataW-1:0] apb_prdata_o,
  output logic                  apb_pready_o,
  output logic                  apb_pslverr_o,
  output logic                  irq_o,

  // MAINTENANCE PORT
  output logic            maint_valid_o,
  output sf_op_t          maint_op_o,
  input  logic            maint_ready_i,
  input  logic            dbg_valid_i,
  input  sf_debug_entry_t dbg_entry_i,

  // INJECTION
  output logic      inj_valid_o,
  output ecc_word_e inj_word_o,
  output logic      inj_double_o,
  input  logic      inj_done_i,
  input  logic      sf_write_i,

  // CONFIGURATION AND FAILED AGENTS
  output logic        [15:0] snoop_timeout_cycles_o,
  output agent_mask_t        failed_mask_o,
  input  agent_mask_t        agent_fail_i,

  // ERROR EVENTS
  input logic                         pipe_err_valid_i,
  input err_evt_t                     pipe_err_i,
  input logic                         ingress_err_valid_i,
  input err_evt_t                     ingress_err_i,
  input logic                         snoop_err_valid_i,
  input err_evt_t                     snoop_err_i,
  input logic                         mem_err_valid_i,
  input err_evt_t                     mem_err_i,
  input logic                         trk_err_valid_i,
  input err_evt_t                     trk_err_i,
  input logic     [NumErrClasses-1:0] snoop_err_lost_i,
  input logic     [NumErrClasses-1:0] mem_err_lost_i,

  // RECOVERY
  input  logic        rcv_post_valid_i,
  input  local_addr_t rcv_post_addr_i,
  output logic        rcv_req_valid_o,
  output local_addr_t rcv_req_addr_o,
  input  logic        rcv_req_ready_i,
  input  logic        rcv_start_i
);

  localparam int unsigned NumSources = 5;
  localparam int unsigned CountW = 32;
  localparam int unsigned IntervalW = 32;
  localparam int unsigned PeriodW = 16;
  localparam int unsigned RcvDepth = 4;

  // ERROR LOG
  logic        [   NumSources-1:0]             evt_valid;
  err_evt_t    [   NumSources-1:0]             evt;
  logic                                        timeout_fail_valid;
  logic        [NumErrClasses-1:0]             status;
  logic        [NumErrClasses-1:0]             overflow;
  err_evt_t    [NumErrClasses-1:0]             capture;
  logic        [NumErrClasses-1:0][CountW-1:0] count;
  agent_mask_t                                 failed_mask;
  logic        [NumErrClasses-1:0]             status_clear;
  logic        [NumErrClasses-1:0]             overflow_clear;
  logic        [NumErrClasses-1:0]             count_clear;

  // Lower index wins the capture when one class arrives from two units in one cycle
  assign evt_valid = {
    trk_err_valid_i, mem_err_valid_i, snoop_err_valid_i, ingress_err_valid_i, pipe_err_valid_i
  };
  assign evt = {trk_err_i, mem_err_i, snoop_err_i, ingress_err_i, pipe_err_i};

  // Writeback-data timeouts come only from the tracker table; snoop timeouts use agent_fail
  assign timeout_fail_valid = trk_err_valid_i && (trk_err_i.cls == ERR_TIMEOUT);

  // LOST EVENTS
  logic                     evt_lost_clear;
  logic [NumErrClasses-1:0] evt_lost;
  logic [       CountW-1:0] evt_lost_count;

  wf_err_lost #(
    .CountW(CountW)
  ) u_err_lost (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .snoop_lost_i(snoop_err_lost_i),
    .mem_lost_i  (mem_err_lost_i),
    .clear_i     (evt_lost_clear),
    .lost_o      (evt_lost),
    .count_o     (evt_lost_count)
  );

  // RECOVERY STARTS
  // The start comes from deep logic in the snoop unit, so it is registered before the counter
  // adder. The clear is delayed by the same cycle, so a start is still counted after a clear of
  // its own cycle.
  logic              rcv_start_q;
  logic              rcv_count_clear;
  logic              rcv_count_clear_q;
  logic [CountW-1:0] rcv_count_q;
  logic [CountW-1:0] rcv_count_base;
  logic [  CountW:0] rcv_count_next;

  assign rcv_count_base = rcv_count_clear_q ? '0 : rcv_count_q;
  assign rcv_count_next = {1'b0, rcv_count_base} + (CountW + 1)'(rcv_start_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcv_start_q       <= 1'b0;
      rcv_count_clear_q <= 1'b0;
      rcv_count_q       <= '0;
    end else begin
      rcv_start_q       <= rcv_start_i;
      rcv_count_clear_q <= rcv_count_clear;
      rcv_count_q       <= rcv_count_next[CountW] ? '1 : rcv_count_next[CountW-1:0];
    end
  end

  wf_err_log #(
    .NumSources(NumSources)
  ) u_err_log (
    .clk_i               (clk_i),
    .rst_ni              (rst_ni),
    .evt_valid_i         (evt_valid),
    .evt_i               (evt),
    .agent_fail_i        (agent_fail_i),
    .timeout_fail_valid_i(timeout_fail_valid),
    .timeout_fail_i      (trk_err_i.agent),
    .lost_i              (evt_lost),
    .status_clear_i      (status_clear),
    .overflow_clear_i    (overflow_clear),
    .count_clear_i       (count_clear),
    .status_o            (status),
    .overflow_o          (overflow),
    .capture_o           (capture),
    .count_o             (count),
    .failed_mask_o       (failed_mask)
  );

  // SCRUBBER
  logic [IntervalW-1:0] scrub_interval;
  logic                 scrub_req;
  logic                 scrub_take;
  set_t                 scrub_set;
  logic [   CountW-1:0] scrub_passes;
  logic                 pass_clear;

  wf_scrubber u_scrubber (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .init_done_i (init_done_i),
    .interval_i  (scrub_interval),
    .take_i      (scrub_take),
    .pass_clear_i(pass_clear),
    .req_o       (scrub_req),
    .set_o       (scrub_set),
    .passes_o    (scrub_passes)
  );

  // INJECTION
  logic                    inj_arm;
  ecc_word_e               inj_word;
  logic                    inj_double;
  logic                    inj_repeat;
  logic      [PeriodW-1:0] inj_period;
  logic                    inj_count_clear;
  logic                    inj_disarm;
  logic      [ CountW-1:0] inj_count;

  wf_err_inject u_err_inject (
    .clk_i        (clk_i),
    .rst_ni       (rst_ni),
    .init_done_i  (init_done_i),
    .arm_i        (inj_arm),
    .word_i       (inj_word),
    .double_i     (inj_double),
    .repeat_i     (inj_repeat),
    .period_i     (inj_period),
    .count_clear_i(inj_count_clear),
    .disarm_o     (inj_disarm),
    .inj_valid_o  (inj_valid_o),
    .inj_word_o   (inj_word_o),
    .inj_double_o (inj_double_o),
    .inj_done_i   (inj_done_i),
    .sf_write_i   (sf_write_i),
    .count_o      (inj_count)
  );

  // REGISTER FILE
  logic            [NumErrClasses-1:0] irq_enable;
  logic                                dbg_start;
  set_t                                dbg_set;
  way_t                                dbg_way;
  logic                                dbg_busy_q;
  logic                                dbg_issued_q;
  logic                                dbg_done_q;
  sf_debug_entry_t                     dbg_entry_q;

  wf_apb_regs u_apb_regs (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .psel_i           (apb_psel_i),
    .penable_i        (apb_penable_i),
    .pwrite_i         (apb_pwrite_i),
    .paddr_i          (apb_paddr_i),
    .pwdata_i         (apb_pwdata_i),
    .pstrb_i          (apb_pstrb_i),
    .prdata_o         (apb_prdata_o),
    .pready_o         (apb_pready_o),
    .pslverr_o        (apb_pslverr_o),
    .snoop_timeout_o  (snoop_timeout_cycles_o),
    .scrub_interval_o (scrub_interval),
    .irq_enable_o     (irq_enable),
    .status_i         (status),
    .overflow_i       (overflow),
    .capture_i        (capture),
    .count_i          (count),
    .failed_i         (failed_mask),
    .status_clear_o   (status_clear),
    .overflow_clear_o (overflow_clear),
    .count_clear_o    (count_clear),
    .rcv_count_i      (rcv_count_base),
    .evt_lost_i       (evt_lost_count),
    .rcv_count_clear_o(rcv_count_clear),
    .evt_lost_clear_o (evt_lost_clear),
    .scrub_set_i      (scrub_set),
    .scrub_passes_i   (scrub_passes),
    .pass_clear_o     (pass_clear),
    .dbg_busy_i       (dbg_busy_q),
    .dbg_done_i       (dbg_done_q),
    .dbg_entry_i      (dbg_entry_q),
    .dbg_start_o      (dbg_start),
    .dbg_set_o        (dbg_set),
    .dbg_way_o        (dbg_way),
    .inj_active_i     (inj_valid_o),
    .inj_disarm_i     (inj_disarm),
    .inj_count_i      (inj_count),
    .inj_arm_o        (inj_arm),
    .inj_word_o       (inj_word),
    .inj_double_o     (inj_double),
    .inj_repeat_o     (inj_repeat),
    .inj_period_o     (inj_period),
    .inj_count_clear_o(inj_count_clear)
  );

  // MAINTENANCE PORT
  // A debug read goes ahead of a waiting scrub, but an op already offered stays until taken.
  logic   maint_valid_q;
  sf_op_t maint_op_q;
  logic   port_free;
  logic   dbg_load;
  logic   scrub_load;
  sf_op_t dbg_op;
  sf_op_t scrub_op;

  assign port_free  = !maint_valid_q || maint_ready_i;
  assign dbg_load   = port_free && init_done_i && dbg_busy_q && !dbg_issued_q;
  assign scrub_load = port_free && init_done_i && scrub_req && !dbg_load;
  assign scrub_take = scrub_load;

  always_comb begin
    dbg_op        = '0;
    dbg_op.kind   = OP_DEBUG;
    dbg_op.trk    = trk_t'(dbg_way);
    dbg_op.addr   = local_addr_t'(dbg_set);

    scrub_op      = '0;
    scrub_op.kind = OP_SCRUB;
    scrub_op.addr = local_addr_t'(scrub_set);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      maint_valid_q <= 1'b0;
      maint_op_q    <= '0;
    end else begin
      if (port_free) begin
        maint_valid_q <= dbg_load || scrub_load;
      end
      if (dbg_load) begin
        maint_op_q <= dbg_op;
      end else if (scrub_load) begin
        maint_op_q <= scrub_op;
      end
    end
  end

  assign maint_valid_o = maint_valid_q;
  assign maint_op_o    = maint_op_q;

  // DEBUG WINDOW
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      dbg_busy_q   <= 1'b0;
      dbg_issued_q <= 1'b0;
      dbg_done_q   <= 1'b0;
      dbg_entry_q  <= '0;
    end else begin
      if (dbg_start) begin
        dbg_busy_q <= 1'b1;
        dbg_done_q <= 1'b0;
      end else if (dbg_valid_i && dbg_issued_q) begin
        dbg_busy_q <= 1'b0;
        dbg_done_q <= 1'b1;
      end
      if (dbg_valid_i) begin
        dbg_issued_q <= 1'b0;
      end else if (dbg_load) begin
        dbg_issued_q <= 1'b1;
      end
      if (dbg_valid_i && dbg_issued_q) begin
        dbg_entry_q <= dbg_entry_i;
      end
    end
  end

  // INTERRUPT
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(status & irq_enable);
    end
  end

  assign irq_o         = irq_q;
  assign failed_mask_o = failed_mask;

  // RECOVERY QUEUE
  wf_rcv_queue #(
    .Depth(RcvDepth)
  ) u_rcv_queue (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .post_valid_i(rcv_post_valid_i),
    .post_addr_i (rcv_post_addr_i),
    .req_valid_o (rcv_req_valid_o),
    .req_addr_o  (rcv_req_addr_o),
    .req_ready_i (rcv_req_ready_i)
  );

  // ASSERTIONS
  `WF_ASSERT(MaintHeld_A, maint_valid_o && !maint_ready_i |=> maint_valid_o && $stable(maint_op_o))
  `WF_ASSERT(MaintAfterInit_A, maint_valid_o |-> init_done_i)
  `WF_ASSERT(MaintKindLegal_A, maint_valid_o |-> maint_op_o.kind inside {OP_SCRUB, OP_DEBUG})
  `WF_ASSERT(DbgResultExpected_A, dbg_valid_i |-> dbg_issued_q)
  `WF_ASSERT(DbgStartWhenIdle_A, dbg_start |-> !dbg_busy_q)
  `WF_ASSERT(IrqFollowsStatus_A, irq_o == $past(|(status & irq_enable)))
  `WF_ASSERT(FailedMaskCoversFailure_A,
             agent_fail_i != '0 |=> (failed_mask_o & $past(agent_fail_i)) == $past(agent_fail_i))
  `WF_ASSERT_KNOWN(MaintReadyKnown_A, maint_ready_i)
  `WF_ASSERT_KNOWN(DbgValidKnown_A, dbg_valid_i)
  `WF_ASSERT_KNOWN(InitDoneKnown_A, init_done_i)

endmodule
