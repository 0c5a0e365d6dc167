Wedgefield private L2 test plan
===============================

The L2 testbench drives ``wf_l2`` through its ports only. A behavioral home serves every slice,
plays three other caching agents and the fabric, and a reference model in C holds every line's
value in coherence order. Every core response, forwarded beat, BINV beat and writeback beat is
checked against that model, and every REQ, snoop answer and COMP_ACK against the state that the
L2 can be in as seen at its ports. Expected values never come from the design.

The tests are listed in ``dv/l2/tests.txt`` and run in both simulators with ``make test``. A test
that claims a race names its race counters with ``+need_cover=``, and it fails when one of them is
still zero at its end.

Checks in every test
--------------------

The following checks run in every test, so no single test is named for them:

* the core response of every request, data and error bit, against the reference model,
* the opcode, id, credit and state of every REQ,
* every snoop answer against the snoop table, and its htag,
* every COMP_ACK against a completion that waits for it, with the completion's htag,
* the home slice on ``rsp_out_slice_o`` of every RSP-out flit (PA[10:6] of the snooped line or of
  the request's line) and on ``dat_out_slice_o`` of every home beat (PA[10:6] of the BINV or
  writeback line),
* every DAT-out beat against a credit, its header and the line's value,
* the quiet ports in reset and during the tag sweep, and unknown output valids.

Features
--------

.. list-table::
   :header-rows: 1
   :widths: 40 40 20

   * - Feature
     - Test
     - Race counters
   * - Hits and misses in every state, E to M, S or O to UPG
     - ``l2_smoke``, ``l2_random_small_*``, ``l2_random_large_*``
     - none
   * - Snoop table, every snoop in every state
     - ``l2_snoop_table``, ``l2_snoop_table_large``
     - ``tbl_*``
   * - Snoop meeting a PUTX, WB_GO and WB_STALE after it
     - ``l2_snoop_wb``, ``l2_snoop_wb_large``
     - ``putx_*``, ``wb_go_after_cross``, ``wb_stale_after_cross``
   * - UPG taken by INV, FWD_X or BINV
     - ``l2_upg_lost_inv``, ``l2_upg_lost_fwdx``, ``l2_upg_lost_binv``
     - ``upg_lost_*``
   * - UPG served as GETX without a snoop, DAT M or COMP M
     - ``l2_upg_as_getx``, ``l2_upg_as_getx_comp``, ``l2_upg_as_getx_comp_large``
     - ``upg_as_getx_dat``, ``upg_as_getx_comp``
   * - COMP and forwarded beats in either order
     - ``l2_comp_before_fwd``, ``l2_fwd_before_comp``
     - ``comp_before_fwd``, ``fwd_before_comp``
   * - Fill performing waiting requests under S and E
     - ``l2_secondary_s``, ``l2_secondary_e``
     - ``secondary_*``
   * - Full MSHRs, writeback buffer, set and core table
     - ``l2_full_mshr``, ``l2_full_wb``, ``l2_full_set``, ``l2_full_core``
     - ``mshr_full``, ``wb_full``, ``set_full``, ``core_full``
   * - REQ and DAT-out credits held back
     - ``l2_credits_held``
     - ``read_credit_zero``, ``wb_credit_zero``, ``dat_out_credit_zero``
   * - DAT-out turns and the COMP_ACK wait behind snoop answers
     - ``l2_dat_out_turns``, ``l2_dat_out_turns_large``
     - ``home_beat_turn``, ``ack_behind_answers``
   * - Tag CE and UE, fail-stop
     - ``l2_tag_ce``, ``l2_tag_ue``
     - none
   * - Data CE and UE on a LOAD
     - ``l2_data_ce``, ``l2_data_ue``
     - none
   * - STORE over an uncorrectable word, then FWD_X and writeback
     - ``l2_data_ue_store``
     - ``ue_store_fwd_poison``, ``ue_store_wb_poison``
   * - Poisoned fills and held pairs
     - ``l2_poison_in``, ``l2_row_l6_held_ids``
     - ``poisoned_dat``, ``held_reuse_other_line``, ``held_late_fwd``
   * - DAT with error, and no pair held after it
     - ``l2_dat_error``, ``l2_held_ids_error``, ``l2_held_ids_error_large``
     - ``error_dat``
   * - WB_ERR
     - ``l2_wb_err``
     - ``wb_err``
   * - Protocol errors
     - ``l2_protocol_err``
     - none
   * - Registers and interrupt
     - ``l2_regs``, ``l2_regs_large``
     - none
   * - Reset in traffic and the first access after reset
     - ``l2_reset_mid``, ``l2_reset_first_access``, ``l2_reset_first_access_large``
     - none
   * - Full poison queue
     - no test
     - none

