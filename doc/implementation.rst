Implementation: synthesis and timing
====================================

This document says what is synthesized and timed, how, under which constraints, and what came
out. The requirements ask that the main configuration (flow-offload) be synthesized and timed
(``make synth``), that the smallest configuration (board-mgmt) pass the stock OpenROAD flow to a
routed layout (``make pnr``), that failing paths be fixed in the RTL and not by relaxing the
clock, and that every timing exception have a reason.

Files: ``syn/synth.mk`` (the make targets, included by the top ``Makefile``), ``syn/config.mk``
(the OpenROAD flow configuration, one file for every unit and both presets),
``syn/constraints.sdc`` (one SDC for every unit top and the cluster), ``syn/sta.tcl`` (the
OpenSTA run and its report). ``syn/elab.tcl`` belongs to ``make elab`` and is not part of this
flow. Every run builds in ``$(BUILD)/syn/<unit>/`` (``$(BUILD)/pnr/<unit>/`` for layout;
``BUILD`` is ``build`` unless given).

.. contents::
   :local:

What is synthesized
-------------------

``make synth`` synthesizes the unit tops of the main configuration, each alone, and
``make synth-dl_cluster`` the cluster top ``dl_cluster`` (lint wrapper
``lint/dl_cluster_lint.sv``) as one design (*The cluster as one design*, below). The units:

=====================  =========================================================================
unit top               contents
=====================  =========================================================================
``dl_core``            the whole core: front end, issue, execute with ALUs, multiplier and
                       divider, load/store unit, writeback, register file, CSRs, PMP, debug,
                       triggers, backup and restore ports
``dl_spm``             scratchpad: request crossbar, per-bank two-level arbiter, 16 bank
                       controllers with their 2048x32 banks (one ``fakeram7_2048x39`` each),
                       counters
``dl_l1``              shared L1 instruction cache with its refill MSHRs
``dl_fabric_mst``      master side of the fabric bridge with its five clock-crossing FIFOs
``dl_core_frontend``   fetch with BTB, gshare BHT and return stack, fetch buffer, align stage
                       (part of ``dl_core``, timed alone for its own budget)
``dl_hmr``             redundancy unit: mode registers, input fan-out, voters, checkers, fault
                       log
``dl_fabric_slv``      slave side of the fabric bridge: burst splitter, lanes, register path and
                       its clock-crossing FIFOs
``dl_periph_xbar``     register-bus crossbar
``dl_data_router``     per-slot data request router
``dl_l0``              private L0 instruction cache with next-line prefetch (one core slot)
``dl_cluster_ctrl``    cluster control registers
``dl_core_alu``        the core's integer ALU (RV32I, Zba, Zbb), combinational (part of
                       ``dl_core``)
``dl_wq``              work-queue dispatcher: queue state, descriptor RAM (two
                       ``fakeregfile_128x64``), dispatch, answer buffers, registers
``dl_recovery``        rapid recovery unit: backup sets in flops with their encoders and check
                       decoders, replay logs, sequence controllers, registers
``dl_event``           event unit and interrupt controller: event page (barriers, event buffers,
                       parked reads, timer), interrupt controller with its search per target
``dl_dma``             DMA unit: register target, four channels with their reorder buffers
                       (``fakeregfile_128x64``), the scratchpad port engine
``dl_debug``           debug module: APB4 completer and its crossings, registers, hart control,
                       abstract command engine, register-bus requester, scratchpad merge
=====================  =========================================================================

The list is ``SYN_UNITS`` in ``syn/synth.mk``.

The top of each run is the unit's lint wrapper ``lint/<unit>_lint.sv`` at ``Preset = 0``
(flow-offload). The wrapper puts every port of the unit on a wrapper port and builds the
configuration struct from its ``Preset`` parameter, so one file list and one SDC serve both
presets; it adds no logic. Instance paths in the reports therefore start with the wrapper's
instance name (``u_dut``, ``u_core``, ...).

