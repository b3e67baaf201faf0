// Regulator unit proof

module arn_formal_regulator
  import arn_pkg::*;
#(
    parameter int unsigned NumRegulators = 2
) (
    input logic clk,
    input logic free_rst_n,

    input logic [1:0][PART_W-1:0] free_lookup_partition,
    input logic [1:0] free_check_valid,
    input logic [1:0][REGULATOR_IDX_W-1:0] free_check_index,
    input logic [1:0][1:0] free_check_cost,

    input logic [1:0] free_retire_valid,
    input regulator_t [1:0] free_retire_regulator,

    input logic free_read,
    input logic free_write,
    input logic [APB_ADDR_W-1:0] free_addr,
    input logic [APB_DATA_W-1:0] free_wdata,
    input logic [APB_STRB_W-1:0] free_wstrb,
    input logic free_clear_refusals
);

  localparam int unsigned CountW = OUTSTANDING_W + 2;
  localparam logic [CountW-1:0] MaxOutstanding = CountW'((1 << OUTSTANDING_W) - 1);

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [CountW-1:0] count_t;

  logic rst_n;
  logic started = 1'b0;

  arn_rate_if check ();
  arn_epoch_if retire ();
  arn_cfg_if cfg ();

  // Requests accepted and not yet retired, counted apart from the regulator
  count_t [NumRegulators-1:0] owed;
  count_t [NumRegulators-1:0] accepted;
  count_t [NumRegulators-1:0] retired;

  // Level of the regulator that lane A checks
  level_t pair_level;
  logic pair_both;

  assign rst_n = free_rst_n;

  // Drive the regulator from the free inputs
  assign check.lookup_partition = free_lookup_partition;
  assign check.check_valid = free_check_valid;
  assign check.check_index = free_check_index;
  assign check.check_cost = free_check_cost;
  assign retire.count_valid = '0;
  assign retire.count_epoch = '0;
  assign retire.uncount_valid = free_retire_valid;
  assign retire.uncount_epoch = '0;
  assign retire.uncount_regulator = free_retire_regulator;
  assign cfg.read = free_read;
  assign cfg.write = free_write;
  assign cfg.addr = free_addr;
  assign cfg.wdata = free_wdata;
  assign cfg.wstrb = free_wstrb;

  arn_rate_regulator #(
      .NumRegulators(NumRegulators)
  ) regulator (
      .clk(clk),
      .rst_n(rst_n),
      .check(check),
      .retire(retire),
      .cfg(cfg),
      .clear_refusals(free_clear_refusals)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb if (rst_n) assume (started);

  // Tally the accepts and retires of each regulator
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      accepted[r] = '0;
      retired[r]  = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (check.check_valid[lane] && check.check_accept[lane]
            && int'(check.check_index[lane]) == r) begin
          accepted[r] = accepted[r] + 1'b1;
        end
        if (retire.uncount_valid[lane] && retire.uncount_regulator[lane].valid
            && int'(retire.uncount_regulator[lane].index) == r) begin
          retired[r] = retired[r] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int r = 0; r < NumRegulators; r++) begin
      if (!rst_n) begin
        owed[r] <= '0;
      end else begin
        owed[r] <= owed[r] + accepted[r] - retired[r];
      end
    end
  end

  // Hold the checks and retires to the port's rules
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    always_comb begin
      if (rst_n && check.check_valid[lane]) begin
        assume (int'(check.check_index[lane]) < NumRegulators);
        assume (check.check_cost[lane] != '0);
      end
      if (rst_n && retire.uncount_valid[lane] && retire.uncount_regulator[lane].valid) begin
        assume (int'(retire.uncount_regulator[lane].index) < NumRegulators);
      end
    end
  end

  for (genvar r = 0; r < NumRegulators; r++) begin : g_retire
    always_comb if (rst_n) assume (retired[r] <= owed[r]);
  end

  // Find the level that a pair on one regulator meets
  always_comb begin
    pair_level = '0;
    for (int r = 0; r < NumRegulators; r++) begin
      if (int'(check.check_index[0]) == r) pair_level = regulator.level[r];
    end
    pair_both = check.check_valid[0] && check.check_valid[1] && check.check_accept[0]
        && check.check_accept[1] && check.check_index[0] == check.check_index[1];
  end

  // Check lane B against the level left by lane A
  always_comb begin
    if (started && rst_n) begin
      pair_left :
      assert (!pair_both || pair_level[LEVEL_W-1:LEVEL_FRAC_W]
          >= BURST_W'(check.check_cost[0]) + BURST_W'(check.check_cost[1]));
    end
  end

  // Check each regulator's level, count and burst
  for (genvar r = 0; r < NumRegulators; r++) begin : g_regulator
    always_comb begin
      if (started) begin
        level_in_burst : assert (regulator.level[r] <= {regulator.burst[r], LEVEL_FRAC_W'(0)});
        count_exact :
        assert (owed[r] <= MaxOutstanding && count_t'(regulator.outstanding[r]) == owed[r]);
        burst_legal : assert (regulator.burst[r] >= BURST_W'(MIN_BURST));
      end
    end
  end

`ifdef FORMAL_REACH
  // Reach the cases the properties are about
  always_comb begin
    if (started && rst_n) begin
      pair_emptied :
      cover (pair_both && pair_level[LEVEL_W-1:LEVEL_FRAC_W]
          == BURST_W'(check.check_cost[0]) + BURST_W'(check.check_cost[1]));
      pair_held_back :
      cover (check.check_valid == 2'b11 && check.check_accept == 2'b01
          && check.check_index[0] == check.check_index[1]
          && pair_level[LEVEL_W-1:LEVEL_FRAC_W] >= BURST_W'(check.check_cost[1]));
      clamp_under_pair :
      cover (regulator.burst_lowered && pair_both
          && check.check_index[0] == regulator.access_index);
      count_turns :
      cover (owed[0] == count_t'(2) && accepted[0] == count_t'(2) && retired[0] == count_t'(2));
    end
  end
`endif

endmodule
