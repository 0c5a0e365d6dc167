RAS registers
=============

The RAS unit is the APB4 slave of the slice. It holds the error status and first-error capture of
every error class, the event counters, the failed-agent mask, the snoop timeout bound, the scrubber
interval, the filter debug window and the error injection controls. The register header
``sw/include/wf_home_node_regs.h`` gives every offset, field shift and field mask below, with masks
already shifted into place.

Bus behaviour
-------------

- The address is a 12-bit byte address. PADDR[1:0] is ignored, so every register is one aligned
  32-bit word.
- PREADY is low in reset and rises one cycle after the internal reset is released (three rising
  edges of ``clk_i`` after ``rst_ni`` rises), so an access started earlier waits in its access
  phase. From then on PREADY stays high and every transfer takes exactly a setup and an access
  cycle. Read data is registered in the cycle before the access completes and presented from that
  register.
- PSLVERR is asserted in the last cycle of the access phase, with PREADY high, for an unmapped
  offset and for a write to a read-only register. Such a write changes nothing. A read of a
  write-only register returns 0 without an error.
- PSTRB is honoured on every writable field. A byte lane whose strobe is low is left unchanged,
  and a W1C or WO bit in that lane has no effect.
- PPROT is ignored.
- The registers are usable as soon as PREADY is high, before the filter initialization sweep
  ends. No filter access (scrub or debug read) and no injection starts until the sweep is
  done.

Fields are sized for the large build. In the small build the bits above its own widths (set 10
bits, way 3 bits, agent 4 bits, home index 6 bits, sharer field 16 bits, 16 agents) read 0 and
ignore writes. HWCFG tells software which build it talks to.

Register map
------------

=========== ================ ====== ============= ==========================================
Offset      Name             Access Reset         Content
=========== ================ ====== ============= ==========================================
0x000       ID               RO     0x5746_0100   design code and version
0x004       HWCFG            RO     build         agents, trackers, ways, set bits, build
0x010       SNP_TIMEOUT      RW     0x0000_0400   snoop timeout bound in cycles
0x014       SCRUB_INTERVAL   RW     0x0000_0000   cycles between scrub ops, 0 is off
0x018       SCRUB_STATUS     RO     0x0000_0000   next set to scrub
0x01C       SCRUB_PASSES     RO     0x0000_0000   completed scrub passes
0x020       ERR_STATUS       W1C    0x0000_0000   one status bit per error class
0x024       ERR_IRQ_EN       RW     0x0000_0000   interrupt enable per class
0x028       ERR_OVERFLOW     W1C    0x0000_0000   overflow bit per class
0x02C       CNT_CLEAR        WO     0x0000_0000   counter clear strobes
0x030       FAILED_LO        RO     0x0000_0000   failed agents 0 to 31
0x034       FAILED_HI        RO     0x0000_0000   failed agents 32 to 63
0x040       DBG_CTRL         mixed  0x0000_0000   debug read set, way, start and status
0x044       DBG_TAG          RO     0x0000_0000   decoded tag word of the last debug read
0x048       DBG_STATE        RO     0x0000_0000   decoded state and owner
0x04C       DBG_SHARERS      RO     0x0000_0000   decoded sharer field
0x050       INJ_CTRL         mixed  0x0000_0000   error injection control
0x054       INJ_COUNT        RO     0x0000_0000   injections applied
0x058       RCV_COUNT        RO     0x0000_0000   recoveries started
0x05C       EVT_LOST         RO     0x0000_0000   error events lost before capture
0x080+4c    ERR_COUNT[c]     RO     0x0000_0000   event counter of class c
0x100+16c   CAP_LOC[c]       RO     0x0000_0000   capture of class c: set, way, word, syndrome
0x104+16c   CAP_SRC[c]       RO     0x0000_0000   capture of class c: agent, home index
0x108+16c   CAP_ADDR_LO[c]   RO     0x0000_0000   capture of class c: line address [31:0]
0x10C+16c   CAP_ADDR_HI[c]   RO     0x0000_0000   capture of class c: line address [41:32]
=========== ================ ====== ============= ==========================================

