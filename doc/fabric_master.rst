Fabric master
=============

``dl_fabric_mst`` is the master side of ``dl_fabric``. It merges every source of fabric traffic
onto the AXI4 master port: the L1 refill burst source, the DMA burst sources, one uncached word
source per core slot and the debug module's word source. It remaps AXI IDs, regulates each
source with a token bucket that drives AxQOS, arbitrates the address channels by AxQOS with
aging and round-robin, keeps per-class counters, and crosses all five channels from clk_core to
clk_fabric. This document specifies the module, its submodules and its registers.

.. contents::
   :local:

Structure
---------

::

   clk_core                                                              | clk_fabric
   refill (dl_src) ---------------------+                                |
   DMA c (dl_src) ----------------------+--> regulators --> AR arbiter --+-> async FIFO --> AR
   core slot k --> dl_fabric_word_src --+    (AxQOS)        AW arbiter --+-> async FIFO --> AW
   debug -------> dl_fabric_word_src ---+                   W order -----+-> async FIFO --> W
                R, B routed back by ID <------------------------------------ async FIFO <-- R
                                                                      <--- async FIFO <-- B
   register target (PageFabric) --> dl_fabric_mst_regs (settings, counters)

============================  ==================================================================
module                        function
============================  ==================================================================
``dl_fabric_mst``             source table, ID remap, W order, response routing, assertions
``dl_fabric_word_src``        one data-port word source as a single-beat AXI source
``dl_fabric_regulator``       token bucket of one source, its AxQOS for AR and AW
``dl_fabric_mst_arb``         arbiter of one address channel: aging, AxQOS, round-robin
``dl_fabric_mst_regs``        register target: aging limit, regulator settings, class counters
``dl_fabric_mst_cdc``         five ``dl_fifo_async``, one per AXI channel
============================  ==================================================================

Sources
-------

Source index order (it is also the order of the regulator registers):

=========================================  ===================  ======================
index                                      source               kind
=========================================  ===================  ======================
0                                          L1 refill            burst, read only
1 .. DmaChannels                           DMA channel 0 ..     burst, read and write
1 + DmaChannels .. DmaChannels + NumCores  core slot 0 ..       word
1 + DmaChannels + NumCores                 debug module         word
=========================================  ===================  ======================

flow-offload: 12 sources (refill, DMA 1-4, core slots 5-10, debug 11); board-mgmt: 6 (refill,
DMA 1, core slots 2-4, debug 5).

Burst sources use the ``dl_src_req_t`` / ``dl_src_resp_t`` structs of ``DL_CLUSTER_TYPEDEFS``:
AXI4 with the master data width, the full 40-bit address and a 4-bit local ID. They issue INCR
bursts of at most 16 beats that do not cross a 4 KiB boundary (asserted), and use local IDs 0-7
(the refill: the MSHR index; a DMA channel: its read ID, which may carry two bursts). Their
AxQOS is ignored: the regulator drives it. A burst source must accept R and B beats for its IDs without waiting on
other channels: an R or B beat at the head of the crossing waits for its source's ready and
holds back every later beat (the L1 and the word sources are always ready).

Word sources follow the data-port protocol of ``dl_data_req_t`` / ``dl_data_rsp_t``: request
valid/gnt, no cancel, at most one access outstanding, one response per grant.

Ports
-----

Parameters: ``Cfg``; ``src_req_t`` / ``src_resp_t`` (``dl_src_req_t`` / ``dl_src_resp_t``),
``mst_req_t`` / ``mst_resp_t`` (``dl_mst_req_t`` / ``dl_mst_resp_t``) and the master channel
structs ``aw_chan_t``, ``w_chan_t``, ``b_chan_t``, ``ar_chan_t``, ``r_chan_t``
(``dl_mst_*_chan_t``), ``data_req_t`` / ``data_rsp_t``, ``reg_req_t`` / ``reg_rsp_t``.

=========================  ====  ==============================  ===================================
port                       dir   type                            meaning
=========================  ====  ==============================  ===================================
*clk_core domain*
``clk_i``, ``rst_ni``      in    1                               core clock, its reset
``fabric_upper_bits_i``    in    [AxiAddrBits-32:0]              address bits 39..31 of word
                                                                 accesses
