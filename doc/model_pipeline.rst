Pipeline model
==============

The request pipeline of the home node is modelled cycle by cycle in Murphi
(``model/wf_pipeline.m``) and checked with rumur. One rule is the clock. It
advances every stage, table and pool by one cycle from the registered state,
with the same priorities as the design. The other rules are the outside world:
a request arrives at a class FIFO, snoops or memory finish for a tracker, a
COMP_ACK reaches a tracker or a completion-wait entry, the QUERY answers of a
recovery are all in, and a filter word fails. These only set inputs, which the
next clock edge consumes, so events that meet in one cycle are all explored.

Model contents
--------------

* Ingress with one READ FIFO and one WB FIFO, one request admitted per cycle,
  the hazard CAM and the wait queue. The CAM is derived from the trackers,
  completion-wait entries and line-holding waiters, so it cannot disagree with
  them.
* Tracker pools GENERAL, HANDOFF and BINV, BINV spill into general trackers,
  and reservation of a freed tracker for an op parked without a BINV tracker.
* Hand-off of a line, with its way, to the oldest waiter when its last holder
  retires, and line-holding waiters without a tracker.
* Stages E, D, C and W over a one-port RAM of one set, the same-set bypass
  from W and from the row written in the previous cycle, and the bank stall at
  E while W writes.
* Victim choice at C (invalid way first, then any way not held in the CAM, the
  PLRU left free), the victim race match, and the three parking states with
  their wake conditions.
* Completion of a read into a completion-wait entry, or into the tracker when
  none is free, and retirement of PUTX and BINV trackers.
* Filter ways that are invalid, valid, UNKNOWN (tag kept) or LOST (no tag),
  and the saturating lost-line count of the set. The set is in broadcast mode
  while it has a LOST way or a non-zero count.
* Allocation in the order of the specification: an invalid way, then a LOST
  way that no holder holds (the count goes up by one, no snoop), then any
  valid way that no holder holds, with a BINV tracker.
* Recovery of a request that hits an UNKNOWN way or misses in broadcast mode.
  The op takes a QUERY context at C, or parks until one frees. The context is
  freed when the QUERY answers are in, and the tracker keeps the result
  (holders found or not) for its replay. Holders found on a miss go into a LOST
  way, or else allocate and take one line off the count unless it is at its
  maximum.
* Posts of UNKNOWN ways to the scrubber. An op that finds no eligible way
  while an UNKNOWN way exists whose way and line nobody holds posts that way
  (the first in way order). A post that finds the queue full is dropped. The
  recovery tracker takes the oldest post, passes the line through the hazard
  CAM, recovers it with a QUERY and rewrites the way, valid if holders were
  found and invalid otherwise. Every retirement, that of the recovery tracker
  included, wakes the ops waiting for a way, which replay and post again.

Sizes
-----

========================  =====
item                      value
========================  =====
sets                      1
ways                      2
line addresses            4 (symmetric)
general trackers          2
HANDOFF trackers          1
BINV trackers             1
completion-wait entries   2
wait queue                2
class FIFO depth          1 each
read requests per run     6
PUTX per run              1
requests per line         at most 2
recovery trackers         1
QUERY contexts            1
post queue                1
lost-line count maximum   2
========================  =====

These are the sizes of the ``clean`` run. The other runs change some of them
(see Running). One recovery tracker, one context and a post queue of one
entry are the small build's recovery resources, or less, and the smallest
queue is the case in which posts are dropped.

Two completion-wait entries are needed so that both ways of the set can be
held by completion-wait entries at once, which the HANDOFF case below
requires.

What the model leaves out
-------------------------

* Coherence content. A filter entry is present or absent. A read that hits
  keeps its entry, a read that misses allocates one, and a PUTX that hits
  removes its entry. The O to S case of PUTX behaves like a hit and is not
  modelled separately. Snoops, data, sharers and agents are abstracted as the
  nondeterministic delay between commit and completion.
* The contents of a recovery. A QUERY outcome is "holders found" or "none",
  and holders can be found only for a line that a read has granted and that
  has not been back-invalidated or written back. Such a line may also be found
  without holders, which stands for silent drops. Owner, sharers, failed
  agents and poison are in the message model.
* Errors on a way that an op holds, and errors while a row is in flight
  through D, C or W. Errors strike between lookups, on a valid way that no
  holder holds, at most ``ERRORS`` times per run. A tag error that the parity
  word repairs, and any error on a LOST way, has no visible effect and is not
  modelled.