Every other offset is unmapped, including the counter and capture slots of c = 9 to 15.

Error classes
-------------

The class number c is the bit index in ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW and CNT_CLEAR, and the
index of ERR_COUNT and the capture block.

=== ============== ====================================================================
c   Class          Event
=== ============== ====================================================================
0   SF_CE          corrected filter ECC error
1   SF_UE          uncorrectable filter ECC error
2   REQ            misrouted request, reserved opcode, or request from a failed agent
3   RSP_DROP       stale, unknown or unexpected response dropped
4   TIMEOUT        snoop, writeback-data or COMP_ACK timeout
5   AXI_RD         AXI read error response, one event per read whichever beats failed
6   AXI_WR         AXI write error response, one event per B response
7   DAT_DROP       DAT-in beat dropped (not accepted by any writeback wait)
8   DAT_POISON     poisoned DAT-in beat accepted by a writeback wait, one event per beat
=== ============== ====================================================================

Register fields
---------------

ID
~~

======= ======= ====== ======= ===========================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ===========================
MINOR   7:0     RO     0x00    minor version
MAJOR   15:8    RO     0x01    major version
DESIGN  31:16   RO     0x5746  design code
======= ======= ====== ======= ===========================

HWCFG
~~~~~

========= ======= ====== ========== ===============================
Field     Bits    Access Reset      Meaning
========= ======= ====== ========== ===============================
AGENTS    7:0     RO     16 or 64   caching agents
TRACKERS  15:8    RO     32 or 64   trackers
WAYS      23:16   RO     8 or 16    filter ways
SET_BITS  27:24   RO     10 or 11   log2 of the filter sets
LARGE     31      RO     0 or 1     1 in the large build
========= ======= ====== ========== ===============================

SNP_TIMEOUT
~~~~~~~~~~~

======= ======= ====== ======= ===============================================================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ===============================================================
CYCLES  15:0    RW     1024    bound of the snoop, writeback-data and COMP_ACK timeouts in
                               cycles, 0 disables them
======= ======= ====== ======= ===============================================================

A write applies at once, also to waits already running. A snoop timer counts on while the bound
is 0. A wait counted in ticks keeps the ticks it has counted, but a bound of 0 clears them.

SCRUB_INTERVAL, SCRUB_STATUS, SCRUB_PASSES
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== ======= =================================================
Field               Bits    Access Reset   Meaning
=================== ======= ====== ======= =================================================
INTERVAL.CYCLES     31:0    RW     0       cycles between scrub ops, 0 stops the scrubber
STATUS.NEXT_SET     10:0    RO     0       set of the next scrub op
PASSES.COUNT        31:0    RO     0       passes over every set, saturating
=================== ======= ====== ======= =================================================

ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== ======= =================================================
Field               Bits    Access Reset   Meaning
=================== ======= ====== ======= =================================================
STATUS[c]           8:0     W1C    0       an error of class c was captured
IRQ_EN[c]           8:0     RW     0       STATUS[c] drives irq_o
OVERFLOW[c]         8:0     W1C    0       an error of class c arrived while STATUS[c] was
                                           set, two arrived in one cycle, or one was lost
                                           before it reached the capture
=================== ======= ====== ======= =================================================

CNT_CLEAR
~~~~~~~~~

============= ======= ====== ======= ===================================================
Field         Bits    Access Reset   Meaning
============= ======= ====== ======= ===================================================
CLASS[c]      8:0     WO     0       write 1 to clear ERR_COUNT[c]
INJ_COUNT     16      WO     0       write 1 to clear INJ_COUNT
SCRUB_PASSES  17      WO     0       write 1 to clear SCRUB_PASSES
RCV_COUNT     18      WO     0       write 1 to clear RCV_COUNT
EVT_LOST      19      WO     0       write 1 to clear EVT_LOST
============= ======= ====== ======= ===================================================

FAILED_LO, FAILED_HI
~~~~~~~~~~~~~~~~~~~~

