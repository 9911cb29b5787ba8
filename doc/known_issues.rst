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
Next release        Floating-point unit (Zfinx): the unit ``dl_fpu`` is built and passes its
                    unit bench (*Core*, Floating-point unit; *Floating-point unit test plan*);
                    it is not yet wired into ``dl_core`` (decode, pairing, scoreboard, write
                    port, fcsr, backup, split-lock save, debug access), so no program runs FP
                    instructions yet and the top-level FP tests and kernel figure are not
                    written. Descriptors back to back are built for fabric-to-scratchpad
                    copies (*DMA*); scatter-gather DMA and the lockstep-checked DMA channel
                    are not started. The L1's hits during refill and critical beat first are
                    built (*Instruction cache*); SECDED scrubbing of banks and L1, hardware
                    state save for split-lock entry and delayed lockstep are not started.
==================  ===========================================================================

Limits of the built units
-------------------------

Every unit the architecture names is built and wired into ``dl_cluster``; what each does not
do yet, or does with a known limit, is below (failing tests and missed targets have their own
lists).

==================  ===========================================================================
unit                what is not done or is limited
==================  ===========================================================================
``dl_recovery``     Built: backup sets with in-place SECDED correction and their counts, replay
                    logs on the main slots' data ports, the sequence controller (hold, drain
                    with withdraw, check, clear, restore, release, replay, restarts, lock
                    sequences, software recovery of a triple, held groups), the register page
                    and the host interrupt; wired into the cluster. Its directed tests cover
                    the sequences listed in *Rapid recovery unit*, What was run; the top-level
                    recovery tests (test plan, *Rapid recovery and split-lock*) pass, those of
                    a sleep while the log replays, a restart while the log replays by one
                    outvoted member, RESYNC, DEFER_TRIPLE and the split-lock exit of a triple
                    with an outvoted helper or main core included, and the software
                    re-synchronization of a triple run to its end (``top_rec_software*``, which
                    also re-issue a deferred access on the software path). Not exercised at the top level: an exit request in a mismatch
                    cycle (the unit bench ``recovery_exit`` runs it), the replay watchdog.
``dl_event``        Built and wired in ``dl_cluster`` (pages 0x3, 0x4, the alias windows, core
                    interrupts, park and withdraw, host source 4, the queue events of
                    ``dl_wq``, the DMA events, the helper interrupts and group events of
                    ``dl_hmr``, the software-recovery interrupt and ``rec_withdraw`` of
                    ``dl_recovery``). No unit test bench; verified at the top level by
                    ``top_event*`` against the event and interrupt-controller models (*Test
                    plan*, Event unit), all passing at both presets. The parked participants
                    of a barrier wake in the same cycle but their responses leave one per
                    cycle (*Event unit*, Deviations). No ``mtime`` prescaler. Routing while a
                    group forms and splits through split-lock: ``top_sl_irq*``. Software,
                    timer and external interrupts are compared with Spike by
                    ``top_irq_spike`` at instructions the program fixes (*Test plan*,
                    Interrupts under the Spike comparison), not at arbitrary times.
``dl_wq``           Built and wired (page 0x5, the alias sub-window, the slave port's push
                    page, park into the slot clock gates, withdraw from the slot's wake, host
                    interrupt source 2, event lines into ``dl_event``). Verified at the top
                    level by ``top_wq*`` against the work-queue model, which predicts every
                    pop (*Test plan*, Work queues), all passing at both presets; the rate of
                    one pop per cycle is not reached at the top level (*Targets missed or not
                    yet measured*); the driver's core-side work-queue routines (``sw/``) run
                    on the RTL in ``top_driver``, the host-side push against its register
                    model only (*Weaknesses*, Software).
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

None: no test is listed as an expected failure (``XFAIL`` is empty). The split-lock tests
print their mode-switch figures at both presets and check them at flow-offload only, where the
requirements measure them; the board-mgmt figures are under *Targets missed or not yet
measured*.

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
Independent to triple <= 450 cycles, back       Met at flow-offload, where the requirements
<= 200                                          measure it: 276 and 165 cycles (``make
                                                perf_top_mode_switch``, sl_mode_switch_triple;
                                                the dual switch beside it: 246 and 155). The
                                                corner case of a switch while a helper sleeps
                                                at a barrier and the DMA writes its stack
                                                (``make test_top_sl_barrier_dma``): 268 and
                                                147. Every split-lock test prints its figures
                                                at both presets and checks them at flow-offload
                                                only. Board-mgmt figures, not checked against
                                                the targets: 367 and 188 (``make
                                                test_top_sl_mode_switch_triple_bm``); the
                                                barrier corner case 454 and 234 (``make
                                                test_top_sl_barrier_dma_bm``; 391 and 215 before
                                                the L1's critical beat first, 398 and 194 with
                                                the L1's allocation order alone, 425 and 221
                                                before it); over other seeds of the bench (its
                                                memory latencies and DMA timing), not
                                                registered, 381 to 425 and 189 to 222 with the
                                                L1 change alone (seeds 186 to 191):
                                                *Weaknesses*.