Sources: the unit's lint file list ``LINT_FILES_<unit>_lint`` (from its ``dv/<unit>/unit.mk``).
``syn/config.mk`` expands the ``.f`` lists and drops ``rtl/common/tech/*.sv``, the simulation
models of the memory macros: in synthesis the macros are black boxes taken from their Liberty
views (the flow black-boxes every cell of ``ADDITIONAL_LIBS``). The RAM wrappers ``dl_ram_1p``
and ``dl_ram_1r1w`` choose the macro at elaboration, so no define is needed for them.
``DL_ASAP7`` is defined, which makes ``dl_clock_gate`` instantiate the ASAP7 clock-gating cell
``ICGx1_ASAP7_75t_R``; the flow defines ``SYNTHESIS``, which leaves out the assertions.

How
---

Synthesis: the stock OpenROAD flow at ``$FLOW_HOME`` (``make -f $FLOW_HOME/Makefile
DESIGN_CONFIG=syn/config.mk synth``), with the settings of ``syn/config.mk``:

- ``SYNTH_HDL_FRONTEND = slang``: Yosys reads the SystemVerilog with ``read_slang``.
- ``SYNTH_ARGS = -noabc``: Yosys's coarse synthesis without its generic abc pass, then the flow's
  own mapping: adders through the flow's Kogge-Stone map, flip-flops by ``dfflibmap``, logic by
  abc with the flow's speed script against the Liberty files, with the target period
  (``ABC_CLOCK_PERIOD_IN_PS``: 2000 ps for a unit with clk_fabric, else 2500 ps). ``dl_l1`` is
  mapped with abc's area script instead (``SYN_ABC_AREA_UNITS``): an earlier mapping with the
  speed script did not finish in 25 minutes (its tag array is in flops); that was not retried
  for these results. The design is flattened.
  abc sees the target period only, not the port delays of the SDC: it maps every path, a port
  to port path included, for the full period, and a path with a shorter budget can come out as
  a slow ripple structure that a tighter mapping would avoid (see *Limits of these figures*).
- ``ADDER_MAP_FILE`` empty: the ASAP7 full-adder cells would build ripple-carry adders.
- ``CORNER = WC``: slow corner (SS, 0.63 V, 100 C), RVT cells, the platform's default don't-use
  list.
- The memory macros' LEF and Liberty files in ``ADDITIONAL_LEFS`` and ``ADDITIONAL_LIBS``: every
  fakeram and fakeregfile geometry the RAM wrappers can pick. The platform has one Liberty view
  per macro (typical conditions, 0.7 V, 25 C, times in ns); the same view serves both corners.

This route was chosen over a hand-written Yosys script because it is the flow ``make pnr`` uses,
with the same netlist the layout would start from, and it runs in minutes per unit (measured
times in the results below).

Timing: OpenSTA (``sta``, ``syn/sta.tcl``) on the flow's netlist ``1_2_yosys.v`` with the slow
corner RVT Liberty files and the macros' Liberty files, and ``syn/constraints.sdc``. The netlist
is not placed: clocks are ideal, there are no wires (pin capacitance only) and no repair
buffering beyond what abc inserted. Only data pins are timed before placement: the reset nets are
unbuffered, so recovery and removal checks at the asynchronous reset pins are switched off in
this run and left to the layout. Figures from such a run are optimistic by the wire delay that
placement adds; a unit that passes here with little margin is not yet safe.

Constraints
-----------

One SDC, ``syn/constraints.sdc``, for every unit top and the cluster, read by OpenSTA here and by
the OpenROAD flow in ``make pnr``. Times in ps, capacitance in fF.

Clocks
  ``clk_core`` 2500 ps (400 MHz) on ``clk_i`` (``clk_core_i`` at the cluster top); ``clk_fabric``
  2000 ps (500 MHz) on ``clk_fabric_i`` where a unit has it. A unit without a clock port (the
  ALU) is timed against a virtual ``clk_core``. No uncertainty is set: before clock-tree
  synthesis the clocks are ideal.

Port delays
  Every port but the clocks has a maximum and a minimum delay. Ports named ``mst_*``, ``slv_*``,
  ``apb_*`` and ``rst_fabric_ni`` belong to clk_fabric (the AXI and APB front-ends); all others
  to clk_core. Inputs are driven by a ``BUFx2_ASAP7_75t_R``; outputs drive 2 fF.

  Maximum: 30 % of the port's clock period (750 ps on clk_core, 600 ps on clk_fabric), except
  on the ports of the path budgets below. Reason for 30 %: at unit level the ports are internal
  boundaries between pipeline stages of neighbouring units. The budget leaves the neighbour
  30 % of the cycle for its own logic after its register (at an input) or before its register
  (at an output), and the unit 70 % from an input to its first register or from its last
  register to an output. A path straight through a unit, input to output (a combinational
  grant, for example), gets 40 % of the cycle, 1000 ps on clk_core: the two neighbours share
  the rest. The ALU is combinational, so all its paths are of this kind; its parent
  ``dl_core`` times the whole EX stage. At the cluster top the same 30 % stands for the
  integrator's logic at the AXI, APB and interrupt ports.

  Minimum, on every port, the budgeted ones included (the budgets set maximum delays only):
  an input changes no earlier than 25 ps after the edge, and an output must hold its value
  until 15 ps after it (output delay -15 ps). Reason: an input comes from a flop of the
  neighbour, directly or through its gates, so it cannot change before that flop's clock to
  output; at the fast corner (BC, FF, 0.77 V, 25 C) the ASAP7 flops take 29.3 ps
  (``DFFHQNx1``), 34.1 ps (``DFFASRHQNx1``) and 43.6 ps (``DFFHQx4``) from the clock into a
  light load (OpenSTA on the platform's Liberty files), and 25 ps is below the fastest. An
  output feeds a neighbour's flop, whose hold requirement is 6.7 to 9.1 ps at BC and 13.1 to
  15.1 ps at the slow corner for the same cells; 15 ps covers both.
  These minimums make the layout's hold check cover the ports: an input to a flop with little
  logic between, the recovery unit's hold flop through ``dl_hmr``'s gate into a core flop for
  example, is checked in the receiving unit's layout, at both corners.

  Reference: every port delay, maximum and minimum, the budgets' included, is relative to the
  clock's arrival at one flip-flop of the unit (``-reference_pin``: the clock pin of the first
  flip-flop by name that the clock port drives directly), not to the edge at the clock port.
  Reason: in the cluster a unit's neighbours sit on the same balanced clock tree, so the
  neighbour's flop sees the edge when this unit's flops do, and the budgets are in ps after
  that edge. Before clock-tree synthesis (``make synth``) the clocks are ideal and the reference
  changes nothing. In a layout, delays relative to the clock port would make every
  input-to-flop path make up the unit's own clock insertion delay in hold buffers: the data
  router's first layout with the minimums (``make SYN_THREADS=4 pnr-dl_data_router``,
  2026-12-20) stopped in clock-tree synthesis, its 87 input-to-flop endpoints short of hold by
  up to 62 ps at WC and 19 ps at BC (clock insertion delay 100 ps at WC, 50 ps at BC) and the
  resizer out of its buffer allowance after 105 hold buffers. The skew inside the unit against
  the reference flop is still timed.

Path budgets of the scratchpad grant loop
  A core's data request reaches the bank arbiter of ``dl_spm`` and the grant comes back into
  the core's stall logic in one clk_core cycle; the 30 % budgets do not add up along it. The
  ports on it get arrival budgets instead, as maximum delays in ps after the clock edge
  (``syn/constraints.sdc``), each unit's share taken from its logic on the path:

  ===================  =======  =======  ==============================================
  unit                 request  grant    logic on the path
                       out by   out by
  ===================  =======  =======  ==============================================
  ``dl_core``          300      (in at   the request from its register, the hold and
                                1500)    clear as its last gate; the grant selects last
  ``dl_hmr``           500      1500     the slot select and the kept request gate; the
                                         fan-out select of the grant
  ``dl_recovery``      540      1425     the replay log's 2:1 select by its flops, on the
  (main slots)                           request and on the grant
  ``dl_data_router``   650      1390     the scratchpad range decode (three levels); one
                                         OR on the grant
  ``dl_spm``           (in at   1350     the arbiter, 700 ps from request to grant
                       650)
  ===================  =======  =======  ==============================================

  A main slot (g < NumCores/2) passes the recovery unit's replay log between ``dl_hmr`` and the
  data router; a helper slot goes from ``dl_hmr`` straight to its data router, so its request
  reaches the router at 500, before the router's 540, and its grant leaves the router by 1390,
  before ``dl_hmr``'s 1425: the main slots' budgets cover it. The router's input budget
  (540) applies to both. The slot's QoS class (``qos_class_i``, a register of cluster control)
  travels with the request and has its budget at the router's input. The core has 1000 ps from
  the grant to its registers. In ``dl_hmr`` the request (valid and fields) and the grant are
  bits of the packed bundle ports (``core_out_t`` and ``core_in_t`` of ``dl_hmr_pkg``): the SDC
  sets their budgets on the named bits by field position (request bits 1731 to 1804 of each
  core's 1840, grant bit 171 of each core's 239) and fails when a bundle's width differs from
  the one the positions were taken from.

  The slave port's lanes: out of ``dl_fabric_slv`` by 500 (its lane stage, a few gates after a
  flop); lane 0 passes the debug module's merge (``dl_debug``'s ``lane_*`` and ``spm_*``
  ports: a 2:1 select on the request, an AND on the grant) into the arbiter at 650, its grant
  out of the merge by 1425; lane 1 goes straight to the arbiter, within the same budgets.

  Hold and clear: the core's ``hold_i`` and ``clear_i`` arrive by 200 and gate its request
  valid as its last gate, since no request may leave a held core. ``dl_hmr``'s ``core_hold_o``
  and ``core_clear_o`` drive them directly and are due by the same 200; the recovery unit's
  hold and clear (``rec_hold_i``, ``rec_clear_i``, ``rec_member_hold_i``, flops of
  ``dl_recovery``) are due out of it and arrive at ``dl_hmr`` by 100 (a flop's clock to output
  and its fanout): 100, one gate of ``dl_hmr`` to 200 and the core's gate to 300 add up to the
  core's request budget.

  A missed budget is negative setup slack: ``make synth-<unit>`` fails on it and ``make pnr``
  through its slack check. A budget pattern that matches no port is an error.

Path budgets of the compare chain
  ``dl_hmr`` compares every output of a group's members in the cycle in which they leave the
  cores, and the result acts in that cycle: as the pair's data cancel, through the recovery
  unit's router port and the data router to the banks' write, and as the compare flags
  (``group_mismatch``, ``core_mismatch``, ``group_nomajority``) into the recovery unit's
  trigger, which loads its sequence state, member holds and counters and defers the main
  slot's access. The compared fields leave the cores from flops except the data cancel and the
  wake, the compare's latest inputs (*Redundancy unit*, Full-check timing). With 30 % on every
  port the core may present those at 1750 ps while ``dl_hmr`` assumes them at 750, and
  ``dl_hmr`` may present its results at 1750 while the recovery unit and the data router
  assume 750: the budgets do not add up, and the cluster's second run failed on this chain (a
  core's debug-mode register through the compare into the recovery unit's counters, -228.1
  ps). The ports on it get arrival budgets that add up instead (``syn/constraints.sdc``, ps
  after the clock edge): the core's ``data_cancel_o`` and ``wake_o`` out by 1000 and into
  ``dl_hmr`` at 1000 (bits 1730 and 0 of each core's bundle); ``dl_hmr``'s compare flags and
  the slot's data cancel and wake out by 1700 (700 ps for the full check, an XOR and an OR tree
  over the bundle, and the slot select); ``dl_recovery``'s compare-flag inputs, its group
  cancel ``grp_cancel_i`` and the main slot's ``slot_sleep_i`` in at 1700, its ``rtr_cancel_o``
  out by 1900; the data router's ``core_cancel_i`` in at 1900 and ``spm_cancel_o`` out by
  2000; the scratchpad's ``cancel_i`` in at 2000, which leaves it 500 ps to the banks' write
  rows and the macros' write enable. The recovery unit's release of a group
  (``group_release_o``) is decided by the same cycle's trigger (a mismatch in the last restore
  beat restarts the sequence instead of releasing the group), so it is due out of
  ``dl_recovery`` by 1800 (one kept gate behind the compare flags, *Rapid recovery unit*,
  Data-port interposition timing) and arrives at ``dl_hmr`` at 1800, which leaves 700 ps to
  its held, lock and split-lock registers and to the registered selects of an exit applied at
  the release. The pair's check also gates the slot's fetch valid, kill
  and flush into the L0 and its debug handshakes into the debug module; those ports keep
  30 % (not yet budgeted, *Known issues*).

Exceptions, each with its reason
  ``set_max_delay`` of the shorter of the two periods, 2000 ps, between clk_core and
  clk_fabric in both directions, ignoring clock latency (``-ignore_clock_latency``, OpenSTA's
  form of ``-datapath_only``). Reason: every crossing goes through the common cells
  (``dl_fifo_async``, ``dl_cdc_handshake``, ``dl_sync``), and the common-cells document
  (*Common cells*, dl_fifo_async, CDC constraints for layout) requires every crossing path to be
  shorter than the shorter period. A gray pointer is read correctly only while the skew between
  its bits is under one source period: with a bound of 2500 ps (the capture period) into
  clk_core, bit 0 could change at fabric edge *t* on a 2300 ps path and bit 1 at *t* + 2000 on
  a 100 ps path, both within the bound, and a core edge between *t* + 2100 and *t* + 2300 would
  sample the code of a pointer two steps ahead, so that the read side takes an entry not yet
  written. Each bit's path under one source period bounds the skew; the storage path under one
  destination period lets the entry, written one source edge before its pointer leaves, settle
  before the synchronized pointer lets the destination read it; 2000 ps meets both in either
  direction. The clocks have no phase relation, so an edge-to-edge setup check between them has
  no meaning; the maximum delay replaces it.

  ``set_false_path -hold`` between clk_core and clk_fabric, both directions. Reason: there is no
  hold relation between asynchronous clocks; the synchronizer resolves whatever arrives.

  ``set_false_path -to`` the commit-trace outputs ``trace_o`` (``dl_core`` only). Reason: the
  trace is a verification port that ``dl_cluster`` leaves open, so its logic (for example the
  trace copy of an AMO's result) is removed in the cluster and never reaches silicon; the unit
  run keeps the port only because the lint wrapper puts every port on a wrapper port.

  No other exception: no false path, multicycle path or clock group inside or between the
  domains.

Running it
----------

``make synth-<unit>``
  Flow synthesis of one unit top (log ``$(BUILD)/syn/<unit>/synth.log``), then OpenSTA (log
  ``sta.log``). It writes ``$(BUILD)/syn/<unit>/report.txt`` and prints one summary line. The
  report holds: cell count, area, flip-flops, macros; the clocks; worst setup slack, total
  negative slack, failing endpoints; the worst path per capture clock and per kind (input to
  output, input to register, register to output, register to register) with its logic levels;
  every clock-crossing path grouped by start and end, with its slack against the maximum
  delay; the 20 worst endpoints; the failing endpoints grouped by endpoint with bit indices
  folded, each with the startpoint of its worst path; the ten worst endpoints and the worst
  path of each failing group in short (the cells on the path in order and the three slowest
  stages); ``check_setup``; the worst path in full. It fails when synthesis fails, when a
  flip-flop has no clock from the SDC, when the netlist, the statistics or a report section is
  missing, and when any setup slack is negative (the figure is printed).

``make sta-<unit>``
  The timing step alone, on the netlist of an earlier ``make synth-<unit>``, with the same
  checks; used after a change of the SDC or of ``syn/sta.tcl``.

``make synth``
  ``make synth-<unit>`` for every unit of ``SYN_UNITS``, one after the other (the flow uses at
  most two threads), prints each unit's summary line and fails if any unit fails: negative
  slack, or no summary because a step could not run (a unit without its report counts as
  failed). It is not part of ``make test``, ``make lint`` or ``make elab``. The whole list takes
  about an hour on this machine (per-unit times under *Results*).

``make synth-bm-<unit>``, ``make synth-bm``
  The same recipe as ``make synth-<unit>`` and ``make synth`` at ``Preset = 1`` (board-mgmt),
  in ``$(BUILD)/syn-bm/<unit>/`` (``SYN_PRESET=1`` of ``make synth``, which is all the targets
  set); the report's first line names the preset. Results under *Board-mgmt synthesis*.

``make pnr``, ``make pnr-<unit>``
  The stock flow to ``finish`` on the board-mgmt configuration (``Preset = 1``), unit by unit
  from the same ``syn/config.mk`` and SDC, in ``$(BUILD)/pnr/<unit>/`` (flow log
  ``flow.log``); the flow's own synthesis runs at the start. At the end of the flow's final
  report (routed design, extracted parasitics, propagated clocks) the hook
  ``syn/pnr_report.tcl`` (``POST_FINAL_REPORT_TCL``) writes the worst setup and hold slack at
  each corner of ``CORNERS = WC BC`` and the number of signal nets of two or more pins without
  a routed wire into ``6_pnr_check.rpt``. ``syn/pnr_check.py`` then reads that report, the
  router's DRC count (``5_2_route.json``) and the cell count, area and utilization
  (``6_report.json``), prints one line (also ``summary.txt``) and fails on a missing or
  unparsed figure, on negative setup or hold slack at either corner, on an unrouted net and on
  any router DRC violation. ``make pnr`` runs ``make pnr-<unit>`` for every unit of
  ``PNR_UNITS`` (``SYN_UNITS`` without ``dl_core_frontend`` and ``dl_core_alu``, which are laid
  out once, inside ``dl_core``; smallest first) and fails if any fails. A second run continues
  from the flow's last result; remove the folder for a fresh one. Run one layout at a time, in
  the background. Results under *Layout*.

  Flow settings of the layout (``syn/config.mk``): core utilization 40 %, aspect ratio 1,
  2 um core margin, placement density 0.60, 2 um halo around each macro, and
  ``DONT_BUFFER_PORTS = 1``. Reason for the last: a unit's ports are internal boundaries that
  the cluster joins straight to its neighbours' gates; the SDC's driving cell and load stand
  for those neighbours. The flow's default port buffers (one at each input and output) add two
  gate delays (54 ps on the data router's request valid in a run with them) to paths whose
  budgets (*Path budgets of the scratchpad grant loop*) are set between the neighbours' gates.

``make gate-x``
  The start from X of the synthesized board-mgmt cluster (the netlist of an earlier
  ``make synth-bm-dl_cluster``, ``GATE_NETLIST``) in Icarus: ``dv/gate/tb_gate_x.v`` with the
  platform's ``*RVT*.v`` cell models and its ``empty.v``, and the memory macros' models
  (``rtl/common/tech``). ``dv/gate/gate_ports.sv`` (run by Verilator) writes the port widths
  and the control bits' positions for the bench, which Icarus compiles without the
  SystemVerilog package. Every flip-flop and memory starts unknown, reset is held for 8 core
  cycles from time 0 with every input idle, then released; the fault valid and code, the host
  interrupt, the AXI slave's readys and response valids, the AXI master's valids and response
  readys and the APB ready and error must be known on every clk_core edge from the last reset
  cycle to 64 cycles after. Results under *Gate-level checks*.

Results
-------

Measured on the working tree of 2026-12-18/19 with the recipe of ``make synth-<unit>``
(``BUILD=build_synth``), at ``Preset = 0`` (flow-offload), slow corner, before placement.
Slack is the worst setup slack; TNS the total negative slack; "failing" the endpoints with
negative slack out of all timed endpoints. Area includes the macros. The machine was shared
with other jobs during the runs.

====================  =======  ========  ======  ====================  ========  ========  =========
unit top              cells    area um2  flops   macros                slack ps  TNS ps    failing
====================  =======  ========  ======  ====================  ========  ========  =========
``dl_core``           126,354  15,285    10,704  none                  +21.5     0         0/17518
``dl_spm``            76,844   62,000    3,819   16 fakeram7_2048x39   -193.4    -1,836    12/7246
``dl_l1``             75,906   15,685    12,234  4 fakeram_256x128     +442.9    0         0/14604
``dl_fabric_mst``     45,688   5,810     5,297   none                  +49.5     0         0/8125
``dl_core_frontend``  31,233   3,955     3,990   none                  +639.1    0         0/5514
``dl_hmr``            77,122   7,582     1,186   none                  -36.7     -36.7     1/14230
``dl_fabric_slv``     12,704   1,743     2,285   none                  +128.8    0         0/2772
``dl_periph_xbar``    10,423   1,236     441     none                  +305.4    0         0/1362
``dl_data_router``    562      72        80      none                  -29.4     -29.9     2/331
``dl_l0``             11,623   1,868     1,649   1 fakeram7_128x64     +499.7    0         0/1939
``dl_cluster_ctrl``   2,412    324       403     none                  +925.3    0         0/1109
``dl_core_alu``       2,048    216       0       none                  +169.0    0         0/32
``dl_wq``             15,413   2,690     2,280   fakeregfile_128x64    +618.2    0         0/4226
``dl_recovery``       152,950  19,846    16,803  none                  -120.3    -15,479   240/27867
``dl_event``          21,437   2,816     2,548   none                  +851.4    0         0/4772
``dl_dma``            188,274  27,939    33,305  8 fakeregfile_128x64  +691.0    0         0/37553
``dl_debug``          3,509    483       577     none                  -39.0     -2,159    74/1294
====================  =======  ========  ======  ====================  ========  ========  =========

The rows of ``dl_hmr``, ``dl_data_router``, ``dl_recovery``, ``dl_debug``, ``dl_fabric_mst``,
``dl_fabric_slv`` and ``dl_core_alu`` are runs of 2026-12-20 on the tree with the constraints
as they stand (*Constraints*: minimum port delays,
the grant loop budgeted through ``dl_recovery`` and ``dl_debug``, ``dl_hmr``'s request and
grant bits in the SDC, the crossings at 2000 ps), each by ``make SYN_THREADS=2
synth-<unit>`` under the synthesis lock, reports in ``build/syn/<unit>/report.txt``:
``synth-dl_data_router`` (under a minute), ``synth-dl_debug`` (26 s), ``synth-dl_hmr`` (8 min
9 s), ``synth-dl_recovery`` (9 min, after the recovery unit's change to the helper flag of
the report's own cycle), ``synth-dl_fabric_mst`` (2 min 57 s), ``synth-dl_fabric_slv`` (29 s)
and ``synth-dl_core_alu`` (21 s), on a machine with a load of 4 to 6. The first four fail;
every failing path is a port budget (*Critical paths*). The two fabric units' crossings meet
the 2000 ps bound (*Critical paths*); ``dl_fabric_slv`` and ``dl_core_alu`` gave their earlier
figures again. The other rows are earlier runs, against the SDC before
those changes (every port's minimum delay equal to its maximum, the recovery unit's and the
debug module's grant-loop ports at 30 %); the paragraphs below name their targets.

Wall-clock time of each target: ``dl_core`` about 18 min, ``dl_spm`` 7 min 5 s, ``dl_l1`` 8 min
20 s, ``dl_fabric_mst`` 3 min 39 s, ``dl_core_frontend`` 2 min 52 s, ``dl_hmr`` about 5.5 min of
synthesis and 7 min 37 s of timing, ``dl_periph_xbar`` 1 min 24 s, ``dl_l0`` 1 min 7 s,
``dl_fabric_slv`` 55 s, ``dl_cluster_ctrl`` 32 s, ``dl_data_router`` 23 s, ``dl_core_alu``
about 30 s, ``dl_event`` 1 min 17 s, ``dl_dma`` 9 to 12 min on the loaded machine (2026-12-19).

The RTL changed while the units were run, and a change made after a unit's run is not in its
figures: for ``dl_hmr`` the later changes to ``dl_hmr``, ``dl_hmr_regs``, ``dl_hmr_fault_log``,
``dl_hmr_pkg`` and the common round-robin arbiter, for ``dl_core`` a later change to
``dl_core_backend_pkg``. ``dl_core``, ``dl_spm``, ``dl_fabric_mst``, ``dl_l1`` and
``dl_periph_xbar`` were rerun after the earlier changes to their sources.

Of the earlier rows, every figure was produced by ``make BUILD=build_synth synth-<unit>`` for that
unit (``dl_data_router`` and ``dl_core_alu`` by ``make BUILD=build_synth synth SYN_UNITS="..."``,
which runs the same target; ``dl_hmr``'s timing by ``make BUILD=build_synth sta-dl_hmr`` on the
netlist of its ``synth-dl_hmr``); the report of each is ``build_synth/syn/<unit>/report.txt``.
``dl_wq`` and ``dl_fabric_slv`` (rerun after its work-queue push path and 4 KiB rule) were
measured by ``make BUILD=build-wq synth-dl_wq`` and ``synth-dl_fabric_slv`` on 2026-12-19
(about 3 minutes and 1 minute on the shared machine); ``dl_wq`` has two ``fakeregfile_128x64``. ``dl_wq``'s worst path is a push from
its input port to a PUSHED counter, 618.2 ps of slack; its worst register-to-register path,
the dispatch decision into the weighted round-robin state, has 1,349.3 ps. ``dl_recovery`` was
measured by ``make BUILD=build-rectriple synth-dl_recovery`` on 2026-12-19 (about 12 minutes on
the shared machine): worst path from the ``group_mode_i``
port through the restore fan-out's membership select to ``group_release_o``, +488.4 ps (a
later run, ``make SYN_THREADS=1 synth-dl_recovery`` with the software
reload's rules: +392.8 ps, ``group_nomajority_i`` to ``rtr_cancel_o``, register to register
+664.5 ps, no failing endpoint; its endpoint count was not copied; the run before it, with the
revised replay, restart and outvoted-main-core rules, gave +396.0 ps; *Rapid recovery unit*,
What was run); worst
register-to-register path, a check beat through the beat select, a decoder and the count of
uncorrectable words into UNCORR_COUNT's saturating adder, +699.0 ps (35 levels). Most of its cells
are the three backup sets (82 words of 39 bits, the report-stage register, 53 encoders and
16 check decoders each).
``dl_fabric_mst`` and ``dl_dma`` were rerun after their read-credit and arbitration changes with
``make BUILD=build-dmaua SYN_THREADS=1 synth-dl_fabric_mst`` and ``synth-dl_dma`` on 2026-12-19
(about 4 and 12 minutes on the loaded machine); ``dl_dma``'s worst path is now an R beat from
``fab_rsp_i`` through the reorder buffer's write address (the ID's oldest burst, its first
ring position plus its received beats) into the RAM wrapper's bypass register, +691.0 ps.
``dl_event``'s figure comes from ``make synth-dl_event BUILD=build-event SYN_THREADS=1``, the
same recipe in another build folder (report ``build-event/syn/dl_event/report.txt``).
Before its lane budgets, ``dl_debug`` was measured by ``make BUILD=build-integ SYN_THREADS=1
synth-dl_debug`` on 2026-12-19 (about 8 minutes beside a cluster run): its worst path is the APB
completer's same-cycle response (``apb_req_i`` to ``apb_resp_o``, one level, clk_fabric), +745.5 ps;
in clk_core the scratchpad merge's lane request through its select to ``spm_req_o``, +811.0 ps.
``dl_data_router``, ``dl_fabric_slv`` and ``dl_hmr`` were rerun on 2026-12-19 after the
grant-loop budgets (``syn/constraints.sdc``) and their timing changes, by ``make
BUILD=build-hmrpath SYN_THREADS=1 synth-<unit>`` (reports ``build-hmrpath/syn/<unit>/``).
``dl_hmr`` and ``dl_fabric_slv`` were run again on 2026-12-19 after the hold and clear budgets of
``dl_hmr``, its request and hold gates and the slave port's shared lane stage, by ``make
BUILD=build-hmr3 SYN_THREADS=1 synth-dl_hmr`` (synthesis about 27 minutes and timing about
18.5 minutes on the loaded machine, +14.7 ps) and ``make BUILD=build-slv SYN_THREADS=1
synth-dl_fabric_slv`` (about 3 minutes); the ``dl_fabric_slv`` row is that run. A later run of
``dl_hmr``, ``make SYN_THREADS=1 synth-dl_hmr`` on 2026-12-19 (synthesis 20 minutes,
timing 15.6 minutes, load average near 60 on the shared machine; report
``build/syn/dl_hmr/report.txt``), after the unit's split into ``dl_hmr_slot_out`` and
``dl_hmr_core_state``, the registered compare flags of the split-lock exit and the fault log,
and the recovery unit's hold of an outvoted member in the hold gate (*Redundancy unit*, What
acts in the compare's cycle); that run missed by 9.8 ps at one core's clear. The
run after the clear gate's own copy of the clear flop, with the compare chain's budgets
(``make SYN_THREADS=1 synth-dl_hmr``, 2026-12-19, synthesis 9 min 19 s, timing 14 min), gave
+12.3 ps (*Critical paths*). ``dl_spm`` and
``dl_data_router`` were run again on 2026-12-19 after their grant-path changes (*Interconnect*,
Timing), by ``make BUILD=build-spmgnt synth-dl_spm`` (about 15 minutes on the loaded machine)
and ``make BUILD=build-router synth-dl_data_router`` (under a minute); the same day the
unchanged RTL gave -207.1 ps (74,197 cells) and -28.8 ps with the same targets.
On 2026-12-19 the timing classes of the cluster's third run in ``dl_spm``, ``dl_l0`` and the
core's align stage were worked on (*Interconnect*, Timing; *Instruction cache*, Late inputs
in the cluster; *Core front end*, AL). Before the changes ``make SYN_THREADS=1
synth-dl_spm``, ``synth-dl_l0``, ``synth-dl_data_router`` and ``synth-dl_core_frontend`` gave
their earlier figures again on the unchanged RTL (-151.3, +542.3, +10.6 and +734.4 ps, the same
cells). After them: ``dl_spm`` -193.4 ps (``make
BUILD=build/s2 SYN_THREADS=1 synth-dl_spm``, 43 minutes; the registered level-2-due flag, the
predecoded bank select, the cancel off the write rows, the arbiter's category read from the
class decode and the bank's access valid from its requests; a first attempt without the last
two gave -222.8 ps; worse than the -151.3 ps before, *Interconnect*, Timing); ``dl_l0`` +499.7 ps (``make
SYN_THREADS=1 synth-dl_l0``; its worst path, a response beat to ``fetch_rsp_o``, 43 ps longer,
the late fetch request's and response's paths into the refill registers shorter);
``dl_core_frontend`` +639.1 ps (``make BUILD=build/sf SYN_THREADS=1
synth-dl_core_frontend``; its worst path, the read position through the window to
``instr_o``, 95 ps longer, the offer's and the stall's paths into the read side shorter); ``dl_data_router`` unchanged (no change to its RTL). ``dl_core``
was not run again: its run (``make BUILD=build/sc SYN_THREADS=1 synth-dl_core``) was still in
Yosys's coarse optimization after 23 minutes on the machine, loaded to about 45, and was
stopped; its row is the run before the align-stage change. The machine was shared with a
cluster synthesis, a layout and other builds during all these runs. Tests run on this
RTL (``make test TESTS=...``): the six scratchpad unit tests, the 15 instruction-cache tests and
``formal_sva_spm_arb``, the eight front-end tests, the 67 core tests of ``dv/core/unit.mk``,
and ``top_smoke``, ``top_smoke_bm``, ``top_matmul``, ``top_fencei``, ``top_shared_miss``: all
pass; ``top_matmul`` gives IPC 1.107 averaged over six cores and bank-conflict stalls 3.51 %
(target at least 1.1 and under 8 %), the same as before. The cluster was not timed again.

Critical paths
~~~~~~~~~~~~~~

Instance names of the mapped cells are generated, so each path below is named by its start and
end and by the logic it runs through, inferred from the RTL. The full lists (failing endpoints
grouped by bus, the ten worst paths with their cells) are in each unit's ``report.txt``.

``dl_core`` (meets timing; run of 2026-12-19 with the grant-loop budgets)
  No failing endpoint of 17,518; worst +21.5 ps, 2 levels: ``hold_i`` (budget 200 ps) -> the
  one gate that forces the request valid low -> ``data_req_valid_o`` (budget 300 ps). The
  request payload leaves from its register (+175.2 ps); the grant (``data_gnt_i`` at
  1500 ps) reaches its worst register, an EX/MEM register bit, at 2,067.8 ps with +424.5 ps
  (OpenSTA on the same netlist, ``report_checks -from data_gnt_i``): the grant selects the MEM
  stall, which selects the ID/EX, EX/MEM and fetch-buffer registers' next values. The fetch
  acceptance (``fetch_req_ready_i`` at 750 ps) reaches its worst register with +1,454.3 ps;
  ``fetch_req_valid_o`` settles at 269 ps (1,249 ps before its port copies, through a chain of
  buffers on the fetch buffer's read position). Input to register +247.6 ps (``irq_i`` ->
  the WB redirect register), register to register +357.4 ps. Two earlier runs of the same
  work: the request computed from the EX/MEM and MEM/WB registers in its own cycle missed by
  217.1 ps (74 endpoints, 10 levels); with the request register, the hold shared with the
  core's own uses missed by 20.6 ps (1 endpoint). Before the grant rework the core's part of
  the cluster's worst path was about 1,370 ps from the grant to the fetch buffer's count.

``dl_spm`` (misses timing)
  The table's row is the run after the registered level-2-due flag (-193.4 ps, ``req_i``, a
  bank bit, -> ``gnt_o``, 20 cells, five of them buffers; *Interconnect*, Timing). The figures
  below are the run before it, the best so far.
  Timed against the grant-loop budgets (requests in at 650 ps, ``gnt_o`` by 1350 ps, so 700 ps
  from request to grant; ``make BUILD=build-spmgnt synth-dl_spm`` on 2026-12-19). 12 failing
  endpoints, all ``gnt_o``: ``req_i`` (a bank bit of the address) -> ``gnt_o`` -151.3 ps, 20
  levels (the bank decode and its buffers to 837 ps, the arbiter's category AND, "any request"
  flag, category gate with its buffers and the AND-OR of the searches to 1350 ps, the OR over
  the banks in ``dl_spm_port_gnt`` 151 ps), ``urgent_limit_i`` (30 % budget) -> ``gnt_o``
  -119.5 ps, ``req_valid_i`` -> ``gnt_o`` -68.4 ps. Input to register +524.6 ps, register to
  output +108.5 ps, register to register +759.0 ps. The arbiter and the port grant are kept as
  modules of their own in synthesis, since abc does not see the port budgets and, mapping the
  scratchpad at once, recovers area on this path and builds its wide ORs as chains of four-
  and five-input OR cells; the trials and the figures before this work (-207.1 ps the same
  day, -203.5 ps in the earlier run, -343.4 ps before the arbiter's rework) are in
  *Interconnect*, Timing.

``dl_fabric_mst``
  +49.5 ps, 21 levels (``make SYN_THREADS=2 synth-dl_fabric_mst``, 2026-12-20, the same path
  as below); the crossings meet the 2000 ps bound with +672.7 ps or more into clk_core (the R
  FIFO's storage through its read multiplexer to ``dma_rsp_o``) and +1152.7 ps into
  clk_fabric. The run before (2500 ps into clk_core): +41.9 ps, 18 levels, a through path
  (1000 ps budget): ``dma_req_i`` (a burst source's request
  length) -> its regulator's in-profile flag -> the selection among the precomputed AxQOS
  comparisons of each pair of sources -> the AR/AW arbiter's rank and round-robin grant -> the
  answer to a burst source in ``refill_rsp_o`` / ``dma_rsp_o``, in the same cycle (before the
  comparisons were precomputed: -20.4 ps on 3 endpoints). Input to register +636.2 ps (the
  counters, token buckets and clock-crossing FIFO inputs behind the grant), register to
  register +1698.5 ps. The clk_fabric side passes (+999.6 ps) and every clock crossing meets its
  maximum delay (+1152.5 ps or more).

``dl_l1``
  +442.9 ps, ``src_resp_i`` (refill response) -> ``l0_req_ready_o`` (ready to an L0), 18 levels,
  a through path: the MSHR state, the allocation order and the change of places with the park
  buffer's head before the lookup stage's ready (before the allocation order: +518.7 ps, 14
  levels). Register to register +1386.4 ps. Mapped with abc's area script, so the margins are,
  if anything, pessimistic. Run on 2026-12-19 after the allocation order
  (``make synth-dl_l1``, 29 min 15 s on the loaded machine).

``dl_core_frontend``
  +639.1 ps, the align stage's read position -> ``instr_o`` (the instructions to decode), 20
  levels (+734.4 ps before the late selects of the offer; +701.3 ps in an earlier run).

``dl_hmr`` (misses timing)
  -36.7 ps, one failing endpoint of 14,230 (``make SYN_THREADS=2 synth-dl_hmr``, 2026-12-20,
  the constraints as they stand): the compare chain, core 0's data cancel (``core_out_i[1730]``,
  in at 1000 ps) through the triple's full check (its OR over the bundle mapped as four OR4, an
  OR3 and an OR5 in a chain) and the slot select to the slot's data cancel
  (``slot_out_o[1730]``, due by 1700), 15 levels, 736.7 ps against 700. The same class missed
  at board-mgmt before (*Board-mgmt synthesis*); it is the RTL's (the check's OR as a kept
  module, or the late cancel and wake ORed in last). Next: the same start to the slot's fetch
  flush and fetch valid (+1.3, +1.4 ps; 30 % ports). The grant loop's bits, now budgeted in the
  SDC: the request out of ``dl_hmr`` at 447.7 ps against 500 (+52.3 ps), the grant to the
  members at 1,495.4 ps against 1,500 (+4.6 ps, one AO221), the hold at 187.7 ps against 200
  (+12.3 ps, ``rec_member_hold_i`` through INV, NAND2, AO221).
  The figures below are earlier runs, against the SDC before the minimum delays, with the
  request and grant through delays printed by a script of the timing step that the SDC's
  budgets have replaced.

  +12.3 ps, no failing endpoint of 14,206 (``make SYN_THREADS=1 synth-dl_hmr``, 2026-12-19,
  synthesis 9 min 19 s and timing 14 min on the loaded machine; report
  ``build/syn/dl_hmr/report.txt``), with the clear gate's own copy of the clear flop (*Redundancy
  unit*, Hold and clear) and the compare chain's budgets (*Constraints*): the worst path is the
  recovery unit's hold of an outvoted member into the hold gate, 187.7 ps after the edge
  against 200 (``rec_member_hold_i``, INV, NAND2, AO221, as before); the clear 154.2 ps from a
  flop (a gate's membership flop, INV, AO221; was 209.8) and 169.7 ps from ``rec_clear_i``;
  the hold 150.6 ps from the hold flop; request 147.1 ps (valid 139.8) against 200, grant 70.4
  ps against 75. Input to register +782.7 ps (the data cancel bit, in at 1000 ps, through the
  full check into the fault log's event stage), register to register +1502.9 ps. 77,058
  cells, 7,559.6 um2, 1,174 flip-flops (six more: the clear copies). ``make sta-dl_hmr`` on
  the same netlist (its report replaced that one) with the recovery unit's ``group_release_i``
  budgeted at 2000 ps (it was at 30 %, 750 ps): -141.6 ps, 33 failing endpoints, all from the release: an exit applied in the
  release cycle (*Redundancy unit*, What acts in the compare's cycle) through the split-lock
  next mode into ``core_helper_o``'s flops, the fan-out selects, the slot selects and the pass
  terms, 14 levels (input buffer, the exit's decode, the next mode, the select decode and its
  buffers). The release now leaves ``dl_recovery`` from one kept gate behind the compare flags
  and is budgeted at 1800 ps, which gives these paths 200 ps more (about +58 ps on this
  netlist by that shift; not re-timed). The hold and clear gates' membership flops moved into
  the kept gates after this run (*Board-mgmt synthesis*); flow-offload was not run again.
  The run before it: -9.8 ps, one failing endpoint of 14,194 (``make SYN_THREADS=1 synth-dl_hmr``, after the split
  and the registered compare flags): ``clear_q`` of core 1 through a buffer (fanout 10), an
  inverter and the clear gate (AO221) to ``core_clear_o[1]``, 209.8 ps after the edge against
  200; the other five cores' clears meet it by 15.2 to 19.9 ps, and the same path was 185.3 ps
  in the run before (``clear_q`` fanout 6, no buffer): the mapper put the gate behind the buffer
  it built for the flop's other loads (the slot's forced kill and gating, the meeting
  condition). Not fixed in this run: the fix is a copy of the clear flop for the gate alone,
  as the gates' membership flops are (*Known issues*). Next the recovery unit's hold of an
  outvoted member into the hold gate, +12.3 ps (its OR with the hold flop ahead of the kept
  gate). A first run with that OR inside the kept gate (same target, report not kept) missed
  by -10.9 ps, 6 endpoints: ``rec_hold_i`` through an AO22 and an OR3, 210.9 ps; the clear then
  met at 189.5 ps. Input to register +885.9 ps (a register write into a helper interrupt flop).
  Before the split (``make BUILD=build-hmr3``): +14.7 ps, ``clear_q`` through the clear gate,
  2 levels; input to register +963.0 ps (a core's output through the voters' flags into the
  fault log, a path that now ends at the log's event stage).
  (that script's figures; through delays are the arrival at the output less the input's
  delay, hold and clear the arrival after the clock edge):

  =====================================  ======  ==========  ==========  ========  ===========
  path                                   budget  before      first       second    now
  =====================================  ======  ==========  ==========  ========  ===========
  core data request -> slot request      200     242.2       215.5       150.3     150.5
  (fields and valid)                             (valid, 6   (valid, 5             (a field, 4
                                                 levels)     levels)               levels)
  ... its valid alone                    200     242.2       215.5       140.0     139.2 (3)
  slot grant -> members' grant           75      70.1        69.1        72.2      69.2 (1)
  flop -> ``core_hold_o``                200     330.7       302.1       280.7     149.2 (2)
  ``rec_hold_i`` -> ``core_hold_o``      200     (input at   224.7       201.7     171.9 (1)
                                                 750)
  flop -> ``core_clear_o``               200     288.4       297.2       272.6     185.3 (2)
  ``rec_clear_i`` -> ``core_clear_o``    200     (input at   194.5       172.5     173.5 (1)
                                                 750)
  =====================================  ======  ==========  ==========  ========  ===========

  After the split and the registered compare flags (``make SYN_THREADS=1 synth-dl_hmr``), ps:
  request 152.8 (4 levels), its valid 139.0 (3), grant 70.4 (1); hold 150.6 from the hold flop
  (2), 187.7 from the recovery unit's inputs (3, ``rec_member_hold_i`` through its OR; a group
  hold crosses the gate alone); clear 209.8 from ``clear_q`` (3, over by 9.8) and 172.1 from
  ``rec_clear_i`` (1). All budgets as above; ``rec_member_hold_i`` arrives at 100.

  ps; levels in parentheses. "Before" is the unit before this work (``make BUILD=build-base
  synth-dl_hmr``, 2026-12-19, the SDC without the hold and clear budgets, where the recovery
  unit's inputs arrive at the 30 % budget): unit slack +219.2 ps (the pair's full check into the
  data cancel, a through path); the request through the input's buffer (fanout 10), AO21, OA21,
  two AO32 and an output buffer; hold and clear from a membership flop shared by a triple's
  three members through its buffer tree. First attempt (``make BUILD=build-hmr1 SYN_THREADS=1
  synth-dl_hmr``, with the budgets): the request valid as one sum of products of the members'
  valids, the held state and this unit's clear in one flop per core; unit -102.1 ps, 12 failing
  endpoints, all ``core_hold_o`` and ``core_clear_o``: the mapper shared the request's gates with
  the voters' majority of the same valids, and the hold still crossed the lock flop's and the
  membership flops' fanout. Second attempt (``BUILD=build-hmr2``, figures from that script
  on its netlist; the full timing step was not run): the request valid
  and the hold and clear gates as modules kept in synthesis (*Redundancy unit*, Mode decode and
  Hold and clear), which met the request; the hold and clear still missed from the membership
  flops that yosys had merged across each group's members, and the lock. Now: the lock of the
  next cycle decoded into the per-core hold flop, and membership flops of the gates' own. Worst
  request bit: a data request field through the triple's majority and the slot select (INV,
  AO21, OAI21, AO22); the valid: MAJ, AO22, an output buffer. Hold: the gate's membership flop,
  an inverter and the AO221 gate; clear: ``clear_q`` (fanout 6) and the gate.

``dl_fabric_slv``
  +128.8 ps in clk_core against the grant-loop budget of its lanes (requests out by 500 ps,
  grants in at 1425 ps), with the engines' shared lane stage ``dl_fabric_slv_lane``: the write
  engine's close-stage flop through the last beat's close-room block, the lane request valid and
  the engines' lane multiplexer select to ``lane_req_o``, 7 levels, so a lane request is out at
  371 ps (before the shared lane stage: +123.9 ps, the same path); +1002.4 ps in clk_fabric (R
  FIFO read pointer -> ``slv_resp_o``); clock crossings +537.6 ps or more against the 2000 ps
  bound into clk_core and +1152.5 ps into clk_fabric (``make SYN_THREADS=2
  synth-dl_fabric_slv``, 2026-12-20; +1037.6 ps or more against the earlier 2500 ps maximum
  delay, +989.2 before that). Before the lane stages (lanes at the 30 % port budget) +899.7 ps; with the
  lane budget and only a register on the W beat before the write engine (its strobes, beat mask and
  lane sharing still in front of the lanes) -105.6 ps, 11 levels.

``dl_periph_xbar``
  +305.4 ps, ``src_req_page_i`` -> ``tgt_req_o`` (page decode, per-target arbitration, request
  multiplexer), 14 levels, a through path.

``dl_data_router`` (misses timing)
  -29.4 ps against the grant-loop budget as it stands (request in at 540 ps,
  ``spm_req_valid_o`` due at 650, ``make SYN_THREADS=2 synth-dl_data_router``, 2026-12-20):
  ``core_req_i[72]`` (an address bit) through the range gate (NOR3, AND3, AND5) to
  ``spm_req_valid_o``, 3 levels, 139.4 ps against 110; and ``spm_gnt_i`` -> ``core_gnt_o``,
  one OR2, 40.5 ps against 40 (-0.5 ps). These are the two paths of the loop; the router's
  share went to 110 and 40 ps when the recovery unit's replay log took its 40 and 35 ps of
  the same stretch (*Constraints*). An earlier run, against 150 and 75 ps (request in at 500
  ps): +10.6 ps, the scratchpad range decode of the address with the valid and ``Idle`` in
  ``dl_spm_range_gate`` (kept apart in synthesis, groups of three bits), NOR3, AND3, AND5, 3
  levels, 139 ps; ``spm_gnt_i`` -> ``core_gnt_o`` +34.5 ps (one OR2). Before: -28.8 ps, the
  same decode mapped with the router as OR4, OR5, NOR2 (178.8 ps), the router's other decodes
  sharing its cells and the held request's enables on it; before the budgets (30 % ports)
  +749.9 ps.

``dl_recovery`` (misses timing)
  -120.3 ps, 240 failing endpoints of 27,867 (``make SYN_THREADS=2 synth-dl_recovery``,
  2026-12-20, after the change to the helper flag of the report's own cycle), seven classes,
  all at ports: the replay log's request valid, ``grp_req_valid_i`` (in at 500) through an
  AND5 with the forwarding terms, the AO21 of the deferred access's select, an AND2 and an
  output buffer to ``rtr_req_valid_o`` (due by 540), 4 levels, 160.3 ps against 40; the
  request fields, ``grp_req_i`` through AND2, AO21 and a buffer to ``rtr_req_o`` (-68.5 ps,
  219 endpoints); the grant, ``rtr_gnt_i`` (in at 1390) through an AO21 and a buffer to
  ``grp_gnt_o`` (due by 1425, -35.0 ps); the hold and clear flops to ``rec_hold_o`` and
  ``rec_clear_o`` (due by 100: -71.7 and -55.6 ps, clock to output 101 to 107 ps at the slow
  corner) and ``rec_member_hold_o`` (-31.3 ps); ``group_nomajority_i`` to ``group_release_o``
  (-12.8 ps, OAI21, AO31, buffer). The request and grant paths are the grant loop's share of
  the replay log, which its RTL gives three or four levels and a buffer where the budget
  assumes one select gate; the hold and clear outputs miss as before (*Known issues*).

``dl_debug`` (misses timing)
  -39.0 ps, 74 failing endpoints of 1,294 (``make SYN_THREADS=2 synth-dl_debug``, 2026-12-20),
  all one class: the scratchpad merge's choice, ``lane_req_valid_i`` (in at 500) through the
  AO21 of ``pick_debug``, two buffers (the select fans out to every request bit) and the AO21
  of the request multiplexer to ``spm_req_o`` (due by 650), 4 levels, 189.0 ps against 150.
  The request valid (one OR) and the lane's grant (one AND) meet their budgets. APB side
  (clk_fabric) as before.

``dl_l0``, ``dl_cluster_ctrl``
  +499.7 ps (``l1_rsp_i`` -> ``fetch_rsp_o``, the refill bypass to the core; +542.3 ps before
  the refill registers' changes), +925.3 ps
  (``rsp_ready_i`` -> ``req_ready_o``); both through paths.

``dl_event``
  +851.4 ps, ``ic_rsp_ready_i`` -> ``ic_req_ready_o`` (the interrupt controller's request ready
  when its response register empties in the same cycle), 3 levels, a through path. Input to
  register +940.4 ps (``core_helper_i`` -> the parked-read resolution -> the park state, 18
  levels), register to output +1041.5 ps (the response round-robin -> ``ev_rsp_o``), register
  to register +1537.7 ps, 19 levels (the event page's request register -> decode -> barrier
  completion -> park state). The interrupt controller's two search stages are not among the
  worst paths.

``dl_core_alu``
  +169.0 ps, a one-hot select of ``ctrl_i`` (the decoded operation) -> ``result_o``, 16 levels,
  against the 1000 ps through budget of a combinational unit.

Units that miss timing
~~~~~~~~~~~~~~~~~~~~~~

``dl_spm`` (-193.4 ps), ``dl_recovery`` (-120.3 ps), ``dl_debug`` (-39.0 ps), ``dl_hmr``
(-36.7 ps) and ``dl_data_router`` (-29.4 ps) have negative setup slack at the slow corner before
placement, so ``make synth`` fails (``dl_core``'s row above is its last run, +21.5 ps; it was
not run against the present budgets). The clock periods stay at the requirements' 2500 ps and
2000 ps, and the paths are to be fixed in the RTL. Every failing path starts or ends at a port:
the grant loop in the arbiter, the replay log, the debug module's merge and the data router
(along an address bit of a main slot's request, the loop's longest request path, the measured
delays of ``dl_hmr``, ``dl_recovery`` and ``dl_data_router`` add up to about 396 ps of the
350 ps from the core's request out at 300 to the arbiter's 650; an estimate from unit runs
before placement), the
recovery unit's hold and clear flops to their outputs, and the compare chain in ``dl_hmr``'s
full check and the recovery unit's release. The smallest margins of the units that pass are
``dl_core`` (+21.5 ps), ``dl_fabric_mst`` (+49.5 ps, a through path) and ``dl_fabric_slv``
(+128.8 ps). Placement will add wire delay to every figure.

What was not run
~~~~~~~~~~~~~~~~

- ``make synth`` over the whole list in one invocation: the units were run one by one with
  ``make synth-<unit>``, the same recipe, so no single run of ``make synth`` shows all of them.
- The cluster top with the latest scratchpad, data-router, L1, redundancy-unit and recovery
  changes: ``make synth-dl_cluster`` ran three times, the third before these (*The cluster as
  one design*, Third run).
- ``make pnr`` (layout of the board-mgmt configuration): run on few units only (*Layout*).
- Hold at the fast corner: only in those layouts (no hold check is meaningful before
  clock-tree synthesis).
- Recovery and removal checks at the asynchronous reset pins: switched off before placement.
- The gate-level simulation of a synthesized netlist (one top-level test, and the start from X
  in Icarus): not run (*Gate-level checks*).
- The board-mgmt configuration (``Preset = 1``): the unit tops of *Board-mgmt synthesis* only;
  the cluster's board-mgmt synthesis was stopped (*Gate-level checks*).
- The constraints as they stand (minimum port delays, the reference flop, the grant loop
  through ``dl_recovery`` and ``dl_debug``, the crossings at 2000 ps) on the units not named
  in *Results* and *Board-mgmt synthesis* as run on 2026-12-20: their rows are earlier runs.
  Before placement the minimums and the reference change nothing (they act in a layout), and
  the crossing bound matters only where a unit has clk_fabric: ``dl_fabric_mst``,
  ``dl_fabric_slv`` and ``dl_debug`` were run against it at flow-offload, not at board-mgmt
  (``dl_debug`` at both).
- The compare chain's budgets (*Constraints*) on ``dl_core`` and ``dl_spm``: neither unit was
  run again with them.

The cluster as one design
~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-dl_cluster`` (flow-offload, slow corner, the project SDC: clk_core 2500 ps,
clk_fabric 2000 ps, delays on every port, the asynchronous clock groups and the crossing
constraints of the common cells). It has been run three times to the end (the third below,
*Third run*); a fourth run, started on 2026-12-19 on the landed tree before the changes of
*Results* named as later (the hold, clear and compare-flag changes of ``dl_hmr``, the
scratchpad's registered level-2-due flag, the L0 and align-stage changes), was stopped after
about 70 minutes in abc's mapping, when the machine's 24 GiB were taken by it and by eight
test and synthesis builds beside it and the memory pressure stalled every job; it gave no
figure, and the cluster has not been timed with those changes. The fourth run was started
again on 2026-12-19 at 20:33 (``make synth-dl_cluster SYN_ABC_AREA_UNITS="dl_l1 dl_cluster"
SYN_THREADS=1`` in a copy of the repository at the landed tree, with those changes but before
the later clear copy of ``dl_hmr``, the recovery unit's kept cancel and release gates, the
compare chain's budgets, the L1's hits during refill and the DMA's descriptor sequencing) and
ended at about 23:55 (synthesis about 3 h 15 min on a machine loaded to 10 to 20 by other
builds, timing about 10 min); its figures are *Fourth run* below. The
the second run's RTL is the cluster with every unit wired (work queues, event unit, DMA, debug module, recovery unit and the
split-lock state machines included) as it stood before the grant-loop changes below, on
2026-12-19 (``make synth-dl_cluster SYN_ABC_AREA_UNITS="dl_l1 dl_cluster" SYN_THREADS=1`` in a
copy of the repository; synthesis 1 h 13 min, timing 12 min; a first attempt was killed by the
kernel's out-of-memory handler after 31 minutes, with the machine's memory taken by test
builds).

*Fourth run* (the tree named above): 1,668,078 cells, 263,652.5 um2, 156,590 flip-flops, the
same macros as the second run. Worst setup slack -613.2 ps, total -1,270,239.6 ps, 6,401
failing endpoints of 214,657, all in clk_core; clk_fabric +745.7 ps; the crossings meet their
constraints. Every failing endpoint's worst path starts in the slave port's W FIFO at its
clk_core side (the read pointer ``u_fabric.u_slv.u_cdc.u_w_fifo.rd_bin_q`` and its storage
read), 85 to 86 levels: the FIFO's read valid and data run, unregistered, through the slave
port's write path and the register crossbar into a register page's write and from there, in
the same cycle, into ``dl_hmr``'s registered selects and slot pass flags (-613.2 ps), its
split-lock, hold and membership flops (-420 to -582 ps), the cores' align-stage and
return-stack registers (-294.5 to -355.8 ps, 4,300 endpoints), the L0s' refill and prefetch
state (-168.8 to -292.1 ps), the banks' write registers and macros (-182.7 to -229.5 ps) and
the recovery unit's replay and counter registers (-163.3 to -181.8 ps). That is one class: a
slave-port write takes effect in the page in its acceptance cycle and through the hold and
the selects in the same cycle, where a register stage after the FIFO's read port, or a page
write that acts one cycle later, would cut it; not yet changed (*Known issues*). The classes of
the third run are behind it and not separable in this report.

A flat synthesis of the whole cluster did not finish: abc's mapping of the flattened netlist ran
45 minutes on this machine (shared with other builds) without ending and was stopped.
``syn/config.mk`` therefore keeps the hierarchy of every module above 20,000 gate equivalents
(each core's issue, execute, CSR and predictor parts, each core, the scratchpad, the L1, the
fabric master, the redundancy unit and its voters, the recovery unit's backup sets, the DMA
channels); yosys maps each kept module alone (abc area script, as for ``dl_l1``) and the timing
run reads the whole hierarchical netlist, so a path across a kept boundary is timed as one path.

Result of the second run: 1,582,974 cells, 255,177 um2, 154,351 flip-flops, macros 16 x
``fakeram7_2048x39`` (banks), 6 x ``fakeram7_128x64`` (L0), 4 x ``fakeram_256x128`` (L1 data),
10 x ``fakeregfile_128x64`` (DMA reorder buffers, work-queue descriptors). 13,900 failing
endpoints of 208,997, all in clk_core; clk_fabric +745.7 ps (the debug module's APB response).
The reported worst slack, -241,139.6 ps at two slots' clock-gate enables, is a path through the
core reset net: before placement that net (40,295 loads) has no buffer tree, and the slot
clock-gate enable had the reset as a data term. The enable now takes a flop set by the reset
instead (*Top level*, clock gates); that change came after the run. Without that path the worst
is -1,300.5 ps (95 levels): a split-lock state register of ``dl_hmr`` through the triple voters,
the data router, the bank arbiter and the grant back into a core's stall chain to its fetch
buffer.

The named paths (``syn/paths_dl_cluster.tcl``, the worst path through each set of pins), first
run (before the last units were wired) and second run:

=======================================================  =======  =======  ======================
path                                                     first    second   worst start -> end
                                                         ps       ps       (second run)
=======================================================  =======  =======  ======================
request -> scratchpad arbiter -> grant -> core stall      -420.0   -692.3  slave-lane request
                                                                           (crossing FIFO) ->
                                                                           core 2 fetch buffer
                                                                           count, 80 levels
same, through the triple voters                           -870.3  -1292.0  split-lock
                                                                           ``pair_active`` ->
                                                                           core 2 fetch
                                                                           buffer, 95 levels
data cancel (pair full check, PMP, trap) -> bank write    +124.5   +144.5  core 3 debug mode
                                                                           -> bank write event
L0 fetch kill through ``dl_hmr``                         +1134.2   +989.4
bank response -> ``dl_hmr`` -> load data into the core    +681.6   +615.7  bank request
                                                                           register -> core 3
                                                                           multiplier
backup report into ``dl_hmr``'s checks                    +765.0   +646.9
=======================================================  =======  =======  ======================

In the second run the failing endpoints are, besides the grant loop (the cores' fetch buffer,
issue, EX/MEM and multiplier registers, -1,300.5 to -88 ps): a core's debug mode through the
recovery unit's inputs to its register page's counters and replay timers (-228.1 and -130.1 ps),
the same start through the fetch request to the return stacks and the L0 tag registers (-105.3
and -89.3 ps), and the slave port's read and write engines after their crossing FIFOs (-100.1
to -66.2 ps).

Third run
^^^^^^^^^

On 2026-12-19, on the landed RTL with the grant-loop changes below (the core's request
register and late grant select, ``dl_hmr``'s registered selects, the data router's shallow
decode, the arbiter's precomputed order, the slave port's lane stages), the DMA's read credit in
beats and the clock-gate reset flop, but before the latest scratchpad, data-router, L1 and
redundancy-unit changes of the *Results* table (``make synth-dl_cluster SYN_ABC_AREA_UNITS="dl_l1
dl_cluster" SYN_THREADS=1`` in a copy of the repository; synthesis 1 h 14 min, timing 13.5 min).
1,655,365 cells, 262,823 um2, 156,463 flip-flops, the same macros. Worst slack -254.9 ps (74
levels), total negative slack -19,472.3 ps, 382 failing endpoints of 214,799, all in clk_core
(second run: -1,300.5 ps, 13,900). clk_fabric +745.7 ps; the crossings' maximum-delay paths
+138.9 ps. The grant loop now passes: +79.3 ps for the worst path through a data request, the
arbiter and the grant into a core's fetch buffer (second run -692.3 ps, through the voters
-1,292.0 ps).

==========================================================  ==========  ==========================
failing class (endpoints)                                   worst ps    start -> end
==========================================================  ==========  ==========================
``dl_hmr``'s registered selects and group state (76):       -254.9      a core's debug-mode
``slot_sel_q``, ``slot_pass_q``, ``fan_own``, split-lock                register through its
state and helper interrupts, held flags, reservation                    outputs, the triple
clears, loaded from the members' compare in the same                    voters' compare, the
cycle                                                                   held and split-lock next
                                                                        state
the data cancel into the banks' write event and row         -54.2       a core's debug-mode
registers and a macro's write enable (134)                              register -> pair full
                                                                        check -> bank write
a core's fetch request into the L0's refill tag and         -50.5       a core's debug-mode
fill-buffer registers (157)                                             register
the master port's R crossing into the L0 refill state (8)   -40.2       R FIFO storage
a core's align stage into its space flag and read           -79.3       align read position
position (7)                                                            (path not analysed)
==========================================================  ==========  ==========================

The named paths of the third run: request -> arbiter -> grant -> core stall +79.3 ps; through
the triple voters -254.9 ps (the first class above); data cancel -> bank write -54.2 ps; L0 fetch
kill through ``dl_hmr`` +960.8 ps; bank response -> load data +646.1 ps; backup report into the
checks +595.1 ps. Not timed at the cluster: the changes of the *Results* table made after this
run (``dl_spm``, ``dl_data_router``, ``dl_l1``, ``dl_hmr``'s hold and request gates), and the
recovery unit's and split-lock changes of the same landing.

The grant loop after the second run
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The fix was built and timed unit by unit against arrival budgets along the loop (ps after the
clock edge): hold and clear into the core by 200, the core's request out by 300, out of
``dl_hmr`` by 500, into the arbiter by 650, the grant out of the arbiter by 1350, out of the
data router by 1425, into the core by 1500. Those budgets left out the recovery unit's replay
log on a main slot's path and the debug module's merge on lane 0's, and ``dl_hmr``'s request
and grant bits were only printed; the budgets as they stand are in *Constraints*. What each
unit does and what its run measured then (``make synth-<unit>``, 2026-12-19):

- ``dl_core``: the request leaves from a register loaded with the next cycle's request for both
  grant outcomes, hold and clear meet its valid in one gate, and the grant selects last between
  next states computed from registers (fetch buffer, issue register, MEM stall); the fetch
  acceptance likewise. +21.5 ps, no failing endpoint; the worst grant-to-register path has
  +424.5 ps of slack (arrival 2,067.8 ps). Matrix-multiply IPC unchanged, 1.128.
- ``dl_hmr``: the datapath selects are one-hot registers loaded with the mode registers; the
  slot request valid is one kept gate module of the members' valids and registered pass terms;
  the hold and clear leave from a flop per core (held state, lock, this unit's clear) and one
  kept AND-OR gate with the recovery unit's hold and clear, due by the core's 200. Request
  through-delay 150.5 ps against 200 (234.4 in the run of this list, 242.2 on the same RTL
  again before this change; 433.1 before the registered selects), grant 69.2 ps against 75; the
  hold out at 149.2 ps after the edge from a flop and 171.9 ps from the recovery unit's hold
  (in at 100), the clear at 185.3 and 173.5 ps, against 200 (was 330.9 and about 290)
  (``make BUILD=build-hmr3 synth-dl_hmr``, through delays printed by its timing step).
- ``dl_data_router``: scratchpad decode as one equality on address bits 31:17, in a module
  of its own (``dl_spm_range_gate``) that synthesis keeps apart, the held request loaded in
  every idle cycle. +10.6 ps (was -28.8 ps).
- ``dl_spm``: one precomputed priority order of the arbiter's categories, parallel masked
  searches, the category gates and one AND-OR into each bank's grant, the OR over the banks;
  the arbiter and that OR kept apart in synthesis. -151.3 ps (was -203.5 ps, and -343.4 ps
  before the arbiter's rework).
- ``dl_fabric_slv``: its lanes' requests leave from a lane stage per engine, one module shared
  by both engines. +128.8 ps (+123.9 before the shared module).

Added along the loop, the misses that remain (151 ps in the arbiter; the data router now has
10.6 ps to spare, ``dl_hmr`` 49.5 ps on the request, 5.8 on the grant and 14.7 on the hold and
clear) are well within what the core's spare 424.5 ps absorbs (before these changes the misses
were 131 ps at the hold, 34 in ``dl_hmr``, 29 in the router and 204 in the arbiter, within a few
ps of zero). That is an estimate from unit runs without wires; the cluster's third run
(*The cluster as one design*) timed the RTL before these last changes. The recovery unit's hold
of an outvoted member, which ``dl_cluster`` ORed in after ``dl_hmr``, now enters ``dl_hmr``'s
hold gate, so the hold path's budgets add up (``dl_recovery`` out by 100, ``dl_hmr`` out by
200; ``syn/constraints.sdc``).

Limits of these figures
~~~~~~~~~~~~~~~~~~~~~~~

- Before placement: ideal clocks, no wire delay, no repair buffering. A unit that passes here
  with little margin may fail after placement.
- abc maps every path for the target period; it sees neither the input and output delays nor
  the shorter budget of a through path. Such a path can come out as a ripple chain (an
  increment's carry, for example) where a mapping aware of the port budgets would build a
  tree; the figures are those of this netlist, and the fixes are in the RTL either way.
- The 30 % port budget is the same for every port. A port driven straight from a register in
  the neighbour (the arbitration settings from ``dl_cluster_ctrl``, for example) is timed as if
  it arrived late; a port that the neighbour drives through a long combinational path is
  timed as if it arrived early.
- The memory macros have one Liberty view at typical conditions, used at the slow corner too.
- The timing step of ``dl_hmr`` takes about 7.5 minutes: the worst path per kind searches from
  and to every port of a unit with many thousand ports.

Board-mgmt synthesis
--------------------

``make synth-bm-<unit>`` (the recipe of ``make synth-<unit>`` at ``Preset = 1``, board-mgmt;
``make SYN_THREADS=2 synth-bm-<unit>``, one unit after the other, smallest first, in
``build/syn-bm/<unit>/``), 2026-12-19, on a machine shared with other builds and a cluster
synthesis (load average 20 to 47 on 8 processors), so the times are those of a loaded machine
(``dl_l0``: 7 min 48 s here against 1 min 7 s at flow-offload on a quieter one;
``dl_fabric_mst`` 26 min 52 s against 3 min 39 s). Slow corner, before placement, the same SDC
as flow-offload. Slack is the worst setup slack in ps; "failing" the
endpoints with negative slack out of all timed endpoints. The rows of ``dl_data_router``,
``dl_cluster_ctrl``, ``dl_debug``, ``dl_recovery`` and ``dl_hmr`` are runs of 2026-12-20 with
the constraints as they stand (``make SYN_THREADS=2 synth-bm-<unit>`` under the synthesis lock,
load 4 to 6; reports in ``build/syn-bm/<unit>/report.txt``; ``dl_recovery`` after the recovery
unit's change to the helper flag of the report's own cycle); the others are the runs of
2026-12-19 against the SDC before its minimum delays and the grant loop through
``dl_recovery`` and ``dl_debug``.

====================  ======  ========  =====  =================  ======  ========  ========  =====
unit top              cells   area um2  flops  macros             slack   failing   P0 cells  time
====================  ======  ========  =====  =================  ======  ========  ========  =====
``dl_data_router``    560     72        80     none               -40.9   2/332     562       0:18
``dl_cluster_ctrl``   1,870   248       298    none               +925.3  0/794     2,412     0:15
``dl_core_alu``       2,048   216       0      none               +169.0  0/32      2,048     1:38
``dl_debug``          3,193   449       565    none               -44.8   73/1117   3,509     0:25
``dl_periph_xbar``    6,670   803       300    none               +354.6  0/1074    10,423    6:23
``dl_wq``             6,975   1,031     1,315  none               +954.0  0/1841    15,413    12:36
``dl_fabric_slv``     12,637  1,733     2,285  none               +122.8  0/2772    12,704    3:59
``dl_event``          12,870  1,718     1,608  none               +851.4  0/2970    21,437    5:07
``dl_core_frontend``  15,929  1,954     1,774  none               +661.6  0/2505    31,396    9:08
``dl_l0``             17,463  2,501     3,135  none               +550.5  0/3304    11,754    7:48
``dl_fabric_mst``     22,726  3,002     3,180  none               +193.8  0/4589    45,680    26:52
``dl_l1``             12,464  2,366     2,009  2 fakeram7_128x64  +530.5  0/2551    75,906    2:04
``dl_spm``            12,748  2,823     851    4 fakeram7_256x32  +50.3   0/1727    78,225    5:38
``dl_core``           96,241  11,605    8,008  none               +35.2   0/13070   126,354   28:48
``dl_recovery``       52,114  6,692     5,630  none               -80.2   80/11042  152,950   2:50
``dl_dma``            48,042  6,606     8,642  none               +991.6  0/10228   188,274   5:11
``dl_hmr``            39,653  3,800     765    none               -28.9   1/7307    77,122    2:35
====================  ======  ========  =====  =================  ======  ========  ========  =====

"P0 cells" is the unit's flow-offload row of *Results*; "time" the wall-clock time of the
target in minutes and seconds. The earlier runs all meet timing. Of the runs of 2026-12-20
four fail, on the same classes as at flow-offload (*Critical paths*):

- ``dl_data_router`` -40.9 ps: ``core_req_i[61]`` (in at 540) through the scratchpad range
  gate to ``spm_req_valid_o`` (due by 650), 3 levels, 150.9 ps against 110; and ``spm_gnt_i``
  -> ``core_gnt_o`` -0.5 ps (one OR2).
- ``dl_debug`` -44.8 ps, 73 endpoints: ``lane_req_valid_i`` through the merge's choice, its
  buffers and the request multiplexer to ``spm_req_o``, 4 levels, 194.8 ps against 150.
- ``dl_recovery`` -80.2 ps, 80 endpoints: ``grp_req_valid_i`` through AND4, AO21 and AND2 to
  ``rtr_req_valid_o``, 3 levels, 120.2 ps against 40; the request fields through AND2, AO21
  and a buffer to ``rtr_req_o`` (-68.4 ps, 73 endpoints); ``rec_hold_o``, ``rec_clear_o`` and
  ``rec_member_hold_o`` from their flops (-51.2, -36.8 and -31.3 ps against 100);
  ``rtr_gnt_i`` -> ``grp_gnt_o`` (-12.0 ps, 47 ps against 35).
- ``dl_hmr`` -28.9 ps, one endpoint: the pair's full check from core 1's data cancel into the
  slot's data cancel, 14 levels, as in the run before (below). The grant loop's bits, now in
  the SDC, meet their budgets: the request out at 446.5 ps against 500, the grant at 1,481.7
  against 1,500, the hold at 187.7 against 200. The timing step now runs to its summary line.

``dl_l0`` and ``dl_wq`` have no macro at board-mgmt: the L0's 256 B data array (2,048 bits),
the work queues' descriptors and, in the DMA, each channel's 32 x 64 reorder buffer are at or
under the RAM wrappers' limit of 4,096 bits (*Common cells*, dl_ram_1p and dl_ram_1r1w), so
they are flops; that is why ``dl_l0`` has more cells here (3,135 flops) than at flow-offload
(1,649 flops and a ``fakeram7_128x64``).

``dl_hmr`` (``make SYN_THREADS=1 synth-bm-dl_hmr``, 2026-12-19, on the RTL with the clear
gate's own clear flop and the compare chain's budgets, the release in at 1800 ps; report
``build/syn-bm/dl_hmr/report.txt``) misses by -76.9 ps, 9 failing endpoints of 7,287, and the
target fails: besides the negative slack, its timing step stopped in a script of named paths
that the SDC's budgets have since replaced (OpenSTA ``Error: stoi``; at board-mgmt the recovery
unit's group ports are one bit wide, ``rec_hold_i`` and ``rec_clear_i`` without an index, which
its ``rec_hold_i[*]`` patterns assumed), so no summary line was written; the figures are
from the report's sections written before it. Two classes: core 2's hold and clear (-68.5 and
-76.9 ps: core 2 is in the triple alone, so the hold and clear gates' membership flop had the
D input of the triple's mode register, synthesis merged the two, and the gates sat behind the
mode register's buffer tree: ``triple_active_o``, BUF, INV, BUF, AO221); and the pair's full
check from core 1's data cancel (in at 1000 ps) into the slot's data cancel (due by 1700;
-73.9 ps, 16 levels: abc built the check's OR over the bundle as chains of OR4 and OR5 cells),
into the slot's fetch valid and flush (-32.5), the debug handshakes and kill (-3.9, -3.2; those
keep the 30 % budget) and ``group_nomajority_o`` (-12.5). The first class is fixed in the RTL
since (the membership flops inside the kept gate modules, *Redundancy unit*, Hold and clear),
and run again (``make SYN_THREADS=1 BUILD=build/bm2 synth-bm-dl_hmr``, same day,
report ``build/bm2/syn-bm/dl_hmr/report.txt``, the timing step stopping at the same place):
core 2's hold and clear now meet the 200 ps (+12.3 and +29.1 ps, as the other cores), and one
endpoint fails, -28.9 ps of 7,307: core 1's data cancel into the slot's data cancel, 14 levels
(five OR4 and two OR5 cells of the check in a chain); the other check-gated outputs meet by
34.2 ps or more, the compare flags by 69.8 ps or more. The second class is not fixed: the
check's OR needs the same treatment as the request gate (a kept module, or the late cancel and
wake bits ORed in last). The first run, before the fix: 39,854 cells, 755 flip-flops, -76.9 ps,
9 failing endpoints.
The storage of the three largest units at board-mgmt was also read from the elaborated design (Yosys
``read_slang --keep-hierarchy``, ``proc``, ``opt -full``, ``stat -width`` at ``Preset = 1``;
storage bits are flip-flop bits plus the arrays that synthesis turns into flops; an analysis
run by hand, not a make target):

- ``dl_core``: 8,143 storage bits. The CSR unit holds 2,523 of them: mcycle, minstret and the
  eight HPM counters are 64 bits each (640 bits), and beside each the sums V + 1 and V + 2
  (V + 1 to V + 4 for minstret) are kept in registers (1,408 bits), with 53 adders of 63 or 64
  bits to build them, for timing. Next: the register file 992 bits (31 x 32), EX 768, LSU 695,
  issue 676, align stage 584, BTB 504, return stack 258, BHT 256.
- ``dl_dma`` (one channel): 8,806 storage bits: the channel's reorder buffer 2,048 (32 x 64,
  flops under the 4,096-bit limit), its W FIFO 1,460, the register target 1,050, the
  descriptor FIFO 736, the scratchpad port engine's operation and read-data FIFOs 1,148
  (two ports), the row generators' FIFOs 572.
- ``dl_recovery`` (one backup set): 5,633 storage bits, of which the backup set 4,928 (the
  register-file, PC and CSR words with their check bits, 50 CSR encoders and 16 check
  decoders) and the replay log 569.

Layout
------

Plan. The requirements' layout is of the board-mgmt configuration, whole or, past 40,000 cells, unit
by unit from one configuration and one SDC, a repeated unit once. The unit tops synthesized at
board-mgmt (*Board-mgmt synthesis*) add up to 84,964 cells (without the parts of the core timed
alone) before the core, the DMA, the recovery unit, the scratchpad, the L1 and the redundancy unit,
so ``make pnr`` lays out unit by unit: every unit top of ``SYN_UNITS`` once (the three cores are one
``dl_core``, the three L0s one ``dl_l0``), smallest first, with the one ``syn/config.mk`` and
``syn/constraints.sdc`` (clk_core 2500 ps, clk_fabric 2000 ps, maximum and minimum delays on
every port, the grant-loop budgets where a unit has those ports). The tool notes give about
30,000 cells routed in an hour on this machine and 18 GB for 60,000 cells; with the board-mgmt figures every unit synthesized but
three is under 23,000 cells, so each of those is one run. ``dl_recovery`` (51,152 cells: its one backup
set of 4,928 bits in flops with its encoders and check decoders) and ``dl_dma`` (48,042 cells: one
channel, its 32 x 64 reorder buffer and FIFOs in flops) are past one run's 30,000 cells at
board-mgmt (sizes above); so is ``dl_core`` (96,241 cells; its storage above). What would make them
smaller is listed in *Known issues*; no unit RTL was changed.

Runs with the constraints and flow settings as they stand, one layout at a time, in the
background, ``make SYN_THREADS=4 pnr-<unit>`` after ``rm -rf build/pnr/<unit>``, on
2026-12-20 (machine load 4 to 6), on the tree with the cluster control's change to its host
interrupt sources. Each line is the check's (``syn/pnr_check.py``): cells are standard cells
with tap cells, without fill; utilization of the core area; slack per corner from the flow
hook's report. Hold at both corners now covers the ports (*Constraints*, Port delays).

``dl_cluster_ctrl``: passes
  ``pnr dl_cluster_ctrl: 1875 cells, 0 macros, 211.8 um2, utilization 43.0 %, WC setup +944.9
  hold +21.8 ps, BC setup +974.4 hold +23.9 ps, unrouted nets 0, DRC violations 0, 5 min OK``.
  Clock-tree synthesis found 7 endpoints short of the 10 ps hold margin and inserted 2 hold
  buffers; the detailed route needed six passes (324, 37, 13, 1, 1 and 0 violations).

``dl_data_router``: misses setup at WC
  ``pnr dl_data_router: 518 cells, 0 macros, 66.2 um2, utilization 38.4 %, WC setup -49.5
  hold +14.4 ps, BC setup +20.5 hold +13.1 ps, unrouted nets 0, DRC violations 0, 4 min
  FAIL``. The worst path is the grant loop's request: ``core_req_i[67]`` (an address bit, in at
  540 ps after the reference flop's clock) through the range gate (NOR3, AND5, AND4) to
  ``spm_req_valid_o`` (due by 650), 159.6 ps against the router's 110; the next is
  ``spm_gnt_i`` -> ``core_gnt_o`` (one OR2, -2.9 ps against 40). Both are the router's shares
  of the loop (*Critical paths*); the mend is in the RTL (the range decode off the request
  valid's path) or in a split of the loop that gives the router more, not in the flow. Hold
  meets at both corners.

How the constraints and the flow settings got there (same day, same targets): the data
router's first layout with the minimum delays relative to the edge at the clock port stopped
in clock-tree synthesis (hold repair out of its buffer allowance, *Constraints*, Port delays,
Reference); the cluster control's layout against those constraints passed (``pnr
dl_cluster_ctrl: 2077 cells, 0 macros, 226.6 um2, utilization 46.0 %, WC setup +915.3 hold
+2.7 ps, BC setup +961.2 hold +6.7 ps, unrouted nets 0, DRC violations 0, 6 min OK``). With
the reference flop and a hold margin of 0 the data router gave the line above and the cluster
control failed hold at WC by 1.0 ps (``WC setup +944.4 hold -1.0 ps, BC setup +974.2 hold +9.7
ps``, 1,873 cells): the removal check of ``rst_ni`` at ``irq_host_o``'s flop, whose clock
arrives 9.5 ps after the reference flop's, with a removal time of 44.9 ps at WC; the flow's
hold repair had met it on the estimated parasitics of global route, and the detailed route
took the last ps. The repair now aims at 10 ps (``HOLD_SLACK_MARGIN``, ``syn/config.mk``).

The other thirteen unit tops of ``PNR_UNITS`` were not laid out, so ``make pnr`` has not run
and the board-mgmt layout is not signed off.

Earlier runs, against the SDC before the minimum delays (each port's minimum equal to its
maximum, so no hold check at a port could fail), ``make SYN_THREADS=2 pnr-<unit>``,
``BUILD=build``, on 2026-12-19, on the machine loaded as above (a detailed-route process of two
threads got about a fifth of a processor):

``dl_data_router``, first run, with the flow's default port buffers (before ``DONT_BUFFER_PORTS``)
  ``pnr dl_data_router: 961 cells, 0 macros, 98.2 um2, utilization 57.0 %, WC setup -38.5
  hold +119.2 ps, BC setup +33.8 hold +53.9 ps, unrouted nets 0, DRC violations 0 ... FAIL``.
  The flow took about 25 minutes (16:28 to 16:53 UTC, detailed route 157 violations after its
  first pass, none after the second); the check was then run on a rerun of the flow's final
  report (3 minutes), after a fix to the hook, which had first reported the worst path of the
  first path group instead of the worst of all. The setup miss at WC is the request valid
  from ``core_req_i`` through the input buffer (27 ps), the range gate and the output buffer
  (27 ps) to ``spm_req_valid_o``, at 690.6 ps against its 650 ps budget; after clock-tree
  synthesis the resizer had brought it from -54.7 ps to -40.6 ps. 448 of the cells are the
  resizer's buffers, most of them the port buffers. This run led to ``DONT_BUFFER_PORTS``
  (*Running it*).

``dl_cluster_ctrl``, with ``DONT_BUFFER_PORTS``: passes
  ``pnr dl_cluster_ctrl: 2275 cells, 0 macros, 263.9 um2, utilization 43.2 %, WC setup +947.5
  hold +103.9 ps, BC setup +975.9 hold +47.1 ps, unrouted nets 0, DRC violations 0, 68 min
  OK``. 1,870 cells out of synthesis; the rest are tap cells, tie cells, the clock tree and 38
  repair buffers. The flow's own times (``flow.log``): 65.5 minutes in all, of which the
  detailed route 39.8 minutes (DRC violations 556, 50, 15 and 0 after its four passes) and the
  floorplan step 8.5 minutes; at most 1.6 GB resident (the detailed route). Worst
  setup path at WC: ``rsp_ready_i`` -> ``req_ready_o`` as before placement (+925.3 ps there).

``dl_data_router``, second run, with ``DONT_BUFFER_PORTS``: misses
  ``pnr dl_data_router: 516 cells, 0 macros, 64.8 um2, utilization 37.6 %, WC setup -9.5
  hold +118.7 ps, BC setup +55.9 hold +53.6 ps, unrouted nets 0, DRC violations 0, 16 min
  FAIL`` (the flow 13.7 minutes on the less loaded machine; detailed route 142, 1 and 0
  violations after its three passes). The miss is the same path, ``core_req_i`` through the
  range gate to ``spm_req_valid_o``, at 659.5 ps against 650: the unit misses the same budget by
  0.9 ps before placement (*Board-mgmt synthesis*), and wires and the slow corner's real
  slews add the rest. Best figure after two attempts: -9.5 ps at WC. The fix belongs in the
  RTL (the range gate's three levels) or in the budgets that add up along the grant loop
  (``dl_hmr``'s request out by 500 ps); neither is this work's to change.

Gate-level checks
-----------------

Both requirements' checks on the synthesized board-mgmt netlist, one top-level test and the
start from X in Icarus, need the cluster's netlist at ``Preset = 1``. Neither has run.

``make SYN_THREADS=2 SYN_ABC_AREA_UNITS="dl_l1 dl_cluster" synth-bm-dl_cluster`` (the
cluster's hierarchical synthesis of ``syn/config.mk`` at board-mgmt) ran from 16:29 to 17:04
UTC on 2026-12-19, 35 minutes (8 min 43 s of processor time: the loaded machine gave it a
quarter of a processor), at most 1.5 GB resident, and was still in Yosys's coarse
passes (before abc's mapping) when it was stopped: the machine's available memory had fallen
to 13 MB, taken by other builds and a flow-offload cluster synthesis, and this
run was the one that could be given up. The flow-offload runs of the same target took 1 h 13
min and 1 h 14 min of synthesis with one thread (*The cluster as one design*), so it was not
started again before the deadline.

What is built for the start from X (``make gate-x``, *Running it*): ``dv/gate/gate_ports.sv``
runs under Verilator and gives the board-mgmt port widths (slave request 227 bits, response
84; master request 231, response 88; APB request 74, response 34; 64 interrupt lines; one group
slot with a 4-bit fault code) and the control bits' positions; the platform's ``*RVT*.v``
models, ``empty.v`` and the macro models compile in Icarus 13 (checked with a unit's netlist,
``dl_data_router``'s at board-mgmt, as a compile check only; Icarus warns that the flip-flops'
``ifnone`` edge paths of the specify blocks are not supported, which leaves delays only).
``dv/gate/tb_gate_x.v`` has run only against a stand-in written by hand for the
purpose (a ``dl_cluster_lint`` with the same ports whose slave ``aw_ready`` comes from a flop
that reset sets to X or to 0, the other outputs 0): it failed with the X, naming the bit, and
passed with the 0. It has not run on a netlist.

What one top-level test on the netlist needs: the top-level bench (``dv/top/tb_top.sv``)
instantiates ``dl_cluster`` with its struct ports and reads internal signals that a netlist
does not keep under those names (each core's gated clock and commit trace for the comparison
with Spike, the fault-injection interface, the unit probes). A netlist test needs a module
``dl_cluster`` that wraps the netlist's ``dl_cluster_lint`` (the struct ports cast to its
vectors), a build of the bench without the trace monitor, the injection interface and the
probes, and a test that checks at the ports only (host accesses through the slave port and the
APB port against the C++ cluster model, for example a work-queue push and pop, or a program
whose result the host reads from the scratchpad); the bench uses DPI and Verilator, so the cells
go in as Verilog models that Verilator accepts (the flow notes: Yosys reads the Liberty files
with ``read_liberty -ignore_miss_func``, maps and flattens the netlist and writes it). None of
this is built.
