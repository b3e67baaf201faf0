// Violation log access

interface arn_log_if
  import arn_pkg::*;
();

  // Access-phase software strobes
  logic pop;
  logic clear_log;
  logic clear_drops;

  // Coalescing settings
  logic [LOG_COUNT_W-1:0] threshold;
  logic [COAL_TIMER_W-1:0] timer;

  // The logger zeroes oldest while the log is empty and first while first_valid is low, so
  // the registers pass both through unchanged.
  logic [LOG_COUNT_W-1:0] count;
  log_entry_t oldest;
  logic first_valid;
  log_entry_t first;
  logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_count;

  // Interrupt events, one cycle each
  logic threshold_event;
  logic timer_event;
  logic drop_event;

  modport logger(
      input pop,
      input clear_log,
      input clear_drops,
      input threshold,
      input timer,
      output count,
      output oldest,
      output first_valid,
      output first,
      output drop_count,
      output threshold_event,
      output timer_event,
      output drop_event
  );
  modport regs(
      output pop,
      output clear_log,
      output clear_drops,
      output threshold,
      output timer,
      input count,
      input oldest,
      input first_valid,
      input first,
      input drop_count,
      input threshold_event,
      input timer_event,
      input drop_event
  );

endinterface
