Wedgefield private L2 interface specification
=============================================

The private L2 (``wf_l2``) is the cache of one core and one caching agent on the coherence fabric
of Wedgefield-HN. It holds 1 MB in 64-byte lines with MOESI state, serves LOAD and STORE from its
array while up to 16 misses are in flight, sends requests to the home slices, answers their snoops
and sends line data to the home or straight to another agent. The fabric, its flits and the home's
protocol are those of the Wedgefield-HN interface specification, and the L2 keeps the agent
obligations of that specification (section "Agent obligations") except where this note says
otherwise. This note specifies what is seen at the ports of ``wf_l2`` in enough detail to verify
the block without its RTL. Widths that differ between the two fabric builds are given as large /
small.

Clock and reset
---------------

The L2 has one clock, ``clk_i`` (425 MHz target), and one active-low asynchronous reset,
``rst_ni``. Deassertion is synchronized inside the block, so the logic leaves reset at the second
rising edge of ``clk_i`` after ``rst_ni`` rises. The cycle that starts at that edge is the first
cycle out of reset. APB runs on the same clock and reset.

The L2 is reset only together with its core, every home slice and the fabric, and a reset of the
L2 alone is not supported. A reset empties the cache, every MSHR and every writeback entry, while a
home that was not reset may still list the L2 as owner of a dirty line. A later forward would then
be answered NODATA and its requester would read stale memory. Completions and data still in the
fabric would also match the ids of new requests. A reset also drops every outstanding core request
without a response, which is why the core is reset with the L2. The same system reset is the only
way out of fail-stop.

While ``rst_ni`` is low, the L2:

* drives no valid on the core response, REQ, RSP out and DAT out,
* holds ``core_req_ready_o`` low, so no core request is taken,
* returns no SNP credit (``snp_crd_rtn_o`` low),
* ignores RSP in and DAT in (the fabric is in reset and sends nothing),
* holds ``apb_pready_o`` low, so an APB access started in reset waits until the logic is out of
  reset,
* drives ``irq_o`` low.

Tag initialization sweep. When the logic leaves reset, the L2 writes every row of its tag arrays
to "all ways invalid" with good ECC. The four banks are written in parallel, one row per cycle, so
the sweep takes 256 cycles. The data array is not initialized, because a line is read only after a
fill has written it. During the sweep the core port, REQ, RSP out, DAT out and the SNP credit return
stay as in reset, and:

* REQ and DAT-out credits are counted from the first cycle out of reset, during the sweep as well.
  A credit returned while ``rst_ni`` is low, or before the second rising edge after it rises, is
  lost, so the fabric must hold such credits back,
* an RSP-in flit or DAT-in beat that arrives during the sweep is dropped and logged as a protocol
  error,
* an SNP flit that arrives during the sweep is dropped and logged as a protocol error, and its
  credit is not returned.

None of these flits can arrive in a correct system, because the fabric and the homes are reset
with the L2 and the fabric holds no SNP credit yet.

When the sweep ends, ``core_req_ready_o`` rises, and ``snp_crd_rtn_o`` is high in each of the 8
cycles after that, once for every SNP credit. The first core request can be taken in the cycle in
which ``core_req_ready_o`` rises, and the first snoop can arrive in the cycle after the first
credit return. The number of cycles from the first cycle out of reset to the rise of
``core_req_ready_o`` is given with the measured results. The APB behaviour during the sweep is
given in "Wedgefield private L2 registers".

