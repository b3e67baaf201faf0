// Order-list key and tail RAM

module arn_merger_order_ram #(
    parameter int unsigned Width = 29,
    parameter int unsigned NumOrderSets = 256,
    parameter int unsigned NumOrderWays = 8,
    localparam int unsigned SetW = (NumOrderSets > 1) ? $clog2(NumOrderSets) : 1,
    localparam int unsigned WayW = (NumOrderWays > 1) ? $clog2(NumOrderWays) : 1
) (
    input logic clk,
    input logic rst_n,

    // Way writes, lane 1 wins on the same way
    input logic [1:0] write_enable,
    input logic [1:0][SetW-1:0] write_set,
    input logic [1:0][WayW-1:0] write_way,
    input logic [1:0][Width-1:0] write_data,

    // Set reads, every way of the set one cycle later
    input logic [1:0][SetW-1:0] read_set,
    output logic [1:0][NumOrderWays-1:0][Width-1:0] read_data
);

  // Write lane that holds the newest copy of each way
  logic [NumOrderSets-1:0][NumOrderWays-1:0] live_lane;
  logic [1:0][NumOrderWays-1:0] read_lane;
  logic [1:0][NumOrderWays-1:0] way_write;
  logic [NumOrderWays-1:0][1:0][1:0][Width-1:0] copy_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_lane <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (write_enable[lane]) begin
          live_lane[write_set[lane]][write_way[lane]] <= 1'(lane);
        end
      end
    end
  end

  // Take the lane table with the RAM read, so that both show the ways before this cycle's
  // writes. The order table lays those writes over the row.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_lane <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        read_lane[port] <= live_lane[read_set[port]];
      end
    end
  end

  // Steer each write lane to its own copies of one way
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int way = 0; way < NumOrderWays; way++) begin
        way_write[lane][way] = write_enable[lane] && (write_way[lane] == WayW'(way));
      end
    end
  end

  // One copy per way, write lane and read port
  for (genvar way = 0; way < NumOrderWays; way++) begin : g_way
    for (genvar lane = 0; lane < 2; lane++) begin : g_lane
      for (genvar port = 0; port < 2; port++) begin : g_copy
        arn_ram_1r1w #(
            .Width(Width),
            .Depth(NumOrderSets)
        ) copy (
            .clk(clk),
            .write_enable(way_write[lane][way]),
            .write_addr(write_set[lane]),
            .write_data(write_data[lane]),
            .read_enable(1'b1),
            .read_addr(read_set[port]),
            .read_data(copy_data[way][lane][port])
        );
      end
    end
  end

  // Pick the newest copy of every way
  always_comb begin
    for (int port = 0; port < 2; port++) begin
      for (int way = 0; way < NumOrderWays; way++) begin
        read_data[port][way] = copy_data[way][read_lane[port][way]][port];
      end
    end
  end

endmodule
