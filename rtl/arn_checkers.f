rtl/arn_fifo_checker.sv
