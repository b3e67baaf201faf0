// AXI5 subordinate testbench interface

interface arn_tb_axi_if
  import arn_pkg::*;
(
    input logic clk
);

  // Wide enough for any NumTags, the top zero-extends
  localparam int unsigned IdW = 16;

  logic rst_n;
  logic rst_req;
  logic [63:0] cycle;

  logic arvalid;
  logic arready;
  logic [IdW-1:0] arid;
  logic [AXI_ADDR_W-1:0] araddr;
  logic [AXI_LEN_W-1:0] arlen;
  logic [AXI_SIZE_W-1:0] arsize;
  logic [AXI_BURST_W-1:0] arburst;
  logic [CACHE_W-1:0] arcache;
  logic [AXI_PROT_W-1:0] arprot;
  logic [QOS_W-1:0] arqos;

  logic awvalid;
  logic awready;
  logic [IdW-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [AXI_LEN_W-1:0] awlen;
  logic [AXI_SIZE_W-1:0] awsize;
  logic [AXI_BURST_W-1:0] awburst;
  logic [CACHE_W-1:0] awcache;
  logic [AXI_PROT_W-1:0] awprot;
  logic [QOS_W-1:0] awqos;
  logic [AXI_ATOP_W-1:0] awatop;

  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;

  logic rvalid;
  logic rready;
  logic [IdW-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;

  logic bvalid;
  logic bready;
  logic [IdW-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;

  clocking cb @(posedge clk);
    input rst_n;
    input rst_req;
    input cycle;
    input arvalid;
    input arid;
    input araddr;
    input arlen;
    input arsize;
    input arburst;
    input arcache;
    input arprot;
    input arqos;
    input awvalid;
    input awid;
    input awaddr;
    input awlen;
    input awsize;
    input awburst;
    input awcache;
    input awprot;
    input awqos;
    input awatop;
    input wvalid;
    input wdata;
    input wstrb;
    input wlast;
    input rready;
    input bready;
    output arready;
    output awready;
    output wready;
    output rvalid;
    output rid;
    output rdata;
    output rresp;
    output rlast;
    output bvalid;
    output bid;
    output bresp;
  endclocking

endinterface