clk_core 400 MHz, clk_fabric 500 MHz on ASAP7   Missed (three runs of the cluster; best figures
                                                below). The cluster as one design (``make
                                                synth-dl_cluster``, slow corner, before
                                                placement), third run, RTL with the grant-loop
                                                changes but before this landing's scratchpad,
                                                data-router, L1, redundancy-unit and recovery
                                                changes: worst -254.9 ps, 382 failing endpoints
                                                of 214,799, all in clk_core (second run:
                                                -1,300.5 ps and 13,900). The grant loop passes
                                                (+79.3 ps). Failing: the redundancy unit's
                                                registered selects and group state, loaded from
                                                the members' compare in the same cycle (a core's
                                                debug-mode register through its outputs and the
                                                triple voters, 76 endpoints, -254.9 ps); the
                                                data cancel into the banks' write registers
                                                (134, -54.2 ps); a core's fetch request into the
                                                L0 refill registers (157, -50.5 ps); the R
                                                crossing into the L0 refill state (8, -40.2 ps);
                                                a core's align stage (7, -79.3 ps)
                                                (*Implementation*, Third run). clk_fabric +745.7
                                                ps. Unit tops: ``dl_spm`` -193.4 ps (its
                                                budgets unchanged since that run), and against
                                                the constraints as they stand (minimum port
                                                delays, the grant loop budgeted through every
                                                unit on it) ``dl_recovery`` -120.3 ps,
                                                ``dl_debug`` -39.0 ps, ``dl_hmr`` -36.7 ps,
                                                ``dl_data_router`` -29.4 ps (*Sign-off steps
                                                not run*, ``make synth``); the others pass
                                                (``dl_fabric_mst`` +49.5 ps the least;
                                                *Implementation*, Results); the cluster has not
                                                been re-timed with them. Fourth run (the tree
                                                before the latest hmr, recovery, L1 and DMA
                                                changes): -613.2 ps, 6,401 failing endpoints of
                                                214,657, all one class: a slave-port write from
                                                the W FIFO's read side through the register
                                                crossbar and a page write into dl_hmr's
                                                selects, the hold and the cores' stage
                                                registers in one cycle (*Implementation*,
                                                Fourth run); not yet changed. Not signed off:
                                                see *Sign-off steps not run*.
Work queues: one pop per core cycle             Missed at the top level: 0.714 pops per core
sustained                                       cycle with six cores issuing try-pops back to
                                                back (240 pops in 336 cycles, ``make
                                                perf_wq_pop``, test top_wq_pop). A core has
                                                one pop outstanding and a round trip of about
                                                8.4 cycles through the register crossbar, which
                                                delivers one request per cycle, so at most one
                                                pop ever waited at the dispatcher (mean 1.00)
                                                and the dispatcher popped in each of the 240
                                                cycles with a waiting pop (longest run of
                                                consecutive pops: 6). No agent can offer more
                                                pops (slave-port and debug pops answer without
                                                side effect), so the rate of one pop per cycle
                                                is shown only over runs of up to six cycles;
                                                a unit bench driving the register port at
                                                full rate is not written. With the blocking pop
                                                loop of ``top_wq_shares``: 0.090 (``make
                                                perf_top_wq``). Push: 1.000 beat per core
                                                cycle (128 beats in 128 cycles, same target),
                                                met.
==============================================  ================================================

Sign-off steps not run
----------------------

* ``make pnr`` (layout of the board-mgmt configuration, unit by unit; *Implementation*,
  Layout) has not run over all units. Laid out with the constraints as they stand (maximum and
  minimum delays on every port, relative to a flip-flop's clock pin; ``make SYN_THREADS=4
  pnr-<unit>``): ``dl_cluster_ctrl`` passes (every net routed, no router DRC violation, WC
  setup +944.9 and hold +21.8 ps, BC +974.4 and +23.9 ps; 1,875 cells, 5 minutes);
  ``dl_data_router`` misses setup at WC by 49.5 ps (its request valid through the scratchpad
  range decode, 159.6 ps against its 110 ps share of the grant loop, and its grant OR by 2.9 ps
  against 40 ps; routed, no DRC violation, hold +14.4 ps at WC and +13.1 ps at BC, BC setup
  +20.5 ps; 518 cells, 4 minutes): an RTL change of the range decode, not made. Not laid out:
  the other thirteen unit tops (``dl_debug``, ``dl_periph_xbar``, ``dl_wq``, ``dl_fabric_slv``,
  ``dl_event``, ``dl_l0``, ``dl_fabric_mst``, ``dl_spm``, ``dl_hmr``, ``dl_l1``, ``dl_recovery``,
  ``dl_dma``, ``dl_core``),
  so the board-mgmt layout is not signed off. ``dl_core`` (96,241 cells), ``dl_recovery`` (51,152)
  and ``dl_dma`` (48,042) are past the 30,000 cells of one run at board-mgmt (``make
  synth-bm-<unit>``; what makes them large below).
* The gate-level checks of the synthesized board-mgmt netlist (one top-level test, the start
  from X in Icarus) have not run: the cluster's board-mgmt synthesis (``make
  synth-bm-dl_cluster``) was stopped after 35 minutes, still in Yosys's coarse passes, when the
  shared machine ran out of memory, and was not started again before the deadline. The start
  from X is built (``make gate-x``, ``dv/gate/``) and checked only against a hand-written
  stand-in; a top-level test on a netlist needs a wrapper, a bench build without the internal
  probes and a port-only test (*Implementation*, Gate-level checks); none is built.
* Board-mgmt synthesis (``make synth-bm-<unit>``; *Implementation*, Board-mgmt synthesis) ran
  on all seventeen unit tops of the cluster (not on ``dl_fpu``, not yet part of it); five of
  them (``dl_cluster_ctrl``, ``dl_data_router``, ``dl_debug``, ``dl_hmr``, ``dl_recovery``)
  against the constraints as they stand. Four miss: ``dl_recovery`` by 80.2 ps and
  ``dl_data_router`` by 40.9 ps (their grant-loop shares, *Unit-level timing budgets* below),
  ``dl_debug`` by 44.8 ps (the lane merge against its 150 ps share), ``dl_hmr`` (``make
  SYN_THREADS=2 synth-bm-dl_hmr``) by 28.9 ps, one failing endpoint: the pair's full check from
  core 1's data cancel (in at 1000 ps) into the slot's data cancel (due by 1700), abc's OR
  chains over the bundle, not fixed; its request and grant bits meet their shares (+53.5 and
  +18.3 ps).