Every held or barred transaction-id pair, every error status and every counter is cleared by
reset.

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
   * - ``agent_id_i``
     - in
     - 6 / 4
     - agent id strap, sent as ``src`` on every flit; must be stable
   * - ``core_req_valid_i``, ``core_req_i``
     - in
     - 1, 337
     - core request
   * - ``core_req_ready_o``
     - out
     - 1
     - core request taken when high together with valid
   * - ``core_rsp_valid_o``, ``core_rsp_o``
     - out
     - 1, 262
     - core response, one per cycle, always sunk by the core
   * - ``req_valid_o``, ``req_o``
     - out
     - 1, 59 / 57
     - REQ flit
   * - ``req_crd_i``
     - in
     - 2
     - REQ credit return, bit 0 READ class, bit 1 WB class, one credit per cycle per bit
   * - ``snp_valid_i``, ``snp_i``
     - in
     - 1, 132 / 81
     - SNP flit, one per cycle
   * - ``snp_crd_rtn_o``
     - out
     - 1
     - SNP credit return, one credit per cycle
   * - ``rsp_out_valid_o``, ``rsp_out_o``
     - out
     - 1, 19 / 16
     - RSP-out flit (snoop answers and COMP_ACK), always sunk by the fabric
   * - ``rsp_out_slice_o``
     - out
     - 5
     - home slice of the RSP-out flit, valid with ``rsp_out_valid_o``
   * - ``rsp_in_valid_i``, ``rsp_in_i``
     - in
     - 1, 28 / 25
     - RSP-in flit (COMP, COMP_UPG, WB_GO, WB_STALE, WB_ERR), one per cycle, always sunk
   * - ``dat_out_valid_o``, ``dat_out_o``
     - out
     - 1, 323 / 319
     - DAT-out beat, home beat or forwarded beat
   * - ``dat_out_slice_o``
     - out
     - 5
     - home slice of a home beat on DAT out, valid with ``dat_out_valid_o`` when the kind is 0
   * - ``dat_out_crd_i``
     - in
     - 1
     - DAT-out credit return from the fabric, one beat per cycle
   * - ``dat_in_valid_i``, ``dat_in_i``
     - in
     - 1, 323 / 319
     - DAT-in beat, home beat or forwarded beat, one per cycle, always sunk
   * - ``apb_*``
     - 
     - 
     - APB4 slave, 12-bit address, 32-bit data, see Registers
   * - ``irq_o``
     - out
     - 1
     - level interrupt, any enabled error status bit

Flits
-----

REQ and SNP are the home's flits without change. RSP out of the L2 is the home's RSP-in flit, and
RSP in of the L2 is the home's RSP-out flit. DAT out and DAT in carry a kind bit above a body. A
home beat (kind 0) is the home's DAT-in flit on DAT out and the home's DAT-out flit on DAT in,
zero-extended in the body. A forwarded beat (kind 1) goes from an owner straight to a requester, and
the home never sees it. The fabric adds the kind bit and the zero bits to a home beat on its way to
the L2 and removes them on its way to the home.

Every flit is a packed structure, listed from its most significant field. Field widths: agent 6 /
4 bits, transaction id 8 bits, home index 7 / 6 bits, epoch 2 bits, line address 42 bits
(PA[47:6]), data 256 bits. Opcodes and grants are encoded as in the home's specification (section
"Flits").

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
     - op[131:129] dest[128:65] req_agent[64:59] req_txn[58:51] htag.idx[50:44] htag.epoch[43:42]
       addr[41:0]
   * - RSP out
     - 19
     - op[18:15] src[14:9] htag.idx[8:2] htag.epoch[1:0]
   * - RSP in
     - 28
     - op[27:25] dest[24:19] txn[18:11] htag.idx[10:4] htag.epoch[3:2] grant[1:0]
   * - DAT out, home beat
     - 323
     - kind[322]=0, zero[321:274] src[273:268] htag.idx[267:261] htag.epoch[260:259] beat[258]
       poison[257] data_valid[256] data[255:0]
   * - DAT in, home beat
     - 323
     - kind[322]=0, zero[321:284] dest[283:278] txn[277:270] htag.idx[269:263]
       htag.epoch[262:261] beat[260] grant[259:258] poison[257] error[256] data[255:0]
   * - DAT out or DAT in, forwarded beat
     - 323
     - kind[322]=1, src[321:316] dest[315:310] txn[309:302] addr[301:260] beat[259]
       grant[258:257] poison[256] data[255:0]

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
     - op[80:78] dest[77:62] req_agent[61:58] req_txn[57:50] htag.idx[49:44] htag.epoch[43:42]
       addr[41:0]
   * - RSP out
     - 16
     - op[15:12] src[11:8] htag.idx[7:2] htag.epoch[1:0]
   * - RSP in
     - 25
     - op[24:22] dest[21:18] txn[17:10] htag.idx[9:4] htag.epoch[3:2] grant[1:0]
   * - DAT out, home beat
     - 319
     - kind[318]=0, zero[317:271] src[270:267] htag.idx[266:261] htag.epoch[260:259] beat[258]
       poison[257] data_valid[256] data[255:0]
   * - DAT in, home beat
     - 319
     - kind[318]=0, zero[317:281] dest[280:277] txn[276:269] htag.idx[268:263]
       htag.epoch[262:261] beat[260] grant[259:258] poison[257] error[256] data[255:0]
   * - DAT out or DAT in, forwarded beat
     - 319
     - kind[318]=1, src[317:314] dest[313:310] txn[309:302] addr[301:260] beat[259]
       grant[258:257] poison[256] data[255:0]

The L2 drives ``src`` with ``agent_id_i`` on every REQ, RSP-out and DAT-out flit and drives the
zero bits of a home beat to 0. The L2 ignores the zero bits of a home beat on DAT in, and it does
not check ``dest`` on SNP, RSP in or DAT in, which the fabric has already used to deliver the flit.

