# Post-synthesis timing at the slow corner

foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Leave the reset out until placement buffers it, because its net is still one unbuffered wire
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 1 > $::env(REPORT_DIR)/paths.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end \
  > $::env(REPORT_DIR)/endpoints.txt
report_checks -path_delay max -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns
puts "failing endpoints: [llength [sta::find_timing_paths -path_delay max -group_path_count 100000 -slack_max 0]]"