* The scrubber's periodic pass. Posts from ops waiting for a way are its only
  source of work in the model, which makes the progress check stronger, since
  a lost post is not found again by a later pass.
* The debug window and the initialization sweep.
* More than one set or bank, the PLRU state (any eligible way may be chosen),
  credits, the SNP, AR and RSP arbiters, timeouts and reset. With one set, a
  retirement of the recovery tracker is also a retirement in the op's set. The
  separate wake on any recovery retirement, which the design needs for ops in
  other sets, is checked only as the fault run below.
* A lost-line count of 4 bits. The model saturates at 2, which is enough to
  reach a count that is decremented and a count that is stuck at its maximum.
* Arrival order across more than one pending request per class, because each
  class FIFO holds one request. Arrival times and the order of lines are free.
* The liveness property. With it, rumur's liveness proof did not finish within
  seven minutes after the safety search, so it was removed. Progress is checked
  by deadlock detection instead (see below).

Invariants
----------

* One owner per line. A line has at most one holder, or exactly two when one is
  its BINV tracker and the other an op matched by the victim race, which must
  be parked or flagged to park.
* A commit finds no other holder of its line, so a race-matched op cannot
  commit before the BINV retires.
* Requests to one line commit in the order they passed the CAM.
* A line appears in at most one way, in the RAM and in every row written.
* The tag compare made at D on the row read at E agrees with the merged row at
  C for every op that was not race-matched.
* A line that a read has granted stays in the filter until its BINV retires
  or a PUTX removes it, or else the set is in broadcast mode.
* Every queued request has a holder ahead of it or holds its line itself.
* The lines that a read has granted and that no way, BINV or row in flight
  covers are no more than the LOST ways plus the count, unless the count is at
  its maximum. A miss that finds holders with no LOST way and a zero count is
  an assertion.
* A recovery never meets a victim race on its own line.
* No tracker is freed twice. When everything is idle every request has
  committed and completed exactly once.
* Progress. When the run is idle the model returns to its start state, so any
  state in which only the clock can fire and changes nothing is a hang. This
  is rumur's default stuttering deadlock check. A livelock is not covered by
  it, but every replay in the model is caused by a retirement or a freed
  tracker, and both are bounded in a run. So are recoveries, because each op
  queries at most once and each scrub turns an UNKNOWN way valid or invalid.

Running
-------

``make -C model pipeline`` generates one checker per run from the one source,
with the sizes changed by ``sed``, compiles each with ``-O2 -mcx16`` and runs
it. Each run also names the cases it must reach, as ``cover`` statements
grouped by a prefix (``lost``, ``scrub``, ``post``). The Makefile keeps the
groups a run lists and drops the others, and a case that is never reached
fails the run.

==============  ==========================================  ===========  =======  ==================
run             sizes changed                               states       seconds  result
==============  ==========================================  ===========  =======  ==================
clean           none, no errors                             6,779,502    99       no error
errors          4 reads, 1 error                            2,957,886    21       no error
stuck           all ways UNKNOWN and count 1 at the start,  270,029      2        no error
                5 lines, 3 general trackers, 3 reads, no
                PUTX
context_held    stuck with the context held (finding 12)    12,774       0        deadlock, case 7
recovery_wake   stuck with no wake on recovery retirement   69,208       1        deadlock, case 8
==============  ==========================================  ===========  =======  ==================

The clean run explores exactly as many states as the model before recovery
was added (6,779,502), so the error-free pipeline is unchanged by it.

The cases reached are:

=========  =====================================================  ================
run        cases                                                  result
=========  =====================================================  ================
errors     a LOST way reused, holders placed in a LOST way, a     all reached
           recovered line taken off the count, a scrub that
           rebuilds an UNKNOWN way and one that invalidates it
stuck      a scrub that rebuilds and one that invalidates, an op  all reached
           waiting for a context, a post that finds the queue
           full, and an op waiting for a way woken by a
           recovery retirement
=========  =====================================================  ================

The ``stuck`` run is the deadlock check of design review finding 12 in the
small build: a set whose every way is UNKNOWN and nobody holds, in broadcast
mode, with one recovery tracker, one QUERY context and a post queue of one
entry. Three reads of lines without holders must complete, and they do,
including when a post is dropped. It needs five lines and three general
trackers so that three ops wait for a way at once, which is the smallest case
in which a post finds the queue full.

