// Access decision of the check pipeline

// Give every check as an immediate assertion for SymbiYosys and as a concurrent one in
// simulation, and every input rule as an assumption or a concurrent assertion
`ifdef ARN_FORMAL_SIM
`define ARN_MATCHER_CHECK(name, ante, cons, msg) \
  name: assert property (@(posedge clk) disable iff (!started) (ante) |-> (cons)) else $error msg;
`define ARN_MATCHER_RULE(name, cond, msg) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (cond)) else $error msg;
`else
`define ARN_MATCHER_CHECK(name, ante, cons, msg) \
  always_comb if (started) name: assert (!(ante) || (cons));
`define ARN_MATCHER_RULE(name, cond, msg) \
  always_comb if (rst_n) name: assume (cond);
`endif

module arn_formal_matcher
  import arn_pkg::*;
  import arn_formal_matcher_pkg::*;
(
    input logic clk,
    input matcher_free_t free
);

  // Translation register, compare, first and second resolve
  localparam int unsigned Stages = 4;

  arn_req_if request ();
  arn_table_if #(
      .NumRegions(MatcherRegions),
      .NumWindows(MatcherWindows)
  ) table_bus ();
  arn_epoch_if epoch ();
  arn_xlat_if translated ();
  arn_dec_if decision ();
  arn_rate_if rate ();

  logic rst_n;
  logic started = 1'b0;

  // Active table as the region table drives it
  window_set_t window_active;
  logic [NUM_PORTS-1:0] enable_active;
  logic [EPOCH_W-1:0] epoch_active;
  region_set_t region_committed;
  ident_t [NUM_PORTS-1:0] ident_committed;
  region_set_t region_active;
  ident_t [NUM_PORTS-1:0] ident_active;
  logic [EPOCH_W-1:0] region_epoch;
  levels_t level_copy;
  logic [EPOCH_W-1:0] level_epoch;

  // Expected results, one register per pipeline stage
  translated_t [1:0] translate_expect;
  lane_expect_t [1:0] compare_expect;
  logic [Stages-1:0][1:0] expect_valid;
  translated_t [1:0] translated_q;
  logic [EPOCH_W-1:0] translated_epoch_q;
  lane_expect_t [Stages-1:1][1:0] expect_lane_q;
  logic [1:0] accept_q;

  // Drive the pipeline from the free inputs
  assign rst_n = free.rst_n;
  assign request.valid = free.valid;
  assign request.req = free.req;
  assign decision.release_count = '0;

  // Find and accept regulators freely
  assign rate.lookup_result = free.regulator;
  assign rate.check_accept = free.accept;

  arn_addr_translate #(
      .PortIndex (MatcherPort),
      .NumWindows(MatcherWindows)
  ) translate_stage (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch),
      .req_out(translated)
  );

  arn_range_matcher #(
      .PortIndex (MatcherPort),
      .NumRegions(MatcherRegions)
  ) matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(translated),
      .table_in(table_bus),
      .rate(rate),
      .dec_out(decision)
  );

  // Start in reset
  always_ff @(posedge clk) started <= 1'b1;

  `ARN_MATCHER_RULE(reset_first, started, ("matcher harness: no reset in the first cycle"))

  // Hold the requests to the unpacker's rules
  for (genvar lane = 0; lane < 2; lane++) begin : g_request
    `ARN_MATCHER_RULE(request_rule, !request.valid[lane] || request_legal(request.req[lane]),
                      ("matcher harness: lane %0d request breaks the unpacker rules", lane))
  end

  // Commit a table at any edge. Windows, enables and the epoch load at the commit edge, and
  // regions and identities one edge later. The priority copies follow the regions by one more
  // edge.
  always_ff @(posedge clk) begin
    if (free.commit) begin
      window_active <= free.window;
      enable_active <= free.translate_enable;
      epoch_active <= epoch_active + 1'b1;
      region_committed <= free.region;
      ident_committed <= free.ident;
    end
    region_active <= region_committed;
    ident_active <= ident_committed;
    region_epoch <= epoch_active;
    level_copy <= region_levels(region_active);
    level_epoch <= region_epoch;
  end

  // Keep the page bits below each window's size
  always_comb begin
    for (int w = 0; w < MatcherWindows; w++) begin
      for (int b = 0; b < PAGE_W; b++) begin
        table_bus.window_keep[w][b] = b < int'(window_active[w].size);
      end
    end
  end

  assign table_bus.window = window_active;
  assign table_bus.translate_enable = enable_active;
  assign table_bus.epoch = epoch_active;
  assign table_bus.region = region_active;
  assign table_bus.ident = ident_active;
  assign table_bus.region_epoch = region_epoch;
  assign table_bus.priority_stage1 = level_copy;
  assign table_bus.order_stage1 = group_order(level_copy);
  assign table_bus.stage1_epoch = level_epoch;

  // Translate with the windows of the translation cycle, and decide with the regions and
  // identity of the next cycle, which belong to the same commit
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      translate_expect[lane] = translate(free.req[lane], window_active, enable_active[MatcherPort]);
      compare_expect[lane] = expect_lane(
        translated_q[lane],
        region_active,
        ident_active[MatcherPort],
        translated_epoch_q,
        free.regulator[lane]
      );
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
    translated_q <= translate_expect;
    translated_epoch_q <= epoch_active;
    expect_lane_q[1] <= compare_expect;
    expect_lane_q[2] <= expect_lane_q[1];
    expect_lane_q[3] <= expect_lane_q[2];
    for (int lane = 0; lane < 2; lane++) begin
      expect_lane_q[3][lane].dec <= regulate(expect_lane_q[2][lane].dec, free.accept[lane]);
    end
    accept_q <= free.accept;
  end

  // Compare the carry and group winner copies with the matcher's own fields. The check holds in
  // every state when the layouts agree, so it is asserted from the first step, where a copy out
  // of step fails at once instead of leaving the induction undecided.
  logic layout_same;

  always_comb begin
    carry_expect_t carry;
    group_expect_t group;
    layout_same = 1'b1;
    for (int lane = 0; lane < 2; lane++) begin
      carry = carry_expect_t'(matcher.first_carry[lane]);
      layout_same &= carry.req == matcher.first_carry[lane].req
          && carry.xlat == matcher.first_carry[lane].xlat
          && carry.early_reason == matcher.first_carry[lane].early_reason
          && carry.epoch == matcher.first_carry[lane].epoch
          && carry.regulator == matcher.first_carry[lane].regulator;
      for (int g = 0; g < MatcherGroups; g++) begin
        group = group_expect_t'(matcher.group_best[lane][g]);
        layout_same &= group.valid == matcher.group_best[lane][g].valid
            && group.level == matcher.group_best[lane][g].level
            && group.index == matcher.group_best[lane][g].index
            && group.covered == matcher.group_best[lane][g].covered
            && group.grant == matcher.group_best[lane][g].grant;
      end
    end
  end

`ifdef ARN_FORMAL_SIM
  record_layout: assert property (@(posedge clk) layout_same)
    else $error("matcher harness: carry or group copy differs from the matcher's layout");
