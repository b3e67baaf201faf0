// Dual-lane range matcher

module arn_range_matcher
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex  = 0,
    parameter int unsigned NumRegions = NUM_REGIONS
) (
    input logic clk,
    input logic rst_n,

    arn_xlat_if.sink req_in,
    arn_table_if.lookup table_in,
    arn_rate_if.matcher rate,
    arn_dec_if.source dec_out
);

  localparam int unsigned NumLanes = 2;

  // Groups resolve in cycle 4 and the group winners in cycle 5.
  localparam int unsigned IndexW = resolve_levels(NumRegions);
  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned LocalW = $clog2(GroupSize);

  typedef struct packed {
    logic valid;
    logic [IndexW-1:0] index;
    logic covered;
    logic grant;
  } winner_t;

  typedef struct packed {
    logic valid;
    logic [PRIORITY_W-1:0] level;
    logic [LocalW-1:0] index;
    logic covered;
    logic grant;
  } group_winner_t;

  // Fields carried past compare
  typedef struct packed {
    req_t req;
    xlat_t xlat;
    reason_e early_reason;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
  } carry_t;

  // Compare stage
  logic [NumLanes-1:0] source_fail;
  logic [NumLanes-1:0] partition_fail;
  logic [NumLanes-1:0][NumRegions-1:0] hit;
  logic [NumLanes-1:0][NumRegions-1:0] covered;
  logic [NumLanes-1:0][NumRegions-1:0] grant;
  carry_t [NumLanes-1:0] compare_carry;

  // First resolve stage
  logic [NumLanes-1:0] first_valid;
  carry_t [NumLanes-1:0] first_carry;
  logic [NumLanes-1:0][NumRegions-1:0] first_hit;
  logic [NumLanes-1:0][NumRegions-1:0] first_covered;
  logic [NumLanes-1:0][NumRegions-1:0] first_grant;
  logic [NumLanes-1:0][NumGroups-1:0][GroupSize-1:0] group_win;
  group_winner_t [NumLanes-1:0][NumGroups-1:0] group_best;

  // Second resolve stage
  logic [NumLanes-1:0] second_valid;
  carry_t [NumLanes-1:0] second_carry;
  group_winner_t [NumLanes-1:0][NumGroups-1:0] second_group;
  logic [NumLanes-1:0][NumGroups-1:0] final_win;
  winner_t [NumLanes-1:0] final_best;
  dec_t [NumLanes-1:0] table_decision;
  logic [NumLanes-1:0] governed;
  dec_t [NumLanes-1:0] decision;

  if (NumRegions > (1 << REGION_IDX_W)) begin : g_size_check
    $error("arn_range_matcher: NumRegions above the region index range");
  end

  // Compare translated pages to regions
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_compare
    req_t  request;
    xlat_t xlat;
    logic  straddle_next;
    logic  wants_read;
    logic  wants_write;
    logic  wants_atomic;

    assign request = req_in.req[lane];
    assign xlat = req_in.xlat[lane];
    assign wants_read = request.opcode == OP_READ;
    assign wants_write = request.opcode == OP_WRITE;
    assign wants_atomic = is_atomic(request.opcode);

    // A straddle from the last page has no next page to hit.
    assign straddle_next = request.straddle && !(&request.start_page);

    arn_src_check src_check (
        .ident(table_in.ident[PortIndex]),
        .source(request.source),
        .partition(request.partition),
        .source_fail(source_fail[lane]),
        .partition_fail(partition_fail[lane])
    );

    for (genvar r = 0; r < NumRegions; r++) begin : g_region
      logic base_le_start;
      logic start_le_limit;
      logic [PAGE_W-1:0] next_bits;
      logic base_is_next;
      logic start_is_limit;
      logic source_in_range;
      logic allowed;

      assign base_le_start  = table_in.region[r].base_page <= request.start_page;
      assign start_le_limit = request.start_page <= table_in.region[r].limit_page;

      // Test base == start + 1 as base + ~start == 0 bit by bit, without a carry chain. Every
      // sum bit must be zero, so the carry into a bit is its operand XOR and the carry out is
      // the operand OR.
      always_comb begin
        logic [PAGE_W-1:0] same_bits;
        logic [PAGE_W-1:0] carry_bits;
        same_bits  = ~(table_in.region[r].base_page ^ request.start_page);
        carry_bits = (table_in.region[r].base_page | ~request.start_page) << 1;
        next_bits  = ~(same_bits ^ carry_bits);
      end

      assign base_is_next = &next_bits;
      assign start_is_limit = request.start_page == table_in.region[r].limit_page;
      assign source_in_range = request.source >= table_in.region[r].source_low
          && request.source <= table_in.region[r].source_high;
      assign allowed = (wants_read && table_in.region[r].perm_read)
          || (wants_write && table_in.region[r].perm_write)
          || (wants_atomic && table_in.region[r].perm_atomic);

      assign hit[lane][r] = table_in.region[r].enable && source_in_range
          && request.partition == table_in.region[r].partition && start_le_limit
          && (base_le_start || (straddle_next && base_is_next && !start_is_limit));
      assign covered[lane][r] = base_le_start && start_le_limit
          && !(request.straddle && start_is_limit);
      assign grant[lane][r] = covered[lane][r] && allowed;
    end

    // Look up the governing regulator
    assign rate.lookup_partition[lane] = request.partition;

    // Settle the early reasons
    always_comb begin
      compare_carry[lane].req       = request;
      compare_carry[lane].xlat      = xlat;
      compare_carry[lane].epoch     = req_in.epoch;
      compare_carry[lane].regulator = rate.lookup_result[lane];
      if (request.malformed != RSN_NONE) begin
        compare_carry[lane].early_reason = request.malformed;
      end else if (source_fail[lane]) begin
        compare_carry[lane].early_reason = RSN_SOURCE;
      end else if (partition_fail[lane]) begin
        compare_carry[lane].early_reason = RSN_PARTITION;
      end else if (xlat.enabled && !xlat.window_hit) begin
        compare_carry[lane].early_reason = RSN_TRANSLATE;
      end else begin
        compare_carry[lane].early_reason = RSN_NONE;
      end
    end
  end

  // Register the compare results
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_valid <= '0;
    end else begin
      first_valid <= req_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    first_carry <= compare_carry;
    first_hit <= hit;
    first_covered <= covered;
    first_grant <= grant;
  end

  // A hit wins its group when every other hit of the group is behind it. The order bits are
  // a strict total order, so at most one region wins and the winner can be merged by OR.
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_resolve_lane
    for (genvar g = 0; g < NumGroups; g++) begin : g_resolve_group
      always_comb begin
        for (int i = 0; i < GroupSize; i++) begin
          group_win[lane][g][i] = 1'b0;
          if (g * GroupSize + i < NumRegions) begin
            group_win[lane][g][i] = first_hit[lane][g*GroupSize+i];
            for (int j = 0; j < GroupSize; j++) begin
              if (j < i) begin
                group_win[lane][g][i] &= !first_hit[lane][g*GroupSize+j]
                    || !table_in.order_stage1[g][resolve_pair(j, i, GroupSize)];
              end else if (j > i && g * GroupSize + j < NumRegions) begin
                group_win[lane][g][i] &= !first_hit[lane][g*GroupSize+j]
                    || table_in.order_stage1[g][resolve_pair(i, j, GroupSize)];
              end
            end
          end
        end
      end

      // Merge the group winner
      always_comb begin
        group_best[lane][g] = '0;
        for (int i = 0; i < GroupSize; i++) begin
          if (g * GroupSize + i < NumRegions && group_win[lane][g][i]) begin
            group_best[lane][g].valid = 1'b1;
            group_best[lane][g].level |= table_in.priority_stage1[g*GroupSize+i];
            group_best[lane][g].index |= LocalW'(i);
            group_best[lane][g].covered |= first_covered[lane][g*GroupSize+i];
            group_best[lane][g].grant |= first_grant[lane][g*GroupSize+i];
          end
        end
      end
    end
  end

  // Register the group winners
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= '0;
    end else begin
      second_valid <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    second_carry <= first_carry;
    second_group <= group_best;
  end

  // Resolve groups, lower wins ties
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int g = 0; g < NumGroups; g++) begin
        final_win[lane][g] = second_group[lane][g].valid;
        for (int h = 0; h < NumGroups; h++) begin
          if (h < g) begin
            final_win[lane][g] &= !second_group[lane][h].valid
                || second_group[lane][g].level > second_group[lane][h].level;
          end else if (h > g) begin
            final_win[lane][g] &= !second_group[lane][h].valid
                || second_group[lane][g].level >= second_group[lane][h].level;
          end
        end
      end
    end
  end

  // Merge the final winner
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      final_best[lane] = '0;
      for (int g = 0; g < NumGroups; g++) begin
        if (final_win[lane][g]) begin
          final_best[lane].valid = 1'b1;
          final_best[lane].index |= IndexW'(g * GroupSize) | IndexW'(second_group[lane][g].index);
          final_best[lane].covered |= second_group[lane][g].covered;
          final_best[lane].grant |= second_group[lane][g].grant;
        end
      end
    end
  end

  // Decide on the table
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      table_decision[lane].req = second_carry[lane].req;
      table_decision[lane].xlat = second_carry[lane].xlat;
      table_decision[lane].epoch = second_carry[lane].epoch;
      table_decision[lane].regulator = second_carry[lane].regulator;
      table_decision[lane].permit = 1'b0;
      table_decision[lane].region_hit = 1'b0;
      table_decision[lane].region = '0;
      if (second_carry[lane].early_reason != RSN_NONE) begin
        table_decision[lane].reason = second_carry[lane].early_reason;
      end else if (!final_best[lane].valid) begin
        table_decision[lane].reason = RSN_NO_MATCH;
      end else begin
        table_decision[lane].region_hit = 1'b1;
        table_decision[lane].region = REGION_IDX_W'(final_best[lane].index);
        if (!final_best[lane].covered) begin
          table_decision[lane].reason = RSN_STRADDLE;
        end else if (!final_best[lane].grant) begin
          table_decision[lane].reason = RSN_PERMISSION;
        end else begin
          table_decision[lane].reason = RSN_NONE;
          table_decision[lane].permit = 1'b1;
        end
      end
    end
  end

  // Check permitted, governed requests
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_police
    assign governed[lane] = second_carry[lane].regulator.valid;
    assign rate.check_valid[lane] = second_valid[lane] && table_decision[lane].permit
        && governed[lane];
    assign rate.check_index[lane] = second_carry[lane].regulator.index;
    assign rate.check_cost[lane] = second_carry[lane].req.lines;
  end

  // Refuse what the regulator does not accept
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      decision[lane] = table_decision[lane];
      decision[lane].permit = table_decision[lane].permit
          && (!governed[lane] || rate.check_accept[lane]);
      decision[lane].regulator.valid = governed[lane] && decision[lane].permit;
      if (table_decision[lane].permit && !decision[lane].permit) begin
        decision[lane].reason = RSN_RATE;
      end
    end
  end

  // Register the decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_out.valid <= '0;
    end else begin
      dec_out.valid <= second_valid;
    end
  end

  always_ff @(posedge clk) begin
    dec_out.dec <= decision;
  end

endmodule
