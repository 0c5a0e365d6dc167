Message model of the coherence protocol
=======================================

We model the coherence messages of one home node in Murphi and check them with
rumur before the protocol RTL is written. The model has three caching agents,
two line addresses and a filter set with a single allocating way, so the two
lines collide and back-invalidation runs. It lives in ``model/wf_messages.m``
and is run by ``make -C model messages``.

Model contents
--------------

**Agents.** Each agent keeps, per line, a stable state (M, O, E, S or I), a
data tag and at most one outstanding request (GETS, GETX, UPG or PUTX). GETS
and GETX are issued from I, UPG from S or O, PUTX from M, O or E. An E line may
become M by a store, and S and E lines may be dropped, both silently and only
while no request is outstanding on the line. Snoops are answered at once from
the stable state, whatever the agent has outstanding:

========  =====================================  ======================
snoop     state before                           answer, state after
========  =====================================  ======================
FWD_S     M or O                                 data to requester, FWDED, O
FWD_S     E                                      data to requester, FWDED, S
FWD_S     S or I                                 NODATA, unchanged
FWD_X     M, O or E                              data to requester, FWDED, I
FWD_X     S or I                                 NODATA, I
INV       S, O or I                              ack, I
INV       E or M                                 error
BINV      M or O                                 data to home, I
BINV      E, S or I                              ack without data, I
QUERY     any                                    its stable state, unchanged
========  =====================================  ======================

A requester completes on DAT out, on COMP_UPG (only from S or O), or on COMP
together with the forwarded data, and then sends COMP_ACK. On WB_GO an agent
sends DAT in (data-valid only from M or O) and goes to I. On WB_STALE it drops
whatever copy it still holds, which can only be a clean S.

**Channels.** Every channel is unordered. REQ is a flag per agent and line.
SNP, RSP out, DAT out, DAT in and the forwarded data each have one slot per
agent and line, and sending into a full slot is an assertion, which checks the
claim that one transaction per line never puts two messages of a kind to one
agent. RSP in carries COMP_ACK. Snoop answers are taken by the home in the step
in which the agent answers (see below). A BINV answered with data is one DAT-in
message.

**Home.** One tracker per line serializes the line. A request to a busy line
stays in REQ, and requests to a free line are taken in any order. The lookup
applies the protocol table and writes the final entry at once. The line stays
blocked until COMP_ACK for reads, until DAT in after WB_GO, and until every
BINV answer is in. Memory holds one data tag and a poison bit per line.

**Filter.** Way 0 is the only way that takes new lines. Way 1 stands for the
rest of the set: it is either invalid, LOST, or the entry recovered from a
LOST way. An entry holds a state (S, EM, O, UNKNOWN, LOST), a tag, an owner id
and an exact sharer vector. The vector becomes a superset through silent drops
and FWD_S downgrades. A miss that needs way 0 while it holds an UNKNOWN entry or
a busy line waits.

**Errors.** A state-word error turns a valid entry UNKNOWN and keeps its tag. A
tag-word error leaves a LOST way (way 1) and frees way 0. Errors repeat, one
damaged way at a time, and strike entries whose line is idle. A request that
hits an UNKNOWN way, or misses while a LOST way exists, broadcasts QUERY to
every agent not in the failed-agent mask, the requester included. The answers
are rebuilt into an entry (M or E gives EM with that owner, O gives O with the
S answers as sharers, S alone gives S, and two owners or S beside M or E is an
assertion). The request then replays against the rebuilt entry: into the
UNKNOWN way, into the LOST way when holders were found, otherwise by normal
allocation in way 0. A scrub rule starts the same recovery for an idle UNKNOWN
way.

**Failed agents.** One agent may stop. From then on it answers nothing and
takes no message. The home times out a snoop that the agent has not answered,
a COMP_ACK whose completion the agent never took, and writeback data after
WB_GO. A timed-out agent is set in the failed-agent mask and left out of every
later snoop.

**Data.** Every copy, memory word and data message carries a flag that says
whether it holds the last store, plus a poison bit. A store sets the flag on
the storer and clears it everywhere else. This is exact for the property
"every load returns the last store" and keeps data values out of the state.

Properties
----------

The following are checked in every reachable state:

- single writer or multiple readers among live agents (M or E excludes every
  other copy, O allows only S beside it)
- every live copy holds the last store or is poisoned
- memory holds the last store, or is poisoned, or a dirty copy exists (an M or
  O copy, an S copy with its UPG in progress, dirty DAT in or forwarded data in
  flight)
- every live agent holding a line is listed by the entry as owner or sharer,
  or the entry is UNKNOWN, or the line misses in a set with a LOST way, or an
  INV, FWD_X or BINV to that agent is in flight, or its writeback has WB_GO
- the owner of an entry is never also in its sharer field
- whenever work is outstanding, some handling rule is enabled

