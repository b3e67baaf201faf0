// APB4 registers

module arn_regs
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumPorts   = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    arn_apb_if.completer apb,
    arn_cfg_if.requester table_cfg,
    arn_log_if.regs log,
    arn_stats_if.regs stats,

    input  logic commit_accepted,
    input  logic commit_drained,
    output logic irq
);

  // Register map
  localparam logic [APB_ADDR_W-1:0] IdAddr = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ParamsAddr = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] IrqStatusAddr = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] IrqEnableAddr = 16'h0014;
  localparam logic [APB_DATA_W-1:0] BlockId = 32'h41524E01;

  // Address windows served by the region table
  localparam logic [7:0] CommitPage = 8'h01;
  localparam logic [7:0] IdentPage = 8'h04;
  localparam logic [3:0] RegionBlock = 4'h1;

  localparam int unsigned NumIrq = 4;
  localparam int unsigned WordOffsetW = 2;

  typedef enum logic [1:0] {
    IRQ_THRESHOLD   = 2'd0,
    IRQ_TIMER       = 2'd1,
    IRQ_DROP        = 2'd2,
    IRQ_COMMIT_DONE = 2'd3
  } irq_e;

  typedef struct packed {
    logic [11:0] reserved;
    logic [3:0]  ports;
    logic [15:0] regions;
  } params_word_t;

  localparam params_word_t ParamsValue = '{
      reserved: '0,
      ports: 4'(NumPorts),
      regions: 16'(NumRegions)
  };

  logic read_strobe;
  logic write_access;
  logic table_window;
  logic [APB_ADDR_W-1:0] word_addr;
  logic [APB_DATA_W-1:0] local_value;
  logic [APB_DATA_W-1:0] local_rdata;
  logic table_selected;
  logic [NumIrq-1:0] irq_status;
  logic [NumIrq-1:0] irq_status_next;
  logic [NumIrq-1:0] irq_enable;
  logic [NumIrq-1:0] irq_enable_next;
  logic [NumIrq-1:0] irq_event;
  logic irq_level;

  // Decode the transfer

  // PREADY follows reset directly, so the first cycle after reset can complete an access.
  assign apb.pready = rst_n;
  assign word_addr = {apb.paddr[APB_ADDR_W-1:WordOffsetW], WordOffsetW'(0)};
  assign read_strobe = apb.psel && !apb.pwrite && !(apb.penable && apb.pready);
  assign write_access = apb.psel && apb.penable && apb.pwrite && apb.pready;
  assign table_window = apb.paddr[15:8] == CommitPage || apb.paddr[15:8] == IdentPage
      || apb.paddr[15:12] == RegionBlock;

  // Route the table windows
  assign table_cfg.read = read_strobe && table_window;
  assign table_cfg.write = write_access && table_window;
  assign table_cfg.addr = apb.paddr;
  assign table_cfg.wdata = apb.pwdata;
  assign table_cfg.wstrb = apb.pstrb;

  assign apb.pslverr = table_cfg.write && table_cfg.error;

  // Logger and statistics are not served yet
  assign log.pop = 1'b0;
  assign log.clear_log = 1'b0;
  assign log.clear_drops = 1'b0;
  assign log.threshold = '0;
  assign log.timer = '0;
  assign stats.clear = 1'b0;

  // Read the local registers
  always_comb begin
    local_value = '0;
    case (word_addr)
      IdAddr: local_value = BlockId;
      ParamsAddr: local_value = ParamsValue;
      IrqStatusAddr: local_value = APB_DATA_W'(irq_status);
      IrqEnableAddr: local_value = APB_DATA_W'(irq_enable);
      default: ;
    endcase
  end

  // Read data is loaded without reset on purpose: a setup phase held through the last
  // reset cycle must still return its data in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (read_strobe) begin
      local_rdata <= local_value;
      table_selected <= table_window;
    end
  end

  assign apb.prdata = table_selected ? table_cfg.rdata : local_rdata;

  // Update interrupt status and enable

  // Only commit-done has a source, the logger bits stay clear
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_COMMIT_DONE] = commit_drained;
  end

  always_comb begin
    irq_status_next = irq_status;
    irq_enable_next = irq_enable;
    if (write_access && word_addr == IrqStatusAddr) begin
      irq_status_next = irq_status & ~apb.pwdata[NumIrq-1:0];
    end
    if (write_access && word_addr == IrqEnableAddr && apb.pstrb[0]) begin
      irq_enable_next = apb.pwdata[NumIrq-1:0];
    end
    irq_status_next |= irq_event;

    // A new commit clears commit-done even when an older epoch drains in the same cycle
    if (commit_accepted) begin
      irq_status_next[IRQ_COMMIT_DONE] = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_status <= '0;
      irq_enable <= '0;
      irq_level  <= 1'b0;
    end else begin
      irq_status <= irq_status_next;
      irq_enable <= irq_enable_next;
      irq_level  <= |(irq_status & irq_enable);
    end
  end

  // Hold the interrupt low from the first cycle of a reset
  assign irq = irq_level && rst_n;

endmodule
