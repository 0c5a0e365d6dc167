Design review
=============

The plan was reviewed before design work by reviewers who had no part in it and were given only
the requirements and the plan. Each worked concrete cases through it step by step and reported
only faults that a failing case shows. A second review of the plan later added six cases, and the
protocol models added their own. The recovery rules were then amended (lost-line count, LOST reuse,
recovery trackers, failed-owner rules) and reviewed twice in the same way, once as a plan (rows 27
to 30) and once as the specification that the RTL implements (rows 31 to 37). The COMP_ACK and DAT-in
acceptance rules were reviewed once more as specification after they changed (rows 39 to 43). The
changes of the last round to the specification (the fence of failed agents, credits after reset and
counter clears) were reviewed twice as specification (rows 44 to 54). The rules of the memory
write path on write errors and write order were reviewed once as specification after they changed
(rows 55 to 59). This table keeps every
finding with its fix and the test or run that covers it. A finding whose test is not written yet
says so.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - 1
     - Filter full, every back-invalidation tracker busy, the last general tracker taken by a miss
       in a set with no other holder. The op waited for a retirement in its own set that never
       came, and under load every general tracker stranded this way.
     - hang
     - An op waiting for a back-invalidation tracker wakes when any entry that can serve one
       frees; a waiting back-invalidation takes a freed general entry before ingress; eight
       reserved back-invalidation trackers in the large build.
     - ``make model`` (pipeline model, no deadlock); ``top_binv_all_busy``, ``top_large_binv_all_busy``
   * - 2
     - A BINV tracker retires while its waiter finds no general tracker; a new request to the line
       passes the CAM, takes a tracker, and both proceed, ending with E and M in two agents.
     - data corruption
     - The CAM holds a line until no tracker, completion-wait entry or waiter holds it, and the
       hand-off to the oldest waiter is atomic and keeps set and way busy.
     - ``make model`` (pipeline model, one op per line); ``top_binv_waiter_hold`` and
       ``top_large_binv_waiter_hold`` (race counters ``waiter_holds_binv_line``,
       ``req_behind_holding_waiter``)
   * - 3
     - An op sent back at commit gave up its tracker and released the requests queued behind it;
       one of them read stale memory and got M while the victim's owner still held M.
     - data corruption, deadlock
     - A sent-back op keeps its tracker and replays when the BINV tracker of its line retires;
       the requests behind it stay queued.
     - ``make model`` (pipeline model, order); ``top_victim_race_sweep``, ``top_set_conflict_long``,
       ``top_large_set_conflict`` (race counter ``victim_park_with_waiter``)
   * - 4
     - A request passed the CAM, lost the pipeline entrance twice, issued after an older op
       committed its line as a victim, allocated it and got E while the old owner was still M.
     - data corruption
     - Every committed victim is matched against every op that passed the CAM and has not
       committed, including those waiting at the entrance.
     - ``make model`` (pipeline model, victim race); ``top_victim_race_sweep`` and its large copy,
       ``top_set_conflict`` (race counter ``victim_entrance``)
   * - 5
     - Large build, owner in O and its coarse group set; a UPG served as GETX sent INV and FWD_X
       to the owner, which dropped its dirty data before the forward arrived.
     - data corruption
     - The owner is never in the sharer field, and INV masks leave out the owner when it is sent a
       forward.
     - ``make model`` (message model); pipeline unit test of the mask rows; ``top_large_coarse_owner_group``
   * - 6
     - Tag or state error on the entry of an M line; the owner's PUTX triggered recovery, the
       QUERY left the owner out, nobody answered, and WB_STALE discarded the dirty data.
     - data corruption
     - QUERY goes to every agent that has not failed, the requester included.
     - ``make model`` (message model); ``top_ue_state_m_line``, ``top_large_ue_state_m_line``
   * - 7
     - A QUERY timeout counted as an I answer; the rebuild found no holder, the requester got E
       with stale memory, and the real owner stayed uncovered.
     - data corruption
     - A timeout declares the agent failed, its later responses are dropped, and a BINV or QUERY
       timeout writes the line to memory poisoned.
     - ``top_timeout_query``, ``top_timeout_binv``
   * - 8
     - LOST ways were never reclaimed, so one error cost a broadcast on every later miss in its set
       and the 90% figure failed after about 200,000 requests.
     - performance
     - One SECDED-protected parity word per set rebuilds a single lost tag; LOST only when two
       ways of a set lose their tags.
     - pipeline unit test (tag-word rebuild); ``top_ue_tag_one``; ``top_ue_tag_two``,
       ``top_lost_pair`` and ``top_lost_reuse`` (LOST ways recovered and reused, both builds);
       ``make perf`` (``perf_large_err_rate``)
   * - 9
     - A misrouted PUTX answered WB_STALE made the owner drop dirty data that its real home later
       read stale.
     - data corruption
     - A misrouted PUTX gets WB_ERR and the agent keeps its line; misrouted reads get DAT with
       error and grant I.
     - top-level error-completion test
   * - 10
     - Holding read trackers until COMP_ACK needed about 60 of 62 trackers at 0.45 lines per
       cycle; one more fabric cycle each way failed the target.
     - performance
     - A read tracker is freed when its completion is sent, and a completion-wait entry keeps the
       line blocked until COMP_ACK.
     - ``make perf`` (``perf_large_throughput``)
   * - 11
     - Decision, sharer update, re-encode and write setup in one stage was about 31 gate levels,
       and the 64-way issue arbiter about 27.
     - timing
     - Sharer update, re-encode and RAM write moved to a stage after commit with the bypass
       extended; the first AR or snoop issues from the committed result.
     - ``make synth`` (the latest path is listed in the known issues of the README)
   * - 12
     - Small build: every way of one set held by completion-wait entries, a waiter for each of
       those lines filling the wait queue, and every general tracker taken by a request to the
       same set that finds all ways held. The waiters get their lines but no tracker, and the
       trackers wait for ways that the waiters hold.
     - hang
     - One hand-off tracker that only a waiter already holding its line may take. That waiter
       hits its way, completes and releases it, so the set always moves.
     - ``make model`` (pipeline model, deadlocks with no hand-off tracker, passes with one);
       ``top_handoff_deadlock``
   * - 13
     - An agent already failed holds line A in M. A's entry turns UNKNOWN; QUERY skips the failed
       agent, nobody reports ownership, and the requester gets stale memory in E. Evicting A has
       the same hole, because the BINV mask omits the failed owner.
     - data corruption
     - A failed agent counts as timed out wherever it is the owner of a BINV, and a recovery in
       which no agent reports ownership while any agent is failed writes the line poisoned.
     - ``top_failed_owner``, ``top_large_failed_owner``
   * - 14
     - A requester fails after its DAT was sent and before its COMP_ACK; the completion-wait entry
       never frees, later requests to the line fill the wait queue and stall every agent.
     - hang
     - COMP_ACK is bounded by the snoop timeout, and its timeout releases the line and declares
       the agent failed.
     - ``top_timeout_comp_ack``
   * - 15
     - During recovery an agent whose copy was taken by FWD_X, with its PUTX still outstanding,
       reports M; if chosen as owner its stale data is written and the entry dropped while the
       real owner holds M.
     - data corruption
     - An agent whose copy was taken by FWD_X, INV or BINV answers QUERY with I even while its
       PUTX is outstanding.
     - ``make model`` (message model, crossing included); ``top_putx_cross_fwd_x``
   * - 16
     - A write error on W1 is followed by the poisoned rewrite of W1 after a newer good write W2 of
       the same line, leaving poison in place of the last store.
     - data corruption
     - A write is not issued while an older write of the same line waits for its B response or
       its poisoned rewrite.
     - ``top_axi_wr_err``; ``top_wr_err_two`` (two writes of one line)
   * - 17
     - A reset in mid-traffic with reads outstanding: stale R beats for an old ARID complete a new
       request of the same tracker after the sweep.
     - data corruption
     - The DRAM controller's AXI port must be reset with the slice or drained before reset; the
       specification states it and the testbench resets its memory model with the slice.
     - ``top_reset_mid``, ``top_reset_first_access``
   * - 18
     - Pipeline model: a request enters the wait queue in the cycle its line's last holder retires
       and is left waiting behind a holder that no longer exists.
     - hang
     - A line being released no longer matches in the CAM, so the request is admitted as a new
       holder once a tracker is free.
     - ``make model`` (pipeline model); ``top_hot_lines`` (race counter ``head_on_release``)
   * - 19
     - Pipeline model: a victim is committed in the same cycle that a request for the victim's
       line passes the CAM; the request runs beside the back-invalidation.
     - data corruption
     - The victim is also matched against the allocation of that same cycle.
     - ``make model`` (pipeline model); ``top_victim_race_sweep`` and its large copy,
       ``top_set_conflict`` (race counter ``victim_cam_same_cycle``)
   * - 20
     - Pipeline model: an op finds no free way in the cycle the holders of its set retire, and then
       waits for a retirement that has already happened.
     - hang
     - Retirements seen while an op is in the pipeline wake it as soon as its result is back.
     - ``make model`` (pipeline model); ``top_set_conflict`` (race counter
       ``set_all_held_on_retire``)
   * - 21
     - Pipeline model: an op caught by the victim race parks after the back-invalidation of its
       line has already retired.
     - hang
     - The parked op replays at once when its back-invalidation tracker is no longer busy.
     - ``make model`` (pipeline model); ``top_set_conflict_long`` and its large copy (race
       counter ``victim_park_after_binv``)
   * - 22
     - Pipeline model: back-invalidation trackers, and writebacks that emptied their way, kept the
       way in the CAM; after hand-off to waiters the stale ways blocked every way of the set.
     - hang
     - The CAM records a holder's way only while its line is resident in it.
     - ``make model`` (pipeline model); pipeline unit test of the result's way-valid flag;
       ``top_set_conflict`` (race counter ``handoff_from_binv``)
   * - 23
     - Message model: a requester that received dirty forwarded data fails before COMP_ACK; memory
       is stale and unpoisoned, and a later read of the line gets stale data.
     - data corruption
     - COMP_ACK is timed out and the agent declared failed. It stays listed as owner, so the
       failed-owner rules of row 13 poison the line at its next forward, eviction or recovery.
     - ``make model`` (message model, failure run); ``top_timeout_comp_ack`` (timeout);
       ``top_failed_owner`` (dirty forwarded data, then a read returns poison)
   * - 24
     - Message model: an agent answers a BINV with dirty data and is then declared failed on another
       line; the home drops its answer, so the dirty data is lost.
     - data loss, contained
     - A tracker still waiting for an answer takes it even from an agent declared failed after
       the snoop left, so the dirty data is written. Other responses from failed agents are
       dropped.
     - ``top_timeout_binv`` (BINV timeout); ``top_binv_late_data``,
       ``top_large_binv_late_data`` (late BINV data written)
   * - 25
     - Message model: an E line with a PUTX outstanding is downgraded by FWD_S, the entry turns
       UNKNOWN, and the rebuild lists the agent as a sharer; its PUTX then gets WB_STALE while it
       still holds a clean S copy.
     - coverage hole
     - On WB_STALE the agent drops whatever copy it still holds; the interface specification says
       so.
     - ``make model`` (message model, crossing run)
   * - 26
     - Message model: a LOST way whose line has no holders is never reclaimed; a set whose ways are
       all LOST stalls every miss without holders.
     - hang
     - The parity word carries a saturating lost-line count. An allocation may reuse a LOST way
       that nobody holds, without a snoop, and the count goes up by one, so a set never stops
       allocating because of lost tags.
     - ``make model`` (both models); ``top_all_lost``, ``top_large_all_lost``, ``top_lost_reuse``,
       ``top_large_lost_reuse``
   * - 27
     - Small build, one QUERY context. Every way of set S is UNKNOWN and unheld. A miss takes the
       context, finds no holder, waits for a way and posts one UNKNOWN way; the recovery of that
       way needs the context, which the waiting request still holds.
     - hang
     - The context is freed as soon as every answer is in. The tracker keeps the holder set and
       owner for its replay (holders in a register file), so a request waiting for a way never
       holds a context.
     - ``make model`` (pipeline model, fault run with the context held); ``top_all_lost``;
       recovery unit bench ``trk_rcv_small``
   * - 28
     - Ways 3 and 7 are LOST. Line B is rebuilt into way 7; way 3's tag word then fails and is
       rebuilt from a parity word that did not cover the lost flag, so way 3 comes back as an
       ordinary valid way, the set leaves broadcast mode, and a GETX for an M line of another agent
       misses and is granted M from stale memory.
     - data corruption
     - The parity word XORs the whole tag word, lost flag included. A tag word that cannot be
       rebuilt makes its way LOST, and a state-word error leaves a LOST way LOST.
     - ``make model`` (message model, fault run without the lost flag); ``top_lost_count``;
       pipeline unit tests
   * - 29
     - Agent 5 holds A in M in a broadcast-mode set and is declared failed. Software clears its
       failed bit, a GETS for A finds no owner and no failed agent, nothing is poisoned, and the
       requester gets stale memory in E.
     - data corruption
     - The failed-agent mask is cleared only by a reset of the slice. FAILED_LO and FAILED_HI are
       read-only.
     - ``top_regs_failed``, ``top_large_regs_failed``; ``make model`` (message model, fault run)
   * - 30
     - The injection registers could not damage two tag words of one set, the parity word with
       LOST ways present, or reach the lost-line count, so none of the amended logic was reachable
       from the ports.
     - coverage hole
     - INJ_CTRL.WORD 3 damages the tag words of two ways of one row in one write.
     - ``top_ue_tag_two``, ``top_lost_pair``, ``top_lost_count`` and their large-build copies;
       ``top_dmg_random_*``
   * - 31
     - Small build, scrubber stopped. The recovery queue is full of lines that are held. A request
       finds every way of its set UNKNOWN and unheld, and its post is refused. The queued lines are
       then dropped because they are held, no recovery tracker runs, nothing retires in the set,
       and the request waits for ever.
     - hang
     - Every request waiting for a way is also woken whenever a line leaves the queue, taken or
       dropped, so a refused post is always made again once the queue has room.
     - recovery unit bench ``trk_rcv_small`` and ``trk_rcv_large`` (wake on a dropped line);
       ``make model`` (pipeline model, stuck run, and a fault run without the wake that deadlocks);
       ``top_rcv_queue_held`` builds the full queue of held lines at the top level, and its race
       counter ``rcv_post_refused`` shows the refused post; the ``rcv_queue`` proof shows that a
       post is refused only while the queue is full and nothing leaves.
   * - 32
     - A recovery tracker recovers a line whose failed agent held it in M. Every other agent
       answers I and the way is invalidated, so a later GETS reads stale memory without poison.
     - data corruption
     - The poison rule of a recovery without an M, O or E answer while any agent is failed also
       binds a recovery tracker, which writes the line poisoned before it retires.
     - recovery unit bench ``trk_rcv_small`` and ``trk_rcv_large``; ``top_failed_owner`` covers
       the same rule for a request
   * - 33
     - An agent that answers late is declared failed and goes on sending reads. A GETS lists it as
       a sharer, a later GETX leaves it out of the INV mask, and its loads return stale data.
     - data corruption
     - A read-class request from a failed agent gets the error completion of a misrouted read and
       is logged as a REQ error. A PUTX from it was served normally until the fix of row 42.
     - ``top_failed_requester``; recovery unit bench; ``top_fail_random`` and
       ``top_large_fail_random`` (random, with a failing agent)
   * - 34
     - A failed agent's late COMP_ACK arrives after its completion-wait entry has been allocated
       four more times and its 2-bit epoch matches again, while the entry waits for another
       agent. The ack releases the line early and a later forward finds no data.
     - data corruption
     - A COMP_ACK or DAT-in beat is accepted only from the agent that its home index waits for.
     - ``top_comp_ack_wrap``; ``top_dat_in_wrong_agent`` and ``top_large_dat_in_wrong_agent``
       for the DAT-in check
   * - 35
     - A QUERY times out on a silent agent while another agent answered E. The line is written
       poisoned although the clean E copy equals memory, and a later read returns poison.
     - data loss, detected
     - A QUERY timeout writes the line poisoned only when no answer was M, O or E.
     - ``top_timeout_query`` (owner answered), ``top_timeout_query_no_owner``
   * - 36
     - A parity-word error, or an allocation that reuses a LOST way, leaves the set in broadcast
       mode until the lost line is requested again with holders. With such errors at one per
       1,000 requests, about 95 of 2,048 sets in broadcast mode saturate the RSP-in lanes after
       about 95,000 requests.
     - performance
     - None. The count is the plan's way to keep lost tags from stopping allocation, and a sticky
       maximum is its safe answer to a lost parity word. The error-rate figure is measured with
       errors drawn over the tag, state and parity words by their share of the filter's bits, and
       the README lists the limitation.
     - ``perf_large_err_rate`` (tag, state and parity words); ``top_dmg_random_*`` (all words,
       coherence only)
   * - 37
     - Gaps in the specification: the number of QUERY contexts and the wait for one, the name of
       the timeout register, whether a held LOST way takes a rebuilt line and where the count
       stops, the entry written after an UNKNOWN hit with no holder, a PUTX recovered on a miss,
       and a promise that a posted set frees a way within one recovery.
     - specification gap
     - Each is now stated in the interface specification.
     - ``top_lost_count``, ``top_lost_reuse``, ``top_all_lost``; pipeline unit tests
   * - 38
     - A COMP_ACK that its home index does not wait for, such as a second COMP_ACK of one
       completion or one sent after a DAT with error, carries the current epoch and comes from
       the expected agent. It is taken without being logged. A tracker that takes such a
       COMP_ACK before its own DAT has gone out (a late copy whose 2-bit epoch has wrapped)
       releases the line as soon as the DAT leaves, before the requester has installed it.
     - data corruption
     - The snoop unit takes a COMP_ACK only while its tracker or completion-wait entry waits for
       one, and drops and logs any other as RSP_DROP.
     - ``top_cack_unexpected`` (not written yet); cover point ``AckUnwantedDrop_C`` of
       ``wf_snp_rsp_check``
   * - 39
     - SNP_TIMEOUT 64, and the fabric gives no DAT-out credit for 80 cycles between the two beats
       of a DAT that completes into a completion-wait entry. The entry's wait started when the
       DAT was handed to DAT out, so it expired before the requester could acknowledge, and the
       requester was declared failed. A COMP_ACK checked in the cycle its wait was served as
       expired was neither taken nor logged, and one of two COMP_ACKs in consecutive cycles was
       dropped without a log.
     - false failure
     - A completion-wait entry starts its wait and timer only when the last DAT beat has left.
       The wait of a tracker or entry closes at expiry and on the first COMP_ACK taken, so exactly
       one of the two happens and every other COMP_ACK is logged as RSP_DROP. The specification
       gives the start points and the rule in the expiry cycle.
     - ``top_timeout_comp_ack``, ``top_random_bp_1``, ``top_large_random_bp``; assertions
       ``a_ack_and_expiry`` and ``a_expiry_before_dat``; ``top_cack_dat_credit_stall`` for a DAT
       held past the bound by DAT-out credits (race counter ``cack_wait_dat_credit_stall``)
   * - 40
     - Agent A is declared failed by one expired COMP_ACK wait while other trackers and
       completion-wait entries wait for its COMP_ACK. The specification said both that such a
       wait takes it and that any response of a failed agent is dropped.
     - specification gap
     - None in the RTL. Only the expired wait is released and moves its epoch on, and the other
       waits keep accepting A's COMP_ACK and expire on their own timers, which neither corrupts
       data nor hangs. A completion of a request that had its tracker before A failed needs a
       COMP_ACK, and a read refused after the failure gets the error DAT without one. The
       specification now says this and checks no failed mask for COMP_ACK or snoop answers.
     - ``top_timeout_comp_ack``, ``top_fail_random``, ``top_failed_requester``
   * - 41
     - After the 2-bit epoch of an index wraps to a new wait for the same agent, a late COMP_ACK
       of that agent passes the index, epoch, source and wait checks, so the specification's
       promise that the source check drops it, and that a second COMP_ACK is always dropped, was
       not true. The htag of an error DAT was not given.
     - specification gap
     - The drop rule is exactly the four checks, and no COMP_ACK wait starts on an agent that is
       in the failed mask when its completion is sent. The tracker or completion-wait entry is
       released at once without a log. A late COMP_ACK can match only a wait of its own sender at
       its own index, the expiry that left it late declared the sender failed, and the mask shows
       it before the index can be allocated again (assertion ``a_reuse_before_fail``), so every
       later wait at that index is on another agent. A completion-wait entry takes no COMP_ACK in
       its fill cycle, when it still holds the agent of its last wait. The error DAT carries the
       tracker's index and the epoch of its allocation.
     - ``top_comp_ack_wrap`` (wrap to another agent), ``top_cack_wrap_same_agent`` and
       ``top_large_cack_wrap_same_agent`` (race counters ``cack_late_epoch_match`` and
       ``cack_wait_skipped_failed``)
   * - 42
     - A's PUTX for X gets WB_GO with epoch 1 and its data is late. The wait expires, X is
       written poisoned and the tracker retires still at epoch 1. After three allocations the
       tracker sends WB_GO for A's PUTX of Y with epoch 1, and A's late beats of X are written
       as Y, unpoisoned.
     - data corruption
     - No writeback-data wait starts on a failed agent. Ingress refuses a PUTX from a failed
       agent with WB_ERR and a REQ error, leaving the filter entry to the failed-owner rules. A
       PUTX admitted earlier whose agent has failed when its WB_GO would be sent gets WB_ERR, its
       line is written poisoned and the refusal is logged as a REQ error. A BINV tracker whose
       owner has failed at its allocation waits for no data, and a snoop timeout sets all its
       agents in the failed mask at once. The
       failed mask shows the agent of an expired wait before its index can be allocated again
       (assertion ``a_reuse_before_fail``), so a late beat finds no wait of its agent at its index
       at any epoch width. Each tracker tells the writeback buffer whether its wait is open, and a
       beat checked in or after the expiry cycle is dropped, so acceptance and expiry exclude each
       other (assertions ``BeatAtExpiry_A``, ``PoisonAndData_A``).
     - ``top_timeout_wb_data``, ``top_timeout_binv``, ``top_putx_crossing``;
       ``top_late_wb_beat_wrap`` and ``top_large_late_wb_beat_wrap`` (race counters
       ``late_beat_epoch_match`` and ``putx_failed_refused``); ``top_wb_beat_expiry`` and
       ``top_large_wb_beat_expiry`` (``wb_beat_pre_expiry``, ``wb_beat_at_expiry``,
       ``wb_beat_post_expiry``)
   * - 43
     - The slice is reset while a COMP_ACK or DAT-in beat is held in the fabric, which delivers it
       after the initialization sweep. Every epoch restarts at 0, so the flit can match a new wait
       and a beat is written as another line's data.
     - specification gap
     - None in the RTL. The specification now requires the fabric's RSP-in and DAT-in paths to be
       reset with the slice or drained before ``rst_ni`` is released, and gives the epoch reset
       value of 0.
     - no test yet
   * - 44
     - Completion-wait entry C waits for A's COMP_ACK. The wait expires, but the failed mask was
       set only by a snoop timeout or a logged TIMEOUT error, and an event lost to a full holding
       register set nothing. C, reused for A's later reads, took the held COMP_ACK at a wrapped
       epoch and ended a later wait early, and B's GETX read memory while A installed M. The mask
       also lags the expiry by two cycles, in which a new wait could start on A.
     - data corruption
     - The bit is set by the expiry or snoop timeout itself, two cycles after it is found or
       served, whether or not its event is captured or counted. Neither the timeout walk of the
       snoop unit nor the timeout service of the tracker table can lose a TIMEOUT event. Ingress
       gets the mask. An agent counts as failed from the cycle it shows in the mask, and an index
       released by an expiry is not allocated again before then (assertion
       ``a_reuse_before_fail``).
     - ``top_timeout_comp_ack``; ``top_cack_wrap_same_agent`` and
       ``top_large_cack_wrap_same_agent`` (race counters ``cack_late_epoch_match`` and
       ``cack_wait_skipped_failed``); ``top_late_wb_beat_wrap``. No test loses a TIMEOUT event,
       because no path can.
   * - 45
     - Victim O with owner A and sharer B. A's failure was checked at the lookup for the BINV
       destinations and at the allocation for the data wait, so an owner failing in between
       answered BINV_DATA with no data wait to end, and with SNP_TIMEOUT 0 the tracker never
       retired. The outcome of a beat checked in the cycle the owner's BINV timeout is found was
       not given.
     - hang
     - The failed mask in the lookup cycle, which is also the cycle the BINV tracker is
       allocated, decides both the destinations and whether a data wait exists. An owner that
       fails later, before the flit leaves, is left out of it and counts as timed out (row 51). A
       BINV owner that times out without an answer ends its data wait like an expiry: a beat checked in or after that cycle is dropped, a first beat already
       taken is discarded with the poisoned write, and two beats already taken are written.
     - ``top_timeout_binv``, ``top_timeout_binv_data``, ``top_binv_answer_after_fail`` (race
       counter ``binv_data_after_other_fail``), ``top_wb_beat_expiry`` and
       ``top_large_wb_beat_expiry``
   * - 46
     - The statement that WB_GO, or a BINV to a victim's owner, leaves only after room for both
       beats is reserved had been deleted. A writeback-data timer could then count AXI write
       stalls, DAT-in credits or PUTX trackers of the home and fail a correct agent.
     - false failure
     - None in the RTL, which reserves the room before either flit. The specification states it
       again under DAT-in beats.
     - ``top_random_stall``, ``top_wb_class_stall``, ``top_random_bp_1``, ``top_large_random_bp``
   * - 47
     - The REQ class, syndrome bit 4, the error table and the WB_ERR obligation still described
       only a misrouted request or a read from a failed agent. A PUTX refused after its lookup
       wrote its line poisoned with nothing logged.
     - specification gap
     - The texts name a request from a failed agent and a misrouted or refused PUTX, and the
       error table row is limited to refusal at admission. The refusal after lookup is logged as
       a REQ error with bit 4 and the address of the line written poisoned.
     - ``top_late_wb_beat_wrap`` and ``top_large_late_wb_beat_wrap`` (race counter
       ``putx_failed_refused``), ``top_failed_requester``
   * - 48
     - GETX from B, FWD_X to A. A times out, B gets memory data marked poisoned, and the tracker
       waits for B's COMP_ACK at the same epoch, because a forward timeout does not advance it.
       A's FWDED, checked 20 cycles later, still met the acceptance rule as written. The outcome
       of an answer checked in the cycle the timeout is found was not given.
     - specification gap
     - None in the RTL. The timeout walk clears the pending agents of a tracker in the cycle it
       takes it, so a later answer is dropped and logged as RSP_DROP. An answer checked in that
       cycle still finds its agent pending and is taken, and its agent is still declared failed
       and logged. This is safe, because the tracker acts on the answer as on one that came
       before the bound. The specification now gives both outcomes.
     - ``top_timeout_fwd``, ``top_timeout_fwd_x``, ``top_timeout_inv``, ``top_timeout_binv``,
       ``top_timeout_query`` (each drops a late answer); no test reaches the answer in the cycle
       the timeout is found
   * - 49
     - R's GETS is forwarded to X, X times out, and R completes with memory data marked
       poisoned. R reuses the transaction id for a GETS completed by COMP S with data forwarded
       from Y, and X's late data reaches R first and is installed. R cannot match by htag,
       because the COMP may carry a completion-wait entry's htag.
     - data corruption (system level)
     - None in the RTL, because forwarded data goes from agent to agent. An agent obligation now
       says that a requester drops forwarded data that comes after a poisoned DAT from the home
       with the same transaction id, and does not use the id again for a GETS, GETX or UPG until
       the slice is reset or the late data has come.
     - no test (the obligation is on the agents)
   * - 50
     - Entry O with owner A and sharer Q. R's GETX and A's PUTX are admitted, then A fails. R's
       lookup skips the forward to A and R gets memory data marked poisoned, so A's PUTX gets
       WB_STALE while A still holds O, against the rule that only a clean S copy is left.
     - specification gap
     - None in the RTL. The specification says that such a PUTX gets WB_STALE with nothing
       logged, and why this is harmless: a failed agent is sent no snoop and its requests are
       refused, so its copy never reaches memory or another agent, and the line was already
       handed on marked poisoned. The same holds when a recovery left the agent out and wrote
       the line poisoned.
     - no test of a PUTX whose agent fails while it waits
   * - 51
     - A BINV to owner A and sharer S1 stalls on SNP credits and A fails meanwhile. The rule that
       an owner left out counts as timed out covered only a snoop whose destinations had all
       failed, so the owner wait seemed never to end. Separately, the BINV data wait started when
       every other answer was in, which a sharer that times out never gives.
     - hang (reported)
     - None in the RTL, which neither hangs nor loses data. The snoop unit leaves A out of the
       flit, clears its pending bit and marks the job lapsed, and the job times out once every
       other answer is in or timed out (assertion ``LapseTimesOut_A``). The tracker sees no
       answer from A and writes the line poisoned. A snoop timeout clears the pending agents, so
       the snoop is done and the data wait starts after a sharer's timeout too. The
       specification now says both.
     - ``top_binv_owner_fail_unsent``, ``top_large_binv_owner_fail_unsent`` (race counter
       ``binv_owner_fail_unsent``)
   * - 52
     - The same COMP_ACK arrives on both RSP-in lanes in one cycle, or the tracker table has an
       expiry and a refused WB_GO to report in one cycle. The specification said that each unit
       reports at most one event per cycle, but not what happens to a second one.
     - specification gap
     - None in the RTL. The specification lists the sources that hold their own event in each
       unit and says that the timeout walk and the tracker table lose no event, while an event of
       an RSP-in lane or of the memory path that finds its source still full is lost and counted
       in EVT_LOST.
     - ``top_evt_lost_clear`` and ``top_large_evt_lost_clear`` (race counter
       ``lost_event_meets_clear``); no test of two drops in one cycle
   * - 53
     - An FWD_X with htag 5 and epoch 1 held in the fabric reaches X after a reset of the slice,
       and X's answer matches the first allocation of tracker 5 after the reset. Only the RSP-in
       and DAT-in paths had to be reset with the slice. The reset list also said the slice holds
       no SNP credits during the sweep, against the credit rule, and an early credit was said to
       be flagged as an error of no class.
     - data corruption
     - None in the RTL. Every fabric path must be reset with the slice or drained, and the fabric
       returns its full SNP and DAT-out credit counts. The reset list drops the credit statement,
       and an early credit is said to fire a simulation assertion that reset does not disable
       (``SnpCreditInReset``, ``DatOutCreditInReset``), with no register recording it.
     - ``top_credit_first_cycle`` and ``top_large_credit_first_cycle`` (race counter
       ``credit_first_cycle``); no test of a reset with flits in the fabric
   * - 54
     - Several rules were open: the epoch of a WB_ERR sent after lookup, which DAT beat checks
       the failed mask, whether the line is released when no wait starts, DAT_DROP for beats with
       a current htag, when the counters show an event, events lost to saturation before a
       clear, and bounds of 1 to 3, for which the waits cannot expire within 1.25 times the
       bound.
     - specification gap
     - None in the RTL. The specification gives each as the RTL has it: the WB_ERR carries the
       epoch from before the advance of its poisoned write, the mask is checked in the cycle the
       second DAT beat is driven (or the cycle before a COMP is driven), the line is released
       with the entry, DAT_DROP covers every beat not accepted, a counter shows an event the
       cycle after it reaches it, and the waits count ticks of a quarter of the bound but at
       least one cycle.
     - ``top_cack_dat_credit_stall`` (race counter ``cack_wait_dat_credit_stall``),
       ``top_cack_wrap_same_agent`` (``cack_wait_skipped_failed``), ``top_evt_lost_clear``,
       ``top_rcv_count_clear``; no test of a bound of 1 to 3
   * - 55
     - Every write of one line is answered with an error (a hard memory fault, or a line with no
       memory behind it). The line is written again after each response for good, its entry and
       every request to it wait, and sixteen such lines (eight in the small build) hold the whole
       writeback buffer.
     - hang, with a memory fault
     - None in the RTL. A bound on the rewrites would let a later read return the line's old data
       unpoisoned, because nothing else marks it. The specification makes it a memory obligation
       to answer OKAY to a write of any line after a bounded number of error responses, and says
       what a line whose writes always fail holds. Listed in the README known issues.
     - ``top_axi_wr_err_twice``, ``top_axi_wr_err_many`` and their large copies (two and more
       error responses in a row, then OKAY); no test of a line that never takes a write
   * - 56
     - Two writebacks of one line are in the buffer, and the first is answered OKAY. The
       meeting-points rows let a read of the line go out then, while the second write is still in
       the buffer, and the read can return the first write's data.
     - specification gap
     - None in the RTL, where a read waits for every entry of its line. The rows now say that a
       read waits for every write of the line in the buffer, rewrites included, to be answered
       OKAY, and that a second writeback waits for the first to be answered OKAY.
     - ``top_wr_err_two``, ``top_axi_wr_err_twice``
   * - 57
     - The order rule of writes was broken by every rewrite, which leaves after later writes of
       other lines, and did not say how two writes that complete in one cycle, a write held for an
       older write of its line or several waiting rewrites are ordered.
     - specification gap
     - None in the RTL. The order now applies to first writes, a poisoned write that the home
       makes goes ahead of DAT-in data that completes in the same cycle, a held first write holds
       the later ones, and rewrites go in the order of their B responses. The order of a
       rewrite and the first writes of other lines is free.
     - ``top_wb_order_binv``, ``top_wb_order_expiry`` and their large copies (race counter
       ``poison_fill_meets_din``), ``top_wb_order_random``; the write order check of every test
   * - 58
     - The capture fields of an AXI_WR event, and whether an error of a rewrite is a new event,
       were not given.
     - specification gap
     - None in the RTL. The register specification gives CAP_ADDR and CAP_SRC.IDX of the event
       and counts one event per error response.
     - ``top_axi_wr_err_twice``, ``top_axi_wr_err_many`` (count and CAP_ADDR); no test reads
       CAP_SRC.IDX of this class
   * - 59
     - The DRAM controller is drained instead of reset while a line keeps failing. The slice
       writes the line again after every error, so the drain never ends, and memory keeps the
       line's old data unpoisoned across the reset.
     - specification gap
     - None in the RTL. The specification says that the controller must then be reset with the
       slice, and that memory keeps the old data across the reset.
     - no test

