// Port boundary signals inside the firewall, sampled for the logger and statistics models

interface arn_tb_probe_if
  import arn_pkg::*;
(
    input logic clk
);

  logic [NUM_PORTS-1:0][1:0] viol_valid;
  viol_t [NUM_PORTS-1:0][1:0] viol_record;
  stat_event_t [NUM_PORTS-1:0] stat_event;

  clocking cb @(posedge clk);
    input viol_valid;
    input viol_record;
    input stat_event;
  endclocking

endinterface
