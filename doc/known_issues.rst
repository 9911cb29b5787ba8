Known issues
============

This list holds every feature not yet built, every test that fails, every target that is missed or
not yet measured, every sign-off step not yet run and every weakness found by a test, a probe or
by reasoning. Work lands with these open; a release has none of the first three kinds. A test
named here as an expected failure is listed in ``XFAIL`` of its ``dv/<unit>/unit.mk``; ``make
test`` counts it as a failure if it is in ``XFAIL`` but not named here, and reports it as XPASS
once it passes.

.. contents::
   :local:

Units and features not yet built
--------------------------------

==================  ===========================================================================
unit or feature     state
==================  ===========================================================================
Next release        The requirements' next-release features (FPU on Zfinx, SECDED scrubbing of
                    banks and L1, hardware state save for split-lock entry, delayed lockstep,
                    lockstep-checked DMA channel, scatter-gather DMA) are not started, as
                    planned.
==================  ===========================================================================

Limits of the built units
-------------------------

Every unit the architecture names is built and wired into ``dl_cluster``; what each does not
do yet, or does with a known limit, is below (failing tests and missed targets have their own
lists).

==================  ===========================================================================
unit                what is not done or is limited
==================  ===========================================================================
``dl_recovery``     Built: backup sets with in-place SECDED correction and their counts,
                    replay logs on the main slots' data ports, the sequence controller
                    (hold, drain with withdraw, check, clear, restore, release, replay,
                    restarts, lock sequences, software recovery of a triple, held groups),
                    the register page and the host interrupt; wired into the cluster. Not
                    done: its directed test covers the sequences listed in *Rapid recovery
                    unit*, What was run; the top-level recovery tests (test plan, *Rapid
                    recovery and split-lock*) run, their failures are listed below.
                    Weaknesses: a WFI of the
                    re-executed stream before its last logged access gets the slot's
                    interrupts back, but if the interrupt that woke it the first time is no
                    longer pending, or another one is taken first, the replay watchdog or a
                    replay fault restarts the sequence and, after the restarts, the group
                    ends held (not seen in a run: no test has such a stream); a triple whose
                    check finds an uncorrectable word after it was held (two members
                    differed, or a restart) ends held, without the software path; the
                    drain's withdraw of a parked pop is exercised by rec_wq_pop at the top
                    level. With DEFER_TRIPLE = 1 an outvoted member stays held alone until a
                    sequence clears it; a split-lock exit in that time continues the main
                    core without a clear, so an outvoted main core would run on from its
                    held state (as it ran on diverged before); no test splits such a
                    triple. Not exercised at the top level: the re-issue of a deferred
                    access on the software path (the unit bench runs it), DEFER_TRIPLE.
``dl_event``        Built and wired in ``dl_cluster`` (pages 0x3, 0x4, the alias windows, core
                    interrupts, park and withdraw, host source 4, the queue events of
                    ``dl_wq``, the DMA events, the helper interrupts and group events of
                    ``dl_hmr``, the software-recovery interrupt and ``rec_withdraw`` of
                    ``dl_recovery``). No unit test bench; verified at the top level by
                    ``top_event*`` against the event and interrupt-controller models (*Test
                    plan*, Event unit), all passing at both presets. The parked participants
                    of a barrier wake in the same cycle but their responses leave one per
                    cycle (*Event unit*, Deviations). No ``mtime`` prescaler. Not tested:
                    routing while a group forms or splits (the group tests form their pair
                    before boot), timer and software interrupts against Spike.
``dl_wq``           Built and wired (page 0x5, the alias sub-window, the slave port's push
                    page, park into the slot clock gates, withdraw from the slot's wake, host
                    interrupt source 2, event lines into ``dl_event``). Verified at the top
                    level by ``top_wq*`` against the work-queue model, which predicts every
                    pop (*Test plan*, Work queues), all passing at both presets; the rate of
                    one pop per cycle is not shown at the top level (*Targets missed or not
                    yet measured*); the driver in ``sw/`` has no work-queue routines (the
                    register header has the map).
