# Dunlin-CC timing constraints: one SDC for every unit top and for the cluster top, read by
# OpenSTA (make synth) and by the OpenROAD flow (make pnr). Times in ps, capacitance in fF (the
# units of the ASAP7 standard-cell Liberty files).
#
# Clocks, from the requirements: clk_core 400 MHz, clk_fabric 500 MHz, asynchronous to each
# other. A unit's clk_i (or the cluster's clk_core_i) is clk_core; clk_fabric_i is clk_fabric.
# A unit without a clock port (a combinational leaf such as the ALU) is timed against a virtual
# clk_core.
#
# Ports: every port but the clocks has a delay. The clk_fabric ports are the AXI and APB port
# front-ends (mst_*, slv_*, apb_*) and the fabric reset; all others belong to clk_core.
#   - Input and output delays of 30 % of the port's clock period. At unit level the ports are
#     internal boundaries between pipeline stages of neighbouring units; the budget leaves the
#     neighbour 30 % of the cycle for its own logic after its register (inputs) or before its
#     register (outputs), and this unit 70 %; a path straight through the unit (input to
#     output) gets 40 %. A combinational unit (the ALU) has only such through paths: 40 % of the
#     cycle for the unit, 60 % for its parent's registers and multiplexers around it, which the
#     parent's run (dl_core) times as one stage. At the cluster top the same budget stands for
#     the integrator's logic at the AXI, APB and interrupt ports.
#   - Inputs are driven by a BUFx2 cell, outputs drive 2 fF (about two gate inputs).
#
# Exceptions, each with its reason:
#   - Paths between clk_core and clk_fabric: set_max_delay of one period of the capturing clock,
#     ignoring clock latency (OpenSTA's form of -datapath_only). Every crossing goes through the
#     common cells (dl_fifo_async, dl_cdc_handshake, dl_sync): a gray pointer or handshake level
#     into the first synchronizer flop, and the storage (or held source register) to the
#     destination's read multiplexer. The common-cells document requires these paths to be
#     shorter than one destination clock period, so that the storage entry, written one source
#     edge before its pointer leaves, is settled when the synchronized pointer lets it be read.
#     The two clocks have no phase relation, so an edge-to-edge setup check between them has no
#     meaning; the maximum delay replaces it.
#   - Hold between clk_core and clk_fabric: false path. With asynchronous clocks there is no
#     hold relation; the synchronizer flop resolves whatever arrives.
#   - Paths to the core's commit trace (trace_o of dl_core, a unit top only): false path. The
#     trace is a verification port; dl_cluster leaves it open, so its logic (the trace copy of
#     an AMO result, for example) is removed there and never reaches silicon. The unit run
#     keeps the port only because the lint wrapper puts every port on a wrapper port.
#   - Path budgets of the scratchpad grant loop (below): a core's data request leaves the core,
#     crosses dl_hmr and dl_data_router to the bank arbiter of dl_spm, and the grant comes back
#     through the same units into the core's stall logic, all in one clk_core cycle. The 30 %
#     port budgets do not add up along that path, so the ports on it get arrival budgets that
#     do, in ps after the clock edge: the request out of the core by 300, out of dl_hmr by 500,
#     into the arbiter by 650; the grant out of the arbiter by 1350, out of the data router by
#     1425, into the core by 1500; the core has the rest of the cycle. The core's hold and
#     clear inputs gate its request as its last gate (no request may leave a held core); they
#     come from dl_hmr's registers through a few gates and are budgeted into the core by 200.
#     Each unit top that has such a port is timed against its budget instead of 30 %. The
#     slot's QoS class (a register of cluster control) travels with the request into the
#     arbiter and gets the request's budget at the data router's input. The slave port's lanes
#     reach the arbiter through the debug module's merge: their requests are due by 500 (from
#     registers, a few gates after a flop), their grants arrive by 1425.
#     dl_hmr: its hold and clear outputs are the core's hold_i and clear_i directly (the cluster
#     adds no gate), due by the core's 200; the recovery unit's hold and clear of a group and
#     its hold of an outvoted member alone, which reach them through one gate of dl_hmr, are
#     flops of dl_recovery, due out of it by 100 (clock to output and that flop's fanout) and
#     arriving at dl_hmr by 100: 100 + one gate of dl_hmr + the core's own gate add up to the
#     core's 300 for its request. At the cluster top the path is one path inside the design,
#     timed from the recovery unit's flop to the core's registers (syn/paths_dl_cluster.tcl
#     names it). The request and grant cross dl_hmr inside packed bundle ports that carry
#     slower fields too, so their through delays (200 and 75) are reported bit by bit by
#     syn/paths_dl_hmr.tcl, not set here.
#   - Path budgets of the compare chain (below): the redundancy unit compares every output of
#     a group's members in the cycle they leave the cores, and the result acts in that cycle:
#     as the pair's cancel and gating of the slot outputs (into the recovery unit's router
#     port, the data router, the bank's write and the L0 and debug module's handshakes) and as
#     the compare flags (group_mismatch, core_mismatch, group_nomajority) into the recovery
#     unit's trigger, which loads its sequence state, member holds and counters and defers the
#     main slot's access. The compared fields leave the cores from flops except the data cancel
#     and the wake, the compare's latest inputs; with 30 % on each side the core may present
#     them at 1750 ps while dl_hmr assumes 750, and dl_hmr may present its results at 1750
#     while the recovery unit, the data router, the L0 and the debug module assume 750. The
#     ports on the chain get arrival budgets that add up, in ps after the clock edge: the
#     core's data cancel and wake out by 1000 (into dl_hmr at 1000); dl_hmr's compare flags and
#     the slot's data cancel and wake out by 1700; dl_recovery takes the compare flags, the
#     group's cancel and the main slot's sleep at 1700 and gives its cancel toward the router
#     by 1900; the data router's cancel in at 1900 and out by 2000; the scratchpad's cancel in
#     at 2000, which leaves 500 ps to the banks' write rows and the macros' write enable. The
#     recovery unit's release of a group is decided by the same cycle's trigger (a mismatch in
#     the last restore beat restarts the sequence instead): group_release out of dl_recovery
#     by 1800 (one gate behind the compare flags) and into dl_hmr at 1800, 700 ps to its held,
#     lock and split-lock registers and the registered selects of an exit applied at the
#     release.
#     dl_hmr's bundle ports are packed: the budgets are set on the named bits (positions as in
#     syn/paths_dl_hmr.tcl). The slot outputs that the pair's check gates on their way to the
#     L0 and the debug module (fetch valid, kill, flush, debug handshakes) keep 30 %.
# No other exception: no false or multicycle path inside a clock domain.

