// Response merger

module arn_rsp_merger
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines)
) (
    input logic clk,
    input logic rst_n,
    arn_alloc_if.sink alloc,
    arn_done_if.sink done,
    arn_retire_if.source retire,
    arn_epoch_if.retire epoch_uncount,
    arn_flit_if.source link_tx
);

  localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW;
  localparam int unsigned NumSlots = NumTags + NumFaultSlots;
  localparam int unsigned SlotW = $clog2(NumSlots);
  localparam int unsigned WayW = (NumOrderWays > 1) ? $clog2(NumOrderWays) : 1;
  localparam int unsigned OverflowW = (NumOrderOverflow > 1) ? $clog2(NumOrderOverflow) : 1;
  localparam int unsigned EntryW = ((WayW > OverflowW) ? WayW : OverflowW) + 1;
  localparam int unsigned NumQueues = 3;
  localparam int unsigned NumSources = NumQueues + 1;
  localparam int unsigned SuccessorSource = NumQueues;
  localparam int unsigned AllocSource = 0;
  localparam int unsigned ResponseLaneDepth = 4;
  localparam int unsigned RoomW = $clog2(SLOTS_PER_FLIT * ResponseLaneDepth + 1);

  typedef struct packed {
    logic fault;
    logic [IndexW-1:0] index;
    logic ordered;
    logic [SRC_W-1:0] source;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
    opcode_e opcode;
    status_e status;
    reason_e reason;
    logic [DCOUNT_W-1:0] dcount;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
    logic [MAX_LINES-1:0][LineIdxW-1:0] line;
  } request_t;

  typedef struct packed {
    logic ordered;
    logic bypass;
    logic [EntryW-1:0] entry;
    logic [SRC_W-1:0] source;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
    opcode_e opcode;
    status_e status;
    reason_e reason;
    logic [DCOUNT_W-1:0] dcount;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
    logic [MAX_LINES-1:0][LineIdxW-1:0] line;
  } context_t;

  // Allocation intake
  request_t [1:0] incoming;
  request_t [1:0] held;
  request_t [1:0] lookup;
  request_t [1:0] kept;
  request_t [1:0] read_pair;
  request_t [1:0] request;
  logic [1:0] held_valid;
  logic [1:0] lookup_valid;
  logic lookup_stale;
  logic lookup_drained;
  logic kept_shift;
  logic [1:0] request_valid;
  logic [1:0][SlotW-1:0] request_slot;
  logic [1:0] taken;
  logic [1:0] list_head;
  logic [1:0] list_bypass;
  logic [1:0][EntryW-1:0] list_entry;
  logic [1:0] link_valid;
  logic [1:0][SlotW-1:0] link_slot;
  logic [1:0] remaining;

  // Allocation events
  logic [1:0] fresh_valid;
  logic [1:0][SlotW-1:0] fresh_slot;

  // Eligible slot queues
  logic [NumQueues-1:0][1:0] queue_push;
  logic [NumQueues-1:0][1:0][SlotW-1:0] queue_push_slot;
  logic [NumQueues-1:0][1:0] pop_count;
  logic [NumQueues-1:0][1:0] queue_valid;
  logic [NumQueues-1:0][1:0][SlotW-1:0] queue_slot;
  logic [1:0] first_source;

  // Pick stage
  localparam int unsigned NumPatterns = 4;
  localparam int unsigned CreditDepth = 4;
  localparam int unsigned NumCandidates = 10;
  localparam int unsigned FreshCandidate = 2;
  localparam int unsigned SuccessorCandidate = 8;

  logic [CreditDepth:1] credit_next;
  logic [NumPatterns-1:0][CreditDepth:1] credit;
  logic [NumPatterns-1:0][1:0] budget;
  logic [NumPatterns-1:0][1:0] option_valid;
  logic [NumPatterns-1:0][1:0] option_successor;
  logic [NumPatterns-1:0][1:0] option_entry;
  logic [NumPatterns-1:0][1:0][SlotW-1:0] option_slot;
  logic [NumPatterns-1:0][NumQueues-1:0][1:0] option_pop_count;
  logic [NumCandidates-1:0][SlotW-1:0] candidate_slot;
  logic [NumPatterns-1:0][NumSources-1:0][NumCandidates-1:0] first_choice;
  logic [NumPatterns-1:0][NumSources-1:0][NumCandidates-1:0] second_choice;
  logic [NumPatterns-1:0][NumCandidates-1:0] first_pick;
  logic [NumPatterns-1:0][NumCandidates-1:0] second_pick;
  logic [NumPatterns-1:0][1:0] option_fresh_taken;
  logic [NumPatterns-1:0][1:0] option_successor_picked;
  logic [1:0] pick_valid;
  logic [1:0] pick_successor;
  logic [1:0][SlotW-1:0] pick_slot;
  logic [1:0] successor_picked;
  logic [1:0] fresh_taken;

  // Emission stage
  logic [1:0] emit_pending;
  logic [1:0] emit_successor;
  logic [1:0] emit_done;
  logic [1:0] emit_valid;
  logic [1:0][SlotW-1:0] emit_slot;
  logic [1:0] last_link_valid;
  logic [1:0][SlotW-1:0] last_link_slot;
  logic [1:0][SlotW-1:0] last_link_next;
  logic [1:0] forward_valid;
  logic [1:0][SlotW-1:0] forward_slot;
  logic [1:0][$bits(context_t)-1:0] context_read;
  logic [1:0][SlotW-1:0] next_read;
  context_t [1:0] emit_context;
  logic [1:0] emit_linked;
  status_e [1:0] tag_status;
  reason_e [1:0] tag_reason;
  logic [1:0] tail_valid;
  logic [1:0] release_valid;
  logic [1:0] handoff_valid;
  logic [1:0][SlotW-1:0] handoff_slot;
  rsp_hdr_t [1:0] emit_header;
  logic [1:0][EPOCH_W-1:0] emit_epoch;
  regulator_t [1:0] emit_regulator;
  logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] emit_line;
  logic [1:0] push_valid;
  rsp_hdr_t [1:0] push_header;
  logic [1:0][SlotW-1:0] push_slot;
  logic [1:0][EPOCH_W-1:0] push_epoch;
  regulator_t [1:0] push_regulator;
  logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] push_line;
  logic [RoomW-1:0] room;

  // Incoming allocations
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      incoming[lane] = '{
          fault: alloc.fault[lane],
          index: alloc.index[lane],
          ordered: alloc.ordered[lane],
          source: alloc.source_id[lane],
          stream: alloc.stream[lane],
          rtag: alloc.rtag[lane],
          opcode: alloc.opcode[lane],
          status: alloc.status[lane],
          reason: alloc.reason[lane],
          dcount: alloc.dcount[lane],
          epoch: alloc.epoch[lane],
          regulator: alloc.regulator[lane],
          line: alloc.line[lane]
      };
    end
  end

  // Select the pair to read from flops only, because the table RAM address must not wait on a
  // lookup. A retried pair whose lane 0 was taken presents its lane 1 on both lanes.
  always_comb begin
    if (lookup_stale) begin
      read_pair = kept_shift ? {kept[1], kept[1]} : kept;
    end else if (held_valid != '0) begin
      read_pair = held;
    end else begin
      read_pair = incoming;
    end
  end

  // Look up the registered pair
  assign request = lookup;
  assign request_valid = lookup_stale ? 2'b00 : lookup_valid;
  assign remaining = request_valid & ~taken;
  assign lookup_drained = !lookup_stale && (remaining == '0);
  assign alloc.ready = rst_n && (held_valid == '0);

  // Mark a pair with allocations left as stale and read its sets again, because its rows miss
  // the decisions made in this cycle.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lookup_valid <= '0;
      lookup_stale <= 1'b0;
      kept_shift   <= 1'b0;
    end else if (lookup_drained) begin
      lookup_valid <= (held_valid != '0) ? held_valid : alloc.valid;
      lookup_stale <= 1'b0;
    end else if (lookup_stale) begin
      lookup_stale <= 1'b0;
    end else begin
      lookup_valid <= (remaining == 2'b10) ? 2'b01 : remaining;
      lookup_stale <= 1'b1;
      kept_shift   <= (remaining == 2'b10);
    end
  end

  // Register pairs without enable
  always_ff @(posedge clk) begin
    lookup <= read_pair;
    kept   <= lookup;
  end

  // Hold the incoming pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else if (lookup_drained) begin
      held_valid <= '0;
    end else if (held_valid == '0) begin
      held_valid <= alloc.valid;
    end
  end

  always_ff @(posedge clk) begin
    if (held_valid == '0) begin
      held <= incoming;
    end
  end

  // Slot of each allocation
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      request_slot[lane] = request[lane].fault ?
          SlotW'(NumTags) + SlotW'(request[lane].index[FaultW-1:0]) :
          SlotW'(request[lane].index[TagW-1:0]);
    end
  end

  // Append to order lists
  arn_merger_order_table #(
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow),
      .SlotW(SlotW)
  ) order_table (
      .clk(clk),
      .rst_n(rst_n),
      .read_source({read_pair[1].source, read_pair[0].source}),
      .read_stream({read_pair[1].stream, read_pair[0].stream}),
      .alloc_valid(request_valid),
      .alloc_ordered({request[1].ordered, request[0].ordered}),
      .alloc_fault({request[1].fault, request[0].fault}),
      .alloc_source({request[1].source, request[0].source}),
      .alloc_stream({request[1].stream, request[0].stream}),
      .alloc_slot(request_slot),
      .alloc_taken(taken),
      .alloc_head(list_head),
      .alloc_bypass(list_bypass),
      .alloc_entry(list_entry),
      .link_valid(link_valid),
      .link_slot(link_slot),
      .tail_valid(tail_valid),
      .tail_slot(emit_slot),
      .tail_source({emit_context[1].source, emit_context[0].source}),
      .tail_stream({emit_context[1].stream, emit_context[0].stream}),
      .tail_entry({emit_context[1].entry, emit_context[0].entry}),
      .release_valid(release_valid)
  );

  // Store context and next pointers
  context_t [1:0] context_write;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      context_write[lane] = '{
          ordered: request[lane].ordered && !list_bypass[lane],
          bypass: list_bypass[lane],
          entry: list_entry[lane],
          source: request[lane].source,
          stream: request[lane].stream,
          rtag: request[lane].rtag,
          opcode: request[lane].opcode,
          status: request[lane].status,
          reason: request[lane].reason,
          dcount: request[lane].dcount,
          epoch: request[lane].epoch,
          regulator: request[lane].regulator,
          line: request[lane].line
      };
    end
  end

  arn_merger_slot_ram #(
      .Width($bits(context_t)),
      .Depth(NumSlots),
      .ParityBanked(1'b1)
  ) context_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(taken),
      .write_addr(request_slot),
      .write_data(context_write),
      .read_enable(pick_valid),
      .read_addr(pick_slot),
      .read_data(context_read)
  );

  arn_merger_slot_ram #(
      .Width(SlotW),
      .Depth(NumSlots)
  ) next_ram (
      .clk(clk),
      .rst_n(rst_n),
      .write_enable(link_valid),
      .write_addr(link_slot),
      .write_data(request_slot),
      .read_enable(pick_valid),
      .read_addr(pick_slot),
      .read_data(next_read)
  );

  // Track head, done and successor bits
  logic [1:0] alloc_eligible;
  logic [1:0] done_eligible;
  logic [1:0][SlotW-1:0] done_eligible_slot;
  logic [1:0] handoff_eligible;
  logic [1:0][SlotW-1:0] handoff_eligible_slot;

  arn_merger_slot_state #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots)
  ) slot_state (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(taken),
      .alloc_slot(request_slot),
      .alloc_head(list_head),
      .link_valid(link_valid),
      .link_slot(link_slot),
      .done_valid(done.valid),
      .done_tag(done.tag),
      .done_status(done.status),
      .done_reason(done.reason),
      .handoff_valid(handoff_valid),
      .handoff_slot(handoff_slot),
      .emit_valid(emit_valid),
      .emit_slot(emit_slot),
      .emit_linked(emit_linked),
      .emit_done(emit_done),
      .emit_status(tag_status),
      .emit_reason(tag_reason),
      .alloc_eligible(alloc_eligible),
      .done_eligible(done_eligible),
      .done_eligible_slot(done_eligible_slot),
      .handoff_eligible(handoff_eligible),
      .handoff_eligible_slot(handoff_eligible_slot)
  );

  // Register allocation events with lane 0 first. An event joins its queue only when the next
  // pick passes it over, which ends the lookup path at a flop instead of the queue pointers.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_valid <= '0;
    end else begin
      fresh_valid <= {alloc_eligible[0] && alloc_eligible[1], alloc_eligible[0] || alloc_eligible[1]};
    end
  end

  always_ff @(posedge clk) begin
    fresh_slot[0] <= alloc_eligible[0] ? request_slot[0] : request_slot[1];
    fresh_slot[1] <= request_slot[1];
  end

  // Queue eligible slots
  always_comb begin
    queue_push[0] = fresh_valid & ~fresh_taken;
    queue_push_slot[0] = fresh_slot;
    queue_push[1] = done_eligible;
    queue_push_slot[1] = done_eligible_slot;
    queue_push[2] = handoff_eligible & ~successor_picked;
    queue_push_slot[2] = handoff_eligible_slot;
  end

  for (genvar queue = 0; queue < NumQueues; queue++) begin : g_queue
    localparam int unsigned QueueDepth = (queue == 1) ? NumTags : NumSlots;

    arn_merger_event_queue #(
        .SlotW(SlotW),
        .Depth(QueueDepth)
    ) event_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(queue_push[queue]),
        .push_slot(queue_push_slot[queue]),
        .pop_count(pop_count[queue]),
        .head_valid(queue_valid[queue]),
        .head_slot(queue_slot[queue])
    );
  end

  // Leave the pushes and pops of this cycle out of the room flags. The flags can then only
  // understate the room of the next cycle, and the pick starts from flops.
  always_comb begin
    logic [RoomW:0] free_entries;
    free_entries = (RoomW + 1)'(room) - (RoomW + 1)'(emit_pending[0])
        - (RoomW + 1)'(emit_pending[1]);
    for (int level = 1; level <= CreditDepth; level++) begin
      credit_next[level] = free_entries >= (RoomW + 1)'(level);
    end
  end

  // Keep the copies apart, because synthesis otherwise merges identical flops into one
  (* keep *)
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit <= '0;
    end else begin
      credit <= {NumPatterns{credit_next}};
    end
  end

  // Charge pending emissions for their room even when they are dropped, because the budget
  // must not wait on the RAM read.
  always_comb begin
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      logic [1:0] level;
      level = emit_pending[1] ? {credit[pattern][4], credit[pattern][3]} :
          emit_pending[0] ? {credit[pattern][3], credit[pattern][2]} :
          {credit[pattern][2], credit[pattern][1]};
      budget[pattern] = {level[1], level[0] && !level[1]};
    end
  end

  // A successor read in the emission stage competes for the pick in the same cycle, which lets
  // one list drain at one slot per cycle. Its done bit is only known in the emission stage, so
  // the pick is worked out for every pattern of successors beside the RAM read and the
  // successors then select one result. A done successor that loses joins its queue.
  //
  // Candidates are numbered by source as follows, and a later entry of a source is valid only
  // with the earlier one:
  //   0 and 1   allocation queue
  //   2 and 3   allocation events
  //   4 and 5   done queue
  //   6 and 7   successor queue
  //   8 and 9   successors
  //
  // Allocation events rank ahead of the successors in every rotation. The third and fourth
  // header of a flit become eligible in the cycle the successor of the first is picked, and
  // their stage budget leaves them no cycle to wait.

  // Candidates of each source
  function automatic int candidate_first(int source);
    case (source)
      0: return 0;
      1: return 4;
      2: return 6;
      int'(SuccessorSource): return SuccessorCandidate;
      default: return 0;
    endcase
  endfunction

  function automatic int candidate_count(int source);
    return (source == int'(AllocSource)) ? 4 : 2;
  endfunction

  // Slots of the queued candidates
  always_comb begin
    candidate_slot = '0;
    candidate_slot[0] = queue_slot[0][0];
    candidate_slot[1] = queue_slot[0][1];
    candidate_slot[FreshCandidate] = fresh_slot[0];
    candidate_slot[FreshCandidate+1] = fresh_slot[1];
    candidate_slot[4] = queue_slot[1][0];
    candidate_slot[5] = queue_slot[1][1];
    candidate_slot[6] = queue_slot[2][0];
    candidate_slot[7] = queue_slot[2][1];
  end

  // Find first and second candidates
  always_comb begin
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      logic [NumCandidates-1:0] valid;
      valid = {2'(pattern), queue_valid[2], queue_valid[1], fresh_valid, queue_valid[0]};
      for (int rotation = 0; rotation < NumSources; rotation++) begin
        int order[NumCandidates];
        int position;
        logic fresh_placed;
        order = '{default: 0};
        position = 0;
        fresh_placed = 1'b0;
        for (int step = 0; step < NumSources; step++) begin
          int source;
          source = rotation + step;
          if (source >= NumSources) begin
            source = source - NumSources;
          end

          // Rank allocation events ahead of the successors
          if (source == int'(SuccessorSource) && !fresh_placed) begin
            order[position]   = FreshCandidate;
            order[position+1] = FreshCandidate + 1;
            position += 2;
            fresh_placed = 1'b1;
          end

          for (int member = 0; member < candidate_count(source); member++) begin
            int candidate;
            candidate = candidate_first(source) + member;
            if (candidate < FreshCandidate || candidate >= FreshCandidate + 2 || !fresh_placed)
            begin
              order[position] = candidate;
              position++;
            end
          end
          if (source == int'(AllocSource)) begin
            fresh_placed = 1'b1;
          end
        end
        for (int rank = 0; rank < NumCandidates; rank++) begin
          logic one_ahead;
          logic two_ahead;
          one_ahead = 1'b0;
          two_ahead = 1'b0;
          for (int earlier = 0; earlier < rank; earlier++) begin
            one_ahead = one_ahead || valid[order[earlier]];
            for (int between = earlier + 1; between < rank; between++) begin
              two_ahead = two_ahead || (valid[order[earlier]] && valid[order[between]]);
            end
          end
          first_choice[pattern][rotation][order[rank]] = valid[order[rank]] && !one_ahead;
          second_choice[pattern][rotation][order[rank]] = valid[order[rank]] && one_ahead
              && !two_ahead;
        end
      end
    end
  end

  // Apply rotation and budget
  always_comb begin
    for (int pattern = 0; pattern < NumPatterns; pattern++) begin
      logic [NumCandidates-1:0] picked;
      first_pick[pattern] = first_choice[pattern][first_source]
          & {NumCandidates{budget[pattern] != 2'd0}};
      second_pick[pattern] = second_choice[pattern][first_source]
          & {NumCandidates{budget[pattern] == 2'd2}};
      picked = first_pick[pattern] | second_pick[pattern];

      option_valid[pattern] = {second_pick[pattern] != '0, first_pick[pattern] != '0};
      option_successor[pattern][0] = first_pick[pattern][SuccessorCandidate+:2] != '0;
      option_successor[pattern][1] = second_pick[pattern][SuccessorCandidate+:2] != '0;
      option_entry[pattern][0] = first_pick[pattern][SuccessorCandidate+1];
      option_entry[pattern][1] = second_pick[pattern][SuccessorCandidate+1];
      option_slot[pattern] = '0;
      for (int candidate = 0; candidate < SuccessorCandidate; candidate++) begin
        option_slot[pattern][0] |= {SlotW{first_pick[pattern][candidate]}}
            & candidate_slot[candidate];
        option_slot[pattern][1] |= {SlotW{second_pick[pattern][candidate]}}
            & candidate_slot[candidate];
      end

      // Count pops, leaving out events
      for (int queue = 0; queue < NumQueues; queue++) begin
        option_pop_count[pattern][queue] = 2'(picked[candidate_first(queue)]) +
            2'(picked[candidate_first(queue)+1]);
      end
      option_fresh_taken[pattern] = picked[FreshCandidate+:2];
      option_successor_picked[pattern] = picked[SuccessorCandidate+:2];
    end
  end

  // Select by successors present
  always_comb begin
    pick_valid = option_valid[handoff_valid];
    pick_successor = option_successor[handoff_valid];
    pop_count = option_pop_count[handoff_valid];
    successor_picked = option_successor_picked[handoff_valid];
    fresh_taken = option_fresh_taken[handoff_valid];
    for (int port = 0; port < 2; port++) begin
      pick_slot[port] = pick_successor[port] ?
          handoff_slot[option_entry[handoff_valid][port]] : option_slot[handoff_valid][port];
    end
  end

  // Rotate the first source
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_source <= '0;
    end else begin
      first_source <= first_source + 1'b1;
    end
  end

  // Register the picks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      emit_pending <= '0;
      emit_successor <= '0;
      last_link_valid <= '0;
    end else begin
      emit_pending <= pick_valid;
      emit_successor <= pick_successor;
      last_link_valid <= link_valid;
    end
  end

  // Register slots and links
  always_ff @(posedge clk) begin
    emit_slot <= pick_slot;
    last_link_slot <= link_slot;
    last_link_next <= request_slot;
  end

  // Forward a next pointer written in the pick cycle, because the RAM read misses it
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      forward_valid[port] = 1'b0;
      forward_slot[port]  = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (last_link_valid[lane] && (last_link_slot[lane] == emit_slot[port])) begin
          forward_valid[port] = 1'b1;
          forward_slot[port]  = last_link_next[lane];
        end
      end
    end
  end

  // Drop a successor picked before its done. The head bit set by the hand-off lets the done
  // queue it later.
  assign emit_valid = emit_pending & (~emit_successor | emit_done);

  // Free, hand off or release
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic ordered;
      emit_context[port] = context_t'(context_read[port]);
      ordered = emit_valid[port] && emit_context[port].ordered;
      tail_valid[port] = ordered && !emit_linked[port];
      handoff_valid[port] = ordered && emit_linked[port];
      handoff_slot[port] = forward_valid[port] ? forward_slot[port] : next_read[port];
      release_valid[port] = emit_valid[port] && emit_context[port].bypass;
    end
  end

  // Build response headers
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      logic is_tag;
      is_tag = emit_slot[port] < SlotW'(NumTags);
      emit_header[port] = '{
          reserved: '0,
          stream: emit_context[port].stream,
          source: emit_context[port].source,
          rtag: emit_context[port].rtag,
          dcount: emit_context[port].dcount,
          reason: is_tag ? tag_reason[port] : emit_context[port].reason,
          status: is_tag ? tag_status[port] : emit_context[port].status,
          opcode: emit_context[port].opcode
      };
      emit_epoch[port] = emit_context[port].epoch;
      emit_regulator[port] = is_tag ? emit_context[port].regulator : '0;
      emit_line[port] = emit_context[port].line;
    end
  end

  // Compact responses onto lane 0
  always_comb begin
    push_valid = {emit_valid[0] && emit_valid[1], emit_valid[0] || emit_valid[1]};
    push_header = emit_header;
    push_slot = emit_slot;
    push_epoch = emit_epoch;
    push_regulator = emit_regulator;
    push_line = emit_line;
    if (!emit_valid[0]) begin
      push_header[0] = emit_header[1];
      push_slot[0] = emit_slot[1];
      push_epoch[0] = emit_epoch[1];
      push_regulator[0] = emit_regulator[1];
      push_line[0] = emit_line[1];
    end
  end

  // Pack flits and retire
  arn_merger_flit_packer #(
      .QueueLaneDepth(ResponseLaneDepth),
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines)
  ) flit_packer (
      .clk(clk),
      .rst_n(rst_n),
      .push_valid(push_valid),
      .push_header(push_header),
      .push_slot(push_slot),
      .push_epoch(push_epoch),
      .push_regulator(push_regulator),
      .push_line(push_line),
      .room(room),
      .data_valid(done.data_valid),
      .data_line(done.data_line),
      .data(done.data),
      .link_tx(link_tx),
      .retire(retire),
      .epoch_uncount(epoch_uncount)
  );

endmodule
