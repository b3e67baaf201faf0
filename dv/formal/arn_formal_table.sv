// Formal region table

module arn_formal_table
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input formal_table_t new_table,

    arn_table_if.table_side table_out,
    input logic [NUM_EPOCHS-1:0] epoch_busy,

    // Table of the commit whose windows are active
    output formal_table_t committed
);

  localparam ident_t IdentReset = '{source_low: '0, source_high: '1, partition_mask: '1};

  localparam int unsigned GroupSize = resolve_group_size(FormalRegions);
  localparam int unsigned NumGroups = resolve_groups(FormalRegions);

  logic [EPOCH_W-1:0] epoch;
  logic commit_accepted;
  logic region_load;
  region_t [FormalRegions-1:0] region;
  ident_t ident;
  logic [EPOCH_W-1:0] region_epoch;
  logic [NumGroups-1:0][resolve_group_pairs(FormalRegions)-1:0] order;

  // Refuse a commit while the next epoch is in use
  assign commit_accepted = rst_n && commit && !epoch_busy[epoch+1'b1];

  // Load windows, the enable and the epoch at the commit edge, and keep the regions and the
  // identity of the same commit for the next edge
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      committed.window <= '0;
      committed.translate <= 1'b0;
      committed.region <= '0;
      committed.ident <= IdentReset;
      epoch <= '0;
    end else if (commit_accepted) begin
      for (int w = 0; w < FormalWindows; w++) begin
        committed.window[w] <= new_table.window[w];
        committed.window[w].in_base <= PAGE_W'(new_table.window[w].in_base[PageBits-1:0]);
        committed.window[w].out_base <= PAGE_W'(new_table.window[w].out_base[PageBits-1:0]);
        committed.window[w].size <= WINDOW_SIZE_W'(new_table.window[w].size[SizeBits-1:0]);
      end
      committed.translate <= new_table.translate;
      for (int r = 0; r < FormalRegions; r++) begin
        committed.region[r] <= new_table.region[r];
        committed.region[r].base_page <= PAGE_W'(new_table.region[r].base_page[PageBits-1:0]);
        committed.region[r].limit_page <= PAGE_W'(new_table.region[r].limit_page[PageBits-1:0]);
        committed.region[r].source_low <= SRC_W'(new_table.region[r].source_low[SourceBits-1:0]);
        committed.region[r].source_high <= SRC_W'(new_table.region[r].source_high[SourceBits-1:0]);
      end
      committed.ident <= new_table.ident;
      committed.ident.source_low <= SRC_W'(new_table.ident.source_low[SourceBits-1:0]);
      committed.ident.source_high <= SRC_W'(new_table.ident.source_high[SourceBits-1:0]);
      epoch <= epoch + 1'b1;
    end
  end

  // Load the regions and the identity one edge after the windows
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_load <= 1'b0;
      region <= '0;
      ident <= IdentReset;
      region_epoch <= '0;
    end else begin
      region_load <= commit_accepted;
      if (region_load) begin
        region <= committed.region;
        ident  <= committed.ident;
      end
      region_epoch <= epoch;
    end
  end

  // Order each group and register the priorities as the table interface expects
  always_comb begin
    order = '0;
    for (int g = 0; g < NumGroups; g++) begin
      for (int j = 1; j < GroupSize; j++) begin
        for (int i = 0; i < j; i++) begin
          order[g][resolve_pair(i, j, GroupSize)] =
              !(region[g*GroupSize+j].priority_level > region[g*GroupSize+i].priority_level);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_out.order_stage1 <= '1;
      table_out.priority_stage1 <= '0;
      table_out.stage1_epoch <= '0;
    end else begin
      table_out.order_stage1 <= order;
      for (int r = 0; r < FormalRegions; r++) begin
        table_out.priority_stage1[r] <= region[r].priority_level;
      end
      table_out.stage1_epoch <= region_epoch;
    end
  end

  // Keep the page bits below each window's size
  always_comb begin
    for (int w = 0; w < FormalWindows; w++) begin
      for (int b = 0; b < PAGE_W; b++) begin
        table_out.window_keep[w][b] = b < int'(committed.window[w].size);
      end
    end
  end

  assign table_out.window = committed.window;
  assign table_out.epoch = epoch;
  assign table_out.region = region;
  assign table_out.region_epoch = region_epoch;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign table_out.translate_enable[p] = (p == 0) && committed.translate;
    assign table_out.ident[p] = (p == 0) ? ident : IdentReset;
  end

endmodule
