# Dunlin-CC timing constraints: one SDC for every unit top and for the cluster top, read by
# OpenSTA (make synth) and by the OpenROAD flow (make pnr). Times in ps, capacitance in fF (the
# units of the ASAP7 standard-cell Liberty files).
#
# Clocks, from the requirements: clk_core 400 MHz, clk_fabric 500 MHz, asynchronous to each
# other. A unit's clk_i (or the cluster's clk_core_i) is clk_core; clk_fabric_i is clk_fabric.
# A unit without a clock port (a combinational leaf such as the ALU) is timed against a virtual
# clk_core.
#
# Ports: every port but the clocks has a maximum and a minimum delay. The clk_fabric ports are
# the AXI and APB port front-ends (mst_*, slv_*, apb_*) and the fabric reset; all others belong
# to clk_core.
#   - Maximum: 30 % of the port's clock period. At unit level the ports are internal boundaries
#     between pipeline stages of neighbouring units; the budget leaves the neighbour 30 % of the
#     cycle for its own logic after its register (inputs) or before its register (outputs), and
#     this unit 70 %; a path straight through the unit (input to output) gets 40 %. A
#     combinational unit (the ALU) has only such through paths: 40 % of the cycle for the unit,
#     60 % for its parent's registers and multiplexers around it, which the parent's run
#     (dl_core) times as one stage. At the cluster top the same budget stands for the
#     integrator's logic at the AXI, APB and interrupt ports. The path budgets below replace
#     the maximum on the ports they name.
#   - Minimum of an input: 25 ps. An input comes from a flop of the neighbour, directly or
#     through its gates, and cannot change before that flop's clock to output: at the fast
#     corner (BC) the ASAP7 flops take 29.3 ps (DFFHQNx1, QN), 34.1 ps (DFFASRHQNx1) and
#     43.6 ps (DFFHQx4) from the clock into a light load, so 25 ps is below the fastest.
#   - Minimum of an output: -15 ps, minus the receiver's hold requirement: the receiving flop
#     needs the old value 6.7 to 9.1 ps after the edge at BC and 13.1 to 15.1 ps at the slow
#     corner (WC) for the same three cells, so an output may not change before 15 ps.
#   - Reference: every port delay is relative to the clock's arrival at one flip-flop of the
#     unit (-reference_pin, the clock pin of the first flip-flop by name that the clock port
#     drives directly), not to the edge at the clock port. In the cluster a unit's neighbours
#     sit on the same balanced clk_core (or clk_fabric) tree, so the neighbour's flop sees the
#     edge when this unit's flops do; the budgets are in ps after that edge. Before clock-tree
#     synthesis (make synth) the clocks are ideal and the reference changes nothing. In a
#     layout, with the delays relative to the clock port instead, every input-to-flop path
#     would have to make up this unit's clock insertion delay in hold buffers (50 ps at BC and
#     100 ps at WC in the data router) for a skew that the balanced tree does not have, and
#     every flop-to-output path would lose that delay from its budget. The skew inside the unit
#     against the reference flop is still timed.
#   - Inputs are driven by a BUFx2 cell, outputs drive 2 fF (about two gate inputs).
#
# Exceptions, each with its reason:
#   - Paths between clk_core and clk_fabric, both directions: set_max_delay of the shorter of
#     the two periods (2000 ps), ignoring clock latency (OpenSTA's form of -datapath_only).
#     Every crossing goes through the common cells (dl_fifo_async, dl_cdc_handshake, dl_sync):
#     a gray pointer or handshake level into the first synchronizer flop, and the storage (or
#     held source register) to the destination's read multiplexer. A gray pointer is read
#     correctly only while the skew between its bits is under one source period: with a bound
#     of 2500 ps into clk_core, bit 0 could change at fabric edge t on a 2300 ps path and bit 1
#     at t + 2000 on a 100 ps path, and a core edge between t + 2100 and t + 2300 would sample
#     the code of a pointer two steps ahead, so that the read side takes an entry not yet
#     written. Every bit's path under one source period bounds that skew; the storage path
#     under one destination period lets the entry, written one source edge before its pointer
#     leaves, settle before the synchronized pointer lets it be read. The shorter period meets
#     both in either direction. The two clocks have no phase relation, so an edge-to-edge setup
#     check between them has no meaning; the maximum delay replaces it.
#   - Hold between clk_core and clk_fabric: false path. With asynchronous clocks there is no
#     hold relation; the synchronizer flop resolves whatever arrives.
#   - Paths to the core's commit trace (trace_o of dl_core, a unit top only): false path. The
#     trace is a verification port; dl_cluster leaves it open, so its logic (the trace copy of
#     an AMO result, for example) is removed there and never reaches silicon. The unit run
#     keeps the port only because the lint wrapper puts every port on a wrapper port.
#   - Path budgets of the scratchpad grant loop (below): a core's data request leaves the core
#     and reaches the bank arbiter of dl_spm, and the grant comes back into the core's stall
#     logic, all in one clk_core cycle. The 30 % port budgets do not add up along that path, so
#     the ports on it get arrival budgets, as maximum delays in ps after the clock edge, that
#     do; each unit's share is what its logic on the path is:
#       request: out of dl_core by 300; dl_hmr (the slot select and the kept request gate) out
#       by 500; on a main slot (g < NumCores/2) through dl_recovery's replay log (one 2:1
#       select by its flops) out by 540; dl_data_router (the scratchpad range decode, three
#       levels) out by 650 into the arbiter. The slot's QoS class (a register of cluster
#       control) travels with the request and is budgeted as it at the data router's input.
#       grant: out of dl_spm by 1350 (700 ps for the arbiter); dl_data_router (one OR) out by
#       1390; on a main slot dl_recovery (one 2:1 select by its flops) out by 1425; dl_hmr (the
#       fan-out select) out by 1500 into the core, which has the rest of the cycle.
#     A helper slot's request passes from dl_hmr straight to its data router, and its grant
#     back: it arrives at the router at 500, before the router's 540, and leaves it by 1390,
#     before dl_hmr's 1425, so the main slots' budgets cover it.
#     Slave lanes: out of dl_fabric_slv by 500 (from its lane stage, a few gates after a flop);
#     lane 0 through the debug module's merge (dl_debug's lane and spm ports: a 2:1 select on
#     the request, an AND on the grant) into the arbiter at 650, its grant out of the merge by
#     1425; lane 1 goes straight to the arbiter (in at 500, grant at 1350), within the same
#     budgets.
#     Hold and clear: the core's hold_i and clear_i gate its request as its last gate (no
#     request may leave a held core), in by 200; dl_hmr's core_hold_o and core_clear_o drive
#     them directly, due by 200; the recovery unit's hold and clear of a group and its hold of
#     an outvoted member alone, which reach them through one gate of dl_hmr, are flops of
#     dl_recovery, due out of it by 100 (clock to output and that flop's fanout) and arriving
#     at dl_hmr by 100: 100, one gate of dl_hmr to 200 and the core's own gate to 300 add up
#     to the core's budget for its request.
#     At the cluster top the loop is one path inside the design (syn/paths_dl_cluster.tcl
#     names it).
#   - Path budgets of the compare chain (below): the redundancy unit compares every output of
#     a group's members in the cycle they leave the cores, and the result acts in that cycle:
#     as the pair's cancel and gating of the slot outputs (into the recovery unit's router
#     port, the data router, the bank's write and the L0 and debug module's handshakes) and as
#     the compare flags (group_mismatch, core_mismatch, group_nomajority) into the recovery
#     unit's trigger, which loads its sequence state, member holds and counters and defers the
#     main slot's access. The compared fields leave the cores from flops except the data cancel
#     and the wake, the compare's latest inputs. The ports on the chain get arrival budgets
#     that add up, in ps after the clock edge: the core's data cancel and wake out by 1000
#     (into dl_hmr at 1000); dl_hmr's compare flags and the slot's data cancel and wake out by
#     1700; dl_recovery takes the compare flags, the group's cancel and the main slot's sleep
#     at 1700 and gives its cancel toward the router by 1900; the data router's cancel in at
#     1900 and out by 2000; the scratchpad's cancel in at 2000, which leaves 500 ps to the
#     banks' write rows and the macros' write enable. The recovery unit's release of a group
#     is decided by the same cycle's trigger (a mismatch in the last restore beat restarts the
#     sequence instead): group_release out of dl_recovery by 1800 (one gate behind the compare
#     flags) and into dl_hmr at 1800, 700 ps to its held, lock and split-lock registers and the
#     registered selects of an exit applied at the release. The slot outputs that the pair's
#     check gates on their way to the L0 and the debug module (fetch valid, kill, flush, debug
#     handshakes) keep 30 %.
#   - dl_hmr's bundle ports are packed (core_out_t and core_in_t of dl_hmr_pkg): the budgets of
#     both blocks are set on the named bits, by field position (below); the run fails when a
#     bundle's width differs from the one the positions were taken from.
#   - A budget that is missed is negative setup slack: make synth-<unit> fails on it, and make
#     pnr through its slack check. A budget pattern that matches no port is an error, so that a
#     renamed port cannot drop its budget.
# No other exception: no false or multicycle path inside a clock domain.

