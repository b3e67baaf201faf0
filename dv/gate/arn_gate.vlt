// Control file for the gate-level build

`verilator_config

// Compile the port netlist once and run it four times
no_inline -module "arn_port"
