// Equivalence probe

module arn_equiv_probe #(
    parameter bit HeldInverted = 1'b0,
    parameter bit SampledInverted = 1'b0,
    parameter bit ResetChanged = 1'b0,
    parameter bit EnableChanged = 1'b0,
    parameter bit GatedInverted = 1'b0
) (
    input  logic clk,
    input  logic rst_n,
    input  logic enable,
    input  logic data,
    output logic held,
    output logic sampled,
    output logic gated
);

  // Hold data while enabled
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= ResetChanged;
    end else if (enable ^ EnableChanged) begin
      held <= data ^ HeldInverted;
    end
  end

  // Sample data every cycle
  always_ff @(posedge clk) begin
    sampled <= data ^ SampledInverted;
  end

  assign gated = (data && enable) ^ GatedInverted;

endmodule
