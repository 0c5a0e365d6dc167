// Same-set bypass of the L2 tag pipeline at T2.
`include "wf_assert.svh"

module wf_l2_tag_bypass
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input  logic                      clk_i,
    input  logic                      rst_ni,
    input  logic                      init_done_i,
    input  logic                      t2_valid_i,
    // op at T1
    input  l2_set_t                   t1_set_i,
    input  line_addr_t                t1_line_i,
    // op at T2 and its reads, registered at T1
    input  l2_set_t                   t2_set_i,
    input  line_addr_t                t2_line_i,
    input  l2_tag_word_t [L2Ways-1:0] ram_words_i,
    input  l2_way_mask_t              ram_hit_i,
    input  logic                      ram_ce_i,
    input  logic                      ram_ue_i,
    input  logic         [ PlruW-1:0] ram_plru_i,
    input  mshr_mask_t                mshr_match_i,
    input  l2_way_mask_t              reserved_i,
    input  mshr_mask_t                mshr_usable_i,
    input  wb_mask_t                  wb_match_i,
    // writes of the op at T2
    input  logic                      row_write_i,
    input  l2_tag_word_t [L2Ways-1:0] row_words_i,
    input  logic                      plru_write_i,
    input  logic         [ PlruW-1:0] plru_bits_i,
    input  logic                      mshr_alloc_valid_i,
    input  mshr_t                     mshr_alloc_id_i,
    input  l2_way_t                   mshr_alloc_way_i,
    input  logic                      wb_alloc_valid_i,
    input  wb_alloc_t                 wb_alloc_i,
    // live views
    input  mshr_mask_t                mshr_valid_i,
    input  mshr_mask_t                installed_i,
    input  wb_mask_t                  wb_valid_i,
    input  l2_state_e    [ NumWb-1:0] wb_state_i,
    input  wb_mask_t                  wb_copy_busy_i,
    input  wb_mask_t                  wb_poison_i,
    // newest state seen by the op at T2
    output logic                      bypassed_o,
    output l2_tag_word_t [L2Ways-1:0] words_o,
    output l2_way_mask_t              hit_o,
    output logic                      ce_o,
    output logic                      ue_o,
    output logic         [ PlruW-1:0] plru_o,
    output mshr_mask_t                mshr_active_o,       // outstanding for the line
    output l2_way_mask_t              reserved_o,
    output mshr_mask_t                mshr_usable_o,
    output wb_mask_t                  wb_hit_o,
    output l2_state_e    [ NumWb-1:0] wb_state_o,
    output wb_mask_t                  wb_busy_o,
    output wb_mask_t                  wb_poison_o
);

  // SET COMPARES
  // The op at T1 is compared with the op at T2, whose writes it meets as the last writes when
  // it reaches T2, and with the last writes, which are then one cycle older.
  logic                      same_last_q;
  logic                      same_older_q;
  logic                      line_last_q;

  // LAST WRITES
  logic                      last_row_q;
  logic                      last_plru_q;
  logic                      older_plru_q;
  l2_set_t                   last_set_q;
  l2_tag_word_t [L2Ways-1:0] last_words_q;
  logic         [ PlruW-1:0] last_bits_q;
  logic         [ PlruW-1:0] older_bits_q;
  logic                      last_mshr_q;
  mshr_t                     last_mshr_id_q;
  l2_way_t                   last_mshr_way_q;
  logic                      last_wb_q;
  wb_t                       last_wb_id_q;
  l2_tag_t                   last_wb_tag_q;
  l2_state_e                 last_wb_state_q;
  logic                      last_wb_poison_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      same_last_q     <= 1'b0;
      same_older_q    <= 1'b0;
      line_last_q     <= 1'b0;
      last_row_q      <= 1'b0;
      last_plru_q     <= 1'b0;
      older_plru_q    <= 1'b0;
      last_set_q      <= '0;
      last_mshr_q     <= 1'b0;
      last_mshr_id_q  <= '0;
      last_mshr_way_q <= '0;
      last_wb_q       <= 1'b0;
      last_wb_id_q    <= '0;
    end else begin
      same_last_q     <= t1_set_i == t2_set_i;
      same_older_q    <= t1_set_i == last_set_q;
      line_last_q     <= t1_line_i == t2_line_i;
      last_row_q      <= row_write_i && init_done_i;
      last_plru_q     <= plru_write_i && init_done_i;
      older_plru_q    <= last_plru_q;
      last_set_q      <= t2_set_i;
      last_mshr_q     <= mshr_alloc_valid_i;
      last_mshr_id_q  <= mshr_alloc_id_i;
      last_mshr_way_q <= mshr_alloc_way_i;
      last_wb_q       <= wb_alloc_valid_i;
      last_wb_id_q    <= wb_alloc_i.wb;
    end
  end

  always_ff @(posedge clk_i) begin
    last_words_q     <= row_words_i;
    last_bits_q      <= plru_bits_i;
    older_bits_q     <= last_bits_q;
    last_wb_tag_q    <= line_tag(wb_alloc_i.addr);
    last_wb_state_q  <= wb_alloc_i.state;
    last_wb_poison_q <= wb_alloc_i.poison;
  end

  // ROW
  // A replaced read has no error of its own, since the written row was encoded afresh.
  l2_tag_t      t2_tag;
  l2_way_mask_t last_hit;

  assign t2_tag = line_tag(t2_line_i);

  for (genvar way = 0; way < L2Ways; way++) begin : g_hit
    assign last_hit[way] = (last_words_q[way].state != L2_I) && (last_words_q[way].tag == t2_tag);
  end

  assign bypassed_o = last_row_q && same_last_q;
  assign words_o    = bypassed_o ? last_words_q : ram_words_i;
  assign hit_o      = bypassed_o ? last_hit : ram_hit_i;
  assign ce_o       = !bypassed_o && ram_ce_i;
  assign ue_o       = !bypassed_o && ram_ue_i;

  // PLRU
  always_comb begin
    if (last_plru_q && same_last_q) begin
      plru_o = last_bits_q;
    end else if (older_plru_q && same_older_q) begin
      plru_o = older_bits_q;
    end else begin
      plru_o = ram_plru_i;
    end
  end

  // MSHR CAM
  // An MSHR that has installed its fill only waits for its COMP_ACK, so the line is the array's.
  mshr_mask_t   last_mshr_mask;
  l2_way_mask_t last_way_mask;

  assign last_mshr_mask = last_mshr_q ? mshr_mask_t'(1) << last_mshr_id_q : '0;
  assign last_way_mask = (last_mshr_q && same_last_q) ? l2_way_mask_t'(1) << last_mshr_way_q : '0;

  assign mshr_active_o = (mshr_match_i & mshr_valid_i & ~installed_i) |
      (line_last_q ? last_mshr_mask : '0);
  assign reserved_o = reserved_i | last_way_mask;
  assign mshr_usable_o = mshr_usable_i & ~last_mshr_mask;

  // WRITEBACK CAM
  // A victim moved out by the op just ahead is in the writeback buffer for this op, with its copy
  // under way, although the CAM read at T1 missed it.
  wb_mask_t last_wb_mask;
  logic     last_wb_hit;

  assign last_wb_mask = last_wb_q ? wb_mask_t'(1) << last_wb_id_q : '0;
  assign last_wb_hit = last_wb_q && same_last_q && (last_wb_tag_q == t2_tag);

  assign wb_hit_o = (wb_match_i & wb_valid_i & ~last_wb_mask) | (last_wb_hit ? last_wb_mask : '0);

  always_comb begin
    wb_state_o  = wb_state_i;
    wb_busy_o   = wb_copy_busy_i | last_wb_mask;
    wb_poison_o = wb_poison_i;
    if (last_wb_q) begin
      wb_state_o[last_wb_id_q]  = last_wb_state_q;
      wb_poison_o[last_wb_id_q] = last_wb_poison_q;
    end
  end

  // ASSERTIONS
  `WF_ASSERT_IMPLIES(BypassAfterSweep, last_row_q, init_done_i)
  `WF_ASSERT_IMPLIES(SameSetKnown, t2_valid_i, same_last_q == (last_set_q == t2_set_i))
  `WF_ASSERT_NEVER(TwoHitWays, t2_valid_i && !ue_o && ((hit_o & (hit_o - l2_way_mask_t'(1))) != '0))
  `WF_ASSERT_NEVER(TwoWbHits, t2_valid_i && ((wb_hit_o & (wb_hit_o - wb_mask_t'(1))) != '0))
  `WF_ASSERT_NEVER(TwoActiveMshrs,
                   t2_valid_i && ((mshr_active_o & (mshr_active_o - mshr_mask_t'(1))) != '0))
  `WF_ASSERT_NEVER(ArrayAndWbHit, t2_valid_i && !ue_o && (hit_o != '0) && (wb_hit_o != '0))

endmodule
