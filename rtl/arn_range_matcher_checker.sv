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
    input logic [EPOCH_W-1:0] table_epoch,
    input logic [1:0] count_valid,
    input logic [EPOCH_W-1:0] count_epoch,
    input logic [1:0] dec_valid,
    input dec_t [1:0] dec,
    input logic [1:0] first_valid,
    input logic [1:0][NumRegions-1:0] first_hit,
    input logic [1:0][resolve_groups(NumRegions)-1:0][resolve_group_size(NumRegions)-1:0] group_win,
    input logic [1:0] second_valid,
    input logic [1:0][resolve_groups(NumRegions)-1:0] final_win
);

  localparam int unsigned Latency = 3;
  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);

  // Lane order
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> req_valid[0])
  else $error("arn_range_matcher: request on lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) dec_valid[1] |-> dec_valid[0])
  else $error("arn_range_matcher: decision on lane 1 without lane 0");

  // Epoch counting in the compare cycle
  assert property (@(posedge clk) disable iff (!rst_n) count_valid == req_valid)
  else $error("arn_range_matcher: count_valid differs from the compared requests");

  assert property (@(posedge clk) disable iff (!rst_n) |count_valid |-> count_epoch == table_epoch)
  else $error("arn_range_matcher: counted epoch differs from the table epoch");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // One winner in every group that has a hit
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
        req_valid[lane] |-> ##Latency dec[lane].epoch == $past(
        table_epoch, Latency
    ))
    else $error("arn_range_matcher: lane %0d decision epoch differs from the compare cycle", lane);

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
  end

endmodule

bind arn_range_matcher arn_range_matcher_checker #(
    .NumRegions(NumRegions)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_in.valid),
    .req(req_in.req),
    .table_epoch(table_in.epoch),
    .count_valid(epoch_count.count_valid),
    .count_epoch(epoch_count.count_epoch),
    .dec_valid(dec_out.valid),
    .dec(dec_out.dec),
    .first_valid(first_valid),
    .first_hit(first_hit),
    .group_win(group_win),
    .second_valid(second_valid),
    .final_win(final_win)
);
