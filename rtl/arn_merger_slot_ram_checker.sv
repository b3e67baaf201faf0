// Slot RAM checker

module arn_merger_slot_ram_checker #(
    parameter  int unsigned Depth        = 2048,
    parameter  bit          ParityBanked = 1'b0,
    localparam int unsigned AddrW        = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] write_enable,
    input logic [1:0][AddrW-1:0] write_addr,
    input logic [1:0] read_enable,
    input logic [1:0][AddrW-1:0] read_addr
);

  // Check address range
  for (genvar lane = 0; lane < 2; lane++) begin : g_range
    assert property (@(posedge clk) disable iff (!rst_n)
        write_enable[lane] |-> (32'(write_addr[lane]) < Depth))
    else $error("arn_merger_slot_ram: write lane %0d past the last slot", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        read_enable[lane] |-> (32'(read_addr[lane]) < Depth))
    else $error("arn_merger_slot_ram: read port %0d past the last slot", lane);
  end

  // Check write collisions
  assert property (@(posedge clk) disable iff (!rst_n)
      (write_enable == 2'b11) |-> (write_addr[0] != write_addr[1]))
  else $error("arn_merger_slot_ram: two writes to slot %0d in one cycle", write_addr[0]);

  // Check write parity
  if (ParityBanked) begin : g_parity
    assert property (@(posedge clk) disable iff (!rst_n)
        (write_enable == 2'b11) |-> (write_addr[0][0] != write_addr[1][0]))
    else
      $error(
          "arn_merger_slot_ram: writes to slots %0d and %0d share a parity bank",
          write_addr[0],
          write_addr[1]
      );
  end

endmodule

bind arn_merger_slot_ram arn_merger_slot_ram_checker #(
    .Depth(Depth),
    .ParityBanked(ParityBanked)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .write_enable(write_enable),
    .write_addr(write_addr),
    .read_enable(read_enable),
    .read_addr(read_addr)
);
