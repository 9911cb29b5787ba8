Test plan
=========

Each invariant, performance target and corner case of the requirements, and each unit feature,
is listed here with the test that covers it. A test name is the make target ``test_<name>``; a
measurement is its own make target. "Not yet written" means no test exists yet. The per-unit
sections (*Core test plan*, *Floating-point unit test plan*, *Instruction cache test plan*,
*Scratchpad test plan*, *Slave port test plan*) list the unit-level items in detail. Tests that fail today are in *Known issues*.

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
                                                                  monitor), every rec_* test
Triple mode: one differing core outvoted and flagged, group runs  top_upset_triple,
                                                                  rec_triple_*
Final memory image after any recovery equals a fault-free run     every rec_* test: scratchpad
                                                                  regions, fabric bytes and the
                                                                  shared AMO word against
                                                                  Spike's fault-free run
No read with side effects performed twice                         every rec_* test: accesses
                                                                  that left each group's slot
                                                                  equal Spike's memory
                                                                  instructions; rec_wq_pop
                                                                  (pops, needs dl_wq)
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
Recovery <= 30 cycles from mismatch to resumed fetch     ``make perf_top_recovery`` (tests
                                                         rec_latency_pair, rec_latency_triple)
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
Independent to triple <= 450 cycles with software save,  ``make perf_top_mode_switch`` (tests
back <= 200                                              sl_mode_switch_triple, dual beside
                                                         it: sl_mode_switch_pair); every
                                                         split-lock test prints its figures
                                                         at both presets and checks a
                                                         triple's against the targets at
                                                         flow-offload only
=======================================================  ======================================

Corner cases
------------

==========================================================  ==================================
corner case (requirements, Verification)                    test
==========================================================  ==================================
A fault arrives while a queue pop is outstanding            rec_wq_pop, rec_wq_pop_triple_bm
A second fault hits the same group during recovery          rec_second_fault,
                                                            rec_second_fault_triple_bm,
                                                            rec_restart_limit_bm
A mode switch while a helper sleeps at a barrier and the    sl_barrier_dma, sl_barrier_dma_bm
DMA writes its stack                                        (every functional check at both
                                                            presets; the mode-switch targets
                                                            checked at flow-offload, the
                                                            board-mgmt figures printed)
An LR/SC reservation spans a recovery                       rec_lrsc, rec_lrsc_triple_bm;
                                                            spm_random covers the reservation
                                                            clear input
Grouped fetches diverge on a shared L1 miss                 rec_fetch_diverge,
                                                            rec_fetch_diverge_bm (a member's
                                                            fetch address upset under a
                                                            shared refill, recovered);
                                                            top_shared_miss (triple 0 beside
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
Cluster control's host interrupt bits (*Registers*,    top_irq_bits, top_irq_bits_bm (cores
IRQ_STATUS, IRQ_ENABLE, IRQ_SET): bits 31:5 read 0     idle, no source active; every read in
and no write sets them (IRQ_SET = 0x20, IRQ_ENABLE =   all 32 bits against the document's
0xFFFF_FFE0, all ones); IRQ_SET all ones reads 0x1F;   rules and the cluster model;
irq_host_o follows status AND enable of the five       irq_host_o sampled every core cycle,
defined bits: each enabled alone rises, a disable      at the new level from the first cycle
and the RW1C clear of the last set bit fall            after each write's response and held
                                                       for 20 cycles)
SLVERR/DECERR on uncached loads and stores become      top_faults, top_faults_bm
precise access faults; a refill error on executed
code is an instruction access fault, on code only
fetched no fault
Core exceptions at the top level (architecture,        top_traps, top_traps_bm (every core;
Errors and Address map; core document, Load/store      mcause, mepc, mtval and the unchanged
unit): loads, stores, AMOs and LR/SC to address-map    destination checked by the program,
holes are access faults; AMO and LR/SC to a            every trap compared with Spike: the
peripheral register and to the fabric are answered     addresses lie outside Spike's
with an error by the data router (no AXI access);      memories, and for the scratchpad
misaligned lw, lh, sw, sh, AMO, LR and SC in the own   fetches Spike's reference build
and another region of the scratchpad, the              locks a PMP entry without execute
peripherals, the fabric and a hole are misaligned      over the scratchpad in a routine
exceptions; PMP-denied scratchpad accesses and a       left out of the comparison; the
machine CSR read in U mode, ecall from U; unimp, a     fabric addresses of the AMOs see no
write to mhartid and ebreak in M; fetches from a       AXI burst)
peripheral register, a hole and the scratchpad are
instruction access faults
FIXED and WRAP host bursts, reads and writes, into     top_host_holes, top_host_holes_bm
every kind of hole of the slave window (past the       (responses typed from the fabric slave
scratchpad and the peripheral range, pages 0x11 and    port document, Burst decode, and
0x80, a page without a target, the alias page):        compared with the cluster model by the
DECERR before the burst-type error; the same bursts    scoreboard; the scratchpad words under
into the scratchpad and a register page: SLVERR, no    the SLVERR bursts read back unchanged)
access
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
runs on and is re-synchronized by rollback
One upset in a pair: nothing of that cycle leaves,     top_upset_pair (and _bm)
the pair is held, fault log, fault output and host
interrupt, then recovered by rollback
Mode registers: overlaps rejected, CONFIG and          top_hmr_modes (and _bm): every
GROUP_STATUS; the mode-request cases of a requester    request against the cluster model and
that is not a core (a group with started cores: an     the test's own expectation; groups
enable rejected, a rewrite accepted, the split a       formed with a differing boot address
split-lock exit); a group formed with a differing      are re-synchronized
helper recovers
Split-lock state machines of dl_hmr alone: mode        hmr_splitlock, hmr_splitlock_bm
requests before and after start, entry by the main     (directed, ``dv/hmr``: cores as bundle
core with helper interrupts and SAVED, no lock before  drivers, a stub of the recovery unit's
every member sleeps idle and saved, hold and sync      lock sequence; cycle-exact against the
request at the lock, release, exit with the helpers    document)
cleared, abort with returning helpers, failed lock,
exit pending during the lock, overlap rejection
Rapid recovery unit alone, group slot 0: backup set    recovery_directed,
written only from accepted reports, frozen from the    recovery_directed_bm (directed,
trigger; in-place correction of register and CSR       ``dv/recovery``: backup report, data
words, CORR_COUNT; uncorrectable word: pair held,      port and register port driven by the
triple software path (interrupt, SP writes, clear      bench; cycle-exact against the
once asleep), failed lock; hold, clear, restore beats  document's cycle budget)
and release in the budget's cycles; replay from the
log, not forwarded, mismatch and restart, cancelled
replay grant, full log, retire; restarts in the
restore beats up to the held group; drain of an
outstanding access with the withdraw; a triple's
outvoted member held alone and its majority quiesced
(no access forwarded) until the check ends, hold and
clear together; DEFER_TRIPLE, RESYNC; interrupts
back to a group asleep in replay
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
Routing while a group forms or splits                  not yet written
Software, timer and external interrupts taken by       top_irq_spike, top_irq_spike_bm (every
independent cores under the Spike comparison: the      core, nine interrupts each, W and D
entry before the same instruction as Spike, mcause,    forms, the method below; the sources'
mepc, the handler and mret compared with Spike's       accesses against the unit models, each
commit trace                                           core's valid claims counted)
Peripheral register writes from the cores: word,       top_periph_write, top_periph_write_bm
halfword and byte stores to cluster control            (all cores at once; each store applied
(BOOT_ADDR, ARB_CTRL, CLASS_WEIGHT, AXQOS_MAP,         to the cluster model, which must answer
L1_INVAL, a read-only register), the redundancy        it OKAY; the alias page's and the unit
unit's SP registers, the recovery unit's POLICY and    pages' accesses against the unit
IRQ_ENABLE, the fabric page's AGE_LIMIT, and the       models; the program's read-backs
per-core alias page (EV_MASK, MTIMECMP, MSIP,          against the registers document; the
IC_ENABLE, IC_THRESHOLD, a complete of a line not in   host reads every register at the end,
service), read back through the alias page and the     each value against the model); both
core's own block of pages 0x3 and 0x4                  fail on the fabric page's sub-word
                                                       write (*Known issues*, Failing tests)
The host driver of ``sw/`` on the RTL's register       top_driver, top_driver_bm (the driver
targets: dl_cluster_init, the argument and state       compiled into every core's program,
errors, class, weight and arbiter settings, the        core view; checked as
fault-log routines of a run without faults,            top_periph_write, the pops by the
dl_wq_config, dl_wq_set_marks, dl_wq_pop (one          work-queue model; values the driver
descriptor per core pushed by the host),               returns against the registers
dl_wq_try_pop_queue of an empty queue,                 document). The host-side routines
dl_wq_occupancy, dl_wq_overflow                        (slave-port view, dl_wq_push, the mode
                                                       routines) run against the register
                                                       model of ``dv/sw/driver_check.c`` only
The dispatcher's one pop per cycle: every core         top_wq_pop (``make perf_wq_pop``: pops
issuing try-pops back to back into queues filled       per core cycle, and a pop in every
before boot                                            cycle with a waiting pop, checked);
                                                       top_wq_pop_bm (two pops per core)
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
Top-level functional coverage (host access kinds and   every top_* run; every bin checked by
responses, core access targets, fault kinds, debug     ``make coverage`` (Coverage, Cover
commands and run control, recovery sequences)          points, below)
=====================================================  ========================================

