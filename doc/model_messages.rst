Message model of the coherence protocol
=======================================

We model the coherence messages of one home node in Murphi and check them with
rumur before the protocol RTL is written. The model has three caching agents,
two line addresses and one filter set of one or two ways. With one way the two
lines collide and back-invalidation runs. With two ways a LOST way and an
allocating way exist side by side, and two ways can be LOST at once. The model
lives in ``model/wf_messages.m`` and is run by ``make -C model messages``.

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

**Filter.** Every way can take a new line. An entry holds a state (S, EM, O,
UNKNOWN, LOST), a tag, an owner id and an exact sharer vector. The vector
becomes a superset through silent drops and FWD_S downgrades. The set also
holds the lost-line count of its parity word, which saturates at
``LOST_MAX`` (2 in the model, 15 in the design). An allocation takes an
invalid way, else a LOST way (no snoop, and the count goes up by one unless
it is at its maximum), else any valid way whose line is idle, which is
back-invalidated. The PLRU is left free. A miss that finds no such way, only
UNKNOWN ways or busy lines, waits in REQ.

**Errors.** A state-word error turns a valid entry UNKNOWN and keeps its tag.
A tag word that the parity word cannot rebuild turns its way LOST. A
parity-word error sets the count to its maximum. Errors repeat while fewer
than ``DAMAGE_LIMIT`` ways are UNKNOWN or LOST and no recovery runs, and strike
entries whose line is idle. A tag error that the parity word repairs, and a
tag or state error on a LOST way, leave the set as it was, so they need no rule.
The set is in broadcast mode while it has a LOST way or a non-zero count.

A request that hits an UNKNOWN way, or misses in broadcast mode, broadcasts
QUERY to every agent not in the failed-agent mask, the requester included.
The answers are rebuilt into an entry: M or E gives EM with that owner, O
gives O with the S answers as sharers (the RTL writes EM when no S answer
came), S alone gives S, and two owners or S beside M or E is an assertion.
The request then replays against the rebuilt entry:

- a hit goes into its UNKNOWN way
- a miss with holders goes into a LOST way, which clears it, or, if the set
  has none, allocates and takes one line off the count unless it is at its
  maximum
- a miss without holders allocates and changes the count only by the LOST way
  it may take

A PUTX replays the same way. When it leaves no entry (the owner writing back
an EM entry) it still clears a LOST way or takes its line off the count, but
allocates nothing. A scrub rule starts the same
recovery for an idle UNKNOWN way and writes the rebuilt entry into it, which
leaves the way invalid when nobody holds the line.

**Failed agents.** One agent may stop. From then on it answers nothing and
takes no message. The home times out a snoop that the agent has not answered,
a COMP_ACK whose completion the agent never took, and writeback data after
WB_GO. A timed-out agent is set in the failed-agent mask and left out of every
later snoop. An owner in the mask counts as timed out in every forward, BINV
and QUERY, and a recovery in which no agent reports M, O or E while the mask is
not empty writes the line to memory poisoned. Nothing clears the mask.

A PUTX whose requester is in the mask when the home takes it is refused with
WB_ERR. The filter and the tracker are left alone and no writeback wait
follows. An entry that lists the failed agent as owner stays, so the next
reader gets poisoned memory data and a victim is written poisoned by the rules
above. A PUTX taken before its agent entered the mask is looked up normally,
but if the agent is in the mask by the time WB_GO would be sent, it gets WB_ERR
instead and memory is written poisoned, because the lookup has already taken
the line from the agent. In the model this happens only to a recovered PUTX
whose agent is timed out on the other line before the replay.

A completion to a requester that is in the mask when the completion is sent
starts no COMP_ACK wait, and the line is released in the same step. Memory is
written poisoned when the completion carried ownership, as for a timed-out
COMP_ACK. A requester that enters the mask after its completion was sent is
still timed out. A stopped agent sends nothing, so no COMP_ACK arrives for a
completion that started no wait, and the WB_ERR of a refused PUTX is not kept
in a channel.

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
  or the entry is UNKNOWN, or the line misses in a set in broadcast mode, or an
  INV, FWD_X or BINV to that agent is in flight, or its writeback has WB_GO