A forwarded beat carries the sending agent (``src``), the requester named in the snoop (``dest``,
from ``req_agent``), the requester's transaction id (``txn``, from ``req_txn``), the line address,
the beat number, the grant (S for FWD_S, M for FWD_X), poison and data. It carries the line address
because the requester matches it by id and line, never by htag.

Home slice. RSP-out flits and home beats carry no slice number, as in the home's specification, so
the L2 names the home slice on two sideband outputs. The slice is PA[10:6] of a line, the bits that
every home compares with its slice strap:

* ``rsp_out_slice_o`` is the slice of the snooped line for a snoop answer, and of the MSHR's line
  for a COMP_ACK,
* ``dat_out_slice_o`` is the slice of the BINV's line for BINV data, and of the writeback's line
  for writeback data. It is meaningless for a forwarded beat, which the fabric routes by ``dest``.

The fabric routes RSP out and home beats to the slice given there and does not pass the sideband
on, so the home's flits are unchanged. REQ flits are routed by their address.

Both beats of a line carry the same header. Beat 0 holds bytes 0 to 31 of the line and beat 1 bytes
32 to 63. Within a beat, byte i is data[8i+7:8i]. The L2 sends beat 0 of a line before its beat 1,
and the beats of different lines may interleave on DAT out. On DAT in the L2 takes the two beats of
a line in either order.

Core port
---------

.. list-table:: Core request and response, both builds
   :header-rows: 1

   * - Record
     - Bits
     - Fields
   * - core request
     - 337
     - id[336:332] op[331] addr[330:288] data[287:32] strobe[31:0]
   * - core response
     - 262
     - id[261:257] error[256] data[255:0]

The core sends LOAD (op 0) and STORE (op 1) of one 32-byte half of a line. ``addr`` is PA[47:5], so
its bit 0 (PA[5]) picks the half, and half 0 is beat 0. A STORE writes byte i of the half from
data[8i+7:8i] where ``strobe[i]`` is set. A STORE with no strobe bit set is still performed, so it
obtains the line in M and writes no byte. A LOAD ignores ``data`` and ``strobe``.

The request is taken in a cycle in which ``core_req_valid_i`` and ``core_req_ready_o`` are both
high. The core must hold the request stable while valid is high and ready is low. The ``id`` names
the request until its response, and the core must not send a new request with an id that is still
outstanding, so at most 32 requests are outstanding. After the sweep ``core_req_ready_o`` is low
only while all 32 ids are outstanding, counting an id from the cycle its request is taken to the
cycle of its response. It stays high in fail-stop.

Every request gets exactly one response, with its id, on ``core_rsp_valid_o``. The core sinks it in
the cycle it is driven. A LOAD response carries the 32 bytes of the half in ``data``. A STORE
response carries no data, and ``data`` is then meaningless, as it is for any response with
``error`` set.

Ordering. Requests to one line (both halves of a 64-byte line) take effect and complete in the
order they were taken, so a LOAD after a STORE to the same bytes returns the stored bytes, and their
responses leave in that order. A request waits behind the youngest earlier request to its line
and is started only when that request has completed. The one exception is the fill of a miss,
which performs the requests waiting behind the missed request in order, each right after the one
ahead of it (section "Agent protocol", Fill). Requests to different lines complete in any order.

Completion. A LOAD completes when its data is read from the array or from the fill of its miss. A
STORE completes when it has been performed on the line held in M. It is then ordered in the
coherence order of the line, and every access of any agent that is ordered after it sees it. A STORE
to a line held in E makes the line M without a request to the home.

Error responses. A request completes with ``error`` set when:

* a LOAD or STORE performed on the array finds the line's poison bit set or an uncorrectable
  data word in its beat (section "Errors"),
* a LOAD or STORE performed by a fill finds its own beat poisoned in the fill,
* its miss, or the miss ahead of it whose fill reaches it, is completed by a DAT with ``error`` set,
* the L2 is in fail-stop and the request was neither decided as a hit nor performed by a fill
  before it.

A STORE on a poisoned line writes its bytes, and the line stays poisoned. A STORE on a beat with an
uncorrectable word writes its bytes into the other words of the beat and leaves every
uncorrectable word uncorrectable, so the bytes stored into such a word are lost.

Credits and flow control
------------------------