Each grant is also checked on arrival (DAT out and forwarded data must hold
the last store or be poisoned). Every message that a state does not expect is
an assertion in the rule that takes it. Rumur's deadlock check is on.

The last invariant stands in for a liveness property. Every handling rule
consumes a message or moves a tracker to a later phase, so once agents stop
issuing, a state in which one of them is enabled reaches idle. We tried
rumur's ``liveness`` check first, and its final pass over 7.6 million states
did not finish in useful time.

Configurations and results
--------------------------

Earlier versions of the full model (both error kinds, one failure, two
requests) ran past 15 million states in nine minutes without finishing. It is
therefore run as four cut-down configurations, generated from the one source
by ``make -C model messages``. The request limits count outstanding requests of
live agents in the whole system. The races run covers the concurrent GETX, the
UPG that loses to a GETX and PUTX crossing FWD_S, FWD_X, INV and BINV without
errors. The crossing run adds errors to a PUTX crossing one read, which
includes the stale PUTX answering QUERY.

==============  ================================  =======  ==========  =============  =======
run             settings                          depth    states      rules fired    seconds
==============  ================================  =======  ==========  =============  =======
races           2 requests, no errors, no fail    full     3,304,516   17,905,258     104
recovery        1 request, both error kinds       full     4,759,046   23,759,861     105
crossing        1 read and 1 PUTX, both errors    30       6,182,153   25,184,184     112
failure         1 request, both errors, 1 fail    24       8,657,293   26,853,352     141
stale_answer    crossing with the answer fault    first    46,390      136,971        1
==============  ================================  =======  ==========  =============  =======

Every run but ``stale_answer`` reports no error. ``stale_answer`` must fail
with "QUERY answers name two owners" and does (see below). The runs used eight
threads on a machine that other jobs were also loading, so the times are an
upper bound. ``make -C model messages`` took 9 minutes 36 seconds in all,
compilation included. The state count of a depth-bounded run varies by a few
tens of percent between runs, because the threads reach states in a different
order.

What the model leaves out
-------------------------

- The filter pipeline, the hazard CAM, wait-queue order, tracker,
  completion-wait and recovery-context counts, credits, AXI and the two data
  beats. Memory is an array written when DAT in arrives, so read-after-writeback
  ordering is assumed.
- The coarse sharer vector. The sharer set is exact and becomes a superset
  only through silent drops and downgrades.
- The home tag and epoch, misrouted requests, WB_ERR and AXI errors.
- The delay of snoop answers in RSP in. The agent's answer and the home's count
  are one step. This is sound because the line stays blocked until every answer
  is in, and an agent that has answered can only drop a clean copy or store to
  an E copy, which the rebuilt or written entry already covers. The constant
  ``RESPONSE_DELAY`` restores the delay. With it, the races configuration
  explored 7.6 million states without error in an earlier run of the model.
- Requests beyond the limits in the table. Three or more outstanding requests
  are not checked, and ``crossing`` and ``failure`` are bounded in depth.
- More than one damaged way at a time, errors on a busy line (entries are read
  only at lookup, so these show at the next lookup), and tag errors that the
  parity word repairs (no visible effect).
- False timeouts. The home times out only an agent that has stopped and whose
  snoop is still unanswered. An answer already in flight when the timeout fires
  is not modeled (see the decisions below).
- More than one failed agent, and software clearing the failed-agent mask.

Counterexamples and fixes
-------------------------

Each case below failed a run of an earlier version of the model. The fix is
in the model now and is a rule that the interface specification must carry.

**1. Dirty data handed to a failed requester reaches nobody.**

#. A2 GETS line 0, gets E, stores (M).
#. A1 sends GETX for line 0 and then stops.
#. The home sends FWD_X to A2. A2 forwards its dirty data to A1 and goes to I.
   The home sends COMP M to A1.
#. A1 never sends COMP_ACK. The plan has no COMP_ACK timeout, so the line stays
   blocked for good. With a timeout that sets A1 failed, memory is stale and not
   poisoned, and the entry names A1 as owner. The run failed here on the memory
   invariant.

Under the plan's rules the next steps would be:

5. A0 misses on line 1 and evicts line 0. The BINV mask leaves out the failed
   A1, so no snoop times out and nothing poisons memory.
6. A0 GETS line 0 and is granted stale memory data.

Fix: a COMP_ACK wait has the snoop-timeout bound as well and declares the
requester failed. If the completion it never took carried ownership (COMP with
forwarded data for a GETX, or COMP_UPG), the home writes memory poisoned.
Memory is also written poisoned whenever a forward or BINV leaves out a listed
owner that is in the failed-agent mask, and whenever a recovery finds no live
owner while the mask is not empty.

**2. The failed-agent mask drops live data.**

#. A2 GETS line 1, gets E, stores (M).
#. A2 sends GETX for line 0. The home allocates way 0, evicts line 1 and sends
   BINV to A2.
