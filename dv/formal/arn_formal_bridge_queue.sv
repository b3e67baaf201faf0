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