============= ======= ====== ======= ===================================================
Field         Bits    Access Reset   Meaning
============= ======= ====== ======= ===================================================
LO.AGENT[a]   31:0    RO     0       agent a (0 to 31) is failed
HI.AGENT[a]   31:0    RO     0       agent 32 + a is failed (large build only)
============= ======= ====== ======= ===================================================

DBG_CTRL
~~~~~~~~

======= ======= ====== ======= ===========================================================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ===========================================================
SET     10:0    RW     0       set to read
WAY     19:16   RW     0       way to read
BUSY    29      RO     0       a debug read is outstanding
DONE    30      RO     0       the last debug read has completed, the entry is valid
START   31      WO     0       write 1 to start a debug read of SET and WAY, reads 0
======= ======= ====== ======= ===========================================================

DBG_TAG, DBG_STATE, DBG_SHARERS
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

===================== ======= ====== ======= ================================================
Field                 Bits    Access Reset   Meaning
===================== ======= ====== ======= ================================================
TAG.TAG               26:0    RO     0       tag (27 bits small, 26 bits large)
TAG.VALID             28      RO     0       way valid
TAG.LOST              29      RO     0       way lost, tag unknown
TAG.UNCORR            30      RO     0       the read found an uncorrectable error
STATE.STATE           1:0     RO     0       0 S, 1 EM, 2 O, 3 UNKNOWN
STATE.OWNER           13:8    RO     0       owner agent
STATE.LOST_COUNT      19:16   RO     0       lost-line count of the set's parity word
SHARERS.SHARERS       28:0    RO     0       sharer field as stored
===================== ======= ====== ======= ================================================

The sharer field is an exact vector (bit a for agent a) in the small build. In the large build,
bit 28 set means a coarse vector in bits 15:0 (bit g covers agents 4g to 4g+3), and bit 28 clear
means four pointers, pointer k in bits 7k+6:7k with its valid bit at 7k+6 and its agent in
7k+5:7k.

INJ_CTRL, INJ_COUNT
~~~~~~~~~~~~~~~~~~~

================ ======= ====== ======= ======================================================
Field            Bits    Access Reset   Meaning
================ ======= ====== ======= ======================================================
CTRL.WORD        1:0     RW     0       0 tag word, 1 state word, 2 parity word, 3 the tag
                                        words of two ways of the row
CTRL.DOUBLE      2       RW     0       flip two bits (uncorrectable) instead of one
CTRL.REPEAT      3       RW     0       0 inject once, 1 inject again after every PERIOD
                                        filter row writes
CTRL.ARM         4       RW     0       enable injection; cleared by hardware after a single
                                        injection
CTRL.ACTIVE      5       RO     0       an injection request is pending at the filter. ARM
                                        written before the initialization sweep ends
                                        raises the request, and ACTIVE, when the sweep ends
CTRL.PERIOD      31:16   RW     0       spacing N of repeated injections in filter row writes,
                                        0 and 1 select every write
COUNT.COUNT      31:0    RO     0       injections applied, saturating
================ ======= ====== ======= ======================================================

RCV_COUNT, EVT_LOST
~~~~~~~~~~~~~~~~~~~

=================== ======= ====== ======= =================================================
Field               Bits    Access Reset   Meaning
=================== ======= ====== ======= =================================================
RCV_COUNT.COUNT     31:0    RO     0       QUERY broadcasts started, saturating
EVT_LOST.COUNT      31:0    RO     0       error events lost before capture, saturating
=================== ======= ====== ======= =================================================

ERR_COUNT[c]
~~~~~~~~~~~~

======= ======= ====== ======= ====================================================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ====================================================
COUNT   31:0    RO     0       events of class c, saturating at 0xFFFF_FFFF
======= ======= ====== ======= ====================================================

Capture block of class c
~~~~~~~~~~~~~~~~~~~~~~~~

