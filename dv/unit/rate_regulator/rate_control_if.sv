// Rate regulator testbench clock, reset and clear

interface rate_control_if (
    input logic clk
);

  logic rst_n;
  logic clear_refusals;

endinterface