.. list-table::
   :header-rows: 1

   * - Channel
     - Flow control
     - Credits
   * - REQ, READ class (GETS, GETX, UPG)
     - credits returned by the fabric on ``req_crd_i[0]``
     - fabric's choice, at most 255
   * - REQ, WB class (PUTX)
     - credits returned by the fabric on ``req_crd_i[1]``
     - fabric's choice, at most 255
   * - SNP
     - credits returned by the L2 on ``snp_crd_rtn_o``, one per flit
     - 8
   * - RSP out
     - none, one per cycle, the fabric must always sink it
     - 
   * - RSP in
     - none, one per cycle, always sunk by the L2
     - 
   * - DAT out
     - credits returned by the fabric on ``dat_out_crd_i``, one per beat
     - fabric's choice, at most 255
   * - DAT in
     - none, one beat per cycle, always sunk by the L2
     - 

The L2 counts REQ and DAT-out credits from zero after reset and sends a flit or beat only while it
holds a credit of its kind. It can hold at most 255 credits of one kind, and a credit returned
beyond that is lost, so the fabric must not grant more. The miss throughput figure of "Wedgefield
private L2 microarchitecture" (section "Budgets") holds only when the fabric grants at least 2
READ-class credits.

The L2 returns its 8 SNP credits once after the sweep. Afterwards it returns one credit for every
SNP flit that leaves its snoop queue, answered or dropped, for every SNP flit with a reserved
opcode (5 to 7), which is dropped without an answer, and for every SNP flit taken in fail-stop. A
credit is returned in the cycle after its event at the earliest, one per cycle. The fabric never
sends an SNP flit without a credit. One that arrives while the queue is full is dropped and logged
as a protocol error, and its credit is not returned.

RSP in and DAT in need no credit, because every completion and data beat that can arrive belongs
to an MSHR or writeback entry whose room was reserved when its request was sent. A flit that
matches nothing is dropped and logged, and it never blocks the port. Every RSP-in flit and DAT-in
beat is checked in the cycle after it arrives.

A snoop waits for room in its bank's data queue, and that queue drains only as DAT-out credits come
back. The fabric must therefore return DAT-out credits within a bound, because the home declares an
agent failed when its answer is later than the snoop timeout.

Transaction ids
---------------

Every REQ carries an 8-bit transaction id that names the entry of the L2 that sent it, and the home
returns it on the completion (``txn`` of RSP in and of a home beat on DAT in) and in ``req_txn`` of
every forward it sends for the request.

.. list-table::
   :header-rows: 1

   * - Request
     - txn[7]
     - txn[6:3]
     - txn[2:0]
   * - GETS, GETX, UPG
     - 0
     - MSHR number, 0 to 15
     - generation of the MSHR
   * - PUTX
     - 1
     - 0000
     - writeback entry, 0 to 7

A miss takes the lowest-numbered free MSHR that it can use for its line. An MSHR is allocated with
the first generation after its current one, counting cyclically with the current one last, that is
neither held nor barred (section "Held transaction ids"). When every generation that is not barred
is held, it takes the first generation that is not barred, and the MSHR cannot then be used for
the line that this pair is held for. A completion or beat of an earlier allocation therefore does
not match the current one. The home answers every PUTX exactly once, so a writeback id carries no
generation.

Agent protocol
--------------

The L2 holds each line in M, O, E, S or I and keeps at most one request outstanding per line,
PUTX included. The choices that the home's specification leaves to the agent are made as follows.

Requests.

* A LOAD that misses sends GETS, and a STORE that misses sends GETX.
* A STORE to a line held in S or O sends UPG. A STORE to a line held in E makes it M silently.
* A UPG that a snoop converts (section "Snoop answers") before its REQ has left is sent as GETX.
* A miss to a line whose PUTX is outstanding waits until the PUTX has been answered by WB_GO or
  WB_STALE, and then sends its request.
* A request to a line with a GETS, GETX or UPG outstanding sends no request of its own. It waits
  behind the youngest earlier request to its line, as given under Core port.
* A miss is sent only when a free MSHR that it can use for its line, a way of the set that no MSHR
  has reserved, and, for an M or O victim, a free writeback entry are all available. Otherwise the
  request waits inside the L2 until one frees, and nothing is seen at the ports.

REQ out. The MSHRs and writeback entries with a request to send take turns round-robin, each only
while its class holds a credit, and one REQ leaves per cycle. The credit is spent when the request
is chosen. The order of REQs of different lines is free. A PUTX is requested as soon as its
writeback entry is allocated. When a snoop takes the entry's line to I before the PUTX is chosen,
the PUTX is not sent and the entry is freed as below. A PUTX chosen in the cycle in which the snoop
is decided still leaves, and the home answers it with WB_STALE.

Victims. The victim is an invalid way that no MSHR has reserved, if the set has one, and otherwise
the tree-PLRU choice over the ways that no MSHR has reserved. An S or E victim is dropped silently.
An M or O victim is moved into a writeback entry and written back with PUTX. The miss reserves the
victim's way until its fill, so a fill never waits for room. A line with an outstanding request is
never a victim.

