--top-module tb_viol_logger
rtl/arn_pkg.sv
rtl/arn_viol_if.sv
rtl/arn_log_if.sv
rtl/arn_ram_1r1w.sv
rtl/arn_viol_logger.sv
dv/unit/viol_logger/viol_logger_model_pkg.sv
dv/unit/viol_logger/tb_viol_logger.sv
rtl/arn_viol_logger_checker.sv