* Unit size at board-mgmt (storage read from the elaborated design; *Implementation*, Board-mgmt
  synthesis): in ``dl_core`` the CSR unit keeps the sums V + 1 and V + 2 of mcycle and the eight HPM
  counters (V + 1 to V + 4 of minstret) in registers beside the 64-bit counters, 1,408 bits and 53
  adders of 63 or 64 bits, for timing; a board-mgmt configuration with fewer HPM counters, or sums
  built from a narrow low part and a carry into the high part, would shrink it. Arrays of at most
  4,096 bits are flops by the RAM wrappers' rule, so at board-mgmt the DMA channel's reorder buffer
  (32 x 64), the L0's data (256 B, which makes ``dl_l0`` larger at board-mgmt than at flow-offload:
  17,463 cells against 11,754) and the work queues' descriptors are flops; a lower limit for the
  board-mgmt configuration, or a 32-word 64-bit macro geometry, would put them in macros. The DMA's
  W FIFO (1,460 bits) and descriptor FIFO (736 bits) and the recovery unit's backup set (4,928 bits,
  with 50 encoders and 16 check decoders) are flops too. No unit RTL was changed for this.
* Coverage (``make coverage``, *Test plan*, Coverage) runs in CI: ``make test`` builds every
  bench with coverage and ``make coverage`` merges and reports the data of that run. The six
  tests that failed only in the instrumented build (it draws other random initial values:
  ``--x-initial unique`` with the same seed gives other values once coverage counters are
  added) were found and fixed: ``slave_random_bm``, ``slave_random_bm_spm``,
  ``slave_cross4k_bm`` and ``slave_push_bm`` stopped at time 0 on the assertion of
  ``dl_onehot_to_bin`` (``assert final`` of ``$onehot0``, with no reset term) under a bank grant
  of the scratchpad before the reset had acted; the assertion is now concurrent, checked at the
  clock edge once reset is released (*Common cells*), and the four pass instrumented.
  ``recovery_directed`` and ``recovery_directed_bm`` reported wrong register words restored on
  the software path after sequence 20 (``x22 = 4895f995, expected fe67ed9f``, cores 0, 2 and
  4): a defect of their bench. Its copy of the backup set took the report of the replay
  watchdog's trigger cycle (sequence 18), which the unit rightly does not accept: the bench
  sees the restart only in the cycle after it. Whether the register that report names is
  written again before sequence 20's rollback depends on the random stream, so other seeds
  failed without instrumentation too (seeds 3 to 7 of 1 to 8); the design relies on no initial
  value there. The bench now takes that report back out of its copy; both tests pass on seeds
  1 to 40 uninstrumented (both presets) and built with ``--coverage-line --coverage-user`` on
  seeds 1 to 10 (flow-offload) and 1 to 6 (board-mgmt). Figures of the CI run of this tree
  (``.ci/run`` on a clean clone, ``make test`` then ``make coverage``): lines 99.3 % (7,151 of
  7,201) and branches 98.8 % (3,106 of 3,145) of ``rtl/`` (the specification's 90 % met);
  cover points missed (``coverage_cover_points``): 1,237 of 1,246 bins hit, 26 excluded as
  impossible (reasons in ``dv/coverage/exclusions``). The new top-level tests ``top_traps`` and
  ``top_host_holes`` hit the 43 bins of the three older covergroups that the run before missed
  (82 of 125 then), and the covergroups of the debug module and the recovery unit add 177
  bins. Still missed, for want of a test (9 bins, listed in *Test plan*, Coverage): haltreq
  with resumereq for a triple; a group held from the software path (two triple members
  differing in the software wait or reload); a lock sequence aborted by an uncorrectable word
  (unit benches only); a second mismatch of a pair or of two triple members while the log
  replays, one triple member differing in the restore beats.
  Verilator 5.052 never counts an ``if`` arm that ends
  in a ``return`` (seen on a small case here): such arms of functions and their lines count as
  missed (``dl_fabric_mst``'s ID functions among them), so the figures are lower bounds.
* The 30 mutants: ``make mutants`` (*Test plan*, Mutation testing) runs in CI. No row uses a
  top-level bench any more: the six that did (m04, m09, m18, m23 in the debug module, m10 in
  the event page, m22 in the work-queue store) run against three unit benches written from the
  units' documents (``debug_unit_bm``, ``event_unit_bm``, ``wq_unit_bm``, tests of ``make
  test`` too), which do not cover blocking reads, park and withdraw, single step or triggers
  (*Test plan*, Mutation testing). m15 and m27 (``dl_core_debug``) run at flow-offload: the
  core bench has no board-mgmt debug test, so those two rows are not in the smallest
  configuration that has the line. m07 on its moved line is killed by ``dl_l0``'s own assertion
  ``lfb_done_equal``, not by the bench's checks; whether those alone would catch it was not
  run. ``make JOBS=2 mutants`` on a clean clone of the tree after the test-build changes: 28
  killed, 2 proved, none waived, 686 s of wall-clock time and 1,198 s of processor time, the
  longest mutant 281 s (4,791 s before, with the six top-level rows). The two equivalent
  mutants are proved by SymbiYosys miters from reset, not by eqy or mcy as the requirements name
  them: eqy's partitions start from arbitrary register values, where these two mutants differ, and
  mcy makes its own mutations of the netlist. The proof of m20 compares the return-address stack's
  top only while the stack is valid; that the branch predictor reads it only then is read from the
  RTL (``dl_core_bpred``, ``pred_target_o``), not proved.
* ``make synth`` fails: five unit tops have negative setup slack against their budgets
  (``dl_spm`` -193.4 ps, the grant loop; ``dl_recovery`` -120.3 ps, ``dl_debug`` -39.0 ps,
  ``dl_hmr`` -36.7 ps and ``dl_data_router`` -29.4 ps: *Unit-level timing budgets* below), and
  so has the cluster (fourth run: -613.2 ps, above, on the tree before the latest unit changes);
  hold at the fast corner and the reset recovery and removal checks belong to ``make pnr``,
  which has run on two units only (above).
* ``make formal`` (*Formal proofs*) passes its 42 tasks and runs in CI. The urgent-wait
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
  grant): no access, but the RAM inputs toggle with port 0's requests.
