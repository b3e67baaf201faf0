// Response merger checker

module arn_rsp_merger_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    localparam int unsigned TagW = $clog2(NumTags),
    parameter int unsigned RoomW = 5,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumPatterns = 4,
    localparam int unsigned SlotW = $clog2(NumTags + NumFaultSlots),
    localparam int unsigned SetW = (NumOrderSets > 1) ? $clog2(NumOrderSets) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] alloc_valid,
    input logic alloc_ready,
    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,
    input logic tx_valid,
    input logic tx_ready,
    input logic [FLIT_W-1:0] tx_flit,
    input logic [1:0] retire_tag_valid,
    input logic [1:0] retire_fault_valid,
    input logic retire_line_valid,
    input logic [1:0] uncount_valid,
    input regulator_t [1:0] uncount_regulator,
    input logic [1:0] held_valid,
    input logic [1:0] lookup_valid,
    input logic lookup_stale,
    input logic lookup_drained,
    input logic kept_shift,
    input logic [1:0] remaining,
    input logic [1:0][SetW-1:0] lookup_set,
    input logic [1:0][SetW-1:0] read_set,
    input logic [1:0] taken,
    input logic [1:0][SlotW-1:0] request_slot,
    input logic [1:0] request_fault,
    input logic [1:0] request_ordered,
    input logic [1:0] list_head,
    input logic [1:0] list_bypass,
    input logic [1:0] release_valid,
    input logic [NumOrderOverflow-1:0] overflow_valid,
    input logic [1:0] successor_picked,
    input logic [1:0] handoff_valid,
    input logic [1:0][SlotW-1:0] emit_slot,
    input regulator_t [1:0] emit_regulator,
    input logic [1:0] pick_valid,
    input logic [1:0] emit_pending,
    input logic [1:0] emit_successor,
    input logic [1:0] emit_done,
    input logic [1:0] emit_valid,
    input logic [NumTags-1:0] tag_head,
    input logic [NumTags-1:0] tag_done,
    input logic [1:0] fresh_valid,
    input logic [1:0][SlotW-1:0] fresh_slot,
    input logic [1:0] fresh_taken,
    input logic [1:0] push_valid,
    input logic [RoomW-1:0] room,
    input logic [NumPatterns-1:0][1:0] budget,
    input logic [2:0][1:0] queue_valid
);

  // Check the allocation handshake
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_valid != '0) |-> alloc_ready)
  else $error("arn_rsp_merger: allocation while not ready");

  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> alloc_valid[0])
  else $error("arn_rsp_merger: allocation lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) (held_valid != '0) |-> !alloc_ready)
  else $error("arn_rsp_merger: ready while an allocation is held");

  assert property (@(posedge clk) disable iff (!rst_n)
      (taken == 2'b11) |-> (request_slot[0] != request_slot[1]))
  else $error("arn_rsp_merger: two allocations of one slot");

  assert property (@(posedge clk) disable iff (!rst_n) taken[1] |-> taken[0])
  else $error("arn_rsp_merger: allocation taken out of order");

  // Check the lookup stage
  assert property (@(posedge clk) disable iff (!rst_n) lookup_stale |-> (taken == '0))
  else $error("arn_rsp_merger: allocation taken on a stale order-list row");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_stale |-> (lookup_valid != '0))
  else $error("arn_rsp_merger: empty lookup stage marked stale");

  assert property (@(posedge clk) disable iff (!rst_n) lookup_valid[1] |-> lookup_valid[0])
  else $error("arn_rsp_merger: lookup lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      (held_valid != '0) |-> (lookup_valid != '0))
  else $error("arn_rsp_merger: allocation held beside an empty lookup stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_valid != '0 && !lookup_drained) |=> (lookup_valid != '0))
  else $error("arn_rsp_merger: lookup stage lost allocations that were not taken");

  // Check stale rereads
  for (genvar lane = 0; lane < 2; lane++) begin : g_lookup
    assert property (@(posedge clk) disable iff (!rst_n)
        (lookup_stale && !kept_shift && lookup_valid[lane])
        |-> (read_set[lane] == $past(lookup_set[lane])))
    else $error("arn_rsp_merger: stale lookup lane %0d did not read its own set again", lane);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (lookup_stale && kept_shift) |-> (read_set[0] == $past(lookup_set[1])))
  else $error("arn_rsp_merger: stale lookup did not read the set of its lane 1 again");

  // Check kept allocations
  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && $past(rst_n, 2) && $past(!lookup_stale && remaining[0], 2))
      |-> (request_slot[0] == $past(request_slot[0], 2)))
  else $error("arn_rsp_merger: allocation that was not taken left the lookup stage");

  assert property (@(posedge clk) disable iff (!rst_n)
      ($past(rst_n) && $past(rst_n, 2) && $past(!lookup_stale && remaining == 2'b10, 2))
      |-> (request_slot[0] == $past(request_slot[1], 2)))
  else $error("arn_rsp_merger: lane 1 that was not taken did not move to lane 0");

  // Check unlisted faults
  for (genvar lane = 0; lane < 2; lane++) begin : g_bypass
    assert property (@(posedge clk) disable iff (!rst_n)
        list_bypass[lane] |-> (taken[lane] && request_fault[lane] && request_ordered[lane]))
    else $error("arn_rsp_merger: allocation other than an ordered fault taken without a list");

    assert property (@(posedge clk) disable iff (!rst_n) list_bypass[lane] |-> list_head[lane])
    else $error("arn_rsp_merger: unlisted fault not eligible at once");

    // Allow one free entry on lane 1, because lane 0 can take the last one in the same cycle.
    assert property (@(posedge clk) disable iff (!rst_n)
        list_bypass[lane] |-> ($countones(~overflow_valid) <= lane))
    else $error("arn_rsp_merger: fault taken without a list while an overflow entry was free");

    // Check hand-offs and releases
    assert property (@(posedge clk) disable iff (!rst_n)
        successor_picked[lane] |-> handoff_valid[lane])
    else $error("arn_rsp_merger: successor picked without a hand-off");

    assert property (@(posedge clk) disable iff (!rst_n)
        release_valid[lane] |-> (emit_slot[lane] >= SlotW'(NumTags)))
    else $error("arn_rsp_merger: tag released as an unlisted fault");
  end

  // Check early successor drops
  for (genvar port = 0; port < 2; port++) begin : g_drop
    assert property (@(posedge clk) disable iff (!rst_n)
        (emit_pending[port] && !emit_successor[port]) |-> emit_done[port])
    else $error("arn_rsp_merger: queued slot %0d reached emission before its done", emit_slot[port]);

    assert property (@(posedge clk) disable iff (!rst_n)
        (emit_pending[port] && !emit_valid[port])
        |-> ((emit_slot[port] < SlotW'(NumTags)) && tag_head[emit_slot[port][TagW-1:0]]))
    else $error("arn_rsp_merger: dropped successor %0d lost its head bit", emit_slot[port]);

    assert property (@(posedge clk) disable iff (!rst_n)
        (emit_pending[port] && !emit_valid[port])
        |=> !(emit_pending[port] && (emit_slot[port] == $past(emit_slot[port]))))
    else $error("arn_rsp_merger: dropped successor %0d picked again at once", emit_slot[port]);
  end

  // Check allocation events
  assert property (@(posedge clk) disable iff (!rst_n) fresh_valid[1] |-> fresh_valid[0])
  else $error("arn_rsp_merger: allocation event in lane 1 without lane 0");

  for (genvar lane = 0; lane < 2; lane++) begin : g_fresh
    assert property (@(posedge clk) disable iff (!rst_n)
        fresh_valid[lane]
        |-> ((fresh_slot[lane] >= SlotW'(NumTags)) || tag_done[fresh_slot[lane][TagW-1:0]]))
    else $error("arn_rsp_merger: allocation event for tag %0d before its done", fresh_slot[lane]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      (fresh_valid == 2'b11) |-> (fresh_slot[0] != fresh_slot[1]))
  else $error("arn_rsp_merger: one slot in both allocation event lanes");

  assert property (@(posedge clk) disable iff (!rst_n)
      (successor_picked != '0) |-> ((fresh_valid & ~fresh_taken) == '0))
  else $error("arn_rsp_merger: successor picked ahead of an allocation event");

  // Check response pushes
  assert property (@(posedge clk) disable iff (!rst_n) push_valid[1] |-> push_valid[0])
  else $error("arn_rsp_merger: response lane 1 pushed without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n)
      (RoomW + 2)'(push_valid[0]) + (RoomW + 2)'(push_valid[1])
      == (RoomW + 2)'(emit_valid[0]) + (RoomW + 2)'(emit_valid[1]))
  else $error("arn_rsp_merger: response count changed on the way to the packer");

  // Check done events
  assert property (@(posedge clk) disable iff (!rst_n)
      (done_valid == 2'b11) |-> (done_tag[0] != done_tag[1]))
  else $error("arn_rsp_merger: one tag done twice in a cycle");

  // Check the link handshake
  assert property (@(posedge clk) disable iff (!rst_n)
      (tx_valid && !tx_ready) |=> (tx_valid && $stable(
      tx_flit
  )))
  else $error("arn_rsp_merger: response flit changed while stalled");

  assert property (@(posedge clk) !rst_n |=> !tx_valid)
  else $error("arn_rsp_merger: response flit valid after reset");

  // Check retirement
  for (genvar lane = 0; lane < 2; lane++) begin : g_retire
    assert property (@(posedge clk) disable iff (!rst_n)
        !(retire_tag_valid[lane] && retire_fault_valid[lane]))
    else $error("arn_rsp_merger: tag and fault retired on one lane");

    assert property (@(posedge clk) disable iff (!rst_n)
        uncount_valid[lane] == (retire_tag_valid[lane] || retire_fault_valid[lane]))
    else $error("arn_rsp_merger: epoch uncount without retirement");

    assert property (@(posedge clk) disable iff (!rst_n)
        uncount_regulator[lane].valid |-> retire_tag_valid[lane])
    else $error("arn_rsp_merger: regulator retire without a tag retirement");
  end

  assert property (@(posedge clk) disable iff (!rst_n) uncount_valid[1] |-> uncount_valid[0])
  else $error("arn_rsp_merger: retirement lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) retire_line_valid |-> (tx_valid && tx_ready))
  else $error("arn_rsp_merger: line retired without a flit handshake");

  // Check response queue room
  assert property (@(posedge clk) disable iff (!rst_n)
      (RoomW + 2)'(pick_valid[0]) + (RoomW + 2)'(pick_valid[1])
      + (RoomW + 2)'(emit_pending[0]) + (RoomW + 2)'(emit_pending[1])
      <= (RoomW + 2)'(room))
  else $error("arn_rsp_merger: emission past the response queue");

  assert property (@(posedge clk) disable iff (!rst_n) pick_valid[1] |-> pick_valid[0])
  else $error("arn_rsp_merger: pick lane 1 without lane 0");

  // Check the registered budget
  for (genvar pattern = 0; pattern < NumPatterns; pattern++) begin : g_budget
    assert property (@(posedge clk) disable iff (!rst_n)
        (RoomW + 2)'(budget[pattern]) + (RoomW + 2)'(emit_pending[0])
        + (RoomW + 2)'(emit_pending[1]) <= (RoomW + 2)'(room))
    else $error("arn_rsp_merger: budget of pattern %0d exceeds the room left", pattern);

    assert property (@(posedge clk) disable iff (!rst_n) budget[pattern] == budget[0])
    else $error("arn_rsp_merger: budget copy %0d differs", pattern);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      2'(pick_valid[0]) + 2'(pick_valid[1]) <= budget[0])
  else $error("arn_rsp_merger: pick overspent its budget");

  // Check queue head order
  for (genvar queue = 0; queue < 3; queue++) begin : g_queue_head
    assert property (@(posedge clk) disable iff (!rst_n)
        queue_valid[queue][1] |-> queue_valid[queue][0])
    else $error("arn_rsp_merger: event queue %0d has its second head without the first", queue);
  end

  // Check fault slots carry no regulator
  for (genvar port = 0; port < 2; port++) begin : g_fault_regulator
    assert property (@(posedge clk) disable iff (!rst_n)
        (emit_valid[port] && (emit_slot[port] >= SlotW'(NumTags))) |-> !emit_regulator[port].valid)
    else $error("arn_rsp_merger: fault slot %0d emitted with a regulator", emit_slot[port]);
  end

  // Check emitted slots are heads
  for (genvar port = 0; port < 2; port++) begin : g_head
    assert property (@(posedge clk) disable iff (!rst_n)
        (emit_pending[port] && (emit_slot[port] < SlotW'(NumTags)))
        |-> tag_head[emit_slot[port][TagW-1:0]])
    else $error("arn_rsp_merger: tag %0d in emission without its head bit", emit_slot[port]);
  end

endmodule

bind arn_rsp_merger arn_rsp_merger_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots),
    .RoomW(RoomW),
    .NumOrderOverflow(NumOrderOverflow),
    .NumOrderSets(NumOrderSets),
    .NumPatterns(NumPatterns)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc.valid),
    .alloc_ready(alloc.ready),
    .done_valid(done.valid),
    .done_tag(done.tag),
    .tx_valid(link_tx.valid),
    .tx_ready(link_tx.ready),
    .tx_flit(link_tx.flit),
    .retire_tag_valid(retire.tag_valid),
    .retire_fault_valid(retire.fault_valid),
    .retire_line_valid(retire.line_valid),
    .uncount_valid(epoch_uncount.uncount_valid),
    .uncount_regulator(epoch_uncount.uncount_regulator),
    .held_valid(held_valid),
    .lookup_valid(lookup_valid),
    .lookup_stale(lookup_stale),
    .lookup_drained(lookup_drained),
    .kept_shift(kept_shift),
    .remaining(remaining),
    .lookup_set(order_table.set),
    .read_set(order_table.read_set),
    .taken(taken),
    .request_slot(request_slot),
    .request_fault({request[1].fault, request[0].fault}),
    .request_ordered({request[1].ordered, request[0].ordered}),
    .list_head(list_head),
    .list_bypass(list_bypass),
    .release_valid(release_valid),
    .overflow_valid(order_table.overflow_valid),
    .successor_picked(successor_picked),
    .handoff_valid(handoff_valid),
    .emit_slot(emit_slot),
    .emit_regulator(emit_regulator),
    .pick_valid(pick_valid),
    .emit_pending(emit_pending),
    .emit_successor(emit_successor),
    .emit_done(emit_done),
    .emit_valid(emit_valid),
    .tag_head(slot_state.tag_head),
    .tag_done(slot_state.tag_done),
    .fresh_valid(fresh_valid),
    .fresh_slot(fresh_slot),
    .fresh_taken(fresh_taken),
    .push_valid(push_valid),
    .room(room),
    .budget(budget),
    .queue_valid(queue_valid)
);
