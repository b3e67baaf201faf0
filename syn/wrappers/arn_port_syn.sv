// Port synthesis wrapper

module arn_port_syn
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumRegulators = NUM_REGULATORS,
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    parameter int unsigned RxDepth = RX_DEPTH,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,

    // Link
    input logic rx_valid,
    output logic rx_ready,
    input logic [FLIT_W-1:0] rx_flit,
    output logic rx_credit_return,
    output logic tx_valid,
    input logic tx_ready,
    output logic [FLIT_W-1:0] tx_flit,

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
    input window_t [NumWindows-1:0] window,
    input logic [NumWindows-1:0][PAGE_W-1:0] window_keep,
    input logic translate_enable,
    input region_t [NumRegions-1:0] region,
    input ident_t ident,
    input logic [EPOCH_W-1:0] table_epoch,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1,
    input logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,
    output logic [NUM_EPOCHS-1:0] epoch_busy,

    // Regulator registers
    input logic rate_read,
    input logic rate_write,
    input logic [APB_ADDR_W-1:0] rate_addr,
    input logic [APB_DATA_W-1:0] rate_wdata,
    input logic [APB_STRB_W-1:0] rate_wstrb,
    output logic [APB_DATA_W-1:0] rate_rdata,
    output logic rate_error,
    input logic refusal_clear,

    // Boundary events
    output logic [1:0] viol_valid,
    output viol_t [1:0] viol_record,
    output stat_event_t stat_event
);

  arn_flit_if link_rx ();
  arn_flit_if link_tx ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_table_if #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows)
  ) table_bus ();
  arn_viol_if viol ();
  arn_cfg_if rate_cfg ();

  // Link
  assign link_rx.valid = rx_valid;
  assign link_rx.flit = rx_flit;
  assign rx_ready = link_rx.ready;
  assign tx_valid = link_tx.valid;
  assign tx_flit = link_tx.flit;
  assign link_tx.ready = tx_ready;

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

  // Table, with only this port's identity and enable driven
  assign table_bus.window = window;
  assign table_bus.window_keep = window_keep;
  assign table_bus.region = region;
  assign table_bus.epoch = table_epoch;
  assign table_bus.priority_stage1 = priority_stage1;
  assign table_bus.order_stage1 = order_stage1;

  // Tie off the epochs that only the checkers read
  assign table_bus.region_epoch = '0;
  assign table_bus.stage1_epoch = '0;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_ident
    assign table_bus.ident[p] = (p == PortIndex) ? ident : '0;
    assign table_bus.translate_enable[p] = (p == PortIndex) ? translate_enable : 1'b0;
  end

  assign rate_cfg.read = rate_read;
  assign rate_cfg.write = rate_write;
  assign rate_cfg.addr = rate_addr;
  assign rate_cfg.wdata = rate_wdata;
  assign rate_cfg.wstrb = rate_wstrb;
  assign rate_rdata = rate_cfg.rdata;
  assign rate_error = rate_cfg.error;

  assign viol_valid = viol.valid;
  assign viol_record = viol.record;

  arn_port #(
      .PortIndex(PortIndex),
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumRegulators(NumRegulators),
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow),
      .RxDepth(RxDepth),
      .WdbDepth(WdbDepth),
      .DqDepth(DqDepth)
  ) port_inst (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(rx_credit_return),
      .link_tx(link_tx),
      .axi(axi),
      .table_in(table_bus),
      .rate_cfg(rate_cfg),
      .refusal_clear(refusal_clear),
      .epoch_busy(epoch_busy),
      .viol(viol),
      .stat_event(stat_event)
  );

endmodule
