Instruction cache
=================

The instruction cache has two levels: a private ``dl_l0`` per core slot and one shared ``dl_l1``.
Lines are 32 bytes (four 64-bit *blocks*) at both levels. The L1 refills through the fabric's
burst-source port, critical beat first: one AXI INCR read burst per line when the missed block
is in the line's first beat, else two on the same ID (*Refill*). This document is the
specification of both modules, of the L0/L1 port between them, and of their behaviour on kills,
invalidates and errors. It is written for the implementation and for the unit test benches.

.. contents::
   :local:

Modules
-------

=====================  ==========================================================================
module                 function
=====================  ==========================================================================
``dl_icache_pkg``      the L0/L1 port structs
``dl_l0``              private L0 of one core slot: lookup stage, line buffers, prefetch
``dl_l1``              shared L1: arbitration, lookup, tags, hit queue and reader, data RAMs
``dl_l1_mshr``         refill MSHRs with their line buffers, the data-RAM writer and the
                       fabric burst-source port (AR, R)
``dl_l1_park``         park buffer of misses that wait, so that later lookups go on
``dl_plru``            tree pseudo-LRU of one set (combinational)
=====================  ==========================================================================

File list ``rtl/icache/icache.f`` (it includes the package and common-cell lists).

Sizes
-----

===============================  ======================  ====================
quantity                         flow-offload            board-mgmt
===============================  ======================  ====================
L0 size, lines                   1 KiB, 32 lines         256 B, 8 lines
L0 organisation                  direct-mapped           direct-mapped
L0 index / tag bits              addr[9:5] / [31:10]     addr[7:5] / [31:8]
L0 data array                    ``dl_ram_1p`` 128x64    ``dl_ram_1p`` 32x64
                                 (fakeram7_128x64)       (flops, 2,048 bits)
L1 size, ways, sets              16 KiB, 4, 128          2 KiB, 2, 32
L1 index / tag bits              addr[11:5] / [31:12]    addr[9:5] / [31:10]
L1 data array per way            ``dl_ram_1p`` 256x128   ``dl_ram_1p`` 128x64
                                 (fakeram_256x128)       (fakeram7_128x64)
beat (master data width)         128 bits                64 bits
beats per line (``LineBeats``)   2                       4
L1 MSHRs                         4                       2
MSHR line buffer (flops)         4 x 256 bits            2 x 256 bits
replacement                      tree pseudo-LRU         pseudo-LRU (1 bit)
===============================  ======================  ====================

The L1 data RAM word is one beat, so a beat of the fabric is one RAM write and one RAM read.
Tags, valid bits and pseudo-LRU state of both levels are flops.

Package ``dl_icache_pkg``
-------------------------

``rtl/icache/dl_icache_pkg.sv`` declares the L0/L1 port structs. They do not depend on the
configuration: the response data field is sized for the widest master beat.

=========================  =====================================================================
name                       meaning
=========================  =====================================================================
``L0TagBits = 2``          tag of an L0 request: at most four L0 requests in flight per slot
``RspDataBits = 128``      width of the response data field; at a 64-bit master port the
                           upper 64 bits are zero
``BeatIdxBits = 2``        width of the beat index (a line has at most four beats)
``BlockBits = 64``         one fetch block (``dl_pkg::FetchBits``)
``LineBlocks = 4``         blocks per line
=========================  =====================================================================

.. code-block:: systemverilog

  typedef struct packed {
    logic [31:0]           addr;      // byte address of the demanded block, addr[2:0] = 0
    logic [L0TagBits-1:0]  tag;       // chosen by the L0, returned with every beat
    logic                  prefetch;  // next-line prefetch: statistics, may be replaced
  } dl_l1_req_t;

  typedef struct packed {
    logic [L0TagBits-1:0]   tag;      // tag of the request being answered
    logic [BeatIdxBits-1:0] beat;     // beat of the line, in master data width units
    logic [RspDataBits-1:0] data;     // beat data; bits [MstDataBits-1:0] used
    logic                   err;      // the beat came with SLVERR or DECERR
  } dl_l1_rsp_t;

L0/L1 protocol
--------------

Request (L0 to L1): valid/ready. Once ``l1_req_valid_o`` rises it stays high until
``l1_req_ready_i``, with a stable ``l1_req_o``, with one exception: a request that nothing waits
for (a prefetch, or a demand whose fetch was killed) may be replaced by a new demand request
(``prefetch = 0``) before the L1 takes it. The replaced request is *withdrawn*: the L1 never saw
it, its tag is free again, and it is not answered. Only a request taken in a handshake counts
as sent. A request asks for the whole line that contains ``addr``; ``addr[4:3]`` names the
critical block.

Response (L1 to L0): ``l1_rsp_valid_i`` with ``l1_rsp_i``, no ready: the L0 takes a beat in every
cycle it is offered. Every accepted request is answered by exactly ``LineBeats`` response beats
carrying its tag, each beat index exactly once. The beats of one request may be separated by
idle cycles or by beats of other requests of the same L0 (answers to different requests may
interleave beat by beat, and requests are answered in any order). The first beat comes no
earlier than three cycles after the request handshake.

* A request that hits in the L1 is answered from the data RAM, critical beat first, then the
  following beats in ascending order, wrapping (flow-offload: c, c^1; board-mgmt: c, c+1, c+2,
  c+3 modulo 4). ``err`` is 0.
