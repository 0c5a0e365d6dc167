// Recovery queue of lines posted by the filter pipeline and the scrubber for the recovery trackers.
`include "wf_assert.svh"

module wf_rcv_queue
  import wf_pkg::*;
#(
    parameter int unsigned Depth = 4
) (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        post_valid_i,
    input  local_addr_t post_addr_i,
    output logic        req_valid_o,
    output local_addr_t req_addr_o,
    input  logic        req_ready_i    // the head leaves, taken or dropped
);

  // Lines shift towards entry 0, which is the registered head. A post of a line already queued
  // is merged, and a post that finds every entry taken is not kept, because the scrubber and the
  // waiting request post the line again.
  logic        [Depth-1:0] valid_q;
  local_addr_t [Depth-1:0] addr_q;
  logic                    pop;
  logic                    stall;
  logic        [Depth-1:0] match;
  logic                    merge;
  logic        [Depth-1:0] kept_valid;
  local_addr_t [Depth-1:0] kept_addr;
  logic        [Depth-1:0] push;
  logic                    full;

  assign pop   = valid_q[0] && req_ready_i;
  assign stall = valid_q[0] && !req_ready_i;

  always_comb begin
    for (int unsigned e = 0; e < Depth; e++) begin
      match[e] = valid_q[e] && (addr_q[e] == post_addr_i);
    end
  end

  assign merge = match != '0;

  // The post goes into the first entry left free after the pop
  assign kept_valid = pop ? (valid_q >> 1) : valid_q;
  assign kept_addr = pop ? (addr_q >> LocalW) : addr_q;
  assign full = kept_valid[Depth-1];
  assign push = (post_valid_i && !merge) ? (~kept_valid & {kept_valid[Depth-2:0], 1'b1}) : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      addr_q  <= '0;
    end else begin
      valid_q <= kept_valid | push;
      for (int unsigned e = 0; e < Depth; e++) begin
        addr_q[e] <= push[e] ? post_addr_i : kept_addr[e];
      end
    end
  end

  assign req_valid_o = valid_q[0];
  assign req_addr_o  = addr_q[0];

  // ASSERTIONS
`ifndef FORMAL
  `WF_ASSERT(RcvHeadHeld_A, stall |=> req_valid_o && $stable(req_addr_o))
`endif
  `WF_ASSERT_NEVER(RcvPopEmpty_A, req_ready_i && !req_valid_o)
  `WF_ASSERT(RcvPacked_A, (valid_q & (valid_q + 1'b1)) == '0)
  `WF_ASSERT(RcvPushOne_A, (push & (push - 1'b1)) == '0)
  `WF_ASSERT_IMPLIES(RcvPostKept_A, post_valid_i && !merge && !full, push != '0)
  `WF_COVER(RcvMerge_C, post_valid_i && merge)
  `WF_COVER(RcvFullDrop_C, post_valid_i && !merge && full)
  for (genvar i = 0; i < Depth; i++) begin : g_rcv_check
    for (genvar j = i + 1; j < Depth; j++) begin : g_pair
      `WF_ASSERT_NEVER(RcvNoDuplicate_A, valid_q[i] && valid_q[j] && (addr_q[i] == addr_q[j]))
    end
  end

  // POST OUTCOME
  // A post is merged into a queued copy of its line, kept, or refused only while every entry is
  // taken and none leaves. Room then appears only with a leave, and every leave wakes the
  // requests that wait for a way, so a refused post is made again.
  `WF_ASSERT_IMPLIES(RcvRefusedFull_A, post_valid_i && !merge && push == '0, &valid_q && !pop)

`ifndef SYNTHESIS
  logic refused_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      refused_q <= 1'b0;
    end else if (pop) begin
      refused_q <= 1'b0;
    end else if (post_valid_i && !merge && push == '0) begin
      refused_q <= 1'b1;
    end
  end

  `WF_ASSERT_IMPLIES(RcvFullUntilLeave_A, refused_q, &valid_q)

  // ORDER CHECK
  // One kept line at a time is followed to the head with the number of lines ahead of it. It
  // must stay queued at that entry and must be the head when none is ahead. Simulation follows
  // the next line kept while idle, and the proof lets the solver pick the line.
  localparam int unsigned AheadW = $clog2(Depth);

  logic watch_pick;
  logic watch_q;
  logic [AheadW-1:0] watch_ahead_q;
  local_addr_t watch_addr_q;
  logic [AheadW-1:0] push_idx;

`ifdef FORMAL
  // The free choice passes a register, so that every read of it sees one value.
  (* anyseq *)logic watch_choice;
  logic watch_choice_q;

  always_ff @(posedge clk_i) begin
    watch_choice_q <= watch_choice;
  end

  assign watch_pick = watch_choice_q;
`else
  assign watch_pick = 1'b1;
`endif

  always_comb begin
    push_idx = '0;
    for (int unsigned e = 0; e < Depth; e++) begin
      if (push[e]) begin
        push_idx = AheadW'(e);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_q       <= 1'b0;
      watch_ahead_q <= '0;
      watch_addr_q  <= '0;
    end else if (!watch_q) begin
      if (push != '0 && watch_pick) begin
        watch_q       <= 1'b1;
        watch_ahead_q <= push_idx;
        watch_addr_q  <= post_addr_i;
      end
    end else if (pop) begin
      if (watch_ahead_q == '0) begin
        watch_q <= 1'b0;
      end else begin
        watch_ahead_q <= watch_ahead_q - 1'b1;
      end
    end
  end

  `WF_ASSERT_IMPLIES(RcvWatchQueued_A, watch_q,
                     valid_q[watch_ahead_q] && addr_q[watch_ahead_q] == watch_addr_q)
  `WF_ASSERT_IMPLIES(RcvWatchInOrder_A, watch_q && pop && watch_ahead_q == '0,
                     req_addr_o == watch_addr_q)
`endif

  `WF_ASSERT_KNOWN(RcvPostKnown_A, post_valid_i)
  `WF_ASSERT_KNOWN(RcvReadyKnown_A, req_ready_i)

endmodule
