// Formal AXI5 subordinate

module arn_formal_subordinate
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = 8,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,
    input logic free_arready,
    input logic free_awready,
    input logic free_wready,
    input logic free_rvalid,
    input logic [TagW-1:0] free_rid,
    input logic [AXI_RESP_W-1:0] free_rresp,
    input logic free_bvalid,
    input logic [TagW-1:0] free_bid,
    input logic [AXI_RESP_W-1:0] free_bresp,

    arn_axi_if.subordinate axi,

    output logic ar_fire,
    output logic aw_fire,
    output logic r_fire,
    output logic b_fire
);

  localparam int unsigned QueueDepth = 2 * NumTags;
  localparam int unsigned QueueW = $clog2(QueueDepth);
  localparam int unsigned CountW = QueueW + 1;

  // Read bursts owed per ID, oldest first
  logic [NumTags-1:0][1:0] read_bursts;
  logic [NumTags-1:0][1:0][AXI_LEN_W-1:0] read_len;
  logic [NumTags-1:0][AXI_LEN_W-1:0] read_beat;

  // Write bursts per ID whose AW and last W beat are both in
  logic [NumTags-1:0][1:0] write_done;
  logic [QueueDepth-1:0][TagW-1:0] aw_queue;
  logic [QueueW-1:0] aw_head;
  logic [QueueW-1:0] aw_tail;
  logic [CountW-1:0] aw_waiting;
  logic [CountW-1:0] wlast_waiting;
  logic match;
  logic w_fire;
  logic push_read;
  logic [TagW-1:0] push_id;
  logic [AXI_LEN_W-1:0] push_len;

  assign axi.arready = rst_n && free_arready;
  assign axi.awready = rst_n && free_awready;
  assign axi.wready = rst_n && free_wready;

  assign ar_fire = axi.arvalid && axi.arready;
  assign aw_fire = axi.awvalid && axi.awready;
  assign w_fire = axi.wvalid && axi.wready;

  // Answer only IDs that are owed a beat, with RLAST on the burst's last
  assign axi.rvalid = rst_n && free_rvalid && read_bursts[free_rid] != '0;
  assign axi.rid = free_rid;
  assign axi.rresp = free_rresp;
  assign axi.rdata = '0;
  assign axi.rlast = read_beat[free_rid] == read_len[free_rid][0];
  assign r_fire = axi.rvalid && axi.rready;

  assign axi.bvalid = rst_n && free_bvalid && write_done[free_bid] != '0;
  assign axi.bid = free_bid;
  assign axi.bresp = free_bresp;
  assign b_fire = axi.bvalid && axi.bready;

  // Queue a read burst from AR, or the single R beat of a returning atomic
  always_comb begin
    push_read = 1'b0;
    push_id   = axi.arid;
    push_len  = axi.arlen;
    if (ar_fire) begin
      push_read = 1'b1;
    end else if (aw_fire && axi.awatop[AXI_ATOP_W-1]) begin
      push_read = 1'b1;
      push_id   = axi.awid;
      push_len  = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_bursts <= '0;
      read_beat   <= '0;
    end else begin
      if (r_fire) begin
        if (axi.rlast) begin
          read_beat[axi.rid]   <= '0;
          read_len[axi.rid][0] <= read_len[axi.rid][1];
          read_bursts[axi.rid] <= read_bursts[axi.rid] - 1'b1;
        end else begin
          read_beat[axi.rid] <= read_beat[axi.rid] + 1'b1;
        end
      end
      if (push_read) begin
        if (r_fire && axi.rlast && axi.rid == push_id) begin
          read_len[push_id][read_bursts[push_id]-2'd1] <= push_len;
          read_bursts[push_id] <= read_bursts[push_id];
        end else begin
          read_len[push_id][read_bursts[push_id][0]] <= push_len;
          read_bursts[push_id] <= read_bursts[push_id] + 1'b1;
        end
      end
    end
  end

  // Pair each AW with its last W beat, in AW order
  assign match = aw_waiting != '0 && wlast_waiting != '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_head <= '0;
      aw_tail <= '0;
      aw_waiting <= '0;
      wlast_waiting <= '0;
      write_done <= '0;
    end else begin
      if (aw_fire) begin
        aw_queue[aw_tail] <= axi.awid;
        aw_tail <= aw_tail + 1'b1;
      end
      if (match) begin
        aw_head <= aw_head + 1'b1;
      end
      aw_waiting <= aw_waiting + CountW'(aw_fire) - CountW'(match);
      wlast_waiting <= wlast_waiting + CountW'(w_fire && axi.wlast) - CountW'(match);
      for (int id = 0; id < NumTags; id++) begin
        write_done[id] <= write_done[id]
            + 2'(match && aw_queue[aw_head] == TagW'(id))
            - 2'(b_fire && axi.bid == TagW'(id));
      end
    end
  end

endmodule
