Wedgefield private L2 microarchitecture
=======================================

The private L2 is the cache of one core and one caching agent of Wedgefield-HN. It holds 1 MB in
64-byte lines with MOESI state and serves the core from its array while up to 16 misses are in
flight. Snoops enter the tag pipeline ahead of core work and never wait for the core or for a free
MSHR or writeback entry, so the home always gets its answer. Fills and snoops need no new resource,
and MSHRs and writeback entries are freed by the home independently of the core, so the L2 cannot
deadlock against the fabric.

The L2's own sizes are the same in both builds. Only the fabric widths follow the configuration
package of the home build it is used with.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Value
   * - Capacity
     - 1 MB, 16,384 lines of 64 bytes
   * - Organization
     - 16 ways, 1,024 sets, 4 set-interleaved banks of 256 sets
   * - Tag word
     - per way {state, poison, tag[31:0]}, 36 bits with 7 SECDED check bits
   * - Data
     - two 256-bit beats per line, SECDED per 64-bit word (32 check bits a beat)
   * - MSHRs
     - 16, each with a two-beat fill buffer, 3-bit generation
   * - Writeback buffer
     - 8 lines
   * - Core request table
     - 32 entries, one per core id
   * - Snoop queue
     - 8 flits
   * - Fabric
     - large build 64 agents (agent id 6 bits, home index 7 bits), small build 16 agents (4 bits,
       6 bits)

Addresses
---------

Addresses are 48-bit physical. The set is PA[15:6], its low two bits (PA[7:6]) pick the bank and
the other eight the row of the bank, and the tag is PA[47:16]. A core request names a 32-byte half
by PA[47:5], and PA[5] picks the beat.

Units
-----

::

   core req --> [wf_l2_core_req] --> [wf_l2_tag_pipe: 4 banks, ECC, PLRU] <-- [wf_l2_snoop] <-- SNP
   core rsp <--/      ^                   |               |                      |--> RSP out
                      |             [wf_l2_mshr]   [wf_l2_wb_buffer]             |
                      |      REQ <--/  ^ RSP in, DAT in                          |
                      \------------ [wf_l2_data] <-------------------------------/
                                          \--> DAT out
                                    [wf_l2_ras] <--> APB4, irq_o

Core request table (``wf_l2_core_req``)
   One entry per core id, with the store data and strobe in a 1R1W RAM read by the data path. A
   request is linked behind the youngest earlier request to its line and is issued only when that
   request has been answered. Ready requests go to the tag pipeline oldest first, and a request
   taken in the previous cycle goes straight on when nothing in the table is ready. The table
   parks a request on an MSHR, on a writeback entry or on any free resource, as the pipeline
   decides, and wakes it when that resource frees. A park result whose resource was freed in the
   same cycle or the two before wakes the request at once, because the free pulse has already
   passed. Fills queue for the walk in a 16-deep FIFO. A walk starts at the request parked on the
   MSHR and follows its successors on the line, one per cycle, sending each LOAD, and each STORE
   under grant E or M, to the data path as a fill-buffer op, and stops at a STORE under grant S.
   After COMP_UPG it replays the parked STORE through the pipeline instead and reports the fill
   done only when that STORE has been decided. Data path responses pass to the core in the cycle
   they arrive, and the table's own error answers take the cycles left free.

Tag pipeline (``wf_l2_tag_pipe``)
   Three stages over four banks, with the tag RAM, the PLRU bits, SECDED and the answer table. It
   sweeps the tags after reset, decides every core op, snoop, fill install and poison op, and
   sends the data ops to the data path in pipeline order. Described below.

MSHR file (``wf_l2_mshr``)
   Sixteen entries in parallel. Each holds its line, reserved way, request, generation, flags for
   DAT, COMP, COMP_UPG and each forwarded beat, and its held and barred pairs with the late beats
   still due. One round-robin arbiter over the 16 MSHRs and the 8 writeback entries sends GETS,
   GETX, UPG and PUTX against per-class credits, and the REQ flit leaves from a register in the
   next cycle. The file registers RSP in and DAT in, matches them, writes the fill buffers, asks
   the core table to walk the waiting requests, asks the pipeline for the install and then sends
   COMP_ACK through the snoop unit. An entry is freed when its COMP_ACK has been taken and its fill
   buffer has been read.

Writeback buffer (``wf_l2_wb_buffer``)
   Eight entries, each a line whose PUTX is outstanding, with its state (M, O, or I once a snoop
   took it), poison, and flags for the copy under way and the PUTX sent. The pipeline checks its
   line CAM. An entry asks for its PUTX as soon as it is allocated, answers snoops through the
   pipeline, and after WB_GO hands its beats to the data path, one entry at a time.

