--top-module arn_region_table_tb
rtl/arn_pkg.sv
rtl/arn_apb_if.sv
rtl/arn_cfg_if.sv
rtl/arn_log_if.sv
rtl/arn_stats_if.sv
rtl/arn_table_if.sv
rtl/arn_region_table.sv
rtl/arn_regs.sv
rtl/arn_region_table_checker.sv
rtl/arn_regs_checker.sv
dv/unit/region_table/arn_region_table_env.sv
dv/unit/region_table/arn_region_table_tb.sv
