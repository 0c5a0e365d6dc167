// Cover points of the test plan inside the filter pipeline: protocol rows, ECC and lost lines.
module wf_tb_cover_filter
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input logic           clk_i,
    input logic           rst_ni,
    // D stage
    input logic           d_valid_i,
    input way_mask_t      tag_ce_i,
    input way_mask_t      tag_ue_i,
    input way_mask_t      state_ce_i,
    input way_mask_t      state_ue_i,
    input logic           parity_ce_i,
    input logic           parity_ue_i,
    input logic           rebuild_ok_i,
    // C stage
    input logic           c_valid_i,
    input logic           res_valid_i,
    input sf_result_t     res_i,
    input lost_count_t    lost_count_i,
    input logic           cur_valid_i,
    input sf_state_word_t cur_i,
    input logic           owner_is_req_i,
    input logic           upg_exact_i,
    input logic           fwd_failed_i,
    input logic           hit_unknown_i,
    input logic           use_rebuilt_i,
    input logic           rebuilt_valid_i,
    input logic           into_lost_i,
    input logic           found_lost_i,
    input logic           rcv_write_i,
    input logic           commit_i,
    input logic           need_alloc_i,
    input logic           need_reuse_i,
    input logic           need_victim_i,
    input logic           invalid_any_i
);

  // PROTOCOL TABLE ROWS
  // Operation, entry found and completion of every request committed.
  typedef enum int {
    ROW_NONE,
    ROW_GETS_NONE,
    ROW_GETS_S,
    ROW_GETS_OWNER_E,
    ROW_GETS_OWNER_S,
    ROW_GETS_OTHER_FWD,
    ROW_GETS_OTHER_FAILED,
    ROW_GETX_NONE,
    ROW_GETX_S,
    ROW_GETX_OWNER,
    ROW_GETX_OTHER_FWD,
    ROW_GETX_OTHER_FAILED,
    ROW_UPG_EXACT,
    ROW_UPG_AS_GETX_DAT,
    ROW_UPG_AS_GETX_FWD,
    ROW_PUTX_OWNER_EM,
    ROW_PUTX_OWNER_O,
    ROW_PUTX_STALE_NONE,
    ROW_PUTX_STALE_OTHER
  } row_e;

  logic has_owner;
  logic committed;
  row_e row;

  assign has_owner = cur_valid_i && cur_i.state inside {SF_EM, SF_O};
  assign committed = rst_ni && c_valid_i && res_valid_i && res_i.outcome == RES_DONE &&
      res_i.op != REQ_RCV;

  always_comb begin
    row = ROW_NONE;
    case (res_i.op)
      REQ_GETS:
      if (!cur_valid_i) row = ROW_GETS_NONE;
      else if (!has_owner) row = ROW_GETS_S;
      else if (owner_is_req_i) row = res_i.grant == GRANT_E ? ROW_GETS_OWNER_E : ROW_GETS_OWNER_S;
      else row = fwd_failed_i ? ROW_GETS_OTHER_FAILED : ROW_GETS_OTHER_FWD;
      REQ_GETX:
      if (!cur_valid_i) row = ROW_GETX_NONE;
      else if (!has_owner) row = ROW_GETX_S;
      else if (owner_is_req_i) row = ROW_GETX_OWNER;
      else row = fwd_failed_i ? ROW_GETX_OTHER_FAILED : ROW_GETX_OTHER_FWD;
      REQ_UPG:
      if (upg_exact_i) row = ROW_UPG_EXACT;
      else row = res_i.cpl == CPL_FWD ? ROW_UPG_AS_GETX_FWD : ROW_UPG_AS_GETX_DAT;
      REQ_PUTX:
      if (res_i.cpl == CPL_WB_GO) row = cur_i.state == SF_EM ? ROW_PUTX_OWNER_EM : ROW_PUTX_OWNER_O;
      else row = cur_valid_i ? ROW_PUTX_STALE_OTHER : ROW_PUTX_STALE_NONE;
      default: ;
    endcase
  end

  covergroup cg_protocol @(posedge clk_i);
    row: coverpoint row iff (committed) {
      bins gets_none_dat_e = {ROW_GETS_NONE};
      bins gets_s_dat_s = {ROW_GETS_S};
      bins gets_owner_dat_e = {ROW_GETS_OWNER_E};
      bins gets_owner_dat_s = {ROW_GETS_OWNER_S};
      bins gets_other_fwd_s = {ROW_GETS_OTHER_FWD};
      bins gets_other_failed = {ROW_GETS_OTHER_FAILED};
      bins getx_none_dat_m = {ROW_GETX_NONE};
      bins getx_s_inv_dat_m = {ROW_GETX_S};
      bins getx_owner_dat_m = {ROW_GETX_OWNER};
      bins getx_other_fwd_x = {ROW_GETX_OTHER_FWD};
      bins getx_other_failed = {ROW_GETX_OTHER_FAILED};
      bins upg_exact_comp_upg = {ROW_UPG_EXACT};
      bins upg_as_getx_dat_m = {ROW_UPG_AS_GETX_DAT};
      bins upg_as_getx_fwd_x = {ROW_UPG_AS_GETX_FWD};
      bins putx_owner_em_wb_go = {ROW_PUTX_OWNER_EM};
      bins putx_owner_o_wb_go = {ROW_PUTX_OWNER_O};
      bins putx_none_wb_stale = {ROW_PUTX_STALE_NONE};
      bins putx_other_wb_stale = {ROW_PUTX_STALE_OTHER};
    }
    // Requests replayed with a rebuilt entry follow the same table.
    rebuilt: coverpoint res_i.op iff (committed && res_i.kind == OP_REBUILD) {
      bins gets = {REQ_GETS}; bins getx = {REQ_GETX}; bins upg = {REQ_UPG}; bins putx = {REQ_PUTX};
    }
  endgroup

  // ECC RESULTS BY WORD
  // One result per word kind and row read, the worst of its ways.
  typedef enum int {
    ECC_CLEAN,
    ECC_CORRECTED,
    ECC_REBUILT,
    ECC_UNCORRECTABLE
  } ecc_e;

  ecc_e tag_result;
  ecc_e state_result;
  ecc_e parity_result;

  assign tag_result = tag_ue_i != '0 ? (rebuild_ok_i ? ECC_REBUILT : ECC_UNCORRECTABLE) :
      tag_ce_i != '0 ? ECC_CORRECTED : ECC_CLEAN;
  assign state_result = state_ue_i != '0 ? ECC_UNCORRECTABLE :
      state_ce_i != '0 ? ECC_CORRECTED : ECC_CLEAN;
  assign parity_result = parity_ue_i ? ECC_UNCORRECTABLE : parity_ce_i ? ECC_CORRECTED : ECC_CLEAN;

  covergroup cg_ecc @(posedge clk_i);
    tag: coverpoint tag_result iff (rst_ni && d_valid_i) {
      bins clean = {ECC_CLEAN};
      bins corrected = {ECC_CORRECTED};
      bins rebuilt = {ECC_REBUILT};
      bins uncorrectable = {ECC_UNCORRECTABLE};
    }
    state: coverpoint state_result iff (rst_ni && d_valid_i) {
      bins clean = {ECC_CLEAN};
      bins corrected = {ECC_CORRECTED};
      bins uncorrectable = {ECC_UNCORRECTABLE};
    }
    parity: coverpoint parity_result iff (rst_ni && d_valid_i) {
      bins clean = {ECC_CLEAN};
      bins corrected = {ECC_CORRECTED};
      bins uncorrectable = {ECC_UNCORRECTABLE};
    }
  endgroup

  // A state word lost to ECC is rebuilt by a recovery, from a request or a recovery tracker.
  ecc_state_rebuilt :
  cover property (@(posedge clk_i) committed && res_i.kind == OP_REBUILD && res_i.op != REQ_RCV &&
                  hit_unknown_i && use_rebuilt_i && rebuilt_valid_i);
  ecc_state_rebuilt_rcv :
  cover property (@(posedge clk_i) rst_ni && c_valid_i && commit_i && rcv_write_i && rebuilt_valid_i);
  ecc_state_invalidated_rcv :
  cover property (@(posedge clk_i) rst_ni && c_valid_i && commit_i && rcv_write_i && !rebuilt_valid_i);

  // LOST LINES AND RECOVERY
  covergroup cg_lost @(posedge clk_i);
    count: coverpoint lost_count_i iff (rst_ni && c_valid_i && res_valid_i) {
      bins zero = {0};
      bins one = {1};
      bins between = {[2 : LostCountMax - 1]};
      bins max = {LostCountMax};
    }
  endgroup

  rebuild_unknown_no_holder :
  cover property (@(posedge clk_i) committed && res_i.kind == OP_REBUILD && hit_unknown_i && !rebuilt_valid_i);
  rebuild_into_lost :
  cover property (@(posedge clk_i) committed && into_lost_i);
  rebuild_count_down :
  cover property (@(posedge clk_i) committed && found_lost_i && !into_lost_i &&
                  lost_count_i != '0 && lost_count_i != LostCountMax);
  rebuild_miss_no_holder :
  cover property (@(posedge clk_i) committed && res_i.kind == OP_REBUILD && !cur_valid_i && !rebuilt_valid_i);

  // TARGET WAY OF AN ALLOCATION
  way_invalid :
  cover property (@(posedge clk_i) committed && need_alloc_i && invalid_any_i);
  way_lost_reuse :
  cover property (@(posedge clk_i) committed && need_reuse_i);
  way_victim :
  cover property (@(posedge clk_i) committed && need_victim_i);

  cg_protocol protocol_cover = new();
  cg_ecc      ecc_cover = new();
  cg_lost     lost_cover = new();

endmodule

// The decoder and the commit decision are read through their instances in the pipeline.
bind wf_sf_pipeline wf_tb_cover_filter u_cover_filter (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .d_valid_i      (d_valid_q),
    .tag_ce_i       (u_decode.tag_ce),
    .tag_ue_i       (u_decode.tag_ue),
    .state_ce_i     (u_decode.state_ce),
    .state_ue_i     (u_decode.state_ue),
    .parity_ce_i    (u_decode.parity_ce),
    .parity_ue_i    (u_decode.parity_ue),
    .rebuild_ok_i   (u_decode.rebuild_ok),
    .c_valid_i      (c_valid_q),
    .res_valid_i    (dec_res_valid),
    .res_i          (dec_res),
    .lost_count_i   (u_decide.lost_count_i),
    .cur_valid_i    (u_decide.cur_valid),
    .cur_i          (u_decide.cur),
    .owner_is_req_i (u_decide.owner_is_req),
    .upg_exact_i    (u_decide.upg_exact),
    .fwd_failed_i   (u_decide.fwd_failed),
    .hit_unknown_i  (u_decide.hit_unknown),
    .use_rebuilt_i  (u_decide.use_rebuilt),
    .rebuilt_valid_i(u_decide.rebuilt_valid_i),
    .into_lost_i    (u_decide.into_lost),
    .found_lost_i   (u_decide.found_lost),
    .rcv_write_i    (u_decide.rcv_write),
    .commit_i       (u_decide.commit_o),
    .need_alloc_i   (u_decide.need_alloc),
    .need_reuse_i   (u_decide.need_reuse),
    .need_victim_i  (u_decide.need_victim),
    .invalid_any_i  (u_decide.invalid_any)
);