Interrupts under the Spike comparison
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Spike runs each core's program alone, without the cluster's devices, and cannot be told when an
asynchronous interrupt arrived. ``top_irq_spike`` therefore makes the point of every interrupt
a property of the program, the same on the core and on Spike:

1. With ``mstatus.MIE`` = 0 the program sets the interrupt's bit in ``mie`` and raises the
   source itself: its own MSIP (software), its own MTIMECMP written 0, a time in the past
   (timer), its interrupt-controller line 8 + core enabled in its own target (external; the
   test bench holds the line high from before boot).
2. W form: ``wfi`` (it returns once the interrupt is pending and enabled in ``mie``, whatever
   ``mstatus.MIE``), then ``csrsi mstatus, MIE``. D form: ``mstatus.MIE`` set first with the
   ``mie`` bit clear, the source raised, a delay loop of a fixed instruction count (200
   iterations, far longer than the sources' latencies of a few cycles in the event-unit
   document), then ``csrs mie``. In both forms the interrupt is pending before the enabling
   instruction commits, so it is taken before the next instruction, on the core as on Spike.
3. The handler (compared) reads ``mcause`` and ``mepc`` and checks them (``mepc`` by the
   encoding of the instruction after the enabling one), clears the source, clears the
   interrupt's ``mie`` bit (a source that falls a few cycles after its clear cannot enter
   again), counts, logs ``mepc`` in the scratchpad and returns with ``mret``.

Neither trace has a record for an interrupt (Spike logs it as an exception line that the
trace script does not take; the core's trace has no interrupt record), so an interrupt taken
before another instruction, a missing or an extra interrupt shows as a different instruction
stream or a different ``mcause`` or ``mepc`` value, and fails the comparison. The accesses to
the sources are in device routines of fixed size (``tb_unit_begin`` .. ``tb_unit_end``, left
out of the comparison): in the core build they reach the event unit through the alias page and
the interrupt controller, and the unit monitor compares them with the unit models; the
reference build reaches Spike's own devices, on the platform ``top_irq_spike.dts`` (Spike's
CLINT, a PLIC, and a UART whose transmit-empty interrupt is PLIC source 1, all in holes of the
cluster's map). The external routine checks the claim (line 8 + core with bit 31 in the
cluster, source 1 in Spike) and returns only whether it matched. Nine interrupts per core: W
and D forms of each kind, then W external, W software and D timer again.

Debug module (top level)
------------------------

The debug module is tested at the top level only (``dv/top/tests_debug.mk``), at both presets
(the ``_bm`` runs at board-mgmt), on fixed seeds. The APB4 agent (``dv/agents/apb``: driver
with random idle gaps, random PSTRB and PPROT, monitor, protocol checker in the agent's report
and as concurrent assertions in ``dl_apb_if``) drives the debug port; every register read is
compared with the debug module's reference model (``dv/model/dl_debug_model.svh``, written from
the debug module document and the RISC-V External Debug Support 0.13.2), whose hart state comes
from the redundancy unit's boundary and whose register and memory contents come from the commit
trace against Spike, the core document's reset values, the cluster model and the fabric memory
agent. Every core runs ``top_debug.S`` (a loop, then ``top_prog.S``), so every test also ends
with the usual end-of-run checks: each core's whole commit stream equals Spike's, so halts,
steps, triggers and register accesses (restored before resuming) change nothing architectural.

