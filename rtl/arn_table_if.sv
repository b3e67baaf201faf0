// Active region table fan-out

interface arn_table_if
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumPorts = NUM_PORTS
);

  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);

  region_t [NumRegions-1:0] region;
  ident_t [NumPorts-1:0] ident;
  logic [EPOCH_W-1:0] epoch;

  // Priorities of the compare cycle for the first resolve stage, as the order of each pair
  // within a group and as levels
  logic [NumGroups-1:0][GroupPairs-1:0] order_stage1;
  logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1;

  modport table_side(
      output region,
      output ident,
      output epoch,
      output order_stage1,
      output priority_stage1
  );
  modport lookup(
      input region,
      input ident,
      input epoch,
      input order_stage1,
      input priority_stage1
  );

endinterface
