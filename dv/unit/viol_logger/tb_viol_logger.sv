// Violation logger testbench

module tb_viol_logger;
  import arn_pkg::*;
  import viol_logger_model_pkg::*;

  localparam int unsigned MaxPrinted = 30;
  localparam int unsigned AccessSpacing = 2;
  localparam int unsigned NarrowDropW = 5;
  localparam int unsigned NarrowDropMax = (1 << NarrowDropW) - 1;
  localparam int unsigned TranslatePercent = 15;
  localparam int unsigned StrayPercent = 10;

  logic clk;
  logic rst_n;
  log_inputs_t drive;
  longint unsigned cycle;
  int unsigned passed;
  int unsigned failed;
  string checking;

  viol_logger_model model;
  viol_logger_model narrow_model;

  // Stimulus settings of the current phase
  int unsigned record_percent;
  int unsigned one_reason_percent;
  int unsigned full_batch_percent;
  int unsigned pop_percent;
  int unsigned clear_log_percent;
  int unsigned clear_drops_percent;
  int unsigned setting_percent;
  bit [LOG_COUNT_W-1:0] threshold_choices[$];
  bit [COAL_TIMER_W-1:0] timer_choices[$];
  longint unsigned last_access;
  bit [LOG_COUNT_W-1:0] next_threshold;
  bit [COAL_TIMER_W-1:0] next_timer;

  // Records and drops of the directed drop phase, counted from the stimulus alone
  int unsigned directed_sent;
  longint unsigned directed_drops[NUM_VIOL_REASONS];

  // Clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Device under test, driven as the ports and the register block would
  arn_viol_if viol[NUM_PORTS] ();
  arn_log_if log_bus ();

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_port
    assign viol[p].valid = drive.valid[p];
    assign viol[p].record = drive.record[p];
  end

  assign log_bus.pop = drive.pop;
  assign log_bus.clear_log = drive.clear_log;
  assign log_bus.clear_drops = drive.clear_drops;
  assign log_bus.threshold = drive.threshold;
  assign log_bus.timer = drive.timer;

  arn_viol_logger dut (
      .clk(clk),
      .rst_n(rst_n),
      .viol(viol),
      .log(log_bus)
  );

  // Second logger with narrow drop counters, so that they saturate within the run
  arn_log_if narrow_bus ();

  assign narrow_bus.pop = drive.pop;
  assign narrow_bus.clear_log = drive.clear_log;
  assign narrow_bus.clear_drops = drive.clear_drops;
  assign narrow_bus.threshold = drive.threshold;
  assign narrow_bus.timer = drive.timer;

  arn_viol_logger #(
      .DropCountW(NarrowDropW)
  ) narrow_dut (
      .clk(clk),
      .rst_n(rst_n),
      .viol(viol),
      .log(narrow_bus)
  );

  function automatic log_outputs_t observed(virtual arn_log_if bus);
    log_outputs_t out;
    out.count = bus.count;
    out.oldest = bus.oldest;
    out.first_valid = bus.first_valid;
    out.first = bus.first;
    out.drop_count = bus.drop_count;
    out.threshold_event = bus.threshold_event;
    out.timer_event = bus.timer_event;
    out.drop_event = bus.drop_event;
    return out;
  endfunction

  function automatic void check(bit condition, string message);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      if (failed <= MaxPrinted) $display("[%0d] ERROR: %s: %s", cycle, checking, message);
      if (failed == MaxPrinted) $display("further errors are counted but not printed");
    end
  endfunction

  // Compare an entry in three parts, so that a failure names its fields
  function automatic void compare_entry(string name, log_entry_t expected, log_entry_t seen);
    check(seen[127:0] === expected[127:0], $sformatf(
          "%s entry bits [127:0] 0x%032h, expected 0x%032h", name, seen[127:0],
          expected[127:0]));
    check(seen.xlat_page === expected.xlat_page && seen.window === expected.window
          && seen.window_hit === expected.window_hit, $sformatf(
          "%s entry xlat_page 0x%010h, window %0d, window_hit %0d, expected 0x%010h, %0d, %0d",
          name, seen.xlat_page, seen.window, seen.window_hit, expected.xlat_page,
          expected.window, expected.window_hit));
    check(seen.reserved_high === expected.reserved_high, $sformatf(
          "%s entry bits [191:175] 0x%05h, expected 0x%05h", name, seen.reserved_high,
          expected.reserved_high));
  endfunction

  // Compare every output with the model, field by field
  function automatic void compare(log_outputs_t expected, log_outputs_t seen);
    check(seen.count === expected.count, $sformatf("count %0d, expected %0d", seen.count,
                                                    expected.count));
    compare_entry("oldest", expected.oldest, seen.oldest);
    check(seen.first_valid === expected.first_valid, $sformatf(
          "first_valid %0d, expected %0d", seen.first_valid, expected.first_valid));
    compare_entry("first", expected.first, seen.first);
    for (int r = 0; r < NUM_VIOL_REASONS; r++)
      check(seen.drop_count[r] === expected.drop_count[r], $sformatf(
            "drop counter %0d is %0d, expected %0d", r, seen.drop_count[r],
            expected.drop_count[r]));
    check(seen.threshold_event === expected.threshold_event, $sformatf(
          "threshold_event %0d, expected %0d", seen.threshold_event, expected.threshold_event));
    check(seen.timer_event === expected.timer_event, $sformatf(
          "timer_event %0d, expected %0d", seen.timer_event, expected.timer_event));
    check(seen.drop_event === expected.drop_event, $sformatf(
          "drop_event %0d, expected %0d", seen.drop_event, expected.drop_event));
  endfunction

  // Step both models and compare both loggers
  function automatic void check_cycle();
    checking = "logger";
    compare(model.step(drive), observed(log_bus));
    checking = "narrow logger";
    compare(narrow_model.step(drive), observed(narrow_bus));
  endfunction

  // Draw a violation reason, TRANSLATE at its own rate
  function automatic reason_e random_reason();
    if (($urandom % 100) < TranslatePercent) return RSN_TRANSLATE;
    return reason_e'(1 + $urandom % (NUM_VIOL_REASONS - 1));
  endfunction

  function automatic viol_t random_record(reason_e reason);
    viol_t record;
    bit malformed = reason inside {[RSN_OPCODE : RSN_DCOUNT]};
    bit translating = reason == RSN_TRANSLATE || ($urandom % 2) == 0;
    record.source = SRC_W'($urandom);
    record.partition = PART_W'($urandom);
    record.opcode = opcode_e'($urandom % 16);
    record.addr = {20'($urandom), 32'($urandom)};
    record.length = LEN_W'($urandom);
    record.region_hit = reason inside {RSN_STRADDLE, RSN_PERMISSION};
    record.region = '0;
    if (record.region_hit) begin
      record.region = REGION_IDX_W'($urandom);
    end
    record.reason = reason;
    record.stream = STREAM_W'($urandom);
    record.rtag = RTAG_W'($urandom);

    // Fill the translation fields as a translating or a plain port would
    record.window_hit = 1'b0;
    record.window = '0;
    record.xlat_page = '0;
    if (!malformed && !translating) begin
      record.xlat_page = record.addr[ADDR_W-1:PAGE_OFFSET_W];
    end else if (!malformed && reason != RSN_TRANSLATE) begin
      record.window_hit = !(reason inside {RSN_SOURCE, RSN_PARTITION}) || ($urandom % 2) == 0;
      if (record.window_hit) begin
        record.window = WINDOW_IDX_W'($urandom);
        record.xlat_page = {8'($urandom), 32'($urandom)};
      end
    end

    // Leave stray index bits beside a clear hit bit now and then
    if (!record.region_hit && ($urandom % 100) < StrayPercent) begin
      record.region = REGION_IDX_W'($urandom);
    end
    if (!record.window_hit && ($urandom % 100) < StrayPercent) begin
      record.window = WINDOW_IDX_W'($urandom);
    end
    return record;
  endfunction

  // Records and register accesses of one cycle
  function automatic log_inputs_t next_inputs();
    log_inputs_t in = '0;
    reason_e reason = random_reason();
    bit one_reason = ($urandom % 100) < one_reason_percent;
    bit full_batch = ($urandom % 100) < full_batch_percent;
    bit access_free = cycle >= last_access + AccessSpacing;
    int unsigned pick;

    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < 2; l++) begin
        in.valid[p][l] = full_batch || ($urandom % 100) < record_percent;
        in.record[p][l] = random_record(one_reason ? reason : random_reason());
      end
    end

    // A setting written in the last access applies from this cycle
    in.threshold = next_threshold;
    in.timer = next_timer;

    // One APB access at a time, each taking a setup and an access cycle
    if (access_free) begin
      pick = $urandom % 100;
      if (pick < pop_percent) begin
        in.pop = 1'b1;
      end else if (pick < pop_percent + clear_log_percent) begin
        in.clear_log = 1'b1;
        in.clear_drops = ($urandom % 100) < 30;
      end else if (pick < pop_percent + clear_log_percent + clear_drops_percent) begin
        in.clear_drops = 1'b1;
      end else if (pick < pop_percent + clear_log_percent + clear_drops_percent + setting_percent)
      begin
        if ($urandom % 2 == 0 && threshold_choices.size() != 0)
          next_threshold = threshold_choices[$urandom%threshold_choices.size()];
        else if (timer_choices.size() != 0)
          next_timer = timer_choices[$urandom%timer_choices.size()];
        last_access = cycle;
      end
    end

    if (in.pop || in.clear_log || in.clear_drops) last_access = cycle;
    return in;
  endfunction

  // Drive one cycle just after the edge and check it before the next
  task automatic run_cycle(bit in_reset = 1'b0, bit quiet = 1'b0);
    @(posedge clk);
    #1;
    rst_n = !in_reset;
    if (in_reset || quiet) begin
      drive = '0;
      drive.threshold = next_threshold;
      drive.timer = next_timer;
    end else begin
      drive = next_inputs();
    end
    #3;
    if (in_reset) begin
      model.reset();
      model.cycle++;
      narrow_model.reset();
      narrow_model.cycle++;
    end else begin
      check_cycle();
    end
    cycle++;
  endtask

  task automatic settings(int unsigned records, int unsigned pops, int unsigned clears,
                          int unsigned drop_clears, int unsigned writes);
    record_percent = records;
    pop_percent = pops;
    clear_log_percent = clears;
    clear_drops_percent = drop_clears;
    setting_percent = writes;
    one_reason_percent = 0;
    full_batch_percent = 0;
  endtask

  task automatic phase(string label, int unsigned cycles);
    for (int i = 0; i < cycles; i++) run_cycle();
    $display("[%0d] %s: %0d entries held, %0d checks passed, %0d failed", cycle, label,
             model.entries.size(), passed, failed);
  endtask

  task automatic idle(int unsigned cycles);
    for (int i = 0; i < cycles; i++) run_cycle(1'b0, 1'b1);
  endtask

  // Strobes only, no records
  task automatic pop_until_empty();
    int unsigned guard = 0;
    settings(0, 100, 0, 0, 0);
    while ((model.entries.size() != 0 || model.in_flight() != 0) && guard < 10000) begin
      run_cycle();
      guard++;
    end
    check(model.entries.size() == 0 && model.in_flight() == 0,
          "log not emptied by pops within 10,000 cycles");
    phase("log emptied by pops, then pops on the empty log", 40);
  endtask

  task automatic directed_first_error();
    // Turn coalescing off and let the pipeline empty
    settings(0, 0, 0, 0, 0);
    next_threshold = '0;
    next_timer = '0;
    idle(30);

    // Clear, then eight records at once
    force_access(1'b0, 1'b1, 1'b0);
    record_percent = 0;
    full_batch_percent = 100;
    run_cycle();
    full_batch_percent = 0;
    idle(8);

    // Clear with records in flight, then a cycle whose first record is lane 1 of port 1
    record_percent = 100;
    run_cycle();
    run_cycle();
    force_access(1'b0, 1'b1, 1'b0);
    record_partial('{0, 0, 0, 1, 1, 0, 1, 1});
    idle(8);

    // Records arriving in every cycle around a clear
    record_percent = 60;
    repeat (3) run_cycle();
    force_access(1'b0, 1'b1, 1'b1);
    repeat (3) run_cycle();
    idle(8);
    $display("[%0d] first-error cases done, %0d checks passed, %0d failed", cycle, passed, failed);
  endtask

  // Clear the log in the last cycle of the timer while a batch with drops is due
  task automatic clear_at_timer_with_drop();
    int unsigned guard = 0;

    // Refill the log, with pops that make room for one entry at a time
    settings(95, 30, 0, 0, 30);
    full_batch_percent = 30;
    while (!model.timer_ends_with_drop() && guard < 5000) begin
      run_cycle();
      guard++;
    end
    force_access(1'b0, 1'b1, 1'b0);
    idle(8);
    $display("[%0d] clear in the last cycle of the timer with a drop, after %0d cycles", cycle,
             guard);
  endtask

  // One strobe cycle with no records unless the phase settings add them
  task automatic force_access(bit pop, bit clear_log, bit clear_drops);
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    drive = next_inputs();
    drive.pop = pop;
    drive.clear_log = clear_log;
    drive.clear_drops = clear_drops;
    last_access = cycle;
    #3;
    check_cycle();
    cycle++;
  endtask

  // One cycle with exactly the given lanes valid, port 0 lane 0 first
  task automatic record_partial(bit lanes[NumLanes]);
    @(posedge clk);
    #1;
    drive = '0;
    drive.threshold = next_threshold;
    drive.timer = next_timer;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int l = 0; l < 2; l++) begin
        drive.valid[p][l] = lanes[2*p+l];
        drive.record[p][l] = random_record(random_reason());
      end
    #3;
    check_cycle();
    cycle++;
  endtask

  // One cycle of directed records, lanes in log order and RSN_NONE for an empty lane unless
  // send_none is set
  task automatic record_reasons(reason_e reasons[NumLanes], bit send_none = 1'b0);
    @(posedge clk);
    #1;
    drive = '0;
    drive.threshold = next_threshold;
    drive.timer = next_timer;
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int l = 0; l < 2; l++) begin
        reason_e reason = reasons[2*p+l];
        if (reason == RSN_NONE && !send_none) continue;
        drive.valid[p][l] = 1'b1;
        drive.record[p][l] = random_record(reason);
        if (directed_sent >= LOG_DEPTH && reason inside {[RSN_OPCODE : RSN_PERMISSION]}) begin
          directed_drops[reason-1]++;
        end
        if (directed_sent >= LOG_DEPTH && reason == RSN_TRANSLATE) begin
          directed_drops[NUM_VIOL_REASONS-1]++;
        end
        directed_sent++;
      end
    end
    #3;
    check_cycle();
    cycle++;
  endtask

  // Compare every drop counter with the stimulus count, the narrow ones saturating
  task automatic check_directed_drops(string label);
    longint unsigned narrow;
    checking = label;
    for (int r = 0; r < NUM_VIOL_REASONS; r++) begin
      narrow = (directed_drops[r] > NarrowDropMax) ? NarrowDropMax : directed_drops[r];
      check(log_bus.drop_count[r] == DROP_COUNT_W'(directed_drops[r]), $sformatf(
            "drop counter %0d is %0d, %0d records of its reason sent to the full log", r,
            log_bus.drop_count[r], directed_drops[r]));
      check(narrow_bus.drop_count[r] == DROP_COUNT_W'(narrow), $sformatf(
            "narrow drop counter %0d is %0d, expected %0d", r, narrow_bus.drop_count[r],
            narrow));
    end
    $display("[%0d] %s: TRANSLATE counter %0d (narrow %0d), %0d checks passed, %0d failed",
             cycle, label, log_bus.drop_count[NUM_VIOL_REASONS-1],
             narrow_bus.drop_count[NUM_VIOL_REASONS-1], passed, failed);
  endtask

  // Fill the log with mixed reasons, then count the drops of full cycles against the stimulus
  task automatic translate_drops();
    reason_e all_translate[NumLanes] = '{default: RSN_TRANSLATE};
    reason_e mixed[NumLanes] = '{
        RSN_TRANSLATE,
        RSN_OPCODE,
        RSN_TRANSLATE,
        RSN_PERMISSION,
        RSN_TRANSLATE,
        RSN_SOURCE,
        RSN_TRANSLATE,
        RSN_TRANSLATE
    };
    reason_e filling[NumLanes] = '{
        RSN_OPCODE,
        RSN_TRANSLATE,
        RSN_TRANSLATE,
        RSN_ALIGN,
        RSN_TRANSLATE,
        RSN_TRANSLATE,
        RSN_TRANSLATE,
        RSN_PERMISSION
    };
    reason_e lanes[NumLanes];

    // Turn coalescing off, let the pipeline empty, then clear the log and the counters
    settings(0, 0, 0, 0, 0);
    next_threshold = '0;
    next_timer = '0;
    idle(30);
    force_access(1'b0, 1'b1, 1'b1);
    directed_sent = 0;
    foreach (directed_drops[r]) directed_drops[r] = 0;

    // Fill to 2,043 entries, so that the next batch keeps five of its eight records
    lanes = '{default: RSN_NONE};
    lanes[0] = RSN_TRANSLATE;
    lanes[2] = RSN_SOURCE;
    lanes[5] = RSN_TRANSLATE;
    record_reasons(lanes);
    repeat (255) begin
      foreach (lanes[i]) lanes[i] = random_reason();
      record_reasons(lanes);
    end
    record_reasons(filling);
    idle(5);
    checking = "fill";
    check(log_bus.count == LOG_COUNT_W'(LOG_DEPTH), $sformatf(
          "log holds %0d entries after the fill", log_bus.count));
    check_directed_drops("batch that fills the log");

    // Send eight TRANSLATE records in one cycle, then eight of mixed reasons
    record_reasons(all_translate);
    idle(5);
    check_directed_drops("eight TRANSLATE records in one cycle");
    record_reasons(mixed);
    idle(5);
    check_directed_drops("five TRANSLATE records among eight in one cycle");

    // Run back-to-back cycles until the narrow TRANSLATE counter saturates
    repeat (40) begin
      foreach (lanes[i]) begin
        if ($urandom % 100 < 20) lanes[i] = RSN_NONE;
        else if ($urandom % 2 == 0) lanes[i] = RSN_TRANSLATE;
        else lanes[i] = random_reason();
      end
      record_reasons(lanes);
    end
    idle(5);
    check_directed_drops("back-to-back cycles of mixed reasons");
    check(directed_drops[NUM_VIOL_REASONS-1] > NarrowDropMax,
          "too few TRANSLATE drops to saturate the narrow counter");
    record_reasons(all_translate);
    idle(5);
    check_directed_drops("eight TRANSLATE records on the saturated narrow counter");
  endtask

  // Send records without a violation reason to the full log, which must count none of them
  task automatic non_violation_drops();
    reason_e mixed[NumLanes] = '{
        RSN_SLVERR,
        RSN_OPCODE,
        RSN_DECERR,
        RSN_TRANSLATE,
        RSN_NONE,
        RSN_PERMISSION,
        RSN_SLVERR,
        RSN_DECERR
    };
    reason_e none_counted[NumLanes] = '{
        RSN_NONE,
        RSN_SLVERR,
        RSN_DECERR,
        RSN_SLVERR,
        RSN_DECERR,
        RSN_NONE,
        RSN_SLVERR,
        RSN_SLVERR
    };

    checking = "full log before the records without a violation reason";
    check(log_bus.count == LOG_COUNT_W'(LOG_DEPTH), $sformatf(
          "log holds %0d entries, not a full log", log_bus.count));

    // Turn every assertion off over the one edge that samples each of these cycles. The checker
    // rejects a record without a violation reason, and Verilator ignores the scope argument of
    // $assertoff, so the one assertion cannot be turned off alone.
    record_reasons(mixed, 1'b1);
    $assertoff;
    idle(1);
    $asserton;
    idle(4);
    check_directed_drops("SLVERR, DECERR and NONE records among violations on the full log");

    record_reasons(none_counted, 1'b1);
    $assertoff;
    idle(1);
    $asserton;
    idle(4);
    check_directed_drops("eight records without a violation reason on the full log");
  endtask

  // Sequence of phases
  initial begin
    model = new();
    narrow_model = new(NarrowDropW);
    cycle = 0;
    passed = 0;
    failed = 0;
    last_access = 0;
    next_threshold = '0;
    next_timer = '0;
    drive = '0;
    rst_n = 1'b0;

    // Reset
    for (int i = 0; i < 3; i++) run_cycle(1'b1);
    settings(0, 0, 0, 0, 0);
    idle(4);

    // Sparse records with pops, coalescing settings changing underneath
    $display("[%0d] sparse records", cycle);
    threshold_choices = '{0, 1, 2, 3, 5, 8};
    timer_choices = '{0, 1, 2, 3, 7, 20};
    settings(6, 25, 0, 0, 20);
    phase("sparse records with pops", 3000);
    directed_first_error();
    translate_drops();
    non_violation_drops();
    pop_until_empty();

    // Fill the log in the middle of batches and keep it full
    threshold_choices = '{0, 2000, 2047, 2048, 2049, 3000, 4095};
    timer_choices = '{1, 2, 40, 1000};
    settings(70, 0, 0, 0, 5);
    one_reason_percent = 30;
    full_batch_percent = 20;
    phase("log filled", 700);
    settings(90, 45, 0, 0, 5);
    one_reason_percent = 50;
    full_batch_percent = 50;
    phase("full log with pops", 2000);
    settings(90, 0, 0, 20, 5);
    one_reason_percent = 50;
    phase("full log with drop counter clears", 1000);
    pop_until_empty();

    // Clears racing records in the pipeline
    threshold_choices = '{0, 1, 4, 16, 64};
    timer_choices = '{0, 1, 3, 9, 30};
    settings(30, 20, 8, 8, 15);
    phase("clears racing records", 4000);

    // Coalescing alone, then with pops holding the count near the threshold
    threshold_choices = '{0, 1, 2, 10, 100, 2048, 2049, 4095};
    timer_choices = '{0, 1, 2, 5, 50, 400};
    settings(3, 0, 0, 0, 25);
    phase("coalescing with few records", 5000);
    settings(25, 40, 1, 0, 20);
    phase("coalescing with pops", 5000);

    // Full log while the timer runs out
    threshold_choices = '{0};
    timer_choices = '{1, 2, 3};
    settings(95, 30, 0, 0, 30);
    full_batch_percent = 30;
    phase("full log with short timers", 800);
    pop_until_empty();
    clear_at_timer_with_drop();

    // Reset with records and entries in flight, then traffic again
    settings(60, 20, 0, 0, 10);
    phase("before reset", 300);
    run_cycle(1'b1);
    run_cycle(1'b1);
    settings(0, 0, 0, 0, 0);
    idle(4);
    settings(40, 20, 5, 5, 10);
    phase("after reset", 2000);

    // Every listed case must have been reached
    foreach (model.seen[name]) begin
      $display("%6d  %s", model.seen[name], name);
      if (name inside {"drop counter saturated", "drop counter held at its maximum",
                       "TRANSLATE drop counter saturated",
                       "TRANSLATE drop counter held at its maximum"}) begin
        continue;
      end
      check(model.seen[name] != 0, $sformatf("case not reached: %s", name));
    end
    foreach (narrow_model.seen[name]) begin
      $display("%6d  %s (narrow logger, %0d-bit drop counters)", narrow_model.seen[name], name,
               NarrowDropW);
      check(narrow_model.seen[name] != 0, $sformatf("case not reached by the narrow logger: %s",
                                                    name));
    end

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "violation logger test failed");
    $finish;
  end

endmodule
