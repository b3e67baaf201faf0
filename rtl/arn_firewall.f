rtl/arn_pkg.sv
rtl/arn_flit_if.sv
rtl/arn_req_if.sv
rtl/arn_xlat_if.sv
rtl/arn_dec_if.sv
rtl/arn_rate_if.sv
rtl/arn_table_if.sv
rtl/arn_epoch_if.sv
rtl/arn_viol_if.sv
rtl/arn_apb_if.sv
rtl/arn_cfg_if.sv
rtl/arn_log_if.sv
rtl/arn_stats_if.sv
rtl/arn_axi_if.sv
rtl/arn_issue_if.sv
rtl/arn_fabric_rsp_if.sv
rtl/arn_alloc_if.sv
rtl/arn_done_if.sv
rtl/arn_retire_if.sv
rtl/arn_ram_1r1w.sv
rtl/arn_fifo.sv
rtl/arn_flit_rx.sv
rtl/arn_hdr_unpack.sv
rtl/arn_src_check.sv
rtl/arn_addr_translate.sv
rtl/arn_range_matcher.sv
rtl/arn_region_table.sv
rtl/arn_rate_regulator.sv
rtl/arn_regs.sv
rtl/arn_viol_logger.sv
rtl/arn_stats.sv
rtl/arn_tracker_free_list.sv
rtl/arn_tracker_out_stage.sv
rtl/arn_tracker_tag_state.sv
rtl/arn_req_tracker.sv
rtl/arn_bridge_queue.sv
rtl/arn_bridge_addr_queue.sv
rtl/arn_bridge_wdata.sv
rtl/arn_axi_bridge.sv
rtl/arn_merger_event_lane.sv
rtl/arn_merger_event_queue.sv
rtl/arn_merger_wide_fifo.sv
rtl/arn_merger_lane_ram.sv
rtl/arn_merger_slot_ram.sv
rtl/arn_merger_slot_state.sv
rtl/arn_merger_order_table.sv
rtl/arn_merger_flit_packer.sv
rtl/arn_rsp_merger.sv
rtl/arn_port.sv
rtl/arn_firewall.sv
