// Error status, first-error capture, event counters and the failed-agent mask.
`include "wf_assert.svh"

module wf_err_log
  import wf_pkg::*;
#(
  parameter  int unsigned NumSources = 5,
  localparam int unsigned CountW     = 32
) (
  input logic clk_i,
  input logic rst_ni,

  // EVENTS
  input logic     [   NumSources-1:0] evt_valid_i,
  input err_evt_t [   NumSources-1:0] evt_i,
  input agent_mask_t                  agent_fail_i,          // declared by a snoop timeout
  input logic                         timeout_fail_valid_i,
  input agent_t                       timeout_fail_i,
  input logic     [NumErrClasses-1:0] lost_i,                // classes lost before capture

  // SOFTWARE CLEARS
  input logic [NumErrClasses-1:0] status_clear_i,
  input logic [NumErrClasses-1:0] overflow_clear_i,
  input logic [NumErrClasses-1:0] count_clear_i,

  // STATE
  output logic        [NumErrClasses-1:0]             status_o,
  output logic        [NumErrClasses-1:0]             overflow_o,
  output err_evt_t    [NumErrClasses-1:0]             capture_o,
  output logic        [NumErrClasses-1:0][CountW-1:0] count_o,
  output agent_mask_t                                 failed_mask_o
);

  localparam int unsigned SourceW = $clog2(NumSources + 1);

  logic        [NumErrClasses-1:0]             status_q;
  logic        [NumErrClasses-1:0]             overflow_q;
  err_evt_t    [NumErrClasses-1:0]             capture_q;
  logic        [NumErrClasses-1:0][CountW-1:0] count_q;
  agent_mask_t                                 failed_q;

  logic        [NumErrClasses-1:0]             class_hit;

  // DELAYED CLEARS
  // The clears come straight from the APB address decode, so they are registered and applied a
  // cycle late to keep that decode off the counter adders. Until then the outputs show the value
  // the clear left, built from the events of the clear cycle, so software sees no difference.
  logic        [NumErrClasses-1:0]             status_clear_q;
  logic        [NumErrClasses-1:0]             overflow_clear_q;
  logic        [NumErrClasses-1:0]             count_clear_q;
  logic        [NumErrClasses-1:0]             status_now;
  logic        [NumErrClasses-1:0]             overflow_now;
  logic        [NumErrClasses-1:0][CountW-1:0] count_now;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_clear_q   <= '0;
      overflow_clear_q <= '0;
      count_clear_q    <= '0;
    end else begin
      status_clear_q   <= status_clear_i;
      overflow_clear_q <= overflow_clear_i;
      count_clear_q    <= count_clear_i;
    end
  end

  // PER CLASS
  for (genvar c = 0; c < NumErrClasses; c++) begin : g_class
    logic     [NumSources-1:0] hit;
    logic     [   SourceW-1:0] hits;
    logic                      any_hit;
    logic                      many_hits;
    logic                      overflow_evt;
    err_evt_t                  first_evt;
    logic     [      CountW:0] count_sum;
    logic     [   SourceW-1:0] hits_q;  // events of the last cycle
    logic                      any_hit_q;
    logic                      overflow_evt_q;

    always_comb begin
      for (int unsigned s = 0; s < NumSources; s++) begin
        hit[s] = evt_valid_i[s] && (evt_i[s].cls == err_class_e'(c));
      end
    end

    assign hits         = SourceW'(unsigned'($countones(hit)));
    assign any_hit      = |hit;
    assign class_hit[c] = any_hit;
    assign many_hits    = hits > SourceW'(1'b1);
    assign overflow_evt = (any_hit && status_now[c]) || many_hits || lost_i[c];

    // Lowest source index wins the capture
    always_comb begin
      first_evt = '0;
      for (int s = NumSources - 1; s >= 0; s--) begin
        if (hit[s]) begin
          first_evt = evt_i[s];
        end
      end
    end

    // Value after a pending clear
    assign status_now[c]   = status_clear_q[c] ? any_hit_q : status_q[c];
    assign overflow_now[c] = overflow_clear_q[c] ? overflow_evt_q : overflow_q[c];
    assign count_now[c]    = count_clear_q[c] ? CountW'(hits_q) : count_q[c];

    assign count_sum       = {1'b0, count_now[c]} + (CountW + 1)'(hits);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        status_q[c]    <= 1'b0;
        overflow_q[c]  <= 1'b0;
        capture_q[c]   <= '0;
        count_q[c]     <= '0;
        hits_q         <= '0;
        any_hit_q      <= 1'b0;
        overflow_evt_q <= 1'b0;
      end else begin
        status_q[c]   <= status_now[c] || any_hit;
        overflow_q[c] <= overflow_now[c] || overflow_evt;
        if (any_hit && !status_now[c]) begin
          capture_q[c] <= first_evt;
        end
        count_q[c]     <= count_sum[CountW] ? '1 : count_sum[CountW-1:0];
        hits_q         <= hits;
        any_hit_q      <= any_hit;
        overflow_evt_q <= overflow_evt;
      end
    end

    // Generate-local signals are kept out of the properties, which Verilator binds to the wrong
    // generate instance.
`ifndef FORMAL
    `WF_ASSERT(StatusOnEvent_A, class_hit[c] |=> status_now[c])
    `WF_ASSERT(CountMonotonic_A, !count_clear_i[c] |=> count_now[c] >= $past(count_now[c]))
