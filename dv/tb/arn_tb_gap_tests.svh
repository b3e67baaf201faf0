  // Commit, write data buffer and reset tests, included in the test class

  localparam int unsigned MostTagsReads = 1008;
  localparam int unsigned MostTagsLow = 1000;
  localparam int unsigned CommitProbeFlits = 40;
  localparam int unsigned CommitDoneLag = 24;
  localparam int unsigned TwinFlits = 16;
  localparam int unsigned ToggleFlits = 150;
  localparam int unsigned ToggleRandomPercent = 35;
  localparam int unsigned MinHeldOffBeats = 40;
  localparam bit [SRC_W-1:0] TwinSource = 12'h040;
  localparam bit [SRC_W-1:0] ProbeSource = 12'h020;
  localparam int unsigned BehindDataRounds = 12;
  localparam int unsigned SwapRounds = 64;

  task run_gap_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "commit_most_tags": commit_most_tags();
      "wdb_full_toggle_pattern": wdb_full_toggle(1'b1);
      "wdb_full_toggle_random": wdb_full_toggle(1'b0);
      "commit_twins": commit_twins();
      "reset_first_cycle": reset_first_cycle();
      "write_behind_data": write_behind_data();
      "commit_priority_swap": commit_priority_swap();
      default: found = 1'b0;
    endcase
  endtask

  // Last response cycle of any request answered under a table older than the newest
  function longint unsigned last_old_response();
    longint unsigned last = 0;
    foreach (env.sb.history[i])
      if (env.sb.history[i].responded &&
          env.sb.history[i].chosen_version < env.model.latest_version() &&
          env.sb.history[i].response_cycle > last)
        last = env.sb.history[i].response_cycle;
    return last;
  endfunction

  // First cycle after the access cycle in which irq rises, the COMMIT having cleared it
  task watch_irq_rise(longint unsigned access, ref longint unsigned rise);
    while (env.now() < access + 2 || env.cfg.cb.irq) env.wait_cycles(1);
    while (!env.cfg.cb.irq) env.wait_cycles(1);
    rise = env.now();
  endtask

  // Commit with 1,000 to 1,023 reads of port 0 in flight, while probe flits cross the commit
  task commit_most_tags();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request group[$];
    arn_tb_request old_reads[$];
    arn_tb_request probes[$];
    arn_tb_request req;
    bit [31:0] value;
    bit new_seen = 1'b0;
    bit used_new;
    int first_new = -1;
    int unsigned at_commit;
    int decision_lag;
    longint unsigned access;
    longint unsigned irq_rise = 0;
    longint unsigned last_retired;
    longint unsigned done_cycle;

    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 0, 1));
    env.program_regions(regions);
    env.commit();
    env.apb.write(REG_IRQ_ENABLE, 32'h8);

    // Fill port 0 with slow reads, four per header flit
    env.memories[0].latency_min = 3000;
    env.memories[0].latency_mean = 200;
    for (int i = 0; i < MostTagsReads; i++) begin
      group.push_back(source.build(OP_READ, 64'h100000 + i * 64'h80, 64, 12'h010, i % 8));
      old_reads.push_back(group[$]);
      if (group.size() == SLOTS_PER_FLIT || i == MostTagsReads - 1) begin
        source.send(group);
        group.delete();
      end
    end
    while (env.memories[0].ar_count < MostTagsReads) env.wait_cycles(10);
    $display("[%0d] %0d reads of port 0 in flight", env.now(), env.sb.outstanding[0]);

    // Probes answer quickly: reads permitted before the commit, writes after it
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 5;
    for (int i = 0; i < CommitProbeFlits; i++) begin
      if (i % 2 == 0) req = source.build(OP_READ, 64'h180000 + i * 64'h80, 64, ProbeSource, i % 64);
      else req = source.build(OP_WRITE, 64'h1A0000 + i * 64'h80, 64, ProbeSource, i % 64);
      probes.push_back(req);
      source.send('{req}, 1);
    end

    // New table swaps read and write permission
    regions[0] = env.make_region(64'h100, 64'h1FF, 0, 1, 1);
    env.program_regions(regions);
    while (probes[CommitProbeFlits/2-4].header_cycle == 0) env.wait_cycles(1);
    at_commit = env.sb.outstanding[0];
    env.commit();
    access = env.apb.last_access_cycle;
    fork
      watch_irq_rise(access, irq_rise);
    join_none
    $display("[%0d] COMMIT accepted in cycle %0d with %0d requests of port 0 in flight", env.now(),
             access, at_commit);
    check(at_commit >= MostTagsLow && at_commit < env.num_tags, $sformatf(
          "%0d requests in flight at the commit, not %0d to %0d", at_commit, MostTagsLow,
          env.num_tags - 1));

    // Old reads hold the old epoch open
    read_and_expect_clear("old reads in flight");
    env.apb.read(REG_TABLE_STATUS, value);
    check(value[4], $sformatf("TABLE_STATUS.PENDING clear at cycle %0d with %0d old reads out",
                              env.apb.last_access_cycle, env.sb.outstanding[0]));
    poll_commit_done(old_reads);
    env.drain();
    env.wait_commit_done("commit_most_tags");
    env.apb.read(REG_TABLE_STATUS, value);
    check(!value[4], "TABLE_STATUS.PENDING still set after the old reads drained");

    // Probe tables in header order, old before new, and new from the access cycle on
    foreach (probes[i]) begin
      req = probes[i];
      used_new = (req.response.status == ST_OK) == req.uses_aw();
      if (used_new && !new_seen) begin
        new_seen = 1'b1;
        first_new = i;
      end
      check(new_seen == used_new, $sformatf("%s used the %s table after a probe that used the new one",
                                            req.describe(), used_new ? "new" : "old"));
      if (req.header_cycle >= access)
        check(used_new, $sformatf("%s accepted in or after the access cycle %0d used the old table",
                                  req.describe(), access));
    end
    if (first_new < 0) begin
      report_error("no probe used the new table");
      return;
    end
    decision_lag = int'(probes[first_new].header_cycle + FirstPairDecision) - int'(access);
    $display("first probe under the new table accepted at access %0d, decided at +%0d (target %0d), last probe under the old table accepted at access %0d",
             int'(probes[first_new].header_cycle) - int'(access), decision_lag,
             CommitLatencyTarget,
             (first_new > 0) ? int'(probes[first_new-1].header_cycle) - int'(access) : 0);
    check(decision_lag <= CommitLatencyTarget, $sformatf(
          "first probe under the new table decided %0d cycles after the access", decision_lag));

    // COMMIT_DONE after the last old-table response header, within the lag
    last_retired = last_old_response();
    done_cycle = irq_rise - 1;
    $display("commit with %0d requests in flight: last old-table response header left at %0d, COMMIT_DONE set from %0d (irq from %0d), %0d cycles later",
             at_commit, last_retired, done_cycle, irq_rise, done_cycle - last_retired);
    check(irq_rise != 0 && done_cycle > last_retired && done_cycle <= last_retired + CommitDoneLag,
          $sformatf("COMMIT_DONE set from cycle %0d, the last old-table response left at %0d",
                    done_cycle, last_retired));
  endtask

  // Request behind a full write data buffer: kinds 0 to 7 of stall_request, or 8 for a permitted
  // two-line write on an idle key
  function arn_tb_request toggle_request(arn_tb_flit_source source, int unsigned kind,
                                         ref int unsigned next_key, ref int unsigned next_write);
    arn_tb_request req;
    if (kind != 8) return stall_request(source, kind, next_key);
    req = source.build(OP_WRITE, 64'h110000 + next_write * 64'h100, 256,
                       IdleSource + SRC_W'(next_key / 64), STREAM_W'(next_key % 64));
    req.expected_reason = RSN_NONE;
    next_key++;
    next_write++;
    return req;
  endfunction

  // WREADY toggles, in a fixed pattern or at random, while the write data buffer is full and
  // denied, malformed and permitted headers wait behind it
  task wdb_full_toggle(bit fixed_pattern);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_axi_memory memory = env.memories[0];
    arn_tb_rsp_sink sink = env.sinks[0];
    arn_tb_request group[$];
    arn_tb_request writes[$];
    arn_tb_request later[$];
    arn_tb_request req;
    int unsigned later_flit[$];
    bit idle_key[$];
    bit flit_header[$];
    int unsigned flit_headers[$];
    longint unsigned leave[$];
    int unsigned sections[5][$];
    int unsigned kinds[$];
    int unsigned blocked = 0;
    int unsigned data_flits = 0;
    int unsigned entered = 0;
    int unsigned next_key = 0;
    int unsigned next_write = 0;
    int unsigned permitted_lines = 0;
    int unsigned index;
    int unsigned taken;
    int unsigned waited;
    int unsigned answered;
    int unsigned held_off_beats = 0;
    int unsigned toggle_cycles = 0;
    int unsigned high_cycles = 0;
    int unsigned beats_before;
    int unsigned judged = 0;
    int unsigned unjudged = 0;
    longint unsigned anchor;
    longint unsigned at_head;
    longint unsigned bound;
    longint unsigned busy;
    longint unsigned figure;
    longint unsigned least_total = '1;
    longint unsigned most_total = 0;
    longint unsigned least_margin = '1;
    longint unsigned moved;
    longint unsigned most_after_head = 0;

    regions.push_back(env.make_region(64'h100, 64'h17F, 1, 1, 1));
    regions.push_back(env.make_region(64'h1C0, 64'h1FF, 1, 0, 0));
    env.program_regions(regions);
    env.commit();
    memory.latency_min = 2;
    memory.latency_mean = 4;
    memory.w_ready_percent = 0;
    memory.record_w = 1'b1;
    memory.w_cycles.delete();
    source.record_flits = 1'b1;
    source.flit_cycles.delete();
    source.credit_cycles.delete();
    sink.record_flits = 1'b1;
    sink.flit_cycles.delete();

    // Permitted two-line writes on one key overfill the write data buffer
    for (int f = 0; f < HeldWriteFlits; f++) begin
      group.delete();
      for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
        req = source.build(OP_WRITE, 64'h100000 + (f * SLOTS_PER_FLIT + s) * HeldWriteBytes,
                           HeldWriteBytes, 12'h010, 1);
        req.expected_reason = RSN_NONE;
        group.push_back(req);
        writes.push_back(req);
        permitted_lines += 2;
      end
      index = send_noted(source, group, flit_header, flit_headers);
      for (int k = 1; k < flit_header.size() - index; k++) begin
        data_flits++;
        if (data_flits == WDB_DEPTH + 1) blocked = index + k;
      end
    end

    // Denied and malformed headers first, one denied read on the writes' key
    sections[0] = '{4, 8};
    sections[1] = '{1};
    sections[2] = '{2, 3, 8};
    sections[3] = '{1};
    sections[4] = '{2, 1, 5, 7};
    foreach (sections[g]) begin
      group.delete();
      for (int i = 0; i < sections[g].size(); i++) begin
        if (g == 3) begin
          req = source.build(OP_READ, 64'h200000 + 64'h80000, 64, 12'h010, 1);
          req.expected_reason = RSN_NO_MATCH;
        end else begin
          req = toggle_request(source, sections[g][i], next_key, next_write);
        end
        if (req.expected_reason == RSN_NONE && req.uses_aw()) permitted_lines += 2;
        group.push_back(req);
        later.push_back(req);
        idle_key.push_back(g != 3);
      end
      index = send_noted(source, group, flit_header, flit_headers);
      foreach (group[i]) later_flit.push_back(index);
    end

    // Then flits of one permitted write and up to three other headers, so data flits keep the
    // buffer full while W runs at under half rate
    for (int f = 0; f < ToggleFlits; f++) begin
      group.delete();
      kinds.delete();
      kinds.push_back(8);
      for (int s = random_range(0, SLOTS_PER_FLIT - 1); s > 0; s--) kinds.push_back($urandom % 8);
      kinds.shuffle();
      foreach (kinds[k]) begin
        req = toggle_request(source, kinds[k], next_key, next_write);
        if (kinds[k] == 8) permitted_lines += 2;
        group.push_back(req);
        later.push_back(req);
        idle_key.push_back(1'b1);
      end
      index = send_noted(source, group, flit_header, flit_headers);
      foreach (group[i]) later_flit.push_back(index);
    end
    $display("[%0d] %0d held writes, then %0d requests in %0d flits behind data flit %0d, %0d W beats due, WREADY low",
             env.now(), writes.size(), later.size(), flit_header.size() - blocked - 1,
             WDB_DEPTH + 1, permitted_lines);

    // Fill the buffers with WREADY low
    waited = 0;
    while ((source.credits != 0 || source.idle()) && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(source.credits == 0 && !source.idle(), $sformatf(
          "link not held off %0d cycles after the writes (%0d credits, %0d flits taken)", waited,
          source.credits, source.flits_sent));
    taken = source.flits_sent;
    env.wait_cycles(100);
    answered = 0;
    foreach (later[i]) if (later[i].responded) answered++;
    foreach (writes[i]) if (writes[i].responded) answered++;
    check(source.flits_sent == taken && memory.w_count == 0 && answered == 0, $sformatf(
          "with WREADY low: %0d flits taken after the hold-off, %0d W beats, %0d answered",
          source.flits_sent - taken, memory.w_count, answered));

    // Toggle WREADY until the link has nothing left to send
    if (fixed_pattern) memory.w_ready_pattern = '{1, 0, 0, 1, 1, 0, 0, 0, 1, 0, 1, 0};
    else memory.w_ready_percent = ToggleRandomPercent;
    $display("[%0d] WREADY toggles %s", env.now(), fixed_pattern ?
             "in a fixed pattern of 5 cycles in 12" :
             $sformatf("at random, high in %0d%% of cycles", ToggleRandomPercent));
    while (!source.idle() && toggle_cycles < 20000) begin
      beats_before = memory.w_count;
      env.wait_cycles(1);
      toggle_cycles++;
      if (memory.wready_driven) high_cycles++;
      if (source.credits == 0 && memory.w_count > beats_before) held_off_beats++;
    end
    env.drain(20000);
    memory.w_ready_pattern.delete();
    memory.w_ready_percent = 100;
    if (memory.w_cycles.size() == 0) begin
      report_error("no W beat after WREADY started to toggle");
      return;
    end
    anchor = memory.w_cycles[0];
    $display("[%0d] %0d of %0d cycles with WREADY high until the last flit, %0d W beats taken while the link was held off, %0d W beats in all",
             env.now(), high_cycles, toggle_cycles, held_off_beats, memory.w_count);
    check(held_off_beats >= MinHeldOffBeats, $sformatf(
          "only %0d W beats taken while the full buffers held the link off", held_off_beats));
    check(memory.w_count == permitted_lines, $sformatf("%0d W beats for %0d permitted lines",
                                                        memory.w_count, permitted_lines));
    check(source.idle() && source.flit_cycles.size() == flit_header.size(), $sformatf(
          "%0d of %0d flits taken", source.flit_cycles.size(), flit_header.size()));
    if (source.flit_cycles.size() != flit_header.size()) return;

    // Latest cycle each flit from the waiting one on leaves the head of the receive buffer,
    // the n-th data flit after the buffer filled entering after the n-th W beat at the latest.
    // Drops free entries too, so the bound is loose, and it ends with the W beats.
    for (int i = 0; i < flit_header.size(); i++) begin
      if (i < blocked) begin
        leave.push_back(0);
        continue;
      end
      if (i == blocked) at_head = anchor;
      else if (leave[i-1] == '1) at_head = '1;
      else begin
        at_head = leave[i-1] + 1;
        if (source.flit_cycles[i] + 1 > at_head) at_head = source.flit_cycles[i] + 1;
      end
      if (at_head != '1) begin
        if (flit_header[i]) begin
          if (flit_header[i-1] && flit_headers[i-1] >= 3 && leave[i-1] + 2 > at_head)
            at_head = leave[i-1] + 2;
        end else if (entered < memory.w_cycles.size()) begin
          if (memory.w_cycles[entered] + 1 > at_head) at_head = memory.w_cycles[entered] + 1;
          entered++;
        end else begin
          at_head = '1;
        end
      end
      leave.push_back(at_head);
    end

    // Responses after W moved, idle-key faults within the stage budget from leaving the head
    foreach (later[i]) begin
      req = later[i];
      check(req.responded && req.response_valid_cycle > anchor, $sformatf(
            "%s answered at %0d, before the first W beat at %0d", req.describe(),
            req.response_valid_cycle, anchor));
      if (!idle_key[i] || !req.responded || req.response.status == ST_OK) continue;
      if (leave[later_flit[i]] == '1) begin
        unjudged++;
        continue;
      end
      busy = 0;
      foreach (sink.flit_cycles[c])
        if (sink.flit_cycles[c] >= leave[later_flit[i]] &&
            sink.flit_cycles[c] < req.response_valid_cycle)
          busy++;
      bound = leave[later_flit[i]] + busy +
          ((req.ordinal < 2) ? FirstPairFaultValid : SecondPairFaultValid) - 1;
      // The flit behind moved to the head, and returned its credit, once this flit had left
      moved = (later_flit[i] + 1 < source.credit_cycles.size()) ?
          source.credit_cycles[later_flit[i]+1] - 1 : 0;
      check(req.response_valid_cycle <= bound, $sformatf(
            "%s valid at %0d, its flit %0d left the head by %0d, bound %0d with %0d flits leaving, the flit behind it at the head from %0d",
            req.describe(), req.response_valid_cycle, later_flit[i], leave[later_flit[i]], bound,
            busy, moved));
      if (moved != 0 && moved <= leave[later_flit[i]] &&
          req.response_valid_cycle - moved - busy > most_after_head)
        most_after_head = req.response_valid_cycle - moved - busy;
      figure = req.response_valid_cycle - req.header_cycle;
      if (figure < least_total) least_total = figure;
      if (figure > most_total) most_total = figure;
      if (bound >= req.response_valid_cycle && bound - req.response_valid_cycle < least_margin)
        least_margin = bound - req.response_valid_cycle;
      judged++;
    end
    $display("%0d faults and poisons on idle keys waited %0d to %0d cycles from their header flit, at least %0d cycles inside the bound, %0d past the last W beat not judged",
             judged, least_total, most_total, least_margin, unjudged);
    $display("longest wait from the credit return of the flit behind, less the response flits leaving meanwhile: %0d cycles",
             most_after_head);
    check(judged != 0, "no fault on an idle key was judged");
  endtask

  // Identical reads and identical one-line writes, one of each per header flit and a flit pair
  // every two cycles, across a COMMIT that flips their permission. A twin's fault then leaves
  // after the AR or AW of the next twin is valid.
  task twin_train(bit old_permits, int unsigned phase, output arn_tb_request reads[$],
                  output arn_tb_request writes[$], output longint unsigned access);
    arn_tb_flit_source source = env.sources[0];
    region_t regions[$];
    arn_tb_request req;
    int unsigned reads_before = env.memories[0].ar_count;
    int unsigned writes_before = env.memories[0].aw_count;
    int unsigned beats_before = env.memories[0].w_count;
    int unsigned read_ok = 0;
    int unsigned write_ok = 0;
    int first_new = -1;
    int last_permitted = -1;

    regions.push_back(env.make_region(64'h100, 64'h1FF, !old_permits, !old_permits, 1));
    env.program_regions(regions);
    reads.delete();
    writes.delete();
    for (int f = 0; f < TwinFlits; f++) begin
      reads.push_back(source.build(OP_READ, 64'h120040, 128, TwinSource, 3));
      writes.push_back(source.build(OP_WRITE, 64'h130040, 64, TwinSource + 1, 4));

      // Same cache and QoS, because the model tells requests apart by them
      reads[$].hdr.cache = 4'h3;
      reads[$].hdr.qos = 4'h5;
      writes[$].hdr.cache = 4'h3;
      writes[$].hdr.qos = 4'h5;
      source.send('{reads[$], writes[$]});
    end
    while (reads[TwinFlits/2-1].header_cycle == 0) env.wait_cycles(1);
    env.commit();
    access = env.apb.last_access_cycle;
    env.drain();

    // Outcome of each twin in header order
    for (int i = 0; i < TwinFlits; i++) begin
      if (reads[i].response.status == ST_OK) read_ok++;
      if (writes[i].response.status == ST_OK) write_ok++;
      if ((reads[i].response.status == ST_OK) != old_permits && first_new < 0) first_new = i;
      check((reads[i].response.status == ST_OK) == (writes[i].response.status == ST_OK),
            $sformatf("phase %0d: read and write of header flit %0d used different tables", phase,
                      i));
      check((reads[i].response.status == ST_OK) == (old_permits == (first_new < 0)), $sformatf(
            "phase %0d: %s used the old table after a twin that used the new one", phase,
            reads[i].describe()));
    end
    $display("[%0d] phase %0d: COMMIT access in cycle %0d, %0d of %0d read twins and %0d write twins permitted, first flit under the new table accepted at access %0d, %0d AXI IDs moved between twins so far",
             env.now(), phase, access, read_ok, TwinFlits, write_ok,
             (first_new >= 0) ? int'(reads[first_new].header_cycle) - int'(access) : 0,
             env.sb.twins_moved);
    check(read_ok != 0 && read_ok != TwinFlits, $sformatf(
          "phase %0d: the commit did not fall inside the train (%0d of %0d permitted)", phase,
          read_ok, TwinFlits));
    check(env.memories[0].ar_count - reads_before == read_ok, $sformatf(
          "phase %0d: %0d AR for %0d permitted reads", phase,
          env.memories[0].ar_count - reads_before, read_ok));
    check(env.memories[0].aw_count - writes_before == write_ok &&
          env.memories[0].w_count - beats_before == write_ok, $sformatf(
          "phase %0d: %0d AW and %0d W beats for %0d permitted one-line writes", phase,
          env.memories[0].aw_count - writes_before, env.memories[0].w_count - beats_before,
          write_ok));
  endtask

  // Identical requests on either side of a COMMIT, permitted first and then denied, and the
  // other way round. Fault answers follow their AXI twins' AR by a few cycles, so the model
  // must settle which twin owns each transfer.
  task commit_twins();
    region_t regions[$];
    arn_tb_request reads[$];
    arn_tb_request writes[$];
    arn_tb_request req;
    longint unsigned access;
    bit pinned;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 30;
    env.memories[0].latency_mean = 10;

    // Old table permits
    twin_train(1'b1, 1, reads, writes, access);

    // Old table denies, the new one permits
    twin_train(1'b0, 2, reads, writes, access);

    // Memory holds the data of one permitted write twin
    req = env.sources[0].build(OP_READ, 64'h130040, 64, TwinSource + 2, 5);
    req.expected_reason = RSN_NONE;
    env.sources[0].send('{req});
    env.drain();
    // A twin judged by the table of its credit pulse leaves the AXI lists at its decision when
    // that table denies it, so the scoreboard then never has to move an ID
    pinned = 1'b1;
    foreach (env.sb.history[i]) if (!env.sb.history[i].xlat_pinned) pinned = 1'b0;
    $display("[%0d] commit_twins: %0d AXI IDs moved between twins, every twin pinned to its table %0d",
             env.now(), env.sb.twins_moved, pinned);
    check(env.sb.twins_moved != 0 || pinned,
          "no AXI ID moved between twins and a twin's table was not pinned, so the case was not reached");
  endtask

  // First-cycle accesses after a reset: a header flit on every port and an APB write
  task first_cycle_accesses(string label, bit [15:0] apb_addr, bit [31:0] apb_data);
    arn_tb_request first[NUM_PORTS];
    bit [31:0] value;
    longint unsigned out_of_reset;

    // Queue them in the cycle rst_req rises, so both are presented in the first cycle
    first[0] = env.sources[0].build(OP_READ, 64'h100000, 64);
    first[1] = env.sources[1].build(OP_WRITE, 64'h100080, 128);
    first[2] = env.sources[2].build(OP_ATOMIC_SWAP, 64'h100100, 8);
    first[3] = env.sources[3].build(OP_READ, 64'h100180, 64);
    env.sources[3].set_dcount(first[3], 1);
    foreach (first[p]) begin
      first[p].expected_reason = (p == 3) ? RSN_DCOUNT : RSN_NO_MATCH;
      env.sources[p].send('{first[p]});
    end
    fork
      env.apb.write(apb_addr, apb_data);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    env.wait_cycles(40);
    $display("[%0d] %s: reset ended at %0d, APB write set up then and completed at %0d, header flits accepted at +%0d +%0d +%0d +%0d",
             env.now(), label, out_of_reset, env.apb.last_access_cycle,
             first[0].header_cycle - out_of_reset, first[1].header_cycle - out_of_reset,
             first[2].header_cycle - out_of_reset, first[3].header_cycle - out_of_reset);
    check(env.apb.last_access_cycle == out_of_reset + 1, $sformatf(
          "%s: APB write set up in the first cycle after reset (%0d) completed at %0d", label,
          out_of_reset, env.apb.last_access_cycle));
    foreach (first[p]) begin
      check(first[p].header_cycle == out_of_reset, $sformatf(
            "%s: port %0d took its first flit at %0d, reset ended at %0d", label, p,
            first[p].header_cycle, out_of_reset));
      check(first[p].responded, $sformatf("%s: %s not answered", label, first[p].describe()));
    end

    // The write took effect and the block came out of reset clean
    env.apb.read(apb_addr, value);
    check(value == apb_data, $sformatf("%s: 0x%04h reads 0x%08h after the first-cycle write of 0x%08h",
                                       label, apb_addr, value, apb_data));
    env.apb.read(REG_TABLE_STATUS, value);
    check(value == 0, $sformatf("%s: TABLE_STATUS 0x%08h after reset", label, value));
    env.apb.read(16'h0200, value);
    check(value == NUM_PORTS, $sformatf("%s: LOG_COUNT %0d after reset and a violation on every port",
                                        label, value));
    env.drain();
  endtask

  // Reset alone while idle, then in mid-traffic on every port with a commit draining, each
  // followed by accesses in the first cycle
  task reset_first_cycle();
    bit [31:0] value;
    region_t regions[$];
    bit busy_ports;

    // Idle
    env.reset_dut(0);
    first_cycle_accesses("idle reset", REG_IRQ_ENABLE, 32'h5);

    // Every port busy, AXI transactions open and a commit draining
    open_table();
    env.set_backpressure(70);
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 200;
      env.memories[p].latency_mean = 100;
    end
    foreach (target[p]) target[p] = env.sources[p].requests_sent + 100000;
    env.traffic(100000, all_ports);
    env.wait_cycles(1500);
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 0, 1));
    env.program_regions(regions);
    env.commit();
    env.wait_cycles(20);
    env.apb.read(REG_TABLE_STATUS, value);
    busy_ports = 1'b1;
    foreach (env.sources[p])
      if (env.sb.outstanding[p] == 0 || env.memories[p].idle()) busy_ports = 1'b0;
    env.report_progress("before reset");
    check(busy_ports && value[4], $sformatf(
          "not every port busy at the reset, or no commit draining (TABLE_STATUS 0x%08h)", value));

    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b1;
    env.reset_dut(3);
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b0;
    first_cycle_accesses("reset in mid-traffic", REG_REGION_BASE + 16'h08, 32'h0000_0123);
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 20;
    end

    // Traffic runs normally afterwards
    open_table();
    run_traffic(300, all_ports);
  endtask

  // A permitted one-line write in slot 3 behind three denied writes of one to three lines, with
  // every data flit back to back. Its AW must wait for its own data flit, which comes after the
  // denied writes' flits, so the 10-cycle target does not apply. The figure is only printed.
  task write_behind_data();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request req;
    int unsigned lines;
    int unsigned ahead;
    int unsigned aw_before;
    int unsigned w_before;
    int unsigned figure;
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 4;
    env.memories[0].latency_mean = 0;
    env.wait_cycles(20);

    for (int round = 0; round < BehindDataRounds; round++) begin
      // Queue the denied writes, three lines each in the first round
      requests.delete();
      ahead = 0;
      for (int s = 0; s < 3; s++) begin
        lines = (round == 0) ? 3 : random_range(1, 3);
        ahead += lines;
        requests.push_back(source.build(OP_WRITE, 64'h200040 + (round * 4 + s) * 64'h200,
                                        64 + (lines - 1) * 96));
        requests[$].expected_reason = RSN_NO_MATCH;
        check(requests[$].hdr.dcount == lines, $sformatf("denied write spans %0d lines, not %0d",
                                                         requests[$].hdr.dcount, lines));
      end
      req = source.build(OP_WRITE, 64'h100000 + round * 64'h1000, 64);
      req.expected_reason = RSN_NONE;
      requests.push_back(req);
      aw_before = env.memories[0].aw_count;
      w_before = env.memories[0].w_count;
      source.send(requests);
      env.drain();

      // Check the AW against the write's own data flit, and that only its beat left
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("[%0d] round %0d: write in slot %0d behind %0d data flits, last data flit at +%0d, AWVALID at +%0d",
               env.now(), round, req.slot, ahead, req.data_done_cycle - req.header_cycle, figure);
      check(req.slot == 3 && req.data_done_cycle - req.header_cycle >= ahead + 1, $sformatf(
            "round %0d: write in slot %0d with its data flit at +%0d, behind %0d others", round,
            req.slot, req.data_done_cycle - req.header_cycle, ahead));
      check(req.axi_valid_cycle > req.data_done_cycle, $sformatf(
            "round %0d: AWVALID at %0d, not after the last data flit at %0d", round,
            req.axi_valid_cycle, req.data_done_cycle));
      check(env.memories[0].aw_count - aw_before == 1 && env.memories[0].w_count - w_before == 1,
            $sformatf("round %0d: %0d AW and %0d W beats for one permitted one-line write", round,
                      env.memories[0].aw_count - aw_before, env.memories[0].w_count - w_before));
    end
  endtask

  // Two tables that both deny a write to page 0x100, built so that a decision taking the hit and
  // grant bits of one table and the priorities (or the priorities and grants) of the other
  // permits it. Region 2 covers only page 0x101 in table A.
  function void swap_table(bit second, output region_t regions[$]);
    regions.delete();
    if (!second) begin
      regions.push_back(env.make_region(64'h100, 64'h100, 1, 1, 1, 1));
      regions.push_back(env.make_region(64'h100, 64'h100, 1, 0, 0, 3));
      regions.push_back(env.make_region(64'h101, 64'h101, 1, 1, 1, 5));
    end else begin
      regions.push_back(env.make_region(64'h100, 64'h100, 1, 0, 0, 3));
      regions.push_back(env.make_region(64'h100, 64'h100, 1, 1, 1, 1));
      regions.push_back(env.make_region(64'h100, 64'h100, 1, 0, 0, 0));
    end
  endfunction

  // COMMIT in each cycle around the translation cycle of a lone write, in both directions
  task commit_priority_swap();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request req;
    bit covered[2][int];
    bit second_active = 1'b0;
    bit direction;
    int offset;
    int unsigned slot;
    int unsigned denied = 0;
    swap_table(1'b0, regions);
    env.program_regions(regions);
    env.commit();

    for (int round = 0; round < SwapRounds; round++) begin
      // Load the other table and commit it at a chosen distance from the write
      direction = second_active;
      swap_table(!second_active, regions);
      env.program_regions(regions);
      slot = ((round / 16) % 2 == 1) ? 3 : 0;
      req = source.build(OP_WRITE, 64'h100000 + round * 64'h40, 64);
      req.timing_slack = 0;
      req.expected_reason = RSN_PERMISSION;
      fork
        begin
          env.wait_cycles((round / 2) % 8);
          source.send('{req}, 0, 0, slot);
        end
        begin
          env.wait_cycles(4);
          env.commit();
        end
      join
      second_active = !second_active;
      while (req.xlat_cycle == 0) env.wait_cycles(1);
      offset = int'(env.apb.last_access_cycle) - int'(req.xlat_cycle);
      covered[direction][offset] = 1'b1;
      env.drain();
      if (req.responded && req.response.status == ST_FAULT && req.response.reason == RSN_PERMISSION)
        denied++;
      $display("[%0d] round %0d: table %s to %s, slot %0d, commit access %0d cycles after the translation cycle, status %0d reason %0d",
               env.now(), round, direction ? "B" : "A", direction ? "A" : "B", slot, offset,
               req.response.status, req.response.reason);
    end

    // Check every offset in both directions and every write denied
    for (int d = -3; d <= 3; d++)
      for (int t = 0; t < 2; t++)
        check(covered[t].exists(d), $sformatf("offset %0d from table %s not covered", d,
                                              t ? "B" : "A"));
    check(denied == SwapRounds, $sformatf("%0d of %0d writes denied with PERMISSION", denied,
                                          SwapRounds));
  endtask
