# Post-synthesis timing of the response merger at the slow corner
#
# Run with OpenSTA after the flow's synth step, for example
#   sta -exit sta.tcl
# with NETLIST set to the flow's 1_2_yosys.v and LIB_FILES to its slow-corner libraries.

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design arn_rsp_merger_syn
read_sdc [file join [file dirname [info script]] constraint.sdc]

report_checks -path_delay max -group_path_count 5 -fields {fanout cap slew} -digits 1
report_wns
report_tns
