// Violation logger reference model

package viol_logger_model_pkg;
  import arn_pkg::*;

  localparam int unsigned NumLanes = NUM_PORTS * 2;
  localparam int unsigned AddLatency = 3;
  localparam int unsigned TranslateCounter = NUM_VIOL_REASONS - 1;

  // Drop counter of a reason code, TRANSLATE after the nine codes below it and -1 for a code
  // that has no counter
  function automatic int counter_of(reason_e reason);
    case (reason)
      RSN_OPCODE, RSN_LENGTH, RSN_ALIGN, RSN_DCOUNT, RSN_SOURCE, RSN_PARTITION, RSN_NO_MATCH,
      RSN_STRADDLE, RSN_PERMISSION:
      return int'(reason) - 1;
      RSN_TRANSLATE: return TranslateCounter;
      default: return -1;
    endcase
  endfunction

  // Place each field at its bit range, without relying on the struct layout
  function automatic log_entry_t entry_of(int unsigned port, viol_t record);
    logic [LOG_ENTRY_W-1:0] bits = '0;
    bits[11:0] = record.rtag;
    bits[17:12] = record.stream;
    bits[21:18] = record.reason;
    bits[28:22] = record.region_hit ? record.region : '0;
    bits[29] = record.region_hit;
    bits[38:30] = record.length;
    bits[90:39] = record.addr;
    bits[94:91] = record.opcode;
    bits[102:95] = record.partition;
    bits[114:103] = record.source;
    bits[116:115] = 2'(port);
    bits[167:128] = record.xlat_page;
    bits[173:168] = record.window_hit ? record.window : '0;
    bits[174] = record.window_hit;
    return log_entry_t'(bits);
  endfunction

  typedef struct packed {
    logic [NUM_PORTS-1:0][1:0] valid;
    viol_t [NUM_PORTS-1:0][1:0] record;
    logic pop;
    logic clear_log;
    logic clear_drops;
    logic [LOG_COUNT_W-1:0] threshold;
    logic [COAL_TIMER_W-1:0] timer;
  } log_inputs_t;

  typedef struct packed {
    logic [LOG_COUNT_W-1:0] count;
    log_entry_t oldest;
    logic first_valid;
    log_entry_t first;
    logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_count;
    logic threshold_event;
    logic timer_event;
    logic drop_event;
  } log_outputs_t;

  // Records of one boundary cycle on their way into the log
  class log_batch;
    longint unsigned cycle;
    int unsigned records;
    log_entry_t fitted[$];
    int unsigned drops[NUM_VIOL_REASONS];
    bit dropped;
    bit discarded;
    bit drops_cleared;
  endclass

  class viol_logger_model;
    longint unsigned cycle;
    log_entry_t entries[$];
    bit first_valid;
    log_entry_t first;
    longint unsigned drop_count[NUM_VIOL_REASONS];
    log_batch batches[$];
    bit timer_running;
    longint unsigned timer_expiry;
    longint unsigned timer_period;
    bit clear_raced;

    longint unsigned drop_max;

    // Cases reached, by name
    int unsigned seen[string];

    function new(int unsigned drop_width = DROP_COUNT_W);
      drop_max = (64'd1 << drop_width) - 1;
      reset();
    endfunction

    function void note(string name, bit condition = 1'b1);
      if (!seen.exists(name)) seen[name] = 0;
      if (condition) seen[name]++;
    endfunction

    function void reset();
      note("reset with entries or records in flight", batches.size() != 0 || entries.size() != 0);
      entries.delete();
      batches.delete();
      first_valid = 1'b0;
      first = '0;
      foreach (drop_count[r]) drop_count[r] = 0;
      timer_running = 1'b0;
      clear_raced = 1'b0;
    endfunction

    function int unsigned in_flight();
      int unsigned total = 0;
      foreach (batches[i]) if (!batches[i].discarded) total += batches[i].fitted.size();
      return total;
    endfunction

    function int unsigned drops_pending();
      int unsigned total = 0;
      foreach (batches[i])
        if (!batches[i].drops_cleared) foreach (batches[i].drops[r]) total += batches[i].drops[r];
      return total;
    endfunction

    // Whether the coming cycle is the last of the timer and has a batch with drops due
    function bit timer_ends_with_drop();
      return timer_running && timer_expiry == cycle && batches.size() != 0 &&
             batches[0].cycle + AddLatency == cycle && batches[0].dropped;
    endfunction

    // Note the kind of an entry leaving the log or captured as the first error
    function void note_entry(string where, log_entry_t entry);
      note({"TRANSLATE entry ", where}, entry.reason == RSN_TRANSLATE);
      note({"entry with a window hit ", where}, entry.window_hit);
      note({"entry with a received start page ", where}, !entry.window_hit
           && entry.xlat_page != '0);
    endfunction

    function log_outputs_t state_outputs();
      log_outputs_t out = '0;
      out.count = LOG_COUNT_W'(entries.size());
      out.oldest = (entries.size() != 0) ? entries[0] : '0;
      out.first_valid = first_valid;
      out.first = first_valid ? first : '0;
      foreach (drop_count[r]) out.drop_count[r] = DROP_COUNT_W'(drop_count[r]);
      return out;
    endfunction

    // Fit the records of this cycle in port and lane order
    function log_batch take_records(log_inputs_t in, int unsigned held);
      log_batch batch = new();
      int unsigned reserved = held + in_flight();
      batch.cycle = cycle;
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int l = 0; l < 2; l++) begin
          if (!in.valid[p][l]) continue;
          batch.records++;
          note("stray window index in a record", !in.record[p][l].window_hit
               && in.record[p][l].window != '0);
          if (reserved < LOG_DEPTH) begin
            batch.fitted.push_back(entry_of(p, in.record[p][l]));
            reserved++;
          end else begin
            if (counter_of(in.record[p][l].reason) >= 0) begin
              batch.drops[counter_of(in.record[p][l].reason)]++;
            end
            note("record without a violation reason dropped",
                 counter_of(in.record[p][l].reason) < 0);
            batch.dropped = 1'b1;
          end
        end
      end
      return batch;
    endfunction

    // Expected outputs of the current cycle, then the state of the next
    function log_outputs_t step(log_inputs_t in);
      log_outputs_t out = state_outputs();
      log_batch batch;
      log_batch due = null;
      log_entry_t adds[$];
      int unsigned held = entries.size();
      int unsigned after;
      bit popped;
      bit any_eight;
      int unsigned other_drops;

      // Records at the boundary now
      batch = take_records(in, held);
      if (batches.size() != 0 && batches[0].cycle + AddLatency == cycle) due = batches[0];
      if (due != null && !due.discarded && !in.clear_log) adds = due.fitted;

      // Events of this cycle
      popped = in.pop && held != 0;
      after = held - popped + adds.size();
      out.drop_event = (due != null) && due.dropped;
      out.threshold_event = adds.size() != 0 && in.threshold != 0 && after >= in.threshold;
      out.timer_event = timer_running && timer_expiry == cycle;

      // Timer
      note("clear stops the timer", in.clear_log && timer_running && !out.timer_event);
      note("clear in the last cycle of the timer", in.clear_log && out.timer_event);
      note("clear in the last cycle of the timer with entries due", in.clear_log &&
           out.timer_event && due != null && !due.discarded && due.fitted.size() != 0);
      note("clear in the last cycle of the timer with a drop", in.clear_log && out.timer_event &&
           out.drop_event);
      note("threshold stops the timer", !in.clear_log && timer_running && out.threshold_event &&
           !out.timer_event);
      if (in.clear_log) begin
        timer_running = 1'b0;
      end else if (out.timer_event) begin
        timer_running = 1'b0;
      end else if (timer_running && out.threshold_event) begin
        timer_running = 1'b0;
      end else if (!timer_running && adds.size() != 0 && !out.threshold_event && in.timer != 0) begin
        timer_running = 1'b1;
        timer_period = in.timer;
        timer_expiry = cycle + in.timer;
      end

      // Cases reached
      any_eight = 1'b0;
      foreach (batch.drops[r]) if (batch.drops[r] == NumLanes) any_eight = 1'b1;
      note("log fills in the middle of a batch", batch.fitted.size() != 0 && batch.dropped);
      note("eight drops of one reason in a cycle", any_eight);
      other_drops = 0;
      foreach (batch.drops[r]) if (r != TranslateCounter) other_drops += batch.drops[r];
      note("eight TRANSLATE drops in a cycle", batch.drops[TranslateCounter] == NumLanes);
      note("TRANSLATE and other drops in one cycle of eight records", batch.records == NumLanes
           && batch.drops[TranslateCounter] != 0 && other_drops != 0);
      note("log fills in the middle of a batch with TRANSLATE drops", batch.fitted.size() != 0
           && batch.drops[TranslateCounter] != 0);
      note("pop on an empty log", in.pop && held == 0);
      note("pop on an empty log with records in flight", in.pop && held == 0 && in_flight() != 0);
      note("pop in the cycle of a dropped batch", in.pop && batch.dropped);
      note("pop shows the next entry", popped && held >= 2);
      note("first entry into an empty log", adds.size() != 0 && held == 0);
      note("clear with records in flight", in.clear_log && in_flight() + batch.fitted.size() != 0);
      note("clear of drops still in flight", in.clear_drops &&
           drops_pending() + batch.dropped != 0);
      note("threshold event", out.threshold_event);
      note("threshold above 2048 with a full log", in.threshold > LOG_DEPTH && after == LOG_DEPTH);
      note("timer event", out.timer_event);
      note("timer event with period 1", out.timer_event && timer_period == 1);
      note("entries added with the timer at 0", adds.size() != 0 && in.timer == 0 &&
           !timer_running && !out.timer_event);
      note("threshold and timer in one cycle", out.threshold_event && out.timer_event);
      note("drop and timer in one cycle", out.drop_event && out.timer_event);
      note("pop while the timer runs", popped && timer_running);
      note("timer setting changed while running", timer_running && in.timer != timer_period);

      // Drop counters, a clear covering every drop not yet counted
      if (in.clear_drops) begin
        foreach (drop_count[r]) drop_count[r] = 0;
        foreach (batches[i]) batches[i].drops_cleared = 1'b1;
        batch.drops_cleared = 1'b1;
      end else if (due != null && !due.drops_cleared) begin
        foreach (drop_count[r]) begin
          drop_count[r] += due.drops[r];
          note("drop counter saturated", drop_count[r] > drop_max);
          note("drop counter held at its maximum", drop_count[r] - due.drops[r] == drop_max
               && due.drops[r] != 0);
          if (r == TranslateCounter) begin
            note("TRANSLATE drop counter saturated", drop_count[r] > drop_max);
            note("TRANSLATE drop counter held at its maximum", drop_count[r] - due.drops[r]
                 == drop_max && due.drops[r] != 0);
          end
          if (drop_count[r] > drop_max) drop_count[r] = drop_max;
        end
      end

      // Log, first error and records in flight
      if (in.clear_log) begin
        clear_raced = in_flight() + batch.fitted.size() != 0;
        entries.delete();
        first_valid = 1'b0;
        first = '0;
        foreach (batches[i]) batches[i].discarded = 1'b1;
        batch.discarded = 1'b1;
      end else begin
        if (popped) note_entry("popped", entries.pop_front());
        if (adds.size() != 0 && !first_valid) begin
          first_valid = 1'b1;
          first = adds[0];
          note_entry("as the first error", first);
          note("first error from a cycle of two or more records", due.records >= 2);
          note("first error from a cycle of eight records", due.records == NumLanes);
          note("first error after a clear that discarded records", clear_raced);
          clear_raced = 1'b0;
        end
        foreach (adds[i]) entries.push_back(adds[i]);
      end
      if (due != null) void'(batches.pop_front());
      if (batch.records != 0) batches.push_back(batch);
      cycle++;
      return out;
    endfunction
  endclass

endpackage
