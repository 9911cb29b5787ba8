# Static timing of one synthesized unit top with OpenSTA, run by `make synth-<unit>` and
# `make sta-<unit>`.
# Environment: SYN_UNIT (unit), SYN_TOP (top module), SYN_FLOW_DIR (flow results folder with
# 1_2_yosys.v), SYN_STAT (Yosys statistics of the netlist), SYN_SDC, SYN_DIR (output folder),
# FLOW_HOME, optionally SYN_ABC (the abc script used, for the report). Slow corner (SS, RVT),
# ideal clocks, no wires: the netlist is not placed.
# Before placement only data pins are timed: the reset nets are unbuffered, so recovery and
# removal checks at the asynchronous reset pins are left to the layout.
# Writes SYN_DIR/report.txt (statistics, checks, the worst paths) and SYN_DIR/summary.txt (one
# line). Exit 0 when every setup slack is >= 0, 2 on negative slack, 1 when a step fails or a
# flip-flop has no clock (then no summary is written).

# Progress on stdout (sta.log), with the seconds since the start: shows where a slow run is.
set start_ms [clock milliseconds]
proc progress {msg} {
  puts [format "sta %s: %6.1f s %s" $::env(SYN_UNIT) \
          [expr {([clock milliseconds] - $::start_ms) / 1000.0}] $msg]
}

proc fail {msg} {
  puts "sta $::env(SYN_UNIT): FAIL: $msg"
  exit 1
}

foreach var {SYN_UNIT SYN_TOP SYN_FLOW_DIR SYN_STAT SYN_SDC SYN_DIR FLOW_HOME} {
  if {![info exists ::env($var)]} {
    fail "environment variable $var not set"
  }
}
set unit    $::env(SYN_UNIT)
set top     $::env(SYN_TOP)
set netlist [file join $::env(SYN_FLOW_DIR) 1_2_yosys.v]
set report  [file join $::env(SYN_DIR) report.txt]
set summary [file join $::env(SYN_DIR) summary.txt]
file delete -force $summary

# ---- libraries, netlist, constraints -----------------------------------------------------------

set lib_dir [file join $::env(FLOW_HOME) platforms asap7 lib NLDM]
set libs {}
foreach group {AO INVBUF OA SEQ SIMPLE} {
  set found [glob -nocomplain [file join $lib_dir "asap7sc7p5t_${group}_RVT_SS_nldm_*.lib*"]]
  if {[llength $found] != 1} {
    fail "expected one slow-corner RVT Liberty file for $group, found [llength $found]"
  }
  lappend libs {*}$found
}
# The memory macros have one Liberty view each.
lappend libs {*}[lsort [glob -nocomplain [file join $lib_dir fakeram*.lib] \
                          [file join $lib_dir fakeregfile*.lib]]]
foreach lib $libs {
  if {[catch {read_liberty $lib} err]} {
    fail "read_liberty $lib: $err"
  }
}
if {![file exists $netlist]} {
  fail "no netlist $netlist"
}
if {[catch {read_verilog $netlist} err] || [catch {link_design $top} err]} {
  fail "netlist: $err"
}
if {[catch {read_sdc $::env(SYN_SDC)} err]} {
  fail "SDC: $err"
}
set sta_recovery_removal_checks_enabled 0
# Every flip-flop must have a clock from the SDC: a clock port that the SDC does not find would
# leave its registers untimed and the unit passing.
set clocked_flops 0
foreach clk [all_clocks] {
  incr clocked_flops [llength [all_registers -clock $clk -edge_triggered]]
}
set all_flops [llength [all_registers -edge_triggered]]
if {$clocked_flops < $all_flops} {
  fail "[expr {$all_flops - $clocked_flops}] of $all_flops flip-flops have no clock"
}

progress "statistics"
# ---- synthesis statistics (Yosys stat of the mapped netlist) -----------------------------------

