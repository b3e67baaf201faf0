# 480 MHz, ASAP7 units are picoseconds

current_design $::env(DESIGN_NAME)

set clk_period 2083
set io_delay_max [expr {$clk_period * 0.2}]

# Let inputs change no earlier than 20% into the cycle either. The neighbouring register sits on
# the same clock tree, so its output moves only after the tree's insertion delay plus its
# clock-to-output delay. With a 104 ps minimum the unit layouts missed hold on their input paths
# by up to 267 ps and ran out of hold buffers.
set input_delay_min [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]

# Time every input and output against a register in the neighbouring unit
set data_inputs [delete_from_list [all_inputs] [get_ports clk]]
set_input_delay -max $io_delay_max -clock clk $data_inputs
set_input_delay -min $input_delay_min -clock clk $data_inputs
set_output_delay -max $io_delay_max -clock clk [all_outputs]
set_output_delay -min 0 -clock clk [all_outputs]