set clk_core_period   2500
set clk_fabric_period 2000
set io_pct            0.30
set input_drive_cell  BUFx2_ASAP7_75t_R
set output_load       2.0

# ---- clocks ------------------------------------------------------------------------------------

set core_clk_port   [get_ports -quiet {clk_i clk_core_i}]
set fabric_clk_port [get_ports -quiet {clk_fabric_i}]

if {[llength $core_clk_port] > 0} {
  create_clock -name clk_core -period $clk_core_period $core_clk_port
} else {
  create_clock -name clk_core -period $clk_core_period
}
if {[llength $fabric_clk_port] > 0} {
  create_clock -name clk_fabric -period $clk_fabric_period $fabric_clk_port
}

# ---- ports -------------------------------------------------------------------------------------

set fabric_patterns {mst_* slv_* apb_* rst_fabric_ni}
set fabric_inputs   {}
set fabric_outputs  {}
if {[llength $fabric_clk_port] > 0} {
  set fabric_inputs  [get_ports -quiet $fabric_patterns -filter "direction == input"]
  set fabric_outputs [get_ports -quiet $fabric_patterns -filter "direction == output"]
}
set clock_ports   [concat $core_clk_port $fabric_clk_port]
set core_inputs   [all_inputs -no_clocks]
foreach p [concat $clock_ports $fabric_inputs] {
  set core_inputs [lsearch -all -inline -not -exact $core_inputs $p]
}
set core_outputs  [all_outputs]
foreach p $fabric_outputs {
  set core_outputs [lsearch -all -inline -not -exact $core_outputs $p]
}

set core_io_delay [expr {$io_pct * $clk_core_period}]
if {[llength $core_inputs] > 0} {
  set_input_delay $core_io_delay -clock clk_core $core_inputs
  set_driving_cell -lib_cell $input_drive_cell -pin Y $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay $core_io_delay -clock clk_core $core_outputs
  set_load $output_load $core_outputs
}

set fabric_io_delay [expr {$io_pct * $clk_fabric_period}]
if {[llength $fabric_inputs] > 0} {
  set_input_delay $fabric_io_delay -clock clk_fabric $fabric_inputs
  set_driving_cell -lib_cell $input_drive_cell -pin Y $fabric_inputs
}
if {[llength $fabric_outputs] > 0} {
  set_output_delay $fabric_io_delay -clock clk_fabric $fabric_outputs
  set_load $output_load $fabric_outputs
}

# ---- path budgets of the scratchpad grant loop -------------------------------------------------

