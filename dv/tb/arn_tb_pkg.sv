// Arnsberg-FW testbench classes

package arn_tb_pkg;
  import arn_pkg::*;

  `include "arn_tb_common.svh"
  `include "arn_tb_request.svh"

  // Cover points come last, because a covergroup ahead of a semaphore hides the std package
  // from Verilator 5.052
  typedef class arn_tb_coverage;
  arn_tb_coverage coverage;

  `include "arn_tb_table.svh"
  `include "arn_tb_model.svh"
  `include "arn_tb_scoreboard.svh"
  `include "arn_tb_stats_model.svh"
  `include "arn_tb_rate_model.svh"
  `include "arn_tb_flit_source.svh"
  `include "arn_tb_rsp_sink.svh"
  `include "arn_tb_axi_memory.svh"
  `include "arn_tb_apb_driver.svh"
  `include "arn_tb_log_model.svh"
  `include "arn_tb_env.svh"
  typedef class arn_tb_xlat_tests;
  typedef class arn_tb_xlat_edge_tests;
  typedef class arn_tb_rate_tests;
  typedef class arn_tb_rate_perf_tests;
  `include "arn_tb_test.svh"
  `include "arn_tb_xlat_tests.svh"
  `include "arn_tb_xlat_edge_tests.svh"
  `include "arn_tb_rate_tests.svh"
  `include "arn_tb_rate_perf_tests.svh"
  `include "arn_tb_coverage.svh"

endpackage
