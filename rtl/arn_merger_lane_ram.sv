// Lane-banked 2R2W RAM

module arn_merger_lane_ram #(
    parameter  int unsigned Width      = 32,
    parameter  int unsigned Depth      = 2048,
    parameter  bit          LaneAtRead = 1'b0,
    localparam int unsigned AddrW      = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,

    // Writes, lane 1 wins
    input logic [1:0] write_enable,
    input logic [1:0][AddrW-1:0] write_addr,
    input logic [1:0][Width-1:0] write_data,

    // Reads, data one cycle later
    input logic [1:0] read_enable,
    input logic [1:0][AddrW-1:0] read_addr,
    output logic [1:0][Width-1:0] read_data
);

  // Newest write lane per entry
  logic [Depth-1:0] live_lane;
  logic [1:0] lane_write_valid;
  logic [1:0][AddrW-1:0] lane_write_addr;
  logic [1:0] read_lane;
  logic [1:0][1:0][Width-1:0] bank_data;

  // Apply the writes to the lane table one cycle late, because a late write address would
  // otherwise be decoded into every entry.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lane_write_valid <= '0;
    end else begin
      lane_write_valid <= write_enable;
    end
  end

  always_ff @(posedge clk) begin
    lane_write_addr <= write_addr;
  end

  // Update the lane table
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      live_lane <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (lane_write_valid[lane]) begin
          live_lane[lane_write_addr[lane]] <= lane[0];
        end
      end
    end
  end

  // Look up the newest lane
  function automatic logic lane_of(logic [AddrW-1:0] addr);
    logic result;
    result = live_lane[addr];
    for (int write_lane = 0; write_lane < 2; write_lane++) begin
      if (lane_write_valid[write_lane] && (lane_write_addr[write_lane] == addr)) begin
        result = write_lane[0];
      end
    end
    return result;
  endfunction

  // Look up the lane at the read when the RAM data is late and the read address early, so that
  // only a 2:1 select follows the RAM. Otherwise look it up a cycle later from the held address,
  // beside the RAM read delay. In both cases an entry written in its own read cycle returns
  // undefined data, and the user must lay that write over the value read.
  if (LaneAtRead) begin : g_lane_at_read
    // Look up at read
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_lane <= '0;
      end else begin
        for (int port = 0; port < 2; port++) begin
          if (read_enable[port]) begin
            read_lane[port] <= lane_of(read_addr[port]);
          end
        end
      end
    end
  end else begin : g_lane_after_read
    logic [1:0][AddrW-1:0] read_addr_held;

    // Look up after read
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
        read_lane[port] = lane_of(read_addr_held[port]);
      end
    end
  end

  // Banks and read copies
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
