// Proof harness of the recovery queue at its own depth.
module wf_rcv_queue_fv
  import wf_pkg::*;
(
    input logic        clk_i,
    input logic        rst_ni,
    input logic        post_valid_i,
    input local_addr_t post_addr_i,
    input logic        req_ready_i
);

  logic        req_valid;
  local_addr_t req_addr;

  wf_rcv_queue #(
      .Depth(4)
  ) u_rcv_queue (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .post_valid_i(post_valid_i),
      .post_addr_i (post_addr_i),
      .req_valid_o (req_valid),
      .req_addr_o  (req_addr),
      .req_ready_i (req_ready_i)
  );

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Ingress takes or drops only a line it is offered.
  always_comb begin
    if (rst_ni) begin
      assume (!(req_ready_i && !req_valid));
    end
  end

endmodule