* Scratchpad urgent-grant limit: ``urgent_limit_i`` acts one cycle after it is written: each
  bank's level-2-due flag is a register set from the run counter's next value and the old
  limit (*Interconnect*, Per-bank arbiter, step 3), so the limit no longer reaches ``gnt_o``
  (OpenSTA on the netlist of ``make synth-dl_spm``: no path from it to an output, before one at
  -119.5 ps). The scratchpad's reference models (the unit bench's and the C++ model) follow the
  same rule. The registered scratchpad tests change the limit three times a run, too rarely to
  tell the two rules apart: a copy of ``spm_random`` that changes it every 20 cycles failed on
  the RTL with the combinational flag and passed on the registered one (run on a scratch copy,
  not registered as a test).
* DMA and fabric-master registers: ``dl_dma_regs`` and ``dl_fabric_mst_regs`` decoded their
  registers by the whole byte offset, so a core's halfword or byte write to bytes 1 to 3 of a
  register answered err where their documents say writes honour the byte enables; both now
  decode the word offset, as cluster control does. ``top_periph_write`` makes such writes to
  the fabric page (it failed before and passes); no test makes them to the DMA page's staging
  or channel registers.
* Synthesis of the grant loop: the mapper (abc) sees no port budget and maps every path against
  the longest one of the unit, so on the scratchpad and the data router it recovers area on
  the request-to-grant path and builds wide ORs as chains of four- and five-input OR cells.
  The arbiter (``dl_spm_arb``), the OR of the port grants (``dl_spm_port_gnt``) and the data
  router's scratchpad request gate (``dl_spm_range_gate``) are therefore kept as modules of
  their own in synthesis (``keep_hierarchy``), the last two written in groups of three inputs;
  the figures depend on that. The data router's request valid misses its share by 29.4 ps
  before placement (*Unit-level timing budgets*); ``dl_spm`` still misses by 151.3 ps (its best figure, ``make synth-dl_spm``; the
  RTL before the registered level-2-due flag): on its worst path the bank decode of the
  address with its buffers takes about 190 ps ahead of the arbiters, the OR over the banks
  about 150 ps. Two further attempts did not shorten it (*Interconnect*, Timing): with the
  registered flag, a bank select predecoded in two halves on kept nets and the cancel off the
  write-row registers, -222.8 ps (the decode as deep as before, the arbiter mapped about 70 ps
  slower); with, in addition, the arbiter's state read from the class decode and the bank's access
  valid from its requests, -193.4 ps (``make synth-dl_spm``; the RTL as it stands). What remains is the mapper: abc maps each kept module against the
  clock period with no arrival or required times, so it sizes and buffers the request-to-grant
  path for area (five buffers on the worst path of the first run). A mapping with the port
  budgets (a delay target per kept module) or a bank select decoded in the requesters' request
  registers (a new field of the request, a port change of every requester) are the next
  steps.
* Cluster timing classes of the third run outside the grant loop, worked on unit by unit and
  not yet timed at the cluster (OpenSTA on the unit netlists before and after, inputs at the
  30 % budget): the pair's data cancel into the banks' write registers (-54.2 ps): the write
  rows off the cancel and the cancel through one AND-OR, 119 ps shorter in ``dl_spm``; a core's
  fetch request into the L0's refill registers (-50.5 ps): the request valid's worst path into
  a register 119 ps shorter, the tag flops and the request tags' lines (the kill 84 ps shorter)
  no longer behind the request; the R crossing into the L0's refill state (-40.2 ps): 34 ps
  shorter into the request-tag state, but the response's path into the line-buffer state
  through the lookup's answer 100 ps longer in that netlist, so this class may still miss;
  the align stage (-79.3 ps): the offer's path into the space flag and read position 223 and
  273 ps shorter (*Interconnect*, Timing; *Instruction cache*, Late inputs in the cluster;
  *Core front end*, AL). The core's data cancel output (``dl_core_lsu``) was not changed: the
  class starts at a core's debug-mode register and reaches the cancel through the redundancy
  unit's full check.
* Slave port: the register path takes about five core cycles per word.
* Work queues (design review): urgent (class 0) queues have strict priority, so a backlogged
  urgent queue holds back every other class for as long as it stays non-empty (as specified;
  there is no urgent-grant limit as in the scratchpad). With several answers buffered in one
  cycle (withdraws of several cores, empty try-pops, a descriptor) they leave one per cycle, so
  the last withdraw answer can exceed the protocol's two-cycle bound by up to ``NumRegSrcs - 1``
  cycles. The pop and push counters wrap at 2**32.