if {![file exists $::env(SYN_STAT)]} {
  fail "no synthesis statistics $::env(SYN_STAT)"
}
set fh [open $::env(SYN_STAT) r]
set stat_text [read $fh]
close $fh
# A hierarchical synthesis reports every kept module and then the whole design under "design
# hierarchy": the totals are taken from that part.
set hier_at [string first "=== design hierarchy ===" $stat_text]
if {$hier_at >= 0} {
  set stat_text [string range $stat_text $hier_at end]
}
if {![regexp -line {^\s+(\d+)\s+([0-9.eE+-]+)\s+cells$} $stat_text -> cells cell_area]} {
  fail "no cell count in $::env(SYN_STAT)"
}
if {![regexp {Chip area for (?:top )?module '[^']*': ([0-9.]+)} $stat_text -> area]} {
  fail "no chip area in $::env(SYN_STAT)"
}
set seq_area 0
regexp {of which used for sequential elements: ([0-9.]+)} $stat_text -> seq_area
set macros {}
foreach line [split $stat_text "\n"] {
  if {[regexp {^\s+(\d+)\s+[0-9.eE+-]+\s+(fake(?:ram|regfile)\S*)$} $line -> n m]} {
    lappend macros "$n x $m"
  }
}
set flops [llength [all_registers -edge_triggered]]

# ---- timing ------------------------------------------------------------------------------------

# get_property returns times in the library unit (ps).
proc ps {t} {
  return [format "%.1f" $t]
}

# Cells on the data path of a path end, the launching register excluded.
proc logic_levels {path_end} {
  set n 0
  foreach pin [[$path_end path] pins] {
    if {![get_property $pin is_port] && [get_property $pin direction] eq "output"} {
      incr n
    }
  }
  if {![get_property [get_property $path_end startpoint] is_port]} {
    incr n -1
  }
  return $n
}

proc pin_name {pin} {
  return [get_full_name $pin]
}

progress "timing totals and worst paths per group"
# Totals first: each of these searches frees the path end objects of an earlier one.
set wns_ps [ps [worst_slack -max]]
set tns [total_negative_slack -max]
set failing [sta::endpoint_violation_count max]
set endpoints [llength [sta::endpoints]]
# Worst path of every endpoint, worst first (enough to see every group's worst path).
set ends [find_timing_paths -path_delay max -group_path_count 200 -endpoint_path_count 1 \
            -unique_paths_to_endpoint -sort_by_slack]
if {[llength $ends] == 0} {
  fail "no constrained path"
}
set worst [lindex $ends 0]

# Path end objects are freed by the next timing search: take what the summary needs now.
set start [pin_name [get_property $worst startpoint]]
set end   [pin_name [get_property $worst endpoint]]
set levels [logic_levels $worst]

set out [open $report w]
set preset [expr {[info exists ::env(SYN_PRESET)] ? $::env(SYN_PRESET) : 0}]
puts $out "Synthesis and timing of $unit (top $top, Preset $preset,\
  [expr {$preset == 1 ? {board-mgmt} : {flow-offload}}])"
set abc [expr {[info exists ::env(SYN_ABC)] ? $::env(SYN_ABC) : "flow default"}]
puts $out "Netlist: flow synthesis, Yosys read_slang, abc ($abc) at the slow corner"
puts $out "Timing: OpenSTA, ASAP7 RVT slow corner (SS), ideal clocks, no wires, data pins only"
puts $out ""
puts $out "== statistics"
puts $out "cells: $cells"
puts $out "area: $area um2 (standard cells and macros; sequential $seq_area um2)"
puts $out "flip-flops: $flops"
puts $out "macros: [expr {[llength $macros] ? [join $macros {, }] : {none}}]"
puts $out ""
puts $out "== clocks"
foreach clk [all_clocks] {
  puts $out "[get_full_name $clk]: period [ps [get_property $clk period]] ps"
}
puts $out ""
puts $out "== setup"
puts $out "worst slack: $wns_ps ps"
puts $out "total negative slack: [ps $tns] ps"
puts $out "failing endpoints: $failing of $endpoints"
puts $out ""
puts $out "== worst path per group"
set seen_groups {}
foreach pe $ends {
  set group [get_full_name [get_property $pe endpoint_clock]]
  if {[$pe is_path_delay]} {
    append group " (max delay)"
  }
  if {[lsearch -exact $seen_groups $group] >= 0} {
    continue
  }
  lappend seen_groups $group
  puts $out [format "%-24s slack %8s ps, %3d levels, %s -> %s" $group \
    [ps [get_property $pe slack]] [logic_levels $pe] \
    [pin_name [get_property $pe startpoint]] [pin_name [get_property $pe endpoint]]]
}
progress "worst path per kind"
puts $out ""
puts $out "== worst path per kind (input and output ports, registers and macros)"
set kinds [list \
  "input to output"     [all_inputs -no_clocks]     [all_outputs] \
  "input to register"   [all_inputs -no_clocks]     [all_registers -data_pins] \
  "register to output"  [all_registers -clock_pins] [all_outputs] \
  "register to register" [all_registers -clock_pins] [all_registers -data_pins]]
foreach {kind from to} $kinds {
  set pe {}
  if {[llength $from] > 0 && [llength $to] > 0} {
    set pe [lindex [find_timing_paths -path_delay max -from $from -to $to \
                      -group_path_count 1] 0]
  }
  if {$pe eq ""} {
    puts $out [format "%-21s none" $kind]
    continue
  }
  puts $out [format "%-21s slack %8s ps, %3d levels, %s -> %s" $kind \
    [ps [get_property $pe slack]] [logic_levels $pe] \
    [pin_name [get_property $pe startpoint]] [pin_name [get_property $pe endpoint]]]
}

progress "clock-domain crossings"
# Every path between the clocks, by start and end with bit indices folded: each must start in a
# clock-crossing common cell (the SDC's maximum delay covers these paths only for that reason).
set clock_names [lmap c [all_clocks] {get_full_name $c}]
if {[lsearch -exact $clock_names clk_fabric] >= 0} {
  puts $out ""
  puts $out "== clock-domain crossings (paths, worst slack ps, start -> end)"
  foreach {from_clk to_clk} {clk_core clk_fabric clk_fabric clk_core} {
    set crossing {}
    set pes [find_timing_paths -path_delay max -from [get_clocks $from_clk] \
               -to [get_clocks $to_clk] -group_path_count 100000 -endpoint_path_count 1 \
               -unique_paths_to_endpoint]
    foreach pe $pes {
      set key "[pin_name [get_property $pe startpoint]] -> [pin_name [get_property $pe endpoint]]"
      regsub -all {\[[0-9]+\]} $key {[*]} key
      set slack [get_property $pe slack]
      if {![dict exists $crossing $key]} {
        dict set crossing $key [list 0 $slack]
      }
      lassign [dict get $crossing $key] n worst_slack
      dict set crossing $key [list [incr n] [expr {min($worst_slack, $slack)}]]
    }
    puts $out "$from_clk to $to_clk: [llength $pes] endpoints"
    dict for {key value} $crossing {
      lassign $value n worst_slack
      puts $out [format "  %5d %8s %s" $n [ps $worst_slack] $key]
    }
  }
}
progress "worst 20 endpoints"
puts $out ""
puts $out "== worst 20 endpoints (slack ps, logic levels, start -> end)"
set ends [find_timing_paths -path_delay max -group_path_count 20 -endpoint_path_count 1 \
            -unique_paths_to_endpoint -sort_by_slack]
foreach pe [lrange $ends 0 19] {
  puts $out [format "%8s %3d %s -> %s" [ps [get_property $pe slack]] [logic_levels $pe] \
    [pin_name [get_property $pe startpoint]] [pin_name [get_property $pe endpoint]]]
}

progress "failing endpoint groups"
# One path in short: its cells in order (library suffix dropped, repeated cells folded into a
# count) and its three slowest stages, the input the unit designer needs to find the logic,
# since the mapped cells carry generated names. Runs its own timing search.
proc path_in_short {out start_pin end_pin slack} {
  sta::redirect_string_begin
  report_checks -path_delay max -from $start_pin -to $end_pin -digits 1
  set text [sta::redirect_string_end]
  set stages {}
  foreach line [split $text "\n"] {
    if {[regexp {^\s*([-0-9.]+)\s+[-0-9.]+\s+[v^]\s+(\S+)\s+\((\S+)\)$} $line \
           -> delay pin cell]} {
      regsub {_ASAP7_75t_[A-Z]+$} $cell {} cell
      regsub {/[^/]+$} $pin {} instance
      # The launching register appears twice (clock pin, then output): keep its output.
      if {[llength $stages] > 0 && [lindex $stages end 2] eq $instance} {
        set stages [lreplace $stages end end]
      }
      lappend stages [list $cell $delay $instance]
    }
  }
  set sequence {}
  set previous ""
  set run 0
  foreach stage [concat $stages {{"" 0 ""}}] {
    set cell [lindex $stage 0]
    if {$cell eq $previous} {
      incr run
      continue
    }
    if {$previous ne ""} {
      lappend sequence [expr {$run > 1 ? "$run x $previous" : $previous}]
    }
    set previous $cell
    set run 1
  }
  set slowest [lrange [lsort -real -decreasing -index 1 $stages] 0 2]
  puts $out [format "%8s %s -> %s" [ps $slack] [pin_name $start_pin] [pin_name $end_pin]]
  puts $out "         cells: [join $sequence {, }]"
  puts $out "         slowest: [join [lmap s $slowest {format "%s %s" {*}[lrange $s 0 1]}] {, }]"
}

# Failing endpoints grouped by endpoint with bit indices folded, so that the paths of one bus
# count once and the list shows which logic fails, not only the worst bit. Each endpoint's slack
# is read from the timing graph (a path search over every failing endpoint takes too long on a
# large unit); one path search per group finds the startpoint of its worst endpoint.
puts $out ""
puts $out "== failing endpoints by endpoint, bit indices folded (endpoints, worst slack ps,"
puts $out "   startpoint of the worst one -> endpoint)"
set failing_groups [dict create]
foreach pin [sta::endpoints] {
  set slack [get_property $pin slack_max]
  if {$slack eq "" || $slack eq "INF" || $slack >= 0} {
    continue
  }
  regsub -all {\[[0-9]+\]} [pin_name $pin] {[*]} key
  if {![dict exists $failing_groups $key]} {
    dict set failing_groups $key [list 0 $slack $pin]
  }
  lassign [dict get $failing_groups $key] n worst_slack worst_pin
  if {$slack < $worst_slack} {
    set worst_slack $slack
    set worst_pin $pin
  }
  dict set failing_groups $key [list [incr n] $worst_slack $worst_pin]
}
set group_list {}
dict for {key value} $failing_groups {
  lappend group_list [concat [list $key] $value]
}
set group_list [lsort -real -index 2 $group_list]
set group_worst {}
foreach group $group_list {
  lassign $group key n worst_slack worst_pin
  set pe [lindex [find_timing_paths -path_delay max -to $worst_pin -group_path_count 1] 0]
  set start_pin [get_property $pe startpoint]
  lappend group_worst [list $start_pin $worst_pin $worst_slack]
  puts $out [format "  %6d %8s %s -> %s" $n [ps $worst_slack] [pin_name $start_pin] $key]
}
if {[llength $group_list] == 0} {
  puts $out "none"
}

progress "worst 10 endpoints in short"
puts $out ""
puts $out "== worst 10 endpoints in short (slack ps, start -> end; cells on the path in order;"
puts $out "   the three slowest stages as cell delay ps)"
set ends [find_timing_paths -path_delay max -group_path_count 10 -endpoint_path_count 1 \
            -unique_paths_to_endpoint -sort_by_slack]
set worst_ten {}
foreach pe [lrange $ends 0 9] {
  lappend worst_ten [list [get_property $pe startpoint] [get_property $pe endpoint] \
                       [get_property $pe slack]]
}
set ends {}
foreach entry $worst_ten {
  path_in_short $out {*}$entry
}

progress "worst path of each failing group"
puts $out ""
puts $out "== worst path of each failing group (first 20 groups) in short"
foreach entry [lrange $group_worst 0 19] {
  path_in_short $out {*}$entry
}
if {[llength $group_worst] == 0} {
  puts $out "none"
}

# Named paths of a unit (syn/paths_<unit>.tcl, where it exists).
set paths_file [file join [file dirname [info script]] paths_$unit.tcl]
if {[file exists $paths_file]} {
  progress "named paths"
  source $paths_file
}

progress "check_setup and the worst path in full"
puts $out ""
puts $out "== check_setup"
close $out
set ends {}
set worst {}
# OpenSTA's report commands print to stdout; redirect them into the report.
sta::redirect_file_append_begin $report
check_setup -verbose
puts ""
puts "== worst path of each path group, worst first"
report_checks -path_delay max -sort_by_slack -fields {fanout cap slew net} -digits 1
sta::redirect_file_end

progress "summary"
set verdict [expr {$failing == 0 ? "OK" : "FAIL"}]
set line [format "synth %s: %d cells, %.1f um2, worst slack %s ps (%s -> %s, %d levels), %d\
  failing endpoints %s" $unit $cells $area $wns_ps $start $end $levels $failing $verdict]
set fh [open $summary w]
puts $fh $line
close $fh
puts $line
exit [expr {$failing == 0 ? 0 : 2}]
