# Post-synthesis timing at the slow corner

set platform $::env(PLATFORM_DIR)
read_lef $platform/lef/asap7_tech_1x_201209.lef
read_lef $platform/lef/asap7sc7p5t_28_R_1x_220121a.lef
foreach macro {fakeregfile_128x64 fakeregfile_64x64} {
  read_lef $platform/lef/$macro.lef
}
foreach lib $::env(LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc [file join [file dirname [info script]] constraint.sdc]

# Leave the reset out until placement buffers its net, because its net is still one unbuffered wire
set_false_path -from [get_ports rst_n]

# Report the netlist as it leaves synthesis
puts "unbuffered worst slack [format %.1f [sta::worst_slack -max]]"

# Buffer the high-fanout nets before timing again. ABC buffers inside each kept module only, so
# a register that drives several modules reaches timing with hundreds of loads on one wire.
initialize_floorplan -utilization 30 -aspect_ratio 1 -core_space 2 -site asap7sc7p5t
set_dont_use [get_lib_cells {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}]
repair_design -pre_placement

report_checks -path_delay max -group_path_count 20 -endpoint_path_count 1 -unique_paths_to_endpoint \
  -fields {fanout cap slew} -digits 1 > $::env(REPORT_DIR)/paths.txt
report_checks -path_delay max -group_path_count 200 -endpoint_path_count 1 -format end \
  > $::env(REPORT_DIR)/endpoints.txt
report_checks -path_delay max -fields {fanout cap slew} -digits 1
report_worst_slack -max -digits 1
report_tns
puts "failing endpoints: [llength [sta::find_timing_paths -path_delay max -group_path_count 1000000 -slack_max 0]]"