RSP in. A flit with txn[7] = 1 belongs to a writeback entry (see Writeback below). A flit with
txn[7] = 0 is taken only as follows:

* COMP, when its id names an MSHR of that generation whose REQ has left, that has taken no COMP,
  COMP_UPG or home beat before or in the same cycle, and when its grant is not I,
* COMP_UPG, when its id names an MSHR of that generation holding a UPG that no snoop converted,
  whose REQ has left and that has taken nothing else (no COMP, home beat or forwarded beat), before
  or in the same cycle.

Every other RSP-in flit with txn[7] = 0 is dropped and logged as a protocol error. This covers a
wrong generation, a free MSHR, a second completion, WB_GO, WB_STALE or WB_ERR with an MSHR id, a
reserved opcode and a COMP with grant I.

DAT in. A beat is taken only as follows:

* a home beat, when its id names an MSHR of that generation that waits for its completion and has
  taken no COMP or COMP_UPG, when that beat number has not been taken from the home yet, and when
  its grant is not I or its ``error`` bit is set,
* a forwarded beat, when its id and its line address both match an MSHR that waits for its
  completion and has taken no home beat, and when that beat number has not been taken yet.

Every other beat is dropped and logged as a protocol error: a duplicate beat, a forwarded beat for
another line, a beat with txn[7] = 1, a forwarded beat that arrives after a home beat of the same
request, and the late beats of a held pair (see Held transaction ids).

Completion at the L2. An MSHR completes in one of these ways:

* both beats of a home DAT, in either order: the line is installed in the grant of the DAT (E, S or
  M). Forwarded beats already taken for the request are discarded,
* COMP (grant S or M) and both forwarded beats, in either order: the line is installed in the grant
  of the COMP,
* COMP_UPG: the line stays in its way and becomes M,
* a home DAT with ``error`` set on either beat: nothing is installed, the requests that the fill
  reaches complete with an error, the MSHR and its way are freed, no COMP_ACK is sent and no id
  pair is held. For a UPG the line stays in its way in the state it holds.

A grant of E is installed as M when the fill performs a STORE. A line is installed with its poison
bit set when either beat that completed the request was poisoned.

Fill. When its completion is in, the fill walks the request that waits on the MSHR and then the
later requests to its line that wait behind it, in their order and one per cycle, and performs them
on the fill data. Every LOAD is performed. A STORE is performed when the grant is E or M, and its
bytes are merged into the fill data. The first STORE under a grant of S stops the walk. The line is
then written into the reserved way, and only after that is COMP_ACK sent, with the htag of the DAT
or COMP. The STORE that stopped the walk is started again after the install, hits S and sends UPG,
and the requests behind it follow it as usual. No snoop of a later transaction can take the line
before the requests that the fill performs have used it, because the home blocks the line until
COMP_ACK.

COMP_UPG. The line becomes M in its way first. The STORE that waits on the MSHR is then started
again, hits M and is performed, and COMP_ACK is sent after the tag pipeline has decided that STORE.
The requests behind the STORE follow it as usual, possibly after COMP_ACK.

UPG conversion. An INV, FWD_X or BINV that takes a line whose UPG is outstanding is answered from
the line's state (S or O) and leaves it in I. The UPG becomes a miss. Its way stays reserved, and
its completion comes as for a GETX, as DAT with grant M or as COMP M with forwarded data. The home
also serves a UPG as a GETX without a snoop to the L2 when it does not list the L2 exactly (in the
large build, a sharer listed only in the coarse vector). The L2 then still holds the line in S, and
it takes the DAT M or COMP M completion in the same way. The fill performs the waiting STOREs on
the fill data and writes the line into the way that still holds it, so only COMP_UPG completes a
UPG without a data write.

Writeback. While a PUTX is outstanding its writeback entry holds the line (state M or O, its data
and poison) and answers snoops for it (section "Snoop answers"). The line is in the entry from the
decision of the miss that chose it, and a request to the line waits for the entry. An answer is
taken only when the zero bits of its id are 0, the entry is allocated and its PUTX has left, the
entry has taken no answer yet, the opcode is WB_GO, WB_STALE or WB_ERR, and, for WB_GO, the entry
is in M or O. Any other RSP-in flit with txn[7] = 1 is dropped, logged as a protocol error and
changes nothing. This covers a WB_GO to an entry in I, which then stays allocated. On the answer:

* WB_GO: once the copy of the line from the array is complete, the entry sends the line to the home
  as two home beats with the htag of WB_GO, ``data_valid`` 1 and the line's poison. It is freed
  once both beats are queued for DAT out, so the beats can leave after later REQ flits of the L2,
  also for the same line. Entries with a WB_GO send one at a time, the lowest-numbered first. A
  writeback entry holds only M or O lines, so ``data_valid`` is always 1.
