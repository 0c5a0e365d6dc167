Message model of the L2
=======================

We model the L2's transient states against the home's messages in Murphi and check them with rumur
before the MSHR and tag pipeline RTL is written. The model has two L2s and two line addresses. Each
L2 has one array way, one MSHR, one writeback entry and a core request table of two entries. With
one way the two lines collide, so every miss to the other line evicts. The home is an abstract
serializing directory with one tracker per line. The model lives in ``model/wf_l2_messages.m`` and is run by
``make -C model l2-messages``.

Model contents
--------------

**Core and L2.** The core sends LOADs and STOREs to either line. Requests to one line are performed
in the order they were taken, and requests to different lines in any order. A request that hits is
performed at once (a LOAD in any valid state, a STORE in E or M, E becoming M). Otherwise:

- a STORE to a line held in S or O sends UPG, and the line stays in its way,
- a miss sends GETS for a LOAD and GETX for a STORE and reserves the way,
- an S or E victim is dropped silently, and an M or O victim moves into the writeback entry, which
  sends PUTX,
- a miss waits while the MSHR is busy, while its own line has a PUTX outstanding, while its M or O
  victim finds the writeback entry busy, or while every generation is held for its line.

Snoops are answered at once from the line's state in the way, in the writeback entry, or I. A
writeback entry answers FWD_S (forward, stays O), FWD_X (forward, goes I), INV (goes I), BINV (data
to the home, goes I) and QUERY (its state). An INV, FWD_X or BINV that takes a line under UPG
converts the UPG into a miss, and the way stays reserved.

**Fill.** An MSHR completes on a home DAT, on COMP together with the forwarded data (in either
order), or on COMP_UPG. The fill installs the grant, performs the requests waiting on the line in
order as far as the grant allows (every LOAD, a STORE on E or M), and only then sends COMP_ACK. It
stops at the first STORE that a grant of S does not allow, and that STORE later hits S and sends
UPG. A DAT with error answers the waiting requests with an error and frees the MSHR and the way
without COMP_ACK.

**Held pairs.** A request carries an (MSHR, generation) pair, and forwarded data carries the pair
and the line. The MSHR takes forwarded data only when both match its current request. A poisoned
home DAT holds its pair for its line, unless the forwarded data of the same request is already in
the MSHR. Forwarded data that matches no request must match a held pair, which it releases. A held
pair is barred only for its own line, and the model keeps a hold per pair and line, so one pair can
be held for both lines at once. A held pair is also released by a timer once no late data for it
can still arrive (decision 11).

**Home.** A request to a busy line waits in its channel. The lookup follows the protocol table of
the home's interface specification with exact sharer lists: FWD_S or FWD_X to the owner, INV to
sharers, COMP_UPG for a listed sharer or owner, WB_GO for the owner's PUTX and WB_STALE otherwise.
A read completes with COMP once the owner answered FWDED, or with DAT from memory, and holds its line
until COMP_ACK. A PUTX holds it until the writeback data arrives. Filter capacity and errors are left
out. Instead the home may back-invalidate any idle line that has an entry, and may lose the state
of any idle line and recover it with QUERY. The recovery rebuilds the entry from the answers. Snoop
answers reach the home in the step in which they are sent, as in the home's own message model.

**Failures and poison.** For the held pairs, two events are added. A memory line may go bad, and
every later DAT from it is poisoned until a writeback rewrites it. The home may time out the owner
of a forward before the owner answers. The owner is then in the failed-agent mask, the requester
gets poisoned memory data, and the owner, which is only slow, answers later and sends its forwarded
data after the DAT. An agent in the mask issues no new core requests, gets no snoops, and its
requests already sent are refused with an error DAT or WB_ERR. Its copies and loads are not
checked.

**Channels and data.** Every channel is unordered, with one slot per agent and line (forwarded data
has one slot per generation too). Sending into a full slot is an assertion. A data value is a flag
per copy, per message and in memory that says whether it holds every store made to its line. A
STORE keeps the flag of the copy it merges into, because the core writes half a line, and clears
it everywhere else. This is exact for "a load returns the last store" and keeps values out of the
state.

Properties
----------

Checked in every reachable state, for agents not in the mask:

- single writer or multiple readers, over the array way and the writeback entry,
- every valid copy, in a way or a writeback entry, holds the last store or is poisoned,
- memory holds the last store or is poisoned, or a dirty copy exists (M or O in a way or entry, an S
  copy under UPG, forwarded data not poisoned in flight or in an MSHR, writeback or BINV data in
  flight), or the line's listed owner is in the mask,
- one request per line: an L2 never has its MSHR and its writeback entry on one line, and never
  sends a second request for a line,
- the reserved way of a busy MSHR names the MSHR's line.

