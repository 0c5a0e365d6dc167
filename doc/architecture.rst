Wedgefield-HN microarchitecture
===============================

Wedgefield-HN is one home-node slice. It is the point of coherence for the lines that the fabric
routes to it, keeps a sparse snoop filter over the private L2s of the caching agents, and reads
and writes memory through an AXI4 master. The filter is inclusive of every copy of every line of
the slice, except where an entry is known to be damaged, and then a broadcast covers the line.
The home serializes all transactions to one line, and a line stays blocked until its requester
acknowledges completion.

One RTL serves two builds. A build's file list picks its configuration package, and every width
and size follows from it.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Large build
     - Small build
   * - Caching agents
     - 64
     - 16
   * - Filter
     - 32,768 entries, 16 ways, 2,048 sets
     - 8,192 entries, 8 ways, 1,024 sets
   * - Sharer field
     - four exact pointers, coarse 16-bit vector past four
     - exact 16-bit vector
   * - Trackers (general, hand-off, back-invalidation, recovery)
     - 64 (53, 1, 8, 2)
     - 32 (26, 1, 4, 1)
   * - Completion-wait entries
     - 16
     - 8
   * - Wait queue
     - 16
     - 8
   * - Writeback buffer
     - 16 lines
     - 8 lines
   * - Filter banks
     - 4, set-interleaved
     - 4, set-interleaved

Addresses
---------

Requests carry the 42-bit line address (PA[47:6]). Its low five bits (PA[10:6]) select the slice
and must equal the ``slice_id_i`` strap. The remaining 37 bits form the slice-local line address.
Its low bits give the set, the low two bits of the set give the bank, the rest of the set gives
the RAM row, and the high bits are the tag (26 bits large, 27 small).

Units
-----

::

   REQ --> [wf_req_ingress] --op--> [wf_sf_pipeline + wf_sharer_codec] --res--+
             ^  alloc / release / hand-off                                  |
             v                                                              v
           [wf_tracker_table] <-------------------------------------> [wf_snoop_unit] --> SNP
             |   ^                                                         ^
             |   +--- RSP OUT                                             RSP IN
             v
           [wf_mem_path] <--> AXI4 master,  DAT IN -->, --> DAT OUT
           [wf_ras] <--> APB4, irq_o, scrub and debug ops, failed-agent mask

Request ingress (``wf_req_ingress``)
   One FIFO per request class (READ: GETS, GETX, UPG; WB: PUTX), each as deep as its credits.
   One head is admitted per cycle. The hazard CAM holds one slot per tracker and completion-wait
   entry, plus the wait queue. A request to a free line takes a general tracker and goes to the
   pipeline. A request to a held line waits, and requests to one line leave in arrival order.
   When the last holder of a line releases it, the oldest waiter for that line takes the line
   with its set and way in the same cycle. A general tracker passes itself to that waiter.
   Otherwise the waiter takes a free general tracker, else the hand-off tracker, else it keeps
   the line without a tracker and has priority for the next tracker that frees. A line posted for
   recovery is looked up on the WB class's CAM port in a cycle of its own, alternating with request
   cycles while a recovery tracker is free. A held line is dropped, and a free one takes a
   recovery tracker and enters the CAM as its holder.

Tracker table (``wf_tracker_table``)
   All trackers run in parallel. Each holds its request, set and way, phase, and flags for
   memory data, snoop completion, forwarded data and writeback data. General requests never take
   reserved entries. Back-invalidations use their own pool and spill into free general entries.
   A read tracker is freed when its completion has been sent, and its line moves to a
   completion-wait entry that keeps it blocked until COMP_ACK. Round-robin arbiters pick one
   RSP-out message, one DAT-out job, one read retry, one writeback reservation and one replay
   per cycle.

Snoop-filter pipeline (``wf_sf_pipeline``)
   Four banks, each with a tag RAM, a state RAM and a PLRU RAM. One op enters per cycle, in the
   priority order initialization sweep, replay, new request, scrub or debug read. The stages are:

   .. list-table::
      :header-rows: 1

      * - Stage
        - Work
      * - E
        - pick the op, check the bank is not being written, read the three RAMs of the set
      * - D
        - SECDED syndrome of every way, raw tag compare of ways with a zero syndrome, held-way
          query to the hazard CAM
      * - C
        - correction and compare of ways with a non-zero syndrome, same-set bypass, protocol
          table, victim choice, sharer update, commit; result registered
      * - W
        - ECC encode and whole-row write

   An op is not issued to a bank in a cycle when an older op writes it. Ops that read a set
   before an older op to the same set has written it take that op's row from the W stage, or
   from the row written the cycle before, at C (``wf_sf_bypass``).

Sharer encoding (``wf_sharer_codec``)
   The small build keeps an exact 16-bit vector. The large build keeps four exact pointers and
   converts them to a coarse vector (one bit per four agents) on a fifth sharer. The codec adds
   and removes sharers, tells whether an agent is listed exactly, and expands either form into a
   destination mask without the requester, without the owner when the owner gets a forward, and
   without failed agents.

