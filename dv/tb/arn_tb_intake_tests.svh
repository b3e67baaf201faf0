  // Intake rate, intake stall, fault latency, order-list scale and commit latency tests, included
  // in the test class

  localparam int unsigned ScaleCycles = 30000;
  localparam int unsigned ScaleLatencyMin = 1400;
  localparam int unsigned ScaleLatencyMean = 400;
  localparam int unsigned ScaleInFlight = 1000;
  localparam int unsigned ResourceMargin = 24;
  localparam int unsigned CommitRounds = 8;
  localparam int unsigned CommitBurstFlits = 48;
  localparam int unsigned CommitLatencyTarget = 8;
  localparam int unsigned FirstPairDecision = 5;
  localparam int unsigned FirstPairAxiValid = 9;
  localparam int unsigned FirstPairFaultValid = 12;
  localparam int unsigned SecondPairFaultValid = 13;
  localparam int unsigned FaultLatencyTarget = 14;
  localparam int unsigned RandomMixCycles = 20000;
  localparam real RandomMixRate = 0.98;
  localparam int unsigned HeldWriteFlits = 9;
  localparam int unsigned HeldWriteBytes = 256;
  localparam int unsigned StallHoldCycles = 400;
  localparam bit [SRC_W-1:0] IdleSource = 12'h030;

  task run_intake_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "intake_one_line": intake_one_line();
      "throughput_full_flits": throughput_full_flits();
      "key_space_scale": key_space_scale();
      "commit_latency": commit_latency();
      "intake_random_mix": intake_random_mix();
      "second_pair_fault_latency": second_pair_fault_latency(1'b0);
      "second_pair_fault_chain": second_pair_fault_latency(1'b1);
      "wdb_full_faults": wdb_full_faults();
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
    int unsigned split_flits = 0;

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
      check(first_new > 0, $sformatf("round %0d: no header of the burst used the old table",
                                     round));
      if (first_new > 0 && reads[first_new].header_cycle == reads[first_new-1].header_cycle)
        split_flits++;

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

    // Check that some commit split the headers of one flit across the two tables
    $display("commit latency: %0d of %0d commits split a header flit", split_flits, CommitRounds);
    check(split_flits != 0, "no commit split the headers of one flit across the two tables");
  endtask

  // Four 64-byte headers in every header flit, each a read or a write at random, a flit offered
  // in every cycle on every port with responses taken in every cycle
  task intake_random_mix();
    region_t regions[$];
    real accepted;
    real intake;
    real formula;
    longint unsigned flits;
    longint unsigned cycles;
    throughput_conditions(regions);
    foreach (env.sources[p]) begin
      one_line_traffic(env.sources[p]);
      env.sources[p].flit_kinds.delete();
      env.sources[p].read_weight = 50;
      env.sources[p].write_weight = 50;
      env.sources[p].atomic_weight = 0;
      env.sources[p].rate_hundredths = 0;
      env.sinks[p].ready_percent = 100;
    end
    $display("every port: 64-byte reads and writes drawn at random, four headers per header flit, a flit offered in every cycle for %0d cycles, responses taken in every cycle",
             RandomMixCycles);
    measure_throughput(regions, 1'b0, RandomMixCycles);

    // A header flit of three or four headers and D data flits takes the larger of 2 and 1 + D
    // cycles, which gives the specification's figure for the flits actually drawn
    foreach (env.sources[p]) begin
      flits = 0;
      cycles = 0;
      foreach (env.sources[p].header_flits_by_data[d]) begin
        flits += env.sources[p].header_flits_by_data[d] * (1 + d);
        cycles += env.sources[p].header_flits_by_data[d] * ((d < 1) ? 2 : 1 + d);
      end
      accepted = real'(env.sources[p].measured_flits) / RandomMixCycles;
      intake = real'(env.sources[p].measured_returns) / RandomMixCycles;
      formula = (cycles == 0) ? 0.0 : real'(flits) / real'(cycles);
      $display("port %0d: %.4f flits/cycle through the receive buffer (%.4f accepted on the link, its filling included), %.4f by the cycle count of the header flits drawn, %.2f by the specification",
               p, intake, accepted, formula, RandomMixRate);

      // Judge the credit returns, because the link rate also counts the filling of the
      // receive buffer. The figure is given to two decimals, so 0.975 meets it.
      check(intake >= RandomMixRate - 0.005, $sformatf(
            "port %0d took %.4f flits/cycle of the random read and write mix, below %.2f", p,
            intake, RandomMixRate));
      check(formula >= RandomMixRate - 0.005 && formula < RandomMixRate + 0.005, $sformatf(
            "port %0d: the header flits drawn give %.4f flits/cycle, not the mix of the specification",
            p, formula));
    end
  endtask

  // Fault on an idle key built as a denied write or a malformed header, answered with FAULT
  function arn_tb_request idle_fault(arn_tb_flit_source source, int unsigned kind,
                                     bit [STREAM_W-1:0] stream, longint unsigned offset);
    arn_tb_request req;
    case (kind % 4)
      0: begin
        req = source.build(OP_WRITE, 64'h300000 + offset, 64, IdleSource, stream);
        req.expected_reason = RSN_NO_MATCH;
      end
      1: begin
        req = source.build(OP_WRITE, 64'h1C0000 + offset, 64, IdleSource, stream);
        req.expected_reason = RSN_PERMISSION;
      end
      2: begin
        req = source.build(OP_READ, 64'h100000 + offset, 64, IdleSource, stream);
        req.hdr.opcode = opcode_e'(7 + kind % 9);
        req.expected_reason = RSN_OPCODE;
      end
      default: begin
        req = source.build(OP_WRITE, 64'h100000 + offset, 64, IdleSource, stream);
        source.set_dcount(req, 2);
        req.expected_reason = RSN_DCOUNT;
      end
    endcase
    return req;
  endfunction

  // Faults on idle keys as the third or fourth header of a flit, behind two permitted or two
  // denied headers on keys of their own or on one key, one header flit at a time
  task second_pair_fault_latency(bit shared_key);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request group[$];
    arn_tb_request faults[$];
    arn_tb_request first;
    arn_tb_request second;
    arn_tb_request req;
    int unsigned positions[$];
    int unsigned round = 0;
    int unsigned figure;
    int unsigned worst[2] = '{0, 0};
    int unsigned measured[2] = '{0, 0};
    longint unsigned offset;
    string shapes[4] = '{"fault, none", "read, fault", "fault, fault", "none, fault"};
    string firsts[2] = '{"permitted", "denied"};
    bit [STREAM_W-1:0] second_stream = shared_key ? 1 : 2;
    string pair_keys = "two keys";
    regions.push_back(env.make_region(64'h100, 64'h17F, 1, 1, 1));
    regions.push_back(env.make_region(64'h1C0, 64'h1FF, 1, 0, 0));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 4;
    env.memories[0].latency_mean = 0;
    if (shared_key) pair_keys = "one key";
    env.wait_cycles(20);

    for (int denied = 0; denied < 2; denied++) begin
      for (int shape = 0; shape < 4; shape++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          offset = round * 64'h400;

          // Build the first pair on (0x010, 1) and (0x010, 2), or both on (0x010, 1)
          if (denied == 0) begin
            first = source.build(OP_READ, 64'h100000 + offset, 64, 12'h010, 1);
            if (repeat_index % 2 == 0)
              second = source.build(OP_READ, 64'h100080 + offset, 128, 12'h010, second_stream);
            else second = source.build(OP_WRITE, 64'h100100 + offset, 64, 12'h010, second_stream);
            first.expected_reason = RSN_NONE;
            second.expected_reason = RSN_NONE;
          end else begin
            first = idle_fault(source, (repeat_index % 2 == 0) ? 0 : 2, 1, offset);
            second = idle_fault(source, (repeat_index % 2 == 0) ? 1 : 0, second_stream,
                                offset + 64'h80);
            first.hdr.source = 12'h010;
            second.hdr.source = 12'h010;
          end

          // Place the second pair, each fault on a key of its own
          group.delete();
          positions.delete();
          faults.delete();
          group.push_back(first);
          positions.push_back(0);
          group.push_back(second);
          positions.push_back(1);
          for (int slot = 2; slot < SLOTS_PER_FLIT; slot++) begin
            if ((shape == 0 && slot == 3) || (shape == 3 && slot == 2)) continue;
            if (shape == 1 && slot == 2) begin
              req = source.build(OP_READ, 64'h100200 + offset, 64, 12'h011, 2);
              req.expected_reason = RSN_NONE;
            end else begin
              req = idle_fault(source, round + slot, STREAM_W'(round * 2 + slot),
                               offset + 64'h100 + slot * 64'h80);
              faults.push_back(req);
            end
            group.push_back(req);
            positions.push_back(slot);
          end
          send_at(source, group, positions);
          env.drain(2000);

          // Judge each fault of the second pair, and each denied header of the first pair that
          // has nothing ahead of it on its key
          foreach (faults[i]) begin
            figure = faults[i].response_valid_cycle - faults[i].header_cycle;
            check(faults[i].ordinal >= 2, $sformatf("fault in slot %0d is header %0d of its flit",
                                                    faults[i].slot, faults[i].ordinal));
            check(faults[i].responded && figure <= SecondPairFaultValid, $sformatf(
                  "%s first pair, second pair %s: fault in slot %0d (header %0d) valid %0d cycles after its flit (specification %0d)",
                  firsts[denied], shapes[shape], faults[i].slot, faults[i].ordinal, figure,
                  SecondPairFaultValid));
            if (figure > worst[denied]) worst[denied] = figure;
            measured[denied]++;
          end
          if (denied == 1)
            foreach (group[i])
              if (group[i].ordinal == 0 || (group[i].ordinal == 1 && !shared_key))
                check(group[i].responded && group[i].response_valid_cycle - group[i].header_cycle
                      <= FirstPairFaultValid, $sformatf(
                      "denied first pair, second pair %s: fault in slot %0d valid %0d cycles after its flit (specification %0d)",
                      shapes[shape], group[i].slot,
                      group[i].response_valid_cycle - group[i].header_cycle,
                      FirstPairFaultValid));
          $display("[%0d] %s first pair, second pair %s: first pair valid at +%0d and +%0d, faults at +%0d%s",
                   env.now(), firsts[denied], shapes[shape],
                   first.response_valid_cycle - first.header_cycle,
                   second.response_valid_cycle - second.header_cycle,
                   faults[0].response_valid_cycle - faults[0].header_cycle,
                   (faults.size() > 1) ? $sformatf(" and +%0d",
                   faults[1].response_valid_cycle - faults[1].header_cycle) : "");
          round++;
        end
      end
    end
    foreach (worst[d])
      $display("second pair fault latency behind a %s first pair on %s: at most %0d cycles over %0d faults (specification %0d, target %0d)",
               firsts[d], pair_keys, worst[d], measured[d],
               SecondPairFaultValid, FaultLatencyTarget);
  endtask

  // Send one header flit and note its flits in link order
  function int unsigned send_noted(arn_tb_flit_source source, arn_tb_request group[$],
                                   ref bit flit_header[$], ref int unsigned flit_headers[$]);
    int unsigned index = flit_header.size();
    source.send(group);
    flit_header.push_back(1'b1);
    flit_headers.push_back(group.size());
    foreach (group[i]) begin
      for (int k = 0; k < group[i].data.size(); k++) begin
        flit_header.push_back(1'b0);
        flit_headers.push_back(0);
      end
    end
    return index;
  endfunction

  // Request of the given kind on the next idle key: 0 permitted read, 1 denied read, 2 denied
  // write, 3 malformed opcode, 4 malformed data count, 5 malformed length, 6 misaligned atomic,
  // 7 write denied by permission
  function arn_tb_request stall_request(arn_tb_flit_source source, int unsigned kind,
                                        ref int unsigned next_key);
    arn_tb_request req;
    bit [SRC_W-1:0] key_source = IdleSource + SRC_W'(next_key / 64);
    bit [STREAM_W-1:0] key_stream = STREAM_W'(next_key % 64);
    longint unsigned offset = next_key * 64'h100;
    next_key++;
    case (kind)
      0: begin
        req = source.build(OP_READ, 64'h140000 + offset, 64, key_source, key_stream);
        req.expected_reason = RSN_NONE;
      end
      1: begin
        req = source.build(OP_READ, 64'h200000 + offset, 64, key_source, key_stream);
        req.expected_reason = RSN_NO_MATCH;
      end
      2: begin
        req = source.build(OP_WRITE, 64'h300000 + offset, 64, key_source, key_stream);
        req.expected_reason = RSN_NO_MATCH;
      end
      3: begin
        req = source.build(OP_READ, 64'h200000 + offset, 64, key_source, key_stream);
        req.hdr.opcode = opcode_e'(7 + next_key % 9);
        req.expected_reason = RSN_OPCODE;
      end
      4: begin
        req = source.build(OP_READ, 64'h200000 + offset, 64, key_source, key_stream);
        source.set_dcount(req, 3);
        req.expected_reason = RSN_DCOUNT;
      end
      5: begin
        req = source.build(OP_WRITE, 64'h300000 + offset, 64, key_source, key_stream);
        req.hdr.length = 0;
        req.expected_reason = RSN_LENGTH;
      end
      6: begin
        req = source.build(OP_ATOMIC_SWAP, 64'h160000 + offset + 4, 8, key_source, key_stream);
        req.expected_reason = RSN_ALIGN;
      end
      default: begin
        req = source.build(OP_WRITE, 64'h1C0000 + offset, 64, key_source, key_stream);
        req.expected_reason = RSN_PERMISSION;
      end
    endcase
    return req;
  endfunction

  // WREADY held low until the write data buffer is full and the link is held off, with denied
  // and malformed headers queued behind the waiting data flits, then released
  task wdb_full_faults();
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
    int unsigned sections[7][$];
    int unsigned blocked = 0;
    int unsigned data_flits = 0;
    int unsigned entered = 0;
    int unsigned next_key = 0;
    int unsigned index;
    int unsigned taken;
    int unsigned waited;
    int unsigned answered;
    int unsigned slots;
    bit has_write;
    longint unsigned anchor;
    longint unsigned at_head;
    longint unsigned bound;
    longint unsigned busy;
    longint unsigned figure;
    longint unsigned least_total = '1;
    longint unsigned most_total = 0;
    longint unsigned least_after = '1;
    longint unsigned most_after = 0;
    longint unsigned least_margin = '1;
    int unsigned judged = 0;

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
    sink.record_flits = 1'b1;
    sink.flit_cycles.delete();

    // Permitted two-line writes on one key, more data flits than the write data buffer holds
    for (int f = 0; f < HeldWriteFlits; f++) begin
      group.delete();
      for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
        req = source.build(OP_WRITE, 64'h100000 + (f * SLOTS_PER_FLIT + s) * HeldWriteBytes,
                           HeldWriteBytes, 12'h010, 1);
        req.expected_reason = RSN_NONE;
        group.push_back(req);
        writes.push_back(req);
      end
      index = send_noted(source, group, flit_header, flit_headers);
      for (int k = 1; k < flit_header.size() - index; k++) begin
        data_flits++;
        if (data_flits == WDB_DEPTH + 1) blocked = index + k;
      end
    end
    check(blocked != 0, $sformatf("%0d write data flits do not overfill the %0d-entry buffer",
                                  data_flits, WDB_DEPTH));

    // Denied and malformed headers behind the waiting data flits, one denied read on the
    // writes' own key
    sections[0] = '{4};
    sections[1] = '{1};
    sections[2] = '{2, 3};
    sections[3] = '{1};
    sections[4] = '{2, 1, 5, 7};
    sections[5] = '{0, 2, 6};
    sections[6] = '{1, 2};
    foreach (sections[g]) begin
      group.delete();
      for (int i = 0; i < sections[g].size(); i++) begin
        if (g == 3) begin
          req = source.build(OP_READ, 64'h200000 + 64'h80000, 64, 12'h010, 1);
          req.expected_reason = RSN_NO_MATCH;
        end else begin
          req = stall_request(source, sections[g][i], next_key);
        end
        group.push_back(req);
        later.push_back(req);
        idle_key.push_back(g != 3);
      end
      index = send_noted(source, group, flit_header, flit_headers);
      foreach (group[i]) later_flit.push_back(index);
    end

    // Mixed header flits on idle keys until the flits behind the waiting one overfill the
    // receive buffer, at most one data flit in each
    while (flit_header.size() <= blocked + RX_DEPTH + 16) begin
      group.delete();
      slots = random_range(1, SLOTS_PER_FLIT);
      has_write = 1'b0;
      for (int s = 0; s < slots; s++) begin
        int unsigned kind = $urandom % 4;
        if (kind == 2 && has_write) kind = 1;
        if (kind == 2) has_write = 1'b1;
        req = stall_request(source, kind, next_key);
        group.push_back(req);
        later.push_back(req);
        idle_key.push_back(1'b1);
      end
      index = send_noted(source, group, flit_header, flit_headers);
      foreach (group[i]) later_flit.push_back(index);
    end
    $display("[%0d] %0d writes with %0d data flits, then %0d requests in %0d flits behind data flit %0d, WREADY low",
             env.now(), writes.size(), data_flits, later.size(), flit_header.size() - blocked - 1,
             WDB_DEPTH + 1);

    // Wait until the port holds the link off with flits still to send, then hold on
    waited = 0;
    while ((source.credits != 0 || source.idle()) && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(source.credits == 0 && !source.idle(), $sformatf(
          "link not held off %0d cycles after the writes (%0d credits, %0d flits taken)", waited,
          source.credits, source.flits_sent));
    taken = source.flits_sent;
    env.wait_cycles(StallHoldCycles);
    answered = 0;
    foreach (later[i]) if (later[i].responded) answered++;
    foreach (writes[i]) if (writes[i].responded) answered++;
    $display("[%0d] link held off: %0d flits taken, %0d W beats, %0d requests answered while WREADY was low",
             env.now(), source.flits_sent, memory.w_count, answered);
    check(source.flits_sent == taken, $sformatf(
          "port took %0d flits with its write data buffer full and WREADY low",
          source.flits_sent - taken));
    check(memory.w_count == 0, $sformatf("%0d W beats with WREADY low", memory.w_count));
    check(answered == 0, $sformatf("%0d requests answered with WREADY low", answered));

    // Release W and let everything drain
    memory.w_ready_percent = 100;
    waited = 0;
    while (memory.w_cycles.size() == 0 && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    if (memory.w_cycles.size() == 0) begin
      report_error("no W beat within 1000 cycles of WREADY going high");
      return;
    end
    anchor = memory.w_cycles[0];
    env.drain(20000);
    $display("[%0d] first W beat at %0d, %0d W beats, last flit taken at %0d", env.now(),
             anchor, memory.w_count, source.flit_cycles[$]);
    check(memory.w_count == writes.size() * HeldWriteBytes / LINE_BYTES, $sformatf(
          "%0d W beats for %0d two-line writes", memory.w_count, writes.size()));
    check(source.idle() && source.flit_cycles.size() == flit_header.size() &&
          source.flit_cycles[$] > anchor, $sformatf(
          "%0d of %0d flits taken after WREADY went high", source.flit_cycles.size(),
          flit_header.size()));
    if (source.flit_cycles.size() != flit_header.size()) return;

    // Latest cycle in which each flit from the waiting one on leaves the head of the receive
    // buffer. A data flit enters the write data buffer in the cycle after the W beat that frees
    // its entry, the next flit is at the head one cycle later or one cycle after its handshake,
    // and a header flit right behind one of three or four headers waits one cycle more.
    for (int i = 0; i < flit_header.size(); i++) begin
      if (i < blocked) begin
        leave.push_back(0);
        continue;
      end
      if (i == blocked) at_head = anchor;
      else begin
        at_head = leave[i-1] + 1;
        if (source.flit_cycles[i] + 1 > at_head) at_head = source.flit_cycles[i] + 1;
      end
      if (flit_header[i]) begin
        if (flit_header[i-1] && flit_headers[i-1] >= 3 && leave[i-1] + 2 > at_head)
          at_head = leave[i-1] + 2;
      end else if (entered < memory.w_cycles.size()) begin
        if (memory.w_cycles[entered] + 1 > at_head) at_head = memory.w_cycles[entered] + 1;
        entered++;
      end else begin
        report_error($sformatf("data flit %0d has no W beat to free its entry", i));
      end
      leave.push_back(at_head);
    end

    // Every later response after W moved, each idle-key fault within the stage budget from the
    // cycle its header flit left the head, not counting cycles in which another flit left
    foreach (later[i]) begin
      req = later[i];
      check(req.responded && req.response_valid_cycle > anchor, $sformatf(
            "%s answered at %0d, before the first W beat at %0d", req.describe(),
            req.response_valid_cycle, anchor));
      if (!idle_key[i] || !req.responded || req.response.status == ST_OK) continue;
      busy = 0;
      foreach (sink.flit_cycles[c])
        if (sink.flit_cycles[c] >= leave[later_flit[i]] &&
            sink.flit_cycles[c] < req.response_valid_cycle)
          busy++;
      bound = leave[later_flit[i]] + busy +
          ((req.ordinal < 2) ? FirstPairFaultValid : SecondPairFaultValid) - 1;
      check(req.response_valid_cycle <= bound, $sformatf(
            "%s valid at %0d, its flit %0d left the head by %0d, bound %0d with %0d flits leaving",
            req.describe(), req.response_valid_cycle, later_flit[i], leave[later_flit[i]], bound,
            busy));
      figure = req.response_valid_cycle - req.header_cycle;
      if (figure < least_total) least_total = figure;
      if (figure > most_total) most_total = figure;
      figure = req.response_valid_cycle - anchor;
      if (figure < least_after) least_after = figure;
      if (figure > most_after) most_after = figure;
      if (bound >= req.response_valid_cycle && bound - req.response_valid_cycle < least_margin)
        least_margin = bound - req.response_valid_cycle;
      judged++;
    end
    $display("%0d faults and poisons on idle keys waited %0d to %0d cycles from their header flit and were valid %0d to %0d cycles after the first W beat, at least %0d cycles inside the bound",
             judged, least_total, most_total, least_after, most_after, least_margin);
    check(judged != 0, "no fault on an idle key was judged");
  endtask