``dl_dma``          Built and wired (page 0x6, the fabric master's DMA sources, the DMA word
                    ports, host interrupt source 3). Verified by its unit bench (``dma_*``,
                    both presets, all passing) and at the top level (``top_dma``,
                    ``top_dma_abort``, ``top_dma_reset``, ``top_dma_perf``, ``top_dma_event``
                    and their ``_bm``, and ``top_dma_perf_unaligned``, passing; the
                    completion event wakes a core through ``dl_event``).
``dl_debug``        Built and wired (APB4 port with its crossings, the slots' halt, resume and
                    debug register ports, the register-bus requester, the fabric's debug word
                    source, the scratchpad merge ahead of slave lane 0). Tested at the top
                    level by ``top_debug_*`` at both presets (APB4 agent, debug-module model).
                    Not built, by the debug module document: program buffer, system bus
                    access, ``abstractauto``, hart arrays, ``hartreset``, ``ndmreset``.
Redundancy unit     Built: mode registers, fan-out, voters, checkers, held pairs and triples,
                    fault log with the recovery unit's sources, fault outputs, the split-lock
                    state machines (entry with helper interrupts, lock, the lock sequence's
                    request and end, abort, exit, returning helpers), per-ID stack-pointer
                    registers, the inputs from the recovery unit (connected to ``dl_recovery``
                    in the cluster). A main core whose entry was aborted sleeps in
                    ``dl_split_enter`` until an enabled interrupt wakes it (its group's event
                    line through ``dl_event``, if its mask takes it). Groups of started
                    cores form only through the split-lock entry; groups formed by the host
                    before their cores start still need every helper's BOOT_ADDR equal to its
                    main core's. The mode-switch targets (independent to triple 450 cycles,
                    back 200): see *Targets missed or not yet measured*.
==================  ===========================================================================

Failing tests
-------------

==============================  ===============================================================
test                            failure and reason
==============================  ===============================================================
top_sl_barrier_dma_bm           Targets missed at board-mgmt only, which the test applies
                                there too (the requirements measure them at flow-offload):
                                independent to triple 453 cycles (target 450), back 225
                                (target 200), ``test_top_sl_barrier_dma_bm`` after the merge of
                                the DMA's read credit (before it: 346 and 248); every
                                functional check passes, and the flow-offload case
                                (``top_sl_barrier_dma``) passes (entry 246, back 176 cycles).
                                Entry: the DMA that the test keeps writing the helper's stack
                                through the entry now has up to four read bursts outstanding
                                and shares board-mgmt's 64-bit master port with the helpers'
                                cold fetches of the trap entry and the save (not probed after
                                the merge). Back, by a waveform of the run before the merge: at
                                the exit board-mgmt's two L1 refill MSHRs are busy (the main
                                slot's L0 prefetching the lines after ``dl_split_exit``), so
                                both helpers' demand misses of ``_start`` park and fill the
                                two-entry park buffer; the helpers' next-line prefetches and
                                the main slot's next one then wait in turn in the lookup stage
                                and take the next three MSHRs that free, ahead of the parked
                                older demands (the L1 document's in-order allocation does not
                                hold while the park buffer is full). Each helper's first
                                instruction comes about 66 cycles after its clear, two to
                                three refills later than its own miss needs. The plain
                                board-mgmt switch (``sl_mode_switch_triple_bm``, no DMA, the
                                routines at other line offsets) measures 298 and 185. The fix
                                of the way back belongs to the L1 (parked demands served
                                before a stalled lookup when an MSHR frees).
top_rec_wfi_replay,             Waits for the recovery unit's implementation of the rapid
top_rec_wfi_replay_bm           recovery document's *WFI during the replay* (the main slot's
                                sleep while entries remain to replay is a replay fault in the
                                next cycle; the interrupt masks stay on for the whole replay),
                                which the test and the recovery model follow. The unit as built
                                lets the sleeping main slot's interrupts through and raises the
                                replay fault only from its 1,024-cycle watchdog, so the
                                members' hold differs from the model's from the cycle after the
                                first sleep. To be run again once the unit has the rule.
