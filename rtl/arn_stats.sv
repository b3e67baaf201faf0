// Per-port statistics counters

module arn_stats
  import arn_pkg::*;
#(
    parameter int unsigned NumPorts = NUM_PORTS,
    parameter int unsigned CountW = STAT_W
) (
    input logic clk,
    input logic rst_n,

    input stat_event_t [NumPorts-1:0] stat_event,
    arn_stats_if.stats stats
);

  // Placeholder until the counters are built
  assign stats.count = '0;

endmodule
