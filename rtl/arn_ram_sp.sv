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

`ifdef ARN_ASAP7_MACROS
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Width * Depth > MaxFlopBits);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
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
  end else begin : g_macro
    // Use the two-port register files with one address, reading only when not writing
    arn_ram_1r1w #(
        .Width(Width),
        .Depth(Depth)
    ) ram (
        .clk(clk),
        .write_enable(enable && write),
        .write_addr(addr),
        .write_data(write_data),
        .read_enable(enable && !write),
        .read_addr(addr),
        .read_data(read_data)
    );
  end

endmodule
