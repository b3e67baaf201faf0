// Violation log reference model

localparam bit [15:0] REG_LOG_COUNT = 16'h0200;
localparam bit [15:0] REG_LOG_POP = 16'h0204;
localparam bit [15:0] REG_LOG_CLEAR = 16'h0208;
localparam bit [15:0] REG_LOG_ENTRY = 16'h0210;
localparam bit [15:0] REG_LOG_ENTRY_HIGH = 16'h02A0;
localparam bit [15:0] REG_FIRST_STATUS = 16'h0220;
localparam bit [15:0] REG_FIRST_ENTRY = 16'h0230;
localparam bit [15:0] REG_FIRST_ENTRY_HIGH = 16'h02B0;
localparam bit [15:0] REG_COAL_THRESHOLD = 16'h0240;
localparam bit [15:0] REG_COAL_TIMER = 16'h0244;
localparam bit [15:0] REG_DROP_COUNT = 16'h0260;
localparam bit [15:0] REG_DROP_COUNT_TRANSLATE = 16'h0284;

localparam int unsigned IRQ_THRESHOLD = 0;
localparam int unsigned IRQ_TIMER = 1;
localparam int unsigned IRQ_DROP = 2;

localparam int unsigned LOG_ENTRY_WORDS = LOG_ENTRY_W / 32;
localparam int unsigned LOG_LOW_WORDS = 4;
localparam int unsigned LOG_ADD_DELAY = 3;
localparam int unsigned LOG_VIEW_DEPTH = 1024;

// COMMIT_DONE as far as the model knows it
localparam bit [1:0] DONE_CLEAR = 2'd0;
localparam bit [1:0] DONE_SET = 2'd1;
localparam bit [1:0] DONE_UNKNOWN = 2'd2;

