Formal proofs
=============

We prove the parts of the slice that simulation covers least evenly: the ECC of the filter words,
the sharer encoding of the large build, and the commit decision of the filter pipeline. Each proof
is run by SymbiYosys on a harness around one unit, at the sizes named below, and ``make formal``
runs them all.

How the proofs are built
------------------------

- Every proof is ``dv/formal/<name>.sby``, with its harness in ``dv/formal/<name>_fv.sv`` (module
  ``wf_<name>_fv``). ``make formal`` runs each one as ``sby -f -d build/formal/<name>``,
  ``FORMAL_JOBS`` at a time (4 by default), prints one line per proof with its mode and result and
  a final count, and fails unless every status file reads PASS.
- The RTL is read with ``read_slang -D FORMAL -U SYNTHESIS``. ``FORMAL`` turns the assertion macros
  of ``rtl/wf_assert.svh`` into immediate assertions of one expression, and the slang front end
  defines ``SYNTHESIS`` by itself, so it is undefined again to keep the signals that the
  assertions read.
- A module without a clock writes its properties with ``WF_ASSERT_COMB`` and
  ``WF_ASSERT_COMB_IMPLIES``. In simulation these are deferred immediate assertions that run in
  every test, and under ``FORMAL`` they are the assertions that the proof reads, so a property of
  the unit is the same text in both.
- Assertions of a unit that use ``|=>`` or ``##`` are kept out of the ``FORMAL`` read.
- Mode ``prove`` is a complete proof. A proof that can only be bounded says ``bmc`` with its depth
  and the reason below. An undecided proof fails the target.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Proof
     - Module
     - Properties
     - Mode
     - Sizes and bound
   * - ``secded``
     - ``wf_secded_enc``, ``wf_secded_dec``
     - a clean word decodes unchanged with a zero syndrome and no flag; every single-bit error,
       in a data or a check bit, is corrected to the written data and flagged corrected; every
       double-bit error is flagged uncorrectable and not corrected
     - prove, abc pdr
     - word widths 22, 28, 29, 32, 33 and 37, the tag, state and parity words of both builds
   * - ``sharer_codec``
     - ``wf_sharer_codec``
     - after any sequence of adds, removes and encodes from a mask, the expanded field contains
       every agent added or encoded and not removed since
     - prove, k-induction of depth 2 (smtbmc, yices)
     - large build (64 agents, four pointers, 16-bit coarse vector)
   * - ``sf_decide``
     - ``wf_sf_decide`` with ``wf_plru`` and ``wf_sharer_codec``
     - see the list below
     - prove, abc pdr
     - small build (8 ways, 16 agents)

The ``sf_decide`` proof covers every assertion of ``wf_sf_decide`` and of the PLRU and codec
instances inside it, on any row that the filter can hold and any op:

- a commit that grants E or M writes an EM entry owned by the requester with no sharer, and its
  invalidation mask and forward together cover every other holder of the current entry that has
  not failed (``ExclusiveGrantAlone``, ``ExclusiveGrantSnoopsHolders``);
- a PUTX from an agent that is not the owner completes with WB_STALE and writes back exactly the
  current entry, if it writes at all (``StalePutxKeepsEntry``);
- a request that misses in a set in broadcast mode does not commit, and goes to recovery unless it
  waits on a victim (``BroadcastMissRecovers``);
- an allocation never evicts or reuses a way that is held or was committed just before, and a
  victim is always an eligible way (``AllocationSkipsExcluded``, ``VictimEligible``);
- the lost-line count never leaves its maximum and moves by at most one
  (``CountStaysAtMax``, ``CountStepsByOne``);
- an owner is never written into its own sharer field, a forward never goes to the requester, an
  entry is written only by a commit, and the PLRU bits and count change only on a commit.

The rows the harness allows are those the pipeline hands to the decision: a way hits exactly when
its tag word is valid, not LOST and equal to the op's tag, no two ways hit, no EM or O entry
lists its owner as a sharer, and a rebuilt entry is never UNKNOWN. Everything else (held ways,
failed agents, lost-line count, PLRU bits, races and tracker availability) is free.

An allocation may take an invalid way that was committed in the cycle before, because that
commit was a PUTX or a recovery that invalidated the way and no tracker holds it. The property
is stated for ways that carry a line.