* The Spike platform of the core tests fixes the scratchpad at 128 KiB, also at board-mgmt.
* Instruction cache: an L1 refill starts at the missed beat as two INCR bursts on one ID (the
  critical beat to the end of the line, then beat 0 up to it), not as one WRAP burst: the
  fabric master takes INCR bursts only (*Fabric master*), so a refill that misses past beat 0
  issues a second AR (one more address on the master port and one more fabric credit per such
  refill). A lookup of a line whose refill has started waits for the whole line (it joins the
  MSHR only before the first beat), and a line becomes valid one cycle later than before
  (three cycles after its last R beat) (*Instruction cache*, Limitations). The top-level
  figures with it (CI run of this tree): ``make perf_top_matmul`` 1.115 IPC, stalls 2.78 %
  (1.107 and 3.51 % before); ``make perf_top_mode_switch`` 276/165 and dual 246/155 (271/182
  and 245/159 before); board-mgmt 367/188 (343/198); the board-mgmt barrier corner case
  454/234 (391/215: worse; a board-mgmt figure, *Targets missed or not yet measured*); ``top_rec_defer_exit_bm``'s way back 200 cycles,
  at the target (201 before, listed as failing until this change).
* DMA: a scratchpad-to-scratchpad copy runs at half a beat per cycle, not one: the DMA word
  ports carry one beat of reads or writes per cycle for all channels together, and a copied
  beat needs both (*DMA*, Descriptor sequencing and overlap); one beat per cycle would take
  twice the word ports. Descriptors overlap only for fabric-to-scratchpad copies; a stream of
  64 descriptors of 256 bytes (``make perf_dma_stream``) moves 1.96 words per core cycle at
  flow-offload fabric to scratchpad (0.52 before the overlap), 1.65 scratchpad to scratchpad,
  0.46 scratchpad to fabric, bounded by the four-entry descriptor FIFO (four descriptors,
  64 beats, ahead against a round trip of about 110 cycles); at board-mgmt 0.57 (two bursts in
  flight).
* Mode switch at board-mgmt (probe of ``top_sl_barrier_dma_bm``: prints from a module bound into
  the bench, not committed): the way back is bound by the helpers' boot and reload code, which misses in
  the L1 two or three times in series, on two MSHRs shared with the main slot's demands and
  next-line prefetches; a next-line prefetch of a line the code jumps over holds an MSHR for a
  whole refill (about 15 cycles), so the figure moves with the memory latencies: 189 to 222
  cycles over seeds 186 to 191 of the bench against the flow-offload target of 200 (the registered seed
  194). On the way in, the refills share the 64-bit master port's R channel with the DMA's
  8-beat read bursts: an L1 refill took 22 cycles from AR to its last beat during the entry
  against 15 after the DMA had ended (means over 27 and 20 refills); the entry figure has 25
  to 69 cycles of margin over those seeds. Before the L1's allocation order, a helper's demand
  of the trap entry waited 78 cycles in the park buffer while younger prefetches (its own, the
  other helper's, the main slot's) took the MSHRs; on the way back the two helpers' first
  demands waited 24 and 33 cycles the same way. Tried and
  not kept: a prefetch that may not take the last free MSHR (entry 571, back 307 cycles:
  the reload code depends on its prefetches), and prefetch requests left in the L0s while
  every MSHR is busy (back 205 to 234 over seeds 185 to 190, no better than the order alone).
* L1 allocation order, effect on other figures (one run each, against the tree before it run on
  the same machine on 2026-12-19): ``make perf_top_matmul`` IPC 1.107 against 1.121 (the
  target 1.1 met; bank-conflict stalls 3.51 % against 2.30 %, within the 8 % target; the cores'
  relative phase after their cold misses is the likely cause, not probed);
  ``make perf_top_mode_switch`` triple 235 / 167 against 249 / 170, dual 232 / 170 against
  237 / 149; ``top_sl_barrier_dma`` 243 / 176 against 250 / 181; at board-mgmt
  ``top_sl_mode_switch_triple_bm`` 301 / 194 against 306 / 191 and ``top_matmul_bm`` IPC 1.108
  against 1.107. Single seeds: the figures move by up to about 15 cycles with the memory
  latencies (above).
