// Flop FIFO for one request class, sized by the class credits.
`include "wf_assert.svh"

module wf_req_fifo
  import wf_pkg::*;
#(
    parameter  int unsigned Depth = 16,
    localparam int unsigned PtrW  = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CntW  = $clog2(Depth + 1)
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        push_i,
    input  req_flit_t   push_data_i,
    input  logic        pop_i,
    output logic        valid_o,
    output req_flit_t   head_o,
    output local_addr_t head_line_next_o,  // line of head_o in the next cycle
    output logic        full_o
);

  req_flit_t [Depth-1:0] mem_q;
  req_flit_t head_q;
  logic [PtrW-1:0] wr_ptr_q;
  logic [PtrW-1:0] rd_ptr_q;
  logic [CntW-1:0] count_q;
  logic [PtrW-1:0] next_ptr;
  logic head_load;
  logic head_from_push;
  req_flit_t head_new;

  function automatic logic [PtrW-1:0] ptr_inc(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  assign valid_o = count_q != '0;
  assign full_o = count_q == CntW'(Depth);
  assign head_o = head_q;

  // HEAD REGISTER
  // The head is kept in its own register so the admission logic sees a flop, not the read
  // mux. A push into an empty FIFO, or into one whose last entry leaves, loads it directly.
  assign next_ptr = ptr_inc(rd_ptr_q);
  assign head_from_push = (count_q == '0) || (count_q == CntW'(1) && pop_i);
  assign head_load = head_from_push ? push_i : pop_i;
  assign head_new = head_from_push ? push_data_i : mem_q[next_ptr];
  assign head_line_next_o = line_local(head_load ? head_new.addr : head_q.addr);

  // POINTERS
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wr_ptr_q <= '0;
      rd_ptr_q <= '0;
      count_q  <= '0;
    end else begin
      if (push_i) begin
        wr_ptr_q <= ptr_inc(wr_ptr_q);
      end
      if (pop_i) begin
        rd_ptr_q <= ptr_inc(rd_ptr_q);
      end
      if (push_i && !pop_i) begin
        count_q <= count_q + 1'b1;
      end else if (pop_i && !push_i) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // STORAGE
  always_ff @(posedge clk_i) begin
    if (push_i) begin
      mem_q[wr_ptr_q] <= push_data_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (head_load) begin
      head_q <= head_new;
    end
  end

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_overflow, push_i && full_o)
  `WF_ASSERT_NEVER(a_underflow, pop_i && !valid_o)
  `WF_ASSERT(a_count_range, count_q <= CntW'(Depth))
  `WF_ASSERT_IMPLIES(a_head_copy, valid_o, head_q == mem_q[rd_ptr_q])
  `WF_ASSERT(a_ptr_range, 32'(rd_ptr_q) < Depth && 32'(wr_ptr_q) < Depth)
  `WF_ASSERT(a_ptr_distance, PtrW'((32'(rd_ptr_q) + 32'(count_q)) % Depth) == wr_ptr_q)

  // ORDER CHECK
  // One entry at a time is followed from push to pop with the number of entries ahead of it.
  // It must still be stored and must leave with its own flit when none is ahead. Simulation
  // follows the next entry pushed while idle, and the proof lets the solver pick the entry.
`ifndef SYNTHESIS
  logic                 watch_pick;
  logic                 watch_q;
  logic      [CntW-1:0] watch_ahead_q;
  req_flit_t            watch_flit_q;
  logic      [PtrW-1:0] watch_ptr;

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
      watch_flit_q  <= '0;
    end else if (!watch_q) begin
      if (push_i && watch_pick) begin
        watch_q       <= 1'b1;
        watch_ahead_q <= count_q - CntW'(pop_i);
        watch_flit_q  <= push_data_i;
      end
    end else if (pop_i) begin
      if (watch_ahead_q == '0) begin
        watch_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  `WF_ASSERT_IMPLIES(a_watch_stored, watch_q,
                     watch_ahead_q < count_q && mem_q[watch_ptr] == watch_flit_q)
  `WF_ASSERT_IMPLIES(a_watch_in_order, watch_q && pop_i && watch_ahead_q == '0,
                     head_o == watch_flit_q)
`endif

endmodule
