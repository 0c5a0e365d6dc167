Wedgefield-HN interface specification
=====================================

This note specifies what is seen at the ports of ``wf_home_node``, in enough detail to verify the
block without its RTL. Widths that differ between builds are given as large / small.

Clock and reset
---------------

The slice has one clock, ``clk_i`` (425 MHz target), and one active-low asynchronous reset,
``rst_ni``. Deassertion is synchronized inside the block, so the logic leaves reset at the second
rising edge of ``clk_i`` after ``rst_ni`` rises. The cycle that starts at that edge is the first
cycle out of reset, and its inputs are sampled at the third rising edge. APB and AXI run on the
same clock and reset.

A reset of the slice forgets every tracker, every waiting request and every filter entry. The
system must therefore reset or flush the caching agents with it, and the DRAM controller's AXI
port must be reset together with the slice (or its traffic drained before ``rst_ni`` falls). Read
data still queued in the controller for an ARID of the old epoch would otherwise complete a new
request of the same tracker, and a write burst cut after its first W beat would take its second
beat from the next write. A line whose writes keep failing is written again after every error
response, so that traffic does not drain, and the controller must then be reset with the slice.
Memory keeps that line's old data, unpoisoned, across the reset.

Every epoch is 0 after reset, and the home matches a COMP_ACK, snoop answer or DAT-in beat only by
its htag and source. Every fabric path of the slice (REQ, SNP, RSP in, RSP out, DAT in and DAT out)
must therefore be reset together with the slice, or drained before ``rst_ni`` is released, and the
fabric then returns its full SNP and DAT-out credit counts as after power-up. An old snoop delivered
after the sweep would otherwise be answered with an htag that a new allocation of its index
accepts, an old flit on RSP in or DAT in could be taken by a new wait of the same index, and a
writeback beat would then be written as another line's data. A fabric that is drained rather than
reset must also drop every REQ and DAT-in credit it holds before ``rst_ni`` is released, because
the home returns all of them again after the sweep.

While ``rst_ni`` is low, and during the initialization sweep after it, the slice:

* drives no valid on SNP, RSP out, DAT out, AR, AW and W,
* returns no REQ or DAT-in credits,
* keeps ``m_axi_rready_o`` and ``m_axi_bready_o`` low,
* ignores RSP in, DAT in and REQ (the fabric holds no credits, so it sends none),
* holds ``apb_pready_o`` low, so an APB access started in reset waits until the logic is out of
  reset; registers are usable during the sweep.

The reset reaches every register asynchronously, so in silicon the outputs fall as soon as
``rst_ni`` falls. A two-state simulator that starts the synchronizer at 0 sees no falling edge and
shows the outputs low only from the first rising clock edge.

The sweep writes every row of every filter bank invalid with good ECC. It takes 512 cycles in the
large build and 256 in the small one, and starts when the synchronized reset is released. When it
ends, the slice returns its REQ credits (per class) and DAT-in credits, one credit per channel and
class per cycle, until every credit is returned. Counting the first cycle out of reset as cycle 0,
the first REQ credit of each class is returned in cycle 512 / 256 and the first DAT-in credit in
cycle 514 / 258. The fabric may send a request in the cycle after it has received a credit.

The fabric returns its SNP and DAT-out credits to the home in the first cycle out of reset or
later, and the home accepts them during the sweep. A credit returned earlier, while ``rst_ni`` is
low or before the second rising edge after it rises, is not counted, because only the synchronized
reset releases the credit counters. The fabric must hold such a credit back. A credit returned that
early fires a simulation assertion of the slice that reset does not disable, and no register
records it.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk_i``
     - in
     - 1
     - clock
   * - ``rst_ni``
     - in
     - 1
     - asynchronous reset, active low
   * - ``slice_id_i``
     - in
     - 5
     - slice strap, compared with PA[10:6] of every request; must be stable
   * - ``req_valid_i``, ``req_i``
     - in
     - 1, 59 / 57
     - REQ flit
   * - ``req_crd_rtn_o``
     - out
     - 2
     - REQ credit return, bit 0 READ class, bit 1 WB class, one credit per cycle per bit
   * - ``snp_valid_o``, ``snp_o``
     - out
     - 1, 132 / 81
     - SNP flit
   * - ``snp_crd_i``
     - in
     - 1
     - SNP credit return from the fabric, one credit per cycle, from the first cycle out of reset
   * - ``rsp_in_valid_i``, ``rsp_in_i``
     - in
     - 2, 2 x 19 / 2 x 16
     - two RSP-in lanes, always sinkable
   * - ``rsp_out_valid_o``, ``rsp_out_o``
     - out
     - 1, 28 / 25
     - RSP-out flit, always sinkable by the fabric
   * - ``dat_in_valid_i``, ``dat_in_i``
     - in
     - 1, 274 / 271
     - DAT-in beat
   * - ``dat_in_crd_rtn_o``
     - out
     - 1
     - DAT-in credit return, one beat per cycle
   * - ``dat_out_valid_o``, ``dat_out_o``
     - out
     - 1, 284 / 281
     - DAT-out beat
   * - ``dat_out_crd_i``
     - in
     - 1
     - DAT-out credit return from the fabric, one beat per cycle, from the first cycle out of reset
   * - ``m_axi_*``
     - 
     - 
     - AXI4 master, see Memory interface
   * - ``apb_*``
     - 
     - 
     - APB4 slave, see Registers
   * - ``irq_o``
     - out
     - 1
     - level interrupt, any enabled error status bit

