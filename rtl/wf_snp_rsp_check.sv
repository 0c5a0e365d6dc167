// RSP-in lane registers and the check of each response against its tracker or home index.
`include "wf_assert.svh"

module wf_snp_rsp_check
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_snp_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic init_done_i,

    // RSP IN
    input logic         [RspInLanes-1:0] rsp_in_valid_i,
    input rsp_in_flit_t [RspInLanes-1:0] rsp_in_i,

    // HOME INDEX AND JOB STATE
    input logic        [NumHomeIdx-1:0][EpochW-1:0] epochs_i,
    input agent_t      [NumHomeIdx-1:0]             agents_i,
    input logic        [NumHomeIdx-1:0]             ack_wait_i,
    input job_kind_e   [    NumTrk-1:0]             kind_i,
    input trk_mask_t                                fwd_todo_i,
    input trk_mask_t                                mask_todo_i,
    input trk_mask_t                                fwd_valid_i,
    input agent_t      [    NumTrk-1:0]             fwd_agent_i,
    input agent_mask_t [    NumTrk-1:0]             pending_i,

    // LANES
    output rsp_in_flit_t [RspInLanes-1:0] lane_o,
    output logic         [RspInLanes-1:0] lane_ack_o,
    output logic         [RspInLanes-1:0] lane_ok_o,
    output logic         [RspInLanes-1:0] lane_drop_o,
    output trk_t         [RspInLanes-1:0] lane_trk_o
);

  // RSP IN REGISTER
  logic         [RspInLanes-1:0] lane_valid_q;
  rsp_in_flit_t [RspInLanes-1:0] lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lane_valid_q <= '0;
    end else begin
      lane_valid_q <= init_done_i ? rsp_in_valid_i : '0;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      if (rsp_in_valid_i[l]) begin
        lane_q[l] <= rsp_in_i[l];
      end
    end
  end

  // RESPONSE CHECK
  logic [RspInLanes-1:0] lane_ack;  // COMP_ACK that its home index waits for
  logic [RspInLanes-1:0] lane_ok;  // snoop response accepted
  logic [RspInLanes-1:0] lane_drop;
  trk_t [RspInLanes-1:0] lane_trk;
  logic [RspInLanes-1:0] lane_ack_unwanted;  // current epoch and agent, but no wait for it

  always_comb begin
    lane_ack = '0;
    lane_ok = '0;
    lane_drop = '0;
    lane_ack_unwanted = '0;
    for (int unsigned l = 0; l < RspInLanes; l++) begin
      home_idx_t idx;
      trk_t      trk;
      agent_t    src;
      logic      idx_valid;
      logic      epoch_ok;
      logic      ack_src_ok;
      logic      ack_wanted;
      logic      fwd_target;
      logic      sent;
      logic      op_ok;
      logic      duplicate;
      logic      ack_twice;
      idx = lane_q[l].htag.idx;
      src = lane_q[l].src;
      trk = trk_t'(idx);
      lane_trk[l] = trk;
      idx_valid = (idx < home_idx_t'(NumHomeIdx));
      epoch_ok = idx_valid && (epochs_i[idx_valid?idx : '0] == lane_q[l].htag.epoch);
      ack_src_ok = agents_i[idx_valid?idx : '0] == src;
      ack_wanted = ack_wait_i[idx_valid?idx : '0];
      fwd_target = fwd_valid_i[trk] && (fwd_agent_i[trk] == src);
      sent = fwd_target ? !fwd_todo_i[trk] : !mask_todo_i[trk];
      case (kind_i[trk])
        JOB_REQ: begin
          op_ok = fwd_target ? (lane_q[l].op inside {RSP_FWDED, RSP_NODATA}) :
              (lane_q[l].op == RSP_ACK);
        end
        JOB_BINV: op_ok = lane_q[l].op inside {RSP_ACK, RSP_BINV_DATA};
        JOB_QRY:
        op_ok = lane_q[l].op inside {RSP_QRY_I, RSP_QRY_S, RSP_QRY_E, RSP_QRY_O, RSP_QRY_M};
        default: op_ok = 1'b0;
      endcase
      duplicate = 1'b0;
      ack_twice = 1'b0;
      for (int unsigned k = 0; k < l; k++) begin
        if (lane_ok[k] && (lane_trk[k] == trk) && (lane_q[k].src == src)) begin
          duplicate = 1'b1;
        end
        if (lane_ack[k] && (lane_q[k].htag.idx == idx)) begin
          ack_twice = 1'b1;
        end
      end
      if (lane_valid_q[l]) begin
        if (lane_q[l].op == RSP_COMP_ACK) begin
          lane_ack[l] = epoch_ok && ack_src_ok && ack_wanted && !ack_twice;
          lane_drop[l] = !lane_ack[l];
          lane_ack_unwanted[l] = epoch_ok && ack_src_ok && !ack_wanted;
        end else begin
          lane_ok[l] = (idx < home_idx_t'(NumTrk)) && epoch_ok && pending_i[trk][src] && sent &&
              op_ok && !duplicate;
          lane_drop[l] = !lane_ok[l];
        end
      end
    end
  end

  assign lane_o      = lane_q;
  assign lane_ack_o  = lane_ack;
  assign lane_ok_o   = lane_ok;
  assign lane_drop_o = lane_drop;
  assign lane_trk_o  = lane_trk;

  // ASSERTIONS
  `WF_ASSERT_NEVER(LaneBothWays_A, |(lane_ok & lane_drop))
  `WF_ASSERT_NEVER(LaneAckAndRsp_A, |(lane_ok & lane_ack))
  `WF_ASSERT_KNOWN(LaneValidKnown_A, lane_valid_q)
  for (genvar l = 0; l < RspInLanes; l++) begin : g_lane_check
    `WF_ASSERT_NEVER(AckOtherAgent_A,
                     lane_ack[l] && (agents_i[lane_q[l].htag.idx] != lane_q[l].src))
    `WF_ASSERT_NEVER(AckOldEpoch_A,
                     lane_ack[l] && (epochs_i[lane_q[l].htag.idx] != lane_q[l].htag.epoch))
    `WF_ASSERT_NEVER(AckNotWaited_A, lane_ack[l] && !ack_wait_i[lane_q[l].htag.idx])
    `WF_ASSERT_IMPLIES(AckUnwantedDropped_A, lane_ack_unwanted[l], lane_drop[l])
    `WF_COVER(AckUnwantedDrop_C, lane_ack_unwanted[l])
  end

endmodule
