// Dual-lane range matcher

module arn_range_matcher
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex  = 0,
    parameter int unsigned NumRegions = NUM_REGIONS
) (
    input logic clk,
    input logic rst_n,

    arn_req_if.sink req_in,
    arn_table_if.lookup table_in,
    arn_epoch_if.compare epoch_count,
    arn_dec_if.source dec_out
);

  localparam int unsigned NumLanes = 2;

  // Resolve tree, groups of leaves in cycle 3 and the group winners in cycle 4
  localparam int unsigned TreeLevels = (NumRegions > 2) ? $clog2(NumRegions) : 1;
  localparam int unsigned TreeLeaves = 1 << TreeLevels;
  localparam int unsigned GroupLevels = (TreeLevels + 1) / 2;
  localparam int unsigned GroupSize = 1 << GroupLevels;
  localparam int unsigned NumGroups = TreeLeaves / GroupSize;
  localparam int unsigned IndexW = TreeLevels;
  localparam int unsigned LocalW = GroupLevels;

  typedef struct packed {
    logic valid;
    logic [PRIORITY_W-1:0] level;
    logic [IndexW-1:0] index;
    logic covered;
    logic grant;
  } candidate_t;

  typedef struct packed {
    logic valid;
    logic [LocalW-1:0] index;
    logic covered;
    logic grant;
  } group_winner_t;

  // Request fields carried past the compare stage
  typedef struct packed {
    req_t req;
    reason_e early_reason;
    logic [EPOCH_W-1:0] epoch;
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
  candidate_t [NumLanes-1:0][NumGroups-1:0] group_best;

  // Second resolve stage
  logic [NumLanes-1:0] second_valid;
  carry_t [NumLanes-1:0] second_carry;
  group_winner_t [NumLanes-1:0][NumGroups-1:0] second_group;
  dec_t [NumLanes-1:0] decision;

  // Higher priority wins, the lower index on a tie
  function automatic candidate_t pick(candidate_t lower, candidate_t upper);
    if (upper.valid && (!lower.valid || upper.level > lower.level)) begin
      return upper;
    end
    return lower;
  endfunction

  if (NumRegions > (1 << REGION_IDX_W)) begin : g_size_check
    $error("arn_range_matcher: NumRegions above the region index range");
  end

  // Count every header under the epoch it is compared with
  assign epoch_count.count_valid = req_in.valid;
  assign epoch_count.count_epoch = table_in.epoch;

  // Compare each lane against every region
  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_compare
    req_t request;
    logic [PAGE_W:0] next_page;
    logic wants_read;
    logic wants_write;
    logic wants_atomic;

    assign request = req_in.req[lane];
    assign next_page = {1'b0, request.start_page} + 1'b1;
    assign wants_read = request.opcode == OP_READ;
    assign wants_write = request.opcode == OP_WRITE;
    assign wants_atomic = is_atomic(request.opcode);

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
      logic base_is_next;
      logic start_is_limit;
      logic source_in_range;
      logic allowed;

      assign base_le_start = table_in.region[r].base_page <= request.start_page;
      assign start_le_limit = request.start_page <= table_in.region[r].limit_page;
      assign base_is_next = {1'b0, table_in.region[r].base_page} == next_page;
      assign start_is_limit = request.start_page == table_in.region[r].limit_page;
      assign source_in_range = request.source >= table_in.region[r].source_low
          && request.source <= table_in.region[r].source_high;
      assign allowed = (wants_read && table_in.region[r].perm_read)
          || (wants_write && table_in.region[r].perm_write)
          || (wants_atomic && table_in.region[r].perm_atomic);

      assign hit[lane][r] = table_in.region[r].enable && source_in_range
          && request.partition == table_in.region[r].partition && start_le_limit
          && (base_le_start || (request.straddle && base_is_next && !start_is_limit));
      assign covered[lane][r] = base_le_start && start_le_limit
          && !(request.straddle && start_is_limit);
      assign grant[lane][r] = covered[lane][r] && allowed;
    end

    // Settle the reasons that need no region
    always_comb begin
      compare_carry[lane].req   = request;
      compare_carry[lane].epoch = table_in.epoch;
      if (request.malformed != RSN_NONE) begin
        compare_carry[lane].early_reason = request.malformed;
      end else if (source_fail[lane]) begin
        compare_carry[lane].early_reason = RSN_SOURCE;
      end else if (partition_fail[lane]) begin
        compare_carry[lane].early_reason = RSN_PARTITION;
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

  // Resolve each group against the priorities of the compare cycle
  always_comb begin
    candidate_t node[GroupSize];
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int g = 0; g < NumGroups; g++) begin
        for (int i = 0; i < GroupSize; i++) begin
          node[i] = '0;
          if (g * GroupSize + i < NumRegions) begin
            node[i].valid   = first_hit[lane][g*GroupSize+i];
            node[i].level   = table_in.priority_stage1[g*GroupSize+i];
            node[i].index   = IndexW'(g * GroupSize + i);
            node[i].covered = first_covered[lane][g*GroupSize+i];
            node[i].grant   = first_grant[lane][g*GroupSize+i];
          end
        end
        for (int width = GroupSize >> 1; width >= 1; width = width >> 1) begin
          for (int i = 0; i < width; i++) begin
            node[i] = pick(node[2*i], node[2*i+1]);
          end
        end
        group_best[lane][g] = node[0];
      end
    end
  end

  // Register the group winners

  // The level is dropped here and fetched again from the second priority copy, which
  // holds the table that the first copy held a cycle earlier.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_valid <= '0;
    end else begin
      second_valid <= first_valid;
    end
  end

  always_ff @(posedge clk) begin
    second_carry <= first_carry;
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int g = 0; g < NumGroups; g++) begin
        second_group[lane][g].valid   <= group_best[lane][g].valid;
        second_group[lane][g].index   <= group_best[lane][g].index[LocalW-1:0];
        second_group[lane][g].covered <= group_best[lane][g].covered;
        second_group[lane][g].grant   <= group_best[lane][g].grant;
      end
    end
  end

  // Resolve across the groups and decide
  always_comb begin
    candidate_t node[NumGroups];
    for (int lane = 0; lane < NumLanes; lane++) begin
      for (int g = 0; g < NumGroups; g++) begin
        node[g].valid   = second_group[lane][g].valid;
        node[g].index   = IndexW'(g * GroupSize) | IndexW'(second_group[lane][g].index);
        node[g].level   = table_in.priority_stage2[node[g].index];
        node[g].covered = second_group[lane][g].covered;
        node[g].grant   = second_group[lane][g].grant;
      end
      for (int width = NumGroups >> 1; width >= 1; width = width >> 1) begin
        for (int i = 0; i < width; i++) begin
          node[i] = pick(node[2*i], node[2*i+1]);
        end
      end

      decision[lane].req = second_carry[lane].req;
      decision[lane].epoch = second_carry[lane].epoch;
      decision[lane].permit = 1'b0;
      decision[lane].region_hit = 1'b0;
      decision[lane].region = '0;
      if (second_carry[lane].early_reason != RSN_NONE) begin
        decision[lane].reason = second_carry[lane].early_reason;
      end else if (!node[0].valid) begin
        decision[lane].reason = RSN_NO_MATCH;
      end else begin
        decision[lane].region_hit = 1'b1;
        decision[lane].region = REGION_IDX_W'(node[0].index);
        if (!node[0].covered) begin
          decision[lane].reason = RSN_STRADDLE;
        end else if (!node[0].grant) begin
          decision[lane].reason = RSN_PERMISSION;
        end else begin
          decision[lane].reason = RSN_NONE;
          decision[lane].permit = 1'b1;
        end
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
