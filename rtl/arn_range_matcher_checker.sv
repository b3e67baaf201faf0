// Range matcher checker

module arn_range_matcher_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] req_valid,
    input req_t [1:0] req,
    input xlat_t [1:0] xlat,
    input logic [EPOCH_W-1:0] req_epoch,
    input logic [EPOCH_W-1:0] region_epoch,
    input logic [EPOCH_W-1:0] stage1_epoch,
    input logic [1:0] dec_valid,
    input dec_t [1:0] dec,
    input logic [1:0] first_valid,
    input logic [1:0][EPOCH_W-1:0] first_epoch,
    input logic [1:0][NumRegions-1:0] first_hit,
    input logic [1:0][resolve_groups(NumRegions)-1:0][resolve_group_size(NumRegions)-1:0] group_win,
    input logic [1:0] second_valid,
    input logic [1:0][resolve_groups(NumRegions)-1:0] final_win,
    input logic [1:0] table_permit,
    input logic [1:0] governed,
    input regulator_t [1:0] lookup_result,
    input regulator_t [1:0] second_regulator,
    input req_t [1:0] second_req,
    input logic [1:0] check_valid,
    input logic [1:0][REGULATOR_IDX_W-1:0] check_index,
    input logic [1:0][1:0] check_cost,
    input logic [1:0] check_accept,
    input logic [1:0] decision_permit,
    input reason_e [1:0] decision_reason
);

  localparam int unsigned Latency = 3;
  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);

  // Lane order
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> req_valid[0])
  else $error("arn_range_matcher: request on lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) dec_valid[1] |-> dec_valid[0])
  else $error("arn_range_matcher: decision on lane 1 without lane 0");

  // Same-epoch regions and priorities
  assert property (@(posedge clk) disable iff (!rst_n) |req_valid |-> req_epoch == region_epoch)
  else
    $error(
        "arn_range_matcher: request of epoch %0d compared with regions of epoch %0d",
        req_epoch,
        region_epoch
    );

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        first_valid[lane] |-> first_epoch[lane] == stage1_epoch)
    else
      $error(
          "arn_range_matcher: lane %0d of epoch %0d resolved with priorities of epoch %0d",
          lane,
          first_epoch[lane],
          stage1_epoch
      );

    // One winner per hit group
    for (genvar g = 0; g < NumGroups; g++) begin : g_group
      logic any_hit;

      always_comb begin
        any_hit = 1'b0;
        for (int i = 0; i < GroupSize; i++) begin
          if (g * GroupSize + i < NumRegions) any_hit |= first_hit[lane][g*GroupSize+i];
        end
      end

      assert property (@(posedge clk) disable iff (!rst_n) first_valid[lane] |-> $onehot0(
          group_win[lane][g]
      ) && (|group_win[lane][g] == any_hit))
      else $error("arn_range_matcher: lane %0d group %0d has no single winner", lane, g);
    end

    // One winning group
    assert property (@(posedge clk) disable iff (!rst_n) second_valid[lane] |-> $onehot0(
        final_win[lane]
    ))
    else $error("arn_range_matcher: lane %0d has more than one winning group", lane);

    // Fixed latency and carried fields
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> ##Latency dec_valid[lane])
    else $error("arn_range_matcher: lane %0d decision missing", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] |-> $past(req_valid[lane], Latency))
    else $error("arn_range_matcher: lane %0d decision without a request", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> ##Latency dec[lane].req == $past(
        req[lane], Latency
    ))
    else $error("arn_range_matcher: lane %0d request fields changed", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> ##Latency dec[lane].xlat == $past(
        xlat[lane], Latency
    ))
    else $error("arn_range_matcher: lane %0d translation result changed", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> ##Latency dec[lane].epoch == $past(
        req_epoch, Latency
    ))
    else $error("arn_range_matcher: lane %0d decision epoch differs from the translation", lane);

    // Translation misses
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] && xlat[lane].window_hit |-> xlat[lane].enabled
        && req[lane].malformed == RSN_NONE)
    else $error("arn_range_matcher: lane %0d window hit without translation", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].reason == RSN_TRANSLATE |-> dec[lane].xlat.enabled
        && !dec[lane].xlat.window_hit && dec[lane].req.malformed == RSN_NONE
        && !dec[lane].region_hit)
    else $error("arn_range_matcher: lane %0d TRANSLATE without a translation miss", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].req.malformed == RSN_NONE && dec[lane].xlat.enabled
        && !dec[lane].xlat.window_hit |-> !dec[lane].permit
        && dec[lane].reason inside {RSN_SOURCE, RSN_PARTITION, RSN_TRANSLATE})
    else $error("arn_range_matcher: lane %0d translation miss not denied by its reason", lane);

    // Reason and region consistency
    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].permit |-> dec[lane].reason == RSN_NONE
        && dec[lane].region_hit)
    else $error("arn_range_matcher: lane %0d permit without a region", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && !dec[lane].permit |-> dec[lane].reason != RSN_NONE)
    else $error("arn_range_matcher: lane %0d denial without a reason", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].req.malformed != RSN_NONE |-> !dec[lane].permit
        && dec[lane].reason == dec[lane].req.malformed && !dec[lane].region_hit)
    else $error("arn_range_matcher: lane %0d malformed reason lost", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].reason inside {RSN_STRADDLE, RSN_PERMISSION}
        |-> dec[lane].region_hit)
    else $error("arn_range_matcher: lane %0d region denial without a region", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && !dec[lane].region_hit |-> dec[lane].region == '0)
    else $error("arn_range_matcher: lane %0d region set without a hit", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].region_hit |-> int'(dec[lane].region) < NumRegions)
    else $error("arn_range_matcher: lane %0d region out of range", lane);

    // Regulator check only for permitted, governed requests
    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] == (second_valid[lane] && table_permit[lane] && governed[lane]))
    else $error("arn_range_matcher: lane %0d regulator check valid differs", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        second_valid[lane] |-> decision_permit[lane] == (table_permit[lane]
        && (!governed[lane] || check_accept[lane])))
    else $error("arn_range_matcher: lane %0d final permit differs from table and regulator",
                lane);

    // Refusals only from a permitting table and a regulator
    assert property (@(posedge clk) disable iff (!rst_n)
        second_valid[lane] && decision_reason[lane] == RSN_RATE |-> table_permit[lane]
        && governed[lane] && check_valid[lane] && !check_accept[lane])
    else $error("arn_range_matcher: lane %0d RATE without a table permit and a refusal", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        second_valid[lane] && table_permit[lane] && !decision_permit[lane]
        |-> decision_reason[lane] == RSN_RATE)
    else $error("arn_range_matcher: lane %0d refusal without reason RATE", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        dec_valid[lane] && dec[lane].regulator.valid |-> dec[lane].permit)
    else $error("arn_range_matcher: lane %0d regulator kept without a permit", lane);

    // Decide on the regulator of the lookup two cycles before
    assert property (@(posedge clk) disable iff (!rst_n)
        second_valid[lane] |-> second_regulator[lane] == $past(lookup_result[lane], 2))
    else $error("arn_range_matcher: lane %0d regulator differs from its lookup", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] |-> check_index[lane] == second_regulator[lane].index)
    else $error("arn_range_matcher: lane %0d checked on another regulator", lane);

    // Cost one to three beats, one for an atomic
    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] |-> check_cost[lane] inside {2'd1, 2'd2, 2'd3}
        && check_cost[lane] == second_req[lane].lines)
    else $error("arn_range_matcher: lane %0d cost %0d out of range", lane, check_cost[lane]);

    assert property (@(posedge clk) disable iff (!rst_n)
        check_valid[lane] && is_atomic(second_req[lane].opcode) |-> check_cost[lane] == 2'd1)
    else $error("arn_range_matcher: lane %0d atomic costs %0d", lane, check_cost[lane]);
  end

endmodule

bind arn_range_matcher arn_range_matcher_checker #(
    .NumRegions(NumRegions)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_in.valid),
    .req(req_in.req),
    .xlat(req_in.xlat),
    .req_epoch(req_in.epoch),
    .region_epoch(table_in.region_epoch),
    .stage1_epoch(table_in.stage1_epoch),
    .dec_valid(dec_out.valid),
    .dec(dec_out.dec),
    .first_valid(first_valid),
    .first_epoch({first_carry[1].epoch, first_carry[0].epoch}),
    .first_hit(first_hit),
    .group_win(group_win),
    .second_valid(second_valid),
    .final_win(final_win),
    .table_permit({table_decision[1].permit, table_decision[0].permit}),
    .governed(governed),
    .lookup_result(rate.lookup_result),
    .second_regulator({second_carry[1].regulator, second_carry[0].regulator}),
    .second_req({second_carry[1].req, second_carry[0].req}),
    .check_valid(rate.check_valid),
    .check_index(rate.check_index),
    .check_cost(rate.check_cost),
    .check_accept(rate.check_accept),
    .decision_permit({decision[1].permit, decision[0].permit}),
    .decision_reason({decision[1].reason, decision[0].reason})
);
