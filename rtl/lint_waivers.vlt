`verilator_config

// Package constants are shared by every unit, and no single build uses all of them
lint_off -rule UNUSEDPARAM -file "*/arn_pkg.sv"

// PPROT is accepted and ignored, as the register map specifies
lint_off -rule UNUSEDSIGNAL -file "*/arn_apb_if.sv" -match "*pprot*"

// The epochs of the active regions and the priority copies are read by bound checkers only
lint_off -rule UNUSEDSIGNAL -file "*/arn_table_if.sv" -match "*region_epoch*"
lint_off -rule UNUSEDSIGNAL -file "*/arn_table_if.sv" -match "*stage1_epoch*"
