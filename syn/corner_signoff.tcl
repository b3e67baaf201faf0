# Worst slack at one corner, timed with its own libraries alone

set corner $::env(SIGNOFF_CORNER)
set results $::env(RESULTS_DIR)
if { [info exists ::env(PLATFORM_TCL)] && $::env(PLATFORM_TCL) ne "" } {
  source $::env(PLATFORM_TCL)
}

# Load the final layout as the flow's final report does
foreach lib $::env(${corner}_LIB_FILES) {
  read_liberty $lib
}
read_db $results/6_final.odb
read_sdc $results/6_1_fill.sdc
if { [file exists $::env(PLATFORM_DIR)/derate.tcl] } {
  source $::env(PLATFORM_DIR)/derate.tcl
}
if { [info exists ::env(LAYER_PARASITICS_FILE)] && $::env(LAYER_PARASITICS_FILE) ne "" } {
  source $::env(LAYER_PARASITICS_FILE)
} else {
  source $::env(PLATFORM_DIR)/setRC.tcl
}
if { [info exists ::env(LIB_MODEL)] && $::env(LIB_MODEL) eq "CCS" } {
  set_delay_calculator prima
}
set_propagated_clock [all_clocks]
read_spef $results/6_final.spef

# Write the worst setup and hold slack
set scene [sta::find_scene [lindex [sta::scenes] 0]]
set report [open $::env(REPORTS_DIR)/6_signoff_[string tolower $corner].rpt w]
foreach {check delay} {setup max hold min} {
  set slack [expr {[sta::worst_slack_scene $scene $delay] * 1e12}]
  puts [format "%s %s %.1f" $corner $check $slack]
  puts $report [format "%s %s %.1f" $corner $check $slack]
}
close $report
