// Formal region table

module arn_formal_table
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic commit,
    input region_t [FormalRegions-1:0] new_region,
    input ident_t new_ident,

    arn_table_if.table_side table_out,
    input logic [NUM_EPOCHS-1:0] epoch_busy,

    output region_t [FormalRegions-1:0] region,
    output ident_t ident
);

  localparam ident_t IdentReset = '{source_low: '0, source_high: '1, partition_mask: '1};

  localparam int unsigned GroupSize = resolve_group_size(FormalRegions);
  localparam int unsigned NumGroups = resolve_groups(FormalRegions);

  logic [EPOCH_W-1:0] epoch;
  logic commit_accepted;
  logic [NumGroups-1:0][resolve_group_pairs(FormalRegions)-1:0] order;

  // Refuse a commit while the next epoch is in use
  assign commit_accepted = rst_n && commit && !epoch_busy[epoch+1'b1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region <= '0;
      ident  <= IdentReset;
      epoch  <= '0;
    end else if (commit_accepted) begin
      for (int r = 0; r < FormalRegions; r++) begin
        region[r] <= new_region[r];
        region[r].base_page <= PAGE_W'(new_region[r].base_page[PageBits-1:0]);
        region[r].limit_page <= PAGE_W'(new_region[r].limit_page[PageBits-1:0]);
        region[r].source_low <= SRC_W'(new_region[r].source_low[SourceBits-1:0]);
        region[r].source_high <= SRC_W'(new_region[r].source_high[SourceBits-1:0]);
      end
      ident <= new_ident;
      ident.source_low <= SRC_W'(new_ident.source_low[SourceBits-1:0]);
      ident.source_high <= SRC_W'(new_ident.source_high[SourceBits-1:0]);
      epoch <= epoch + 1'b1;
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
    end else begin
      table_out.order_stage1 <= order;
      for (int r = 0; r < FormalRegions; r++) begin
        table_out.priority_stage1[r] <= region[r].priority_level;
      end
    end
  end

  assign table_out.region = region;
  assign table_out.epoch  = epoch;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ident
    assign table_out.ident[p] = (p == 0) ? ident : IdentReset;
  end

endmodule
