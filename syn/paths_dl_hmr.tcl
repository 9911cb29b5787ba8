# Through delays of dl_hmr on the scratchpad grant loop (sourced by syn/sta.tcl for dl_hmr).
# The ports are packed bundles, so the loop's bits are named by their position: bit b of field f
# of core (or slot) i is port bit i * width + offset(f) + b. The offsets follow the field order of
# dl_hmr_pkg (the first field is the most significant); the run fails if the port widths differ
# from those below, that is if the bundles changed and the offsets must be recomputed.
#   core_out_t (1840 bits): ... data_req_valid 1804, data_req 1731..1803 (73 bits),
#                           data_cancel 1730, ...
#   core_in_t  (239 bits):  ... data_gnt 171, ...
# The budgets (syn/constraints.sdc, path budgets of the scratchpad grant loop): at most 200 ps
# from a core's data request to the slot's, at most 75 ps from the slot's grant to the members'.
# A through delay is the path's arrival at the output less the input's delay. The hold and clear
# of the cores are reported by their arrival after the clock edge, from this unit's flops and
# from the recovery unit's inputs (flops there: its group hold and clear, its hold of an
# outvoted member alone).

set hmr_out_bits 1840
set hmr_in_bits 239
set hmr_req_lo 1731
set hmr_req_hi 1804
set hmr_gnt_bit 171

set hmr_cores [expr {[llength [get_ports -quiet {core_hold_o[*]}]]}]
foreach {pattern width} [list {core_out_i[*]} $hmr_out_bits {slot_out_o[*]} $hmr_out_bits \
                           {core_in_o[*]} $hmr_in_bits {slot_in_i[*]} $hmr_in_bits] {
  set n [llength [get_ports -quiet $pattern]]
  if {$hmr_cores == 0 || $n != $hmr_cores * $width} {
    fail "paths_dl_hmr: $pattern has $n bits, expected $hmr_cores x $width: recompute the offsets"
  }
}

proc hmr_port_bits {name width lo hi} {
  set ports {}
  for {set i 0} {$i < $::hmr_cores} {incr i} {
    for {set b $lo} {$b <= $hi} {incr b} {
      lappend ports [get_ports "${name}\[[expr {$i * $width + $b}]\]"]
    }
  }
  return $ports
}

# Arrival less input delay of the worst path from the ports $from to the ports $to.
proc hmr_through {out name from to budget} {
  set pe [lindex [find_timing_paths -path_delay max -from $from -to $to -group_path_count 1] 0]
  if {$pe eq ""} {
    fail "paths_dl_hmr: no path for $name"
  }
  set start_pin [get_property $pe startpoint]
  set end_pin [get_property $pe endpoint]
  set slack [get_property $pe slack]
  set period [get_property [get_clocks clk_core] period]
  # Input and output delay of the unit's ports: 30 % of the period (syn/constraints.sdc).
  set io [expr {0.30 * $period}]
  set delay [expr {($period - $io) - $slack - $io}]
  set verdict [expr {$delay <= $budget ? "within" : "OVER"}]
  puts $out [format "%-44s %7s ps (budget %4d ps, %s), %3d levels" $name [ps $delay] $budget \
    $verdict [logic_levels $pe]]
  path_in_short $out $start_pin $end_pin $slack
}

puts $out ""
puts $out "== grant-loop through delays of dl_hmr (arrival at the output less the input delay)"
hmr_through $out "core data request -> slot data request" \
  [hmr_port_bits core_out_i $hmr_out_bits $hmr_req_lo $hmr_req_hi] \
  [hmr_port_bits slot_out_o $hmr_out_bits $hmr_req_lo $hmr_req_hi] 200
hmr_through $out "core data request valid -> slot request valid" \
  [hmr_port_bits core_out_i $hmr_out_bits $hmr_req_hi $hmr_req_hi] \
  [hmr_port_bits slot_out_o $hmr_out_bits $hmr_req_hi $hmr_req_hi] 200
hmr_through $out "slot grant -> members' grant" \
  [hmr_port_bits slot_in_i $hmr_in_bits $hmr_gnt_bit $hmr_gnt_bit] \
  [hmr_port_bits core_in_o $hmr_in_bits $hmr_gnt_bit $hmr_gnt_bit] 75

# Arrival after the clock edge at the path's endpoint (the last point of the path).
proc hmr_arrival {pe} {
  return [get_property [lindex [get_property $pe points] end] arrival]
}

# The hold and clear of the cores, due by the core's budget of 200 ps after the clock edge
# (syn/constraints.sdc): from this unit's flops, and from the recovery unit's hold and clear
# inputs (flops there, arriving by 100 ps).
foreach {name pattern} {"core hold" {core_hold_o[*]} "core clear" {core_clear_o[*]}} {
  foreach {from_name from} [list "flop" [all_registers -clock_pins] \
                              "recovery hold/clear input" \
                              [get_ports {rec_hold_i[*] rec_clear_i[*] rec_member_hold_i[*]}]] {
    set pe [lindex [find_timing_paths -path_delay max -from $from -to [get_ports $pattern] \
                      -group_path_count 1] 0]
    if {$pe eq ""} {
      fail "paths_dl_hmr: no path from $from_name to $name"
    }
    set arrival [hmr_arrival $pe]
    set verdict [expr {$arrival <= 200.0 ? "within" : "OVER"}]
    puts $out [format "%-44s %7s ps after the clock edge (budget 200 ps, %s), %3d levels" \
      "$from_name -> $name" [ps $arrival] $verdict [logic_levels $pe]]
    path_in_short $out [get_property $pe startpoint] [get_property $pe endpoint] \
      [get_property $pe slack]
  }
}
