# Routed nets and worst slack at each corner after the final extraction

set script_dir [file dirname [file normalize [info script]]]
set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]

# Count signal nets with two or more pins and no wire
set nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $report "nets $nets"
puts $report "unrouted $unrouted"

# Log the slacks of the run with every corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  puts [format "signoff: %s in the run with every corner, setup %.1f hold %.1f" $corner \
    [expr {[sta::worst_slack_scene $scene max] * 1e12}] \
    [expr {[sta::worst_slack_scene $scene min] * 1e12}]]
}

# Report setup and hold of each corner timed alone in its own process. A run with both corners
# builds its timing graph from the WC cells, which are read first, so it drops the XOR, XNOR and
# half-adder arcs that only the BC library has. It also times BC with the WC net loads when the
# parasitics are read once for every corner, as the flow reads them.
foreach corner $::env(CORNERS) {
  set name [string tolower $corner]
  set figures $::env(REPORTS_DIR)/6_signoff_$name.rpt
  file delete $figures
  puts "signoff: timing $corner alone"
  set ::env(SIGNOFF_CORNER) $corner
  exec $::env(OPENROAD_EXE) -no_init -no_splash -threads $::env(NUM_CORES) -exit \
    $script_dir/corner_signoff.tcl >& $::env(LOG_DIR)/6_signoff_$name.log
  set channel [open $figures]
  puts -nonewline $report [read $channel]
  close $channel
}
close $report
