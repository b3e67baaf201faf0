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

# Time the regulator check of the port as one path
# The check leaves the matcher on check_valid, check_index and check_cost and returns on
# check_accept in the decision cycle. The layout units time each half alone against the 20%
# boundary delay, which does not show that the two halves fit one cycle together.
if {$::env(DESIGN_NAME) eq "arn_port_syn"} {
  # Match either separator after port_inst. Synthesis flattens arn_port into the wrapper, which
  # joins its names with dots, and keeps the matcher and the regulators as modules.
  set matcher_cells [get_cells -quiet port_inst?range_matcher/*]
  set regulator_cells [get_cells -quiet port_inst?rate_regulator/*]
  set valid_nets [get_nets -quiet port_inst?rate.check_valid*]
  set accept_nets [get_nets -quiet port_inst?rate.check_accept*]
  if {![llength $matcher_cells] || ![llength $regulator_cells]} {
    error "round trip: matcher or regulator cells not found, their modules were not kept"
  }
  if {[llength $valid_nets] != 2 || [llength $accept_nets] != 2} {
    error "round trip: [llength $valid_nets] check_valid and [llength $accept_nets] check_accept\
      nets found, two of each expected"
  }

  # Find the worst path of every round trip and of those through check_valid
  set all_trips [list -from $matcher_cells -through $accept_nets -to $matcher_cells]
  set valid_trips [list -through $valid_nets -through $accept_nets -to $matcher_cells]
  foreach name {all_trips valid_trips} {
    set path_end [lindex [sta::find_timing_paths -path_delay max {*}[set $name]] 0]
    if {$path_end eq ""} {
      error "round trip: no path from the matcher through the regulators and back ($name)"
    }
    set path_pins [lmap pin [[$path_end path] pins] {get_full_name $pin}]
    if {[lsearch -glob $path_pins port_inst?rate_regulator/*] < 0} {
      error "round trip: the worst path does not pass a regulator cell ($name)"
    }
    set slack($name) [sta::time_sta_ui [$path_end slack]]
  }

  # Report both paths
  report_checks -path_delay max {*}$all_trips -fields {fanout cap slew} -digits 1 \
    > $::env(REPORT_DIR)/round_trip.txt
  report_checks -path_delay max {*}$valid_trips -fields {fanout cap slew} -digits 1 \
    >> $::env(REPORT_DIR)/round_trip.txt
  puts "round trip worst slack [format %.1f $slack(all_trips)]"
  puts "round trip through check_valid worst slack [format %.1f $slack(valid_trips)]"
}
