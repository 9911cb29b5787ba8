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
                    done: no test bench of its own; the top-level recovery tests
                    (*Rapid recovery and split-lock* in the test plan) run, and those that
                    fail are listed below; the core's WFI between
                    the rollback point and a logged access sleeps with interrupts masked
                    during the replay, so the replay watchdog fires and the group ends held
                    after its restarts; a pair's second uncorrectable check and a triple
                    whose check finds an uncorrectable word after it was held end held (no
                    software path).
``dl_event``        Not built. Barriers, events, sleep and wake, timer, software interrupts,
                    the 64-line interrupt controller. Today every core's interrupt inputs are 0;
                    ``irq_i`` passes its two-flop synchronizers and goes nowhere; the event and
                    interrupt-controller pages answer err. WFI therefore sleeps until reset in
                    the cluster (the core's own tests drive its interrupt inputs).
``dl_wq``           Not built. Work-queue dispatcher; its page answers err (DECERR from the
                    slave port); no blocking pop exists.
``dl_dma``          Not built. The scratchpad's DMA word ports are idle (request valid 0); the
                    fabric master's DMA sources are idle. The DMA target is not measured.
``dl_debug``        Not built. Every APB4 access is answered at once with PSLVERR; every core's
                    halt, resume and register-access ports are idle (the core's debug logic is
                    built and tested in dv/core).
Redundancy unit     Built: mode registers, fan-out, voters, checkers, held pairs and triples,
                    fault log, fault outputs. Not built: the split-lock state machines (entry
                    and exit of the mission-critical and performance sections), helper
                    interrupts and the per-ID stack-pointer registers. Groups are formed by the
                    host before their cores first fetch, with every helper's BOOT_ADDR equal
                    to its main core's (the driver copies it); a started group cannot be split
                    unless it is held (the split clears its members). A mismatching pair, or a
                    triple with two differing members, stays held (no recovery unit releases
                    it); a held pair emits no fetch kill, so its L0 may still answer fetches
                    accepted before the hold. The mode-switch targets (independent to triple
                    450 cycles, back 200) are not measured.
Next release        The requirements' next-release features (FPU on Zfinx, SECDED scrubbing of
                    banks and L1, hardware state save for split-lock entry, delayed lockstep,
                    lockstep-checked DMA channel, scatter-gather DMA) are not started, as
                    planned.
==================  ===========================================================================

Failing tests
-------------

Every name below is in ``XFAIL`` of ``dv/top/unit.mk`` or ``dv/top/tests_recovery.mk``. Runs of
the recovery tests on the branch that holds the recovery unit and its cluster wiring, before
the split-lock state machines were merged with it (the two branches conflict in ``dl_hmr`` and
``dl_cluster``), on fixed seeds:

==============================  ===============================================================
test                            failure and reason
==============================  ===============================================================
rec_lrsc, rec_pair_backup,      RTL: an access is performed twice after a rollback.
rec_latency_pair
                                ``dl_cluster`` still instantiates ``dl_recovery`` with
                                ``RetireOnResponse`` = 1 although the core's backup report is
                                now registered and carries ``mem_retire``: the replay-log entry
                                of an instruction that commits in the cycle before a mismatch
                                is retired by a report the backup set took, one cycle ahead of
                                its commit, so after the rollback the instruction runs again
                                and its access is forwarded (seen: "an access was forwarded
                                while the log replays (0 of 1 entries replayed)", one access
                                more than Spike's memory instructions, an LR whose reservation
                                is set again so that the SC after the recovery succeeds). For a
                                store, AMO, SC or pop this breaks the requirement that no
                                side-effecting access is performed twice. Fix: set
                                ``RetireOnResponse`` to 0 now that the core drives
                                ``mem_retire``.
