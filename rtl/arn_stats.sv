// Per-port statistics counters

module arn_stats
  import arn_pkg::*;
#(
    parameter int unsigned NumPorts = NUM_PORTS,
    parameter int unsigned CountW   = STAT_W
) (
    input logic clk,
    input logic rst_n,

    input stat_event_t [NumPorts-1:0] stat_event,
    arn_stats_if.stats stats
);

  typedef logic [NUM_STATS-1:0][1:0] stat_counts_t;

  function automatic stat_counts_t by_counter(stat_event_t events);
    stat_counts_t counts;
    counts[STAT_ACCEPTED] = events.accepted;
    counts[STAT_PERMITTED] = events.permitted;
    counts[STAT_DENIED] = events.denied;
    counts[STAT_MALFORMED] = events.malformed;
    counts[STAT_FABRIC_ERROR] = events.fabric_error;
    counts[STAT_RESPONSES] = events.responses;
    counts[STAT_REFUSED] = events.refused;
    return counts;
  endfunction

  stat_event_t [NumPorts-1:0] event_stage;

  // Register the events before the adders, because they come from ports across the die. Events
  // held here in the cycle of a clear are discarded.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_stage <= '0;
    end else begin
      event_stage <= stat_event;
    end
  end

  // Count and wrap
  for (genvar p = 0; p < NumPorts; p++) begin : g_port
    stat_counts_t increment;

    assign increment = by_counter(event_stage[p]);

    for (genvar c = 0; c < NUM_STATS; c++) begin : g_counter
      logic [CountW-1:0] count;

      always_ff @(posedge clk) begin
        if (!rst_n || stats.clear) begin
          count <= '0;
        end else begin
          count <= count + CountW'(increment[c]);
        end
      end

      assign stats.count[p][c] = STAT_W'(count);
    end
  end

endmodule
