// Statistics counter stimulus and model

module arn_stats_env
  import arn_pkg::*;
#(
    parameter int unsigned CountW = 6,
    parameter int unsigned Seed = 1,
    parameter int unsigned Cycles = 10000,
    parameter string Label = "stats"
) (
    input logic clk,
    output logic done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned PhaseCycles = 500;
  localparam int unsigned MaxPrinted = 20;
  localparam longint unsigned CountMask = (64'd1 << CountW) - 1;

  typedef enum int unsigned {
    PHASE_RANDOM,
    PHASE_FULL_RATE,
    PHASE_CLEAR_BURSTS,
    PHASE_SPARSE,
    NUM_PHASES
  } phase_e;

  logic rst_n;
  stat_event_t [NUM_PORTS-1:0] stat_event;
  arn_stats_if stats_bus ();

  arn_stats #(
      .NumPorts(NUM_PORTS),
      .CountW(CountW)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .stat_event(stat_event),
      .stats(stats_bus)
  );

  // Counts held in this cycle and the events staged for the next add
  longint unsigned expected[NUM_PORTS][NUM_STATS];
  longint unsigned staged[NUM_PORTS][NUM_STATS];
  int unsigned wraps;
  int unsigned clears;
  int unsigned resets;
  bit checking;

  function automatic int unsigned field(stat_event_t events, int unsigned kind);
    case (kind)
      STAT_ACCEPTED: return events.accepted;
      STAT_PERMITTED: return events.permitted;
      STAT_DENIED: return events.denied;
      STAT_MALFORMED: return events.malformed;
      STAT_FABRIC_ERROR: return events.fabric_error;
      STAT_REFUSED: return events.refused;
      default: return events.responses;
    endcase
  endfunction

  function automatic stat_event_t random_events(phase_e phase);
    stat_event_t events;
    bit [1:0] counts[NUM_STATS];
    foreach (counts[kind]) begin
      case (phase)
        PHASE_FULL_RATE: counts[kind] = 2'd2;
        PHASE_SPARSE: counts[kind] = ($urandom % 10 == 0) ? 2'($urandom_range(1, 2)) : 2'd0;
        default: counts[kind] = 2'($urandom % 3);
      endcase
    end
    events.accepted = counts[STAT_ACCEPTED];
    events.permitted = counts[STAT_PERMITTED];
    events.denied = counts[STAT_DENIED];
    events.malformed = counts[STAT_MALFORMED];
    events.fabric_error = counts[STAT_FABRIC_ERROR];
    events.responses = counts[STAT_RESPONSES];
    events.refused = counts[STAT_REFUSED];
    return events;
  endfunction

  function automatic void report(bit condition, string message);
    if (condition) begin
      passed++;
      return;
    end
    failed++;
    if (failed <= MaxPrinted) $display("%s: ERROR: %s", Label, message);
  endfunction

  // Compare every counter held in this cycle
  function automatic void check_counts(int unsigned cycle);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int kind = 0; kind < NUM_STATS; kind++)
        report(stats_bus.count[p][kind] == STAT_W'(expected[p][kind]), $sformatf(
               "cycle %0d: port %0d counter %0d is 0x%08h, expected 0x%08h", cycle, p, kind,
               stats_bus.count[p][kind], expected[p][kind]));
  endfunction

  // Advance the model over the end of a cycle
  function automatic void end_cycle(bit in_reset, bit clear, stat_event_t events[NUM_PORTS]);
    for (int p = 0; p < NUM_PORTS; p++)
      for (int kind = 0; kind < NUM_STATS; kind++) begin
        if (in_reset || clear) expected[p][kind] = 0;
        else begin
          if (expected[p][kind] + staged[p][kind] > CountMask) wraps++;
          expected[p][kind] = (expected[p][kind] + staged[p][kind]) & CountMask;
        end
        staged[p][kind] = in_reset ? 0 : field(events[p], kind);
      end
  endfunction

  // Drive inputs at the falling edge and check the counters held in that cycle
  initial begin
    stat_event_t events[NUM_PORTS];
    phase_e phase;
    bit clear;
    bit in_reset;
    int unsigned reset_left;

    void'($urandom(Seed));
    done = 1'b0;
    passed = 0;
    failed = 0;
    wraps = 0;
    clears = 0;
    resets = 0;
    checking = 1'b0;
    rst_n = 1'b0;
    stat_event = '0;
    stats_bus.clear = 1'b0;
    reset_left = 3;

    for (int unsigned cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      phase = phase_e'((cycle / PhaseCycles) % NUM_PHASES);
      if (checking) check_counts(cycle);

      // Reset for a few cycles at the start and once in mid-run
      if (cycle == Cycles / 2 + 17) begin
        reset_left = 2 + $urandom % 3;
        resets++;
        $display("%s: cycle %0d: reset for %0d cycles", Label, cycle, reset_left);
      end
      in_reset = reset_left != 0;
      if (reset_left != 0) reset_left--;

      // Events of 0 to 2 per kind and port, none during reset
      foreach (events[p]) events[p] = in_reset ? '0 : random_events(phase);
      case (phase)
        PHASE_CLEAR_BURSTS: clear = ($urandom % 8 == 0) || (clear && $urandom % 2 == 0);
        PHASE_FULL_RATE: clear = $urandom % 200 == 0;
        default: clear = $urandom % 40 == 0;
      endcase
      if (in_reset) clear = 1'b0;
      if (clear) clears++;

      rst_n = !in_reset;
      stats_bus.clear = clear;
      foreach (events[p]) stat_event[p] = events[p];
      end_cycle(in_reset, clear, events);

      // Counters are compared from the first cycle after the first reset
      if (!in_reset) checking = 1'b1;
      if (cycle % 10000 == 0 && cycle != 0)
        $display("%s: cycle %0d, %0d checks passed, %0d failed, %0d clears, %0d wraps", Label,
                 cycle, passed, failed, clears, wraps);
    end

    @(negedge clk);
    check_counts(Cycles);
    $display("%s: %0d cycles, %0d clears, %0d resets in mid-run, %0d counter wraps, %0d checks passed, %0d failed",
             Label, Cycles, clears, resets, wraps, passed, failed);
    if (CountW < 16) report(wraps != 0, "no counter wrapped");
    done = 1'b1;
  end

endmodule
