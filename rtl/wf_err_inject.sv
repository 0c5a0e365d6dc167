// Error injection requests to the filter pipeline, once or repeated, and their count.
`include "wf_assert.svh"

module wf_err_inject
  import wf_pkg::*;
#(
  localparam int unsigned PeriodW = 16,
  localparam int unsigned CountW  = 32
) (
  input logic clk_i,
  input logic rst_ni,
  input logic init_done_i,

  // CONTROL
  input logic arm_i,
  input ecc_word_e word_i,
  input logic double_i,
  input logic repeat_i,  // inject again after every period_i filter writes
  input logic [PeriodW-1:0] period_i,
  input logic count_clear_i,
  output logic disarm_o,  // single injection applied, clear the arm bit

  // PIPELINE
  output logic      inj_valid_o,
  output ecc_word_e inj_word_o,
  output logic      inj_double_o,
  input  logic      inj_done_i,
  input  logic      sf_write_i,

  output logic [CountW-1:0] count_o
);

  logic                    valid_q;
  ecc_word_e               word_q;
  logic                    double_q;
  logic                    spacing_q;  // counting writes before the next request
  logic      [PeriodW-1:0] written_q;
  logic      [  PeriodW:0] written;
  logic                    spaced;
  logic      [ CountW-1:0] count_q;
  logic                    applied;
  logic                    launch;

  // The write of this cycle counts, because a request raised now can only take a later one
  assign written = {1'b0, written_q} + (PeriodW + 1)'(sf_write_i);
  assign spaced  = !spacing_q || (written >= {1'b0, period_i});
  assign applied = valid_q && inj_done_i;
  assign launch  = arm_i && init_done_i && !valid_q && spaced;

  // REQUEST
  // Clearing the arm bit withdraws a request that has not been applied yet.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= 1'b0;
      word_q   <= ECC_WORD_TAG;
      double_q <= 1'b0;
    end else begin
      if (!arm_i || applied) begin
        valid_q <= 1'b0;
      end else if (launch) begin
        valid_q <= 1'b1;
      end
      if (launch) begin
        word_q   <= word_i;
        double_q <= double_i;
      end
    end
  end

  // REPEAT SPACING
  // inj_done_i follows the injected write by one cycle, so that write is counted here as the
  // first of the period together with a write in the current cycle.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      spacing_q <= 1'b0;
      written_q <= '0;
    end else if (!arm_i) begin
      spacing_q <= 1'b0;
      written_q <= '0;
    end else if (applied) begin
      spacing_q <= repeat_i;
      written_q <= PeriodW'(1'b1) + PeriodW'(sf_write_i);
    end else if (launch) begin
      spacing_q <= 1'b0;
      written_q <= '0;
    end else if (spacing_q && sf_write_i && (written_q != '1)) begin
      written_q <= written_q + PeriodW'(1'b1);
    end
  end

  // COUNT
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (count_clear_i) begin
      count_q <= CountW'(inj_done_i);
    end else if (inj_done_i && (count_q != '1)) begin
      count_q <= count_q + CountW'(1'b1);
    end
  end

  assign disarm_o     = applied && !repeat_i;
  assign inj_valid_o  = valid_q;
  assign inj_word_o   = word_q;
  assign inj_double_o = double_q;
  assign count_o      = count_q;

  // ASSERTIONS
  `WF_ASSERT(InjHeld_A, inj_valid_o && $past(inj_valid_o) |-> $stable({inj_word_o, inj_double_o}))
  `WF_ASSERT(InjNotBeforeInit_A, inj_valid_o |-> init_done_i)
  `WF_ASSERT(InjDoneAfterWrite_A, inj_done_i |-> $past(sf_write_i))
  `WF_ASSERT_NEVER(RequestWhileSpacing_A, valid_q && spacing_q)
  `WF_ASSERT_KNOWN(InjDoneKnown_A, inj_done_i)
  `WF_ASSERT_KNOWN(WriteKnown_A, sf_write_i)

endmodule
