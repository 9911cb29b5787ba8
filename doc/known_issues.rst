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
``dl_recovery``     Not built. SECDED backup sets, rollback controller and replay log. Today
                    every core's ``restore_valid_i`` is 0 and the backup report is compared by
                    the redundancy unit but stored nowhere; a mismatching pair is held (see
                    *Redundancy unit*), a triple runs on with the outvoted core unsynchronized
                    (and is held when a second member differs).
                    The recovery-latency target is therefore not measured.
``dl_event``        Built and wired in ``dl_cluster`` (pages 0x3, 0x4, the alias windows, core
                    interrupts, park and withdraw, host source 4, the queue events of
                    ``dl_wq``, the DMA events). Its inputs from units not yet built are 0:
                    helper and software-recovery interrupts, group events, ``rec_withdraw``. No
                    unit test bench; verified at the top level by ``top_event*`` against the
                    event and interrupt-controller models (*Test plan*, Event unit), all
                    passing at both presets. The parked participants of a barrier wake in the
                    same cycle but their responses leave one per cycle (*Event unit*,
                    Deviations). No ``mtime`` prescaler.
``dl_wq``           Built and wired (page 0x5, the alias sub-window, the slave port's push
                    page, park into the slot clock gates, withdraw from the slot's wake, host
                    interrupt source 2, event lines into ``dl_event``). Verified at the top
                    level by ``top_wq*`` against the work-queue model, which predicts every
                    pop (*Test plan*, Work queues), all passing at both presets; the driver in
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

==========================  =====================================================================
test                        failure and reason
==========================  =====================================================================
top_dma_perf_unaligned      The 64 KiB 2D copy (64 rows of 1 KiB, 120 fabric-cycle latency)
                            with every source row 3 bytes past a beat boundary writes 3.341
                            words per core cycle into the scratchpad, below the 3.5 target
                            (``make perf_top_dma``; the same copy from beat-aligned rows makes
                            3.828). Each unaligned row reads 65 source beats, five bursts of
                            which the last has one beat, and the eight bursts in flight per
                            channel no longer cover the memory round trip (*DMA*,
                            Performance). The unit bench measures 2.26 words per cycle for
                            256-byte rows from an unaligned source (``make perf_dma_unit``).
==========================  =====================================================================

Targets missed or not yet measured
----------------------------------

==============================================  ================================================
target (the specification's)                    state
==============================================  ================================================
Rapid recovery <= 30 cycles                     Not measured: ``dl_recovery`` not built.
64 KiB 2D DMA copy >= 3.5 words per core cycle  Met for beat-aligned source rows: 3.828 words
                                                per core cycle for 64 rows of 1 KiB. Missed for
                                                source rows 3 bytes past a beat boundary: 3.341
                                                (both ``make perf_top_dma``; failing test
                                                ``top_dma_perf_unaligned``, above).
Independent to triple <= 450 cycles, back       Not measured: split-lock state machines not
<= 200                                          built.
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
