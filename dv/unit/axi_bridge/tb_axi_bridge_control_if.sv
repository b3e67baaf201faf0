// Bridge testbench clock and reset

interface tb_axi_bridge_control_if (
    input logic clk
);

  logic rst_n;

endinterface
