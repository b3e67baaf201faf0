--top-module arn_stats_tb
rtl/arn_pkg.sv
rtl/arn_stats_if.sv
rtl/arn_stats.sv
dv/unit/stats/arn_stats_env.sv
dv/unit/stats/arn_stats_tb.sv