Design review rows
------------------

.. list-table::
   :header-rows: 1
   :widths: 8 52 40

   * - Row
     - Test
     - Race counters
   * - L1
     - ``l2_row_l1_victim_snoop``
     - ``victim_snoop``
   * - L2
     - ``l2_row_l2_victim_store``
     - ``victim_store``
   * - L3
     - no L2 test, because a reset of the L2 alone is not supported (system testbench, not yet
       built)
     - none
   * - L4
     - ``l2_row_l4_failstop_fwd``
     - ``failstop_fwd``
   * - L5
     - ``l2_row_l5_store_race``
     - ``store_race``
   * - L6
     - ``l2_row_l6_held_ids``
     - ``held_late_fwd``, ``held_reuse_other_line``
   * - L7
     - the slice checks of every test, counted in ``l2_dat_out_turns``
     - ``slice_checked_rsp``, ``slice_checked_dat``
   * - L8
     - ``l2_data_ue``, ``l2_data_ue_store``
     - ``ue_store_fwd_poison``, ``ue_store_wb_poison``
   * - L9
     - ``l2_dat_out_turns``, ``l2_dat_out_turns_large``
     - ``home_beat_turn``, ``ack_behind_answers``
   * - L10
     - the random runs only, with no race counter of the testbench for a park result that meets a
       free pulse
     - none
   * - L11
     - ``l2_row_l6_held_ids``, ``l2_dat_error``, ``l2_held_ids_error``
     - ``held_late_fwd``, ``error_dat``
   * - L12
     - no test, the performance runs are not yet built for the L2
     - none
   * - L13
     - ``l2_secondary_s``, ``l2_secondary_e``
     - ``secondary_*``
   * - L14
     - ``l2_reset_mid``, ``l2_upg_lost_inv``
     - ``upg_lost_inv``
   * - L15
     - ``l2_wb_err``
     - ``wb_err``
   * - L16
     - ``l2_upg_as_getx``, ``l2_upg_as_getx_comp``
     - ``upg_as_getx_dat``, ``upg_as_getx_comp``
   * - L17
     - no test, because the testbench cannot fill the poison queue from the ports
     - none

Bounds
------

The DAT-out bound follows from the turns. A writeback beat is taken as ready 8 cycles after its
WB_GO is driven, and a BINV beat 8 cycles after its BINV_DATA answer. From then on at most two
forwarded beats may leave before its beat 0, and at most two between its beat 0 and beat 1: one
for the forward class's turn and one that was chosen before the home beat was ready. The test
keeps one writeback and one BINV pending at a time, so no other home beat of the same class takes
a turn, and it places the stream's lines in banks 0 and 1 and the home ops' lines in banks 2 and 3,
so the home ops' reads never queue behind the stream's in one bank.

The COMP_ACK bound is 24 cycles from the last completion piece driven to the L2. It holds the fill
of about 9 cycles (DAT-in check, walk, install and COMP_ACK), the two-cycle wait and the snoops
already in the tag pipeline (issue register and three stages), with margin for the walk of one
waiting request.