The ``sharer_codec`` harness keeps the field and an exact set of holders in two registers and
applies one free step each cycle: add an agent, remove an agent, encode a free mask (as a rebuild
does) or hold. The property holds in every state where the set is covered by the field, so
induction closes after one step. Removes are included although the commit decision never removes
a sharer today.

In the ``secded`` and ``sharer_codec`` proofs only the harness properties are proved. The unit's
own assertions run in every simulation and are removed from these two proofs with ``chformal``,
because the decoder's re-encoding doubles the XOR logic of the ECC proof and the codec's second
decode of every field slows the induction of the codec proof past a few minutes. The codec
assertions of the small build are proved within ``sf_decide``.

Queues, line ownership, credits, error log and tracker progress
---------------------------------------------------------------

These proofs cover what random simulation reaches least reliably: order, exclusive ownership of a
line, entries neither lost nor duplicated, and progress within a bound. Each proof is run by
SymbiYosys from ``dv/formal/<name>.sby`` on a harness ``dv/formal/<name>_fv.sv`` that sets a small
size, drives the inputs freely within the rules the rest of the slice keeps, and holds the
environment's part of the proof. The properties themselves are assertion macros in the modules, so
every simulation checks them too. The proofs read the RTL with ``FORMAL`` defined, where the macros
become immediate assertions of the current cycle.

A property about entries that pass through a queue follows one watched entry. The solver chooses
which entry to watch, so a proof covers every entry, and simulation watches the next entry
pushed while no other is watched. The watched entry's count of entries ahead of it must stay below
the queue's count, the entry must stay stored where that count puts it, and it must leave with its
own contents when nothing is ahead. An entry that left early, never left, left twice or overtook
another breaks one of these.

The ingress and tracker proofs use the proof configuration ``dv/formal/wf_cfg_formal_pkg.sv``,
which replaces the build package with four agents, a 16-set 2-way filter, four trackers, two
completion-wait entries and three waiters, because the small build does not fit the solvers. The
other proofs take the small build's package or their own parameters.

A proof in mode prove passes by k-induction at the depth given, or by PDR where the table says
so, and holds for every reachable state at the size of the harness. A bounded proof (bmc) holds
only for the stated number of cycles after reset.

