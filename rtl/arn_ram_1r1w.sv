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
  // Arrays above the flop limit of the flow are mapped to the platform register files.
  localparam int unsigned MaxFlopBits = 4096;
  localparam bit UseMacro = (Width * Depth > MaxFlopBits);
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

    // Read old data on collision
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_data <= mem[read_addr];
      end
    end
  end
`ifdef ARN_ASAP7_MACROS
  else begin : g_macro
    // Pack a power of two of narrow entries into each 64-bit word and write them through the
    // macro bit mask, to avoid leaving most of every word empty.
    localparam int unsigned MacroWidth = 64;
    localparam int unsigned PackW = (Width > MacroWidth / 2) ? 0 : $clog2(MacroWidth / Width + 1) - 1;
    localparam int unsigned Pack = 1 << PackW;
    localparam int unsigned PackedW = Width * Pack;
    localparam int unsigned Words = (Depth + Pack - 1) / Pack;
    localparam int unsigned MacroDepth = (Words > 64) ? 128 : 64;
    localparam int unsigned MacroAddrW = $clog2(MacroDepth);
    localparam int unsigned Rows = (Words + MacroDepth - 1) / MacroDepth;
    localparam int unsigned Columns = (PackedW + MacroWidth - 1) / MacroWidth;
    localparam int unsigned RowW = (Rows > 1) ? $clog2(Rows) : 1;
    localparam int unsigned FieldW = (PackW > 0) ? PackW : 1;
    localparam int unsigned WordW = MacroAddrW + RowW;
    localparam int unsigned BusW = Columns * MacroWidth;

    logic [WordW-1:0] write_word;
    logic [WordW-1:0] read_word;
    logic [FieldW-1:0] write_field;
    logic [FieldW-1:0] read_field;
    logic [FieldW-1:0] read_field_held;
    logic [RowW-1:0] read_row_held;
    logic [BusW-1:0] padded_write;
    logic [BusW-1:0] write_mask;
    logic [Rows-1:0][BusW-1:0] row_data;
    logic [BusW-1:0] read_bus;

    // Split word and field
    assign write_word = WordW'(write_addr >> PackW);
    assign read_word = WordW'(read_addr >> PackW);
    assign write_field = (PackW > 0) ? FieldW'(write_addr) : '0;
    assign read_field = (PackW > 0) ? FieldW'(read_addr) : '0;

    // Mask writes to one field
    always_comb begin
      padded_write = '0;
      write_mask = '0;
      for (int field = 0; field < Pack; field++) begin
        padded_write[field*Width+:Width] = write_data;
        write_mask[field*Width+:Width] = {Width{write_field == FieldW'(field)}};
      end
    end

    // Hold read row and field
    always_ff @(posedge clk) begin
      if (read_enable) begin
        read_row_held <= (Rows > 1) ? RowW'(read_word >> MacroAddrW) : '0;
        read_field_held <= read_field;
      end
    end

    // Select the read entry
    assign read_bus = row_data[read_row_held];

    always_comb begin
      read_data = read_bus[Width-1:0];
      for (int field = 1; field < Pack; field++) begin
        if (read_field_held == FieldW'(field)) begin
          read_data = read_bus[field*Width+:Width];
        end
      end
    end

    // Build the macro grid
    for (genvar row = 0; row < Rows; row++) begin : g_row
      logic row_write;
      logic row_read;

      assign row_write = write_enable && ((Rows == 1) || ((write_word >> MacroAddrW) == row));
      assign row_read = read_enable && ((Rows == 1) || ((read_word >> MacroAddrW) == row));

      for (genvar column = 0; column < Columns; column++) begin : g_column
        if (MacroDepth == 128) begin : g_deep
          fakeregfile_128x64 macro (
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(write_word[MacroAddrW-1:0]),
              .wdata_in(padded_write[column*MacroWidth+:MacroWidth]),
              .wmask_in(write_mask[column*MacroWidth+:MacroWidth]),
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(read_word[MacroAddrW-1:0]),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end else begin : g_shallow
          fakeregfile_64x64 macro (
              .wclk(clk),
              .wen_in(row_write),
              .waddr_in(write_word[MacroAddrW-1:0]),
              .wdata_in(padded_write[column*MacroWidth+:MacroWidth]),
              .wmask_in(write_mask[column*MacroWidth+:MacroWidth]),
              .rclk(clk),
              .ren_in(row_read),
              .raddr_in(read_word[MacroAddrW-1:0]),
              .rdata_out(row_data[row][column*MacroWidth+:MacroWidth])
          );
        end
      end
    end
  end
`endif

endmodule
