--top-module tb_rsp_merger
rtl/arn_pkg.sv
rtl/arn_alloc_if.sv
rtl/arn_done_if.sv
rtl/arn_retire_if.sv
rtl/arn_epoch_if.sv
rtl/arn_flit_if.sv
rtl/arn_ram_1r1w.sv
rtl/arn_fifo.sv
rtl/arn_fifo_checker.sv
rtl/arn_merger_event_lane.sv
rtl/arn_merger_event_queue.sv
rtl/arn_merger_wide_fifo.sv
rtl/arn_merger_lane_ram.sv
rtl/arn_merger_lane_ram_checker.sv
rtl/arn_merger_slot_ram.sv
rtl/arn_merger_slot_ram_checker.sv
rtl/arn_merger_order_table.sv
rtl/arn_merger_order_table_checker.sv
rtl/arn_merger_slot_state.sv
rtl/arn_merger_flit_packer.sv
rtl/arn_rsp_merger.sv
rtl/arn_rsp_merger_checker.sv
dv/unit/rsp_merger/rsp_merger_tb_pkg.sv
dv/unit/rsp_merger/rsp_merger_env.sv
dv/unit/rsp_merger/tb_rsp_merger.sv
