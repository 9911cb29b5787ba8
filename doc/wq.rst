Work-queue dispatcher (``dl_wq``)
=================================

``dl_wq`` holds the cluster's hardware work queues: ``Cfg.NumQueues`` queues of
``Cfg.QueueDepth`` 64-bit descriptors (flow-offload eight of 32, board-mgmt two of four). The
host and the NIC datapath push descriptors through the AXI slave port (*Unit interfaces*,
*Work-queue push port*); the cores pop them through the register bus with a blocking 32-bit
read that parks the core until work arrives (*Unit interfaces*, *Blocking reads, park and
withdraw*), or with a try-pop that never blocks. The dispatcher chooses, for each waiting core,
among the non-empty enabled queues whose affinity mask holds the core: class first (class 0,
urgent, strict), then weighted round-robin by the queues' weights inside the class; waiting
cores are served in round-robin order. Per queue: enable, class, weight, affinity mask, high
and low watermarks with interrupts, occupancy, counters and a sticky overflow flag; event lines
to the event unit and one host interrupt.

File list ``rtl/wq/wq.f`` (includes ``rtl/pkg/pkg.f`` and ``rtl/common/common.f``); lint wrapper
``lint/dl_wq_lint.sv``.

.. contents::
   :local:

Files
-----

==================  =============================================================================
module              function
==================  =============================================================================
``dl_wq_pkg``       register offsets, field positions, pop result codes, the empty value
``dl_wq``           top: the four parts below, ``req_ready_o`` and the alias decode
``dl_wq_regs``      register decode: per-queue configuration, status and control, the pop
                    registers' read, pop requests to the dispatcher, answers of plain accesses
``dl_wq_store``     queue state (head, tail, occupancy, flags), the descriptor RAM, the push
                    path, counters, watermarks, events, overflow and the host interrupt
``dl_wq_dispatch``  waiting pops per core, the choice of core and queue, withdraw, park, the
                    per-core pop registers
``dl_wq_rsp``       one answer buffer per requester and the response port (round-robin)
==================  =============================================================================

Parameters and ports
--------------------

=================  ===========================  =================================================
parameter          default                      meaning
=================  ===========================  =================================================
``Cfg``            ``DlCfgFlowOffload``         configuration (``NumQueues``, ``QueueDepth``,
                                                ``NumCores``, ``NumClasses``)
``reg_req_t``      ``dl_pkg::dl_reg_req_t``     register request
``reg_rsp_t``      ``dl_pkg::dl_reg_rsp_t``     register response
``push_t``         ``dl_pkg::dl_wq_push_t``     push: ``queue_idx`` and 64-bit ``data``
=================  ===========================  =================================================

Elaboration checks: ``dl_cfg_valid(Cfg)``; ``QueueDepth`` a power of two, at least 2 and at
most 32768 (16-bit occupancy fields); ``NumQueues`` from 2 to 8 (the push port's ``queue_idx``
and the register map; both presets have at least two); at most 8 cores (pop blocks).

=======================  ====  ==========================  ======================================
port                     dir   type                        meaning
=======================  ====  ==========================  ======================================
``clk_i``, ``rst_ni``    in    logic                       core clock (ungated), reset
``reg_req_valid_i``      in    logic                       register target port (page
``reg_req_ready_o``      out   logic                       ``PageWq``): request valid/ready,
``reg_req_i``            in    reg_req_t                   ``reg_req_ready_o`` is always 1
``reg_req_alias_i``      in    logic                       the request came through the per-core
                                                           alias page (sub-window
                                                           ``AliasWqOffset``)
``reg_rsp_valid_o``      out   logic                       response valid/ready, tagged with
``reg_rsp_ready_i``      in    logic                       ``src``; any order across requesters,
``reg_rsp_o``            out   reg_rsp_t                   one per request
``withdraw_i``           in    [NumRegSrcs]                withdraw the parked read of requester
                                                           ``s`` (level)
``park_o``               out   [NumRegSrcs]                registered: requester ``s`` has a
                                                           parked read
``push_valid_i``         in    logic                       push port from ``dl_fabric``
``push_i``               in    push_t                      (valid/ready)
``push_ready_o``         out   logic                       always 1
``push_rsp_valid_o``     out   logic                       registered: the cycle after each
``push_rsp_err_o``       out   logic                       accepted push; err: dropped
``event_o``              out   [NumQueues]                 registered one-cycle pulse per queue
                                                           (event line ``EvLineWq0 + q``)
``irq_host_o``           out   logic                       registered level: host interrupt
                                                           source ``HostIrqWq``
=======================  ====  ==========================  ======================================

