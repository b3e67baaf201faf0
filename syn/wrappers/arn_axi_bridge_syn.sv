// AXI5 bridge synthesis wrapper

module arn_axi_bridge_syn
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,

    input logic data_valid,
    output logic data_ready,
    input logic [FLIT_W-1:0] data_flit,

    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input logic [1:0][TagW-1:0] issue_tag,
    input req_t [1:0] issue_req,
    output logic issue_ready,

    output logic m_axi_arvalid,
    input logic m_axi_arready,
    output logic [TagW-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [AXI_LEN_W-1:0] m_axi_arlen,
    output logic [AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [AXI_BURST_W-1:0] m_axi_arburst,
    output logic [CACHE_W-1:0] m_axi_arcache,
    output logic [AXI_PROT_W-1:0] m_axi_arprot,
    output logic [QOS_W-1:0] m_axi_arqos,

    output logic m_axi_awvalid,
    input logic m_axi_awready,
    output logic [TagW-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [AXI_LEN_W-1:0] m_axi_awlen,
    output logic [AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [AXI_BURST_W-1:0] m_axi_awburst,
    output logic [CACHE_W-1:0] m_axi_awcache,
    output logic [AXI_PROT_W-1:0] m_axi_awprot,
    output logic [QOS_W-1:0] m_axi_awqos,
    output logic [AXI_ATOP_W-1:0] m_axi_awatop,

    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,

    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [TagW-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [AXI_RESP_W-1:0] m_axi_rresp,
    input logic m_axi_rlast,

    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [TagW-1:0] m_axi_bid,
    input logic [AXI_RESP_W-1:0] m_axi_bresp,

    output logic r_valid,
    output logic [TagW-1:0] r_tag,
    output logic [AXI_DATA_W-1:0] r_data,
    output axi_resp_e r_resp,
    output logic r_last,
    output logic b_valid,
    output logic [TagW-1:0] b_tag,
    output axi_resp_e b_resp
);

  arn_flit_if data_in ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();

  // Write data flits
  assign data_in.valid = data_valid;
  assign data_in.flit = data_flit;
  assign data_ready = data_in.ready;

  // Issue from the tracker
  assign issue.valid = issue_valid;
  assign issue.permit = issue_permit;
  assign issue.tag = issue_tag;
  assign issue.req = issue_req;
  assign issue_ready = issue.ready;

  // AXI manager
  assign m_axi_arvalid = axi.arvalid;
  assign axi.arready = m_axi_arready;
  assign m_axi_arid = axi.arid;
  assign m_axi_araddr = axi.araddr;
  assign m_axi_arlen = axi.arlen;
  assign m_axi_arsize = axi.arsize;
  assign m_axi_arburst = axi.arburst;
  assign m_axi_arcache = axi.arcache;
  assign m_axi_arprot = axi.arprot;
  assign m_axi_arqos = axi.arqos;

  assign m_axi_awvalid = axi.awvalid;
  assign axi.awready = m_axi_awready;
  assign m_axi_awid = axi.awid;
  assign m_axi_awaddr = axi.awaddr;
  assign m_axi_awlen = axi.awlen;
  assign m_axi_awsize = axi.awsize;
  assign m_axi_awburst = axi.awburst;
  assign m_axi_awcache = axi.awcache;
  assign m_axi_awprot = axi.awprot;
  assign m_axi_awqos = axi.awqos;
  assign m_axi_awatop = axi.awatop;

  assign m_axi_wvalid = axi.wvalid;
  assign axi.wready = m_axi_wready;
  assign m_axi_wdata = axi.wdata;
  assign m_axi_wstrb = axi.wstrb;
  assign m_axi_wlast = axi.wlast;

  assign axi.rvalid = m_axi_rvalid;
  assign m_axi_rready = axi.rready;
  assign axi.rid = m_axi_rid;
  assign axi.rdata = m_axi_rdata;
  assign axi.rresp = m_axi_rresp;
  assign axi.rlast = m_axi_rlast;

  assign axi.bvalid = m_axi_bvalid;
  assign m_axi_bready = axi.bready;
  assign axi.bid = m_axi_bid;
  assign axi.bresp = m_axi_bresp;

  // Fabric responses to the tracker
  assign r_valid = fabric_rsp.r_valid;
  assign r_tag = fabric_rsp.r_tag;
  assign r_data = fabric_rsp.r_data;
  assign r_resp = fabric_rsp.r_resp;
  assign r_last = fabric_rsp.r_last;
  assign b_valid = fabric_rsp.b_valid;
  assign b_tag = fabric_rsp.b_tag;
  assign b_resp = fabric_rsp.b_resp;

  arn_axi_bridge #(
      .NumTags (NumTags),
      .WdbDepth(WdbDepth)
  ) axi_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(data_in),
      .issue(issue),
      .axi(axi),
      .fabric_rsp(fabric_rsp)
  );

endmodule