Flits
-----

Every flit is a packed structure, listed from its most significant field. Field widths: agent 6 /
4 bits, transaction id 8 bits, home index 7 / 6 bits, epoch 2 bits, line address 42 bits (PA[47:6]).

.. list-table:: Flit layouts, large build
   :header-rows: 1

   * - Flit
     - Bits
     - Fields
   * - REQ
     - 59
     - op[58:56] src[55:50] txn[49:42] addr[41:0]
   * - SNP
     - 132
     - op[131:129] dest[128:65] req_agent[64:59] req_txn[58:51] htag.idx[50:44] htag.epoch[43:42] addr[41:0]
   * - RSP in (per lane)
     - 19
     - op[18:15] src[14:9] htag.idx[8:2] htag.epoch[1:0]
   * - RSP out
     - 28
     - op[27:25] dest[24:19] txn[18:11] htag.idx[10:4] htag.epoch[3:2] grant[1:0]
   * - DAT in
     - 274
     - src[273:268] htag.idx[267:261] htag.epoch[260:259] beat[258] poison[257] data_valid[256] data[255:0]
   * - DAT out
     - 284
     - dest[283:278] txn[277:270] htag.idx[269:263] htag.epoch[262:261] beat[260] grant[259:258] poison[257] error[256] data[255:0]

.. list-table:: Flit layouts, small build
   :header-rows: 1

   * - Flit
     - Bits
     - Fields
   * - REQ
     - 57
     - op[56:54] src[53:50] txn[49:42] addr[41:0]
   * - SNP
     - 81
     - op[80:78] dest[77:62] req_agent[61:58] req_txn[57:50] htag.idx[49:44] htag.epoch[43:42] addr[41:0]
   * - RSP in (per lane)
     - 16
     - op[15:12] src[11:8] htag.idx[7:2] htag.epoch[1:0]
   * - RSP out
     - 25
     - op[24:22] dest[21:18] txn[17:10] htag.idx[9:4] htag.epoch[3:2] grant[1:0]
   * - DAT in
     - 271
     - src[270:267] htag.idx[266:261] htag.epoch[260:259] beat[258] poison[257] data_valid[256] data[255:0]
   * - DAT out
     - 281
     - dest[280:277] txn[276:269] htag.idx[268:263] htag.epoch[262:261] beat[260] grant[259:258] poison[257] error[256] data[255:0]

.. list-table:: Opcodes
   :header-rows: 1

   * - Channel
     - Encoding
   * - REQ op
     - 0 GETS, 1 GETX, 2 UPG, 3 PUTX, 4 to 7 reserved
   * - SNP op
     - 0 FWD_S, 1 FWD_X, 2 INV, 3 BINV, 4 QUERY
   * - RSP-in op
     - 0 ACK, 1 FWDED, 2 NODATA, 3 BINV_DATA, 4 QRY_I, 5 QRY_S, 6 QRY_E, 7 QRY_O, 8 QRY_M, 9 COMP_ACK
   * - RSP-out op
     - 0 COMP, 1 COMP_UPG, 2 WB_GO, 3 WB_STALE, 4 WB_ERR
   * - grant
     - 0 I, 1 S, 2 E, 3 M

The home tag (``htag``) names a tracker (index 0 to 63 / 31) or a completion-wait entry (64 to 79 /
32 to 39) with a two-bit epoch. The epoch advances each time the entry is allocated, and again each
time the home stops waiting on the entry without an answer:

