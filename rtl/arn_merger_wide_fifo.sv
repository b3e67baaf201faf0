// Four-lane interleaved FIFO

module arn_merger_wide_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned LaneDepth = 4,
    localparam int unsigned Lanes = arn_pkg::SLOTS_PER_FLIT,
    localparam int unsigned LaneW = $clog2(Lanes),
    localparam int unsigned MoveW = $clog2(Lanes + 1),
    localparam int unsigned CountW = $clog2(Lanes * LaneDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic [MoveW-1:0] push_count,
    input logic [Lanes-1:0][Width-1:0] push_data,
    input logic [MoveW-1:0] pop_count,
    output logic [Lanes-1:0][Width-1:0] head_data,
    output logic [MoveW-1:0] head_count,
    output logic [CountW-1:0] count
);

  localparam int unsigned LaneCountW = $clog2(LaneDepth + 1);

  logic [LaneW-1:0] write_lane;
  logic [LaneW-1:0] read_lane;
  logic [Lanes-1:0] lane_push;
  logic [Lanes-1:0][Width-1:0] lane_push_data;
  logic [Lanes-1:0] lane_pop;
  logic [Lanes-1:0][Width-1:0] lane_head;

  // Unused lane status
  /* verilator lint_off UNUSEDSIGNAL */
  logic [Lanes-1:0] lane_empty;
  logic [Lanes-1:0] lane_full;
  logic [Lanes-1:0][LaneCountW-1:0] lane_count;
  /* verilator lint_on UNUSEDSIGNAL */

  // Route entries to lanes
  always_comb begin
    for (int lane = 0; lane < Lanes; lane++) begin
      logic [LaneW-1:0] write_offset;
      logic [LaneW-1:0] read_offset;
      write_offset = LaneW'(lane) - write_lane;
      read_offset = LaneW'(lane) - read_lane;
      lane_push[lane] = MoveW'(write_offset) < push_count;
      lane_push_data[lane] = push_data[write_offset];
      lane_pop[lane] = MoveW'(read_offset) < pop_count;
    end
  end

  // Rotate heads into order
  always_comb begin
    for (int entry = 0; entry < Lanes; entry++) begin
      head_data[entry] = lane_head[LaneW'(entry)+read_lane];
    end
  end

  assign head_count = (count >= CountW'(Lanes)) ? MoveW'(Lanes) : MoveW'(count);

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_lane <= '0;
      read_lane <= '0;
      count <= '0;
    end else begin
      write_lane <= write_lane + LaneW'(push_count);
      read_lane <= read_lane + LaneW'(pop_count);
      count <= count + CountW'(push_count) - CountW'(pop_count);
    end
  end

  for (genvar lane = 0; lane < Lanes; lane++) begin : g_lane
    arn_fifo #(
        .Width(Width),
        .Depth(LaneDepth)
    ) lane_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(lane_push[lane]),
        .push_data(lane_push_data[lane]),
        .pop(lane_pop[lane]),
        .head(lane_head[lane]),
        .empty(lane_empty[lane]),
        .full(lane_full[lane]),
        .count(lane_count[lane])
    );
  end

endmodule
