DMA (``dl_dma``) microarchitecture
==================================

``dl_dma`` moves data between the fabric (AXI master port) and the scratchpad, in either
direction, and from one place to another in the same region. Software writes descriptors through
the register page ``PageDma`` into one descriptor FIFO per channel; each descriptor is a 1D or 2D
transfer at any byte alignment of source and destination, and ends with one entry in the
channel's completion FIFO, one pulse on the channel's event line and, where enabled, the host
interrupt. The requirements' *DMA* unit and the architecture's *DMA and fabric* section are the
source of this document; the unit boundaries are those of *Unit interfaces* (Fabric source
ports, Scratchpad, Register bus, Event lines and host interrupt sources).

.. contents::
   :local:

Summary
-------

* ``Cfg.DmaChannels`` channels (4 flow-offload, 1 board-mgmt), each a fabric burst source of
  ``dl_fabric`` (source index ``1 + ch``) and a user of the shared DMA word ports of ``dl_spm``
  (``Cfg.DmaWordPorts``: 4 flow-offload, 2 board-mgmt, one 32-bit word each per cycle).
* A *beat* is ``BeatBytes = Cfg.MstDataBits / 8`` bytes (16 flow-offload, 8 board-mgmt). The
  configuration check makes ``DmaWordPorts * 4 = BeatBytes``, so one beat-aligned beat of the
  scratchpad is one word on each DMA word port: both sides of the datapath move one beat per
  core cycle.
* Per channel: descriptor FIFO (4 entries), completion FIFO (8 entries), a read capacity of
  ``Cfg.DmaBursts`` full bursts (8 / 2): a reorder buffer of ``DmaBursts x 16`` beats whose
  credit is counted in beats, and ``DmaBursts`` local read IDs with up to two bursts outstanding
  on each (*Bursts in flight*, below); up to ``Cfg.DmaBursts`` write bursts in flight, a
  realigning datapath, a QoS class for its scratchpad requests, and a token bucket (its fabric
  source regulator, *QoS class and token bucket*).
* Up to five descriptors are in flight per channel (the current one and up to four loaded
  behind it): the reads of later descriptors start while the writes of the current one drain
  (fabric-to-scratchpad descriptors, *Descriptor sequencing and overlap*), with completions in
  push order and a status of its own for each.
  Inside a descriptor, row generation, burst issue, response handling, realignment and writes
  run as a pipeline with credits and FIFOs, and every row of a 2D transfer overlaps the others.

Files and modules
-----------------

File list: ``rtl/dma/dma.f`` (reads ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``; simulation and
lint add ``rtl/common/tech_models.f``). Lint wrapper: ``lint/dl_dma_lint.sv``, registered by
the make fragment ``dv/dma_lint/unit.mk``; the unit's tests have their own fragment under
``dv/dma``.

=====================  ===========================================================================
module                 function
=====================  ===========================================================================
``dl_dma_pkg``         descriptor, row and status types, register offsets, status codes
``dl_dma``             top: register target, channels, scratchpad port engine, host interrupt
``dl_dma_regs``        register target: staging registers per requester, push, channel control,
                       status, completion FIFO head and pop
``dl_dma_chan``        one channel: wiring of its descriptor sequencer and pipeline, its AXI
                       burst source
``dl_dma_seq``         descriptor sequencer of one channel: descriptor FIFO (queued and loaded
                       descriptors), push credits, the descriptors in flight and their sequence
                       numbers, channel state (run, drain, stop, abort, discard), error
                       attribution, completion FIFO and events
``dl_dma_rowgen``      rows of the active descriptor: addresses, region checks, beat counts,
                       shift and strobes of each row
``dl_dma_rd``          read side: bursts of each row (16 beats, 4 KiB, row end) against the
                       buffer's beat credit, AXI AR, scratchpad read beats, R error detection
``dl_dma_buf``         reorder buffer: a ring of beats allocated per burst, read IDs and their
                       outstanding bursts, in-order read-out
``dl_dma_realign``     realigner: source beats to destination beats with byte strobes, burst
                       boundaries of the destination
``dl_dma_wr``          write side: AW and W of fabric destinations (B counting, errors), the
                       scratchpad write-beat FIFO
``dl_dma_spm``         scratchpad port engine, shared by the channels: one beat per cycle onto the
                       word ports, per-port request FIFOs, response routing, read-beat assembly
=====================  ===========================================================================

Ports of ``dl_dma``
-------------------

Parameters: ``Cfg`` (``dl_pkg::dl_cfg_t``); ``src_req_t`` / ``src_resp_t`` (the ``dl_src_req_t``
/ ``dl_src_resp_t`` of ``DL_CLUSTER_TYPEDEFS(Cfg)``, checked by width); ``spm_req_t`` /
``spm_rsp_t`` (``dl_pkg::dl_spm_req_t`` / ``dl_spm_rsp_t``); ``reg_req_t`` / ``reg_rsp_t``
(``dl_pkg::dl_reg_req_t`` / ``dl_reg_rsp_t``). ``UpperBits = Cfg.AxiAddrBits - 31``.

==========================  ====  ===========================  ======================================
port                        dir   type                         meaning
==========================  ====  ===========================  ======================================
``clk_i``                   in    logic                        clk_core
``rst_ni``                  in    logic                        asynchronous reset, active low
*register target, PageDma*
``reg_req_valid_i``         in    logic                        request valid/ready
``reg_req_ready_o``         out   logic
``reg_req_i``               in    reg_req_t
``reg_rsp_valid_o``         out   logic                        response valid/ready, the cycle
``reg_rsp_ready_i``         in    logic                        after acceptance at the earliest
``reg_rsp_o``               out   reg_rsp_t
*fabric burst sources*
``fabric_upper_bits_i``     in    [UpperBits-1:0]              AXI address bits 39..31 of fabric
                                                               accesses (cluster control)
``fab_req_o``               out   src_req_t [DmaChannels]      channel ``ch``'s AXI source
``fab_rsp_i``               in    src_resp_t [DmaChannels]
*scratchpad word ports*
``spm_req_valid_o``         out   [DmaWordPorts-1:0]           request (valid/gnt), from registers
``spm_req_o``               out   spm_req_t [DmaWordPorts]
``spm_gnt_i``               in    [DmaWordPorts-1:0]           combinational grant
``spm_cancel_o``            out   [DmaWordPorts-1:0]           always 0
``spm_rsp_valid_i``         in    [DmaWordPorts-1:0]           the cycle after each grant
``spm_rsp_i``               in    spm_rsp_t [DmaWordPorts]
*events and interrupt*
``event_o``                 out   [DmaChannels-1:0]            one-cycle pulse per completion entry
                                                               (event line ``EvLineDma0 + ch``)
