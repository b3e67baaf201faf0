--top-module arn_tb_top
-f rtl/arn_firewall.f
-f rtl/arn_checkers.f
+incdir+dv/tb
dv/tb/arn_tb_link_if.sv
dv/tb/arn_tb_axi_if.sv
dv/tb/arn_tb_cfg_if.sv
dv/tb/arn_tb_probe_if.sv
dv/tb/arn_tb_pkg.sv
dv/tb/arn_tb_top.sv
