// Home-tag epochs of the trackers and completion-wait entries.
`include "wf_assert.svh"

module wf_trk_epochs
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                                   clk_i,
    input  logic                                   rst_ni,
    input  trk_mask_t                              alloc_hit_i,
    input  trk_mask_t                              binv_alloc_i,
    input  logic      [           1:0]             cw_alloc_i,
    input  logic      [           1:0][   CwW-1:0] cw_alloc_idx_i,
    input  logic      [NumHomeIdx-1:0]             svc_load_i,
    output logic      [NumHomeIdx-1:0][EpochW-1:0] epochs_o
);

  function automatic home_idx_t cw_home(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  // EPOCHS
  // Every expired wait moves its epoch on, COMP_ACK and DAT-in alike, because the index may
  // stay free or be reused at once, and a late COMP_ACK or beat of the failed agent must then
  // be dropped.
  logic [NumHomeIdx-1:0][EpochW-1:0] epoch_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumHomeIdx; i++) begin
        if (svc_load_i[i]) begin
          epoch_q[i] <= epoch_q[i] + 1'b1;
        end
      end
      for (int unsigned t = 0; t < NumTrk; t++) begin
        if (alloc_hit_i[t] || binv_alloc_i[t]) begin
          epoch_q[t] <= epoch_q[t] + 1'b1;
        end
      end
      for (int unsigned k = 0; k < 2; k++) begin
        if (cw_alloc_i[k]) begin
          epoch_q[cw_home(cw_alloc_idx_i[k])] <= epoch_q[cw_home(cw_alloc_idx_i[k])] + 1'b1;
        end
      end
    end
  end

  assign epochs_o = epoch_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_expire_alloc, (svc_load_i[NumTrk-1:0] & (alloc_hit_i | binv_alloc_i)) != '0)
  for (genvar i = 0; i < NumHomeIdx; i++) begin : g_expire_check
    `WF_ASSERT(a_expire_advances, svc_load_i[i] |=> epoch_q[i] == $past(epoch_q[i]) + 1'b1)
  end

endmodule