* A request that misses is answered from the refill as the AXI R beats arrive, in the refill's
  order: from the critical beat *c* of the request that allocated the MSHR, ascending and
  wrapping (the same order as a hit's, *Refill*). A request that joined the MSHR gets the same
  beats in the same order, so its own critical beat may come anywhere in the line's beats.
  ``err`` is the beat's own response (SLVERR or DECERR gives 1).

Rules the L0 keeps, on which the L1 relies:

1. At most ``2**L0TagBits`` requests in flight; a tag is reused only after the last beat of its
   previous request was received.
2. At most one *live* request per line: the L0 does not send a request for a line while an
   earlier request for it is in flight, unless that earlier request was accepted by the L1
   in a cycle before an L0 invalidate (then it is dead and its beats are dropped). So an L1
   MSHR never has two waiters of one slot. A request still in the L0's request register in
   the invalidate cycle (accepted in that cycle or later) stays live: the L1 looks it up after
   its own invalidate.

Rule the L1 keeps: a request accepted after an invalidate is never answered with data that was
fetched for an earlier request into a refill that was in flight at the invalidate.

``dl_l0``
---------

Parameters: ``Cfg``; ``fetch_req_t`` / ``fetch_rsp_t`` (``dl_pkg::dl_fetch_req_t`` /
``dl_fetch_rsp_t``); ``l1_req_t`` / ``l1_rsp_t`` (``dl_icache_pkg::dl_l1_req_t`` /
``dl_l1_rsp_t``).

=========================  ====  ===============  ================================================
port                       dir   type             meaning
=========================  ====  ===============  ================================================
``clk_i``                  in    1                core clock
``rst_ni``                 in    1                asynchronous reset, active low
*core fetch port*
``fetch_req_valid_i``      in    1                fetch request valid
``fetch_req_i``            in    fetch_req_t      8-byte aligned address
``fetch_req_ready_o``      out   1                request accepted when valid and ready
``fetch_kill_i``           in    1                discard every accepted request not yet
                                                  answered
``fetch_rsp_valid_o``      out   1                response, in request order
``fetch_rsp_o``            out   fetch_rsp_t      64-bit block and ``err``
*invalidate*
``flush_i``                in    1                the core's ``icache_flush_o`` (fence.i)
``inval_i``                in    1                cluster invalidate (host request, group split)
*L1 port*
``l1_req_valid_o``         out   1                line request
``l1_req_o``               out   l1_req_t
``l1_req_ready_i``         in    1
``l1_rsp_valid_i``         in    1                response beat
``l1_rsp_i``               in    l1_rsp_t
*performance events*
``perf_fetch_o``           out   1                a fetch response delivered
``perf_miss_o``            out   1                a demand request taken by the L1
``perf_prefetch_o``        out   1                a prefetch request taken by the L1
``perf_stall_o``           out   1                a cycle in which the oldest fetch waits
=========================  ====  ===============  ================================================

Fetch protocol
~~~~~~~~~~~~~~

* The L0 accepts a request when ``fetch_req_valid_i && fetch_req_ready_o``. It holds at most one
  accepted, unanswered request (the *lookup stage*). ``fetch_req_ready_o`` is high when the
  lookup stage is empty, when it is answered in this cycle, or when ``fetch_kill_i`` is high.
  It depends combinationally on the tag compare of the lookup stage, on the L1 response beat of
  this cycle (critical-block forwarding) and on ``fetch_kill_i``, not on
  ``fetch_req_valid_i``.
* A hit is answered in the cycle after acceptance (``fetch_rsp_valid_o`` high one cycle), so
  back-to-back hits stream one block per cycle.
* ``fetch_kill_i`` discards the request in the lookup stage: in the kill cycle
  ``fetch_rsp_valid_o`` is low, and the request is never answered. A request presented in the
  kill cycle is new and may be accepted in that cycle. The refill the killed request started
  is not cancelled (see prefetch and refill below).
* ``fetch_rsp_o.err`` is 1 when the block came from an L1 beat with ``err``; that block is
  delivered, never allocated, and the core takes an instruction access fault only if it
  executes it. ``data`` is then undefined.

Hit, miss and refill
~~~~~~~~~~~~~~~~~~~~

* Lookup stage, cycle *t + 1* after acceptance at *t*: the tag and valid flops of the line at
  the index are compared; the data RAM was read at *t* for the addressed block unless the line
  was in a line buffer (below). Sources of the block in priority order: a line buffer holding
  the line (block present), the data RAM (tag hit and the RAM was read at *t*).
* Two line buffers (``LFB``), flops of one line each (256 bits, per-block present and error
  bits). A demand miss takes a free line buffer and a free request tag and sends
  ``l1_req_o`` (``prefetch = 0``). The waiting fetch is answered in the cycle the beat holding
  its block arrives, straight from ``l1_rsp_i`` (critical-block forwarding, whether it is beat 0
  or not); the beat is also stored in the line buffer. Later fetches to the same line hit the
  line buffer as blocks arrive.
* A line buffer whose line is complete and error free is written into the data RAM, one block a
  cycle, and then the line's tag and valid bit are set. The first write clears the valid bit of
  the index (the old line); the last write sets it, unless an invalidate came meanwhile. The
  new tag is written in every cycle of the line's write after the first block, while the
  valid bit is clear, so that the tag flops' enable comes from registers (the write's progress)
  and not from the RAM write of the cycle, which yields to a fetch read and so follows the
  fetch request; nothing reads a tag whose valid bit is clear.
  While a line is in a line buffer, fetches to it are served from the buffer and do
  not read the RAM.
