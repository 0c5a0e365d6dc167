Wedgefield private L2 registers
===============================

The RAS unit is the APB4 slave of the L2. It holds the error status and first-error capture of
every error class, the event counters, the fatal status, the error injection controls of the tag
and data arrays, and the release of held transaction ids. The register header
``sw/include/wf_l2_regs.h`` gives every offset, field shift and field mask below, with masks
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
- The registers are usable as soon as PREADY is high, before the tag initialization sweep ends.
  An armed injection waits for the end of the sweep.

The register map is the same in both fabric builds. HWCFG tells software which build it talks to.

Register map
------------

=========== ================ ====== ============= ==========================================
Offset      Name             Access Reset         Content
=========== ================ ====== ============= ==========================================
0x000       ID               RO     0x574C_0100   design code and version
0x004       HWCFG            RO     build         MSHRs, writeback entries, ways, set bits,
                                                  build
0x010       FATAL            RO     0x0000_0000   fail-stop and its causes
0x014       RELEASE          WO     0x0000_0000   release of held transaction ids
0x020       ERR_STATUS       W1C    0x0000_0000   one status bit per error class
0x024       ERR_IRQ_EN       RW     0x0000_0000   interrupt enable per class
0x028       ERR_OVERFLOW     W1C    0x0000_0000   overflow bit per class
0x02C       CNT_CLEAR        WO     0x0000_0000   counter clear strobes
0x040       INJ_TAG          RW     0x0000_0000   injection into the next tag row write
0x044       INJ_DATA         RW     0x0000_0000   injection into the next data array write
0x080+4c    ERR_COUNT[c]     RO     0x0000_0000   event counter of class c
0x100+16c   CAP_LOC[c]       RO     0x0000_0000   capture of class c: set, way, word, array,
                                                  syndrome
0x104+16c   CAP_TXN[c]       RO     0x0000_0000   capture of class c: transaction id
0x108+16c   CAP_ADDR_LO[c]   RO     0x0000_0000   capture of class c: line address [31:0]
0x10C+16c   CAP_ADDR_HI[c]   RO     0x0000_0000   capture of class c: line address [41:32]
=========== ================ ====== ============= ==========================================

Every other offset is unmapped, including the counter and capture slots of c = 8 to 15.

Error classes
-------------

The class number c is the bit index in ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW, CNT_CLEAR and FATAL,
and the index of ERR_COUNT and the capture block.

=== ============== ==========================================================================
c   Class          Event
=== ============== ==========================================================================
0   TAG_CE         corrected tag or state word
1   TAG_UE         uncorrectable tag or state word, starts fail-stop
2   DATA_CE        corrected data word
3   DATA_UE        uncorrectable data word, the line is poisoned
4   POISON_IN      poisoned data received from the home or from an owner
5   DAT_ERR        DAT with error from the home
6   WB_ERR         WB_ERR received for a PUTX, starts fail-stop
7   PROTOCOL       flit or snoop that no state expects, dropped
=== ============== ==========================================================================

Register fields
---------------

ID
~~

======= ======= ====== ======= ===========================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ===========================
MINOR   7:0     RO     0x00    minor version
MAJOR   15:8    RO     0x01    major version
DESIGN  31:16   RO     0x574C  design code
======= ======= ====== ======= ===========================

HWCFG
~~~~~

========= ======= ====== ========== ===============================
Field     Bits    Access Reset      Meaning
========= ======= ====== ========== ===============================
MSHRS     7:0     RO     16         MSHRs
WB        15:8    RO     8          writeback entries
WAYS      23:16   RO     16         ways
SET_BITS  27:24   RO     10         log2 of the sets
LARGE     31      RO     0 or 1     1 when built for the large fabric
========= ======= ====== ========== ===============================

FATAL
~~~~~

========= ======= ====== ======= ============================================================
Field     Bits    Access Reset   Meaning
========= ======= ====== ======= ============================================================
TAG_UE    1       RO     0       an uncorrectable tag or state word stopped the L2
WB_ERR    6       RO     0       a WB_ERR stopped the L2
STOPPED   31      RO     0       the L2 is in fail-stop, the OR of the causes
========= ======= ====== ======= ============================================================

RELEASE
~~~~~~~

======= ======= ====== ======= ===============================================================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ===============================================================
HELD    0       WO     0       write 1 to release every held (MSHR, generation) pair
======= ======= ====== ======= ===============================================================

ERR_STATUS, ERR_IRQ_EN, ERR_OVERFLOW
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

=================== ======= ====== ======= =================================================
Field               Bits    Access Reset   Meaning
=================== ======= ====== ======= =================================================
STATUS[c]           7:0     W1C    0       an error of class c was captured
IRQ_EN[c]           7:0     RW     0       STATUS[c] drives irq_o
OVERFLOW[c]         7:0     W1C    0       an error of class c arrived while STATUS[c] was
                                           set, or two arrived in one cycle
=================== ======= ====== ======= =================================================

CNT_CLEAR
~~~~~~~~~

