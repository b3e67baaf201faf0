// Region table checker

module arn_region_table_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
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
    input logic [EPOCH_W-1:0] region_epoch,
    input logic [EPOCH_W-1:0] stage1_epoch,
    input region_t [NumRegions-1:0] shadow_region,
    input region_t [NumRegions-1:0] active_region,
    input window_t [NumWindows-1:0] shadow_window,
    input window_t [NumWindows-1:0] active_window,
    input logic [NumWindows-1:0][PAGE_W-1:0] window_keep,
    input ident_t [NumPorts-1:0] shadow_ident,
    input ident_t [NumPorts-1:0] active_ident,
    input logic [NumPorts-1:0] shadow_translate,
    input logic [NumPorts-1:0] translate_enable,
    input logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1
);

  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);
  localparam int unsigned MaxWindowSize = PAGE_W;

  logic [NumRegions-1:0][PRIORITY_W-1:0] active_priority;
  logic [ NumGroups-1:0][GroupPairs-1:0] active_order;
  logic [NumWindows-1:0][    PAGE_W-1:0] expected_keep;
  logic                                  settled;

  // Gather the active priorities
  always_comb begin
    for (int r = 0; r < NumRegions; r++) begin
      active_priority[r] = active_region[r].priority_level;
    end
  end

  // Expect the pairwise group order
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

  // Expect keep masks from sizes
  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      int unsigned size;
      size = int'(active_window[w].size);
      if (size > MaxWindowSize) begin
        size = MaxWindowSize;
      end
      for (int i = 0; i < PAGE_W; i++) begin
        expected_keep[w][i] = i < size;
      end
    end
  end

  // Hold off the two-edge properties in the first cycle after reset, because their $past
  // values still come from the reset cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
    end else begin
      settled <= 1'b1;
    end
  end

  // Commit outcome
  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |-> cfg_write && !cfg_error)
  else $error("arn_region_table: commit accepted outside a clean write");

  assert property (@(posedge clk) disable iff (!rst_n) cfg_error |-> cfg_write)
  else $error("arn_region_table: error outside a write");

  // Window load at the commit
  assert property (@(posedge clk) disable iff (!rst_n) commit_accepted |=> epoch == $past(
      epoch
  ) + 1'b1 && active_window == $past(
      shadow_window
  ) && translate_enable == $past(
      shadow_translate
  ))
  else $error("arn_region_table: accepted commit did not load the windows at its edge");

  assert property (@(posedge clk) disable iff (!rst_n) !commit_accepted |=> $stable(
      epoch
  ) && $stable(
      active_window
  ) && $stable(
      translate_enable
  ))
  else $error("arn_region_table: windows changed without a commit");

  assert property (@(posedge clk) disable iff (!rst_n) window_keep == expected_keep)
  else $error("arn_region_table: window keep mask does not follow the window size");

  // Region load one edge later
  assert property (@(posedge clk) disable iff (!rst_n) settled && $past(
      commit_accepted
  ) |=> active_region == $past(
      shadow_region, 2
  ) && active_ident == $past(
      shadow_ident, 2
  ))
  else $error("arn_region_table: regions of a commit differ from the bank of its windows");

  assert property (@(posedge clk) disable iff (!rst_n) settled && !$past(
      commit_accepted
  ) |=> $stable(
      active_region
  ) && $stable(
      active_ident
  ))
  else $error("arn_region_table: regions changed outside the edge after a commit");

  // Copy epochs lag by one
  assert property (@(posedge clk) disable iff (!rst_n) settled |-> region_epoch == $past(epoch))
  else $error("arn_region_table: region epoch does not lag the epoch by one edge");

  assert property (@(posedge clk) disable iff (!rst_n) settled |-> stage1_epoch == $past(
      region_epoch
  ))
  else $error("arn_region_table: stage-1 epoch does not lag the region epoch by one edge");

  // Drain tracking
  assert property (@(posedge clk) disable iff (!rst_n) commit_drained |-> pending && older_idle)
  else $error("arn_region_table: drain signalled while not pending or still busy");

  assert property (@(posedge clk) disable iff (!rst_n)
      commit_drained && !commit_accepted |=> !pending)
  else $error("arn_region_table: pending kept after the drain");

  // Stage-1 order and priorities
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
    .NumWindows(NumWindows),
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
    .region_epoch(table_out.region_epoch),
    .stage1_epoch(table_out.stage1_epoch),
    .shadow_region(shadow_region),
    .active_region(active_region),
    .shadow_window(shadow_window),
    .active_window(active_window),
    .window_keep(table_out.window_keep),
    .shadow_ident(shadow_ident),
    .active_ident(active_ident),
    .shadow_translate(shadow_translate),
    .translate_enable(table_out.translate_enable),
    .order_stage1(table_out.order_stage1),
    .priority_stage1(table_out.priority_stage1)
);
