// Error capture, counters, injection and registers of the L2.
`include "wf_assert.svh"

module wf_l2_ras
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    // The reset also disables the assertions, which Verilator counts as a synchronous use
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input logic init_done_i,
    output logic fatal_o,
    input logic tag_err_valid_i,
    input l2_err_evt_t tag_err_i,
    input logic data_err_valid_i,
    input l2_err_evt_t data_err_i,
    input logic mshr_err_valid_i,
    input l2_err_evt_t mshr_err_i,
    input logic wb_err_valid_i,
    input l2_err_evt_t wb_err_i,
    input logic snp_err_valid_i,
    input l2_err_evt_t snp_err_i,
    output l2_inject_t inject_tag_o,
    input logic inject_tag_taken_i,
    output l2_inject_t inject_data_o,
    input logic inject_data_taken_i,
    output logic release_held_o,
    input logic apb_psel_i,
    input logic apb_penable_i,
    input logic apb_pwrite_i,
    input logic [ApbAddrW-1:0] apb_paddr_i,
    input logic [ApbDataW-1:0] apb_pwdata_i,
    input logic [ApbDataW/8-1:0] apb_pstrb_i,
    // verilator lint_off UNUSEDSIGNAL
    input logic [2:0] apb_pprot_i,  // every access is accepted
    // verilator lint_on UNUSEDSIGNAL
    output logic [ApbDataW-1:0] apb_prdata_o,
    output logic apb_pready_o,
    output logic apb_pslverr_o,
    output logic irq_o
);

  localparam int unsigned NumSources = 5;
  localparam int unsigned CountW = 32;
  localparam int unsigned BitPosW = $bits(l2_inject_t) - 2;

  // REGISTER OFFSETS
  localparam logic [ApbAddrW-1:0] OffId = 12'h000;
  localparam logic [ApbAddrW-1:0] OffHwCfg = 12'h004;
  localparam logic [ApbAddrW-1:0] OffFatal = 12'h010;
  localparam logic [ApbAddrW-1:0] OffRelease = 12'h014;
  localparam logic [ApbAddrW-1:0] OffErrStatus = 12'h020;
  localparam logic [ApbAddrW-1:0] OffErrIrqEn = 12'h024;
  localparam logic [ApbAddrW-1:0] OffErrOverflow = 12'h028;
  localparam logic [ApbAddrW-1:0] OffCntClear = 12'h02C;
  localparam logic [ApbAddrW-1:0] OffInjTag = 12'h040;
  localparam logic [ApbAddrW-1:0] OffInjData = 12'h044;
  localparam logic [ApbAddrW-1:0] OffErrCount = 12'h080;  // one word per class
  localparam logic [ApbAddrW-1:0] OffCapture = 12'h100;  // four words per class

  // FIELDS
  localparam logic [ApbDataW-1:0] IdValue = 32'h574C_0100;
  localparam int unsigned HwCfgMshrsLsb = 0;
  localparam int unsigned HwCfgWbLsb = 8;
  localparam int unsigned HwCfgWaysLsb = 16;
  localparam int unsigned HwCfgSetBitsLsb = 24;
  localparam int unsigned HwCfgLargeBit = 31;
  localparam int unsigned FatalStopBit = 31;
  localparam int unsigned ReleaseHeldBit = 0;
  localparam int unsigned InjTwoBit = 16;
  localparam int unsigned InjArmBit = 31;
  localparam int unsigned CapWayLsb = 12;
  localparam int unsigned CapWordLsb = 16;
  localparam int unsigned CapArrayLsb = 20;
  localparam int unsigned CapSyndromeLsb = 24;
  localparam int unsigned CapAddrHiW = LineW - ApbDataW;

  localparam int unsigned ClassW = 5;
  localparam int unsigned FieldW = 2;

  // DECODE
  logic [ApbAddrW-1:0] offset;
  logic count_region;
  logic capture_region;
  logic [ClassW-1:0] count_class;
  logic [ClassW-1:0] capture_class;
  logic [FieldW-1:0] capture_field;

  assign offset = {apb_paddr_i[ApbAddrW-1:2], 2'b00};
  assign count_region = (offset[ApbAddrW-1:7] == OffErrCount[ApbAddrW-1:7])
      && (offset[6:2] < ClassW'(NumL2ErrClasses));
  assign capture_region = (offset[ApbAddrW-1:8] == OffCapture[ApbAddrW-1:8])
      && (offset[7:4] < 4'(NumL2ErrClasses));
  assign count_class = offset[6:2];
  assign capture_class = ClassW'(offset[7:4]);
  assign capture_field = offset[3:2];

  logic ready_q;
  logic access;
  logic write;
  logic [ApbDataW-1:0] write_mask;
  logic [ApbDataW-1:0] write_bits;

  assign access = apb_psel_i && apb_penable_i && ready_q;
  assign write  = access && apb_pwrite_i;

  always_comb begin
    for (int unsigned b = 0; b < ApbDataW / 8; b++) begin
      write_mask[b*8+:8] = {8{apb_pstrb_i[b]}};
    end
  end

  assign write_bits = apb_pwdata_i & write_mask;

  // ERROR LOG
  logic [NumSources-1:0] evt_valid;
  l2_err_evt_t [NumSources-1:0] evt;
  logic [NumL2ErrClasses-1:0] status;
  logic [NumL2ErrClasses-1:0] overflow;
  l2_err_evt_t [NumL2ErrClasses-1:0] capture;
  logic [NumL2ErrClasses-1:0][CountW-1:0] count;
  logic [NumL2ErrClasses-1:0] fatal;
  logic [NumL2ErrClasses-1:0] status_clear;
  logic [NumL2ErrClasses-1:0] overflow_clear;
  logic [NumL2ErrClasses-1:0] count_clear;

  // Lower index wins the capture when one class arrives from two units in one cycle
  assign evt_valid = {
    snp_err_valid_i, wb_err_valid_i, mshr_err_valid_i, data_err_valid_i, tag_err_valid_i
  };
  assign evt = {snp_err_i, wb_err_i, mshr_err_i, data_err_i, tag_err_i};

  wf_l2_ras_log #(
      .NumSources(NumSources)
  ) u_log (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .evt_valid_i(evt_valid),
      .evt_i(evt),
      .status_clear_i(status_clear),
      .overflow_clear_i(overflow_clear),
      .count_clear_i(count_clear),
      .status_o(status),
      .overflow_o(overflow),
      .capture_o(capture),
      .count_o(count),
      .fatal_o(fatal)
  );

  assign fatal_o = fatal != '0;

  // CONFIGURATION STATE
  logic [NumL2ErrClasses-1:0] irq_enable_q;
  l2_inject_t inj_tag_q;
  l2_inject_t inj_data_q;

  // READ-BACK VIEWS
  logic [ApbDataW-1:0] hw_cfg_view;
  logic [ApbDataW-1:0] fatal_view;
  logic [ApbDataW-1:0] inj_tag_view;
  logic [ApbDataW-1:0] inj_data_view;
  // verilator lint_off UNUSEDSIGNAL
  l2_err_evt_t capture_evt;  // class is implied by the address
  // verilator lint_on UNUSEDSIGNAL
  logic [ApbDataW-1:0] capture_view;
  logic [ApbDataW-1:0] count_view;

  function automatic logic [ApbDataW-1:0] inject_view(l2_inject_t inj);
    logic [ApbDataW-1:0] view;
    view = '0;
    view[BitPosW-1:0] = inj.bit_pos;
    view[InjTwoBit] = inj.two_bit;
    view[InjArmBit] = inj.arm;
    return view;
  endfunction

  always_comb begin
    hw_cfg_view = '0;
    hw_cfg_view[HwCfgMshrsLsb+:8] = 8'(NumMshr);
    hw_cfg_view[HwCfgWbLsb+:8] = 8'(NumWb);
    hw_cfg_view[HwCfgWaysLsb+:8] = 8'(L2Ways);
    hw_cfg_view[HwCfgSetBitsLsb+:4] = 4'(L2SetW);
    hw_cfg_view[HwCfgLargeBit] = LargeBuild;

    fatal_view = ApbDataW'(fatal);
    fatal_view[FatalStopBit] = fatal_o;

    inj_tag_view = inject_view(inj_tag_q);
    inj_data_view = inject_view(inj_data_q);

    // Only the implemented classes are selected, so no read passes the end of the array
    capture_evt = '0;
    count_view = '0;
    for (int unsigned c = 0; c < NumL2ErrClasses; c++) begin
      if (capture_class == ClassW'(c)) begin
        capture_evt = capture[c];
      end
      if (count_class == ClassW'(c)) begin
        count_view = count[c];
      end
    end

    capture_view = '0;
    case (capture_field)
      2'd0: begin
        capture_view[L2SetW-1:0] = capture_evt.set;
        capture_view[CapWayLsb+:L2WayW] = capture_evt.way;
        capture_view[CapWordLsb+:3] = capture_evt.word;
        capture_view[CapArrayLsb+:2] = capture_evt.array;
        capture_view[CapSyndromeLsb+:8] = capture_evt.syndrome;
      end
      2'd1: capture_view = ApbDataW'(capture_evt.txn);
      2'd2: capture_view = capture_evt.addr[ApbDataW-1:0];
      default: capture_view = ApbDataW'(capture_evt.addr[ApbDataW+:CapAddrHiW]);
    endcase
  end

  // READ MUX AND ACCESS CHECK
  logic [ApbDataW-1:0] read_data;
  logic mapped;
  logic writable;

  always_comb begin
    read_data = '0;
    mapped = 1'b1;
    writable = 1'b0;
    if (count_region) begin
      read_data = count_view;
    end else if (capture_region) begin
      read_data = capture_view;
    end else begin
      case (offset)
        OffId: read_data = IdValue;
        OffHwCfg: read_data = hw_cfg_view;
        OffFatal: read_data = fatal_view;
        OffRelease: writable = 1'b1;
        OffErrStatus: begin
          read_data = ApbDataW'(status);
          writable  = 1'b1;
        end
        OffErrIrqEn: begin
          read_data = ApbDataW'(irq_enable_q);
          writable  = 1'b1;
        end
        OffErrOverflow: begin
          read_data = ApbDataW'(overflow);
          writable  = 1'b1;
        end
        OffCntClear: writable = 1'b1;
        OffInjTag: begin
          read_data = inj_tag_view;
          writable  = 1'b1;
        end
        OffInjData: begin
          read_data = inj_data_view;
          writable  = 1'b1;
        end
        default: mapped = 1'b0;
      endcase
    end
  end

  // RESPONSE
  // PREADY rises one cycle after the reset is released. A setup phase seen during reset would
  // have registered reset data, so its access phase waits and samples the live registers.
  logic [ApbDataW-1:0] prdata_q;
  logic pslverr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q <= 1'b0;
    end else begin
      ready_q <= 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end else if (apb_psel_i && !(apb_penable_i && ready_q)) begin
      prdata_q  <= apb_pwrite_i ? '0 : read_data;
      pslverr_q <= !mapped || (apb_pwrite_i && !writable);
    end else if (access) begin
      prdata_q  <= '0;
      pslverr_q <= 1'b0;
    end
  end

  assign apb_prdata_o  = prdata_q;
  assign apb_pready_o  = ready_q;
  assign apb_pslverr_o = pslverr_q;

  // WRITES
  logic write_ok;

  assign write_ok = write && mapped && writable;

  // A field takes a write only where its byte strobe is set. A write of ARM wins over the taken
  // pulse of the same cycle, so an injection armed again as the last one is taken stays armed.
  function automatic l2_inject_t inject_write(l2_inject_t inj, logic [ApbDataW-1:0] data,
                                              logic [ApbDataW-1:0] mask, logic taken);
    l2_inject_t next;
    next = inj;
    next.bit_pos = (inj.bit_pos & ~mask[BitPosW-1:0]) | (data[BitPosW-1:0] & mask[BitPosW-1:0]);
    next.two_bit = mask[InjTwoBit] ? data[InjTwoBit] : inj.two_bit;
    if (mask[InjArmBit]) begin
      next.arm = data[InjArmBit];
    end else if (taken) begin
      next.arm = 1'b0;
    end
    return next;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_enable_q <= '0;
      inj_tag_q <= '0;
      inj_data_q <= '0;
    end else begin
      if (write_ok && (offset == OffErrIrqEn)) begin
        irq_enable_q <= (irq_enable_q & ~write_mask[NumL2ErrClasses-1:0])
            | write_bits[NumL2ErrClasses-1:0];
      end
      inj_tag_q <= inject_write(
          inj_tag_q,
          apb_pwdata_i,
          (write_ok && (offset == OffInjTag)) ? write_mask : '0,
          inject_tag_taken_i
      );
      inj_data_q <= inject_write(
          inj_data_q,
          apb_pwdata_i,
          (write_ok && (offset == OffInjData)) ? write_mask : '0,
          inject_data_taken_i
      );
    end
  end

  // WRITE PULSES
  logic release_q;

  always_comb begin
    status_clear   = '0;
    overflow_clear = '0;
    count_clear    = '0;
    if (write_ok) begin
      case (offset)
        OffErrStatus:   status_clear = write_bits[NumL2ErrClasses-1:0];
        OffErrOverflow: overflow_clear = write_bits[NumL2ErrClasses-1:0];
        OffCntClear:    count_clear = write_bits[NumL2ErrClasses-1:0];
        default:        ;
      endcase
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      release_q <= 1'b0;
    end else begin
      release_q <= write_ok && (offset == OffRelease) && write_bits[ReleaseHeldBit];
    end
  end

  assign release_held_o = release_q;

  // INJECTION
  // The initialization sweep writes every tag row, so an injection armed early waits for its end.
  always_comb begin
    inject_tag_o = inj_tag_q;
    inject_tag_o.arm = inj_tag_q.arm && init_done_i;
    inject_data_o = inj_data_q;
    inject_data_o.arm = inj_data_q.arm && init_done_i;
  end

  // INTERRUPT
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= (status & irq_enable_q) != '0;
    end
  end

  assign irq_o = irq_q;

  // FIELD WIDTH CHECKS
  if (BitPosW > InjTwoBit || L2SetW > CapWayLsb || L2WayW > CapWordLsb - CapWayLsb
      || NumL2ErrClasses > 8) begin : g_field_overflow
    $error("wf_l2_ras: a width does not fit its register field");
  end

  // ASSERTIONS
  `WF_ASSERT(ApbEnableNeedsSel_A, apb_penable_i |-> apb_psel_i)
  `WF_ASSERT(ApbSetupThenAccess_A, apb_psel_i && !apb_penable_i |=> apb_psel_i && apb_penable_i)
  `WF_ASSERT(ApbWaitHeld_A,
             apb_psel_i && apb_penable_i && !apb_pready_o |=> apb_psel_i && apb_penable_i)
  `WF_ASSERT(ApbStableInAccess_A, apb_penable_i |-> $stable({apb_paddr_i, apb_pwrite_i,
                                                             apb_pwdata_i, apb_pstrb_i}))
  `WF_ASSERT(ApbReadyStays_A, apb_pready_o |=> apb_pready_o)
  `WF_ASSERT_KNOWN(ApbSelKnown_A, apb_psel_i)
  `WF_ASSERT_KNOWN(ApbControlKnown_A, apb_psel_i ? {apb_penable_i, apb_pwrite_i, apb_paddr_i} : '0)
  `WF_ASSERT(ApbErrorOnlyInAccess_A, apb_pslverr_o |-> access)
  `WF_ASSERT(FatalUntilReset_A, fatal_o |=> fatal_o)
  `WF_ASSERT(TagTakenWhenArmed_A, inject_tag_taken_i |-> inject_tag_o.arm || $past(inject_tag_o.arm
                                                                                      ))
  `WF_ASSERT(DataTakenWhenArmed_A, inject_data_taken_i |-> inject_data_o.arm || $past
                                   (inject_data_o.arm))

  // COVERAGE
  `WF_COVER(ArmMeetsTaken_C, inject_tag_taken_i && write_ok && (offset == OffInjTag))
  `WF_COVER(FatalTwoCauses_C, fatal[int'(L2ERR_TAG_UE)] && fatal[int'(L2ERR_WB_ERR)])
  `WF_COVER(IrqRaised_C, irq_o)

endmodule