``NumRegSrcs = dl_reg_srcs(Cfg)``. ``dl_wq`` takes every request in the cycle it is offered:
each requester has at most one access outstanding and owns one answer buffer here, so nothing
in the unit can be full when a request arrives.

Queues and storage
------------------

Each queue is a circular buffer of ``QueueDepth`` descriptors with a head index, a tail index
and an occupancy (0 to ``QueueDepth``). All queues share one descriptor RAM of ``NumQueues *
QueueDepth`` words of 64 bits, word ``q * QueueDepth + index``, behind ``dl_ram_1r1w`` (one
write port for pushes, one read port for pops, one cycle read latency). The wrapper maps it:
flow-offload 256 x 64 = 16,384 bits, two 128 x 64 register-file macros in depth; board-mgmt
8 x 64 = 512 bits, flops. The RAM is never searched: every decision works on per-queue flags
kept in flops (non-empty, enabled, class, affinity, WRR state).

The RAM has no read-during-write hazard: a push writes slot ``tail`` of its queue and a pop
reads slot ``head`` at the same edge only if the two are equal, which needs the queue empty (no
pop is chosen) or full (the push is dropped). A flush (below) moves ``head`` to ``tail`` at the
edge where a pop may read the old head; later pushes write only after that edge.

Push
----

A push (``push_valid_i`` and, always, ``push_ready_o``) to queue ``q = push_i.queue_idx`` is
*stored* when ``q < NumQueues``, the queue is enabled and its occupancy at the start of the
cycle is below ``QueueDepth``: the descriptor is written at the tail, the tail and the
occupancy advance, PUSHED counts. Otherwise it is *dropped*: nothing is written;
``push_rsp_err_o`` is 1 in the response; DROPPED of the queue counts (if it exists); a push to
a full enabled queue also sets the queue's sticky OVERFLOW flag, which raises the host
interrupt. A pop from the same queue in the same cycle does not make room for the push (the
decision is made from the occupancy at the start of the cycle). ``push_rsp_valid_o`` /
``push_rsp_err_o`` are registered: one response in the cycle after every push, in order.

A stored descriptor can be chosen for a pop from the cycle after the push.

Pop registers and addresses
---------------------------

Every core ``c < NumCores`` has a *pop block* of 0x80 bytes: on the page at ``0x400 + 0x80 *
c``, and through the per-core alias page (sub-window ``AliasWqOffset``, core view
``0x1020_F400``) at 0x000 for the requesting core itself. Offsets inside the block:

======  ===========  =========================================================================
offset  name         read
======  ===========  =========================================================================
0x00    POP          blocking pop from any eligible queue (dispatch)
0x04    TRYPOP       try-pop from any eligible queue
0x08    POP_HI       high word of the last descriptor this core popped; no side effect
0x0C    POP_STATUS   result of this core's last pop; no side effect
0x20    QPOP[q]      at 0x20 + 4q: blocking pop from queue q only (directed)
0x40    QTRYPOP[q]   at 0x40 + 4q: try-pop from queue q only (directed)
======  ===========  =========================================================================

*Who pops.* A read of POP, TRYPOP, QPOP or QTRYPOP is a pop only if the requester is the block's
core (``src == c``; through the alias page always). A read of those offsets by any other
requester (another core, the slave port, the debug module) is answered at once with the empty
value (below) and ``err = 0``, with no side effect and no change to the block's POP_STATUS.
POP_HI and POP_STATUS read by anyone are plain reads. Writes to the pop block are ignored
(read-only registers). A pop is a read with a side effect: the data router and the recovery
unit's replay log ensure that it is performed once (*Unit interfaces*, *Redundancy and
recovery*); ``dl_wq`` performs every pop request it accepts exactly once.

*Blocking or try.* A read of POP or QPOP with ``try_only = 0`` is a *blocking pop*; TRYPOP,
QTRYPOP, and any pop read with ``try_only = 1`` are *try-pops*. Only core requesters send
``try_only = 0`` (the slave port always sets it).

*Eligible queues.* For core ``c``: queue ``q`` is eligible when it is enabled, non-empty, and
its affinity mask has bit ``c`` set; for a directed pop, additionally ``q`` is the named queue.
In a group the main core's slot carries the group's accesses (``src`` is the main slot), so a
group pops as its main logical core and its affinity bit is the main core's.

