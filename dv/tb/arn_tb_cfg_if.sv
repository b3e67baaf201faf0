// APB4, reset and interrupt testbench interface

interface arn_tb_cfg_if
  import arn_pkg::*;
(
    input logic clk
);

  logic rst_n;
  logic rst_req;
  logic [63:0] cycle;

  logic psel;
  logic penable;
  logic pwrite;
  logic [APB_ADDR_W-1:0] paddr;
  logic [APB_DATA_W-1:0] pwdata;
  logic [APB_STRB_W-1:0] pstrb;
  logic [2:0] pprot;
  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;

  logic irq;

  clocking cb @(posedge clk);
    input rst_n;
    input cycle;
    input prdata;
    input pready;
    input pslverr;
    input irq;
    output rst_req;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
  endclocking

  // APB signals as sampled at the edge, for monitors
  clocking mon @(posedge clk);
    input rst_n;
    input cycle;
    input psel;
    input penable;
    input pwrite;
    input paddr;
    input pwdata;
    input pstrb;
    input prdata;
    input pready;
    input pslverr;
  endclocking

endinterface
