// Proof harness of the error path: two merging units, the lost-event counter and the error log,
// connected as in the RAS unit.
module wf_err_fv
  import wf_pkg::*;
(
    input logic                              clk_i,
    input logic                              rst_ni,
    input logic     [              1:0][2:0] src_valid_i,
    input err_evt_t [              1:0][2:0] src_err_i,
    input logic     [              2:0]      evt_valid_i,         // sources without a merge
    input err_evt_t [              2:0]      evt_i,
    input agent_mask_t                       agent_fail_i,
    input logic                              lost_clear_i,
    input logic     [NumErrClasses-1:0]      status_clear_i,
    input logic     [NumErrClasses-1:0]      overflow_clear_i,
    input logic     [NumErrClasses-1:0]      count_clear_i
);

  localparam int unsigned NumSources = 5;

  // RESET
  logic init_q = 1'b1;

  always_ff @(posedge clk_i) begin
    init_q <= 1'b0;
  end

  always_comb begin
    assume (rst_ni == !init_q);
  end

  // Every unit names a class that exists.
  always_comb begin
    for (int unsigned u = 0; u < 2; u++) begin
      for (int unsigned s = 0; s < 3; s++) begin
        assume (32'(src_err_i[u][s].cls) < NumErrClasses);
      end
    end
    for (int unsigned s = 0; s < 3; s++) begin
      assume (32'(evt_i[s].cls) < NumErrClasses);
    end
  end

  // MERGING UNITS
  logic     [1:0]                    merged_valid;
  err_evt_t [1:0]                    merged;
  logic     [1:0][NumErrClasses-1:0] merge_lost;

  for (genvar u = 0; u < 2; u++) begin : g_merge
    logic [2:0] ready;

    wf_err_merge #(
        .NumSrc(3)
    ) u_err_merge (
        .clk_i      (clk_i),
        .rst_ni     (rst_ni),
        .src_valid_i(src_valid_i[u]),
        .src_ready_o(ready),
        .src_err_i  (src_err_i[u]),
        .err_valid_o(merged_valid[u]),
        .err_o      (merged[u]),
        .lost_o     (merge_lost[u])
    );
  end

  // LOST EVENTS AND LOG
  logic [NumErrClasses-1:0] lost;
  logic [31:0] lost_count;
  logic [NumErrClasses-1:0] status;
  logic [NumErrClasses-1:0] overflow;
  err_evt_t [NumErrClasses-1:0] capture;
  logic [NumErrClasses-1:0][31:0] count;
  agent_mask_t failed_mask;

  wf_err_lost u_err_lost (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .snoop_lost_i(merge_lost[0]),
      .mem_lost_i  (merge_lost[1]),
      .clear_i     (lost_clear_i),
      .lost_o      (lost),
      .count_o     (lost_count)
  );

  wf_err_log #(
      .NumSources(NumSources)
  ) u_err_log (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .evt_valid_i         ({evt_valid_i[2], merged_valid[1], merged_valid[0], evt_valid_i[1:0]}),
      .evt_i               ({evt_i[2], merged[1], merged[0], evt_i[1:0]}),
      .agent_fail_i        (agent_fail_i),
      .timeout_fail_valid_i(evt_valid_i[2] && evt_i[2].cls == ERR_TIMEOUT),
      .timeout_fail_i      (evt_i[2].agent),
      .lost_i              (lost),
      .status_clear_i      (status_clear_i),
      .overflow_clear_i    (overflow_clear_i),
      .count_clear_i       (count_clear_i),
      .status_o            (status),
      .overflow_o          (overflow),
      .capture_o           (capture),
      .count_o             (count),
      .failed_mask_o       (failed_mask)
  );

endmodule
