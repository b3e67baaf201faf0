// Regulator lookup and check

interface arn_rate_if
  import arn_pkg::*;
();

  // Lookup in the compare stage
  logic [1:0][PART_W-1:0] lookup_partition;
  regulator_t [1:0] lookup_result;

  // Check in the decision cycle, lane 0 older. Valid only for a permitted, governed request.
  logic [1:0] check_valid;
  logic [1:0][REGULATOR_IDX_W-1:0] check_index;
  logic [1:0][1:0] check_cost;
  logic [1:0] check_accept;

  modport matcher(
      output lookup_partition,
      input lookup_result,
      output check_valid,
      output check_index,
      output check_cost,
      input check_accept
  );
  modport regulator(
      input lookup_partition,
      output lookup_result,
      input check_valid,
      input check_index,
      input check_cost,
      output check_accept
  );
  modport monitor(
      input lookup_partition,
      input lookup_result,
      input check_valid,
      input check_index,
      input check_cost,
      input check_accept
  );

endinterface