rec_triple_out, rec_triple_rf,  Integration: a triple held by a recovery is not gated at its
rec_triple_pipe,                main slot (the voted ``dbg_reg_req_ready`` and the members'
rec_triple_mix_bm,              own fetch kills leave during the restore), and its release
rec_triple_backup,              does not clear OUTVOTED: ``dl_hmr`` on this branch has no
rec_triple_backup2_bm,          ``rec_hold_i``/``rec_busy_i`` and passes the release to its
rec_second_fault_triple_bm,     held state only (the cluster's interim bridge, rapid recovery
rec_lrsc_triple_bm,             document, Integration in the cluster); the split-lock branch
rec_latency_triple,             adds those inputs. rec_triple_backup also re-commits a store
rec_fetch_diverge,              after a recovery and then hangs (watchdog); not analysed
upset_triple, upset_triple_bm,  further while the bridge stands. hmr_modes(_bm): TRIPLE_MODE
hmr_modes, hmr_modes_bm         keeps OUTVOTED after the recovery of a triple formed with a
                                differing helper, and the release's reservation clear of the
                                triple's members is missing (9 of 10 pulses).
rec_pair_backup2_bm,            Integration: the recovery unit's own fault codes
rec_triple_backup2_bm,          (``FaultBackupCorr``, ``FaultBackupUncorr``,
rec_second_fault,               ``FaultRecoveryAgain``) reach no fault log and no fault output
rec_restart_limit_bm            (``rec_event`` is not connected to ``dl_hmr`` on this branch);
                                the log holds only the mismatch events. The sequences
                                themselves (correction and counts, the held pair, the
                                software wait of a triple, restarts, the restart limit) agree
                                with the recovery controller model cycle by cycle.