* Software: ``sw/boot.S`` and ``sw/split_lock.S`` run on the RTL in the split-lock tests
  (``top_sl_*``), ``sw/resync.S`` with ``boot.S``'s reload in ``top_rec_software*``; test ``sw_build`` compiles and links them. The
  helper's saved frame
  leaves out the counters, their event selectors and, unless built with ``DL_SPLIT_SAVE_PMP``,
  the PMP registers: a helper whose PMP configuration differs from its main core's comes back
  with the main core's. ``boot.S`` writes no register before its first access, so a group formed
  before startup that boots from it without reset code that writes every register (as the test
  start code and ``top_rec_sw.S`` do) mismatches at its first load whose rs2 field names a
  register not yet written (a load's data request carries that register as store data, which
  the voters and checkers compare) and is recovered by rollback (seen in a run of
  ``top_rec_software_bm`` before the test program wrote them); a ``boot.S`` that wrote them
  (with a first form of the re-synchronization's dispatch) moved ``split_lock.S``'s routines and
  took ``top_sl_mode_switch_triple_bm``'s way back to 233 cycles (target 200). The software
  re-synchronization leaves its two frames (80 and 288 bytes) in the
  dead stack below the interrupted stack pointer, words that a fault-free run leaves unwritten;
  the top-level test compares the memory image without them. Not run on the RTL: the
  re-synchronization of a triple whose outvoted member is the main core (the test upsets
  helpers), with a PMP configuration or counting event counters, and of a group that keeps
  ``mstatus.MIE`` = 0 (its majority runs on with one member held until it takes the
  interrupt). The driver's core-view routines run on the RTL's register targets in
  ``top_driver`` (every core, the driver compiled into its program); its slave-port view
  (``dl_wq_push``, the host's mode and boot routines) has run only against the register model
  of ``dv/sw/driver_check.c``, and the split-lock entry through ``dl_cluster_form_pair`` from
  a core is run by the split-lock tests through ``split_lock.S``, not through the driver;
  ``dl_wq_pop`` re-issues a withdrawn pop at once, so
  it spins while an enabled interrupt stays pending with ``mstatus.MIE`` = 0 (*Event unit*,
  withdraw, below).
* The core's data request register is checked against the request of the present EX/MEM
  state by an assertion that a verification-only flag (``shadow_upset``, set by the top-level
  bench's pipeline upsets) turns off, since an upset of one copy breaks the equality without
  being a design error.
* Top-level measurement: the matmul's counter-reading routine and the fence.i handshake routine
  are left out of the Spike comparison; the board-mgmt matmul is 6x6x6 (its own scratchpad
  region holds 512 bytes).
* Top-level tests: ``top_periph`` covers reads of peripheral registers and register holes from
  the cores; ``top_periph_write`` their writes and the per-core alias page, applied to the cluster model from the cores' commit traces, so a write that
  the RTL takes but does not commit as a store (none is expected) would not reach the model;
  core reads of cluster control and the redundancy, recovery and fabric pages are checked by
  the programs against values typed from the documents, not by the model;
  ``top_shared_miss`` infers which slots a refill serves from a 64-cycle window over the L1's
  ports (reached by hierarchical references), and its fetches that hit a line under refill are
  few (4 at flow-offload) and counted, not checked. The upset tests force one whole output
  bundle for a cycle and one register-file bit. The boundary model's case of a triple with two
  differing members fires in ``top_upset_two*`` (two members upset differently in one cycle:
  MULTI, MEMBERS, the triple held, then rolled back, or held after an uncorrectable word and
  split; ``dv/top/tests_lockstep.mk``) and in ``top_rec_defer*`` (a second member after an
  outvoted one). Sleep and wake of a group at a barrier, in WFI and in a blocking pop, the
  redundancy unit's release input (the members' reservation clears and the group event in the
  cycle after each release, and in no other cycle) and a debug halt and single step of a group
  asleep in WFI run in ``top_ls_sleep*``; the gating of the debug handshakes
  (``dbg_reg_req_ready``, ``dbg_reg_rsp_valid``) in a mismatch or held cycle is still not
  exercised (no abstract command is in flight at an upset). ``top_upset_two`` applies the
  second member's upset to its EX/MEM register, which differs at the slot only when that
  access leaves (in the cycle of the first member's request, as the log's MULTI and MEMBERS
  show); a difference confined to one cycle's bundle of both members at once is not made (the
  bench's bundle force takes one mask for all cores).
* Event unit (design review): withdraw follows the core's ``wake``, which ignores
  ``mstatus.MIE``; a core whose enabled interrupt is pending while ``mstatus.MIE`` is 0 gets the
  retry value from every blocking read at once and cannot arrive at a barrier until it clears
  the source or its ``mie`` bit. A helper's read parked when its group forms is answered with
  the retry value to the helper's idle slot, which no core reads.
* Event-unit and work-queue top-level tests (``top_event*``, ``top_wq*``): the unit part of
  every program is outside the Spike comparison (Spike has no device there), so their timer,
  software and external interrupts, which arrive at times the program does not fix, are
  checked against the unit models, not against Spike; ``top_irq_spike`` compares interrupts
  raised and allowed at fixed instructions with Spike. The unit
  monitor compares the park flags, interrupt outputs, queue events, host interrupts and push
  responses cycle by cycle, the register responses by value and order (a response later than
  the document's latency is not flagged). The host-interrupt check accepts a level the cluster
  model held in the last four cycles (cluster control's status and output registers lag the
  units' sources by two cycles). The barrier-release figure takes the first fetch request seen
  after a sleeper's park falls. Interrupt routing and queue pops while a group forms and splits
  at run time through split-lock run in ``top_sl_irq*`` and ``top_sl_wq*``
  (``dv/top/tests_lockstep.mk``: lines and a queue of the group's logical core and of a helper,
  raised or pushed in the entry and with the group formed, against the unit models); they use
  polled claims only (no core takes the external interrupt as a trap while a group forms).
  Not written: the helper and software-recovery interrupts and group events (their sources
  are tied to 0), the DMA event lines. ``top_wq_try`` and ``top_wq_room`` are variants without blocking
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
  The members' hold flop takes the lock of the next cycle decoded from the split-lock state
  machine's outputs (next mode, state, lock, release; asserted equal to the lock a cycle
  later): a change of the state machine that activates a group out of ENTRY other than by the
  lock, or ends a lock other than by the release or the end of the active mode, must change
  the decode too.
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
* Module size: ``dl_hmr`` is split into its top (572 lines of logic, assertions, comments and
  blank lines not counted; about 700 before), the slot output stage ``dl_hmr_slot_out`` (114)
  and the per-core state ``dl_hmr_core_state`` (188). ``rtl/top/dl_cluster.sv`` holds no logic
  of its own any more (its clock-gate enables and slot control terms are ``dl_slot_clock`` and
  ``dl_slot_ctrl``), but it is still about 1,200 lines of declarations and named connections:
  the per-core block (core, clock gate, L0, data router) stays in it, because the top-level
  test bench reaches into it by hierarchical name (``gen_slot[c].u_core`` and others,
  *Top level*, Hierarchical names).
* The split-lock exit's own cycle is not checked: so that no mode register depends on the
  members' compare of its own cycle, the compare does not count in the cycle in which an exit is
  applied outside a sequence's release (*Redundancy unit*, What acts in the compare's cycle);
  a difference that first shows in that cycle is not detected, as one a cycle later, after the
  split, would not be. No test injects an upset into that cycle.
* The redundancy unit's failing class of the third cluster run (registered selects and group
  state loaded from the members' compare in the same cycle) is addressed in the RTL (the
  split-lock state machine and the fault log take the compare registered; only the cancel, the
  held state, OUTVOTED, the per-core hold flop and the fault outputs act in the compare's
  cycle), but the cluster has not been timed with it. One path from the compare into the
  registered selects remains by design: an exit applied in the release cycle of a sequence,
  whose release the recovery unit decides on that cycle's compare (*Redundancy unit*, What
  acts in the compare's cycle). It is now timed as such (the release budget of the compare
  chain, below) and shortened in ``dl_recovery`` (the release in one kept gate behind the
  compare flags), not removed.
