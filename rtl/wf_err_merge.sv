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

endmodule
