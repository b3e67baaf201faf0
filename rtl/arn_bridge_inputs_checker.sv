// AXI5 bridge input rules

module arn_bridge_inputs_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input logic [1:0][TagW-1:0] issue_tag,
    input req_t [1:0] issue_req,
    input logic issue_ready,
    input logic arvalid,
    input logic arready,
    input logic [TagW-1:0] arid,
    input logic awvalid,
    input logic awready,
    input logic [TagW-1:0] awid,
    input logic wvalid,
    input logic wready
);

  logic [1:0] permitted;
  logic [1:0] well_formed;
  logic [1:0] geometry_ok;
  logic [1:0][1:0] bursts_of;
  logic [1:0][1:0] beats_of;

  logic [NumTags-1:0][1:0] bursts_owed;
  logic [NumTags-1:0][1:0] beats_owed;
  logic [NumTags-1:0] busy;
  logic [TagW-1:0] write_order[NumTags];
  logic [TagW-1:0] write_head;
  logic [TagW-1:0] write_tail;
  logic [TagW-1:0] w_tag;

  // Check permitted record rules
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      // Waive the fields that the rules do not read.
      /* verilator lint_off UNUSEDSIGNAL */
      req_t req;
      /* verilator lint_on UNUSEDSIGNAL */
      logic [LEN_W-1:0] length;
      logic [LEN_W-1:0] half_mask;
      logic [ADDR_W-1:0] first_byte;
      logic [ADDR_W-1:0] last_byte;
      logic [1:0] lines;
      logic length_ok;
      logic align_ok;
      logic dcount_ok;

      req = issue_req[lane];
      half_mask = (req.length >> 1) - 1'b1;
      length = (req.length == '0) ? LEN_W'(1) : req.length;
      first_byte = req.addr;
      if (req.opcode == OP_ATOMIC_COMPARE) begin
        first_byte = req.addr & ~ADDR_W'(length - 1'b1);
      end
      last_byte = first_byte + ADDR_W'(length) - 1'b1;
      lines = 2'(last_byte[ADDR_W-1:LINE_OFFSET_W] - first_byte[ADDR_W-1:LINE_OFFSET_W] + 1'b1);

      case (req.opcode)
        OP_READ, OP_WRITE: begin
          length_ok = req.length != '0 && req.length <= LEN_W'(MAX_LEN);
          align_ok  = 1'b1;
        end
        OP_ATOMIC_COMPARE: begin
          length_ok = req.length inside {9'd2, 9'd4, 9'd8, 9'd16, 9'd32};
          align_ok  = (req.addr & ADDR_W'(half_mask)) == '0;
        end
        default: begin
          length_ok = req.length inside {9'd1, 9'd2, 9'd4, 9'd8};
          align_ok  = (req.addr & ADDR_W'(req.length - 1'b1)) == '0;
        end
      endcase
      case (req.opcode)
        OP_READ:  dcount_ok = req.dcount == '0;
        OP_WRITE: dcount_ok = req.dcount == lines;
        default:  dcount_ok = req.dcount == 2'd1;
      endcase

      well_formed[lane] = req.opcode inside {OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                                             OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}
          && length_ok && align_ok && dcount_ok;
      geometry_ok[lane] = last_byte >= first_byte
          && req.start_page == first_byte[ADDR_W-1:PAGE_OFFSET_W]
          && req.straddle == (first_byte[ADDR_W-1:PAGE_OFFSET_W]
                              != last_byte[ADDR_W-1:PAGE_OFFSET_W])
          && req.lines == lines;

      // Count owed bursts and beats
      if (req.opcode == OP_READ || req.opcode == OP_WRITE) begin
        bursts_of[lane] = req.straddle ? 2'd2 : 2'd1;
        beats_of[lane]  = (req.opcode == OP_WRITE) ? req.lines : 2'd0;
      end else begin
        bursts_of[lane] = 2'd1;
        beats_of[lane]  = 2'd1;
      end
    end
  end

  assign permitted = issue_valid & issue_permit;

  // Track traffic owed per tag
  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      busy[t] = bursts_owed[t] != '0 || beats_owed[t] != '0;
    end
  end

  // Next W beat tag
  assign w_tag = write_order[write_head];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts_owed <= '0;
      beats_owed  <= '0;
      write_head  <= '0;
      write_tail  <= '0;
    end else begin
      logic [TagW-1:0] tail;

      if (arvalid && arready) begin
        bursts_owed[arid] <= bursts_owed[arid] - 1'b1;
      end
      if (awvalid && awready) begin
        bursts_owed[awid] <= bursts_owed[awid] - 1'b1;
      end
      if (wvalid && wready) begin
        beats_owed[w_tag] <= beats_owed[w_tag] - 1'b1;
        if (beats_owed[w_tag] == 2'd1) begin
          write_head <= write_head + 1'b1;
        end
      end

      tail = write_tail;
      for (int lane = 0; lane < 2; lane++) begin
        if (permitted[lane]) begin
          bursts_owed[issue_tag[lane]] <= bursts_of[lane];
          beats_owed[issue_tag[lane]]  <= beats_of[lane];
          if (issue_req[lane].opcode != OP_READ) begin
            write_order[tail] <= issue_tag[lane];
            tail = tail + 1'b1;
          end
        end
      end
      write_tail <= tail;
    end
  end

  // Lane order of the tracker records is checked in arn_axi_bridge_checker.
  assert property (@(posedge clk) issue_valid != '0 |-> issue_ready)
  else $error("arn_bridge_inputs: record issued without room");

  assert property (@(posedge clk) disable iff (!rst_n)
      permitted == 2'b11 |-> issue_tag[0] != issue_tag[1])
  else $error("arn_bridge_inputs: one tag issued on both lanes");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) permitted[lane] |-> well_formed[lane])
    else $error("arn_bridge_inputs: lane %0d permitted record is malformed", lane);

    assert property (@(posedge clk) disable iff (!rst_n) permitted[lane] |-> geometry_ok[lane])
    else $error("arn_bridge_inputs: lane %0d geometry differs from the request window", lane);

    assert property (@(posedge clk) disable iff (!rst_n) permitted[lane] |-> !busy[issue_tag[lane]])
    else
      $error(
          "arn_bridge_inputs: lane %0d tag %0d issued while it still owes AXI traffic",
          lane,
          issue_tag[lane]
      );
  end

endmodule

bind arn_port arn_bridge_inputs_checker #(
    .NumTags(NumTags)
) bridge_inputs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue.valid),
    .issue_permit(issue.permit),
    .issue_tag(issue.tag),
    .issue_req(issue.req),
    .issue_ready(issue.ready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .wvalid(axi.wvalid),
    .wready(axi.wready)
);