The times are wall-clock on eight threads, on a machine that other jobs were
also loading, and leave out the compilation of each checker. ``make -C model
all`` took 23 minutes for both models, compilation included. The state count
of a failing run depends on which thread finds the error first. The HANDOFF 0
case below (case 6) was run on the model before recovery was added (56,171
states, 1 s) and has not been run again.

Counterexamples and fixes
-------------------------

Each case below was found by the checker and is now fixed in the model. Each
should become a directed test.

1. Waiter queued as its line is released.

   * A read of line X misses, allocates and completes, and X moves to a
     completion-wait entry.
   * A second read of X reaches the head of the READ FIFO.
   * COMP_ACK for X arrives. In that cycle ingress finds X held and queues the
     read, while the release finds no waiter and frees X.

   The read waits with no holder ahead of it and hangs. Fix: the release also
   sees the request entering the wait queue in that cycle, which takes the line
   as its oldest waiter.

2. Victim chosen in the cycle its line is admitted.

   * Line X is resident and no longer held. Both ways are valid.
   * A read of line Y misses and picks X's way as the victim at C.
   * In that cycle a read of X passes the CAM, which does not yet hold X, and
     takes a general tracker.

   The race match covered only trackers that were already allocated, so the
   read of X proceeds beside the BINV of X. Fix: the race match includes the
   request admitted in the commit cycle, which parks behind the BINV.

3. No-way park in the cycle a holder retires.

   * Both ways are held by completion-wait entries of lines A and B.
   * A read of C reaches C and finds no eligible way.
   * In that cycle both COMP_ACKs arrive.

   The wake-up reached only ops already parked, so the read of C parked after
   the last retirement and was never replayed. Fix: an op that finds no way in
   a cycle in which a holder retires is replayed at once.

4. Race park after its BINV has gone.

   * A read of X passes the CAM and is in E.
   * Another op commits with X as its victim, so the read of X is flagged.
   * The BINV of X finishes while the read is in D and retires.
   * The read reaches C and parks behind the BINV.

   Nothing wakes it again. Fix: a flagged op replays at once if no BINV holds
   its line when it parks.

5. Stale ways block both ways.

   * Lines X and Y are evicted to make room for W and V. Each victim's BINV
     recorded the victim's way in the CAM.
   * A second read of X and one of Y wait behind the BINVs.
   * Both BINVs retire and hand their lines, with those ways, to the waiters.
   * Both reads miss, and each finds that the only evictable way is the other
     read's recorded way.

   Both park with no eligible way and no holder left to retire. Fix: the CAM
   records a way only while the line is resident in it. A BINV tracker holds
   its line with no way, and so does a PUTX after its commit.

6. No HANDOFF tracker (run with ``HANDOFF: 0``).

   * Reads of A and B allocate ways 0 and 1, complete, and move to the two
     completion-wait entries. Their COMP_ACKs are slow.
   * A second read of A and one of B fill the wait queue.
   * Reads of C and D take both general trackers and park with no eligible way.
   * Both COMP_ACKs arrive. Each waiter is handed its line and way, finds no
     free tracker, and keeps the line.

   The parked reads replay, find both ways still held and park again. Nothing
   can retire. With one HANDOFF tracker the waiter for A takes it, completes,
   and releases way 0, so the run passes.

7. Context held through the wait for a way (fault run ``context_held``,
   design review finding 12).

   * The run starts with both ways UNKNOWN (lines A and B), nobody holding
     either, and a count of 1, so the set is in broadcast mode.
   * A read of C misses and takes the only QUERY context.
   * A read of A and a read of B hit their UNKNOWN ways, find no context and
     park.
   * The QUERY for C finds no holders. With the fault, C keeps the context.
   * C replays and finds no eligible way. Both UNKNOWN lines are held by the
     parked reads, so nothing can be posted.

   The reads of A and B wait for the context, and C waits for a way that only
   their recoveries can free. With the context freed when the answers are in,
   A takes it, rebuilds way 0 and retires, and C is woken.