``irq_host_o``              out   logic                        host interrupt source
                                                               ``HostIrqDma`` (level, registered)
==========================  ====  ===========================  ======================================

Fabric source rules kept by every channel (fabric-master document, Sources): INCR bursts of at
most 16 beats, full beat size (``size = log2(BeatBytes)``), beat-aligned addresses, never across
4 KiB; local read IDs 0 .. ``DmaBursts - 1`` (taken in turn, at most two bursts outstanding on
each, and at most ``DmaBursts x 16`` read beats outstanding), local write ID 0; ``qos``,
``lock``, ``region``, ``user`` 0; ``cache`` ``4'b0010`` (normal non-cacheable), ``prot`` 0;
``r_ready`` and ``b_ready`` always 1 (room for every read beat is reserved before its AR is
sent); AR and AW valid and payload come from registers and hold until ready; an AW is sent only
when every W beat of its burst is already buffered, so W never stalls the fabric's W order. The
AXI address is ``{fabric_upper_bits_i, addr[30:0]}`` of the core-view address.

Scratchpad port rules: request valid and payload come from registers (the head of a per-port
FIFO); an ungranted request stays; ``spm_cancel_o = 0``; ``spm_req_o.req.amo = AmoNone``; reads
have ``be = 4'hF``; ``qos_class`` is the class of the channel the word belongs to; the
scratchpad uses ``addr[SpmAddrBits-1:0]``. Word port ``p`` carries word ``p`` of every beat
(address bits ``[log2(BeatBytes)-1:2] = p``).

Descriptor
----------

A descriptor is the contents of the pushing requester's staging registers at the push:

==============  ======  ===================================================================
field           bits    meaning
==============  ======  ===================================================================
``SRC``         32      core-view byte address of the first source byte (any alignment)
``DST``         32      core-view byte address of the first destination byte (any alignment)
``ROW_BYTES``   24      bytes per row, 1 .. 2^24 - 1
``ROWS``        16      rows, 1 .. 65,535 (1 is a 1D transfer; the strides are then unused)
``SRC_STRIDE``  32      byte distance between the first bytes of two consecutive source rows
``DST_STRIDE``  32      the same at the destination
``TAG``         16      written with the push (PUSH.TAG), returned in the completion entry
==============  ======  ===================================================================

Row ``r`` (``0 <= r < ROWS``) copies ``ROW_BYTES`` bytes from ``SRC + r * SRC_STRIDE`` to
``DST + r * DST_STRIDE``, address arithmetic modulo 2^32 (a stride of ``2^32 - k`` steps down
by ``k``). Rows are transferred in order of their reads; writes of different rows may complete
in any order; overlapping source and destination ranges give unspecified destination data.

Regions and direction. The region of an address is ``dl_pkg::dl_decode_region``. The source
kind of a descriptor is the region of row 0's first source byte, the destination kind that of
row 0's first destination byte: each is *fabric* or *scratchpad*, so the four directions are
fabric to scratchpad, scratchpad to fabric, scratchpad to scratchpad and fabric to fabric. A row
is *legal* when its first and last source bytes lie in the source kind's region and its first
and last destination bytes lie in the destination kind's region. The first illegal row ends
the descriptor: rows before it are transferred in full, nothing of it or after it is read or
written, and the status is READ_ERROR (source side illegal) or WRITE_ERROR (destination side
illegal; the source side is checked first) with the REGION flag. A hole or a peripheral address
is therefore never accessed. Fabric addresses become ``{fabric_upper_bits_i, addr[30:0]}``.

Registers (page ``PageDma``, 0x1020_6000)
-----------------------------------------

Module ``dl_dma_regs``. Request valid/ready, one access at a time: the response is valid the
cycle after acceptance and held until ``reg_rsp_ready_i``; ``reg_req_ready_o`` is low while a
response waits. A write takes effect in the cycle after it is accepted. Offsets without a
register answer err; writes to read-only registers are ignored; write-only registers read 0;
``try_only`` is ignored (nothing blocks). Staging registers honour the byte enables; PUSH, CMD
and DONE_POP act on a write with byte 0 enabled (``be[0]``) and ignore other writes.

The staging registers exist once per register-bus requester (``src`` of the request: each core
slot, the slave-port path, the debug module); each requester reads and writes its own, so cores
and the host build descriptors concurrently without a lock. A push copies the pushing
requester's staging registers (which keep their values) into the channel's descriptor FIFO.

==================  ============  ======  ===========  ==============================================
offset              name          access  reset        fields
==================  ============  ======  ===========  ==============================================
0x000               INFO          RO      build        [3:0] channels, [7:4] read capacity
                                                       per channel in 16-beat bursts
                                                       (``DmaBursts``), [11:8] word ports,
                                                       [15:12] descriptor FIFO depth, [19:16]
                                                       completion FIFO depth, [23:20] log2 beat
                                                       bytes
0x010               SRC           RW      0            staging: source address
0x014               DST           RW      0            staging: destination address
0x018               ROW_BYTES     RW      0            staging: [23:0] bytes per row
0x01C               ROWS          RW      0            staging: [15:0] rows
0x020               SRC_STRIDE    RW      0            staging: source row stride
0x024               DST_STRIDE    RW      0            staging: destination row stride
0x100 + 0x20 ch     CH_CTRL       RW      0000_0001    [1:0] CLASS: QoS class of the channel's
                                                       scratchpad requests; [8] IRQ_DONE_EN; [9]
                                                       IRQ_ERR_EN
0x104 + 0x20 ch     CH_PUSH       WO      0            write: push a descriptor, [15:0] TAG
0x108 + 0x20 ch     CH_CMD        WO      0            write 1: [0] ABORT, [1] RESTART, [2]
                                                       CLEAR_FLAGS (clears ERROR and PUSH_REFUSED)
0x10C + 0x20 ch     CH_STATUS     RO      0004_0000    [0] ACTIVE: a current descriptor is
                                                       being transferred or drained (others
                                                       may be loaded behind it); [1]
                                                       STOPPED; [2]
                                                       ABORTING; [3] ERROR (sticky): a descriptor
                                                       ended READ_ERROR or WRITE_ERROR; [4]
                                                       PUSH_REFUSED (sticky); [11:8] QUEUED:
                                                       descriptors in the FIFO (queued, or
                                                       loaded behind the current one:
                                                       *Descriptor sequencing and overlap*);
                                                       [15:12] DONE_COUNT:
                                                       completion entries waiting; [19:16]
                                                       CREDITS: pushes that would be accepted now
                                                       (ignoring ABORTING)
