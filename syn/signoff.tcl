# Routed nets and worst slack at each corner after the final extraction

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

# Report setup and hold at every corner
foreach corner $::env(CORNERS) {
  set scene [sta::find_scene $corner]
  foreach {check delay} {setup max hold min} {
    set slack [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
    puts $report [format "%s %s %.1f" $corner $check $slack]
  }
}
close $report