* WB_STALE: the entry is freed, once its copy is complete, and nothing is sent. The entry is
  normally in I, because a snoop has taken the line. An entry still in M or O is discarded too,
  which the home does only for an agent that it has declared failed.
* WB_ERR: logged as a fatal error, and the L2 enters fail-stop (section "Errors"). The entry keeps
  the line until reset and its PUTX is not sent again.

An entry is freed only when its copy is complete and every forward or BINV answered from it has
read its data, because these reads wait in the data op queue of the line's bank. Until then a
request to the line waits for the entry, also after WB_GO has queued its beats or WB_STALE has
come.

Held transaction ids
--------------------

A home DAT with ``poison`` set and ``error`` clear can be followed by forwarded beats of the same
id from an owner that the home declared failed. When such a DAT completes a request, its (MSHR,
generation) pair is held for the DAT's line until both forwarded beats of that id and line have
come. A forwarded beat taken before the DAT, or dropped after its first home beat, counts as come,
so a request that has seen both holds nothing. A later forwarded beat with that id and line and a
beat number still due is dropped and logged as a protocol error, and the pair is released when the
second of the two has come. A held pair is never given to a request for its line, and it is given
to a request for another line only when every generation of the MSHR that is not barred is held. A
pair that is held for one line and is held again for another line is barred for every line, and
the late beats for the first line are still dropped and logged. A forwarded beat can never complete
a request for another line, because the MSHR matches the line address too. An MSHR therefore
becomes unusable only after about 16 poisoned DATs on it without their late beats.

A DAT with ``error`` set holds no pair. The home sends it only for a read that it refused before
any lookup, so no forward follows it.

Writing the release register (section "Registers") releases every held and barred pair at once.
Software should write it only when no forwarded beat for a held pair can still arrive.

This rule departs from the home's obligation, which bars the id for every line until the late data
has come or the slice is reset, and which holds the id after a DAT with error as well. It is safe
because a forwarded beat carries its line address, and the home's own correctness does not depend
on it, because forwarded data goes from agent to agent.

Snoop answers
-------------

The L2 answers every snoop from the state of the line at the time the snoop is decided in its tag
pipeline, even with a request of its own to the line outstanding. The state is that of the array
way, that of a writeback entry holding the line, or I when the L2 holds the line in neither.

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
     - dropped, not answered, protocol error
     - to I, ACK
     - dropped, not answered, protocol error
     - to I, ACK
     - ACK
   * - BINV
     - two home beats, to I, BINV_DATA
     - as M
     - to I, ACK
     - to I, ACK
     - ACK
   * - QUERY
     - QRY_M
     - QRY_O
     - QRY_E
     - QRY_S
     - QRY_I

"Data to requester" is two forwarded beats to ``req_agent`` with ``req_txn``, with grant S for FWD_S
and M for FWD_X. BINV data is two home beats with the BINV's htag and ``data_valid`` 1. The home
never sends INV to an M or E holder, so the L2 drops such a snoop, leaves the line unchanged and
sends no answer. The home then times the L2 out.

A writeback entry answers from its state in the same way. It can be M, O or I, and the data comes
from the entry. FWD_S leaves it O, and FWD_X, INV and BINV leave it I.

Snoop queue. An SNP flit enters the snoop queue (8 flits) in its arrival cycle. The L2 starts the
oldest queued snoop that has not been started and has no older queued snoop to the same line, so a
snoop waits until every older snoop to its line has been answered or dropped. Answers to snoops of
one line therefore leave in the order the snoops arrived, and the order between lines is free. A
snoop that finds its line only in a writeback entry whose copy from the array is still under way,
and that would send data or change the entry's state, is retried. It goes back to the queue with
its age, changes nothing, and is started again before any later snoop to its line.

Every answer goes on RSP out with the snoop's htag. The answer and the data beats of a forward or
BINV leave in either order.

RSP out and DAT out
-------------------

RSP out carries one flit per cycle. Snoop answers go ahead of COMP_ACK, but a COMP_ACK that has
waited two cycles stops new snoops from entering the tag pipeline until it has left. It then waits
only for the answers of the snoops already in the pipeline.

DAT out carries three classes of beats: forwarded beats, BINV beats and writeback beats. The
classes that have a beat ready take turns beat by beat, round-robin, and each beat uses one DAT-out
credit. The two beats of one forward, BINV or writeback leave in order, beat 0 first, and the beats
of different ones may interleave. No class therefore waits behind a stream of another.

