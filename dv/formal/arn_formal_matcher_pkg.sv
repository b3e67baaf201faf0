// Matcher proof reference

package arn_formal_matcher_pkg;
  import arn_pkg::*;
  import arn_formal_pkg::*;

  localparam int unsigned MatcherRegions = 8;
  localparam int unsigned MatcherWindows = 4;
  localparam int unsigned MatcherPort = 2;
  localparam int unsigned MatcherGroupSize = resolve_group_size(MatcherRegions);
  localparam int unsigned MatcherGroups = resolve_groups(MatcherRegions);
  localparam int unsigned MatcherPairs = resolve_group_pairs(MatcherRegions);
  localparam int unsigned LocalW = $clog2(MatcherGroupSize);

  typedef logic [MatcherGroups-1:0][MatcherPairs-1:0] order_t;
  typedef logic [MatcherRegions-1:0][PRIORITY_W-1:0] levels_t;
  typedef window_t [MatcherWindows-1:0] window_set_t;
  typedef region_t [MatcherRegions-1:0] region_set_t;

  // Inputs of one cycle. A commit carries a whole table.
  typedef struct packed {
    logic rst_n;
    logic [1:0] valid;
    req_t [1:0] req;
    logic commit;
    window_set_t window;
    logic [NUM_PORTS-1:0] translate_enable;
    region_set_t region;
    ident_t [NUM_PORTS-1:0] ident;
    regulator_t [1:0] regulator;
    logic [1:0] accept;
  } matcher_free_t;

  // Request and translation as the translation stage registers them
  typedef struct packed {
    req_t  req;
    xlat_t xlat;
  } translated_t;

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
    xlat_t xlat;
    reason_e early_reason;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
  } carry_expect_t;

  // Expected outcome of one lane, with the group winners the proof checks on the way
  typedef struct packed {
    dec_t dec;
    carry_expect_t carry;
    group_expect_t [MatcherGroups-1:0] group;
  } lane_expect_t;

  function automatic span_t request_span(req_t req);
    req_hdr_t hdr;
    hdr = '0;
    hdr.opcode = req.opcode;
    hdr.addr = req.addr;
    hdr.length = req.length;
    return span_of(hdr);
  endfunction

  // Translate one request by the lowest-indexed window that hits it
  function automatic translated_t translate(req_t req, window_set_t window, logic enable);
    translated_t result;
    logic found;
    int unsigned index;
    logic [PAGE_W-1:0] page;

    result = '0;
    result.req = req;
    result.xlat.received_page = req.start_page;
    result.xlat.enabled = enable;

    found = 1'b0;
    index = 0;
    for (int w = 0; w < MatcherWindows; w++) begin
      if (!found && window_hits(window[w], req.start_page, req.straddle, req.partition)) begin
        found = 1'b1;
        index = w;
      end
    end

    if (enable && req.malformed == RSN_NONE && found) begin
      page = window_page(window[index], req.start_page);
      result.req.start_page = page;
      result.req.addr = {page, req.addr[PAGE_OFFSET_W-1:0]};
      result.xlat.window_hit = 1'b1;
      result.xlat.window = WINDOW_IDX_W'(index);
    end
    return result;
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

  function automatic levels_t region_levels(region_set_t region);
    levels_t level;
    for (int r = 0; r < MatcherRegions; r++) begin
      level[r] = region[r].priority_level;
    end
    return level;
  endfunction

  // Decide one translated request against the regions and identity of its table
  function automatic lane_expect_t expect_lane(translated_t translated, region_set_t region,
                                               ident_t ident, logic [EPOCH_W-1:0] epoch,
                                               regulator_t regulator);
    lane_expect_t expected;
    req_t req;
    logic [PAGE_W-1:0] last_page;
    logic [MatcherRegions-1:0] hit;
    logic [MatcherRegions-1:0] covered;
    logic [MatcherRegions-1:0] allowed;
    logic found;
    int unsigned winner;

    req = translated.req;
    expected = '0;
    expected.dec.req = req;
    expected.dec.xlat = translated.xlat;
    expected.dec.epoch = epoch;
    expected.dec.regulator = regulator;
    expected.carry.req = req;
    expected.carry.xlat = translated.xlat;
    expected.carry.epoch = epoch;
    expected.carry.regulator = regulator;

    // Check what needs no region
    if (req.malformed != RSN_NONE) begin
      expected.carry.early_reason = req.malformed;
    end else if (req.source < ident.source_low || req.source > ident.source_high) begin
      expected.carry.early_reason = RSN_SOURCE;
    end else if (!ident.partition_mask[req.partition]) begin
      expected.carry.early_reason = RSN_PARTITION;
    end else if (translated.xlat.enabled && !translated.xlat.window_hit) begin
      expected.carry.early_reason = RSN_TRANSLATE;
    end else begin
      expected.carry.early_reason = RSN_NONE;
    end

    // Match every region on the translated pages
    last_page = req.start_page + PAGE_W'(req.straddle);
    for (int r = 0; r < MatcherRegions; r++) begin
      hit[r] = region[r].enable && region[r].base_page <= region[r].limit_page
          && region[r].base_page <= last_page && region[r].limit_page >= req.start_page
          && region[r].source_low <= req.source && req.source <= region[r].source_high
          && region[r].partition == req.partition;
      covered[r] = region[r].base_page <= req.start_page && last_page <= region[r].limit_page;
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
    decided.xlat = carry.xlat;
    decided.epoch = carry.epoch;
    decided.regulator = carry.regulator;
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

  // Refuse a permitted, governed request that its regulator does not accept. The regulator
  // stays valid only on a governed request that is still permitted.
  function automatic dec_t regulate(dec_t table_decision, logic accept);
    dec_t decided;
    logic governed;

    decided  = table_decision;
    governed = table_decision.regulator.valid;
    if (table_decision.permit && governed && !accept) begin
      decided.permit = 1'b0;
      decided.reason = RSN_RATE;
    end
    decided.regulator.valid = governed && decided.permit;
    return decided;
  endfunction

  // Request rules of the header unpacker
  function automatic logic request_legal(req_t req);
    span_t span;
    if (!(req.malformed inside {RSN_NONE, RSN_OPCODE, RSN_LENGTH, RSN_ALIGN, RSN_DCOUNT})) begin
      return 1'b0;
    end
    if (req.malformed != RSN_NONE) begin
      return 1'b1;
    end
    span = request_span(req);
    return req.opcode inside {OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                              OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}
        && span.last_byte >= span.first_byte
        && req.start_page == span.start_page && req.straddle == span.straddle;
  endfunction

endpackage
