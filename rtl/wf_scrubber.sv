// Scrub timer that asks for one OP_SCRUB per interval, walking the sets in order.
`include "wf_assert.svh"

module wf_scrubber
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
  localparam int unsigned IntervalW = 32,
  localparam int unsigned CountW    = 32
) (
  input  logic                 clk_i,
  input  logic                 rst_ni,
  input  logic                 init_done_i,
  input  logic [IntervalW-1:0] interval_i,    // 0 stops the scrubber
  input  logic                 take_i,        // scrub op loaded onto the maintenance port
  input  logic                 pass_clear_i,
  output logic                 req_o,
  output set_t                 set_o,
  output logic [   CountW-1:0] passes_o
);

  logic                 enabled;
  logic                 tick;
  logic [IntervalW-1:0] remaining_q;
  logic                 pending_q;
  set_t                 set_q;
  logic [   CountW-1:0] passes_q;
  logic                 pass_done;

  assign enabled   = init_done_i && (interval_i != '0);
  assign tick      = enabled && (remaining_q == '0);
  assign pass_done = take_i && (set_q == set_t'(SfSets - 1));

  // TIMER
  // The first op is asked for as soon as the interval becomes non-zero, then one every interval.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      remaining_q <= '0;
    end else if (!enabled) begin
      remaining_q <= '0;
    end else if (tick) begin
      remaining_q <= interval_i - IntervalW'(1'b1);
    end else begin
      remaining_q <= remaining_q - IntervalW'(1'b1);
    end
  end

  // A tick that finds the previous op still waiting is absorbed into it
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else if (!enabled) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= tick || (pending_q && !take_i);
    end
  end

  // SET WALK
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      set_q    <= '0;
      passes_q <= '0;
    end else begin
      if (take_i) begin
        set_q <= set_q + set_t'(1'b1);
      end
      if (pass_clear_i) begin
        passes_q <= CountW'(pass_done);
      end else if (pass_done && (passes_q != '1)) begin
        passes_q <= passes_q + CountW'(1'b1);
      end
    end
  end

  assign req_o    = pending_q;
  assign set_o    = set_q;
  assign passes_o = passes_q;

  // ASSERTIONS
  if ((1 << SetW) != SfSets) begin : g_sets_pow2
    $error("wf_scrubber: SfSets must be a power of two");
  end

  `WF_ASSERT(TakeOnlyPending_A, take_i |-> pending_q)
  `WF_ASSERT(NoReqBeforeInit_A, req_o |-> init_done_i)
  `WF_ASSERT(PassKeptOnClear_A, pass_clear_i |=> passes_o == CountW'($past(pass_done)))

endmodule
