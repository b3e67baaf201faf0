--top-module tb_axi_bridge
rtl/arn_pkg.sv
rtl/arn_flit_if.sv
rtl/arn_issue_if.sv
rtl/arn_axi_if.sv
rtl/arn_fabric_rsp_if.sv
rtl/arn_fifo.sv
rtl/arn_fifo_checker.sv
rtl/arn_ram_1r1w.sv
rtl/arn_bridge_queue.sv
rtl/arn_bridge_queue_checker.sv
rtl/arn_bridge_addr_queue.sv
rtl/arn_bridge_addr_queue_checker.sv
rtl/arn_bridge_wdata.sv
rtl/arn_axi_bridge.sv
rtl/arn_axi_bridge_checker.sv
dv/unit/axi_bridge/tb_axi_bridge_control_if.sv
dv/unit/axi_bridge/tb_axi_bridge_pkg.sv
dv/unit/axi_bridge/tb_axi_bridge_harness.sv
dv/unit/axi_bridge/tb_axi_bridge.sv
