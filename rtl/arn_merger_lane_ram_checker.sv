// Lane RAM checker

module arn_merger_lane_ram_checker #(
    parameter  int unsigned Width = 32,
    parameter  int unsigned Depth = 2048,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] write_enable,
    input logic [1:0][AddrW-1:0] write_addr,
    input logic [1:0][Width-1:0] write_data,
    input logic [1:0] read_enable,
    input logic [1:0][AddrW-1:0] read_addr,
    input logic [1:0][Width-1:0] read_data
);

  // Shadow memory, lane 1 last
  logic [Width-1:0] shadow[Depth];
  logic [Depth-1:0] shadow_written;
  logic [1:0][Width-1:0] expected;
  logic [1:0] expected_valid;

  // Mark written entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (write_enable[lane]) begin
          shadow_written[write_addr[lane]] <= 1'b1;
        end
      end
    end
  end

  // Write the shadow
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (write_enable[lane]) begin
        shadow[write_addr[lane]] <= write_data[lane];
      end
    end
  end

  // Sample the shadow as it stood before the read cycle. An entry written in its own read
  // cycle returns undefined data and is not checked.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_valid <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        expected_valid[port] <= read_enable[port] && shadow_written[read_addr[port]]
            && !(write_enable[0] && (write_addr[0] == read_addr[port]))
            && !(write_enable[1] && (write_addr[1] == read_addr[port]));
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      expected[port] <= shadow[read_addr[port]];
    end
  end

  // Check read data
  for (genvar port = 0; port < 2; port++) begin : g_port
    assert property (@(posedge clk) disable iff (!rst_n)
        expected_valid[port] |-> (read_data[port] == expected[port]))
    else
      $error(
          "arn_merger_lane_ram: read port %0d returned %h, last written %h",
          port,
          read_data[port],
          expected[port]
      );
  end

endmodule

bind arn_merger_lane_ram arn_merger_lane_ram_checker #(
    .Width(Width),
    .Depth(Depth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .write_enable(write_enable),
    .write_addr(write_addr),
    .write_data(write_data),
    .read_enable(read_enable),
    .read_addr(read_addr),
    .read_data(read_data)
);