==========================================================  ===============================
feature (the debug module document)                         test
==========================================================  ===============================
Halt and resume of each hart while the others run: no       top_debug_halt (and _bm)
commit while halted, another hart commits; dmstatus
any/all fields, haltsum0, resumeack, havereset and
ackhavereset, nonexistent harts (hartsel = NumCores,
1023); dpc = Spike's next PC, dcsr.cause = haltreq,
mstatus, misa, mhartid, GPRs as Spike has them
Abstract register access: all GPRs, dpc, dcsr, mstatus      top_debug_regs (and _bm)
(MPP rule), mscratch, tselect, tdata1, tinfo read,
written, read back, restored; x0; transfer = 0; cmderr 2
(aarsize, postexec, command types), 3 (regno 0x1020,
0xC000, tcontrol, write of mhartid), 4 (running,
nonexistent hart); commands ignored while cmderr is set;
cmderr write-1-to-clear bit by bit; APB holes with PSLVERR
and no effect; registers that read 0; PADDR[1:0] ignored
Single step (dcsr.step): one commit per step, cause step,   top_debug_step (and _bm)
dpc and GPRs after each of 24 steps, on two harts
A single step whose instruction traps (an ecall into the    top_debug_steptrap (and _bm)
program's own handler, reached through a PC trigger): one
exception record, cause step, dpc = the handler, mcause
11, mepc = the ecall; three steps through the handler
Triggers 0 and 1 with action 1 at a PC: halt before that    top_debug_trigger (and _bm)
PC's next occurrence, cause trigger; tdata1/tdata2 read
back; trigger off by tdata1 = type only
Triggers on data addresses: store = 1 and then load = 1     top_debug_watch (and _bm)
with tdata2 = the loop's word halt the hart before its
next store there and before the load that follows, cause
trigger
Abstract memory access, 8/16/32 bits, with and without      top_debug_mem (and _bm)
postincrement, to the scratchpad (also read through the
slave port), cluster-control registers (ID, VERSION,
FETCH_EN, BOOT_ADDR written and restored) and fabric
memory (each byte in the memory agent's image); cmderr 5
for holes, misaligned addresses, the alias page, an absent
page, AXI SLVERR on read and write (no postincrement);
cmderr 2 for aamsize 3; cmderr 1 during a slow read
Busy rules one at a time (write/read of data0, read/write   top_debug_busy (and _bm)
of data1, write of command and of abstractcs during a
command set cmderr 1 and do nothing else; dmstatus,
haltsum0 and dmcontrol work normally); dmactive cleared
during a command discards its result; aarpostincrement
Run control across harts: resume of a running hart, the     top_debug_run (and _bm)
halt request follows hartsel, every hart halted at once
(haltsum0 all ones), haltreq with resumereq acts as a
halt, harts resumed in random order
A pair or triple formed through the redundancy unit:        top_debug_group_pair,
helper unavailable (dmstatus, haltsum0), its halt request   top_debug_group_triple (and
halts nobody, a command to it gives cmderr 4; a halt of     _bm); the redundancy unit's
the main hart halts every member; the group's registers; a  per-cycle model sees no
GPR write reaches every member; one step moves every        differing bundle
member by one commit; resume restarts all
Cluster reset during debug traffic (the transfer in flight  top_debug_reset (and _bm)
dropped): registers out of reset, havereset for every
hart, the whole run again to Spike's end
The debugger's scratchpad accesses against host bursts on   top_debug_contend (and _bm)
slave lane 0 (the merge ahead of lane 0): every command
ends, reads return the debugger's data, the host's bursts
match the cluster model
A hart whose pair stays held (an output upset, then an      top_debug_held (and _bm)
uncorrectable backup word found by the recovery's check):
neither halted nor running, a halt request halts nothing,
a command gives cmderr 4; another pair halts and resumes
Memory access at the edges of every region (scratchpad,     top_debug_map (and _bm)
peripherals, fabric, holes between them, address 0);
cluster-control offsets without a register (cmderr 5), a
write to the read-only ID ignored, byte and halfword
writes to BOOT_ADDR change only their bytes
ebreak with dcsr.ebreakm enters debug mode: cause ebreak,   top_debug_ebreak (and _bm)
dpc = the ebreak (core 1; Spike's build has a nop there,
left out of the comparison), resumed past it
dmactive = 0 before the first activation and after it is    top_debug_inactive (and _bm),
cleared with a hart halted: registers hold their reset      expected to fail (Known
values (version, authenticated, datacount, havereset        issues)
kept), writes ignored
Resume requests to a nonexistent hart and to a helper       top_debug_cov (and _bm), with
change nothing; register commands with write = 1 that       pair 0 (and the last pair)
write nothing (transfer = 0; aarsize 3 and postexec:        formed as in
cmderr 2; f0: cmderr 3); both triggers with execute,        top_debug_group_pair, whose
store and load matches on an unused address, then off,      group round follows
read back; haltreq with resumereq for a halted pair
==========================================================  ===============================

Not covered: ebreak in U mode (dcsr.ebreaku), dcsr.stepie, triggers with action 0, a command's
capture of hartsel (a register command ends before a second APB access arrives). The debug
module's functional coverage is the ``cg_debug_*`` covergroups (Coverage, Cover points).
Rapid recovery and split-lock
-----------------------------

Written from the rapid recovery document, the redundancy unit's *Split-lock* and the unit
interfaces' *Redundancy and recovery*. Every test runs on the one top-level test bench of its
Preset, selected by plusargs (``dv/top/tests_recovery.mk``). The reference is the recovery
controller model (``dv/model/recovery_ctrl``, C++ over DPI), stepped every cycle from the test
bench's own compare of the members' bundles and its count of the main slot's outstanding
accesses; the tracker (``dv/top/top_recovery_track.svh``) compares the cores' hold, clear and
restore ports with it cycle by cycle. Spike gives the architectural state at the rollback point.

=====================================================  ========================================
feature                                                test and what it checks
=====================================================  ========================================
Recovery of a pair or a triple after an upset of a     rec_pair_out, rec_pair_rf,
member's output bundle (one cycle), its register       rec_pair_pipe, rec_triple_out,
file (one bit of the loop's state) or its EX/MEM       rec_triple_rf, rec_triple_pipe,
register (result, data address or store data, the      rec_pair_mix_bm, rec_triple_mix_bm:
address and store data also in the core's request      hold from the cycle after the mismatch
register where it holds that access), six to eight
upsets per run on fixed seeds
                                                       (a triple with one outvoted member:
                                                       that member held alone at once with
                                                       no response reaching it, the majority
                                                       quiesced, no access granted, until its
                                                       check ends, then hold and clear
                                                       together), drain and check (6
                                                       cycles), one clear
                                                       of every member, 16 restore beats
                                                       (beat k: x(2k+1), x(2k+2); beat 0 the
                                                       machine state and PC), release, all
                                                       against the model; restored registers
                                                       and PC equal Spike's state at the
                                                       rollback point (the commits up to two
                                                       cycles before the mismatch, one while
                                                       the report is combinational); members
                                                       bit-identical; commits against Spike
                                                       from the rollback record; memory image,
                                                       accesses sent once, fault log, fault
                                                       outputs, recovery page
Backup words upset (single bit corrected in place and  rec_pair_backup(_s2),
counted; double bit: pair held, triple released for    rec_triple_backup(_s2) (single, two
software re-synchronization with its outvoted member   seeds each), rec_pair_backup2_bm,
held alone)                                            rec_triple_backup2_bm (double):
                                                       CORR_COUNT, UNCORR_COUNT, STATUS,
                                                       GROUP_STATE against the model, the
                                                       fault log's FaultBackupCorr/Uncorr
One pair recovering beside independent cores           rec_pair_indep: the independent cores'
                                                       commits and memory against Spike
Second mismatch in a restore beat 3 .. 15: the         rec_second_fault (pair),
sequence restarts from the frozen set                  rec_second_fault_triple_bm; a register
(FaultRecoveryAgain); a register-file upset during     upset of a member in the restarted
the restarted drain is overwritten; past three         drain; rec_restart_limit_bm (four
restarts the group stays held                          second mismatches: RecHeld)
LR/SC reservation across a recovery                    rec_lrsc, rec_lrsc_triple_bm: the SC
                                                       after the release fails unless the SC
                                                       is answered from the replay log or its
                                                       LR runs afresh; the retry outside
                                                       Spike's trace makes the final word
                                                       Spike's
Fetch divergence on a shared L1 miss                   rec_fetch_diverge (triple),
                                                       rec_fetch_diverge_bm (pair): the
                                                       recovery clear's fetch kill at the L0,
                                                       shared refills still serve the
                                                       independent cores
Recovery latency with nothing outstanding              rec_latency_pair, rec_latency_triple:
                                                       ``make perf_top_recovery`` prints the
                                                       worst and mean cycles from the
                                                       mismatch to the resumed fetch (the
                                                       restored PC's block) and fails above 30
Fault while a queue pop is parked                      rec_wq_pop, rec_wq_pop_triple_bm: the
                                                       drain withdraws the pop (retry value),
                                                       the replay answers it, software pops
                                                       again; QPOPPED equals the pushes,
                                                       every descriptor stored once, in order;
                                                       in the triple the quiesced majority
                                                       commits the retry before the rollback,
                                                       which the accesses' count takes back
Split-lock entry and exit at run time with sw/boot.S   sl_mode_switch_triple,
and sw/split_lock.S: helper interrupt, save, SP        sl_mode_switch_pair,
registers, lock, restore from the backup set, exit,    sl_mode_switch_triple_bm:
helper reload                                          ``make perf_top_mode_switch`` prints
                                                       entry and back cycles at both presets
                                                       (fails above 450 / 200 for a triple
                                                       at flow-offload, where the
                                                       requirements measure the targets);
                                                       every kept register of each helper's
                                                       thread, each helper's resumed thread,
                                                       the critical section's result; at the
                                                       end GROUP_STATUS, PAIR_MODE[0],
                                                       TRIPLE_MODE[0], SPLIT_STATUS and SP
                                                       registers 0, and an empty fault log
Mode switch while a helper sleeps at a barrier and     sl_barrier_dma, sl_barrier_dma_bm:
the DMA writes its stack                               every core but 0 parked at barrier 0;
                                                       the helper's wait withdrawn by its
                                                       helper interrupt and re-issued after
                                                       the reload, the others' waits kept
                                                       through the group (the helper parked
                                                       in the cycle before its interrupt and
                                                       answered before the section, every
                                                       waiting core outside the group parked
                                                       until the exit, checked); DMA
                                                       descriptors into every waiting core's
                                                       stack buffer, the helper's pushed
                                                       before its helper interrupt and kept
                                                       coming until the section (DMA words
                                                       written in between and one ending
                                                       after it, checked); every completion
                                                       OK with its tag in order, every
                                                       buffer's data (by its thread and read
                                                       back through the slave port), the end
                                                       checks above; the entry and back
                                                       figures printed at both presets and
                                                       checked at flow-offload only
Replay fault: a re-executed access differs from its    rec_replay_fault (pair),
log entry (rapid recovery document, Replay)            rec_replay_fault_bm (triple): the
                                                       upset in the cycle after an uncancelled
                                                       grant, so the log holds entries; at
                                                       the release one address bit of the
                                                       first re-executed access inverted in
                                                       every member's EX/MEM register; the
                                                       tracker compares each replay grant
                                                       with the entry it inferred (the
                                                       requests the slot forwarded): a
                                                       difference is a trigger while
                                                       replaying (FaultReplay, held at once,
                                                       restart) against the model every
                                                       cycle; then the log replays from its
                                                       head again; Spike, memory image,
                                                       accesses sent once, the fault log
RESYNC of an idle triple                               rec_resync, rec_resync_bm: the host's
                                                       write takes effect in the cycle after
                                                       the recovery page accepts it; a
                                                       sequence like an outvote (majority
                                                       quiesced, then held), GROUP_CAUSE 0, no
                                                       fault event, rollback and replay
                                                       against Spike
POLICY.DEFER_TRIPLE = 1                                rec_defer, rec_defer_bm: an outvoted
                                                       helper held alone (no commit, no
                                                       response) while the majority runs on
                                                       150 .. 400 cycles without a sequence,
                                                       OUTVOTED and the recovery page read
                                                       then; alternately a second differing
                                                       member (held at once) or RESYNC (the
                                                       majority quiesced) re-synchronizes
                                                       every member
Backup register words upset in the frozen set          rec_backup_rf (pair), rec_backup_rf_bm
                                                       (triple): one data bit of a word x1 ..
                                                       x31 inverted in the cycle after the
                                                       trigger, before its check beat:
                                                       corrected and counted, the restored
                                                       register equal to Spike's
Backup words upset outside a sequence                  rec_backup_idle (triple),
                                                       rec_backup_idle_bm (pair): a register
                                                       word the loop does not write (kept
                                                       until the next check: corrected,
                                                       counted), two bits of a PC or
                                                       machine-state word or one bit of a
                                                       register the loop writes (rewritten by
                                                       the next accepted report: the next
                                                       check finds nothing), the tracker
                                                       following each word's rewrites
Split of a group held after an uncorrectable word      rec_held_split, rec_held_split_bm:
                                                       pair 0 held (RecHeld), the host's
                                                       EN = 0: one clear cycle of both
                                                       members, with the hold, in the cycle
                                                       after the accepted write; the
                                                       controller idle with an empty log;
                                                       each member's first fetch at its own
                                                       boot address and its own program to
                                                       its end against Spike
WFI in the re-executed stream before its last logged   rec_wfi_replay, rec_wfi_replay_bm
access (a replay fault from the main slot's sleep)     (*Known issues*: the recovery unit's
                                                       change): the frozen PC word upset
                                                       after its check beat, so the restored
                                                       PC lands on a WFI sled with no
                                                       interrupt pending; a replay fault in
                                                       the cycle after each sleep, restarts,
                                                       held after the third
Uncorrectable backup word after a restart while the    rec_sw_restart, rec_sw_restart_bm
log replays, one member outvoted (the software path)   (*Known issues*): a second outvote in
                                                       the cycle after the release, the
                                                       majority quiesced and replaying, two
                                                       bits of a machine-state word of the
                                                       frozen set: RecSwWait, the member held
                                                       alone, the majority's program to its
                                                       end against Spike
Split-lock exit of a triple under DEFER_TRIPLE = 1     rec_defer_exit, rec_defer_exit_bm (a
with an outvoted member                                helper outvoted in the section, held
                                                       alone until the exit, reloads its own
                                                       frame); rec_defer_exit_main,
                                                       rec_defer_exit_main_bm (the main core
                                                       outvoted: re-synchronized at once,
                                                       never held alone; *Known issues*);
                                                       every thread's kept registers and the
                                                       section's result
Exit of a running triple swept over its loop's         exit_sweep (top_exit_loop.S,
memory instructions, at flow-offload, where helper     ``dv/top/tests_lockstep.mk``, fixed
core 2 is the main core of group slot 2 (redundancy    fabric latency): triple 0 formed before
unit, Mode requests case 10, Split-lock, Exit; rapid   startup with core 0's build at every
recovery, Backup set, Replay log)                      member's boot address, one cluster reset
                                                       per point, the host's EN = 0 at every
                                                       cycle of the loop's first three
                                                       iterations (the window found and
                                                       printed by the first point;
                                                       ``+ex_span=16``: the whole loop); per
                                                       point no assertion, core
                                                       0's program to its end against Spike
                                                       with each access sent once, the
                                                       scratchpad, AMO and fabric words' final
                                                       values, each helper cleared once with
                                                       the hold in the cycle after the
                                                       acceptance and booting to its park loop
                                                       by its hart ID, TRIPLE_MODE,
                                                       GROUP_STATUS, SPLIT_STATUS, no fault;
                                                       fails unless the acceptance cycle held
                                                       a commit of each of the loop's four
                                                       memory instructions; prints the points
                                                       and the processor time
Abort of a split-lock entry of triple 0 swept over     abort_sweep (top_exit_abort.S with
its last cycles (Mode requests cases 6, 7 and 10,      sw/boot.S and sw/split_lock.S): the
Split-lock, Abort and Exit)                            host's EN = 0 at every cycle from 8
                                                       before the first point's lock to 20
                                                       after its release (the group's read of
                                                       its mode register; a cycle in which the
                                                       page held another request while the
                                                       write waited counts), one reset per
                                                       point, the main core woken by its MSIP;
                                                       every core's exit value (the helpers'
                                                       kept registers through save, clear and
                                                       reload); before the lock: ABORTED, the
                                                       main core never held or cleared; in the
                                                       lock sequence: the exit applied at the
                                                       release; after it: the section run or
                                                       not, as the group read its mode
                                                       register; SPLIT_STATUS, every SP
                                                       register 0, no fault; fails unless all
                                                       three occur; prints the points and the
                                                       processor time
A triple held on purpose: two members upset            upset_two, upset_two_bm
differently in one cycle (redundancy unit, Triple      (``dv/top/tests_lockstep.mk``): a
mode: two differing members)                           member's output bundle in one data
                                                       address bit and another member's
                                                       EX/MEM access address in another bit,
                                                       requested together and applied in the
                                                       same cycle (checked); the boundary
                                                       model's two-member case: the main slot
                                                       gated like a mismatching pair's in that
                                                       cycle, held from the next (no request,
                                                       no commit); one FaultTripleOutvote
                                                       entry with the lower member, MULTI and
                                                       MEMBERS = both (compared in the log),
                                                       fault output and code, host interrupt;
                                                       the sequence held at once (no
                                                       quiesce), rollback, HELD and OUTVOTED
                                                       clear after the release; three per run
                                                       on random triples, Spike, memory,
                                                       accesses once
The same with an uncorrectable backup word: the        upset_two_held, upset_two_held_bm:
triple stays held; its split                           FaultBackupUncorr, RecHeld (no
                                                       software path: the majority was held),
                                                       TRIPLE_MODE HELD and OUTVOTED,
                                                       GROUP_STATUS and the recovery page
                                                       read while held; the host's EN = 0 of
                                                       TRIPLE_MODE[0]: one clear of every
                                                       member, with the hold, in the cycle
                                                       after the accepted write; each member's
                                                       first fetch at its own boot address and
                                                       its own program to its end against
                                                       Spike
Sleep and wake in lockstep: a group at a barrier, in   ls_sleep (triple 0), ls_sleep_pair,
WFI and in a blocking pop, beside independent cores    ls_sleep_bm (pair 0): top_ls_sleep.S,
                                                       barrier 0 of every logical core (the
                                                       group arrives first), WFI ended by the
                                                       host's MSIP once the core has slept 50
                                                       cycles, a blocking pop of the core's
                                                       own queue filled once it has slept 50
                                                       cycles; the boundary model every cycle
                                                       (members' gated clocks, inputs and
                                                       commits equal), the unit models; each
                                                       core's gated cycles per phase from its
                                                       report's next PC: the group slept and
                                                       woke in every phase, every helper
                                                       exactly as long as its main core;
                                                       Spike outside the unit part, the
                                                       descriptors in memory, queues empty
The release input of the redundancy unit, in a         ls_sleep_upset (triple),
sleeping group                                         ls_sleep_upset_bm (pair): a helper's
                                                       output upset once the group has slept
                                                       50 cycles in each phase; the recovery
                                                       withdraws the parked read, the program
                                                       re-issues it (WFI: re-executed); every
                                                       group_release in the recovery model's
                                                       release cycle, the reservation clear
                                                       of every member and the group event in
                                                       the next cycle and in no other cycle
                                                       after the boot, HELD and OUTVOTED
                                                       clear
Debug halt and single step of a group asleep in WFI    ls_sleep_debug (triple),
                                                       ls_sleep_debug_bm (pair): once the
                                                       group has slept 50 cycles in its WFI
                                                       the debug module halts its hart: every
                                                       member halted, no commit while halted;
                                                       a step (dcsr.step) moves every member
                                                       by one commit and halts it again; the
                                                       resume, the group asleep again before
                                                       the host's MSIP; the debug-module
                                                       model compares every dmstatus read
Interrupt routing while a group forms and splits       sl_irq_triple, sl_irq_pair,
through split-lock                                     sl_irq_triple_bm, sl_irq_pair_bm:
                                                       top_sl_unit.S with sw/boot.S and
                                                       sw/split_lock.S; lines of target 0 and
                                                       of helper h pulsed after h's helper
                                                       interrupt (before the lock) and with
                                                       the group formed; the group claims its
                                                       two in its section, h's stay pending
                                                       while the group exists (IC_PENDING)
                                                       and h claims them after the split; the
                                                       interrupt-controller model compares
                                                       every claim and every slot's inputs;
                                                       claimed lines, one claim per line,
                                                       nothing pending or claimed at the end
A queue pop while a group forms and splits             sl_wq_triple, sl_wq_pair,
                                                       sl_wq_triple_bm, sl_wq_pair_bm: h
                                                       parked in a pop of its queue when the
                                                       entry starts (withdrawn by its helper
                                                       interrupt, re-issued after the
                                                       reload); a descriptor for the group
                                                       pushed in the entry, one for h (kept:
                                                       QSTATUS occupancy 1) and a second one
                                                       for the group with the group formed
                                                       and its pop parked; the work-queue
                                                       model compares every pop; each
                                                       descriptor at its core, queues empty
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
Register-target response register (both settings of    common_reg_rsp
ReadyWhileTaken): ready with a response waiting only
when it is taken (or never), response one cycle
later and held until taken, write data 0, error flag
and source, random rates, reset under traffic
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
presented; the read capacity (at most two bursts per
read ID, DmaBursts x 16 beats requested and not
answered) and DmaBursts write bursts in flight
Read credit in beats: short bursts (row tails of any   dma_tails (and _bm): 2D only, latency
alignment) take only their beats, so more read         80 to 160 cycles, reordering, 70 %
bursts are outstanding than there are read IDs         interleaving; requires a channel with
                                                       more read bursts outstanding than read
                                                       IDs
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
scratchpad and back                                    figures printed; at flow-offload both
                                                       fabric-to-scratchpad copies, 64 rows of
                                                       1 KiB and 256 rows of 256 bytes from 3
                                                       bytes past a beat boundary, at least
                                                       3.5 words per cycle)
Descriptor sequencing: descriptors back to back on     dma_stream (and _bm): 64 descriptors of
one channel, the next one loaded while the current     256 bytes per channel on every channel
one's writes drain, completions in push order, each    at once, three in five fabric to
descriptor's status its own                            scratchpad, the others scratchpad to
                                                       fabric and to scratchpad, any byte
                                                       alignment, four descriptors held ahead
                                                       of the entries taken, register accesses
                                                       back to back; every entry (status, tag,
                                                       order), event and destination byte
                                                       against the model
Abort with descriptors in flight and queued            dma_stream_abort (and _bm): the same
                                                       stream with one abort per channel at a
                                                       random point; pending descriptors end
                                                       OK or ABORTED (the later ones of an
                                                       abort ABORTED once one is), pushes
                                                       refused while ABORTING pushed again,
                                                       every later descriptor OK
Error in the second of two overlapping descriptors:    dma_overlap_err (and _bm): rounds of A
the first completes with its own status, the second    (fabric to scratchpad, no fault), B
ends with its error, a descriptor loaded behind it     (fabric R error or scratchpad write err,
rolled back, the channel stopped with it waiting       both fabric to scratchpad, so B is
                                                       loaded behind A; scratchpad read err
                                                       and fabric write error, which run one
                                                       at a time) and C (fabric to
                                                       scratchpad); A OK, B READ_ERROR or
                                                       WRITE_ERROR, then STOPPED, ERROR, no
                                                       entry waiting and QUEUED 1; after
                                                       RESTART C OK; faulty areas used once
Throughput of a stream of 64 descriptors of 256        dma_stream_perf (make target
bytes on one channel                                   ``perf_dma_stream``, both presets): words
                                                       per core cycle of scratchpad to
                                                       scratchpad, fabric to scratchpad and
                                                       scratchpad to fabric (256-byte aligned)
                                                       and of a mixed stream at any alignment,
                                                       memory latency 96 cycles, from the first
                                                       to the last destination write and from
                                                       the first push; printed, no limit: the
                                                       DMA document gives these as estimates,
                                                       not targets. Measured at flow-offload,
                                                       first to last write, with the
                                                       descriptors loaded behind the current
                                                       one / before it: fabric to scratchpad
                                                       1.96 / 0.52, scratchpad to scratchpad
                                                       1.65 / 1.61, scratchpad to fabric
                                                       0.46 / 0.45, mixed 0.67 / 0.65 words
                                                       per core cycle (board-mgmt 0.57 /
                                                       0.46, 0.90 / 0.89, 0.41 / 0.41, 0.37 /
                                                       0.35)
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

Lint and elaboration
--------------------

``make lint`` (Verilator ``-Wall`` and slang) and ``make elab`` (Yosys, ``syn/elab.tcl``) check
two wrappers at both presets: the cluster (``dl_cluster_lint``) and the common cells
(``dl_common_lint``). The cluster builds every unit with the parameter values it ships with, so
a unit's own wrapper at the same values repeats part of the cluster's check and finds nothing
more; every unit wrapper sets the same values (the Cfg of its preset, the port structs of
``dl_pkg`` or ``DL_CLUSTER_TYPEDEFS``, and the cluster's own ``SlotIdx``, ``PagePresent``,
``WqPushPresent``, ``NumIrqSources``, ``FaultLogDepth`` and ``RetireOnResponse``). The common
cells' wrapper sets values no unit sets (FIFO depths 4 and 3 with and without fall-through, the
two-clock cells on a second clock, the RAM wrappers as a macro, a flop array and a two-port
array) and stays. The unit wrappers stay in ``lint/`` for ``make lint-<wrapper>.<P>`` and
``make elab-<wrapper>.<P>`` while a unit is worked on (``LINT_UNIT_TOPS``: seconds, where the
cluster takes minutes). A unit wrapper that sets a parameter value the cluster does not use
goes back into ``LINT_TOPS``.