==================== ======= ====== ======= ==============================================
Field                Bits    Access Reset   Meaning
==================== ======= ====== ======= ==============================================
CAP_LOC.SET          10:0    RO     0       filter set
CAP_LOC.WAY          15:12   RO     0       filter way
CAP_LOC.WORD         17:16   RO     0       ECC word: 0 tag, 1 state, 2 parity
CAP_LOC.SYNDROME     31:24   RO     0       ECC syndrome
CAP_SRC.AGENT        5:0     RO     0       agent
CAP_SRC.IDX          14:8    RO     0       home index (tracker, or completion-wait entry)
CAP_ADDR_LO.ADDR     31:0    RO     0       line address [31:0] (PA[37:6])
CAP_ADDR_HI.ADDR     9:0     RO     0       line address [41:32] (PA[47:38])
==================== ======= ====== ======= ==============================================

For class REQ, CAP_LOC.SYNDROME holds the request's opcode in bits 2:0, a slice mismatch in bit 3
and a request from a failed agent in bit 4. A WB_GO refused after lookup because its agent has
failed is logged by the tracker table in the same way, with the address of the line written
poisoned. The unit that reports an error fills only the fields that apply to it. The others hold
what that unit drove, normally 0. An AXI_RD event fills only CAP_SRC.IDX, with the ARID of the
read. An AXI_WR event fills CAP_ADDR with the line and CAP_SRC.IDX with the tracker that reserved
its writeback entry, and every error response is one event, rewrites included.

Interrupt
---------

irq_o is a level output, high while any class has both its ERR_STATUS bit and its ERR_IRQ_EN bit
set. It is registered, so it follows a change of either register one cycle later. Software clears
the interrupt by writing 1 to the status bits it has handled.

First-error capture
-------------------

Five units report errors (filter pipeline, request ingress, snoop unit, memory path and tracker
table), each passing on at most one event per cycle. A unit that can have several events in one
cycle keeps them apart:

* the snoop unit holds one event for each of its three sources (the timeout walk and the two RSP-in
  lanes) and passes the held events on in turn, so two answers dropped in one cycle are both
  logged,
* the memory path does the same for the AXI read errors, the DAT-in beats and the AXI write errors,
* the tracker table serves one expired wait or refused WB_GO per cycle, and the others wait for
  their turn.

An op of the filter pipeline reports at most one event, SF_UE when a word it read was
uncorrectable and SF_CE otherwise.

The timeout walk holds back its next event until the last one is taken, and the tracker table
reports straight to the registers, so neither loses an event. An event of an RSP-in lane or of the
memory path that finds its source still holding an earlier event is lost (see Recoveries and lost
events). An event of class c whose ERR_STATUS bit is clear sets
the bit and loads the capture block of class c. While the bit is set, further events of that class
leave the capture unchanged and set ERR_OVERFLOW[c]. This includes an event in the same cycle as
the W1C write that clears the status bit, because a new event wins over the clear. When two units
report the same class in one cycle, the event of the first unit in the order above is captured and
the overflow bit is set.

Counters
--------

Each class has a 32-bit counter of its events. It counts every event, also those that overflow the
capture, and adds up to five events in one cycle. It saturates at 0xFFFF_FFFF.

Software clears a counter by writing 1 to its bit of CNT_CLEAR. This holds for ERR_COUNT, INJ_COUNT,
SCRUB_PASSES, RCV_COUNT and EVT_LOST alike. The clear takes effect in the access phase of the write
(the cycle in which PSEL, PENABLE and PREADY are high). It removes the count that the register shows
in that cycle, and every event that reaches the counter in or after that cycle is counted after
the clear. An event that meets the clear is therefore never lost, and a single one leaves the
counter at 1. A read whose setup phase follows the write returns the new count. An event that
reached a saturated counter before the clear is not counted again.

A counter shows an event from the cycle after the event reaches it. An error event reaches
ERR_COUNT from the registered event output of its unit, an injection reaches INJ_COUNT when the
pipeline reports it applied, and a pass reaches SCRUB_PASSES when the filter pipeline takes its last
scrub op.

Recoveries and lost events
--------------------------

