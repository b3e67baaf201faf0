// Matcher proof reference

package arn_formal_matcher_pkg;
  import arn_pkg::*;
  import arn_formal_pkg::*;

  localparam int unsigned MatcherRegions = 8;
  localparam int unsigned MatcherPort = 2;
  localparam int unsigned MatcherGroupSize = resolve_group_size(MatcherRegions);
  localparam int unsigned MatcherGroups = resolve_groups(MatcherRegions);
  localparam int unsigned MatcherPairs = resolve_group_pairs(MatcherRegions);
  localparam int unsigned LocalW = $clog2(MatcherGroupSize);

  typedef logic [MatcherGroups-1:0][MatcherPairs-1:0] order_t;
  typedef logic [MatcherRegions-1:0][PRIORITY_W-1:0] levels_t;

  // Inputs of one cycle
  typedef struct packed {
    logic rst_n;
    logic [1:0] valid;
    req_t [1:0] req;
    region_t [MatcherRegions-1:0] region;
    ident_t [NUM_PORTS-1:0] ident;
    logic [EPOCH_W-1:0] epoch;
    order_t order_stage1;
    levels_t priority_stage1;
  } matcher_free_t;

  // Winner of one resolve group, laid out as the first resolve stage registers it
  typedef struct packed {
    logic valid;
    logic [PRIORITY_W-1:0] level;
    logic [LocalW-1:0] index;
    logic covered;
    logic grant;
  } group_expect_t;

  typedef struct packed {
    req_t req;
    reason_e early_reason;
    logic [EPOCH_W-1:0] epoch;
  } carry_expect_t;

  // Expected outcome of one lane, with the group winners the proof checks on the way
  typedef struct packed {
    dec_t dec;
    carry_expect_t carry;
    group_expect_t [MatcherGroups-1:0] group;
  } lane_expect_t;

  function automatic window_t request_window(req_t req);
    req_hdr_t hdr;
    hdr = '0;
    hdr.opcode = req.opcode;
    hdr.addr = req.addr;
    hdr.length = req.length;
    return window_of(hdr);
  endfunction

  function automatic logic operation_allowed(opcode_e opcode, region_t region);
    case (opcode)
      OP_READ:  return region.perm_read;
      OP_WRITE: return region.perm_write;
      default:  return region.perm_atomic;
    endcase
  endfunction

  // Pairwise order of each group, the lower index ahead on equal levels
  function automatic order_t group_order(levels_t level);
    order_t order;
    order = '0;
    for (int g = 0; g < MatcherGroups; g++) begin
      for (int j = 1; j < MatcherGroupSize; j++) begin
        for (int i = 0; i < j; i++) begin
          order[g][resolve_pair(i, j, MatcherGroupSize)] = level[g*MatcherGroupSize+i] >=
              level[g*MatcherGroupSize+j];
        end
      end
    end
    return order;
  endfunction

  function automatic levels_t region_levels(region_t [MatcherRegions-1:0] region);
    levels_t level;
    for (int r = 0; r < MatcherRegions; r++) begin
      level[r] = region[r].priority_level;
    end
    return level;
  endfunction

  // Decide one request against one table by the access rule
  function automatic lane_expect_t expect_lane(req_t req, region_t [MatcherRegions-1:0] region,
                                               ident_t ident, logic [EPOCH_W-1:0] epoch);
    lane_expect_t expected;
    window_t window;
    logic [MatcherRegions-1:0] hit;
    logic [MatcherRegions-1:0] covered;
    logic [MatcherRegions-1:0] allowed;
    logic found;
    int unsigned winner;

    expected = '0;
    expected.dec.req = req;
    expected.dec.epoch = epoch;
    expected.carry.req = req;
    expected.carry.epoch = epoch;

    // Check the identity
    if (req.malformed != RSN_NONE) begin
      expected.carry.early_reason = req.malformed;
    end else if (req.source < ident.source_low || req.source > ident.source_high) begin
      expected.carry.early_reason = RSN_SOURCE;
    end else if (!ident.partition_mask[req.partition]) begin
      expected.carry.early_reason = RSN_PARTITION;
    end else begin
      expected.carry.early_reason = RSN_NONE;
    end

    // Match every region
    window = request_window(req);
    for (int r = 0; r < MatcherRegions; r++) begin
      hit[r] = region[r].enable && region[r].base_page <= region[r].limit_page
          && region[r].base_page <= window.last_page && region[r].limit_page >= window.start_page
          && region[r].source_low <= req.source && req.source <= region[r].source_high
          && region[r].partition == req.partition;
      covered[r] = region[r].base_page <= window.start_page
          && window.last_page <= region[r].limit_page;
      allowed[r] = operation_allowed(req.opcode, region[r]);
    end

    // Pick the winner of each group and of the whole table
    for (int g = 0; g < MatcherGroups; g++) begin
      for (int i = 0; i < MatcherGroupSize; i++) begin
        int unsigned r;
        r = g * MatcherGroupSize + i;
        if (hit[r] && (!expected.group[g].valid
            || region[r].priority_level > expected.group[g].level)) begin
          expected.group[g].valid   = 1'b1;
          expected.group[g].level   = region[r].priority_level;
          expected.group[g].index   = LocalW'(i);
          expected.group[g].covered = covered[r];
          expected.group[g].grant   = covered[r] && allowed[r];
        end
      end
    end

    found  = 1'b0;
    winner = 0;
    for (int r = 0; r < MatcherRegions; r++) begin
      if (hit[r] && (!found || region[r].priority_level > region[winner].priority_level)) begin
        found  = 1'b1;
        winner = r;
      end
    end

    // Give the first failing reason
    if (expected.carry.early_reason != RSN_NONE) begin
      expected.dec.reason = expected.carry.early_reason;
    end else if (!found) begin
      expected.dec.reason = RSN_NO_MATCH;
    end else begin
      expected.dec.region_hit = 1'b1;
      expected.dec.region = REGION_IDX_W'(winner);
      if (!covered[winner]) begin
        expected.dec.reason = RSN_STRADDLE;
      end else if (!allowed[winner]) begin
        expected.dec.reason = RSN_PERMISSION;
      end else begin
        expected.dec.reason = RSN_NONE;
        expected.dec.permit = 1'b1;
      end
    end
    return expected;
  endfunction

  // Decide from the group winners, a lower group ahead on equal levels
  function automatic dec_t decide_from_groups(carry_expect_t carry,
                                              group_expect_t [MatcherGroups-1:0] group);
    dec_t decided;
    logic found;
    int unsigned best;

    decided = '0;
    decided.req = carry.req;
    decided.epoch = carry.epoch;
    found = 1'b0;
    best = 0;
    for (int g = 0; g < MatcherGroups; g++) begin
      if (group[g].valid && (!found || group[g].level > group[best].level)) begin
        found = 1'b1;
        best  = g;
      end
    end

    if (carry.early_reason != RSN_NONE) begin
      decided.reason = carry.early_reason;
    end else if (!found) begin
      decided.reason = RSN_NO_MATCH;
    end else begin
      decided.region_hit = 1'b1;
      decided.region = REGION_IDX_W'(best * MatcherGroupSize + int'(group[best].index));
      if (!group[best].covered) begin
        decided.reason = RSN_STRADDLE;
      end else if (!group[best].grant) begin
        decided.reason = RSN_PERMISSION;
      end else begin
        decided.reason = RSN_NONE;
        decided.permit = 1'b1;
      end
    end
    return decided;
  endfunction

  // Request rules of the header unpacker
  function automatic logic request_legal(req_t req);
    window_t window;
    if (!(req.malformed inside {RSN_NONE, RSN_OPCODE, RSN_LENGTH, RSN_ALIGN, RSN_DCOUNT})) begin
      return 1'b0;
    end
    if (req.malformed != RSN_NONE) begin
      return 1'b1;
    end
    window = request_window(req);
    return req.opcode inside {OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                              OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}
        && window.last_byte >= window.first_byte
        && req.start_page == window.start_page && req.straddle == window.straddle;
  endfunction

endpackage