set clk_core_period   2500
set clk_fabric_period 2000
set io_pct            0.30
# Minimum delays (see the header): an input no earlier than the neighbour flop's clock to output
# at BC, an output held for the receiving flop's hold requirement.
set input_min_delay   25
set output_min_delay  -15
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

# Reference pin of each clock's port delays (see the header): the clock pin of a flip-flop that
# the clock port's net drives directly, the first by name; none in a unit without such a
# flip-flop (a virtual clock), whose delays are then relative to the clock's edge.
proc dl_reference_pin {clk_port} {
  if {[llength $clk_port] == 0} {
    return {}
  }
  set net [get_nets -quiet [get_full_name [lindex $clk_port 0]]]
  if {[llength $net] == 0} {
    return {}
  }
  set pins {}
  foreach pin [get_pins -quiet -of_objects $net] {
    set cell [get_cells -of_objects $pin]
    if {[string match DFF* [get_property $cell ref_name]]} {
      lappend pins [get_full_name $pin]
    }
  }
  if {[llength $pins] == 0} {
    return {}
  }
  return [get_pins [lindex [lsort $pins] 0]]
}

proc dl_reference_args {ref_pin} {
  if {[llength $ref_pin] == 0} {
    return {}
  }
  return [list -reference_pin $ref_pin]
}

