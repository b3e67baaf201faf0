// Rate regulator checker

module arn_rate_regulator_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumRegulators = NUM_REGULATORS
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0][PART_W-1:0] lookup_partition,
    input regulator_t [1:0] lookup_result,
    input logic [1:0] check_valid,
    input logic [1:0][REGULATOR_IDX_W-1:0] check_index,
    input logic [1:0][1:0] check_cost,
    input logic [1:0] check_accept,
    input logic [1:0] uncount_valid,
    input regulator_t [1:0] uncount_regulator,

    input logic [NumRegulators-1:0] enable,
    input logic [NumRegulators-1:0][PART_W-1:0] partition,
    input logic [NumRegulators-1:0] level_load,
    input logic [NumRegulators-1:0][RATE_W-1:0] rate,
    input logic [NumRegulators-1:0][BURST_W-1:0] burst,
    input logic [NumRegulators-1:0][LIMIT_W-1:0] limit,
    input logic [NumRegulators-1:0][LEVEL_W-1:0] level,
    input logic [NumRegulators-1:0][OUTSTANDING_W-1:0] outstanding
);

  localparam int unsigned WideW = LEVEL_W + 2;
  localparam int unsigned CountW = OUTSTANDING_W + 2;
  localparam logic [WideW-1:0] Beat = WideW'(1) << LEVEL_FRAC_W;

  typedef logic [WideW-1:0] wide_t;
  typedef logic [CountW-1:0] count_t;

  localparam count_t MaxOutstanding = count_t'((1 << OUTSTANDING_W) - 1);

  wide_t [1:0] lane_level;
  count_t [1:0] lane_outstanding;
  count_t [1:0] lane_limit;
  logic [1:0] lane_mapped;
  logic [1:0] allowed;
  logic paired;
  wide_t [NumRegulators-1:0] level_bound;
  count_t [NumRegulators-1:0] accepted;
  count_t [NumRegulators-1:0] retired;
  count_t [NumRegulators-1:0] expected_outstanding;
  logic [1:0] retire_unmapped;
  regulator_t [1:0] expected_lookup;

  // Look up the checked regulators
  always_comb begin
    lane_level = '0;
    lane_outstanding = '0;
    lane_limit = '0;
    lane_mapped = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int r = 0; r < NumRegulators; r++) begin
        if (int'(check_index[lane]) == r) begin
          lane_level[lane] = wide_t'(level[r]);
          lane_outstanding[lane] = count_t'(outstanding[r]);
          lane_limit[lane] = count_t'(limit[r]);
          lane_mapped[lane] = 1'b1;
        end
      end
    end
  end

  // Apply the acceptance rule
  always_comb begin
    paired = check_valid[0] && check_accept[0] && check_index[0] == check_index[1];
    allowed[0] = lane_level[0] >= wide_t'(check_cost[0]) * Beat
        && lane_outstanding[0] < lane_limit[0];
    if (paired) begin
      allowed[1] = lane_level[1] - wide_t'(check_cost[0]) * Beat >= wide_t'(check_cost[1]) * Beat
          && lane_outstanding[1] + 1'b1 < lane_limit[1];
    end else begin
      allowed[1] = lane_level[1] >= wide_t'(check_cost[1]) * Beat
          && lane_outstanding[1] < lane_limit[1];
    end
  end

  // Expect each count from its accepts and retires
  always_comb begin
    retire_unmapped = '0;
    for (int lane = 0; lane < 2; lane++) begin
      retire_unmapped[lane] = uncount_valid[lane] && uncount_regulator[lane].valid
          && int'(uncount_regulator[lane].index) >= NumRegulators;
    end
    for (int r = 0; r < NumRegulators; r++) begin
      accepted[r] = '0;
      retired[r]  = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (check_valid[lane] && check_accept[lane] && int'(check_index[lane]) == r) begin
          accepted[r] = accepted[r] + 1'b1;
        end
        if (uncount_valid[lane] && uncount_regulator[lane].valid
            && int'(uncount_regulator[lane].index) == r) begin
          retired[r] = retired[r] + 1'b1;
        end
      end
      expected_outstanding[r] = count_t'(outstanding[r]) + accepted[r] - retired[r];
      level_bound[r] = wide_t'(level[r]) + wide_t'(rate[r]);
    end
  end

  // Find the lowest enabled regulator of each partition
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      expected_lookup[lane] = '0;
      for (int r = 0; r < NumRegulators; r++) begin
        if (!expected_lookup[lane].valid && enable[r] && partition[r] == lookup_partition[lane])
        begin
          expected_lookup[lane].valid = 1'b1;
          expected_lookup[lane].index = REGULATOR_IDX_W'(r);
        end
      end
    end
  end

  // Check inputs
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(check_valid))
  else $error("arn_rate_regulator: check_valid unknown");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) check_valid[lane] |-> !$isunknown(
        {check_index[lane], check_cost[lane]}
    ))
    else $error("arn_rate_regulator: lane %0d checked with an unknown index or cost", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] |-> lane_mapped[lane] && check_cost[lane] != '0)
    else
      $error(
          "arn_rate_regulator: lane %0d checked with index %0d or cost %0d out of range",
          lane,
          check_index[lane],
          check_cost[lane]
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] && lane_mapped[lane] |-> check_accept[lane] == allowed[lane])
    else
      $error("arn_rate_regulator: lane %0d accept %0b against the rule", lane, check_accept[lane]);

    assert property (@(posedge clk) disable iff (!rst_n)
        !$isunknown(lookup_partition[lane]) |-> lookup_result[lane] == expected_lookup[lane])
    else
      $error(
          "arn_rate_regulator: lane %0d lookup of partition %0d gave %0d/%0d, expected %0d/%0d",
          lane,
          lookup_partition[lane],
          lookup_result[lane].valid,
          lookup_result[lane].index,
          expected_lookup[lane].valid,
          expected_lookup[lane].index
      );

    assert property (@(posedge clk) disable iff (!rst_n) !retire_unmapped[lane])
    else $error("arn_rate_regulator: lane %0d retires on an unmapped regulator", lane);
  end

  // Check lane B against the level that lane A left
  assert property (@(posedge clk) disable iff (!rst_n)
      check_valid == 2'b11 && check_accept == 2'b11 && check_index[0] == check_index[1]
      |-> lane_level[0] >= (wide_t'(check_cost[0]) + wide_t'(check_cost[1])) * Beat)
  else $error("arn_rate_regulator: lane B accepted on the level that lane A emptied");

  // Check each regulator
  for (genvar r = 0; r < NumRegulators; r++) begin : g_regulator
    assert property (@(posedge clk) disable iff (!rst_n)
        wide_t'(level[r]) <= wide_t'(burst[r]) * Beat)
    else $error("arn_rate_regulator: regulator %0d level above its burst", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        !level_load[r] |=> wide_t'(level[r]) <= $past(
        level_bound[r]
    ))
    else $error("arn_rate_regulator: regulator %0d level rose by more than its rate", r);

    assert property (@(posedge clk) disable iff (!rst_n) retired[r] <= count_t'(outstanding[r]))
    else $error("arn_rate_regulator: regulator %0d retires more than it has outstanding", r);

    assert property (@(posedge clk) disable iff (!rst_n)
        count_t'(outstanding[r]) <= count_t'(NUM_TAGS))
    else $error("arn_rate_regulator: regulator %0d outstanding above the tag count", r);

    assert property (@(posedge clk) disable iff (!rst_n) 1'b1 |=> count_t'(outstanding[r]) == $past(
        expected_outstanding[r]
    ))
    else $error("arn_rate_regulator: regulator %0d outstanding off its accepts and retires", r);

    assert property (@(posedge clk) disable iff (!rst_n) burst[r] >= BURST_W'(MIN_BURST))
    else $error("arn_rate_regulator: regulator %0d burst below %0d", r, MIN_BURST);

    assert property (@(posedge clk) disable iff (!rst_n) expected_outstanding[r] <= MaxOutstanding)
    else $error("arn_rate_regulator: regulator %0d outstanding count wraps", r);
  end

endmodule

bind arn_rate_regulator arn_rate_regulator_checker #(
    .NumRegulators(NumRegulators)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .lookup_partition(check.lookup_partition),
    .lookup_result(check.lookup_result),
    .check_valid(check.check_valid),
    .check_index(check.check_index),
    .check_cost(check.check_cost),
    .check_accept(check.check_accept),
    .uncount_valid(retire.uncount_valid),
    .uncount_regulator(retire.uncount_regulator),
    .enable(enable),
    .partition(partition),
    .level_load(level_load),
    .rate(rate),
    .burst(burst),
    .limit(limit),
    .level(level),
    .outstanding(outstanding)
);
