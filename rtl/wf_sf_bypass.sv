// Same-set bypass at C: the row in W, or the row written the cycle before, replaces the RAM read.
`include "wf_assert.svh"

module wf_sf_bypass
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned PlruW = SfWays - 1
) (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  logic                        init_done_i,
    // op at D, op at C and its RAM read
    input  set_t                        d_set_i,
    input  logic                        c_valid_i,
    input  set_t                        c_set_i,
    input  tag_t                        c_tag_i,
    input  sf_tag_word_t   [SfWays-1:0] ram_tags_i,
    input  sf_state_word_t [SfWays-1:0] ram_states_i,
    input  logic           [ PlruW-1:0] ram_plru_i,
    input  lost_count_t                 ram_count_i,
    input  way_mask_t                   ram_hit_i,        // clean ways only
    input  way_mask_t                   ram_tag_clean_i,
    input  way_mask_t                   held_i,           // held ways read at D
    // row at W
    input  logic                        w_valid_i,
    input  set_t                        w_set_i,
    input  sf_tag_word_t   [SfWays-1:0] w_tags_i,
    input  sf_state_word_t [SfWays-1:0] w_states_i,
    input  logic           [ PlruW-1:0] w_plru_i,
    input  lost_count_t                 w_count_i,
    input  logic                        w_hold_i,         // a tracker committed way w_way_i
    input  way_t                        w_way_i,
    // newest row of the set
    output logic                        bypassed_o,
    output sf_tag_word_t   [SfWays-1:0] tags_o,
    output sf_state_word_t [SfWays-1:0] states_o,
    output logic           [ PlruW-1:0] plru_o,
    output lost_count_t                 count_o,
    output way_mask_t                   hit_o,
    output way_mask_t                   excluded_o
);

  // ROW WRITTEN LAST CYCLE
  logic                        last_valid_q;
  set_t                        last_set_q;
  sf_tag_word_t   [SfWays-1:0] last_tags_q;
  sf_state_word_t [SfWays-1:0] last_states_q;
  logic           [ PlruW-1:0] last_plru_q;
  lost_count_t                 last_count_q;
  logic                        last_hold_q;
  way_t                        last_way_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      last_valid_q <= 1'b0;
      last_set_q   <= '0;
      last_hold_q  <= 1'b0;
      last_way_q   <= '0;
    end else begin
      last_valid_q <= w_valid_i && init_done_i;
      if (w_valid_i) begin
        last_set_q  <= w_set_i;
        last_hold_q <= w_hold_i;
        last_way_q  <= w_way_i;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (w_valid_i) begin
      last_tags_q   <= w_tags_i;
      last_states_q <= w_states_i;
      last_plru_q   <= w_plru_i;
      last_count_q  <= w_count_i;
    end
  end

  // SOURCE OF THE ROW
  // The sets are compared a cycle ahead, while the op is at D: the op now at C is at W when the
  // op gets to C, if it writes, and the row now at W is then the row written last cycle. The
  // row select thus starts at a flop. A replaced read raises no error event and needs no repair.
  logic      w_same_q;  // the op at C has the set of the row at W
  logic      last_same_q;  // the op at C has the set of the row written last cycle
  logic      from_w;
  logic      from_last;
  way_mask_t ram_hit;
  way_mask_t w_hit;
  way_mask_t last_hit;

  always_ff @(posedge clk_i) begin
    w_same_q    <= c_set_i == d_set_i;
    last_same_q <= w_set_i == d_set_i;
  end

  assign from_w     = w_valid_i && w_same_q;
  assign from_last  = last_valid_q && last_same_q;
  assign bypassed_o = from_w || from_last;

  always_comb begin
    for (int unsigned way = 0; way < SfWays; way++) begin
      ram_hit[way] = ram_tag_clean_i[way] ? ram_hit_i[way] : ram_tags_i[way].valid &&
          !ram_tags_i[way].lost && (ram_tags_i[way].tag == c_tag_i);
      w_hit[way] = w_tags_i[way].valid && !w_tags_i[way].lost && (w_tags_i[way].tag == c_tag_i);
      last_hit[way] = last_tags_q[way].valid && !last_tags_q[way].lost &&
          (last_tags_q[way].tag == c_tag_i);
    end
  end

  always_comb begin
    if (from_w) begin
      tags_o   = w_tags_i;
      states_o = w_states_i;
      plru_o   = w_plru_i;
      count_o  = w_count_i;
      hit_o    = w_hit;
    end else if (from_last) begin
      tags_o   = last_tags_q;
      states_o = last_states_q;
      plru_o   = last_plru_q;
      count_o  = last_count_q;
      hit_o    = last_hit;
    end else begin
      tags_o   = ram_tags_i;
      states_o = ram_states_i;
      plru_o   = ram_plru_i;
      count_o  = ram_count_i;
      hit_o    = ram_hit;
    end
  end

  // EXCLUDED WAYS
  // The CAM sees a commit two cycles after it, so the ways of the two previous commits to this
  // set are added to the held ways read at D.
  always_comb begin
    excluded_o = held_i;
    if (from_w && w_hold_i) begin
      excluded_o[w_way_i] = 1'b1;
    end
    if (from_last && last_hold_q) begin
      excluded_o[last_way_q] = 1'b1;
    end
  end

  // ASSERTIONS
  `WF_ASSERT_KNOWN(BypassedKnown, bypassed_o)
  `WF_ASSERT_IMPLIES(LastRowAfterSweep, last_valid_q, init_done_i)
  `WF_ASSERT_IMPLIES(FromWSet, c_valid_i, from_w == (w_valid_i && (w_set_i == c_set_i)))
  `WF_ASSERT_IMPLIES(FromLastSet, c_valid_i, from_last == (last_valid_q && (last_set_q == c_set_i)))

endmodule