``refill_req_i``           in    src_req_t                       L1 refill burst source
``refill_rsp_o``           out   src_resp_t
``dma_req_i``              in    src_req_t [DmaChannels]         DMA burst sources
``dma_rsp_o``              out   src_resp_t [DmaChannels]
``core_req_valid_i``       in    [NumCores]                      core-slot word sources
``core_req_i``             in    data_req_t [NumCores]
``core_gnt_o``             out   [NumCores]                      high while the source is idle
``core_rsp_valid_o``       out   [NumCores]                      one cycle per response
``core_rsp_o``             out   data_rsp_t [NumCores]
``dbg_req_valid_i``        in    1                               debug word source, as above
``dbg_req_i``              in    data_req_t
``dbg_gnt_o``              out   1
``dbg_rsp_valid_o``        out   1
``dbg_rsp_o``              out   data_rsp_t
``reg_req_valid_i``        in    1                               register target, request
``reg_req_i``              in    reg_req_t                       valid/ready
``reg_req_ready_o``        out   1
``reg_rsp_valid_o``        out   1                               response valid/ready
``reg_rsp_o``              out   reg_rsp_t
``reg_rsp_ready_i``        in    1
*clk_fabric domain*
``clk_fabric_i``           in    1                               fabric clock
``rst_fabric_ni``          in    1                               its reset (asserted with
                                                                 ``rst_ni``)
``mst_req_o``              out   mst_req_t                       AXI4 master port
``mst_resp_i``             in    mst_resp_t
=========================  ====  ==============================  ===================================

Word sources
------------

``dl_fabric_word_src`` grants a request while idle (``gnt`` is registered state, no path from
the request). After the grant:

* a load sends one AR; a store sends one AW and one W, each held with a stable payload until
  its ready; ID 0, ``len`` 0 (one beat), ``burst`` INCR, ``cache`` 0 (device non-bufferable),
  ``prot`` 0;
* ``size`` and the low address bits come from the byte enables: one byte (``size`` 0, byte
  offset of the enabled byte), a half word (``be`` 0011 or 1100: ``size`` 1, offset 0 or 2) or a
  word (``size`` 2, offset 0); ``be`` 0 is treated as a word;
* the address is ``{fabric_upper_bits_i, addr[30:2], offset}``; W carries the store data in
  every 32-bit lane and the strobes of ``be`` in the lane ``addr[3:2]`` (128 bits) or
  ``addr[2]`` (64 bits);
* the R or B beat is registered and answered in the next cycle: ``rdata`` is the lane of the
  addressed word, ``err`` is 1 for SLVERR or DECERR;
* an AMO (``amo != AmoNone``) is answered ``err`` the cycle after its grant, with no AXI access.

Grant to response: at least the two crossings and the memory latency. The source is idle again
the cycle after its response.

Master ID
---------

The 6-bit master ID is ``{source kind, source index, local ID}``:

==================  ======================  =============================  ==========
source              ID bits 5..0            values                         range
==================  ======================  =============================  ==========
DMA channel *c*     ``1 c1 c0 s2 s1 s0``    channel *c* 0-3, read ID       0x20-0x3F
                                            *s* 0-7 (local ID)
L1 refill           ``0 1 0 m2 m1 m0``      MSHR *m* 0-7 (local ID)        0x10-0x17
core slot *k*       ``0 1 1 k2 k1 k0``      slot *k* 0-7                   0x18-0x1F
debug module        ``0 0 0 0 0 0``                                        0x00
==================  ======================  =============================  ==========

The map is one to one, so the AXI rule "responses in order per ID" on the master port gives
order per local ID at every source. R and B beats are routed back by decoding the ID; the
local ID is restored (0 for word sources). A beat whose ID no source uses is dropped (asserted
never to happen).

Arbitration
-----------

