--top-module tracker_tb
--timescale 1ns/1ps
rtl/arn_pkg.sv
rtl/arn_dec_if.sv
rtl/arn_issue_if.sv
rtl/arn_fabric_rsp_if.sv
rtl/arn_alloc_if.sv
rtl/arn_done_if.sv
rtl/arn_retire_if.sv
rtl/arn_epoch_if.sv
rtl/arn_ram_1r1w.sv
rtl/arn_fifo.sv
rtl/arn_fifo_checker.sv
rtl/arn_tracker_free_list.sv
rtl/arn_tracker_out_stage.sv
rtl/arn_tracker_tag_state.sv
rtl/arn_req_tracker.sv
rtl/arn_req_tracker_checker.sv
dv/unit/req_tracker/tracker_tb_pkg.sv
dv/unit/req_tracker/tracker_harness.sv
dv/unit/req_tracker/tracker_tb.sv
