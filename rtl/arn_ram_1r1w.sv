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

`ifdef ARN_ASAP7_MACROS
  // Map onto the platform register files, 64 bits wide and 64 or 128 deep
  localparam int unsigned MacroWidth = 64;
  localparam int unsigned MacroDepth = (Depth % 128 == 0) ? 128 : 64;
  localparam bit UseMacro = (Width * Depth > 4096) && (Depth % MacroDepth == 0);
`else
  localparam bit UseMacro = 1'b0;
`endif

  if (!UseMacro) begin : g_model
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
  end
`ifdef ARN_ASAP7_MACROS
  else begin : g_macro
    localparam int unsigned Rows = Depth / MacroDepth;
    localparam int unsigned Columns = (Width + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);

    logic [Rows-1:0][Columns*MacroWidth-1:0] row_data;
    logic [Columns*MacroWidth-1:0] padded_write;
    logic [RowW-1:0] read_row;

    assign padded_write = (Columns * MacroWidth)'(write_data);

    // Remember the row being read
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row <= (Rows > 1) ? RowW'(read_addr >> MacroAddrW) : '0;
      end
    end

    assign read_data = row_data[read_row][Width-1:0];

    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_enable && ((Rows == 1) || ((write_addr >> MacroAddrW) == row));
      assign row_read = read_enable && ((Rows == 1) || ((read_addr >> MacroAddrW) == row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == 128) begin : g_deep
          fakeregfile_128x64 macro (
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(write_addr[MacroAddrW-1:0]),
              .wdata_in(padded_write[column*MacroWidth+:MacroWidth]),
              .wmask_in({MacroWidth{1'b1}}),
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(read_addr[MacroAddrW-1:0]),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_shallow
          fakeregfile_64x64 macro (
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(write_addr[MacroAddrW-1:0]),
              .wdata_in(padded_write[column*MacroWidth+:MacroWidth]),
              .wmask_in({MacroWidth{1'b1}}),
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(read_addr[MacroAddrW-1:0]),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end
`endif

endmodule
