// Deep bridge address queue checker

module arn_bridge_addr_queue_checker #(
    parameter int unsigned Depth = 32,
    parameter int unsigned FrontDepth = 8,
    localparam int unsigned BackDepth = 2 ** $clog2(Depth - FrontDepth + 4),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned BackCountW = $clog2(BackDepth + 1),
    localparam int unsigned FrontCountW = $clog2(FrontDepth + 1),
    localparam int unsigned PosW = $clog2(BackDepth)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] push,
    input logic pop,
    input logic empty,
    input logic [1:0] front_push,
    input logic [CountW-1:0] held,
    input logic [FrontCountW-1:0] front_count,
    input logic [BackCountW-1:0] back_count,
    input logic [PosW-1:0] back_write_pos,
    input logic [PosW-1:0] back_read_pos,
    input logic [1:0] back_writes,
    input logic transfer,
    input logic in_flight
);

  logic [CountW:0] held_after;

  assign held_after = (CountW + 1)'(held) + (CountW + 1)'(push[0]) + (CountW + 1)'(push[1])
      - (CountW + 1)'(pop);

  // Check pops
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !empty)
  else $error("arn_bridge_addr_queue: pop while empty");

  // Check capacity
  assert property (@(posedge clk) disable iff (!rst_n) held_after <= (CountW + 1)'(Depth))
  else $error("arn_bridge_addr_queue: push beyond capacity");

  assert property (@(posedge clk) disable iff (!rst_n) front_count <= FrontCountW'(FrontDepth))
  else $error("arn_bridge_addr_queue: front past its depth");

  assert property (@(posedge clk) disable iff (!rst_n) empty == (front_count == '0))
  else $error("arn_bridge_addr_queue: front count does not match the front queue");

  // Check that counts add up
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(held) == 32'(front_count) + 32'(in_flight) + 32'(back_count))
  else $error("arn_bridge_addr_queue: entry count is not front, transfer and back");

  assert property (@(posedge clk) disable iff (!rst_n)
      back_count <= BackCountW'(BackDepth)
      && back_write_pos == back_read_pos + PosW'(back_count))
  else $error("arn_bridge_addr_queue: back count does not match its positions");

  // Check order and transfers
  assert property (@(posedge clk) disable iff (!rst_n)
      (|(front_push & push)) && !in_flight |-> back_count == '0)
  else $error("arn_bridge_addr_queue: push passed older back entries");

  assert property (@(posedge clk) disable iff (!rst_n)
      back_writes == 2'(push[0]) + 2'(push[1]) || back_writes == '0)
  else $error("arn_bridge_addr_queue: pushes of one cycle split between front and back");

  assert property (@(posedge clk) disable iff (!rst_n) transfer |-> back_count != '0)
  else $error("arn_bridge_addr_queue: transfer from an empty back");

  assert property (@(posedge clk) disable iff (!rst_n) in_flight == $past(transfer))
  else $error("arn_bridge_addr_queue: transfer word not taken by the front");

  assert property (@(posedge clk) disable iff (!rst_n)
      transfer && back_writes != '0 |-> back_write_pos != back_read_pos
      && (back_writes == 2'd1 || back_write_pos + 1'b1 != back_read_pos))
  else $error("arn_bridge_addr_queue: transfer reads a word written in its cycle");

endmodule

bind arn_bridge_addr_queue arn_bridge_addr_queue_checker #(
    .Depth(Depth),
    .FrontDepth(FrontDepth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .push(push),
    .pop(pop),
    .empty(empty),
    .front_push(front_push),
    .held(held),
    .front_count(front_count),
    .back_count(back_count),
    .back_write_pos(back_write_pos),
    .back_read_pos(back_read_pos),
    .back_writes(back_writes),
    .transfer(transfer),
    .in_flight(in_flight)
);
