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

  // Tag and flit whose details the proof follows, each chosen once by the solver because the
  // registers have no initial value
  logic [TagW-1:0] tracked_tag;
  logic [FlitSeqW-1:0] tracked_flit;
  burst_expect_t tracked_burst;
  logic tracked_flit_dropped;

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

  always_ff @(posedge clk) begin
    tracked_tag  <= tracked_tag;
    tracked_flit <= tracked_flit;
  end

  // Number every data flit in its payload and cut the rest of the data path
  assign data_flit.valid = free.data_valid;
  always_comb begin
    data_flit.flit = '0;
    data_flit.flit[FlitSeqW-1:0] = received;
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

  // Note whether a denied record claims the tracked flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked_flit_dropped <= 1'b0;
    end
    for (int lane = 0; lane < 2; lane++) begin
      for (int k = 0; k < MAX_LINES; k++) begin
        if (issue.valid[lane] && k < int'(issue.req[lane].dcount)
            && flit_base[lane] + FlitSeqW'(k) == tracked_flit) begin
          tracked_flit_dropped <= !issue.permit[lane];
        end
      end
    end
  end

`ifdef BRIDGE_PERMIT
  // Only a request issued as permitted reaches AR, AW or W
  always_comb begin
    if (rst_n) begin
      assert (!axi.arvalid || (owed[axi.arid].read && owed[axi.arid].bursts_left != '0));
      assert (!axi.awvalid || (!owed[axi.awid].read && owed[axi.awid].bursts_left != '0));
      assert (!axi.wvalid || w_found);
    end
  end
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
          && owed[axi.awid].order == writes_aw_done && axi.awburst == AXI_BURST_INCR
          && axi.awprot == AXI_PROT_DEFAULT));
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
      assert (!axi.wvalid || axi.wdata[FlitSeqW-1:0] != tracked_flit || !tracked_flit_dropped);
    end
  end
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

  always_comb begin
    if (rst_n) begin
      cover (finished >= 4'd4 && finished_lane1 >= 4'd2 && finished_split != '0
          && dropped_handled != '0);
    end
  end
`endif

endmodule