0x110 + 0x20 ch     CH_DONE_HEAD  RO      0            oldest completion entry, not removed:
                                                       [2:0] STATUS (0 when the FIFO is empty),
                                                       [3] REGION, [31:16] TAG
0x114 + 0x20 ch     CH_DONE_POP   WO      0            write: remove the oldest entry (ignored
                                                       when empty)
==================  ============  ======  ===========  ==============================================

``ch < DmaChannels``; channel blocks of absent channels answer err, and so do the unused
offsets inside a block (0x118 .. 0x11C) and between the staging registers and 0x100.

A push (CH_PUSH with ``be[0]``) is *refused* when the channel is ABORTING, when its descriptor
FIFO is full, when it has no credit, or when the staging ROW_BYTES or ROWS is 0: a refused push
queues nothing, answers ``err = 1`` (an access fault to a core, SLVERR to the host) and sets
PUSH_REFUSED. Credits: a channel has ``DoneDepth = 8`` credits; a push takes one and a
CH_DONE_POP of an entry returns one, so every queued, active or completed-but-unread descriptor
holds one. Therefore the completion FIFO can never overflow, even when an abort ends every
queued descriptor at once. CREDITS reads ``min(credits, free descriptor FIFO entries)``.

Completion status codes (CH_DONE_HEAD.STATUS, ``dl_dma_pkg::dma_status_e``):

=====  ===============  ================================================================
code   name             meaning
=====  ===============  ================================================================
0      NONE             the completion FIFO is empty (never written as an entry)
1      OK               every byte of every row was written
2      READ_ERROR       an R beat answered SLVERR or DECERR, a scratchpad read answered
                        ``err``, or a row's source range was illegal (REGION = 1)
3      WRITE_ERROR      a B response answered SLVERR or DECERR, a scratchpad write
                        answered ``err``, or a row's destination range was illegal
                        (REGION = 1)
4      ABORTED          ended by CH_CMD.ABORT
=====  ===============  ================================================================

Software view: build the descriptor in the staging registers, check CH_STATUS.CREDITS (or
count), write CH_PUSH with a tag, then wait for the event line ``EvLineDma0 + ch`` or poll
CH_STATUS.DONE_COUNT, read CH_DONE_HEAD and write CH_DONE_POP. The register offsets are in
``sw/dl_cluster_regs.h`` (``DL_DMA_*``).

Channel states and completion
-----------------------------

Module ``dl_dma_seq`` (the channel's descriptor sequencer) holds the descriptor FIFO, the
credits, the descriptors in flight, the channel state and the completion FIFO.

==============  ===============================================================================
state           behaviour
==============  ===============================================================================
``Idle``        no descriptor in flight; the oldest descriptor of the FIFO, if any, is loaded
                into the row generator in the next cycle as the current one and the channel
                enters ``Run``
``Run``         the current descriptor and up to four loaded ones in flight (*Descriptor
                sequencing and overlap*); the current one completes here when its writes are
                answered, and the channel stays in ``Run`` while a loaded one follows, or
                returns to ``Idle``
``Drain``       issue is stopped (error of the current descriptor, or abort); the channel waits
                until nothing of it is outstanding anywhere: no AR or AW waiting for ready, no
                read burst without its last R beat, no write burst without its B, no scratchpad
                word in the port engine or waiting for its response
``Done``        one cycle: the completion entry of the current descriptor is written,
                ``event_o[ch]`` pulses in the next cycle; with nothing loaded behind it every
                channel FIFO, counter, buffer pointer and the realigner are flushed
``DoneNext``    only when descriptors were loaded behind the current one at ``Done``: after an
                abort one entry per loaded descriptor, one per cycle (each with its own event
                pulse); after an error of the current descriptor they are all rolled back in one
                cycle (no entries); then the flush
``Stopped``     after a READ_ERROR or WRITE_ERROR: queued descriptors (and rolled-back ones)
                stay; RESTART returns to ``Idle``, ABORT enters ``Discard``
``Discard``     abort: each descriptor in the FIFO is removed and gets an ABORTED entry, one
                per cycle (each with its own event pulse), then ``Idle`` and ABORTING clears
==============  ===============================================================================

A descriptor whose rows are all legal completes with OK when its last destination beat has been
handed to the write side and every write of it has its response: every AXI write burst its B,
every scratchpad write its response (*Write completion*, below). Its completion entry is then
written in that cycle, in ``Run``, without a flush: the pipeline is either empty or holds only
the work of the descriptors loaded behind it. A descriptor with an illegal row completes when
the row generator has stopped at that row and the whole pipeline is idle (every row before it
realigned, written and answered), through ``Done`` with the flush. A read or write error ends
the current descriptor with that status: issue stops at once and the channel goes through
``Drain`` and ``Done``. After an error status the channel enters ``Stopped``; after OK or
ABORTED it is in ``Idle`` or ``Run`` (or ``Discard`` while an abort is pending).

Issue points that stop in ``Drain``: new rows, new read bursts (AR or scratchpad read beats),
buffer read-out into the realigner, new AW, new scratchpad write beats into the port engine.
What is already committed completes: an AR or AW whose valid is raised is held until its ready
(AXI rule), the W beats of every sent AW follow (they are buffered before the AW is sent), and
scratchpad words already in the port engine are granted and answered. Their responses are
counted, then discarded with the buffered data at the flush. So **no response is lost and no
response of a descriptor arrives after the channel has moved on**: the flush and the next
descriptor come only after every count is zero. Read data of an ended descriptor is never
written to its destination after its completion entry.

Abort (CH_CMD.ABORT): ABORTING is set; in ``Run`` the channel drains and the current descriptor
ends ABORTED (READ_ERROR or WRITE_ERROR instead if an error of it was seen before the drain
ended), then each loaded descriptor in order ends ABORTED (a loaded descriptor is still in the
descriptor FIFO, so it ends like every queued one, whatever it saw itself); then
``Discard`` gives every waiting descriptor ABORTED; in ``Stopped`` or ``Idle`` it goes straight
to ``Discard``. Every burst in flight is answered before any of these entries is written.
Pushes are refused while ABORTING. When ABORTING clears, the channel is ``Idle``, with empty
FIFOs except the completion entries, and reusable. An abort written while ABORTING is ignored.
Destination bytes of an aborted or failed descriptor are unspecified (any subset of the bytes
may have been written, each with its correct value), and so are those of a loaded descriptor
ended or rolled back while in flight.

Status precedence inside one descriptor: READ_ERROR or WRITE_ERROR when an error of it was seen
before its completion, otherwise ABORTED when an abort was accepted before its completion entry,
otherwise OK. Between errors, an error response (R, B or scratchpad ``err``) decides over an
illegal row, because the row generator runs ahead of the responses of earlier rows; among error
responses the first decides, and in one cycle a read error comes first. REGION is set only when
the status comes from an illegal row.

Host interrupt: ``irq_host_o`` (registered) is the OR over the channels of ``(IRQ_DONE_EN and
DONE_COUNT != 0) or (IRQ_ERR_EN and ERROR)``. Cluster control makes it sticky in IRQ_STATUS bit
``HostIrqDma``.

Descriptor sequencing and overlap
---------------------------------

Module ``dl_dma_seq``. The channel's *current* descriptor is the oldest one in flight: its
completion entry is the next to be written. Behind it, further descriptors may be *loaded* into
the row generator before it completes; a loaded descriptor stays in the descriptor FIFO (and
counts in QUEUED) until it becomes the current one. So at most ``DescDepth + 1`` = 5
descriptors are in flight per channel: the current one and up to ``DescDepth`` loaded ones.
Every descriptor in flight has a *sequence number* (``SeqBits = 3`` bits, counted up at every
load, so unique among those in flight) that travels with its rows, read bursts, destination
beats and scratchpad write words.

Loading. The descriptor FIFO's oldest entry not yet loaded is loaded:

* in ``Idle`` (nothing in flight), when no abort is pending: it becomes the current one and
  leaves the FIFO;
* in ``Run`` (overlap), when all of the following hold: the row generator has produced every
  row of the newest descriptor in flight and all were legal; no error of any descriptor in
  flight has been seen; no abort is pending; and both the newest descriptor in flight and the
  candidate are *fabric to scratchpad* (source region fabric, destination region scratchpad, by
  bit 31 of SRC and DST as in *Descriptor*). Then every descriptor in flight is fabric to
  scratchpad.

The overlap rule. Other directions run one descriptor at a time: with a fabric destination a
later descriptor's source could be an earlier one's destination (a chained copy), and a
scratchpad source has a round trip of a few cycles only. A fabric-to-scratchpad descriptor
reads only the fabric and writes only the scratchpad, so a later one's reads never depend on an
earlier one's writes, whatever the addresses.

Order. Each descriptor's rows follow the previous one's in both row FIFOs, its bursts follow in
the read side, and the reorder buffer is read out in allocation order, so the realigner and the
write side see a descriptor's first beat only after the previous one's last. The row generator
marks the last row of each descriptor whose rows are all legal, and the realigner marks that
row's last destination beat. *Write completion*: a fabric destination (never overlapped)
completes when its marked beat has been accepted and the write side is empty with no AW raised
and no B due. A scratchpad destination: the port engine counts each channel's write words
inside by the parity of their sequence number (the number travels with every word op to its
response); the write side counts, per parity, the descriptors whose marked beat has entered the
port engine. The current descriptor completes when that count of its parity is not zero and the
engine holds no write word of that parity. Beats enter the engine in descriptor order, so its
marked beat has entered; words of a later descriptor of the same parity can only delay its
completion, never advance it. The completion entry is written in that cycle and the oldest
loaded descriptor becomes the current one; if its own writes are complete by then it completes
in the next cycle. So completion entries are written in push order, each descriptor completes
only when its own writes are answered, and the write side moves one beat per cycle across
descriptor boundaries: a later descriptor's writes may enter the port engine while the current
one's are still answered.

Errors and their descriptor. An R beat with SLVERR or DECERR is an error of the descriptor whose
burst it answers: the reorder buffer keeps the sequence number of every outstanding burst in
its ID's queue, and an R beat belongs to the oldest burst of its ID. A scratchpad write ``err``
is an error of its word's descriptor (the engine reports write errors by sequence number); a B
error and a scratchpad read error are the current descriptor's (fabric destinations and
scratchpad sources do not overlap). An illegal row belongs to the descriptor in the row
generator (the newest in flight); nothing is loaded behind one with an illegal row.

