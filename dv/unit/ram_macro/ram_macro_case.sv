// One RAM wrapper shape against an array model

module ram_macro_case #(
    parameter int unsigned Width = 32,
    parameter int unsigned Depth = 64,
    parameter int unsigned Cycles = 4000,
    localparam int unsigned AddrW = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic start,
    output logic done,
    output int unsigned errors
);

  logic write_enable;
  logic [AddrW-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic read_enable;
  logic [AddrW-1:0] read_addr;
  logic [Width-1:0] read_data;
  logic [Width-1:0] model[Depth];
  logic [Width-1:0] expected;
  logic [Depth-1:0] written;
  logic expect_valid;

  arn_ram_1r1w #(
      .Width(Width),
      .Depth(Depth)
  ) dut (
      .clk(clk),
      .write_enable(write_enable),
      .write_addr(write_addr),
      .write_data(write_data),
      .read_enable(read_enable),
      .read_addr(read_addr),
      .read_data(read_data)
  );

  // Draw a random word of the full width
  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int bit_index = 0; bit_index < Width; bit_index += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    written = '0;
    expect_valid = 1'b0;
    write_enable = 1'b0;
    read_enable = 1'b0;
    write_addr = '0;
    read_addr = '0;
    write_data = '0;
    wait (start);

    for (int cycle = 0; cycle < Cycles; cycle++) begin
      // Drive one cycle of random traffic, with collisions kept apart
      write_enable = ($urandom % 3) != 0;
      read_enable = ($urandom % 3) != 0;
      write_addr = AddrW'($urandom % Depth);
      read_addr = AddrW'($urandom % Depth);
      write_data = random_word();
      if (write_enable && read_enable && write_addr == read_addr) begin
        read_enable = 1'b0;
      end
      if (read_enable) begin
        expected = model[read_addr];
        expect_valid = written[read_addr];
      end
      @(posedge clk);
      if (write_enable) begin
        model[write_addr] = write_data;
        written[write_addr] = 1'b1;
      end
      #1;

      // Compare the read data, which must hold while no read is issued
      if (expect_valid && read_data !== expected) begin
        errors++;
        if (errors <= 5) begin
          $display("[ram_macro] %0d x %0d cycle %0d: read %h, expected %h", Depth, Width, cycle,
                   read_data, expected);
        end
      end
    end
    write_enable = 1'b0;
    read_enable = 1'b0;
    done = 1'b1;
  end

endmodule
