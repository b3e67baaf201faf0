--top-module tb_flit_rx
rtl/arn_pkg.sv
rtl/arn_flit_if.sv
rtl/arn_ram_1r1w.sv
rtl/arn_flit_rx.sv
rtl/arn_flit_rx_checker.sv
dv/unit/flit_rx/tb_flit_rx.sv