* Unit-level timing budgets: the scratchpad grant loop, the hold path and the compare chain have
  arrival budgets that add up along them, through every unit on them (``syn/constraints.sdc``;
  *Implementation*, Constraints); every other port keeps 30 % of the cycle, which does not add
  up along a path that crosses several units in one cycle. Every port also has a minimum delay
  (inputs 25 ps, outputs -15 ps, relative to a flip-flop's clock pin of the unit, which
  assumes the cluster's balanced clock tree: skew between units is not checked at unit level;
  the 25 ps is the fast corner's clock to output and is also used at the slow corner, where a
  flop takes about 63 ps). Against these budgets (``make SYN_THREADS=2 synth-<unit>``,
  flow-offload, before placement), not fixed in the RTL:

  - ``dl_recovery`` -120.3 ps, 240 failing endpoints: the replay log's share of the grant loop
    (40 ps from ``grp_req_*`` to ``rtr_req_*``, 35 ps from ``rtr_gnt_i`` to ``grp_gnt_o``) is
    missed: the request valid takes 160.3 ps (AND5, AO21, AND2 and a buffer), the request
    fields 108.5 ps, the grant 70 ps, where the rapid recovery document names one select (a
    registered forward enable, the selects as kept gates and the log's entry loads off the
    outputs would shorten it); its hold-path outputs miss their 100 ps (``rec_hold_o`` -71.7,
    ``rec_clear_o`` -55.6, ``rec_member_hold_o`` -31.3 ps: they need copies of their flops for
    the outputs alone, as ``dl_hmr``'s clear has); ``group_release_o`` misses its 1800 ps by
    12.8 ps (3 levels from ``group_nomajority_i``). Board-mgmt: -80.2 ps.
  - ``dl_data_router`` -29.4 ps: the scratchpad range decode on the request valid, 139.4 ps
    against its 110 ps share (159.6 ps in the board-mgmt layout), and the grant OR 40.5 ps
    against 40. Along a main slot's request the measured shares of ``dl_hmr`` (about 148 of
    its 200 ps), ``dl_recovery`` and the router add up to about 396 ps of the 350 between the
    core's 300 and the arbiter's 650.
  - ``dl_debug`` -39.0 ps, 74 failing endpoints: the scratchpad merge's select on slave lane
    0's request, 189 ps against its 150 ps share (the lane valid drives the select of every
    request bit). Board-mgmt: -44.8 ps.
  - ``dl_hmr`` -36.7 ps, one failing endpoint: the pair's full check from a core's data cancel
    (in at 1000 ps) into the slot's data cancel (due by 1700), abc's OR chains over the
    bundle; the same class as at board-mgmt (-28.9 ps). Its request (+52.3 ps), grant
    (+4.6 ps) and hold and clear (+12.3 ps) meet their shares.

  Not timed against the compare chain: ``dl_core`` (its ``data_cancel_o`` and ``wake_o`` due
  by 1000 ps; its last run does not show their arrival) and ``dl_spm`` (``cancel_i`` in at
  2000; the unit fails its grant-loop budget in any case). Not yet budgeted: the slot outputs
  that a pair's check gates into the L0 (fetch valid, kill, flush; the third cluster run's
  class of a core's fetch request into the L0's refill registers, -50.5 ps, starts at a core's
  debug-mode register through this check) and into the debug module (its register-port
  handshakes). The class weights and aging threshold, which come from cluster-control
  registers, are timed as late inputs. The cluster has not been timed with these budgets.
* Exit and abort sweeps (``top_exit_sweep``, ``top_abort_sweep``, flow-offload only: the
  helper that is also a group slot's main core exists there only): FETCH_EN is written 0x15
  (every member of triple 0), not only the main core's bit, since a helper whose own fetch
  enable is 0 does not start after the exit's clear (*Unit interfaces*, Core). The exit sweep
  covers the loop's first three iterations (81 points, about 100 s of processor time);
  ``+ex_span=16`` sweeps the whole loop (422 points, 491 s) and has no make target of its own.
  In the abort sweep a cycle in which the redundancy unit's page served another request while
  the host's write waited counts as covered (one such cycle of 53 in the registered run), and
  the bench tells the host's EN = 0 from the main core's own write by time (the page's request
  carries no requester the bench reads). The documents do not say whether an EN = 0 accepted in
  the lock cycle itself aborts the entry or locks it; the test accepts either.
* Recovery unit, helper flag of the report's own cycle (design review): the recovery unit
  bench keeps every helper flag at 0, so no unit bench reaches either edge of the rule (the
  top-level sweeps above do); the assertion on skipped retires cannot fire in the shipped
  configurations (a slot counts skipped retires only as a triple's main slot, whose main core
  is never a helper). A core that is a helper for exactly one cycle (a group formed and split
  in consecutive cycles before its cores start) would show its set's PC and CSR words valid
  with zero values for one cycle, until the next accepted report.
* Cluster control (design review): CLASS_WEIGHT stores four class bytes at board-mgmt, which
  has two classes, and byte 0 for the urgent class, which is not weighted (the registers
  document gives ``[8c+7:8c]`` without limiting *c*). The cluster-control unit bench instantiates
  the unit with 32 (flow-offload) and 9 (board-mgmt) interrupt sources, not the cluster's five;
  ``top_irq_bits`` checks the five at the top level, with no source active, and takes the new
  level of ``irq_host_o`` from the first core cycle after the write's B response (the top level
  has no visible point where the write is accepted). The event page's assertion that reserved
  event lines are never set checks bit 31 of each buffer only.
