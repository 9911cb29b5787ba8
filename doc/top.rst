Cluster top level (``dl_cluster``) microarchitecture
====================================================

``dl_cluster`` instantiates every unit of the cluster and connects them; it holds no logic of its
own. The few terms between units that belong to no unit are two small modules of the top
(``rtl/top``): ``dl_slot_clock`` (the clock-gate enables of the slots and of the cores) and
``dl_slot_ctrl`` (the replay masks of the slots' interrupts and halt requests, the withdraw of
parked reads, the main slots' sleep for the recovery unit, the L0 invalidates, the responses of a
core that the recovery unit holds alone). This document gives the units and how they connect, the clock and reset
structure, the tie-offs of the units not built yet and the ports they will drive, and the
hierarchical names that test benches use. Ports and parameters of the cluster are those of the
*Integration guide*; the boundaries between the units are those of *Unit interfaces*.

Files: ``rtl/top/dl_cluster.sv``; file list ``rtl/dl_cluster.f`` (every source of the cluster,
for simulation and lint; synthesis drops the memory-macro models). Lint and elaboration wrapper:
``lint/dl_cluster_lint.sv`` with its waivers in ``lint/dl_cluster.vlt``.

.. contents::
   :local:

Structure
---------

::

               clk_core domain                                          | clk_fabric
                                                                        |
   per core c:                       per slot s:                        |
   dl_core c --core_out[c]--+    +--slot_out[s]--> dl_l0 s --> dl_l1 ---+--> AXI master
     ^  (gated clock)       |    |                 dl_data_router s     |
     +------core_in[c]---+  v    |                   |  |  +--> dl_spm  |
                         dl_hmr--+                   |  +--> dl_periph_xbar
     hold, clear <-------+  ^    |                   +--> dl_fabric (word source s)
                            |    +<-slot_in[s]-- L0 and router answers, |
                            |                    clock enable, hart ID, |
                            |                    boot address, fetch    |
                            |                    enable                 |
                 page PageHmr of dl_periph_xbar                         |
   dl_cluster_ctrl, dl_fabric (slave half, regulators), dl_spm counters |<-- AXI slave, APB

Units
~~~~~

==============================  ========  ==========================================================
instance                        count     connections
==============================  ========  ==========================================================
``gen_slot[c].u_core``          per core  ``dl_core``; every port except the clock, the reset, the
                                          restore port and the trace goes through ``dl_hmr``:
                                          outputs into ``core_out[c]``, slot-side inputs from
                                          ``core_in[c]``, ``hold_i`` / ``clear_i`` from
                                          ``core_hold[c]`` / ``core_clear[c]``
``gen_slot[c].u_clock_gate``    per core  ``dl_clock_gate`` of the core, enable
                                          ``core_gate_en[c]`` of ``u_slot_clock``
``u_slot_clock``                one       ``dl_slot_clock``: ``slot_clock_en`` into ``slot_in``,
                                          ``core_gate_en`` into the core clock gates
``u_slot_ctrl``                 one       ``dl_slot_ctrl``: ``rec_slot_irq`` and the halt requests
                                          into ``slot_in``, ``reg_withdraw``, ``rec_slot_sleep``,
                                          ``l0_inval`` and ``l0_helper_inval``, the cores'
                                          response valids
``u_hmr``                       one       ``dl_hmr``: ``core_out`` / ``core_in`` on the core side,
                                          ``slot_out`` / ``slot_in`` on the slot side, register
                                          target on page ``PageHmr``, fault outputs, host interrupt,
                                          reservation clears, helper flags
``gen_slot[s].u_l0``            per slot  ``dl_l0``: fetch port from ``slot_out[s]``, answers into
                                          ``slot_in[s]``; its L1 port on ``dl_l1`` port ``s``
``gen_slot[s].u_data_router``   per slot  ``dl_data_router``: data port from ``slot_out[s]``,
                                          answers into ``slot_in[s]``; scratchpad port ``s``,
                                          register-bus requester ``s``, fabric word source ``s``
``u_l1``                        one       ``dl_l1``: every slot's L0, ``flush_i`` from every slot's
                                          ``icache_flush``, the refill burst source of ``dl_fabric``
