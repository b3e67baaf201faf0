// Eligible slot queue

module arn_merger_event_queue #(
    parameter int unsigned SlotW = 11,
    parameter int unsigned Depth = 1024
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] push,
    input logic [1:0][SlotW-1:0] push_slot,
    input logic [1:0] pop_count,
    output logic [1:0] head_valid,
    output logic [1:0][SlotW-1:0] head_slot
);

  localparam int unsigned LaneDepth = (Depth + 1) / 2;

  logic write_lane;
  logic read_lane;
  logic [1:0] push_total;
  logic [SlotW-1:0] first_slot;
  logic [1:0] lane_push;
  logic [1:0][SlotW-1:0] lane_push_slot;
  logic [1:0] lane_pop;
  logic [1:0] lane_valid;
  logic [1:0][SlotW-1:0] lane_slot;

  // Spread pushes over lanes
  assign push_total = 2'(push[0]) + 2'(push[1]);
  assign first_slot = push[0] ? push_slot[0] : push_slot[1];

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      if (lane == int'(write_lane)) begin
        lane_push[lane] = push_total != 2'd0;
        lane_push_slot[lane] = first_slot;
      end else begin
        lane_push[lane] = push_total == 2'd2;
        lane_push_slot[lane] = push_slot[1];
      end
      lane_pop[lane] = (lane == int'(read_lane)) ? (pop_count != 2'd0) : (pop_count == 2'd2);
    end
  end

  // Present the oldest two
  assign head_valid[0] = lane_valid[read_lane];
  assign head_valid[1] = lane_valid[read_lane] && lane_valid[!read_lane];
  assign head_slot[0]  = lane_slot[read_lane];
  assign head_slot[1]  = lane_slot[!read_lane];

  // Toggle the lane pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_lane <= 1'b0;
      read_lane  <= 1'b0;
    end else begin
      write_lane <= write_lane ^ push_total[0];
      read_lane  <= read_lane ^ pop_count[0];
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    arn_merger_event_lane #(
        .SlotW(SlotW),
        .Depth(LaneDepth)
    ) event_lane (
        .clk(clk),
        .rst_n(rst_n),
        .push(lane_push[lane]),
        .push_slot(lane_push_slot[lane]),
        .pop(lane_pop[lane]),
        .head_valid(lane_valid[lane]),
        .head_slot(lane_slot[lane])
    );
  end

endmodule
