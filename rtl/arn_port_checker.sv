// Port invariant checker

module arn_port_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned SlotW = $clog2(NumTags + NumFaultSlots),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW,
    localparam int unsigned OutstandingW = $clog2(NumTags + NumFaultSlots + 64) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] decision_valid,
    input dec_t [1:0] decision,
    input logic [1:0] viol_valid,
    input viol_t [1:0] viol_record,
    input stat_event_t stat_event,
    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input logic [1:0] alloc_ordered,
    input logic [1:0][SRC_W-1:0] alloc_source,
    input logic [1:0][STREAM_W-1:0] alloc_stream,
    input opcode_e [1:0] alloc_opcode,
    input status_e [1:0] alloc_status,
    input reason_e [1:0] alloc_reason,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input regulator_t [1:0] alloc_regulator,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,
    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input regulator_t [1:0] uncount_regulator,
    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input logic [1:0][TagW-1:0] issue_tag,
    input logic issue_ready,
    input logic arvalid,
    input logic arready,
    input logic [TagW-1:0] arid,
    input logic awvalid,
    input logic awready,
    input logic [TagW-1:0] awid
);

  localparam int unsigned Takers = 2 * MAX_LINES;

  logic [1:0] tag_taken;
  logic [1:0] fault_taken;
  logic [NumTags-1:0] tag_owned;
  logic [1:0] tag_take_legal;
  logic [1:0] tag_free_legal;
  logic tag_takes_distinct;
  logic tag_frees_distinct;
  logic [1:0] fault_take_legal;
  logic [1:0] fault_free_legal;
  logic fault_takes_distinct;
  logic fault_frees_distinct;
  logic [OutstandingW-1:0] outstanding;
  logic [1:0] decided;
  logic [1:0] retired;

  assign tag_taken = alloc_valid & ~alloc_fault;
  assign fault_taken = alloc_valid & alloc_fault;
  assign decided = 2'(decision_valid[0]) + 2'(decision_valid[1]);
  assign retired = 2'(retire_tag_valid[0]) + 2'(retire_tag_valid[1]) +
      2'(retire_fault_valid[0]) + 2'(retire_fault_valid[1]);

  // Track tag and slot owners
  arn_owner_track #(
      .Entries(NumTags),
      .Takes  (2),
      .Frees  (2),
      .TakeW  (IndexW)
  ) tag_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(tag_taken),
      .take_index(alloc_index),
      .free_valid(retire_tag_valid),
      .free_index(retire_tag),
      .owned(tag_owned),
      .take_legal(tag_take_legal),
      .free_legal(tag_free_legal),
      .takes_distinct(tag_takes_distinct),
      .frees_distinct(tag_frees_distinct)
  );

  arn_owner_track #(
      .Entries(NumFaultSlots),
      .Takes  (2),
      .Frees  (2),
      .TakeW  (IndexW)
  ) fault_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(fault_taken),
      .take_index(alloc_index),
      .free_valid(retire_fault_valid),
      .free_index(retire_fault),
      .owned(),
      .take_legal(fault_take_legal),
      .free_legal(fault_free_legal),
      .takes_distinct(fault_takes_distinct),
      .frees_distinct(fault_frees_distinct)
  );

  // Count unanswered requests
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingW'(decided) - OutstandingW'(retired);
    end
  end

  // One owner per index
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) tag_take_legal[lane])
    else $error("arn_port: tag allocated while still owned");

    assert property (@(posedge clk) disable iff (!rst_n) fault_take_legal[lane])
    else $error("arn_port: fault slot allocated while still owned");

    assert property (@(posedge clk) disable iff (!rst_n) tag_free_legal[lane])
    else $error("arn_port: response for a tag that is not outstanding");

    assert property (@(posedge clk) disable iff (!rst_n) fault_free_legal[lane])
    else $error("arn_port: response for a fault slot that is not outstanding");
  end

  // Distinct indices across lanes
  assert property (@(posedge clk) disable iff (!rst_n) tag_takes_distinct)
  else $error("arn_port: one tag allocated on both lanes");

  assert property (@(posedge clk) disable iff (!rst_n) fault_takes_distinct)
  else $error("arn_port: one fault slot allocated on both lanes");

  assert property (@(posedge clk) disable iff (!rst_n) tag_frees_distinct)
  else $error("arn_port: one tag retired on both lanes");

  assert property (@(posedge clk) disable iff (!rst_n) fault_frees_distinct)
  else $error("arn_port: one fault slot retired on both lanes");

  // Only tag owners reach AXI
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> tag_owned[arid])
  else $error("arn_port: AR for a tag no permitted request owns");

  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && awready) |-> tag_owned[awid])
  else $error("arn_port: AW for a tag no permitted request owns");

  // No excess responses
  assert property (@(posedge clk) disable iff (!rst_n)
      OutstandingW'(retired) <= outstanding + OutstandingW'(decided))
  else $error("arn_port: more responses than accepted requests");

  // Track read line owners
  logic [Takers-1:0] line_taken;
  logic [Takers-1:0] line_take_legal;
  logic line_free_legal;
  logic lines_distinct;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int line = 0; line < MAX_LINES; line++) begin
        line_taken[lane*MAX_LINES+line] = tag_taken[lane] && returns_data(alloc_opcode[lane]) &&
            (DCOUNT_W'(line) < alloc_dcount[lane]);
      end
    end
  end

  arn_owner_track #(
      .Entries(NumReadLines),
      .Takes  (Takers),
      .Frees  (1)
  ) line_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(line_taken),
      .take_index(alloc_line),
      .free_valid(retire_line_valid),
      .free_index(retire_line),
      .owned(),
      .take_legal(line_take_legal),
      .free_legal(line_free_legal),
      .takes_distinct(lines_distinct),
      .frees_distinct()
  );

  for (genvar taker = 0; taker < Takers; taker++) begin : g_line
    assert property (@(posedge clk) disable iff (!rst_n) line_take_legal[taker])
    else $error("arn_port: read line reserved while still owned");
  end

  // Line reuse and frees
  assert property (@(posedge clk) disable iff (!rst_n) lines_distinct)
  else $error("arn_port: one read line reserved twice in a cycle");

  assert property (@(posedge clk) disable iff (!rst_n) line_free_legal)
  else $error("arn_port: read line freed that no request owns");

  // Order per source and stream
  logic [1:0][SlotW-1:0] alloc_slot;
  logic [1:0][SlotW-1:0] retire_slot;
  logic [1:0] retire_valid;
  logic [1:0] predecessor_live;
  longint unsigned serial;
  longint unsigned slot_serial[NumTags+NumFaultSlots];
  logic slot_live[NumTags+NumFaultSlots];
  logic slot_has_predecessor[NumTags+NumFaultSlots];
  logic [SlotW-1:0] predecessor_slot[NumTags+NumFaultSlots];
  longint unsigned predecessor_serial[NumTags+NumFaultSlots];
  logic [SlotW-1:0] key_slot[logic [SRC_W+STREAM_W-1:0]];
  longint unsigned key_serial[logic [SRC_W+STREAM_W-1:0]];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      alloc_slot[lane] = alloc_fault[lane] ? SlotW'(NumTags) + SlotW'(alloc_index[lane])
          : SlotW'(alloc_index[lane]);
      retire_valid[lane] = retire_tag_valid[lane] || retire_fault_valid[lane];
      retire_slot[lane] = retire_fault_valid[lane] ? SlotW'(NumTags) + SlotW'(retire_fault[lane])
          : SlotW'(retire_tag[lane]);
    end
  end

  // Find a live older slot
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [SlotW-1:0] slot;
      logic [SlotW-1:0] older;
      slot = retire_slot[lane];
      older = predecessor_slot[slot];
      predecessor_live[lane] = retire_valid[lane] && slot_has_predecessor[slot]
          && slot_live[older] && (slot_serial[older] == predecessor_serial[slot])
          && !(lane == 1 && retire_valid[0] && retire_slot[0] == older);
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      serial <= 0;
      for (int slot = 0; slot < NumTags + NumFaultSlots; slot++) begin
        slot_live[slot] <= 1'b0;
      end
      key_slot.delete();
      key_serial.delete();
    end else begin
      longint unsigned next_serial;
      next_serial = serial;
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_valid[lane]) begin
          slot_live[retire_slot[lane]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_valid[lane]) begin
          logic [SRC_W+STREAM_W-1:0] key;
          logic [SlotW-1:0] slot;
          key  = {alloc_source[lane], alloc_stream[lane]};
          slot = alloc_slot[lane];
          slot_live[slot] <= 1'b1;
          slot_serial[slot] <= next_serial;
          slot_has_predecessor[slot] <= alloc_ordered[lane] && key_slot.exists(key);
          if (alloc_ordered[lane] && key_slot.exists(key)) begin
            predecessor_slot[slot]   <= key_slot[key];
            predecessor_serial[slot] <= key_serial[key];
          end
          // Update the key map with blocking writes so that lane 1 sees the slot of lane 0.
          /* verilator lint_off BLKSEQ */
          if (alloc_ordered[lane]) begin
            key_slot[key]   = slot;
            key_serial[key] = next_serial;
          end
          /* verilator lint_on BLKSEQ */
          next_serial++;
        end
      end
      serial <= next_serial;
    end
  end

  // Check response order
  for (genvar lane = 0; lane < 2; lane++) begin : g_order
    assert property (@(posedge clk) disable iff (!rst_n) !predecessor_live[lane])
    else $error("arn_port: response left before an older one of its source and stream");
  end

  // Expected violation records
  logic [1:0] decided_malformed;
  logic [1:0] record_due;
  logic [1:0] expect_window_hit;
  logic [1:0][WINDOW_IDX_W-1:0] expect_window;
  logic [1:0][PAGE_W-1:0] expect_page;
  logic [1:0][ADDR_W-1:0] expect_addr;
  logic [1:0] held_due;
  logic [1:0] held_window_hit;
  logic [1:0][WINDOW_IDX_W-1:0] held_window;
  logic [1:0][PAGE_W-1:0] held_page;
  logic [1:0][ADDR_W-1:0] held_addr;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      decided_malformed[lane] = decision[lane].reason inside {RSN_OPCODE, RSN_LENGTH, RSN_ALIGN,
                                                              RSN_DCOUNT};
      record_due[lane] = decision_valid[lane] && !decision[lane].permit
          && decision[lane].reason != RSN_RATE;
      expect_addr[lane] = {
        decision[lane].xlat.received_page, decision[lane].req.addr[PAGE_OFFSET_W-1:0]
      };
      expect_window_hit[lane] = 1'b0;
      expect_window[lane] = '0;
      expect_page[lane] = '0;
      if (!decided_malformed[lane] && !decision[lane].xlat.enabled) begin
        expect_page[lane] = decision[lane].xlat.received_page;
      end else if (!decided_malformed[lane] && decision[lane].xlat.window_hit) begin
        expect_window_hit[lane] = 1'b1;
        expect_window[lane] = decision[lane].xlat.window;
        expect_page[lane] = decision[lane].req.start_page;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_due <= '0;
    end else begin
      held_due <= record_due;
    end
  end

  always_ff @(posedge clk) begin
    held_window_hit <= expect_window_hit;
    held_window <= expect_window;
    held_page <= expect_page;
    held_addr <= expect_addr;
  end

  // Check the records
  for (genvar lane = 0; lane < 2; lane++) begin : g_record
    assert property (@(posedge clk) disable iff (!rst_n) viol_valid[lane] == held_due[lane])
    else $error("arn_port: lane %0d record valid differs from the denials", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        held_due[lane] |-> viol_record[lane].addr == held_addr[lane])
    else $error("arn_port: lane %0d record address is not the received address", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        held_due[lane] |-> viol_record[lane].window_hit == held_window_hit[lane]
        && viol_record[lane].window == held_window[lane]
        && viol_record[lane].xlat_page == held_page[lane])
    else
      $error(
          "arn_port: lane %0d record window %b/%0d page %h, expected %b/%0d page %h",
          lane,
          viol_record[lane].window_hit,
          viol_record[lane].window,
          viol_record[lane].xlat_page,
          held_window_hit[lane],
          held_window[lane],
          held_page[lane]
      );
  end

  // Decisions counted by reason class
  logic [1:0] expect_permitted;
  logic [1:0] expect_denied;
  logic [1:0] expect_malformed;
  logic [1:0] expect_refused;
  logic [1:0] held_permitted;
  logic [1:0] held_denied;
  logic [1:0] held_malformed;
  logic [1:0] held_refused;

  always_comb begin
    expect_permitted = '0;
    expect_denied = '0;
    expect_malformed = '0;
    expect_refused = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (decision_valid[lane]) begin
        if (decision[lane].reason == RSN_NONE) begin
          expect_permitted = expect_permitted + 1'b1;
        end else if (decided_malformed[lane]) begin
          expect_malformed = expect_malformed + 1'b1;
        end else if (decision[lane].reason inside {RSN_SOURCE, RSN_PARTITION, RSN_TRANSLATE,
                                                   RSN_NO_MATCH, RSN_STRADDLE, RSN_PERMISSION}) begin
          expect_denied = expect_denied + 1'b1;
        end else if (decision[lane].reason == RSN_RATE) begin
          expect_refused = expect_refused + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_permitted <= '0;
      held_denied <= '0;
      held_malformed <= '0;
      held_refused <= '0;
    end else begin
      held_permitted <= expect_permitted;
      held_denied <= expect_denied;
      held_malformed <= expect_malformed;
      held_refused <= expect_refused;
    end
  end

  // Check the decision counts
  assert property (@(posedge clk) disable iff (!rst_n)
      stat_event.permitted == held_permitted && stat_event.denied == held_denied
      && stat_event.malformed == held_malformed && stat_event.refused == held_refused)
  else
    $error(
        "arn_port: decision statistics %0d/%0d/%0d/%0d, expected %0d/%0d/%0d/%0d by reason",
        stat_event.permitted,
        stat_event.denied,
        stat_event.malformed,
        stat_event.refused,
        held_permitted,
        held_denied,
        held_malformed,
        held_refused
    );

  // Refusals answered from a fault slot
  for (genvar lane = 0; lane < 2; lane++) begin : g_refusal
    assert property (@(posedge clk) disable iff (!rst_n)
        decision_valid[lane] && decision[lane].reason == RSN_RATE |-> !decision[lane].permit
        && decision[lane].region_hit && decision[lane].req.malformed == RSN_NONE)
    else $error("arn_port: lane %0d refusal without a permitting region", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[lane] && alloc_reason[lane] == RSN_RATE |-> alloc_fault[lane]
        && alloc_status[lane] == ST_FAULT && alloc_dcount[lane] == '0)
    else $error("arn_port: lane %0d refusal not answered by FAULT without data", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[lane] && alloc_regulator[lane].valid |-> !alloc_fault[lane])
    else $error("arn_port: lane %0d fault slot charged to a regulator", lane);
  end

  // Return each tag's regulator at its retirement
  regulator_t tag_regulator[NumTags];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (tag_taken[lane]) begin
        tag_regulator[TagW'(alloc_index[lane])] <= alloc_regulator[lane];
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_regulator_retire
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_tag_valid[lane] |-> uncount_regulator[lane] == tag_regulator[retire_tag[lane]])
    else
      $error(
          "arn_port: lane %0d tag %0d retired with regulator %0d/%0d, expected %0d/%0d",
          lane,
          retire_tag[lane],
          uncount_regulator[lane].valid,
          uncount_regulator[lane].index,
          tag_regulator[retire_tag[lane]].valid,
          tag_regulator[retire_tag[lane]].index
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        !retire_tag_valid[lane] |-> !uncount_regulator[lane].valid)
    else $error("arn_port: lane %0d regulator retired without a tag", lane);
  end

  // Permitted issues match a tag of the same cycle, so a refusal, which has a fault slot, never
  // reaches the bridge as permitted.
  for (genvar lane = 0; lane < 2; lane++) begin : g_issue
    logic tag_match;

    always_comb begin
      tag_match = 1'b0;
      for (int alloc_lane = 0; alloc_lane < 2; alloc_lane++) begin
        tag_match |= alloc_valid[alloc_lane] && !alloc_fault[alloc_lane]
            && alloc_reason[alloc_lane] == RSN_NONE
            && TagW'(alloc_index[alloc_lane]) == issue_tag[lane];
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_permit[lane] |-> tag_match)
    else $error("arn_port: lane %0d permitted issue without its tag allocation", lane);
  end

  // Check that the bridge takes every record. Its address queues hold the burst of every tag, and
  // its disposition queue holds more records than the link can frame ahead of a full write data
  // buffer, so no decision waits for an AXI channel.
  assert property (@(posedge clk) disable iff (!rst_n) issue_ready)
  else $error("arn_port: bridge refused a record");

endmodule

bind arn_port arn_port_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots),
    .NumReadLines(NumReadLines)
) port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .decision_valid(decision.valid),
    .decision(decision.dec),
    .viol_valid(viol.valid),
    .viol_record(viol.record),
    .stat_event(stat_event),
    .alloc_valid(alloc.valid),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .alloc_ordered(alloc.ordered),
    .alloc_source(alloc.source_id),
    .alloc_stream(alloc.stream),
    .alloc_opcode(alloc.opcode),
    .alloc_status(alloc.status),
    .alloc_reason(alloc.reason),
    .alloc_dcount(alloc.dcount),
    .alloc_regulator(alloc.regulator),
    .alloc_line(alloc.line),
    .retire_line_valid(retire.line_valid),
    .retire_line(retire.line),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag),
    .retire_fault_valid(retire.fault_valid),
    .retire_fault(retire.fault),
    .uncount_regulator(epoch.uncount_regulator),
    .issue_valid(issue.valid),
    .issue_permit(issue.permit),
    .issue_tag(issue.tag),
    .issue_ready(issue.ready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid)
);
