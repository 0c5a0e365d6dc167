// APB4 register file of the RAS unit: decode, configuration registers and read-back.
`include "wf_assert.svh"

module wf_apb_regs
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
  localparam int unsigned CountW    = 32,
  localparam int unsigned TimeoutW  = 16,
  localparam int unsigned IntervalW = 32,
  localparam int unsigned PeriodW   = 16
) (
  input logic clk_i,
  input logic rst_ni,

  // APB4 SLAVE
  input  logic                  psel_i,
  input  logic                  penable_i,
  input  logic                  pwrite_i,
  input  logic [  ApbAddrW-1:0] paddr_i,
  input  logic [  ApbDataW-1:0] pwdata_i,
  input  logic [ApbDataW/8-1:0] pstrb_i,
  output logic [  ApbDataW-1:0] prdata_o,
  output logic                  pready_o,
  output logic                  pslverr_o,

  // CONFIGURATION
  output logic [     TimeoutW-1:0] snoop_timeout_o,
  output logic [    IntervalW-1:0] scrub_interval_o,
  output logic [NumErrClasses-1:0] irq_enable_o,

  // ERROR LOG
  input  logic        [NumErrClasses-1:0]             status_i,
  input  logic        [NumErrClasses-1:0]             overflow_i,
  input  err_evt_t    [NumErrClasses-1:0]             capture_i,
  input  logic        [NumErrClasses-1:0][CountW-1:0] count_i,
  input  agent_mask_t                                 failed_i,
  output logic        [NumErrClasses-1:0]             status_clear_o,
  output logic        [NumErrClasses-1:0]             overflow_clear_o,
  output logic        [NumErrClasses-1:0]             count_clear_o,

  // RECOVERY AND LOST EVENTS
  input  logic [CountW-1:0] rcv_count_i,
  input  logic [CountW-1:0] evt_lost_i,
  output logic              rcv_count_clear_o,
  output logic              evt_lost_clear_o,

  // SCRUBBER
  input  set_t              scrub_set_i,
  input  logic [CountW-1:0] scrub_passes_i,
  output logic              pass_clear_o,

  // DEBUG WINDOW
  input  logic            dbg_busy_i,
  input  logic            dbg_done_i,
  input  sf_debug_entry_t dbg_entry_i,
  output logic            dbg_start_o,
  output set_t            dbg_set_o,
  output way_t            dbg_way_o,

  // INJECTION
  input  logic                    inj_active_i,
  input  logic                    inj_disarm_i,
  input  logic      [ CountW-1:0] inj_count_i,
  output logic                    inj_arm_o,
  output ecc_word_e               inj_word_o,
  output logic                    inj_double_o,
  output logic                    inj_repeat_o,
  output logic      [PeriodW-1:0] inj_period_o,
  output logic                    inj_count_clear_o
);

  // REGISTER OFFSETS
  localparam logic [ApbAddrW-1:0] OffId = 12'h000;
  localparam logic [ApbAddrW-1:0] OffHwCfg = 12'h004;
  localparam logic [ApbAddrW-1:0] OffSnpTimeout = 12'h010;
  localparam logic [ApbAddrW-1:0] OffScrubInterval = 12'h014;
  localparam logic [ApbAddrW-1:0] OffScrubStatus = 12'h018;
  localparam logic [ApbAddrW-1:0] OffScrubPasses = 12'h01C;
  localparam logic [ApbAddrW-1:0] OffErrStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] OffErrIrqEn = 12'h024;
  localparam logic [ApbAddrW-1:0] OffErrOverflow = 12'h028;
  localparam logic [ApbAddrW-1:0] OffCntClear = 12'h02C;
  localparam logic [ApbAddrW-1:0] OffFailedLo = 12'h030;
  localparam logic [ApbAddrW-1:0] OffFailedHi = 12'h034;
  localparam logic [ApbAddrW-1:0] OffDbgCtrl = 12'h040;
  localparam logic [ApbAddrW-1:0] OffDbgTag = 12'h044;
  localparam logic [ApbAddrW-1:0] OffDbgState = 12'h048;
  localparam logic [ApbAddrW-1:0] OffDbgSharers = 12'h04C;
  localparam logic [ApbAddrW-1:0] OffInjCtrl = 12'h050;
  localparam logic [ApbAddrW-1:0] OffInjCount = 12'h054;
  localparam logic [ApbAddrW-1:0] OffRcvCount = 12'h058;
  localparam logic [ApbAddrW-1:0] OffEvtLost = 12'h05C;
  localparam logic [ApbAddrW-1:0] OffErrCount = 12'h080;  // one word per class
  localparam logic [ApbAddrW-1:0] OffCapture = 12'h100;  // four words per class

  // FIELDS
  localparam logic [ApbDataW-1:0] IdValue = 32'h5746_0100;
  localparam int unsigned HwCfgAgentsLsb = 0;
  localparam int unsigned HwCfgTrkLsb = 8;
  localparam int unsigned HwCfgWaysLsb = 16;
  localparam int unsigned HwCfgSetBitsLsb = 24;
  localparam int unsigned HwCfgLargeBit = 31;
  localparam int unsigned ClearInjBit = 16;
  localparam int unsigned ClearPassBit = 17;
  localparam int unsigned ClearRcvBit = 18;
  localparam int unsigned ClearLostBit = 19;
  localparam int unsigned DbgSetW = 11;
  localparam int unsigned DbgWayLsb = 16;
  localparam int unsigned DbgWayW = 4;
  localparam int unsigned DbgBusyBit = 29;
  localparam int unsigned DbgDoneBit = 30;
  localparam int unsigned DbgStartBit = 31;
  localparam int unsigned DbgTagW = 27;
  localparam int unsigned DbgValidBit = 28;
  localparam int unsigned DbgLostBit = 29;
  localparam int unsigned DbgUncorrBit = 30;
  localparam int unsigned DbgOwnerLsb = 8;
  localparam int unsigned DbgOwnerW = 6;
  localparam int unsigned DbgLostCountLsb = 16;
  localparam int unsigned DbgSharersW = 29;
  localparam int unsigned InjWordLsb = 0;
  localparam int unsigned InjDoubleBit = 2;
  localparam int unsigned InjRepeatBit = 3;
  localparam int unsigned InjArmBit = 4;
  localparam int unsigned InjActiveBit = 5;
  localparam int unsigned InjPeriodLsb = 16;
  localparam int unsigned CapWayLsb = 12;
  localparam int unsigned CapWordLsb = 16;
  localparam int unsigned CapSyndromeLsb = 24;
  localparam int unsigned CapIdxLsb = 8;
  localparam int unsigned CapIdxW = 7;
  localparam int unsigned CapAddrHiW = LineW - ApbDataW;
  localparam int unsigned MaxAgents = 2 * ApbDataW;

  localparam int unsigned ClassW = 5;
  localparam int unsigned FieldW = 2;

  // DECODE
  logic [ApbAddrW-1:0] offset;
  logic                count_region;
  logic                capture_region;
  logic [  ClassW-1:0] count_class;
  logic [  ClassW-1:0] capture_class;
  logic [  FieldW-1:0] capture_field;

  assign offset = {paddr_i[ApbAddrW-1:2], 2'b00};
  assign count_region = (offset[ApbAddrW-1:7] == OffErrCount[ApbAddrW-1:7])
      && (offset[6:2] < ClassW'(NumErrClasses));
  assign capture_region = (offset[ApbAddrW-1:8] == OffCapture[ApbAddrW-1:8])
      && (offset[7:4] < 4'(NumErrClasses));
  assign count_class = offset[6:2];
  assign capture_class = ClassW'(offset[7:4]);
  assign capture_field = offset[3:2];

  logic                ready_q;
  logic                access;
  logic                write;
  logic [ApbDataW-1:0] write_mask;
  logic [ApbDataW-1:0] write_bits;

  assign access = psel_i && penable_i && ready_q;
  assign write  = access && pwrite_i;

  always_comb begin
    for (int unsigned b = 0; b < ApbDataW / 8; b++) begin
      write_mask[b*8+:8] = {8{pstrb_i[b]}};
    end
  end

  assign write_bits = pwdata_i & write_mask;

  // CONFIGURATION STATE
  logic      [     TimeoutW-1:0] snoop_timeout_q;
  logic      [    IntervalW-1:0] scrub_interval_q;
  logic      [NumErrClasses-1:0] irq_enable_q;
  set_t                          dbg_set_q;
  way_t                          dbg_way_q;
  ecc_word_e                     inj_word_q;
  logic                          inj_double_q;
  logic                          inj_repeat_q;
  logic                          inj_arm_q;
  logic      [      PeriodW-1:0] inj_period_q;

  logic      [     ApbDataW-1:0] snoop_timeout_img;
  logic      [     ApbDataW-1:0] scrub_interval_img;
  logic      [     ApbDataW-1:0] irq_enable_img;
  logic      [     ApbDataW-1:0] dbg_ctrl_img;
  logic      [     ApbDataW-1:0] inj_ctrl_img;

  // READ-BACK VIEWS
  logic      [     ApbDataW-1:0] hw_cfg_view;
  logic      [     ApbDataW-1:0] dbg_tag_view;
  logic      [     ApbDataW-1:0] dbg_state_view;
  logic      [     ApbDataW-1:0] dbg_sharers_view;
  logic      [    MaxAgents-1:0] failed_view;
  // verilator lint_off UNUSEDSIGNAL
  err_evt_t                      capture_evt;  // class is implied by the address
  // verilator lint_on UNUSEDSIGNAL
  logic      [     ApbDataW-1:0] capture_view;
  logic      [     ApbDataW-1:0] count_view;

  always_comb begin
    hw_cfg_view = '0;
    hw_cfg_view[HwCfgAgentsLsb+:8] = 8'(NumAgents);
    hw_cfg_view[HwCfgTrkLsb+:8] = 8'(NumTrk);
    hw_cfg_view[HwCfgWaysLsb+:8] = 8'(SfWays);
    hw_cfg_view[HwCfgSetBitsLsb+:4] = 4'(SetW);
    hw_cfg_view[HwCfgLargeBit] = LargeBuild;

    snoop_timeout_img = ApbDataW'(snoop_timeout_q);
    scrub_interval_img = scrub_interval_q;
    irq_enable_img = ApbDataW'(irq_enable_q);

    dbg_ctrl_img = '0;
    dbg_ctrl_img[SetW-1:0] = dbg_set_q;
    dbg_ctrl_img[DbgWayLsb+:WayW] = dbg_way_q;

    inj_ctrl_img = '0;
    inj_ctrl_img[InjWordLsb+:2] = inj_word_q;
    inj_ctrl_img[InjDoubleBit] = inj_double_q;
    inj_ctrl_img[InjRepeatBit] = inj_repeat_q;
    inj_ctrl_img[InjArmBit] = inj_arm_q;
    inj_ctrl_img[InjPeriodLsb+:PeriodW] = inj_period_q;

    dbg_tag_view = '0;
    dbg_tag_view[TagW-1:0] = dbg_entry_i.tag;
    dbg_tag_view[DbgValidBit] = dbg_entry_i.tag_valid;
    dbg_tag_view[DbgLostBit] = dbg_entry_i.tag_lost;
    dbg_tag_view[DbgUncorrBit] = dbg_entry_i.uncorrectable;

    dbg_state_view = '0;
    dbg_state_view[1:0] = dbg_entry_i.state.state;
    dbg_state_view[DbgOwnerLsb+:AgentW] = dbg_entry_i.state.owner;
    dbg_state_view[DbgLostCountLsb+:LostCountW] = dbg_entry_i.lost_count;

    dbg_sharers_view = ApbDataW'(dbg_entry_i.state.sharers);

    failed_view = MaxAgents'(failed_i);

    // Only the implemented classes are selected, so no read passes the end of the array
    capture_evt = '0;
    count_view = '0;
    for (int unsigned c = 0; c < NumErrClasses; c++) begin
      if (capture_class == ClassW'(c)) begin
        capture_evt = capture_i[c];
      end
      if (count_class == ClassW'(c)) begin
        count_view = count_i[c];
      end
    end

    capture_view = '0;
    case (capture_field)
      2'd0: begin
        capture_view[SetW-1:0] = capture_evt.set;
        capture_view[CapWayLsb+:WayW] = capture_evt.way;
        capture_view[CapWordLsb+:2] = capture_evt.word;
        capture_view[CapSyndromeLsb+:8] = capture_evt.syndrome;
      end
      2'd1: begin
        capture_view[AgentW-1:0] = capture_evt.agent;
        capture_view[CapIdxLsb+:HomeIdxW] = capture_evt.idx;
      end
      2'd2: capture_view = capture_evt.addr[ApbDataW-1:0];
      default: capture_view = ApbDataW'(capture_evt.addr[ApbDataW+:CapAddrHiW]);
    endcase
  end

  // READ MUX AND ACCESS CHECK
  logic [ApbDataW-1:0] read_data;
  logic                mapped;
  logic                writable;

  always_comb begin
    read_data = '0;
    mapped    = 1'b1;
    writable  = 1'b0;
    if (count_region) begin
      read_data = count_view;
    end else if (capture_region) begin
      read_data = capture_view;
    end else begin
      case (offset)
        OffId: read_data = IdValue;
        OffHwCfg: read_data = hw_cfg_view;
        OffSnpTimeout: begin
          read_data = snoop_timeout_img;
          writable  = 1'b1;
        end
        OffScrubInterval: begin
          read_data = scrub_interval_img;
          writable  = 1'b1;
        end
        OffScrubStatus: read_data = ApbDataW'(scrub_set_i);
        OffScrubPasses: read_data = scrub_passes_i;
        OffErrStatus: begin
          read_data = ApbDataW'(status_i);
          writable  = 1'b1;
        end
        OffErrIrqEn: begin
          read_data = irq_enable_img;
          writable  = 1'b1;
        end
        OffErrOverflow: begin
          read_data = ApbDataW'(overflow_i);
          writable  = 1'b1;
        end
        OffCntClear: writable = 1'b1;
        OffFailedLo: read_data = failed_view[ApbDataW-1:0];
        OffFailedHi: read_data = failed_view[MaxAgents-1:ApbDataW];
        OffDbgCtrl: begin
          read_data = dbg_ctrl_img;
          read_data[DbgBusyBit] = dbg_busy_i;
          read_data[DbgDoneBit] = dbg_done_i;
          writable = 1'b1;
        end
        OffDbgTag: read_data = dbg_tag_view;
        OffDbgState: read_data = dbg_state_view;
        OffDbgSharers: read_data = dbg_sharers_view;
        OffInjCtrl: begin
          read_data = inj_ctrl_img;
          read_data[InjActiveBit] = inj_active_i;
          writable = 1'b1;
        end
        OffInjCount: read_data = inj_count_i;
        OffRcvCount: read_data = rcv_count_i;
        OffEvtLost: read_data = evt_lost_i;
        default: mapped = 1'b0;
      endcase
    end
  end

  // RESPONSE
  // PREADY rises one cycle after the reset is released. A setup phase seen during reset would
  // have registered reset data, so its access phase waits and samples the live registers.
  logic [ApbDataW-1:0] prdata_q;
  logic                pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  // Read data and the error flag are registered in the cycle before the access completes, so
  // the access phase presents flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (psel_i && !(penable_i && ready_q)) begin
      prdata_q  <= pwrite_i ? '0 : read_data;
      pslverr_q <= !mapped || (pwrite_i && !writable);
    end else if (access) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end
  end

  assign prdata_o  = prdata_q;
  assign pready_o  = ready_q;
  assign pslverr_o = pslverr_q;

  // WRITES
  logic write_ok;

  assign write_ok = write && mapped && writable;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      snoop_timeout_q  <= TimeoutW'(1024);
      scrub_interval_q <= '0;
      irq_enable_q     <= '0;
      dbg_set_q        <= '0;
      dbg_way_q        <= '0;
      inj_word_q       <= ECC_WORD_TAG;
      inj_double_q     <= 1'b0;
      inj_repeat_q     <= 1'b0;
      inj_arm_q        <= 1'b0;
      inj_period_q     <= '0;
    end else begin
      if (write_ok && (offset == OffSnpTimeout)) begin
        snoop_timeout_q <= (snoop_timeout_q & ~write_mask[TimeoutW-1:0]) | write_bits[TimeoutW-1:0];
      end
      if (write_ok && (offset == OffScrubInterval)) begin
        scrub_interval_q <= (scrub_interval_q & ~write_mask[IntervalW-1:0])
            | write_bits[IntervalW-1:0];
      end
      if (write_ok && (offset == OffErrIrqEn)) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[NumErrClasses-1:0])
            | write_bits[NumErrClasses-1:0];
      end

      // The selected entry must not change under an outstanding debug read
      if (write_ok && (offset == OffDbgCtrl) && !dbg_busy_i) begin
        dbg_set_q <= (dbg_set_q & ~write_mask[SetW-1:0]) | write_bits[SetW-1:0];
        dbg_way_q <= (dbg_way_q & ~write_mask[DbgWayLsb+:WayW]) | write_bits[DbgWayLsb+:WayW];
      end

      if (write_ok && (offset == OffInjCtrl)) begin
        inj_word_q <= ecc_word_e'((2'(inj_word_q) & ~write_mask[InjWordLsb+:2])
            | write_bits[InjWordLsb+:2]);
        inj_double_q <= pstrb_i[InjDoubleBit/8] ? pwdata_i[InjDoubleBit] : inj_double_q;
        inj_repeat_q <= pstrb_i[InjRepeatBit/8] ? pwdata_i[InjRepeatBit] : inj_repeat_q;
        inj_period_q <= (inj_period_q & ~write_mask[InjPeriodLsb+:PeriodW])
            | write_bits[InjPeriodLsb+:PeriodW];
      end
      if (write_ok && (offset == OffInjCtrl) && pstrb_i[InjArmBit/8]) begin
        inj_arm_q <= pwdata_i[InjArmBit];
      end else if (inj_disarm_i) begin
        inj_arm_q <= 1'b0;
      end
    end
  end

  // WRITE PULSES
  always_comb begin
    status_clear_o    = '0;
    overflow_clear_o  = '0;
    count_clear_o     = '0;
    inj_count_clear_o = 1'b0;
    pass_clear_o      = 1'b0;
    rcv_count_clear_o = 1'b0;
    evt_lost_clear_o  = 1'b0;
    dbg_start_o       = 1'b0;
    if (write_ok) begin
      case (offset)
        OffErrStatus:   status_clear_o = write_bits[NumErrClasses-1:0];
        OffErrOverflow: overflow_clear_o = write_bits[NumErrClasses-1:0];
        OffCntClear: begin
          count_clear_o     = write_bits[NumErrClasses-1:0];
          inj_count_clear_o = write_bits[ClearInjBit];
          pass_clear_o      = write_bits[ClearPassBit];
          rcv_count_clear_o = write_bits[ClearRcvBit];
          evt_lost_clear_o  = write_bits[ClearLostBit];
        end
        OffDbgCtrl:     dbg_start_o = write_bits[DbgStartBit] && !dbg_busy_i;
        default:        ;
      endcase
    end
  end

  assign snoop_timeout_o  = snoop_timeout_q;
  assign scrub_interval_o = scrub_interval_q;
  assign irq_enable_o     = irq_enable_q;
  assign dbg_set_o        = dbg_set_q;
  assign dbg_way_o        = dbg_way_q;
  assign inj_arm_o        = inj_arm_q;
  assign inj_word_o       = inj_word_q;
  assign inj_double_o     = inj_double_q;
  assign inj_repeat_o     = inj_repeat_q;
  assign inj_period_o     = inj_period_q;

  // FIELD WIDTH CHECKS
  if (SetW > DbgSetW || WayW > DbgWayW || TagW > DbgTagW || AgentW > DbgOwnerW
      || SharerW > DbgSharersW || HomeIdxW > CapIdxW || NumAgents > MaxAgents
      || NumErrClasses > 16) begin : g_field_overflow
    $error("wf_apb_regs: a build width does not fit its register field");
  end

  // ASSERTIONS
  `WF_ASSERT(ApbEnableNeedsSel_A, penable_i |-> psel_i)
  `WF_ASSERT(ApbSetupThenAccess_A, psel_i && !penable_i |=> psel_i && penable_i)
  `WF_ASSERT(ApbWaitHeld_A, psel_i && penable_i && !pready_o |=> psel_i && penable_i)
  `WF_ASSERT(ApbAccessAfterSetup_A, penable_i |-> $past(psel_i && !(penable_i && pready_o)))
  `WF_ASSERT(ApbAccessOneCycle_A, access |=> !penable_i)
  `WF_ASSERT(ApbStableInAccess_A, penable_i |-> $stable({paddr_i, pwrite_i, pwdata_i, pstrb_i}))
  `WF_ASSERT(ApbReadyStays_A, pready_o |=> pready_o)
  `WF_ASSERT_KNOWN(ApbSelKnown_A, psel_i)
  `WF_ASSERT_KNOWN(ApbControlKnown_A, psel_i ? {penable_i, pwrite_i, paddr_i} : '0)
  `WF_ASSERT(ApbErrorOnlyInAccess_A, pslverr_o |-> access)
  `WF_ASSERT_NEVER(FailedNotWritable_A, write_ok && (offset inside {OffFailedLo, OffFailedHi}))

endmodule