- the owner of an entry is never also in its sharer field
- the lost lines (held by a live agent and covered by no entry, BINV, snoop in
  flight or writeback) are no more than the LOST ways plus the count, unless
  the count is at its maximum
- whenever work is outstanding, some handling rule is enabled

A replay that finds holders for a miss in a set with no LOST way and a zero
count is an assertion. Each run also names the cases it must reach, as
``cover`` statements grouped by a prefix (``lost``, ``pair``, ``failed``). The
Makefile keeps the groups a run lists and drops the others, and a case that
is never reached fails the run.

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

The full model (both error kinds, one failure, two requests) is far beyond
what rumur explores in minutes, so it is run as cut-down configurations,
generated from the one source by ``make -C model messages``. The request
limits count outstanding requests of live agents in the whole system. The
races run covers the concurrent GETX, the UPG that loses to a GETX and PUTX
crossing FWD_S, FWD_X, INV and BINV without errors. The recovery run has one
way, so a LOST way is the only allocating way and is reused, and the count is
raised, decremented and saturated. The lost_ways run has two ways, of which
both may be LOST, so a LOST way and an allocating way exist side by side and
one LOST way is rebuilt while the other stays LOST. The crossing run adds
errors to a PUTX crossing one read, which includes the stale PUTX answering
QUERY. The failure run lets one agent stop, and is the only run without a
fault that reaches the failed-agent rules.

==============  ==========================================  =====  ==========  ==========  =======
run             settings                                    depth  states      rules       seconds
==============  ==========================================  =====  ==========  ==========  =======
races           1 way, 2 requests, no errors, no failure    full   3,304,516   17,905,258  512
recovery        1 way, 1 request, all errors, no failure    full   4,423,681   23,279,686  419
lost_ways       2 ways, 1 request, tag and parity errors,   full   1,722,542   8,203,243   305
                two damaged ways, no failure
crossing        1 way, 1 read and 1 PUTX, all errors, no    28     6,490,394   27,152,625  865
                failure
failure         1 way, 1 request, all errors, 1 failure     22     8,960,653   27,518,525  709
stale_answer    crossing with the answer fault              first  24,597      67,648      2
lost_parity     lost_ways with the lost flag outside the    first  104         204         0
                XOR
failed_clear    failure, no state errors, software clears   first  62,937      163,257     3
                a failed agent
==============  ==========================================  =====  ==========  ==========  =======

The races run explores exactly as many states as before the recovery changes
(3,304,516), so the error-free protocol is unchanged by them. No agent can
stop in races, recovery, lost_ways and crossing, so the failed-agent rules
are out of their reach, and the three full runs explore exactly the states
they did before those rules changed. Every run without a fault reports no
error and reaches the cases it names:

==========  ==================================================================
run         cases reached
==========  ==================================================================
recovery    a LOST way reused, holders placed in a LOST way, a recovered line
            taken off the count, and one that leaves the count at its maximum
lost_ways   a LOST way reused, holders placed in a LOST way, and holders placed
            in one of two LOST ways
failure     a recovery that finds no owner while an agent is failed, which
            poisons the line, a PUTX from an agent in the mask refused, a
            recovered PUTX that gets WB_ERR in place of WB_GO, and a
            completion to an agent in the mask that starts no wait
==========  ==================================================================

Each fault run must fail with its own message and does (see below):
``stale_answer`` with "QUERY answers name two owners", ``lost_parity`` with
"every holder is covered" and ``failed_clear`` with "memory is current unless
a dirty copy exists". The runs used four threads on a machine that other jobs
loaded well past its eight cores (load average 20 to 47), so the times are an
upper bound, and leave out the compilation of each checker.
``make -C model messages`` took 50 minutes in all, compilation included. Races
and recovery were run again on their own once the last rule was in, and the
table gives that second run, which found the same counts. The pipeline model
was not rerun, because it has no failed agents and did not change. The state
count of a depth-bounded or failing run varies between runs, because the
threads reach states in a different order.

