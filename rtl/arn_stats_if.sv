// Statistics counter access

interface arn_stats_if
  import arn_pkg::*;
();

  // Access-phase clear strobe
  logic clear;
  logic [NUM_PORTS-1:0][NUM_STATS-1:0][STAT_W-1:0] count;

  modport stats(input clear, output count);
  modport regs(output clear, input count);

endinterface
