// Commit decision: entry selection, protocol table, recovery checks and victim choice.
`include "wf_assert.svh"

module wf_sf_decide
  import wf_cfg_pkg::*;
  import wf_pkg::*;
#(
    localparam int unsigned PlruW = SfWays - 1
) (
    // The rebuild fields arrive already turned into rebuilt_i.
    /* verilator lint_off UNUSEDSIGNAL */
    input sf_op_t op_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input sf_tag_word_t [SfWays-1:0] tags_i,
    input sf_state_word_t [SfWays-1:0] states_i,
    input logic [PlruW-1:0] plru_i,
    input lost_count_t lost_count_i,
    input way_mask_t hit_i,
    input way_mask_t excluded_i,  // held in the CAM or committed just before
    input logic rebuilt_valid_i,
    input sf_state_word_t rebuilt_i,
    input logic race_i,
    input trk_t race_trk_i,
    input logic parked_i,
    input logic binv_avail_i,
    input trk_t binv_trk_i,
    input agent_mask_t failed_mask_i,
    output logic res_valid_o,
    output sf_result_t res_o,
    output logic commit_o,
    output logic entry_write_o,
    output way_t entry_way_o,
    output sf_tag_word_t entry_tag_o,
    output sf_state_word_t entry_state_o,
    output logic [PlruW-1:0] plru_o,
    output lost_count_t lost_count_o,
    output logic post_o,
    output local_addr_t post_addr_o
);

  // WAY VECTORS
  way_mask_t lost_ways;
  way_mask_t invalid_ways;
  way_mask_t unknown_ways;
  way_mask_t eligible;
  way_t      hit_way;
  way_t      lost_way;
  way_t      invalid_way;
  way_t      reuse_way;
  way_t      post_way;
  logic      hit_any;
  logic      lost_any;
  logic      invalid_any;
  logic      reuse_any;
  logic      post_any;
  logic      broadcast;

  always_comb begin
    hit_way     = '0;
    lost_way    = '0;
    invalid_way = '0;
    reuse_way   = '0;
    post_way    = '0;
    for (int way = SfWays - 1; way >= 0; way--) begin
      lost_ways[way] = tags_i[way].valid && tags_i[way].lost;
      invalid_ways[way] = !tags_i[way].valid;
      unknown_ways[way] = tags_i[way].valid && !tags_i[way].lost &&
          (states_i[way].state == SF_UNKNOWN);
      eligible[way] = tags_i[way].valid && !tags_i[way].lost &&
          (states_i[way].state != SF_UNKNOWN) && !excluded_i[way];
      if (lost_ways[way]) lost_way = way_t'(way);
      if (invalid_ways[way]) invalid_way = way_t'(way);
      if (lost_ways[way] && !excluded_i[way]) reuse_way = way_t'(way);
      if (unknown_ways[way] && !excluded_i[way]) post_way = way_t'(way);
    end
    for (int unsigned way = 0; way < SfWays; way++) begin
      if (hit_i[way]) hit_way = hit_way | way_t'(way);
    end
  end

  assign hit_any     = hit_i != '0;
  assign lost_any    = lost_ways != '0;
  assign invalid_any = invalid_ways != '0;
  assign reuse_any   = (lost_ways & ~excluded_i) != '0;
  assign post_any    = (unknown_ways & ~excluded_i) != '0;
  assign broadcast   = lost_any || (lost_count_i != '0);

  // CURRENT ENTRY
  // A recovery tracker (REQ_RCV) only rewrites a way that is still UNKNOWN, and a rebuild of a
  // request that found holders on a miss stands for one line of the set's lost lines.
  logic           is_req;
  logic           is_rebuild;
  logic           is_rcv;
  logic           tracked;
  sf_state_word_t hit_entry;
  logic           hit_unknown;
  logic           use_rebuilt;
  logic           found_lost;
  logic           into_lost;
  logic           rcv_write;
  logic           recover;
  logic           cur_valid;
  sf_state_word_t cur;

  assign is_req      = op_i.kind == OP_REQ;
  assign is_rebuild  = op_i.kind == OP_REBUILD;
  assign is_rcv      = op_i.op == REQ_RCV;
  assign tracked     = is_req || is_rebuild;
  assign hit_entry   = states_i[hit_way];
  assign hit_unknown = hit_any && (hit_entry.state == SF_UNKNOWN);
  assign use_rebuilt = is_rebuild && (hit_unknown || (!hit_any && rebuilt_valid_i));
  assign found_lost  = is_rebuild && !is_rcv && !hit_any && rebuilt_valid_i;
  assign into_lost   = found_lost && lost_any;
  assign rcv_write   = is_rebuild && is_rcv && hit_unknown;
  assign recover     = is_req && (hit_unknown || (!hit_any && broadcast && !is_rcv));
  assign cur_valid   = use_rebuilt ? rebuilt_valid_i : hit_any;
  assign cur         = use_rebuilt ? rebuilt_i : hit_entry;

  agent_mask_t cur_holders;
  logic        cur_listed;
  sharer_t     cur_added;
  sharer_t     cur_remove_unused;
  agent_mask_t cur_broadcast_unused;
  sharer_t     cur_encode_unused;

  wf_sharer_codec u_cur_codec (
      .sharers_i  (cur.sharers),
      .agent_i    (op_i.agent),
      .mask_i     ('0),
      .add_o      (cur_added),
      .remove_o   (cur_remove_unused),
      .listed_o   (cur_listed),
      .expand_o   (cur_holders),
      .broadcast_o(cur_broadcast_unused),
      .encode_o   (cur_encode_unused)
  );

  // PROTOCOL TABLE
  agent_mask_t req_bit;
  agent_mask_t owner_bit;
  logic        has_owner;
  logic        owner_is_req;
  logic        upg_exact;
  logic        new_valid;
  sf_state_e   new_state;
  agent_t      new_owner;
  sharer_t     new_sharers;
  logic        new_add;
  logic        fwd_valid;
  snp_op_e     fwd_op;
  agent_mask_t inv_mask;
  logic        mem_read;
  cpl_kind_e   cpl;
  grant_e      grant;

  assign req_bit      = agent_mask_t'(1) << op_i.agent;
  assign owner_bit    = agent_mask_t'(1) << cur.owner;
  assign has_owner    = cur_valid && ((cur.state == SF_EM) || (cur.state == SF_O));
  assign owner_is_req = has_owner && (cur.owner == op_i.agent);
  assign upg_exact    = (op_i.op == REQ_UPG) && cur_valid && (owner_is_req || cur_listed);

  always_comb begin
    new_valid   = cur_valid;
    new_state   = cur.state;
    new_owner   = cur.owner;
    new_sharers = cur.sharers;
    new_add     = 1'b0;
    fwd_valid   = 1'b0;
    fwd_op      = SNP_FWD_S;
    inv_mask    = '0;
    mem_read    = 1'b0;
    cpl         = CPL_DAT;
    grant       = GRANT_I;

    unique case (op_i.op)
      REQ_GETS: begin
        new_valid = 1'b1;
        mem_read  = 1'b1;
        if (!cur_valid) begin
          grant       = GRANT_E;
          new_state   = SF_EM;
          new_owner   = op_i.agent;
          new_sharers = '0;
        end else if (!has_owner) begin
          grant     = GRANT_S;
          new_state = SF_S;
          new_owner = '0;
          new_add   = 1'b1;
        end else if (owner_is_req) begin
          if (cur_holders == '0) begin
            grant       = GRANT_E;
            new_state   = SF_EM;
            new_sharers = '0;
          end else begin
            grant     = GRANT_S;
            new_state = SF_S;
            new_owner = '0;
            new_add   = 1'b1;
          end
        end else begin
          mem_read  = 1'b0;
          fwd_valid = 1'b1;
          fwd_op    = SNP_FWD_S;
          cpl       = CPL_FWD;
          grant     = GRANT_S;
          new_state = SF_O;
          new_add   = 1'b1;
        end
      end

      REQ_RCV: begin
        cpl = CPL_NONE;
      end

      REQ_PUTX: begin
        if (owner_is_req) begin
          cpl = CPL_WB_GO;
          if (cur.state == SF_EM) begin
            new_valid = 1'b0;
          end else begin
            new_state = SF_S;
            new_owner = '0;
          end
        end else begin
          cpl = CPL_WB_STALE;
        end
      end

      // GETX, and UPG from an agent that is not listed exactly
      default: begin
        new_valid   = 1'b1;
        new_state   = SF_EM;
        new_owner   = op_i.agent;
        new_sharers = '0;
        grant       = GRANT_M;
        if (upg_exact) begin
          cpl      = CPL_COMP_UPG;
          inv_mask = (cur_holders | (has_owner ? owner_bit : '0)) & ~req_bit;
        end else if (!cur_valid || !has_owner || owner_is_req) begin
          mem_read = 1'b1;
          inv_mask = cur_valid ? (cur_holders & ~req_bit) : '0;
        end else begin
          fwd_valid = 1'b1;
          fwd_op    = SNP_FWD_X;
          cpl       = CPL_FWD;
          inv_mask  = cur_holders & ~req_bit & ~owner_bit;
        end
      end
    endcase
  end

  // FAILED OWNER
  // A forward to a failed owner is not made, and the requester reads memory marked poisoned.
  logic fwd_failed;

  assign fwd_failed = fwd_valid && failed_mask_i[cur.owner];

  // TARGET WAY
  // An invalid way first, then a LOST way that nobody holds, reused without a snoop, and then
  // the PLRU victim.
  logic has_way;
  logic need_alloc;
  logic need_reuse;
  logic need_victim;
  logic victim_valid;
  way_t victim_way;
  way_t target_way;
  logic [PlruW-1:0] plru_touched;

  assign has_way = is_rcv ? rcv_write : (hit_any || into_lost);
  assign need_alloc = tracked && !is_rcv && !has_way && new_valid;
  assign need_reuse = need_alloc && !invalid_any && reuse_any;
  assign need_victim = need_alloc && !invalid_any && !reuse_any;
  assign target_way = hit_any ? hit_way : into_lost ? lost_way : invalid_any ? invalid_way :
      reuse_any ? reuse_way : victim_way;

  wf_plru #(
      .Ways(SfWays)
  ) u_plru (
      .bits_i        (plru_i),
      .eligible_i    (eligible),
      .victim_valid_o(victim_valid),
      .victim_o      (victim_way),
      .touch_i       (target_way),
      .bits_o        (plru_touched)
  );

  // VICTIM
  sf_state_word_t victim_entry;
  agent_mask_t    victim_holders;
  logic           victim_owned;
  logic           victim_listed_unused;
  sharer_t        victim_add_unused;
  sharer_t        victim_remove_unused;
  agent_mask_t    victim_broadcast_unused;
  sharer_t        victim_encode_unused;

  logic           victim_failed;

  assign victim_entry  = states_i[victim_way];
  assign victim_owned  = (victim_entry.state == SF_EM) || (victim_entry.state == SF_O);
  assign victim_failed = victim_owned && failed_mask_i[victim_entry.owner];

  wf_sharer_codec u_victim_codec (
      .sharers_i  (victim_entry.sharers),
      .agent_i    (victim_entry.owner),
      .mask_i     ('0),
      .add_o      (victim_add_unused),
      .remove_o   (victim_remove_unused),
      .listed_o   (victim_listed_unused),
      .expand_o   (victim_holders),
      .broadcast_o(victim_broadcast_unused),
      .encode_o   (victim_encode_unused)
  );

  // OUTCOME
  sf_outcome_e outcome;

  always_comb begin
    if (race_i || parked_i) begin
      outcome = RES_WAIT_VICTIM;
    end else if (recover) begin
      outcome = RES_NEED_RECOVER;
    end else if (need_victim && !victim_valid) begin
      outcome = RES_WAIT_SET;
    end else if (need_victim && !binv_avail_i) begin
      outcome = RES_WAIT_BINV;
    end else begin
      outcome = RES_DONE;
    end
  end

  // A recovery tracker that finds nothing to rewrite leaves the row alone.
  assign commit_o = tracked && (outcome == RES_DONE) && (!is_rcv || rcv_write);
  assign entry_write_o = commit_o && (has_way || need_alloc);
  assign entry_way_o = target_way;
  assign plru_o = (entry_write_o && new_valid && (op_i.op != REQ_PUTX) && !is_rcv) ?
      plru_touched : plru_i;

  // LOST-LINE COUNT
  // A reused LOST way adds its line to the count, and a line found with holders on a miss leaves
  // it when no LOST way takes the line. The maximum is sticky.
  always_comb begin
    lost_count_o = lost_count_i;
    if (commit_o && need_reuse && (lost_count_i != LostCountMax)) begin
      lost_count_o = lost_count_i + lost_count_t'(1);
    end else if (commit_o && found_lost && !lost_any && (lost_count_i != '0) &&
                 (lost_count_i != LostCountMax)) begin
      lost_count_o = lost_count_i - lost_count_t'(1);
    end
  end

  // RECOVERY POST
  // A request that waits only because of UNKNOWN ways, and a scrub that finds one, post the line
  // of the lowest such way that nobody holds.
  assign post_o = post_any && ((op_i.kind == OP_SCRUB) || (tracked && (outcome == RES_WAIT_SET)));
  assign post_addr_o = {tags_i[post_way].tag, local_set(op_i.addr)};

  always_comb begin
    entry_tag_o   = '0;
    entry_state_o = '0;
    if (new_valid) begin
      entry_tag_o.valid     = 1'b1;
      entry_tag_o.tag       = local_tag(op_i.addr);
      entry_state_o.state   = new_state;
      entry_state_o.owner   = (new_state == SF_S) ? '0 : new_owner;
      entry_state_o.sharers = new_add ? cur_added : new_sharers;
    end
  end

  // RESULT
  always_comb begin
    res_valid_o     = tracked;
    res_o           = '0;
    res_o.kind      = op_i.kind;
    res_o.trk       = op_i.trk;
    res_o.outcome   = outcome;
    res_o.op        = op_i.op;
    res_o.agent     = op_i.agent;
    res_o.txn       = op_i.txn;
    res_o.addr      = op_i.addr;
    res_o.set       = local_set(op_i.addr);
    res_o.cpl       = CPL_NONE;
    res_o.grant     = GRANT_I;
    res_o.fwd_op    = fwd_op;
    res_o.binv_trk  = binv_trk_i;
    res_o.binv_addr = {tags_i[victim_way].tag, local_set(op_i.addr)};
    res_o.wait_trk  = race_i ? race_trk_i : '0;
    if (commit_o) begin
      res_o.way        = target_way;
      res_o.way_valid  = entry_write_o && new_valid;
      res_o.fwd_valid  = fwd_valid && !fwd_failed;
      res_o.fwd_agent  = cur.owner;
      res_o.inv_mask   = inv_mask & ~failed_mask_i;
      res_o.mem_read   = mem_read || fwd_failed;
      res_o.cpl        = fwd_failed ? CPL_DAT : cpl;
      res_o.poison     = fwd_failed;
      res_o.grant      = grant;
      res_o.binv_valid = need_victim;
      if (need_victim) begin
        res_o.binv_mask = (victim_holders | (victim_owned ? (agent_mask_t'(1) << victim_entry.owner) : '0)) &
            ~failed_mask_i;
      end
      res_o.binv_owner_valid = need_victim && victim_owned && !victim_failed;
      res_o.binv_owner       = victim_owned ? victim_entry.owner : '0;
      res_o.binv_poison      = need_victim && victim_failed;
    end
  end

  // ASSERTIONS
  // The current entry is the stored or rebuilt entry the protocol table reads. Its holders are
  // its sharers and its owner, and a commit must snoop every one of them that has not failed
  // before it grants E or M to the requester.
`ifndef SYNTHESIS
  agent_mask_t entry_holders;
  // Read only by the proof
  /* verilator lint_off UNUSEDSIGNAL */
  logic        entry_owner_listed;
  logic        entry_owned;
  /* verilator lint_on UNUSEDSIGNAL */
  sharer_t     entry_add_unused;
  sharer_t     entry_remove_unused;
  agent_mask_t entry_broadcast_unused;
  sharer_t     entry_encode_unused;
  agent_mask_t cur_all;
  agent_mask_t cur_others;
  agent_mask_t snooped;
  logic        grant_exclusive;
  logic        putx_owner;
  logic        entry_kept;
  logic        broadcast_miss;
  logic        way_eligible;

  wf_sharer_codec u_entry_check (
      .sharers_i  (entry_state_o.sharers),
      .agent_i    (entry_state_o.owner),
      .mask_i     ('0),
      .add_o      (entry_add_unused),
      .remove_o   (entry_remove_unused),
      .listed_o   (entry_owner_listed),
      .expand_o   (entry_holders),
      .broadcast_o(entry_broadcast_unused),
      .encode_o   (entry_encode_unused)
  );

  assign entry_owned = entry_tag_o.valid &&
      ((entry_state_o.state == SF_EM) || (entry_state_o.state == SF_O));
  assign cur_all = !cur_valid ? '0 : has_owner ? (cur_holders | owner_bit) : cur_holders;
  assign cur_others = cur_all & ~req_bit & ~failed_mask_i;
  assign snooped = res_o.inv_mask | (res_o.fwd_valid ? agent_mask_t'(1) << res_o.fwd_agent : '0);
  assign grant_exclusive = commit_o && ((res_o.grant == GRANT_E) || (res_o.grant == GRANT_M));
  assign putx_owner = cur_valid && ((cur.state == SF_EM) || (cur.state == SF_O)) &&
      (cur.owner == op_i.agent);
  assign entry_kept = (entry_tag_o.valid == cur_valid) && (!cur_valid ||
      ((entry_state_o.state == cur.state) && (entry_state_o.sharers == cur.sharers) &&
       ((cur.state == SF_S) || (entry_state_o.owner == cur.owner))));
  assign broadcast_miss = (op_i.kind == OP_REQ) && (op_i.op != REQ_RCV) && (hit_i == '0) &&
      ((lost_ways != '0) || (lost_count_i != '0));
  assign way_eligible = tags_i[entry_way_o].valid && !tags_i[entry_way_o].lost &&
      (states_i[entry_way_o].state != SF_UNKNOWN) && !excluded_i[entry_way_o];
`endif

  // Commit to one way
  `WF_ASSERT_COMB_IMPLIES(WriteOnlyOnCommit, entry_write_o, commit_o)
  `WF_ASSERT_COMB_IMPLIES(NoCommitNoChange, !commit_o,
                          (plru_o == plru_i) && (lost_count_o == lost_count_i))
  `WF_ASSERT_COMB_IMPLIES(ResultNamesWrittenWay, res_o.way_valid,
                          entry_write_o && (res_o.way == entry_way_o))

  // Exclusive grants
  `WF_ASSERT_COMB_IMPLIES(
      ExclusiveGrantAlone, grant_exclusive,
      entry_write_o && entry_tag_o.valid && (entry_state_o.state == SF_EM) && (entry_state_o.owner == op_i.agent) && (entry_holders == '0))
  `WF_ASSERT_COMB_IMPLIES(ExclusiveGrantSnoopsHolders, grant_exclusive,
                          (cur_others & ~snooped) == '0)
`ifdef FORMAL
  // The decision also runs on the stale row of an idle stage, which need not be well formed and
  // may list its owner as a sharer, so only the proof, whose rows are ones the filter can hold,
  // checks this.
  `WF_ASSERT_COMB_IMPLIES(OwnerNotListed, entry_write_o && entry_owned, !entry_owner_listed)
`endif
  `WF_ASSERT_COMB_IMPLIES(ForwardNotToRequester, res_o.fwd_valid, res_o.fwd_agent != op_i.agent)

  // Stale writeback
  `WF_ASSERT_COMB_IMPLIES(StalePutxKeepsEntry, commit_o && (op_i.op == REQ_PUTX) && !putx_owner,
                          (res_o.cpl == CPL_WB_STALE) && (!entry_write_o || entry_kept))

  // Broadcast mode
  `WF_ASSERT_COMB_IMPLIES(BroadcastMissRecovers, broadcast_miss,
                          !commit_o && (race_i || parked_i || (outcome == RES_NEED_RECOVER)))

  // Way choice
  `WF_ASSERT_COMB_IMPLIES(AllocationSkipsExcluded, entry_write_o && need_alloc,
                          !excluded_i[entry_way_o] || !tags_i[entry_way_o].valid)
  `WF_ASSERT_COMB_IMPLIES(VictimEligible, res_o.binv_valid, way_eligible)

  // Lost-line count
  `WF_ASSERT_COMB_IMPLIES(CountStaysAtMax, lost_count_i == LostCountMax,
                          lost_count_o == LostCountMax)
  `WF_ASSERT_COMB(
      CountStepsByOne,
      (lost_count_o == lost_count_i) || (lost_count_o == lost_count_i + lost_count_t'(1)) || (lost_count_o == lost_count_i - lost_count_t'(1)))

endmodule
