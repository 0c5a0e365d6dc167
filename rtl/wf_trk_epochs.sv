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
    input  trk_mask_t                              ack_wait_i,
    input  logic      [NumHomeIdx-1:0]             svc_load_i,
    output logic      [NumHomeIdx-1:0][EpochW-1:0] epochs_o
);

  function automatic home_idx_t cw_home(logic [CwW-1:0] cw);
    return home_idx_t'(NumTrk) + home_idx_t'(cw);
  endfunction

  // EPOCHS
  // A COMP_ACK wait that times out also moves its epoch on, because the entry may stay free
  // and the failed agent's late COMP_ACK must then be dropped.
  logic [NumHomeIdx-1:0][EpochW-1:0] epoch_q;
  logic [NumHomeIdx-1:0] ack_expire;

  assign ack_expire = svc_load_i & {{NumCw{1'b1}}, ack_wait_i};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      epoch_q <= '0;
    end else begin
      for (int unsigned i = 0; i < NumHomeIdx; i++) begin
        if (ack_expire[i]) begin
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
  `WF_ASSERT_NEVER(a_ack_expire_alloc,
                   (ack_expire[NumTrk-1:0] & (alloc_hit_i | binv_alloc_i)) != '0)

endmodule