* An error of a loaded descriptor (not the current one): the row generator and the read side
  stop issuing (every burst of the descriptors before it was sent before its own first), while
  the read-out, the realigner and the write side go on for the current descriptor only (the
  realigner takes no row of a later sequence number; the error flag is set the cycle after the
  R beat, before that beat can reach the realigner), so the descriptors before it complete
  with their own status and no byte of a failed read is written. When it becomes the current
  one, the channel drains as below.
* An error of the current descriptor: issue stops everywhere and the channel drains (``Drain``);
  the current descriptor ends with its error (``Done``); the loaded descriptors behind it (which
  may have written some of their bytes, each with its correct value) are *rolled back*
  (``DoneNext``, one cycle): they return to the queued part of the descriptor FIFO, unchanged
  and in order, without completion entries, whatever they saw themselves. The channel enters
  ``Stopped``; RESTART loads them again, each from its first row; ABORT gives them ABORTED with
  the rest of the FIFO. Software sees what it would see without the overlap: one error entry,
  the later descriptors still queued.
* Abort: the channel drains; the current descriptor's entry first (its error, else ABORTED),
  then one ABORTED entry per loaded descriptor in order (``DoneNext``, one per cycle, whatever
  it saw itself: it is still in the descriptor FIFO); then ``Discard`` for the queued ones.

Credits: every descriptor in the FIFO (queued or loaded), the current one and every completed
but unread one holds one credit, as before, so the completion FIFO still cannot overflow; the
register view (QUEUED, CREDITS, refused pushes) is the same as with one descriptor active.