* Sharing of the one-port data RAM: a fetch read (a request accepted for a line not in a line
  buffer, or the lookup stage re-reading a block, below) has priority over a refill write, and
  writes use the other cycles. When a demand miss needs a line buffer and the only buffers not
  waiting for data are still being written, writes take priority (the lookup stage is waiting
  for that miss anyway), at most four cycles. If the lookup stage hits but its RAM read is
  stale (the cycle after the read passed without an answer), it re-reads the RAM and answers
  the cycle after; ``fetch_req_ready_o`` is low meanwhile.
* A line with an error beat is not written to the RAM; its blocks serve the fetches that wait
  on them, with ``err`` on the blocks of erroneous beats.

Next-line prefetch
~~~~~~~~~~~~~~~~~~

* Trigger: a demand miss to line *L*, or the first demand hit to a line that came in by a
  prefetch (a per-line *prefetched* flag, cleared on its first hit; line buffers carry the same
  flag). The trigger records *L + 1* (32 bytes on) as the pending prefetch; a newer trigger
  replaces an older pending one. No prefetch leaves the fabric region (address bit 31 = 1) and
  none is sent for a line that is valid in the L0, held in a line buffer or in flight.
* A pending prefetch is loaded into the request register when the register is empty, the
  lookup stage does not miss in this cycle, a line buffer is free (or holds an erroneous line)
  and a tag is free.
* A prefetch never blocks a demand: a demand miss that finds no free line buffer takes the line
  buffer of a prefetch (or of an earlier killed demand) that is still waiting for data. The
  displaced request stays in flight at the L1 but its beats are dropped, and its tag returns to
  the free pool after its last beat. If a displaced request for the demanded line is still in
  flight and has received no beat yet, the demand binds a line buffer to its tag (it *adopts*
  it) instead of sending a new request.