Each step also checks what it takes: a LOAD returns the last store, a DAT from memory and forwarded
data hold the last store, and every completion, snoop or forwarded beat that the state does not
expect is an assertion. A request that a fill leaves behind is marked, and a second fill that leaves
it behind again is an assertion, which catches the livelock of design review finding L5 as a
bounded number of retries.

Each run is limited to a number of core requests (``OP_LIMIT``), back-invalidations, recoveries,
bad memory lines and timeouts. When everything is done and idle the model returns to its start
state, so a run in which a request never completes ends in a state with no successor, which rumur
reports as a deadlock. Every rule consumes a message, a limit or a retry, so no run can cycle
without progress.

Runs
----

``make -C model l2-messages THREADS=4`` generates each run from the one source by ``sed``, compiles
the checker with ``-O2 -mcx16`` and runs it. Each run also names the cases it must reach as
``cover`` statements grouped by prefix, and a case not reached fails the run.

==========  ==============================================  ==========  ==========  =======
run         settings                                        states      rules       seconds
==========  ==============================================  ==========  ==========  =======
races       5 core requests, 1 BINV, 1 recovery, one        2,068,916   8,413,256   55
            generation
poison      4 core requests, 1 BINV, 1 bad memory line,     689,960     2,766,038   22
            two generations, no recovery
timeout     4 core requests, 1 BINV, 1 forward timeout,     291,773     978,643     8
            two generations, no recovery
==========  ==============================================  ==========  ==========  =======

All three pass. Times are the checker's own on four threads of a machine that other jobs loaded to
between 9 and 16, and leave out about 35 seconds of compilation per run. The same runs took 176, 60
and 17 seconds on two threads. From an empty build folder, ``make -C model l2-messages l2-pipeline
THREADS=4`` took 14 minutes 11 seconds for both models, compilation included.

The cases reached are:

- ``races``: a fill that performs a STORE, an S fill that leaves a STORE behind, a writeback entry
  answering FWD_S, FWD_X, INV, BINV and QUERY, a PUTX answered WB_STALE, a UPG converted by INV, by
  FWD_X and by BINV, COMP before and after the forwarded data, and a miss that waited for the PUTX
  of its line,
- ``poison``: a poisoned DAT that holds its pair,
- ``timeout``: late forwarded data dropped against a held pair, and a request from an agent in the
  mask refused.

Fault runs
----------

Each of these must fail with one of the given messages, and does, in under two seconds of checking
(under 20 on two threads). Which message comes first depends on the order in which the threads
reach the states, so the Makefile accepts each one listed.

==============  ============================================  ============================================
run             fault                                         messages
==============  ============================================  ============================================
wb_nodata       writeback entry answers forwards NODATA       memory holds the last store unless a dirty
                                                              copy exists, or fill from memory is stale
upg_kept        taken UPG not converted, COMP taken as        every copy holds the last store, or
                COMP_UPG on the old copy                      forwarded data that no request or held
                                                              pair matches
ack_first       COMP_ACK before the fill performs its         core request left behind by two fills
                requests (finding L5)
victim_gap      victim leaves the array a step before it      one request per line, fill from memory is
                enters the writeback entry (finding L1)       stale, or WB_STALE to an entry that holds
                                                              dirty data
held_pair       no release of held pairs except late data     deadlock
==============  ============================================  ============================================

**wb_nodata.**

#. L2 A1 STOREs line 0 (GETX, DAT M) and the fill performs the STORE.
#. A1 LOADs line 1. The miss evicts line 0 (M) into the writeback entry, which sends PUTX.
#. A0 STOREs line 0. The home sends FWD_X to A1, and the writeback entry answers NODATA and goes I.

The only dirty copy is gone, and the home would now grant A0 stale memory in M. Fix: the entry
forwards its data, with which the ``races`` run passes this case.

**upg_kept.**

#. A0 LOADs line 1 (E), and A1 LOADs it (FWD_S, both S, entry O owner A0).
#. Both STORE and send UPG. A0's UPG is served first, INV takes A1's copy, A0 gets COMP_UPG and
   stores.
#. A1's UPG, no longer listed, is served as a GETX, FWD_X takes the line from A0, and A1 gets COMP M
   with the forwarded data.
#. With the fault A1 takes the COMP as a COMP_UPG and makes its own old copy M.

A1's copy misses A0's store. Fix: the UPG is converted when its line is taken, and then waits for
the forwarded data and installs it.

**ack_first (design review finding L5).**

#. A1 LOADs line 1, GETS is answered with DAT E.
#. With the fault the fill sends COMP_ACK before it performs the LOAD.
#. The home back-invalidates line 1 before the LOAD replays, so the LOAD misses again.
#. The second fill leaves the LOAD behind again.

The same happens to a waiting STORE, with a GETX of the other L2 in place of the BINV, and repeats
without bound. The model reports it at the second fill. Fix: the fill performs its requests before
COMP_ACK (decision 2).

