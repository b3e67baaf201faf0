// Deep bridge address queue

module arn_bridge_addr_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 32,
    parameter int unsigned FrontDepth = 8,
    // While the back holds entries, the front and the transfer in flight hold at least
    // FrontDepth - 2, so a back of Depth - FrontDepth + 4 always has room for two.
    localparam int unsigned BackDepth = 2 ** $clog2(Depth - FrontDepth + 4),
    localparam int unsigned CountW = $clog2(Depth + 1),
    localparam int unsigned BackCountW = $clog2(BackDepth + 1),
    localparam int unsigned FrontCountW = $clog2(FrontDepth + 1),
    localparam int unsigned PosW = $clog2(BackDepth)
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] push,
    input logic [1:0][Width-1:0] push_data,

    input logic pop,
    output logic [Width-1:0] head,
    output logic empty,
    output logic room_for_two
);

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankDepth = BackDepth / NumBanks;
  localparam int unsigned BankAddrW = $clog2(BankDepth);

  logic [1:0] front_push;
  logic [1:0][Width-1:0] front_push_data;
  logic [CountW-1:0] held;
  logic [FrontCountW-1:0] front_count;
  logic [BackCountW-1:0] back_count;
  logic [PosW-1:0] back_write_pos;
  logic [PosW-1:0] back_read_pos;
  logic [1:0] push_count;
  logic [1:0] back_writes;
  logic front_fits;
  logic direct;
  logic transfer;
  logic in_flight;
  logic read_bank_held;

  logic [Width-1:0] first_data;
  logic [BankAddrW-1:0] second_addr;
  logic [NumBanks-1:0] bank_write;
  logic [NumBanks-1:0][BankAddrW-1:0] bank_write_addr;
  logic [NumBanks-1:0][Width-1:0] bank_write_data;
  logic [NumBanks-1:0] bank_read;
  logic [NumBanks-1:0][Width-1:0] bank_read_data;

  // Waive the front's own room flag, because the front count decides where pushes go
  /* verilator lint_off UNUSEDSIGNAL */
  logic front_room;
  /* verilator lint_on UNUSEDSIGNAL */

  if (FrontDepth < NumBanks || FrontDepth % NumBanks != 0 || Depth <= FrontDepth)
  begin : gen_depth_check
    $error("arn_bridge_addr_queue: FrontDepth must be even and below Depth");
  end

  // Front queue
  arn_bridge_queue #(
      .Width(Width),
      .Depth(FrontDepth)
  ) front (
      .clk(clk),
      .rst_n(rst_n),
      .push(front_push),
      .push_data(front_push_data),
      .pop(pop),
      .head(head),
      .empty(empty),
      .room_for_two(front_room)
  );

  // Check front room for this cycle's pushes
  assign push_count = 2'(push[0]) + 2'(push[1]);
  assign front_fits = (front_count <= FrontCountW'(FrontDepth - 2))
      || (front_count == FrontCountW'(FrontDepth - 1) && !(&push));

  // Bypass the back only behind every older entry
  assign direct = (back_count == '0) && !in_flight && front_fits;
  assign back_writes = direct ? 2'd0 : push_count;

  // Place back entries by position parity
  assign first_data = push[0] ? push_data[0] : push_data[1];
  assign second_addr = back_write_pos[PosW-1:1] + BankAddrW'(back_write_pos[0]);

  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (back_write_pos[0] == bank[0]) begin
        bank_write[bank] = back_writes != 2'd0;
        bank_write_addr[bank] = back_write_pos[PosW-1:1];
        bank_write_data[bank] = first_data;
      end else begin
        bank_write[bank] = back_writes == 2'd2;
        bank_write_addr[bank] = second_addr;
        bank_write_data[bank] = push_data[1];
      end
      bank_read[bank] = transfer && (back_read_pos[0] == bank[0]);
    end
  end

  // Move the oldest back entry forward. The read counts the transfer already in flight, so that
  // the front has a place for the word when it arrives a cycle later.
  assign transfer = (back_count != '0) && (32'(front_count) + 32'(in_flight) < FrontDepth);

  // Back store banks. A transfer never reads the word that is written in its cycle, because the
  // back keeps room for two and a write lands at most BackDepth - 1 places past the read
  // position. The wrapper and the macro models would return the old word.
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    arn_ram_1r1w #(
        .Width(Width),
        .Depth(BankDepth)
    ) store (
        .clk(clk),
        .write_enable(bank_write[bank]),
        .write_addr(bank_write_addr[bank]),
        .write_data(bank_write_data[bank]),
        .read_enable(bank_read[bank]),
        .read_addr(back_read_pos[PosW-1:1]),
        .read_data(bank_read_data[bank])
    );
  end

  always_ff @(posedge clk) begin
    if (transfer) begin
      read_bank_held <= back_read_pos[0];
    end
  end

  // Feed the front from the transfer or the pushes
  always_comb begin
    if (in_flight) begin
      front_push = 2'b01;
      front_push_data[0] = bank_read_data[read_bank_held];
    end else begin
      front_push = direct ? push : 2'b00;
      front_push_data[0] = push_data[0];
    end
    front_push_data[1] = push_data[1];
  end

  // Track counts and positions. The entry count is kept in its own register, although it is
  // the sum of the other three, so that the room flag on the tracker's ready path adds nothing.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= '0;
      front_count <= '0;
      back_count <= '0;
      back_write_pos <= '0;
      back_read_pos <= '0;
      in_flight <= 1'b0;
    end else begin
      held <= held + CountW'(push_count) - CountW'(pop);
      front_count <= front_count + FrontCountW'(front_push[0]) + FrontCountW'(front_push[1])
          - FrontCountW'(pop);
      back_count <= back_count + BackCountW'(back_writes) - BackCountW'(transfer);
      back_write_pos <= back_write_pos + PosW'(back_writes);
      back_read_pos <= back_read_pos + PosW'(transfer);
      in_flight <= transfer;
    end
  end

  assign room_for_two = (held <= CountW'(Depth - 2)) && (back_count <= BackCountW'(BackDepth - 2));

endmodule
