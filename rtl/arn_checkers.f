rtl/arn_addr_translate_checker.sv
rtl/arn_axi_bridge_checker.sv
rtl/arn_bridge_addr_queue_checker.sv
rtl/arn_bridge_inputs_checker.sv
rtl/arn_bridge_queue_checker.sv
rtl/arn_fifo_checker.sv
rtl/arn_flit_rx_checker.sv
rtl/arn_hdr_unpack_checker.sv
rtl/arn_matcher_inputs_checker.sv
rtl/arn_merger_inputs_checker.sv
rtl/arn_merger_lane_ram_checker.sv
rtl/arn_merger_order_table_checker.sv
rtl/arn_merger_slot_ram_checker.sv
rtl/arn_owner_track.sv
rtl/arn_port_checker.sv
rtl/arn_range_matcher_checker.sv
rtl/arn_rate_regulator_checker.sv
rtl/arn_region_table_checker.sv
rtl/arn_regs_checker.sv
rtl/arn_req_tracker_checker.sv
rtl/arn_rsp_merger_checker.sv
rtl/arn_viol_logger_checker.sv
rtl/arn_tracker_inputs_checker.sv
