// Register FIFO with valid/ready on both sides.
`include "wf_assert.svh"

module wf_fifo #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input  logic             clk_i,
    input  logic             rst_ni,
    input  logic             in_valid_i,
    output logic             in_ready_o,
    input  logic [Width-1:0] in_data_i,
    output logic             out_valid_o,
    input  logic             out_ready_i,
    output logic [Width-1:0] out_data_o
);

  logic [Depth-1:0][Width-1:0] mem_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CountW-1:0] count_q;
  logic push;
  logic pop;

  assign in_ready_o = (count_q != CountW'(Depth));
  assign out_valid_o = (count_q != '0);
  assign out_data_o = mem_q[rd_ptr_q];
  assign push = in_valid_i && in_ready_o;
  assign pop = out_valid_o && out_ready_i;

  function automatic logic [PtrW-1:0] ptr_next(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + PtrW'(1'b1);
  endfunction

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push) begin
        wr_ptr_q <= ptr_next(wr_ptr_q);
      end
      if (pop) begin
        rd_ptr_q <= ptr_next(rd_ptr_q);
      end
      if (push != pop) begin
        count_q <= push ? count_q + CountW'(1'b1) : count_q - CountW'(1'b1);
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push) begin
      mem_q[wr_ptr_q] <= in_data_i;
    end
  end

  // ASSERTIONS
`ifndef FORMAL
  `WF_ASSERT(InStable_A, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
`endif
  `WF_ASSERT(CountRange_A, count_q <= CountW'(Depth))
  `WF_ASSERT(PtrRange_A, 32'(rd_ptr_q) < Depth && 32'(wr_ptr_q) < Depth)
  `WF_ASSERT(PtrDistance_A, PtrW'((32'(rd_ptr_q) + 32'(count_q)) % Depth) == wr_ptr_q)

  // ORDER CHECK
  // One entry at a time is followed from push to pop with the number of entries ahead of it.
  // It must still be stored and must leave with its own data when none is ahead. Simulation
  // follows the next entry pushed while idle, and the proof lets the solver pick the entry.
`ifndef SYNTHESIS
  logic              watch_pick;
  logic              watch_q;
  logic [CountW-1:0] watch_ahead_q;
  logic [ Width-1:0] watch_data_q;
  logic [  PtrW-1:0] watch_ptr;

`ifdef FORMAL
  // The free choice passes a register, so that every read of it sees one value.
  (* anyseq *) logic watch_choice;
  logic watch_choice_q;

  always_ff @(posedge clk_i) begin
    watch_choice_q <= watch_choice;
  end

  assign watch_pick = watch_choice_q;
`else
  assign watch_pick = 1'b1;
`endif

  assign watch_ptr = PtrW'((32'(rd_ptr_q) + 32'(watch_ahead_q)) % Depth);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q       <= 1'b0;
      watch_ahead_q <= '0;
      watch_data_q  <= '0;
    end else if (!watch_q) begin
      if (push && watch_pick) begin
        watch_q       <= 1'b1;
        watch_ahead_q <= count_q - CountW'(pop);
        watch_data_q  <= in_data_i;
      end
    end else if (pop) begin
      if (watch_ahead_q == '0) begin
        watch_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - CountW'(1'b1);
      end
    end
  end

  `WF_ASSERT_IMPLIES(WatchStored_A, watch_q,
                     watch_ahead_q < count_q && mem_q[watch_ptr] == watch_data_q)
  `WF_ASSERT_IMPLIES(WatchInOrder_A, watch_q && pop && watch_ahead_q == '0,
                     out_data_o == watch_data_q)
`endif
  `WF_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `WF_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)

endmodule