top_rec_sw_restart,             Waits for the recovery unit's implementation of the rapid
top_rec_sw_restart_bm           recovery document's rule that a restart while the log replays
                                whose trigger is one outvoted member leaves the majority
                                standing (quiesced, replaying on, the software path on an
                                uncorrectable word), which the test and the recovery model
                                follow. The unit as built holds every member from the cycle
                                after such a restart's trigger (the model: only the outvoted
                                member), and an uncorrectable word then holds the triple
                                (RecHeld) instead of the software wait. To be run again once the
                                unit has the rule.
top_rec_defer_exit_main,        Waits for the recovery unit's implementation of the rapid
top_rec_defer_exit_main_bm      recovery document's rule that an outvoted main core is
                                re-synchronized at once whatever POLICY.DEFER_TRIPLE (*Outvoted
                                member*), which the test follows. The unit as built holds the
                                outvoted main core alone (no sequence within 40 cycles of the
                                upset), and the split-lock exit then continues it from its held
                                state: the core's data-port assertion (a response with nothing
                                outstanding) stops the run. To be run again once the unit has
                                the rule.
==============================  ===============================================================

Targets missed or not yet measured
----------------------------------

==============================================  ================================================
target (the specification's)                    state
==============================================  ================================================
Rapid recovery <= 30 cycles                     Met: dual 24 cycles worst and mean over 8
                                                recoveries (rec_latency_pair), triple 26 worst,
                                                mean 24.2 over 8 (rec_latency_triple), both
                                                ``make perf_top_recovery``.
64 KiB 2D DMA copy >= 3.5 words per core cycle  Met: 3.901 words per core cycle for 64 rows of
                                                1 KiB from beat-aligned source rows, 3.842 for
                                                source rows 3 bytes past a beat boundary (both
                                                ``make perf_top_dma``, tests ``top_dma_perf``
                                                and ``top_dma_perf_unaligned``).
Independent to triple <= 450 cycles, back       Met: 221 and 154 cycles at flow-offload
<= 200                                          (``make perf_top_mode_switch``,
                                                sl_mode_switch_triple; the dual switch beside
                                                it: 220 and 179); board-mgmt 305 and 174.
                                                Builds before the split-lock branch's
                                                fetch-kill fix gave 257 / 209 and 304 / 202.
clk_core 400 MHz, clk_fabric 500 MHz on ASAP7   Missed (two attempts; best figures below). The
                                                cluster as one design (``make synth-dl_cluster``,
                                                slow corner, before placement), second run, every
                                                unit wired, RTL before the grant-loop changes:
                                                13,900 failing endpoints, all in clk_core. Worst
                                                -241,139.6 ps at two clock-gate enables through the
                                                unbuffered core reset net (the enable's reset term;
                                                now from a flop, not re- timed); next -1,300.5 ps, a
                                                split-lock state register of ``dl_hmr`` through the
                                                voters, the bank arbiter and the grant into a core's
                                                fetch buffer (95 levels); -692.3 ps from a data
                                                request (first run: -420.0 and -870.3). Other
                                                failing classes: a core's debug mode into the
                                                recovery unit's counters and replay timers (-228.1,
                                                -130.1 ps), into the return stacks and L0 tags
                                                (-105.3, -89.3 ps), the slave port's engines (-100.1
                                                ps). clk_fabric +745.7 ps. The grant-loop fix is
                                                built and timed per unit against arrival budgets
                                                that add up along the loop (*Implementation*, The
                                                grant loop after the second run): ``dl_core`` +21.5
                                                ps (met), ``dl_fabric_slv`` +123.9 ps (met),
                                                ``dl_hmr`` 234.4 ps through the request against 200
                                                and its hold out at 330.9 ps against 200,
                                                ``dl_data_router`` -28.8 ps, ``dl_spm`` -203.5 ps;
                                                their sum is about what the core's +424.5 ps
                                                absorbs, an estimate: the cluster has not been
                                                re-timed with the fix. Unit tops: ``dl_spm`` and
                                                ``dl_data_router`` miss their budgets as above; the
                                                others pass (``dl_fabric_mst`` +41.9 ps;
                                                *Implementation*, Results). Not signed off: see
                                                *Sign- off steps not run*.
Work queues: one pop per core cycle             Not measured at the unit's rate: at the top
sustained                                       level each core has one pop outstanding and a
                                                pop loop of about 66 core cycles, so six cores
                                                pop 0.090 descriptors per core cycle (``make
                                                perf_top_wq``). Push: 1.000 beat per core
                                                cycle (128 beats in 128 cycles, same target),
                                                met.
