// FIFO checker

module arn_fifo_checker #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 4,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic [Width-1:0] head,
    input logic empty,
    input logic full,
    input logic [CountW-1:0] count
);

  // Overflow and underflow
  assert property (@(posedge clk) disable iff (!rst_n) push |-> (!full || pop))
  else $error("arn_fifo: push while full");

  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("arn_fifo: pop while empty");

  assert property (@(posedge clk) disable iff (!rst_n) count <= CountW'(Depth))
  else $error("arn_fifo: count past depth");

  // Head holds while nothing is popped
  assert property (@(posedge clk) disable iff (!rst_n) (!empty && !pop) |=> $stable(head))
  else $error("arn_fifo: head changed without a pop");

endmodule

bind arn_fifo arn_fifo_checker #(
    .Width(Width),
    .Depth(Depth)
) checker_inst (.*);