Snoop unit (``wf_l2_snoop``)
   The 8-slot snoop queue with its credits, issue of the oldest unissued snoop that has no older
   queued snoop to its line, and RSP out. Snoop answers go ahead of COMP_ACK, but a COMP_ACK that
   has waited two cycles holds new snoops out of the tag pipeline until it has left.

Data array and data path (``wf_l2_data``)
   The 1 MB array and its check bits in four banks, a queue of data ops per bank, the fill
   buffers, the writeback data, SECDED on every array read and write, the core responses and DAT
   out with its credits. Described below.

RAS unit (``wf_l2_ras``)
   APB4 registers, first-error capture, counters, interrupt, the fatal status, error injection and
   the release of held transaction ids.

Tag pipeline
------------

One op enters per cycle, in the priority order fill install, snoop, poison op, core op (a first
pass or a replay). A source whose bank is blocked lets a lower source to another bank go. Until
the sweep is done only the sweep writes the RAMs.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - T0
     - pick the op, check its bank, drive the tag RAM and PLRU addresses of the set
   * - T1
     - tag RAM output, SECDED decode of the 16 words, tag compare, MSHR and writeback CAM
       compares; register the decoded row and the may-write flag
   * - T2
     - take the row written by the op ahead when the set is the same and compare again; decide:
       hit or miss, answer table, victim choice, resource checks, MSHR and writeback allocation;
       write the row and the PLRU word; send the data op and the results

Decisions. A LOAD hit in any valid state sends a one-beat load to the data path. A STORE hit in E
or M sends a read-modify-write of its beat, and a STORE hit in E writes the way M. A core op whose
line is in a writeback entry parks on the entry, and one whose line has an outstanding MSHR parks
on the MSHR. A STORE hit in S or O allocates an MSHR for UPG with the line's own way reserved. A
miss takes the lowest-numbered free MSHR that is not held for its line, with the generation that
the MSHR file offers, reserves its victim way, writes it I and, for an M or O victim, allocates a
writeback entry and sends a victim copy. A miss or UPG that lacks an MSHR, an unreserved way or a
writeback entry parks until one frees. A snoop applies the answer table to the array way, else to
the writeback entry, else to I, writes the new state, converts an outstanding UPG whose line it
takes to I, sends a forward or BINV data op and hands the answer to the snoop unit. A fill install
writes the tag word into the reserved way and sends the fill's data op. After COMP_UPG it changes
only the state, to M, and sends no data op. A poison op sets the poison bit if the way still holds
its line.

Once an MSHR has installed its fill it no longer counts as outstanding, so a later op to its line
hits the array while the MSHR waits to be freed.

Stalls.

* A bank is blocked for one cycle when the op at T2 is in that bank and has its may-write flag set.
  The flag is registered at the end of T1 and is clear only for a core op whose T1 read hit for a
  LOAD, or for a STORE to an M line, with no corrected word and no same-set op ahead at T2 that may
  write. Every other op blocks its bank. A block on every op in T1 or T2 would cut LOAD hits to
  random sets to about 0.6 per cycle.
* An op is issued only when its bank's ready flag is high. The flag is registered and is high
  while at least 3 of the 6 entries of the bank's data-op queue are free, which leaves room for the
  ops at T0, T1 and T2.
* A snoop that needs the data of a writeback entry whose copy from the array is still under way,
  or would change its state, leaves T2 without effect and is issued again before any later snoop
  to its line.
* In fail-stop, and from the T2 of an op that finds an uncorrectable tag word, core ops are
  answered with an error at T2, and no op writes or sends a data op.

Bypasses. The decoded row written at T2 is registered, and the op one stage behind in the same
set takes it at the start of its own T2 and compares its tag again there. The merge sits in T2
rather than T1 to keep it off the RAM and decode path. No op reads a bank in the cycle it is
written, and an op issued later reads the new row. The same bypass carries the changes that T2
makes outside the row and that the op behind must see at its own T2:

* the writeback entry allocated for a victim, so a snoop one stage behind finds the line in the
  entry (state, poison, copy under way) and never in neither place,
* the MSHR allocated and the way it reserves, so a miss one stage behind does not take the same
  way or MSHR and a snoop one stage behind sees an outstanding UPG,
* the PLRU word written.

At T2 the MSHR match is masked with the live valid and installed flags, and the UPG flag and the
writeback entry's state, copy flag and poison are read live.

Core hits and fill installs update the PLRU word of their set at T2, and misses and snoops leave
it unchanged. The PLRU bits sit in a 1R1W register file, which does not define a word read in the
cycle it is written. A PLRU read of the set that T2 writes in the same cycle is therefore not
made, and the ops one and two stages behind take the written word instead.

Errors. A correctable tag word is corrected in the value used, and the row is written back whole
with the op's own write, also for an op that would not otherwise write. An uncorrectable word in
any way drops the op, reports the error and starts fail-stop. An armed injection flips one or two
bits of the code word of the way that the next row write changes (way 0 for a correction only).