RCV_COUNT counts every QUERY broadcast started, by a request or by a recovery tracker. EVT_LOST
counts error events that a unit could not pass on because its holding register for that source was
still full. Such an event is in neither the capture nor ERR_COUNT, and it sets ERR_OVERFLOW of its
class. EVT_LOST adds one for each class of each unit that lost an event in a cycle. Both counters
are 32 bits, saturate, and are cleared through CNT_CLEAR like the other counters. They show an
event two cycles after it happens, because it is registered once on its way from the unit that
reports it.

Failed-agent mask
-----------------

A bit of FAILED_LO or FAILED_HI is set when the snoop unit declares that agent failed after a snoop
timeout, and when the tracker table serves an expired wait for writeback data or COMP_ACK of that
agent, two cycles after the timeout is found or served. A snoop timeout sets all its agents in the
same cycle, before their TIMEOUT errors are logged one per cycle. The bit is set by the timeout
itself, not by its error event, so it is set also when the event is not captured or not counted.
Neither unit can lose a TIMEOUT event (see First-error capture). The mask is driven to ingress, the
snoop unit, the tracker table and the filter pipeline, which refuse requests from failed agents,
start no wait on them and leave them out of every later snoop. A response from a failed agent is
dropped unless a tracker still waits for it (see Dropped responses in the interface specification).
The mask is cleared only by a reset of the slice. Software can read it but not change it, because an
agent that rejoined with an empty cache would let a later forward or recovery read stale memory for
a line it held dirty.

Scrubber
--------

With a non-zero SCRUB_INTERVAL the scrubber issues one scrub op every SCRUB_INTERVAL cycles, walking
the sets in order from SCRUB_STATUS.NEXT_SET and wrapping after the last set, when SCRUB_PASSES
counts one pass. The first op is issued as soon as a non-zero interval is written, and the next ones
follow at the interval. The scrub op reads the set, corrects single-bit errors in place and reports
them. When it finds an UNKNOWN way, it posts that way's line to the recovery queue
(see Errors, timeouts and recovery in the interface specification). If an op is still waiting for the pipeline when the next one is due, the two are merged into
one, so a short interval under load lowers the rate but never queues ops. Writing 0 stops the
scrubber after the op already offered to the pipeline. NEXT_SET is kept, so a later start continues
the walk.

Debug window
------------

Software writes SET and WAY with START set and polls DONE. The unit issues a debug op for that
entry to the filter pipeline and loads DBG_TAG, DBG_STATE and DBG_SHARERS with the decoded entry
when the pipeline returns it. BUSY is set from the START write until then. A debug op goes to the
pipeline ahead of a waiting scrub op, but an op already offered to the pipeline is not withdrawn.
Writes to DBG_CTRL are ignored while BUSY is set, so the entry being read cannot change under the
read. The entry is read from the RAM through the pipeline, so it includes every committed update
and any error correction, and UNCORR reports an uncorrectable error found by this read.

Error injection
---------------

Software writes WORD, DOUBLE, REPEAT and PERIOD, then sets ARM. The unit asks the filter pipeline to
flip one bit (DOUBLE clear) or two bits (DOUBLE set) of the selected ECC word in its next row write,
or with WORD 3 of both tag words of ways w and w XOR 1, where w is the way that the write commits
(way 0 for a write that commits no way),
and INJ_COUNT counts each injection that the pipeline reports applied. With REPEAT clear, ARM is
cleared by hardware after the injection. With REPEAT set, the unit counts the filter row writes
from the injected one on, and once PERIOD writes are counted it raises a new request, which goes
into the next row write. The injections therefore fall on every PERIOD-th write until software
clears ARM. Clearing ARM withdraws a request that has not been applied yet. WORD and DOUBLE are
taken when a request is raised, so they can be changed at any time. Injection waits for the end of
the initialization sweep.

Every row write of a request or a rebuild is counted, and so is the write of a scrub or debug op
that corrects an error. The writes of the initialization sweep are not counted. A new request
reaches the pipeline three cycles after the injected write at the earliest. When writes come in
consecutive cycles, a PERIOD below 3 therefore injects into every third write, and the writes in
between are counted but left intact.