With eight threads on a lighter load, races took 195 seconds, recovery 190,
lost_ways 118, crossing 214 and failure 199. Depth bounds of 28 and 22 (30
and 24 before the recovery changes) keep crossing and failure within five
minutes there. Under the load above, every run without a fault took longer
than five minutes. We kept the full runs and the bounds, so the results
compare with the earlier ones.

What the model leaves out
-------------------------

- The filter pipeline, the hazard CAM, wait-queue order, tracker,
  completion-wait and recovery-context counts, the post queue and the
  recovery tracker, credits, AXI and the two data beats. These are in the
  pipeline model. Here the scrub rule may recover any idle UNKNOWN way at any
  time, which stands for a post that is served. Memory is an array written
  when DAT in arrives, so read-after-writeback ordering is assumed.
- Held LOST ways. Every filter write is one step, so no op holds a LOST way
  while another allocates.
- The width of the count. It saturates at 2, which reaches a decrement and a
  count stuck at its maximum.
- The parity word's contents. A tag word that cannot be rebuilt is one event
  (two tag errors in a read, or a tag error with a parity-word error), and a
  repaired tag error is not modelled.
- The coarse sharer vector. The sharer set is exact and becomes a superset
  only through silent drops and downgrades.
- The home tag and epoch, misrouted requests and AXI errors. WB_ERR appears
  only for a PUTX from a failed agent, and the late COMP_ACK and DAT-in beats
  that the epoch and the failed-agent mask keep out are not modelled.
- The error DAT of a read from an agent in the mask. The model serves such a
  read like any other, and its completion then starts no wait.
- The admission of a PUTX that waits behind a busy line. It stays in REQ and
  is checked against the mask when it is taken, where the design admits it
  first and checks the mask again only before WB_GO.
- The delay of snoop answers in RSP in. The agent's answer and the home's count
  are one step. This is sound because the line stays blocked until every answer
  is in, and an agent that has answered can only drop a clean copy or store to
  an E copy, which the rebuilt or written entry already covers. The constant
  ``RESPONSE_DELAY`` restores the delay. With it, the races configuration
  explored 7.6 million states without error in an earlier run of the model.
- Requests beyond the limits in the table. Three or more outstanding requests
  are not checked, and ``crossing`` and ``failure`` are bounded in depth.
- More than one damaged way at a time, except in ``lost_ways``, which allows
  two. Errors on a busy line (entries are read only at lookup, so these show
  at the next lookup), and errors while a recovery runs.
- False timeouts. The home times out only an agent that has stopped and whose
  snoop is still unanswered. An answer already in flight when the timeout fires
  is not modeled (see the decisions below).
- Some combinations. No run has two ways together with state-word errors or
  with a failed agent, because ``lost_ways`` has tag and parity errors only and
  every run with a failure has one way.
- More than one failed agent. Software never clears the failed-agent mask, and
  the ``failed_clear`` fault run shows what that rule prevents.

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

The trace of the last run also has a parity-word error early on, which changes
nothing here.

With the correct answer (I) the entry is rebuilt as EM owner A2 and the PUTX
gets WB_STALE. ``crossing`` checks that case. If only A1 answers M, the
replayed PUTX sends WB_GO to an agent in I, which is also an assertion. The
run stops at whichever of the two it reaches first, so it accepts both
messages. With one way and the count, the second is reached through a
back-invalidation:

#. A1 GETS line 1 and gets E.
#. A1 sends PUTX for line 1.
#. A1 GETX line 0. The only way is taken from line 1, and BINV takes A1's
   copy of line 1 (A1 goes to I).
#. A parity-word error sets the count to its maximum.
#. The home takes A1's PUTX, which misses in broadcast mode, and sends QUERY.
   A1 answers M (the fault), A0 and A2 answer I, and the entry is rebuilt as
   EM owner A1.
