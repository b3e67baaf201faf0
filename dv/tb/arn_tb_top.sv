// Arnsberg-FW top-level testbench

module arn_tb_top;
  import arn_pkg::*;
  import arn_tb_pkg::*;

  parameter int unsigned NumRegions = NUM_REGIONS;
  parameter int unsigned NumWindows = NUM_WINDOWS;
  parameter int unsigned NumRegulators = NUM_REGULATORS;
  parameter int unsigned NumTags = NUM_TAGS;
  parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS;
  parameter int unsigned NumReadLines = NUM_READ_LINES;
  parameter int unsigned NumOrderSets = NUM_ORDER_SETS;
  parameter int unsigned NumOrderWays = NUM_ORDER_WAYS;
  parameter int unsigned RxDepth = RX_DEPTH;
  parameter int unsigned WdbDepth = WDB_DEPTH;
  parameter int unsigned DqDepth = DQ_DEPTH;

  localparam int unsigned NumPorts = NUM_PORTS;
  localparam int unsigned TagW = $clog2(NumTags);

  // Clock, cycle count and reset
  logic clk;
  logic rst_n;
  logic [63:0] cycle;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  initial cycle = '0;
  always @(posedge clk) cycle <= cycle + 64'd1;

  // Testbench interfaces
  arn_tb_cfg_if cfg (.clk(clk));
  arn_tb_link_if link[NumPorts] (.clk(clk));
  arn_tb_axi_if axi[NumPorts] (.clk(clk));
  arn_tb_probe_if probe (.clk(clk));

  // The test requests reset one cycle ahead, so every driver knows the next cycle's reset
  initial cfg.rst_req = 1'b0;
  initial rst_n = 1'b0;
  always @(posedge clk) rst_n <= cfg.rst_req;

  // Flops reset at the first edge with rst_n low, so reset values are checked from the next one
  logic reset_taken;
  initial reset_taken = 1'b0;
  always @(posedge clk) reset_taken <= !rst_n;

  assign cfg.rst_n = rst_n;
  assign cfg.cycle = cycle;

  // Flat DUT ports
  logic [NumPorts-1:0] rx_valid;
  logic [NumPorts-1:0] rx_ready;
  logic [NumPorts-1:0][FLIT_W-1:0] rx_flit;
  logic [NumPorts-1:0] rx_credit_return;
  logic [NumPorts-1:0] tx_valid;
  logic [NumPorts-1:0] tx_ready;
  logic [NumPorts-1:0][FLIT_W-1:0] tx_flit;
  logic [NumPorts-1:0] m_axi_arvalid;
  logic [NumPorts-1:0] m_axi_arready;
  logic [NumPorts-1:0][TagW-1:0] m_axi_arid;
  logic [NumPorts-1:0][AXI_ADDR_W-1:0] m_axi_araddr;
  logic [NumPorts-1:0][AXI_LEN_W-1:0] m_axi_arlen;
  logic [NumPorts-1:0][AXI_SIZE_W-1:0] m_axi_arsize;
  logic [NumPorts-1:0][AXI_BURST_W-1:0] m_axi_arburst;
  logic [NumPorts-1:0][CACHE_W-1:0] m_axi_arcache;
  logic [NumPorts-1:0][AXI_PROT_W-1:0] m_axi_arprot;
  logic [NumPorts-1:0][QOS_W-1:0] m_axi_arqos;
  logic [NumPorts-1:0] m_axi_awvalid;
  logic [NumPorts-1:0] m_axi_awready;
  logic [NumPorts-1:0][TagW-1:0] m_axi_awid;
  logic [NumPorts-1:0][AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [NumPorts-1:0][AXI_LEN_W-1:0] m_axi_awlen;
  logic [NumPorts-1:0][AXI_SIZE_W-1:0] m_axi_awsize;
  logic [NumPorts-1:0][AXI_BURST_W-1:0] m_axi_awburst;
  logic [NumPorts-1:0][CACHE_W-1:0] m_axi_awcache;
  logic [NumPorts-1:0][AXI_PROT_W-1:0] m_axi_awprot;
  logic [NumPorts-1:0][QOS_W-1:0] m_axi_awqos;
  logic [NumPorts-1:0][AXI_ATOP_W-1:0] m_axi_awatop;
  logic [NumPorts-1:0] m_axi_wvalid;
  logic [NumPorts-1:0] m_axi_wready;
  logic [NumPorts-1:0][AXI_DATA_W-1:0] m_axi_wdata;
  logic [NumPorts-1:0][AXI_STRB_W-1:0] m_axi_wstrb;
  logic [NumPorts-1:0] m_axi_wlast;
  logic [NumPorts-1:0] m_axi_rvalid;
  logic [NumPorts-1:0] m_axi_rready;
  logic [NumPorts-1:0][TagW-1:0] m_axi_rid;
  logic [NumPorts-1:0][AXI_DATA_W-1:0] m_axi_rdata;
  logic [NumPorts-1:0][AXI_RESP_W-1:0] m_axi_rresp;
  logic [NumPorts-1:0] m_axi_rlast;
  logic [NumPorts-1:0] m_axi_bvalid;
  logic [NumPorts-1:0] m_axi_bready;
  logic [NumPorts-1:0][TagW-1:0] m_axi_bid;
  logic [NumPorts-1:0][AXI_RESP_W-1:0] m_axi_bresp;

  // Connect each port's interfaces
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    assign link[p].rst_n = rst_n;
    assign link[p].rst_req = cfg.rst_req;
    assign link[p].cycle = cycle;
    assign rx_valid[p] = link[p].rx_valid;
    assign rx_flit[p] = link[p].rx_flit;
    assign link[p].rx_ready = rx_ready[p];
    assign link[p].rx_credit_return = rx_credit_return[p];
    assign link[p].tx_valid = tx_valid[p];
    assign link[p].tx_flit = tx_flit[p];
    assign tx_ready[p] = link[p].tx_ready;

    assign axi[p].rst_n = rst_n;
    assign axi[p].rst_req = cfg.rst_req;
    assign axi[p].cycle = cycle;
    assign axi[p].arvalid = m_axi_arvalid[p];
    assign axi[p].arid = 16'(m_axi_arid[p]);
    assign axi[p].araddr = m_axi_araddr[p];
    assign axi[p].arlen = m_axi_arlen[p];
    assign axi[p].arsize = m_axi_arsize[p];
    assign axi[p].arburst = m_axi_arburst[p];
    assign axi[p].arcache = m_axi_arcache[p];
    assign axi[p].arprot = m_axi_arprot[p];
    assign axi[p].arqos = m_axi_arqos[p];
    assign m_axi_arready[p] = axi[p].arready;
    assign axi[p].awvalid = m_axi_awvalid[p];
    assign axi[p].awid = 16'(m_axi_awid[p]);
    assign axi[p].awaddr = m_axi_awaddr[p];
    assign axi[p].awlen = m_axi_awlen[p];
    assign axi[p].awsize = m_axi_awsize[p];
    assign axi[p].awburst = m_axi_awburst[p];
    assign axi[p].awcache = m_axi_awcache[p];
    assign axi[p].awprot = m_axi_awprot[p];
    assign axi[p].awqos = m_axi_awqos[p];
    assign axi[p].awatop = m_axi_awatop[p];
    assign m_axi_awready[p] = axi[p].awready;
    assign axi[p].wvalid = m_axi_wvalid[p];
    assign axi[p].wdata = m_axi_wdata[p];
    assign axi[p].wstrb = m_axi_wstrb[p];
    assign axi[p].wlast = m_axi_wlast[p];
    assign m_axi_wready[p] = axi[p].wready;
    assign m_axi_rvalid[p] = axi[p].rvalid;
    assign m_axi_rid[p] = axi[p].rid[TagW-1:0];
    assign m_axi_rdata[p] = axi[p].rdata;
    assign m_axi_rresp[p] = axi[p].rresp;
    assign m_axi_rlast[p] = axi[p].rlast;
    assign axi[p].rready = m_axi_rready[p];
    assign m_axi_bvalid[p] = axi[p].bvalid;
    assign m_axi_bid[p] = axi[p].bid[TagW-1:0];
    assign m_axi_bresp[p] = axi[p].bresp;
    assign axi[p].bready = m_axi_bready[p];

    initial begin
      link_vifs[p] = link[p];
      axi_vifs[p] = axi[p];
    end

    // Link and AXI handshake rules
    assert property (@(posedge clk) disable iff (!rst_n) tx_valid[p] && !tx_ready[p] |=> tx_valid[p] && $stable(
        tx_flit[p]
    ))
    else report_error($sformatf("port %0d: tx_flit changed or dropped while stalled", p));

    assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid[p] && !m_axi_arready[p] |=> m_axi_arvalid[p] && $stable(
        {m_axi_arid[p], m_axi_araddr[p], m_axi_arlen[p], m_axi_arsize[p], m_axi_arburst[p], m_axi_arcache[p], m_axi_arprot[p], m_axi_arqos[p]}
    ))
    else report_error($sformatf("port %0d: AR changed or dropped while stalled", p));

    assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid[p] && !m_axi_awready[p] |=> m_axi_awvalid[p] && $stable(
        {m_axi_awid[p], m_axi_awaddr[p], m_axi_awlen[p], m_axi_awsize[p], m_axi_awburst[p], m_axi_awcache[p], m_axi_awprot[p], m_axi_awqos[p], m_axi_awatop[p]}
    ))
    else report_error($sformatf("port %0d: AW changed or dropped while stalled", p));

    assert property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid[p] && !m_axi_wready[p] |=> m_axi_wvalid[p] && $stable(
        {m_axi_wdata[p], m_axi_wstrb[p], m_axi_wlast[p]}
    ))
    else report_error($sformatf("port %0d: W changed or dropped while stalled", p));

    assert property (@(posedge clk) rst_n |-> m_axi_rready[p] && m_axi_bready[p])
    else report_error($sformatf("port %0d: RREADY or BREADY low outside reset", p));

    // Reset state of the link and AXI outputs
    assert property (@(posedge clk) !rst_n |-> !(rx_valid[p] && rx_ready[p]) && !(tx_valid[p] && tx_ready[p]))
    else report_error($sformatf("port %0d: link transfer during reset", p));

    assert property (@(posedge clk) !rst_n && reset_taken |-> !rx_ready[p] && !tx_valid[p] && !rx_credit_return[p] && !m_axi_arvalid[p] && !m_axi_awvalid[p] && !m_axi_wvalid[p] && !m_axi_rready[p] && !m_axi_bready[p])
    else report_error($sformatf("port %0d: output active during reset: rx_ready %0d credit %0d tx_valid %0d arvalid %0d awvalid %0d wvalid %0d rready %0d bready %0d",
                  p, rx_ready[p], rx_credit_return[p], tx_valid[p], m_axi_arvalid[p], m_axi_awvalid[p], m_axi_wvalid[p], m_axi_rready[p], m_axi_bready[p]));

    // Outputs are low from the first cycle of a reset in mid-traffic
    always @(posedge clk)
      if (!rst_n && !reset_taken && cycle > 2 && (tx_valid[p] || rx_ready[p] || m_axi_arvalid[p] || m_axi_awvalid[p] || m_axi_wvalid[p]))
        report_error($sformatf("port %0d in the first cycle of reset: rx_ready %0d tx_valid %0d arvalid %0d awvalid %0d wvalid %0d",
                 p, rx_ready[p], tx_valid[p], m_axi_arvalid[p], m_axi_awvalid[p], m_axi_wvalid[p]));
  end

  // APB and interrupt
  assign cfg.prdata = prdata;
  assign cfg.pready = pready;
  assign cfg.pslverr = pslverr;
  assign cfg.irq = irq;

  logic [APB_DATA_W-1:0] prdata;
  logic pready;
  logic pslverr;
  logic irq;

  assert property (@(posedge clk) !rst_n && reset_taken |-> !pready && !pslverr && !irq)
  else report_error("APB or irq active during reset");

  assert property (@(posedge clk) rst_n |-> pready)
  else report_error("PREADY low outside reset");

  // Device under test
  arn_firewall #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .RxDepth(RxDepth),
      .WdbDepth(WdbDepth),
      .DqDepth(DqDepth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid(rx_valid),
      .rx_ready(rx_ready),
      .rx_flit(rx_flit),
      .rx_credit_return(rx_credit_return),
      .tx_valid(tx_valid),
      .tx_ready(tx_ready),
      .tx_flit(tx_flit),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_awid(m_axi_awid),
      .m_axi_awaddr(m_axi_awaddr),
      .m_axi_awlen(m_axi_awlen),
      .m_axi_awsize(m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot(m_axi_awprot),
      .m_axi_awqos(m_axi_awqos),
      .m_axi_awatop(m_axi_awatop),
      .m_axi_wvalid(m_axi_wvalid),
      .m_axi_wready(m_axi_wready),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_rvalid(m_axi_rvalid),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid(m_axi_rid),
      .m_axi_rdata(m_axi_rdata),
      .m_axi_rresp(m_axi_rresp),
      .m_axi_rlast(m_axi_rlast),
      .m_axi_bvalid(m_axi_bvalid),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid(m_axi_bid),
      .m_axi_bresp(m_axi_bresp),
      .psel(cfg.psel),
      .penable(cfg.penable),
      .pwrite(cfg.pwrite),
      .paddr(cfg.paddr),
      .pwdata(cfg.pwdata),
      .pstrb(cfg.pstrb),
      .pprot(cfg.pprot),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  // Violation records and statistics events at each port boundary
`ifndef ARN_GATE_NETLIST
  for (genvar p = 0; p < NumPorts; p++) begin : g_probe
    assign probe.viol_valid[p] = dut.viol[p].valid;
    assign probe.viol_record[p] = dut.viol[p].record;
    assign probe.stat_event[p] = dut.stat_event[p];
  end
`else
  // The netlist keeps these nets flat, under the escaped names of the interface members
  assign probe.viol_valid[0] = dut.\viol[0].valid ;
  assign probe.viol_valid[1] = dut.\viol[1].valid ;
  assign probe.viol_valid[2] = dut.\viol[2].valid ;
  assign probe.viol_valid[3] = dut.\viol[3].valid ;
  assign probe.viol_record[0] = dut.\viol[0].record ;
  assign probe.viol_record[1] = dut.\viol[1].record ;
  assign probe.viol_record[2] = dut.\viol[2].record ;
  assign probe.viol_record[3] = dut.\viol[3].record ;
  assign probe.stat_event = dut.stat_event;
`endif

  // Run the selected test
  initial begin
    arn_tb_test test;
    cfg_vif = cfg;
    probe_vif = probe;
    tb_num_regulators = NumRegulators;
    #0;
    test = new(NumRegions, NumTags, NumWindows);
    test.run();
  end

endmodule