Meeting points
--------------

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - A snoop and the L2's own GETS or GETX to the line
     - the snoop is answered from I; the request stays outstanding and completes normally
   * - A snoop and the L2's own UPG to the line
     - answered from S or O; FWD_S and QUERY leave the UPG as it is; INV, FWD_X and BINV take the
       line and convert the UPG into a miss, which is sent as GETX if its REQ has not left
   * - A UPG that the home serves as GETX without a snoop to the L2
     - completes with DAT M or COMP M and forwarded data; the fill writes its data, with the
       waiting STOREs merged, into the way that holds the line
   * - A snoop and the L2's own PUTX of the line
     - the writeback entry answers from its state; WB_GO then sends the line as the snoop left
       it, and WB_STALE frees the entry
   * - A snoop and the eviction of its line
     - the snoop finds the line in the array before the decision of the evicting miss and in the
       writeback entry after it, never in neither; a snoop that needs the entry's data while the
       entry is still being filled from the array is retried until the copy is complete
   * - A snoop and a STORE hit to one line
     - taken in tag-pipeline order; if the STORE is first, the forwarded or BINV data contains its
       bytes; otherwise the STORE sees the state that the snoop left and misses or upgrades
   * - Two snoops to one line
     - answered in the order they arrived
   * - Snoop answers and a COMP_ACK on RSP out
     - answers go first until the COMP_ACK has waited two cycles; then no new snoop is started
       until the COMP_ACK has left
   * - Forwarded, BINV and writeback beats on DAT out
     - the classes with a beat ready take turns beat by beat; the two beats of one op leave in
       order
   * - COMP and forwarded beats of one request
     - either order, and the two beats in either order; the request completes when the COMP and
       both beats are in
   * - Forwarded beats, then a home DAT for the same request
     - the DAT completes the request with its own data and grant and the forwarded beats are
       discarded (the home sends this DAT, poisoned, after it has timed the owner out)
   * - A home beat, then a forwarded beat for the same request
     - the forwarded beat is dropped and logged as a protocol error, and counts as come for the
       held pair
   * - Poisoned home DAT, then forwarded beats with the same id and line
     - the beats are dropped and logged as protocol errors; the pair is released when both have
       come
   * - Two core requests to one line
     - take effect and complete in the order they were taken; the younger is started after the
       older has completed, or is performed right after it by the fill that completes the older
   * - Core requests to different lines
     - complete in any order
   * - A fill and core requests waiting on its miss
     - the fill performs them in order as far as its grant allows, before COMP_ACK
   * - A fill with grant S and a waiting STORE
     - the LOADs ahead of the STORE are performed by the fill; the STORE is started again after
       the install, hits S and sends UPG
   * - COMP_UPG and the waiting STORE
     - the line becomes M, the STORE is started again and hits M, and COMP_ACK follows the STORE's
       decision
   * - A victim chosen under a STORE
     - the STORE's write reaches the line before the victim copy, so the PUTX carries it; the
       STORE completes normally
   * - A core request to a line in the writeback buffer
     - waits until the entry is freed by WB_GO or WB_STALE, then misses
   * - No MSHR, usable generation, free way or writeback entry
     - the core request waits inside the L2 and is started again when one frees, also when it
       frees in the same cycle; snoops, fills and completions never wait for these
   * - A STORE and an uncorrectable word in its beat
     - the STORE completes with an error and the word stays uncorrectable until the next fill of
       its beat
   * - A data error and a full poison queue
     - the line's poison bit is not set, and the uncorrectable word still reports the error and
       poisons the beats read from it

The home blocks a line from the lookup of a request until its COMP_ACK, so between the completion
of an L2 request and its COMP_ACK no snoop of a later transaction reaches the L2 for that line. A
snoop that the home sent before it served the request has been answered before the completion can
arrive.

Errors
------

.. list-table:: Error classes
   :header-rows: 1

   * - Class
     - Event
     - Outcome
   * - TAG_CE
     - single-bit error in a tag word
     - corrected in the value used; the row is written back corrected with the op's own write
   * - TAG_UE
     - uncorrectable error in any tag word of a row read
     - the op is dropped and the L2 enters fail-stop
   * - DATA_CE
     - single-bit error in a 64-bit data word
     - corrected in the data used; the array word is rewritten at the next STORE or fill of its
       beat
   * - DATA_UE
     - uncorrectable error in a data word
     - the beats read from it are poisoned and the line's poison bit is set, as given under Poison
       below
   * - POISON_IN
     - a home DAT or forwarded beat received with ``poison`` set
     - the line is installed poisoned; a home DAT without ``error`` holds its id pair
   * - DAT_ERR
     - a home DAT with ``error`` set
     - the requests that the fill reaches complete with an error; the MSHR and its way are freed;
       no COMP_ACK and no held pair
   * - WB_ERR
     - WB_ERR received for a PUTX
     - fatal; the entry keeps the line, and the L2 enters fail-stop
   * - PROTOCOL
     - a flit that no state expects
     - dropped, no state change

