// Proof harness of the credit counter with a far side that owns every credit at reset.
module wf_credit_fv (
    input logic       clk_i,
    input logic       rst_ni,
    input logic [1:0] inc_i,
    input logic [1:0] dec_i
);

  localparam int unsigned Widths[2] = '{3, 2};
  localparam int unsigned MaxCounts[2] = '{5, 3};

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // One counter below the top of its width and one at the top, which the slice uses.
  for (genvar i = 0; i < 2; i++) begin : g_counter
    localparam int unsigned Width = Widths[i];
    localparam int unsigned MaxCount = MaxCounts[i];

    logic avail;
    logic [Width-1:0] far_q;

    wf_credit_counter #(
        .Width   (Width),
        .MaxCount(MaxCount)
    ) u_credit (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .inc_i  (inc_i[i]),
        .dec_i  (dec_i[i]),
        .avail_o(avail)
    );

    // FAR SIDE
    // The far side returns only credits it holds and gets one back with every flit. It takes
    // the flit at once, which allows every return that a slower far side allows.
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        far_q <= Width'(MaxCount);
      end else begin
        far_q <= far_q - Width'(inc_i[i]) + Width'(dec_i[i]);
      end
    end

    always_comb begin
      if (rst_ni) begin
        assume (!(inc_i[i] && far_q == '0));
        assume (!(dec_i[i] && !avail));
      end
    end

    // CONSERVATION
    // Every credit is held by exactly one side, so none is lost or made up.
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        a_credit_held : assert (avail == (far_q != Width'(MaxCount)));
        a_credit_sum : assert (u_credit.count_q + far_q == Width'(MaxCount));
      end
    end
  end

endmodule