* a wait for COMP_ACK, or for writeback data after WB_GO or BINV_DATA, expires,
* a PUTX admitted before its agent failed, whose WB_GO is refused with WB_ERR, writes its line
  poisoned (the WB_ERR carries the epoch from before this advance),
* a BINV whose owner timed out or had already failed writes its line poisoned,
* a recovery that found no owner while an agent is failed writes its line poisoned.

The home puts the htag on every SNP, COMP, COMP_UPG, WB_GO and DAT out, and agents return it
unchanged on every response, COMP_ACK and DAT-in beat. The SNP ``dest`` field has
one bit per agent, and the fabric delivers a copy of the flit to every agent whose bit is set.
``req_agent`` and ``req_txn`` name the requester that a forwarded owner sends its data to. Both
beats of a DAT carry the same htag, with ``beat`` 0 and then 1. Beats of different DATs may
interleave on DAT in. The first beat holds bytes 0 to 31 of the line.

Credits and flow control
------------------------

.. list-table::
   :header-rows: 1

   * - Channel
     - Flow control
     - Credits
   * - REQ, READ class (GETS, GETX, UPG, reserved opcodes)
     - credits returned by the home
     - 16
   * - REQ, WB class (PUTX)
     - credits returned by the home
     - 8
   * - SNP
     - credits returned by the fabric, one per flit (one flit may have many destinations)
     - fabric's choice, at most 255
   * - RSP in
     - none, two lanes, always sunk
     - 
   * - RSP out
     - none, one per cycle, the fabric must always sink it
     - 
   * - DAT in
     - credits returned by the home, one per beat
     - 8
   * - DAT out
     - credits returned by the fabric, one per beat
     - fabric's choice, at most 255

A credit is returned when the entry that it covers is freed. DAT-in credits are returned for every
beat received, including a beat that is dropped because its htag is unknown or stale. The home never
sends an SNP flit or a DAT-out beat without holding a credit, and the fabric never sends a REQ flit
or DAT-in beat without one. To reach the throughput target the fabric should grant at least 12
DAT-out credits, which covers a 12-cycle round trip at 0.9 beats per cycle.

Agent obligations
-----------------

Agents hold each line in M, O, E, S or I and keep at most one request outstanding per line, PUTX
included. While a request to a line is outstanding, the agent neither drops nor stores to that line
silently. E may become M silently. S and E lines may be dropped silently. M and O lines leave
only by PUTX (or a snoop), and E lines may also be written back by PUTX.

Agents answer every snoop at once from their stable state, even with a request of their own to
that line outstanding:

.. list-table::
   :header-rows: 1

   * - Snoop
     - M
     - O
     - E
     - S
     - I
   * - FWD_S
     - data to requester, to O, FWDED
     - data to requester, stays O, FWDED
     - data to requester, to S, FWDED
     - NODATA
     - NODATA
   * - FWD_X
     - data to requester, to I, FWDED
     - data to requester, to I, FWDED
     - data to requester, to I, FWDED
     - to I, NODATA
     - NODATA
   * - INV
     - not sent
     - to I, ACK (UPG from an exact sharer)
     - not sent
     - to I, ACK
     - ACK
   * - BINV
     - two DAT-in beats (data_valid 1), to I, BINV_DATA
     - as M
     - to I, ACK
     - to I, ACK
     - ACK
   * - QUERY
     - QRY_M, no change
     - QRY_O
     - QRY_E
     - QRY_S
     - QRY_I

An INV reaches an O owner only when an exact sharer upgrades. The sharer holds the same data and
becomes M, so the owner drops its copy without writing it back. BINV and QUERY flits carry zero in
``req_agent`` and ``req_txn``.

Forwarded data goes straight to the requester named in the snoop, with grant S for FWD_S and M
for FWD_X. An agent whose copy was taken by FWD_X, INV or BINV is in I and answers QUERY with QRY_I,
even while its PUTX is outstanding. An owner with a PUTX outstanding that still holds its line
answers from that state (M or O) and keeps the line until its PUTX completes.

Completion at the requester:

* DAT from the home, both beats: the agent installs the grant and sends COMP_ACK with the htag of
  the DAT beats. A DAT with ``error`` set carries grant I, is poisoned, and needs no COMP_ACK.
* COMP with grant S or M: the agent waits for the forwarded data as well (they may arrive in
  either order), installs the grant and sends COMP_ACK with the COMP's htag.
* COMP_UPG: the agent, still holding S or O, becomes M and sends COMP_ACK.
* WB_GO: the agent sends its line as two DAT-in beats with the htag of WB_GO and goes to I. It
  sets ``data_valid`` to 0 when the line is clean (E, or S after an E line was downgraded by
  FWD_S), and then memory is not written. No COMP_ACK.