`endif
  end

  // FAILED AGENTS
  agent_mask_t failed_set;

  always_comb begin
    failed_set = agent_fail_i;
    if (timeout_fail_valid_i) begin
      failed_set[timeout_fail_i] = 1'b1;
    end
  end

  // Only a reset clears the mask
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      failed_q <= '0;
    end else begin
      failed_q <= failed_q | failed_set;
    end
  end

  assign status_o      = status_now;
  assign overflow_o    = overflow_now;
  assign capture_o     = capture_q;
  assign count_o       = count_now;
  assign failed_mask_o = failed_q;

  // ASSERTIONS
  for (genvar s = 0; s < NumSources; s++) begin : g_source_check
    `WF_ASSERT_IMPLIES(EvtClassLegal_A, evt_valid_i[s], 32'(evt_i[s].cls) < NumErrClasses)
    `WF_ASSERT_KNOWN(EvtValidKnown_A, evt_valid_i[s])
  end
`ifndef FORMAL
  `WF_ASSERT(FailedSetSticky_A, failed_set != '0 |=> &(failed_q | ~$past(failed_set)))
  `WF_ASSERT(FailedNeverCleared_A, &(failed_q | ~$past(failed_q)))
`endif

  // EVENT ACCOUNTING
  // Every event is counted in its class, and every event whose details the capture cannot keep
  // sets the overflow flag, whatever the clears do around it. A clear takes the count to the
  // events of its own cycle.
`ifndef SYNTHESIS
  logic [NumErrClasses-1:0][CountW-1:0] count_expect_q;
  logic [NumErrClasses-1:0]             uncaptured_q;
  logic [NumErrClasses-1:0]             arrived_q;

  for (genvar c = 0; c < NumErrClasses; c++) begin : g_class_check
    logic [SourceW-1:0] arrivals;
    logic [   CountW:0] expect_sum;

    always_comb begin
      arrivals = '0;
      for (int unsigned s = 0; s < NumSources; s++) begin
        arrivals = arrivals + SourceW'(evt_valid_i[s] && evt_i[s].cls == err_class_e'(c));
      end
    end

    assign expect_sum = {1'b0, count_clear_i[c] ? CountW'(0) : count_o[c]} +
        (CountW + 1)'(arrivals);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        count_expect_q[c] <= '0;
        uncaptured_q[c]   <= 1'b0;
        arrived_q[c]      <= 1'b0;
      end else begin
        count_expect_q[c] <= expect_sum[CountW] ? '1 : expect_sum[CountW-1:0];
        uncaptured_q[c]   <= lost_i[c] || arrivals > SourceW'(1) || (arrivals != '0 && status_o[c]);
        arrived_q[c]      <= arrivals != '0;
      end
    end

    `WF_ASSERT(CountExact_A, count_o[c] == count_expect_q[c])
    `WF_ASSERT_IMPLIES(OverflowOnLoss_A, uncaptured_q[c], overflow_o[c])
    `WF_ASSERT_IMPLIES(StatusOnArrival_A, arrived_q[c], status_o[c])
  end
`endif

endmodule
