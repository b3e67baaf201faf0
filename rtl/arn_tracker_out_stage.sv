// Tracker output register with skid

module arn_tracker_out_stage #(
    parameter int unsigned Width = 8
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic [Width-1:0] in_data,
    output logic in_room,

    output logic out_valid,
    output logic [Width-1:0] out_data,
    input logic out_ready
);

  logic skid_valid;
  logic [Width-1:0] skid_data;
  logic out_free;

  // Take the room flag from a flop to keep out_ready out of the producer logic
  assign in_room  = !skid_valid;
  assign out_free = !out_valid || out_ready;

  // Track occupancy
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid  <= 1'b0;
      skid_valid <= 1'b0;
    end else if (out_free) begin
      out_valid  <= skid_valid || in_valid;
      skid_valid <= 1'b0;
    end else if (in_valid) begin
      skid_valid <= 1'b1;
    end
  end

  // Load the payload
  always_ff @(posedge clk) begin
    if (out_free) begin
      out_data <= skid_valid ? skid_data : in_data;
    end
    if (!out_free && in_valid) begin
      skid_data <= in_data;
    end
  end

endmodule
