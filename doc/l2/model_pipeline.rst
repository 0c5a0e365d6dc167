Tag pipeline model of the L2
============================

We model the L2's tag pipeline cycle by cycle in Murphi (``model/wf_l2_pipeline.m``) and check it
with rumur. The model holds one set, so every op in the pipeline meets every other, and one bank
with its queue of data ops. One rule is the clock, which advances T0, T1, T2, the MSHR file, the
writeback buffer, the snoop queue and the core request table by one cycle with the priorities of
the design. The other rules are the outside world: the core sends a request, the home answers or
snoops, the other agent requests or stores, and the bank or the fill buffers run their oldest op.
These rules fire between clock edges in any order, so every latency of the home and of the data
path is explored.

Model contents
--------------

* The tag RAM row of the set (state and tag per way). T0 picks a fill install, else the oldest
  issuable snoop, else the oldest core request whose line has no older request in the table. T0
  issues nothing while T2 writes the row, or while the bank queue lacks room for the op in T1 and
  the new one.
* T1 takes the row read at T0, merges the row written by T2 in the same cycle, and compares the
  line with the MSHR and writeback CAMs and the reserved ways as they stand at the start of the
  cycle. The bypass adds what T2 allocates in that cycle: the writeback entry of a victim, the MSHR
  and the way it reserves.
* T2 decides on the merged row. A CAM result from T1 counts only if its entry still holds that line
  (or way) at T2. A fill install writes its tag word (M after COMP_UPG, M for grant E when the walk
  stored, else the grant) and queues DOP_FILL. A snoop takes its state from the way, the writeback
  entry, or I, applies the answer table, writes the row or the entry, queues DOP_FWD or DOP_BINV,
  converts a UPG of its line when it takes the line, and answers the home. A snoop that needs the
  data of an entry whose victim copy is under way retries. A core op is decided in this order: LOAD
  hit, park on the line's MSHR, park on the line's writeback entry, STORE hit in E or M (E written
  M, DOP_STORE), UPG for a STORE in S or O, miss. A miss takes an invalid way that no MSHR reserves,
  else any way that no MSHR reserves (the PLRU is left free), writes it I, and moves an M or O
  victim into a writeback entry with DOP_VICTIM and PUTX. Without an MSHR, a way or an entry it
  parks until one frees.
* The MSHR file. A completion (DAT, COMP with forwarded data in either order, or COMP_UPG) starts
  the walk in the next cycle. The walk performs the request parked on the MSHR and its same-line
  followers in order as far as the grant allows, on the fill buffer through fill-buffer ops, or on
  the array way through the bank queue after COMP_UPG. A STORE that a grant of S does not allow is
  left behind and replays when the MSHR frees. fill_done follows once the walk's fill-buffer ops
  are done, then the install goes through the pipeline, COMP_ACK leaves in the next cycle, and the
  MSHR frees once DOP_FILL has read the fill buffer.
* The writeback buffer. WB_GO and WB_STALE are taken once the entry's victim copy is done. WB_GO
  sends the entry's data to memory.
* The core request table. A request parked on an MSHR wakes by its walk or when the MSHR frees, one
  parked on a writeback entry when that entry frees, and one parked on resources when any MSHR or
  entry frees. A free in the cycle in which an op parks wakes that op too.
* The bank runs its ops in queue order, each to its end. Fill-buffer ops run in their own queue.
* The home keeps a directory entry per line with exact lists for the L2 and one other agent, and
  serves the L2's requests by the protocol table. The other agent sends GETS, GETX and UPG and
  stores, and the home may back-invalidate a line. The other agent answers the home's snoops at
  once, and its own requests snoop the L2 through the snoop queue, with the line held until the
  L2's answer and data are in.

Data values are counts. Each line counts its stores in coherence order, which is T2 for a STORE hit
and the walk for a STORE performed by a fill. Every data op carries the count that it must find
when it runs, taken when it was decided. A LOAD, forward, BINV or victim copy must read exactly that
count, a STORE must find one less and writes its own, and a fill must install it.

