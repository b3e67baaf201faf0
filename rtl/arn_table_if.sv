// Active region table fan-out

interface arn_table_if
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumPorts = NUM_PORTS
);

  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);

  // Windows, translation enables and the epoch load at the end of the COMMIT access.
  window_t [NumWindows-1:0] window;
  logic [NumWindows-1:0][PAGE_W-1:0] window_keep;
  logic [NumPorts-1:0] translate_enable;
  logic [EPOCH_W-1:0] epoch;

  // Regions and port identities load one clock edge later.
  region_t [NumRegions-1:0] region;
  ident_t [NumPorts-1:0] ident;

  // Stage-1 pair orders and levels
  logic [NumGroups-1:0][GroupPairs-1:0] order_stage1;
  logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1;

  // Checker-only copy epochs
  logic [EPOCH_W-1:0] region_epoch;
  logic [EPOCH_W-1:0] stage1_epoch;

  modport table_side(
      output window,
      output window_keep,
      output translate_enable,
      output epoch,
      output region,
      output ident,
      output order_stage1,
      output priority_stage1,
      output region_epoch,
      output stage1_epoch
  );
  modport lookup(
      input window,
      input window_keep,
      input translate_enable,
      input epoch,
      input region,
      input ident,
      input order_stage1,
      input priority_stage1,
      input region_epoch,
      input stage1_epoch
  );

endinterface