============= ======= ====== ======= ===================================================
Field         Bits    Access Reset   Meaning
============= ======= ====== ======= ===================================================
CLASS[c]      7:0     WO     0       write 1 to clear ERR_COUNT[c]
============= ======= ====== ======= ===================================================

INJ_TAG, INJ_DATA
~~~~~~~~~~~~~~~~~

======= ======= ====== ======= ================================================================
Field   Bits    Access Reset   Meaning
======= ======= ====== ======= ================================================================
BIT     8:0     RW     0       first flipped bit of the code word
TWO     16      RW     0       flip bit BIT + 1 as well (uncorrectable)
ARM     31      RW     0       inject into the next write, cleared by hardware when the write
                               takes the injection
======= ======= ====== ======= ================================================================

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
CAP_LOC.SET          9:0     RO     0       set (PA[15:6])
CAP_LOC.WAY          15:12   RO     0       way
CAP_LOC.WORD         18:16   RO     0       data: beat in bit 2, 64-bit word in bits 1:0
CAP_LOC.ARRAY        21:20   RO     0       0 tag, 1 data, 2 none
CAP_LOC.SYNDROME     31:24   RO     0       ECC syndrome
CAP_TXN.TXN          7:0     RO     0       transaction id of the flit
CAP_ADDR_LO.ADDR     31:0    RO     0       line address [31:0] (PA[37:6])
CAP_ADDR_HI.ADDR     9:0     RO     0       line address [41:32] (PA[47:38])
==================== ======= ====== ======= ==============================================

The unit that reports an error fills only the fields that apply to it. The others hold what that
unit drove, normally 0. For an event that is not an ECC error (ARRAY 2), SYNDROME holds a code of
the reporting unit, for example the opcode of a dropped flit.

Interrupt
---------

irq_o is a level output, high while any class has both its ERR_STATUS bit and its ERR_IRQ_EN bit
set. It is registered, so it follows a change of either register one cycle later. Software clears
the interrupt by writing 1 to the status bits it has handled.

First-error capture
-------------------

Five units report errors, each at most one event per cycle: the tag pipeline, the data path, the
MSHR file, the writeback buffer and the snoop unit. Several units can report in the same cycle,
in the same class or in different ones, and every event is taken.

An event of class c whose ERR_STATUS bit is clear sets the bit and loads the capture block of class
c. While the bit is set, further events of that class leave the capture unchanged and set
ERR_OVERFLOW[c]. When two or more units report the same class in one cycle, the event of the first
unit in the order above is captured and the overflow bit is set.

A W1C write takes effect in the access phase of the write (the cycle in which PSEL, PENABLE and
PREADY are high), before the events of that cycle. An event in that cycle therefore finds the bit
clear, sets it again and is captured. The same holds for ERR_OVERFLOW.

Counters
--------

Each class has a 32-bit counter of its events. It counts every event, also those that overflow the
capture, and adds up to five events in one cycle. It saturates at 0xFFFF_FFFF.

Software clears a counter by writing 1 to its bit of CNT_CLEAR. The clear takes effect in the
access phase of the write, before the events of that cycle, so an event that meets the clear is
counted after it and a single one leaves the counter at 1.

Status bits, capture blocks and counters show an event from the cycle after it reaches the RAS
unit. A read whose setup phase is in that cycle or later returns it.

Fatal status
------------

An event of class TAG_UE or WB_ERR from any unit sets its FATAL bit, and from the next cycle the
L2 is in fail-stop. The FATAL bits and fail-stop are cleared only by reset. Clearing ERR_STATUS does not end fail-stop.

Error injection
---------------

Software writes BIT and TWO, then sets ARM (one write can do both). While ARM is set and the tag
initialization sweep has ended, the RAS unit offers the injection to its array, and the next write
of that array flips bit BIT of the code word it writes, and bit BIT + 1 as well when TWO is set.
The array reports the write that took the injection, and ARM reads 0 from the next cycle. A write
that sets ARM in the cycle of that report wins, so the new injection stays armed for the next
write. Clearing ARM withdraws an injection that has not been taken. BIT and TWO can be changed at
any time, and a write takes the values that the register holds in its cycle.

The code word is laid out as {check, data}:

- INJ_TAG targets the 43-bit code word of the way that the tag row write changes. Bits 31:0 are the
  tag, bit 32 the poison bit, bits 35:33 the state and bits 42:36 the check bits. The writes of the
  initialization sweep do not take an injection.
- INJ_DATA targets the 288-bit code of the beat that the data array write stores. Bits 255:0 are
  the data and bits 263+8w:256+8w the check bits of 64-bit word w.

Software must keep BIT, and BIT + 1 when TWO is set, inside the code word.

Held transaction ids
--------------------

A poisoned DAT from the home without error holds its (MSHR, generation) pair back for its line
until both late forwarded beats of that id and line have arrived. A pair that is held again for a
second line is barred for every line. Writing 1 to RELEASE.HELD releases every held and barred
pair in the cycle after the access phase. Software writes it only when no forwarded data for a held
pair can still arrive, for example when the fabric has been drained after the owners of the held
lines were declared failed, because a late beat would otherwise complete a new request for its line.