// Logger state as software sees it in one cycle
typedef struct packed {
  bit [LOG_COUNT_W-1:0] count;
  log_entry_t oldest;
  bit first_valid;
  log_entry_t first;
  bit [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_count;
  bit [2:0] status;
  bit [1:0] commit_done;
  bit [3:0] enable;
  bit [LOG_COUNT_W-1:0] threshold;
  bit [COAL_TIMER_W-1:0] timer;
} log_view_t;

// Address of word k of the oldest or the first-error entry
function automatic bit [15:0] entry_word_address(bit first_error, int unsigned word);
  if (word < LOG_LOW_WORDS)
    return (first_error ? REG_FIRST_ENTRY : REG_LOG_ENTRY) + 16'(4 * word);
  return (first_error ? REG_FIRST_ENTRY_HIGH : REG_LOG_ENTRY_HIGH) + 16'(4 * (word - LOG_LOW_WORDS));
endfunction

// Drop counter of a drop index, TRANSLATE last
function automatic bit [15:0] drop_count_address(int unsigned index);
  return REG_DROP_COUNT + 16'(4 * index);
endfunction

// Drop index of a violation reason, its counter's word offset from DROP_COUNT_1
function automatic int unsigned drop_counter(reason_e reason);
  if (reason == RSN_TRANSLATE) return (REG_DROP_COUNT_TRANSLATE - REG_DROP_COUNT) / 4;
  return int'(reason) - 1;
endfunction

// Log entry of a violation record at the bit places of the interface specification
function automatic log_entry_t spec_entry(int unsigned port, viol_t record);
  bit [LOG_ENTRY_W-1:0] bits = '0;
  bits[11:0] = record.rtag;
  bits[17:12] = record.stream;
  bits[21:18] = record.reason;
  bits[28:22] = record.region;
  bits[29] = record.region_hit;
  bits[38:30] = record.length;
  bits[90:39] = record.addr;
  bits[94:91] = record.opcode;
  bits[102:95] = record.partition;
  bits[114:103] = record.source;
  bits[116:115] = 2'(port);
  bits[167:128] = record.xlat_page;
  bits[173:168] = record.window;
  bits[174] = record.window_hit;
  return log_entry_t'(bits);
endfunction

// Register write as the model needs it
typedef struct {
  bit [15:0] addr;
  bit [31:0] data;
  bit [3:0] strobe;
  bit slverr;
} log_access_t;

// Record stamped with its boundary cycle
typedef struct {
  longint unsigned cycle;
  int unsigned port;
  int unsigned lane;
  log_entry_t entry;
  bit fitted;
} log_stamp_t;

// Records of one boundary cycle on their way into the log
class arn_tb_log_batch;
  longint unsigned cycle;
  log_entry_t entries[$];
  int unsigned drops[NUM_VIOL_REASONS];
  int unsigned dropped;
  bit keep_drops = 1'b1;
  bit discarded;
  bit has_first;
  log_entry_t first;
endclass

// Reasons that a violation record may carry
function automatic bit is_violation(reason_e reason);
  return reason inside {[RSN_OPCODE : RSN_PERMISSION], RSN_TRANSLATE};
endfunction

class arn_tb_log_model;
  virtual arn_tb_probe_if probe;
  virtual arn_tb_cfg_if cfg;
  arn_tb_scoreboard sb;

  // Set by the tests that use the model
  bit enabled;
  bit check_irq;
  bit keep_stamps;

  // Logger state
  log_entry_t entries[$];
  arn_tb_log_batch batches[$];
  bit first_valid;
  log_entry_t first;
  bit capture_armed;
  bit [DROP_COUNT_W-1:0] drop_count[NUM_VIOL_REASONS];
  bit [2:0] status;
  bit [1:0] commit_done;
  bit [3:0] enable;
  bit [LOG_COUNT_W-1:0] threshold;
  bit [COAL_TIMER_W-1:0] timer;
  bit timer_running;
  longint unsigned timer_expiry;

  // Cycle bookkeeping
  log_access_t accesses[longint unsigned];
  log_entry_t saved[$];
  bit have_saved;
  longint unsigned saved_cycle;
  log_view_t views[LOG_VIEW_DEPTH];
  longint unsigned view_cycles[LOG_VIEW_DEPTH];
  bit view_valid[LOG_VIEW_DEPTH];

  // Expected violations of each port, in request order
  arn_tb_request expected[NUM_PORTS][$];
  int unsigned history_index;

  // Counts for the tests
  log_stamp_t stamps[$];
  longint unsigned records_seen;
  longint unsigned records_by_port[NUM_PORTS];
  longint unsigned records_matched;
  longint unsigned entries_added;
  longint unsigned records_dropped;
  longint unsigned records_discarded;
  longint unsigned pops;
  longint unsigned empty_pops;
  longint unsigned empty_pops_in_flight;
  longint unsigned pops_against_full_batch;
  longint unsigned threshold_events;
  longint unsigned timer_events;
  longint unsigned drop_events;
  longint unsigned timer_starts;
  longint unsigned timer_stopped_by_threshold;
  longint unsigned full_timer_meets;
  longint unsigned threshold_timer_meets;
  longint unsigned clear_timer_meets;
  longint unsigned kept_by_event[3];
  longint unsigned irq_checks;
  longint unsigned irq_skipped;
  longint unsigned busiest_cycle_records;
  longint unsigned last_timer_start;
  longint unsigned last_timer_event;
  longint unsigned last_reset_cycle;

  function new(virtual arn_tb_probe_if probe);
    this.probe = probe;
    cfg = cfg_vif;
    clear_state();
  endfunction

  // Hardware reset values
  function void clear_state();
    entries.delete();
    batches.delete();
    first_valid = 1'b0;
    first = '0;
    capture_armed = 1'b1;
    foreach (drop_count[r]) drop_count[r] = '0;
    status = '0;
    commit_done = DONE_CLEAR;
    enable = '0;
    threshold = '0;
    timer = '0;
    timer_running = 1'b0;
    have_saved = 1'b0;
    accesses.delete();
  endfunction

  function void reset();
    clear_state();
    foreach (expected[p]) expected[p].delete();
    history_index = 0;
    stamps.delete();
  endfunction

  function void clear_counts();
    records_seen = 0;
    foreach (records_by_port[p]) records_by_port[p] = 0;
    records_matched = 0;
    entries_added = 0;
    records_dropped = 0;
    records_discarded = 0;
    pops = 0;
    empty_pops = 0;
    empty_pops_in_flight = 0;
    pops_against_full_batch = 0;
    threshold_events = 0;
    timer_events = 0;
    drop_events = 0;
    timer_starts = 0;
    timer_stopped_by_threshold = 0;
    full_timer_meets = 0;
    threshold_timer_meets = 0;
    clear_timer_meets = 0;
    foreach (kept_by_event[b]) kept_by_event[b] = 0;
    busiest_cycle_records = 0;
  endfunction

  // Sample every cycle, and apply each cycle one cycle late so that the tests have reported
  // the register writes of its access phase
  task run();
    longint unsigned cycle;
    forever begin
      @(cfg.cb);
      cycle = cfg.cb.cycle;
      if (have_saved) process(saved_cycle);
      store_view(cycle);
      if (!cfg.cb.rst_n) begin
        clear_state();
        last_reset_cycle = cycle;
      end else begin
        collect(cycle);
        have_saved = 1'b1;
        saved_cycle = cycle;
        if (check_irq && cycle > 0) compare_irq(cycle);
      end
    end
  endtask

  // Records of one cycle in log order: port, then lane
  function void collect(longint unsigned cycle);
    log_entry_t entry;
    viol_t record;
    int unsigned count = 0;
    saved.delete();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int lane = 0; lane < 2; lane++) begin
        if (!probe.cb.viol_valid[p][lane]) continue;
        record = probe.cb.viol_record[p][lane];
        entry = spec_entry(p, record);
        saved.push_back(entry);
        count++;
        records_seen++;
        records_by_port[p]++;
        if (enabled) match_record(p, record, cycle);
        if (keep_stamps)
          stamps.push_back('{cycle: cycle, port: p, lane: lane, entry: entry, fitted: 1'b0});
      end
    if (count > busiest_cycle_records) busiest_cycle_records = count;
  endfunction

  // Reported by the tests in the access cycle
  function void on_access(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe, bit slverr,
                          longint unsigned cycle);
    if (have_saved && saved_cycle > cycle || accesses.exists(cycle))
      report_error($sformatf("log model told of the write to 0x%04h in cycle %0d too late", addr,
                             cycle));
    accesses[cycle] = '{addr: addr, data: data, strobe: strobe, slverr: slverr};
  endfunction

  // A read of IRQ_STATUS shows COMMIT_DONE for the rest of the epoch
  function void on_status_read(bit [31:0] value);
    if (commit_done == DONE_UNKNOWN && value[IRQ_COMMIT_DONE]) commit_done = DONE_SET;
  endfunction

  function int unsigned in_flight();
    int unsigned total = 0;
    foreach (batches[i]) if (!batches[i].discarded) total += batches[i].entries.size();
    return total;
  endfunction

  // End of cycle n
  function void process(longint unsigned n);
    arn_tb_log_batch batch = new();
    arn_tb_log_batch done = null;
    log_access_t access;
    bit has_access = 1'b0;
    bit pop = 1'b0;
    bit clear_log = 1'b0;
    bit clear_drops = 1'b0;
    int unsigned held = entries.size();
    int unsigned flying = in_flight();
    int unsigned added = 0;
    bit threshold_event = 1'b0;
    bit timer_event = 1'b0;
    bit drop_event = 1'b0;
    bit was_running = timer_running;
    bit [2:0] set_bits;
    bit [2:0] clear_bits = '0;
    reason_e reason;

    if (accesses.exists(n)) begin
      access = accesses[n];
      accesses.delete(n);
      has_access = 1'b1;
      pop = access.addr == REG_LOG_POP && access.data[0];
      clear_log = access.addr == REG_LOG_CLEAR && access.data[0];
      clear_drops = access.addr == REG_LOG_CLEAR && access.data[1];
    end

    // Decide fit for this cycle alone
    batch.cycle = n;
    foreach (saved[i]) begin
      if (capture_armed && i == 0) begin
        batch.has_first = 1'b1;
        batch.first = saved[i];
        capture_armed = 1'b0;
      end
      if (held + flying + i < LOG_DEPTH) begin
        batch.entries.push_back(saved[i]);
      end else begin
        reason = saved[i].reason;
        if (is_violation(reason)) batch.drops[drop_counter(reason)]++;
        else report_error($sformatf("violation record with reason %0d in cycle %0d", reason, n));
        batch.dropped++;
        records_dropped++;
      end
    end
    if (keep_stamps) mark_fit(n, batch.entries.size());
    if (saved.size() != 0) batches.push_back(batch);
    have_saved = 1'b0;

    if (pop) begin
      pops++;
      if (held == 0) begin
        empty_pops++;
        if (flying != 0) empty_pops_in_flight++;
      end
      if (held != 0 && batch.dropped != 0) pops_against_full_batch++;
    end

    // Take the batch that reaches the log this cycle
    if (batches.size() != 0 && batches[0].cycle + LOG_ADD_DELAY == n) done = batches.pop_front();
    if (batches.size() != 0 && batches[0].cycle + LOG_ADD_DELAY < n)
      report_error($sformatf("log model left the batch of cycle %0d behind", batches[0].cycle));
    if (done != null) begin
      drop_event = done.dropped != 0;
      if (!clear_drops && done.keep_drops)
        foreach (done.drops[i]) add_drops(i, done.drops[i]);
      if (!clear_log && !done.discarded) added = done.entries.size();
    end

    if (clear_drops) begin
      foreach (drop_count[r]) drop_count[r] = '0;
      foreach (batches[i]) batches[i].keep_drops = 1'b0;
    end

    if (clear_log) begin
      if (done != null && !done.discarded) records_discarded += done.entries.size();
      foreach (batches[i]) begin
        if (!batches[i].discarded) records_discarded += batches[i].entries.size();
        batches[i].discarded = 1'b1;
      end
      entries.delete();
      first_valid = 1'b0;
      first = '0;
      capture_armed = 1'b1;
    end else begin
      if (pop && held != 0) void'(entries.pop_front());
      if (done != null && !done.discarded) begin
        foreach (done.entries[i]) entries.push_back(done.entries[i]);
        entries_added += added;
        if (done.has_first) begin
          first_valid = 1'b1;
          first = done.first;
        end
      end
    end

    // Run the coalescing rules
    threshold_event = added != 0 && threshold != 0 && entries.size() >= threshold;
    if (timer_running && n == timer_expiry) begin
      timer_event = 1'b1;
      timer_running = 1'b0;
      last_timer_event = n;
    end else if (timer_running && threshold_event) begin
      timer_running = 1'b0;
      timer_stopped_by_threshold++;
    end
    if (!was_running && added != 0 && !threshold_event && timer != 0) begin
      timer_running = 1'b1;
      timer_expiry = n + timer;
      timer_starts++;
      last_timer_start = n;
    end
    if (clear_log) begin
      if (timer_event) clear_timer_meets++;
      timer_running = 1'b0;
    end

    // Update the status bits, where a set in the cycle of a clear wins
    set_bits = {drop_event, timer_event, threshold_event};
    if (has_access && access.addr == REG_IRQ_STATUS) clear_bits = access.data[2:0];
    for (int b = 0; b < 3; b++) if (clear_bits[b] && set_bits[b]) kept_by_event[b]++;
    status = (status & ~clear_bits) | set_bits;
    threshold_events += threshold_event;
    timer_events += timer_event;
    drop_events += drop_event;
    if (timer_event && drop_event) full_timer_meets++;
    coverage.on_log(entries.size() == LOG_DEPTH, drop_event, timer_event);
    if (timer_event && threshold_event) threshold_timer_meets++;

    // Apply register writes at the end of the access phase
    if (has_access) begin
      if (access.addr == REG_IRQ_STATUS && access.data[IRQ_COMMIT_DONE] &&
          commit_done == DONE_SET)
        commit_done = DONE_CLEAR;
      if (access.addr == REG_COMMIT && access.data[0] && !access.slverr)
        commit_done = DONE_UNKNOWN;
      if (access.addr == REG_IRQ_ENABLE && access.strobe[0]) enable = access.data[3:0];
      if (access.addr == REG_COAL_THRESHOLD) begin
        if (access.strobe[0]) threshold[7:0] = access.data[7:0];
        if (access.strobe[1]) threshold[LOG_COUNT_W-1:8] = access.data[LOG_COUNT_W-1:8];
      end
      if (access.addr == REG_COAL_TIMER) begin
        if (access.strobe[0]) timer[7:0] = access.data[7:0];
        if (access.strobe[1]) timer[15:8] = access.data[15:8];
      end
    end
  endfunction

  function void add_drops(int unsigned index, int unsigned count);
    longint unsigned total = longint'(drop_count[index]) + count;
    drop_count[index] = (total > 32'hFFFF_FFFF) ? 32'hFFFF_FFFF : total[31:0];
  endfunction

  function void mark_fit(longint unsigned cycle, int unsigned fitted);
    int unsigned start = stamps.size();
    while (start > 0 && stamps[start-1].cycle >= cycle) start--;
    for (int i = start; i < stamps.size(); i++)
      if (stamps[i].cycle == cycle) stamps[i].fitted = (i - start) < fitted;
  endfunction

  // State held in a cycle
  function log_view_t current_view();
    log_view_t view;
    view.count = entries.size();
    view.oldest = (entries.size() != 0) ? entries[0] : '0;
    view.first_valid = first_valid;
    view.first = first;
    foreach (drop_count[i]) view.drop_count[i] = drop_count[i];
    view.status = status;
    view.commit_done = commit_done;
    view.enable = enable;
    view.threshold = threshold;
    view.timer = timer;
    return view;
  endfunction

  function void store_view(longint unsigned cycle);
    int unsigned index = cycle % LOG_VIEW_DEPTH;
    views[index] = current_view();
    view_cycles[index] = cycle;
    view_valid[index] = 1'b1;
  endfunction

  function bit view_at(longint unsigned cycle, output log_view_t view);
    int unsigned index = cycle % LOG_VIEW_DEPTH;
    view = current_view();
    if (!view_valid[index] || view_cycles[index] != cycle) begin
      report_error($sformatf("log model holds no state for cycle %0d", cycle));
      return 1'b0;
    end
    view = views[index];
    return 1'b1;
  endfunction

  // Entry word at a word address of the oldest or the first-error entry
  function bit entry_word(bit [15:0] addr, bit first_error, output int unsigned word);
    for (word = 0; word < LOG_ENTRY_WORDS; word++)
      if (addr == entry_word_address(first_error, word)) return 1'b1;
    return 1'b0;
  endfunction

  // Expected value of a logger or interrupt register read with its setup phase in a cycle
  function bit [31:0] register_value(bit [15:0] addr, longint unsigned cycle,
                                     output bit [31:0] known);
    log_view_t view;
    bit [31:0] value = '0;
    int unsigned word;
    known = '1;
    void'(view_at(cycle, view));
    if (addr == REG_IRQ_STATUS) begin
      value[2:0] = view.status;
      value[IRQ_COMMIT_DONE] = view.commit_done == DONE_SET;
      if (view.commit_done == DONE_UNKNOWN) known[IRQ_COMMIT_DONE] = 1'b0;
    end else if (addr == REG_IRQ_ENABLE) begin
      value[3:0] = view.enable;
    end else if (addr == REG_LOG_COUNT) begin
      value = 32'(view.count);
    end else if (entry_word(addr, 1'b0, word)) begin
      value = view.oldest[word*32+:32];
    end else if (addr == REG_FIRST_STATUS) begin
      value[0] = view.first_valid;
    end else if (entry_word(addr, 1'b1, word)) begin
      value = view.first[word*32+:32];
    end else if (addr == REG_COAL_THRESHOLD) begin
      value = 32'(view.threshold);
    end else if (addr == REG_COAL_TIMER) begin
      value = 32'(view.timer);
    end else if (addr >= REG_DROP_COUNT && addr <= drop_count_address(NUM_VIOL_REASONS - 1)) begin
      value = view.drop_count[(addr-REG_DROP_COUNT)/4];
    end
    if (addr[1:0] != 0) value = '0;
    return value;
  endfunction

  // irq is IRQ_STATUS and IRQ_ENABLE of the cycle before
  function void compare_irq(longint unsigned cycle);
    log_view_t view;
    bit expected;
    if (cycle - 1 == last_reset_cycle) begin
      irq_checks++;
      if (cfg.cb.irq !== 1'b0) report_error($sformatf("irq high in cycle %0d, the first after reset", cycle));
      return;
    end
    if (!view_at(cycle - 1, view)) return;
    expected = |(view.status & view.enable[2:0]);
    if (!expected && view.enable[IRQ_COMMIT_DONE]) begin
      if (view.commit_done == DONE_UNKNOWN) begin
        irq_skipped++;
        return;
      end
      expected = view.commit_done == DONE_SET;
    end
    irq_checks++;
    if (cfg.cb.irq !== expected)
      report_error($sformatf(
                   "irq %0d in cycle %0d, expected %0d (status 0x%0h, enable 0x%0h, COMMIT_DONE %0d in cycle %0d)",
                   cfg.cb.irq, cycle, expected, view.status, view.enable, view.commit_done,
                   cycle - 1));
  endfunction

  // Reference side
  function void pull_requests();
    if (sb == null) return;
    while (history_index < sb.history.size()) begin
      expected[sb.history[history_index].port].push_back(sb.history[history_index]);
      history_index++;
    end
  endfunction

  // The window fields come from the table that judged the request, so an entry keeps them after
  // a later commit moves the window
  function viol_t expected_viol(arn_tb_request req, decision_t decision);
    viol_t viol = '0;
    viol.window_hit = decision.window_hit;
    viol.window = WINDOW_IDX_W'(decision.window);
    viol.xlat_page = decision.page;
    viol.source = req.hdr.source;
    viol.partition = req.hdr.partition;
    viol.opcode = req.hdr.opcode;
    viol.addr = req.hdr.addr;
    viol.length = req.hdr.length;
    viol.region_hit = decision.region_hit;
    viol.region = REGION_IDX_W'(decision.region);
    viol.reason = decision.reason;
    viol.stream = req.hdr.stream;
    viol.rtag = req.hdr.rtag;
    return viol;
  endfunction

  // Denying decisions of every table the request may have seen, and whether one permits it
  function void candidate_denials(arn_tb_request req, ref decision_t denials[$],
                                  output bit may_permit);
    int unsigned versions[$];
    decision_t decision;
    sb.candidate_versions(req, versions);
    denials.delete();
    may_permit = 1'b0;
    foreach (versions[i]) begin
      decision = sb.decision(req, versions[i]);
      if (decision.permit) may_permit = 1'b1;
      else denials.push_back(decision);
    end
  endfunction

  function string describe_viol(viol_t viol);
    return $sformatf(
        "reason %0d region %0d hit %0d op %0d len %0d addr 0x%0h src 0x%0h part %0d stream %0d rtag 0x%0h xlat_page 0x%0h window %0d hit %0d",
        viol.reason, viol.region, viol.region_hit, viol.opcode, viol.length, viol.addr,
        viol.source, viol.partition, viol.stream, viol.rtag, viol.xlat_page, viol.window,
        viol.window_hit);
  endfunction

  function string describe_entry(log_entry_t entry);
    return $sformatf(
        "port %0d reason %0d region %0d hit %0d op %0d len %0d addr 0x%0h src 0x%0h part %0d stream %0d rtag 0x%0h xlat_page 0x%0h window %0d hit %0d reserved 0x%0h 0x%0h",
        entry.port, entry.reason, entry.region, entry.region_hit, entry.opcode, entry.length,
        entry.addr, entry.source, entry.partition, entry.stream, entry.rtag, entry.xlat_page,
        entry.window, entry.window_hit, entry.reserved_low, entry.reserved_high);
  endfunction

  // Match one record to the next violation the reference model predicts for its port
  function void match_record(int unsigned port, viol_t record, longint unsigned cycle);
    arn_tb_request req;
    decision_t denials[$];
    bit may_permit;
    pull_requests();
    forever begin
      if (expected[port].size() == 0) begin
        report_error($sformatf("port %0d: violation record in cycle %0d with no request left: %s",
                               port, cycle, describe_viol(record)));
        return;
      end
      req = expected[port][0];
      candidate_denials(req, denials, may_permit);
      if (denials.size() == 0) begin
        void'(expected[port].pop_front());
        continue;
      end
      foreach (denials[i])
        if (expected_viol(req, denials[i]) == record) begin
          void'(expected[port].pop_front());
          records_matched++;
          return;
        end
      void'(expected[port].pop_front());
      if (may_permit) continue;
      report_error($sformatf("port %0d: violation record in cycle %0d is %s, expected %s", port,
                             cycle, describe_viol(record), describe_viol(expected_viol(
                             req, denials[0]))));
      return;
    end
  endfunction

  // Every denied request must have left its record
  function void final_check();
    decision_t denials[$];
    bit may_permit;
    int unsigned missing = 0;
    pull_requests();
    foreach (expected[p])
      foreach (expected[p][i]) begin
        candidate_denials(expected[p][i], denials, may_permit);
        if (denials.size() != 0 && !may_permit) begin
          missing++;
          if (missing <= 5)
            report_error($sformatf("no violation record for %s (%s)", expected[p][i].describe(),
                                   describe_viol(expected_viol(expected[p][i], denials[0]))));
        end
      end
    check(missing == 0, $sformatf("%0d violations left no record", missing));
    foreach (expected[p]) expected[p].delete();
  endfunction

  // Violations per drop index the reference model predicts from a point in the history. Tables
  // around a commit can deny one request for different reasons, so a request counts under the
  // reason of the table its response was matched to.
  function void predicted_by_reason(int unsigned from, ref longint unsigned counts[NUM_VIOL_REASONS]);
    decision_t denials[$];
    arn_tb_request req;
    reason_e reason;
    bit may_permit;
    bit fits;
    foreach (counts[i]) counts[i] = 0;
    for (int i = from; i < sb.history.size(); i++) begin
      req = sb.history[i];
      candidate_denials(req, denials, may_permit);
      if (denials.size() == 0 || may_permit) continue;

      // Take the reason of the response if a candidate gives it, else the one reason of them all
      reason = denials[0].reason;
      fits = 1'b1;
      if (req.responded) begin
        fits = 1'b0;
        foreach (denials[d]) if (denials[d].reason == req.response.reason) fits = 1'b1;
        if (fits) reason = req.response.reason;
      end else begin
        foreach (denials[d]) if (denials[d].reason != reason) fits = 1'b0;
      end
      if (!fits)
        report_error($sformatf("%s (answered %0d, reason %0d) fits none of its candidate tables: %s",
                               req.describe(), req.responded, req.response.reason,
                               describe_viol(expected_viol(req, denials[0]))));
      counts[drop_counter(reason)]++;
    end
  endfunction
endclass
