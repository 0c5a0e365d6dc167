// Decision stage T2 of the L2 tag pipeline.
`include "wf_assert.svh"

module wf_l2_tag_decide
  import wf_cfg_pkg::*;
  import wf_pkg::*;
  import wf_l2_pkg::*;
(
    input  logic                        valid_i,
    input  pop_kind_e                   kind_i,
    input  core_issue_t                 core_i,
    input  snp_issue_t                  snp_i,
    input  fill_issue_t                 fill_i,
    input  poison_issue_t               poison_i,
    input  line_addr_t                  line_i,
    input  logic                        stop_i,                  // fail-stop
    // newest row and tables of the op's set and line
    input  l2_tag_word_t  [ L2Ways-1:0] words_i,
    input  l2_way_mask_t                hit_i,
    input  logic                        ce_i,
    input  logic                        ue_i,
    input  logic          [  PlruW-1:0] plru_i,
    input  mshr_mask_t                  mshr_active_i,
    input  mshr_mask_t                  mshr_upg_i,
    input  l2_way_mask_t                reserved_i,
    input  mshr_mask_t                  mshr_usable_i,
    input  mshr_gen_t     [NumMshr-1:0] mshr_next_gen_i,
    input  wb_mask_t                    wb_hit_i,
    input  l2_state_e     [  NumWb-1:0] wb_state_i,
    input  wb_mask_t                    wb_busy_i,
    input  wb_mask_t                    wb_poison_i,
    input  logic                        wb_avail_i,
    input  wb_t                         wb_avail_idx_i,
    // results
    output logic                        core_res_valid_o,
    output core_res_t                   core_res_o,
    output logic                        snp_res_valid_o,
    output snp_res_t                    snp_res_o,
    output logic                        mshr_alloc_valid_o,
    output mshr_alloc_t                 mshr_alloc_o,
    output logic                        mshr_conv_valid_o,
    output mshr_t                       mshr_conv_o,
    output logic                        fill_installed_valid_o,
    output mshr_t                       fill_installed_o,
    output logic                        wb_alloc_valid_o,
    output wb_alloc_t                   wb_alloc_o,
    output logic                        wb_update_valid_o,
    output wb_update_t                  wb_update_o,
    output logic                        dop_valid_o,
    output dop_t                        dop_o,
    // updates
    output logic                        row_write_o,
    output l2_tag_word_t  [ L2Ways-1:0] row_words_o,
    output l2_way_t                     write_way_o,
    output logic                        plru_touch_o,
    output logic          [  PlruW-1:0] plru_o
);

  // ONE-HOT HELPERS
  function automatic logic [31:0] lowest(logic [31:0] mask);
    return mask & ~(mask - 32'd1);
  endfunction

  function automatic logic [4:0] index(logic [31:0] onehot);
    logic [4:0] idx;
    idx = '0;
    for (int unsigned bit_idx = 0; bit_idx < 32; bit_idx++) begin
      if (onehot[bit_idx]) begin
        idx = idx | 5'(bit_idx);
      end
    end
    return idx;
  endfunction

  // LOOKUP
  l2_set_t      set;
  logic         line_hit;
  l2_way_t      hit_way;
  l2_tag_word_t hit_word;
  logic         wb_any;
  wb_t          wb_id;
  l2_state_e    wb_state;
  logic         mshr_any;
  mshr_t        mshr_id;

  assign set      = line_set(line_i);
  assign line_hit = hit_i != '0;
  assign hit_way  = l2_way_t'(index(32'(hit_i)));
  assign wb_any   = wb_hit_i != '0;
  assign wb_id    = wb_t'(index(32'(wb_hit_i)));
  assign mshr_any = mshr_active_i != '0;
  assign mshr_id  = mshr_t'(index(32'(mshr_active_i)));

  always_comb begin
    hit_word = '0;
    for (int unsigned way = 0; way < L2Ways; way++) begin
      hit_word |= words_i[way] & {L2TagWordW{hit_i[way]}};
    end
  end

  always_comb begin
    wb_state = L2_I;
    for (int unsigned wb = 0; wb < NumWb; wb++) begin
      if (wb_hit_i[wb]) begin
        wb_state = wb_state_i[wb];
      end
    end
  end

  // RESOURCES FOR A MISS OR AN UPGRADE
  logic                     mshr_ok;
  mshr_t                    mshr_pick;
  logic                     wb_ok;
  wb_t                      wb_pick;
  l2_way_mask_t             eligible;
  l2_way_mask_t             invalid;
  l2_way_mask_t             victim_pool;
  logic                     victim_ok;
  l2_way_t                  victim;
  l2_tag_word_t             victim_word;
  logic                     victim_dirty;
  l2_way_t                  touch_way;
  logic         [PlruW-1:0] plru_touched;

  assign mshr_ok   = mshr_usable_i != '0;
  assign mshr_pick = mshr_t'(index(lowest(32'(mshr_usable_i))));
  assign wb_ok     = wb_avail_i;
  assign wb_pick   = wb_avail_idx_i;

  always_comb begin
    for (int unsigned way = 0; way < L2Ways; way++) begin
      invalid[way] = words_i[way].state == L2_I;
    end
  end

  // Invalid ways go first, and the PLRU tree then only picks among them.
  assign eligible    = ~reserved_i;
  assign victim_pool = ((invalid & eligible) != '0) ? (invalid & eligible) : eligible;
  assign touch_way   = (kind_i == POP_FILL) ? fill_i.way : hit_way;

  wf_plru #(
      .Ways(L2Ways)
  ) u_plru (
      .bits_i        (plru_i),
      .eligible_i    (victim_pool),
      .victim_valid_o(victim_ok),
      .victim_o      (victim),
      .touch_i       (touch_way),
      .bits_o        (plru_touched)
  );

  assign victim_word  = words_i[victim];
  assign victim_dirty = victim_word.state inside {L2_M, L2_O};

  // SNOOP ACTION
  // The line is answered from the array, else from its writeback entry, else as I.
  l2_state_e     snp_state;
  logic          wb_copy_wait;
  snoop_action_t act;

  assign snp_state    = line_hit ? hit_word.state : wb_any ? wb_state : L2_I;
  assign wb_copy_wait = !line_hit && wb_any && wb_busy_i[wb_id];
  assign act          = snoop_action(snp_i.op, snp_state);

  // DECISION
  l2_tag_t      fill_tag;
  logic         fill_holds_line;
  logic         word_write;
  l2_tag_word_t new_word;
  logic         touch;
  logic         dead;  // dropped by fail-stop or by an uncorrectable row

  assign dead = stop_i || ue_i;
  assign fill_tag = line_tag(fill_i.addr);
  assign fill_holds_line = (words_i[fill_i.way].state != L2_I) &&
      (words_i[fill_i.way].tag == fill_tag);

  always_comb begin
    core_res_valid_o       = 1'b0;
    core_res_o             = '0;
    core_res_o.id          = core_i.id;
    snp_res_valid_o        = 1'b0;
    snp_res_o              = '0;
    snp_res_o.slot         = snp_i.slot;
    mshr_alloc_valid_o     = 1'b0;
    mshr_alloc_o           = '0;
    mshr_alloc_o.mshr      = mshr_pick;
    mshr_alloc_o.gen       = mshr_next_gen_i[mshr_pick];
    mshr_alloc_o.addr      = line_i;
    mshr_conv_valid_o      = 1'b0;
    mshr_conv_o            = mshr_id;
    fill_installed_valid_o = 1'b0;
    fill_installed_o       = fill_i.mshr;
    wb_alloc_valid_o       = 1'b0;
    wb_alloc_o             = '0;
    wb_update_valid_o      = 1'b0;
    wb_update_o            = '0;
    dop_valid_o            = 1'b0;
    dop_o                  = '0;
    dop_o.set              = set;
    dop_o.addr             = line_i;
    word_write             = 1'b0;
    write_way_o            = hit_way;
    new_word               = hit_word;
    touch                  = 1'b0;

    unique case (kind_i)
      // CORE OP
      POP_CORE: begin
        core_res_valid_o = valid_i;
        dop_o.id = core_i.id;
        dop_o.half = core_i.addr[0];
        dop_o.way = hit_way;
        dop_o.poison = hit_word.poison;
        if (dead) begin
          core_res_o.outcome = CRES_ERROR;
        end else if (line_hit && (core_i.op == CORE_LOAD)) begin
          core_res_o.outcome = CRES_HIT;
          dop_valid_o = valid_i;
          dop_o.kind = DOP_LOAD;
          touch = 1'b1;
        end else if (line_hit && (hit_word.state inside {L2_E, L2_M})) begin
          core_res_o.outcome = CRES_HIT;
          dop_valid_o = valid_i;
          dop_o.kind = DOP_STORE;
          touch = 1'b1;
          word_write = hit_word.state == L2_E;
          new_word.state = L2_M;
        end else if (wb_any) begin
          core_res_o.outcome = CRES_PARK_WB;
          core_res_o.wb = wb_id;
        end else if (mshr_any) begin
          core_res_o.outcome = CRES_PARK_MSHR;
          core_res_o.mshr = mshr_id;
        end else if (line_hit) begin
          // STORE to S or O: upgrade in place, the line's own way reserved
          if (mshr_ok) begin
            core_res_o.outcome = CRES_PARK_MSHR;
            core_res_o.mshr = mshr_pick;
            mshr_alloc_valid_o = valid_i;
            mshr_alloc_o.way = hit_way;
            mshr_alloc_o.op = REQ_UPG;
          end else begin
            core_res_o.outcome = CRES_PARK_RES;
          end
        end else if (mshr_ok && victim_ok && (wb_ok || !victim_dirty)) begin
          core_res_o.outcome = CRES_PARK_MSHR;
          core_res_o.mshr = mshr_pick;
          mshr_alloc_valid_o = valid_i;
          mshr_alloc_o.way = victim;
          mshr_alloc_o.op = (core_i.op == CORE_STORE) ? REQ_GETX : REQ_GETS;
          word_write = 1'b1;
          write_way_o = victim;
          new_word = '{state: L2_I, poison: 1'b0, tag: victim_word.tag};
          if (victim_dirty) begin
            wb_alloc_valid_o = valid_i;
            wb_alloc_o = '{
                wb: wb_pick,
                addr: {victim_word.tag, set},
                state: victim_word.state,
                poison: victim_word.poison
            };
            dop_valid_o = valid_i;
            dop_o.kind = DOP_VICTIM;
            dop_o.way = victim;
            dop_o.wb = wb_pick;
            dop_o.poison = victim_word.poison;
            dop_o.addr = {victim_word.tag, set};
          end
        end else begin
          core_res_o.outcome = CRES_PARK_RES;
        end
      end

      // SNOOP
      POP_SNOOP: begin
        snp_res_valid_o = valid_i;
        dop_o.dest = snp_i.req_agent;
        dop_o.txn = snp_i.req_txn;
        dop_o.grant = (snp_i.op == SNP_FWD_S) ? GRANT_S : GRANT_M;
        dop_o.htag = snp_i.htag;
        dop_o.addr = snp_i.addr;
        dop_o.kind = act.send_binv ? DOP_BINV : DOP_FWD;
        dop_o.way = hit_way;
        dop_o.wb = wb_id;
        dop_o.from_wb = !line_hit;
        dop_o.poison = line_hit ? hit_word.poison : wb_poison_i[wb_id];
        // A snoop behind an uncorrectable row is issued again until the fatal status flushes it,
        // because a drop would be logged as a protocol error. A writeback entry whose copy is
        // under way can neither be read nor change state yet.
        if (dead || (wb_copy_wait && (act.send_fwd || act.send_binv ||
                                      (act.next_state != wb_state)))) begin
          snp_res_o.retry = 1'b1;
        end else if (act.unexpected) begin
          snp_res_o.drop = 1'b1;
        end else begin
          snp_res_o.answer = act.answer;
          dop_valid_o = valid_i && (act.send_fwd || act.send_binv);
          if (line_hit) begin
            word_write = act.next_state != hit_word.state;
            new_word.state = act.next_state;
            mshr_conv_valid_o = valid_i && (act.next_state == L2_I) &&
                ((mshr_active_i & mshr_upg_i) != '0);
          end else if (wb_any) begin
            wb_update_valid_o = valid_i && (act.next_state != wb_state);
            wb_update_o = '{wb: wb_id, state: act.next_state};
          end
        end
      end

      // FILL INSTALL
      // An upgrade completed by COMP_UPG only turns its way to M, because the fill buffer holds
      // no data for it. A way that still holds the line is taken as one even without the flag,
      // so a fill never overwrites a line that it did not fetch.
      POP_FILL: begin
        write_way_o = fill_i.way;
        new_word = '{state: fill_i.state, poison: fill_i.poison, tag: fill_tag};
        dop_o.kind = DOP_FILL;
        dop_o.way = fill_i.way;
        dop_o.mshr = fill_i.mshr;
        dop_o.poison = fill_i.poison;
        if (!dead) begin
          fill_installed_valid_o = valid_i;
          word_write = 1'b1;
          touch = 1'b1;
          // A UPG served as GETX brings data for a way that still holds the line in S or O,
          // and its fill buffer may hold merged STOREs, so only COMP_UPG skips the data write.
          if (fill_i.upg) begin
            new_word.poison = fill_i.poison || words_i[fill_i.way].poison;
          end else begin
            dop_valid_o = valid_i;
          end
        end
      end

      // POISON SET
      default: begin
        write_way_o = poison_i.way;
        new_word = words_i[poison_i.way];
        new_word.poison = 1'b1;
        word_write = !dead && (words_i[poison_i.way].state != L2_I) &&
            (words_i[poison_i.way].tag == line_tag(poison_i.addr)) && !words_i[poison_i.way].poison;
      end
    endcase
  end

  // ROW AND PLRU
  always_comb begin
    row_words_o = words_i;
    row_words_o[write_way_o] = word_write ? new_word : words_i[write_way_o];
  end

  assign row_write_o  = valid_i && !dead && (word_write || ce_i);
  assign plru_touch_o = valid_i && !dead && touch;
  assign plru_o       = plru_touch_o ? plru_touched : plru_i;

  // ASSERTIONS
  `WF_ASSERT_COMB_IMPLIES(OneResult, valid_i, $onehot0({core_res_valid_o, snp_res_valid_o,
                                                        fill_installed_valid_o}))
  `WF_ASSERT_COMB_IMPLIES(AllocFree, mshr_alloc_valid_o, mshr_usable_i[mshr_alloc_o.mshr])
  `WF_ASSERT_COMB_IMPLIES(VictimNotReserved, mshr_alloc_valid_o && (mshr_alloc_o.op != REQ_UPG),
                          !reserved_i[mshr_alloc_o.way])
  `WF_ASSERT_COMB_IMPLIES(NoDirtyStoreHitUnderMiss,
                          valid_i && !dead && (kind_i == POP_CORE) && line_hit,
                          !(mshr_any && (hit_word.state inside {L2_E, L2_M})))
  `WF_ASSERT_COMB_IMPLIES(UpgradeFindsItsLine,
                          valid_i && !dead && (kind_i == POP_FILL) && fill_i.upg, fill_holds_line)
  `WF_ASSERT_COMB_IMPLIES(FillIntoReservedWay, valid_i && !dead && (kind_i == POP_FILL),
                          reserved_i[fill_i.way])

endmodule