#. A2 answers the BINV with its dirty data, then stops before it takes the DAT
   out for line 0.
#. The COMP_ACK wait for line 0 times out, and A2 is set in the mask.
#. A2's BINV data for line 1 arrives and is dropped, as a response from a
   failed agent. Memory keeps stale data, and the BINV tracker waits for an
   answer that will never come.

Fix: the mask only keeps new snoops from a failed agent. A response or data
beat that a tracker still waits for is taken, and only answers to snoops that
have already timed out are dropped.

**3. WB_STALE reaches a clean copy after recovery.**

#. A1 GETS line 1 and gets E.
#. A1 sends PUTX.
#. A2 GETS line 1. The home sends FWD_S to A1, which forwards and drops to S.
   The entry is O with owner A1 and sharer A2.
#. A state-word error turns the entry UNKNOWN.
#. The home takes A1's PUTX and sends QUERY. A1 and A2 answer S. The rebuilt
   entry is S with sharers A1 and A2.
#. The replayed PUTX finds A1 not owner and sends WB_STALE while A1 still holds
   S.

Fix: on WB_STALE the agent drops any copy it still holds. That copy is always
a clean S, because an owner that holds dirty data is rebuilt as owner and gets
WB_GO.

**4. Modeling error in the memory invariant.** A0 in S upgrades while A1 owns
the line in O. The INV makes A1 drop its dirty copy, and memory is stale until
A0 gets COMP_UPG. The data is safe at A0, so the invariant now counts an S copy
with its upgrade in progress as a dirty copy. The protocol is unchanged, but
the specification must say that an O owner drops its data on this INV without
writing it back.

**Stale PUTX answering QUERY (fault check).** The ``stale_answer`` run gives
agents a fault. An agent whose copy was taken but whose PUTX is still
outstanding answers QUERY with M. The run fails in 1 second:

#. A1 GETX line 1, gets M and stores.
#. A1 sends PUTX.
#. A2 GETX line 1. FWD_X moves the data to A2, and A1 goes to I.
#. A state-word error turns the entry UNKNOWN.
#. The home takes A1's PUTX and sends QUERY. A1 answers M (the fault) and A2
   answers M, so the rebuild finds two owners.

With the correct answer (I) the entry is rebuilt as EM owner A2 and the PUTX
gets WB_STALE. ``crossing`` checks that case. If only A1 had answered M (A2
having written the line back), the replayed PUTX would send WB_GO to an agent
in I, which is also an assertion.

Decisions for the interface specification
-----------------------------------------

We had to decide the following to write the model. The interface
specification must state each of them.

#. The snoop answers and state changes of the agent table above, including E
   going to S on FWD_S while it stays listed as owner, so an O entry can have a
   clean owner.
#. FWD_S to an agent in S or I, and FWD_X to one in S or I, are answered
   NODATA. FWD_X also invalidates an S copy.
#. INV to an E or M copy is a protocol error. INV to an O owner (the UPG row)
   drops the dirty data without writeback.
#. An agent does not silently drop a line, or store to it, while it has a
   request outstanding on that line. COMP_UPG is legal only to an S or O copy.
#. DAT in after WB_GO has data-valid only from M or O. A PUTX from E (or from
   an E downgraded to S) sends DAT in without data, and memory is not written.
#. On WB_STALE the agent drops any copy it still holds (counterexample 3).
#. A PUTX never allocates an entry. PUTX from the owner of an O entry leaves S,
   or an invalid entry if no sharers are listed.
#. A QUERY answer is the agent's stable state, I when its copy was taken by
   FWD_X, INV or BINV even with a PUTX outstanding. "Reports M or O" holds only
   for an agent that still has the line.
#. The rebuild rules of the Errors section above, with two owners, or S beside
   M or E, logged as a protocol error.
#. A recovered LOST miss with no holders allocates normally. A LOST way whose
   line has no holders is never reclaimed, so a set in which every way is
   LOST, UNKNOWN or busy stalls every miss in it without holders, forever if
   every way is LOST. The specification must bound this case, for example by
   limiting LOST ways per set. The model avoids it with its second way.
#. A recovery that waits for an allocatable way keeps its tracker. It should
   release its recovery context at the rebuild, because the scrub of an UNKNOWN
   victim in the same set needs a context (the small build has one). The model
   does not limit contexts.
#. The failed-agent mask stops new snoops only, and awaited responses are taken
   (counterexample 2).
#. A COMP_ACK wait times out like a snoop, and the poison rules of
   counterexample 1 apply.
#. The snoop timeout must exceed the longest live answer time. Otherwise an
   owner can forward its data, be timed out before its FWDED arrives, and leave
   the requester with both poisoned DAT out and the forwarded data. A requester
   must then drop forwarded data whose home tag does not match its outstanding
   request.
#. A store to a poisoned copy clears the poison on that copy, and memory stays
   poisoned until the line is written back.
