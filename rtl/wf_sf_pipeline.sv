// Snoop-filter pipeline: init sweep, entrance, read (E), decode (D), commit (C) and write (W).
`include "wf_assert.svh"

module wf_sf_pipeline
  import wf_cfg_pkg::*;
  import wf_pkg::*;
(
    input  logic            clk_i,
    input  logic            rst_ni,
    output logic            init_done_o,
    input  logic            new_op_valid_i,
    input  sf_op_t          new_op_i,
    output logic            new_op_ready_o,
    input  logic            rpl_valid_i,
    input  sf_op_t          rpl_op_i,
    output logic            rpl_ready_o,
    input  logic            maint_valid_i,
    input  sf_op_t          maint_op_i,
    output logic            maint_ready_o,
    output logic            issue_valid_o,
    output trk_t            issue_trk_o,
    output set_t            held_set_o,
    input  way_mask_t       held_ways_i,
    input  logic            binv_avail_i,
    input  trk_t            binv_trk_i,
    input  trk_mask_t       parked_i,
    input  agent_mask_t     failed_mask_i,
    output logic            res_valid_o,
    output sf_result_t      res_o,
    output logic            dbg_valid_o,
    output sf_debug_entry_t dbg_entry_o,
    input  logic            inj_valid_i,
    input  ecc_word_e       inj_word_i,
    input  logic            inj_double_i,
    output logic            inj_done_o,
    output logic            sf_write_o,
    output logic            err_valid_o,
    output err_evt_t        err_o,
    output logic            rcv_post_valid_o,
    output local_addr_t     rcv_post_addr_o
);

  localparam int unsigned TagCodeW = TagWordW + TagCheckW;
  localparam int unsigned StateCodeW = StateWordW + StateCheckW;
  localparam int unsigned ParityCodeW = ParityWordW + ParityCheckW;
  localparam int unsigned TagRowW = SfWays * TagCodeW + ParityCodeW;
  localparam int unsigned StateRowW = SfWays * StateCodeW;
  localparam int unsigned PlruW = SfWays - 1;

  typedef sf_tag_word_t [SfWays-1:0] tag_row_t;
  typedef sf_state_word_t [SfWays-1:0] state_row_t;
  typedef logic [PlruW-1:0] plru_t;
  typedef logic [BankW-1:0] bank_t;
  typedef logic [RowW-1:0] row_t;

  // INITIALIZATION SWEEP
  logic init_done_q;
  row_t sweep_row_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      sweep_row_q <= '0;
    end else if (!init_done_q) begin
      sweep_row_q <= sweep_row_q + row_t'(1);
      if (sweep_row_q == row_t'(RowsPerBank - 1)) begin
        init_done_q <= 1'b1;
      end
    end
  end

  assign init_done_o = init_done_q;

  // STAGE REGISTERS
  logic                          d_valid_q;
  sf_op_t                        d_op_q;

  logic                          c_valid_q;
  sf_op_t                        c_op_q;
  logic                          c_race_q;
  trk_t                          c_race_trk_q;
  way_mask_t                     c_held_q;
  tag_row_t                      c_tags_q;
  state_row_t                    c_states_q;
  plru_t                         c_plru_q;
  lost_count_t                   c_count_q;
  way_mask_t                     c_hit_q;
  way_mask_t                     c_tag_clean_q;
  way_mask_t                     c_ue_ways_q;
  logic                          c_fix_q;
  logic                          c_err_valid_q;
  err_class_e                    c_err_cls_q;
  ecc_word_e                     c_err_word_q;
  way_t                          c_err_way_q;
  logic           [         7:0] c_err_syndrome_q;
  logic                          c_rebuilt_valid_q;
  sf_state_word_t                c_rebuilt_q;

  logic                          w_valid_q;  // a row write is due
  set_t                          w_set_q;
  tag_row_t                      w_tags_q;
  state_row_t                    w_states_q;
  plru_t                         w_plru_q;
  lost_count_t                   w_count_q;
  logic                          w_hold_q;  // a tracker committed way w_way_q
  way_t                          w_way_q;

  logic                          res_valid_q;
  sf_result_t                    res_q;

  // ENTRANCE
  // Replay beats a new request, which beats maintenance; an op whose bank is written this cycle
  // waits and lets a lower-priority op to another bank go.
  logic           [NumBanks-1:0] bank_written;
  logic                          rpl_ok;
  logic                          new_ok;
  logic                          maint_ok;
  logic                          rpl_take;
  logic                          new_take;
  logic                          maint_take;
  logic                          e_valid;
  sf_op_t                        e_op;
  bank_t                         e_bank;

  always_comb begin
    bank_written = '0;
    bank_written[set_bank(w_set_q)] = w_valid_q;
  end

  assign rpl_ok = init_done_q && !bank_written[set_bank(local_set(rpl_op_i.addr))];
  assign rpl_take = rpl_valid_i && rpl_ok;
  assign new_ok = init_done_q && !rpl_take && !bank_written[set_bank(local_set(new_op_i.addr))];
  assign new_take = new_op_valid_i && new_ok;
  assign maint_ok = init_done_q && !rpl_take && !new_take && !bank_written[set_bank(
      local_set(maint_op_i.addr)
  )];
  assign maint_take = maint_valid_i && maint_ok;

  assign rpl_ready_o = rpl_ok;
  assign new_op_ready_o = new_ok;
  assign maint_ready_o = maint_ok;

  assign e_valid = rpl_take || new_take || maint_take;
  assign e_op = rpl_take ? rpl_op_i : new_take ? new_op_i : maint_op_i;
  assign e_bank = set_bank(local_set(e_op.addr));

  assign issue_valid_o = rpl_take || new_take;
  assign issue_trk_o = rpl_take ? rpl_op_i.trk : new_op_i.trk;

  // BANKS
  logic  [  TagRowW-1:0]                tag_wdata;
  logic  [StateRowW-1:0]                state_wdata;
  plru_t                                plru_wdata;
  logic  [ NumBanks-1:0][  TagRowW-1:0] tag_rdata;
  logic  [ NumBanks-1:0][StateRowW-1:0] state_rdata;
  plru_t [ NumBanks-1:0]                plru_rdata;
  logic  [ NumBanks-1:0]                bank_read;
  logic  [ NumBanks-1:0]                bank_write;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank
    row_t row;

    assign bank_read[bank] = e_valid && (e_bank == bank_t'(bank));
    assign bank_write[bank] = !init_done_q || bank_written[bank];
    assign row = !init_done_q ? sweep_row_q : bank_written[bank] ? set_row(
        w_set_q
    ) : set_row(
        local_set(e_op.addr)
    );

    wf_sf_bank #(
        .TagRowW  (TagRowW),
        .StateRowW(StateRowW),
        .PlruW    (PlruW)
    ) u_bank (
        .clk_i        (clk_i),
        .en_i         (bank_read[bank] || bank_write[bank]),
        .we_i         (bank_write[bank]),
        .row_i        (row),
        .tag_wdata_i  (tag_wdata),
        .state_wdata_i(state_wdata),
        .plru_wdata_i (plru_wdata),
        .tag_rdata_o  (tag_rdata[bank]),
        .state_rdata_o(state_rdata[bank]),
        .plru_rdata_o (plru_rdata[bank])
    );
  end

  // E TO D
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      d_op_q    <= '0;
    end else begin
      d_valid_q <= e_valid;
      if (e_valid) begin
        d_op_q <= e_op;
      end
    end
  end

  // D: DECODE AND TAG COMPARE
  // A bank that was not read gives zero, so the row read is the OR of the banks.
  logic  [  TagRowW-1:0] d_tag_row;
  logic  [StateRowW-1:0] d_state_row;
  plru_t                 d_plru;

  always_comb begin
    d_tag_row   = '0;
    d_state_row = '0;
    d_plru      = '0;
    for (int unsigned bank = 0; bank < NumBanks; bank++) begin
      d_tag_row |= tag_rdata[bank];
      d_state_row |= state_rdata[bank];
      d_plru |= plru_rdata[bank];
    end
  end

  tag_row_t          d_tags;
  state_row_t        d_states;
  way_mask_t         d_hit;
  way_mask_t         d_tag_clean;
  way_mask_t         d_ue_ways;
  lost_count_t       d_count;
  logic              d_fix;
  logic              d_err_valid;
  err_class_e        d_err_cls;
  ecc_word_e         d_err_word;
  way_t              d_err_way;
  logic        [7:0] d_err_syndrome;

  assign held_set_o = local_set(d_op_q.addr);

  wf_sf_decode u_decode (
      .tag_row_i     (d_tag_row),
      .state_row_i   (d_state_row),
      .tag_i         (local_tag(d_op_q.addr)),
      .tags_o        (d_tags),
      .states_o      (d_states),
      .hit_o         (d_hit),
      .tag_clean_o   (d_tag_clean),
      .ue_ways_o     (d_ue_ways),
      .lost_count_o  (d_count),
      .fix_o         (d_fix),
      .err_valid_o   (d_err_valid),
      .err_cls_o     (d_err_cls),
      .err_word_o    (d_err_word),
      .err_way_o     (d_err_way),
      .err_syndrome_o(d_err_syndrome)
  );

  // Rebuilt entry of an OP_REBUILD: the owner's answer does not change the state written, because
  // O and EM differ only by the sharers left after the owner is taken out.
  agent_mask_t    rebuild_sharers;
  logic           d_rebuilt_valid;
  sf_state_word_t d_rebuilt;
  sharer_t        rebuild_add_unused;
  sharer_t        rebuild_remove_unused;
  logic           rebuild_listed_unused;
  agent_mask_t    rebuild_expand_unused;
  agent_mask_t    rebuild_broadcast_unused;
  sharer_t        rebuild_encoded;

  assign rebuild_sharers = d_op_q.rebuild_holders &
      ~(d_op_q.rebuild_owner_valid ? agent_mask_t'(1) << d_op_q.rebuild_owner : '0);
  assign d_rebuilt_valid = (d_op_q.rebuild_holders != '0) || d_op_q.rebuild_owner_valid;

  wf_sharer_codec u_rebuild_codec (
      .sharers_i  ('0),
      .agent_i    (d_op_q.rebuild_owner),
      .mask_i     (rebuild_sharers),
      .add_o      (rebuild_add_unused),
      .remove_o   (rebuild_remove_unused),
      .listed_o   (rebuild_listed_unused),
      .expand_o   (rebuild_expand_unused),
      .broadcast_o(rebuild_broadcast_unused),
      .encode_o   (rebuild_encoded)
  );

  always_comb begin
    d_rebuilt = '0;
    d_rebuilt.sharers = rebuild_encoded;
    if (d_op_q.rebuild_owner_valid) begin
      d_rebuilt.state = (rebuild_sharers != '0) ? SF_O : SF_EM;
      d_rebuilt.owner = d_op_q.rebuild_owner;
    end else begin
      d_rebuilt.state = SF_S;
    end
  end

  // VICTIM RACE
  // The result register holds the victim committed last cycle, when the op now in D was in E
  // and the op now in C was in D. Ops entering later are caught by parked_i.
  logic d_victim_match;
  logic c_victim_match;

  assign d_victim_match = res_valid_q && res_q.binv_valid && (res_q.binv_addr == d_op_q.addr);
  assign c_victim_match = res_valid_q && res_q.binv_valid && (res_q.binv_addr == c_op_q.addr);

  // D TO C
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q     <= 1'b0;
      c_op_q        <= '0;
      c_race_q      <= 1'b0;
      c_race_trk_q  <= '0;
      c_err_valid_q <= 1'b0;
      c_fix_q       <= 1'b0;
    end else begin
      c_valid_q <= d_valid_q;
      if (d_valid_q) begin
        c_op_q        <= d_op_q;
        c_race_q      <= d_victim_match;
        c_race_trk_q  <= res_q.binv_trk;
        c_err_valid_q <= d_err_valid;
        c_fix_q       <= d_fix;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (d_valid_q) begin
      c_held_q          <= held_ways_i;
      c_tags_q          <= d_tags;
      c_states_q        <= d_states;
      c_plru_q          <= d_plru;
      c_count_q         <= d_count;
      c_hit_q           <= d_hit;
      c_tag_clean_q     <= d_tag_clean;
      c_ue_ways_q       <= d_ue_ways;
      c_err_cls_q       <= d_err_cls;
      c_err_word_q      <= d_err_word;
      c_err_way_q       <= d_err_way;
      c_err_syndrome_q  <= d_err_syndrome;
      c_rebuilt_valid_q <= d_rebuilt_valid;
      c_rebuilt_q       <= d_rebuilt;
    end
  end

  // C: SAME-SET BYPASS
  set_t        c_set;
  tag_t        c_tag;
  logic        bypassed;
  tag_row_t    m_tags;
  state_row_t  m_states;
  plru_t       m_plru;
  lost_count_t m_count;
  way_mask_t   m_hit;
  way_mask_t   excluded;

  assign c_set = local_set(c_op_q.addr);
  assign c_tag = local_tag(c_op_q.addr);

  wf_sf_bypass u_bypass (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .init_done_i    (init_done_q),
      .d_set_i        (local_set(d_op_q.addr)),
      .c_valid_i      (c_valid_q),
      .c_set_i        (c_set),
      .c_tag_i        (c_tag),
      .ram_tags_i     (c_tags_q),
      .ram_states_i   (c_states_q),
      .ram_plru_i     (c_plru_q),
      .ram_count_i    (c_count_q),
      .ram_hit_i      (c_hit_q),
      .ram_tag_clean_i(c_tag_clean_q),
      .held_i         (c_held_q),
      .w_valid_i      (w_valid_q),
      .w_set_i        (w_set_q),
      .w_tags_i       (w_tags_q),
      .w_states_i     (w_states_q),
      .w_plru_i       (w_plru_q),
      .w_count_i      (w_count_q),
      .w_hold_i       (w_hold_q),
      .w_way_i        (w_way_q),
      .bypassed_o     (bypassed),
      .tags_o         (m_tags),
      .states_o       (m_states),
      .plru_o         (m_plru),
      .count_o        (m_count),
      .hit_o          (m_hit),
      .excluded_o     (excluded)
  );

  // C: COMMIT
  logic           c_race;
  logic           dec_res_valid;
  sf_result_t     dec_res;
  logic           commit;
  logic           entry_write;
  way_t           entry_way;
  sf_tag_word_t   entry_tag;
  sf_state_word_t entry_state;
  plru_t          c_plru_new;
  lost_count_t    c_count_new;
  logic           c_post;
  local_addr_t    c_post_addr;
  logic           c_write;

  assign c_race = c_race_q || c_victim_match;

  wf_sf_decide u_decide (
      .op_i           (c_op_q),
      .tags_i         (m_tags),
      .states_i       (m_states),
      .plru_i         (m_plru),
      .lost_count_i   (m_count),
      .hit_i          (m_hit),
      .excluded_i     (excluded),
      .rebuilt_valid_i(c_rebuilt_valid_q),
      .rebuilt_i      (c_rebuilt_q),
      .race_i         (c_race),
      .race_trk_i     (c_race_q ? c_race_trk_q : res_q.binv_trk),
      .parked_i       (parked_i[c_op_q.trk]),
      .binv_avail_i   (binv_avail_i),
      .binv_trk_i     (binv_trk_i),
      .failed_mask_i  (failed_mask_i),
      .res_valid_o    (dec_res_valid),
      .res_o          (dec_res),
      .commit_o       (commit),
      .entry_write_o  (entry_write),
      .entry_way_o    (entry_way),
      .entry_tag_o    (entry_tag),
      .entry_state_o  (entry_state),
      .plru_o         (c_plru_new),
      .lost_count_o   (c_count_new),
      .post_o         (c_post),
      .post_addr_o    (c_post_addr)
  );

  assign c_write = c_valid_q && (commit || (c_fix_q && !bypassed));

  // C TO W
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      w_valid_q <= 1'b0;
      w_set_q   <= '0;
      w_hold_q  <= 1'b0;
      w_way_q   <= '0;
    end else begin
      w_valid_q <= c_write;
      if (c_write) begin
        w_set_q  <= c_set;
        w_hold_q <= entry_write;
        w_way_q  <= entry_write ? entry_way : '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (c_write) begin
      w_tags_q   <= m_tags;
      w_states_q <= m_states;
      w_plru_q   <= c_plru_new;
      w_count_q  <= c_count_new;
      if (entry_write) begin
        w_tags_q[entry_way]   <= entry_tag;
        w_states_q[entry_way] <= entry_state;
      end
    end
  end

  // RESULT, ERROR AND DEBUG OUTPUTS
  logic            err_valid_q;
  err_evt_t        err_q;
  logic            dbg_valid_q;
  sf_debug_entry_t dbg_q;
  logic            post_valid_q;
  local_addr_t     post_addr_q;
  way_t            dbg_way;

  assign dbg_way = c_op_q.trk[WayW-1:0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      res_valid_q  <= 1'b0;
      res_q        <= '0;
      err_valid_q  <= 1'b0;
      err_q        <= '0;
      dbg_valid_q  <= 1'b0;
      dbg_q        <= '0;
      post_valid_q <= 1'b0;
      post_addr_q  <= '0;
    end else begin
      res_valid_q <= c_valid_q && dec_res_valid;
      if (c_valid_q && dec_res_valid) begin
        res_q <= dec_res;
      end

      err_valid_q <= c_valid_q && c_err_valid_q && !bypassed;
      if (c_valid_q && c_err_valid_q && !bypassed) begin
        err_q.cls      <= c_err_cls_q;
        err_q.word     <= c_err_word_q;
        err_q.set      <= c_set;
        err_q.way      <= c_err_way_q;
        err_q.syndrome <= c_err_syndrome_q;
        err_q.addr     <= local_line({c_tags_q[c_err_way_q].tag, c_set}, '0);
        err_q.agent    <= c_op_q.agent;
        err_q.idx      <= home_idx_t'(c_op_q.trk);
      end

      dbg_valid_q <= c_valid_q && (c_op_q.kind == OP_DEBUG);
      if (c_valid_q && (c_op_q.kind == OP_DEBUG)) begin
        dbg_q.tag_valid     <= m_tags[dbg_way].valid;
        dbg_q.tag_lost      <= m_tags[dbg_way].lost;
        dbg_q.tag           <= m_tags[dbg_way].tag;
        dbg_q.state         <= m_states[dbg_way];
        dbg_q.uncorrectable <= c_ue_ways_q[dbg_way] && !bypassed;
        dbg_q.lost_count    <= m_count;
      end

      post_valid_q <= c_valid_q && c_post;
      if (c_valid_q && c_post) begin
        post_addr_q <= c_post_addr;
      end
    end
  end

  assign res_valid_o      = res_valid_q;
  assign res_o            = res_q;
  assign err_valid_o      = err_valid_q;
  assign err_o            = err_q;
  assign dbg_valid_o      = dbg_valid_q;
  assign dbg_entry_o      = dbg_q;

  // A post leaves in the cycle of the op's result, or for a scrub in the cycle after its C stage.
  assign rcv_post_valid_o = post_valid_q;
  assign rcv_post_addr_o  = post_addr_q;

  // W: ENCODE AND WRITE
  // Injection applies once per request: after one write it waits for inj_valid_i to drop.
  logic inj_block_q;
  logic inj_done_q;
  logic inj_apply;

  assign inj_apply = inj_valid_i && !inj_block_q && w_valid_q && init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inj_block_q <= 1'b0;
      inj_done_q  <= 1'b0;
    end else begin
      inj_done_q <= inj_apply;
      if (inj_apply) begin
        inj_block_q <= 1'b1;
      end else if (!inj_valid_i) begin
        inj_block_q <= 1'b0;
      end
    end
  end

  assign inj_done_o = inj_done_q;
  assign sf_write_o = w_valid_q && init_done_q;

  // The sweep writes the code of the all-invalid row, selected after the encoders so that the
  // write data path starts at the W registers.
  logic [  TagRowW-1:0] row_tag_code;
  logic [StateRowW-1:0] row_state_code;
  logic [  TagRowW-1:0] empty_tag_code;
  logic [StateRowW-1:0] empty_state_code;

  wf_sf_encode u_encode (
      .tags_i      (w_tags_q),
      .states_i    (w_states_q),
      .lost_count_i(w_count_q),
      .inj_i       (inj_apply),
      .inj_word_i  (inj_word_i),
      .inj_double_i(inj_double_i),
      .inj_way_i   (w_way_q),
      .tag_row_o   (row_tag_code),
      .state_row_o (row_state_code)
  );

  wf_sf_encode u_empty_encode (
      .tags_i      (tag_row_t'('0)),
      .states_i    (state_row_t'('0)),
      .lost_count_i('0),
      .inj_i       (1'b0),
      .inj_word_i  (ECC_WORD_TAG),
      .inj_double_i(1'b0),
      .inj_way_i   ('0),
      .tag_row_o   (empty_tag_code),
      .state_row_o (empty_state_code)
  );

  assign tag_wdata   = init_done_q ? row_tag_code : empty_tag_code;
  assign state_wdata = init_done_q ? row_state_code : empty_state_code;
  assign plru_wdata  = init_done_q ? w_plru_q : '0;

  // ASSERTIONS
`ifndef SYNTHESIS
  logic           owner_listed;
  sf_state_word_t w_entry;
  sharer_t        check_add_unused;
  sharer_t        check_remove_unused;
  agent_mask_t    check_expand_unused;
  agent_mask_t    check_broadcast_unused;
  sharer_t        check_encode_unused;

  assign w_entry = w_states_q[w_way_q];

  // Posted way, lost ways and the set's broadcast mode at C
  logic      post_unknown;
  way_mask_t lost_mask;
  logic      broadcast_mode;

  always_comb begin
    post_unknown = 1'b0;
    for (int unsigned way = 0; way < SfWays; way++) begin
      lost_mask[way] = m_tags[way].valid && m_tags[way].lost;
      if (m_tags[way].valid && !m_tags[way].lost && !excluded[way] && (m_tags[way].tag == local_tag(
              c_post_addr
          )) && (m_states[way].state == SF_UNKNOWN)) begin
        post_unknown = 1'b1;
      end
    end
  end

  assign broadcast_mode = (lost_mask != '0) || (m_count != '0);

  wf_sharer_codec u_check_codec (
      .sharers_i  (w_entry.sharers),
      .agent_i    (w_entry.owner),
      .mask_i     ('0),
      .add_o      (check_add_unused),
      .remove_o   (check_remove_unused),
      .listed_o   (owner_listed),
      .expand_o   (check_expand_unused),
      .broadcast_o(check_broadcast_unused),
      .encode_o   (check_encode_unused)
  );
`endif

  `WF_ASSERT(OneOpEntersPerCycle, $onehot0({rpl_take, new_take, maint_take}))
  `WF_ASSERT_NEVER(OpBeforeSweepDone,
                   !init_done_q && (rpl_ready_o || new_op_ready_o || maint_ready_o))
  `WF_ASSERT(InitDoneStays, init_done_q |=> init_done_q)
  `WF_ASSERT_NEVER(BankReadAndWrite, (bank_read & bank_write) != '0)
  `WF_ASSERT(NewOpHeld, new_op_valid_i && !new_op_ready_o |=> new_op_valid_i && $stable(new_op_i))
  `WF_ASSERT(MaintOpHeld, maint_valid_i && !maint_ready_o |=> maint_valid_i && $stable(maint_op_i))
  `WF_ASSERT(BinvNeedsCommittedWay,
             res_valid_o && res_o.binv_valid |-> res_o.outcome == RES_DONE && res_o.way_valid)
  `WF_ASSERT(
      WaitHasNoActions,
      res_valid_o && res_o.outcome != RES_DONE |-> !res_o.fwd_valid && !res_o.mem_read && !res_o.binv_valid && !res_o.way_valid && res_o.inv_mask == '0)
  `WF_ASSERT_NEVER(InvToRequester, res_valid_o && res_o.inv_mask[res_o.agent])
  `WF_ASSERT_NEVER(InvToForwardedOwner,
                   res_valid_o && res_o.fwd_valid && res_o.inv_mask[res_o.fwd_agent])
  `WF_ASSERT_NEVER(SnoopToFailedAgent,
                   res_valid_o && (((res_o.inv_mask | res_o.binv_mask) & failed_mask_i) != '0))
  `WF_ASSERT_NEVER(
      OwnerInSharers,
      w_valid_q && w_hold_q && ((w_entry.state == SF_EM) || (w_entry.state == SF_O)) && owner_listed)
  `WF_ASSERT_NEVER(PostWithoutUnknownWay, c_valid_q && c_post && !post_unknown)
  `WF_ASSERT_NEVER(
      PostFromOtherOutcome,
      c_valid_q && c_post && (c_op_q.kind != OP_SCRUB) && !(dec_res_valid && (dec_res.outcome == RES_WAIT_SET)))
  `WF_ASSERT_NEVER(LostWayHit, c_valid_q && ((m_hit & lost_mask) != '0))
  `WF_ASSERT_NEVER(CountLeavesMax,
                   c_valid_q && (m_count == LostCountMax) && (c_count_new != LostCountMax))
  `WF_ASSERT_NEVER(
      CountJumps,
      c_valid_q && (c_count_new != m_count) && (c_count_new != m_count + lost_count_t'(1)) && (c_count_new != m_count - lost_count_t'(1)))
  `WF_ASSERT_NEVER(
      BroadcastMissNotRecovered,
      c_valid_q && dec_res_valid && (c_op_q.kind == OP_REQ) && (c_op_q.op != REQ_RCV) && broadcast_mode && (m_hit == '0) && (dec_res.outcome == RES_DONE))
  `WF_ASSERT_NEVER(
      ForwardToFailedOwner,
      c_valid_q && dec_res_valid && dec_res.fwd_valid && failed_mask_i[dec_res.fwd_agent])
  `WF_ASSERT_NEVER(
      BinvDataFromFailedOwner,
      c_valid_q && dec_res_valid && dec_res.binv_owner_valid && failed_mask_i[dec_res.binv_owner])
  `WF_ASSERT_NEVER(
      RecoveryTrackerActs,
      res_valid_o && (res_o.op == REQ_RCV) && (res_o.fwd_valid || res_o.mem_read || res_o.binv_valid || (res_o.inv_mask != '0) || (res_o.cpl != CPL_NONE)))
  `WF_ASSERT_KNOWN(PostValidKnown, rcv_post_valid_o)
  `WF_ASSERT_KNOWN(ResValidKnown, res_valid_o)
  `WF_ASSERT_KNOWN(ErrValidKnown, err_valid_o)
  `WF_ASSERT_KNOWN(InitDoneKnown, init_done_o)

endmodule
