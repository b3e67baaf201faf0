`verilator_config

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/arn_pkg.sv"