==============================================  ================================================

Sign-off steps not run
----------------------

* ``make pnr`` (layout of the board-mgmt configuration) has not been run; no routed netlist
  exists, so the gate-level test and the start-from-X check in Icarus have not been run either.
* Coverage (90 % of lines and branches, the test plan's cover points), the formal target in CI
  and the 30 mutants: every unit now runs at the top level, so they are due in CI; none of them
  is built into CI yet.
* ``make synth`` fails: two unit tops (``dl_spm``, ``dl_data_router``, against the grant-loop
  budgets) and the cluster have negative setup slack (above); the cluster was timed twice, the
  second time with every unit wired but before the grant-loop changes; hold at the fast corner
  and the reset recovery and removal checks belong to ``make pnr``, which has not been run.
* ``make formal`` (*Formal proofs*) passes its 42 tasks but is not run by CI. The urgent-wait
  bound of the bank arbiter is proved with one urgent requester only; the weighted shares are
  not proved.

Weaknesses
----------

* Core front end: the return stack is repaired from a resolved copy on every back-end redirect;
  calls resolved in EX and then discarded by a trap stay in it (mispredicts only, never a wrong
  result). The BTB holds one branch per 8-byte fetch block, so a second taken branch in the same
  block is predicted only by the fall-through.
* Core: byte and halfword loads have a two-cycle load-use distance (word loads, AMOs, LR and SC
  one cycle), for timing. A CSR write to either half of a 64-bit counter cancels the whole
  counter's increment in that cycle.
* Core: debug register accesses take two cycles (the interface allows any latency).
* Scratchpad arbiter: with aging off, a class of weight 0 is never granted while other classes
  request (by definition of the weight, but a programming hazard); the per-port wait counters
  are shared across banks, so the maximum wait is per port, not per bank.
* Scratchpad crossbar: a bank without a grant presents port 0's address and data to its RAM
  with the chip enable low (the multiplexer is driven by the granted port's index, 0 without a
  grant): no access, but the RAM inputs toggle with port 0's requests. ``urgent_limit_i``
  reaches ``gnt_o`` combinationally (the comparison with each bank's run counter), since the
  limit must act in the cycle it is written; it is a quasi-static register of cluster control.
* Slave port: the register path takes about five core cycles per word.
* Work queues (design review): urgent (class 0) queues have strict priority, so a backlogged
  urgent queue holds back every other class for as long as it stays non-empty (as specified;
  there is no urgent-grant limit as in the scratchpad). With several answers buffered in one
  cycle (withdraws of several cores, empty try-pops, a descriptor) they leave one per cycle, so
  the last withdraw answer can exceed the protocol's two-cycle bound by up to ``NumRegSrcs - 1``
  cycles. The pop and push counters wrap at 2**32.
* The Spike platform of the core tests fixes the scratchpad at 128 KiB, also at board-mgmt.
* Instruction cache: an L1 refill is an INCR burst from beat 0, so a fetch that misses in the L1
  on a later beat waits for the earlier beats (one cycle at flow-offload, up to three at
  board-mgmt); the memory may also interleave the next-line prefetch's beats ahead of them.
  L1 hit reads wait for every refill beat, also one written to another way.
* Software: ``sw/boot.S`` and ``sw/split_lock.S`` run on the RTL in the split-lock tests
  (``top_sl_*``); test ``sw_build`` compiles and links them. The helper's saved frame leaves out the counters, their
  event selectors and, unless built with ``DL_SPLIT_SAVE_PMP``, the PMP registers: a helper
  whose PMP configuration differs from its main core's comes back with the main core's. The
  software re-synchronization of a triple (recovery unit) saves a larger frame that the boot
  code's reload does not read yet. The driver has run only against the register model of
  ``dv/sw/driver_check.c``; its group functions still refuse groups whose members fetch
  (FETCH_EN), which the split-lock entry now allows for the main core's own request.
* The slave port's read and write engines each have a lane stage of the same shape (load,
  valid cleared by the grant, two lane requests built from the beat's address); one module
  could serve both. The core's data request register is checked against the request of the
  present EX/MEM state by an assertion that a verification-only flag (``shadow_upset``, set
  by the top-level bench's pipeline upsets) turns off, since an upset of one copy breaks the
  equality without being a design error.
* Top-level measurement: the matmul's counter-reading routine and the fence.i handshake routine
  are left out of the Spike comparison; the board-mgmt matmul is 6x6x6 (its own scratchpad
  region holds 512 bytes).
* Top-level tests: ``top_periph`` covers reads of peripheral registers and register holes from
  the cores, not writes, and not the per-core alias page;
  ``top_shared_miss`` infers which slots a refill serves from a 64-cycle window over the L1's
  ports (reached by hierarchical references), and its fetches that hit a line under refill are
  few (4 at flow-offload) and counted, not checked. The upset tests force one whole output
  bundle for a cycle and one register-file bit; sleep and wake in lockstep, debug handshakes
  and the release input are not exercised, and no top-level test holds a triple on purpose (two
  differing members), so the boundary model's check of that case has not fired yet.
* Event unit (design review): withdraw follows the core's ``wake``, which ignores
  ``mstatus.MIE``; a core whose enabled interrupt is pending while ``mstatus.MIE`` is 0 gets the
  retry value from every blocking read at once and cannot arrive at a barrier until it clears
  the source or its ``mie`` bit. A helper's read parked when its group forms is answered with
  the retry value to the helper's idle slot, which no core reads.
* Event-unit and work-queue top-level tests (``top_event*``, ``top_wq*``): the unit part of
  every program is outside the Spike comparison (Spike has no device there), so timer, software
  and external interrupts are checked against the unit models, not against Spike. The unit
  monitor compares the park flags, interrupt outputs, queue events, host interrupts and push
  responses cycle by cycle, the register responses by value and order (a response later than
  the document's latency is not flagged). The host-interrupt check accepts a level the cluster
  model held in the last four cycles (cluster control's status and output registers lag the
  units' sources by two cycles). The barrier-release figure takes the first fetch request seen
  after a sleeper's park falls. Not written: interrupt routing and a group popping while the
  group forms or splits (``top_event_group`` and ``top_wq_group`` form their pair before
  boot), the helper and software-recovery interrupts and group events (their sources are tied
  to 0), the DMA event lines. ``top_wq_try`` and ``top_wq_room`` are variants without blocking
  pops (and without full queues); they were written while a parked core's clock gating lost
  fetch responses (a core re-executed a barrier read and stored through wrong bases; fixed in
  ``dl_cluster`` since: a core's clock runs while its slot's fetch port is busy).
* The commit-trace field ``mem_addr`` is filled only for committed memory writes, while the
  package describes it as the address computed by any memory instruction.
* Redundancy unit (design review): the full-check data cancel, fetch valid and kill paths of a
  pair and of a held triple are not timed (the cluster has not been synthesized); the checkers
  compare payloads whose valid is low, so a group formed before start from cores whose state
  differs (boot address) mismatches at once. A one-cycle output upset leaves its core
  OUTVOTED, so a later single upset of another member holds the triple (until the recovery
  unit's release clears OUTVOTED). In a triple with two differing members only the first
  core's index is logged (MULTI and MEMBERS set). Out of reset the host interrupt of a lockstep
  mismatch is off until the host enables it (IRQ_ENABLE of cluster control and of the
  redundancy unit). An outvoted core is held alone by the recovery unit from the cycle after it
  differs and receives no response (rapid recovery document, Outvoted member). Split-lock: a
  helper that is still returning (saved
  after an aborted entry, not yet asleep) may be drawn into a new entry, which then waits for
  it; during the recovery unit's software-recovery wait (triple running on, ``rec_busy_i``)
  no mismatch event is logged and no held state is set, the recovery unit alone decides;
  the lock waits while any member has an interrupt pending (``wake``), so an interrupt source
  that stays pending at a helper with ``mie`` cleared cannot block it, but one pending at the
  main core can. The unit's own test bench (``hmr_splitlock``) drives bundles, not cores.
  In a cycle where a pair's two copies present data requests that differ, the main core's
  request leaves and is cancelled by the full check in its grant cycle (no side effect, one
  ignored response, a bank cycle and a grant count), where an earlier version blocked it with a
  compare of the request fields: that compare does not fit the 200 ps the grant loop leaves the
  unit (*Redundancy unit*, Dual mode). This reads the architecture's emission rule (no output
  of a pair leaves in a cycle where any output differs) through its timing rule (the redundancy
  check arrives late in MEM as a cancel of the bank write and of registered targets' commit),
  as the data cancel of every other mismatch does. The fan-out's data grant and the outstanding count rely
  on the data port rule that a slot grants only a presented request (asserted in ``dl_hmr`` and
  ``dl_data_router``).
* Unit-level timing budgets: the scratchpad grant loop has arrival budgets that add up along
  it (``syn/constraints.sdc``); every other port keeps 30 % of the cycle, which does not add up
  along a path that crosses several units in one cycle (a core's debug mode through the
  redundancy unit into the recovery unit's counters, for example, -228.1 ps in the second
  cluster run). The class weights and aging threshold, which come from cluster-control
  registers, are timed as late inputs. ``dl_hmr``'s hold and clear outputs have no budget of
  their own; the core's budget assumes them at 200 ps, the unit run gives 330.9 ps.
* Run time: ``.ci/run`` on a clean clone of the landing took 342 s on this 8-core machine with
  nothing else running (``make test`` 340 s for 311 tests, 310 passing and one listed failure;
  ``make lint`` 238 s and ``make elab`` 264 s beside it, at the lowest priority), within the
  specification's ten-minute aim; before this change 2,050 s (lint 46 s, test 1,899 s for 308
  tests, elab 103 s, one after the other). Where the time had gone: every test ran make two or
  three times and each reading of the make files took 3.0 s (1,755 shells computing the
  top-level program addresses), also inside the build locks, so that the core tests and each
  Preset's top-level tests built their programs and Spike traces one at a time; each of the
  scratchpad's six tests built its bench again; the unit benches were compiled optimized, for
  minutes, while all the unit runs together simulate for 94 s; the top-level bench started
  building only when its first test ran. Changed: one reading of the make files takes 0.06 s;
  programs build under a lock per program (or program set), the benches under their own, each
  shared bench as a job of its own at the start of ``make test``; the unit benches compile at
  ``-O0``, the top-level and DMA benches at ``-O2`` with their run-once code at ``-O0``, the
  top-level one in four parts; the top-level tests run after the unit tests, the longest first.
  The flow-offload top-level bench's build (179 s) and then ``top_matmul`` (54 s) are the
  critical path. The tests and their builds took 2,406 s of processor time in that run, so a
  machine with two cores would not run ``make test`` in ten minutes.
* Debug tests (``dv/top/tests_debug.mk``): the model does not compare dmcontrol.haltreq on
  read, haltsum0 and dmstatus' halted, running and unavailable bits while dmactive is 0, or
  dmstatus' hart bits within 64 cycles of a hart's change (the register is read a crossing
  later than the cores are seen). Not exercised: ebreak in U mode (dcsr.ebreaku),
  dcsr.stepie, triggers with action 0, the capture of hartsel by a command. The first PC
  trigger fires a few records ahead (the loop's PCs repeat), the second thousands of records
  later. No covergroup samples the debug module yet.
* Top-level recovery tests (test bench, by design review): the replay log's content is inferred
  (the count: accesses the main slot forwarded minus Spike's memory instructions before the
  rollback point; the entries: the requests of the last forwarded, uncancelled accesses), not
  read; between an upset and its rollback the members' commits are compared tentatively (a
  differing commit must be undone by the rollback); the recovery unit's log stamps are allowed
  up to 8 cycles after the model's event cycle. The tests learn the cycle in which a host write
  to the recovery or redundancy page takes effect from the unit's register request, read by
  hierarchical name (``top_inject_if``). Exercised since the first recovery tests: a replay
  fault (``rec_replay_fault``, ``_bm``: one address bit of the first re-executed access in every
  member; write data, byte enables and AMO differences are not made), RESYNC of an idle triple
  and of one with a deferred outvote (``rec_resync``, ``rec_defer``), POLICY.DEFER_TRIPLE = 1
  with a helper held alone for 150 .. 400 cycles (``rec_defer``; the first outvoted member is
  always a helper, so that the main core's monitor gives the rollback point), single-bit upsets
  of register words in the frozen set (``rec_backup_rf``) and upsets of words outside a
  sequence (``rec_backup_idle``: words of registers chosen from top_rec_work.S's loop, which
  the tracker follows through the reports' writes), the split of a pair held after an
  uncorrectable word (``rec_held_split``; a held triple is not split). Still not exercised: the
  replay watchdog (the tracker does not model it: a stream that leaves its logged accesses
  without sleeping and without a differing access, which only an error no check sees can
  make, is not produced), the software re-synchronization of a triple to its end (no test
  program has its handler), lock sequences against the recovery model (the split-lock tests
  run them, but the tracker does not follow them), an abort of a split-lock entry (EN = 0 in
  ENTRY, or an uncorrectable word found by the lock's check), double-bit upsets of register
  words, a triple with two differing members and an uncorrectable word. The hold of an
  outvoted triple member alone is checked at the core's hold input and its fetch and data
  response valids (the fan-out check leaves those two valids out for that core), not at its
  clock gate; the quiesce of the majority by the absence of grants to the main slot, not by the
  withdraw; a deferred access (outside the scratchpad, granted in a quiesced triple's trigger
  cycle) by its answer reaching the group only while held or in the software wait (one such
  access in rec_latency_triple). In ``rec_triple_backup2_bm`` the upset member is always a
  helper, so that the main core's monitor follows the majority's program while the member
  stays held. The split-lock tests compare no commit trace with Spike (their checks are the
  programs' own and the measurement points); in the barrier case the cores' flag words are
  unknown to the host scoreboard's model once the cores start (forgotten after the host
  zeroes them). The recovery model takes a replay fault of the last logged access (whose
  replay has ended by the fault's cycle) as a trigger while the log replays, a restart.
  ``rec_wfi_replay`` leaves GROUP_STATE.REPLAYING out of its check of the held pair: the
  rapid recovery document does not say whether a group held with entries left to replay still
  reads it.
* Recovery model decisions where the rapid recovery document leaves room (to be confirmed in the
  document): GROUP_CAUSE after a restart holds the second mismatch's code
  (``FaultRecoveryAgain``); GROUP_STATE's restart count stays at 3 when the fourth second
  mismatch holds the group.
* One failure of ``spm_random`` was seen once when run without ``+verilator+seed`` (a random
  seed) and could not be reproduced; every registered run uses a fixed seed and passes.
* DMA verification: the cluster model's DMA page predicts a push with a non-zero staging
  descriptor accepted (it does not run descriptors), so the top-level tests push only after
  CH_STATUS shows a credit and no abort; it does not compare CH_STATUS and CH_DONE_HEAD of a
  channel once a push to it was accepted (the DMA model of the test checks the entries), nor
  INFO's bursts-in-flight field (the unit bench does). The unit bench's urgent-first check
  (``dma_urgent``) is a share bound (at most 15 % of the words for the other channel), not
  the exact order of every grant; it checks W beats against presented AWs (the RTL offers
  them only after the AW handshake, which the top level's fabric needs). ``top_dma_reset``
  stops the host's register accesses before the reset (the DMA data traffic is in flight);
  resets in the middle of a register access are run by the unit bench. The throughput figure of
  ``make perf_top_dma`` counts from the channel's first AR to its last scratchpad word, so the
  few cycles of the push's register path before the AR are not in it.
* DMA (design review): one descriptor is active per channel, so between two descriptors of a
  channel its pipeline empties (about one memory round trip); the scratchpad port engine takes
  one beat per cycle for all channels together, so a scratchpad-to-scratchpad copy runs at half
  a beat per cycle. The read credit is counted in beats of the reorder buffer with two bursts
  per read ID, so a channel has up to 16 (board-mgmt 4) read bursts outstanding when bursts are
  short, where the architecture's DMA section says up to 8 (2) bursts in flight (*DMA*, Bursts
  in flight); rows of one burst or less are limited by the realigner's row FIFO
  (``DmaBursts + 2`` rows in flight).