8. No wake on a recovery retirement (fault run ``recovery_wake``).

   * Same start as case 7. Reads of C and D miss, query one after the other
     (no holders), find no eligible way and park. C posts way 0 and D posts
     way 1.
   * The recovery tracker takes both posts in turn. Nobody holds A or B, so
     both ways are invalidated and the recovery tracker retires twice.

   With the fault, those retirements wake nobody, and C and D wait with two
   invalid ways in the set. In the model a recovery retirement is also a
   retirement in the set, so this run shows that some retirement must wake
   them. In the design, with many sets, only the wake on any recovery
   retirement does.

The correct model passes the same start with a post queue of one entry and
three reads of lines that have no holders, including the case in which a post
finds the queue full and is dropped, and the one in which a parked op is woken
by the recovery retirement and posts again (both reached, see Running).

Two errors in the model itself (a reused local variable and a read of an
undefined value) were found on the way and are not design issues. The
generated checker does not compile when an invariant calls a function that
returns a record, so the invariants pass the newest row as a parameter.

Decisions for the interface specification
-----------------------------------------

The model needed each of these, and the specification must state them.

* Ingress admits one request per cycle and tries the WB FIFO first. A class
  whose head cannot move (wait queue full, or no free general tracker) does not
  block the other class.
* A request that enters the wait queue in the cycle its line's last holder
  retires is handed the line in that cycle.
* A victim committed in a cycle is matched against the request admitted in the
  same cycle as well as every op already past the CAM and not yet committed.
* The CAM records the way of a holder only while the holder's line is resident
  in that way. BINV trackers and PUTX trackers after commit hold no way.
* A holder in the set retires when a completion-wait entry receives COMP_ACK,
  or a PUTX, BINV or ack-waiting tracker retires. A read moving from its
  tracker into a completion-wait entry is not a retirement. An op that finds no
  way in a cycle with such a retirement is replayed at once.
* A race-matched op parks at C, writes nothing, and replays when the BINV of its
  line retires, or at once if it has already retired.
* A tracker freed in a cycle is allocated from the next cycle in this order:
  the BINV for the op at C (BINV pool first, then general), the waiter handed
  a line by a retiring holder, an op parked without a BINV tracker (the freed
  general or BINV tracker is reserved for it and returned if its replay does
  not use it), line-holding waiters oldest first (general, then HANDOFF), and
  last ingress.
* A retiring general tracker passes itself to the waiter. Any other release
  gives the waiter a free general tracker, else the free HANDOFF tracker, else
  the waiter keeps its line with its way and no tracker.
* A read whose completion is sent takes a completion-wait entry freed in an
  earlier cycle, else it waits for COMP_ACK in its tracker.
* E issues replays before new ops. The order among equal ops is free (the model
  uses the tracker index). No op issues in a cycle when W writes the bank.
* Every op that commits writes its row at W. A parked op writes nothing. The
  row used at C is the row in W, else the row written in the previous cycle,
  else the row read at E.
* An op that needs recovery takes a QUERY context at C. If none is free it
  parks, and a freed context goes to the parked ops in tracker order, before
  the op at C. A parked op that gets a context sends its QUERY without another
  pass through the pipeline.
* The context is freed in the cycle in which the last QUERY answer is in. The
  tracker keeps the result, and a recovered op that later waits for a way or a
  BINV tracker replays with that result and never queries again.
* Holders found on a miss take the first LOST way in way order, else the
  normal allocation order, with the count decremented unless it is at its
  maximum. A recovered miss without holders that reuses a LOST way adds one to
  the count like any other allocation.
* A recovered PUTX that finds holders on a miss clears the first LOST way, or
  else decrements the count. Because a PUTX in this model always removes its
  entry, it allocates nothing (the message model covers the O case).
* An op that finds no eligible way posts the first UNKNOWN way in way order
  whose way and line no holder holds, once per park. A post that finds the
  queue full is dropped. Every retirement of a recovery tracker wakes every op
  waiting for a way, in every set, and each replays and posts again. The
  architecture text says posts are never dropped. The model checks the
  dropping rule with the wake, and the specification must state which one the
  design has.
* The recovery tracker takes the oldest post as soon as it is free. If a
  holder has taken the line by then, the post is dropped, because that holder
  reads the way itself. Otherwise the line enters the hazard CAM under the
  recovery tracker, which issues after new requests. At C it retires without a
  write if the way is no longer UNKNOWN with that tag, and else takes a context
  and queries. Its replay writes the way valid if holders were found and
  invalid otherwise, and it retires in the next cycle.