``u_spm``                       one       ``dl_spm``: ports ``0 .. N-1`` core slots, then the DMA
                                          word ports (``u_dma``), then slave lanes 0 and 1;
                                          ``resv_clear_i`` from ``dl_hmr``; counter page ``PageSpm``
``u_periph_xbar``               one       ``dl_periph_xbar``: requesters ``0 .. N-1`` core slots,
                                          ``N`` slave-port register path, ``N + 1`` reserved (idle),
                                          ``N + 2`` debug module (idle); targets by page
``u_cluster_ctrl``              one       ``dl_cluster_ctrl`` on page ``PageClusterCtrl``: fetch
                                          enables and boot addresses into ``slot_in``, per-slot QoS
                                          class into the data routers, arbiter settings into
                                          ``dl_spm``, fabric upper address bits, L1 invalidate, host
                                          interrupt
``u_fabric``                    one       ``dl_fabric``: AXI master and slave halves with their
                                          clock crossings, regulator page ``PageFabric``; the slave
                                          half's push page (``WqPushPresent``) drives ``wq_push*``
``u_wq``                        one       ``dl_wq`` on page ``PageWq`` and the alias sub-window:
                                          pushes from ``dl_fabric`` (``wq_push*``), ``park_o`` into
                                          ``wq_park``, ``withdraw_i`` from ``reg_withdraw``,
                                          ``event_o`` into ``wq_event`` (unused until the event
                                          unit exists), ``irq_host_o`` to host-interrupt source
                                          ``HostIrqWq``
``u_dma``                       one       ``dl_dma`` on page ``PageDma``: its channels are the DMA
                                          burst sources of ``dl_fabric``, its word ports the DMA
                                          ports of ``dl_spm``; ``dma_event`` (event lines, unused
                                          until the event unit exists), ``dma_irq_host``
==============================  ========  ==========================================================

``N`` is ``Cfg.NumCores``. Register pages with a target (``PagePresent``): 0x0 cluster control,
0x1 redundancy unit, 0x5 work queues, 0x6 DMA, 0x7 fabric regulators, 0x8 scratchpad counters.
Every other page answers err (an access fault to a core, DECERR to the slave port).

Core slots and the redundancy unit
----------------------------------

Core *c* and slot *s* are two ends of ``dl_hmr`` (*Redundancy unit*). A core's outputs form the
bundle ``core_out[c]`` (``dl_hmr_pkg::core_out_t``), its slot-side inputs the bundle
``core_in[c]`` (``dl_hmr_pkg::core_in_t``). Slot *s* receives ``slot_out[s]`` and drives
``slot_in[s]``. In independent mode ``core_in[c] = slot_in[c]`` and ``slot_out[c] =
core_out[c]``, so the cluster behaves as before the unit was inserted. In a group every member
receives its main slot's ``slot_in`` bit for bit, and the main slot carries the group's voted
(triple) or checked (pair) stream; a helper's slot receives an all-zero bundle.

Slot *s* drives, besides the answers of its L0 and data router:

================================  ==========================================================
``slot_in[s]`` field              source
================================  ==========================================================
``clock_en``                      ``slot_clock_en[s]`` = ``(!slot_out[s].sleep &&
                                  !reg_park[s]) || slot_out[s].wake ||
                                  fetch_busy[s] || reset_clock_run_q`` (``dl_slot_clock``)
                                  (a flop set by the core reset, cleared one edge after its
                                  release); ``fetch_busy[s]``
                                  is the slot's fetch request or kill, or a fetch that the L0
                                  accepted and has not answered (``fetch_pending_q``):
                                  a core that sleeps or parks with its front end still
                                  fetching keeps its clock until the fetch buffer is full
``hart_id``                       ``s``
``boot_addr``                     BOOT_ADDR[s] of cluster control
``fetch_enable``                  FETCH_EN bit ``s`` of cluster control
``irq``                           ``event_irq[s]`` (``dl_event`` ``irq_o[s]``, flops; its helper
                                  and software-recovery bits come from ``dl_hmr`` and
                                  ``dl_recovery``), all 0 while the slot's replay log replays
                                  (``rec_slot_irq``)