.. list-table::
   :header-rows: 1
   :widths: 10 18 40 10 6 16

   * - Proof
     - Module
     - Properties
     - Mode
     - Depth
     - Reason for a bound
   * - ``fifo``
     - ``wf_fifo``, ``wf_req_fifo`` at depths 1, 3 and 8
     - every entry leaves once, in push order, with its own data (``WatchInOrder_A``,
       ``a_watch_in_order``); count within the depth, pointers consistent with the count
     - prove
     - 6
     - none
   * - ``credit``
     - ``wf_credit_counter`` at 3 bits with a maximum of 5, and at 2 bits with a maximum of 3
     - the count never exceeds its maximum (``CreditMax_A``, ``CreditOverflow_A``), never spends
       below zero, and the credits held by the counter and by a far side that returns only what it
       holds always add up to the maximum
     - prove
     - 20
     - none
   * - ``rcv_queue``
     - ``wf_rcv_queue`` at its depth of 4
     - a post is merged into a queued copy of its line, kept, or refused only while all four
       entries are taken and none leaves (``RcvRefusedFull_A``); after a refusal the queue stays
       full until a line leaves (``RcvFullUntilLeave_A``); a kept line leaves once, at the head,
       in post order (``RcvWatchInOrder_A``); no line is queued twice
     - prove
     - 8
     - none
   * - ``err``
     - two ``wf_err_merge`` of three sources each, ``wf_err_lost`` and ``wf_err_log`` of five
       sources, connected as in ``wf_ras``, and ``wf_rcv_count``
     - an event that finds its holding register full raises its class on ``lost_o`` in that
       cycle (``LostFlagged_A``); a held event leaves once, with its contents, within one round of
       the sources (``EventOut_A``, ``EventTakenInRound_A``); every lost flag reaches the log's
       ``lost_i`` a cycle later; every event is counted in its class (``CountExact_A``); every
       event the capture cannot keep, lost ones included, sets the overflow flag
       (``OverflowOnLoss_A``); ``EVT_LOST`` counts every lost flag and ``RCV_COUNT`` every
       recovery start, and a clear removes only the count shown in its cycle, so an event that
       meets the clear is counted after it (``LostCounted_A``, ``LostCleared_A``,
       ``RcvCounted_A``, ``RcvCleared_A``)
     - prove
     - 6
     - none
   * - ``hazard``
     - ``wf_req_ingress`` with its ``wf_hazard_cam``, ``wf_wait_queue``, class FIFOs and
       arbiter, in the proof configuration (four trackers, one each of general, hand-off,
       back-invalidation and recovery, two completion-wait entries, three waiters, class FIFOs
       of one entry), with lines drawn from four values
     - no two request or completion-wait slots hold one line, and no two victims do
       (``a_line_once``); a waiter that holds its line shares it with no slot and no other
       waiter (``a_holder_alone``); every other waiter is queued behind a flagged slot of its
       line or an older waiter that holds it (``a_waiter_behind_holder``, ``a_waiter_flagged``),
       so a release hands its line on; a waiter leaves only when no older waiter of its line is
       queued (``a_wq_order``); a waiter keeps its place and request until it is removed, so none
       is lost or duplicated (``a_watch_queued``); the waiters' line masks follow the CAM
       (``a_waiter_mask``); the state invariants listed under the ingress hazard proof below
     - prove, k-induction of depth 2 (smtbmc, bitwuzla)
     - unbounded
     - none
   * - ``trk_progress``
     - ``wf_trk_entry`` (general tracker 0) with its ``wf_trk_progress``, and
       ``wf_snp_rsp_check`` delivering COMP_ACK, in the proof configuration
     - with a bound of 8 cycles (a tick every 2) and table grants within 3 cycles, a wait for
       COMP_ACK, or for writeback data after WB_GO or BINV_DATA, ends within 13 cycles whatever
       the agent sends, a release within 4, and a tracker that entered such a wait retires
       within 17; the progress module asks for its timeout service once five ticks have passed
       (``a_wait_asks_service``); a COMP_ACK reaches the entry only in its COMP_ACK wait
       (``a_ack_unexpected``, ``AckNotWaited_A``)
     - prove (PDR)
     - unbounded
     - none

What the recovery queue guarantees
----------------------------------

The queue does not keep every post. A post that finds all four entries taken, with none leaving
in that cycle, is refused. The proof shows that this is the only way a post is dropped, and that
a queue that refused a post cannot take a new line before one leaves. A line leaves only through
``rcv_req_ready_o`` of ingress, which is also ``rcv_leave_i`` of the tracker table, and the
tracker table wakes every request waiting for a way in the cycle after (``a_rcv_leave_wakes``, a
simulation assertion outside this proof). A request that was refused is still waiting then, because
a tracker in the pipeline keeps a set release it sees and a refusal rules out a leave in the same
cycle, so it replays and posts again. The scrubber posts a refused line again on its next pass.
We found no sequence in which a post is lost for good. A refused request can be refused again if
other posts fill the queue first, so the guarantee is a repeated retry, not a bound.

Ingress environment
-------------------

The ingress proof leaves the tracker table, the pipeline and the RAS queue free within the rules
they keep in the slice. The agents send only with credits. A tracker is offered only while its
slot is empty or leaving, and a back-invalidation takes a free general or back-invalidation
tracker. A release names a slot that holds a line and has no move pending, and it hands the line
off only when the slot's waiter flag is set and no other slot holds the line. A victim slot whose
line a request still holds after the victim race is released without hand-off, even with its
flag set, as the tracker entry does. A move takes a request slot to an empty completion-wait
slot. A victim is a line of the filter whose way is not held, so it is never the line of a slot
with a way, of another victim, of a waiter that holds its line, or of a slot being released.
Most of these rules are assertions of the CAM and the tracker table that every simulation
checks. The victim and race rules are kept by the pipeline and the tracker entry and are not
asserted as such.

Ingress hazard proof
--------------------

The hazard proof closes by k-induction of depth 2. The relations between CAM slots, waiters and
their line masks that simulation already checked carry most of it. The induction also needs the
following state invariants, each an assertion of the unit it describes, so that every
simulation checks them as well:

- the priority mask of ``wf_rr_arb`` never includes requester 0 and covers every requester
  above its lowest set bit (``a_mask_form``), and the WB-first flag of ingress equals the mask
  bit of the WB class (``a_wb_first``);
- a pending move never names a victim slot, and two pending moves name different trackers and
  different completion-wait entries (``a_move_pend_binv``, ``a_move_pend_same``);
- a waiter that holds its line has no older waiter of that line (``a_holder_first``), which
  lets the induction prove ``a_wq_order``.

The harness holds one invariant of its own environment: a recovery turn is taken only while the
RAS queue still offers the line in the lookup register (``a_rcv_turn_line``). It builds every
line from a free value of two bits and sets the request's source and transaction to zero, so the
solvers see the upper address bits as constants. Registers without reset still start free.

The proof took 4 minutes 15 seconds on the shared machine, with 3 minutes 45 seconds of processor
time, nearly all of it in the one induction step. We use bitwuzla because, on earlier versions
of the harness, yices gave no answer to the induction step within 10 minutes and boolector none
within 9. abc pdr, tried with two waiters and lines of two values, proved every assertion but
``a_waiter_behind_holder`` within 13 minutes and had not proved that one nine minutes later. The
time of bounded runs from reset grew about fivefold per step.

The harness also holds covers of its reach, which ``make formal`` does not run. In cover mode
(smtbmc, depth 10) a hand-off is reached in step 4, and a full wait queue, a full queue whose
every waiter is queued behind a flagged slot and a hand-off out of a full queue in step 6.

Tracker progress
----------------

The progress proof starts at the point where a tracker waits on an agent, because that is where
the timeouts of the interface specification apply. The phases before it wait on the pipeline,
on other trackers (a release in the set, a back-invalidation tracker, a victim) and on the snoop
unit, whose own snoop timeout bounds every snoop. Each of those is bounded by the unit or tracker
it waits for, not by the entry, so the proof does not cover the time from allocation to the
first answer wait. The table is modelled by a tick of a quarter of the bound, a release present
in the cycle after its grant, and grants of the timeout service, the release and the writeback
buffer within 3 cycles.

COMP_ACK is not a free input of the entry. RSP in is free on both lanes and goes through the
snoop unit's response check, which reads the entry's ``ack_wait_o`` as index 0, and an accepted
COMP_ACK for index 0 reaches the entry a cycle later through a copy of the snoop unit's event
register. Epochs, agents and the waits of the other indices are free, so the check of index and
wait is the only rule the proof relies on. The wiring of ``ack_wait_o`` and ``comp_ack_i``
through the tracker table and the event register itself are outside the proof.

We checked the bounds in cover mode (smtbmc, depth 30). The wait reaches 13 cycles
(``c_wait_at_bound``), a tracker retires 17 cycles after its wait started
(``c_retire_at_bound``) and no trace of 40 steps reaches 18, and a COMP_ACK is taken
(``c_ack_taken``). The proof fails when the expiry count is raised from five
to six ticks, and it fails on ``a_wait_bound`` when the wait check is taken out of the response
check, as described under findings.

Findings
--------

- A COMP_ACK taken for a back-invalidation or for a PUTX after WB_GO used to stop the timeout
  of that tracker's writeback data, because the progress module requests its timeout service
  only while it has seen neither the data nor a COMP_ACK. The victim's owner and the PUTX
  requester both know the home tag, so an agent that sent such an ACK and then no data left the
  tracker waiting for good. This is closed by the acceptance rule of the snoop unit, which now
  takes a COMP_ACK only while its index waits for one. A tracker sets ``ack_wait_o`` only in its
  COMP_ACK wait, never while it waits for writeback data. The progress proof no longer assumes
  anything about COMP_ACK and passes with the response check in the loop. With
  ``ack_wanted`` removed from the check (and the assertions that state it removed from the run),
  BMC finds the old hang in 18 steps, in which a back-invalidation tracker takes a COMP_ACK
  while it waits for BINV data and then never asks for its timeout service. ``AckNotWaited_A`` checks the rule
  in every simulation.
- The ``read_slang`` front end of Yosys gives every read of an undriven or ``anyseq`` variable
  its own free value. The free choice of a watched entry is therefore taken through a register.
