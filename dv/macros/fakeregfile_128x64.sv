// ASAP7 register file model, 128 x 64

module fakeregfile_128x64 (
    input logic wclk,
    input logic wen_in,
    input logic [6:0] waddr_in,
    input logic [63:0] wdata_in,
    input logic [63:0] wmask_in,
    input logic rclk,
    input logic ren_in,
    input logic [6:0] raddr_in,
    output logic [63:0] rdata_out
);

  logic [63:0] mem[128];
  int unsigned collisions;

  initial collisions = 0;

  // Write the enabled bits
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read, holding the output while ren_in is low
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

  // Count same-address read and write in one cycle. The model returns the old word, which the
  // LIB does not promise, so a nonzero count is a dependence to check.
  always @(posedge wclk) begin
    if (wen_in && ren_in && waddr_in == raddr_in) begin
      collisions <= collisions + 1;
    end
  end

  final begin
    if (collisions != 0) begin
      $display("%m: %0d same-address read and write cycles", collisions);
    end
  end

endmodule