Mutation testing
----------------

``make mutants`` is the requirements' mutation sign-off (*Verification and sign-off*): 30
one-line faults of the RTL, each applied to a copy of the tree and run against the test that
must catch it. The faults are deliberate test bugs, kept in one table,
``dv/mutants/mutants.tsv``, and applied only to copies in ``$(BUILD)/mutants/<id>/``; none is
ever a switch in the product.

The draw. The lines were drawn once with ``shuf`` from the candidates of the RTL at one commit;
the table's header holds the exact command, the seed, the commit and the rules, so that the draw
can be repeated (``python3 dv/mutants/mutants.py draw 20261219 15``). A candidate is a line of a
``.sv`` file under ``rtl/`` (not the simulation models of the platform's RAM macros in
``rtl/common/tech/``) that holds an operator or an assignment, or is an ``if``, ``case`` or
``for`` header: not comments, blank lines, module and package headers, parameters, types and
other declarations without logic, ``begin``, ``end`` and labels alone, the assertion sections
(``ifndef SYNTHESIS``), elaboration checks and their messages, the asynchronous reset test and
lint sinks. Function bodies count, in packages too. 6,902 lines qualified. A line is control if
it is (or continues) a condition, or assigns a signal whose name ends in a control word (state,
valid, ready, grant, request, enable, select, count, pointer, credit, stall, hold, flush and a
few more, listed in the header); datapath otherwise. The table takes the lines in draw order
until it has 15 of each class: the first 38 lines of the draw.

