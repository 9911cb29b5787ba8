# Elaboration check of one lint top with Yosys (read_slang), run by `make elab-<top>.<preset>`.
# Environment: ELAB_TOP (module), ELAB_PRESET (0 flow-offload, 1 board-mgmt), ELAB_FILES (slang
# arguments: include paths, -f lists, sources). Fails on:
#   - a latch other than en_latched in dl_clock_gate. The clock gate holds its enable in a latch
#     transparent while the clock is low, which is its intended function (glitch-free gating);
#     read_slang keeps the hierarchy, so that latch is recognized by its module name
#     (dl_clock_gate$<instance path>) and the wire it drives.
#   - a combinational loop or a multiply driven net: `check -assert` reports both.
#   - an undriven bit: read_slang ties a variable or port bit that nothing drives to x, so a
#     module-level connection from an x constant after flattening is an undriven net.
set top    $::env(ELAB_TOP)
set preset $::env(ELAB_PRESET)
set tmp    [file join $::env(TMPDIR) "elab.[pid]"]

proc fail {msg} {
  yosys log "elab $::top Preset=$::preset: FAIL: $msg"
  exit 1
}

# Objects of a selection (module/object), through a temporary file; other lines of the output,
# such as the warning for an empty selection, are dropped.
proc sel_list {pattern} {
  yosys tee -q -o $::tmp select -list {*}$pattern
  set fh [open $::tmp r]
  set lines [split [read $fh] "\n"]
  close $fh
  file delete $::tmp
  return [lsearch -all -inline -regexp $lines {^[^ ]+/[^ ]+$}]
}

yosys read_slang --keep-hierarchy --top $top -G Preset=$preset {*}$::env(ELAB_FILES)
yosys hierarchy -check -top $top
yosys proc

set latch_types {t:$dlatch t:$adlatch t:$dlatchsr t:$sr t:$_DLATCH_* t:$_SR_*}
set all_latches [sel_list [lmap t $latch_types { string cat "*/" $t }]]
# The waived latch: inside a dl_clock_gate module, driving en_latched.
set gate_latch_types [lmap t $latch_types { string cat {dl_clock_gate$*/} $t }]
set union [lrepeat [expr {[llength $latch_types] - 1}] %u]
set gate_latches [sel_list [concat {dl_clock_gate$*/w:en_latched %ci1} $gate_latch_types $union %i]]
set latches {}
foreach cell $all_latches {
  if {[lsearch -exact $gate_latches $cell] < 0} {
    lappend latches $cell
  }
}
if {[llength $latches] > 0} {
  fail "latch: [join $latches {, }]"
}

yosys flatten
yosys opt_clean
if {[catch {yosys check -assert} err]} {
  fail "check found a combinational loop, multiple drivers or an undriven used wire (see log)"
}

# The module-level connections from a constant with an x bit, found by awk in the RTLIL text
# (module-level connections are indented by two spaces, cell ports by four).
yosys write_rtlil $tmp
set undriven [split [string trim [exec awk {/^  connect / {
  rhs = substr($0, length("  connect " $2) + 1); if (rhs ~ /'[01xz]*x/) print $2 }} $tmp]] "\n"]
file delete $tmp
if {[llength $undriven] > 0} {
  fail "undriven: [join $undriven {, }]"
}

# The number of objects of a selection (select -count).
proc sel_count {pattern} {
  yosys tee -q -o $::tmp select -count {*}$pattern
  set fh [open $::tmp r]
  set text [read $fh]
  close $fh
  file delete $::tmp
  if {![regexp {(\d+) objects} $text -> count]} {
    fail "select -count $pattern: no count"
  }
  return $count
}

set flops [sel_count {t:$*dff* t:$*dffe*}]
set mems  [sel_count {t:$mem*}]
set cells [sel_count {t:*}]
yosys log "elab $top Preset=$preset: OK, $cells cells, $flops flip-flop cells, $mems memories,\
  [llength $gate_latches] clock-gate latches, no other latch, loop, multiple or missing driver"