* WB_STALE: the agent's copy was taken or downgraded while its PUTX waited. It drops whatever
  copy it still holds (only a clean S copy is possible, unless the agent has failed) and sends
  nothing.
* WB_ERR: the request was misrouted or refused; the agent keeps its line.

WB_GO, WB_STALE and WB_ERR carry grant I and name the tracker in their htag.

An agent that receives an INV, FWD_X or BINV while its UPG is outstanding goes to I, answers, and
later receives the UPG's completion as for a GETX (DAT or COMP with grant M).

Forwarded data can reach a requester after the home has completed its request without it, when the
owner was declared failed and the home sent memory data marked poisoned. A requester that receives
a DAT from the home with ``poison`` set therefore drops any forwarded data that comes later with
that transaction id. It does not use that id again for a GETS, GETX or UPG until the slice is reset
or the late data has come, because the late data would otherwise complete the new request. A DAT
poisoned for another reason holds the id back in the same way, because the requester cannot tell
the cases apart. The
home cannot filter such data, which goes from agent to agent, and the requester cannot match it by
htag, because a COMP may carry a completion-wait entry's htag rather than the snoop's.

Protocol
--------

The filter entry of a line is S (sharers, memory clean), EM (one owner in E or M), O (owner plus
sharers, memory stale) or UNKNOWN (tag known, holders lost). An owner id is exact and never also
in the sharer field. A sharer set may be a superset of the real holders, and a listed owner may
have dropped or downgraded its E line. The entry is written with its final state when the request
looks it up, and the line stays blocked until the requester's COMP_ACK.

.. list-table::
   :header-rows: 1

   * - Request from R
     - Filter entry
     - Snoops
     - Data
     - Completion to R
     - Entry written
   * - GETS
     - none
     - none
     - memory
     - DAT, grant E
     - EM, owner R
   * - GETS
     - S
     - none
     - memory
     - DAT, grant S
     - S plus R
   * - GETS
     - EM or O, owner R
     - none
     - memory
     - DAT, E if no sharers, else S
     - EM owner R, or S with the sharers plus R
   * - GETS
     - EM or O, owner X
     - FWD_S to X
     - X, memory on NODATA
     - COMP S, or DAT S on NODATA
     - O, owner X, sharers plus R
   * - GETX
     - none
     - none
     - memory
     - DAT, grant M
     - EM, owner R
   * - GETX
     - S, or EM or O with owner R
     - INV to sharers except R
     - memory
     - DAT M once every ack is in
     - EM, owner R
   * - GETX
     - EM or O, owner X
     - FWD_X to X, INV to sharers except R and X
     - X, memory on NODATA
     - COMP M once every response is in, or DAT M on NODATA
     - EM, owner R
   * - UPG
     - R is owner, or an exactly listed sharer
     - INV to every other holder
     - none
     - COMP_UPG once every ack is in
     - EM, owner R
   * - UPG
     - R not listed exactly
     - as GETX
     - 
     - 
     - 
   * - PUTX
     - owner R
     - none
     - DAT in after WB_GO
     - WB_GO
     - EM becomes invalid, O becomes S
   * - PUTX
     - owner not R, or no entry
     - none
     - none
     - WB_STALE
     - unchanged

Memory is valid whenever a forward is answered NODATA, because a dirty owner writes back before it
drops a line, and for the same reason a requester still listed as owner held the line clean. In
the large build, a coarse sharer bit never counts as an exact listing, and an INV mask expanded
from the coarse vector leaves out the requester, the forwarded owner and failed agents.

A read completes with DAT only when its memory data is in and every ack of its INV snoops is in,
or with COMP once the owner answered FWDED and every other response is in. The home sends the
completion with a completion-wait entry's htag when one is free, and otherwise with the tracker's
own htag. A request whose filter set has no free or evictable way waits and is replayed, and the
order of requests to different lines is free.

Allocation evicts a victim when the set has no invalid way. Victims are chosen by tree-PLRU over
ways whose line is not in flight and that are not LOST or UNKNOWN. The victim leaves the filter in
the same write and is snooped with BINV to its owner and sharers, so every agent holding it drops
it. A dirty owner returns its data on DAT in and the home writes it to memory.

