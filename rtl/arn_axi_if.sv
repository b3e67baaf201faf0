// AXI5 manager channels

interface arn_axi_if
  import arn_pkg::*;
#(
    parameter int unsigned IdW = $clog2(NUM_TAGS)
);

  // Read address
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

  // Write address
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

  // Write data
  logic wvalid;
  logic wready;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_STRB_W-1:0] wstrb;
  logic wlast;

  // Read data
  logic rvalid;
  logic rready;
  logic [IdW-1:0] rid;
  logic [AXI_DATA_W-1:0] rdata;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;

  // Write response
  logic bvalid;
  logic bready;
  logic [IdW-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;

  modport manager(
      output arvalid,
      input arready,
      output arid,
      output araddr,
      output arlen,
      output arsize,
      output arburst,
      output arcache,
      output arprot,
      output arqos,
      output awvalid,
      input awready,
      output awid,
      output awaddr,
      output awlen,
      output awsize,
      output awburst,
      output awcache,
      output awprot,
      output awqos,
      output awatop,
      output wvalid,
      input wready,
      output wdata,
      output wstrb,
      output wlast,
      input rvalid,
      output rready,
      input rid,
      input rdata,
      input rresp,
      input rlast,
      input bvalid,
      output bready,
      input bid,
      input bresp
  );

  modport subordinate(
      input arvalid,
      output arready,
      input arid,
      input araddr,
      input arlen,
      input arsize,
      input arburst,
      input arcache,
      input arprot,
      input arqos,
      input awvalid,
      output awready,
      input awid,
      input awaddr,
      input awlen,
      input awsize,
      input awburst,
      input awcache,
      input awprot,
      input awqos,
      input awatop,
      input wvalid,
      output wready,
      input wdata,
      input wstrb,
      input wlast,
      output rvalid,
      input rready,
      output rid,
      output rdata,
      output rresp,
      output rlast,
      output bvalid,
      input bready,
      output bid,
      output bresp
  );

endinterface
