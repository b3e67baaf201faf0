// 2R2W slot RAM

module arn_merger_slot_ram #(
    parameter  int unsigned Width        = 32,
    parameter  int unsigned Depth        = 2048,
    parameter  bit          ParityBanked = 1'b0,
    localparam int unsigned AddrW        = (Depth > 1) ? $clog2(Depth) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] write_enable,
    input logic [1:0][AddrW-1:0] write_addr,
    input logic [1:0][Width-1:0] write_data,
    input logic [1:0] read_enable,
    input logic [1:0][AddrW-1:0] read_addr,
    output logic [1:0][Width-1:0] read_data
);

  if (ParityBanked) begin : g_parity
    // The two writes of one cycle must have opposite address parity, which gives each parity
    // bank a single writer.
    localparam int unsigned BankDepth = Depth / 2;
    localparam int unsigned BankAddrW = AddrW - 1;

    logic [1:0] bank_write_enable;
    logic [1:0][BankAddrW-1:0] bank_write_addr;
    logic [1:0][Width-1:0] bank_write_data;
    logic [1:0] read_bank;
    logic [1:0][1:0][Width-1:0] bank_data;

    // Check the depth
    if (Depth < 4 || Depth % 2 != 0) begin : g_depth_check
      $error("arn_merger_slot_ram: a parity-banked RAM needs an even depth of 4 or more");
    end

    // Steer writes by parity
    always_comb begin
      bank_write_enable = '0;
      bank_write_addr   = '0;
      bank_write_data   = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (write_enable[lane]) begin
          bank_write_enable[write_addr[lane][0]] = 1'b1;
          bank_write_addr[write_addr[lane][0]]   = write_addr[lane][AddrW-1:1];
          bank_write_data[write_addr[lane][0]]   = write_data[lane];
        end
      end
    end

    // Register the read bank
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        read_bank <= '0;
      end else begin
        for (int port = 0; port < 2; port++) begin
          if (read_enable[port]) begin
            read_bank[port] <= read_addr[port][0];
          end
        end
      end
    end

    // Copy each bank per port
    for (genvar bank = 0; bank < 2; bank++) begin : g_bank
      for (genvar port = 0; port < 2; port++) begin : g_copy
        arn_ram_1r1w #(
            .Width(Width),
            .Depth(BankDepth)
        ) copy (
            .clk(clk),
            .write_enable(bank_write_enable[bank]),
            .write_addr(bank_write_addr[bank]),
            .write_data(bank_write_data[bank]),
            .read_enable(read_enable[port] && (read_addr[port][0] == 1'(bank))),
            .read_addr(read_addr[port][AddrW-1:1]),
            .read_data(bank_data[bank][port])
        );
      end
    end

    // Select the read bank
    for (genvar port = 0; port < 2; port++) begin : g_read
      assign read_data[port] = bank_data[read_bank[port]][port];
    end
  end else begin : g_lane
    // Bank by write lane, because two tails of one cycle can share a parity
    arn_merger_lane_ram #(
        .Width(Width),
        .Depth(Depth)
    ) lane_ram (
        .clk(clk),
        .rst_n(rst_n),
        .write_enable(write_enable),
        .write_addr(write_addr),
        .write_data(write_data),
        .read_enable(read_enable),
        .read_addr(read_addr),
        .read_data(read_data)
    );
  end

endmodule
