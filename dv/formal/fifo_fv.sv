// Proof harness of the register FIFO and the request-class FIFO at three depths each.
module wf_fifo_fv
  import wf_pkg::*;
(
    input logic                 clk_i,
    input logic                 rst_ni,
    input logic      [2:0]      in_valid_i,
    input logic      [2:0][2:0] in_data_i,
    input logic      [2:0]      out_ready_i,
    input logic      [2:0]      push_i,
    input req_flit_t [2:0]      push_data_i,
    input logic      [2:0]      pop_i
);

  localparam int unsigned Depths[3] = '{1, 3, 8};

  // RESET
  // The first cycle is in reset and every later one is out of it.
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  for (genvar i = 0; i < 3; i++) begin : g_depth
    logic      [2:0] out_data;
    logic            in_ready;
    logic            out_valid;
    logic            valid;
    logic            full;
    req_flit_t       head;

    wf_fifo #(
        .Width(3),
        .Depth(Depths[i])
    ) u_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .in_valid_i (in_valid_i[i]),
        .in_ready_o (in_ready),
        .in_data_i  (in_data_i[i]),
        .out_valid_o(out_valid),
        .out_ready_i(out_ready_i[i]),
        .out_data_o (out_data)
    );

    // The class FIFO is pushed only with room and popped only with an entry, as ingress does.
    wf_req_fifo #(
        .Depth(Depths[i])
    ) u_req_fifo (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .push_i     (push_i[i]),
        .push_data_i(push_data_i[i]),
        .pop_i      (pop_i[i]),
        .valid_o    (valid),
        .head_o     (head),
        .full_o     (full)
    );

    always_comb begin
      if (rst_ni) begin
        assume (!(push_i[i] && full));
        assume (!(pop_i[i] && !valid));
      end
    end
  end

endmodule
