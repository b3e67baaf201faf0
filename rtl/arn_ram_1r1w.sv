// Two-port RAM wrapper

module arn_ram_1r1w #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic write_enable,
    input logic [AddrW-1:0] write_addr,
    input logic [Width-1:0] write_data,
    input logic read_enable,
    input logic [AddrW-1:0] read_addr,
    output logic [Width-1:0] read_data
);

  logic [Width-1:0] mem[Depth];

  // Write port
  always_ff @(posedge clk) begin
    if (write_enable) begin
      mem[write_addr] <= write_data;
    end
  end

  // Read port, old data on a same-address collision
  always_ff @(posedge clk) begin
    if (read_enable) begin
      read_data <= mem[read_addr];
    end
  end

endmodule
