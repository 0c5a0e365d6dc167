Test plan
=========

The slice is verified by directed and random tests in the top-level testbench (``dv/tests.txt``)
and by unit benches (``dv/unit/*/tests.txt``). Every top-level test checks the ports against the
reference model of ``dv/model``, so each test below also checks data, grants and filter contents.
This plan maps each feature, protocol table row, meeting point, error case and design review row
to the tests that exercise it and the cover points that show it was reached.

Every top-level test also checks that two writebacks whose data came whole on DAT in are written
in the order of their last beats. A write is matched to its writeback by line and data. The
poisoned writes that the home makes itself (for a timed-out BINV owner, for an expired writeback
wait, and the rewrite after a B error) have no such beats and are left out of the check.

Coverage
--------

``make coverage`` runs the whole test list of both builds in Verilator with line, branch and user
coverage, merges the results of every test and prints line and branch figures per RTL file and in
total. It prints the usual ``N passed, N failed`` line and fails on the same tests as ``make
test``, so it replaces the Verilator run in CI.

* Lines are the source lines of ``rtl/`` that hold a statement. The testbench is not counted.
* Branches are the arms of every ``if``, ``case`` and conditional operator in ``rtl/``. Verilator
  counts an ``if`` without ``else`` and a ``?:`` as branch points, and the arms of an ``if`` with
  ``else`` and every ``case`` item as line points of that arm. The branch figure counts both.
* Exclusions stand in ``dv/coverage_exclusions.txt``, one line and a reason each. A rule that
  matches nothing fails the target.
* Every cover point named in this plan is counted. The target fails when the line or branch
  figure is below 90%, when a cover point is at zero, when a cover point is missing from this
  plan, and when a passing test left no coverage data.

The cover points are SVA covers and covergroups of two checker modules bound into the design, so
the RTL carries none of them. ``dv/tb/wf_tb_cover.sv`` watches the ports and the signals between
the units of ``wf_home_node``. ``dv/tb/wf_tb_cover_filter.sv`` watches the decoder and the commit
decision of the filter pipeline. The race counters of ``dv/tb/wf_tb_race_cover.sv`` are counted
as well, each under the name ``race.<counter>`` summed over every test. A covergroup bin is named
``<covergroup>.<coverpoint>.<bin>``, and an array of bins by its name without the index.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Feature
     - Tests
     - Cover points
   * - Credit-based channels, two RSP-in lanes, data in two beats
     - ``top_smoke``, ``top_random``, ``top_random_bp_1`` to ``_3``, ``top_random_stall``,
       ``top_wb_class_stall``, ``top_throughput``, ``top_large_random_bp``
     - the ``credit_*`` points
   * - Hazard CAM, wait queue and atomic hand-off, hand-off tracker
     - ``top_hot_lines``, ``top_handoff_deadlock``, ``top_binv_waiter_hold``,
       ``top_binv_busy_waiters``
     - ``alloc_handoff``, ``alloc_holding_waiter``, ``pool_handoff_empty``,
       ``wait_queue_full``, ``race.head_on_release``, ``race.handoff``,
       ``race.waiter_holds_line``, ``race.holding_waiter_takes``, ``race.handoff_tracker``,
       ``race.wait_queue_full``
   * - Filter pipeline, bypass, PLRU victims, back-invalidation pool
     - ``top_set_conflict`` and its long and large copies, ``top_victim_live_tracker``,
       ``top_victim_race_sweep``, ``top_binv_all_busy``, unit bench ``sf_pipeline_*``
     - ``way_invalid``, ``way_victim``, ``alloc_binv_spill``, ``pool_binv_reserved_empty``,
       ``pool_binv_empty``, ``cg_commit.outcome.wait_set``, ``cg_commit.outcome.wait_binv``,
       ``cg_commit.outcome.wait_victim``, ``race.bypass_w``, ``race.bypass_last``
   * - MOESI protocol table, forwarding, completion-wait entries
     - see Protocol table
     - ``cg_commit.outcome.done``, ``pool_cw_empty``, ``pool_general_empty``
   * - SECDED on every filter word, tag rebuild, lost-line count, LOST reuse
     - ``top_ce_words``, ``top_ue_tag_one``, ``top_ue_tag_two``, ``top_lost_pair``,
       ``top_lost_reuse``, ``top_lost_count``, ``top_all_lost``, ``top_dmg_random_*``,
       unit bench ``sf_pipeline_*``
     - the cg_ecc and cg_lost bins, ``way_lost_reuse``
   * - Recovery by QUERY and replay, recovery trackers and queue, QUERY contexts
     - ``top_ue_state_m_line``, ``top_ue_state_scrub``, ``top_scrub_meet``, ``top_all_lost``,
       ``top_rcv_queue_held``, ``top_reset_recovery``, unit bench ``trk_rcv_*``
     - ``cg_commit.outcome.need_recover``, ``cg_protocol.rebuilt.*``, ``query_owner``,
       ``query_no_owner``, ``alloc_recovery``, ``pool_recovery_empty``, ``pool_query_empty``,
       ``recovery_queue_full``, ``recovery_post_merged``, ``recovery_post_refused``,
       ``ecc_state_rebuilt``, ``ecc_state_rebuilt_rcv``, ``ecc_state_invalidated_rcv``, the
       ``rebuild_*`` points
   * - Snoop and writeback timeouts, failed agents, COMP_ACK and DAT-in checks
     - the ``top_timeout_*`` tests, ``top_failed_owner``, ``top_failed_requester``,
       ``top_comp_ack_wrap``, ``top_fail_random``, ``top_binv_late_data``
     - the ``timeout_*`` points, ``cg_protocol.row.gets_other_failed``,
       ``cg_protocol.row.getx_other_failed``, ``race.fail_before_ack_fwd``,
       ``race.binv_data_after_other_fail``
   * - Poison on AXI and DAT, write ordering, poisoned rewrite
     - ``top_poison_mem``, ``top_poison_wb``, ``top_axi_rd_err``, ``top_axi_wr_err``,
       ``top_wr_err_two``, ``top_axi_wr_err_twice``, ``top_axi_wr_err_many``,
       ``top_wr_rewrite_stall_*`` and their large copies; writes in the order their data became
       complete in ``top_wb_order_random``, ``top_wb_order_random_2``, ``top_wb_order_binv``,
       ``top_wb_order_expiry`` and their large copies
     - the ``axi_*`` points, ``race.poison_fill_meets_din``, ``race.rewrite_meets_waiting_write``
   * - APB registers, counters, interrupt, scrubber, debug window, injection
     - ``top_regs_access``, ``top_regs_failed``, ``top_ce_words``, ``top_inj_repeat_period``,
       ``top_large_err_rate``; a counter clear meeting an event in ``top_evt_lost_clear``,
       ``top_rcv_count_clear`` and their large copies; the W1C of an ERR_STATUS bit meeting an
       event of its class, with ERR_OVERFLOW, the capture and irq_o checked at every offset, in
       ``top_err_status_clear`` and ``top_large_err_status_clear``
     - the cg_apb bins, ``race.lost_event_meets_clear``, ``race.rcv_start_meets_clear``,
       ``race.err_event_meets_status_clear``
   * - Reset and initialization sweep
     - ``top_reset_async``, ``top_reset_mid``, ``top_reset_first_access``,
       ``top_reset_recovery``; SNP and DAT-out credits from the first cycle out of reset in
       ``top_credit_first_cycle`` and ``top_large_credit_first_cycle``
     - ``credit_req_read_full``, ``credit_req_wb_full``, ``credit_dat_in_full``,
       ``race.credit_first_cycle``

Protocol table
--------------

Every row is checked against the reference model's row counts, so a test fails when its row was
not taken.

.. list-table::
   :header-rows: 1
   :widths: 32 34 34

   * - Request and filter entry
     - Tests
     - Cover points
   * - GETS, no entry
     - ``top_gets_miss``
     - ``cg_protocol.row.gets_none_dat_e``
   * - GETS, S
     - ``top_gets_s``
     - ``cg_protocol.row.gets_s_dat_s``
   * - GETS, EM or O with owner R
     - ``top_gets_ownr_e``, ``top_gets_ownr_s``
     - ``cg_protocol.row.gets_owner_dat_e``, ``cg_protocol.row.gets_owner_dat_s``
   * - GETS, EM or O with owner X
     - ``top_gets_em_x``, ``top_gets_o_x``, ``top_stale_owner_fwd_s``; failed owner
       ``top_failed_owner``
     - ``cg_protocol.row.gets_other_fwd_s``, ``cg_protocol.row.gets_other_failed``
   * - GETX, no entry
     - ``top_getx_miss``
     - ``cg_protocol.row.getx_none_dat_m``
   * - GETX, S, or EM or O with owner R
     - ``top_getx_s``, ``top_getx_em_r``, ``top_getx_o_r``
     - ``cg_protocol.row.getx_s_inv_dat_m``, ``cg_protocol.row.getx_owner_dat_m``
   * - GETX, EM or O with owner X
     - ``top_getx_em_x``, ``top_getx_o_x``, ``top_ownr_drop_getx``; failed owner
       ``top_timeout_fwd``
     - ``cg_protocol.row.getx_other_fwd_x``, ``cg_protocol.row.getx_other_failed``
   * - UPG, R owner or exact sharer
     - ``top_upg_s_exact``, ``top_upg_o_r``, ``top_upg_o_sharer``
     - ``cg_protocol.row.upg_exact_comp_upg``
   * - UPG, R not listed exactly
     - ``top_upg_lost_race``, ``top_large_upg_lost_race_coarse``, ``top_ownr_drop_upg``
     - ``cg_protocol.row.upg_as_getx_dat_m``, ``cg_protocol.row.upg_as_getx_fwd_x``
   * - PUTX, owner R
     - ``top_putx_em_r``, ``top_putx_o_r``
     - ``cg_protocol.row.putx_owner_em_wb_go``, ``cg_protocol.row.putx_owner_o_wb_go``
   * - PUTX, owner not R or no entry
     - ``top_putx_crossing``, ``top_putx_cross_fwd_x``, ``top_putx_cross_binv``
     - ``cg_protocol.row.putx_other_wb_stale``, ``cg_protocol.row.putx_none_wb_stale``

Meeting points
--------------

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Requests that meet
     - Tests
     - Cover points
   * - Two requests to one line
     - ``top_hot_lines``, ``top_large_hot_lines``, ``top_random``
     - ``race.head_on_release``, ``race.handoff``
   * - Two GETX to a Modified line
     - ``top_getx_getx``, ``top_large_getx_getx``
     - ``race.getx_getx_m``
   * - UPG from R and GETX from X
     - ``top_upg_lost_race``, ``top_large_upg_lost_race``, ``top_large_upg_lost_race_coarse``
     - ``race.upg_lost``, ``race.upg_lost_coarse``
   * - PUTX crossing FWD_S
     - ``top_putx_cross_fwd_s``, ``top_putx_unknown_fwd_s``
     - ``race.putx_cross_fwd_s``, ``race.putx_rebuild_fwd_s``
   * - PUTX crossing FWD_X
     - ``top_putx_cross_fwd_x``, ``top_putx_unknown_fwd_x``
     - ``race.putx_cross_fwd_x``, ``race.putx_rebuild_fwd_x``
   * - PUTX crossing BINV
     - ``top_putx_cross_binv``, ``top_large_putx_cross_binv``
     - ``race.putx_cross_binv``
   * - Requests to different lines of one set
     - ``top_set_conflict``, ``top_set_all_held``, ``top_handoff_deadlock``
     - ``race.set_all_held``, ``race.set_all_held_on_retire``, ``race.sent_back_with_waiter``,
       ``cg_commit.outcome.wait_set``
   * - A request to a line picked as a victim
     - ``top_victim_race``, ``top_victim_race_sweep``, ``top_set_conflict_long``,
       ``top_victim_live_tracker``
     - ``race.victim_cam_same_cycle``, ``race.victim_entrance``, ``race.victim_race_park``,
       ``race.victim_park_after_binv``, ``race.victim_park_with_waiter``,
       ``race.victim_beside_tracker``, ``race.victim_beside_cw``, ``race.victim_beside_waiter``,
       ``race.victim_beside_holding_waiter``, ``cg_commit.outcome.wait_victim``
   * - A read to a line whose writeback is in the buffer
     - ``top_putx_em_r`` (read after writeback), ``top_random_bp_*``, ``top_axi_wr_err_twice``
       and ``top_axi_wr_err_many`` (read asked for while the rewrites go on). The memory model of
       every test fails an AR of a line while a write of it has no B yet or its last B was an
       error
     - ``axi_aw_backpressure``, ``axi_w_backpressure``
   * - Two writebacks of one line
     - ``top_wr_err_two``
     - ``axi_write_error``
   * - Full wait queue, full class FIFO
     - ``top_handoff_deadlock``, ``top_hot_lines``
     - ``wait_queue_full``, ``race.wait_queue_full``, ``credit_req_read_empty``,
       ``credit_req_wb_empty`` (``top_wb_class_stall``)
   * - No completion-wait entry free
     - ``top_set_all_held``, ``top_timeout_comp_ack_own``
     - ``pool_cw_empty``, ``timeout_comp_ack_tracker``, ``race.cack_epoch_step``
   * - Back-invalidation trackers all busy
     - ``top_binv_all_busy``, ``top_binv_busy_waiters``
     - ``race.binv_wait_pool_full``, ``race.binv_from_general``, ``race.waiter_holds_binv_line``,
       ``race.handoff_from_binv``, ``race.req_behind_holding_waiter``,
       ``cg_commit.outcome.wait_binv``, ``pool_binv_empty``

Errors, timeouts and recovery
-----------------------------

.. list-table::
   :header-rows: 1
   :widths: 34 36 30

   * - Case
     - Tests
     - Cover points
   * - Misrouted read or reserved opcode, misrouted PUTX, PUTX from a failed agent
     - ``top_err_slice``, ``top_err_opcode``, ``top_late_wb_beat_wrap``
     - ``alloc_error``
   * - Memory read error or poison
     - ``top_axi_rd_err``, ``top_poison_mem``
     - ``axi_read_error``, ``axi_read_poison``
   * - Write error and poisoned rewrite, poisoned writeback data
     - ``top_axi_wr_err``, ``top_wr_err_two``, ``top_poison_wb``; the writeback and its rewrites
       failing two and four times in a row in ``top_axi_wr_err_twice``,
       ``top_axi_wr_err_many`` and their large copies; a rewrite queued while a write waits for
       the write engine in ``top_wr_rewrite_stall_1`` to ``_3``, ``top_large_wr_rewrite_stall_1``
       and ``_2``
     - ``axi_write_error``, ``race.rewrite_meets_waiting_write``
   * - Snoop timeouts
     - ``top_timeout_fwd``, ``top_timeout_inv``, ``top_timeout_binv``, ``top_timeout_query``,
       ``top_timeout_query_no_owner``
     - ``timeout_fwd_s``, ``timeout_fwd_x``, ``timeout_inv``, ``timeout_binv``,
       ``timeout_query``
   * - Writeback data and COMP_ACK timeouts
     - ``top_timeout_wb_data``, ``top_timeout_binv_data``, ``top_timeout_comp_ack``,
       ``top_timeout_comp_ack_own``, ``top_cack_dat_credit_stall`` (DAT beats held apart by
       DAT-out credits)
     - ``timeout_wb_data``, ``timeout_binv_data``, ``timeout_comp_ack_cw``,
       ``timeout_comp_ack_tracker``, ``race.cack_wait_dat_credit_stall``
   * - Writebacks whose data completes in the cycle of a poisoned fill (BINV owner timed out,
       writeback wait expired), written in the order their data became complete
     - ``top_wb_order_binv``, ``top_wb_order_expiry`` and their large copies
     - ``race.poison_fill_meets_din``
   * - DAT-in beat checked before, in and after the expiry cycle of its wait
     - ``top_wb_beat_expiry``, ``top_large_wb_beat_expiry``
     - ``race.wb_beat_pre_expiry``, ``race.wb_beat_at_expiry``, ``race.wb_beat_post_expiry``
   * - Late COMP_ACK or DAT-in beat after its index wrapped, no wait started on a failed agent
     - ``top_late_wb_beat_wrap``, ``top_large_late_wb_beat_wrap``, ``top_cack_wrap_same_agent``,
       ``top_large_cack_wrap_same_agent``
     - ``race.late_beat_epoch_match``, ``race.cack_late_epoch_match``,
       ``race.putx_failed_refused``, ``race.cack_wait_skipped_failed``
   * - Failed requester, failed owner
     - ``top_failed_requester``, ``top_failed_owner``, ``top_fail_random``,
       ``top_ack_fail_fwd``, ``top_binv_answer_after_fail``
     - ``cg_protocol.row.gets_other_failed``, ``cg_protocol.row.getx_other_failed``
   * - BINV owner failing after its lookup and before the BINV leaves, with other destinations
     - ``top_binv_owner_fail_unsent``, ``top_large_binv_owner_fail_unsent``
     - ``race.binv_owner_fail_unsent``
   * - Dropped responses, COMP_ACK and DAT-in source checks
     - ``top_timeout_*`` (late answers), ``top_comp_ack_wrap``, ``top_cack_unexpected``,
       ``top_dat_in_wrong_agent``
     - ``race.fail_before_ack_fwd``, ``race.binv_data_after_other_fail``
   * - Filter ECC by word kind
     - ``top_ce_words``, ``top_ue_state_m_line``, ``top_ue_tag_one``, ``top_ue_tag_two``,
       ``top_lost_count``, ``top_dmg_random_*``
     - ``cg_ecc.*``, ``cg_lost.count.*``
   * - Recovery of requests and of posted lines
     - ``top_ue_state_scrub``, ``top_scrub_meet``, ``top_all_lost``, ``top_rcv_queue_held``,
       ``top_timeout_query``, ``top_timeout_query_no_owner``
     - ``query_owner``, ``query_no_owner``, ``recovery_queue_full``,
       ``recovery_post_refused``, ``race.rcv_post_refused``

Design review
-------------

The tests of each row of the design review are named in its findings table. The cover points
that show each row's case was reached are:

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Row
     - Cover points
   * - 1
     - ``race.binv_wait_pool_full``, ``race.binv_from_general``, ``pool_binv_empty``
   * - 2
     - ``race.waiter_holds_binv_line``, ``race.req_behind_holding_waiter``
   * - 3
     - ``race.victim_park_with_waiter``, ``race.sent_back_with_waiter``
   * - 4
     - ``race.victim_entrance``
   * - 5
     - ``race.upg_lost_coarse``, ``cg_protocol.row.upg_as_getx_fwd_x``
   * - 6, 15
     - ``cg_protocol.rebuilt.putx``, ``race.putx_rebuild_fwd_x``
   * - 7, 35
     - ``timeout_query``, ``query_owner``, ``query_no_owner``
   * - 8, 28, 30
     - ``cg_ecc.tag.rebuilt``, ``cg_ecc.tag.uncorrectable``, ``way_lost_reuse``
   * - 9
     - ``alloc_error``
   * - 10
     - ``pool_cw_empty``
   * - 11, 36
     - none (timing and performance, measured by ``make synth`` and ``make perf``)
   * - 12
     - ``race.handoff_tracker``, ``alloc_holding_waiter``, ``pool_handoff_empty``
   * - 13, 32
     - ``cg_protocol.row.gets_other_failed``, ``ecc_state_invalidated_rcv``
   * - 14, 23
     - ``timeout_comp_ack_cw``, ``timeout_comp_ack_tracker``, ``race.fail_before_ack_fwd``
   * - 16
     - ``axi_write_error``
   * - 17
     - ``credit_req_read_full`` after a reset in mid-test (``top_reset_mid``)
   * - 18
     - ``race.head_on_release``
   * - 19
     - ``race.victim_cam_same_cycle``
   * - 20
     - ``race.set_all_held_on_retire``
   * - 21
     - ``race.victim_park_after_binv``
   * - 22
     - ``race.handoff_from_binv``
   * - 24
     - ``race.binv_data_after_other_fail``
   * - 25
     - ``race.putx_rebuild_fwd_s``
   * - 26, 37
     - ``rebuild_into_lost``, ``rebuild_count_down``, ``cg_lost.count.max``
   * - 27
     - ``pool_query_empty``, ``rebuild_miss_no_holder``
   * - 29
     - ``cg_apb.write.failed_lo``, ``cg_apb.write.failed_hi``
   * - 31
     - ``recovery_queue_full``, ``recovery_post_refused``, ``race.rcv_post_refused``
   * - 33
     - ``alloc_error``
   * - 34
     - none; ``top_dat_in_wrong_agent`` checks the DAT-in source at the ports
   * - 38
     - none; ``top_cack_unexpected`` and ``top_comp_ack_wrap`` check the COMP_ACK drops at the
       registers
   * - 39
     - ``timeout_comp_ack_cw``, ``credit_dat_out_empty``, ``race.cack_wait_dat_credit_stall``
       (``top_cack_dat_credit_stall``)
   * - 40
     - ``timeout_comp_ack_cw``, ``credit_dat_out_empty``
   * - 41
     - ``race.cack_late_epoch_match``, ``race.cack_wait_skipped_failed``
       (``top_cack_wrap_same_agent``)
   * - 42
     - ``timeout_wb_data``, ``timeout_binv_data``, ``race.late_beat_epoch_match``,
       ``race.putx_failed_refused`` (``top_late_wb_beat_wrap``), ``race.wb_beat_pre_expiry``,
       ``race.wb_beat_at_expiry``, ``race.wb_beat_post_expiry`` (``top_wb_beat_expiry``)
   * - 43
     - none (no test yet)

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover points
     - Reached when
   * - ``cg_commit.outcome.done``, ``cg_commit.outcome.wait_set``,
       ``cg_commit.outcome.wait_binv``, ``cg_commit.outcome.wait_victim``,
       ``cg_commit.outcome.need_recover``
     - a request or rebuild leaves the commit stage with that outcome
   * - ``cg_protocol.row.*`` (see Protocol table)
     - a request commits on that row of the protocol table
   * - ``cg_protocol.rebuilt.gets``, ``cg_protocol.rebuilt.getx``, ``cg_protocol.rebuilt.upg``,
       ``cg_protocol.rebuilt.putx``
     - a recovered request commits with its rebuilt entry
   * - ``cg_ecc.tag.clean``, ``cg_ecc.tag.corrected``, ``cg_ecc.tag.rebuilt``,
       ``cg_ecc.tag.uncorrectable``, ``cg_ecc.state.clean``, ``cg_ecc.state.corrected``,
       ``cg_ecc.state.uncorrectable``, ``cg_ecc.parity.clean``, ``cg_ecc.parity.corrected``,
       ``cg_ecc.parity.uncorrectable``
     - a row read holds that result in that word kind (the worst of its ways); a tag word is
       rebuilt from the parity word, and an uncorrectable one leaves its way LOST
   * - ``ecc_state_rebuilt``, ``ecc_state_rebuilt_rcv``, ``ecc_state_invalidated_rcv``
     - an UNKNOWN way is rewritten by a recovered request, rewritten by a recovery tracker, or
       invalidated by a recovery tracker that found no holder
   * - ``cg_lost.count.zero``, ``cg_lost.count.one``, ``cg_lost.count.between``,
       ``cg_lost.count.max``
     - a lookup reads a lost-line count of 0, 1, 2 to 14, or 15
   * - ``rebuild_unknown_no_holder``, ``rebuild_into_lost``, ``rebuild_count_down``,
       ``rebuild_miss_no_holder``
     - a replay after QUERY takes each case of the recovery rules
   * - ``way_invalid``, ``way_lost_reuse``, ``way_victim``
     - an allocation takes an invalid way, reuses a LOST way, or evicts a victim
   * - ``alloc_new``, ``alloc_handoff``, ``alloc_holding_waiter``, ``alloc_recovery``,
       ``alloc_error``, ``alloc_binv_spill``
     - a tracker is taken by a new request, by hand-off at a release, by a waiter that already
       holds its line, by a recovery tracker, by an error completion, or a general tracker is
       taken for a back-invalidation
   * - ``pool_general_empty``, ``pool_handoff_empty``, ``pool_binv_reserved_empty``,
       ``pool_binv_empty``, ``pool_recovery_empty``, ``pool_cw_empty``, ``pool_query_empty``
     - no general tracker is free, the hand-off tracker is taken, the reserved back-invalidation
       trackers are all busy, no back-invalidation tracker is left at all, every recovery
       tracker is busy, every completion-wait entry is held, every QUERY context is busy
   * - ``wait_queue_full``, ``recovery_queue_full``, ``recovery_post_merged``,
       ``recovery_post_refused``
     - the wait queue is full, the recovery queue is full, a post merges with a queued line, a
       post finds the queue full
   * - ``query_owner``, ``query_no_owner``
     - a QUERY ends with and without an E, O or M answer
   * - ``timeout_fwd_s``, ``timeout_fwd_x``, ``timeout_inv``, ``timeout_binv``,
       ``timeout_query``, ``timeout_wb_data``, ``timeout_binv_data``,
       ``timeout_comp_ack_tracker``, ``timeout_comp_ack_cw``
     - a snoop of that kind times out, the data after WB_GO or after BINV_DATA does not come,
       or a COMP_ACK times out in a tracker (no completion-wait entry was free) or in a
       completion-wait entry
   * - ``credit_req_read_empty``, ``credit_req_read_full``, ``credit_req_wb_empty``,
       ``credit_req_wb_full``, ``credit_dat_in_full``, ``credit_snp_empty``,
       ``credit_snp_full``, ``credit_dat_out_empty``, ``credit_dat_out_full``
     - the sender of the class holds none of its credits, or all of them. The fabric sends REQ
       and DAT in, the home sends SNP and DAT out, and the fabric's SNP and DAT-out grant is the
       most the home has held. DAT in has no empty point, because the home returns each DAT-in
       credit three cycles after its beat whatever its buffers hold, so the fabric always keeps
       at least five of its eight credits
   * - ``axi_ar_backpressure``, ``axi_aw_backpressure``, ``axi_w_backpressure``,
       ``axi_read_error``, ``axi_read_poison``, ``axi_write_error``
     - AR, AW or W waits for its ready, R returns an error or poison, B returns an error
   * - ``cg_apb.read.*``, ``cg_apb.write.*``, ``cg_apb.error.read``, ``cg_apb.error.write``
     - every register of the map is read and written (a write to a read-only register must
       change nothing), and an access ends with PSLVERR

The covers that the RTL declares itself (``WF_COVER``) are printed with their counts as design
covers, but they are not counted, because some of them mark single-cycle windows found by the
proofs that no test aims at.

The register bins follow the register map, one per register, and one per class for the
counter and capture registers:

.. list-table::
   :header-rows: 1

   * - Register
     - Read
     - Written
   * - ID
     - ``cg_apb.read.id``
     - ``cg_apb.write.id``
   * - HWCFG
     - ``cg_apb.read.hwcfg``
     - ``cg_apb.write.hwcfg``
   * - SNP_TIMEOUT
     - ``cg_apb.read.snp_timeout``
     - ``cg_apb.write.snp_timeout``
   * - SCRUB_INTERVAL
     - ``cg_apb.read.scrub_interval``
     - ``cg_apb.write.scrub_interval``
   * - SCRUB_STATUS
     - ``cg_apb.read.scrub_status``
     - ``cg_apb.write.scrub_status``
   * - SCRUB_PASSES
     - ``cg_apb.read.scrub_passes``
     - ``cg_apb.write.scrub_passes``
   * - ERR_STATUS
     - ``cg_apb.read.err_status``
     - ``cg_apb.write.err_status``
   * - ERR_IRQ_EN
     - ``cg_apb.read.err_irq_en``
     - ``cg_apb.write.err_irq_en``
   * - ERR_OVERFLOW
     - ``cg_apb.read.err_overflow``
     - ``cg_apb.write.err_overflow``
   * - CNT_CLEAR
     - ``cg_apb.read.cnt_clear``
     - ``cg_apb.write.cnt_clear``
   * - FAILED_LO
     - ``cg_apb.read.failed_lo``
     - ``cg_apb.write.failed_lo``
   * - FAILED_HI
     - ``cg_apb.read.failed_hi``
     - ``cg_apb.write.failed_hi``
   * - DBG_CTRL
     - ``cg_apb.read.dbg_ctrl``
     - ``cg_apb.write.dbg_ctrl``
   * - DBG_TAG
     - ``cg_apb.read.dbg_tag``
     - ``cg_apb.write.dbg_tag``
   * - DBG_STATE
     - ``cg_apb.read.dbg_state``
     - ``cg_apb.write.dbg_state``
   * - DBG_SHARERS
     - ``cg_apb.read.dbg_sharers``
     - ``cg_apb.write.dbg_sharers``
   * - INJ_CTRL
     - ``cg_apb.read.inj_ctrl``
     - ``cg_apb.write.inj_ctrl``
   * - INJ_COUNT
     - ``cg_apb.read.inj_count``
     - ``cg_apb.write.inj_count``
   * - RCV_COUNT
     - ``cg_apb.read.rcv_count``
     - ``cg_apb.write.rcv_count``
   * - EVT_LOST
     - ``cg_apb.read.evt_lost``
     - ``cg_apb.write.evt_lost``
   * - ERR_COUNT[c]
     - ``cg_apb.read.err_count``
     - ``cg_apb.write.err_count``
   * - CAP_LOC[c]
     - ``cg_apb.read.cap_loc``
     - ``cg_apb.write.cap_loc``
   * - CAP_SRC[c]
     - ``cg_apb.read.cap_src``
     - ``cg_apb.write.cap_src``
   * - CAP_ADDR_LO[c]
     - ``cg_apb.read.cap_addr_lo``
     - ``cg_apb.write.cap_addr_lo``
   * - CAP_ADDR_HI[c]
     - ``cg_apb.read.cap_addr_hi``
     - ``cg_apb.write.cap_addr_hi``