* Coverage exclusions (design review): the bins ``cg_rec_trigger.resync_x_restart_(restore|
  replay)`` are excluded as unreachable, but the sampler (``top_coverage.svh``) takes RESYNC
  before a mismatch from the raw RESYNC request, where the recovery model gives the mismatch
  priority, so a RESYNC write in the cycle of a mismatch restart could be sampled as such a
  bin; not tried. A line rule's anchors are its first and last lines, so an edit inside a range
  that leaves both in place is not caught.
* Split-lock barrier test: the pattern of the stack buffers that the DMA writes is computed in
  the bench and again in the program (the slave-port read-back checks the data without the
  cores' loads).
* Run time: ``.ci/run`` runs ``make lint test elab coverage formal mutants``; the tests run
  once, from benches built with coverage, and ``make coverage`` only merges and reports their
  data. Clean runs on the 8-processor machine, each on a clean clone with an empty HOME:

  - eight processors, this tree but its last test-program change (the split-lock threads'
    kept registers in shared macros, whose program images are byte-identical) and documents:
    passed in 1,147 s of wall-clock time and 7,473 s of processor time (user 7,128 s, system
    345 s), within the aim of 9,000 s: ``make test`` 891 s and 6,323 s of processor time (406
    passed, none failed, none listed), ``make lint`` 436 s and 98 s and ``make elab`` 486 s
    and 113 s beside it at the lowest priority, ``make coverage`` 10 s and 10 s, ``make
    formal`` 126 s and 126 s (42 of 42), with ``make mutants`` beside it, 246 s and 800 s (28
    killed, 2 proved);
  - six processors (2 to 7, restricted by ``taskset``, which ``nproc`` follows), an earlier
    tree (401 tests, one listed failure): 1,758 s of wall-clock time and 8,453 s of processor
    time;
  - two processors (0 and 1, ``taskset``), beside other work on the other six, an earlier
    tree, before two test fixes (the held-split log check and m29's test, *Test plan*,
    Mutation testing):
    4,982 s of wall-clock time (within 7,200 s) and 9,075 s of processor time (user 8,721 s,
    system 354 s), 75 s over the aim: ``make test`` 3,998 s and 7,527 s, ``make lint`` 1,944 s
    and 133 s, ``make elab`` 2,147 s and 165 s, ``make coverage`` 13 s and 12 s, ``make
    formal`` 137 s and 136 s, ``make mutants`` 971 s and 1,095 s. It failed on the two tests
    fixed since (``make test`` on top_upset_two_held, so ``make coverage`` too, and ``make
    mutants`` on m29); the same tree on six processors took 9,307 s of processor time.

  Processor time moves by about 10 % between runs with the machine's load. Where it went down
  from 15,310 s: ``make test`` 10,202 s to about 7,000 s (the C++ compiles through ccache in the
  build folder, so that Verilator's run-time library compiles once per flag set; unit benches
  at ``-O0`` as one translation unit; the core and flow-offload slave-port benches at ``-O2``;
  both top-level benches at ``-O1``, whose builds fell from 925 and 651 s to 655 and 470 s with
  their tests no slower; no coverage counters in test-bench code), ``make mutants`` 4,791 s to
  about 1,100 s (no row on a top-level bench, mutants grouped by simulator binary, large
  benches compiled file by file for ccache, a test stopped at its first failed check). ``make
  formal``'s proofs have wall-clock limits of 120 s each (``dv/formal/*.sby``), so ``.ci/run``
  runs ``make formal`` at normal priority after the tests.
* Repeated code: ``dl_fpu_csa_tree`` repeats the constant functions of ``dl_core_mul``'s
  carry-save reduction (rows after a level, number of levels, rows at a level); one common cell
  for the reduction of both multipliers is not made yet.
* Scripts: ``dv/mutants/mutants.py`` (621 lines, 540 before it grouped the mutants by
  simulator binary and split the builds for ccache) and ``syn/sta.tcl`` (391) are
  longer than calling the standard tools needs; ``dv/coverage/cov_report.py`` was cut from 358
  to 317 lines. Not thinned further yet.
* Debug tests (``dv/top/tests_debug.mk``): the model does not compare dmcontrol.haltreq on
  read, haltsum0 and dmstatus' halted, running and unavailable bits while dmactive is 0, or
  dmstatus' hart bits within 64 cycles of a hart's change (the register is read a crossing
  later than the cores are seen). Not exercised: ebreak in U mode (dcsr.ebreaku),
  dcsr.stepie, triggers with action 0, the capture of hartsel by a command. The first PC
  trigger fires a few records ahead (the loop's PCs repeat), the second thousands of records
  later. The debug module's covergroups (*Test plan*, Coverage) miss one bin: haltreq with
  resumereq for a triple.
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
  make, is not produced), lock sequences against the recovery model (the split-lock tests
  run them, but the tracker does not follow them), an abort of a split-lock entry by an
  uncorrectable word found by the lock's check (the abort by EN = 0 in its last cycles runs in
  ``top_abort_sweep``, against the programs' own checks, not the recovery model), double-bit
  upsets of register words. The hold of an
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
