# Hold buffer limit

# Let hold repair place buffers up to 40% of the instances instead of the tool's 20%
rename repair_timing_helper repair_timing_helper_flow
proc repair_timing_helper {args} {
  repair_timing_helper_flow {*}$args -max_buffer_percent 40
}
