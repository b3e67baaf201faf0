// Region table checker

module arn_region_table_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumPorts   = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,
    input logic cfg_write,
    input logic cfg_error,
    input logic commit_accepted,
    input logic commit_drained,
    input logic pending,
    input logic older_idle,
    input logic [EPOCH_W-1:0] epoch,
    input region_t [NumRegions-1:0] shadow_region,
    input region_t [NumRegions-1:0] active_region,
    input ident_t [NumPorts-1:0] shadow_ident,
    input ident_t [NumPorts-1:0] active_ident,
    input logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1
);

  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);

  logic [NumRegions-1:0][PRIORITY_W-1:0] active_priority;
  logic [ NumGroups-1:0][GroupPairs-1:0] active_order;

  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      active_priority[r] = active_region[r].priority_level;
    end
  end

  // Expect a region ahead of each later one of its group that does not outrank it
  always_comb begin
    active_order = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int j = 1; j < GroupSize; j++) begin
        for (int i = 0; i < j; i++) begin
          if (g * GroupSize + j < NumRegions) begin
            active_order[g][resolve_pair(i, j, GroupSize)] =
                !(active_priority[g*GroupSize+j] > active_priority[g*GroupSize+i]);
          end
        end
      end
    end
  end

  // Commit outcome
  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |-> cfg_write && !cfg_error)
  else $error("arn_region_table: commit accepted outside a clean write");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_error |-> cfg_write)
  else $error("arn_region_table: error outside a write");

  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |=> epoch == $past(
      epoch
  ) + 1'b1 && active_region == $past(
      shadow_region
  ) && active_ident == $past(
      shadow_ident
  ))
  else $error("arn_region_table: accepted commit did not load the active bank");

  assert property (@(posedge clk) disable iff (!rst_n) !commit_accepted |=> $stable(
      epoch
  ) && $stable(
      active_region
  ) && $stable(
      active_ident
  ))
  else $error("arn_region_table: active bank changed without a commit");

  // Drain tracking
  assert property (@(posedge clk) disable iff (!rst_n) commit_drained |-> pending && older_idle)
  else $error("arn_region_table: drain signalled while not pending or still busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_drained && !commit_accepted |=> !pending)
  else $error("arn_region_table: pending kept after the drain");

  // Order and priorities of the compare cycle
  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> order_stage1 == $past(
      active_order
  ))
  else $error("arn_region_table: group order out of step with the priorities");

  assert property (@(posedge clk) disable iff (!rst_n) rst_n |=> priority_stage1 == $past(
      active_priority
  ))
  else $error("arn_region_table: priority copy out of step");

endmodule

bind arn_region_table arn_region_table_checker #(
    .NumRegions(NumRegions),
    .NumPorts  (NumPorts)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .cfg_write(cfg.write),
    .cfg_error(cfg.error),
    .commit_accepted(commit_accepted),
    .commit_drained(commit_drained),
    .pending(pending),
    .older_idle(older_idle),
    .epoch(epoch),
    .shadow_region(shadow_region),
    .active_region(active_region),
    .shadow_ident(shadow_ident),
    .active_ident(active_ident),
    .order_stage1(table_out.order_stage1),
    .priority_stage1(table_out.priority_stage1)
);