set core_reference   [dl_reference_args [dl_reference_pin $core_clk_port]]
set fabric_reference [dl_reference_args [dl_reference_pin $fabric_clk_port]]

foreach {clk period ref inputs outputs} [list \
    clk_core $clk_core_period $core_reference $core_inputs $core_outputs \
    clk_fabric $clk_fabric_period $fabric_reference $fabric_inputs $fabric_outputs] {
  set io_delay [expr {$io_pct * $period}]
  if {[llength $inputs] > 0} {
    set_input_delay -max $io_delay -clock $clk {*}$ref $inputs
    set_input_delay -min $input_min_delay -clock $clk {*}$ref $inputs
    set_driving_cell -lib_cell $input_drive_cell -pin Y $inputs
  }
  if {[llength $outputs] > 0} {
    set_output_delay -max $io_delay -clock $clk {*}$ref $outputs
    set_output_delay -min $output_min_delay -clock $clk {*}$ref $outputs
    set_load $output_load $outputs
  }
}

# ---- path budgets ------------------------------------------------------------------------------

# Arrival budgets in ps after the clk_core edge (see the header), per unit top: an input arrives
# by its budget; an output must be settled by its budget (output delay = period - budget). Only
# the maximum delay is set: the minimum delays of the ports stand. The unit comes from SYN_UNIT
# (make synth) or DESIGN_NICKNAME (the flow).
set budget_unit ""
foreach var {SYN_UNIT DESIGN_NICKNAME} {
  if {$budget_unit eq "" && [info exists ::env($var)]} {
    set budget_unit $::env($var)
  }
}

proc dl_budget_in {ports budget what ref} {
  if {[llength $ports] == 0} {
    error "constraints.sdc: $what: no input port"
  }
  set_input_delay -max $budget -clock clk_core {*}$ref $ports
}

proc dl_budget_out {ports budget what ref} {
  if {[llength $ports] == 0} {
    error "constraints.sdc: $what: no output port"
  }
  set period [get_property [get_clocks clk_core] period]
  set_output_delay -max [expr {$period - $budget}] -clock clk_core {*}$ref $ports
}

proc dl_budget_block {budgets unit what ref} {
  if {![dict exists $budgets $unit]} {
    return
  }
  set unit_budgets [dict get $budgets $unit]
  foreach {pattern budget} [dict get $unit_budgets in] {
    dl_budget_in [get_ports -quiet $pattern] $budget "$what budget, $pattern" $ref
  }
  foreach {pattern budget} [dict get $unit_budgets out] {
    dl_budget_out [get_ports -quiet $pattern] $budget "$what budget, $pattern" $ref
  }
}