**victim_gap (design review finding L1).**

#. A1 STOREs line 0 and holds it in M.
#. A1 LOADs line 1. The miss moves line 0 out of the array, and with the fault line 0 reaches the
   writeback entry only in a later step.
#. Line 1 fills. A1 LOADs line 0, finds it in neither place and sends GETS while its PUTX is still
   to be sent.

A FWD_X for line 0 in the same window is answered NODATA, and a BINV is answered without data, so
that the later PUTX gets WB_STALE while the entry still holds the only dirty copy. The run fails in
either of these ways too, depending on which state the threads reach first. Fix: the victim leaves
the array and enters the writeback entry in one step. The pipeline model reproduces the
cycle-level case.

**held_pair (new finding).**

#. Line 1 goes bad in memory, so every DAT for it is poisoned.
#. A1 LOADs line 1. The poisoned DAT holds the only pair for line 1, and no forwarded data is coming.
#. The home back-invalidates line 1, and A1's next LOAD of line 1 misses.
#. No pair is free for line 1, and the LOAD waits for ever.

Fix: the release timer of decision 11, with which the other runs pass.

Two errors of the model itself were found on the way and fixed. A BINV answered with data was
counted twice by the home, and a slow agent that the home had timed out was checked on its own
loads (decision 10).

What the model leaves out
-------------------------

- The tag pipeline, the data path and the timing of the L2's units. Every L2 step is atomic. The
  pipeline model covers them on one set.
- More than one MSHR or writeback entry per L2, and core requests beyond the table of two. The case
  of a LOAD sent while the PUTX of its line is outstanding needs a second MSHR and is checked in the
  pipeline model.
- A third agent. Two GETX to an M line forwarded in turn, and late forwarded data that reaches a
  later request of the same line before its real forwarded data, need three.
- Filter capacity, filter errors and the home's pipeline. The home may back-invalidate or recover
  any idle line at any time, which covers every point at which the home would.
- The coarse sharer vector, so every UPG of a listed sharer is served as a UPG.
- Misrouted requests, WB_ERR to a live agent, the L2's own fail-stop and ECC. Poison comes from
  memory and from forwards that time out.
- Credits and the two beats of a line. A data message carries the whole line.
- Four or more core requests in the ``poison`` and ``timeout`` runs, and more than one generation in
  ``races``. Generations matter only for held pairs.

Decisions for the L2 specification
----------------------------------

We had to decide the following to write the model.

#. A snoop finds a line in its way, in the writeback entry, or nowhere (I), and a way reserved for a
   GETS or GETX answers as I.
#. A request waiting on the line's MSHR is performed by the fill as far as the grant allows, in its
   order, and COMP_ACK follows. A STORE left behind by an S grant is performed later by its own UPG,
   or by a GETX if the line is taken first. No request is left behind by two fills.
#. A converted UPG completes only with DAT M or COMP M with forwarded data, and an unconverted one
   only with COMP_UPG. Because the home lists sharers exactly in the model, any other completion is
   an assertion. The large build's coarse vector can send DAT M or COMP M to an unconverted UPG, and
   the L2 must take it as for a converted one.
#. Forwarded data that arrives before COMP is kept in the MSHR, and its grant must agree with the
   COMP's.
#. The writeback buffer holds only M and O lines, so WB_GO always sends data, and WB_STALE always
   finds its entry in I unless the agent is in the home's mask.
#. A STORE into a poisoned line keeps the line poisoned, because it writes half the line.
#. A poisoned DAT whose forwarded data is already in the MSHR holds no pair, since no late data can
   follow it.
#. A DAT with error holds no pair in the model, since the home refused the request before any
   forward. The L2 interface specification (section "Agent protocol") holds one for it. Either is
   safe, and holding it only wastes a pair.
#. A held pair is recorded per line, so it can be held for several lines at once. If the record of a
   pair can name only one line, a poisoned DAT for a second line would end the hold for the first,
   and the pair could then be given to a request of the first line before its late data arrives.
   The specification must either keep a hold per line or not give a held pair to any request until
   it is released.
#. An agent in the home's mask that is only slow still answers its snoops and sends its forwarded
   data. Its own core is not checked, which holds because the snoop timeout exceeds every live
   answer time.
#. Held pairs need a release besides late data and the release register. A line whose memory is
   bad poisons every read, and each read holds a new pair for that line. After 128 such reads by one
   L2 (16 MSHRs of 8 generations) without a release, every pair is held for the line and the next
   miss to it waits for ever (``held_pair``). The model releases a pair once no forwarded data for
   it can still arrive, which in the design is a timer longer than the snoop timeout plus the
   fabric's delay. Answering the core with an error when no pair is usable is the other choice.
