// Tracker pools: free general, BINV and recovery trackers, and the pick of an allocation.
`include "wf_assert.svh"

module wf_trk_pools
  import wf_pkg::*;
  import wf_cfg_pkg::*;
(
    input  logic                       clk_i,
    input  logic                       rst_ni,
    input  trk_mask_t                  free_i,
    input  trk_mask_t                  binv_need_i,
    input  logic                       res_valid_i,
    // Only the victim fields are used here.
    // verilator lint_off UNUSEDSIGNAL
    input  sf_result_t                 res_i,
    // verilator lint_on UNUSEDSIGNAL
    output trk_mask_t                  binv_alloc_o,
    output trk_mask_t                  gen_free_o,
    output logic                       gen_any_o,
    output logic                       hoff_free_o,
    output logic       [NumRcvTrk-1:0] rcv_free_o,
    output logic                       binv_avail_o,
    output trk_t                       binv_trk_o,
    // allocation
    input  trk_t                       alloc_trk_i,
    input  logic                       alloc_reuse_i,
    input  trk_t                       rel_trk_i,      // releasing tracker, taken on reuse
    output trk_mask_t                  alloc_slot_o
);

  // MASK HELPERS
  function automatic trk_mask_t trk_prefix(trk_mask_t value);
    trk_mask_t acc;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc << shift);
    end
    return acc;
  endfunction

  function automatic trk_mask_t trk_suffix(trk_mask_t value);
    trk_mask_t acc;
    acc = value;
    for (int unsigned shift = 1; shift < NumTrk; shift = shift << 1) begin
      acc = acc | (acc >> shift);
    end
    return acc;
  endfunction

  // Saturating count of the set bits, as at-least-one, two and three flags, added in a tree
  function automatic logic [2:0] trk_count3(trk_mask_t value);
    logic [NumTrk-1:0][2:0] node;
    int unsigned width;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      node[i] = {2'b00, value[i]};
    end
    width = NumTrk;
    while (width > 1) begin
      for (int unsigned i = 0; i < (width + 1) / 2; i++) begin
        if (2 * i + 1 < width) begin
          node[i] = {
            node[2*i][2] | node[2*i+1][2] | (node[2*i][1] & node[2*i+1][0]) |
                (node[2*i][0] & node[2*i+1][1]),
            node[2*i][1] | node[2*i+1][1] | (node[2*i][0] & node[2*i+1][0]),
            node[2*i][0] | node[2*i+1][0]
          };
        end else begin
          node[i] = node[2*i];
        end
      end
      width = (width + 1) / 2;
    end
    return node[0];
  endfunction

  function automatic trk_t trk_encode(trk_mask_t onehot);
    trk_t idx;
    idx = '0;
    for (int unsigned i = 0; i < NumTrk; i++) begin
      if (onehot[i]) begin
        idx = idx | trk_t'(i);
      end
    end
    return idx;
  endfunction

  function automatic trk_mask_t trk_decode(logic valid, trk_t idx);
    trk_mask_t onehot;
    onehot = '0;
    onehot[idx] = valid;
    return onehot;
  endfunction

  localparam trk_mask_t GenMask = trk_mask_t'((64'd1 << NumGenTrk) - 64'd1);
  localparam trk_mask_t BinvMask = trk_mask_t'(((64'd1 << NumBinvTrk) - 64'd1) << BinvTrkBase);
  localparam trk_mask_t RcvMask = trk_mask_t'(((64'd1 << NumRcvTrk) - 64'd1) << RcvTrkBase);

  // POOLS
  // The BINV spill candidate is the highest free general tracker, while ingress takes the
  // lowest, and it is withheld from ingress only when the reserved pool is empty.
  trk_mask_t res_binv_dec;
  trk_mask_t avail;
  trk_mask_t rsv_pool;
  trk_mask_t gen_avail;
  trk_mask_t spill;
  logic rsv_any;

  assign res_binv_dec = trk_decode(res_valid_i && res_i.binv_valid, res_i.binv_trk);
  assign avail = free_i & ~res_binv_dec;
  assign rsv_pool = avail & BinvMask;
  assign rsv_any = |rsv_pool;
  assign gen_avail = avail & GenMask;
  assign spill = gen_avail & ~(trk_suffix(gen_avail) >> 1);
  assign binv_avail_o = rsv_any || (|gen_avail);
  assign binv_trk_o = rsv_any ? trk_encode(
      rsv_pool & ~(trk_prefix(rsv_pool) << 1)
  ) : trk_encode(
      spill
  );
  assign gen_free_o = (|binv_need_i) ? '0 : gen_avail & ~(rsv_any ? '0 : spill);
  assign binv_alloc_o = res_binv_dec;

  // ANY GENERAL TRACKER
  // Ingress only needs to know that gen_free_o is not empty, and it needs it early. The free
  // counts (one, two or three at least) come from the entry registers, and the BINV tracker
  // taken by the result only picks which count applies, so the late result does not pass the
  // spill scan.
  trk_mask_t gen_idle;
  trk_mask_t rsv_idle;
  logic [2:0] gen_count;
  logic [1:0] rsv_count;  // one and two only
  logic gen_taken;
  logic rsv_taken;
  logic gen_one;
  logic gen_two;
  logic rsv_left;

  assign gen_idle  = free_i & GenMask;
  assign rsv_idle  = free_i & BinvMask;
  assign gen_count = trk_count3(gen_idle);
  assign rsv_count = 2'(trk_count3(rsv_idle));
  assign gen_taken = (gen_idle & res_binv_dec) != '0;
  assign rsv_taken = (rsv_idle & res_binv_dec) != '0;
  assign gen_one   = gen_taken ? gen_count[1] : gen_count[0];
  assign gen_two   = gen_taken ? gen_count[2] : gen_count[1];
  assign rsv_left  = rsv_taken ? rsv_count[1] : rsv_count[0];
  assign gen_any_o = !(|binv_need_i) && (rsv_left ? gen_one : gen_two);

  // ALLOCATED TRACKER
  // Ingress takes the lowest tracker of gen_free_o, else the hand-off tracker, or the releasing
  // tracker itself on reuse, and a recovery takes the lowest free recovery tracker. The same
  // pick is made here as a one-hot mask, so the allocation reaches the entries without an
  // encode and decode of alloc_trk_i. A recovery is told apart by its tracker index, because
  // alloc_kind_i settles late on an admission.
  trk_mask_t gen_lowest;
  trk_mask_t rcv_avail;
  trk_mask_t rcv_lowest;
  logic rcv_alloc;

  assign gen_lowest = gen_free_o & ~(trk_prefix(gen_free_o) << 1);
  assign rcv_avail  = free_i & RcvMask;
  assign rcv_lowest = rcv_avail & ~(trk_prefix(rcv_avail) << 1);
  assign rcv_free_o = rcv_avail[RcvTrkBase+:NumRcvTrk];
  assign rcv_alloc  = RcvMask[alloc_trk_i];

  always_comb begin
    if (rcv_alloc) begin
      alloc_slot_o = rcv_lowest;
    end else if (alloc_reuse_i) begin
      alloc_slot_o = trk_decode(1'b1, rel_trk_i);
    end else if (|gen_free_o) begin
      alloc_slot_o = gen_lowest;
    end else begin
      alloc_slot_o = trk_mask_t'(1) << HoffTrkBase;
    end
  end
  assign hoff_free_o = free_i[HoffTrkBase];

  // ASSERTIONS
  `WF_ASSERT_NEVER(a_gen_free_busy, (gen_free_o & ~free_i) != '0)
  `WF_ASSERT_NEVER(a_gen_any, gen_any_o != (|gen_free_o))
  `WF_ASSERT_NEVER(a_gen_free_binv, binv_avail_o && gen_free_o[binv_trk_o])
  `WF_ASSERT_NEVER(a_binv_trk_busy, binv_avail_o && !avail[binv_trk_o])
  `WF_ASSERT_NEVER(a_res_binv_busy, res_valid_i && res_i.binv_valid && !free_i[res_i.binv_trk])
  `WF_ASSERT_NEVER(a_rcv_no_binv, res_valid_i && res_i.binv_valid && RcvMask[res_i.binv_trk])
  `WF_ASSERT_KNOWN(a_gen_free_known, gen_free_o)

endmodule
