// Arnsberg-FW four-port firewall

module arn_firewall
  import arn_pkg::*;
#(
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
    localparam int unsigned NumPorts = NUM_PORTS,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned PortSelW = $clog2(NumPorts)
) (
    input logic clk,
    input logic rst_n,

    // Link request flits
    input logic [NumPorts-1:0] rx_valid,
    output logic [NumPorts-1:0] rx_ready,
    input logic [NumPorts-1:0][FLIT_W-1:0] rx_flit,
    output logic [NumPorts-1:0] rx_credit_return,

    // Link response flits
    output logic [NumPorts-1:0] tx_valid,
    input logic [NumPorts-1:0] tx_ready,
    output logic [NumPorts-1:0][FLIT_W-1:0] tx_flit,

    // AXI5 read address
    output logic [NumPorts-1:0] m_axi_arvalid,
    input logic [NumPorts-1:0] m_axi_arready,
    output logic [NumPorts-1:0][TagW-1:0] m_axi_arid,
    output logic [NumPorts-1:0][AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [NumPorts-1:0][AXI_LEN_W-1:0] m_axi_arlen,
    output logic [NumPorts-1:0][AXI_SIZE_W-1:0] m_axi_arsize,
    output logic [NumPorts-1:0][AXI_BURST_W-1:0] m_axi_arburst,
    output logic [NumPorts-1:0][CACHE_W-1:0] m_axi_arcache,
    output logic [NumPorts-1:0][AXI_PROT_W-1:0] m_axi_arprot,
    output logic [NumPorts-1:0][QOS_W-1:0] m_axi_arqos,

    // AXI5 write address
    output logic [NumPorts-1:0] m_axi_awvalid,
    input logic [NumPorts-1:0] m_axi_awready,
    output logic [NumPorts-1:0][TagW-1:0] m_axi_awid,
    output logic [NumPorts-1:0][AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [NumPorts-1:0][AXI_LEN_W-1:0] m_axi_awlen,
    output logic [NumPorts-1:0][AXI_SIZE_W-1:0] m_axi_awsize,
    output logic [NumPorts-1:0][AXI_BURST_W-1:0] m_axi_awburst,
    output logic [NumPorts-1:0][CACHE_W-1:0] m_axi_awcache,
    output logic [NumPorts-1:0][AXI_PROT_W-1:0] m_axi_awprot,
    output logic [NumPorts-1:0][QOS_W-1:0] m_axi_awqos,
    output logic [NumPorts-1:0][AXI_ATOP_W-1:0] m_axi_awatop,

    // AXI5 write data
    output logic [NumPorts-1:0] m_axi_wvalid,
    input logic [NumPorts-1:0] m_axi_wready,
    output logic [NumPorts-1:0][AXI_DATA_W-1:0] m_axi_wdata,
    output logic [NumPorts-1:0][AXI_STRB_W-1:0] m_axi_wstrb,
    output logic [NumPorts-1:0] m_axi_wlast,

    // AXI5 read data
    input logic [NumPorts-1:0] m_axi_rvalid,
    output logic [NumPorts-1:0] m_axi_rready,
    input logic [NumPorts-1:0][TagW-1:0] m_axi_rid,
    input logic [NumPorts-1:0][AXI_DATA_W-1:0] m_axi_rdata,
    input logic [NumPorts-1:0][AXI_RESP_W-1:0] m_axi_rresp,
    input logic [NumPorts-1:0] m_axi_rlast,

    // AXI5 write response
    input logic [NumPorts-1:0] m_axi_bvalid,
    output logic [NumPorts-1:0] m_axi_bready,
    input logic [NumPorts-1:0][TagW-1:0] m_axi_bid,
    input logic [NumPorts-1:0][AXI_RESP_W-1:0] m_axi_bresp,

    // APB4 configuration
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:0] paddr,
    input logic [APB_DATA_W-1:0] pwdata,
    input logic [APB_STRB_W-1:0] pstrb,
    input logic [2:0] pprot,
    output logic [APB_DATA_W-1:0] prdata,
    output logic pready,
    output logic pslverr,

    output logic irq
);

  arn_table_if #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumPorts  (NumPorts)
  ) table_bus ();
  arn_apb_if apb ();
  arn_cfg_if table_cfg ();
  arn_cfg_if rate_cfg ();
  arn_cfg_if port_rate_cfg[NumPorts] ();
  arn_log_if log ();
  arn_stats_if stats ();
  arn_viol_if viol[NumPorts] ();

  stat_event_t [NumPorts-1:0] stat_event;

  logic [NumPorts-1:0][NUM_EPOCHS-1:0] epoch_busy;
  logic commit_accepted;
  logic commit_drained;

  localparam int unsigned RatePortLsb = 9;

  logic [PortSelW-1:0] rate_port;
  logic [PortSelW-1:0] rate_read_port;
  logic [NumPorts-1:0][APB_DATA_W-1:0] rate_rdata;
  logic [NumPorts-1:0] rate_error;

  // Configuration
  assign apb.psel = psel;
  assign apb.penable = penable;
  assign apb.pwrite = pwrite;
  assign apb.paddr = paddr;
  assign apb.pwdata = pwdata;
  assign apb.pstrb = pstrb;
  assign apb.pprot = pprot;
  assign prdata = apb.prdata;
  assign pready = apb.pready;
  assign pslverr = apb.pslverr;

  arn_regs #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumRegulators(NumRegulators),
      .NumPorts(NumPorts)
  ) regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .table_cfg(table_cfg),
      .rate_cfg(rate_cfg),
      .log(log),
      .stats(stats),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained),
      .irq(irq)
  );

  arn_region_table #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumPorts  (NumPorts)
  ) region_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(table_cfg),
      .table_out(table_bus),
      .epoch_busy(epoch_busy),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained)
  );

  // Shared logger and counters
  arn_viol_logger #(
      .NumPorts(NumPorts)
  ) viol_logger (
      .clk(clk),
      .rst_n(rst_n),
      .viol(viol),
      .log(log)
  );

  arn_stats #(
      .NumPorts(NumPorts)
  ) stats_counters (
      .clk(clk),
      .rst_n(rst_n),
      .stat_event(stat_event),
      .stats(stats)
  );

  // Steer the regulator window by port
  assign rate_port = rate_cfg.addr[RatePortLsb+:PortSelW];

  // Hold the port of a read, because its completer returns the data in the next cycle.
  always_ff @(posedge clk) begin
    if (rate_cfg.read) begin
      rate_read_port <= rate_port;
    end
  end

  // Answer from the addressed port
  assign rate_cfg.rdata = rate_rdata[rate_read_port];
  assign rate_cfg.error = rate_error[rate_port];

  // Ports
  for (genvar port = 0; port < NumPorts; port++) begin : g_port
    arn_flit_if link_rx ();
    arn_flit_if link_tx ();
    arn_axi_if #(.IdW(TagW)) axi ();

    assign link_rx.valid = rx_valid[port];
    assign link_rx.flit = rx_flit[port];
    assign rx_ready[port] = link_rx.ready;

    assign tx_valid[port] = link_tx.valid;
    assign tx_flit[port] = link_tx.flit;
    assign link_tx.ready = tx_ready[port];

    assign m_axi_arvalid[port] = axi.arvalid;
    assign axi.arready = m_axi_arready[port];
    assign m_axi_arid[port] = axi.arid;
    assign m_axi_araddr[port] = axi.araddr;
    assign m_axi_arlen[port] = axi.arlen;
    assign m_axi_arsize[port] = axi.arsize;
    assign m_axi_arburst[port] = axi.arburst;
    assign m_axi_arcache[port] = axi.arcache;
    assign m_axi_arprot[port] = axi.arprot;
    assign m_axi_arqos[port] = axi.arqos;

    assign m_axi_awvalid[port] = axi.awvalid;
    assign axi.awready = m_axi_awready[port];
    assign m_axi_awid[port] = axi.awid;
    assign m_axi_awaddr[port] = axi.awaddr;
    assign m_axi_awlen[port] = axi.awlen;
    assign m_axi_awsize[port] = axi.awsize;
    assign m_axi_awburst[port] = axi.awburst;
    assign m_axi_awcache[port] = axi.awcache;
    assign m_axi_awprot[port] = axi.awprot;
    assign m_axi_awqos[port] = axi.awqos;
    assign m_axi_awatop[port] = axi.awatop;

    assign m_axi_wvalid[port] = axi.wvalid;
    assign axi.wready = m_axi_wready[port];
    assign m_axi_wdata[port] = axi.wdata;
    assign m_axi_wstrb[port] = axi.wstrb;
    assign m_axi_wlast[port] = axi.wlast;

    assign axi.rvalid = m_axi_rvalid[port];
    assign m_axi_rready[port] = axi.rready;
    assign axi.rid = m_axi_rid[port];
    assign axi.rdata = m_axi_rdata[port];
    assign axi.rresp = m_axi_rresp[port];
    assign axi.rlast = m_axi_rlast[port];

    assign axi.bvalid = m_axi_bvalid[port];
    assign m_axi_bready[port] = axi.bready;
    assign axi.bid = m_axi_bid[port];
    assign axi.bresp = m_axi_bresp[port];

    // Regulator window of the port
    assign port_rate_cfg[port].read = rate_cfg.read && rate_port == PortSelW'(port);
    assign port_rate_cfg[port].write = rate_cfg.write && rate_port == PortSelW'(port);
    assign port_rate_cfg[port].addr = rate_cfg.addr;
    assign port_rate_cfg[port].wdata = rate_cfg.wdata;
    assign port_rate_cfg[port].wstrb = rate_cfg.wstrb;
    assign rate_rdata[port] = port_rate_cfg[port].rdata;
    assign rate_error[port] = port_rate_cfg[port].error;

    arn_port #(
        .PortIndex(port),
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
        .credit_return(rx_credit_return[port]),
        .link_tx(link_tx),
        .axi(axi),
        .table_in(table_bus),
        .rate_cfg(port_rate_cfg[port]),
        .refusal_clear(stats.clear),
        .epoch_busy(epoch_busy[port]),
        .viol(viol[port]),
        .stat_event(stat_event[port])
    );
  end

endmodule