AR and AW have one arbiter each (``dl_fabric_mst_arb``). Requests are the sources' ``ar_valid``
(``aw_valid``). A source that has requested for at least ``AGE_LIMIT`` cycles without a grant is
*aged* (``AGE_LIMIT`` 0 disables aging). The rank of a request is 31 when it is aged and its
AxQOS (0-15) otherwise, so aged requests rank above every AxQOS and equal to each other. The
highest rank wins; requests of equal rank share round-robin (``dl_rr_arb``). The highest rank
is found flat, without a chain of comparators: a request is at the top rank when it is aged,
or, when no request is aged, when no other request has a higher AxQOS (one comparison per pair
of sources, all in parallel, then one OR per source). A source's AxQOS is its QOS_IN while its
request is in profile and its QOS_OUT otherwise (*Token-bucket regulators*); the four
comparisons of each pair (each source in or out of profile) are made from the SRC_CTRL settings
alone, and the in-profile bits of the cycle's requests only select one of them. A source's wait
counter counts its cycles of waiting, saturates at 65,535 and clears at its grant (or when it
stops requesting); the granted source's count is the wait reported to the counters.

Every source is granted eventually: a waiting source becomes aged after ``AGE_LIMIT`` cycles,
and aged sources share round-robin, so an aged source waits at most for the other aged sources,
one grant each.

A grant is presented to the crossing only while that FIFO is ready, and the source's
``ar_ready`` / ``aw_ready`` is its grant in such a cycle; so the channel into the crossing never
shows an unstable valid. An AW is granted only when the W-order FIFO (eight entries) has room;
it records the source. W beats are taken only from the source at the head of the W-order FIFO
(the head leaves with its ``w.last``), so W follows AW order. W can cross one cycle after its
AW at the earliest.

Token-bucket regulators
-----------------------

Each source has a ``dl_fabric_regulator``. Tokens are counted in 1/256 beat. The bucket level
*L* of a cycle is a register (``SRC_TOKENS``). A request of *n* beats (``len + 1``) is *in
profile* in a cycle when *L* >= 256 *n*; it then carries ``QOS_IN``, else ``QOS_OUT``, as its
AxQOS, both into the arbiter and on the master port. At the end of a cycle in which the source
was granted *g* beats (an AR, an AW, or both), the level becomes

  *L'* = min(256 ``BUCKET``, max(0, *L* - 256 *g*) + ``RATE``)

so the grants take their beats first and the cycle's gain comes after, capped at the bucket.
With the regulator disabled (reset state), every request is in profile and carries ``QOS_IN``,
and the level is held at 256 ``BUCKET`` (the bucket is full when the regulator is enabled).

Implementation: *L* >= 256 *n* is evaluated as "the whole beats of *L* exceed ``len``" (no
adder between the request and its AxQOS); the regulator gives this in-profile flag to the
arbiters beside the AxQOS (*Arbitration*). The next level is computed for each of the four
outcomes of the cycle (no grant, AR, AW, both) from *L*, the request lengths and the settings,
with the cap compared as *L* - 256 *g* > 256 ``BUCKET`` - ``RATE`` beside the addition; the
grants, which come late from the arbiters, only select among the four. The rule above is
unchanged.

Class of a request: its AxQOS mapped onto the cluster's QoS classes (class 0 is the urgent
class):

=============  ====================================  ====================
AxQOS          flow-offload (4 classes)              board-mgmt (2 classes)
=============  ====================================  ====================
12-15          class 0 (urgent)                      class 0 (urgent)
8-11           class 1                               class 0 (urgent)
4-7            class 2                               class 1
0-3            class 3                               class 1
=============  ====================================  ====================

Registers
---------

Page ``PageFabric`` (0x7) of the peripheral window; offsets inside the page. Accesses are 32-bit
words; writes honour the byte enables. An offset outside the map answers ``err``; writes to
read-only registers are ignored. Reset values in the last column.

================  ===========  ====  ==============================================  =========
offset            name         type  fields                                          reset
================  ===========  ====  ==============================================  =========
0x000             INFO         RO    [4:0] sources, [10:8] classes, [23:16] master   config
                                     data bytes
0x004             CTRL         WO    [0] write 1: clear every class counter          0
                                     (reads 0)
0x008             AGE_LIMIT    RW    [15:0] cycles of waiting before a source is     0x40
                                     aged; 0: no aging
0x100 + 0x10 * i  SRC_CTRL     RW    [0] regulator enable, [11:8] QOS_IN,            see below
                                     [15:12] QOS_OUT
