// Link port testbench interface

interface arn_tb_link_if
  import arn_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic rst_req;
  logic [63:0] cycle;

  logic rx_valid;
  logic rx_ready;
  logic [FLIT_W-1:0] rx_flit;
  logic rx_credit_return;

  logic tx_valid;
  logic tx_ready;
  logic [FLIT_W-1:0] tx_flit;

  clocking cb @(posedge clk);
    input rst_n;
    input rst_req;
    input cycle;
    input rx_ready;
    input rx_credit_return;
    input tx_valid;
    input tx_flit;
    output rx_valid;
    output rx_flit;
    output tx_ready;
  endclocking

  // Port signals as sampled at the edge, for monitors
  clocking mon @(posedge clk);
    input rst_n;
    input cycle;
    input rx_valid;
    input rx_ready;
    input rx_flit;
    input rx_credit_return;
    input tx_valid;
    input tx_ready;
    input tx_flit;
  endclocking

endinterface
