// Order-list table

module arn_merger_order_table
  import arn_pkg::*;
#(
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    parameter int unsigned SlotW = 11,
    localparam int unsigned SetW = (NumOrderSets > 1) ? $clog2(NumOrderSets) : 1,
    localparam int unsigned WayW = (NumOrderWays > 1) ? $clog2(NumOrderWays) : 1,
    localparam int unsigned OverflowW = (NumOrderOverflow > 1) ? $clog2(NumOrderOverflow) : 1,
    localparam int unsigned IndexW = (WayW > OverflowW) ? WayW : OverflowW,
    localparam int unsigned EntryW = IndexW + 1
) (
    input logic clk,
    input logic rst_n,

    // Set read for next lookup
    input logic [1:0][SRC_W-1:0] read_source,
    input logic [1:0][STREAM_W-1:0] read_stream,

    // Allocations to look up
    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_ordered,
    input logic [1:0] alloc_fault,
    input logic [1:0][SRC_W-1:0] alloc_source,
    input logic [1:0][STREAM_W-1:0] alloc_stream,
    input logic [1:0][SlotW-1:0] alloc_slot,
    output logic [1:0] alloc_taken,
    output logic [1:0] alloc_head,
    output logic [1:0] alloc_bypass,
    output logic [1:0][EntryW-1:0] alloc_entry,
    output logic [1:0] link_valid,
    output logic [1:0][SlotW-1:0] link_slot,

    // Emitted tails without successor
    input logic [1:0] tail_valid,
    input logic [1:0][SlotW-1:0] tail_slot,
    input logic [1:0][SRC_W-1:0] tail_source,
    input logic [1:0][STREAM_W-1:0] tail_stream,
    input logic [1:0][EntryW-1:0] tail_entry,

    // Released faults, keyed like tails
    input logic [1:0] release_valid
);

  localparam int unsigned KeyW = SRC_W + STREAM_W;
  localparam int unsigned FoldW = 8;
  localparam int unsigned WayDataW = KeyW + SlotW;

  // Set ways
  logic [NumOrderSets-1:0][NumOrderWays-1:0] way_valid;
  logic [NumOrderSets-1:0] bypass_pending;
  logic [1:0][SetW-1:0] read_set;
  logic [NumOrderWays-1:0][1:0] way_write;
  logic [1:0][NumOrderWays-1:0][WayDataW-1:0] way_read;

  // Registered set writes
  logic [1:0] update_listed;
  logic [1:0] update_opened;
  logic [1:0][SetW-1:0] update_set;
  logic [1:0][WayW-1:0] update_way;
  logic [1:0][KeyW-1:0] update_key;
  logic [1:0][SlotW-1:0] update_slot;
  logic [1:0][WayDataW-1:0] update_data;

  // Set writes landed last cycle
  logic [1:0] landed_listed;
  logic [1:0][SetW-1:0] landed_set;
  logic [1:0][WayW-1:0] landed_way;
  logic [1:0][KeyW-1:0] landed_key;
  logic [1:0][SlotW-1:0] landed_slot;

  // Overflow entries, searched beside the set
  logic [NumOrderOverflow-1:0] overflow_valid;
  logic [NumOrderOverflow-1:0][KeyW-1:0] overflow_key;
  logic [NumOrderOverflow-1:0][SlotW-1:0] overflow_tail;

  // Lookup and decision
  logic [1:0][KeyW-1:0] key;
  logic [1:0][SetW-1:0] set;
  logic [1:0][SetW-1:0] tail_set;
  logic [1:0][NumOrderWays-1:0] row_valid;
  logic [1:0][NumOrderWays-1:0][KeyW-1:0] row_key;
  logic [1:0][NumOrderWays-1:0][SlotW-1:0] row_tail;
  logic [1:0][NumOrderWays-1:0] match;
  logic [1:0][NumOrderWays-1:0] vacant;
  logic [1:0][NumOrderOverflow-1:0] overflow_match;
  logic [NumOrderOverflow-1:0] overflow_free;
  logic [OverflowW-1:0] overflow_low;
  logic [OverflowW-1:0] overflow_high;
  logic [1:0] set_hit;
  logic [1:0] hit;
  logic [1:0] blocked;
  logic [1:0] listed;
  logic [1:0] opened;
  logic [1:0][EntryW-1:0] hit_entry;
  logic [1:0][SlotW-1:0] hit_tail;
  logic [1:0] tail_leaving;
  logic [1:0] found;
  logic chain;
  logic [1:0] keep_list;

  // Fold the key into 8 bits. Tables under 256 sets keep the low bits only.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SetW-1:0] set_of(logic [SRC_W-1:0] source, logic [STREAM_W-1:0] stream);
    logic [FoldW-1:0] fold;
    fold = source[FoldW-1:0] ^ {source[SRC_W-1:FoldW], 4'b0} ^ {stream, 2'b0};
    return fold[SetW-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Find first and last free
  function automatic logic [WayW-1:0] first_way(logic [NumOrderWays-1:0] ways);
    logic [WayW-1:0] way;
    way = '0;
    for (int index = NumOrderWays - 1; index >= 0; index--) begin
      if (ways[index]) begin
        way = WayW'(index);
      end
    end
    return way;
  endfunction

  function automatic logic [WayW-1:0] last_way(logic [NumOrderWays-1:0] ways);
    logic [WayW-1:0] way;
    way = '0;
    for (int index = 0; index < NumOrderWays; index++) begin
      if (ways[index]) begin
        way = WayW'(index);
      end
    end
    return way;
  endfunction

  function automatic logic [OverflowW-1:0] first_overflow(logic [NumOrderOverflow-1:0] entries);
    logic [OverflowW-1:0] entry;
    entry = '0;
    for (int index = NumOrderOverflow - 1; index >= 0; index--) begin
      if (entries[index]) begin
        entry = OverflowW'(index);
      end
    end
    return entry;
  endfunction

  function automatic logic [OverflowW-1:0] last_overflow(logic [NumOrderOverflow-1:0] entries);
    logic [OverflowW-1:0] entry;
    entry = '0;
    for (int index = 0; index < NumOrderOverflow; index++) begin
      if (entries[index]) begin
        entry = OverflowW'(index);
      end
    end
    return entry;
  endfunction

  // Encode ways and overflow entries
  function automatic logic [EntryW-1:0] way_entry(logic [WayW-1:0] way);
    return {1'b0, IndexW'(way)};
  endfunction

  function automatic logic [EntryW-1:0] overflow_entry(logic [OverflowW-1:0] index);
    return {1'b1, IndexW'(index)};
  endfunction

  // Address the way RAMs
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      read_set[lane] = set_of(read_source[lane], read_stream[lane]);
      update_data[lane] = {update_key[lane], update_slot[lane]};
      for (int way = 0; way < NumOrderWays; way++) begin
        way_write[way][lane] = update_listed[lane] && (update_way[lane] == WayW'(way));
      end
    end
  end

  // Read all ways at once
  for (genvar way = 0; way < NumOrderWays; way++) begin : g_way
    logic [1:0][WayDataW-1:0] way_data;

    arn_merger_lane_ram #(
        .Width(WayDataW),
        .Depth(NumOrderSets),
        .LaneAtRead(1'b1)
    ) order_ram (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(way_write[way]),
        .write_addr(update_set),
        .write_data(update_data),
        .read_enable(2'b11),
        .read_addr(read_set),
        .read_data(way_data)
    );

    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      assign way_read[lane][way] = way_data[lane];
    end
  end

  // Lay the writes of the last two cycles over each row, older first and lane 1 last. The RAM
  // read returns undefined data for ways written in its own cycle and misses the writes landing
  // now.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      key[lane] = {alloc_source[lane], alloc_stream[lane]};
      set[lane] = set_of(alloc_source[lane], alloc_stream[lane]);
      row_valid[lane] = way_valid[set[lane]];
      for (int way_index = 0; way_index < NumOrderWays; way_index++) begin
        {row_key[lane][way_index], row_tail[lane][way_index]} = way_read[lane][way_index];
      end
      for (int earlier = 0; earlier < 2; earlier++) begin
        if (landed_listed[earlier] && (landed_set[earlier] == set[lane])) begin
          row_valid[lane][landed_way[earlier]] = 1'b1;
          row_key[lane][landed_way[earlier]] = landed_key[earlier];
          row_tail[lane][landed_way[earlier]] = landed_slot[earlier];
        end
      end
      for (int earlier = 0; earlier < 2; earlier++) begin
        if (update_listed[earlier] && (update_set[earlier] == set[lane])) begin
          row_valid[lane][update_way[earlier]] = 1'b1;
          row_key[lane][update_way[earlier]] = update_key[earlier];
          row_tail[lane][update_way[earlier]] = update_slot[earlier];
        end
      end
    end
  end

  // Look up set and overflow
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [WayW-1:0] way;
      logic [OverflowW-1:0] index;
      vacant[lane] = ~row_valid[lane];
      for (int way_index = 0; way_index < NumOrderWays; way_index++) begin
        match[lane][way_index] = row_valid[lane][way_index]
            && (row_key[lane][way_index] == key[lane]);
      end
      for (int entry = 0; entry < NumOrderOverflow; entry++) begin
        overflow_match[lane][entry] = overflow_valid[entry] && (overflow_key[entry] == key[lane]);
      end
      set_hit[lane] = |match[lane];
      hit[lane] = set_hit[lane] || (|overflow_match[lane]);
      blocked[lane] = bypass_pending[set[lane]];
      way = first_way(match[lane]);
      index = first_overflow(overflow_match[lane]);
      hit_entry[lane] = set_hit[lane] ? way_entry(way) : overflow_entry(index);
      hit_tail[lane] = set_hit[lane] ? row_tail[lane][way] : overflow_tail[index];
    end
  end

  // Open lane 0 at the lowest free way or overflow entry and lane 1 at the highest, to keep
  // each lane off the choice of the other. The two differ whenever two entries are free.
  assign overflow_free = ~overflow_valid;
  assign overflow_low = first_overflow(overflow_free);
  assign overflow_high = last_overflow(overflow_free);

  // Detect tails emitted now
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tail_leaving[lane] = 1'b0;
      for (int port = 0; port < 2; port++) begin
        if (tail_valid[port] && (tail_slot[port] == hit_tail[lane])) begin
          tail_leaving[lane] = 1'b1;
        end
      end
    end
  end

  // Resolve lane 0
  assign chain = alloc_valid[0] && alloc_ordered[0] && alloc_ordered[1] && (key[0] == key[1]);

  always_comb begin
    logic set_room_second;
    logic overflow_room;
    logic overflow_room_second;
    logic blocked_second;
    logic opens_in_set;
    logic opens_in_overflow;

    overflow_room = overflow_free != '0;
    found[0] = hit[0] || (!blocked[0] && ((vacant[0] != '0) || overflow_room));
    alloc_entry[0] = hit[0] ? hit_entry[0] :
        (vacant[0] != '0) ? way_entry(first_way(vacant[0])) : overflow_entry(overflow_low);
    alloc_head[0] = !hit[0] || tail_leaving[0];
    link_valid[0] = hit[0] && !tail_leaving[0];
    link_slot[0] = hit_tail[0];

    // Bypass faults when all full
    alloc_bypass[0] = alloc_valid[0] && alloc_ordered[0] && alloc_fault[0] && !hit[0]
        && !blocked[0] && (vacant[0] == '0) && !overflow_room;

    // Resolve lane 1
    opens_in_set = alloc_valid[0] && alloc_ordered[0] && !hit[0] && (vacant[0] != '0);
    opens_in_overflow = alloc_valid[0] && alloc_ordered[0] && !hit[0] && (vacant[0] == '0);
    set_room_second = (vacant[1] != '0) && !(opens_in_set && (set[0] == set[1])
        && (first_way(vacant[0]) == last_way(vacant[1])));
    overflow_room_second = overflow_room && !(opens_in_overflow && (overflow_low == overflow_high));
    blocked_second = blocked[1];
    if (alloc_bypass[0] && (set[0] == set[1])) begin
      blocked_second = 1'b1;
    end
    alloc_bypass[1] = 1'b0;
    if (chain) begin
      found[1] = found[0];
      alloc_entry[1] = alloc_entry[0];
      alloc_head[1] = 1'b0;
      link_valid[1] = 1'b1;
      link_slot[1] = alloc_slot[0];
    end else begin
      found[1] = hit[1] || (!blocked_second && (set_room_second || overflow_room_second));
      alloc_bypass[1] = alloc_valid[1] && alloc_ordered[1] && alloc_fault[1] && !hit[1]
          && !blocked_second && !set_room_second && !overflow_room_second;
      alloc_entry[1] = hit[1] ? hit_entry[1] : set_room_second ?
          way_entry(last_way(vacant[1])) : overflow_entry(overflow_high);
      alloc_head[1] = !hit[1] || tail_leaving[1];
      link_valid[1] = hit[1] && !tail_leaving[1];
      link_slot[1] = hit_tail[1];
    end

    // Take allocations in order
    alloc_taken[0] = alloc_valid[0] && (!alloc_ordered[0] || found[0] || alloc_bypass[0]);
    alloc_taken[1] = alloc_valid[1] && (!alloc_valid[0] || alloc_taken[0])
        && (!alloc_ordered[1] || found[1] || alloc_bypass[1]);
    alloc_bypass[1] = alloc_bypass[1] && alloc_taken[1];
    for (int lane = 0; lane < 2; lane++) begin
      listed[lane] = alloc_taken[lane] && alloc_ordered[lane] && !alloc_bypass[lane];
      opened[lane] = listed[lane] && !hit[lane] && !(lane == 1 && chain);
      if (!listed[lane]) begin
        alloc_head[lane] = alloc_taken[lane];
        link_valid[lane] = 1'b0;
      end
    end
  end

  // Keep a list on append
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      keep_list[port] = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (listed[lane] && hit[lane] && !(lane == 1 && chain)
            && (hit_tail[lane] == tail_slot[port])) begin
          keep_list[port] = 1'b1;
        end
      end
    end
  end

  // Find the tail sets
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      tail_set[port] = set_of(tail_source[port], tail_stream[port]);
    end
  end

  // Register the set writes, which the lookup sees through the overlay until the RAM returns
  // them. A list opened or appended in one cycle cannot have its tail emitted in the next.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      update_listed <= '0;
      update_opened <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        update_listed[lane] <= listed[lane] && !alloc_entry[lane][IndexW];
        update_opened[lane] <= opened[lane] && !alloc_entry[lane][IndexW];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      update_set[lane] <= set[lane];
      update_way[lane] <= WayW'(alloc_entry[lane][IndexW-1:0]);
      update_key[lane] <= key[lane];
      update_slot[lane] <= alloc_slot[lane];
    end
  end

  // Keep landed writes for overlay
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      landed_listed <= '0;
    end else begin
      landed_listed <= update_listed;
    end
  end

  always_ff @(posedge clk) begin
    landed_set  <= update_set;
    landed_way  <= update_way;
    landed_key  <= update_key;
    landed_slot <= update_slot;
  end

  // Open and close entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_valid <= '0;
      overflow_valid <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (tail_valid[port] && !keep_list[port]) begin
          if (tail_entry[port][IndexW]) begin
            overflow_valid[OverflowW'(tail_entry[port][IndexW-1:0])] <= 1'b0;
          end else begin
            way_valid[tail_set[port]][WayW'(tail_entry[port][IndexW-1:0])] <= 1'b0;
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (opened[lane] && alloc_entry[lane][IndexW]) begin
          overflow_valid[OverflowW'(alloc_entry[lane][IndexW-1:0])] <= 1'b1;
        end
        if (update_opened[lane]) begin
          way_valid[update_set[lane]][update_way[lane]] <= 1'b1;
        end
      end
    end
  end

  // Hold new keys of a set until its unlisted fault leaves, because a later request with the
  // key of that fault has no list to wait on. A new fault of the set wins over a release.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bypass_pending <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (release_valid[port]) begin
          bypass_pending[tail_set[port]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_bypass[lane]) begin
          bypass_pending[set[lane]] <= 1'b1;
        end
      end
    end
  end

  // Write overflow keys and tails
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (listed[lane] && alloc_entry[lane][IndexW]) begin
        overflow_key[OverflowW'(alloc_entry[lane][IndexW-1:0])]  <= key[lane];
        overflow_tail[OverflowW'(alloc_entry[lane][IndexW-1:0])] <= alloc_slot[lane];
      end
    end
  end

endmodule