Snoop dispatch and response collection (``wf_snoop_unit``)
   It builds FWD_S, FWD_X, INV, BINV and QUERY flits with their multicast masks and sends one per
   cycle against SNP credits. The first snoop of a transaction goes straight from the committed
   result when no older flit waits. Each tracker has a pending-agent vector cleared from both
   RSP-in lanes and a timeout counter with one programmable bound.

Memory and data path (``wf_mem_path``)
   A read-buffer slot per tracker takes the two R beats of its read, and DAT-out jobs send them
   to the requester against DAT-out credits. The writeback buffer is reserved before WB_GO or a
   back-invalidation of an owner, so DAT in never waits for space. An entry joins the write queue
   in the cycle its data becomes complete, and a poisoned fill and a DAT-in completion can join in
   the same cycle. Rewrites after a write error go ahead of the queue, but a queue head already
   presented to the write engine is taken first. An entry keeps its line until a write of it is
   answered OKAY, and until then reads of the line and younger writes of it are held.

RAS unit (``wf_ras``)
   APB4 register file, error capture and counters, interrupt, failed-agent mask, scrubber, debug
   window, error injection, and the queue of lines posted for recovery, which feeds the recovery
   trackers through the request ingress and its hazard CAM.

Latency path
------------

The unloaded latency from a REQ flit at the port to ARVALID on a filter miss, or to the SNP flit
on a hit, is six cycles:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Work
   * - 0
     - REQ flit written into its class FIFO
   * - 1
     - CAM compare, tracker allocation, op register
   * - 2
     - pipeline entrance and RAM read
   * - 3
     - ECC decode and tag compare
   * - 4
     - commit, result register
   * - 5
     - direct issue into the AR or SNP output register
   * - 6
     - ARVALID or SNP valid at the port

Filter RAMs
-----------

Every RAM sits behind ``wf_ram_1p`` or ``wf_ram_1r1w``, which tile it onto the ASAP7 fakeram7 and
fakeregfile macros. Each row is written whole, because the macros have no write mask. A one-port
RAM reads zero in the cycle after a cycle in which it was not read, so the D stage takes the OR of
the four banks.

.. list-table::
   :header-rows: 1

   * - RAM (per bank)
     - Row contents
     - Large build
     - Small build
   * - Tag
     - per way {valid, lost, tag} with SECDED, plus the set parity word with SECDED
     - 512 x 594, six 256x256 macros
     - 256 x 323, two 256x256 macros
   * - State
     - per way {state, owner, sharer field} with SECDED
     - 512 x 704, six 256x256 macros
     - 256 x 224, one 256x256 macro
   * - PLRU
     - tree bits
     - 512 x 15, two 256x32 macros
     - 256 x 7, one 256x32 macro
   * - Read buffer
     - two 256-bit beats per tracker
     - 128 x 256, four 128x64 register files
     - 64 x 256, four 64x64 register files
   * - Writeback buffer
     - two 256-bit beats per line
     - 32 x 256, six 32x46 register files
     - 16 x 256, six 32x46 register files
   * - Rebuilt holders
     - holder set of a recovery, per tracker
     - 64 x 64, one 64x64 register file
     - 32 x 16, one 32x46 register file

The parity word of a set is the XOR of the tag word (valid, lost and tag) of every way, with a
4-bit saturating lost-line count beside it. It lets the pipeline rebuild one way's tag after an
uncorrectable error in that tag word, and the count keeps a set in broadcast mode for the lines
whose tags were lost with the parity word or whose LOST way was reused.

Budgets
-------

The throughput figures assume a fabric of 6 cycles each way, agents that answer a snoop in 4
cycles and send COMP_ACK in 1, and an 80-cycle memory.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - How the design reaches it
   * - Unloaded latency
     - 6 cycles
     - the path above
   * - Random reads to distinct lines, large build, filter full
     - 0.45 lines per cycle
     - about 99 cycles of read-tracker lifetime needs 45 of 53 general trackers; back-invalidation
       lifetime of about 20 cycles needs 9 trackers (8 reserved plus spill); completion wait of
       about 14 cycles needs 7 of 16 entries; AXI R and DAT out at 0.9 beats per cycle of 1;
       RSP in at 0.9 per cycle of 2 lanes; pipeline at 0.45 ops per cycle over four banks
   * - One injected double-bit error per 1,000 requests
     - 90% of clean throughput
     - a tag-word error is rebuilt from the parity word at no cost; a state-word error costs one
       QUERY broadcast and one replay
   * - Clock
     - 425 MHz, ASAP7 slow corner
     - one CAM, or one SECDED syndrome plus compare, per stage; encode and RAM write after
       commit; no 64-way arbiter on the issue path
