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
unit or feature     state, and the ports it will drive
==================  ===========================================================================
``dl_recovery``     Built: backup sets with in-place SECDED correction and their counts,
                    replay logs on the main slots' data ports, the sequence controller
                    (hold, drain with withdraw, check, clear, restore, release, replay,
                    restarts, lock sequences, software recovery of a triple, held groups),
                    the register page and the host interrupt; wired into the cluster. Not
                    done: its directed test covers the sequences listed in *Rapid recovery
                    unit*, What was run, and no more; no top-level test of a recovery, so
                    the recovery-latency target is not measured. Weaknesses: a WFI of the
                    re-executed stream before its last logged access gets the slot's
                    interrupts back, but if the interrupt that woke it the first time is no
                    longer pending, or another one is taken first, the replay watchdog or a
                    replay fault restarts the sequence and, after the restarts, the group
                    ends held (not seen in a run: no test has such a stream); a triple whose
                    check finds an uncorrectable word after it was held (two members
                    differed, or a restart) ends held, without the software path; the
                    drain's withdraw has been run only in the unit test, against a delayed
                    response (no test parks a pop in a group that recovers).
``dl_event``        Built and wired in ``dl_cluster`` (pages 0x3, 0x4, the alias windows, core
                    interrupts, park and withdraw, host source 4, the work queues' event
                    lines; the helper and software-recovery interrupts, the group events and
                    ``rec_withdraw`` of the redundancy and recovery units). Not
                    done: no unit test bench; its top-level tests and its pages in the cluster
                    model are written separately from the specification and have not landed,
                    so nothing in the repository yet checks barriers, event waits, withdraw,
                    the timer, the interrupt controller or the host event buffer (the
                    designer's runs outside the repository, not make targets, are the only
                    simulation so far), and ``top_regs`` fails on pages 0x3 and 0x4 (below).
                    The parked participants of a barrier wake in the same cycle but their
                    responses leave one per cycle (*Event unit*, Deviations). No ``mtime``
                    prescaler.
``dl_wq``           Built and wired (page 0x5, the alias sub-window, the slave port's push
                    page, park into the slot clock gates, withdraw from the slot's wake, host
                    interrupt source 2). Lint and elaboration clean at both presets. Not yet
                    verified: its reference model and top-level tests are being written from
                    *Work-queue dispatcher*; the designer's smoke runs (outside the
                    repository, not make targets) are the only simulation so far. The driver in
                    ``sw/`` has no work-queue routines (the register header has the map).
``dl_dma``          Built and wired (page 0x6, the fabric master's DMA sources, the DMA word
                    ports, host interrupt source 3). Verified by its unit bench (``dma_*``,
                    both presets, all passing) and at the top level (``top_dma``,
                    ``top_dma_perf``, ``top_dma_event`` and their ``_bm``, passing; the
                    completion event wakes a core through ``dl_event``).
``dl_debug``        Not built. Every APB4 access is answered at once with PSLVERR; every core's
                    halt, resume and register-access ports are idle (the core's debug logic is
                    built and tested in dv/core).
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
Next release        The requirements' next-release features (FPU on Zfinx, SECDED scrubbing of
                    banks and L1, hardware state save for split-lock entry, delayed lockstep,
                    lockstep-checked DMA channel, scatter-gather DMA) are not started, as
                    planned.
==================  ===========================================================================

Failing tests
-------------

==========================  =====================================================================
test                        failure and reason
==========================  =====================================================================
top_hmr_modes,              Its started-rule step expects the host's split (EN = 0) of a running,
top_hmr_modes_bm            unheld pair to be rejected, and the cluster model (``dv/model``) does
                            too; the redundancy unit now accepts it as a split-lock exit (mode
                            requests, case 10: the helper is cleared, the main core goes on). The
                            test and the model follow the rule that predates the split-lock state
                            machines and need the new cases. With the recovery unit wired, its
                            last step (groups formed with a helper whose boot address differs)
                            also sees the triple re-synchronized and the pair recovered instead
                            of held (extra reservation clears at the releases).
top_upset_pair,             Expect a mismatching pair to stay held and commit nothing more; the
top_upset_pair_bm           recovery unit now rolls it back and it runs on (its re-executed
                            commits follow Spike's from the restored PC, but the test's Spike
                            comparison does not rewind to it). The test predates the recovery
                            unit and needs its new expectations.
top_upset_triple,           Expect a triple to run on with its outvoted member unsynchronized;
top_upset_triple_bm         by default (POLICY.DEFER_TRIPLE = 0) it is now re-synchronized at
                            once: the triple is held while it is restored and re-executes the
                            commits after its backup, which the test's Spike comparison and
                            redundancy-unit model do not expect. The test predates the recovery
                            unit and needs its new expectations.
top_dma_perf_unaligned      The 64 KiB 2D copy (64 rows of 1 KiB, 120 fabric-cycle latency)
                            with every source row 3 bytes past a beat boundary writes 3.341
                            words per core cycle into the scratchpad, below the 3.5 target
                            (``make perf_top_dma``; the same copy from beat-aligned rows makes
                            3.828). Each unaligned row reads 65 source beats, five bursts of
                            which the last has one beat, and the eight bursts in flight per
                            channel no longer cover the memory round trip (*DMA*,
                            Performance). The unit bench measures 2.26 words per cycle for
                            256-byte rows from an unaligned source (``make perf_dma_unit``).
