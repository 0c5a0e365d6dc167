// Fill walk of the core request table: performs the requests that wait on a completed MSHR.
`include "wf_assert.svh"

module wf_l2_core_req_walk
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,
    input logic fatal_i,
    input logic fill_ready_valid_i,
    input mshr_t fill_ready_mshr_i,
    input grant_e fill_ready_grant_i,
    input logic fill_ready_error_i,
    input logic fill_ready_upg_i,
    output logic fill_done_valid_o,
    output mshr_t fill_done_mshr_o,
    output logic fill_done_stored_o,
    output logic fbop_valid_o,
    input logic fbop_ready_i,
    output fbop_t fbop_o,
    input core_mask_t parked_i,  // parked on an MSHR
    input mshr_t [NumCoreReq-1:0] park_mshr_i,
    input core_mask_t waiting_i,  // valid and waiting to issue
    input core_mask_t issued_i,  // in the pipeline
    input core_mask_t store_i,
    input core_mask_t half_i,
    input core_mask_t has_succ_i,
    input core_id_t [NumCoreReq-1:0] succ_i,
    output core_mask_t cur_o,  // held by the walk, not to be issued
    output core_mask_t take_o,  // parked request leaves its MSHR
    output core_mask_t perform_o,  // sent as a fill-buffer op
    output core_mask_t fail_o  // answered with an error
);

  typedef struct packed {
    mshr_t  mshr;
    grant_e grant;
    logic   error;
    logic   upg;
  } fill_ready_t;

  // PENDING FILLS
  // Every MSHR has at most one fill waiting for its walk, so the queue never fills.
  logic        pend_ready;
  logic        pend_valid;
  logic        pend_pop;
  fill_ready_t pend_in;
  fill_ready_t pend;

  assign pend_in = '{
          mshr: fill_ready_mshr_i,
          grant: fill_ready_grant_i,
          error: fill_ready_error_i,
          upg: fill_ready_upg_i
      };

  wf_fifo #(
      .Width($bits(fill_ready_t)),
      .Depth(NumMshr)
  ) u_pending (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(fill_ready_valid_i),
      .in_ready_o(pend_ready),
      .in_data_i(pend_in),
      .out_valid_o(pend_valid),
      .out_ready_i(pend_pop),
      .out_data_o(pend)
  );

  // WALK STATE
  logic        active_q;
  core_id_t    cur_q;
  fill_ready_t fill_q;
  logic        stored_q;
  logic        done_valid_q;
  mshr_t       done_mshr_q;
  logic        done_stored_q;

  // START
  core_mask_t  head;
  core_id_t    head_id;

  always_comb begin
    head_id = '0;
    for (int unsigned i = 0; i < NumCoreReq; i++) begin
      head[i] = parked_i[i] && (park_mshr_i[i] == pend.mshr);
      if (head[i]) begin
        head_id = head_id | core_id_t'(i);
      end
    end
  end

  assign pend_pop = pend_valid && !active_q;
  assign take_o   = pend_pop ? head : '0;

  // STEP
  // A COMP_UPG brings no data and has already turned the line to M, so the parked STORE is
  // replayed through the pipeline instead. The walk then only holds fill_done back until the
  // replay has its result, so that COMP_ACK follows the STORE.
  logic     replay;
  logic     cur_ok;
  logic     cur_store;
  logic     fail_step;
  logic     perform_step;
  logic     advance;
  logic     finish;
  core_id_t next_id;

  assign replay = fill_q.upg && !fill_q.error;
  assign cur_ok = active_q && !replay && waiting_i[cur_q];
  assign cur_store = store_i[cur_q];
  assign fail_step = cur_ok && (fill_q.error || fatal_i);
  assign perform_step = cur_ok && !fail_step
      && (!cur_store || fill_q.grant inside {GRANT_E, GRANT_M});
  assign fbop_valid_o = perform_step;
  assign fbop_o = '{
          id: cur_q,
          op: cur_store ? CORE_STORE : CORE_LOAD,
          mshr: fill_q.mshr,
          half: half_i[cur_q]
      };

  assign advance = fail_step || (perform_step && fbop_ready_i);
  assign next_id = succ_i[cur_q];

  // The walk ends at the chain's tail, at an entry that it cannot perform, or at an entry that
  // is no longer waiting (answered by fail-stop).
  always_comb begin
    if (!active_q) begin
      finish = 1'b0;
    end else if (replay) begin
      finish = !waiting_i[cur_q] && !issued_i[cur_q];
    end else if (advance) begin
      finish = !has_succ_i[cur_q];
    end else begin
      finish = !perform_step;
    end
  end

  always_comb begin
    cur_o = '0;
    perform_o = '0;
    fail_o = '0;
    if (active_q && !replay) begin
      cur_o[cur_q] = 1'b1;
      perform_o[cur_q] = perform_step && fbop_ready_i;
      fail_o[cur_q] = fail_step;
    end
  end

  logic start;
  logic start_empty;

  assign start = pend_pop && (head != '0);
  assign start_empty = pend_pop && (head == '0);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q      <= 1'b0;
      cur_q         <= '0;
      fill_q        <= '0;
      stored_q      <= 1'b0;
      done_valid_q  <= 1'b0;
      done_mshr_q   <= '0;
      done_stored_q <= 1'b0;
    end else begin
      done_valid_q <= start_empty || finish;
      if (start_empty) begin
        done_mshr_q   <= pend.mshr;
        done_stored_q <= 1'b0;
      end else if (finish) begin
        done_mshr_q   <= fill_q.mshr;
        done_stored_q <= stored_q || (perform_o[cur_q] && cur_store);
      end

      if (start) begin
        active_q <= 1'b1;
        cur_q    <= head_id;
        fill_q   <= pend;
        stored_q <= 1'b0;
      end else if (finish) begin
        active_q <= 1'b0;
      end else if (advance) begin
        cur_q    <= next_id;
        stored_q <= stored_q || (perform_o[cur_q] && cur_store);
      end
    end
  end

  assign fill_done_valid_o  = done_valid_q;
  assign fill_done_mshr_o   = done_mshr_q;
  assign fill_done_stored_o = done_stored_q;

  // ASSERTIONS
  `WF_ASSERT_NEVER(PendingOverflow_A, fill_ready_valid_i && !pend_ready)
  `WF_ASSERT(OneParkedPerMshr_A, pend_pop |-> $onehot0(head))
  `WF_ASSERT(FbopHeld_A, fbop_valid_o && !fbop_ready_i |=> fbop_valid_o || fatal_i)
  `WF_ASSERT(FbopStable_A, fbop_valid_o && !fbop_ready_i |=> $stable(fbop_o))
  `WF_ASSERT_NEVER(
      StoredNeedsOwnership_A,
      fill_done_valid_o && fill_done_stored_o && !(fill_q.grant inside {GRANT_E, GRANT_M}))
  `WF_ASSERT_KNOWN(FillReadyKnown_A, fill_ready_valid_i)

  // COVERAGE
  `WF_COVER(FillWhileWalking_C, fill_ready_valid_i && active_q)
  `WF_COVER(WalkFollower_C, advance && has_succ_i[cur_q] && !fail_step)
  `WF_COVER(WalkStopsAtStore_C, cur_ok && !advance && !perform_step)
  `WF_COVER(WalkStall_C, perform_step && !fbop_ready_i)
  `WF_COVER(WalkError_C, fail_step && has_succ_i[cur_q])
  `WF_COVER(FillWithoutWaiter_C, start_empty && !pend.upg)
  `WF_COVER(UpgradeReplayDone_C, finish && replay)

endmodule
