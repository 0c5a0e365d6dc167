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
  `WF_ASSERT(a_head_copy, valid_o |-> head_q == mem_q[rd_ptr_q])

endmodule
