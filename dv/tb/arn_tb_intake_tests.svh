  // Intake rate, order-list scale and commit latency tests, included in the test class

  localparam int unsigned ScaleCycles = 30000;
  localparam int unsigned ScaleLatencyMin = 1400;
  localparam int unsigned ScaleLatencyMean = 400;
  localparam int unsigned ScaleInFlight = 1000;
  localparam int unsigned ResourceMargin = 24;
  localparam int unsigned CommitRounds = 8;
  localparam int unsigned CommitBurstFlits = 48;
  localparam int unsigned CommitLatencyTarget = 8;
  localparam int unsigned FirstPairDecision = 4;
  localparam int unsigned FirstPairAxiValid = 8;

  task run_intake_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "intake_one_line": intake_one_line();
      "throughput_full_flits": throughput_full_flits();
      "key_space_scale": key_space_scale();
      "commit_latency": commit_latency();
      default: found = 1'b0;
    endcase
  endtask

  // Two 64-byte reads and two 64-byte writes in every header flit, each in one line
  function void one_line_traffic(arn_tb_flit_source source);
    source.fixed_slots = SLOTS_PER_FLIT;
    source.flit_kinds = '{arn_tb_flit_source::KindRead, arn_tb_flit_source::KindRead,
                         arn_tb_flit_source::KindWrite, arn_tb_flit_source::KindWrite};
    source.long_percent = 100;
    source.long_min = 64;
    source.long_max = 64;
    source.rw_alignment = 64;
  endfunction

  // Ports 0 and 1 at the link rate, ports 2 and 3 offered a flit in every cycle
  task intake_one_line();
    region_t regions[$];
    throughput_conditions(regions);
    foreach (env.sources[p]) begin
      one_line_traffic(env.sources[p]);
      env.sinks[p].ready_percent = 100;
      if (p >= 2) env.sources[p].rate_hundredths = 0;
    end
    $display("ports 0 and 1: 64-byte reads and writes, four headers per header flit, %0d hundredths of a flit per cycle offered, responses taken in every cycle",
             OfferedHundredths);
    $display("ports 2 and 3: the same traffic with a flit offered in every cycle");
    measure_throughput(regions);
  endtask

  // Throughput mix and conditions with no NOP slot in any header flit
  task throughput_full_flits();
    region_t regions[$];
    throughput_conditions(regions);
    foreach (env.sources[p]) env.sources[p].fixed_slots = SLOTS_PER_FLIT;
    $display("every port: throughput mix and conditions, four headers in every header flit");
    measure_throughput(regions);
  endtask

  // Whole key space with a long fabric latency, so a thousand requests are in flight per port
  task key_space_scale();
    int unsigned busy_cycles[NUM_PORTS];
    int unsigned peak_ids[NUM_PORTS];
    int unsigned held_tags[NUM_PORTS];
    int unsigned held_lines[NUM_PORTS];
    int unsigned held_order[NUM_PORTS];
    int unsigned held_free[NUM_PORTS];
    int unsigned peak_lines[NUM_PORTS];
    bit running = 1'b1;

    order_table();
    order_traffic();
    foreach (env.sources[p]) begin
      env.sources[p].sources.delete();
      for (int s = 0; s < (1 << SRC_W); s++) env.sources[p].sources.push_back(SRC_W'(s));
      env.sources[p].num_streams = 1 << STREAM_W;
      env.sources[p].fixed_slots = SLOTS_PER_FLIT;
      env.memories[p].latency_min = ScaleLatencyMin;
      env.memories[p].latency_mean = ScaleLatencyMean;
      busy_cycles[p] = 0;
      peak_ids[p] = 0;
      held_tags[p] = 0;
      held_lines[p] = 0;
      held_order[p] = 0;
      held_free[p] = 0;
      peak_lines[p] = 0;
    end
    env.sb.clear_order_occupancy();
    $display("every port: throughput mix over all source and stream pairs, four headers per header flit, fabric latency %0d to %0d cycles",
             ScaleLatencyMin, ScaleLatencyMin + 2 * ScaleLatencyMean);

    // Count cycles at scale, and sort the cycles without a credit by the resource that the
    // model sees close to its end. Tags and lines held by decided requests that have not yet
    // reached AXI are not seen, hence the margin.
    fork
      while (running) begin
        env.wait_cycles(1);
        foreach (env.sources[p]) begin
          if (env.sb.outstanding[p] >= ScaleInFlight) busy_cycles[p]++;
          if (env.sb.tag_map[p].size() > peak_ids[p]) peak_ids[p] = env.sb.tag_map[p].size();
          if (env.sb.lines_held[p] > peak_lines[p]) peak_lines[p] = env.sb.lines_held[p];
          if (env.sources[p].credits != 0) continue;
          if (env.sb.tag_map[p].size() + ResourceMargin >= NUM_TAGS) held_tags[p]++;
          else if (env.sb.lines_held[p] + ResourceMargin >= NUM_READ_LINES) held_lines[p]++;
          else if (env.sb.overflow_used[p] == NUM_ORDER_OVERFLOW) held_order[p]++;
          else held_free[p]++;
        end
      end
    join_none
    measure_throughput(order_regions, 1'b0, ScaleCycles);
    running = 1'b0;

    // Report the figures of each port against the specification's allocation rule
    foreach (env.sources[p]) begin
      $display("port %0d: %0d requests in flight at most, %0d or more in %.1f%% of %0d cycles, %0d AXI IDs and %0d read lines outstanding at most",
               p, peak_outstanding[p], ScaleInFlight, 100.0 * busy_cycles[p] / ScaleCycles,
               ScaleCycles, peak_ids[p], peak_lines[p]);
      $display("port %0d: %0d live keys in one order-list set at most, %0d overflow entries in use at most, %0d new keys found the table full",
               p, env.sb.set_live_peak[p], env.sb.overflow_peak[p], env.sb.full_table_keys[p]);
      $display("port %0d: no credit in %0d cycles (%0d while offering), with tags in use %0d, read lines in use %0d, overflow table full %0d, none of these %0d, rx_ready low in %0d cycles",
               p, held_tags[p] + held_lines[p] + held_order[p] + held_free[p],
               env.sources[p].held_off_cycles, held_tags[p], held_lines[p], held_order[p],
               held_free[p], env.sources[p].not_ready_cycles);
      check(busy_cycles[p] * 2 >= ScaleCycles, $sformatf(
            "port %0d had %0d or more requests in flight in only %0d of %0d cycles", p,
            ScaleInFlight, busy_cycles[p], ScaleCycles));
      check(env.sb.overflow_peak[p] != 0, $sformatf(
            "port %0d never had more live keys in a set than its ways", p));
    end
  endtask

  // Table of the commit latency test, reads open on pages 0x100-0x13F or on 0x140-0x17F
  function void read_split_table(bit upper, ref region_t regions[$]);
    regions.delete();
    regions.push_back(env.make_region(64'h100, 64'h13F, !upper, 1, 1));
    regions.push_back(env.make_region(64'h140, 64'h17F, upper, 1, 1));
  endfunction

  // Header flits of two reads in every cycle, or of four reads in every second cycle, half of
  // them in each half of the table, and a COMMIT in the middle that swaps the half whose reads
  // are permitted
  task commit_latency();
    arn_tb_flit_source source = env.sources[0];
    region_t regions[$];
    arn_tb_request reads[$];
    arn_tb_request req;
    bit upper_open = 1'b0;
    bit new_seen;
    bit used_upper;
    longint unsigned access;
    longint unsigned offset;
    int unsigned slots;
    int unsigned pair_delay;
    arn_tb_request group[$];
    int first_new;
    int first_axi;
    int decision_lag;
    int axi_lag;
    int worst_lag = 0;

    read_split_table(upper_open, regions);
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 3;
    env.memories[0].ar_ready_percent = 100;

    for (int round = 0; round < CommitRounds; round++) begin
      read_split_table(!upper_open, regions);
      env.program_regions(regions);

      // Queue the burst, a flit per cycle with two headers or every second cycle with four
      reads.delete();
      slots = (round % 2 == 0) ? 2 : SLOTS_PER_FLIT;
      for (int f = 0; f < CommitBurstFlits; f++) begin
        group.delete();
        for (int s = 0; s < slots; s++) begin
          offset = ((round * CommitBurstFlits + f) * SLOTS_PER_FLIT + s) * LINE_BYTES;
          group.push_back(source.build(OP_READ, ((s % 2) ? 64'h140000 : 64'h100000) + offset, 64,
                                       12'h010, $urandom % 16));
          group[$].timing_slack = 0;
          reads.push_back(group[$]);
        end
        source.send(group, (f != 0 && slots > 2) ? 1 : 0);
      end

      // Commit near the middle, at a different phase in each round
      while (reads[0].header_cycle == 0) env.wait_cycles(1);
      wait_until(reads[0].header_cycle + CommitBurstFlits * slots / 4 - 4 + (round / 2) % 4);
      env.commit();
      access = env.apb.last_access_cycle;
      upper_open = !upper_open;
      env.drain();

      // Table of each header from its response, in header order
      first_new = -1;
      first_axi = -1;
      new_seen = 1'b0;
      foreach (reads[i]) begin
        req = reads[i];
        used_upper = (req.response.status == ST_OK) == (req.hdr.addr >= 64'h140000);
        if (used_upper == upper_open && !new_seen) begin
          new_seen = 1'b1;
          first_new = i;
        end
        check(new_seen == (used_upper == upper_open), $sformatf(
              "round %0d: %s used the %s table after a header that used the new one", round,
              req.describe(), new_seen ? "old" : "new"));
        if (req.response.status == ST_OK) begin
          pair_delay = (req.ordinal < 2) ? 0 : 1;
          check(req.axi_valid_cycle == req.header_cycle + FirstPairAxiValid + pair_delay,
                $sformatf("round %0d: ARVALID of %s at +%0d, not at zero-load +%0d", round,
                          req.describe(), req.axi_valid_cycle - req.header_cycle,
                          FirstPairAxiValid + pair_delay));
          if (new_seen && first_axi < 0) first_axi = i;
        end
      end
      if (first_new < 0 || first_axi < 0) begin
        report_error($sformatf("round %0d: no header of the burst used the new table", round));
        continue;
      end

      // Decision cycle from the stage budget, ARVALID as seen
      pair_delay = (reads[first_new].ordinal < 2) ? 0 : 1;
      decision_lag = int'(reads[first_new].header_cycle + FirstPairDecision + pair_delay) -
          int'(access);
      axi_lag = int'(reads[first_axi].axi_valid_cycle) - int'(access);
      if (decision_lag > worst_lag) worst_lag = decision_lag;
      $display("[%0d] round %0d, %0d headers per flit: COMMIT access in cycle %0d, first header under the new table in slot %0d accepted at %0d and decided at %0d (+%0d), first ARVALID under it at +%0d, last header under the old table accepted at %0d",
               env.now(), round, slots, access, reads[first_new].slot,
               reads[first_new].header_cycle, access + decision_lag, decision_lag, axi_lag,
               (first_new > 0) ? reads[first_new-1].header_cycle : 0);
      check(decision_lag <= CommitLatencyTarget, $sformatf(
            "round %0d: first header under the new table decided %0d cycles after the COMMIT access",
            round, decision_lag));
    end
    $display("commit latency: first decision under the new table at most %0d cycles after the COMMIT access (target %0d)",
             worst_lag, CommitLatencyTarget);
  endtask