The 4 KiB split is per row and burst as before: a burst never spans two rows, so never two
descriptors. The token bucket (the channel's fabric source regulator) sees one stream of AR
and AW beats from the channel: with the overlap the loaded descriptors' ARs go out while the
current one's writes drain, so the channel's AR rate is higher and its bucket empties sooner;
the regulator's rule (in profile QOS_IN, else QOS_OUT) is unchanged.

Pipeline
--------

::

   CH_PUSH -> desc FIFO -> active desc -> dl_dma_rowgen -+-> rd row FIFO -> dl_dma_rd --+--> AR ---> fabric
                                                         |           (beat credit, IDs)  +--> spm read beats -> dl_dma_spm
                                                         +-> realign row FIFO            |
   fabric R ------------------------------+---> dl_dma_buf (reorder, DmaBursts x 16 beats)
   dl_dma_spm assembled read beats -------+        | in order
                                                   v
                                   dl_dma_realign (shift, strobes, burst marks)
                                                   v
                                   dl_dma_wr --+--> AW FIFO / W FIFO (20 beats) -> AW, W -> fabric; B
                                               +--> spm write-beat FIFO -> dl_dma_spm -> word ports

Row generator (``dl_dma_rowgen``). One row per cycle while both row FIFOs have room. From the
registered start addresses of row ``r`` (``SRC + r * SRC_STRIDE`` and the destination's, kept
by adding the stride per row) it computes, with ``B = BeatBytes``, ``so = src mod B``, ``do =
dst mod B``, ``N = ROW_BYTES``:

* source beats ``Ks = (so + N + B - 1) / B`` starting at the beat-aligned source address;
* destination beats ``Kd = (do + N + B - 1) / B`` starting at the beat-aligned destination;
* ``lead = (so <= do)`` and ``shift_m1 = (so - do - 1) mod B`` (the realigner's byte shift
  less one, so that equal offsets need no extra step);
* the first strobe (bytes ``>= do`` of destination beat 0) and the last strobe (bytes
  ``<= (do + N - 1) mod B`` of destination beat ``Kd - 1``);
* the region checks of the first and last bytes (an adder for ``addr + N - 1``, then the region
  compare: fabric is ``addr[31]``, scratchpad ``addr[31:SpmAddrBits] == SpmBase[31:SpmAddrBits]``).

Divisions by ``B`` are shifts. The row goes to the read-side row FIFO (4 entries: beat address,
``Ks``) and to the realigner's row FIFO (``DmaBursts + 2`` entries: rows of one burst or less
keep up to ``DmaBursts + 2`` rows in flight).

Read side (``dl_dma_rd``). The bursts of a row: ``len = min(16, beats to the next 4 KiB
boundary, beats left in the row)``, one per cycle while the reorder buffer has credit for it:
at least ``len`` free beats, and a next read ID with fewer than two bursts outstanding. The
burst is then *allocated* (its beats of the buffer and its place in the ID's queue are taken)
in the cycle it enters the burst register, so each burst's read data has its place before the
AR is sent, and the channel always takes R. A fabric source sends the burst as an AR with the
allocated local ID. A scratchpad source sends it to its scratchpad read sequencer, which offers
one read beat per cycle to the port engine (beat address, ID, beat index). ``resp[1]`` (SLVERR,
DECERR) on any R beat is a read error. Reads outstanding: ARs sent and not yet answered by
their last beat (at most ``2 x DmaBursts``).

Reorder buffer (``dl_dma_buf``). A ring of ``DmaBursts x 16`` beats of ``MstDataBits`` in a
``dl_ram_1r1w`` (flow-offload 128 x 128 bits = 16 Kibit, two ``fakeregfile_128x64`` tiles;
board-mgmt 32 x 64 bits = 2 Kibit, flops), with a free-beat count (the read credit, in beats),
an allocation pointer, a read pointer and one *written* flag per beat.

* Allocation: a burst of ``n`` beats takes the ``n`` ring positions from the allocation pointer
  on (the pointer advances by ``n``, the free count drops by ``n``) and the next read ID in turn
  (a ring of ``DmaBursts`` IDs); its first position and length enter that ID's queue (two
  entries).
* Writes: a read beat (an R beat by its ID, or an assembled scratchpad read beat by its tag's
  ID) belongs to the oldest burst of its ID, since AXI keeps the order per ID and the port
  engine keeps the order of each channel's read beats. Each ID has a register with the ring
  position of its next beat and a counter of the beats its oldest burst has received: the beat
  is written there and its written flag set; after the burst's last beat the ID's queue pops
  and the register takes the next burst's first position. Bursts of different IDs are written
  in any order and may interleave.
* Read-out: in ring order, that is in allocation order, which is the order of the rows' source
  beats. The beat at the read pointer is available when its written flag is set (one flag
  selected by a register); one RAM read per cycle while the 4-entry output FIFO has room for it
  counting the read in flight, so the read-out sustains one beat per cycle. Each beat read
  clears its flag and gives one beat of credit back.

Bursts in flight. The configuration's bursts in flight per channel (``Cfg.DmaBursts``, the
requirements' eight for flow-offload and two for board-mgmt) set the channel's read capacity:
the reorder buffer holds that many full 16-beat bursts and the channel has that many local read
IDs. The credit is counted in beats, not in bursts, so a short burst (the tail of a row whose
source is not beat-aligned, a row shorter than 16 beats) takes only its own beats; and each ID
may carry two bursts, so that the short bursts do not run out of IDs while the buffer still has
room. Up to ``2 x DmaBursts`` ARs are therefore outstanding when bursts are short, and never
more than ``DmaBursts x 16`` beats. With eight bursts counted as bursts (one per ID, whatever
their length), a copy whose rows need a short tail burst cannot reach the requirements' DMA
target (*Performance*); this reading of the figure is this document's, and the architecture's
"up to 8 / 2 bursts in flight" is kept as the read capacity in beats.