Private L2 plan
---------------

The plan of the private L2 was reviewed in the same way before its design work, by one reviewer
who had no part in it and was given the requirements, the plan and the home's interface
specification. The rows below keep its findings with the fixes that the L2's interface
specification and microarchitecture now state.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - L1
     - A miss picks V, held in M, as its victim at its decision stage. An FWD_X for V one stage
       behind sees V gone from the set through the bypass but not yet in the writeback CAM and
       answers NODATA. The home gives stale memory to the requester as M, and the later PUTX of V
       gets WB_STALE.
     - data corruption
     - The victim leaves the array and enters the writeback CAM at the same stage, and the bypass
       carries the move; a snoop that finds the entry's copy still under way waits for it.
     - ``l2_row_l1_victim_snoop``
   * - L2
     - A STORE hits V in way w and reads its beat. A miss in the same set picks way w and copies
       the beat before the STORE writes it, the STORE then writes into the way reserved for the
       new line, and the PUTX of V carries the old data.
     - data corruption
     - Data ops on one set and way take effect in pipeline order, so the victim copy waits behind
       the older STORE.
     - ``l2_row_l2_victim_store``
   * - L3
     - R holds D in M, fail-stops and is reset alone before any home times it out. A later FWD_S
       for D gets NODATA and the requester reads stale memory, and old completions in the fabric
       match new ids.
     - data corruption
     - The L2 is reset only with every home slice and the fabric, and the specification says what
       its ports do during and after reset.
     - the system testbench (not yet built)
   * - L4
     - R answers FWDED, then a tag error stops R before the forwarded beats leave. The home sends
       COMP to X, which waits for the data for ever, and X's COMP_ACK wait expires, so a healthy
       agent is declared failed.
     - hang
     - In fail-stop the L2 still sends the data beats of every answer already decided.
     - ``l2_row_l4_failstop_fwd``
   * - L5
     - R's STORE waits on its GETX. R installs the fill and sends COMP_ACK, and Q's GETX takes the
       line by FWD_X before R's STORE replays behind fills and snoops. Both L2s repeat this without
       bound.
     - livelock
     - The fill performs the requests that wait on its MSHR as far as its grant allows, and
       COMP_ACK follows them.
     - ``l2_row_l5_store_race``
   * - L6
     - Every poisoned home DAT held its (MSHR, generation) pair until a slice reset. After about
       128 poisoned reads no MSHR was usable and every later miss waited for ever.
     - hang
     - The forwarded beat carries the line address, and a held pair is barred only for its own
       line.
     - ``l2_row_l6_held_ids``

