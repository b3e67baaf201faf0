// Flop FIFO

module arn_fifo #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned PtrW = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [Width-1:0] push_data,
    input logic pop,
    output logic [Width-1:0] head,
    output logic empty,
    output logic full,
    output logic [CountW-1:0] count
);

  logic [Width-1:0] entry[Depth];
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Advance pointers and count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (pop) begin
        read_ptr <= next_ptr(read_ptr);
      end
      count <= count + CountW'(push) - CountW'(pop);
    end
  end

  // Write the entry
  always_ff @(posedge clk) begin
    if (push) begin
      entry[write_ptr] <= push_data;
    end
  end

  assign head = entry[read_ptr];
  assign empty = (count == '0);
  assign full = (count == CountW'(Depth));

endmodule