top_regs, top_regs_bm       The register walk compares the host's view with the cluster model,
                            which does not have the work queues, the event unit and the recovery
                            unit yet: it expects DECERR from pages 0x2, 0x3, 0x4, 0x5 and from
                            the push page 0x10, where ``dl_recovery``, ``dl_event`` and
                            ``dl_wq`` now answer (the recovery ID at 0x2000, EV_INFO at 0x3000,
                            IC_INFO at 0x4000, the work queues' ID at 0x5000, SLVERR for a read
                            of the push page; the scoreboard's ``PagesPresent`` lacks them too).
                            Both passed before those units were wired; they pass again once the
                            model has those pages (being written from *Work-queue dispatcher*,
                            *Event unit and interrupt controller* and *Rapid recovery unit*).
==========================  =====================================================================

Targets missed or not yet measured
----------------------------------

==============================================  ================================================
target (the specification's)                    state
==============================================  ================================================
Rapid recovery <= 30 cycles                     Not measured: no make target measures it
                                                (24 and 25 cycles seen in trace runs, *Rapid
                                                recovery unit*, What was run).
64 KiB 2D DMA copy >= 3.5 words per core cycle  Met for beat-aligned source rows: 3.828 words
                                                per core cycle for 64 rows of 1 KiB. Missed for
                                                source rows 3 bytes past a beat boundary: 3.341
                                                (both ``make perf_top_dma``; failing test
                                                ``top_dma_perf_unaligned``, above).
Independent to triple <= 450 cycles, back       Not measurable in the redundancy unit's
<= 200                                          branch alone (the lock sequence needs
                                                ``dl_recovery`` in the cluster). On a local
                                                merge with the recovery unit's and the
                                                verification branches,
                                                ``test_top_sl_mode_switch_triple`` measured
                                                301 and 158 cycles (pair: 240 and 156) at
                                                flow-offload; board-mgmt, where the
                                                requirements set no target, 495 and 189
                                                (*Redundancy unit*, Budget). The margins
                                                depend on cache placement of the routines
                                                (tens of cycles); to be measured again once
                                                the branches are merged.
clk_core 400 MHz, clk_fabric 500 MHz on ASAP7   Missed at unit level before placement at the
                                                slow corner (``make synth-<unit>``, best
                                                figures): ``dl_core`` -156.7 ps (interrupt
                                                input to the backup port's next PC),
                                                ``dl_spm`` -44.1 ps (class weights to the
                                                grant), ``dl_fabric_mst`` -20.4 ps (DMA
                                                request to its same-cycle ready); the other
                                                unit tops pass, ``dl_wq``, ``dl_event`` and
                                                ``dl_dma`` among them (*Implementation*,
                                                Results).
                                                Suggested fixes: register the interrupt
                                                request or precompute the trap target;
                                                register the per-class weight-not-zero flag;
                                                answer a burst source from a registered grant.
                                                ``dl_dma`` drives every AR and AW field from a
                                                register, so in the cluster that path starts at
                                                a flip-flop rather than at the 30 % input
                                                budget; the cluster is not timed as a whole.
                                                Not signed off: see *Sign-off steps not run*.
==============================================  ================================================

Sign-off steps not run
----------------------

* ``make pnr`` (layout of the board-mgmt configuration) has not been run; no routed netlist
  exists, so the gate-level test and the start-from-X check in Icarus have not been run either.
* Coverage (90 % of lines and branches, the test plan's cover points), the formal target in CI
  and the 30 mutants join CI once every unit runs at the top level; none of them runs in CI yet.
* ``make synth`` fails: three unit tops have negative setup slack (above); the cluster top is not
  synthesized as one run; hold at the fast corner and the reset recovery and removal checks
  belong to ``make pnr``, which has not been run. The ``dl_hmr`` figure predates its last
  changes.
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
* Top-level measurement: the matmul's counter-reading routine and the fence.i handshake routine are left out
  of the Spike comparison; the board-mgmt matmul is 6x6x6 (its own scratchpad region holds 512
  bytes).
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
  redundancy unit). An outvoted core receives responses it did not request, which the core's
  own response assertions would report. Split-lock: a helper that is still returning (saved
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
* Run time: ``.ci/run`` on a clean clone took 1,353 s on this two-core machine (``make lint``
  101 s, ``make test`` 1,072 s for 179 tests with two jobs, ``make elab`` 178 s), over the
  specification's ten-minute aim; most of ``make test`` is Verilator builds of the test
  benches.
* Debug tests (``dv/top/tests_debug.mk``): the model does not compare dmcontrol.haltreq on
  read, haltsum0 and dmstatus' halted, running and unavailable bits while dmactive is 0, or
  dmstatus' hart bits within 64 cycles of a hart's change (the register is read a crossing
  later than the cores are seen). Not exercised: ebreak in U mode (dcsr.ebreaku),
  dcsr.stepie, triggers with action 0, the capture of hartsel by a command. The first PC
  trigger fires a few records ahead (the loop's PCs repeat), the second thousands of records
  later. No covergroup samples the debug module yet.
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