0x104 + 0x10 * i  SRC_RATE     RW    [11:0] tokens per cycle in 1/256 beat           0x100
0x108 + 0x10 * i  SRC_BUCKET   RW    [7:0] bucket size in beats                      0x10
0x10C + 0x10 * i  SRC_TOKENS   RO    [15:0] bucket level, 8 fractional bits          256 x
                                                                                     SRC_BUCKET
                                                                                     (0x1000)
0x200 + 0x10 * c  CLS_GRANTS   RO    [31:0] AR and AW grants of class *c*            0
0x204 + 0x10 * c  CLS_STALLS   RO    [31:0] cycles with a request of class *c*       0
                                     waiting ungranted (AR or AW)
0x208 + 0x10 * c  CLS_MAXWAIT  RO    [15:0] longest wait, in cycles, of a granted    0
                                     request of class *c*
================  ===========  ====  ==============================================  =========

*i* is the source index (table *Sources*), *c* the class (0 .. NumClasses-1). SRC_CTRL resets to
enable 0, QOS_OUT 0 and QOS_IN 8 for the refill and the core slots, 4 for DMA channels and the
debug module. Counters wrap at 32 bits; CLS_MAXWAIT saturates at 16 bits. The class of a grant
or a stall is that of the AxQOS the request carries in that cycle. The counters lag the
events by one cycle: the events of cycle *t* (each source's request, accepted grant and class,
and the wait of each channel's granted source) are registered at edge *t* and counted at edge
*t + 1*, so a read accepted in cycle *r* returns the events of cycles up to *r - 2*. A clear
written in cycle *c* also drops the registered events, so afterwards the counters hold the
events of cycles *c + 1* and later. The register port answers
one request at a time: the response is valid the cycle after the request and held until
``reg_rsp_ready_i``; ``reg_req_ready_o`` is low meanwhile. ``try_only`` is ignored (nothing
blocks).

Clock crossing
--------------

``dl_fabric_mst_cdc`` puts each channel through a ``dl_fifo_async`` with two synchronizer flops
per pointer bit: AR, AW and B four entries, W and R eight. The AXI master port (``mst_req_o``,
``mst_resp_i``) is entirely in clk_fabric: its valids and payloads come from FIFO outputs and
are stable until ready; the R and B FIFOs take a beat whenever they are not full.

Depth of R: the R FIFO is written at clk_fabric (2.0 ns) and read at clk_core (2.5 ns), and
must let the core side take one beat every core cycle. A slot freed by a pop reaches the writer
after the read pointer's synchronizer: up to one fabric cycle of phase plus two flops, 3 x 2.0 =
6.0 ns. The writer fills it at the next fabric edge (2.0 ns). The new write pointer reaches the
reader after up to one core cycle of phase plus two flops, 3 x 2.5 = 7.5 ns. The round trip,
15.5 ns, is 6.2 core cycles, so the FIFO needs at least seven entries in flight for the reader
never to find it empty while the slave streams; eight (the next power of two) are used. W is the
mirror case (written at clk_core, read at clk_fabric): 2.5 + 6.0 + 7.5 = 16 ns at most, 6.4 core
cycles, also eight. AR, AW and B carry one item per burst (a refill is two beats at 128 bits);
four entries cover the address rate. The fabric must deliver R beats at 400 M beats per second
at least; at one beat per fabric cycle it delivers 500 M.

Latency added by the crossing: about three destination cycles per direction, so a read sees
roughly three fabric cycles on AR and three core cycles on R beyond the memory latency.

Measured (``make perf_fabric_stream``, the ``fabric_mst_stream`` test at flow-offload, clk_core
2.5 ns and clk_fabric 2.0 ns, 16-byte beats, memory always ready with a latency of one fabric
cycle): R 1.000 beat per core cycle and W 1.000 beat per core cycle across the crossing; the
test requires at least 0.95. The same test at board-mgmt (``make test_fabric_mst_stream_bm``,
8-byte beats) also measures 1.000 each way.

Timing at 400 MHz
-----------------

Measured with ``make synth-dl_fabric_mst`` (flow-offload, ASAP7 slow corner, clk_core 2.5 ns,
clk_fabric 2.0 ns, unplaced netlist, the port budgets of the implementation document: 30 % of
the period as input delay and 30 % as output delay, so a path from an input to an output has
40 % of the period, 1.0 ns): 45,680 cells, 5,815 um2, 5,297 flip-flops, worst setup slack
+41.9 ps, no failing endpoint. The worst paths are input to output, from a burst source's
request to a burst source's ``ar_ready`` / ``aw_ready`` (``dma_req_i`` -> ``refill_rsp_o``, 18
logic levels, +41.9 ps; ``dma_req_i`` -> ``dma_rsp_o`` +55.1 ps). Input to register: +636.2
ps; register to register: +1698.5 ps; the clk_fabric side and the crossings meet timing by
999.6 ps and more.

