Test plan
=========

Each invariant, performance target and corner case of the requirements, and each unit feature,
is listed here with the test that covers it. A test name is the make target ``test_<name>``; a
measurement is its own make target. "Not yet written" means no test exists yet. The per-unit
sections (*Core test plan*, *Instruction cache test plan*, *Scratchpad test plan*, *Slave port test
plan*) list the unit-level items in detail. Tests that fail today are in *Known issues*.

Invariants
----------

================================================================  ===============================
invariant (requirements, "These invariants hold at all times")    test
================================================================  ===============================
Cores of a group receive bit-identical inputs every cycle         top_group_pairs,
                                                                  top_group_triples (helpers
                                                                  commit the main core's stream
                                                                  in the same cycles); dl_hmr's
                                                                  fan-out assertions
Dual mode: nothing leaves a pair in a cycle where copies differ   top_upset_pair (slot-side
                                                                  monitor)
Triple mode: one differing core outvoted and flagged, group runs  top_upset_triple
Final memory image after any recovery equals a fault-free run     not yet written (needs
                                                                  dl_recovery)
No read with side effects performed twice                         top_wq* (every stored
                                                                  descriptor popped exactly
                                                                  once), top_event* (every
                                                                  claim counted by its core and
                                                                  its slot); under recovery not
                                                                  yet written (needs
                                                                  dl_recovery)
Independent core commits exactly Spike's instruction stream       core_* programs compared with
                                                                  Spike (*Core test plan*)
