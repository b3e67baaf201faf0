// Lane-banked RAM with two writes and two reads

module arn_merger_lane_ram #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 2048,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,

    // Writes, lane 1 wins on the same entry
    input logic [1:0] write_enable,
    input logic [1:0][AddrW-1:0] write_addr,
    input logic [1:0][Width-1:0] write_data,

    // Reads, data one cycle later
    input logic [1:0] read_enable,
    input logic [1:0][AddrW-1:0] read_addr,
    output logic [1:0][Width-1:0] read_data
);

  // Write lane that holds the newest copy of each entry
  logic [Depth-1:0] live_lane;
  logic [1:0][AddrW-1:0] read_addr_held;
  logic [1:0] read_lane;
  logic [1:0][1:0][Width-1:0] bank_data;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_lane <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (write_enable[lane]) begin
          live_lane[write_addr[lane]] <= lane[0];
        end
      end
    end
  end

  // Look up the lane in the cycle after the read, from the held address, so that the lookup
  // runs beside the RAM access. A write in the read cycle has then moved the lane, so an entry
  // written in its own read cycle returns undefined data and the user must lay that write over
  // the value read.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_addr_held <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        if (read_enable[port]) begin
          read_addr_held[port] <= read_addr[port];
        end
      end
    end
  end

  always_comb begin
    for (int port = 0; port < 2; port++) begin
      read_lane[port] = live_lane[read_addr_held[port]];
    end
  end

  // One bank per write lane, one copy per read port
  for (genvar lane = 0; lane < 2; lane++) begin : g_bank
    for (genvar port = 0; port < 2; port++) begin : g_copy
      arn_ram_1r1w #(
          .Width(Width),
          .Depth(Depth)
      ) copy (
          .clk(clk),
          .write_enable(write_enable[lane]),
          .write_addr(write_addr[lane]),
          .write_data(write_data[lane]),
          .read_enable(read_enable[port]),
          .read_addr(read_addr[port]),
          .read_data(bank_data[lane][port])
      );
    end
  end

  // Pick the newest copy
  for (genvar port = 0; port < 2; port++) begin : g_read
    assign read_data[port] = bank_data[read_lane[port]][port];
  end

endmodule