Meeting points
--------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - Two requests to one line
     - served one after the other; the second sees the filter entry written by the first and is
       served only after the first's COMP_ACK (or, for PUTX, after its data is in the writeback
       buffer). Requests of one class are served in arrival order. A PUTX may pass an earlier
       read of another agent to the same line when the READ class is stalled, so the order
       between the classes is free
   * - Two GETX to a Modified line
     - the first is forwarded from the owner; the second is then forwarded from the first
       requester
   * - UPG from R and GETX from X, R a sharer
     - whichever arrives first is served first; if GETX wins, R is invalidated and its UPG is
       then served as a GETX (R no longer listed exactly)
   * - PUTX from owner R crossing FWD_S
     - R forwards and stays owner; its PUTX is then accepted (WB_GO, entry O becomes S)
   * - PUTX from owner R crossing FWD_X
     - R forwards and goes to I; its PUTX then gets WB_STALE
   * - PUTX from owner R crossing BINV of its line
     - R sends its data to the home on BINV and goes to I; its PUTX then gets WB_STALE
   * - Requests to different lines of one set
     - served in any order; a request that finds every way busy or damaged waits until a line
       of its set retires
   * - A request to a line that another request picks as its victim
     - the request waits until the back-invalidation of that line completes, then misses and
       allocates afresh; requests behind it stay behind it
   * - A read to a line whose writeback is in the buffer
     - the read is issued to memory only after every write of the line in the buffer, rewrites
       included, is answered OKAY
   * - Two writebacks of one line
     - written to memory in the order their data arrived, the second only after the first is
       answered OKAY
   * - Full wait queue, full class FIFO
     - the class stalls and returns no credits; the other class goes on
   * - No completion-wait entry free
     - the tracker itself waits for COMP_ACK; nothing is seen at the ports except the htag
   * - Back-invalidation trackers all busy
     - the allocating request waits for one to free

Memory interface
----------------

The AXI4 master has 256-bit data and reads and writes whole lines as INCR bursts of two beats
(ARLEN and AWLEN 1, ARSIZE and AWSIZE 5). ARID is the tracker index (6 / 5 bits). Every write uses
AWID 0, and WSTRB is all ones. The address is the full PA of the line with bits [5:0] zero.

First writes are issued in the order their data became complete. The data of a poisoned write
that the home makes itself (after a timeout, or for a line of a failed owner) is complete when the
home decides to write it, and when that is the cycle in which DAT-in data completes, the poisoned
write goes first. A first write held behind an older write of its line holds every later first
write. Rewrites go in the order of their B responses. The order of a rewrite and the first writes
of other lines is free.

* RUSER (1 bit per beat) marks poisoned read data. An RRESP other than OKAY also poisons the line.
  Either makes both DAT-out beats to the requester poisoned, and an RRESP error is logged.
* WUSER (1 bit per beat) marks poisoned write data. Poison received on DAT in is written with
  WUSER set.
* A BRESP other than OKAY is logged, and the line is written again with WUSER poison. The
  rewrite is repeated after every such response until a write of the line is answered OKAY, and
  until then the line keeps its writeback-buffer entry and no later write or read of it is
  issued. Memory must therefore answer OKAY to a write of any line after a bounded number of
  error responses. A line whose writes always fail holds its entry, and every request to it, for
  good.
* RID and BID must name an issued read or be 0 for writes, and read data of different IDs may
  interleave.
* ``m_axi_rready_o`` and ``m_axi_bready_o`` rise in cycle 513 / 257, counted as in Clock and
  reset, and stay high until the next reset.

Errors, timeouts and recovery
-----------------------------

.. list-table:: Error completions
   :header-rows: 1

   * - Cause
     - Completion
   * - Read-class request with wrong slice bits or a reserved opcode
     - DAT with error, poison and grant I; no COMP_ACK; the filter is not touched
   * - PUTX with wrong slice bits, or from an agent failed when it is admitted
     - WB_ERR; the agent keeps its line; the filter is not touched
   * - PUTX whose requester is not the owner
     - WB_STALE
   * - Memory read error, or poison from memory
     - DAT with poison and the protocol's grant

Snoop timeout. Every snoop has one programmable bound (register ``SNP_TIMEOUT``, in cycles). An
agent that has not answered when the bound expires is declared failed. It is set in the failed-agent
mask, the event is logged, and it is left out of every later snoop mask. A snoop timeout declares
failed and logs only the agents not yet in the failed-agent mask. A tracker whose outstanding
answers all belong to agents failed by another timeout times out at its own bound without a log. The
mask is cleared only by a reset of the slice, because an agent that rejoined with an empty cache
would let a later forward or recovery read stale memory for a line it held dirty. A requester
waiting on a forward to a failed owner gets memory data marked poisoned. When a BINV to an owner
times out, a QUERY times out with no QRY_M, QRY_O or QRY_E answer, or the data after WB_GO never
comes within the bound, the home writes the line to memory marked poisoned, so every later read
returns poison. The COMP_ACK that closes a completion is bounded in the same way: an agent that does
not acknowledge is declared failed, and the tracker or completion-wait entry that waited is released
with its epoch advanced. The agent stays listed as the owner of any line it was granted, so the
failed-owner rules below cover that line.