debug requests and register port  0: ``debug_halt_req``, ``debug_resume_req``,
                                  ``dbg_reg_req_valid``, ``dbg_reg_req`` (debug module not
                                  built)
================================  ==========================================================

Because the clock enable travels in the bundle, the gated clock of every member of a group
follows the main slot's enable, computed from the group's voted or checked ``sleep`` and
``wake``: the members sleep and wake in the same cycle. The hart ID, boot address and fetch
enable of a member are the main slot's, so a group boots as one logical core.

Group transitions at the top level:

* ``resv_clear`` (``dl_hmr`` ``resv_clear_o``, one bit per core, a one-cycle pulse in the first
  cycle of a new mode of the core's group, or in the cycle after ``group_release_i`` of its
  group) drives ``dl_spm`` ``resv_clear_i``: the LR/SC reservations of every member are cleared
  by every mode change, the clearing split of a held group included, and by every release.
* ``core_hold[c]`` and ``core_clear[c]`` (``dl_hmr``, registered) drive ``hold_i`` and ``clear_i``
  of core *c* directly; the recovery unit's hold of an outvoted member alone
  (``rec_member_hold``) enters ``dl_hmr``'s hold gate (``rec_member_hold_i``), so no gate sits
  between ``dl_hmr`` and the core (timing budgets: *Implementation*), and that member's fetch and
  data response valids are masked in ``dl_slot_ctrl``. The debug module's ``core_held_i`` takes
  the same ``core_hold``; the member hold only ever holds a helper, which the debug module does
  not count as a running hart either way. A held group is left only through ``group_release_i`` (the recovery unit's
  release, *Rapid recovery unit*) or through its split, which clears every member for one cycle
  (*Redundancy unit*, Leaving the held state).
