// Arnsberg-FW testbench classes

package arn_tb_pkg;
  import arn_pkg::*;

  `include "arn_tb_common.svh"
  `include "arn_tb_request.svh"
  `include "arn_tb_table.svh"
  `include "arn_tb_model.svh"
  `include "arn_tb_scoreboard.svh"
  `include "arn_tb_flit_source.svh"
  `include "arn_tb_rsp_sink.svh"
  `include "arn_tb_axi_memory.svh"
  `include "arn_tb_apb_driver.svh"
  `include "arn_tb_log_model.svh"
  `include "arn_tb_stats_model.svh"
  `include "arn_tb_env.svh"
  `include "arn_tb_test.svh"

endpackage