# The scratchpad grant loop, its hold path and the slave lanes. dl_hmr's request and grant bits
# are in its bundle ports (below).
set grant_loop_budgets {
  dl_core        {in  {data_gnt_i 1500 hold_i 200 clear_i 200}
                  out {data_req_valid_o 300 data_req_o* 300}}
  dl_hmr         {in  {rec_hold_i* 100 rec_clear_i* 100 rec_member_hold_i* 100}
                  out {core_hold_o* 200 core_clear_o* 200}}
  dl_recovery    {in  {grp_req_valid_i* 500 grp_req_i* 500 rtr_gnt_i* 1390}
                  out {rtr_req_valid_o* 540 rtr_req_o* 540 grp_gnt_o* 1425
                       rec_hold_o* 100 rec_clear_o* 100 rec_member_hold_o* 100}}
  dl_data_router {in  {core_req_valid_i 540 core_req_i* 540 qos_class_i* 540 spm_gnt_i 1350}
                  out {spm_req_valid_o 650 spm_req_o* 650 core_gnt_o 1390}}
  dl_spm         {in  {req_valid_i* 650 req_i* 650}
                  out {gnt_o* 1350}}
  dl_fabric_slv  {in  {lane_gnt_i* 1425}
                  out {lane_req_valid_o* 500 lane_req_o* 500}}
  dl_debug       {in  {lane_req_valid_i 500 lane_req_i* 500 spm_gnt_i 1350}
                  out {spm_req_valid_o 650 spm_req_o* 650 lane_gnt_o 1425}}
}
dl_budget_block $grant_loop_budgets $budget_unit "grant-loop" $core_reference

# The compare chain. dl_hmr's data cancel and wake bits are in its bundle ports (below).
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
dl_budget_block $compare_chain_budgets $budget_unit "compare-chain" $core_reference

# dl_hmr's bundles: bit b of field f of core (or slot) i is port bit i * width + offset(f) + b,
# the first field of the struct most significant. Widths and offsets of dl_hmr_pkg:
#   core_out_t, 1840 bits (core_out_i, slot_out_o): data_req_valid 1804, data_req 1731..1803,
#     data_cancel 1730, wake 0;
#   core_in_t, 239 bits (core_in_o, slot_in_i): data_gnt 171.
# Budgets: the request (valid and fields) in at 300 and out by 500, the grant in at 1425 and out
# by 1500 (grant loop); the data cancel and wake in at 1000 and out by 1700 (compare chain).
if {$budget_unit eq "dl_hmr"} {
  set hmr_n [llength [get_ports -quiet {core_hold_o[*]}]]
  foreach {port width} {core_out_i 1840 slot_out_o 1840 core_in_o 239 slot_in_i 239} {
    set bits [llength [get_ports -quiet "$port\[*\]"]]
    if {$hmr_n == 0 || $bits != $hmr_n * $width} {
      error "constraints.sdc: dl_hmr: $port has $bits bits, expected $hmr_n x $width:\
        the bundle changed, recompute the field positions"
    }
  }
  proc hmr_bits {port width lo hi} {
    set n [llength [get_ports -quiet {core_hold_o[*]}]]
    set ports {}
    for {set i 0} {$i < $n} {incr i} {
      for {set b $lo} {$b <= $hi} {incr b} {
        lappend ports [get_ports "$port\[[expr {$i * $width + $b}]\]"]
      }
    }
    return $ports
  }
  set hmr_late_in  [concat [hmr_bits core_out_i 1840 1730 1730] [hmr_bits core_out_i 1840 0 0]]
  set hmr_late_out [concat [hmr_bits slot_out_o 1840 1730 1730] [hmr_bits slot_out_o 1840 0 0]]
  dl_budget_in  [hmr_bits core_out_i 1840 1731 1804] 300  "grant-loop budget, dl_hmr request in" \
    $core_reference
  dl_budget_out [hmr_bits slot_out_o 1840 1731 1804] 500  "grant-loop budget, dl_hmr request out" \
    $core_reference
  dl_budget_in  [hmr_bits slot_in_i 239 171 171]     1425 "grant-loop budget, dl_hmr grant in" \
    $core_reference
  dl_budget_out [hmr_bits core_in_o 239 171 171]     1500 "grant-loop budget, dl_hmr grant out" \
    $core_reference
  dl_budget_in  $hmr_late_in  1000 "compare-chain budget, dl_hmr data cancel and wake in" \
    $core_reference
  dl_budget_out $hmr_late_out 1700 "compare-chain budget, dl_hmr data cancel and wake out" \
    $core_reference
}

# ---- clock-domain crossings --------------------------------------------------------------------

# The shorter of the two periods in both directions (see the header).
if {[llength $fabric_clk_port] > 0} {
  set cdc_max_delay [expr {min($clk_core_period, $clk_fabric_period)}]
  set_max_delay $cdc_max_delay -ignore_clock_latency \
    -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_max_delay $cdc_max_delay -ignore_clock_latency \
    -from [get_clocks clk_fabric] -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_fabric]
  set_false_path -hold -from [get_clocks clk_fabric] -to [get_clocks clk_core]
}

# ---- verification-only ports ---------------------------------------------------------------------

set trace_ports [get_ports -quiet trace_o*]
if {[llength $trace_ports] > 0} {
  set_false_path -to $trace_ports
}
