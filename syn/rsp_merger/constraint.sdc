# 480 MHz, ASAP7 units are picoseconds

current_design arn_rsp_merger_syn

set clk_period 2083
set io_delay [expr {$clk_period * 0.2}]

create_clock -name clk -period $clk_period [get_ports clk]

# Allocations and completions come from registers in the tracker
set_input_delay $io_delay -clock clk [delete_from_list [all_inputs] [get_ports clk]]
set_output_delay $io_delay -clock clk [all_outputs]