#. The replayed PUTX sends WB_GO to A1, which holds nothing.

**Lost flag outside the parity XOR (fault check).** The ``lost_parity`` run
gives a LOST way's tag word a repairable error, and with the fault the repair
makes the way valid with a tag that no line of the model has. It must fail on
"every holder is covered", and the shortest failure is:

#. A1 GETS line 1 and gets E.
#. The tag word of line 1's way cannot be rebuilt, and the way turns LOST.
   The set is in broadcast mode and A1's copy is covered by it.
#. A single tag error on the LOST way is repaired from the parity word. With
   the lost flag outside the XOR it comes back as an ordinary valid way.

The set has no LOST way and a zero count, so it leaves broadcast mode while A1
still holds line 1, and a later GETX for line 1 would miss, read memory and be
granted M beside A1's copy. The same run with the correct rule (``lost_ways``)
passes with two LOST ways, one of them rebuilt by a recovery while the other
stays LOST, which is the case of design review finding 13.

**Software clearing a failed agent (fault check).** The ``failed_clear`` run
lets software clear a failed agent, which then rejoins with an empty cache. It
must fail on "memory is current unless a dirty copy exists", and the shortest
failure is:

#. A1 GETX line 1, gets M and stores.
#. A1 stops answering.
#. The tag word of line 1's way cannot be rebuilt, and the way turns LOST.
#. A2 GETS line 0, which misses in broadcast mode. The QUERY to A1 times out
   and A1 is set in the failed-agent mask. Line 0 has no owner, so it is
   written poisoned.
#. Software clears A1's bit, and A1 rejoins with an empty cache.

Memory of line 1 is stale and not poisoned, and no agent holds the dirty data.
A GETS for line 1 would now miss, query every agent, find no owner and no
failed agent, and be granted stale memory in E (design review finding 14).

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
#. A PUTX never allocates an entry, except after a recovery that finds holders
   (below). PUTX from the owner of an O entry leaves S,
   or an invalid entry if no sharers are listed.
#. A QUERY answer is the agent's stable state, I when its copy was taken by
   FWD_X, INV or BINV even with a PUTX outstanding. "Reports M or O" holds only
   for an agent that still has the line.
#. The rebuild rules of the Errors section above, with two owners, or S beside
   M or E, logged as a protocol error.
#. A recovered miss with no holders allocates normally. If that allocation
   takes a LOST way, the count goes up by one as for any allocation. "Changes
   no count" applies to the recovery itself, and without the increment the
   line that the LOST way stood for would be lost from the count.
#. A PUTX whose recovery finds holders on a miss is placed like a read. Its
   result goes into a LOST way, which clears the way even when the result is
   no entry. With no LOST way the count drops by one (unless it is at its
   maximum), and a way is allocated only if an entry remains (an O owner with
   sharers leaves S), which can take a victim and its BINV.
#. A miss that finds holders in a set with no LOST way and a zero count cannot
   happen. The model asserts it, and the count must not wrap below zero.
#. A tag or state-word error on a LOST way leaves it LOST, and a single tag
   error elsewhere is repaired from the parity word without a visible change.
   A tag word is made LOST only when it cannot be rebuilt.
#. The failed-agent mask stops new snoops only, and awaited responses are taken
   (counterexample 2).
#. A COMP_ACK wait times out like a snoop, and the poison rules of
   counterexample 1 apply. A completion to an agent already in the mask starts
   no wait, and the model applies the same poison rules when it releases the
   line. The specification instead keeps the agent listed as owner and relies
   on the failed-owner rules, so the model does not check that those rules
   alone keep the data safe in these two cases.
#. The snoop timeout must exceed the longest live answer time. Otherwise an
   owner can forward its data, be timed out before its FWDED arrives, and leave
   the requester with both poisoned DAT out and the forwarded data. A requester
   must then drop forwarded data whose home tag does not match its outstanding
   request.
#. A store to a poisoned copy clears the poison on that copy, and memory stays
   poisoned until the line is written back.
