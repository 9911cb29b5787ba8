# Flow hook of make pnr (POST_FINAL_REPORT_TCL, syn/config.mk): after the flow's final report,
# on the routed design with its extracted parasitics, writes $REPORTS_DIR/6_pnr_check.rpt:
# worst setup and hold slack (ps) per corner of CORNERS ("none" without a constrained path) and
# the signal nets of two or more pins without a routed wire. syn/pnr_check.py reads it.
set fh [open [file join $::env(REPORTS_DIR) 6_pnr_check.rpt] w]
foreach corner $::env(CORNERS) {
  foreach {check min_max} {setup max hold min} {
    set path [lindex [find_timing_paths -path_delay $min_max -scenes $corner \
                  -sort_by_slack] 0]
    puts $fh "$check $corner [expr {$path eq {} ? {none} : [get_property $path slack]}]"
  }
}
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {[$net getSigType] ni {POWER GROUND} && $pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $fh "unrouted $unrouted"
close $fh
