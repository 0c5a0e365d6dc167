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
  `WF_ASSERT(InStable_A, in_valid_i && !in_ready_o |=> in_valid_i && $stable(in_data_i))
  `WF_ASSERT(CountRange_A, count_q <= CountW'(Depth))
  `WF_ASSERT_KNOWN(InValidKnown_A, in_valid_i)
  `WF_ASSERT_KNOWN(OutReadyKnown_A, out_ready_i)

endmodule
