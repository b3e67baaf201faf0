// Bridge queue shape

module arn_formal_bridge_queue (
    input logic rst_n,
    input logic [1:0] count,
    input logic [1:0] read_ptr,
    input logic [1:0] write_ptr,
    input logic read_bank,
    input logic write_bank
);

  // Banks of one entry, filled in turn from the read bank
  always_comb begin
    if (rst_n) begin
      assert (read_ptr == '0);
      assert (write_ptr == '0);
      assert (count[read_bank] || !count[!read_bank]);
      assert (write_bank == (read_bank ^ count[0] ^ count[1]));
    end
  end

endmodule

// Hold every bridge queue to its shape
bind arn_bridge_queue arn_formal_bridge_queue queue_shape (
    .rst_n(rst_n),
    .count(bank_count),
    .read_ptr({gen_bank[1].fifo.read_ptr, gen_bank[0].fifo.read_ptr}),
    .write_ptr({gen_bank[1].fifo.write_ptr, gen_bank[0].fifo.write_ptr}),
    .read_bank(read_bank),
    .write_bank(write_bank)
);