* Address-channel grant. The longest path is a burst source's ``len`` -> the in-profile test
  of its regulator (the whole beats of the level against ``len``, an 8-bit compare) -> the
  selection among the four precomputed AxQOS comparisons of each pair of sources -> one OR per
  source (the top-rank vector) -> the round-robin search of ``dl_rr_arb`` -> the grant, which
  is the source's ready in the same cycle (*Arbitration*) and which multiplexes the payload
  into the crossing's FIFO (an AND-OR by the one-hot grant). The pair comparisons depend only
  on the SRC_CTRL settings, so the 4-bit comparators are off the path (the former structure,
  AxQOS selected first and then compared, failed by 20.4 ps on this path; the comparisons cost
  about 2,500 cells).
* The per-class counters are off this path: the events are registered and counted one cycle
  later (*Registers*). The token buckets are off it as well: the next level is computed for
  the four grant outcomes in parallel and the grant only selects (*Token-bucket
  regulators*).
* The ready of a burst source stays its grant of the same cycle, decided among the requests of
  that cycle with the AxQOS of that cycle (*Arbitration*), as the tests check at the source
  ports (strict AxQOS order of the cycle, the AxQOS and the counters of the grant cycle). A
  registered ready (a ``dl_spill_reg`` in front of the arbiter for each burst source and
  channel) would cut the path altogether, at one cycle of latency from a burst source's request
  to its grant, with the arbitration, the AxQOS and the counters applied at the stage's output;
  that changes the *Arbitration* and *Registers* sections and the test bench's models, and it
  is not needed at this budget. At the cluster top the paths are shorter than at the unit's
  generic budget: ``dl_dma`` and the L1 drive every AR and AW field from a register. With the
  precomputed comparisons every fabric-master test passed again at both presets (``make
  test_fabric_mst_random``, ``_random_slowfab``, ``_random_fastfab``, ``_random_ratio``,
  ``_random_bm``, ``_regs``, ``_regs_bm``, ``_arb``, ``_arb_bm``, ``_counters``,
  ``_counters_bm``, ``_stream``, ``_stream_bm``; 2026-12-19).

About 100 ps of the worst path are buffers after the grant, which drives the regulator's
selects, the counters' event registers and the port; the word sources start from their own
registers.

Assertions
----------

* Burst sources: AR and AW INCR, ``len <= 15``, not across 4 KiB
  (``addr[11:0] + (len + 1) << size <= 4096``), local ID below 8; AR, AW and W valid and payload
  stable until ready at every source.
* Master port (clk_fabric): AR, AW and W valid and payload stable until ready, ``len <= 15``.
* One response per request: a count of outstanding reads and writes per master ID (clk_core
  side); no R or B for an ID without an outstanding request; the ID remap round-trips.
* Arbiters: grant one-hot, only to requesters, a grant whenever there is a request.
* Word sources: AR, AW, W stable; no R or B while not waiting; an AMO answers ``err``.
* Register target: response stable until ready; accepted grants one-hot.
* The common cells assert their own rules (FIFO overflow and underflow, handshakes).

Limitations
-----------

* An R or B beat for a source that is not ready blocks every later beat of that channel
  (head-of-line). DMA channels must reserve room for their outstanding read data.
* The AxQOS of a waiting request can change when its bucket refills; the grant and the master
  port carry the value of the grant cycle.
* Word accesses are strongly ordered per source by construction (one outstanding) and not
  across sources.
