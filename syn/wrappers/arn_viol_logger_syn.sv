// Violation logger synthesis wrapper

module arn_viol_logger_syn
  import arn_pkg::*;
#(
    localparam int unsigned NumPorts = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    // Port boundary events
    input logic  [NumPorts-1:0][1:0] viol_valid,
    input viol_t [NumPorts-1:0][1:0] viol_record,

    // Log towards the registers
    input logic log_pop,
    input logic log_clear_log,
    input logic log_clear_drops,
    input logic [LOG_COUNT_W-1:0] log_threshold,
    input logic [COAL_TIMER_W-1:0] log_timer,
    output logic [LOG_COUNT_W-1:0] log_count,
    output log_entry_t log_oldest,
    output logic log_first_valid,
    output log_entry_t log_first,
    output logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] log_drop_count,
    output logic log_threshold_event,
    output logic log_timer_event,
    output logic log_drop_event
);

  arn_log_if log ();
  arn_viol_if viol[NumPorts] ();

  for (genvar port = 0; port < NumPorts; port++) begin : g_viol
    assign viol[port].valid  = viol_valid[port];
    assign viol[port].record = viol_record[port];
  end

  // Log
  assign log.pop = log_pop;
  assign log.clear_log = log_clear_log;
  assign log.clear_drops = log_clear_drops;
  assign log.threshold = log_threshold;
  assign log.timer = log_timer;
  assign log_count = log.count;
  assign log_oldest = log.oldest;
  assign log_first_valid = log.first_valid;
  assign log_first = log.first;
  assign log_drop_count = log.drop_count;
  assign log_threshold_event = log.threshold_event;
  assign log_timer_event = log.timer_event;
  assign log_drop_event = log.drop_event;

  arn_viol_logger #(
      .NumPorts(NumPorts)
  ) viol_logger (
      .clk  (clk),
      .rst_n(rst_n),
      .viol (viol),
      .log  (log)
  );

endmodule
