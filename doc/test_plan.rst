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
                                                         it: sl_mode_switch_pair)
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
DMA writes its stack                                        (the board-mgmt one an expected
                                                            failure on its mode-switch
                                                            figures: Known issues)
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
==========================================================  ===============================

Not covered: ebreak in U mode (dcsr.ebreaku), dcsr.stepie, triggers with action 0, a command's
capture of hartsel (a register command ends before a second APB access arrives), and coverage
of the debug module's lines (no covergroup yet).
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
                                                       entry and back cycles (fails above
                                                       450 / 200 for a triple); every kept
                                                       register of each helper's thread, the
                                                       critical section's result, SP
                                                       registers and split-lock state 0 at
                                                       the end
Mode switch while a helper sleeps at a barrier and     sl_barrier_dma, sl_barrier_dma_bm:
the DMA writes its stack                               every core but 0 parked at barrier 0;
                                                       the helper's wait withdrawn by its
                                                       helper interrupt and re-issued after
                                                       the reload, the others' waits kept
                                                       through the group; DMA descriptors
                                                       into every waiting core's stack
                                                       buffer, the helper's pushed before its
                                                       helper interrupt and kept coming until
                                                       the section (DMA words written in
                                                       between and one ending after it,
                                                       checked); every completion OK with its
                                                       tag in order, every buffer's data, the
                                                       entry and back figures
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