rec_wq_pop,                     needs dl_wq, not merged on this branch (and the cluster
rec_wq_pop_triple_bm            model's work-queue page and push page for the host scoreboard)
sl_mode_switch_triple,          needs the split-lock state machines of dl_hmr and the
sl_mode_switch_pair,            split-lock software (branch splitlock), not merged on this
sl_mode_switch_triple_bm        branch: the merge conflicts with the recovery unit's wiring in
                                ``dl_hmr`` and ``dl_cluster``; never run
sl_barrier_dma,                 needs the split-lock state machines, dl_event and dl_dma, not
sl_barrier_dma_bm               merged on this branch; never run
==============================  ===============================================================

Decisions of the recovery model where the rapid recovery document leaves room (to be confirmed
by its author): GROUP_CAUSE after a restart holds the second mismatch's code
(``FaultRecoveryAgain``), the restart being the last sequence started; GROUP_STATE's restart
count stays at 3 when the fourth second mismatch holds the group.

Targets missed or not yet measured
----------------------------------

==============================================  ================================================
target (the specification's)                    state
==============================================  ================================================
Rapid recovery <= 30 cycles                     Met as measured, not signed off: from the
                                                mismatch to the resumed fetch (the restored
                                                PC's block) with nothing outstanding, 8
                                                recoveries each at flow-offload (``make
                                                perf_top_recovery``): dual 24 cycles worst
                                                and mean (rec_latency_pair), triple 25
                                                (rec_latency_triple). Both tests fail on
                                                other checks (Failing tests: the replay-log
                                                retire, the triple's gating), so they stand
                                                as expected failures until those are fixed.
64 KiB 2D DMA copy >= 3.5 words per core cycle  Not measured: ``dl_dma`` not built.
Independent to triple <= 450 cycles, back       Not measured: ``make perf_top_mode_switch``
<= 200                                          (tests sl_mode_switch_*) needs the
                                                split-lock branch, not merged with the
                                                recovery unit yet.
clk_core 400 MHz, clk_fabric 500 MHz on ASAP7   Missed at unit level before placement at the
                                                slow corner (``make synth-<unit>``, best
                                                figures): ``dl_core`` -156.7 ps (interrupt
                                                input to the backup port's next PC),
                                                ``dl_spm`` -44.1 ps (class weights to the
                                                grant), ``dl_fabric_mst`` -20.4 ps (DMA
                                                request to its same-cycle ready); nine other
                                                unit tops pass (*Implementation*, Results).
                                                Suggested fixes: register the interrupt
                                                request or precompute the trap target;
                                                register the per-class weight-not-zero flag;
                                                answer a burst source from a registered grant.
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
* Slave port: the register path takes about five core cycles per word. A burst that crosses a
  4 KiB boundary (an AXI violation by the master) is not rejected: its beat addresses wrap inside
  the first 4 KiB page.
* The Spike platform of the core tests fixes the scratchpad at 128 KiB, also at board-mgmt.
* Instruction cache: an L1 refill is an INCR burst from beat 0, so a fetch that misses in the L1
  on a later beat waits for the earlier beats (one cycle at flow-offload, up to three at
  board-mgmt); the memory may also interleave the next-line prefetch's beats ahead of them.
  L1 hit reads wait for every refill beat, also one written to another way.
* Software: ``sw/boot.S`` has not executed anywhere and ``sw/split_lock.S`` has not run on the
  RTL (test ``sw_build`` compiles and links them); the split-lock routines wait for the
  redundancy unit's split-lock state machines, helper interrupt and per-ID stack-pointer
  registers, whose offsets are not specified yet. The driver has run only against the register
  model of ``dv/sw/driver_check.c``, and its check that a group's members are not fetching reads
  FETCH_EN only (fetch enable is sticky in the core).
* Top-level measurement: the matmul's counter-reading routine and the fence.i handshake routine are left out
  of the Spike comparison; the board-mgmt matmul is 6x6x6 (its own scratchpad region holds 512
  bytes).
* Top-level tests: ``top_periph`` covers reads of peripheral registers and register holes from
  the cores, not writes, and not the per-core alias page (its event unit is not built);
  ``top_shared_miss`` infers which slots a refill serves from a 64-cycle window over the L1's
  ports (reached by hierarchical references), and its fetches that hit a line under refill are
  few (4 at flow-offload) and counted, not checked. The upset tests force one whole output
  bundle for a cycle and one register-file bit; sleep and wake in lockstep, debug handshakes
  and the release input are not exercised, and no top-level test holds a triple on purpose (two
  differing members), so the boundary model's check of that case has not fired yet.
* The commit-trace field ``mem_addr`` is filled only for committed memory writes, while the
  package describes it as the address computed by any memory instruction.
* Redundancy unit (design review): the full-check data cancel, fetch valid and kill paths of a
  pair and of a held triple are not timed (the cluster has not been synthesized); the checkers
  compare payloads whose valid is low, so a group formed from cores whose state differs (boot
  address, counters of a core that was held or whose clock was gated differently) mismatches at
  once: until the split-lock state machines clear and restore every member, groups form only
  from cores fresh from reset. A one-cycle output upset leaves its core OUTVOTED, so a later
  single upset of another member holds the triple. A group whose members have started can be
  split only when held (the split clears its members, which then run their boot code again); an
  uncached access answered after such a split reaches the cleared core. In a triple with two
  differing members only the first core's index is logged (MULTI set). Out of reset the host
  interrupt of a lockstep mismatch is off until the host enables it (IRQ_ENABLE of cluster
  control and of the redundancy unit). An outvoted core receives responses it did not request,
  which the core's own response assertions would report. dl_hmr has no unit test bench of its
  own; it is verified at the top level (*Top level* in the test plan).
* Unit-level timing budgets (30 % of the cycle at each port) do not add up along a path that
  crosses several units in one cycle (the core's data request through the redundancy unit, the
  data router and the scratchpad arbiter and back as a grant); no such path is timed as a whole.
  The class weights and aging threshold, which come from cluster-control registers, are timed
  as late inputs.
* Run time: ``.ci/run`` on a clean clone took 1,353 s on this two-core machine (``make lint``
  101 s, ``make test`` 1,072 s for 179 tests with two jobs, ``make elab`` 178 s), over the
  specification's ten-minute aim; most of ``make test`` is Verilator builds of the test
  benches.
* Top-level recovery tests (test bench, by design review): the replay log's content is inferred
  (accesses the main slot forwarded minus Spike's memory instructions before the rollback
  point), not read; between an upset and its rollback the members' commits are compared
  tentatively (a differing commit must be undone by the rollback); the recovery unit's log
  stamps are allowed up to 8 cycles after the model's event cycle. Not exercised: a replay
  fault (a re-executed access that differs from its entry) and the replay watchdog, RESYNC,
  POLICY.DEFER_TRIPLE = 1, the software re-synchronization of a triple to its end (no program
  with its handler; no SP register on this branch), backup upsets of register words and
  upsets of backup words outside a sequence (the tests upset PC and machine-state words of the
  frozen set during the drain), lock sequences, the split of a held group after an
  uncorrectable word. The work-queue and split-lock tests (rec_wq_pop, sl_*) were written
  from the specifications and have never run.
* One failure of ``spm_random`` was seen once when run without ``+verilator+seed`` (a random
  seed) and could not be reproduced; every registered run uses a fixed seed and passes.