Data path
---------

The data path makes one access per cycle in all, shared by the four banks, the fill buffers and the
writeback data. A round-robin arbiter picks among six sources: the head op of each bank queue, the
fill-buffer ops of the core table, and the beats of a WB_GO. An access reads at S0 (a STORE reads
its store data from the core table as well), decodes and merges at S1, where the response, the
error event and the DAT-out beat are registered, and encodes and writes at S2.

Each bank runs its data ops in pipeline order. A two-beat op reads beat 0 and then beat 1, and the
bank's next op starts only after every access of its head op has been granted. A read of a bank
waits while a STORE or fill write to that bank is in S1 or S2. Since every op on one set goes to one
bank, the data ops on one set and way take effect in pipeline order. A victim copy or forward behind
an older STORE or fill to that way therefore reads the new data, so a STORE performed before its
line was chosen as a victim is never lost. Ops of different banks, fill-buffer ops and WB_GO beats
go in any order between themselves.

.. list-table::
   :header-rows: 1

   * - Data op
     - Bank work
     - Result
   * - DOP_LOAD
     - read one beat
     - response to the core, error if the line is poisoned or the beat uncorrectable
   * - DOP_STORE
     - read the beat, merge the store bytes under the strobe, write the beat
     - STORE response, error if the line is poisoned or the beat uncorrectable
   * - DOP_FWD
     - read two beats (from the array, or from the writeback data)
     - two forwarded beats on DAT out
   * - DOP_BINV
     - read two beats (from the array, or from the writeback data)
     - two home beats on DAT out, ``data_valid`` 1
   * - DOP_VICTIM
     - read two beats into the writeback data
     - copy done to the writeback buffer
   * - DOP_FILL
     - write two beats from the fill buffer
     - fill buffer freed after the read of beat 1

Fill-buffer ops do not use a bank. A LOAD returns its half from the fill buffer, and a STORE
merges its bytes into the fill buffer, before the fill's install writes the line. Their error is the
poison flag of their beat in the fill buffer. The fill buffer is freed after DOP_FILL has read both
beats, and only then can its MSHR be freed. After COMP_UPG there is no fill data, and the parked
STORE is replayed onto the line in its way.

Every array write is encoded and every array read decoded. A correctable word is corrected in the
data used, and a STORE writes it back corrected. An uncorrectable word poisons the beats that leave
with it and reports the error, and every array read except a victim copy sends a poison op to the
tag pipeline when the line is not yet poisoned. The poison ops wait in a queue of 4 and are dropped
when it is full. A data path that waited for room there could deadlock, because a poison op enters
the tag pipeline only when its bank's data-op queue has room, and that queue drains only through
the data path. The word stays uncorrectable, so every later read reports it again. A victim copy
records the uncorrectable beat in a flag of the writeback data instead. A STORE that finds an
uncorrectable word completes with an error and writes that word back with check bits 0 and 1
flipped, so it stays uncorrectable until the next fill of its beat and never leaves unpoisoned.
The fill buffers and the writeback data carry no ECC. An armed injection flips one or two bits of
the 288-bit code of the next array write, a STORE or a fill.

DAT out has a 2-beat queue for each of three classes: forwarded, BINV and writeback beats. A slot
is reserved when the op's read starts. The classes with a beat ready take turns beat by beat, and
one beat leaves per DAT-out credit from an output register.

The data path has no fail-stop input and keeps working, so the beats of every answer already
decided still leave.

Queues and buffers
------------------

.. list-table::
   :header-rows: 1

   * - Queue
     - Depth
     - Rule
   * - Core request table
     - 32
     - one entry per core id
   * - Fill walk queue
     - 16
     - one MSHR number per fill, one walk at a time
   * - Snoop queue
     - 8
     - one slot per SNP credit
   * - Data-op queue, per bank
     - 6
     - issue while at least 3 entries are free
   * - Poison op queue
     - 4
     - a poison op that finds it full is dropped
   * - DAT out, per class
     - 2 beats
     - forwarded, BINV and writeback beats take turns
   * - MSHRs, writeback entries
     - 16, 8
     - each MSHR with a two-beat fill buffer

Latency path
------------

An unloaded LOAD hit, from the handshake of the core request (cycle 0) to the response at the port,
as measured:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - request taken into the input register of the core request table
   * - 1
     - T0, the request goes straight from the table's input register, tag RAM read
   * - 2
     - T1, SECDED decode and tag compare
   * - 3
     - T2, decision, data op into the bank queue
   * - 4
     - S0, data RAM read
   * - 5
     - S1, SECDED of the beat, response register
   * - 6
     - ``core_rsp_valid_o``

