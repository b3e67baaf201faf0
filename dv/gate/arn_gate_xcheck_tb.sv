// Gate-level reset check from X

`timescale 1ns / 1ps

module arn_gate_xcheck_tb;

  localparam int NumPorts = 4;
  localparam int TagW = 3;
  localparam int FlitW = 1024;
  localparam int AddrW = 52;
  localparam int DataW = 1024;
  localparam int StrbW = DataW / 8;
  localparam int ApbAddrW = 16;
  localparam int ApbDataW = 32;
  localparam int ResetCycles = 4;
  localparam int CheckCycles = 200;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // Control outputs under check
  wire [NumPorts-1:0] rx_ready;
  wire [NumPorts-1:0] rx_credit_return;
  wire [NumPorts-1:0] tx_valid;
  wire [NumPorts-1:0] m_axi_arvalid;
  wire [NumPorts-1:0] m_axi_awvalid;
  wire [NumPorts-1:0] m_axi_wvalid;
  wire [NumPorts-1:0] m_axi_rready;
  wire [NumPorts-1:0] m_axi_bready;
  wire pready;
  wire pslverr;
  wire irq;

  // Data outputs, left unchecked
  wire [NumPorts*FlitW-1:0] tx_flit;
  wire [NumPorts*TagW-1:0] m_axi_arid;
  wire [NumPorts*AddrW-1:0] m_axi_araddr;
  wire [NumPorts*8-1:0] m_axi_arlen;
  wire [NumPorts*3-1:0] m_axi_arsize;
  wire [NumPorts*2-1:0] m_axi_arburst;
  wire [NumPorts*4-1:0] m_axi_arcache;
  wire [NumPorts*3-1:0] m_axi_arprot;
  wire [NumPorts*4-1:0] m_axi_arqos;
  wire [NumPorts*TagW-1:0] m_axi_awid;
  wire [NumPorts*AddrW-1:0] m_axi_awaddr;
  wire [NumPorts*8-1:0] m_axi_awlen;
  wire [NumPorts*3-1:0] m_axi_awsize;
  wire [NumPorts*2-1:0] m_axi_awburst;
  wire [NumPorts*4-1:0] m_axi_awcache;
  wire [NumPorts*3-1:0] m_axi_awprot;
  wire [NumPorts*4-1:0] m_axi_awqos;
  wire [NumPorts*6-1:0] m_axi_awatop;
  wire [NumPorts*DataW-1:0] m_axi_wdata;
  wire [NumPorts*StrbW-1:0] m_axi_wstrb;
  wire [NumPorts-1:0] m_axi_wlast;
  wire [ApbDataW-1:0] prdata;

  wire [10*NumPorts+3-1:0] control = {
    rx_ready,
    rx_credit_return,
    tx_valid,
    m_axi_arvalid,
    m_axi_awvalid,
    m_axi_wvalid,
    m_axi_rready,
    m_axi_bready,
    pready,
    pslverr,
    irq
  };

  always #1 clk = ~clk;

  // Idle inputs, every downstream ready high
  arn_firewall dut (
      .clk(clk),
      .rst_n(rst_n),
      .rx_valid({NumPorts{1'b0}}),
      .rx_ready(rx_ready),
      .rx_flit({NumPorts * FlitW{1'b0}}),
      .rx_credit_return(rx_credit_return),
      .tx_valid(tx_valid),
      .tx_ready({NumPorts{1'b1}}),
      .tx_flit(tx_flit),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready({NumPorts{1'b1}}),
      .m_axi_arid(m_axi_arid),
      .m_axi_araddr(m_axi_araddr),
      .m_axi_arlen(m_axi_arlen),
      .m_axi_arsize(m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot(m_axi_arprot),
      .m_axi_arqos(m_axi_arqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready({NumPorts{1'b1}}),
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
      .m_axi_wready({NumPorts{1'b1}}),
      .m_axi_wdata(m_axi_wdata),
      .m_axi_wstrb(m_axi_wstrb),
      .m_axi_wlast(m_axi_wlast),
      .m_axi_rvalid({NumPorts{1'b0}}),
      .m_axi_rready(m_axi_rready),
      .m_axi_rid({NumPorts * TagW{1'b0}}),
      .m_axi_rdata({NumPorts * DataW{1'b0}}),
      .m_axi_rresp({NumPorts * 2{1'b0}}),
      .m_axi_rlast({NumPorts{1'b0}}),
      .m_axi_bvalid({NumPorts{1'b0}}),
      .m_axi_bready(m_axi_bready),
      .m_axi_bid({NumPorts * TagW{1'b0}}),
      .m_axi_bresp({NumPorts * 2{1'b0}}),
      .psel(1'b0),
      .penable(1'b0),
      .pwrite(1'b0),
      .paddr({ApbAddrW{1'b0}}),
      .pwdata({ApbDataW{1'b0}}),
      .pstrb({ApbDataW / 8{1'b0}}),
      .pprot(3'b000),
      .prdata(prdata),
      .pready(pready),
      .pslverr(pslverr),
      .irq(irq)
  );

  int errors = 0;

  initial begin
    // Hold reset, then release it on a falling edge
    $display("xcheck: reset for %0d cycles", ResetCycles);
    repeat (ResetCycles) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    // Sample the outputs between edges in every cycle
    $display("xcheck: checking %0d control outputs for %0d cycles", $bits(control), CheckCycles);
    for (int cycle = 0; cycle < CheckCycles; cycle++) begin
      @(negedge clk);
      if ((^control) === 1'bx) begin
        errors++;
        if (errors <= 10) begin
          $display("xcheck: cycle %0d after reset, unknown control output %b", cycle, control);
        end
      end
      if (cycle % 50 == 0) begin
        $display("xcheck: cycle %0d, %0d errors", cycle, errors);
      end
    end

    if (errors == 0) begin
      $display("xcheck passed");
    end else begin
      $display("xcheck FAILED with %0d cycles of unknown control outputs", errors);
    end
    $finish;
  end

endmodule
