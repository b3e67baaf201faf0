// Range matcher synthesis wrapper

module arn_range_matcher_syn
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex  = 0,
    parameter int unsigned NumRegions = NUM_REGIONS
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] req_valid,
    input req_t [1:0] req,
    input xlat_t [1:0] xlat,
    input logic [EPOCH_W-1:0] req_epoch,

    input region_t [NumRegions-1:0] region,
    input ident_t ident,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1,
    input logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,

    output logic [1:0][PART_W-1:0] lookup_partition,
    input regulator_t [1:0] lookup_result,
    output logic [1:0] check_valid,
    output logic [1:0][REGULATOR_IDX_W-1:0] check_index,
    output logic [1:0][1:0] check_cost,
    input logic [1:0] check_accept,

    output logic [1:0] dec_valid,
    output dec_t [1:0] dec
);

  arn_xlat_if request ();
  arn_table_if #(.NumRegions(NumRegions)) table_bus ();
  arn_dec_if decision ();
  arn_rate_if rate ();

  // Drive the table from the ports, with the one identity this port reads
  assign request.valid = req_valid;
  assign request.req = req;
  assign request.xlat = xlat;
  assign request.epoch = req_epoch;
  assign table_bus.region = region;
  assign table_bus.priority_stage1 = priority_stage1;
  assign table_bus.order_stage1 = order_stage1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ident
    assign table_bus.ident[p] = (p == PortIndex) ? ident : '0;
  end

  arn_range_matcher #(
      .PortIndex (PortIndex),
      .NumRegions(NumRegions)
  ) range_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .rate(rate),
      .dec_out(decision)
  );

  // Regulator lookup and check
  assign lookup_partition = rate.lookup_partition;
  assign rate.lookup_result = lookup_result;
  assign check_valid = rate.check_valid;
  assign check_index = rate.check_index;
  assign check_cost = rate.check_cost;
  assign rate.check_accept = check_accept;

  assign dec_valid = decision.valid;
  assign dec = decision.dec;
  assign decision.release_count = '0;

endmodule
