// Merges error events from several sources onto one registered event port.
`include "wf_assert.svh"

module wf_err_merge
  import wf_pkg::*;
#(
    parameter  int unsigned NumSrc = 2,
    localparam int unsigned SrcW   = (NumSrc > 1) ? $clog2(NumSrc) : 1
) (
    input  logic                  clk_i,
    input  logic                  rst_ni,
    input  logic     [NumSrc-1:0] src_valid_i,
    output logic     [NumSrc-1:0] src_ready_o,
    input  err_evt_t [NumSrc-1:0] src_err_i,
    output logic                  err_valid_o,
    output err_evt_t              err_o,
    output logic     [NumErrClasses-1:0] lost_o  // classes of the events lost this cycle
);

  logic     [NumSrc-1:0] hold_valid_q;
  err_evt_t [NumSrc-1:0] hold_q;
  logic     [  SrcW-1:0] last_q;
  logic     [NumSrc-1:0] take;
  logic     [  SrcW-1:0] take_idx;
  logic                  take_any;
  err_evt_t              take_err;
  logic                  err_valid_q;
  err_evt_t              err_q;

  // ROUND ROBIN
  always_comb begin
    take = '0;
    take_idx = '0;
    take_any = 1'b0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (!take_any && hold_valid_q[s] && (SrcW'(s) > last_q)) begin
        take_any = 1'b1;
        take_idx = SrcW'(s);
      end
    end
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (!take_any && hold_valid_q[s]) begin
        take_any = 1'b1;
        take_idx = SrcW'(s);
      end
    end
    if (take_any) begin
      take[take_idx] = 1'b1;
    end
  end

  always_comb begin
    take_err = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (take[s]) begin
        take_err = hold_q[s];
      end
    end
  end

  assign src_ready_o = ~hold_valid_q | take;

  // HOLDING REGISTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_valid_q <= '0;
      last_q <= '0;
      err_valid_q <= 1'b0;
      err_q <= '0;
    end else begin
      for (int unsigned s = 0; s < NumSrc; s++) begin
        if (src_valid_i[s] && src_ready_o[s]) begin
          hold_valid_q[s] <= 1'b1;
        end else if (take[s]) begin
          hold_valid_q[s] <= 1'b0;
        end
      end
      err_valid_q <= take_any;
      if (take_any) begin
        err_q  <= take_err;
        last_q <= take_idx;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (src_valid_i[s] && src_ready_o[s]) begin
        hold_q[s] <= src_err_i[s];
      end
    end
  end

  assign err_valid_o = err_valid_q;
  assign err_o = err_q;

  // LOST EVENTS
  always_comb begin
    lost_o = '0;
    for (int unsigned s = 0; s < NumSrc; s++) begin
      if (src_valid_i[s] && !src_ready_o[s]) begin
        lost_o[src_err_i[s].cls] = 1'b1;
      end
    end
  end

  // ASSERTIONS
  `WF_ASSERT_KNOWN(SrcValidKnown_A, src_valid_i)
  `WF_COVER(EventLost_C, |(src_valid_i & ~src_ready_o))
  for (genvar s = 0; s < NumSrc; s++) begin : g_lost_check
    `WF_ASSERT_IMPLIES(LostFlagged_A, src_valid_i[s] && !src_ready_o[s], lost_o[src_err_i[s].cls])
  end

  // EVENT CHECK
  // One held event at a time is followed until it leaves on err_o. It must stay in its holding
  // register, be taken within one round of the sources and leave once with its own contents.
  // Simulation follows the lowest source accepted while idle, and the proof lets the solver pick
  // the source and the event.
`ifndef SYNTHESIS
  localparam int unsigned WaitW = $clog2(NumSrc + 1);

  logic                 watch_pick;
  logic     [ SrcW-1:0] watch_sel;
  logic                 watch_q;
  logic                 watch_out_q;
  logic     [ SrcW-1:0] watch_src_q;
  logic     [WaitW-1:0] watch_wait_q;
  err_evt_t             watch_err_q;

`ifdef FORMAL
  // The free choice passes a register, so that every read of it sees one value.
  (* anyseq *) logic watch_choice;
  (* anyseq *) logic [SrcW-1:0] watch_choice_src;
  logic watch_choice_q;
  logic [SrcW-1:0] watch_choice_src_q;

  always_ff @(posedge clk_i) begin
    watch_choice_q     <= watch_choice;
    watch_choice_src_q <= watch_choice_src;
  end

  assign watch_pick = watch_choice_q;
  assign watch_sel  = watch_choice_src_q;
`else
  assign watch_pick = 1'b1;
  always_comb begin
    watch_sel = '0;
    for (int s = NumSrc - 1; s >= 0; s--) begin
      if (src_valid_i[s] && src_ready_o[s]) begin
        watch_sel = SrcW'(s);
      end
    end
  end
`endif

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q      <= 1'b0;
      watch_out_q  <= 1'b0;
      watch_src_q  <= '0;
      watch_wait_q <= '0;
      watch_err_q  <= '0;
    end else if (!watch_q) begin
      watch_out_q <= 1'b0;
      if (watch_pick && 32'(watch_sel) < NumSrc && src_valid_i[watch_sel] &&
          src_ready_o[watch_sel]) begin
        watch_q      <= 1'b1;
        watch_src_q  <= watch_sel;
        watch_wait_q <= '0;
        watch_err_q  <= src_err_i[watch_sel];
      end
    end else if (watch_out_q) begin
      watch_q     <= 1'b0;
      watch_out_q <= 1'b0;
    end else if (take[watch_src_q]) begin
      watch_out_q <= 1'b1;
    end else begin
      watch_wait_q <= watch_wait_q + 1'b1;
    end
  end

  `WF_ASSERT_IMPLIES(EventHeld_A, watch_q && !watch_out_q,
                     hold_valid_q[watch_src_q] && hold_q[watch_src_q] == watch_err_q)
  `WF_ASSERT_IMPLIES(EventTakenInRound_A, watch_q && !watch_out_q, 32'(watch_wait_q) < NumSrc)
  `WF_ASSERT_IMPLIES(EventOut_A, watch_q && watch_out_q, err_valid_o && err_o == watch_err_q)
`endif

endmodule
