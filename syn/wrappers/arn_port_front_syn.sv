// Port without its response merger, synthesis wrapper

module arn_port_front_syn
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned RxDepth = RX_DEPTH,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    // Link
    input logic rx_valid,
    output logic rx_ready,
    input logic [FLIT_W-1:0] rx_flit,
    output logic rx_credit_return,

    // AXI5 read address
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

    // AXI5 write address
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

    // AXI5 write data
    output logic m_axi_wvalid,
    input logic m_axi_wready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic m_axi_wlast,

    // AXI5 read data
    input logic m_axi_rvalid,
    output logic m_axi_rready,
    input logic [TagW-1:0] m_axi_rid,
    input logic [AXI_DATA_W-1:0] m_axi_rdata,
    input logic [AXI_RESP_W-1:0] m_axi_rresp,
    input logic m_axi_rlast,

    // AXI5 write response
    input logic m_axi_bvalid,
    output logic m_axi_bready,
    input logic [TagW-1:0] m_axi_bid,
    input logic [AXI_RESP_W-1:0] m_axi_bresp,

    // Active table
    input region_t [NumRegions-1:0] region,
    input ident_t ident,
    input logic [EPOCH_W-1:0] table_epoch,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1,
    input logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,
    output logic [NUM_EPOCHS-1:0] epoch_busy,


    // Response merger
    output logic [1:0] alloc_valid,
    output logic [1:0] alloc_fault,
    output logic [1:0][IndexW-1:0] alloc_index,
    output logic [1:0] alloc_ordered,
    output logic [1:0][SRC_W-1:0] alloc_source_id,
    output logic [1:0][STREAM_W-1:0] alloc_stream,
    output logic [1:0][RTAG_W-1:0] alloc_rtag,
    output opcode_e [1:0] alloc_opcode,
    output status_e [1:0] alloc_status,
    output reason_e [1:0] alloc_reason,
    output logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    output logic [1:0][EPOCH_W-1:0] alloc_epoch,
    output logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    input logic alloc_ready,

    output logic [1:0] done_valid,
    output logic [1:0][TagW-1:0] done_tag,
    output status_e [1:0] done_status,
    output reason_e [1:0] done_reason,
    output logic done_data_valid,
    output logic [LineIdxW-1:0] done_data_line,
    output logic [AXI_DATA_W-1:0] done_data,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,

    input logic [1:0] uncount_valid,
    input logic [1:0][EPOCH_W-1:0] uncount_epoch
);

  arn_flit_if link_rx ();
  arn_flit_if header_flit ();
  arn_flit_if data_flit ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_table_if #(.NumRegions(NumRegions)) table_bus ();
  arn_req_if request ();
  arn_dec_if decision ();
  arn_epoch_if epoch ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();
  arn_alloc_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) alloc ();
  arn_done_if #(
      .TagW(TagW),
      .LineIdxW(LineIdxW)
  ) done ();
  arn_retire_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) retire ();

  // Link
  assign link_rx.valid = rx_valid;
  assign link_rx.flit = rx_flit;
  assign rx_ready = link_rx.ready;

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

  // Table, with only this port's identity driven
  assign table_bus.region = region;
  assign table_bus.epoch = table_epoch;
  assign table_bus.priority_stage1 = priority_stage1;
  assign table_bus.order_stage1 = order_stage1;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ident
    assign table_bus.ident[p] = (p == PortIndex) ? ident : '0;
  end

  // Allocations
  assign alloc_valid = alloc.valid;
  assign alloc_fault = alloc.fault;
  assign alloc_index = alloc.index;
  assign alloc_ordered = alloc.ordered;
  assign alloc_source_id = alloc.source_id;
  assign alloc_stream = alloc.stream;
  assign alloc_rtag = alloc.rtag;
  assign alloc_opcode = alloc.opcode;
  assign alloc_status = alloc.status;
  assign alloc_reason = alloc.reason;
  assign alloc_dcount = alloc.dcount;
  assign alloc_epoch = alloc.epoch;
  assign alloc_line = alloc.line;
  assign alloc.ready = alloc_ready;

  // Fabric completions
  assign done_valid = done.valid;
  assign done_tag = done.tag;
  assign done_status = done.status;
  assign done_reason = done.reason;
  assign done_data_valid = done.data_valid;
  assign done_data_line = done.data_line;
  assign done_data = done.data;

  // Retirement and epoch release
  assign retire.tag_valid = retire_tag_valid;
  assign retire.tag = retire_tag;
  assign retire.fault_valid = retire_fault_valid;
  assign retire.fault = retire_fault;
  assign retire.line_valid = retire_line_valid;
  assign retire.line = retire_line;
  assign epoch.uncount_valid = uncount_valid;
  assign epoch.uncount_epoch = uncount_epoch;

  assign epoch_busy = epoch.busy;

  // Units of the port ahead of the merger, connected as in the port
  arn_flit_rx #(
      .RxDepth(RxDepth)
  ) flit_rx (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(rx_credit_return),
      .header_out(header_flit),
      .data_out(data_flit)
  );

  arn_hdr_unpack #(
      .DqDepth(DqDepth)
  ) hdr_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .header_in(header_flit),
      .dq_credit(decision),
      .req_out(request)
  );

  arn_range_matcher #(
      .PortIndex (PortIndex),
      .NumRegions(NumRegions)
  ) range_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch),
      .dec_out(decision)
  );

  arn_req_tracker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .DqDepth(DqDepth)
  ) req_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .dec_in(decision),
      .issue(issue),
      .fabric_rsp(fabric_rsp),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch(epoch)
  );

  arn_axi_bridge #(
      .NumTags (NumTags),
      .WdbDepth(WdbDepth)
  ) axi_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(data_flit),
      .issue(issue),
      .axi(axi),
      .fabric_rsp(fabric_rsp)
  );

endmodule
