// AXI traffic of the bridge

module arn_formal_bridge
  import arn_pkg::*;
  import arn_formal_pkg::*;
  import arn_formal_bridge_pkg::*;
(
    input logic clk,
    input bridge_free_t free
);

  localparam int unsigned TagW = BridgeTagW;

  arn_flit_if data_flit ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();

  logic rst_n = 1'b0;

  // Tag whose details the proof follows, chosen once by the solver because the register has no
  // initial value
  logic [TagW-1:0] tracked_tag;
  burst_expect_t tracked_burst;

  logic marking;
  logic marked;
  logic [1:0] mark_age;
  logic mark_claimed;
  logic mark_dropped;
  logic [FlitSeqW-1:0] mark_index;
  logic [FlitSeqW-1:0] declared_ahead;
  logic [FlitHistory-1:0] flit_forward;

  owed_t [BridgeTags-1:0] owed;
  logic [BridgeTags-1:0] busy;
  logic [FlitSeqW-1:0] received;
  logic [FlitSeqW-1:0] declared;
  logic [OrderW-1:0] reads_issued;
  logic [OrderW-1:0] reads_done;
  logic [OrderW-1:0] writes_issued;
  logic [OrderW-1:0] writes_aw_done;
  logic [OrderW-1:0] writes_w_done;

  logic [1:0] permitted;
  logic [1:0][FlitSeqW-1:0] flit_base;
  logic [1:0][OrderW-1:0] record_order;
  logic ar_fire;
  logic aw_fire;
  logic w_fire;
  logic ar_second;
  logic aw_second;
  logic w_found;
  logic [TagW-1:0] w_target;

  logic [3:0] finished;
  logic [3:0] finished_lane1;
  logic [3:0] finished_split;
  logic [3:0] dropped_handled;
  logic [BridgeTags-1:0] issued_lane1;

  // Hold reset in the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  always_ff @(posedge clk) tracked_tag <= tracked_tag;

  // Mark one data flit that the solver picks and cut the rest of the data path
  assign data_flit.valid = free.data_valid;
  assign marking = data_flit.valid && data_flit.ready && !marked && free.data_mark;

  always_comb begin
    data_flit.flit = '0;
    data_flit.flit[0] = !marked && free.data_mark;
  end

  assign issue.valid = free.issue_valid;
  assign issue.permit = free.issue_permit;
  assign issue.tag = free.issue_tag;
  assign issue.req = free.issue_req;

  assign axi.arready = free.arready;
  assign axi.awready = free.awready;
  assign axi.wready = free.wready;
  assign axi.rvalid = 1'b0;
  assign axi.rid = '0;
  assign axi.rdata = '0;
  assign axi.rresp = '0;
  assign axi.rlast = 1'b0;
  assign axi.bvalid = 1'b0;
  assign axi.bid = '0;
  assign axi.bresp = '0;

  arn_axi_bridge #(
      .NumTags(BridgeTags),
      .WdbDepth(BridgeDepth),
      .ArDepth(BridgeDepth),
      .AwDepth(BridgeDepth),
      .DispositionDepth(BridgeDepth)
  ) bridge (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(data_flit),
      .issue(issue),
      .axi(axi),
      .fabric_rsp(fabric_rsp)
  );

  // Find the tags that still owe AXI traffic
  always_comb begin
    for (int t = 0; t < BridgeTags; t++) begin
      busy[t] = owed[t].bursts_left != '0 || owed[t].beats_left != '0;
    end
  end

  // Hold the issued records to the tracker's rules
  assign permitted = issue.valid & issue.permit;

  always_comb begin
    assume (!issue.valid[1] || issue.valid[0]);
    assume (issue.valid == '0 || issue.ready);
    assume (permitted != 2'b11 || issue.tag[0] != issue.tag[1]);
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_rule
    always_comb begin
      assume (!permitted[lane] || permitted_legal(issue.req[lane]));
      assume (!permitted[lane] || !busy[issue.tag[lane]]);
    end
  end

  // Place each record's flits and its turn on its channel
  always_comb begin
    flit_base[0] = declared;
    flit_base[1] = declared + (issue.valid[0] ? FlitSeqW'(issue.req[0].dcount) : '0);
    record_order[0] = (issue.req[0].opcode == OP_READ) ? reads_issued : writes_issued;
    record_order[1] = (issue.req[1].opcode == OP_READ) ? reads_issued : writes_issued;
    if (permitted[0] && (issue.req[0].opcode == OP_READ) == (issue.req[1].opcode == OP_READ)) begin
      record_order[1] = record_order[1] + 1'b1;
    end
  end

  // Find the write whose W beats are due
  always_comb begin
    w_found  = 1'b0;
    w_target = '0;
    for (int t = 0; t < BridgeTags; t++) begin
      if (!owed[t].read && owed[t].beats_left != '0 && owed[t].order == writes_w_done) begin
        w_found  = 1'b1;
        w_target = TagW'(t);
      end
    end
  end

  assign ar_fire = axi.arvalid && axi.arready;
  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;
  assign ar_second = owed[axi.arid].split && owed[axi.arid].bursts_left == 2'd1;
  assign aw_second = owed[axi.awid].split && owed[axi.awid].bursts_left == 2'd1;

  // Track the traffic each tag still owes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int t = 0; t < BridgeTags; t++) begin
        owed[t].bursts_left <= '0;
        owed[t].beats_left  <= '0;
      end
      declared <= '0;
      reads_issued <= '0;
      reads_done <= '0;
      writes_issued <= '0;
      writes_aw_done <= '0;
      writes_w_done <= '0;
    end else begin
      if (ar_fire) begin
        owed[axi.arid].bursts_left <= owed[axi.arid].bursts_left - 1'b1;
        if (owed[axi.arid].bursts_left == 2'd1) reads_done <= reads_done + 1'b1;
      end
      if (aw_fire) begin
        owed[axi.awid].bursts_left <= owed[axi.awid].bursts_left - 1'b1;
        if (owed[axi.awid].bursts_left == 2'd1) writes_aw_done <= writes_aw_done + 1'b1;
      end
      if (w_fire && w_found) begin
        owed[w_target].beats_left <= owed[w_target].beats_left - 1'b1;
        if (owed[w_target].beats_left == 2'd1) writes_w_done <= writes_w_done + 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (permitted[lane]) begin
          owed[issue.tag[lane]] <= owed_of(issue.req[lane]);
          owed[issue.tag[lane]].order <= record_order[lane];
          if (issue.req[lane].opcode == OP_READ) begin
            reads_issued <= record_order[lane] + 1'b1;
          end else begin
            writes_issued <= record_order[lane] + 1'b1;
          end
        end
      end
      declared <= flit_base[1] + (issue.valid[1] ? FlitSeqW'(issue.req[1].dcount) : '0);
    end
  end

  // Count the data flits taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      received <= '0;
    end else if (data_flit.valid && data_flit.ready) begin
      received <= received + 1'b1;
    end
  end

  // Keep the bursts of the tracked tag's request
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (permitted[lane] && issue.tag[lane] == tracked_tag) begin
        tracked_burst <= burst_fields(issue.req[lane]);
      end
    end
  end

  // Keep the permit of each declared flit until it arrives
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < MAX_LINES; k++) begin
        if (issue.valid[lane] && k < int'(issue.req[lane].dcount)) begin
          flit_forward[FlitHistoryW'(flit_base[lane]+FlitSeqW'(k))] <= issue.permit[lane];
        end
      end
    end
  end

  // Find the marked flit's number while no record has claimed it
  assign mark_index = marked ? received - FlitSeqW'(mark_age) : received;
  assign declared_ahead = declared - received;

  // Note the record that claims the marked flit, and count the flits taken since. The count
  // stops at 3, past the buffer depth, so that a flit long gone never looks buffered again.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      marked <= 1'b0;
      mark_age <= '0;
      mark_claimed <= 1'b0;
      mark_dropped <= 1'b0;
    end else begin
      if (marking) begin
        marked   <= 1'b1;
        mark_age <= 2'd1;
      end else if (marked && data_flit.valid && data_flit.ready && mark_age != 2'd3) begin
        mark_age <= mark_age + 1'b1;
      end

      // Take the permit from the history when the record came first
      if (marking && declared_ahead != '0 && !declared_ahead[FlitSeqW-1]) begin
        mark_claimed <= 1'b1;
        mark_dropped <= !flit_forward[FlitHistoryW'(received)];
      end
      for (int lane = 0; lane < 2; lane++) begin
        if ((marking || (marked && !mark_claimed)) && issue.valid[lane]
            && mark_index - flit_base[lane] < FlitSeqW'(issue.req[lane].dcount)) begin
          mark_claimed <= 1'b1;
          mark_dropped <= !issue.permit[lane];
        end
      end
    end
  end

`ifdef BRIDGE_INVARIANTS
  logic [1:0][TagW-1:0] ar_id;
  bridge_burst_t [1:0] ar_entry;
  logic [1:0][TagW-1:0] aw_id;
  bridge_write_t [1:0] aw_entry;
  bridge_disposition_t [1:0] disposition_bank;
  bridge_disposition_t [1:0] disposition;
  logic [1:0] ar_held;
  logic [1:0] aw_held;
  logic [1:0] disposition_bank_held;
  logic [1:0] disposition_held;
  logic ar_read_bank;
  logic aw_read_bank;

  // Read the queued records, each burst below its tag, and the dispositions from the head
  assign {ar_id[0], ar_entry[0]} = bridge.gen_ar_flat.ar_queue.gen_bank[0].fifo.entry[0];
  assign {ar_id[1], ar_entry[1]} = bridge.gen_ar_flat.ar_queue.gen_bank[1].fifo.entry[0];
  assign {aw_id[0], aw_entry[0]} = bridge.gen_aw_flat.aw_queue.gen_bank[0].fifo.entry[0];
  assign {aw_id[1], aw_entry[1]} = bridge.gen_aw_flat.aw_queue.gen_bank[1].fifo.entry[0];
  assign disposition_bank[0] = bridge.write_data.disposition_queue.gen_bank[0].fifo.entry[0];
  assign disposition_bank[1] = bridge.write_data.disposition_queue.gen_bank[1].fifo.entry[0];
  assign ar_held = {
    bridge.gen_ar_flat.ar_queue.gen_bank[1].fifo.count,
    bridge.gen_ar_flat.ar_queue.gen_bank[0].fifo.count
  };
  assign aw_held = {
    bridge.gen_aw_flat.aw_queue.gen_bank[1].fifo.count,
    bridge.gen_aw_flat.aw_queue.gen_bank[0].fifo.count
  };
  assign disposition_bank_held = {
    bridge.write_data.disposition_queue.gen_bank[1].fifo.count,
    bridge.write_data.disposition_queue.gen_bank[0].fifo.count
  };
  assign ar_read_bank = bridge.gen_ar_flat.ar_queue.read_bank;
  assign aw_read_bank = bridge.gen_aw_flat.aw_queue.read_bank;

  always_comb begin
    logic head_bank;
    head_bank = bridge.write_data.disposition_queue.read_bank;
    disposition[0] = disposition_bank[head_bank];
    disposition[1] = disposition_bank[!head_bank];
    disposition_held[0] = disposition_bank_held[head_bank];
    disposition_held[1] = disposition_bank_held[!head_bank];
  end

  // Keep the beat count inside the head record
  always_comb begin
    if (rst_n) begin
      assert (!disposition_held[0] || disposition[0].dcount != '0);
      assert (!disposition_held[1] || disposition[1].dcount != '0);
      assert (disposition_held[0] ? bridge.write_data.beat < disposition[0].dcount
          : bridge.write_data.beat == '0);
    end
  end
`endif

`ifdef BRIDGE_PERMIT
  // Only a request issued as permitted reaches AR, AW or W
  always_comb begin
    if (rst_n) begin
      assert (!axi.arvalid || (owed[axi.arid].read && owed[axi.arid].bursts_left != '0));
      assert (!axi.awvalid || (!owed[axi.awid].read && owed[axi.awid].bursts_left != '0));
      assert (!axi.wvalid || w_found);
    end
  end

`ifdef BRIDGE_INVARIANTS
  // Keep a split head under its first burst and every queued tag apart
  always_comb begin
    if (rst_n) begin
      assert (!bridge.ar_second || (bridge.ar_valid_q && ar_held[ar_read_bank]
          && ar_entry[ar_read_bank].split && ar_id[ar_read_bank] == axi.arid));
      assert (!bridge.aw_second || (bridge.aw_valid_q && aw_held[aw_read_bank]
          && aw_entry[aw_read_bank].burst.split && aw_id[aw_read_bank] == axi.awid));
      assert (ar_held != 2'b11 || ar_id[0] != ar_id[1]);
      assert (aw_held != 2'b11 || aw_id[0] != aw_id[1]);
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_queued_id
    always_comb begin
      if (rst_n) begin
        assert (!ar_held[bank] || !bridge.ar_valid_q || ar_id[bank] != axi.arid
            || (bank == int'(ar_read_bank) && bridge.ar_second));
        assert (!aw_held[bank] || !bridge.aw_valid_q || aw_id[bank] != axi.awid
            || (bank == int'(aw_read_bank) && bridge.aw_second));
      end
    end
  end

  // Match every queued burst to the tag that owes it
  always_comb begin
    if (rst_n) begin
      assert (!axi.arvalid || (owed[axi.arid].read
          && owed[axi.arid].bursts_left == 2'd1 + 2'(bridge.ar_second)));
      assert (!axi.awvalid || (!owed[axi.awid].read
          && owed[axi.awid].bursts_left == 2'd1 + 2'(bridge.aw_second)));
    end
  end

  for (genvar bank = 0; bank < 2; bank++) begin : g_queued_owed
    always_comb begin
      if (rst_n) begin
        assert (!ar_held[bank] || (bank == int'(ar_read_bank) && bridge.ar_second)
            || (owed[ar_id[bank]].read
            && owed[ar_id[bank]].bursts_left == (ar_entry[bank].split ? 2'd2 : 2'd1)));
        assert (!aw_held[bank] || (bank == int'(aw_read_bank) && bridge.aw_second)
            || (!owed[aw_id[bank]].read
            && owed[aw_id[bank]].bursts_left
            == (aw_entry[bank].burst.split ? 2'd2 : 2'd1)));
      end
    end
  end

  // Find the writes that still owe W beats, and the queued dispositions they belong to
  logic [BridgeTags-1:0] owes_beats;
  logic w_in_head;
  logic w_alone;
  logic [1:0] forward_held;
  logic [1:0][OrderW-1:0] order_due;
  logic [1:0][1:0] beats_due;
  logic [OrderW-1:0] writes_pending;
  logic [1:0] due_found;
  logic alone_found;

  always_comb begin
    w_in_head = bridge.write_data.w_valid_q && disposition_held[0] && disposition[0].forward
        && bridge.write_data.beat != '0;
    w_alone = bridge.write_data.w_valid_q && !w_in_head;
    forward_held = disposition_held & {disposition[1].forward, disposition[0].forward};
    order_due[0] = writes_w_done + OrderW'(w_alone);
    order_due[1] = order_due[0] + OrderW'(forward_held[0]);
    beats_due[0] = disposition[0].dcount - bridge.write_data.beat + 2'(w_in_head);
    beats_due[1] = disposition[1].dcount;
    writes_pending = OrderW'(w_alone) + OrderW'(forward_held[0]) + OrderW'(forward_held[1]);

    due_found = '0;
    alone_found = 1'b0;
    for (int t = 0; t < BridgeTags; t++) begin
      owes_beats[t] = !owed[t].read && owed[t].beats_left != '0;
      for (int p = 0; p < 2; p++) begin
        if (owes_beats[t] && owed[t].order == order_due[p]
            && owed[t].beats_left == beats_due[p]) begin
          due_found[p] = 1'b1;
        end
      end
      if (owes_beats[t] && owed[t].order == writes_w_done && owed[t].beats_left == 2'd1) begin
        alone_found = 1'b1;
      end
    end
  end

  // Give each forwarded record its write in decision order
  always_comb begin
    if (rst_n) begin
      assert (writes_issued - writes_w_done == writes_pending);
      assert (!w_alone || alone_found);
      assert (!forward_held[0] || due_found[0]);
      assert (!forward_held[1] || due_found[1]);
    end
  end

  for (genvar t = 0; t < BridgeTags; t++) begin : g_write_order
    always_comb begin
      if (rst_n) begin
        assert (!owes_beats[t] || owed[t].order - writes_w_done < writes_pending);
      end
    end

    for (genvar u = t + 1; u < BridgeTags; u++) begin : g_other
      always_comb begin
        if (rst_n) begin
          assert (!owes_beats[t] || !owes_beats[u] || owed[t].order != owed[u].order);
        end
      end
    end
  end
`endif
`endif

`ifdef BRIDGE_BURSTS
  // Give each request its bursts in decision order, split at the page boundary under one ID
  always_comb begin
    if (rst_n) begin
      assert (!axi.arvalid || (owed[axi.arid].read && owed[axi.arid].bursts_left != '0
          && owed[axi.arid].order == reads_done && axi.arsize == AXI_SIZE_LINE
          && axi.arburst == AXI_BURST_INCR && axi.arprot == AXI_PROT_DEFAULT));
      assert (!axi.arvalid || axi.arid != tracked_tag
          || (axi.araddr == (ar_second ? tracked_burst.next_page_addr : tracked_burst.addr)
          && axi.arlen == (ar_second ? tracked_burst.second_len : tracked_burst.first_len)
          && axi.arcache == tracked_burst.cache && axi.arqos == tracked_burst.qos));
      assert (!axi.awvalid || (!owed[axi.awid].read && owed[axi.awid].bursts_left != '0
          && owed[axi.awid].order == writes_aw_done && axi.awprot == AXI_PROT_DEFAULT
          && axi.awburst == ((axi.awatop == ATOP_COMPARE
          && axi.awaddr[LINE_OFFSET_W-1:0] % (LINE_OFFSET_W'(1) << axi.awsize) != '0)
          ? AXI_BURST_WRAP : AXI_BURST_INCR)));
      assert (!axi.awvalid || axi.awid != tracked_tag
          || (axi.awaddr == (aw_second ? tracked_burst.next_page_addr : tracked_burst.addr)
          && axi.awlen == (aw_second ? tracked_burst.second_len : tracked_burst.first_len)
          && axi.awsize == tracked_burst.size && axi.awatop == tracked_burst.atop
          && axi.awcache == tracked_burst.cache && axi.awqos == tracked_burst.qos));
    end
  end
`endif

`ifdef BRIDGE_DROP
  // Never send a dropped data flit on W
  always_comb begin
    if (rst_n) begin
      assert (!axi.wvalid || !axi.wdata[0] || (mark_claimed && !mark_dropped));
    end
  end

`ifdef BRIDGE_INVARIANTS
  // Place the marked flit in the buffer and under the record that covers it
  logic [FlitSeqW-1:0] head_start;
  logic [2:0] first_declared;
  logic [2:0] held_declared;
  logic [2:0] received_ahead;
  logic [2:0] mark_slot;
  logic mark_held;
  logic mark_covered;
  logic mark_forward;

  always_comb begin
    head_start = received - FlitSeqW'(bridge.write_data.wdb_count)
        - FlitSeqW'(bridge.write_data.beat);
    first_declared = disposition_held[0] ? 3'(disposition[0].dcount) : '0;
    held_declared = first_declared + (disposition_held[1] ? 3'(disposition[1].dcount) : '0);
    received_ahead = 3'(bridge.write_data.beat) + 3'(bridge.write_data.wdb_count);
    mark_held = marked && mark_age <= bridge.write_data.wdb_count;
    mark_slot = received_ahead - 3'(mark_age);
    mark_covered = mark_slot < held_declared;
    mark_forward = (mark_slot < first_declared) ? disposition[0].forward : disposition[1].forward;
  end

  always_comb begin
    if (rst_n) begin
      assert (declared == head_start + FlitSeqW'(held_declared));
      assert (bridge.write_data.wdb_count <= 2'(BridgeDepth));
      assert (bridge.write_data.wdb_write_ptr
          == bridge.write_data.wdb_read_ptr + 1'(bridge.write_data.wdb_count));
      assert (marked == (mark_age != '0));
      assert (marked || !mark_claimed);
      assert (!marked || mark_claimed || (mark_held && !mark_covered));
      assert (!mark_held || !mark_claimed || (mark_covered && mark_dropped == !mark_forward));
    end
  end

  for (genvar slot = 0; slot < BridgeDepth; slot++) begin : g_buffered
    logic offset;
    logic [1:0] age;

    assign offset = 1'(slot) - bridge.write_data.wdb_read_ptr;
    assign age = bridge.write_data.wdb_count - 2'(offset);

    always_comb begin
      if (rst_n) begin
        assert (2'(offset) >= bridge.write_data.wdb_count
            || bridge.write_data.wdb.g_model.mem[slot][0] == (marked && mark_age == age));
      end
    end
  end

  // Keep the permit of every flit declared ahead of the buffer
  for (genvar position = 0; position < 2; position++) begin : g_declared
    for (genvar k = 0; k < MAX_LINES; k++) begin : g_flit
      logic [2:0] slot;

      assign slot = (position == 0 ? '0 : first_declared) + 3'(k);

      always_comb begin
        if (rst_n) begin
          assert (!disposition_held[position] || k >= int'(disposition[position].dcount)
              || slot < received_ahead
              || flit_forward[FlitHistoryW'(head_start + FlitSeqW'(slot))]
              == disposition[position].forward);
        end
      end
    end
  end
`endif
`endif

`ifdef BRIDGE_REACH
  // Count finished requests to show what a trace of the proof depth holds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished <= '0;
      finished_lane1 <= '0;
      finished_split <= '0;
      dropped_handled <= '0;
      issued_lane1 <= '0;
    end else begin
      for (int t = 0; t < BridgeTags; t++) begin
        if (busy[t] && !(permitted[0] && issue.tag[0] == TagW'(t))
            && !(permitted[1] && issue.tag[1] == TagW'(t))) begin
          if ((owed[t].bursts_left == 2'd1 && ((ar_fire && axi.arid == TagW'(t))
              || (aw_fire && axi.awid == TagW'(t))) && owed[t].beats_left == '0)
              || (owed[t].bursts_left == '0 && owed[t].beats_left == 2'd1 && w_fire && w_found
              && w_target == TagW'(t))) begin
            finished <= finished + 1'b1;
            if (issued_lane1[t]) finished_lane1 <= finished_lane1 + 1'b1;
            if (owed[t].split) finished_split <= finished_split + 1'b1;
          end
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (permitted[lane]) issued_lane1[issue.tag[lane]] <= lane == 1;
      end
      if (bridge.write_data.handle && !bridge.write_data.disposition_head.forward) begin
        dropped_handled <= dropped_handled + 1'b1;
      end
    end
  end

  // Note a record shaped as a refused write, well formed and without permit, that claims the
  // marked flit, and whether its tag still owes AXI traffic, because a refusal takes no tag
  logic refusal_shaped;
  logic refusal_on_busy_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refusal_shaped <= 1'b0;
      refusal_on_busy_tag <= 1'b0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if ((marking || (marked && !mark_claimed)) && issue.valid[lane]
            && mark_index - flit_base[lane] < FlitSeqW'(issue.req[lane].dcount)) begin
          refusal_shaped <= !issue.permit[lane] && issue.req[lane].opcode == OP_WRITE
              && permitted_legal(
              issue.req[lane]
          );
          refusal_on_busy_tag <= busy[issue.tag[lane]];
        end
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      cover (refusal_shaped && mark_claimed && mark_dropped
          && mark_age > bridge.write_data.wdb_count);
      cover (refusal_shaped && refusal_on_busy_tag && mark_claimed && mark_dropped
          && mark_age > bridge.write_data.wdb_count);
      cover (finished >= 4'd4 && finished_lane1 >= 4'd2 && finished_split != '0
          && dropped_handled != '0);
      cover (axi.wvalid && axi.wdata[0]);
      cover (mark_claimed && mark_dropped && mark_age > bridge.write_data.wdb_count);
    end
  end
`endif

endmodule
