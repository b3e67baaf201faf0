// Access decision of the range matcher

module arn_formal_matcher
  import arn_pkg::*;
  import arn_formal_matcher_pkg::*;
(
    input logic clk,
    input matcher_free_t free
);

  localparam int unsigned Stages = 3;

  arn_req_if request ();
  arn_table_if #(.NumRegions(MatcherRegions)) table_bus ();
  arn_epoch_if epoch ();
  arn_dec_if decision ();

  logic rst_n;
  logic started = 1'b0;
  logic previous_run;
  levels_t previous_level;
  lane_expect_t [1:0] compare_expect;

  logic [Stages-1:0][1:0] expect_valid;
  lane_expect_t [Stages-1:0][1:0] expect_lane_q;

  // Drive the matcher from the free inputs
  assign rst_n = free.rst_n;
  assign request.valid = free.valid;
  assign request.req = free.req;
  assign table_bus.region = free.region;
  assign table_bus.ident = free.ident;
  assign table_bus.epoch = free.epoch;
  assign table_bus.order_stage1 = free.order_stage1;
  assign table_bus.priority_stage1 = free.priority_stage1;
  assign decision.release_count = '0;

  arn_range_matcher #(
      .PortIndex (MatcherPort),
      .NumRegions(MatcherRegions)
  ) matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch),
      .dec_out(decision)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  always_comb begin
    assume (started || !rst_n);
  end

  // Keep the priorities of the last cycle, which the table copies for the resolve stages
  always_ff @(posedge clk) begin
    previous_run   <= rst_n;
    previous_level <= region_levels(free.region);
  end

  // Hold the table to its interface rules
  always_comb begin
    assume (!previous_run || table_bus.priority_stage1 == previous_level);
    assume (!previous_run || table_bus.order_stage1 == group_order(previous_level));
  end

  // Hold the requests to the unpacker's rules
  for (genvar lane = 0; lane < 2; lane++) begin : g_request
    always_comb begin
      assume (!rst_n || !request.valid[lane] || request_legal(request.req[lane]));
    end
  end

  // Decide in the compare cycle and carry the expected decisions down a pipeline of their own
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      compare_expect[lane] =
          expect_lane(free.req[lane], free.region, free.ident[MatcherPort], free.epoch);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid <= {expect_valid[Stages-2:0], request.valid};
    end
  end

  always_ff @(posedge clk) begin
    expect_lane_q <= {expect_lane_q[Stages-2:0], compare_expect};
  end

  // Count every compared header under the table's epoch
  always_comb begin
    if (started) begin
      assert (epoch.count_valid == request.valid);
      assert (epoch.count_valid == '0 || epoch.count_epoch == table_bus.epoch);
    end
  end

  // Match the valid flags of every stage
  always_comb begin
    if (started) begin
      assert (matcher.first_valid == expect_valid[0]);
      assert (matcher.second_valid == expect_valid[1]);
      assert (decision.valid == expect_valid[2]);
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // Strengthen the induction with the state of each stage. The region compare of a header
    // denied before the match is left out, because a malformed header's page fields carry no
    // meaning.
    always_comb begin
      if (started) begin
        assert (!expect_valid[0][lane] || matcher.first_carry[lane] == expect_lane_q[0][lane].carry);
        assert (!expect_valid[0][lane] || expect_lane_q[0][lane].carry.early_reason != RSN_NONE
            || matcher.group_best[lane] == expect_lane_q[0][lane].group);
        assert (!expect_valid[1][lane]
            || matcher.second_carry[lane] == expect_lane_q[1][lane].carry);
        assert (!expect_valid[1][lane] || expect_lane_q[1][lane].carry.early_reason != RSN_NONE
            || matcher.second_group[lane] == expect_lane_q[1][lane].group);
      end
    end

    // Keep each expected decision in step with its own group winners
    for (genvar stage = 0; stage < Stages; stage++) begin : g_stage
      always_comb begin
        assert (!started || !expect_valid[stage][lane]
            || expect_lane_q[stage][lane].dec == decide_from_groups(
            expect_lane_q[stage][lane].carry, expect_lane_q[stage][lane].group));
      end
    end

    // Give every decision of the access rule
    always_comb begin
      if (started) begin
        assert (!decision.valid[lane] || decision.dec[lane] == expect_lane_q[2][lane].dec);
      end
    end
  end

endmodule