The faults. One per line, of the kinds a designer makes: an inverted condition, a wrong operator,
an off-by-one or wrong constant, a wrong index or signal, a missing term, a wrong next state or
reset value. The old text is found exactly once in its file (``make mutants-check`` checks it
after an edit of the RTL). Each names the test that must catch it, in the smallest configuration
that has the line: the unit's bench at board-mgmt where the bench takes a preset. Six rows had
only the board-mgmt top-level bench, which each of them built again from its mutated copy
(m04, m09, m18 and m23 in the debug module, m10 in the event page, m22 in the work-queue
store); each now names a unit bench that holds the module, written for these rows from the
unit's specification with its own checks, and was run against it (*Unit benches of the
mutation rows*, below). The table's note column says which test killed them before.

*Unit benches of the mutation rows.* Each is one Verilator build at board-mgmt and a test of
``make test`` too (``dv/<bench>/unit.mk``); each run takes seconds.

* ``debug_unit_bm`` (``dv/debug_unit``, ``tb_debug_unit``): ``dl_debug`` alone. The APB agent
  (``dv/agents/apb``) on ``clk_fabric``; models of the harts (halted a few cycles after a halt
  request, running a few cycles after a resume request; the debug register port ready at
  random and answering in one to four cycles: GPRs, four CSRs, err for any other register or a
  hart that is not halted) and of the bus master's three targets (scratchpad with its response
  the cycle after the grant, register bus, fabric; error answers on some pages and fabric
  addresses), from the debug module document and the unit interfaces. Every register read is
  compared with the debug module's model (``dv/model/dl_debug_model.svh``, the top-level debug
  tests' model) over a view that keeps the bench's own expectation of every hart register and
  memory byte; every register or memory write that a command ends with is compared with what
  reached the models. Steps: the registers out of reset, inactive and active, an APB hole; per
  hart havereset, halt, register writes and reads (x0 included), every command error
  (unsupported size, postexec, command type, no such register, a running hart), transfer = 0
  and resume; the busy rules with a command held by the register port; memory commands of
  every size on the three paths with postincrement, misaligned addresses, holes and error
  answers; a helper (unavailable) and a held hart; dmactive = 0; then 60 random operations.
  Not exercised: single step and triggers (the core's side), reset under traffic.
* ``event_unit_bm`` (``dv/event_unit``, ``tb_event_unit``): ``dl_event``'s event page. One
  access at a time from a random requester (core slots with ``try_only``, the slave path, the
  debug module), on the page and, for core slots, through the alias window, against a register
  model written from the event unit document (Registers; Register access pipeline: byte
  enables, err for offsets without a register, read-only writes ignored, write-only reads 0;
  Event buffers and masks; Host event buffer): every offset of the page's first 1 KiB, the
  host mask, buffer and clear, triggers into cores and the host, masks, buffers, clears,
  non-blocking EV_WAIT, MSIP, MTIMECMP, barrier masks; random pulses of the DMA, queue and
  group event lines. When the unit is quiet the interrupt outputs are compared: the host's,
  each core's event and software bits, and the timer bit where MTIMECMP is 0 or all ones.
  Not exercised: blocking reads (park, withdraw, barrier arrivals), mtime's value, the
  interrupt controller's page.
* ``wq_unit_bm`` (``dv/wq_unit``, ``tb_wq_unit``): ``dl_wq``. One operation at a time: a
  register access from a random requester, on the page or through the alias sub-window, or a
  push; against a model written from the work-queue dispatcher document: registers and their
  error offsets, pushes stored and dropped (full, disabled, absent queue) with their
  responses, try-pops (dispatch and directed, a core's own block and another requester's empty
  answer, POP_HI and POP_STATUS), watermark crossings and their sticky flags, overflow, flush,
  counter clear, the event pulses counted per queue and the host interrupt when quiet. A
  dispatch pop may take any eligible queue of the lowest class present: descriptors are unique,
  so the answer names its queue, which must be one of those (the weighted round-robin order is
  not predicted). Not exercised: blocking pops, park and withdraw.

The runner (``dv/mutants/mutants.py``, ``dv/mutants/unit.mk``): a snapshot of ``rtl/``,
``dv/``, ``sw/``, ``lint/`` and the Makefile; for each mutant a copy of it, the change applied
by exact text (a target failure if the old text is not found exactly once), and the test run by
its own make in the copy with its own ``BUILD``, with plain benches (``COVERAGE=0``: no
coverage counters, otherwise the benches of ``make test``). Shared between mutants: the
unmutated programs of the top-level tests (ELF, images and Spike's traces, which do not depend
on the RTL), built once where a row names a top-level test (none does now), and the compiled
objects: every C++ compile goes through ccache (Verilator's ``OBJCACHE``), with one cache in
``$(BUILD)/mutants/ccache`` and paths taken relative to the mutants' folder, so that a mutant
recompiles only the files of Verilator's output that its mutation changed and reuses the
run-time library and the C++ models. The mutants whose tests run one simulator binary (found
in the test's recipe by ``make -n``; ``fabric_mst_regs_bm`` and
``fabric_mst_counters_clear_bm`` run one bench, for instance) form a group: the first builds
the bench alone and fills the cache, the others start when it has ended.

Verilator runs through the script, which records its exit status and builds in two steps: Verilator
writes the C++ without grouping it (``--output-groups 0``; by default it concatenates its files into
one group per build job, so that a change in one file recompiles a whole group: in the recovery
unit's bench, 22 files and 33 MB of C++, m24's mutation changes one file of 0.4 MB, whose group of
10 MB was compiled again), then the bench's make compiles it file by file
(``VM_PARALLEL_BUILDS=1``), without Verilator's precompiled header, where several mutants build the
bench and its files average 512 KiB or more (the recovery unit's bench; with the precompiled header
a compile that included it missed ccache in the bench's second build although its own file had not
changed: m26 took 148 s, without it 24 s), and as one file otherwise: for a bench of many small
files a compile per file costs more than the later mutants save (m15's mutant, whose bench is the
core's with 83 files and 6.8 MB of C++: 143 s of processor time built file by file, 65 s with
Verilator's two groups; one compile of the whole C++ took 34 s). A test is stopped at its bench's
first failed check: the line ``[<time>] <name>: ERROR: ...`` that ``dl_tb_report`` prints for a
check that fails, after which the run's verdict can only be FAIL (m27's test went on to its
watchdog, 800,000 cycles later); the test's output is line-buffered (``stdbuf -oL``), so that the
line reaches the runner when it is printed. The verdicts:

* KILLED: the test failed by its own checks, an assertion or its watchdog (a ``FAIL`` or
  ``ERROR`` line, or a simulator error, after a successful build), or the runner stopped it at
  its first failed check (the verdict line names it).
* SURVIVED: the test passed.
* PROVED: the test passed, and the table names a proof (below) that shows the mutant equivalent.
* WAIVED: survived, with a reason in the table (at most two).
* ERROR, never a kill: the old text not found once, a build error, no build that read the
  mutated file, a crash (signal), a wall-clock time-out (``MUTANT_TIMEOUT``, 1,800 s), or a
  failure without a check's message.

It prints a line per mutant, a summary and the cache's hits and misses, and fails if a mutant
survived unwaived or could not run, or if ccache is missing. ``MUTANT_IDS`` runs a subset;
``JOBS`` mutants run in parallel, the first of each group first, the top-level ones before the
others (their benches take minutes to build).

Equivalent mutants are proved with a SymbiYosys miter of the module against its mutant
(``dv/mutants/<id>_equiv.sv`` and ``.sby``): the same inputs into both, reset in the first cycle,
every output compared in every cycle, abc pdr. eqy cannot prove these: its partitions start
from arbitrary register values, and these mutants differ only in states that reset never
reaches. Each miter was checked to fail on a mutant of the same module that is not equivalent.

Results. ``bash -c 'time make JOBS=2 mutants'`` on a cold cache (``build/mutants`` removed
first, the ccache folder with it), on the shared 8-processor machine under a load of about 18
from the other work on it: 28 killed, 2 proved equivalent, none waived, none survived; the
target passes. 462 s of wall-clock time and 990 s of processor time (bash's ``time``: user
921 s, system 69 s; the runner's own count 982 s), the longest mutant m20 (159 s of
wall-clock time); ccache 158 hits and 96 misses. Before the changes described above
(the unit benches of the six top-level rows, the grouping by binary, the two-step
builds, the stop at the first failed check, m20's proof after scorr), the same command on the
24 rows that already named unit benches, with the runner as it was, took 1,476 s of
wall-clock time and 1,715 s of processor time (the runner's count 1,712 s); the six rows that
built the board-mgmt top-level bench were not run again: in the CI run of the merged tree they
took about 3,080 s of its 4,791 s of processor time (by difference from the 1,712 s), 366 to
481 s of wall-clock time each in an earlier run (2,356 s wall clock and 4,295 s of processor
time for all 30, ``JOBS=2``). Runs between: 1,555 s (before the output was line-buffered and
m20's proof changed) and 1,307 s (before the file-by-file builds left out the precompiled
header; m24 and m26 then took 145 s and 126 s). Processor time here moves with the machine's
load: m20's proof took 234 s and 427 s of processor time in two runs of the same input before
it was changed. Per row, processor seconds of the runner's
count (before: the run of the 24 rows; after: the last run; verdict from: the runner's stop at
a failed check, an assertion's stop, the test's end, the proof):

====  ============================  ===============  ======  =====  ==================
id    test before                   test now         before  after  verdict from
====  ============================  ===============  ======  =====  ==================
m01   pkg_cfg_valid                                  17      16     first failed check
m02   fabric_mst_regs_bm                             69      38     first failed check
m03   hmr_splitlock_bm                               37      14     assertion
m04   top_debug_regs_bm             debug_unit_bm    -       9      first failed check
m05   slave_router_bm                                38      18     assertion
m06   slave_random_bm                                46      15     first failed check
m07   icache_random_bm                               19      16     assertion
m08   recovery_directed_bm                           157     174    first failed check
m09   top_debug_regs_bm             debug_unit_bm    -       10     first failed check
m10   top_regs_bm                   event_unit_bm    -       10     first failed check
m11   slave_cctrl_bm                                 44      17     first failed check
m12   slave_random_bm                                114     14     first failed check
m13   common_cdc_handshake                           12      7      first failed check
m14   dma_random_bm                                  120     80     first failed check
m15   core_debug_step                                65      33     proved
m16   icache_random_bm                               17      17     first failed check
m17   spm_hammer                                     107     76     assertion
m18   top_debug_halt_bm             debug_unit_bm    -       9      first failed check
m19   core_leaf_decoder                              26      22     end of test
m20   core_clear                                     300     158    proved
m21   dma_abort_bm                                   37      48     first failed check
m22   top_wq_bm                     wq_unit_bm       -       7      first failed check
m23   top_debug_regs_bm             debug_unit_bm    -       9      first failed check
m24   recovery_directed_bm                           143     23     assertion
m25   common_rr_arb                                  6       5      assertion
m26   recovery_directed_bm                           54      24     first failed check
m27   core_debug                                     202     57     first failed check
m28   core_frontend_pred_bm                          9       10     first failed check
m29   icache_random_bm              icache_merge_bm  19      21     first failed check
m30   fabric_mst_counters_clear_bm                   55      29     first failed check
====  ============================  ===============  ======  =====  ==================

====  ========  ==============================  ====  ============================  ======
id    class     file (in rtl/)                  line  test                          result
====  ========  ==============================  ====  ============================  ======
m01   datapath  pkg/dl_pkg.sv                   280   pkg_cfg_valid                 KILLED
m02   datapath  fabric/dl_fabric_mst_regs.sv    114   fabric_mst_regs_bm            KILLED
m03   control   hmr/dl_hmr.sv                   319   hmr_splitlock_bm              KILLED
m04   control   debug/dl_debug_cmd.sv           170   debug_unit_bm                 KILLED
m05   datapath  interconnect/dl_data_router.sv  95    slave_router_bm               KILLED
m06   datapath  fabric/dl_fabric_slv_lane.sv    68    slave_random_bm               KILLED
m07   control   icache/dl_l0.sv                 599   icache_random_bm              KILLED
m08   control   recovery/dl_recovery_ctrl.sv    328   recovery_directed_bm          KILLED
m09   control   debug/dl_debug_cmd.sv           216   debug_unit_bm                 KILLED
m10   datapath  event/dl_event_page.sv          165   event_unit_bm                 KILLED
m11   datapath  top/dl_cluster_ctrl.sv          255   slave_cctrl_bm                KILLED
m12   datapath  fabric/dl_fabric_slv_wr.sv      215   slave_random_bm               KILLED
m13   control   common/dl_cdc_handshake.sv      134   common_cdc_handshake          KILLED
m14   control   dma/dl_dma_spm.sv               220   dma_random_bm                 KILLED
m15   datapath  core/dl_core_debug.sv           159   core_debug_step               PROVED
m16   datapath  icache/dl_l0.sv                 270   icache_random_bm              KILLED
m17   datapath  interconnect/dl_spm_arb.sv      153   spm_hammer                    KILLED
m18   datapath  debug/dl_debug_regs.sv          128   debug_unit_bm                 KILLED
m19   control   core/dl_core_decoder.sv         222   core_leaf_decoder             KILLED
m20   datapath  core/dl_core_ras.sv             126   core_clear                    PROVED
m21   control   dma/dl_dma_rd.sv                133   dma_abort_bm                  KILLED
m22   datapath  wq/dl_wq_store.sv               291   wq_unit_bm                    KILLED
m23   datapath  debug/dl_debug_cmd.sv           94    debug_unit_bm                 KILLED
m24   datapath  recovery/dl_recovery_replay.sv  270   recovery_directed_bm          KILLED
m25   control   common/dl_rr_arb.sv             108   common_rr_arb                 KILLED
m26   control   recovery/dl_recovery_ctrl.sv    238   recovery_directed_bm          KILLED
m27   control   core/dl_core_debug.sv           157   core_debug                    KILLED
m28   control   core/dl_core_align.sv           146   core_frontend_pred_bm         KILLED
m29   control   icache/dl_l1.sv                 560   icache_merge_bm               KILLED
m30   control   fabric/dl_fabric_mst_regs.sv    180   fabric_mst_counters_clear_bm  KILLED
====  ========  ==============================  ====  ============================  ======


The core bench's debug and clear tests (m15, m20, m27) run at flow-offload: ``dl_core_tb``
has no other preset, and the extended core bench (``core2``), which builds board-mgmt too,
has its debug tests at flow-offload only, so no board-mgmt test reaches these lines (a
board-mgmt debug test of the core is not written). ``spm_hammer`` runs both presets, as
registered; every other unit test named is a board-mgmt run where its bench takes a preset.
Kills are by the tests' own checks (scoreboards, models, the register walks; m27's "core did
not halt", 200,000 cycles after the halt request), by assertions (m03 ``dl_hmr``, m05
``dl_data_router``, m17 ``dl_spm_arb``, m24 ``dl_recovery_replay``, m25 ``dl_rr_arb``) and, in
earlier runs, by a test's time limit (m27, before the runner stopped tests at their first failed
check). What earlier runs found, and what was done, is in the table's note column:

* m04, m09, m18 and m23 (debug module), m10 (event page) and m22 (work-queue store) were killed by
  board-mgmt top-level tests (``top_debug_regs_bm``, ``top_debug_halt_bm``, ``top_regs_bm``,
  ``top_wq_bm``), each mutant building the top-level bench again (366 to 481 s of wall-clock time
  each in the recorded run above). The unit benches ``debug_unit_bm``, ``event_unit_bm`` and
  ``wq_unit_bm`` were written for them from the units' specifications and were run against each;
  each kills its rows (m04 and m09: a command ends without running, cmderr 0 where the model expects
  4; m18: a resume never acknowledged; m23: a register read performed as a write; m10: EV_HOST_MASK
  reads the host buffer; m22: QSTATUS.HIGH reads the LOW flag), so the rows name them now.
* m01 (a term dropped from ``dl_cfg_valid``) survived every test, since no test gave the check a
  configuration outside the specification: the new test ``pkg_cfg_valid`` (``dv/pkg``) calls it
  at run time for both presets and for each preset with one figure that the specification fixes
  changed.
* m30 (the counters' event registers not dropped by a clear) survived ``fabric_mst_counters_bm``,
  which clears only when the sources are quiet: the new tests ``fabric_mst_counters_clear`` and
  ``_bm`` write clears under traffic (*Instruction cache test plan*).
* m05, m12 and m28 survived the test first named, which was not the right one: the data router
  has a unit bench (``slave_router_bm``), m12's first test does not build the file (the runner
  now reports that as an error), and ``core_frontend_pred_bm`` ends fetch blocks early where
  ``core_frontend_seq_bm`` does not. Each is killed by the test now named.
* m15 (``step_issued_q`` set on debug entry) and m20 (the return-address stack's top pointer set
  to all ones by a clear) are equivalent: m15 because the same entry clears ``step_q``, without
  which ``step_issued_q`` reaches no output; m20 because the cleared stack is empty and its top
  pointer is only the offset of a circular buffer. ``m15_equiv`` proves the whole of
  ``dl_core_debug`` equal to its mutant from reset in under a second; ``m20_equiv`` proves
  ``dl_core_ras`` equal to its mutant as the branch predictor sees it (``valid_o`` always,
  ``top_o`` while ``valid_o`` is high), abc pdr after ABC's sequential signal correspondence
  (``scorr``, which merges the registers that both copies hold equal by induction) and ``dc2``:
  151 s of processor time alone on the loaded machine, where abc pdr alone took 427 s (234 s in
  another run); the miter still fails, in 2 s, on a mutant of ``dl_core_ras`` that is not
  equivalent (a clear that leaves the count at 1).

Mutants in files that changed while the table was made: m02 and m30
(``dl_fabric_mst_regs.sv``), m03 (``dl_hmr.sv``), m05 (``dl_data_router.sv``), m06 and m12
(``dl_fabric_slv_wr.sv``), m08, m24 and m26 (``rtl/recovery/``), m17 (``dl_spm_arb.sv``) and
m29 (``dl_l1.sv``). ``make mutants-check`` tells whether each old text is still found exactly
once; a line that moved keeps its mutant, a line that was rewritten needs its fault written
again (the drawn line stands). m06's line moved into ``dl_fabric_slv_lane.sv`` when the read and
write engines' lane stages became one module (its note says so); m12's line stays in
``dl_fabric_slv_wr.sv``.

Coverage
--------

``make coverage`` is the requirements' coverage sign-off step (*Verification and sign-off*: 90 %
of the RTL's lines and branches, every exclusion with a reason, and the test plan's cover
points). It is defined in ``dv/coverage/unit.mk``; ``dv/coverage/cov_report.py`` counts and
reports.

*Method.* The tests run once: ``make test`` builds every bench with Verilator's
``--coverage-line`` and ``--coverage-user`` (``COVERAGE=1``, the default; ``COV_VFLAGS`` in
the Makefile, with ``-Wno-UNOPTFLAT``: with the coverage counters Verilator no longer splits
the leading-zero counter's tree, a warning about simulation speed only; the committed
Verilator configuration file ``dv/coverage/tb_off.vlt`` turns line and branch coverage off for
the files under ``dv/``, whose points the report never counted, and keeps the covergroups), and
the verdicts of
``make test`` are those of the instrumented benches. Every run of a model writes its own data
file (``build/cov/dat/test_<test>.*.dat``; the top-level runs their
``build/top/run/<test>/coverage.dat``). ``make coverage`` runs no test: it checks that a whole
``make test`` ran to its end in the same build folder with ``COVERAGE=1`` (its
``build/logs/test.rc``, ``tests.list`` and ``coverage`` files), takes only the data files
written since that run started (older ones are stale and left out, so a test whose data is
missing from this run fails the target), merges them with ``verilator_coverage --write`` into
``build/cov/coverage.dat``, from which the figures are read (``get_coverage()`` returns 0 in
Verilator), prints a table per unit and writes ``build/cov/coverage_report.txt`` with every
missed line, branch and bin. A ``make test`` with ``COVERAGE=0`` builds plain benches (the
mutant runs do, *Mutation testing*); ``make coverage`` after it fails.

*What Verilator 5.052 counts* (seen on its output here):

* ``--coverage-line`` gives a point to each block of procedural statements (always, initial,
  function, task: comment ``block``), to each arm of an ``if`` (``if`` and ``else``, an absent
  ``else`` included), to each ``else if`` arm (``elsif``), to each case item, ``default``
  included (``case``), and to both arms of every ``?:`` (``cond_then``, ``cond_else``), also in
  continuous assignments. Each point lists the source lines of the statements it counts.
  Declarations, continuous assignments without ``?:`` and assertions have no point.
  ``verilator_coverage`` files an arm as a line or a branch point by its own rule (most
  ``if``/``else`` and ``?:`` arms as branch points, case items and ``else if`` arms as line
  points), and its ``--report summary`` counts every point once per module parameter set.
* ``--coverage-expr`` (not built here) gives one point per combination of the terms of a
  logical expression that decides its value (for ``a && b``: ``a`` 0, ``b`` 0, both 1):
  condition coverage, which the requirement does not ask for. ``--coverage-toggle`` and
  ``--coverage-fsm`` are not built either.
* ``--coverage-user`` gives one point per covergroup bin, crosses included (``binsof`` is
  ignored, so no bin can be declared ignored or illegal in the covergroup).

*What counts.*

* Line: a source line of a file under ``rtl/`` that at least one line or branch point lists;
  hit when a point that lists it was hit in any run. Points are merged over instances,
  parameter sets, benches and both presets, by file and line.
* Branch: each arm point (``if``, ``else``, ``elsif``, ``case``, ``cond_then``,
  ``cond_else``) of a file under ``rtl/``, by file, line and column; hit when its merged count
  is not 0.
* A unit is a folder of ``rtl/``; test bench code (``dv/``) does not count.
* Cover points: every bin of every covergroup of the benches, today the top-level bench's
  ``top_coverage`` (*Cover points* below); a bin is hit when its merged count is not 0.

*Cover points* (``top_coverage``): the covergroups, what samples them, their bins after the
exclusions (excluded in brackets) and the tests that hit them. The debug module's are decoded
from every completed APB access; the recovery unit's come from every step of the recovery
controller model, which the recovery tracker compares with the unit's ports in the same cycle,
and, for the lock sequence, from the redundancy unit's boundary.

====================  =====================================  ========  ======================
covergroup            samples                                bins      hit by
====================  =====================================  ========  ======================
``cg_host``           every host burst at its end:           38 (2)    top_host, top_regs,
                      direction, burst type, length, size,             top_wq*; FIXED and
                      window region, worst response                    WRAP into holes:
                                                                       top_host_holes
``cg_core_access``    every committed or trapped load,       46 (1)    every top_* run;
                      store, AMO and LR/SC: core, kind,                holes, AMO and LR/SC
                      region, faulted                                  outside the
                                                                       scratchpad, faulting
                                                                       scratchpad accesses:
                                                                       top_traps
``cg_fault``          every trap: cause and the region of    41 (18)   top_traps, top_faults,
                      the address (the PC for instruction              top_periph
                      faults)
``cg_debug_cmd``      each started abstract command: type    5         top_debug_regs,
                      (register, memory, memory with a bad             top_debug_mem
                      size, quick access, other)
``cg_debug_cmderr``   every cmderr read with busy = 0        6         top_debug_regs,
                                                                       top_debug_mem,
                                                                       top_debug_busy
``cg_debug_reg``      each register command at its end:      24        top_debug_regs,
                      class (GPR, CSR, above the GPRs,                 top_debug_group_*;
                      transfer = 0, bad size, postexec),               write = 1 forms:
                      direction, cmderr                                top_debug_cov
``cg_debug_mem``      each memory command at its end: size,  34 (1)    top_debug_mem,
                      direction, region of data1,                      top_debug_map
                      postincrement, cmderr
``cg_debug_run``      halt, resume, step, haltreq with       19        top_debug_run,
                      resumereq, by the selected hart:                 top_debug_step,
                      independent, main core of a pair or              top_debug_group_*,
                      of a triple                                      top_debug_cov
``cg_debug_absent``   halt and resume requests to a helper   8         top_debug_group_*,
                      and to a nonexistent hart                        top_debug_run,
                                                                       top_debug_cov
``cg_debug_cause``    dcsr.cause of every dcsr read          4         top_debug_halt,
                                                                       top_debug_step,
                                                                       top_debug_trigger,
                                                                       top_debug_ebreak
``cg_debug_trigger``  every tdata1 write: trigger, match     14        top_debug_trigger,
                      (execute, store, load, off)                      top_debug_watch,
                                                                       top_debug_cov
``cg_rec_trigger``    each sequence start: trigger kind      19 (4)    rec_* tests
                      and phase (first, restart in the
                      restore beats, restart while the log
                      replays)
``cg_rec_words``      correctable and uncorrectable backup   8         rec_*backup* tests,
                      words found, by mode                             top_debug_held
``cg_rec_state``      every state entered                    7         rec_* tests
``cg_rec_held``       the state a held group came from       5         rec_pair_backup2_bm,
                                                                       rec_restart_limit_bm,
                                                                       rec_held_split_bm
``cg_rec_drain``      each drain: nothing outstanding, an    11        rec_* tests; parked
                      outstanding access, a parked                     reads: rec_wq_pop,
                      blocking read withdrawn; by mode                 rec_wq_pop_triple_bm
``cg_rec_triple``     outvoted member held alone, majority   2         rec_triple_* tests
                      quiesced
``cg_rec_lock``       lock sequence of started cores:        11        sl_mode_switch_*
                      members restored, aborted without a
                      restore, split again; pair or triple
====================  =====================================  ========  ======================

*Exclusions* are the rules of ``dv/coverage/exclusions``, one a line: a file pattern with a
line, a range, ``*`` or a pattern of the source text, or ``bin`` with a pattern of
covergroup.coverpoint.bin, and the reason. A rule of a line or a range is anchored on the
source: indented lines under it give the text of its first and last line
(``294: default:  state_d = RecIdle;``), which the report compares with the file, blanks
aside, so that an edit that moves the excluded lines fails the target, naming the rule, what
the file now has at that line and where the text went, instead of excluding whatever moved
there. ``python3 dv/coverage/cov_report.py --rules-only --exclusions dv/coverage/exclusions``
checks the rules against the sources alone, without test data. A rule without a reason, one
whose anchors do not match, or one that matches no point, fails the target. The rules today:
the behavioural models of the RAM macros (``rtl/common/tech``); constant functions evaluated
only at elaboration (``dl_core_mul``, ``dl_hmr_splitlock``'s pair and triple masks,
``dl_fabric_mst``'s ``qos_in_reset``, ``dl_fpu_csa_tree``); the default arms of the recovery
controller's case and of the divide and square-root sequencer's case, each over every state of
a reset state register; seven groups of covergroup bins that cannot occur (an
instruction-address-misaligned exception, which RV32IMAC cannot raise; an illegal instruction,
ebreak or ecall at a PC outside the fabric region, where no code runs; a FIXED or WRAP host
burst answered OKAY; a completed core access to a hole; an abstract memory access to a hole
without cmderr 5; a RESYNC that restarts a sequence, since RESYNC triggers only in RecIdle
while the log does not replay; a replay fault as a first trigger or in the restore beats, since
a replay fault exists only while the log replays).

*Pass and fail.* The thresholds are the specification's: 90 % of lines, 90 % of branches, every
cover point. A figure below its threshold is reported MISSED; the target still passes when
*Known issues*, Sign-off steps not run, names the miss (``coverage_lines``,
``coverage_branches``, ``coverage_cover_points``), as ``XFAIL`` does for tests, and fails when
it does not. It also fails when ``make test`` fails (an expected failure of *Known issues*
does not count), when a test that runs a model leaves no data in that run, or when the run is
a subset (``make test TESTS=...``, for development).

*Figures* (``make coverage`` in the CI run of this tree: ``.ci/run`` on a clean clone, every
test of ``make test``, both presets; the floating-point unit's files count under ``core``):

================  ======================  ========  ======================  ========
unit (rtl/)       lines hit               excluded  branches hit            excluded
================  ======================  ========  ======================  ========
``common``        206 / 206 (100.0 %)     58        116 / 116 (100.0 %)     32
``core``          2313 / 2323 (99.6 %)    33        1051 / 1060 (99.2 %)    1
``debug``         365 / 366 (99.7 %)      0         160 / 162 (98.8 %)      0
``dma``           616 / 624 (98.7 %)      0         277 / 282 (98.2 %)      0
``event``         479 / 483 (99.2 %)      0         214 / 216 (99.1 %)      0
``fabric``        627 / 648 (96.8 %)      5         253 / 266 (95.1 %)      2
``hmr``           461 / 462 (99.8 %)      12        202 / 203 (99.5 %)      2
``icache``        621 / 621 (100.0 %)     0         254 / 254 (100.0 %)     0
``interconnect``  478 / 478 (100.0 %)     0         146 / 149 (98.0 %)      0
``recovery``      483 / 488 (99.0 %)      1         239 / 243 (98.4 %)      1
``top``           101 / 101 (100.0 %)     0         59 / 59 (100.0 %)       0
``wq``            401 / 401 (100.0 %)     0         135 / 135 (100.0 %)     0
total             7151 / 7201 (99.3 %)    109       3106 / 3145 (98.8 %)    38
================  ======================  ========  ======================  ========

Cover points: 1,237 of the 1,246 bins hit (the floating-point unit's 944 among them, all hit),
26 more excluded as impossible; the nine missed are listed in *Known issues*, so the target
passes. Verdict: lines 99.3 % and branches 98.8 %, met.

*Cover points of the top-level tests* (``top_traps``, ``top_host_holes`` and ``top_debug_cov``
added, with the debug and recovery covergroups). In the CI run of the landed tree (``make
test`` then ``make coverage``, every test): 293 of 302 bins hit, 26 excluded, the nine bins
below missed (``cg_rec_state.cp_entered.sw_reload`` hit by the software-path tests, which pass
there). The figures that follow were taken before, without a ``make coverage`` run. The functional
coverage does not depend on the line instrumentation: the top-level bench of ``make test`` is
built with ``--coverage-user`` and every run writes its bins (``build/top/run/<test>/
coverage.dat``, merged by ``make cov_top``). ``make coverage COV_TESTS=<the 154 top-level
tests>`` was started for this change and stopped before its instrumented benches were built
(the shared machine at a load average of 40 to 66), so the figures are from the runs of ``make
test``'s benches: every board-mgmt top-level test (72 runs; the four expected failures among
them, ``top_sl_barrier_dma_bm``, ``top_rec_software_bm``, ``top_rec_software_defer_bm`` and
``top_rec_defer_exit_bm``, leave no data, as in ``make coverage``) and ten flow-offload runs
(``top_smoke``, ``top_traps``, ``top_host_holes``, ``top_debug_cov``, ``top_rec_wq_pop``,
``top_sl_mode_switch_pair``, ``top_rec_second_fault``, ``top_rec_replay_fault``,
``top_rec_triple_pipe``, ``top_rec_pair_pipe``), merged with the exclusions of
``dv/coverage/exclusions``:

* the three covergroups of before (``cg_host``, ``cg_core_access``, ``cg_fault``): 82 of 125 bins
  hit by the tests of before (the figure of the full run above), 125 of 125 with the new tests;
* all covergroups: 239 of 302 bins hit by the tests of before, 292 of 302 with the new
  tests (26 excluded); the debug and recovery covergroups alone: 167 of 177 (157 with the
  tests of before).

Bins still missed (no test reaches them; none is impossible by the specification):

* ``cg_debug_run.x_op_hart.halt_and_resume_x_triple``: haltreq with resumereq for a halted
  triple (``top_debug_cov`` forms pairs);
* ``cg_rec_held.cp_from.sw_wait`` and ``sw_reload``: no test makes two members of a triple
  differ during the software path (``cg_rec_state.cp_entered.sw_reload`` is hit by
  ``top_rec_software*``, which pass since the software reload's rules were fixed);
* ``cg_rec_lock.cp_outcome.aborted`` and its two crosses: a lock sequence that finds an
  uncorrectable word (``sync_fail``) is tested by the unit benches (``recovery_directed``,
  ``hmr_splitlock``), not at the top level;
* ``cg_rec_trigger.x_trigger_phase``: ``dual_mismatch_x_restart_replay`` and
  ``triple_nomajority_x_restart_replay`` (a second mismatch while the log replays, of a pair,
  of two members of a triple) and ``triple_outvote_x_restart_restore`` (one member of a triple
  differing in the restore beats).

``make cov_top`` on the same runs: 292 of 328 bins (exclusions not applied).

*Where the misses are* (``build/cov/coverage_report.txt`` lists every one):

* ``dl_fabric_mst`` (18 lines, 9 arms): the arms of its ID functions, which run on every
  request. Verilator 5.052 never counts an ``if`` arm that ends in a ``return`` (seen on a small
  case here), so these are misses of the tool; ``dl_event_page``'s access function is another.
  Not excluded: the figures are lower bounds.
* ``dl_recovery_ctrl`` (9 lines, 4 arms): the restart limit reached from the idle state, a lock
  failure during a drain, a triple losing its majority during software recovery: missing tests.
* ``dl_core_csr``, ``dl_core_wb``, ``dl_core_trigger`` (11 lines, 10 arms): counters and event
  selectors that a configuration lacks (parameter-dependent code), an asynchronous debug halt
  in the cycle of a trigger exception, reads of ``tdata3``: missing tests, and parameter
  branches not present in either configuration.
* Covergroup bins (43 missed in that run): core accesses to address-map holes, misaligned
  accesses, AMO and LR/SC to the peripherals and the fabric, illegal instructions and ebreak,
  fetches outside the fabric region, FIXED and WRAP bursts into holes. ``top_traps`` and
  ``top_host_holes`` now hit every one of them (*Cover points of the top-level tests*, above).

*Run time.* The figures below are those of the earlier method, in which ``make coverage`` ran
every test a second time on its own instrumented benches; that second run is gone (the tests
run once, *Method* above), and ``make coverage`` itself now only merges and reports. That
earlier ``make -j2 coverage`` on the shared machine (load average about 20 on 8 cores
throughout):
the test benches were built in a first run, stopped after the builds and 140 tests when a
mechanism error (data files of rules made through ``$(eval)``) was found and fixed; the second
run found the benches built and ran all 311 tests in 3,256 s (54 min) with 4,018 s of processor
time, merged 316 data files in 10 s and reported. The verdict of that run failed on two tests
without data (``core_compare_negative``, whose models must fail, and the expected failure
``top_sl_barrier_dma_bm``: a failing run writes no data); the rule was corrected and ``make
coverage-report`` gave the verdict above from the same data. The bench builds took 2,057 s of
processor time (``top`` at flow-offload 631 s, at board-mgmt 425 s, ``dma`` 235 s, every other
bench under 71 s); the longest runs are ``top_matmul`` (227 s of processor time),
``top_regs`` (136 s) and the core's matmul runs (about 65 s each). In all about 6,100 s of
processor time, against 2,406 s for ``make test``: at ``make test``'s use of eight cores that is
about 14 minutes, and the critical path (the flow-offload top-level build, then
``top_matmul``) about 8; processor times measured under this load are inflated, so on an idle
machine ``make -j8 coverage`` is estimated at 10 to 14 minutes, at or over the 10-minute aim.
Not measured on an idle machine.
