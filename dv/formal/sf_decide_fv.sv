// Proof harness: one commit decision of the small build on any row that the filter can hold.
`include "wf_assert.svh"

module wf_sf_decide_fv
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned PlruW = SfWays - 1
) (
    input sf_op_t                      op_i,
    input sf_tag_word_t   [SfWays-1:0] tags_i,
    input sf_state_word_t [SfWays-1:0] states_i,
    input logic           [ PlruW-1:0] plru_i,
    input lost_count_t                 lost_count_i,
    input way_mask_t                   excluded_i,
    input logic                        rebuilt_valid_i,
    input sf_state_word_t              rebuilt_i,
    input logic                        race_i,
    input trk_t                        race_trk_i,
    input logic                        parked_i,
    input logic                        binv_avail_i,
    input trk_t                        binv_trk_i,
    input agent_mask_t                 failed_mask_i
);

  // The owner check below reads the exact sharer vector of the small build.
  if (LargeBuild) begin : g_small_only
    $error("wf_sf_decide_fv: the proof reads the small build");
  end

  // ROW ASSUMPTIONS
  // A way hits when its tag is readable, not LOST and equal to the op's tag. An owner is never
  // also a sharer, and a rebuilt entry is never UNKNOWN.
  way_mask_t hit;

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      hit[way] = tags_i[way].valid && !tags_i[way].lost && (tags_i[way].tag == local_tag(op_i.addr));
    end
  end

  always_comb begin
    assume (op_i.kind <= OP_DEBUG);
    assume (op_i.op <= REQ_RCV);
    assume ((hit & (hit - way_mask_t'(1))) == '0);
    assume (rebuilt_i.state != SF_UNKNOWN);
    assume (!(((rebuilt_i.state == SF_EM) || (rebuilt_i.state == SF_O)) &&
              rebuilt_i.sharers[rebuilt_i.owner]));
    for (int unsigned way = 0; way < SfWays; way++) begin
      assume (!(((states_i[way].state == SF_EM) || (states_i[way].state == SF_O)) &&
                states_i[way].sharers[states_i[way].owner]));
    end
  end

  // DECISION
  // Every property is an assertion of wf_sf_decide itself.
  logic           res_valid_unused;
  sf_result_t     res_unused;
  logic           commit_unused;
  logic           entry_write_unused;
  way_t           entry_way_unused;
  sf_tag_word_t   entry_tag_unused;
  sf_state_word_t entry_state_unused;
  logic [PlruW-1:0] plru_unused;
  lost_count_t    lost_count_unused;
  logic           post_unused;
  local_addr_t    post_addr_unused;

  wf_sf_decide u_decide (
      .op_i           (op_i),
      .tags_i         (tags_i),
      .states_i       (states_i),
      .plru_i         (plru_i),
      .lost_count_i   (lost_count_i),
      .hit_i          (hit),
      .excluded_i     (excluded_i),
      .rebuilt_valid_i(rebuilt_valid_i),
      .rebuilt_i      (rebuilt_i),
      .race_i         (race_i),
      .race_trk_i     (race_trk_i),
      .parked_i       (parked_i),
      .binv_avail_i   (binv_avail_i),
      .binv_trk_i     (binv_trk_i),
      .failed_mask_i  (failed_mask_i),
      .res_valid_o    (res_valid_unused),
      .res_o          (res_unused),
      .commit_o       (commit_unused),
      .entry_write_o  (entry_write_unused),
      .entry_way_o    (entry_way_unused),
      .entry_tag_o    (entry_tag_unused),
      .entry_state_o  (entry_state_unused),
      .plru_o         (plru_unused),
      .lost_count_o   (lost_count_unused),
      .post_o         (post_unused),
      .post_addr_o    (post_addr_unused)
  );

endmodule
