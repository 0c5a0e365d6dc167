// Error status, first-error capture, counters and fatal status of the L2.
`include "wf_assert.svh"

module wf_l2_ras_log
  import wf_l2_pkg::*;
#(
    parameter  int unsigned NumSources = 5,
    localparam int unsigned CountW     = 32
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [NumSources-1:0] evt_valid_i,
    input l2_err_evt_t [NumSources-1:0] evt_i,
    input logic [NumL2ErrClasses-1:0] status_clear_i,
    input logic [NumL2ErrClasses-1:0] overflow_clear_i,
    input logic [NumL2ErrClasses-1:0] count_clear_i,
    output logic [NumL2ErrClasses-1:0] status_o,
    output logic [NumL2ErrClasses-1:0] overflow_o,
    output l2_err_evt_t [NumL2ErrClasses-1:0] capture_o,
    output logic [NumL2ErrClasses-1:0][CountW-1:0] count_o,
    output logic [NumL2ErrClasses-1:0] fatal_o  // classes that stopped the L2
);

  localparam int unsigned SourceW = $clog2(NumSources + 1);

  logic [NumL2ErrClasses-1:0] status_q;
  logic [NumL2ErrClasses-1:0] overflow_q;
  l2_err_evt_t [NumL2ErrClasses-1:0] capture_q;
  logic [NumL2ErrClasses-1:0][CountW-1:0] count_q;
  logic [NumL2ErrClasses-1:0] fatal_q;
  logic [NumL2ErrClasses-1:0] class_hit;
  logic [NumL2ErrClasses-1:0] class_many;

  // PER CLASS
  // A software clear applies before the events of its own cycle, so an event that meets the
  // clear of its status bit is captured and one that meets a counter clear is counted.
  for (genvar c = 0; c < NumL2ErrClasses; c++) begin : g_class
    localparam logic IsFatal = (c == int'(L2ERR_TAG_UE)) || (c == int'(L2ERR_WB_ERR));

    logic [NumSources-1:0] hit;
    logic [SourceW-1:0] hits;
    logic status_kept;
    logic overflow_kept;
    logic [CountW-1:0] count_kept;
    logic [CountW:0] count_sum;
    l2_err_evt_t first_evt;

    always_comb begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        hit[s] = evt_valid_i[s] && (evt_i[s].cls == l2_err_class_e'(c));
      end
    end

    assign hits = SourceW'(unsigned'($countones(hit)));
    assign class_hit[c] = hit != '0;
    assign class_many[c] = hits > SourceW'(1);

    // Lowest source index wins the capture
    always_comb begin
      first_evt = '0;
      for (int s = NumSources - 1; s >= 0; s--) begin
        if (hit[s]) begin
          first_evt = evt_i[s];
        end
      end
    end

    assign status_kept = status_q[c] && !status_clear_i[c];
    assign overflow_kept = overflow_q[c] && !overflow_clear_i[c];
    assign count_kept = count_clear_i[c] ? '0 : count_q[c];
    assign count_sum = {1'b0, count_kept} + (CountW + 1)'(hits);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[c]   <= 1'b0;
        overflow_q[c] <= 1'b0;
        capture_q[c]  <= '0;
        count_q[c]    <= '0;
        fatal_q[c]    <= 1'b0;
      end else begin
        status_q[c]   <= status_kept || class_hit[c];
        overflow_q[c] <= overflow_kept || (class_hit[c] && status_kept) || class_many[c];
        if (class_hit[c] && !status_kept) begin
          capture_q[c] <= first_evt;
        end
        count_q[c] <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
        fatal_q[c] <= fatal_q[c] || (IsFatal && class_hit[c]);
      end
    end
  end

  assign status_o   = status_q;
  assign overflow_o = overflow_q;
  assign capture_o  = capture_q;
  assign count_o    = count_q;
  assign fatal_o    = fatal_q;

  // ASSERTIONS
  for (genvar s = 0; s < NumSources; s++) begin : g_source_check
    `WF_ASSERT_KNOWN(EvtValidKnown_A, evt_valid_i[s])
    `WF_ASSERT_IMPLIES(EvtClassLegal_A, evt_valid_i[s], 32'(evt_i[s].cls) < NumL2ErrClasses)
  end

`ifndef FORMAL
  `WF_ASSERT(FatalSticky_A, &(fatal_q | ~$past(fatal_q)))
  `WF_ASSERT(StatusOnEvent_A, |class_hit |=> &(status_q | ~$past(class_hit)))
`endif

  // COVERAGE
  `WF_COVER(TwoSourcesOneClass_C, class_many != '0)
  `WF_COVER(EventMeetsClear_C, (class_hit & status_clear_i & status_q) != '0)
  `WF_COVER(TwoClassesOneCycle_C, !$onehot0(class_hit))

endmodule
