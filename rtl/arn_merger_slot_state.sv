// Slot state and eligibility

module arn_merger_slot_state
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned NumSlots = NumTags + NumFaultSlots,
    localparam int unsigned SlotW = $clog2(NumSlots)
) (
    input logic clk,
    input logic rst_n,

    // Allocations taken this cycle
    input logic [1:0] alloc_valid,
    input logic [1:0][SlotW-1:0] alloc_slot,
    input logic [1:0] alloc_head,

    // Appends behind an existing slot
    input logic [1:0] link_valid,
    input logic [1:0][SlotW-1:0] link_slot,

    // Completed tags
    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,
    input status_e [1:0] done_status,
    input reason_e [1:0] done_reason,

    // Successors of emitted slots
    input logic [1:0] handoff_valid,
    input logic [1:0][SlotW-1:0] handoff_slot,

    // Emission stage
    input logic [1:0] emit_valid,
    input logic [1:0][SlotW-1:0] emit_slot,
    output logic [1:0] emit_linked,
    output logic [1:0] emit_done,
    output status_e [1:0] emit_status,
    output reason_e [1:0] emit_reason,

    // Slots that became eligible
    output logic [1:0] alloc_eligible,
    output logic [1:0] done_eligible,
    output logic [1:0][SlotW-1:0] done_eligible_slot,
    output logic [1:0] handoff_eligible,
    output logic [1:0][SlotW-1:0] handoff_eligible_slot
);

  logic [NumTags-1:0] tag_head;
  logic [NumTags-1:0] tag_done;
  logic [1:0] head_write_valid;
  logic [1:0][TagW-1:0] head_write_tag;
  logic [1:0] head_write;
  logic [NumSlots-1:0] linked;
  logic [1:0] clear_valid;
  logic [1:0][SlotW-1:0] clear_slot;
  logic [1:0] link_write_valid;
  logic [1:0][SlotW-1:0] link_write_slot;
  status_e tag_status[NumTags];
  reason_e tag_reason[NumTags];

  function automatic logic is_tag(logic [SlotW-1:0] slot);
    return slot < SlotW'(NumTags);
  endfunction

  // Check a tag finished
  function automatic logic finished(logic [TagW-1:0] tag);
    logic result;
    result = tag_done[tag];
    for (int done_lane = 0; done_lane < 2; done_lane++) begin
      if (done_valid[done_lane] && (done_tag[done_lane] == tag)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // Read the pending head bit
  function automatic logic is_head(logic [TagW-1:0] tag);
    logic result;
    result = tag_head[tag];
    for (int write_lane = 0; write_lane < 2; write_lane++) begin
      if (head_write_valid[write_lane] && (head_write_tag[write_lane] == tag)) begin
        result = head_write[write_lane];
      end
    end
    return result;
  endfunction

  // Find done list heads
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      done_eligible[lane] = done_valid[lane] && is_head(done_tag[lane]);
      done_eligible_slot[lane] = SlotW'(done_tag[lane]);
    end
  end

  // Find eligible allocations
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      alloc_eligible[lane] = alloc_valid[lane] && alloc_head[lane] &&
          (!is_tag(alloc_slot[lane]) || finished(alloc_slot[lane][TagW-1:0]));
    end
  end

  // Find done successors
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      handoff_eligible[port] = handoff_valid[port] &&
          (!is_tag(handoff_slot[port]) || finished(handoff_slot[port][TagW-1:0]));
      handoff_eligible_slot[port] = handoff_slot[port];
    end
  end

  // Write the head bits of allocated tags one cycle late, because the order-list decision
  // cannot also drive every head bit in its own cycle. A done in the write cycle reads them
  // through is_head, a hand-off in that cycle wins, and no emission of the tag can come before.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_write_valid <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        head_write_valid[lane] <= alloc_valid[lane] && is_tag(alloc_slot[lane]);
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      head_write_tag[lane] <= alloc_slot[lane][TagW-1:0];
      head_write[lane] <= alloc_head[lane];
    end
  end

  // Clear head and done bits on emission, because a done can overtake a held allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_head <= '0;
      tag_done <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (emit_valid[port] && is_tag(emit_slot[port])) begin
          tag_head[emit_slot[port][TagW-1:0]] <= 1'b0;
          tag_done[emit_slot[port][TagW-1:0]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (head_write_valid[lane]) begin
          tag_head[head_write_tag[lane]] <= head_write[lane];
        end
        if (done_valid[lane]) begin
          tag_done[done_tag[lane]] <= 1'b1;
        end
      end

      // Set successors last, because a tag appended in the last cycle can be handed the head now
      for (int port = 0; port < 2; port++) begin
        if (handoff_valid[port] && is_tag(handoff_slot[port])) begin
          tag_head[handoff_slot[port][TagW-1:0]] <= 1'b1;
        end
      end
    end
  end

  // Delay successor writes like heads
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clear_valid <= '0;
      link_write_valid <= '0;
    end else begin
      clear_valid <= alloc_valid;
      link_write_valid <= link_valid;
    end
  end

  always_ff @(posedge clk) begin
    clear_slot <= alloc_slot;
    link_write_slot <= link_slot;
  end

  // Clear then set successors
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      linked <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (clear_valid[lane]) begin
          linked[clear_slot[lane]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (link_write_valid[lane]) begin
          linked[link_write_slot[lane]] <= 1'b1;
        end
      end
    end
  end

  // Read the pending successor bit
  function automatic logic has_successor(logic [SlotW-1:0] slot);
    logic result;
    result = linked[slot];
    for (int write_lane = 0; write_lane < 2; write_lane++) begin
      if (clear_valid[write_lane] && (clear_slot[write_lane] == slot)) begin
        result = 1'b0;
      end
    end
    for (int write_lane = 0; write_lane < 2; write_lane++) begin
      if (link_write_valid[write_lane] && (link_write_slot[write_lane] == slot)) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // Record final tag status
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (done_valid[lane]) begin
        tag_status[done_tag[lane]] <= done_status[lane];
        tag_reason[done_tag[lane]] <= done_reason[lane];
      end
    end
  end

  // Read emission state
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      emit_linked[port] = has_successor(emit_slot[port]);
      emit_done[port] = !is_tag(emit_slot[port]) || tag_done[emit_slot[port][TagW-1:0]];
      emit_status[port] = tag_status[emit_slot[port][TagW-1:0]];
      emit_reason[port] = tag_reason[emit_slot[port][TagW-1:0]];
    end
  end

endmodule
