// Regulator synthesis wrapper

module arn_rate_regulator_syn
  import arn_pkg::*;
#(
    parameter int unsigned NumRegulators = NUM_REGULATORS
) (
    input logic clk,
    input logic rst_n,

    // Lookup and check from the matcher
    input logic [1:0][PART_W-1:0] lookup_partition,
    output regulator_t [1:0] lookup_result,
    input logic [1:0] check_valid,
    input logic [1:0][REGULATOR_IDX_W-1:0] check_index,
    input logic [1:0][1:0] check_cost,
    output logic [1:0] check_accept,

    // Retires from the merger
    input logic [1:0] uncount_valid,
    input regulator_t [1:0] uncount_regulator,

    // Register window
    input logic cfg_read,
    input logic cfg_write,
    input logic [APB_ADDR_W-1:0] cfg_addr,
    input logic [APB_DATA_W-1:0] cfg_wdata,
    input logic [APB_STRB_W-1:0] cfg_wstrb,
    output logic [APB_DATA_W-1:0] cfg_rdata,
    output logic cfg_error,
    input logic clear_refusals
);

  arn_rate_if check ();
  arn_epoch_if retire ();
  arn_cfg_if cfg ();

  // Lookup and check
  assign check.lookup_partition = lookup_partition;
  assign lookup_result = check.lookup_result;
  assign check.check_valid = check_valid;
  assign check.check_index = check_index;
  assign check.check_cost = check_cost;
  assign check_accept = check.check_accept;

  // Retires, the epoch fields unused here
  assign retire.count_valid = '0;
  assign retire.count_epoch = '0;
  assign retire.uncount_valid = uncount_valid;
  assign retire.uncount_epoch = '0;
  assign retire.uncount_regulator = uncount_regulator;

  // Register window
  assign cfg.read = cfg_read;
  assign cfg.write = cfg_write;
  assign cfg.addr = cfg_addr;
  assign cfg.wdata = cfg_wdata;
  assign cfg.wstrb = cfg_wstrb;
  assign cfg_rdata = cfg.rdata;
  assign cfg_error = cfg.error;

  arn_rate_regulator #(
      .NumRegulators(NumRegulators)
  ) rate_regulator (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .retire(retire),
      .cfg(cfg),
      .clear_refusals(clear_refusals)
  );

endmodule