*Answers* (the low word is the response's ``rdata``):

==============================  ===============  ====  ========================================
case                            rdata            err   POP_STATUS / POP_HI
==============================  ===============  ====  ========================================
descriptor taken from queue q   low word         0     RESULT = DESC, QUEUE = q; POP_HI = high
try-pop, nothing eligible       ``0xFFFF_FFFF``  0     RESULT = EMPTY
blocking pop withdrawn          ``0xFFFF_FFFF``  0     RESULT = RETRY
directed pop of a queue that    0                1     RESULT = ERROR, QUEUE = q
does not exist, is disabled or
whose affinity lacks the core
==============================  ===============  ====  ========================================

The empty value equals ``RegRetryValue``. A low word other than ``0xFFFF_FFFF`` is always a
descriptor; when the low word is ``0xFFFF_FFFF`` software reads POP_STATUS to tell a descriptor
(DESC) from an empty try-pop (EMPTY) or a withdrawn blocking pop (RETRY), and re-issues the pop
on RETRY. POP_STATUS and POP_HI are written before the pop's response leaves ``dl_wq``, so a
read that follows the pop's response sees them.

A directed pop whose queue is disabled, or whose affinity loses the core, while the pop waits
is answered with the error at the next decision. A dispatch pop never answers an error: if no
enabled queue holds the core, a blocking pop waits (until a queue becomes eligible or the pop
is withdrawn) and a try-pop answers EMPTY.

Dispatch
--------

The dispatcher keeps, per core ``c``, at most one *waiting pop*: its kind (blocking or try), its
queue mask (all queues, or the directed queue) and whether it is directed. A pop request
accepted in cycle *t* waits from edge *t*; the first decision that sees it is in cycle *t + 1*.

Every cycle, from flops only:

1. ``E[c][q]`` = waiting(c) AND mask(c)[q] AND ENABLED(q) AND NONEMPTY(q) AND AFFINITY(q)[c].
2. Core choice: a round-robin arbiter over the cores with a waiting pop and any ``E[c]`` set;
   the pointer moves past the chosen core. This is the fair order among waiting cores.
3. Queue choice for each core, in parallel, then selected by the core choice: the lowest class
   number present among ``E[c]`` (class 0, urgent, first; strict priority between classes), and
   inside that class the weighted round-robin below.
4. The chosen (core, queue) is one pop: the queue's head slot is read from the RAM at the
   cycle's edge, head and occupancy change at the same edge, POPPED counts. One pop per cycle.

*Weighted round-robin inside a class.* Per class ``k``: a pointer ``ptr[k]`` (a queue index)
and a count ``used[k]`` of pops given to the queue at the pointer in its current turn. The
queue chosen is the first eligible queue of class ``k`` at or after ``ptr[k]`` (circularly).
When queue ``p`` of class ``k`` is popped: if ``p == ptr[k]``, ``used[k]`` increments, and when
it reaches WEIGHT(p) the pointer moves to ``p + 1`` and ``used[k]`` clears; if ``p != ptr[k]``
(the pointer's queue was not eligible), the pointer moves to ``p`` with ``used[k] = 1``, or to
``p + 1`` with ``used[k] = 0`` if WEIGHT(p) is 1. WEIGHT 0 acts as 1. Among queues of one class
that stay backlogged and eligible, queue ``q`` therefore receives WEIGHT(q) of every
sum-of-weights pops. The class state is shared by all cores; a core whose affinity excludes
some queues of the class simply skips them.

*Answers without a pop*, at the same decision, for every core ``c`` with a waiting pop that was
not chosen:

* ``withdraw_i[c]`` is 1: answered RETRY (no side effect). A pop chosen in the cycle of the
  withdraw is performed and answered with its descriptor.
* a directed pop whose queue is not enabled (or does not exist) or whose affinity lacks ``c``:
  answered ERROR.
* a try-pop with no eligible queue (``E[c]`` all zero): answered EMPTY. A try-pop that has an
  eligible queue but lost the core choice waits for the next cycle.
* otherwise the pop keeps waiting; a blocking pop *parks*.

*Park.* ``park_o[c]`` is a register, set at the edge of a decision that left a blocking pop of
``c`` waiting and cleared at the edge of the decision that answers it. The answer's response
leaves ``dl_wq`` at least two cycles after that edge (descriptor: RAM read, answer buffer,
response register; retry: answer buffer, response register), so ``park_o[c]`` is 0 in the cycle
before the response and in its cycle, as the protocol requires. ``park_o`` of requesters that
are not cores is 0. A pop that is answered at its first decision never parks.

*Withdraw.* ``withdraw_i`` is evaluated at every decision. A blocking pop accepted while
``withdraw_i[c]`` is 1 is answered at its first decision: with a descriptor if one is eligible
and the core wins the choice, else RETRY; it never parks.

Latency (cycles, acceptance in cycle *t*, response port free): a pop that finds a descriptor at
once: decision *t + 1*, RAM data *t + 2*, answer buffer at edge *t + 2*, ``reg_rsp_valid_o`` in
*t + 4*. A parked pop: a push stored in cycle *p* makes the queue non-empty for the decision in
*p + 1*; ``reg_rsp_valid_o`` in *p + 4*. A withdraw first seen in cycle *w*: ``park_o`` 0 from
*w + 1*, ``reg_rsp_valid_o`` in *w + 2*. Plain register accesses and answers at acceptance:
``reg_rsp_valid_o`` in *t + 2*.

Responses
---------

Every answer goes into its requester's answer buffer (``NumRegSrcs`` buffers of ``rdata`` and
``err``; a requester has one access outstanding, so its buffer is free when an answer comes).
A round-robin arbiter moves one buffered answer per cycle into the response register
(``reg_rsp_valid_o`` / ``reg_rsp_o``), which holds until ``reg_rsp_ready_i``. Several answers
can be produced in one cycle (withdraws of several cores, empty try-pops, a descriptor, a plain
access); they leave one per cycle. The bound of the protocol's withdraw answer (two cycles) is
met when at most one answer is buffered; with ``k`` answers buffered at once the last leaves
``k - 1`` cycles later (at most ``NumRegSrcs - 1``).

Watermarks, events, overflow and interrupts
-------------------------------------------

From the occupancy before (``occ_prev``, one cycle delayed) and after (``occ``) each edge:

* HIGH crossing: ``occ_prev < HIGH`` and ``occ >= HIGH``; sets the sticky HIGH flag.
* LOW crossing: ``occ_prev > LOW`` and ``occ <= LOW``; sets the sticky LOW flag.
* ``event_o[q]`` pulses one cycle when queue ``q`` became non-empty (``occ_prev == 0`` and
  ``occ > 0``) or on a HIGH crossing. Both are registered: a push stored in cycle *p* changes
  ``occ`` at edge *p*; the crossing is seen in *p + 1* and ``event_o`` and the flags are set at
  edge *p + 1* (visible in *p + 2*).

The occupancy changes by at most one per edge (one push and one pop of the same queue cancel),
except a flush, which can drop it to 0 (a LOW crossing if ``occ_prev > LOW``). With the reset
values (HIGH = ``QueueDepth``, LOW = 0) HIGH means "became full" and LOW "became empty"; HIGH = 0
never crosses; LOW >= ``QueueDepth`` never crosses.

``irq_host_o`` (registered) is the OR over the queues of OVERFLOW OR (HIGH AND HIGH_IE) OR (LOW
AND LOW_IE). It stays high until software clears the flags (QSTATUS, write 1); cluster
control's IRQ_STATUS bit ``HostIrqWq`` latches it.

Registers (page ``PageWq``, 0x1020_5000)
----------------------------------------

Registers are 32 bits; writes take effect at the edge of acceptance; a write needs byte enables
only for the bytes of the fields it changes (bytes not enabled keep their value). Offsets
without a register answer err; writes to read-only registers are ignored without error.
Reset values in hexadecimal.

======================  ===========  ======  ===========  =======================================
offset                  name         access  reset        fields
======================  ===========  ======  ===========  =======================================
0x000                   WQ_ID        RO      444C_5751    "DLWQ"
0x004                   WQ_CONFIG    RO      build        [3:0] queues, [11:8] log2 depth,
                                                          [15:12] classes, [19:16] cores
0x008                   WQ_OVERFLOW  RW1C    0            bit q: OVERFLOW of queue q (same flag
                                                          as QSTATUS[16]); write 1 clears
0x00C                   WQ_IRQ       RO      0            bit q: queue q drives the host
                                                          interrupt (OVERFLOW or an enabled mark)
0x010                   WQ_NONEMPTY  RO      0            bit q: occupancy of queue q above 0
0x014                   WQ_WAITING   RO      0            bit c: core c has a waiting pop;
                                                          [15:8] bit c: it is parked
0x100 + 0x20q           QCFG[q]      RW      see below    [0] EN; [5:4] CLASS (a value of
                                                          NumClasses or more is stored as
                                                          NumClasses - 1); [15:8] WEIGHT (0 acts
                                                          as 1); [23:16] AFFINITY, bit c: core c
                                                          may pop (bits of absent cores read 0);
                                                          [24] HIGH_IE; [25] LOW_IE
0x104 + 0x20q           QMARK[q]     RW      see right    [15:0] HIGH watermark (reset
                                                          QueueDepth); [31:16] LOW watermark
                                                          (reset 0)
0x108 + 0x20q           QSTATUS[q]   RW1C    0            [15:0] OCCUPANCY (RO); [16] OVERFLOW,
                                                          [17] HIGH, [18] LOW: sticky, write 1
                                                          clears; [19] FULL (RO)
0x10C + 0x20q           QPUSHED[q]   RO      0            descriptors stored (wraps)
0x110 + 0x20q           QPOPPED[q]   RO      0            descriptors popped (wraps)
0x114 + 0x20q           QDROPPED[q]  RO      0            pushes dropped: full or disabled
0x118 + 0x20q           QCTRL[q]     WO      0            write [0] = 1: FLUSH (head moves to
                                                          tail, occupancy 0; counters kept);
                                                          [1] = 1: clear PUSHED, POPPED, DROPPED
0x400 + 0x80c           pop block c  RO      -            POP, TRYPOP, POP_HI, POP_STATUS,
                                                          QPOP[q], QTRYPOP[q] (see above)
0x40C + 0x80c           POP_STATUS   RO      0            [2:0] RESULT: 0 NONE, 1 DESC, 2 EMPTY,
                                                          3 RETRY, 4 ERROR; [10:8] QUEUE
======================  ===========  ======  ===========  =======================================

The reset value of QCFG is EN = 0, CLASS = 1 (two classes and more), WEIGHT = 1, AFFINITY = all
cores present, both interrupt enables 0: ``003F_0110`` at flow-offload, ``0007_0110`` at
board-mgmt. The host enables each queue it uses. QSTATUS[15:0]
counts a descriptor until it is popped; a flush in the same cycle as a pop of the same queue
still delivers that pop's descriptor (the pop was decided first), and a push in the flush's
cycle is stored after the flush (occupancy 1).

Offsets of queues ``q >= NumQueues`` and pop blocks of cores ``c >= NumCores``, the reserved
word 0x11C + 0x20q, offsets 0x018 to 0x0FF, 0x200 to 0x3FF, 0x800 and above, the unused words
of a pop block (0x10 to 0x1C, 0x60 to 0x7C) answer err; the alias sub-window answers err at
0x080 and above. QPOP and QTRYPOP of an absent queue answer err too: read by the block's own
core they are a directed pop of a queue that does not exist (ERROR in POP_STATUS, as in the
table of answers), read by anyone else plain offsets without a register.

Errors
------

* Push dropped (full, disabled, no such queue): ``push_rsp_err_o``, the slave port answers
  the burst's B with SLVERR. Full: OVERFLOW and the host interrupt.
* Directed pop of a queue that does not exist, is disabled, or whose affinity lacks the core:
  ``err`` (access fault to the core).
* Offsets without a register: ``err``.

Assertions
----------

At the end of each module: the one-hot core and queue choices; a pop only from a non-empty
enabled queue whose affinity holds the core; occupancy never above ``QueueDepth``; at most one
outstanding access per requester (an answer never arrives at a full buffer); ``park_o[s]`` never
1 in the cycle of ``s``'s response or the cycle before; the response register stable until
ready; a push response exactly one cycle after each push.

Verification status
-------------------

The queue and dispatcher reference model and the top-level tests are written from this
document, independently of the RTL. See the test plan for what runs; lint and elaboration
at both presets are part of ``make lint`` and ``make elab``. The slave port's push path is
tested against a push model in the slave-port unit tests (*Slave port test plan*); the cluster
top-level tests that passed before ``dl_wq`` was wired (``top_smoke``, ``top_host``,
``top_periph``, both presets) still pass with it, but none of them pushes or pops.

Smoke runs outside the repository (both presets, a few seeds; not make
targets, so not part of the verification): directed register accesses (identification,
reset values, offsets without a register), FIFO order with POP_HI and POP_STATUS, try-pop
empty through the alias sub-window, a blocking pop that parks and is woken by a push, withdraw
of a parked pop and of a pop accepted under withdraw, a directed pop of a disabled queue,
pops of another core's block, overflow with its SLVERR push response, DROPPED, the host
interrupt and its clear, flush, urgent class first, weights 3:1, affinity, six parked pops
answered on six consecutive cycles after the pushes, six pops accepted back to back answered
one per cycle, the event pulse on becoming non-empty; and a random run of six cores popping
with every kind of pop under random withdraws, random pushes (to full, disabled and absent
queues) and response backpressure, checking that every stored descriptor is popped exactly
once, only by a core of its queue's affinity, in order per core and queue, with POP_HI and
POP_STATUS, and that PUSHED, POPPED and DROPPED agree. Assertions were on; they found no
failure.