Every event is counted, and the first of each class is captured with its syndrome, as given in
"Wedgefield private L2 registers". Several events in one cycle are all counted. DAT_ERR and
POISON_IN are counted once per request, and a DAT with ``error`` set counts as DAT_ERR only.

Poison. The L2 keeps one poison bit per line, in the tag word. It is set when a fill arrives with
either beat poisoned, or when an uncorrectable data word is found in the line by a read of the
array other than a victim copy. The bit is set through a queue of 4 requests, and a request that
finds the queue full is dropped, which is safe because the word stays uncorrectable. A beat that
the L2 sends carries ``poison`` when the line's poison bit is set or the beat itself has an
uncorrectable word. Forwarded, BINV and writeback data of a poisoned line therefore carry poison,
and the home writes memory poisoned. A LOAD or STORE performed on the array of a poisoned line
completes with an error. One that a fill performs completes with an error only when its own beat
arrived poisoned, although the line is installed poisoned when either beat was. A poisoned S or E
line is dropped silently like any other. A victim copy corrects a CE in the data it copies, and a
UE found by the copy sets no poison bit, but the writeback entry sends that beat poisoned.

A STORE whose beat has an uncorrectable word completes with an error. It writes its bytes into the
other words of the beat and writes every uncorrectable word back still uncorrectable, so every later
read of that word reports DATA_UE and poisons the beat it sends, until the next fill of the beat. A
STORE on a line whose poison bit is set completes with an error and writes its bytes normally.

Protocol errors. The L2 drops and logs as PROTOCOL:

* an INV to a line held in M or E, which returns its SNP credit and sends no answer,
* an SNP flit that arrives during the sweep or while the snoop queue is full, whose credit is not
  returned,
* an SNP flit with a reserved opcode (5 to 7), whose credit is returned,
* an RSP-in flit or home beat that the rules of "Agent protocol" (RSP in, DAT in) do not take,
* a forwarded beat that those rules do not take, including a beat after a home beat of its request
  and the late beats of a held pair,
* a WB_GO, WB_STALE or WB_ERR that the writeback rules do not take, including a WB_GO to an entry
  in I and any flit with txn[7] = 1 that is not a writeback answer,
* any RSP-in flit or DAT-in beat during the sweep.

A dropped snoop sends no answer, and the home then times the L2 out.

Fail-stop. An uncorrectable error in a tag word cannot be repaired, because the L2 is the only
record of what it holds, and a NODATA answer for a line that it holds in M would let the home read
stale memory. WB_ERR means that the home has refused a writeback of the L2, which it does only for
a misrouted PUTX or an agent that it has already declared failed. An entry that kept a dirty line
after WB_ERR would hold every core request to that line for ever. Either error raises the fatal
status, which ends only with reset, and from the next cycle the L2 is in fail-stop. The tag
pipeline stops deciding from the op that found a tag error. In fail-stop the L2:

* frees its snoop queue and returns the credits of the freed flits, then takes every SNP flit,
  returns its credit and sends no answer,
* takes every RSP-in flit and DAT-in beat and ignores it without a log,
* sends no REQ, except that a REQ chosen just before fail-stop began can still leave in its first
  cycle,
* starts no new fill,
* keeps taking core requests. A request that the tag pipeline decided as a hit, or that a fill
  performed, before fail-stop gets its normal response, and every other request, new, waiting or
  parked, is answered with an error,
* still sends the data beats, forwarded or to the home, of every snoop answer that its tag pipeline
  decided before the error, and the beats of every WB_GO taken before it.

An answer decided before the error may or may not still leave on RSP out, and a COMP_ACK that was
due may or may not be sent. The home times the L2 out, declares it failed and by its failed-agent
rules poisons every line that the L2 owned. A requester that the home completed with COMP still
gets its forwarded data. A requester whose forwarded beats left while the FWDED answer did not gets
the home's poisoned DAT as well, before or after the beats, and completes as given in "Meeting
points" for either order.

Registers
---------

The APB4 slave holds the error status (W1C) and interrupt enable per class, the first-error capture
and counter of every class, the fatal status, the injection controls for the tag and data arrays,
and the release register of held transaction ids. ``irq_o`` is high while any enabled status bit is
set. An armed injection flips one or two bits of the next code word written in its array. The
register map, the reset values and the bus behaviour are given in "Wedgefield private L2
registers".
