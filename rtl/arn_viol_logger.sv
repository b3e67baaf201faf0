// Violation logger

module arn_viol_logger
  import arn_pkg::*;
#(
    parameter int unsigned NumPorts = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    arn_viol_if.sink viol[NumPorts],
    arn_log_if.logger log
);

  // Placeholder until the logger is built: nothing is stored
  assign log.count = '0;
  assign log.oldest = '0;
  assign log.first_valid = 1'b0;
  assign log.first = '0;
  assign log.drop_count = '0;
  assign log.threshold_event = 1'b0;
  assign log.timer_event = 1'b0;
  assign log.drop_event = 1'b0;

endmodule