The hit takes 6 cycles from the handshake, or 7 counting both the request and the response cycle.
An unloaded snoop that arrives in cycle t is issued to T0 in cycle t + 2, and its answer is on RSP
out in cycle t + 5. The forwarded beats follow their data op through S0 and S1 and the DAT-out
queue, and their timing has not been measured yet.

RAMs
----

Every RAM sits behind ``wf_ram_1p`` or ``wf_ram_1r1w``, which tile it onto the ASAP7 fakeram7 and
fakeregfile macros. The macros have no write mask, so every row is written whole and a STORE is a
read-modify-write of its beat.

.. list-table::
   :header-rows: 1

   * - RAM
     - Wrapper
     - Shape
     - Macros
   * - Tag, per bank
     - one-port
     - 256 x 688 (16 code words of 43 bits)
     - three 256x256 per bank, 12 in all
   * - Data, per bank
     - one-port
     - 8,192 x 256, address {row, way, beat}
     - 32 256x256 per bank, 128 in all
   * - Data check bits, per bank
     - one-port
     - 8,192 x 32
     - 32 256x32 per bank, 128 in all
   * - PLRU, per bank
     - 1R1W
     - 256 x 15
     - two 128x64 register files per bank, 8 in all
   * - Fill buffers
     - 1R1W
     - 32 x 256 (16 MSHRs, two beats)
     - six 32x46 register files
   * - Writeback data
     - 1R1W
     - 16 x 256 (8 entries, two beats)
     - six 32x46 register files
   * - Store data
     - 1R1W
     - 32 x 288 (data and strobe per core id)
     - seven 32x46 register files

The queues, the MSHR and writeback state, the held pairs, the poison flags of the fill buffers and
the writeback data are flops. A one-port RAM reads zero in the cycle after a cycle in which it was
not read, so T1 takes the OR of the four tag banks. The data array is not initialized after reset,
because a line is read only after a fill has written it.

Budgets
-------

The throughput figures assume a fabric of 6 cycles each way, a small-build home slice with its
6-cycle unloaded latency and an 80-cycle memory. With one home slice only the lines of one slice
reach the L2, which is one bank and 32 sets, so the hit figures assume a home that serves every
slice.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Estimate and how the design reaches it
   * - Unloaded LOAD hit
     - at most 8 cycles
     - 7 cycles counting both ends, measured, the path above
   * - LOAD hits to random lines of all sets
     - at least 0.9 per cycle
     - about 1 per cycle: one tag op per cycle with no bank block for a LOAD hit, one access per
       LOAD, one data access per cycle for the whole data path, and bank queues of 6 that absorb
       the uneven choice of banks
   * - STORE hits to random lines
     - at least 0.45 per cycle
     - about 0.9 per cycle to M lines: a STORE takes one access and keeps reads from its bank
       for the two cycles of its write, so with four banks the single access per cycle stays the
       bound while three banks have a STORE waiting; the first STORE to an E line also blocks its
       bank for one cycle in the tag pipeline
   * - LOAD misses to distinct lines, one L2 and one home slice
     - at least 0.12 lines per cycle
     - about 0.13: an MSHR lives about 120 cycles (REQ out 2, fabric 6, home 6, memory 80, home
       data out 4, fabric 6, second beat 1, DAT-in check 1, walk 3, install 3, COMP_ACK 2, fill
       buffer and free 2, wake and reissue 4), and 16 MSHRs give 16 / 120; a READ credit comes
       back about 14 cycles after it is spent, so 2 credits cover the same rate
   * - Unloaded snoop, SNP to RSP out
     - at most 8 cycles
     - 5 cycles, measured
   * - COMP_ACK behind snoop answers
     - bounded
     - at most two cycles, then the answers of the snoops already issued (issue register and
       three stages), about 6 cycles in all
   * - Clock
     - 425 MHz, ASAP7 slow corner
     - T1 holds RAM clock-to-output (about 0.22 ns), one SECDED decode plus the 32-bit compare
       (about 1 ns) and the CAM compares, about 1.8 ns of 2.35 ns; T2 starts from registered
       words with the merge, the second compare, the decision and the victim choice

A snoop waits at most for the ops ahead of it in the pipeline, for a COMP_ACK that has waited two
cycles, for room in its bank's data queue and, through that queue, for DAT-out credits. Its answer
therefore stays far inside the home's snoop timeout as long as the fabric returns DAT-out credits.
The turns on DAT out keep writeback and BINV beats from waiting behind a stream of forwards, so the
home's waits for them are bounded in the same way. The throughput figures are estimates, because
the performance runs are not yet built for the L2, and the clock figures are estimates until the
L2 is synthesized. If a stage must be split, the cycle comes out of the issue and answer
registers, and the targets stay. The measured figures are given with the results.