Sizes
-----

==============================  =====  =====
item                            clean  ways
==============================  =====  =====
sets and banks                  1      1
ways                            1      2
line addresses                  2      3
MSHRs                           2      2
writeback entries               1      1
core request table              2      2
snoop queue                     2      2
bank queue                      4      4
fill-buffer queue               2      2
core requests per run           3      3
other agent's ops per run       2      2
back-invalidations per run      1      0
==============================  =====  =====

The ``deep`` run is ``clean`` with four core requests per run.

Properties
----------

Checked in every reachable state:

* single writer or multiple readers between the L2 (the grant of an MSHR before its install, else
  the way, else the writeback entry) and the other agent,
* the other agent's copy holds the last store,
* one request per line: never two MSHRs, or an MSHR and a writeback entry, on one line, and never a
  second request for a line in the channel,
* a way is reserved by at most one MSHR, and a line is in at most one way.

Each data op checks its count when it runs (messages "load returns a stale value", "store merges
into stale data", "snoop data misses a store", "victim copy misses a store", "fill installs a stale
line"), WB_GO checks the writeback data, and the home checks memory whenever it serves from it. An
install into a way that holds a line, a completion that the MSHR does not expect, and a snoop
answer nobody waits for are assertions.

When every request has completed the model returns to its start state, so a state that only the
clock leaves, and leaves unchanged, is a hang. This is rumur's stuttering deadlock check. A snoop
that retries for ever would not be found by it, but a retry waits only for a victim copy, and the
bank can always run its oldest op.

Runs
----

``make -C model l2-pipeline THREADS=4`` generates each run from the one source, compiles it with
``-O2 -mcx16`` and runs it. Each run names the ``cover`` groups it must reach, and a case not reached
fails the run.

========  ==========  ==========  =======  =========
run       states      rules       seconds  result
========  ==========  ==========  =======  =========
clean     1,071,726   2,732,663   10       no error
deep      7,768,667   20,588,719  78       no error
ways      3,201,506   8,196,969   59       no error
========  ==========  ==========  =======  =========

Times are the checker's own on four threads of a machine that other jobs loaded to between 9 and
16, and leave out about 35 seconds of compilation per run. On two threads ``clean`` took 37 seconds,
``deep`` 307 and ``ways`` 208, so ``deep`` needs four threads to stay within five minutes.

The cases reached in ``clean`` and ``deep`` are: a snoop one stage behind the victim move of its
line, a core op one stage behind it, a snoop one stage behind a UPG of its line and one behind a
STORE to its line, an op one stage behind a fill install, a victim copy queued behind a STORE to its
way, a snoop that retries on an entry whose copy is under way, a snoop that takes such an entry
without data, WB_STALE waiting for the copy, a snoop converting a UPG, a walk that performs a STORE
on the fill buffer and one on the array after COMP_UPG, an S grant leaving a STORE behind, a request
parked after its walk woken by the free, a core op waiting for the PUTX of its line, COMP before and
after the forwarded data, and WB_STALE. The ``ways`` run reaches a miss that passes over a reserved
invalid way, a miss that evicts beside one, and a victim chosen between two lines.

Fault runs
----------

Each must fail with one of its messages, and does, within a second of checking. The first message
depends on the order in which the threads reach the states, and the Makefile accepts each one
listed.

============  ==============================================  ============================================
run           fault                                           messages
============  ==============================================  ============================================
wb_bypass     victim move not carried to the op one stage     memory is stale, one request per line, or
              behind (finding L1)                             WB_STALE to an entry that holds its line
victim_order  victim copy passes an older STORE of its way    victim copy misses a store
              (finding L2)
mshr_bypass   new MSHR not carried to the op one stage        COMP (or DAT) for a UPG that kept its line
              behind
way_bypass    newly reserved way not carried                  a way is reserved by one MSHR
walk_wake     request parked on an MSHR wakes only by its     deadlock
              walk
reserved_way  reserved way counted as invalid                 a way is reserved by one MSHR
early_fill    fill_done before the walk's fill-buffer ops     fill installs a stale line, stale fill
                                                              buffer, or fill-buffer op after its fill
                                                              buffer was freed
stale_early   WB_STALE frees an entry whose copy is under     victim copy into a freed writeback entry
              way
============  ==============================================  ============================================

Counterexamples
---------------

Each case is a directed test of the L2. A and B below are lines of the one set, and Q is the other
agent.

1. **wb_bypass (design review finding L1).**

   * The L2 STOREs A (GETX, DAT M, the fill performs the STORE).
   * A LOAD of B misses at T2 and moves A, in M, into the writeback entry.
   * FWD_S for A, from Q's GETS, is in T1 in that cycle. It reads A gone from the merged row, and
     without the bypass misses the entry, so it answers NODATA.

   Q is served stale memory. A LOAD of A one stage behind sends GETS while A's PUTX is
   outstanding ("one request per line"), and a BINV one stage behind is answered without data, so
   the PUTX gets WB_STALE while the entry holds the only dirty copy. Fix: the bypass carries the
   victim's writeback entry (decision 2).

2. **victim_order (finding L2).**

   * The L2 LOADs A (DAT E) and then STOREs it: DOP_STORE is queued and A becomes M.
   * A LOAD of B misses and picks A's way, and DOP_VICTIM is queued behind the DOP_STORE.
   * With the fault the copy runs first and the PUTX data misses the STORE.

   Fix: the bank runs its ops in pipeline order (decision 11).

3. **mshr_bypass (new).**

   * Q holds A in E. The L2 LOADs A and queues a STORE of A. GETS is served by a forward, Q goes to
     S, and the L2's walk performs the LOAD and leaves the STORE behind.
   * The install writes A in S, and the free wakes the STORE.
   * Q sends GETX for A, so INV for A enters the snoop queue, one cycle after the STORE issued.
   * The STORE at T2 allocates an MSHR for UPG. The INV is in T1 and misses that MSHR in the CAM.
   * The INV at T2 takes A and does not convert the UPG.

   The home serves the UPG as a GETX with COMP M and forwarded data, which an unconverted UPG does
   not expect. An MSHR that took DAT M or COMP M for any UPG would install it correctly, but the
   conversion record would still be wrong. Fix: the bypass carries the new MSHR (decision 2).

4. **way_bypass (new).**

   * LOADs of A and B reach T2 one cycle apart with the set empty.
   * A's miss reserves the only way. B's miss, one stage behind, read no reservation at T1 and takes
     the same way.

   Two MSHRs reserve one way, and the second fill overwrites the first line, which the L2 still
   lists as held. Fix: the bypass carries the reserved way (decision 2).

5. **walk_wake (new).**

   * The L2 LOADs A. DAT E arrives and the walk performs the LOAD on the fill buffer.
   * A STORE of A arrives after the walk. It issues once the LOAD has completed and finds A's MSHR,
     still waiting for its install or COMP_ACK, so it parks on it.
   * The walk is over, so nothing wakes the STORE, and a later LOAD of A waits behind it.

   Fix: the MSHR's free wakes it (decision 5).

6. **reserved_way (new).** As case 4, at any distance in time: the second miss counts the way that
   the first reserved and wrote I as invalid and takes it. Fix: a reserved way is never a victim
   (decision 9).

7. **early_fill (new).**

   * The L2 STOREs A. DAT M arrives, and the walk queues the STORE on the fill buffer.
   * With the fault fill_done goes at once, the install queues DOP_FILL, and the bank writes the way
     from the fill buffer before the STORE has merged into it.

   A LOAD on the fill buffer fails the same way: DOP_FILL runs, the MSHR frees, and the LOAD then
   reads a freed fill buffer.

   Fix: fill_done waits for the walk's fill-buffer ops (decision 7).

8. **stale_early (new).**

   * The L2 STOREs A (M), Q GETS A (FWD_S, the L2 keeps O and Q is a sharer).
   * A LOAD of B evicts A, in O, into the writeback entry, with its copy queued behind older data
     ops.
   * Q sends UPG. The INV needs no data, so it takes the entry to I at once.
   * The home answers the PUTX with WB_STALE. With the fault the entry is freed while its copy is
     still queued, and the copy later writes a freed (or reallocated) entry.

   In the design the late copy would write the data of whatever line the entry holds next and clear
   its copy flag early, and from another bank it could also land after that line's own copy. Fix:
   WB_STALE waits for the copy (decision 10).

Four errors of the model itself were found on the way and fixed: the bank queue overflowed until
T0 checked its room, the single-writer check read an MSHR's grant after its install, the other
agent's UPG was refused from a clean owner, and the check that WB_STALE never meets a copy under
way fired, which turned out to be case 8.

What the model leaves out
-------------------------

* More than one set or bank, the PLRU word (any unreserved way may be chosen), SECDED, tag errors,
  the poison op and fail-stop, QUERY, and the initialization sweep.
* Generations and held pairs, error DATs and poison, which the message model covers.
* Credits, the SNP credit return, the RSP-out arbiter (COMP_ACK leaves in the cycle after the
  install) and the REQ arbiter (a request reaches the home in the cycle T2 sends it).
* The other agent's silent drops and PUTX. Its copies change only by the home's snoops and its own
  requests and stores.
* The walk's one request per cycle. The model walks every request of an MSHR in one cycle, so a
  request taken during a walk is seen only after it.
* The coarse sharer vector. The home always serves a listed sharer's UPG as a UPG.
* More than three core requests per run except in ``deep``, and two ways only with three lines and
  no back-invalidation.

Decisions for the L2 specification
----------------------------------

The model needed each of these, and the specification must state them.

#. T0 holds an op only in the cycle in which T2 writes that bank's row, and when the bank queue has
   no room for the op in T1 and the new op. Each op queues at most one data op.
#. The bypass carries the writeback entry of a victim, the MSHR that T2 allocates for its line, and
   the way that MSHR reserves (cases 1, 3 and 4).
#. A CAM or reservation result taken at T1 counts at T2 only while its entry still holds that line
   or way. Otherwise an op parks on an entry that freed between T1 and T2 and misses its wake.
#. At T2 a core op parks on its line's MSHR before a STORE in S or O may upgrade, so a line never
   has two UPGs. A LOAD that hits is served even while the line's MSHR waits for its install or
   COMP_ACK.
#. A core request parked on an MSHR wakes by the MSHR's walk or, if it parked after the walk, when
   the MSHR frees (case 5). A STORE left behind by an S grant replays when its MSHR frees.
#. A free in the cycle in which an op parks on resources, or on that entry, wakes the op.
#. fill_done is sent only when every fill-buffer op of the walk is done, so DOP_FILL reads the
   merged data (case 7).
#. After COMP_UPG the walk performs its LOADs and STOREs on the line's way through the bank queue,
   in order, and waits until the queue has room for all of them. Its install then writes M without
   DOP_FILL and frees the fill buffer at once, and COMP_ACK follows.
#. The victim choice never takes a reserved way, invalid or not (cases 4 and 6).
#. A snoop retries on a writeback entry whose copy is under way only when it needs the entry's
   data. An INV then takes the entry at once, so WB_STALE, like WB_GO, must wait until the copy is
   done before the entry is freed (case 8). If every snoop retried on such an entry instead,
   WB_STALE could not arrive early, at the cost of a longer snoop.
#. Data ops of the bank run in pipeline order, each to its end (case 2), and the MSHR frees only
   after COMP_ACK has left and DOP_FILL has read the fill buffer.