* A demand never waits for the request register: a request still in it (a prefetch, or a
  killed demand; never the request of the fetch in the lookup stage, which is bound to a line
  buffer or adopted) is replaced by the demand at the next edge. If the L1 takes the old
  request in that same cycle, it is in flight and is treated as displaced; otherwise it is
  withdrawn: its tag is freed, and so is the line buffer still bound to it, if the demand did
  not take that one. The decision uses ``l1_req_ready_i`` only at the tag-state and
  line-buffer-state flops (one multiplexer level after the L1's ready).
* A demand waits only for a free tag (all four tags in flight, which needs at least two
  displaced requests), for a line buffer being written to the RAM (at most four cycles), or
  for the remaining beats of a displaced request for the same line (it cannot be adopted once
  part of it was dropped; the wait is the rest of that burst).

Invalidate
~~~~~~~~~~

``flush_i`` or ``inval_i`` high in cycle *t* clears every valid bit at edge *t* (lookups from *t +
1* miss), frees both line buffers (a line being written to the RAM is abandoned, its index stays
invalid) and marks every tag in flight *dead*, except the tag of a request still in the L0's request
register (it reaches the L1 after the L1's invalidate, so it stays live and a later miss to its line
adopts it). Beats of dead tags are dropped. A fetch in the lookup stage at the invalidate (the core
normally kills it after a fence.i) simply misses again. The pending prefetch is dropped. An
invalidate at any point of a refill is therefore safe. A fetch accepted after the invalidate misses
and sends a new request, which the L1 answers with data fetched after the invalidate.

``dl_l1``
---------

Parameters: ``Cfg``; ``l1_req_t`` / ``l1_rsp_t`` (as ``dl_l0``); ``src_req_t`` / ``src_resp_t``
(the fabric burst-source structs ``dl_src_req_t`` / ``dl_src_resp_t`` of
``DL_CLUSTER_TYPEDEFS(Cfg)``).

=============================  ====  ========================  ===================================
port                           dir   type                      meaning
=============================  ====  ========================  ===================================
``clk_i``                      in    1                         core clock
``rst_ni``                     in    1                         asynchronous reset, active low
*L0 ports, one per core slot*
``l0_req_valid_i``             in    [NumCores]                line requests
``l0_req_i``                   in    l1_req_t [NumCores]
``l0_req_ready_o``             out   [NumCores]                one slot granted per cycle
``l0_rsp_valid_o``             out   [NumCores]                response beats, no ready
``l0_rsp_o``                   out   l1_rsp_t [NumCores]
*invalidate*
``flush_i``                    in    [NumCores]                each slot's fence.i
``inval_i``                    in    1                         cluster invalidate
*fabric burst source*
``fabric_upper_bits_i``        in    [AxiAddrBits-32:0]        AXI address bits 39..31
``src_req_o``                  out   src_req_t                 AR (and idle AW/W, ``b_ready``)
``src_resp_i``                 in    src_resp_t
*performance events*
``perf_lookup_o``              out   1                         a lookup completed
``perf_hit_o``                 out   1                         ... and hit
``perf_miss_o``                out   1                         ... and allocated an MSHR
``perf_merge_o``               out   1                         ... and joined an MSHR
``perf_prefetch_o``            out   1                         ... and was a prefetch
``perf_lookup_stall_o``        out   1                         a lookup waits (no MSHR, hit
                                                               queue full, line being filled)
``perf_read_stall_o``          out   1                         a hit read waits (a refill
                                                               write of its way held back a
                                                               cycle, or a refill beat for its
                                                               slot)
=============================  ====  ========================  ===================================

Pipeline
~~~~~~~~

1. Arbitration (cycle 0): ``dl_rr_arb`` among the valid L0 requests; the granted slot sees
   ``l0_req_ready_o`` when the lookup stage is free or completes in this cycle. One new lookup
   per cycle.
2. Lookup (cycle 1): the tags and valid bits of every way of the set are compared, and the line
   address with every MSHR. Outcomes:

   * hit: an entry {slot, tag, set, way, critical beat} enters the hit queue (four entries);
     pseudo-LRU marks the way most recently used;
   * miss, matching an MSHR that is live (not invalidated), whose refill has not started and
     on which the slot does not wait yet: the slot joins its waiters (slot, tag);
   * miss, no matching live MSHR, an MSHR free: the MSHR is allocated with the line address,
     the requesting waiter and a victim way (below); it is marked dead at once if an invalidate
     comes in the same cycle;
   * miss that must wait: no MSHR free, an MSHR free but a miss with a better claim waits
     (allocation order, below), or the line matches a live MSHR whose refill has
     started (its first R beat is accepted in this cycle or earlier) or on which the slot
     already waits. The lookup moves to the *park buffer* (two entries, ``dl_l1_park``) and
     the lookup stage takes the next request, so hits go on behind it. The last case arises
     when an L0 request sent before an L0 invalidate reaches the L1 after the L1's invalidate:
     the L1 sees it as live, the L0 as dead, and the L0's new request for the line must not
     replace the waiter's tag. The line becomes valid when the refill completes (every beat
     written to the data RAM, *Refill*) and then hits;
   * otherwise the lookup stays in the stage and is retried next cycle: the hit queue is full,
     every way of the set is reserved (no victim), or it must wait and the park buffer is full
     (unless it changes places with the park buffer's head, below).
     Every such cycle is counted by ``perf_lookup_stall_o``.

   Park buffer: an ordered list. Each entry holds the lookup, a *waits for an MSHR* flag (set
   when it parked with no matching live MSHR: no MSHR free, or held back by the allocation
   order below; clear when it waits for the refill of its own line) and a *claim* flag (it has
   a demand's claim on an MSHR, below). An entry with the claim is placed behind the parked
   entries with the claim and ahead of the others, which then take the claim (a miss is passed
   at most once); an entry without it at the tail. So the list holds the entries with the
   claim first, then the others, each group in the order it was formed.
   Its head is retried (it takes the lookup
   stage ahead of the L0 requests, whose ``l0_req_ready_o`` is low in that cycle) once a refill
   has ended since it was parked, once the entry ahead of it was retried, or at once when it
   parked only because of the allocation order (an MSHR was free); a head that waits for an
   MSHR is retried only in a cycle in which an MSHR is free. A retried lookup that still cannot
   go on (an MSHR it was retried for was taken by an out-of-order allocation, or its own line's
   refill has not completed) is parked again where it was: at the head of the list if it has
   the claim, else at the front of the entries without it; it passes no entry and gives no
   claim. So a retry that fails never moves a parked miss behind one parked after it, and the
   misses with the claim take MSHRs in the order they parked. Every wait is bounded: MSHRs
   free and refills end within the fabric's response time, the hit queue drains in
   ``LineBeats`` cycles per entry, and reserved ways are released by the same two events.

   Allocation order. A demand (``prefetch = 0``) has a demand's claim; so has a prefetch that a
   demand has passed (it took the claim then). A miss with the claim goes before one without;
   among misses of the same rank the older one (taken by the L1 earlier, or given the claim
   earlier) goes first. A lookup that could allocate (a miss with no matching live MSHR, an
   MSHR free and a victim way) takes the MSHR only if no parked miss that waits for an MSHR
   ranks before it:

   * a new lookup (from an L0) that is a demand waits behind every parked miss with the claim
     that waits for an MSHR, and goes ahead of the others, which take the claim (whether it
     allocates or parks); a new prefetch waits behind every parked miss that waits for an
     MSHR;
   * a retried lookup (the head of the park buffer) allocates when it can: by the order of the
     list, it has the best claim of the parked misses;
   * a lookup that must wait by this order parks. If the park buffer is full and its head may
     be retried, the two change places in one cycle: the lookup parks while the head enters the
     lookup stage, where it allocates in the next cycle (so a freed MSHR goes to the parked,
     older demand, not to a request held in the lookup stage). If the park buffer is full and
     its head may not be retried yet (it waits for the refill of its own line), the lookup
     allocates out of order: the lookup stage never waits for the park buffer.

   So, while every MSHR is busy, the misses that wait for one take MSHRs as they free, those with
   the claim first: a demand passes the prefetches that wait when it arrives, and no miss is
   passed twice, so every miss is served after at most the misses ahead of it and one demand.
   A change of places costs one cycle. A demand that arrives while the park buffer is full and
   every MSHR is busy waits in the lookup stage (head-of-line, *Limitations*) and, once an MSHR
   frees, ranks as above.

3. Hit read (cycle 2 on): the hit reader works on the oldest hit-queue entry in place and
   reads its ``LineBeats`` beats from the way's data RAM, one per cycle, critical beat first;
   the entry leaves the queue with its last read. Each read data drives ``l0_rsp_o`` of the
   slot in the next cycle. Hits under misses and under refills: hits continue while MSHRs wait
   for the fabric and while refill beats arrive and are written, whether the hit's line is in
   another way or in the refill's way at another set. A hit read waits only in the two cases of
   *Refill* (sharing of the data RAMs and of the response path), each at most one cycle at a
   time.

Victim choice: the lowest invalid way that is not reserved; else the pseudo-LRU victim of the set if
it is not reserved; else the lowest way that is not reserved. A way is reserved while an MSHR
refills it or while a hit-queue entry (including the one being read) points at it. The victim's
valid bit is cleared at allocation, so nothing hits the line being replaced. An allocation needs an
unreserved way (otherwise the lookup waits in the lookup stage).

Refill
~~~~~~

* Critical beat. An MSHR's critical beat *c* is the beat that holds the block its allocating
  request asked for (``addr[4:3]`` divided by the blocks per beat: ``addr[4]`` at flow-offload,
  ``addr[4:3]`` at board-mgmt). Requests that join the MSHR later do not change it.
* Bursts, critical beat first. Each MSHR reads its line with one or two AXI INCR bursts, both
  with ``id`` = MSHR index (``FabSrcIdBits`` wide):

  * first burst, always: ``addr`` = the line address plus *c* beats (``{fabric_upper_bits_i,
    line address[30:5], 5'b0}`` + *c* x beat bytes), ``len`` = ``LineBeats - 1 - c``;
  * second burst, only when *c* > 0: ``addr`` = the line address (``{fabric_upper_bits_i, line
    address[30:5], 5'b0}``), ``len`` = *c* - 1.

  ``size`` = log2(MstDataBits/8), ``burst`` INCR, ``cache`` 4'b0010 (normal non-cacheable,
  modifiable), ``prot`` 3'b100 (instruction, secure, unprivileged), ``lock``, ``qos``,
  ``region``, ``user`` 0. Both bursts lie inside the 32-byte line, so neither crosses 4 KiB.
  AXI returns the R beats of one ID in order, so the MSHR receives beats *c*, *c* + 1, ...,
  ``LineBeats - 1``, 0, ..., *c* - 1: its *k*-th beat is beat (*c* + *k*) mod ``LineBeats``,
  the order of a WRAP burst from the critical beat. A WRAP burst itself is not used: the fabric
  master takes INCR bursts only from its burst sources (*Fabric master*, burst sources). At
  flow-offload a refill with *c* = 1 is two one-beat bursts (line + 16, then the line); at
  board-mgmt *c* = 2 gives ``len`` 1 at line + 16, then ``len`` 1 at the line; *c* = 3 gives
  ``len`` 0 at line + 24, then ``len`` 2 at the line.
* AR order. One AR register: a first burst waiting to issue goes before every second burst,
  and among either kind the lowest MSHR index first. An MSHR's second burst may issue from the
  cycle after its first was loaded into the AR register, so the two go back to back when the
  fabric takes them. ``ar_valid`` and the payload are stable until ``ar_ready``. The first AR
  is valid two cycles after the allocating lookup at the earliest.
* R. ``r_ready`` is always 1. An R beat accepted in cycle *r* is registered; in cycle *r + 1*
  (its *fill* cycle) it is broadcast to every waiter of the MSHR on ``l0_rsp_o`` (each waiter
  with its own tag) and stored in the MSHR's line buffer. The ``last`` flag of each burst is
  checked against the MSHR's beat count (assertion).
* Line buffer. Each MSHR has ``LineBeats`` beats of flops with a *received* and a *written* bit
  per beat, cleared at allocation.
* Data RAM writes. One writer serves every MSHR, one beat per cycle. Its candidates are the
  beats that are received and not written, and the beat of this cycle's fill (written straight
  from the R register); it takes the lowest MSHR index that has a candidate and that MSHR's
  lowest candidate beat, and writes it to the MSHR's victim way at word {set, beat}. The write
  goes in cycle *w* unless the hit reader has a read of the same way to issue in *w* and the
  write has no priority; a write has priority in *w* if a write was held back in *w* - 1. A
  beat held back stays in the line buffer and is written in a later cycle.
* Completion. An MSHR whose every beat is received and written completes in the next cycle
  (a condition of its registers): in that cycle the line's valid bit is set (its tag was
  written at the allocation), unless the MSHR is dead or a beat came with an error, in which
  case the way stays invalid; the MSHR is free from the next cycle, and the park buffer's head
  may be retried (a refill has ended). With one write per cycle, at most one MSHR completes in
  a cycle.
* Sharing of the one-port data RAMs (one per way). The hit reader's read and the refill's write
  meet only when both address the same way, which happens only at different sets (a way being
  refilled is reserved, so no hit reads it). The hit read goes first; the write takes the
  cycles in which the hit reader has no read of that way; a write held back for a cycle goes
  first in the next one, and the hit read of that way waits that cycle. So a write waits at
  most one cycle at a time, and so does a hit read: under a constant conflict they alternate.
* Sharing of the response path (one ``l0_rsp_o`` per slot). A fill cycle's broadcast drives the
  ports of the MSHR's waiters; a hit read issued in cycle *h* drives its slot's port in *h + 1*.
  The hit reader does not issue in *h* if an R beat is accepted in *h* for an MSHR on which the
  hit's slot waits. A slot's hit reads are therefore delayed only by the beats of the refills
  that slot waits for, one cycle per beat. Every cycle a hit read is held by either rule is
  counted by ``perf_read_stall_o``.
* Hit to the line being refilled. From its allocation to its completion the line's valid bit is
  clear, so a lookup of the line misses and matches the MSHR (*Pipeline*, lookup outcomes).
  Before the MSHR's first R beat is accepted it joins: it receives every beat in the refill's
  order, and its own critical block one cycle after the beat that holds it is accepted. Once
  the first beat has been accepted it parks, is retried after the MSHR completes, hits, and is
  read from the data RAM. The line buffer is never a hit source.
* AW and W are never valid; ``b_ready`` is 1.

Invalidate
~~~~~~~~~~

Any ``flush_i`` bit or ``inval_i`` high in cycle *t* clears every valid bit at edge *t* and marks
every MSHR in flight dead. A lookup in cycle *t* completes with the old state; lookups from *t +
1* see the invalidated state. Dead MSHRs still answer their waiters and write their beats
(into a way that is invalid and reserved) but do not set the valid bit at completion, and no
later lookup joins them: a later miss to the same line allocates a new MSHR (in another way). The
invalidate must reach the L1 in the same cycle as the L0s (the slot's ``flush_i`` is one wire to
both; ``inval_i`` likewise).

Ordering and bandwidth
~~~~~~~~~~~~~~~~~~~~~~

* L0 miss that hits in the L1, as seen by the core: fetch accepted at *t*, lookup-stage miss
  at *t + 1* (the L1 request is registered), L1 arbitration and request handshake *t + 2*,
  lookup *t + 3*, RAM read *t + 4*, beat on ``l0_rsp`` and block forwarded to the core *t + 5*
  (an L0 hit is answered at *t + 1*).
* L1 hit, at the L1's ports: request handshake *t*, lookup *t + 1*, first read *t + 2*, the
  critical beat on ``l0_rsp`` at *t + 3*, the following beats at *t + 4* on, one per cycle. A
  refill in flight or being written changes this only by the holds of *Refill* (at most one
  cycle at a time for a write of the same way, one cycle per beat of a refill the same slot
  waits for).
* L1 miss, at the L1's ports: request handshake *t*, lookup and allocation *t + 1*, first AR
  valid *t + 3* at the earliest. Latency from the first R beat: the first R beat of a refill is
  its critical beat, accepted in cycle *r*; it is on ``l0_rsp`` of every waiter at *r + 1*, so
  the allocating request's block reaches its L0 (and, forwarded, its core) one cycle after the
  first R beat, whichever beat of the line holds it. A request that joined the MSHR gets its
  block one cycle after the beat that holds it is accepted: the *k*-th beat of the refill with
  *k* = (its critical beat - *c*) mod ``LineBeats``. As seen by the core in the unit bench, a
  miss therefore costs the same for every block of the line: the L1 hit path plus the memory
  latency plus one cycle.
* Line completion: with the last R beat accepted at *r*\ :sub:`L` and no write held back, the
  beat is written at *r*\ :sub:`L` + 1, the valid bit is set at the end of *r*\ :sub:`L` + 2,
  and a lookup from *r*\ :sub:`L` + 3 hits; the MSHR is free from *r*\ :sub:`L` + 3.
* The hit reader serves one line per ``LineBeats`` cycles; the refill path one beat per cycle,
  and so does the data-RAM writer.
* Grouped mode: only the main slot's L0 issues requests; nothing in the L1 depends on the mode.

Measured figures
----------------

Measured in the unit test bench ``tb_icache`` at flow-offload (six slots, 128-bit beats); the L1's
burst-source port is served directly by the AXI memory agent in clk_core, so the fabric master,
its arbitration and its clock crossing are not in these figures (the *Fabric master* document
gives the crossing's latency, about three fabric cycles on AR and three core cycles on R).
Measured on the RTL with critical beat first and hits under refills (2026-12-19); where a
figure changed, the one before (the L1 that refilled from beat 0 and held every hit read for
every refill beat) is given in brackets.

=========================================  ================================  ====================
figure                                     measured                          make target
=========================================  ================================  ====================
L0 hit rate, warm loop of 512 bytes        100.00 % (1,280 of 1,280          ``perf_icache_loop``
(half the 1 KiB L0), one slot              fetches)
fetch bandwidth on that loop               1.000 block per cycle (8 bytes    ``perf_icache_loop``
                                           per core cycle)
L0 hit rate, loop of 2,048 bytes (twice    75.39 % (3,860 of 5,120), 0.715   ``perf_icache_loop``
the L0, resident in the L1)                blocks per cycle, 1,300 L1
                                           requests (1,297 of them
                                           prefetches in the whole run)
L1 hit latency (L0 miss), fetch handshake  5 core cycles (checked: the       ``perf_icache_miss``
to answer                                  specification above gives 5)
L1 miss latency, memory latency 1 cycle    7 core cycles for a block in      ``perf_icache_miss``,
                                           either beat of the line (before:  ``test_icache_cwf``
                                           8 for the second beat)
L1 miss latency, memory latency 20 cycles  26 core cycles for either beat    ``perf_icache_miss``,
                                           (before: 27 for the second beat)  ``test_icache_cwf``
=========================================  ================================  ====================

The miss latency is the L1 hit path plus the memory latency plus one cycle (MSHR allocation to
AR, R beat registered, fill broadcast): 5 + 1 + 1 = 7 and 5 + 20 + 1 = 26, now for every block
of the line, as the first R beat is the critical one. ``test_icache_cwf_merge`` checks requests
that joined an MSHR with another critical beat (31 of them answered on a later beat of the
refill at flow-offload, 20 at board-mgmt); it measures no figure. An L1 hit during refills
takes 3 cycles from its L1 handshake to its first beat (the specification's 3) in all 40 rounds
of ``test_icache_hit_refill``, 10 of them with refill beats arriving during the hit.

The same measurements at board-mgmt (three slots, 64-bit beats, four beats a line), which the
requirements do not set targets for:

==================================  =================================  ============================
figure                              measured                           make target
==================================  =================================  ============================
L0 hit rate and bandwidth, warm     100.00 % (320 of 320), 1.000       ``test_icache_perf_loop_bm``
loop of 128 bytes (half the L0)     block per cycle
loop of 512 bytes (twice the L0)    86.79 % (1,111 of 1,280), 0.574    ``test_icache_perf_loop_bm``
                                    blocks per cycle
L1 hit latency                      5 core cycles (checked)            ``test_icache_perf_miss_bm``
L1 miss latency, memory latency     7 / 26 core cycles for a block of  ``test_icache_perf_miss_bm``,
1 / 20 cycles                       any beat of the line (before: the  ``test_icache_cwf_bm``
                                    line's last beat 10 / 33)
L1 hit during refills, handshake    3 cycles in all 40 rounds (10      ``test_icache_hit_refill_bm``
to first beat                       with refill beats during the hit)
==================================  =================================  ============================

Before critical beat first, three of the seven extra cycles of the last beat at latency 20 were
the beats before it (refill from beat 0) and four the next-line prefetch's beats, which the
memory agent interleaved ahead of the demand's last beat; now the demand's critical beat is its
first R beat, so neither applies.

What was run
------------

On the RTL with the allocation order (2026-12-19), each ``make test_<name>`` on its own:

* every ``icache_*`` test (15, the two ``icache_alloc_order`` tests new) and every
  ``fabric_mst_*`` test (13): all pass; the figures of *Measured figures* are unchanged;
  ``icache_alloc_order`` and ``icache_alloc_order_bm`` fail on the L1 before the allocation
  order (all eight rounds at both presets);
* ``make lint-dl_l1_lint.<P>``, ``lint-dl_l0_lint.<P>`` and ``elab-dl_l1_lint.<P>`` at both
  presets: clean;
* at the top level, both presets: ``top_sl_barrier_dma`` (entry 243, back 176 cycles),
  ``top_sl_barrier_dma_bm`` (398, 194; before the allocation order 425, 221: an expected
  failure until now), ``top_sl_mode_switch_triple`` (235, 167), ``top_sl_mode_switch_pair``
  (232, 170), ``top_sl_mode_switch_triple_bm`` (301, 194), ``top_shared_miss``,
  ``top_shared_miss_bm``, ``top_rec_fetch_diverge``, ``top_rec_fetch_diverge_bm``,
  ``top_fencei``, ``top_fencei_bm``, ``top_matmul_bm``: all pass; ``make perf_top_matmul``
  passes (IPC 1.107 averaged over six cores, bank-conflict stalls 3.51 %; the tree before the
  allocation order gave 1.121 and 2.30 % on the same day, *Known issues*); ``make
  perf_top_mode_switch`` passes with the figures above;
* the five random configurations and both allocation-order tests with seeds 100-105 (42 runs):
  all pass;
* ``make synth-dl_l1`` (flow-offload, slow corner, before placement): worst setup slack +442.9
  ps, no failing endpoint (*Implementation*, Results).

Not run: ``make test``, ``make lint`` and ``make elab`` as a whole, the fabric-master extra
seeds and the mutants of the *Instruction cache test plan* on this RTL.

Timing at 400 MHz (reasoning)
-----------------------------

Both modules have since been synthesized and timed per unit (``make synth-dl_l0``, ``make
synth-dl_l1``: *Implementation*, Results; ``dl_l1`` +442.9 ps with the allocation order). The
figures below are the estimates the pipeline was designed with, from the ASAP7 slow-corner
libraries: a NAND2 at a fanout of about four takes about 40 ps (the
``asap7sc7p5t_SIMPLE_RVT_SS`` table at 20 ps input slew and 3 fF), so about 45 ps per logic level
is used, 60 ps for a flop's clock to output and 30 ps for its setup; the fakeram macros
(``fakeram7_128x64``, ``fakeram_256x128``) give 218 ps from clock to read data and a 50 ps setup
on address, enable and write enable. ``make synth`` is the check; the budget is 2.5 ns.

``dl_l0``, one cycle for tag compare, hit select and data multiplexer. The data RAM is read in
the acceptance cycle with the address taken from the core's request register, so the lookup
cycle starts with the block already on the RAM's output. In the lookup cycle:

* Hit path (longest): ``lk_addr_q`` index, 32:1 multiplexer of the valid and tag flops (5
  levels, about 4 levels of buffering for its select), 22-bit compare (4 levels), answer and
  ready (2 levels): about 0.7 ns to ``fetch_req_ready_o``. From there the core's fetch stage
  (accept, next-PC select, about 3 levels and a wire) and, in the L0, the RAM's enable and
  address multiplexer (2 levels, then the 50 ps setup) add about 0.35 ns: about 1.1 ns.
* Data path: the RAM's 218 ps, then the 3:1 multiplexer of RAM, line buffer and L1 beat (2
  levels); its select comes from the line-buffer line compares (27 bits, flops only, about 0.4
  ns with the present bits) and is ready before the RAM data. With the core's fetch-buffer write
  and a wire, about 0.8 ns. The tag compare does not select data: it only qualifies
  ``fetch_rsp_valid_o`` (about 0.75 ns).
* Critical-block forwarding: the L1 beat comes from L1 flops through the way multiplexer and the
  fill/hit multiplexer (RAM data: 218 ps plus 3 levels), crosses to the slot (a wire of about
  0.15 ns) and passes the beat's block select and the 3:1 multiplexer: about 0.85 ns.

``dl_l1``, the lookup stage. The L1 does not select data in the cycle of its tag compare: a hit
enters the hit queue and its way's RAM is read from the next cycle on, so the compare is
followed only by control (queue, MSHR, park buffer, ready):

* Longest path: ``lk_req_q`` set, 128:1 multiplexer of the tag and valid flops of every way (7
  levels, and about 6 levels of buffering: one set bit drives about 5,000 multiplexer inputs),
  20-bit compare (4 levels), hit (2), hit/join/allocate/park decision and ``lk_ready`` (4),
  arbiter ready and park retry (2), ``l0_req_ready_o`` (1), the wire to the slot (about 0.15
  ns), and in the L0 the request-register and tag-state next state (2 to 3 levels, the
  withdrawal of a replaced request being one multiplexer level of it): about 1.6 ns of 2.5.
  The way reservation (MSHR and hit-queue set compares) and the victim choice run beside the
  tag compare from flops and are shorter.
* Hit data: the way RAM's 218 ps, way multiplexer and response multiplexer (3 levels), then
  the L0's forwarding path above.
* MSHR side: the R beat is registered before anything uses it; the AR comes from a register.
  The data-RAM writer's choice and its priority come from registers (received and written bits,
  the fill register, the held-write flag); the hit reader's response-path hold uses
  ``r_valid`` and ``r.id`` through a multiplexer of registered waiter bits, where the hold it
  replaces used ``r_valid`` alone.

Late inputs in the cluster. Inside the cluster a core's fetch request valid is gated by the hold
of the redundancy unit and a response beat comes from the master port's R crossing through the
L1, so both arrive later than the unit run's 30 % budget (*Implementation*, *The cluster as one
design*, Third run: the fetch request into the refill registers missed by 50.5 ps, the R
crossing into the refill state by 40.2 ps). The paths behind them are kept short: the lookup
address loads whenever the port is ready, the tag flops load during a line's write from its
second block on (above), a free request tag's line loads whenever one is free (the lookup's
line on a miss, else the prefetch's: the kill and the response select only), and the response
tag meets flags computed from registers per request tag (live, last beat due) and per line
buffer (filling for that tag, complete once a given beat arrives) through its decode and one
AND-OR. Measured with OpenSTA on the netlists of ``make synth-dl_l0`` (2026-12-19, before and
after, the unit's inputs at 750 ps): from ``fetch_req_valid_i`` to registers 815 endpoints
before (the 704 tag flops among them, worst +1,233.5 ps at the RAM address, +1,283.3 ps at the
tags), 81 after (worst +1,352.3 ps); from ``fetch_kill_i`` to the request tags' lines +1,302.2
ps before, +1,386.4 ps after; from ``l1_rsp_valid_i`` to the request-tag state +1,197.7 ps
before, +1,231.4 ps after, the request tags' lines no longer reached. Two paths got longer in
that netlist: the response into the line-buffer state through the lookup's answer, the port's
ready and the RAM write (+1,211.4 ps before, +1,111.5 ps after), and the unit's worst path, a
response beat to ``fetch_rsp_o`` (+542.3 ps before, +499.7 ps after). The cluster has not been
timed with these changes.

If synthesis finds the L1 lookup path too long, the tag read can move into the arbitration cycle
(the granted request's set read into a register, with the allocation of the previous lookup
forwarded into it) without changing the L0/L1 protocol.

Assertions
----------

``dl_l0``: request valid until ready and payload stable unless a demand replaces it (L1 port);
at most one answer per accepted fetch; no beat for a tag that is not in flight; at most one live
request per line (pairwise over the live tags); line buffers hold distinct lines; one line
buffer per beat.
``dl_l1``: at most one way hits; a hit never matches a live MSHR; at most one live MSHR per
line; no lookup joins an MSHR twice for the same slot, or after its first beat; R beats only for
allocated MSHRs whose first AR was sent, ``r.last`` on the counted last beat of each burst;
``ar_valid`` and the AR stable until ready; the AR does not cross 4 KiB and stays in its line;
a second burst only after the first; each fill beat is new to its MSHR; the writer writes only
received (or arriving), unwritten beats, never the line of a queued or active hit read, a way
RAM takes one request per cycle, and a write with priority always goes; an MSHR completes only
with every beat received and written; hit queue and park buffer no push when full
(unless the head leaves in the same cycle); a change of places pops the park buffer's head; a
lookup that could allocate while no parked miss waits for an MSHR allocates; parked entries
with the claim form the front of the park buffer;
the victim is never a reserved way; after a hit or an allocation the pseudo-LRU state does not
name the way just used as the set's victim; a refill beat and a hit beat never share a slot's
response port in one cycle; L0
requests valid until ready, a change only to a demand request.

Limitations
-----------

* The L0 is direct-mapped; two hot lines with the same index thrash.
* A lookup that cannot complete and finds the park buffer full (three misses waiting for an
  MSHR or a refill) stalls the L1 lookup stage for every slot (head-of-line); so do a full hit
  queue and a set whose ways are all reserved.
* The allocation order holds among the misses that wait for an MSHR in the park buffer and the
  lookup stage; a request still in an L0's request register is not yet seen, so a younger
  request of another slot that the arbiter grants first is older to the L1. A lookup allocates
  out of order when the park buffer is full and its head waits for the refill of its own line
  (the lookup stage does not wait for the park buffer).
* Under a miss-only load the L1 is bound by its MSHRs: at most ``L1Mshrs`` refills in flight,
  so the refill rate is ``L1Mshrs`` lines per fabric round trip.
* The lookup-stage ready to the arbiter is combinational from the tag compare; at 400 MHz this
  is the L1's longest path (tag flops, set multiplexer, 20-bit compare, MSHR match, arbiter),
  estimated above, not yet timed.
* A refill whose critical beat is not beat 0 takes two AXI bursts (two ARs on the fabric's AR
  channel and its regulator) where a WRAP burst would take one; the fabric master accepts INCR
  only from burst sources.
* A lookup of a line whose refill has accepted its first beat waits for the whole refill and
  its writes (parked), although the beats it needs may already be in the MSHR's line buffer: the
  line buffer is not a hit source.
* The line becomes valid one cycle later than when beats were written in their fill cycle
  (completion is a registered condition), and an MSHR stays busy until its beats are written.
