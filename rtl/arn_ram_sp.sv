// Single-port RAM wrapper

module arn_ram_sp #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic enable,
    input logic write,
    input logic [AddrW-1:0] addr,
    input logic [Width-1:0] write_data,
    output logic [Width-1:0] read_data
);

  logic [Width-1:0] mem[Depth];

  // Access port, read data held after a write
  always_ff @(posedge clk) begin
    if (enable) begin
      if (write) begin
        mem[addr] <= write_data;
      end else begin
        read_data <= mem[addr];
      end
    end
  end

endmodule