Failed agents. A request from a failed agent is refused, because the agent is no longer covered by
the snoops of other requests. A read-class request (GETS, GETX, UPG) gets the error completion of a
misrouted read (DAT with error, poison and grant I), and a PUTX gets WB_ERR as for wrong slice bits.
Both are logged as REQ errors with the failed-requester bit of the syndrome set. The mask is checked
when ingress admits the request from its class FIFO. A refused PUTX leaves the filter untouched and
no WB_GO or writeback wait follows, so the line keeps its entry, and where the failed agent is the
listed owner the failed-owner rules below apply (a later reader gets memory data marked poisoned, a
victim is written poisoned).

A PUTX admitted before its agent failed, for example one that waited behind another request to its
line, is looked up normally. If its agent is in the failed-agent mask when its WB_GO would be sent,
it gets WB_ERR instead and no writeback wait starts. The lookup has already taken the line from the
agent, so the line is written to memory marked poisoned, and the refusal is logged as a REQ error
with the failed-requester bit and the line's address.

Such a PUTX can also find at lookup that its agent is no longer the owner, and then gets WB_STALE
although the agent may still hold the line in M or O. Nothing is logged. This happens when a
request looked up after the failure skipped the forward to the agent and took memory data marked
poisoned, or when a recovery left the agent out and wrote the line poisoned. The copy that the
agent keeps is harmless, because a failed agent is sent no snoop and its requests are refused, so
the copy never reaches memory or another agent, and the line was already handed on marked
poisoned.

Failed owners. An agent already failed when a request is looked up counts as timed out wherever it
is the owner, and is sent no snoop:

* a forward to a failed owner is not sent; the requester gets memory data marked poisoned, with the
  grant of the protocol table;
* a victim whose owner has failed is written to memory marked poisoned once the BINV answers of its
  other holders are in;
* a recovery in which no agent answers QRY_M, QRY_O or QRY_E while any agent is failed writes the
  line to memory marked poisoned, before the request that recovered it reads memory or, for a
  recovery tracker, before the tracker retires. This holds also when the QUERY timed out: a QUERY
  timeout writes the line poisoned only when no answer was QRY_M, QRY_O or QRY_E, because a clean E
  copy equals memory and a dirty owner keeps its data for the replay.

An agent that has failed when its snoop leaves is left out of the flit, and a snoop left with no
destination is not sent. A forward target or BINV owner left out in this way counts as timed out
without an answer, also when it failed only after the lookup. The snoop then times out as soon as
every other answer is in or has timed out, and a BINV writes its line to memory marked poisoned.

Dropped responses. A snoop answer is accepted only from an agent that a snoop of that tracker has
been sent to and that has not answered yet, with the current epoch and an opcode that fits the
snoop: FWDED or NODATA from a forward target, ACK for INV, ACK or BINV_DATA for BINV, QRY_* for
QUERY. The failed-agent mask is not part of the check, so a tracker still waiting for the answer of
an agent declared failed by another tracker's timeout takes it, and dirty BINV data that arrives
late is written normally. Any other snoop answer, and a second copy of one answer in the same cycle,
is dropped and logged as an RSP_DROP error.

A snoop's timeout is found when the timeout walk takes its tracker. This is the cycle in which its
timer reaches the bound or later, because the walk takes one expired tracker at a time and the next
only after the agents of the previous one are logged. An answer checked before that cycle is taken
as usual, and when it was the last one outstanding no timeout follows. An answer checked in that
cycle is taken too, and its agent is still declared failed and logged. From the next cycle on the
tracker no longer waits for any agent of that snoop, so a later answer is dropped and logged as
RSP_DROP.

A COMP_ACK is accepted when exactly these four checks pass:

* its htag index names a tracker or completion-wait entry,
* its htag epoch is the current epoch of that index,
* its source is the agent that the completion was sent to,
* the index waits for a COMP_ACK.

