// Bridge queue checker

module arn_bridge_queue_checker #(
    parameter int unsigned Depth = 8,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned BankDepth = Depth / NumBanks,
    localparam int unsigned CountW = $clog2(BankDepth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic write_bank,
    input logic read_bank,
    input logic [NumBanks-1:0][CountW-1:0] bank_count
);

  // The banks fill in turn, so the read bank holds as many records as the other or one more.
  assert property (@(posedge clk) disable iff (!rst_n)
      bank_count[read_bank] == bank_count[!read_bank] + CountW'(write_bank != read_bank))
  else $error("arn_bridge_queue: banks out of turn");

endmodule

bind arn_bridge_queue arn_bridge_queue_checker #(
    .Depth(Depth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .write_bank(write_bank),
    .read_bank(read_bank),
    .bank_count(bank_count)
);
