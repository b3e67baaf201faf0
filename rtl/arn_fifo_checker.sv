// FIFO checker

module arn_fifo_checker #(
    parameter  int unsigned Width  = 8,
    parameter  int unsigned Depth  = 4,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic [Width-1:0] head,
    input logic empty,
    input logic full,
    input logic [CountW-1:0] count,
    input logic [PtrW-1:0] write_ptr,
    input logic [PtrW-1:0] read_ptr
);

  // Overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop))
  else $error("arn_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("arn_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth))
  else $error("arn_fifo: count past depth");

  // Pointer range and spacing
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(read_ptr) < Depth && 32'(write_ptr) < Depth)
  else $error("arn_fifo: pointer past depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(write_ptr) == (32'(read_ptr) + 32'(count)) % Depth)
  else $error("arn_fifo: pointers do not match the count");

  // Head stable without pop
  assert property (@(posedge clk) disable iff (!rst_n) (!empty && !pop) |=> $stable(head))
  else $error("arn_fifo: head changed without a pop");

endmodule

bind arn_fifo arn_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) checker_inst (.*);
