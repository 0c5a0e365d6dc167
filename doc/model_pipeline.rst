Pipeline model
==============

The request pipeline of the home node is modelled cycle by cycle in Murphi
(``model/wf_pipeline.m``) and checked with rumur. One rule is the clock. It
advances every stage, table and pool by one cycle from the registered state,
with the same priorities as the design. The other rules are the outside world:
a request arrives at a class FIFO, snoops or memory finish for a tracker, and a
COMP_ACK reaches a tracker or a completion-wait entry. These only set inputs,
which the next clock edge consumes, so events that meet in one cycle are all
explored.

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
========================  =====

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
* ECC errors, LOST and UNKNOWN ways, recovery contexts and their tracker,
  scrubbing, the debug window and the initialization sweep.
* More than one set or bank, the PLRU state (any eligible way may be chosen),
  credits, the SNP, AR and RSP arbiters, timeouts and reset.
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
  or a PUTX removes it.
* Every queued request has a holder ahead of it or holds its line itself.
* No tracker is freed twice. When everything is idle every request has
  committed and completed exactly once.
* Progress. When the run is idle the model returns to its start state, so any
  state in which only the clock can fire and changes nothing is a hang. This
  is rumur's default stuttering deadlock check. A livelock is not covered by
  it, but every replay in the model is caused by a retirement or a freed
  tracker, and both are bounded in a run.

Running
-------

``make -C model pipeline`` generates the checker, compiles it with
``-O2 -mcx16`` and runs it.

============================  ==============  ============  ===================
configuration                 states          time          result
============================  ==============  ============  ===================
as committed (HANDOFF 1)      6,779,502       132 s         no error
HANDOFF 0                     56,171          1 s           deadlock, case 6
============================  ==============  ============  ===================

The times are wall-clock on eight threads. The HANDOFF 0 run uses a copy of the
model with ``HANDOFF: 0``.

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

Two errors in the model itself (a reused local variable and a read of an
undefined value) were found on the way and are not design issues.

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
