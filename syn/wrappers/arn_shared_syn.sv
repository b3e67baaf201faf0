// Shared units synthesis wrapper

module arn_shared_syn
  import arn_pkg::*;
#(
    parameter  int unsigned NumRegions = NUM_REGIONS,
    parameter  int unsigned NumWindows = NUM_WINDOWS,
    parameter  int unsigned NumRegulators = NUM_REGULATORS,
    localparam int unsigned NumPorts = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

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
    output logic irq,

    // Active table towards the ports
    output window_t [NumWindows-1:0] window,
    output logic [NumWindows-1:0][PAGE_W-1:0] window_keep,
    output logic [NumPorts-1:0] translate_enable,
    output region_t [NumRegions-1:0] region,
    output ident_t [NumPorts-1:0] ident,
    output logic [EPOCH_W-1:0] table_epoch,
    output logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1,
    output logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order_stage1,
    input logic [NumPorts-1:0][NUM_EPOCHS-1:0] epoch_busy,

    // Regulator window towards the ports
    output logic rate_read,
    output logic rate_write,
    output logic [APB_ADDR_W-1:0] rate_addr,
    output logic [APB_DATA_W-1:0] rate_wdata,
    output logic [APB_STRB_W-1:0] rate_wstrb,
    input logic [APB_DATA_W-1:0] rate_rdata,
    input logic rate_error,
    output logic refusal_clear,

    // Port boundary events
    input logic [NumPorts-1:0][1:0] viol_valid,
    input viol_t [NumPorts-1:0][1:0] viol_record,
    input stat_event_t [NumPorts-1:0] stat_event
);

  arn_table_if #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumPorts  (NumPorts)
  ) table_bus ();
  arn_apb_if apb ();
  arn_cfg_if table_cfg ();
  arn_cfg_if rate_cfg ();
  arn_log_if log ();
  arn_stats_if stats ();
  arn_viol_if viol[NumPorts] ();

  logic commit_accepted;
  logic commit_drained;

  // APB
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

  // Table
  assign window = table_bus.window;
  assign window_keep = table_bus.window_keep;
  assign translate_enable = table_bus.translate_enable;
  assign region = table_bus.region;
  assign ident = table_bus.ident;
  assign table_epoch = table_bus.epoch;
  assign priority_stage1 = table_bus.priority_stage1;
  assign order_stage1 = table_bus.order_stage1;

  // Regulator window
  assign rate_read = rate_cfg.read;
  assign rate_write = rate_cfg.write;
  assign rate_addr = rate_cfg.addr;
  assign rate_wdata = rate_cfg.wdata;
  assign rate_wstrb = rate_cfg.wstrb;
  assign rate_cfg.rdata = rate_rdata;
  assign rate_cfg.error = rate_error;
  assign refusal_clear = stats.clear;

  for (genvar port = 0; port < NumPorts; port++) begin : g_viol
    assign viol[port].valid  = viol_valid[port];
    assign viol[port].record = viol_record[port];
  end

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

  arn_viol_logger #(
      .NumPorts(NumPorts)
  ) viol_logger (
      .clk  (clk),
      .rst_n(rst_n),
      .viol (viol),
      .log  (log)
  );

  arn_stats #(
      .NumPorts(NumPorts)
  ) stats_counters (
      .clk(clk),
      .rst_n(rst_n),
      .stat_event(stat_event),
      .stats(stats)
  );

endmodule
