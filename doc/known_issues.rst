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
                    ``top_dma_perf``, ``top_dma_event`` and their ``_bm``, passing; the
                    completion event wakes a core through ``dl_event``).
``dl_debug``        Built and wired (APB4 port with its crossings, the slots' halt, resume and
                    debug register ports, the register-bus requester, the fabric's debug word
                    source, the scratchpad merge ahead of slave lane 0). Tested at the top
                    level by ``top_debug_*`` at both presets (APB4 agent, debug-module model).
                    Not built, by the debug module document: program buffer, system bus
                    access, ``abstractauto``, hart arrays, ``hartreset``, ``ndmreset``.
                    Not synthesized alone (no ``synth-dl_debug`` run).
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
top_rec_wq_pop_triple_bm        Fails since the recovery unit holds an outvoted triple member
                                alone and quiesces the majority during its check (it passed
                                before): at each of the three recoveries with the group's pop
                                parked, the test bench finds one access fewer left the slot
                                than Spike's memory instructions before the rollback point (-1
                                and -2 in the inferred replay log; 340 accesses against Spike's
                                343 at the end); commits and memory otherwise match. Not
                                analysed to the end. The likely place: the drain now withdraws
                                the parked pop while the majority still runs quiesced, so the
                                majority takes the retry value and runs on before the
                                rollback, where the held group used to drop it; withdrawing
                                only once the group is held (as before) would restore the old
                                order at the cost of the drain's length in this case (an access
                                outstanding at the mismatch). Not tried.
top_sl_barrier_dma,             The scenario hangs: the helper parks at barrier 0, the DMA into
top_sl_barrier_dma_bm           its stack buffer starts and core 0 requests the entry, and no
                                core reaches its end before the 200,000-cycle watchdog (the host
                                scoreboard also reads the flag word the cores should have
                                written as 0). Not analysed: test program or design (the
                                withdraw of the helper's barrier wait by the helper interrupt
                                and the re-issue after the reload are the likely place).
top_dma_perf_unaligned          The 64 KiB 2D copy (64 rows of 1 KiB, 120 fabric-cycle latency) with
                                every source row 3 bytes past a beat boundary writes 3.341 words per
                                core cycle into the scratchpad, below the 3.5 target (``make
                                perf_top_dma``; the same copy from beat-aligned rows makes 3.828).
                                Each unaligned row reads 65 source beats, five bursts of which the
                                last has one beat, and the eight bursts in flight per channel no
                                longer cover the memory round trip (*DMA*, Performance). The unit
                                bench measures 2.26 words per cycle for 256-byte rows from an
                                unaligned source (``make perf_dma_unit``).
top_debug_held,                 The test makes a pair held by upsetting its helper's output for a
top_debug_held_bm               cycle, written when a mismatching pair stayed held for good; the
                                recovery unit now rolls the pair back and releases it 24 cycles
                                later, so the test's checks of a held hart (neither halted nor
                                running, cmderr 4, no commit under a halt request) fail. A held
                                pair now needs an uncorrectable backup word in dual mode or the
                                restart limit; the test needs that route.
top_hmr_modes,                  Its started-rule step expects the host's split (EN = 0) of a
top_hmr_modes_bm                running, unheld pair to be rejected, and the cluster model
                                (``dv/model``) does too; the redundancy unit now accepts it as a
                                split-lock exit (mode requests, case 10). The test and the
                                model need the new cases. Its last step (groups formed with a
                                helper whose boot address differs, now re-synchronized by the
                                recovery unit) has not run past that point.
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
64 KiB 2D DMA copy >= 3.5 words per core cycle  Met for beat-aligned source rows: 3.828 words
                                                per core cycle for 64 rows of 1 KiB. Missed for
                                                source rows 3 bytes past a beat boundary: 3.341
                                                (both ``make perf_top_dma``; failing test
                                                ``top_dma_perf_unaligned``, above).
Independent to triple <= 450 cycles, back       Met: 221 and 154 cycles at flow-offload
<= 200                                          (``make perf_top_mode_switch``,
                                                sl_mode_switch_triple; the dual switch beside
                                                it: 220 and 179); board-mgmt 305 and 174.
                                                Builds before the split-lock branch's
                                                fetch-kill fix gave 257 / 209 and 304 / 202.