Every AXI request gets one response, in order per ID              slave_* (slave port), icache_*
                                                                  and fabric tests (master port
                                                                  checker), every top_* test
                                                                  (both ports), every dma_* test
                                                                  (each channel's burst source)
No requester starves; urgent grant within a bounded wait          spm_hammer, spm_random
================================================================  ===============================

Performance targets
-------------------

=======================================================  ======================================
target (requirements, "Performance targets")             measured by
=======================================================  ======================================
24x24x24 int32 matmul, >= 1.1 IPC per core over six      ``make perf_top_matmul`` (test
cores, bank-conflict stalls < 8 % of cycles              top_matmul; top_matmul_bm runs a
                                                         6x6x6 kernel at board-mgmt, figures
                                                         not checked); the grant-wait count
                                                         of each core's counter is checked
                                                         against the cycles its scratchpad
                                                         port requested without a grant; the
                                                         single core alone:
                                                         ``make perf_core_ipc``
Recovery <= 30 cycles from mismatch to resumed fetch     not yet written (needs dl_recovery)
Hammer: urgent waits <= 3 cycles, other classes within   ``make perf_spm_hammer`` (test
5 % of weights over 10,000 cycles                        spm_hammer)
64 KiB 2D DMA copy, 120-cycle memory latency, >= 3.5     ``make perf_top_dma`` (tests
words written per core cycle                             top_dma_perf and
                                                         top_dma_perf_unaligned, each fails
                                                         below the target;
                                                         top_dma_perf_bm reports the
                                                         board-mgmt figures); the unit
                                                         bench's figures: ``make
                                                         perf_dma_unit``
Independent to triple <= 450 cycles with software save,  not yet written (needs dl_hmr)
back <= 200
=======================================================  ======================================

Corner cases
------------

==========================================================  ==================================
corner case (requirements, Verification)                    test
==========================================================  ==================================
A fault arrives while a queue pop is outstanding            not yet written (needs dl_recovery,
                                                            dl_wq)
A second fault hits the same group during recovery          not yet written (needs dl_recovery)
A mode switch while a helper sleeps at a barrier and the    not yet written (needs dl_hmr,
DMA writes its stack                                        dl_event, dl_dma)
An LR/SC reservation spans a recovery                       spm_random covers the reservation
                                                            clear input; the recovery itself
                                                            is not yet written
Grouped fetches diverge on a shared L1 miss                 top_shared_miss (triple 0 beside
                                                            independent cores 1, 3, 5),
                                                            top_shared_miss_bm (pair 0 beside
                                                            core 2): cold caches, code shared
                                                            at one fabric address, longer
                                                            memory latency and backpressure;
                                                            fails unless a refill is shared
                                                            by the main slot and an
                                                            independent slot
==========================================================  ==================================

Top level
---------

=====================================================  ========================================
feature                                                test
=====================================================  ========================================
Every core runs its own program through the caches,    top_smoke, top_smoke_bm (each core's
the scratchpad and both AXI ports: scratchpad and      commit trace against Spike, final
uncached fabric accesses, AMOs and LR/SC, a shared     scratchpad and fabric memory against
AMO word (peripheral accesses: top_periph)             Spike's stores, shared AMO total)
The host reads and writes the scratchpad while the     top_host, top_host_bm; every host burst
cores run; holes, absent pages, FIXED and WRAP         of every top-level test is compared with
                                                       the cluster model by the scoreboard
Reset under traffic, random initial state              top_reset, top_reset_bm (every test runs
                                                       from random initial state)
Host register map, reset values, access types,         top_regs, top_regs_bm
holes, grouping rules and fault log against the
cluster model
SLVERR/DECERR on uncached loads and stores become      top_faults, top_faults_bm
precise access faults; a refill error on executed
code is an instruction access fault, on code only
fetched no fault
Code rewritten in fabric memory by another agent       top_fencei, top_fencei_bm
runs after fence.i
Every core reads peripheral registers through its      top_periph, top_periph_bm (all cores at
core view while all cores run: cluster control's ID,   once, before and after the top_prog
VERSION, CONFIG0, CONFIG1 and the core's own           workload: values checked by the program
BOOT_ADDR, the redundancy unit's ID; an offset         against the register map and the
without a register in a present page, a page           configuration; the reads left out of
without a target and the region's last word give       the Spike comparison, the faults
precise access faults with mtval = the address         compared with Spike)
Every pair and every triple runs one program with no   top_group_pairs, top_group_triples
mismatch                                               (and _bm)
A group's main slot and independent cores miss on the  top_shared_miss (and _bm): the group's
same L1 lines at about the same time: one refill per   boundary model (no differing bundle, no
line answers every waiting L0, the group runs with no  fault), members commit the main core's
mismatch, helper slots never request the L1            stream, Spike and memory of every
                                                       program; the test bench counts refills
                                                       whose requesters include the main slot
                                                       and an independent slot (at least one)
One upset in a triple: outvoted, flagged, the group    top_upset_triple (and _bm)
runs on to the right result
One upset in a pair: nothing of that cycle leaves,     top_upset_pair (and _bm)
the pair is held, fault log, fault output and host
interrupt
Mode registers: overlaps rejected, CONFIG and          top_hmr_modes (and _bm)
GROUP_STATUS
Event unit and interrupt controller: every access to   every ``top_event*`` and ``top_wq*``
pages 0x3, 0x4 and the alias windows, every core's     run: the unit monitor
interrupt inputs, park flags and the host interrupt    (``top_unit_monitor``) against the
compared with the unit models every core cycle         event and interrupt-controller models
                                                       (``dv/model``, C++ over DPI)
Barriers with every core sleeping (clock gated) and    top_event, top_event_bm (phase 1: eight
waking, the completion counter checked by each core,   rounds of barrier 0 with per-core
a subset barrier, a non-participant's access fault,    delays and an AMO counter, four of
release latency                                        barrier 1, the last core's fault; the
                                                       release figure of ``make
                                                       perf_top_event``)
Event masks and wait-for-event, software events from   top_event, top_event_bm (phase 2: a ring
cores and host, masked lines, EV_BUFFER and EV_CLEAR   of triggers and blocking waits through
through the alias page                                 the alias page, host line 7 masked)
Interrupt controller: priorities, enables per target,  top_event_irq, top_event_irq_bm (and
thresholds, claim and complete from every core at      phase 3 of top_event): random levels on
once, a priority-0 line never interrupting, nested     16 / 8 lines from the interrupt agent
interrupts (threshold raised in the handler), timer    (asynchronous to clk_core) with random
and software interrupts, WFI, register writes through  targets and priorities, directed
the alias page; interrupt pin to core input latency    nesting on core 0, timer and MSIP
                                                       interrupts, drain (nothing pending or
                                                       in service); each core's claim count
                                                       against its slot's valid claims
Reset under interrupt traffic (lines changing through  top_event_reset, top_event_reset_bm
the reset), then the interrupt test from the start     (then the checks of top_event_irq)
Routing with a group formed: pair 0 takes the          top_event_group, top_event_group_bm
interrupts of its main core's target with both         (with the redundancy unit's boundary
members receiving the same inputs; a line and MSIP     model of the group tests)
addressed to the helper stay pending
Routing while a group forms or splits; timer and       not yet written (Spike cannot follow
software interrupts against Spike                      asynchronous interrupts; the unit part
                                                       of every program is left out of the
                                                       Spike comparison)
Work queues: every access to page 0x5 and the alias    every ``top_wq*`` run: the unit monitor
pop window, park flags, queue events, host interrupt   against the work-queue model, which
and push responses compared with the model every       predicts every pop's descriptor and
core cycle; every push burst's B against the cluster   every push's drop
model
Descriptor agent: push bursts of 1 to 16 beats with    top_wq, top_wq_bm (two pushers, status
back-pressure, incomplete strobes, absent and          reads and W1C of the sticky flags and
disabled queues, overflow (SLVERR, sticky flag, host   of IRQ_STATUS, random classes, weights,
interrupt); cores popping with blocking pops           affinity, watermarks with their
(sleeping), try-pops and directed try-pops while the   interrupt enables; every stored
host pushes; every stored descriptor popped once,      descriptor popped exactly once, by
POP_STATUS, POP_HI, affinity checked by each core      serial); top_wq_try, top_wq_try_bm
                                                       (try-pops only, no core parks);
                                                       top_wq_room, top_wq_room_bm (no queue
                                                       ever full); flush and counter clear
                                                       at the end of each
Reset under push and pop traffic                       top_wq_reset, top_wq_reset_bm
Classes and weights: shares against weights over       top_wq_shares, top_wq_shares_bm
2,000 / 600 pops with every queue backlogged, class 0  (figures of ``make perf_top_wq``)
strict; push and pop throughput
A group popping: pair 0 pops as its main core, a       top_wq_group, top_wq_group_bm (with
queue with only the helper's affinity bit is never     the redundancy unit's boundary model
popped while the group exists                          of the group tests: no differing
                                                       bundle, the helper commits the main
                                                       core's stream)
Top-level functional coverage (host access kinds and   every top_* run, merged by
responses, core access targets, fault kinds)           ``make cov_top``; no pass/fail yet
=====================================================  ========================================

Common cells
------------

=====================================================  ========================================
feature                                                test
=====================================================  ========================================
Synchronous FIFO: order, no loss or duplication,       common_fifo_sync
flush, reset under traffic, both fall-through modes
Asynchronous FIFO at unrelated clock ratios both ways  common_fifo_async
(400/500 MHz among them), random stalls, throughput
SECDED: every single-bit error corrected, sampled      common_secded
double-bit errors detected
Round-robin arbiter fairness and one-hot grant         common_rr_arb
Spill register, zero counter, CDC handshake, RAM       common_* (see dv/common/unit.mk)
wrappers, reset synchronizer, clock gate, credit
counter, one-hot to binary
=====================================================  ========================================

DMA
---

Unit bench ``tb_dma`` (``dv/dma``, ``make test_dma_<name>``): ``dl_dma`` alone at one preset,
one AXI memory agent per channel's burst source on one memory image (latency, backpressure,
responses of different IDs out of order, read beats of different IDs interleaved, SLVERR and
DECERR regions), the scratchpad port model on the DMA word ports (random grant delays, long
stalls of single ports, ``err`` words, responses one cycle after the grant), the register
driver on the DMA page (response backpressure, the response rules of the page) and the C++ DMA
model (``dv/model/dma_model.*`` over DPI), written from the DMA document. The model predicts
the completion entries of every descriptor (status, REGION flag, tag, in push order per
channel) and both final memory images; descriptors are generated with ``$urandom`` (no
``randomize()``). Every test runs at flow-offload and, with the suffix ``_bm``, at board-mgmt,
on a fixed seed, from random initial state, with the RTL's assertions on.

=====================================================  ========================================
feature (DMA document)                                 test
=====================================================  ========================================
Register page: INFO, reset values, read-only writes    dma_regs (and _bm)
ignored, write-only registers read 0, err at every
unused offset and absent channel block, byte enables
of the staging registers, CH_PUSH and CH_CMD without
``be[0]`` ignored, staging registers per requester
Refused pushes (ROW_BYTES 0, ROWS 0, FIFO full, no     dma_regs; CREDITS against the held
credit) with PUSH_REFUSED and CLEAR_FLAGS; credits     descriptors at every push of every
held by unread entries; CREDITS = min(credits, free    random test
FIFO entries)
Channel states: READ_ERROR stops the channel with      dma_regs; every error of dma_errors and
queued descriptors kept until RESTART; ERROR sticky;   dma_chaos restarts its channel
abort in the stopped state (every queued descriptor
ABORTED), abort under traffic, reuse after ABORTING
Host interrupt from IRQ_DONE_EN and IRQ_ERR_EN         dma_regs (directed); random enables in
                                                       dma_random, dma_small, dma_twod,
                                                       dma_chaos (level at the end, and low
                                                       throughout with every enable off)
1D and 2D at every byte alignment, from one byte,      dma_random, dma_small (short rows,
rows over several 4 KiB pages, 4 KiB crossings,        many crossings), dma_twod (2D only);
downward strides, many short rows, all four            destination bytes and statuses against
directions, every channel at once                      the model, bursts within 16 beats and
                                                       one page (AXI checker); dma_random and
                                                       dma_small require 95 % of the pairs
                                                       of source and destination offsets in
                                                       a beat (every test prints its count)
Backpressure, long latency, port stalls, reordering    dma_bp (and every random test at
and interleaving across IDs                            lower rates)
Read and write errors (SLVERR, DECERR, scratchpad      dma_errors, dma_chaos
``err``), illegal rows (row 0 outside a region, a
later row stepping out of the scratchpad or past
2^32) with the REGION flag and the rows before it
Abort at random points under traffic                   dma_abort, dma_chaos
Reset under traffic: reset values after it, traffic    dma_reset, dma_chaos
again
Fabric source rules: full beats, aligned addresses,    every dma_* test (dma_axi_rules)
read IDs below DmaBursts, write ID 0, cache, prot,
qos, r_ready and b_ready high, W only after its AW is
presented, bursts in flight per channel
Scratchpad port rules: request held until granted,     every dma_* test (port model, tb_dma
word p on port p, no AMO, no cancel, read byte         assertions)
enables, the channel's class on every word
Port engine: urgent-class channels first, for write     dma_urgent (two channels of classes 0
beats and read beats                                   and 1 under slow port grants: the
                                                       other channel's share of the words
                                                       until the urgent one ends, at most
                                                       15 %)
One completion event per entry                         every dma_* test
Throughput of one 2D descriptor, fabric to             dma_perf (``make perf_dma_unit``,
scratchpad and back                                    figures printed, no pass level)
=====================================================  ========================================

Top level (``dv/top/tests_dma.mk``, ``top_test_dma*.svh``): the host programs the DMA through
the slave port with the unit bench's register map; the same DMA model checks every entry, event
and destination byte; the cluster model's DMA page (``dv/model/dma_page.*``) predicts the host's
register accesses.

=====================================================  ========================================
feature                                                test
=====================================================  ========================================
DMA traffic on every channel, all four directions,     top_dma, top_dma_bm: the cores boot
fabric SLVERR and DECERR, beside the cores' programs   while descriptors are in flight; every
and the host's scratchpad traffic                      core against Spike, host bursts against
                                                       the cluster model, stray fabric writes
                                                       outside the cores' windows
Abort at a random point after a push, under the same   top_dma_abort, top_dma_abort_bm
traffic
Cluster reset while descriptors are in flight: reset   top_dma_reset, top_dma_reset_bm
values of every channel, the cores and the DMA again
after it
Host interrupt path: IRQ_DONE_EN, HostIrqDma sticky    top_dma, top_dma_bm
in IRQ_STATUS until its RW1C clear
Completion event wakes a core sleeping on its event    top_dma_event, top_dma_event_bm (the
wait; a core's own staging registers                   core's clock gated while it waits,
                                                       the entry checked by the core, the
                                                       bytes by the DMA model)
64 KiB 2D copy with 120 fabric-cycle latency >= 3.5    top_dma_perf (beat-aligned source
words per core cycle; scratchpad to fabric beside it   rows), top_dma_perf_unaligned (source
                                                       rows 3 bytes off a beat boundary), both
                                                       in ``make perf_top_dma``;
                                                       top_dma_perf_bm (512 bytes, reported)
=====================================================  ========================================

Not covered yet: the scratchpad arbiter's treatment of the DMA classes at the top level (the
unit bench checks the class of every word a descriptor owns); the token-bucket regulators of the DMA sources (fabric tests); the corner case of a mode switch while the DMA writes a helper's
stack (needs the split-lock state machines).
