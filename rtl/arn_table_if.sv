// Active region table fan-out

interface arn_table_if
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumPorts = NUM_PORTS
);

  region_t [NumRegions-1:0] region;
  ident_t [NumPorts-1:0] ident;
  logic [EPOCH_W-1:0] epoch;

  // Priorities delayed to match the resolve stages
  logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1;
  logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage2;

  modport table_side(
      output region,
      output ident,
      output epoch,
      output priority_stage1,
      output priority_stage2
  );
  modport lookup(
      input region,
      input ident,
      input epoch,
      input priority_stage1,
      input priority_stage2
  );

endinterface