# Arrival budgets in ps after the clk_core edge (see the header), per unit top: an input arrives
# at its budget; an output must be settled by its budget (output delay = period - budget). The
# unit comes from SYN_UNIT (make synth) or DESIGN_NICKNAME (the flow).
set grant_loop_budgets {
  dl_core        {in  {data_gnt_i 1500 hold_i 200 clear_i 200}
                  out {data_req_valid_o 300 data_req_o* 300}}
  dl_data_router {in  {core_req_valid_i 500 core_req_i* 500 qos_class_i* 500 spm_gnt_i 1350}
                  out {spm_req_valid_o 650 spm_req_o* 650 core_gnt_o 1425}}
  dl_spm         {in  {req_valid_i* 650 req_i* 650}
                  out {gnt_o* 1350}}
  dl_fabric_slv  {in  {lane_gnt_i* 1425}
                  out {lane_req_valid_o* 500 lane_req_o* 500}}
  dl_hmr         {in  {rec_hold_i* 100 rec_clear_i* 100 rec_member_hold_i* 100}
                  out {core_hold_o* 200 core_clear_o* 200}}
  dl_recovery    {in  {}
                  out {rec_hold_o* 100 rec_clear_o* 100 rec_member_hold_o* 100}}
}
set budget_unit ""
foreach var {SYN_UNIT DESIGN_NICKNAME} {
  if {$budget_unit eq "" && [info exists ::env($var)]} {
    set budget_unit $::env($var)
  }
}
if {[dict exists $grant_loop_budgets $budget_unit]} {
  set unit_budgets [dict get $grant_loop_budgets $budget_unit]
  foreach {pattern budget} [dict get $unit_budgets in] {
    set ports [get_ports $pattern]
    set_input_delay $budget -clock clk_core $ports
  }
  foreach {pattern budget} [dict get $unit_budgets out] {
    set ports [get_ports $pattern]
    set_output_delay [expr {$clk_core_period - $budget}] -clock clk_core $ports
  }
}

# ---- clock-domain crossings --------------------------------------------------------------------

if {[llength $fabric_clk_port] > 0} {
  set_max_delay $clk_fabric_period -ignore_clock_latency \
    -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_max_delay $clk_core_period -ignore_clock_latency \
    -from [get_clocks clk_fabric] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_false_path -hold -from [get_clocks clk_fabric] -to [get_clocks clk_core]
}

# ---- verification-only ports ---------------------------------------------------------------------

set trace_ports [get_ports -quiet trace_o*]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}

# ---- path budgets of the compare chain ---------------------------------------------------------

# Arrival budgets in ps after the clk_core edge (see the header), per unit top, as for the grant
# loop. A pattern that matches no port is an error, so that a renamed port cannot drop its
# budget.
set compare_chain_budgets {
  dl_core        {in  {}
                  out {data_cancel_o 1000 wake_o 1000}}
  dl_hmr         {in  {group_release_i* 1800}
                  out {group_mismatch_o* 1700 core_mismatch_o* 1700 group_nomajority_o* 1700}}
  dl_recovery    {in  {group_mismatch_i* 1700 core_mismatch_i* 1700 group_nomajority_i* 1700
                       grp_cancel_i* 1700 slot_sleep_i* 1700}
                  out {rtr_cancel_o* 1900 group_release_o* 1800}}
  dl_data_router {in  {core_cancel_i 1900}
                  out {spm_cancel_o 2000}}
  dl_spm         {in  {cancel_i* 2000}
                  out {}}
}
if {[dict exists $compare_chain_budgets $budget_unit]} {
  set unit_budgets [dict get $compare_chain_budgets $budget_unit]
  foreach {pattern budget} [dict get $unit_budgets in] {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "constraints.sdc: compare-chain budget: no input port $pattern"
    }
    set_input_delay $budget -clock clk_core $ports
  }
  foreach {pattern budget} [dict get $unit_budgets out] {
    set ports [get_ports -quiet $pattern]
    if {[llength $ports] == 0} {
      error "constraints.sdc: compare-chain budget: no output port $pattern"
    }
    set_output_delay [expr {$clk_core_period - $budget}] -clock clk_core $ports
  }
}

# dl_hmr's bundles: bit b of field f of core (or slot) i is port bit i * 1840 + offset(f) + b
# (core_out_t of dl_hmr_pkg, first field most significant): data_cancel 1730, wake 0.
# syn/paths_dl_hmr.tcl fails when the port width differs from 1840.
if {$budget_unit eq "dl_hmr"} {
  set hmr_width 1840
  set hmr_n [llength [get_ports -quiet {core_hold_o[*]}]]
  set hmr_late_in {}
  set hmr_late_out {}
  for {set i 0} {$i < $hmr_n} {incr i} {
    foreach b {1730 0} {
      lappend hmr_late_in [get_ports "core_out_i\[[expr {$i * $hmr_width + $b}]\]"]
      lappend hmr_late_out [get_ports "slot_out_o\[[expr {$i * $hmr_width + $b}]\]"]
    }
  }
  if {$hmr_n == 0 || [llength $hmr_late_in] != 2 * $hmr_n} {
    error "constraints.sdc: compare-chain budget: dl_hmr bundle bits not found"
  }
  set_input_delay 1000 -clock clk_core $hmr_late_in
  set_output_delay [expr {$clk_core_period - 1700}] -clock clk_core $hmr_late_out
}
