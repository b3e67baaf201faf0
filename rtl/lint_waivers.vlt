`verilator_config

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/arn_pkg.sv"

// PPROT is accepted and ignored, as the register map specifies
lint_off -rule UNUSEDSIGNAL -file "*/arn_apb_if.sv" -match "*pprot*"

// Violation records and statistics events leave each port for the violation
// logger and statistics block, which are not built yet
lint_off -rule UNUSEDSIGNAL -file "*/arn_viol_if.sv"
lint_off -rule UNUSEDSIGNAL -file "*/arn_firewall.sv" -match "*stat_event*"