Realigner (``dl_dma_realign``). For each row it takes ``Ks`` source beats in order and emits
``Kd`` destination beats. Step ``i`` (``0 <= i < Kd + 1 - lead``) consumes source beat ``i``
when ``i < Ks`` (otherwise it is the flush step of the row's tail and consumes nothing); with
``hold`` the previous source beat, it forms ``({cur, hold} >> 8 * (shift_m1 + 1))[8B-1:0]``,
which is destination beat ``k = i - 1 + lead``, emitted unless ``lead = 0`` and ``i = 0``. With
equal offsets (``lead = 1``, a shift of ``B`` bytes) every destination beat is its source beat
and a row takes ``Kd`` steps, so beat-aligned rows follow each other without a gap. Strobes: all
bytes, ANDed with the first strobe on ``k = 0`` and the last strobe on ``k = Kd - 1``. So every
destination beat is whole except the first and the last of a row, and the scratchpad sees
sub-word writes only at row edges. For fabric destinations it also marks the bursts of the
destination: on the first beat of a burst ``len = min(16, beats to the next 4 KiB boundary,
beats left in the row)`` and the last beat of each burst. The shifter is a ``B``-to-1 byte
multiplexer per output byte over ``{cur, hold}`` without hold's lowest byte, registered at the
realigner's output, one beat per cycle.

Write side (``dl_dma_wr``). Fabric destination: the first beat of a burst pushes ``{addr, len}``
into the AW FIFO (4 entries), every beat goes into the W FIFO (20 beats, flops: a whole burst
and the first four beats of the next, so that the next AW can be sent while the W beats of the
current one still leave, hiding the AW-to-W latency of the fabric master); an AW is sent
when the W FIFO holds all beats of its burst not yet claimed by an earlier AW and fewer than
``DmaBursts`` write bursts await their B; the W beats of a burst are offered only after its
AW handshake (the fabric master takes W in AW order). B ``resp[1]`` is a
write error. Scratchpad destination: beats go into a 2-entry FIFO to the port engine with their
beat address and strobes.

Scratchpad port engine (``dl_dma_spm``). Each cycle it accepts one beat from one channel: a
write beat (from a write-side FIFO) or a read beat (from a read sequencer), round-robin among
the requesting channels, urgent-class channels (CLASS 0) first. A beat is accepted only while
every word-port FIFO has room and, for a read, while fewer than ``RdBeats = 8`` read beats are
in the engine. A write beat puts a word op into the FIFO of each port whose word has a strobe
(``be`` = the word's four strobes); a read beat puts a read op into every port's FIFO and its
tag (channel, slot, beat) into the read tag FIFO. Each port presents the head of its 4-entry
FIFO to the scratchpad and pops it on ``spm_gnt_i``; the grant's channel and kind are
registered for the response of the next cycle. Write responses are counted per channel; read
responses go into the port's read-data FIFO (``RdBeats`` words); when every port's read-data
FIFO and the tag FIFO hold an entry, the beat is assembled and written into its channel's reorder
buffer. Because each port's ops and the read beats keep one order, the ports' read data always
belong to the same beat. ``err`` of a response is a read or write error of its channel. Per
channel the engine keeps the count of its words and read beats inside, and reports the channel
idle when both are zero.

Beats of one channel can run ahead on one port and lag on another when a bank is busy; the port
FIFOs absorb such conflicts without stopping the other ports.

QoS class and token bucket
--------------------------

Class: CH_CTRL.CLASS is the ``qos_class`` of every scratchpad word of the channel (reads and
writes); the per-bank arbiter of ``dl_spm`` serves it (class 0 urgent). The port engine also
takes urgent channels' beats first.

Token bucket: each channel is fabric source ``1 + ch``, and its token bucket is that source's
regulator in ``dl_fabric`` (fabric-master document, Token-bucket regulators), programmed through
page ``PageFabric``: SRC_CTRL / SRC_RATE / SRC_BUCKET at ``0x100 / 0x104 / 0x108 + 0x10 (1 +
ch)``, level in SRC_TOKENS. The bucket counts the channel's AR and AW beats and sets AxQOS to
QOS_IN while in profile and QOS_OUT otherwise; the DMA page does not duplicate these registers.
A scratchpad-to-scratchpad transfer uses no fabric beats and is governed by its class only.

Performance
-----------

Target (requirements, Performance targets): a 64 KiB 2D copy from fabric memory into the
scratchpad with 120 fabric-cycle memory latency writes at least 3.5 words per core cycle, i.e.
0.875 beats per core cycle at flow-offload (16-byte beats, 4 words each).

Arithmetic, flow-offload, clk_core 2.5 ns, clk_fabric 2.0 ns:

* Round trip of one read burst, AR issue to first R beat at the channel: channel AR register
  and fabric arbitration 1 core cycle; AR crossing about 3 fabric cycles (6 ns = 2.4 core
  cycles); memory latency 120 fabric cycles (240 ns = 96 core cycles); R crossing about 3 core
  cycles: about 103 core cycles, say ``L = 105`` with the R routing register.
* A beat of read credit is held from the allocation of its burst (one cycle before the AR) to
  the read-out of the beat: ``L`` plus its place in the burst plus about 3 cycles (buffer write,
  read and the output FIFO), about ``L + 12`` = 117 cycles on average for 16-beat bursts. The
  R channel's one beat per core cycle therefore needs about 117 beats of credit; the buffer has
  128 (eight full bursts), so the R channel is the limit. Bursts do not limit it: a burst of
  ``n`` beats holds one of the ``2 x DmaBursts`` = 16 queue places for about ``L + n`` cycles,
  and 16 places cover ``L`` for any average burst of more than about 7 beats.
* The rest of the pipeline moves one beat per cycle: buffer read-out (one RAM read per cycle with
  a 4-entry output FIFO), realigner (one step per cycle), port engine (one beat per cycle onto
  the four word ports, 4-entry port FIFOs), scratchpad (one word per port per cycle on four
  different banks: the words of a beat are four consecutive word addresses).
* 64 KiB is 4,096 beats when the rows are beat-aligned: about ``L + 4,096 + 10`` = 4,211 core
  cycles from the push to the last write, 0.973 beats = **3.89 words per core cycle**, above the
  3.5 target with no competing traffic. Measured (``make perf_top_dma``, ``top_dma_perf``, 64
  rows of 1 KiB, 120 fabric-cycle memory latency, from the first AR to the last word written):
  3.901 words per core cycle (3.828 with the credit counted in bursts).
* Rows whose source is not beat-aligned: each row then spans one source beat more (the
  realigner takes ``Ks = Kd + 1`` steps) and, when its beats do not fit whole bursts, needs one
  burst more: a 1 KiB row from 3 bytes past a beat boundary reads 65 beats in five bursts (16,
  16, 16, 16 and 1, or split where a 4 KiB boundary falls, always five). The beat credit holds
  only the beats, so the R channel stays the limit: 65 source beats per 64 destination beats,
  at most ``64 / 65`` beat = 3.94 words per core cycle. Counted in bursts (eight bursts of one
  ID each, a burst slot busy ``L + n + 4`` cycles whatever its length ``n``), the same copy
  would be limited to ``8 x 13 / (L + 13 + 4)`` = 0.85 beat, 3.3 words per cycle, below the
  target: with the memory round trip of the target, eight bursts of 13 beats on average do not
  cover it. A 256-byte row from an unaligned source (17 beats: bursts of 16 and 1) is limited
  in the same way to 2.2 words per cycle counted in bursts and by the R channel (16 / 17 beat)
  counted in beats. Measured (``make perf_top_dma``, ``top_dma_perf_unaligned``, 64 rows of
  1 KiB from 3 bytes past a beat boundary): 3.842 words per core cycle (3.341 with the credit
  counted in bursts); the unit bench (``make perf_dma_unit``, memory latency 96 core cycles,
  no clock crossing) measures 3.77 for 256 rows of 256 bytes from 3 bytes past a beat boundary
  (2.26 before) and 4.00 for 64 beat-aligned rows of 1 KiB. An unaligned destination with a
  beat-aligned source costs only the extra destination beat of each row (one realigner step, 17
  per 16 beats at 256-byte rows).
* Descriptors back to back (fabric to scratchpad): a loaded descriptor's rows and bursts follow
  the previous one's without a gap, so the R channel stays busy across descriptor boundaries as
  across rows while enough descriptors are in flight; the write side and the port engine take
  one beat per cycle across the boundary. The descriptors in flight are bounded by the
  descriptor FIFO: the current one and up to ``DescDepth`` = 4 loaded ones, and software can
  keep at most ``DescDepth`` descriptors pushed ahead of the entries it has read. With
  256-byte descriptors (16 beats at flow-offload) four descriptors hold 64 beats of reads,
  fewer than the about ``L + 12`` beats that cover the memory round trip (*Performance*, credit
  arithmetic above), so such a stream is limited to about ``4 x 16 / (L + 16 + c)`` beats per
  cycle, ``c`` being the few cycles from a completion entry to the next push: about 2 words per
  core cycle at the unit bench's latency (``L`` = 96). Before the overlap the pipeline emptied
  between two descriptors (about ``L + 16 + 10`` cycles per descriptor, about 0.5 words per
  core cycle). Measured (``make perf_dma_stream``, ``dma_stream_perf``: 64 descriptors of 256
  bytes on one channel, memory latency 96 core cycles, software keeping ``DescDepth``
  descriptors pushed ahead), see *What was run*. A deeper descriptor FIFO (eight entries, the
  completion FIFO's depth) would let eight 256-byte descriptors cover the round trip; it is not
  built, since it changes the register view (INFO, CREDITS). Other directions still run one
  descriptor at a time; other channels fill such gaps.

Other directions (estimates): scratchpad to fabric one beat per cycle while B responses keep
up with the bursts in flight (the W FIFO holds four beats beyond a burst, so the next AW goes
before the current burst's W beats have left); fabric to fabric as fabric to scratchpad.

Scratchpad to scratchpad: 0.5 beat (two words) copied per core cycle, the limit of the port
budget. The DMA word ports (``DmaWordPorts``, four at flow-offload, two at board-mgmt) carry one
32-bit word each per cycle, read or write, so together one beat of port operations per cycle;
the port engine already takes one beat per cycle (a read beat or a write beat) and keeps every
word port busy. Copying one beat needs a read beat and a write beat, so one copied beat per
cycle (a read word port and a write word port per word each cycle) would need twice the DMA
word ports of the architecture's scratchpad interconnect; it is not built.

Timing
------

Every output to another unit comes from a register: ``fab_req_o`` AR and AW (valid and payload),
W from the W FIFO head, ``spm_req_*`` from the port FIFO heads, ``event_o``, ``irq_host_o``, and
the register response. Inputs used late in a cycle: ``spm_gnt_i`` only pops the port FIFO and
loads the response tag; ``ar_ready`` / ``aw_ready`` / ``w_ready`` only advance the issue
registers; an R beat's ID selects its oldest burst's first ring position and received count,
whose sum is the reorder buffer's write address (one 7-bit add). The longest internal paths: the
row generator's ``addr + N - 1`` adder followed by the region compare (one 32-bit add and an
equality compare into the row FIFO), and the realigner's byte multiplexer (16:1 per byte, from
the output FIFO of the buffer and the ``hold`` register).

The descriptor sequencing adds these paths: an R beat's ID selects its burst's sequence number
(the ID queue's head, beside the ring position) and sets that descriptor's error flag (an
input-to-register path of a multiplexer and a 3-bit compare); the write side's completion
(from registered counts) writes the completion entry and loads the next descriptor through a
4-to-1 descriptor multiplexer into the row generator's registers.

Measured with ``make synth-dl_dma`` after the descriptor sequencing (flow-offload, ASAP7 slow
corner, clk_core 2.5 ns, unplaced netlist): 193,179 cells, 28,592 um2 (12,434 um2 sequential),
33,997 flip-flops, 8 ``fakeregfile_128x64``, worst setup slack +665.5 ps, no failing endpoint.
The worst path is still an R beat (``fab_rsp_i``, input to register, 23 levels) into the RAM
wrapper's bypass register; register to output +1231.1 ps (a W FIFO pointer to ``fab_req_o``);
register to register +1133.7 ps, from a channel's current sequence number into the port
engine's write-word counts (the write side's completion and the next descriptor's sequence).
The sequencing costs about 4,900 cells and 700 flip-flops (mostly the per-descriptor error
flags, the sequence numbers on the row, burst, beat and word paths and the engine's counts per
parity).

Before the descriptor sequencing (several descriptors in flight) was added, measured with
``make synth-dl_dma`` (flow-offload, ASAP7 slow corner, clk_core 2.5 ns, unplaced
netlist, the port budgets of the implementation document), after the read credit was counted in
beats: 188,274 cells, 27,939 um2 (12,180 um2 sequential), 33,305 flip-flops, 8
``fakeregfile_128x64`` (the four reorder buffers), worst setup slack +691.0 ps, no failing
endpoint. The worst path is an R beat (``fab_rsp_i``, input to register, 22 levels) through the
reorder buffer's write address into the RAM wrapper's bypass register; register to output
+1193.0 ps (a W FIFO head to ``fab_req_o``), register to register +1185.0 ps (a channel's state
into the port engine). Beat credit, ID queues and written flags cost about 7,600 cells and
1,200 flip-flops over the former burst slots (180,665 cells, 32,121 flip-flops, +846.0 ps).
Most of the flip-flops are the per-channel FIFOs (W FIFO, row FIFOs, descriptor FIFO) and the
staging registers.

Assertions
----------

Each module ends with concurrent assertions (``ifndef SYNTHESIS``): AR and AW within 16 beats and
one 4 KiB page, INCR, stable until ready; W stable until ready, W only for sent AWs, ``w.last``
exactly on each burst's last beat; R only for an ID with a burst outstanding and never beyond
its length, at most two bursts per read ID and ``DmaBursts x 16`` beats allocated; a beat read
out only once written, never written twice before it is read; B only with a write burst
outstanding; scratchpad requests stable until granted, responses exactly one cycle after a
grant; the port engine's read data FIFOs and tag FIFO never overflow and their
heads agree; credit counters never under- or overflow; the completion FIFO is never pushed when
full; one-hot arbiter grants. Descriptor sequencing: every descriptor held (FIFO, current,
completed and unread) holds one credit; the ring pointers agree with the FIFO and loaded
counts; a loaded descriptor has a current one in front of it (apart from the rollback cycle);
no descriptor is loaded behind another unless both are fabric to scratchpad and the row
generator has produced the other's rows legally; the row generator takes a descriptor only
when it holds none or its rows are all produced and legal; the write side's counts of
descriptors whose last beat has entered the port engine stay within the descriptors in
flight, and a fabric destination never has two.

Verification hooks
------------------

``dl_dma`` is self-contained with the ports above: a unit bench drives the register port, models
the fabric (AXI memory with latency and error injection) and the scratchpad ports (grant
backpressure, response one cycle after grant). The C++ DMA model follows the *Descriptor*,
*Registers* and *Channel states and completion* sections: the destination image after an OK
descriptor, the status and tag of every completion entry in order, one event pulse per entry,
the refused pushes. What the model does not fix (the order of writes inside a descriptor, the
destination bytes of a failed or aborted one) is not checked.

What was run
------------

On the design branch, 2026-12-19: ``make lint-dl_dma_lint.0 lint-dl_dma_lint.1``,
``elab-dl_dma_lint.0 elab-dl_dma_lint.1``, ``lint-dl_cluster_lint.0 lint-dl_cluster_lint.1`` and
``elab-dl_cluster_lint.0 elab-dl_cluster_lint.1``: clean. With ``dl_dma`` in the cluster (no
top-level test moves data through it yet), ``make test_top_smoke``, ``test_top_host``,
``test_top_matmul``, ``test_top_reset``, ``test_top_faults``, ``test_top_fencei``,
``test_top_periph``, ``test_top_shared_miss``, ``test_top_group_pairs``, ``test_top_hmr_modes``,
``test_top_smoke_bm`` and ``test_top_host_bm`` pass; ``test_top_regs`` and ``test_top_regs_bm``
passed with the DMA page in the cluster model and, since the work-queue unit joined the cluster,
fail only on the work-queue pages (expected failures, *Known issues*). ``make synth-dl_dma``:
see *Timing*. A smoke run of the cluster (outside the repository, not a make target,
so no figure of it is given here) moved data from the fabric into the scratchpad and back on
channels 0 and 3 through the wired ports and ran 64 KiB 2D copies with 120 fabric cycles of
memory latency; the requirement's measurement is the verification's top-level test.

The unit tests of ``dv/dma`` (written from this document by verification, apart from the RTL)
were run against this RTL: every test of its list passed (``make
test_dma_random``, ``_errors``, ``_abort``, ``_reset``, ``_chaos``, ``_regs``, ``_perf``,
``_twod``, ``_small``, ``_bp`` and the board-mgmt runs of ``random``, ``errors``, ``abort``,
``chaos``, ``regs``, ``perf``, ``reset``, ``twod``, ``bp`` and ``small``), and ``random``,
``chaos``, ``errors``, ``bp``, ``abort``, ``reset``, ``perf``, ``random_bm`` and ``bp_bm`` again
after the W FIFO grew to 20 beats. ``make test_dma_perf`` then printed 3.98 words per cycle for
a 64 KiB copy of 64 beat-aligned rows from the fabric into the scratchpad and 3.97 from the
scratchpad to the fabric (3.40 with the former 16-beat W FIFO), with a memory latency of 96
core cycles (the requirement's 120 fabric cycles without the clock crossings). The
requirement's figure (120 fabric-cycle memory latency, at the top level) has not been
measured.

After the read credit was counted in beats (2026-12-19): ``make lint-dl_dma_lint.0
lint-dl_dma_lint.1 elab-dl_dma_lint.0 elab-dl_dma_lint.1`` clean; every unit test of
``dv/dma/tests.mk`` passed at both presets (``make test_dma_<name>`` for ``random``, ``small``,
``twod``, ``bp``, ``errors``, ``abort``, ``reset``, ``chaos``, ``regs``, ``perf``, ``tails``
and their ``_bm``, and ``urgent``), with the fabric source rules checking the read capacity in
beats and per ID; the top-level tests ``top_dma``, ``top_dma_abort``, ``top_dma_reset``,
``top_dma_event``, ``top_dma_perf`` and their ``_bm``, and ``top_dma_perf_unaligned`` passed;
``make perf_top_dma`` and ``make perf_dma_unit`` gave the figures of *Performance*; ``make
synth-dl_dma``: see *Timing*.

After the descriptor sequencing (up to five descriptors in flight, ``dl_dma_seq``), on the
design branch, 2026-12-19: ``make lint-dl_dma_lint.0 lint-dl_dma_lint.1``, ``elab-dl_dma_lint.0
elab-dl_dma_lint.1`` and ``lint-dl_cluster_lint.0 lint-dl_cluster_lint.1`` clean; Verible's
format and style lint of ``rtl/dma`` clean. Every unit test of ``dv/dma/tests.mk`` passed at
both presets (``make test_dma_<name>`` for ``random``, ``small``, ``twod``, ``bp``,
``errors``, ``abort``, ``reset``, ``chaos``, ``regs``, ``perf``, ``tails`` and their ``_bm``,
``urgent``, and verification's new ``stream``, ``stream_abort``, ``overlap_err``,
``stream_perf`` and their ``_bm``). ``make perf_dma_unit``: unchanged, 4.00 (64 beat-aligned
rows of 1 KiB), 3.77 (256 rows of 256 bytes from an unaligned source) and 3.97 (scratchpad to
fabric) words per cycle at flow-offload. ``make perf_dma_stream`` (64 descriptors of 256 bytes
on channel 0, memory latency 96 core cycles, from the first to the last destination write),
before the change (the same tests on the former RTL) and after it:

================================  ===================  ===================
stream                            flow-offload         board-mgmt
================================  ===================  ===================
fabric to scratchpad              0.52 -> 1.96         0.46 -> 0.57
scratchpad to scratchpad          1.61 -> 1.65         0.89 -> 0.90
scratchpad to fabric              0.45 -> 0.46         0.41 -> 0.41
mixed directions, any alignment   0.65 -> 0.67         0.35 -> 0.37
================================  ===================  ===================

(words per core cycle). The fabric-to-scratchpad stream is limited by the descriptor FIFO at
flow-offload (*Performance*, "Descriptors back to back") and by the read capacity of two bursts
at board-mgmt (32 beats, one 256-byte descriptor); the other directions run one descriptor at a
time. At the top level (the cluster's bench, this branch): ``make test_top_dma_bm``,
``test_top_dma_abort_bm``, ``test_top_dma_reset_bm``, ``test_top_dma_event_bm`` and
``test_top_dma_perf_bm`` passed; ``make perf_top_dma`` passed with 3.901 words per core cycle
(``top_dma_perf``) and 3.842 (``top_dma_perf_unaligned``), as before the change, against the
target of 3.5. The flow-offload top-level tests other than these two were not run for this
change. ``make SYN_THREADS=1 synth-dl_dma``: see *Timing*.