The reviewer also worked without a fault: hits in every state, a STORE to E and to S or O, silent S
and E victims, a PUTX crossing each snoop, a UPG that loses to a GETX, COMP and forwarded data in
either order, snoops meeting the L2's own request, full MSHRs, writeback buffer, set or core table,
REQ and DAT-out credits, and the containment of fail-stop by the home's failed-agent rules. The
recomputed budgets are in "Wedgefield private L2 microarchitecture", section "Budgets".

Private L2 specification
------------------------

The L2's interface specification and microarchitecture were then reviewed in the same way by a
reviewer who had no part in them and was given only the requirements and the specifications. Rows
L7 to L15 keep that review's findings, and rows L16 and L17 were found during the design of the
units and are kept with them.

.. list-table::
   :header-rows: 1
   :widths: 4 34 8 30 24

   * - #
     - Failing case
     - Severity
     - Fix, or reason for none
     - Covering test or run
   * - L7
     - Snoop answers, COMP_ACK and home beats carried no home slice. In a fabric of several slices
       an answer, a COMP_ACK or writeback data could be routed to a slice other than the one that
       sent the snoop or completion, and the line's own home never got it.
     - data corruption
     - The L2 drives the home slice (PA[10:6] of the line) on ``rsp_out_slice_o`` with every
       RSP-out flit and on ``dat_out_slice_o`` with every home beat, and the fabric routes by them.
     - the L2 testbench checks the slice of every RSP-out flit and home beat (every L2 test)
   * - L8
     - A STORE read a beat with an uncorrectable word, merged its bytes and wrote the beat back
       with good check bits. A later forward or writeback of the line then sent the garbage word
       unpoisoned.
     - data corruption
     - The STORE completes with an error and writes every uncorrectable word back with two check
       bits flipped, so the word stays uncorrectable and poisons every beat read from it until the
       next fill.
     - ``l2_data_ue``
   * - L9
     - DAT out gave forwards fixed priority, so a stream of forwards held writeback and BINV beats
       past the home's wait for them, and a stream of snoop answers could hold a COMP_ACK past the
       home's COMP_ACK wait. The home then declared a healthy L2 failed.
     - hang
     - Forwarded, BINV and writeback beats take turns beat by beat. A COMP_ACK that has waited two
       cycles holds new snoops out of the tag pipeline until it has left.
     - ``l2_dat_out_turns``
   * - L10
     - A request parked on an MSHR or writeback entry whose free pulse fell in the same cycle as
       the park result. The pulse had passed, so the request was never woken.
     - hang
     - A park result whose resource was freed in that cycle or the two before wakes the request at
       once.
     - the random runs, with the core table's cover point ``park_after_free``
   * - L11
     - Held pairs failed three ways. An error DAT held its pair, so 128 retries of a refused read
       left no usable MSHR. The first late forwarded beat released its pair, and the second late
       beat then completed a new request of the pair to the same line. A pair held again for a
       second line lost the hold for the first, whose late beats could complete a new request.
     - hang, data corruption
     - No pair is held after a DAT with error. A pair is released only when both late beats have
       come, or by the release register, and a pair held for two lines is barred for every line
       until the release register.
     - ``l2_row_l6_held_ids``, ``l2_dat_error``
   * - L12
     - With one home slice only the lines of that slice reach the L2, which is one bank and 32
       sets, so the hit budgets over random sets and four banks cannot be measured.
     - specification gap
     - The L2 testbench's home serves every slice, and the specification states the minimum of 2
       READ-class REQ credits for the miss figure.
     - ``make perf`` (not yet built for the L2)
   * - L13
     - The specification said both that a younger request to a line starts only after the older
       has completed and that the fill performs the waiting requests, so two outcomes were
       allowed for a LOAD behind a miss.
     - ambiguity
     - One rule: a request waits behind the youngest earlier request to its line, and the fill of
       the older one performs it in order as far as the grant allows, before COMP_ACK.
     - ``l2_secondary_s``, ``l2_secondary_e``
   * - L14
     - What a reset does to outstanding core requests, and how a UPG converted by a snoop before
       its REQ left is sent, were unstated.
     - specification gap
     - The core is reset with the L2, and a reset drops its outstanding requests without a
       response. A UPG converted before its REQ left is sent as GETX.
     - ``l2_reset_mid``, ``l2_upg_lost_inv``
   * - L15
     - The plan made WB_ERR fatal and also had the writeback entry answer snoops until reset. A
       dirty entry kept after WB_ERR parks every core request to its line for ever.
     - hang
     - WB_ERR starts fail-stop, which answers every core request with an error, and the home's
       failed-agent rules contain the line.
     - ``l2_wb_err``
   * - L16
     - A UPG that the home served as GETX, because it did not list the L2 exactly, had its fill
       treated as a COMP_UPG. The STOREs merged into the fill buffer were never written to the
       array and were lost.
     - data corruption
     - A UPG completed by DAT or COMP writes its fill data into the way that still holds the line,
       and only a COMP_UPG skips the data write.
     - ``l2_upg_as_getx``
   * - L17
     - A data read that found an uncorrectable word waited for room for its poison op. The poison
       op waited for room in a full bank queue, which waited on the data path.
     - hang
     - A poison op that finds its queue full is dropped. This is safe because the word stays
       uncorrectable and every later read reports it again.
     - no test of a full poison queue
   * - L18
     - The reset sweep wrote each set's PLRU word from the PLRU RAM's own read data, which is
       unknown after power-up. The victim choice then ran on unknown bits and could pick a way
       that an MSHR had reserved, so a dirty line was overwritten and lost (found by the L2 tests
       in the four-state simulator, which Verilator's random initial values hid).
     - data corruption
     - The sweep writes zero PLRU words. The issue handshakes of the tag pipeline no longer depend
       on the payload of an idle source.
     - every L2 test in the default simulator, which checks the victim rule by assertion
   * - L19
     - A forward or BINV answered from a writeback entry reads the entry's data later, from the
       queue of the line's bank. WB_STALE or the WB_GO beats could free the entry first, and a new
       victim copy into it could overwrite the data that the forward was still to send.
     - data corruption
     - The writeback buffer counts the reads that each entry's answers still owe and frees an
       entry only when none is pending. An entry whose line a snoop took before its PUTX left
       sends no PUTX and is freed the same way.
     - ``l2_snoop_wb``; no test holds a bank queue long enough to reach the old window