* ``core_helper`` (``dl_hmr`` ``core_helper_o``) is registered in ``dl_slot_ctrl``;
  ``l0_helper_inval[c]`` (the flop's value and not ``core_helper[c]``) is high in the first cycle core
  *c* is independent again and invalidates slot *c*'s L0 (ORed with cluster control's L1
  invalidate into ``l0_inval``, the L0's ``inval_i``). A fetch accepted in that cycle is looked up after the
  invalidate and misses. The helper's L0 missed every fence.i of the group (only the main
  slot's flush leaves), so it must not serve its old lines. Only that L0 is invalidated: the
  L1 was flushed by the group's fence.i, and a request of that L0 still in flight in the L1 is
  parked there until its line is filled (*Instruction cache*, L1 lookup), so the invalidate of
  one L0 alone is safe.
* While grouped, a helper's L0 and data router receive the all-zero bundle: no fetch, kill,
  flush or data request (asserted at the end of ``dl_cluster``). Answers that an L0 gives to a
  fetch accepted before the group formed reach ``slot_in`` of the helper's slot, which no core
  reads while the group exists.

Rapid recovery unit
-------------------

``u_recovery`` (``dl_recovery``, *Rapid recovery unit*, Integration in the cluster) reads the
main slots' ``slot_out[g].backup``, ``sleep`` and ``wake`` and ``dl_hmr``'s group state, drives
every core's ``restore_valid_i`` / ``restore_i`` and ``dl_hmr``'s recovery inputs, and takes
``dl_hmr``'s lock requests, SP-register writes and no-majority flags. The data port of main slot
``g`` (``g < NumCores/2``) passes its replay log: ``slot_out[g].data_req*`` and ``data_cancel``
enter it, ``slot_in[g].data_gnt`` and ``data_rsp*`` come from it, and the slot's
``dl_data_router`` sits behind it (``gen_slot[g].rtr_*``); the other slots' routers connect to
``slot_out`` and ``slot_in`` directly. ``rec_withdraw`` is the recovery unit's term of
``reg_withdraw`` (below); its page is ``PageRecovery``.

Fault outputs and host interrupt
--------------------------------

``fault_valid_o`` and ``fault_code_o`` are the outputs of ``dl_hmr``'s fault log, flops in the
clk_core domain (``dl_hmr_fault_log``), set in the cycle after the fault event. The recovery
unit's codes (``FaultBackupCorr`` .. ``FaultRecoveryAgain``) reach the same group-slot outputs
through ``dl_hmr``'s recovery event sources.

``irq_host_o`` is cluster control's registered output: the OR of IRQ_STATUS AND IRQ_ENABLE
(*Registers*, cluster control). Cluster control's host-interrupt source inputs are used for the
other units' interrupts instead of a separate OR at the top:

======  ==================================================================================
source  unit
======  ==================================================================================
0       ``dl_hmr`` ``irq_host_o`` (a fault output set and its enable, or the fault log not
        empty and its enable; the unit's IRQ_ENABLE)
1       ``dl_recovery`` ``irq_host_o`` (STATUS bits DONE / UNCORR and its IRQ_ENABLE)
2       ``dl_wq`` ``irq_host_o`` (``HostIrqWq``: a sticky overflow, or a watermark flag
        and its enable)
3       ``dl_dma`` ``irq_host_o`` (``HostIrqDma``: a channel's completion entries or its
        error flag, where the channel enables them)
4       ``dl_event`` ``irq_host_o`` (the host event buffer AND its mask is not zero)
======  ==================================================================================

These are the only sources: ``dl_cluster`` sets cluster control's ``NumIrqSources`` to
``HostIrqEvent + 1``, so IRQ_STATUS and IRQ_ENABLE hold bits 4:0 only and their other bits read 0.

A fault therefore raises ``irq_host_o`` when both enables are set: IRQ_ENABLE bit 0 or 1 of the
redundancy unit and IRQ_ENABLE bit 0 of cluster control. Latency from the fault event (cycle
*t*): ``fault_valid_o`` at *t + 1*, ``dl_hmr``'s interrupt at *t + 2*, IRQ_STATUS bit 0 at *t + 3*,
``irq_host_o`` at *t + 4*. IRQ_STATUS is sticky: software clears the cause in the redundancy unit
(FAULT_OUT, FAULT_POP) and then IRQ_STATUS bit 0; while ``dl_hmr``'s interrupt is still high the
bit is set again.

Clocks and resets
-----------------

* ``clk_core_i`` clocks every unit in the clk_core domain, ``dl_hmr`` included (ungated), and
  the core side of the AXI and APB crossings; ``clk_fabric_i`` the AXI and APB front-ends in
  ``dl_fabric`` and the APB tie-off.
* ``u_rst_sync_core`` and ``u_rst_sync_fabric`` (``dl_rst_sync``) give ``rst_core_n`` and
  ``rst_fabric_n``: asynchronous assert, deassert synchronous to their clock. ``test_mode_i``
  bypasses both.
* Each core has its own clock gate (``dl_clock_gate``, latch-based) on ``clk_core_i``, enabled by
  ``core_in[c].clock_en || core_hold[c] || core_clear[c]`` (``dl_slot_clock``); ``test_mode_i``
  forces it on. The slot-side enable (``dl_slot_clock``, from its fetch-pending and reset
  flops; the names below are its signals) is ``slot_clock_en[s] = (!slot_out[s].sleep &&
  !reg_park[s]) || slot_out[s].wake || fetch_busy[s] || reset_clock_run_q``: ``reg_park`` is
  the OR of the
  blocking register targets' park flags (``dl_wq``'s and ``dl_event``'s), so a core
  whose blocking pop is parked sleeps gated until the pop is answered or withdrawn
  (``reg_withdraw[s] = rec_withdraw[s] | slot_out[s].wake``, the recovery unit's term high while
  it drains the slot's group); *Unit interfaces*, *Blocking reads, park and withdraw*. The
  enable is open while the reset is asserted and one cycle after it, so that a gate that powered
  up closed still gives the core its reset edges (from a flop on the ungated clock, not from the
  reset net, which as a data input of the gates would put its whole buffer tree in front of
  their enable check), and while the core is held or cleared, so that a core that slept
  when its group was held still takes its clear. All three terms are identical across the members
  of a group. The gate's latch is transparent while ``clk_core_i`` is low and closes at the
  rising edge, so the enable must be settled, with the latch's setup time, before the rising
  edge whose high phase it passes: ``wake`` is combinational from the core's inputs and stable
  state and crosses ``dl_hmr``'s voter or the pair's main-core path and the fan-out select, a
  few gates; hold and clear come from flops.
* ``irq_i`` enters through ``dl_sync`` two-flop synchronizers (``gen_irq_sync``); the
  synchronized lines ``irq_sync`` feed the event unit's interrupt controller.
* Every other unit takes ``clk_core_i`` and ``rst_core_n``.

Units not built yet: tie-offs and the ports they will drive
-----------------------------------------------------------

=================  =================================================  ============================
unit               tied off today                                     will drive
=================  =================================================  ============================
``dl_debug``       ``slot_in[s].debug_halt_req``,                     those fields, the
                   ``debug_resume_req``, ``dbg_reg_req_valid``,       register requester
                   ``dbg_reg_req`` = 0; ``slot_out[s].debug_halted``  ``N + 2``, the debug word
                   and the debug register handshakes unused;          source of ``dl_fabric``,
                   register requester ``N + 2`` and the debug word    the APB port
                   source of ``dl_fabric`` idle; every APB access
                   answered at once with PSLVERR
=================  =================================================  ============================

Hierarchical names for test benches
-----------------------------------

The names below are kept stable; upset tests force the bundles and the register file through
them. ``c`` is a core index, ``s`` a slot index, ``g`` a group slot (``0 .. N/2 - 1``), all from
the top-level test bench ``tb_top`` whose cluster instance is ``u_dut``.

``tb_top.u_dut.core_out[c]``
  ``dl_hmr_pkg::core_out_t``: every output of core *c* except the trace, between ``dl_core`` and
  ``dl_hmr``; fields as in *Redundancy unit*, Ports, for example ``core_out[c].data_req.wdata``.
``tb_top.u_dut.core_in[c]``
  ``dl_hmr_pkg::core_in_t``: what core *c* receives from ``dl_hmr`` (after the fan-out).
``tb_top.u_dut.slot_out[s]``
  ``dl_hmr_pkg::core_out_t`` that slot *s* receives: its own core's bundle, the group's voted or
  checked bundle, or all zero (helper).
``tb_top.u_dut.slot_in[s]``
  ``dl_hmr_pkg::core_in_t`` that slot *s* drives.
``tb_top.u_dut.core_hold[c]``, ``tb_top.u_dut.core_clear[c]``
  ``hold_i`` and ``clear_i`` of core *c*.
``tb_top.u_dut.gen_slot[c].u_core``
  The ``dl_core`` instance of core *c*.
``tb_top.u_dut.gen_slot[c].u_core.u_regfile.regs_q[r]``
  Register ``r`` (1 .. 31) of core *c*: ``logic [31:1][31:0]``, flops without reset.
``tb_top.u_dut.gen_slot[c].clk_gated``
  Core *c*'s gated clock.
``tb_top.u_dut.gen_slot[c].trace``
  Core *c*'s commit trace (``dl_trace_t [1:0]``).
``tb_top.u_dut.gen_slot[c].sleep``, ``tb_top.u_dut.gen_slot[c].wake``
  Core *c*'s own ``sleep_o`` and ``wake_o``.
``tb_top.u_dut.gen_slot[c].u_clock_gate``
  Core *c*'s clock gate.
``tb_top.u_dut.gen_slot[s].u_l0``, ``tb_top.u_dut.gen_slot[s].u_data_router``
  Slot *s*'s L0 and data router.
``tb_top.u_dut.u_hmr``
  The ``dl_hmr`` instance.
``tb_top.u_dut.group_mode[g]``
  ``dl_hmr_pkg::hmr_mode_e`` of group slot *g*.
``tb_top.u_dut.core_helper[c]``
  Core *c* is a helper in a group.
``tb_top.u_dut.group_mismatch[g]``, ``tb_top.u_dut.core_mismatch[c]``
  The outputs of group slot *g* differ this cycle; core *c* differs this cycle (combinational).
``tb_top.u_dut.resv_clear[c]``
  Reservation clear of logical core *c* (``dl_spm`` ``resv_clear_i``).
``tb_top.u_dut.l0_helper_inval[s]``
  Invalidate of slot *s*'s L0 when its core stops being a helper.
``tb_top.u_dut.spm_req_valid[p]`` and the other scratchpad port arrays
  Scratchpad port *p* (``p < N``: core slot *p*): ``spm_req``, ``spm_gnt``, ``spm_cancel``,
  ``spm_rsp_valid``, ``spm_rsp`` beside ``spm_req_valid``, indexed alike.
``tb_top.u_dut.reg_src_req_valid[s]``, ``tb_top.u_dut.fab_req_valid[s]``
  Register-bus requester *s* and fabric word source *s* (slot *s*'s data router).
``tb_top.u_dut.fetch_req_valid[s]`` and the other fetch-port arrays
  Slot *s*'s fetch port at its L0 (the slot side of ``dl_hmr``): ``fetch_req``,
  ``fetch_req_ready``, ``fetch_kill``, ``fetch_rsp_valid``, ``fetch_rsp``, ``icache_flush``
  beside ``fetch_req_valid``, indexed alike.
``tb_top.u_dut.rst_core_n``
  Synchronized reset of the clk_core domain.

The group status as software sees it is GROUP_STATUS and PAIR_MODE / TRIPLE_MODE on page 0x1
(*Redundancy unit*, Registers).

Assertions
----------

At the end of ``dl_cluster`` (Verilator, ``--assert``): the idle register requesters and the idle debug word source never get a response; an
APB access phase completes at once; every core's ``sleep``, ``wake`` and clock enable are known
out of reset; a helper's slot is idle (no fetch, kill or flush into its L0, no scratchpad
request from its data router). The units assert their own handshakes.

Timing
------

The top adds, on the clk_core paths between units: the clock-enable term of each core (an OR
of three slot terms, then of the registered hold and clear, into the clock gate's latch) and the
OR of the two invalidate sources into each L0's ``inval_i``. The paths through ``dl_hmr`` are
discussed in *Redundancy unit*, Timing budget. Nothing here has been synthesized.

What was run
------------

* ``make lint-dl_cluster_lint.0 lint-dl_cluster_lint.1 lint-dl_hmr_lint.0 lint-dl_hmr_lint.1``
  (Verilator ``-Wall``, slang) and ``make elab-dl_cluster_lint.0 elab-dl_cluster_lint.1``
  (Yosys: no latch other than the six and three clock-gate latches, no combinational loop, no
  undriven or multiply driven net): pass.
* ``make test_top_smoke test_top_smoke_bm test_top_host test_top_reset``: pass. In independent
  mode the integration is cycle-identical to the cluster without the unit: in ``top_smoke`` every
  core exits at the same cycle, with the same fabric and host traffic counts, as before.
* Outside the repository, with the top-level environment: at both presets every pair and every
  triple formed through the host before FETCH_EN (helpers' BOOT_ADDR set to the main core's, as
  *Redundancy unit* requires) ran the top-level program to its end, each member's commits equal
  to Spike's trace of the main core's program, with no mismatch, no fault output, no fault-log
  entry and no host interrupt while both interrupt enables were set. A one-cycle force of a
  helper's ``core_out[c].backup.next_pc`` gave ``FaultDualMismatch`` on ``fault_code_o``, held
  the pair, and left the core's own output unchanged after the release. Splitting the groups
  afterwards pulsed ``l0_helper_inval`` of exactly the helpers and ``resv_clear`` of every
  member in the first independent cycle, with no assertion failing.
* With the redundancy unit's held-state, started-state, clear and two-member changes and the
  clock-gate enable above: ``test_top_smoke``, ``test_top_group_pairs``,
  ``test_top_group_triples``, ``test_top_upset_pair``, ``test_top_hmr_modes``, ``test_top_regs``
  and the board-mgmt variants of the grouping and upset tests pass; ``test_top_upset_triple``
  fails (*Redundancy unit*, What was run).
* Not run: synthesis, timing.

Forcing a bundle in Verilator
-----------------------------

Verilator (5.052) does not split a forced variable, and each bundle holds both core outputs and
fields that return combinationally through the slot (grant, L0 answers, clock enable). A build
that forces ``core_out`` or ``core_in`` therefore reports UNOPTFLAT (circular logic at the
granularity of the variable; there is no bit-level loop, which Yosys elaboration checks), and
the warning is fatal under the test flags. Such a build needs ``-Wno-UNOPTFLAT``; the results
are unaffected (the force above was run that way).