Any other COMP_ACK is dropped, logged as an RSP_DROP error and changes nothing at the home. This
covers a second COMP_ACK of one completion, also in the same cycle, and one sent after a DAT with
error, WB_GO, WB_STALE or WB_ERR, because none of these start a wait. The failed-agent mask is not
checked here either.

COMP_ACK waits. A tracker or completion-wait entry waits for a COMP_ACK after a DAT without error, a
COMP or a COMP_UPG. The wait and its timer start when the COMP or COMP_UPG flit, or the second DAT
beat, has left the home, so DAT-out credits that the fabric holds back never count against the
requester. If the requester is in the failed-agent mask when the completion is sent, no wait starts.
The mask is checked in the cycle before a COMP or COMP_UPG is driven on RSP out, and in the cycle
the second beat of a DAT is driven on DAT out. The tracker or completion-wait entry is then released
at once with its line, with no timeout and no log, and its epoch does not advance, because the index
waits for nothing until its next allocation advances it. A
COMP_ACK that the agent still sends is dropped and logged as RSP_DROP. The wait ends when the first
COMP_ACK is accepted or when its timer expires, never both. A COMP_ACK is checked one cycle after it
arrives on RSP in. One checked before the expiry ends the wait, and the expiry is not served. From
the cycle of the expiry on, a COMP_ACK for that wait is dropped and logged, and the expiry is served
when the timeout service reaches it (one expired wait per cycle): the timeout is logged, the agent
is declared failed, the entry's epoch advances and the line is released.

Only the wait that expired is released. Other trackers and completion-wait entries that wait for a
COMP_ACK of the same agent keep their epochs and still accept its COMP_ACK, and each that gets none
expires on its own timer and logs its own timeout. A request of the agent that already had a tracker
when the agent failed is completed normally, but its DAT, COMP or COMP_UPG starts no wait. A
read-class request from an agent that has already failed gets the error DAT instead, which needs no
COMP_ACK. The error DAT of a misrouted or refused read carries the htag of the tracker allocated for
the request, with the epoch that the allocation gave it. No wait follows it, so a COMP_ACK returned
for it is dropped.

DAT-in beats. The home reserves room for both beats in its writeback buffer before WB_GO, or a BINV
to a victim's owner, leaves, so the wait for the data never counts backpressure inside the home. A
DAT-in beat is accepted only while its tracker waits for writeback data, with the current epoch of
that tracker, and only from the agent that the tracker waits for. A PUTX tracker waits for its
requester from the cycle after its WB_GO was sent. A back-invalidation tracker waits for the
victim's owner from its allocation until the owner answers ACK or counts as timed out without an
answer. An owner that has failed when the tracker is allocated is sent no BINV, counts as timed out
at once and is waited for by nobody. One that fails after the allocation but before the BINV leaves
is left out of the flit, and its wait ends when the BINV times out. Either wait ends when both beats
are in or when it expires. Any other beat is dropped and logged as a DAT_DROP error.

A beat is checked one cycle after it arrives on DAT in, and its acceptance and the expiry of its
wait exclude each other, as for COMP_ACK. A beat checked before the expiry cycle is taken. A beat
checked in the expiry cycle or later is dropped and logged, and the expiry is served as above: the
timeout is logged, the agent is declared failed, the line is written to memory marked poisoned and
the epoch advances. When the first beat was taken before the expiry and the second is dropped, the
poisoned write discards the first. When both beats were taken, the wait ends and nothing expires. A
BINV owner that times out without an answer ends its wait in the same way: a beat checked in that
cycle or later is dropped, a first beat already taken is discarded with the poisoned write, and two
beats already taken are written and nothing is poisoned.

Late flits. A COMP_ACK or DAT-in beat held in the fabric past the expiry of its wait can match only
a wait at its own home index, of the agent that sent it. The expiry that left it late declared that
agent failed. An agent counts as failed for every rule from the cycle it shows in the failed-agent
mask, two cycles after its expiry is served, and an index released by an expired wait is not
allocated again, as a tracker or as a completion-wait entry, before that agent shows in the mask.
The same holds for the beats of a BINV owner that timed out: a snoop timeout sets all the agents it
declares failed in the mask at once, two cycles after it is found, although their timeout errors are
logged one per cycle. Every later wait at that index therefore belongs to an allocation (a tracker
or a completion-wait entry) made after the agent failed, and none of them starts a wait on a failed
agent. The late flit is dropped and logged whatever the epoch width and the fabric delay. A faulty
agent that sends a second COMP_ACK while it has not failed is not protected against, as it could
equally acknowledge a completion early.

