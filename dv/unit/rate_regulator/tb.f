--top-module tb_rate_regulator
+incdir+dv/unit/rate_regulator
rtl/arn_pkg.sv
rtl/arn_rate_if.sv
rtl/arn_epoch_if.sv
rtl/arn_cfg_if.sv
rtl/arn_rate_regulator.sv
rtl/arn_rate_regulator_checker.sv
dv/unit/rate_regulator/rate_control_if.sv
dv/unit/rate_regulator/rate_model_pkg.sv
dv/unit/rate_regulator/rate_tb_pkg.sv
dv/unit/rate_regulator/rate_harness.sv
dv/unit/rate_regulator/tb_rate_regulator.sv
