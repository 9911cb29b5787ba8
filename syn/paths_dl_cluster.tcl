# Named paths of the cluster timing report (sourced by syn/sta.tcl for dl_cluster): the worst
# path through each set of pins, for the paths that cross several units in one cycle. Each entry
# is a name and the pin patterns the path must pass (hierarchical pins of the kept modules).
# A pattern that matches no pin fails the run.
set named_paths {
  {"core data request -> scratchpad arbiter -> grant"
    {u_dut/u_spm/gnt_o[*]}}
  {"grant at the core -> its stall logic"
    {u_dut/gen_slot\[*\].u_core/data_gnt_i}}
  {"data cancel (pair full check, PMP, trap) -> bank write"
    {u_dut/u_spm/cancel_i[*]}}
  {"L0 fetch kill through dl_hmr"
    {u_dut/gen_slot\[*\].u_core/fetch_kill_o}}
  {"bank response -> dl_hmr -> load data into the core"
    {u_dut/u_spm/rsp_o[*]} {u_dut/gen_slot\[*\].u_core/data_rsp_i[*]}}
  {"triple voters (any pin of a voter)"
    {u_dut/u_hmr/gen_triple\[*\].u_triple.u_voter/*}}
  {"backup report into dl_hmr's checks"
    {u_dut/gen_slot\[*\].u_core/backup_o[*]}}
  {"core hold through dl_hmr's hold gate (recovery holds too)"
    {u_dut/u_hmr/core_hold_o[*]}}
  {"core clear through dl_hmr's clear gate"
    {u_dut/u_hmr/core_clear_o[*]}}
}

puts $out ""
puts $out "== named paths (worst path through the pins; slack ps, logic levels, start -> end)"
foreach entry $named_paths {
  set name [lindex $entry 0]
  set through_args {}
  foreach pattern [lrange $entry 1 end] {
    set pins [get_pins -quiet $pattern]
    if {[llength $pins] == 0} {
      fail "named path \"$name\": no pin matches $pattern"
    }
    lappend through_args -through $pins
  }
  set ends [find_timing_paths -path_delay max -group_path_count 1 -endpoint_path_count 1 \
              {*}$through_args]
  if {[llength $ends] == 0} {
    puts $out [format "%-58s no constrained path" $name]
    continue
  }
  set pe [lindex $ends 0]
  set start_pin [get_property $pe startpoint]
  set end_pin [get_property $pe endpoint]
  set slack [get_property $pe slack]
  puts $out [format "%-58s %8s %3d" $name [ps $slack] [logic_levels $pe]]
  set ends {}
  path_in_short $out $start_pin $end_pin $slack
}