Timeout counting. A snoop's timer starts when its last flit has left the home and runs while any
answer is outstanding, so an agent that has not answered within the bound is declared failed. With a
bound of B, the timer reaches it B cycles after the cycle in which the last SNP flit is on the port,
and a snoop answer is checked one cycle after it arrives on RSP in. The wait for writeback data
starts when WB_GO has left the home, or when the BINV_DATA answer has been taken and every other
answer to the BINV is in or has timed out. The waits for writeback data and for COMP_ACK count ticks
of P cycles, where P is the bound divided by 4 and rounded down, or 1 for a bound of 1 to 3. A wait
expires five ticks after it starts, between 4P + 1 and 5P cycles, which is between one and 1.25
times a bound that is a multiple of 4. A bound of 0 disables every timeout.

Filter errors. A single-bit error is corrected, written back corrected and counted. Each set has a
parity word beside its tag words. It holds the XOR of the tag word (valid, lost and tag) of every
way and a 4-bit lost-line count that saturates at 15. An uncorrectable error is handled by the word
it hits:

* State word of a way: the way becomes UNKNOWN and keeps its tag. A LOST way stays LOST.
* Tag word of one way: the word is rebuilt from the parity word and the other ways, so a LOST way
  stays LOST. If a second tag word of the set, or the parity word, is unreadable in the same read,
  no tag can be rebuilt and every way with an unreadable tag word becomes LOST (valid, no tag).
* Parity word: it is recomputed from the ways, and its count is set to 15, because the lines it
  stood for are no longer known. The count is never decremented from 15.

Broadcast mode. A set is in broadcast mode while it has a LOST way or a non-zero lost-line count.
Every line that misses in such a set may have holders that no entry lists, so the miss is
recovered. The number of such lines is the number of LOST ways plus the count.

Recovery. A request that hits an UNKNOWN way, or misses in a set in broadcast mode, keeps its line
and broadcasts QUERY for it to every agent that has not failed, the requester included. The
answers give the holder set and the owner (the agent that answered E, O or M). The rebuilt entry
is EM when the owner is the only holder, O when the owner answered QRY_O beside QRY_S answers, and
S when every holder answered QRY_S. The request is then replayed with that result:

* hit on an UNKNOWN way: the rebuilt entry is written into that way; with no holder the way is
  served as a miss that allocates into it;
* miss with holders found: the line goes into the lowest LOST way of the set, held or not, if there
  is one, which clears it; otherwise it allocates normally and the count goes down by one, unless
  it is 0 or 15;
* miss with no holder: the request allocates normally and the count is unchanged.

In the large build a rebuilt entry lists up to two sharers by exact pointers and uses the coarse
vector for three or more, because the answers arrive as a mask and only its lowest and highest
agents are picked out. A recovered request then follows the protocol table with the rebuilt entry. A
PUTX whose rebuilt entry names it as owner of an O line allocates like any other request, because
the sharers stay listed. There are two QUERY contexts in the large build and one in the small build.
A request that needs recovery while every context is busy waits, holding its line, until one frees.

Allocation takes an invalid way first, then a LOST way that no tracker, completion-wait entry or
waiter holds (the way is reused without a snoop, and the count goes up by one, saturating), then the
PLRU victim over the ways that are not held, LOST or UNKNOWN. A set therefore never stops allocating
because of lost tags.

Recovery trackers. The last trackers (62 and 63 in the large build, 31 in the small one) recover
lines that no request asks for. Their QUERY flits carry their own home index, and they send no
completion. A scrub op that finds an UNKNOWN way, and a request that finds no way to allocate only
because the other ways are UNKNOWN and held by nobody, post the line of one such way to a queue of
four lines in the RAS unit; a post of a line already queued is merged. A recovery tracker takes the
oldest line when one is free and the line is not held, looks it up, and recovers it if its way is
still UNKNOWN: the rebuilt entry is written into the way, or the way is invalidated if nobody holds
the line. A queued line that is held when its turn comes is dropped, because its holder's own lookup
recovers it or its holder's retirement wakes the request that posted it. A post that finds the queue
full is not kept. Every request waiting for a way in its set is woken whenever a line leaves the
queue (taken by a recovery tracker or dropped) and whenever a recovery tracker retires, replays and
posts again. A refused post is therefore always made again once the queue has room, without relying
on the scrubber, and the set frees a way once the recoveries queued ahead of its own have run. The
QUERY context of a recovery is freed as soon as every answer is in, and the tracker keeps the holder
set and owner for its replay, so a request waiting for a way never holds a context.

Registers
---------

.. include:: registers.rst