clk_core 400 MHz, clk_fabric 500 MHz on ASAP7   Missed. The cluster as one design (``make
                                                synth-dl_cluster``, slow corner, before
                                                placement, one run, on the RTL before the work
                                                queues, event unit, DMA, debug module and
                                                recovery unit were wired): -870.3 ps worst,
                                                6,024 failing endpoints, all in clk_core on
                                                one path class: a request (a core's, a slave
                                                lane's, or a mode register of ``dl_hmr``
                                                through the voters) -> the bank arbiter ->
                                                the grant fanned out to the group -> the
                                                core's stall chain (MEM, EX, issue) -> its
                                                fetch buffer; -420.0 ps from a data request,
                                                -870.3 ps from a mode register, 72 and 86
                                                levels. The other named paths pass: the data
                                                cancel to the bank write +124.5 ps, the fetch
                                                kill +1134.2 ps, the bank response into the
                                                core +681.6 ps, the backup report +765.0 ps;
                                                clk_fabric +981.5 ps (*Implementation*, The
                                                cluster as one design). Not yet fixed: the fix
                                                is a registered grant boundary in the slot (a
                                                one-entry request register, the core's stall
                                                from its occupancy) or the fetch buffer's and
                                                issue register's next state computed for both
                                                grant outcomes; either changes the load-use
                                                timing that the matmul IPC (1.128) depends on.
                                                The cluster has not been re-timed since.
                                                Unit tops (``make synth-<unit>``): ``dl_core``
                                                -156.7 ps (interrupt input to the backup
                                                port's next PC; the backup report is now
                                                registered, which removes that path, not
                                                re-run alone), ``dl_spm`` -44.1 ps (class
                                                weights to the grant; the weights are now
                                                registered, not re-run alone),
                                                ``dl_fabric_mst`` -20.4 ps (a DMA request to
                                                its same-cycle ready at the 30 % port budget;
                                                ``dl_dma`` drives every AR and AW field from a
                                                register). The other unit tops pass, ``dl_wq``,
                                                ``dl_event``, ``dl_dma`` and ``dl_recovery``
                                                among them. Not signed off: see *Sign-off
                                                steps not run*.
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
  and the 30 mutants join CI once every unit runs at the top level; none of them runs in CI yet.
* ``make synth`` fails: three unit tops and the cluster have negative setup slack (above); the
  cluster was timed once, before the last units were wired; hold at the fast corner and the
  reset recovery and removal checks belong to ``make pnr``, which has not been run. The
  ``dl_hmr``, ``dl_core`` and ``dl_spm`` figures predate their last changes; ``dl_debug`` has
  no unit synthesis.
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
* Software: ``sw/boot.S`` and ``sw/split_lock.S`` have run on the RTL only on a local merge
  with the recovery unit's and the verification branches (*Software*); in this branch test
  ``sw_build`` compiles and links them. The helper's saved frame leaves out the counters, their
  event selectors and, unless built with ``DL_SPLIT_SAVE_PMP``, the PMP registers: a helper
  whose PMP configuration differs from its main core's comes back with the main core's. The
  software re-synchronization of a triple (recovery unit) saves a larger frame that the boot
  code's reload does not read yet. The driver has run only against the register model of
  ``dv/sw/driver_check.c``; its group functions still refuse groups whose members fetch
  (FETCH_EN), which the split-lock entry now allows for the main core's own request.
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
* Unit-level timing budgets (30 % of the cycle at each port) do not add up along a path that
  crosses several units in one cycle (the core's data request through the redundancy unit, the
  data router and the scratchpad arbiter and back as a grant); no such path is timed as a whole.
  The class weights and aging threshold, which come from cluster-control registers, are timed
  as late inputs.
* Run time: ``.ci/run`` on a clean clone took 2,050 s (``make lint`` 46 s, ``make test``
  1,899 s for 308 tests, 299 passing and 9 listed failures, ``make elab`` 103 s, every target
  with ``-j`` as many jobs as ``nproc`` reports, 8 on this machine), over the specification's
  ten-minute aim. Every test bench is built once per configuration and its tests select their
  case by plusargs; what remains is the Verilator builds of the top-level bench (two presets)
  and the length of the top-level runs (about 120 of them).
* Debug tests (``dv/top/tests_debug.mk``): the model does not compare dmcontrol.haltreq on
  read, haltsum0 and dmstatus' halted, running and unavailable bits while dmactive is 0, or
  dmstatus' hart bits within 64 cycles of a hart's change (the register is read a crossing
  later than the cores are seen). Not exercised: ebreak in U mode (dcsr.ebreaku),
  dcsr.stepie, triggers with action 0, the capture of hartsel by a command. The first PC
  trigger fires a few records ahead (the loop's PCs repeat), the second thousands of records
  later. No covergroup samples the debug module yet.
* Top-level recovery tests (test bench, by design review): the replay log's content is inferred
  (accesses the main slot forwarded minus Spike's memory instructions before the rollback
  point), not read; between an upset and its rollback the members' commits are compared
  tentatively (a differing commit must be undone by the rollback); the recovery unit's log
  stamps are allowed up to 8 cycles after the model's event cycle. Not exercised: a replay
  fault (a re-executed access that differs from its entry) and the replay watchdog, RESYNC,
  POLICY.DEFER_TRIPLE = 1, the software re-synchronization of a triple to its end (no test
  program has its handler), backup upsets of register words and
  upsets of backup words outside a sequence (the tests upset PC and machine-state words of the
  frozen set during the drain), lock sequences, the split of a held group after an
  uncorrectable word, an abort of a split-lock entry. The work-queue and barrier tests
  (rec_wq_pop, sl_barrier_dma) were written from the specifications and have not run to their
  end (their units are not on this branch). The split-lock test compares no commit trace with
  Spike (its checks are the programs' own and the measurement points).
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
  channel its pipeline empties (about one memory round trip); rows from an unaligned source are
  limited by the eight bursts in flight per channel (*DMA*, Performance); the scratchpad port
  engine takes one beat per cycle for all channels together, so a scratchpad-to-scratchpad copy
  runs at half a beat per cycle.
