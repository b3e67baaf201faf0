  // Violation logger and interrupt tests, included in the test class

  localparam int unsigned FloodCycles = 100000;
  localparam int unsigned AllPortFloodCycles = 20000;
  localparam int unsigned FullTimerCycles = 40;
  localparam int unsigned ZeroLoadBoundary = 7;
  localparam bit [PART_W-1:0] BarredPartition = 8'hEE;
  localparam int unsigned KindMalformed = 4;
  localparam int unsigned KindDeniedAtomic = 4;
  localparam int unsigned KindStraddleOrRead = 3;

  region_t log_regions[$];
  bit flood_stop;
  longint unsigned logged_by_reason[NUM_VIOL_REASONS];

  task run_log_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "log_flood": log_flood();
      "log_full_timer": log_full_timer();
      "log_first_error": log_first_error();
      "log_drain": log_drain();
      "log_coalesce": log_coalesce();
      "log_reset": log_reset();
      "wide_fields": wide_fields();
      default: found = 1'b0;
    endcase
  endtask

  // Register access reported to the log model
  task log_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit slverr;
    env.apb.access(1'b1, addr, data, strobe, unused, slverr);
    env.log_model.on_access(addr, data, strobe, slverr, env.apb.last_access_cycle);
  endtask

  task log_read(bit [15:0] addr, output bit [31:0] value);
    bit [31:0] expected;
    bit [31:0] known;
    longint unsigned setup;
    env.apb.read(addr, value);
    setup = env.apb.last_access_cycle - 1;
    expected = env.log_model.register_value(addr, setup, known);
    check((value & known) == (expected & known), $sformatf(
          "read of 0x%04h set up in cycle %0d returned 0x%08h, expected 0x%08h (mask 0x%08h)",
          addr, setup, value, expected, known));
    if (addr == REG_IRQ_STATUS) env.log_model.on_status_read(value);
  endtask

  // Access phase in the given cycle
  task log_write_at(bit [15:0] addr, bit [31:0] data, longint unsigned access_cycle);
    check(env.now() + 3 <= access_cycle, $sformatf(
          "write of 0x%04h wanted in cycle %0d, already cycle %0d", addr, access_cycle, env.now()));
    wait_until(access_cycle - 3);
    log_write(addr, data);
    check(env.apb.last_access_cycle == access_cycle, $sformatf(
          "write of 0x%04h had its access phase in cycle %0d, wanted %0d", addr,
          env.apb.last_access_cycle, access_cycle));
  endtask

  // Setup phase in the given cycle
  task log_read_at(bit [15:0] addr, longint unsigned setup, output bit [31:0] value);
    check(env.now() + 2 <= setup, $sformatf(
          "read of 0x%04h wanted in cycle %0d, already cycle %0d", addr, setup, env.now()));
    wait_until(setup - 2);
    log_read(addr, value);
    check(env.apb.last_access_cycle == setup + 1, $sformatf(
          "read of 0x%04h had its setup phase in cycle %0d, wanted %0d", addr,
          env.apb.last_access_cycle - 1, setup));
  endtask

  task log_commit();
    env.commit();
    env.log_model.on_access(REG_COMMIT, 32'h1, 4'hF, env.apb.last_slverr,
                            env.apb.last_access_cycle);
  endtask

  task read_oldest(output log_entry_t entry);
    bit [31:0] word;
    for (int k = 0; k < LOG_ENTRY_WORDS; k++) begin
      log_read(entry_word_address(1'b0, k), word);
      entry[k*32+:32] = word;
    end
  endtask

  task read_first(output log_entry_t entry);
    bit [31:0] word;
    for (int k = 0; k < LOG_ENTRY_WORDS; k++) begin
      log_read(entry_word_address(1'b1, k), word);
      entry[k*32+:32] = word;
    end
  endtask

  task read_drop_total(output longint unsigned total);
    bit [31:0] value;
    total = 0;
    for (int i = 0; i < NUM_VIOL_REASONS; i++) begin
      log_read(drop_count_address(i), value);
      total += value;
    end
  endtask

  // Model on, table with a region for each denial reason
  task log_setup(bit irq_checked);
    ident_t ident;
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.check_irq = irq_checked;
    env.log_model.clear_counts();
    log_regions.delete();
    log_regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0, 12'h000, 12'h7FF));
    log_regions.push_back(env.make_region(64'h200, 64'h203, 1, 0, 0, 2));
    log_regions.push_back(env.make_region(64'h208, 64'h20F, 1, 1, 1, 2));
    log_regions[2].enable = 1'b0;
    log_regions.push_back(env.make_region(64'h210, 64'h210, 1, 1, 1, 3, 1));
    env.program_regions(log_regions);
    ident.source_low = 12'h000;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    ident.partition_mask[BarredPartition] = 1'b0;
    foreach (env.sources[p]) env.apb.write_ident(p, ident);
    log_commit();
  endtask

  // Expected entry of a request from the reference model
  function log_entry_t reference_entry(arn_tb_request req);
    return spec_entry(req.port, env.log_model.expected_viol(
                     req, env.sb.decision(req, env.model.latest_version())));
  endfunction

  function bit [SRC_W-1:0] tenant_source();
    return 12'h010 + 12'($urandom % 16);
  endfunction

  function longint unsigned open_address(int unsigned alignment);
    longint unsigned addr = 64'h100000 + ($urandom % 64) * PAGE_BYTES + $urandom % PAGE_BYTES;
    return addr - addr % alignment;
  endfunction

  function opcode_e random_atomic();
    return opcode_e'(random_range(OP_ATOMIC_STORE, OP_ATOMIC_SWAP));
  endfunction

  // One violating request. Kinds 0 to 3 carry no data either way, 4 to 7 are denied atomics with
  // one data flit, 8 and 9 are straddling writes with two data flits, and 10 is a denied read
  // answered with one flit of poison data.
  function arn_tb_request violation(arn_tb_flit_source source, int unsigned kind);
    arn_tb_request req;
    bit [STREAM_W-1:0] stream = $urandom % 64;
    int unsigned size = 1 << ($urandom % 4);
    int unsigned offset;
    case (kind)
      0: begin
        req = source.build(OP_READ, open_address(1), random_range(1, 256), tenant_source(), stream);
        req.hdr.opcode = opcode_e'(random_range(7, 15));
        source.set_dcount(req, 0);
      end
      1: begin
        req = source.build(OP_READ, open_address(1), 8, tenant_source(), stream);
        req.hdr.length = chance(30) ? 9'd0 : 9'(random_range(257, 511));
      end
      2: begin
        size = 2 << ($urandom % 3);
        req = source.build(random_atomic(), open_address(size) + 1, size, tenant_source(), stream,
                           1'b0, 8'h00, amo_e'($urandom % 8));
        source.set_dcount(req, 0);
      end
      3: begin
        if (chance(50)) req = source.build(OP_WRITE, open_address(1), random_range(1, 256),
                                           tenant_source(), stream);
        else req = source.build(random_atomic(), open_address(size), size, tenant_source(), stream);
        source.set_dcount(req, 0);
      end
      4: req = source.build(random_atomic(), open_address(size), size,
                            12'hC00 + 12'($urandom % 1024), stream);
      5: req = source.build(random_atomic(), open_address(size), size, tenant_source(), stream,
                            1'b0, BarredPartition);
      6: req = source.build(random_atomic(), 64'h300000 + ($urandom % 256) * PAGE_BYTES +
                            ($urandom % PAGE_BYTES) / size * size, size, tenant_source(), stream);
      7: req = source.build(random_atomic(), 64'h200000 + ($urandom % 4) * PAGE_BYTES +
                            ($urandom % PAGE_BYTES) / size * size, size, tenant_source(), stream);
      8: begin
        offset = random_range(1, 64);
        req = source.build(OP_WRITE, 64'h211000 - offset, offset + random_range(1, 64),
                           tenant_source(), stream, 1'b0, 8'h01);
      end
      9: begin
        offset = random_range(1, 64);
        req = source.build(OP_WRITE, 64'h204000 - offset, offset + random_range(1, 64),
                           tenant_source(), stream);
      end
      default: begin
        offset = random_range(0, 63);
        req = source.build(OP_READ, 64'h300000 + ($urandom % 256) * PAGE_BYTES + offset * 64,
                           random_range(1, 64), tenant_source(), stream);
      end
    endcase
    return req;
  endfunction

  function int unsigned malformed_kind();
    return $urandom % KindMalformed;
  endfunction

  function int unsigned any_kind();
    return $urandom % (KindMalformed + KindDeniedAtomic + KindStraddleOrRead);
  endfunction

  // Four violations with less than one request data flit and almost no response data between
  // them, to keep both links within one flit per cycle at two decisions per cycle
  function void violation_group(arn_tb_flit_source source, int unsigned slots,
                                ref arn_tb_request group[$]);
    int unsigned kinds[$];
    kinds.push_back(malformed_kind());
    kinds.push_back(malformed_kind());
    kinds.push_back(chance(50) ? KindMalformed + $urandom % KindDeniedAtomic : malformed_kind());
    if (chance(15)) kinds.push_back(KindMalformed + KindDeniedAtomic + $urandom % 2);
    else if (chance(5)) kinds.push_back(KindMalformed + KindDeniedAtomic + 2);
    else kinds.push_back(malformed_kind());
    kinds.shuffle();
    group.delete();
    for (int s = 0; s < slots; s++) group.push_back(violation(source, kinds[s]));
  endfunction

  // Violate on every slot at full rate until the stop cycle
  task flood(int unsigned port, longint unsigned stop_cycle);
    arn_tb_flit_source source = env.sources[port];
    arn_tb_request group[$];
    while (env.now() < stop_cycle && !flood_stop) begin
      source.release_completed();
      if (source.queue.size() < 2) begin
        violation_group(source, SLOTS_PER_FLIT, group);
        source.send(group);
      end else begin
        env.wait_cycles(1);
      end
    end
  endtask

  // Exactly count violations at full rate
  task send_violations(int unsigned port, int unsigned count);
    arn_tb_flit_source source = env.sources[port];
    arn_tb_request group[$];
    int unsigned left = count;
    while (left != 0) begin
      source.release_completed();
      if (source.queue.size() < 2) begin
        violation_group(source, (left < SLOTS_PER_FLIT) ? left : SLOTS_PER_FLIT, group);
        source.send(group);
        left -= group.size();
      end else begin
        env.wait_cycles(1);
      end
    end
  endtask

  // Drain the ports, then let the last records reach the log
  task settle();
    env.drain();
    env.wait_cycles(8);
  endtask

  // One flit whose header handshake falls in the given cycle
  task send_in_cycle(int unsigned port, arn_tb_request group[$], longint unsigned handshake);
    arn_tb_flit_source source = env.sources[port];
    check(source.idle() && env.now() + 2 <= handshake, $sformatf(
          "port %0d cannot send in cycle %0d (now %0d, idle %0d)", port, handshake, env.now(),
          source.idle()));
    source.hold_until = handshake;
    source.send(group);
  endtask

  // Boundary cycle of a request's record
  task wait_record(arn_tb_request req, output longint unsigned boundary);
    log_stamp_t stamp;
    boundary = 0;
    for (int waited = 0; waited < 400; waited++) begin
      for (int i = env.log_model.stamps.size() - 1; i >= 0; i--) begin
        stamp = env.log_model.stamps[i];

        // Skip records older than the header, because an earlier request can share its tag and source
        if (req.header_cycle == 0 || stamp.cycle < req.header_cycle) continue;
        if (stamp.entry.port == req.port && stamp.entry.rtag == req.hdr.rtag &&
            stamp.entry.source == req.hdr.source) begin
          boundary = stamp.cycle;
          return;
        end
      end
      env.wait_cycles(1);
    end
    report_error($sformatf("no violation record for %s", req.describe()));
  endtask

  // Lone header at zero load whose record should reach the boundary in the given cycle
  task violation_at(int unsigned port, longint unsigned boundary, output arn_tb_request req);
    req = violation(env.sources[port], malformed_kind());
    send_in_cycle(port, '{req}, boundary - ZeroLoadBoundary);
  endtask

  task expect_record(arn_tb_request req, longint unsigned boundary);
    longint unsigned seen;
    wait_record(req, seen);
    check(seen == boundary, $sformatf("%s left its record in cycle %0d, wanted %0d",
                                      req.describe(), seen, boundary));
  endtask

  // Pop and compare every entry, counting them by reason
  task pop_all(string label, output int unsigned popped);
    bit [31:0] count;
    bit [31:0] value;
    log_entry_t entry;
    foreach (logged_by_reason[r]) logged_by_reason[r] = 0;
    popped = 0;
    log_read(REG_LOG_COUNT, count);
    $display("[%0d] %s: popping %0d entries", env.now(), label, count);
    for (int i = 0; i < count; i++) begin
      read_oldest(entry);
      if (is_violation(entry.reason)) logged_by_reason[drop_counter(entry.reason)]++;
      log_write(REG_LOG_POP, 32'h1);
      popped++;
      if (popped % 512 == 0) $display("[%0d] %s: %0d entries popped", env.now(), label, popped);
    end
    log_read(REG_LOG_COUNT, value);
    check(value == 0, $sformatf("%s: LOG_COUNT %0d after popping every entry", label, value));
    log_read(REG_LOG_ENTRY, value);
  endtask

  // Every drop counter, TRANSLATE included, reads zero
  task check_drops_zero(string after);
    bit [31:0] value;
    for (int i = 0; i < NUM_VIOL_REASONS; i++) begin
      log_read(drop_count_address(i), value);
      check(value == 0, $sformatf("drop counter at 0x%04h reads %0d after %s",
                                  drop_count_address(i), value, after));
    end
  endtask

  // Logged plus dropped violations of each reason against the reference model alone
  task check_reasons(string label, int unsigned history_from);
    longint unsigned predicted[NUM_VIOL_REASONS];
    bit [31:0] dropped;
    int unsigned reason;
    env.log_model.predicted_by_reason(history_from, predicted);
    for (int i = 0; i < NUM_VIOL_REASONS; i++) begin
      reason = (i == drop_counter(RSN_TRANSLATE)) ? RSN_TRANSLATE : i + 1;
      log_read(drop_count_address(i), dropped);
      $display("%s: reason %0d: %0d predicted, %0d logged, %0d dropped", label, reason,
               predicted[i], logged_by_reason[i], dropped);
      check(dropped + logged_by_reason[i] == predicted[i], $sformatf(
            "%s: reason %0d has %0d logged and %0d dropped, the reference model predicts %0d",
            label, reason, logged_by_reason[i], dropped, predicted[i]));
    end
  endtask

  task check_full_log(string label, int unsigned history_from);
    int unsigned popped;
    check(env.log_model.entries_added == LOG_DEPTH, $sformatf(
          "%s: %0d entries added, expected the log to fill with %0d", label,
          env.log_model.entries_added, LOG_DEPTH));
    check(env.log_model.records_dropped != 0, $sformatf("%s: nothing was dropped", label));
    pop_all(label, popped);
    check(popped == LOG_DEPTH, $sformatf("%s: popped %0d entries, expected %0d", label, popped,
                                         LOG_DEPTH));
    check_reasons(label, history_from);
  endtask

  // Port 0 violates on every request while ports 1 to 3 carry the throughput mix, then all
  // four ports violate at once
  task log_flood();
    bit others[NUM_PORTS] = '{0, 1, 1, 1};
    longint unsigned start;
    longint unsigned records;
    int unsigned history_from;
    real sustained;
    log_setup(1'b1);
    log_write(REG_COAL_THRESHOLD, 32'd1024);
    log_write(REG_COAL_TIMER, 32'd500);
    log_write(REG_IRQ_ENABLE, 32'h7);

    // Offer the throughput mix on ports 1 to 3
    env.set_backpressure(80);
    for (int p = 1; p < NUM_PORTS; p++) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012, 12'h013, 12'h014, 12'h015, 12'h016,
                                 12'h017, 12'h800, 12'hC00};
      env.sources[p].read_weight = 33;
      env.sources[p].write_weight = 33;
      env.sources[p].atomic_weight = 34;
      env.sources[p].malformed_weight = 0;
      env.sources[p].long_percent = 100;
      env.sources[p].gap_percent = 0;
      env.sources[p].idle_percent = 0;
      env.sources[p].num_streams = 16;
      env.sources[p].max_outstanding = 4000;
      env.sources[p].rate_hundredths = OfferedHundredths;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 398;
      env.sinks[p].ready_percent = OfferedHundredths;
    end
    env.sinks[0].ready_percent = 100;

    // Run both for the measured window, committing every 5,000 cycles
    $display("[%0d] port 0 flooding, ports 1 to 3 at %0d hundredths of a flit per cycle",
             env.now(), OfferedHundredths);
    history_from = env.sb.history.size();
    start = env.now();
    foreach (env.sources[p]) env.sources[p].start_measure();
    env.traffic(32'hFFFF_FFFF, others);
    fork
      flood(0, start + FloodCycles);
    join_none
    for (int block = 1; block <= FloodCycles / CommitInterval; block++) begin
      wait_until(start + block * CommitInterval);
      if (block % 2 == 0) begin
        env.report_progress(name);
        $display("[%0d] %0d records, %0d logged, %0d dropped", env.now(),
                 env.log_model.records_seen, env.log_model.entries_added,
                 env.log_model.records_dropped);
      end
      if (block * CommitInterval < FloodCycles) begin
        env.program_regions(log_regions);
        log_commit();
      end
    end
    foreach (env.sources[p]) env.sources[p].measure = 1'b0;
    for (int p = 1; p < NUM_PORTS; p++) env.sources[p].stop_traffic = 1'b1;
    records = env.log_model.records_by_port[0];

    // Report the other ports and the flooding one
    for (int p = 1; p < NUM_PORTS; p++) begin
      sustained = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / real'(env.sources[p].wanted_cycles);
      $display("port %0d: offered %.3f flits/cycle, accepted %.3f flits/cycle, %.2f%% of offered load sustained",
               p, real'(env.sources[p].wanted_cycles) / FloodCycles,
               real'(env.sources[p].measured_flits) / FloodCycles, 100.0 * sustained);
      check(sustained >= 0.97, $sformatf("port %0d sustained %.2f%% of offered load, below 97%%",
                                         p, 100.0 * sustained));
      check(real'(env.sources[p].wanted_cycles) / FloodCycles >= 0.8, $sformatf(
            "port %0d offered only %.3f flits/cycle", p,
            real'(env.sources[p].wanted_cycles) / FloodCycles));
    end
    $display("port 0: a flit offered in %0d of %0d cycles, %.3f flits/cycle accepted, %0d violation records, %.3f per cycle",
             env.sources[0].wanted_cycles, FloodCycles,
             real'(env.sources[0].measured_flits) / FloodCycles, records,
             real'(records) / FloodCycles);
    $display("port 0 intake: %.3f flits/cycle, %.2f headers and %.2f data flits per header flit",
             real'(env.sources[0].measured_flits) / FloodCycles,
             real'(env.sources[0].measured_headers) / env.sources[0].measured_header_flits,
             real'(env.sources[0].measured_flits - env.sources[0].measured_header_flits) /
                 env.sources[0].measured_header_flits);
    check(env.sources[0].wanted_cycles >= FloodCycles - 100, $sformatf(
          "port 0 was offered a flit in only %0d of %0d cycles", env.sources[0].wanted_cycles,
          FloodCycles));

    settle();
    env.log_model.final_check();
    $display("[%0d] one port flooding: %0d records, %0d logged, %0d dropped", env.now(),
             env.log_model.records_seen, env.log_model.entries_added,
             env.log_model.records_dropped);
    check_full_log("one port flooding", history_from);

    // Flood all four ports at once
    log_write(REG_LOG_CLEAR, 32'h3);
    log_write(REG_IRQ_STATUS, 32'h7);
    env.log_model.clear_counts();
    history_from = env.sb.history.size();
    start = env.now();
    $display("[%0d] all four ports flooding", env.now());
    foreach (env.sources[p]) begin
      automatic int unsigned port = p;
      env.sources[port].rate_hundredths = 0;
      env.sinks[port].ready_percent = 100;
      fork
        flood(port, start + AllPortFloodCycles);
      join_none
    end
    wait_until(start + AllPortFloodCycles);
    settle();
    env.log_model.final_check();
    $display("[%0d] four ports flooding: %0d records in %0d cycles, at most %0d in one cycle, %0d logged, %0d dropped",
             env.now(), env.log_model.records_seen, AllPortFloodCycles,
             env.log_model.busiest_cycle_records, env.log_model.entries_added,
             env.log_model.records_dropped);
    check(env.log_model.busiest_cycle_records == 2 * NUM_PORTS, $sformatf(
          "at most %0d records in one cycle, expected %0d", env.log_model.busiest_cycle_records,
          2 * NUM_PORTS));
    check_full_log("four ports flooding", history_from);
    $display("irq compared in %0d cycles", env.log_model.irq_checks);
  endtask

  // Fill the log to the brim, with some violations dropped
  task fill_log(int unsigned port);
    bit [31:0] count;
    log_read(REG_LOG_COUNT, count);
    send_violations(port, LOG_DEPTH - count + 16);
    settle();
    log_read(REG_LOG_COUNT, count);
    check(count == LOG_DEPTH, $sformatf("LOG_COUNT %0d after filling the log", count));
  endtask

  // A full log and the coalescing timer expiring in the same cycle
  task log_full_timer();
    arn_tb_request first;
    arn_tb_request filler;
    arn_tb_request last;
    longint unsigned drops_before;
    longint unsigned drops_after;
    longint unsigned boundary;
    longint unsigned expiry;
    bit [31:0] value;
    longint unsigned meets;
    longint unsigned clear_meets;
    log_setup(1'b1);
    env.log_model.keep_stamps = 1'b1;
    log_write(REG_COAL_TIMER, FullTimerCycles);
    log_write(REG_IRQ_ENABLE, 32'h6);
    fill_log(0);
    env.wait_cycles(FullTimerCycles + 10);

    for (int round = 0; round < 4; round++) begin
      // Make room for one entry and clear the status
      log_write(REG_LOG_POP, 32'h1);
      log_write(REG_IRQ_STATUS, 32'h7);
      log_read(REG_IRQ_STATUS, value);
      check(value[2:0] == 0, $sformatf("round %0d: IRQ_STATUS 0x%0h after clearing", round,
                                       value));
      meets = env.log_model.full_timer_meets;
      if (round == 3) read_drop_total(drops_before);

      // Fill the log and start the timer, then drop a record in its last cycle
      first = violation(env.sources[0], malformed_kind());
      send_in_cycle(0, '{first}, env.now() + 4);
      wait_record(first, boundary);
      check(boundary == first.header_cycle + ZeroLoadBoundary, $sformatf(
            "round %0d: record in cycle %0d for a header taken in cycle %0d", round, boundary,
            first.header_cycle));
      expiry = boundary + LOG_ADD_DELAY + FullTimerCycles;
      violation_at(0, expiry - LOG_ADD_DELAY, last);
      env.wait_cycles(LOG_ADD_DELAY + 2);
      check(env.log_model.last_timer_start == boundary + LOG_ADD_DELAY, $sformatf(
            "round %0d: model started the timer in cycle %0d, expected %0d", round,
            env.log_model.last_timer_start, boundary + LOG_ADD_DELAY));
      $display("[%0d] round %0d: log full in cycle %0d, timer and drop due in cycle %0d",
               env.now(), round, boundary + LOG_ADD_DELAY, expiry);

      // Read just before and after the cycle both bits rise, and in the last round clear the log
      // in that cycle
      case (round)
        0: begin
          log_read_at(REG_IRQ_STATUS, expiry, value);
          check(value[2:1] == 2'b00, $sformatf(
                "round 0: IRQ_STATUS 0x%0h set up in the timer's last cycle", value));
          log_read(REG_IRQ_STATUS, value);
        end
        1: log_read_at(REG_IRQ_STATUS, expiry + 1, value);
        3: begin
          check(env.log_model.timer_running && env.log_model.timer_expiry == expiry, $sformatf(
                "round 3: model timer due in cycle %0d (running %0d), expected %0d",
                env.log_model.timer_expiry, env.log_model.timer_running, expiry));
          clear_meets = env.log_model.clear_timer_meets;
          log_write_at(REG_LOG_CLEAR, 32'h1, expiry);
          log_read_at(REG_IRQ_STATUS, expiry + 2, value);
        end
        default: begin
          log_read_at(REG_IRQ_STATUS, expiry - 1, value);
          check(value[2:1] == 2'b00, $sformatf(
                "round %0d: IRQ_STATUS 0x%0h before the timer's last cycle", round, value));
          log_read_at(REG_IRQ_STATUS, expiry + 2, value);
        end
      endcase
      check(value[2:1] == 2'b11, $sformatf(
            "round %0d: IRQ_STATUS 0x%0h after the timer's last cycle %0d, expected TIMER and DROP",
            round, value, expiry));
      expect_record(last, expiry - LOG_ADD_DELAY);
      check(env.log_model.full_timer_meets == meets + 1, $sformatf(
            "round %0d: the drop and the timer did not meet in cycle %0d", round, expiry));
      env.wait_cycles(4);
      check(env.cfg.cb.irq, $sformatf("round %0d: irq low after TIMER and DROP", round));

      // Check the log emptied and the drop counted
      if (round == 3) begin
        check(env.log_model.clear_timer_meets == clear_meets + 1, $sformatf(
              "round 3: LOG_CLEAR did not meet the timer's last cycle %0d", expiry));
        log_read(REG_LOG_COUNT, value);
        check(value == 0, $sformatf("round 3: LOG_COUNT %0d after LOG_CLEAR in the timer's last cycle",
                                    value));
        log_read(REG_FIRST_STATUS, value);
        check(value == 0, "round 3: FIRST_STATUS set after LOG_CLEAR in the timer's last cycle");
        read_drop_total(drops_after);
        check(drops_after == drops_before + 1, $sformatf(
              "round 3: drop counters went from %0d to %0d in all, expected one drop in the cycle of the clear",
              drops_before, drops_after));
      end
      settle();
    end

    // Refill the log that the last round cleared
    fill_log(0);
    env.wait_cycles(FullTimerCycles + 10);

    // Fill the last free entry in the timer's last cycle, with one more record dropped
    log_write(REG_LOG_POP, 32'h1);
    log_write(REG_LOG_POP, 32'h1);
    log_write(REG_IRQ_STATUS, 32'h7);
    log_read(REG_IRQ_STATUS, value);
    check(value[2:0] == 0, $sformatf("filling round: IRQ_STATUS 0x%0h after clearing", value));
    read_drop_total(drops_before);
    meets = env.log_model.full_timer_meets;
    first = violation(env.sources[0], malformed_kind());
    send_in_cycle(0, '{first}, env.now() + 4);
    wait_record(first, boundary);
    expiry = boundary + LOG_ADD_DELAY + FullTimerCycles;
    filler = violation(env.sources[0], malformed_kind());
    last = violation(env.sources[0], malformed_kind());
    send_in_cycle(0, '{filler, last}, expiry - LOG_ADD_DELAY - ZeroLoadBoundary);
    env.wait_cycles(LOG_ADD_DELAY + 2);
    check(env.log_model.last_timer_start == boundary + LOG_ADD_DELAY, $sformatf(
          "filling round: model started the timer in cycle %0d, expected %0d",
          env.log_model.last_timer_start, boundary + LOG_ADD_DELAY));
    $display("[%0d] filling round: one entry free, timer due in cycle %0d with two records",
             env.now(), expiry);

    // Read LOG_COUNT in the timer's last cycle and the status just after it
    log_read_at(REG_LOG_COUNT, expiry, value);
    check(value == LOG_DEPTH - 1, $sformatf(
          "filling round: LOG_COUNT %0d in the timer's last cycle, expected %0d", value,
          LOG_DEPTH - 1));
    log_read_at(REG_IRQ_STATUS, expiry + 3, value);
    check(value[2:1] == 2'b11, $sformatf(
          "filling round: IRQ_STATUS 0x%0h after the timer's last cycle %0d, expected TIMER and DROP",
          value, expiry));
    log_read(REG_LOG_COUNT, value);
    check(value == LOG_DEPTH, $sformatf(
          "filling round: LOG_COUNT %0d after the timer, expected %0d", value, LOG_DEPTH));
    read_drop_total(drops_after);
    check(drops_after == drops_before + 1, $sformatf(
          "filling round: %0d drops counted in the timer's last cycle, expected 1",
          drops_after - drops_before));
    expect_record(filler, expiry - LOG_ADD_DELAY);
    expect_record(last, expiry - LOG_ADD_DELAY);
    check(env.log_model.full_timer_meets == meets + 1, $sformatf(
          "filling round: the log did not fill and drop in the timer's last cycle %0d", expiry));

    // The entry added as the timer expired counts as reported, so the timer stays stopped
    log_write(REG_IRQ_STATUS, 32'h7);
    env.wait_cycles(FullTimerCycles + 10);
    log_read(REG_IRQ_STATUS, value);
    check(value[1] == 1'b0, $sformatf(
          "filling round: IRQ_STATUS 0x%0h, TIMER set again with no entry added after it", value));
    settle();

    // Clear both with TIMER still enabled
    log_write(REG_IRQ_ENABLE, 32'h2);
    log_write(REG_IRQ_STATUS, 32'h7);
    env.wait_cycles(4);
    check(!env.cfg.cb.irq, "irq high with every status bit clear");
    settle();
    env.log_model.final_check();
    $display("irq compared in %0d cycles, %0d timer and drop meetings, %0d LOG_CLEAR in the timer's last cycle",
             env.log_model.irq_checks, env.log_model.full_timer_meets,
             env.log_model.clear_timer_meets);
  endtask

  // First-error capture
  task log_first_error();
    arn_tb_request permitted;
    arn_tb_request req;
    arn_tb_request other;
    arn_tb_request sent[$];
    arn_tb_request group[$];
    log_entry_t entry;
    log_entry_t expected;
    longint unsigned boundary;
    longint unsigned handshake;
    longint unsigned clear_cycle;
    bit [31:0] value;
    log_setup(1'b1);
    env.log_model.keep_stamps = 1'b1;
    log_write(REG_IRQ_ENABLE, 32'h7);

    // Capture a first violation on lane 1 behind a permitted lane 0
    $display("[%0d] first violation on lane 1 behind a permitted lane 0", env.now());
    permitted = env.sources[0].build(OP_READ, 64'h100000, 64);
    permitted.expected_reason = RSN_NONE;
    req = violation(env.sources[0], any_kind());
    send_in_cycle(0, '{permitted, req}, env.now() + 4);
    wait_record(req, boundary);
    log_read_at(REG_FIRST_STATUS, boundary + LOG_ADD_DELAY, value);
    check(value == 0, $sformatf("FIRST_STATUS %0d set up in cycle %0d, before the capture", value,
                                env.apb.last_access_cycle - 1));
    log_read(REG_FIRST_STATUS, value);
    check(value == 1, $sformatf("FIRST_STATUS %0d after the first violation", value));
    read_first(entry);
    expected = reference_entry(req);
    check(entry == expected, $sformatf("FIRST_ENTRY is %s, expected lane 1 %s",
                                       env.log_model.describe_entry(entry),
                                       env.log_model.describe_entry(expected)));

    // Keep it through later violations
    send_violations(1, 10);
    send_violations(0, 10);
    settle();
    read_first(entry);
    check(entry == expected, "FIRST_ENTRY changed after later violations");

    // Keep it through LOG_CLEAR bit 1
    log_write(REG_LOG_CLEAR, 32'h2);
    log_read(REG_FIRST_STATUS, value);
    check(value == 1, "FIRST_STATUS cleared by LOG_CLEAR bit 1");

    // Capture port 2 lane 1 with port 3 in the same cycle
    $display("[%0d] first violation on port 2 lane 1 with port 3 in the same cycle", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    log_read(REG_FIRST_STATUS, value);
    check(value == 0, "FIRST_STATUS still set after LOG_CLEAR bit 0");
    handshake = env.now() + 4;
    permitted = env.sources[2].build(OP_READ, 64'h101000, 64);
    permitted.expected_reason = RSN_NONE;
    req = violation(env.sources[2], any_kind());
    send_in_cycle(2, '{permitted, req}, handshake);
    other = violation(env.sources[3], any_kind());
    send_in_cycle(3, '{other}, handshake);
    wait_record(req, boundary);
    log_read_at(REG_FIRST_STATUS, boundary + LOG_ADD_DELAY + 1, value);
    check(value == 1, $sformatf("FIRST_STATUS %0d set up in cycle %0d, after the capture", value,
                                boundary + LOG_ADD_DELAY + 1));
    settle();
    read_first(entry);
    expected = reference_entry(req);
    check(entry == expected, $sformatf("FIRST_ENTRY is %s, expected port 2 lane 1 %s",
                                       env.log_model.describe_entry(entry),
                                       env.log_model.describe_entry(expected)));

    // Capture port 0 lane 0 of eight records in one cycle
    $display("[%0d] eight records in one cycle", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    handshake = env.now() + 4;
    sent.delete();
    foreach (env.sources[p]) begin
      group.delete();
      group.push_back(violation(env.sources[p], any_kind()));
      group.push_back(violation(env.sources[p], any_kind()));
      send_in_cycle(p, group, handshake);
      sent.push_back(group[0]);
      sent.push_back(group[1]);
    end
    settle();
    foreach (sent[i]) begin
      wait_record(sent[i], boundary);
      check(boundary == handshake + ZeroLoadBoundary, $sformatf(
            "%s left its record in cycle %0d, expected %0d with the other seven", sent[i].describe(),
            boundary, handshake + ZeroLoadBoundary));
    end
    read_first(entry);
    expected = reference_entry(sent[0]);
    check(entry == expected, $sformatf("FIRST_ENTRY is %s, expected port 0 lane 0 %s",
                                       env.log_model.describe_entry(entry),
                                       env.log_model.describe_entry(expected)));
    log_read(REG_LOG_COUNT, value);
    check(value == sent.size(), $sformatf("LOG_COUNT %0d after eight records", value));
    foreach (sent[i]) begin
      read_oldest(entry);
      expected = reference_entry(sent[i]);
      check(entry == expected, $sformatf("entry %0d of the eight is %s, expected %s", i,
                                         env.log_model.describe_entry(entry),
                                         env.log_model.describe_entry(expected)));
      log_write(REG_LOG_POP, 32'h1);
    end

    // Clear while port 1 streams, then capture the first record after the clear
    $display("[%0d] LOG_CLEAR while port 1 streams violations", env.now());
    env.log_model.stamps.delete();
    fork
      send_violations(1, 400);
    join_none
    env.wait_cycles(60);
    clear_cycle = env.now() + 3;
    log_write_at(REG_LOG_CLEAR, 32'h1, clear_cycle);
    env.wait_cycles(2);
    check(env.log_model.records_discarded != 0, "no record was in flight at LOG_CLEAR");
    settle();
    expected = '0;
    foreach (env.log_model.stamps[i])
      if (env.log_model.stamps[i].cycle > clear_cycle) begin
        expected = env.log_model.stamps[i].entry;
        break;
      end
    read_first(entry);
    check(entry == expected && expected != '0, $sformatf(
          "FIRST_ENTRY after LOG_CLEAR in cycle %0d is %s, expected %s", clear_cycle,
          env.log_model.describe_entry(entry), env.log_model.describe_entry(expected)));
    read_oldest(entry);
    check(entry == expected, "oldest entry after LOG_CLEAR differs from the first error");
    env.log_model.final_check();
  endtask

  // Software pops while violations keep arriving
  task log_drain();
    arn_tb_request req;
    arn_tb_request group[$];
    longint unsigned boundary;
    longint unsigned handshake;
    longint unsigned drops_before;
    longint unsigned drops_after;
    bit [31:0] count;
    bit pop;
    bit [31:0] value;
    log_entry_t entry;
    int unsigned popped = 0;
    log_setup(1'b1);
    env.log_model.keep_stamps = 1'b1;

    // Pop while violations arrive in bursts on random ports
    $display("[%0d] popping while violations arrive", env.now());
    flood_stop = 1'b0;
    fork
      begin
        while (!flood_stop) begin
          automatic int unsigned port = $urandom % NUM_PORTS;
          violation_group(env.sources[port], random_range(1, SLOTS_PER_FLIT), group);
          env.sources[port].send(group);
          env.sources[port].release_completed();
          env.wait_cycles(random_range(5, 60));
        end
      end
    join_none
    for (int i = 0; i < 600; i++) begin
      log_read(REG_LOG_COUNT, count);
      pop = count != 0;
      if (!pop) pop = chance(20);
      if (pop) begin
        if (count != 0) read_oldest(entry);
        if (chance(10)) log_write(REG_LOG_POP, 32'hFFFF_FFFE);
        log_write(REG_LOG_POP, 32'h1, chance(20) ? 4'h0 : 4'hF);
        popped += (count != 0);
      end
    end
    flood_stop = 1'b1;
    settle();
    $display("[%0d] %0d entries popped while violations arrived, %0d pops on an empty log",
             env.now(), popped, env.log_model.empty_pops);

    // Pop an empty log with a record in flight
    $display("[%0d] LOG_POP on an empty log with a record in flight", env.now());
    pop_all("drain", popped);
    handshake = env.now() + 4;
    violation_at(0, handshake + ZeroLoadBoundary, req);
    log_write_at(REG_LOG_POP, 32'h1, handshake + ZeroLoadBoundary + 1);
    expect_record(req, handshake + ZeroLoadBoundary);
    settle();
    log_read(REG_LOG_COUNT, count);
    check(count == 1, $sformatf("LOG_COUNT %0d after a pop of the empty log with one record in flight",
                                count));
    check(env.log_model.empty_pops_in_flight != 0, "no pop of an empty log with records in flight");
    read_oldest(entry);
    check(entry == reference_entry(req), "entry after the empty pop differs from the reference");
    log_write(REG_LOG_POP, 32'h1);

    // Pop in the cycle of a full batch, which frees nothing for it
    $display("[%0d] LOG_POP in the cycle of a full batch", env.now());
    fill_log(1);
    read_drop_total(drops_before);
    handshake = env.now() + 6;
    for (int p = 0; p < NUM_PORTS; p++) begin
      group.delete();
      group.push_back(violation(env.sources[p], malformed_kind()));
      group.push_back(violation(env.sources[p], malformed_kind()));
      send_in_cycle(p, group, handshake);
    end
    log_write_at(REG_LOG_POP, 32'h1, handshake + ZeroLoadBoundary);
    settle();
    read_drop_total(drops_after);
    log_read(REG_LOG_COUNT, count);
    check(drops_after - drops_before == 2 * NUM_PORTS && count == LOG_DEPTH - 1, $sformatf(
          "pop in the cycle of a full batch: %0d dropped and LOG_COUNT %0d, expected %0d and %0d",
          drops_after - drops_before, count, 2 * NUM_PORTS, LOG_DEPTH - 1));
    check(env.log_model.pops_against_full_batch != 0, "no pop met a full batch");

    // Pop one cycle before a full batch, which frees one entry for it
    $display("[%0d] LOG_POP one cycle before a full batch", env.now());
    send_violations(0, 1);
    settle();
    log_read(REG_LOG_COUNT, count);
    check(count == LOG_DEPTH, $sformatf("LOG_COUNT %0d after refilling the log", count));
    handshake = env.now() + 6;
    for (int p = 0; p < NUM_PORTS; p++) begin
      group.delete();
      group.push_back(violation(env.sources[p], malformed_kind()));
      group.push_back(violation(env.sources[p], malformed_kind()));
      send_in_cycle(p, group, handshake);
    end
    drops_before = drops_after;
    log_write_at(REG_LOG_POP, 32'h1, handshake + ZeroLoadBoundary - 1);
    settle();
    read_drop_total(drops_after);
    log_read(REG_LOG_COUNT, count);
    check(drops_after - drops_before == 2 * NUM_PORTS - 1 && count == LOG_DEPTH, $sformatf(
          "pop a cycle before a batch: %0d dropped and LOG_COUNT %0d, expected %0d and %0d",
          drops_after - drops_before, count, 2 * NUM_PORTS - 1, LOG_DEPTH));

    // Clear the log with records in the pipeline, then the drop counters in mid-flood
    $display("[%0d] LOG_CLEAR during a flood on port 3", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    flood_stop = 1'b0;
    fork
      flood(3, env.now() + 3000);
    join_none
    env.wait_cycles(400);
    log_write(REG_LOG_CLEAR, 32'h1);
    env.wait_cycles(2);
    check(env.log_model.records_discarded != 0, "no record was in flight at LOG_CLEAR");
    env.wait_cycles(1500);
    log_write(REG_LOG_CLEAR, 32'h2);
    env.wait_cycles(200);
    read_drop_total(drops_after);
    check(drops_after != 0, "no drop counted after LOG_CLEAR bit 1 in mid-flood");
    settle();
    pop_all("after the flood", popped);
    read_drop_total(drops_after);
    env.log_model.final_check();
  endtask

  // Clear a status bit until a clear meets an event of that bit. Records can skip a cycle, so a
  // single clear may fall between events.
  task clear_during_events(int unsigned bit_index, string label);
    longint unsigned kept = env.log_model.kept_by_event[bit_index];
    for (int attempt = 0; attempt < 20 && env.log_model.kept_by_event[bit_index] == kept;
         attempt++) begin
      log_write(REG_IRQ_STATUS, 32'(1 << bit_index));
      env.wait_cycles(2);
    end
    check(env.log_model.kept_by_event[bit_index] != kept, $sformatf("no W1C met a %s event",
                                                                     label));
  endtask

  // Wait for the model's coalescing timer to stop
  task wait_timer_stopped();
    while (env.log_model.timer_running) env.wait_cycles(1);
    env.wait_cycles(4);
  endtask

  // Raise, mask, unmask and clear one interrupt source that is already set
  task cycle_interrupt(int unsigned bit_index, string label);
    bit [31:0] value;
    $display("[%0d] %s masked, unmasked and cleared", env.now(), label);
    log_write(REG_IRQ_ENABLE, 32'h0);
    log_read(REG_IRQ_STATUS, value);
    check(value[bit_index], $sformatf("%s not set", label));
    env.wait_cycles(4);
    check(!env.cfg.cb.irq, $sformatf("irq high with %s masked", label));
    log_write(REG_IRQ_ENABLE, 32'(1 << bit_index));
    env.wait_cycles(2);
    check(env.cfg.cb.irq, $sformatf("irq low two cycles after %s was enabled", label));
    log_write(REG_IRQ_ENABLE, 32'h0);
    env.wait_cycles(2);
    check(!env.cfg.cb.irq, $sformatf("irq high two cycles after %s was masked", label));
    log_write(REG_IRQ_ENABLE, 32'(1 << bit_index));
    env.wait_cycles(2);
    log_write(REG_IRQ_STATUS, 32'(1 << bit_index));
    env.wait_cycles(2);
    check(!env.cfg.cb.irq, $sformatf("irq high two cycles after %s was cleared", label));
    log_read(REG_IRQ_STATUS, value);
    check(!value[bit_index], $sformatf("%s still set after W1C", label));
    log_write(REG_IRQ_ENABLE, 32'h0);
  endtask

  // THRESHOLD, TIMER and DROP with their enables and clears
  task log_coalesce();
    arn_tb_request req;
    arn_tb_request late;
    arn_tb_request group[$];
    log_entry_t entry;
    longint unsigned boundary;
    longint unsigned start;
    longint unsigned expiry;
    longint unsigned events;
    bit [31:0] value;
    bit done;
    log_setup(1'b1);
    env.log_model.keep_stamps = 1'b1;

    // Write the coalescing registers with partial strobes
    $display("[%0d] COAL_THRESHOLD and COAL_TIMER byte strobes", env.now());
    log_write(REG_COAL_TIMER, 32'hFFFF_1234, 4'b0010);
    log_read(REG_COAL_TIMER, value);
    log_write(REG_COAL_THRESHOLD, 32'hFFFF_FFFF, 4'b0001);
    log_read(REG_COAL_THRESHOLD, value);
    log_write(REG_COAL_THRESHOLD, 32'hFFFF_FFFF, 4'b1110);
    log_read(REG_COAL_THRESHOLD, value);
    check(value == 32'hFFF, $sformatf("COAL_THRESHOLD reads 0x%0h after every field bit was written",
                                      value));
    log_write(REG_COAL_TIMER, 32'h0);
    log_write(REG_COAL_THRESHOLD, 32'h0);

    // Set THRESHOLD at six entries
    $display("[%0d] THRESHOLD at six entries", env.now());
    log_write(REG_COAL_THRESHOLD, 32'd6);
    log_write(REG_IRQ_ENABLE, 32'h1);
    send_violations(0, 5);
    settle();
    log_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_THRESHOLD], "THRESHOLD set below COAL_THRESHOLD");
    send_violations(1, 1);
    settle();
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_THRESHOLD], "THRESHOLD clear at COAL_THRESHOLD");
    check(env.cfg.cb.irq, "irq low with THRESHOLD set and enabled");
    log_write(REG_IRQ_STATUS, 32'h1, 4'h0);
    send_violations(2, 1);
    settle();
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_THRESHOLD], "THRESHOLD not set again by an entry above COAL_THRESHOLD");
    log_write(REG_IRQ_STATUS, 32'h1);

    // Clear THRESHOLD in a cycle with an event
    $display("[%0d] W1C in a cycle with a THRESHOLD event", env.now());
    fork
      send_violations(0, 400);
    join_none
    env.wait_cycles(40);
    clear_during_events(IRQ_THRESHOLD, "THRESHOLD");
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_THRESHOLD], "THRESHOLD lost to a W1C in the cycle of an event");
    settle();
    cycle_interrupt(IRQ_THRESHOLD, "THRESHOLD");

    // Raise COAL_THRESHOLD above 2,048, then set it to 2,048
    $display("[%0d] COAL_THRESHOLD 2049, 4095 and 2048", env.now());
    log_write(REG_LOG_CLEAR, 32'h3);
    log_write(REG_COAL_THRESHOLD, 32'd2049);
    fill_log(2);
    log_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_THRESHOLD], "THRESHOLD set with COAL_THRESHOLD 2049");
    log_write(REG_COAL_THRESHOLD, 32'hFFF);
    log_write(REG_LOG_POP, 32'h1);
    send_violations(3, 1);
    settle();
    log_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_THRESHOLD], "THRESHOLD set with COAL_THRESHOLD 4095");
    log_write(REG_COAL_THRESHOLD, 32'd2048);
    log_write(REG_LOG_POP, 32'h1);
    send_violations(3, 1);
    settle();
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_THRESHOLD], "THRESHOLD clear when the log filled with COAL_THRESHOLD 2048");
    cycle_interrupt(IRQ_DROP, "DROP");
    log_write(REG_IRQ_STATUS, 32'h7);

    // Clear DROP in a cycle with a drop
    $display("[%0d] W1C in a cycle with a drop", env.now());
    log_write(REG_IRQ_ENABLE, 32'h4);
    fork
      send_violations(0, 200);
    join_none
    env.wait_cycles(40);
    clear_during_events(IRQ_DROP, "DROP");
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_DROP], "DROP lost to a W1C in the cycle of a drop");
    settle();
    log_write(REG_IRQ_STATUS, 32'h7);
    log_write(REG_IRQ_ENABLE, 32'h0);

    // Run the timer across a pop
    $display("[%0d] TIMER with a pop while it runs", env.now());
    log_write(REG_LOG_CLEAR, 32'h3);
    log_write(REG_COAL_THRESHOLD, 32'd0);
    log_write(REG_COAL_TIMER, 32'd30);
    req = violation(env.sources[0], any_kind());
    send_in_cycle(0, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    log_write_at(REG_LOG_POP, 32'h1, start + 5);
    log_read_at(REG_IRQ_STATUS, start + 30, value);
    check(!value[IRQ_TIMER], "TIMER visible in the cycle it is set");
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_TIMER], "TIMER not set COAL_TIMER cycles after the entry was added");
    cycle_interrupt(IRQ_TIMER, "TIMER");

    // Clear TIMER in the cycle it is set
    $display("[%0d] W1C in the cycle TIMER is set", env.now());
    req = violation(env.sources[1], any_kind());
    send_in_cycle(1, '{req}, env.now() + 4);
    wait_record(req, boundary);
    log_write_at(REG_IRQ_STATUS, 32'h2, boundary + LOG_ADD_DELAY + 30);
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_TIMER], "TIMER lost to a W1C in the cycle it was set");
    check(env.log_model.kept_by_event[IRQ_TIMER] != 0, "no W1C met a TIMER event");
    log_write(REG_IRQ_STATUS, 32'h2);

    // Change COAL_TIMER while the timer runs
    $display("[%0d] COAL_TIMER changed while the timer runs", env.now());
    req = violation(env.sources[2], any_kind());
    send_in_cycle(2, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    log_write_at(REG_COAL_TIMER, 32'd5, start + 4);
    wait_timer_stopped();
    check(env.log_model.last_timer_event == start + 30, $sformatf(
          "timer started in cycle %0d fired in cycle %0d after COAL_TIMER changed", start,
          env.log_model.last_timer_event));
    log_write(REG_IRQ_STATUS, 32'h2);

    // Set TIMER one cycle after the entry with COAL_TIMER 1
    $display("[%0d] COAL_TIMER 1", env.now());
    log_write(REG_COAL_TIMER, 32'd1);
    log_write(REG_IRQ_ENABLE, 32'h2);
    req = violation(env.sources[3], any_kind());
    send_in_cycle(3, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    log_read_at(REG_IRQ_STATUS, start + 1, value);
    check(!value[IRQ_TIMER], "TIMER with COAL_TIMER 1 visible too early");
    log_read_at(REG_IRQ_STATUS, start + 4, value);
    check(value[IRQ_TIMER], "TIMER with COAL_TIMER 1 not set the cycle after the entry");
    log_write(REG_IRQ_STATUS, 32'h2);
    log_write(REG_IRQ_ENABLE, 32'h0);

    // Disable the timer with COAL_TIMER 0
    $display("[%0d] COAL_TIMER 0", env.now());
    log_write(REG_COAL_TIMER, 32'd0);
    events = env.log_model.timer_events;
    send_violations(0, 20);
    settle();
    env.wait_cycles(100);
    log_read(REG_IRQ_STATUS, value);
    check(!value[IRQ_TIMER] && env.log_model.timer_events == events, "TIMER set with COAL_TIMER 0");

    // Stop the timer by THRESHOLD, then meet it in its last cycle
    $display("[%0d] THRESHOLD while the timer runs", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    log_write(REG_COAL_TIMER, 32'd50);
    log_write(REG_COAL_THRESHOLD, 32'd3);
    req = violation(env.sources[0], any_kind());
    send_in_cycle(0, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    events = env.log_model.timer_events;
    group.delete();
    group.push_back(violation(env.sources[0], malformed_kind()));
    group.push_back(violation(env.sources[0], malformed_kind()));
    send_in_cycle(0, group, start + 20 - LOG_ADD_DELAY - ZeroLoadBoundary);
    wait_timer_stopped();
    env.wait_cycles(60);
    check(env.log_model.timer_events == events && env.log_model.timer_stopped_by_threshold != 0,
          "THRESHOLD did not stop the running timer");
    log_read(REG_IRQ_STATUS, value);
    check(value[1:0] == 2'b01, $sformatf("IRQ_STATUS 0x%0h after THRESHOLD stopped the timer",
                                         value));
    log_write(REG_IRQ_STATUS, 32'h3);

    $display("[%0d] THRESHOLD in the timer's last cycle", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    req = violation(env.sources[1], any_kind());
    send_in_cycle(1, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    group.delete();
    group.push_back(violation(env.sources[1], malformed_kind()));
    group.push_back(violation(env.sources[1], malformed_kind()));
    send_in_cycle(1, group, start + 50 - LOG_ADD_DELAY - ZeroLoadBoundary);
    log_read_at(REG_IRQ_STATUS, start + 51, value);
    check(value[1:0] == 2'b11, $sformatf("IRQ_STATUS 0x%0h when THRESHOLD met the timer's last cycle",
                                         value));
    check(env.log_model.threshold_timer_meets != 0, "THRESHOLD and the timer did not meet");
    log_write(REG_IRQ_STATUS, 32'h3);

    // Clear the log in the timer's last cycle, which also discards a record that would have
    // reached COAL_THRESHOLD in that cycle
    $display("[%0d] LOG_CLEAR in the timer's last cycle", env.now());
    log_write(REG_LOG_CLEAR, 32'h1);
    log_write(REG_COAL_THRESHOLD, 32'd2);
    events = env.log_model.clear_timer_meets;
    req = violation(env.sources[2], any_kind());
    send_in_cycle(2, '{req}, env.now() + 4);
    wait_record(req, boundary);
    env.wait_cycles(LOG_ADD_DELAY + 2);
    check(env.log_model.timer_running, "model timer not running after the first entry");
    expiry = env.log_model.timer_expiry;
    check(expiry == boundary + LOG_ADD_DELAY + 50, $sformatf(
          "model timer due in cycle %0d for an entry added in cycle %0d", expiry,
          boundary + LOG_ADD_DELAY));
    violation_at(3, expiry - LOG_ADD_DELAY, late);
    log_write_at(REG_LOG_CLEAR, 32'h1, expiry);
    expect_record(late, expiry - LOG_ADD_DELAY);
    log_read(REG_IRQ_STATUS, value);
    check(value[1:0] == 2'b10, $sformatf(
          "IRQ_STATUS 0x%0h after LOG_CLEAR in the timer's last cycle, expected TIMER alone", value));
    check(env.log_model.clear_timer_meets == events + 1, $sformatf(
          "LOG_CLEAR did not meet the timer's last cycle %0d", expiry));
    log_read(REG_LOG_COUNT, value);
    check(value == 0, $sformatf("LOG_COUNT %0d after LOG_CLEAR in the timer's last cycle", value));
    log_read(REG_FIRST_STATUS, value);
    check(value == 0, "FIRST_STATUS set after LOG_CLEAR in the timer's last cycle");
    log_write(REG_IRQ_STATUS, 32'h3);

    // Start the timer afresh from the next entry
    req = violation(env.sources[0], any_kind());
    send_in_cycle(0, '{req}, env.now() + 4);
    wait_record(req, boundary);
    start = boundary + LOG_ADD_DELAY;
    log_read_at(REG_IRQ_STATUS, start + 50, value);
    check(!value[IRQ_TIMER], "TIMER set before COAL_TIMER cycles after the clear");
    log_read(REG_IRQ_STATUS, value);
    check(value[IRQ_TIMER], "TIMER not set COAL_TIMER cycles after the first entry after the clear");
    read_first(entry);
    check(entry == reference_entry(req), "FIRST_ENTRY is not the first entry after the clear");
    log_write(REG_IRQ_STATUS, 32'h3);

    // Raise COMMIT_DONE with nothing outstanding
    $display("[%0d] COMMIT_DONE", env.now());
    settle();
    log_commit();
    done = 1'b0;
    for (int i = 0; i < 20 && !done; i++) begin
      log_read(REG_IRQ_STATUS, value);
      done = value[IRQ_COMMIT_DONE];
    end
    check(done, "COMMIT_DONE not set after a commit with nothing outstanding");
    cycle_interrupt(IRQ_COMMIT_DONE, "COMMIT_DONE");
    env.log_model.final_check();
    $display("irq compared in %0d cycles, %0d skipped while COMMIT_DONE was unknown",
             env.log_model.irq_checks, env.log_model.irq_skipped);
  endtask

  // Reset in mid-flood
  task log_reset();
    bit [31:0] value;
    longint unsigned out_of_reset;
    int unsigned popped;
    log_entry_t entry;
    log_setup(1'b1);
    log_write(REG_COAL_THRESHOLD, 32'd100);
    log_write(REG_COAL_TIMER, 32'd200);
    log_write(REG_IRQ_ENABLE, 32'h7);

    // Flood every port, then reset with records in flight
    flood_stop = 1'b0;
    foreach (env.sources[p]) begin
      automatic int unsigned port = p;
      fork
        flood(port, env.now() + 100000);
      join_none
    end
    env.wait_cycles(1500);
    log_read(REG_FIRST_STATUS, value);
    check(value == 1, "no first error before the reset");
    flood_stop = 1'b1;
    env.wait_cycles(1);
    $display("[%0d] resetting with %0d records seen, %0d logged, %0d dropped", env.now(),
             env.log_model.records_seen, env.log_model.entries_added,
             env.log_model.records_dropped);
    check(env.log_model.entries.size() != 0 && env.sb.total_outstanding() != 0, $sformatf(
          "%0d log entries and %0d requests outstanding at the reset, expected both nonzero",
          env.log_model.entries.size(), env.sb.total_outstanding()));
    env.reset_dut(4);

    // Read in the first cycle after reset
    fork
      log_read(REG_LOG_COUNT, value);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    env.wait_cycles(3);
    check(env.apb.last_access_cycle == out_of_reset + 1 && value == 0, $sformatf(
          "LOG_COUNT read set up in the first cycle after reset (%0d) completed in cycle %0d with %0d",
          out_of_reset, env.apb.last_access_cycle, value));

    // Check every logger register for 0
    $display("[%0d] registers after reset", env.now());
    log_read(REG_FIRST_STATUS, value);
    check(value == 0, "FIRST_STATUS set after reset");
    read_first(entry);
    check(entry == '0, "FIRST_ENTRY not 0 after reset");
    read_oldest(entry);
    check(entry == '0, "LOG_ENTRY not 0 after reset");
    check_drops_zero("reset");
    log_read(REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%0h after reset", value));
    log_read(REG_IRQ_ENABLE, value);
    log_read(REG_COAL_THRESHOLD, value);
    check(value == 0, "COAL_THRESHOLD not 0 after reset");
    log_read(REG_COAL_TIMER, value);
    check(value == 0, "COAL_TIMER not 0 after reset");

    // Log a new flood from the start
    $display("[%0d] new flood after reset", env.now());
    log_setup(1'b1);
    log_write(REG_IRQ_ENABLE, 32'h4);
    flood_stop = 1'b0;
    fork
      flood(0, env.now() + 3000);
      flood(2, env.now() + 3000);
    join
    settle();
    env.log_model.final_check();
    log_read(REG_FIRST_STATUS, value);
    check(value == 1, "no first error after the new flood");
    check_full_log("flood after reset", 0);
  endtask

  // Wide field values end to end

  localparam int unsigned WideRequests = 40;
  localparam bit [PART_W-1:0] WideBarredPartition = 8'hC8;
  localparam longint unsigned WideTopPage = 64'hFF_FFFF_FFFE;

  // Regions at high indices and high pages, one across the carry from BASE_LO to BASE_HI
  task wide_table();
    ident_t ident;
    region_t region;
    region = env.make_region(WideTopPage - 64'hFE, WideTopPage, 1, 1, 1, 200, 8'hA5);
    env.apb.write_region(env.num_regions - 1, region);
    region = env.make_region(64'h00_FFFF_FFF0, 64'h01_0000_000F, 1, 0, 0, 7, 8'h5A);
    env.apb.write_region(85 % env.num_regions, region);
    region = env.make_region(64'h80_0000_0000, 64'h80_0000_003F, 1, 1, 1, 200, 8'hFF, 12'hF00,
                             12'hFFF);
    env.apb.write_region(42 % env.num_regions, region);
    region = env.make_region(64'h80_0000_0020, 64'h80_0000_0021, 1, 0, 0, 201, 8'hFF, 12'hF00,
                             12'hFFF);
    env.apb.write_region(99 % env.num_regions, region);

    ident.source_low = 12'h000;
    ident.source_high = 12'hFFF;
    ident.partition_mask = '1;
    ident.partition_mask[WideBarredPartition] = 1'b0;
    for (int p = 0; p < NUM_PORTS - 1; p++) env.apb.write_ident(p, ident);
    ident.source_low = 12'h800;
    env.apb.write_ident(NUM_PORTS - 1, ident);
    log_commit();
  endtask

  // One phase of random traffic on every port over the given pages
  task wide_phase(longint unsigned page_low, longint unsigned page_high);
    foreach (env.sources[p]) begin
      env.sources[p].page_low = page_low;
      env.sources[p].page_high = page_high;
    end
    $display("[%0d] wide_fields: pages 0x%0h to 0x%0h", env.now(), page_low, page_high);
    run_traffic(WideRequests, all_ports);
  endtask

  task wide_fields();
    bit [31:0] count;
    bit [31:0] value;
    log_entry_t entry;
    int unsigned high_regions = 0;
    int unsigned high_addresses = 0;
    int unsigned high_permits = 0;
    int unsigned reasons_seen[RSN_TRANSLATE+1];

    // Log model on, irq compared in every cycle
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.check_irq = 1'b1;
    env.log_model.clear_counts();
    wide_table();

    // Draw full-width sources, partitions, streams and tags
    env.set_backpressure(80);
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h000, 12'h7FF, 12'h800, 12'hF00, 12'hFFF};
      env.sources[p].partitions = '{8'hA5, 8'h5A, 8'hFF, WideBarredPartition, 8'h00};
      env.sources[p].num_streams = 64;
      env.sources[p].malformed_weight = 6;
      env.sources[p].straddle_percent = 15;
      env.sources[p].next_rtag = 12'(p * 1000 + 3000);
      env.memories[p].error_percent = 3;
      env.memories[p].latency_mean = 30;
    end

    // Run traffic at the top of the space, across the page carry, at bit 51 and on low aliases
    wide_phase(WideTopPage - 64'h100, WideTopPage);
    wide_phase(64'h00_FFFF_FFEE, 64'h01_0000_0011);
    wide_phase(64'h80_0000_0000, 64'h80_0000_0041);
    wide_phase(64'h00_0000_0000, 64'h00_0000_0041);
    wide_phase(64'h00_FFFF_FFEE, 64'h01_0000_0011);

    // Cross from the top region into the uncovered last page on every port, because the draws
    // above need not give a STRADDLE
    foreach (env.sources[p]) begin
      arn_tb_request req;
      req = env.sources[p].build(OP_READ, (WideTopPage << PAGE_OFFSET_W) + 64'hF80, 256, 12'h800,
                                 6'd0, 1'b0, 8'hA5);
      req.expected_reason = RSN_STRADDLE;
      env.sources[p].send('{req});
    end
    env.drain();
    env.wait_cycles(20);

    // Count what the traffic reached
    foreach (env.sb.history[i])
      if (env.sb.history[i].responded && env.sb.history[i].response.status == ST_OK &&
          env.sb.history[i].hdr.addr >= (64'h1 << 44))
        high_permits++;

    // Pop every entry, each read compared with the log model
    foreach (reasons_seen[r]) reasons_seen[r] = 0;
    log_read(REG_FIRST_STATUS, value);
    read_first(entry);
    log_read(REG_LOG_COUNT, count);
    $display("[%0d] wide_fields: popping %0d entries", env.now(), count);
    for (int i = 0; i < count; i++) begin
      read_oldest(entry);
      if (is_violation(entry.reason)) reasons_seen[entry.reason]++;
      if (entry.region_hit && entry.region >= 64) high_regions++;
      if (entry.addr >= (64'h1 << 44)) high_addresses++;
      log_write(REG_LOG_POP, 32'h1);
    end
    log_read(REG_LOG_COUNT, value);
    check(value == 0, $sformatf("LOG_COUNT %0d after popping every entry", value));
    env.log_model.final_check();

    // Require the wide values to have been reached
    $display("wide_fields: %0d permitted above 2^44, %0d entries above 2^44, %0d on regions 64 and up",
             high_permits, high_addresses, high_regions);
    for (int r = RSN_OPCODE; r <= RSN_PERMISSION; r++)
      $display("wide_fields: reason %0d logged %0d times", r, reasons_seen[r]);
    check(high_permits != 0, "no permitted request above 2^44");
    check(high_addresses != 0, "no entry with an address above 2^44");
    check(env.num_regions < 128 || high_regions != 0, "no entry on a region of index 64 or above");
    for (int r = RSN_SOURCE; r <= RSN_PERMISSION; r++)
      check(reasons_seen[r] != 0, $sformatf("no entry with reason %0d", r));
  endtask