`else
  always_comb record_layout: assert (layout_same);
`endif

  // Count every header in its translation cycle under the table's epoch
  `ARN_MATCHER_CHECK(counted_requests, 1'b1, epoch.count_valid == request.valid,
                     ("matcher harness: count_valid differs from the requests"))
  `ARN_MATCHER_CHECK(counted_epoch, epoch.count_valid != '0, epoch.count_epoch == epoch_active,
                     ("matcher harness: counted epoch is not the translation cycle's"))

  // Match the valid flags of every stage
  `ARN_MATCHER_CHECK(translated_valid, 1'b1, translated.valid == expect_valid[0],
                     ("matcher harness: translated valid differs"))
  `ARN_MATCHER_CHECK(first_valid, 1'b1, matcher.first_valid == expect_valid[1],
                     ("matcher harness: first resolve valid differs"))
  `ARN_MATCHER_CHECK(second_valid, 1'b1, matcher.second_valid == expect_valid[2],
                     ("matcher harness: second resolve valid differs"))
  `ARN_MATCHER_CHECK(decision_valid, 1'b1, decision.valid == expect_valid[3],
                     ("matcher harness: decision valid differs"))

  // Give the epoch of the translation cycle to both lanes
  `ARN_MATCHER_CHECK(translated_epoch, expect_valid[0] != '0,
                     translated.epoch == translated_epoch_q,
                     ("matcher harness: translated epoch is not the translation cycle's"))

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // Give the translated request of the window rule, which keeps it inside the address space
    `ARN_MATCHER_CHECK(translated_inside, expect_valid[0][lane],
                       request_legal(translated_q[lane].req),
                       ("matcher harness: lane %0d translated past the address space", lane))
    `ARN_MATCHER_CHECK(translated_request, expect_valid[0][lane],
                       translated.req[lane] == translated_q[lane].req,
                       ("matcher harness: lane %0d translated request differs", lane))
    `ARN_MATCHER_CHECK(translated_fields, expect_valid[0][lane],
                       translated.xlat[lane] == translated_q[lane].xlat,
                       ("matcher harness: lane %0d translation fields differ", lane))

    // Strengthen the induction with the state of each resolve stage. The region compare of
    // a header denied before the match is left out, because a malformed header's page
    // fields carry no meaning.
    `ARN_MATCHER_CHECK(first_carry, expect_valid[1][lane],
                       matcher.first_carry[lane] == expect_lane_q[1][lane].carry,
                       ("matcher harness: lane %0d first resolve carry differs", lane))
    `ARN_MATCHER_CHECK(
        first_groups,
        expect_valid[1][lane] && expect_lane_q[1][lane].carry.early_reason == RSN_NONE,
        matcher.group_best[lane] == expect_lane_q[1][lane].group,
        ("matcher harness: lane %0d group winners differ", lane))
    `ARN_MATCHER_CHECK(second_carry, expect_valid[2][lane],
                       matcher.second_carry[lane] == expect_lane_q[2][lane].carry,
                       ("matcher harness: lane %0d second resolve carry differs", lane))
    `ARN_MATCHER_CHECK(
        second_groups,
        expect_valid[2][lane] && expect_lane_q[2][lane].carry.early_reason == RSN_NONE,
        matcher.second_group[lane] == expect_lane_q[2][lane].group,
        ("matcher harness: lane %0d registered group winners differ", lane))

    // Look up the regulator by the translated request's partition
    `ARN_MATCHER_CHECK(lookup_partition, expect_valid[0][lane],
                       rate.lookup_partition[lane] == translated_q[lane].req.partition,
                       ("matcher harness: lane %0d looks up another partition", lane))

    // Check exactly the permitted, governed requests, at their cost in lines
    `ARN_MATCHER_CHECK(
        check_request, 1'b1,
        rate.check_valid[lane] == (expect_valid[2][lane] && expect_lane_q[2][lane].dec.permit
            && expect_lane_q[2][lane].carry.regulator.valid),
        ("matcher harness: lane %0d regulator check differs", lane))
    `ARN_MATCHER_CHECK(
        check_fields, rate.check_valid[lane],
        rate.check_index[lane] == expect_lane_q[2][lane].carry.regulator.index
            && rate.check_cost[lane] == expect_lane_q[2][lane].carry.req.lines,
        ("matcher harness: lane %0d regulator check fields differ", lane))

    // Keep each expected decision in step with its own group winners and, in the decision
    // register, with the regulator's answer
    for (genvar stage = 1; stage < Stages - 1; stage++) begin : g_stage
      `ARN_MATCHER_CHECK(
          expected_groups, expect_valid[stage][lane],
          expect_lane_q[stage][lane].dec == decide_from_groups(
              expect_lane_q[stage][lane].carry, expect_lane_q[stage][lane].group),
          ("matcher harness: lane %0d expected decision differs from its groups", lane))
    end
    `ARN_MATCHER_CHECK(
        expected_regulated, expect_valid[Stages-1][lane],
        expect_lane_q[Stages-1][lane].dec == regulate(
            decide_from_groups(
                expect_lane_q[Stages-1][lane].carry, expect_lane_q[Stages-1][lane].group),
            accept_q[lane]),
        ("matcher harness: lane %0d expected decision differs from its answer", lane))

    // Give every decision of the access rule
    `ARN_MATCHER_CHECK(decision_rule, decision.valid[lane],
                       decision.dec[lane] == expect_lane_q[3][lane].dec,
                       ("matcher harness: lane %0d decision breaks the access rule", lane))
  end

endmodule

`undef ARN_MATCHER_CHECK
`undef ARN_MATCHER_RULE
