// APB4 registers

module arn_regs
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumRegulators = NUM_REGULATORS,
    parameter int unsigned NumPorts = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    arn_apb_if.completer apb,
    arn_cfg_if.requester table_cfg,
    arn_cfg_if.requester rate_cfg,
    arn_log_if.regs log,
    arn_stats_if.regs stats,

    input  logic commit_accepted,
    input  logic commit_drained,
    output logic irq
);

  // Control and status
  localparam logic [APB_ADDR_W-1:0] IdAddr = 16'h0000;
  localparam logic [APB_ADDR_W-1:0] ParamsAddr = 16'h0004;
  localparam logic [APB_ADDR_W-1:0] IrqStatusAddr = 16'h0010;
  localparam logic [APB_ADDR_W-1:0] IrqEnableAddr = 16'h0014;
  localparam logic [APB_DATA_W-1:0] BlockId = 32'h41524E01;

  // Violation logger
  localparam logic [APB_ADDR_W-1:0] LogCountAddr = 16'h0200;
  localparam logic [APB_ADDR_W-1:0] LogPopAddr = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] LogClearAddr = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] LogEntryAddr = 16'h0210;
  localparam logic [APB_ADDR_W-1:0] LogEntryHighAddr = 16'h02A0;
  localparam logic [APB_ADDR_W-1:0] FirstStatusAddr = 16'h0220;
  localparam logic [APB_ADDR_W-1:0] FirstEntryAddr = 16'h0230;
  localparam logic [APB_ADDR_W-1:0] FirstEntryHighAddr = 16'h02B0;
  localparam logic [APB_ADDR_W-1:0] CoalThresholdAddr = 16'h0240;
  localparam logic [APB_ADDR_W-1:0] CoalTimerAddr = 16'h0244;
  localparam logic [APB_ADDR_W-1:0] DropCountAddr = 16'h0260;

  // Statistics
  localparam logic [APB_ADDR_W-1:0] StatsAddr = 16'h0300;
  localparam logic [APB_ADDR_W-1:0] StatsClearAddr = 16'h0380;
  localparam int unsigned StatsPortWords = 8;

  // Region table address windows
  localparam logic [7:0] CommitPage = 8'h01;
  localparam logic [7:0] IdentPage = 8'h04;
  localparam logic [4:0] WindowBlock = 5'b00001;
  localparam logic [3:0] RegionBlock = 4'h1;

  // Regulator window, 0x2000 to 0x27FF
  localparam logic [4:0] RegulatorBlock = 5'b00100;

  // Local words below 0x0400
  localparam int unsigned WordOffsetW = 2;
  localparam int unsigned LocalIndexW = 8;
  localparam int unsigned LocalWords = 1 << LocalIndexW;
  localparam int unsigned EntryWords = LOG_ENTRY_W / APB_DATA_W;
  localparam int unsigned LowEntryWords = 4;

  // Write-only and status bits
  localparam int unsigned PopBit = 0;
  localparam int unsigned ClearLogBit = 0;
  localparam int unsigned ClearDropsBit = 1;
  localparam int unsigned StatsClearBit = 0;

  localparam int unsigned NumIrq = 4;

  typedef enum logic [1:0] {
    IRQ_THRESHOLD   = 2'd0,
    IRQ_TIMER       = 2'd1,
    IRQ_DROP        = 2'd2,
    IRQ_COMMIT_DONE = 2'd3
  } irq_e;

  typedef struct packed {
    logic [3:0]  regulators;
    logic [7:0]  windows;
    logic [3:0]  ports;
    logic [15:0] regions;
  } params_word_t;

  localparam params_word_t ParamsValue = '{
      regulators: 4'(NumRegulators - 1),
      windows: 8'(NumWindows),
      ports: 4'(NumPorts),
      regions: 16'(NumRegions)
  };

  if (NumRegulators < 1 || NumRegulators > (1 << REGULATOR_IDX_W)) begin : g_size_check
    $error("arn_regs: NumRegulators outside the regulator index range");
  end

  function automatic int unsigned local_index(logic [APB_ADDR_W-1:0] addr);
    return int'(addr) >> WordOffsetW;
  endfunction

  function automatic logic [APB_DATA_W-1:0] merge_bytes(logic [APB_DATA_W-1:0] old_value,
                                                        logic [APB_DATA_W-1:0] new_value,
                                                        logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    merged = old_value;
    for (int b = 0; b < APB_STRB_W; b++) begin
      if (strobe[b]) begin
        merged[8*b+:8] = new_value[8*b+:8];
      end
    end
    return merged;
  endfunction

  logic read_strobe;
  logic write_access;
  logic table_window;
  logic rate_window;
  logic local_window;
  logic [APB_ADDR_W-1:0] word_addr;
  logic [LocalWords-1:0][APB_DATA_W-1:0] local_words;
  logic [APB_DATA_W-1:0] local_value;
  logic [APB_DATA_W-1:0] local_rdata;
  logic table_selected;
  logic rate_selected;

  logic [LOG_COUNT_W-1:0] coal_threshold;
  logic [COAL_TIMER_W-1:0] coal_timer;
  logic [NumIrq-1:0] irq_status;
  logic [NumIrq-1:0] irq_status_next;
  logic [NumIrq-1:0] irq_enable;
  logic [NumIrq-1:0] irq_event;
  logic irq_level;

  // Decode the transfer. PREADY follows reset directly so that the first cycle after reset
  // can complete an access.
  assign apb.pready = rst_n;
  assign word_addr = {apb.paddr[APB_ADDR_W-1:WordOffsetW], WordOffsetW'(0)};
  assign read_strobe = apb.psel && !apb.pwrite && !(apb.penable && apb.pready);
  assign write_access = apb.psel && apb.penable && apb.pwrite && apb.pready;
  assign table_window = apb.paddr[15:8] == CommitPage || apb.paddr[15:8] == IdentPage
      || apb.paddr[15:11] == WindowBlock || apb.paddr[15:12] == RegionBlock;
  assign rate_window = apb.paddr[15:11] == RegulatorBlock;
  assign local_window = apb.paddr[APB_ADDR_W-1:WordOffsetW+LocalIndexW] == '0;

  // Route the table windows
  assign table_cfg.read = read_strobe && table_window;
  assign table_cfg.write = write_access && table_window;
  assign table_cfg.addr = apb.paddr;
  assign table_cfg.wdata = apb.pwdata;
  assign table_cfg.wstrb = apb.pstrb;

  // Route the regulator window
  assign rate_cfg.read = read_strobe && rate_window;
  assign rate_cfg.write = write_access && rate_window;
  assign rate_cfg.addr = apb.paddr;
  assign rate_cfg.wdata = apb.pwdata;
  assign rate_cfg.wstrb = apb.pstrb;

  // Refuse a commit or a regulator write
  assign apb.pslverr = (table_cfg.write && table_cfg.error) || (rate_cfg.write && rate_cfg.error);

  // Raise the software strobes
  assign log.pop = write_access && word_addr == LogPopAddr && apb.pwdata[PopBit];
  assign log.clear_log = write_access && word_addr == LogClearAddr && apb.pwdata[ClearLogBit];
  assign log.clear_drops = write_access && word_addr == LogClearAddr && apb.pwdata[ClearDropsBit];
  assign stats.clear = write_access && word_addr == StatsClearAddr && apb.pwdata[StatsClearBit];

  // Lay out the local words. Words not filled in below, write-only registers included, read
  // as zero.
  always_comb begin
    local_words = '0;
    local_words[local_index(IdAddr)] = BlockId;
    local_words[local_index(ParamsAddr)] = ParamsValue;
    local_words[local_index(IrqStatusAddr)] = APB_DATA_W'(irq_status);
    local_words[local_index(IrqEnableAddr)] = APB_DATA_W'(irq_enable);

    local_words[local_index(LogCountAddr)] = APB_DATA_W'(log.count);
    for (int k = 0; k < LowEntryWords; k++) begin
      local_words[local_index(LogEntryAddr)+k]   = log.oldest[APB_DATA_W*k+:APB_DATA_W];
      local_words[local_index(FirstEntryAddr)+k] = log.first[APB_DATA_W*k+:APB_DATA_W];
    end
    for (int k = LowEntryWords; k < EntryWords; k++) begin
      local_words[local_index(LogEntryHighAddr)+k-LowEntryWords] =
          log.oldest[APB_DATA_W*k+:APB_DATA_W];
      local_words[local_index(FirstEntryHighAddr)+k-LowEntryWords] =
          log.first[APB_DATA_W*k+:APB_DATA_W];
    end
    local_words[local_index(FirstStatusAddr)] = APB_DATA_W'(log.first_valid);
    local_words[local_index(CoalThresholdAddr)] = APB_DATA_W'(coal_threshold);
    local_words[local_index(CoalTimerAddr)] = APB_DATA_W'(coal_timer);
    for (int n = 0; n < NUM_VIOL_REASONS; n++) begin
      local_words[local_index(DropCountAddr)+n] = log.drop_count[n];
    end

    for (int p = 0; p < NumPorts; p++) begin
      for (int c = 0; c < NUM_STATS; c++) begin
        local_words[local_index(StatsAddr)+StatsPortWords*p+c] = stats.count[p][c];
      end
    end
  end

  // Select the local word
  assign local_value = local_window ? local_words[apb.paddr[WordOffsetW+:LocalIndexW]] : '0;

  // Load the read data without reset, because a setup phase held through the last reset cycle
  // must still return its data in the first cycle after reset.
  always_ff @(posedge clk) begin
    if (read_strobe) begin
      local_rdata <= local_value;
      table_selected <= table_window;
      rate_selected <= rate_window;
    end
  end

  // Select the read data
  assign apb.prdata = table_selected ? table_cfg.rdata
      : rate_selected ? rate_cfg.rdata : local_rdata;

  // Write the coalescing settings
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      coal_threshold <= '0;
      coal_timer <= '0;
    end else if (write_access && word_addr == CoalThresholdAddr) begin
      coal_threshold <=
          LOG_COUNT_W'(merge_bytes(APB_DATA_W'(coal_threshold), apb.pwdata, apb.pstrb));
    end else if (write_access && word_addr == CoalTimerAddr) begin
      coal_timer <= COAL_TIMER_W'(merge_bytes(APB_DATA_W'(coal_timer), apb.pwdata, apb.pstrb));
    end
  end

  assign log.threshold = coal_threshold;
  assign log.timer = coal_timer;

  // Update interrupt status and enable
  always_comb begin
    irq_event = '0;
    irq_event[IRQ_THRESHOLD] = log.threshold_event;
    irq_event[IRQ_TIMER] = log.timer_event;
    irq_event[IRQ_DROP] = log.drop_event;
    irq_event[IRQ_COMMIT_DONE] = commit_drained;
  end

  always_comb begin
    irq_status_next = irq_status;
    if (write_access && word_addr == IrqStatusAddr) begin
      irq_status_next = irq_status & ~apb.pwdata[NumIrq-1:0];
    end
    irq_status_next |= irq_event;

    // A new commit clears commit-done even when an older epoch drains in the same cycle.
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
      if (write_access && word_addr == IrqEnableAddr && apb.pstrb[0]) begin
        irq_enable <= apb.pwdata[NumIrq-1:0];
      end
      irq_level <= |(irq_status & irq_enable);
    end
  end

  // Gate irq with rst_n so that it is low from the first cycle of a reset.
  assign irq = irq_level && rst_n;

endmodule
