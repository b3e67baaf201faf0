// Two-lane bridge queue

module arn_bridge_queue #(
    parameter int unsigned Width = 8,
    parameter int unsigned Depth = 8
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
  localparam int unsigned BankDepth = Depth / NumBanks;
  localparam int unsigned CountW = $clog2(BankDepth + 1);

  logic write_bank;
  logic read_bank;
  logic [Width-1:0] first_data;
  logic [NumBanks-1:0] bank_push;
  logic [NumBanks-1:0][Width-1:0] bank_push_data;
  logic [NumBanks-1:0] bank_pop;
  logic [NumBanks-1:0][Width-1:0] bank_head;
  logic [NumBanks-1:0] bank_empty;
  logic [NumBanks-1:0] bank_full;

  // Waive the unused bank counts, because the full flags suffice and only the checker reads them.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [NumBanks-1:0][CountW-1:0] bank_count;
  /* verilator lint_on UNUSEDSIGNAL */

  if (Depth < NumBanks || Depth % NumBanks != 0) begin : gen_depth_check
    $error("arn_bridge_queue: Depth must be a nonzero multiple of two");
  end

  // Close up lone lane 1
  assign first_data = push[0] ? push_data[0] : push_data[1];

  // Alternate records between banks
  always_comb begin
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (write_bank == bank[0]) begin
        bank_push[bank] = |push;
        bank_push_data[bank] = first_data;
      end else begin
        bank_push[bank] = &push;
        bank_push_data[bank] = push_data[1];
      end
      bank_pop[bank] = pop && (read_bank == bank[0]);
    end
  end

  // Track write and read banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_bank <= 1'b0;
      read_bank  <= 1'b0;
    end else begin
      write_bank <= write_bank ^ (push[0] ^ push[1]);
      read_bank  <= read_bank ^ pop;
    end
  end

  // Bank FIFOs
  for (genvar bank = 0; bank < NumBanks; bank++) begin : gen_bank
    arn_fifo #(
        .Width(Width),
        .Depth(BankDepth)
    ) fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(bank_push[bank]),
        .push_data(bank_push_data[bank]),
        .pop(bank_pop[bank]),
        .head(bank_head[bank]),
        .empty(bank_empty[bank]),
        .full(bank_full[bank]),
        .count(bank_count[bank])
    );
  end

  // Read the oldest bank
  assign head = bank_head[read_bank];
  assign empty = bank_empty[read_bank];
  assign room_for_two = !bank_full[0] && !bank_full[1];

endmodule
