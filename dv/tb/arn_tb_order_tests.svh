  // Response ordering tests, included in the test class

  typedef struct {
    opcode_e opcode;
    longint unsigned addr;
    int unsigned length;
    bit [STREAM_W-1:0] stream;
    bit denied;
    bit ends_flit;
  } recipe_t;

  localparam bit [SRC_W-1:0] OtherSource = 12'h020;
  localparam int unsigned OtherRequests = 1200;
  localparam int unsigned ConflictKeys = 12;
  localparam int unsigned HoldLatency = 9000;
  localparam real LatencyMargin = 1.10;
  localparam real LatencySlack = 2.0;
  localparam real RateMargin = 0.03;

  region_t order_regions[$];
  int unsigned peak_outstanding[NUM_PORTS];
  int unsigned peak_set_keys[NUM_PORTS];
  bit sampling;

  task run_order_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "throughput_one_stream": one_stream_throughput(1'b0);
      "throughput_one_stream_writes": one_stream_throughput(1'b1);
      "throughput_key_space": key_space_throughput();
      "set_conflict_isolation": set_conflict_isolation();
      "full_set_fault_latency": full_set_fault_latency();
      "order_set_pressure": order_set_pressure();
      "order_tail_race": order_tail_race();
      "order_full_churn": order_full_churn();
      "unordered_bypass": unordered_bypass();
      "repeated_rtags": repeated_rtags();
      "repeated_rtags_twins": repeated_rtags(1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // Partition 1 hits no region and partition 2 fails the port identity, so two partitions in
  // ten make up the violating fifth of the traffic whatever the source and stream
  task order_table();
    ident_t ident;
    order_regions.delete();
    order_regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0));
    env.program_regions(order_regions);
    ident = '0;
    ident.source_low = 12'h000;
    ident.source_high = 12'hFFF;
    ident.partition_mask = '1;
    ident.partition_mask[2] = 1'b0;
    foreach (env.sources[p]) env.apb.write_ident(p, ident);
    env.commit();
  endtask

  // Same mix, latency and pacing as the throughput test
  function void order_traffic();
    env.set_backpressure(80);
    foreach (env.sources[p]) begin
      env.sources[p].partitions = '{8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd0, 8'd1, 8'd2};
      env.sources[p].read_weight = 33;
      env.sources[p].write_weight = 33;
      env.sources[p].atomic_weight = 34;
      env.sources[p].malformed_weight = 0;
      env.sources[p].long_percent = 100;
      env.sources[p].gap_percent = 0;
      env.sources[p].idle_percent = 0;
      env.sources[p].max_outstanding = 4000;
      env.sources[p].rate_hundredths = OfferedHundredths;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 398;
      env.sinks[p].ready_percent = OfferedHundredths;
    end
  endfunction

  // Keys with ordered requests outstanding, counted per order-list set
  function void sample_set_keys();
    int unsigned per_set[int unsigned];
    int unsigned set_index;
    bit [17:0] key;
    for (int p = 0; p < NUM_PORTS; p++) begin
      per_set.delete();
      if (env.sb.order_queue[p].first(key)) begin
        do begin
          set_index = order_set(key[17:STREAM_W], key[STREAM_W-1:0], NUM_ORDER_SETS);
          per_set[set_index] = per_set.exists(set_index) ? per_set[set_index] + 1 : 1;
          if (per_set[set_index] > peak_set_keys[p]) peak_set_keys[p] = per_set[set_index];
        end while (env.sb.order_queue[p].next(key));
      end
    end
  endfunction

  // Offer traffic for the full run, committing the given table at the fixed interval, and
  // judge every port. A port offered a flit in every cycle is judged on the flits it accepted
  // per cycle, any other on its share of the offered load. Runs outside the throughput
  // conditions only report their figures.
  task measure_throughput(region_t regions[$], bit judged = 1'b1,
                          int unsigned cycles = ThroughputCycles);
    longint unsigned start;
    real offered;
    real accepted;
    real sustained;

    // Track the deepest backlog of each port and the most active keys in one set
    foreach (peak_outstanding[p]) begin
      peak_outstanding[p] = 0;
      peak_set_keys[p] = 0;
    end
    sampling = 1'b1;
    fork
      while (sampling) begin
        env.wait_cycles(1);
        foreach (peak_outstanding[p])
          if (env.sb.outstanding[p] > peak_outstanding[p])
            peak_outstanding[p] = env.sb.outstanding[p];
        if (env.now() % 64 == 0) sample_set_keys();
      end
    join_none

    start = env.now();
    foreach (env.sources[p]) env.sources[p].start_measure();
    env.traffic(32'hFFFF_FFFF, all_ports);
    for (int block = 1; block <= cycles / CommitInterval; block++) begin
      wait_until(start + block * CommitInterval);
      if (block % 2 == 0) env.report_progress(name);
      if (block * CommitInterval < cycles) begin
        env.program_regions(regions);
        env.commit();
      end
    end
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b0;
      env.sources[p].stop_traffic = 1'b1;
    end
    sampling = 1'b0;

    // Report and check each port
    foreach (env.sources[p]) begin
      offered = real'(env.sources[p].wanted_cycles) / cycles;
      accepted = real'(env.sources[p].measured_flits) / cycles;
      sustained = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / real'(env.sources[p].wanted_cycles);
      $display("port %0d: offered %.3f flits/cycle, accepted %.3f flits/cycle, %.2f%% of offered load sustained, at most %0d requests outstanding and %0d active keys in one set",
               p, offered, accepted, 100.0 * sustained, peak_outstanding[p], peak_set_keys[p]);
      if (env.sources[p].measured_header_flits != 0)
        $display("port %0d: %.3f headers and %.3f data flits per header flit",
                 p, real'(env.sources[p].measured_headers) / env.sources[p].measured_header_flits,
                 real'(env.sources[p].measured_flits - env.sources[p].measured_header_flits) /
                     env.sources[p].measured_header_flits);
      if (env.sources[p].fixed_slots != 0)
        check(env.sources[p].measured_headers ==
                  env.sources[p].fixed_slots * env.sources[p].measured_header_flits, $sformatf(
              "port %0d: %0d headers in %0d header flits, not %0d in each", p,
              env.sources[p].measured_headers, env.sources[p].measured_header_flits,
              env.sources[p].fixed_slots));
      if (!judged) continue;
      if (env.sources[p].rate_hundredths == 0) begin
        check(accepted >= 0.97, $sformatf(
              "port %0d accepted %.3f flits/cycle with a flit offered in every cycle, below 0.97",
              p, accepted));
      end else begin
        check(sustained >= 0.97, $sformatf(
              "port %0d sustained %.2f%% of offered load, below 97%%", p, 100.0 * sustained));
        check(offered >= 0.8, $sformatf("port %0d offered only %.3f flits/cycle", p, offered));
      end
    end
  endtask

  // Every request of a port on one source and one ordered stream
  task one_stream_throughput(bit writes_only);
    order_table();
    order_traffic();
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010};
      env.sources[p].num_streams = 1;
      env.sources[p].unordered_percent = 0;

      // Single-line writes put the most responses on the stream per flit
      if (writes_only) begin
        env.sources[p].read_weight = 0;
        env.sources[p].write_weight = 100;
        env.sources[p].atomic_weight = 0;
        env.sources[p].long_min = 64;
        env.sources[p].long_max = 64;
        env.sources[p].rw_alignment = 64;
      end
    end
    measure_throughput(order_regions);

    // Check that the one key of the writes needed more than one response every two cycles
    foreach (env.sources[p]) begin
      $display("port %0d: %.3f requests per cycle on its one key", p,
               real'(env.sources[p].measured_headers) / ThroughputCycles);
      if (writes_only)
        check(real'(env.sources[p].measured_headers) / ThroughputCycles > 0.5, $sformatf(
              "port %0d: %.3f requests per cycle on its one key, not above 0.5", p,
              real'(env.sources[p].measured_headers) / ThroughputCycles));
    end
  endtask

  // Source and stream drawn from all 2**18 keys
  task key_space_throughput();
    order_table();
    order_traffic();
    foreach (env.sources[p]) begin
      env.sources[p].sources.delete();
      for (int s = 0; s < (1 << SRC_W); s++) env.sources[p].sources.push_back(SRC_W'(s));
      env.sources[p].num_streams = 1 << STREAM_W;
      env.sources[p].max_outstanding = 1024;
    end
    measure_throughput(order_regions);
  endtask

  // Fixed traffic of the other tenant, each request in its own 512-byte block and one in ten
  // outside every region
  function void other_recipes(output recipe_t recipes[$]);
    recipe_t recipe;
    recipes.delete();
    for (int i = 0; i < OtherRequests; i++) begin
      recipe.denied = chance(10);
      recipe.opcode = chance(50) ? OP_READ : OP_WRITE;
      recipe.length = random_range(64, 256);
      recipe.addr = (recipe.denied ? 64'h900000 : 64'h100000) + i * 64'h200 +
          $urandom % (512 - recipe.length + 1);
      recipe.stream = $urandom % 4;
      recipe.ends_flit = chance(35);
      recipes.push_back(recipe);
    end
  endfunction

  // Send the other tenant's traffic at the offered rate and measure it
  task run_other(recipe_t recipes[$], string label, output real mean_latency,
                 output real sustained);
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request group[$];
    arn_tb_request req;
    longint unsigned total = 0;
    longint unsigned worst = 0;
    longint unsigned latency;
    int unsigned waited = 0;

    source.measure = 1'b1;
    source.wanted_cycles = 0;
    source.measured_flits = 0;
    foreach (recipes[i]) begin
      req = source.build(recipes[i].opcode, recipes[i].addr, recipes[i].length, OtherSource,
                         recipes[i].stream);
      req.expected_reason = recipes[i].denied ? RSN_NO_MATCH : RSN_NONE;
      requests.push_back(req);
      group.push_back(req);
      if (group.size() == SLOTS_PER_FLIT || recipes[i].ends_flit || i == recipes.size() - 1) begin
        source.send(group);
        group.delete();
      end
    end
    while (!source.idle()) env.wait_cycles(1);
    source.measure = 1'b0;
    while (any_pending(requests) && waited < 50000) begin
      env.wait_cycles(1);
      waited++;
    end

    // Latency from the header flit to its response header flit
    foreach (requests[i]) begin
      if (!requests[i].responded) continue;
      latency = requests[i].response_valid_cycle - requests[i].header_cycle;
      total += latency;
      if (latency > worst) worst = latency;
    end
    check(!any_pending(requests), $sformatf("%s: other traffic not answered", label));
    mean_latency = real'(total) / requests.size();
    sustained = (source.wanted_cycles == 0) ? 0.0 :
        real'(source.measured_flits) / real'(source.wanted_cycles);
    $display("[%0d] %s: %0d requests, mean latency %.1f cycles, worst %0d, %.2f%% of offered flits accepted",
             env.now(), label, requests.size(), mean_latency, worst, 100.0 * sustained);
  endtask

  // Twelve keys of one set each hold a slow read, with a denied write and a fast read behind it
  task hold_conflict_keys(output arn_tb_request holds[$], output arn_tb_request followers[$]);
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request group[$];
    arn_tb_request denied;
    arn_tb_request fast;
    int unsigned issued = env.memories[0].ar_count;
    int unsigned waited = 0;
    int unsigned target = order_set(set_source(0), set_stream(0), NUM_ORDER_SETS);

    holds.delete();
    followers.delete();
    for (int k = 0; k < ConflictKeys; k++) begin
      check(order_set(set_source(k), set_stream(k), NUM_ORDER_SETS) == target,
            $sformatf("conflict key %0d folds to another set", k));
      holds.push_back(source.build(OP_READ, 64'h380000 + k * 64'h1000, 64, set_source(k),
                                   set_stream(k)));
      holds[$].expected_reason = RSN_NONE;
      env.memories[0].extra_latency[holds[$].hdr.addr] = HoldLatency;
      group.push_back(holds[$]);
      if (group.size() == SLOTS_PER_FLIT) begin
        source.send(group);
        group.delete();
      end
    end
    for (int k = 0; k < ConflictKeys; k++) begin
      denied = source.build(OP_WRITE, 64'hA00000 + k * 64'h200, 64, set_source(k), set_stream(k));
      denied.expected_reason = RSN_NO_MATCH;
      fast = source.build(OP_READ, 64'h3C0000 + k * 64'h1000, 128, set_source(k), set_stream(k));
      fast.expected_reason = RSN_NONE;
      followers.push_back(denied);
      followers.push_back(fast);
      source.send('{denied, fast});
    end

    // Wait for the slow reads and the fast followers to reach AXI
    while (env.memories[0].ar_count < issued + 2 * ConflictKeys && waited < 400) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(20);
    $display("[%0d] %0d keys of set 0x%02h hold a slow read, %0d of %0d reads on AXI",
             env.now(), ConflictKeys, target, env.memories[0].ar_count - issued,
             2 * ConflictKeys);
  endtask

  // A crowded set on one port must not slow another tenant of that port
  task set_conflict_isolation();
    region_t regions[$];
    recipe_t recipes[$];
    arn_tb_request holds[$];
    arn_tb_request followers[$];
    real alone_latency;
    real alone_rate;
    real shared_latency;
    real shared_rate;
    int unsigned target = order_set(set_source(0), set_stream(0), NUM_ORDER_SETS);

    regions.push_back(env.make_region(64'h100, 64'h3FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 16;
    env.memories[0].latency_mean = 0;
    env.sources[0].rate_hundredths = OfferedHundredths;
    for (int s = 0; s < 4; s++)
      check(order_set(OtherSource, s, NUM_ORDER_SETS) != target, $sformatf(
            "other tenant stream %0d folds to the crowded set", s));
    other_recipes(recipes);

    // Measure the other tenant alone, then beside the crowded set
    run_other(recipes, "other traffic alone", alone_latency, alone_rate);
    env.drain();
    hold_conflict_keys(holds, followers);
    run_other(recipes, "other traffic beside the crowded set", shared_latency, shared_rate);
    check(!any_responded(holds), $sformatf(
          "slow read answered at %0d, before the other traffic finished, so the set was not held throughout",
          first_response(holds)));

    $display("margin: mean latency at most %.0f%% of the run alone plus %.0f cycles, accepted flits at most %.0f points below",
             100.0 * LatencyMargin, LatencySlack, 100.0 * RateMargin);
    check(shared_latency <= alone_latency * LatencyMargin + LatencySlack, $sformatf(
          "other traffic mean latency %.1f cycles beside the crowded set, %.1f alone",
          shared_latency, alone_latency));
    check(shared_rate >= alone_rate - RateMargin, $sformatf(
          "other traffic accepted %.2f%% of offered flits beside the crowded set, %.2f%% alone",
          100.0 * shared_rate, 100.0 * alone_rate));

    // Followers leave after the slow read of their key, in request order
    env.drain();
    foreach (holds[k]) begin
      check(holds[k].responded && followers[2*k].responded && followers[2*k+1].responded &&
            holds[k].response_cycle <= followers[2*k].response_cycle &&
            followers[2*k].response_cycle <= followers[2*k+1].response_cycle, $sformatf(
            "key %0d: slow read at %0d, denied write at %0d, fast read at %0d", k,
            holds[k].response_cycle, followers[2*k].response_cycle,
            followers[2*k+1].response_cycle));
    end
    $display("[%0d] slow reads answered from %0d, every key in request order", env.now(),
             first_response(holds));
  endtask

  // Three denied requests on idle keys of a full set, in one header flit
  task full_set_fault_latency();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request holds[$];
    arn_tb_request faults[$];
    arn_tb_request group[$];
    longint unsigned offset;
    longint unsigned latency;
    int unsigned held;
    int unsigned first_slot;
    int unsigned issued;
    int unsigned waited;
    int unsigned target = order_set(set_source(0), set_stream(0), NUM_ORDER_SETS);

    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 4;

    for (int round = 0; round < 4; round++) begin
      held = (round < 2) ? NUM_ORDER_WAYS : NUM_ORDER_WAYS + 2;
      first_slot = round % 2;
      offset = round * 64'h10000;

      // Fill the set with slow reads
      holds.delete();
      group.delete();
      issued = env.memories[0].ar_count;
      for (int k = 0; k < held; k++) begin
        holds.push_back(source.build(OP_READ, 64'h100000 + offset + k * 64'h1000, 64,
                                     set_source(k), set_stream(k)));
        holds[$].expected_reason = RSN_NONE;
        env.memories[0].extra_latency[holds[$].hdr.addr] = 2000;
        group.push_back(holds[$]);
        if (group.size() == SLOTS_PER_FLIT || k == held - 1) begin
          source.send(group);
          group.delete();
        end
      end
      waited = 0;
      while (env.memories[0].ar_count < issued + held && waited < 300) begin
        env.wait_cycles(1);
        waited++;
      end
      env.wait_cycles(20);
      $display("[%0d] round %0d: %0d keys of set 0x%02h hold a slow read, %0d on AXI", env.now(),
               round, held, target, env.memories[0].ar_count - issued);

      // Send the faults on three idle keys of the set
      faults.delete();
      for (int i = 0; i < 3; i++) begin
        check(order_set(set_source(held + i), set_stream(held + i), NUM_ORDER_SETS) == target,
              $sformatf("idle key %0d folds to another set", held + i));
        faults.push_back(source.build(OP_WRITE, 64'h300000 + offset + i * 64'h80, 64,
                                      set_source(held + i), set_stream(held + i)));
        faults[$].expected_reason = RSN_NO_MATCH;
      end
      source.send(faults, 0, 0, first_slot);
      while (faults[0].header_cycle == 0) env.wait_cycles(1);
      while (any_pending(faults) && !any_responded(holds) &&
             env.now() < faults[0].header_cycle + 2500)
        env.wait_cycles(1);

      // Judge each fault from the header flit to its response header flit
      foreach (faults[i]) begin
        latency = faults[i].responded ? faults[i].response_valid_cycle - faults[i].header_cycle :
            env.now() - faults[i].header_cycle;
        $display("[%0d] round %0d: fault in slot %0d %s %0d cycles after its flit", env.now(),
                 round, faults[i].slot, faults[i].responded ? "answered" : "still waiting",
                 latency);
        check(faults[i].responded && latency <= 14, $sformatf(
              "round %0d, %0d keys held: fault in slot %0d took %0d cycles (target 14)", round,
              held, faults[i].slot, latency));
        check(faults[i].responded && faults[i].response_cycle < first_response(holds), $sformatf(
              "round %0d: fault in slot %0d waited for a fabric response", round,
              faults[i].slot));
      end
      env.drain();
    end
  endtask

  // Key n of a set, with every source nibble and stream in use before a key repeats
  function bit [SRC_W+STREAM_W-1:0] set_key(int unsigned set_index, int unsigned n);
    bit [STREAM_W-1:0] stream = STREAM_W'(n);
    bit [3:0] high = 4'(n >> STREAM_W);
    bit [7:0] low = 8'(set_index) ^ {high, 4'b0} ^ {stream, 2'b0};
    return {high, low, stream};
  endfunction

  function int unsigned key_set(bit [SRC_W+STREAM_W-1:0] key);
    return order_set(key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0], NUM_ORDER_SETS);
  endfunction

  // Live ordered keys of one set, from the scoreboard
  function int unsigned live_in_set(int unsigned port, int unsigned set_index);
    int unsigned count = 0;
    bit [17:0] key;
    if (env.sb.order_queue[port].first(key)) begin
      do begin
        if (key_set(key) == set_index) count++;
      end while (env.sb.order_queue[port].next(key));
    end
    return count;
  endfunction

  // Set pressure: keys per port, first and second crowded set
  localparam int unsigned PressureCycles = 20000;
  localparam int unsigned PressureSetA = 8'h44;
  localparam int unsigned PressureSetB = 8'h9C;
  int unsigned pressure_keys[NUM_PORTS] = '{10, 20, 35, 28};
  int unsigned pressure_sets[NUM_PORTS] = '{1, 2, 2, 1};
  int unsigned peak_beyond_ways[NUM_PORTS];
  int unsigned peak_live_keys[NUM_PORTS];

  // Most keys of one set, most keys beyond the ways of their sets and most live keys
  function void sample_pressure();
    int unsigned per_set[int unsigned];
    int unsigned beyond;
    int unsigned live;
    bit [17:0] key;
    sample_set_keys();
    for (int p = 0; p < NUM_PORTS; p++) begin
      per_set.delete();
      live = 0;
      if (env.sb.order_queue[p].first(key)) begin
        do begin
          per_set[key_set(key)] = per_set.exists(key_set(key)) ? per_set[key_set(key)] + 1 : 1;
          live++;
        end while (env.sb.order_queue[p].next(key));
      end
      beyond = 0;
      foreach (per_set[s]) if (per_set[s] > NUM_ORDER_WAYS) beyond += per_set[s] - NUM_ORDER_WAYS;
      if (beyond > peak_beyond_ways[p]) peak_beyond_ways[p] = beyond;
      if (live > peak_live_keys[p]) peak_live_keys[p] = live;
    end
  endfunction

  // Random ordered traffic on the given keys of every port for a fixed time, then a drain
  task pressure_run(bit folded, string label, output real rate[NUM_PORTS],
                    output real latency[NUM_PORTS]);
    longint unsigned start;
    longint unsigned total[NUM_PORTS];
    int unsigned count[NUM_PORTS];
    int unsigned first_seen = env.sb.history.size();
    bit used_keys[NUM_PORTS][bit [17:0]];

    // Give each port its keys, folded onto one or two sets or one set each
    foreach (env.sources[p]) begin
      env.sources[p].keys.delete();
      for (int k = 0; k < pressure_keys[p]; k++) begin
        if (folded)
          env.sources[p].keys.push_back(set_key((k % pressure_sets[p] == 0) ? PressureSetA :
                                                PressureSetB, k + 64 * p));
        else env.sources[p].keys.push_back(set_key((37 * k + 5 * p + 3) % NUM_ORDER_SETS, k));
      end
      env.sources[p].stop_traffic = 1'b0;
      env.sources[p].measure = 1'b1;
      env.sources[p].wanted_cycles = 0;
      env.sources[p].measured_flits = 0;
      peak_set_keys[p] = 0;
      peak_beyond_ways[p] = 0;
      peak_live_keys[p] = 0;
    end

    // Offer traffic and sample the live keys
    start = env.now();
    env.traffic(32'hFFFF_FFFF, all_ports);
    while (env.now() < start + PressureCycles) begin
      env.wait_cycles(16);
      sample_pressure();
      if ((env.now() - start) % 5000 < 16) env.report_progress(label);
    end
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b0;
      env.sources[p].stop_traffic = 1'b1;
    end
    env.drain();

    // Mean latency from the header flit to the response header flit, per port
    foreach (total[p]) begin
      total[p] = 0;
      count[p] = 0;
    end
    for (int i = first_seen; i < env.sb.history.size(); i++) begin
      arn_tb_request req = env.sb.history[i];
      if (!req.responded || req.header_cycle >= start + PressureCycles) continue;
      total[req.port] += req.response_valid_cycle - req.header_cycle;
      count[req.port]++;
      used_keys[req.port][req.key()] = 1'b1;
    end
    foreach (env.sources[p]) begin
      rate[p] = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / real'(env.sources[p].wanted_cycles);
      latency[p] = (count[p] == 0) ? 0.0 : real'(total[p]) / count[p];
      $display("[%0d] %s, port %0d: %0d keys (%0d seen), %0d requests, %.2f%% of offered flits accepted (%.3f flits/cycle), mean latency %.1f cycles, at most %0d live keys, %0d in one set, %0d beyond the ways of their sets",
               env.now(), label, p, pressure_keys[p], used_keys[p].num(), count[p], 100.0 * rate[p],
               real'(env.sources[p].measured_flits) / PressureCycles, latency[p],
               peak_live_keys[p], peak_set_keys[p], peak_beyond_ways[p]);
      check(count[p] != 0, $sformatf("%s, port %0d: no request answered", label, p));
      check(used_keys[p].num() <= pressure_keys[p], $sformatf(
            "%s, port %0d: requests on %0d keys, %0d wanted", label, p, used_keys[p].num(),
            pressure_keys[p]));
      check(peak_live_keys[p] < NUM_ORDER_WAYS + NUM_ORDER_OVERFLOW, $sformatf(
            "%s, port %0d: %0d live keys, the test must stay below the bound", label, p,
            peak_live_keys[p]));
    end
  endtask

  // Ordered keys folded onto one or two sets against the same keys spread over many sets
  task order_set_pressure();
    real spread_rate[NUM_PORTS];
    real spread_latency[NUM_PORTS];
    real folded_rate[NUM_PORTS];
    real folded_latency[NUM_PORTS];
    int unsigned overflowed = 0;

    order_table();
    order_traffic();
    foreach (env.sources[p]) begin
      env.sources[p].unordered_percent = 0;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 12;
    end
    foreach (pressure_keys[p])
      check(pressure_keys[p] >= 10 && pressure_keys[p] < NUM_ORDER_WAYS + NUM_ORDER_OVERFLOW,
            $sformatf("port %0d: %0d keys", p, pressure_keys[p]));

    pressure_run(1'b0, "keys spread", spread_rate, spread_latency);
    pressure_run(1'b1, "keys folded", folded_rate, folded_latency);

    // Compare each port against its spread run
    $display("margin: mean latency at most %.0f%% of the spread run plus %.0f cycles, accepted flits at most %.0f points below, at least 97%% accepted",
             100.0 * LatencyMargin, LatencySlack, 100.0 * RateMargin);
    foreach (env.sources[p]) begin
      $display("port %0d: accepted %.2f%% folded, %.2f%% spread, mean latency %.1f folded, %.1f spread",
               p, 100.0 * folded_rate[p], 100.0 * spread_rate[p], folded_latency[p],
               spread_latency[p]);
      check(folded_rate[p] >= 0.97, $sformatf("port %0d: folded keys accepted %.2f%% of offered flits",
                                              p, 100.0 * folded_rate[p]));
      check(folded_rate[p] >= spread_rate[p] - RateMargin, $sformatf(
            "port %0d: folded keys accepted %.2f%% of offered flits, spread keys %.2f%%", p,
            100.0 * folded_rate[p], 100.0 * spread_rate[p]));
      check(folded_latency[p] <= spread_latency[p] * LatencyMargin + LatencySlack, $sformatf(
            "port %0d: folded keys mean latency %.1f cycles, spread keys %.1f", p,
            folded_latency[p], spread_latency[p]));
      if (peak_set_keys[p] > NUM_ORDER_WAYS) overflowed++;
    end

    // The folded run must have pushed keys past the ways of a set
    check(overflowed >= 2, $sformatf("only %0d ports had more live keys in one set than ways",
                                     overflowed));
  endtask

  // Tail race: header pairs of one or two keys in bursts, with the gap swept so the last
  // response of a list leaves in every cycle around the append of the next request
  localparam int unsigned RaceBursts = 1500;
  localparam int unsigned RaceWindowLow = 3;
  localparam int unsigned RaceWindowHigh = 13;
  localparam int unsigned RaceWindowHits = 10;

  function arn_tb_request race_request(arn_tb_flit_source source, bit [SRC_W+STREAM_W-1:0] key,
                                       int unsigned index, output string kind);
    arn_tb_request req;
    int unsigned pick = $urandom % 100;
    bit [SRC_W-1:0] src = key[SRC_W+STREAM_W-1:STREAM_W];
    bit [STREAM_W-1:0] stream = key[STREAM_W-1:0];
    longint unsigned line = 64'h100000 + (index % 8192) * 64'h80;
    if (pick < 45) begin
      req = source.build(OP_READ, line, random_range(64, 128) & ~7, src, stream);
      req.expected_reason = RSN_NONE;
      kind = "permitted read";
    end else if (pick < 80) begin
      req = source.build(OP_READ, 64'h300000 + (index % 256) * 64'h80, 64, src, stream);
      req.expected_reason = RSN_NO_MATCH;
      kind = "denied read";
    end else if (pick < 90) begin
      req = source.build(OP_WRITE, 64'h300000 + (index % 256) * 64'h80, 64, src, stream);
      req.expected_reason = RSN_NO_MATCH;
      kind = "denied write";
    end else begin
      req = source.build(OP_WRITE, line, 64, src, stream);
      req.expected_reason = RSN_NONE;
      kind = "permitted write";
    end
    return req;
  endfunction

  task order_tail_race();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request sent[$];
    arn_tb_request previous[bit [17:0]];
    arn_tb_request group[$];
    arn_tb_request req;
    bit [SRC_W+STREAM_W-1:0] race_keys[2];
    int unsigned kinds[string];
    int unsigned deltas[int];
    int unsigned flits;
    int unsigned key_index = 0;
    int unsigned index = 0;
    int unsigned covered = 0;
    int unsigned slot;
    int delta;
    string kind;

    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 0;
    env.memories[0].latency_mean = 0;
    race_keys[0] = set_key(8'h31, 0);
    race_keys[1] = set_key(8'h31, 1);

    // Bursts of header flits, each with two headers of one key, back to back
    for (int burst = 0; burst < RaceBursts; burst++) begin
      flits = random_range(1, 3);
      for (int f = 0; f < flits; f++) begin
        if (chance(30)) key_index ^= 1;
        group.delete();
        for (int h = 0; h < 2; h++) begin
          req = race_request(source, race_keys[key_index], index++, kind);
          kinds[kind] = kinds.exists(kind) ? kinds[kind] + 1 : 1;
          group.push_back(req);
          sent.push_back(req);
        end
        slot = $urandom % 3;
        source.send(group, (f == 0) ? random_range(0, 24) : 0, 0, slot);
      end

      // Keep the link queue short so the gaps stay as drawn
      while (source.queue.size() > 2) env.wait_cycles(1);
      if (burst % 300 == 299) env.report_progress(name);
    end
    env.drain();

    // Cycles from each header flit to the response of the request before it on its key
    foreach (sent[i]) begin
      if (previous.exists(sent[i].key()) && previous[sent[i].key()].responded) begin
        delta = int'(previous[sent[i].key()].response_cycle) - int'(sent[i].header_cycle);
        if (delta >= -4 && delta <= 20) deltas[delta] = deltas.exists(delta) ? deltas[delta] + 1 : 1;
      end
      previous[sent[i].key()] = sent[i];
    end
    foreach (kinds[k]) $display("%0d %s requests", kinds[k], k);
    for (int d = -4; d <= 20; d++)
      $display("previous response of the key %0d cycles after the header flit: %0d requests", d,
               deltas.exists(d) ? deltas[d] : 0);
    for (int d = RaceWindowLow; d <= RaceWindowHigh; d++)
      if (deltas.exists(d) && deltas[d] >= RaceWindowHits) covered++;
    $display("[%0d] %0d requests on %0d keys, %0d of %0d offsets in the append window hit at least %0d times",
             env.now(), sent.size(), 2, covered, RaceWindowHigh - RaceWindowLow + 1,
             RaceWindowHits);
    check(covered == RaceWindowHigh - RaceWindowLow + 1, $sformatf(
          "only %0d offsets of the append window were swept", covered));
    foreach (sent[i])
      check(sent[i].responded, $sformatf("%s not answered", sent[i].describe()));
  endtask

  // Full-table churn: one set holds every way and overflow entry, and new keys of that set
  // arrive while its entries free at random
  localparam int unsigned ChurnSet = 8'h5A;
  localparam int unsigned ChurnFill = NUM_ORDER_WAYS + NUM_ORDER_OVERFLOW;
  localparam int unsigned ChurnFlits = 3000;
  localparam int unsigned FaultBudget = 14;
  localparam int unsigned IntakeToResponse = 9;
  localparam int unsigned QueuedFaultSpacing = 4;
  localparam int unsigned ChurnMinStalls = 20;
  localparam int unsigned ChurnExtraFlits = 1200;
  localparam int unsigned StallDelay = 12;
  localparam int unsigned LongStall = 50;
  localparam int unsigned ReleaseSlack = 10;
  localparam int unsigned ReleaseLead = 8;
  localparam int unsigned ChurnMinFullFaults = 20;

  longint unsigned intake_cycle[int unsigned];
  longint unsigned churn_due[bit [17:0]];
  bit watching_intake;

  // Cycle in which each violation record of a port leaves the tracker, by request
  task watch_intake(int unsigned port);
    viol_t record;
    bit [23:0] tag_key;
    while (watching_intake) begin
      @(probe_vif.cb);
      for (int lane = 0; lane < 2; lane++) begin
        if (!probe_vif.cb.viol_valid[port][lane]) continue;
        record = probe_vif.cb.viol_record[port][lane];
        tag_key = {record.source, record.rtag};
        if (env.sb.by_tag[port].exists(tag_key))
          intake_cycle[env.sb.by_tag[port][tag_key][0].seq] = env.now();
      end
    end
  endtask

  // A permitted read on one key, held at the subordinate for a random time
  function arn_tb_request churn_hold(arn_tb_flit_source source, bit [SRC_W+STREAM_W-1:0] key,
                                     int unsigned index, int unsigned low, int unsigned high);
    arn_tb_request req = source.build(OP_READ, 64'h100000 + (index % 4096) * 64'h80, 64,
                                      key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
    req.expected_reason = RSN_NONE;
    env.memories[0].extra_latency[req.hdr.addr] = random_range(low, high);
    churn_due[key] = env.now() + env.memories[0].extra_latency[req.hdr.addr];
    return req;
  endfunction

  // A live key of the churn set. Outside stall phases only a key whose slow read is due well
  // later, so a request on it joins an open list and never needs a new entry.
  function bit pick_live_key(bit [SRC_W+STREAM_W-1:0] live_keys[$], bit any,
                             output bit [SRC_W+STREAM_W-1:0] key);
    bit [SRC_W+STREAM_W-1:0] open_keys[$];
    foreach (live_keys[i])
      if (any || (churn_due.exists(live_keys[i]) && churn_due[live_keys[i]] > env.now() + 200))
        open_keys.push_back(live_keys[i]);
    if (open_keys.size() == 0) return 1'b0;
    key = open_keys[$urandom%open_keys.size()];
    return 1'b1;
  endfunction

  // Next key of the churn set with nothing outstanding
  function bit [SRC_W+STREAM_W-1:0] idle_churn_key(ref int unsigned next_key);
    bit [SRC_W+STREAM_W-1:0] key;
    do begin
      key = set_key(ChurnSet, next_key % 1024);
      next_key++;
    end while (env.sb.order_queue[0].exists(key));
    return key;
  endfunction

  // First AXI request and last response of each key of the churn set, to estimate the keys
  // holding an entry in a cycle
  longint unsigned churn_first[bit [17:0]];
  longint unsigned churn_last[bit [17:0]];

  function void churn_intervals(arn_tb_request requests[$]);
    churn_first.delete();
    churn_last.delete();
    foreach (requests[i]) begin
      if (requests[i].axi_valid_cycle == 0 || key_set(requests[i].key()) != ChurnSet) continue;
      if (!churn_first.exists(requests[i].key()) ||
          requests[i].axi_valid_cycle < churn_first[requests[i].key()])
        churn_first[requests[i].key()] = requests[i].axi_valid_cycle;
      if (!churn_last.exists(requests[i].key()) ||
          requests[i].response_cycle > churn_last[requests[i].key()])
        churn_last[requests[i].key()] = requests[i].response_cycle;
    end
  endfunction

  function int unsigned live_in_cycle(longint unsigned cycle);
    int unsigned count = 0;
    foreach (churn_first[k]) if (churn_first[k] <= cycle && churn_last[k] > cycle) count++;
    return count;
  endfunction

  // Runs of requests of port 0 taken late, in request order
  function int unsigned count_stalls(longint unsigned from_cycle, output int unsigned late,
                                     output longint unsigned worst);
    arn_tb_request req;
    longint unsigned taken;
    longint unsigned delay;
    int unsigned runs = 0;
    bit held = 1'b0;
    late = 0;
    worst = 0;
    foreach (env.sb.history[h]) begin
      req = env.sb.history[h];
      if (req.port != 0 || req.header_cycle < from_cycle) continue;
      if (intake_cycle.exists(req.seq)) taken = intake_cycle[req.seq];
      else if (req.axi_valid_cycle != 0) taken = req.axi_valid_cycle - 3;
      else continue;
      delay = taken - req.header_cycle;
      if (delay > StallDelay) begin
        if (!held) runs++;
        held = 1'b1;
        late++;
        if (delay > worst) worst = delay;
      end else begin
        held = 1'b0;
      end
    end
    return runs;
  endfunction

  // Requests of port 0 around a late fault, with their set, record, AXI and response cycles
  function void show_context(arn_tb_request late);
    arn_tb_request req;
    foreach (env.sb.history[h]) begin
      req = env.sb.history[h];
      if (req.port != 0 || req.seq + 16 < late.seq || req.seq > late.seq + 2) continue;
      $display("  req %0d op %0d %s set 0x%02h key 0x%05h slot %0d: flit %0d, record %0d, AXI %0d, response %0d",
               req.seq, req.hdr.opcode, (req.seq == late.seq) ? "LATE" : "    ", key_set(req.key()),
               req.key(), req.slot, req.header_cycle,
               intake_cycle.exists(req.seq) ? intake_cycle[req.seq] : 0, req.axi_valid_cycle,
               req.response_valid_cycle);
    end
  endfunction

  task order_full_churn();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request fill[$];
    arn_tb_request holds[$];
    arn_tb_request faults[$];
    arn_tb_request others[$];
    arn_tb_request permitted[$];
    arn_tb_request group[$];
    arn_tb_request req;
    bit [SRC_W+STREAM_W-1:0] key;
    bit [SRC_W+STREAM_W-1:0] live_keys[$];
    int unsigned next_key = 0;
    int unsigned next_line = 0;
    int unsigned issued;
    int unsigned waited = 0;
    int unsigned live;
    int unsigned stalls = 0;
    int unsigned full_faults = 0;
    int unsigned queued;
    bit live_key_found;
    bit write_live;
    int unsigned bound;
    int unsigned lone_checked = 0;
    int unsigned pick;
    int unsigned slots;
    longint unsigned taken;
    int unsigned held_requests = 0;
    int unsigned contexts_shown = 0;
    arn_tb_request last_of_key[bit [17:0]];
    longint unsigned free_events[$];
    longint unsigned latest_free;
    longint unsigned worst_release_delay = 0;
    int unsigned long_stalls = 0;
    int unsigned link_data[longint unsigned];
    int unsigned link_busy[];
    int unsigned busy;
    longint unsigned stall_worst = 0;
    longint unsigned delay;
    longint unsigned flit_latency;
    longint unsigned release_latency;
    longint unsigned release_cycle;
    longint unsigned frees[$];
    bit fault_clean[$];
    int unsigned stall_phases = 0;
    int unsigned extra_phases = 0;
    longint unsigned worst_flit = 0;
    longint unsigned worst_release = 0;
    int unsigned target;

    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 4;
    intake_cycle.delete();
    watching_intake = 1'b1;
    fork
      watch_intake(0);
    join_none

    // Fill the set and the overflow table with slow reads
    issued = env.memories[0].ar_count;
    for (int k = 0; k < ChurnFill; k++) begin
      key = idle_churn_key(next_key);
      check(key_set(key) == ChurnSet, $sformatf("churn key 0x%05h folds to another set", key));
      fill.push_back(churn_hold(source, key, next_line++, 1500, 2500));
      group.push_back(fill[$]);
      if (group.size() == SLOTS_PER_FLIT) begin
        source.send(group);
        group.delete();
      end
    end
    while (env.memories[0].ar_count < issued + ChurnFill && waited < 1000) begin
      env.wait_cycles(1);
      waited++;
    end
    env.wait_cycles(20);
    $display("[%0d] %0d keys of set 0x%02h hold a slow read, %0d on AXI, %0d live keys in the set",
             env.now(), ChurnFill, ChurnSet, env.memories[0].ar_count - issued,
             live_in_set(0, ChurnSet));
    check(env.memories[0].ar_count - issued == ChurnFill, "the fill reads did not all reach AXI");

    // Churn at the boundary in phases of 40 flits. Below or at the bound a new permitted key
    // is sent only while fewer than 40 keys of the set are outstanding, so it always finds an
    // entry and the table is full without a stall. Above it, new permitted keys stall the port
    // until an entry frees. A phase at or below the bound starts once no stalled key is left.
    // The stalls that a phase above the bound gives vary with the random holds, so further
    // phases above the bound follow until enough stalls are seen.
    target = ChurnFill;
    for (int f = 0; f < ChurnFlits + ChurnExtraFlits; f++) begin
      if (f % 40 == 0 && f >= ChurnFlits) begin
        if (count_stalls(fill[0].header_cycle, held_requests, stall_worst) >= ChurnMinStalls)
          break;
        extra_phases++;
        stall_phases++;
        target = ChurnFill + random_range(1, 3);
      end else if (f % 40 == 0) begin
        pick = $urandom % 100;
        target = (pick < 15) ? ChurnFill - 1 : (pick < 60) ? ChurnFill :
            ChurnFill + random_range(1, 3);
        waited = 0;
        while (target <= ChurnFill && live_in_set(0, ChurnSet) > ChurnFill && waited < 20000) begin
          env.wait_cycles(1);
          waited++;
        end
        if (target > ChurnFill) stall_phases++;
      end
      group.delete();
      live_keys.delete();
      if (env.sb.order_queue[0].first(key)) begin
        do begin
          if (key_set(key) == ChurnSet) live_keys.push_back(key);
        end while (env.sb.order_queue[0].next(key));
      end
      live = live_keys.size();
      slots = random_range(1, SLOTS_PER_FLIT);
      for (int s = 0; s < slots; s++) begin
        pick = $urandom % 100;

        // Draw for a live key ahead of the branches, see chance()
        live_key_found = 1'b0;
        write_live = 1'b0;
        if (pick >= 70 && pick < 85)
          live_key_found = pick_live_key(live_keys, target > ChurnFill, key);
        if (live_key_found && target > ChurnFill) write_live = chance(50);

        if (live < target && pick < 50) begin
          req = churn_hold(source, idle_churn_key(next_key), next_line++, 60, 900);
          holds.push_back(req);
          live++;
        end else if (pick < 70) begin
          key = idle_churn_key(next_key);
          req = source.build(chance(50) ? OP_WRITE : OP_READ, 64'h300000 + (f % 64) * 64'h100,
                             64, key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
          req.expected_reason = RSN_NO_MATCH;
          faults.push_back(req);
          fault_clean.push_back(target <= ChurnFill);
          live++;
        end else if (live_key_found) begin
          if (write_live) begin
            req = source.build(OP_WRITE, 64'h300000 + (f % 64) * 64'h100, 64,
                               key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
            req.expected_reason = RSN_NO_MATCH;
          end else begin
            req = source.build(OP_READ, 64'h180000 + ((f * 4 + s) % 2048) * 64'h40, 64,
                               key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
            req.expected_reason = RSN_NONE;
          end
          others.push_back(req);
        end else begin
          key = set_key((ChurnSet + 1 + $urandom % 4) % NUM_ORDER_SETS, $urandom % 6);
          if (chance(30)) begin
            req = source.build(OP_WRITE, 64'h300000 + (f % 64) * 64'h100, 64,
                               key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
            req.expected_reason = RSN_NO_MATCH;
          end else begin
            req = source.build(OP_READ, 64'h1C0000 + ((f * 4 + s) % 2048) * 64'h40, 64,
                               key[SRC_W+STREAM_W-1:STREAM_W], key[STREAM_W-1:0]);
            req.expected_reason = RSN_NONE;
          end
          others.push_back(req);
        end
        group.push_back(req);
      end
      source.send(group, random_range(0, 12));

      // Count every request of the set before choosing the next flit
      while (!source.idle()) env.wait_cycles(1);
      if (f % 200 == 199) begin
        env.report_progress(name);
        $display("[%0d] %0d live keys in set 0x%02h, target %0d, %0d new permitted keys and %0d faults on idle keys sent",
                 env.now(), live_in_set(0, ChurnSet), ChurnSet, target, holds.size(),
                 faults.size());
      end
    end
    env.drain();
    watching_intake = 1'b0;
    $display("[%0d] churn drained: %0d fill reads, %0d new permitted keys, %0d faults on idle keys, %0d other requests",
             env.now(), fill.size(), holds.size(), faults.size(), others.size());

    // The port stalled while requests were taken late: a denied one at its violation record,
    // a permitted one three cycles before its AXI request. Count each run of late requests.
    stalls = count_stalls(fill[0].header_cycle, held_requests, stall_worst);
    $display("%0d stalls: %0d requests taken more than %0d cycles after their flit, worst %0d cycles, %0d phases above the bound after the first %0d flits",
             stalls, held_requests, StallDelay, stall_worst, extra_phases, ChurnFlits);
    check(stalls >= ChurnMinStalls, $sformatf("only %0d stalls on a full table", stalls));

    // An entry of the set frees when a request leaves before the port has taken the next
    // request of its key, which can wait behind a stall. A long stall can only end on such a
    // free, and the port must take the next request soon after it. The entry can free a few
    // cycles before the response header flit is seen on the link, so a free up to 8 cycles
    // after the request was taken also counts.
    foreach (env.sb.history[h]) begin
      req = env.sb.history[h];
      if (req.port != 0 || req.hdr.unordered || key_set(req.key()) != ChurnSet) continue;
      if (intake_cycle.exists(req.seq)) taken = intake_cycle[req.seq];
      else if (req.axi_valid_cycle != 0) taken = req.axi_valid_cycle - 3;
      else taken = 0;
      if (last_of_key.exists(req.key()) &&
          (taken == 0 || taken + 2 > last_of_key[req.key()].response_cycle))
        free_events.push_back(last_of_key[req.key()].response_cycle);
      last_of_key[req.key()] = req;
    end
    foreach (last_of_key[k]) free_events.push_back(last_of_key[k].response_cycle);
    free_events.sort();
    foreach (env.sb.history[h]) begin
      req = env.sb.history[h];
      if (req.port != 0 || req.header_cycle < fill[0].header_cycle) continue;
      if (intake_cycle.exists(req.seq)) taken = intake_cycle[req.seq];
      else if (req.axi_valid_cycle != 0) taken = req.axi_valid_cycle - 3;
      else continue;
      if (taken < req.header_cycle + LongStall) continue;
      long_stalls++;
      latest_free = 0;
      foreach (free_events[e])
        if (free_events[e] <= taken + ReleaseLead) latest_free = free_events[e];
      if (latest_free > taken) latest_free = taken;
      if (taken - latest_free > worst_release_delay) worst_release_delay = taken - latest_free;
      if (taken - latest_free > ReleaseSlack && contexts_shown++ < 3) begin
        show_context(req);
        foreach (env.sb.history[r])
          if (env.sb.history[r].port == 0 && key_set(env.sb.history[r].key()) == ChurnSet &&
              env.sb.history[r].response_cycle + 40 > taken &&
              env.sb.history[r].response_cycle < taken + 8)
            $display("  set response: req %0d key 0x%05h op %0d flit %0d, response %0d",
                     env.sb.history[r].seq, env.sb.history[r].key(), env.sb.history[r].hdr.opcode,
                     env.sb.history[r].header_cycle, env.sb.history[r].response_cycle);
      end
      check(taken - latest_free <= ReleaseSlack, $sformatf(
            "%s waited %0d cycles and was taken %0d cycles after the last entry of the set freed (bound %0d)",
            req.describe(), taken - req.header_cycle, taken - latest_free, ReleaseSlack));
    end
    $display("%0d requests waited %0d cycles or more, each taken no later than %0d cycles after an entry of the set freed (%0d allowed)",
             long_stalls, LongStall, worst_release_delay, ReleaseSlack);

    // Free events: every response of a permitted request on a key of the set
    foreach (fill[i]) frees.push_back(fill[i].response_cycle);
    foreach (holds[i]) frees.push_back(holds[i].response_cycle);
    foreach (others[i])
      if (key_set(others[i].key()) == ChurnSet && others[i].expected_reason == RSN_NONE)
        frees.push_back(others[i].response_cycle);
    frees.sort();
    foreach (fill[i]) permitted.push_back(fill[i]);
    foreach (holds[i]) permitted.push_back(holds[i]);
    foreach (others[i]) if (others[i].expected_reason == RSN_NONE) permitted.push_back(others[i]);
    churn_intervals(permitted);

    // Response link cycles taken by header and data flits, counted up to each cycle
    foreach (env.sb.history[h]) begin
      req = env.sb.history[h];
      if (req.port != 0 || !req.responded) continue;
      link_data[req.response_cycle] = link_data.exists(req.response_cycle) ?
          link_data[req.response_cycle] + req.response.dcount : req.response.dcount;
    end
    link_busy = new[env.now() + 2];
    foreach (link_data[c])
      for (longint unsigned k = c; k <= c + link_data[c] && k < link_busy.size(); k++)
        link_busy[k] = 1;
    for (int c = 1; c < link_busy.size(); c++) link_busy[c] += link_busy[c-1];

    // A fault on an idle key of the set leaves within 9 cycles of its violation record, or of
    // the last free event before it when a stalled older key held it back. Each fault or new
    // key of the set queued ahead adds four cycles, and each cycle the response link carried
    // other flits adds one. Outside stall phases it is never held back, and it leaves within 14
    // cycles of its flit when the pipeline did not delay it.
    foreach (faults[i]) begin
      req = faults[i];
      if (!req.responded || !intake_cycle.exists(req.seq)) begin
        report_error($sformatf("%s has no response or no violation record", req.describe()));
        continue;
      end
      release_cycle = intake_cycle[req.seq];
      if (!fault_clean[i])
        for (int e = frees.size() - 1; e >= 0; e--)
          if (frees[e] < req.response_valid_cycle) begin
            if (frees[e] > release_cycle) release_cycle = frees[e];
            break;
          end
      // Older faults of the set not yet answered, and new permitted keys of the set still in
      // the pipeline, which can wait for such a fault
      queued = 0;
      for (int j = 0; j < i; j++)
        if (faults[j].response_valid_cycle > release_cycle) queued++;
      foreach (holds[j])
        if (holds[j].seq < req.seq && holds[j].header_cycle + StallDelay > req.header_cycle)
          queued++;
      if (live_in_cycle(intake_cycle[req.seq]) >= ChurnFill) full_faults++;
      release_latency = req.response_valid_cycle - release_cycle;
      flit_latency = req.response_valid_cycle - req.header_cycle;
      if (release_latency > worst_release) worst_release = release_latency;
      busy = link_busy[req.response_cycle - 1] - link_busy[release_cycle - 1];
      bound = IntakeToResponse + QueuedFaultSpacing * queued + busy;
      if (release_latency > bound && contexts_shown++ < 3) show_context(req);
      check(release_latency <= bound, $sformatf(
            "%s, %s phase: violation record at +%0d, response at +%0d, %0d cycles after %s (bound %0d, %0d faults queued, link busy %0d cycles)",
            req.describe(), fault_clean[i] ? "no-stall" : "stall",
            intake_cycle[req.seq] - req.header_cycle, flit_latency, release_latency,
            (release_cycle == intake_cycle[req.seq]) ? "its record" : "the last free event",
            bound, queued, busy));

      // Held back only by the pipeline
      if (fault_clean[i] && intake_cycle[req.seq] <= req.header_cycle + 7) begin
        lone_checked++;
        if (flit_latency > worst_flit) worst_flit = flit_latency;
        busy = link_busy[req.response_cycle - 1] - link_busy[req.header_cycle - 1];
        bound = FaultBudget + QueuedFaultSpacing * queued + busy;
        check(flit_latency <= bound, $sformatf(
              "%s: response %0d cycles after its flit (bound %0d, %0d faults queued, link busy %0d cycles)",
              req.describe(), flit_latency, bound, queued, busy));
      end
    end
    $display("faults on idle keys of set 0x%02h: %0d, about %0d of them taken with %0d or more keys of the set holding an entry, worst %0d cycles from being taken to response",
             ChurnSet, faults.size(), full_faults, ChurnFill, worst_release);
    $display("%0d faults outside stall phases not delayed in the pipeline, worst %0d cycles from flit to response, %0d stall phases",
             lone_checked, worst_flit, stall_phases);
    check(full_faults >= ChurnMinFullFaults, $sformatf(
          "only %0d faults were decided with the table full", full_faults));
    foreach (others[i])
      check(others[i].responded, $sformatf("%s not answered", others[i].describe()));
  endtask

  // Unordered requests behind a held ordered read of their own key

  localparam int unsigned UnorderedKeys = 6;
  localparam int unsigned UnorderedHold = 2000;

  task unordered_bypass();
    region_t regions[$];
    arn_tb_flit_source source;
    arn_tb_request slow[NUM_PORTS][UnorderedKeys];
    arn_tb_request passing[$];
    arn_tb_request holder[$];
    arn_tb_request flit[$];
    arn_tb_request req;
    longint unsigned base;
    int unsigned answered_early = 0;

    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 0, 0));
    env.program_regions(regions);
    env.commit();

    // Hold one ordered read per key at the fabric
    foreach (env.sources[p])
      for (int k = 0; k < UnorderedKeys; k++) begin
        source = env.sources[p];
        slow[p][k] = source.build(OP_READ, 64'h100000 + k * 64'h1000, 64, 12'h010, 6'(k));
        slow[p][k].expected_reason = RSN_NONE;
        env.memories[p].extra_latency[slow[p][k].hdr.addr] = UnorderedHold;
        source.send('{slow[p][k]});
      end

    // Behind each, unordered requests of every outcome on the same key, then an ordered fault
    foreach (env.sources[p])
      for (int k = 0; k < UnorderedKeys; k++) begin
        source = env.sources[p];
        base = 64'h140000 + k * 64'h1000;
        flit.delete();
        req = source.build(OP_READ, base, 128, 12'h010, 6'(k), 1'b1);
        req.expected_reason = RSN_NONE;
        flit.push_back(req);
        req = source.build(OP_READ, 64'h300000 + k * 64'h1000, 256, 12'h010, 6'(k), 1'b1);
        req.expected_reason = RSN_NO_MATCH;
        flit.push_back(req);
        req = source.build(OP_WRITE, base + 64'h200, 64, 12'h010, 6'(k), 1'b1);
        req.expected_reason = RSN_PERMISSION;
        flit.push_back(req);
        req = source.build(OP_ATOMIC_LOAD, base + 64'h400, 8, 12'h010, 6'(k), 1'b1);
        req.expected_reason = RSN_PERMISSION;
        flit.push_back(req);
        flit.shuffle();
        foreach (flit[i]) passing.push_back(flit[i]);
        foreach (flit[i]) holder.push_back(slow[p][k]);
        source.send(flit);
        req = source.build(OP_READ, 64'h300000 + k * 64'h1000, 64, 12'h010, 6'(k));
        req.expected_reason = RSN_NO_MATCH;
        source.send('{req});
      end

    // Each unordered response leaves while the read ahead of it is still held
    env.wait_cycles(UnorderedHold / 2);
    foreach (passing[i]) begin
      if (passing[i].responded && !holder[i].responded) answered_early++;
      else report_error($sformatf("unordered %s not answered while %s was held",
                                  passing[i].describe(), holder[i].describe()));
    end
    $display("[%0d] %0d of %0d unordered requests answered ahead of the held read of their key",
             env.now(), answered_early, passing.size());
    env.drain();
  endtask

  // Requests of one source that share requester tags, on two streams, ordered and unordered
  localparam int unsigned RepeatRounds = 48;
  localparam int unsigned RepeatPerRound = 8;
  localparam int unsigned RepeatTags = 3;
  localparam bit [SRC_W-1:0] RepeatSource = 12'h030;
  localparam bit [PART_W-1:0] RepeatRefused = 8'd1;
  localparam bit [PART_W-1:0] RepeatGoverned = 8'd2;
  localparam int unsigned RepeatTwinLimit = 2;

  // One request of a random kind in its own line. Region 0 grants every access on pages 0x500
  // to 0x50F, region 1 reads only on 0x510 to 0x51F, and no region holds 0x520 to 0x52F.
  // Regions 2 and 3 grant partitions 1 and 2 what region 0 grants partition 0.
  function arn_tb_request repeat_request(arn_tb_flit_source source, int unsigned line,
                                         bit [RTAG_W-1:0] rtag, int forced_kind = -1);
    arn_tb_request req;
    bit [STREAM_W-1:0] stream = 6'(1 + $urandom % 2);
    bit unordered = chance(35);
    longint unsigned offset = longint'(line % 512) * LINE_BYTES;
    int unsigned length = chance(50) ? 64 : 128;
    int unsigned kind = $urandom % 6;
    if (forced_kind >= 0) kind = forced_kind;

    // Draw the kind first, because Verilator draws a case expression again for every item
    case (kind)
      0: begin
        req = source.build(OP_READ, 64'h500000 + offset, length, RepeatSource, stream, unordered);
        req.expected_reason = RSN_NONE;
      end
      1: begin
        req = source.build(OP_WRITE, 64'h500000 + offset, length, RepeatSource, stream, unordered);
        req.expected_reason = RSN_NONE;
      end
      2: begin
        req = source.build(OP_ATOMIC_LOAD, 64'h500000 + offset + 8, 8, RepeatSource, stream,
                           unordered);
        req.expected_reason = RSN_NONE;
      end
      3: begin
        req = source.build(OP_WRITE, 64'h510000 + offset, length, RepeatSource, stream, unordered);
        req.expected_reason = RSN_PERMISSION;
      end
      4: begin
        req = source.build(OP_READ, 64'h520000 + offset, length, RepeatSource, stream, unordered);
        req.expected_reason = RSN_NO_MATCH;
      end
      default: begin
        req = source.build(OP_ATOMIC_SWAP, 64'h510000 + offset + 8, 8, RepeatSource, stream,
                           unordered);
        req.expected_reason = RSN_PERMISSION;
      end
    endcase
    req.hdr.rtag = rtag;
    return req;
  endfunction

  // With twins, every held read has an ungoverned twin at its address under its tag, whose
  // response and data are the same, and its regulator refuses beyond RepeatTwinLimit
  task repeated_rtags(bit twins = 1'b0);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request round[$];
    arn_tb_request flit[$];
    arn_tb_request req;
    arn_tb_request twin;
    arn_tb_request first;
    arn_tb_request second;
    int unsigned line = 0;
    int unsigned size;
    int unsigned same_key = 0;
    int unsigned overtaken = 0;
    int unsigned two_streams = 0;
    int unsigned reads = 0;
    int unsigned writes = 0;
    int unsigned denied = 0;
    int unsigned refused = 0;
    int unsigned refused_early = 0;
    int unsigned governed_passed = 0;
    int unsigned busy_reads = 0;
    bit [31:0] count;
    bit overlap[int unsigned];

    regions.push_back(env.make_region(64'h500, 64'h50F, 1, 1, 1));
    regions.push_back(env.make_region(64'h510, 64'h51F, 1, 0, 0));
    regions.push_back(env.make_region(64'h500, 64'h50F, 1, 1, 1, 1, RepeatRefused));
    regions.push_back(env.make_region(64'h500, 64'h50F, 1, 1, 1, 1, RepeatGoverned));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_mean = 40;
    env.sinks[0].ready_percent = 70;

    // Refuse every request of one partition at LIMIT 0, and count the held reads of another
    // against a regulator that never refuses
    env.apb.write(regulator_address(0, 0, REGULATOR_LIMIT), 0);
    env.apb.write(regulator_address(0, 0, REGULATOR_CONTROL), {16'b0, RepeatRefused, 8'h01});
    env.apb.write(regulator_address(0, 1, REGULATOR_RATE), 32'h1FFFF);
    env.apb.write(regulator_address(0, 1, REGULATOR_BURST), 1000);
    env.apb.write(regulator_address(0, 1, REGULATOR_LIMIT), twins ? RepeatTwinLimit : 2047);
    env.apb.write(regulator_address(0, 1, REGULATOR_CONTROL), {16'b0, RepeatGoverned, 8'h01});

    // Send each round under one of a few tags, so rounds overlap on a tag
    for (int r = 0; r < RepeatRounds; r++) begin
      round.delete();
      for (int i = 0; i < RepeatPerRound; i++) round.push_back(repeat_request(source, line++,
                                                                            12'(r % RepeatTags)));

      // Hold the round's first permitted read under the regulator that accepts, so later
      // requests of its key must wait
      foreach (round[i])
        if (round[i].is_read() && round[i].expected_reason == RSN_NONE) begin
          env.memories[0].extra_latency[round[i].hdr.addr] = random_range(100, 400);
          round[i].hdr.partition = RepeatGoverned;
          if (twins) begin
            round[i].expected_reason = -1;
            twin = source.build(OP_READ, round[i].hdr.addr, round[i].hdr.length, RepeatSource,
                                round[i].hdr.stream, 1'b1);
            twin.hdr.rtag = round[i].hdr.rtag;
            twin.expected_reason = RSN_NONE;
            round.insert(i + 1, twin);
          end
          break;
        end

      // Add a refused read or write under the round's tag at a random place
      req = repeat_request(source, line++, 12'(r % RepeatTags), chance(50) ? 0 : 1);
      req.hdr.partition = RepeatRefused;
      req.expected_reason = RSN_RATE;
      round.insert($urandom % (round.size() + 1), req);

      // Two unordered writes alike, whose responses cannot be told apart
      if (r % 4 == 0) begin
        req = source.build(OP_WRITE, 64'h500000 + (line++ % 512) * LINE_BYTES, 128, RepeatSource,
                           1, 1'b1);
        req.hdr.rtag = 12'(r % RepeatTags);
        req.expected_reason = RSN_NONE;
        round.push_back(req);
        req = source.build(OP_WRITE, 64'h500000 + (line++ % 512) * LINE_BYTES, 128, RepeatSource,
                           1, 1'b1);
        req.hdr.rtag = 12'(r % RepeatTags);
        req.expected_reason = RSN_NONE;
        round.push_back(req);
      end

      while (round.size() != 0) begin
        size = random_range(1, 4);
        flit.delete();
        while (flit.size() < size && round.size() != 0) flit.push_back(round.pop_front());
        source.send(flit);
      end

      // The regulator model checks every read of OUTSTANDING
      env.apb.read(regulator_address(0, 1, REGULATOR_OUTSTANDING), count);
      if (count != 0) busy_reads++;
      env.wait_cycles(random_range(0, 40));
    end
    env.drain();

    // Count the repeats that overlapped, by case
    foreach (env.sb.history[a]) begin
      first = env.sb.history[a];
      if (first.port != 0 || first.hdr.source != RepeatSource) continue;
      for (int b = a + 1; b < env.sb.history.size(); b++) begin
        second = env.sb.history[b];
        if (second.port != 0 || second.hdr.rtag != first.hdr.rtag) continue;
        if (second.header_cycle >= first.response_cycle) continue;
        overlap[a] = 1'b1;
        overlap[b] = 1'b1;
        if (first.hdr.stream != second.hdr.stream) two_streams++;
        else if (!first.hdr.unordered && !second.hdr.unordered) same_key++;
        if (second.response_cycle < first.response_cycle) overtaken++;
        if (second.rate_outcome == RATE_REFUSED && second.response_cycle < first.response_cycle)
          refused_early++;

        // A response of the governed read's header fields that left first must not retire it
        if (first.rate_outcome == RATE_ACCEPTED && second.rate_outcome == RATE_UNGOVERNED &&
            second.response_cycle < first.response_cycle &&
            second.hdr.stream == first.hdr.stream && second.hdr.opcode == first.hdr.opcode &&
            second.response.status == first.response.status)
          governed_passed++;
      end
    end
    foreach (overlap[i]) begin
      req = env.sb.history[i];
      if (req.rate_outcome == RATE_REFUSED) refused++;
      else if (req.response.status inside {ST_POISON, ST_FAULT}) denied++;
      else if (req.is_read()) reads++;
      else if (req.hdr.opcode == OP_WRITE) writes++;
    end
    $display("repeated tags: %0d requests overlapped another of their tag (%0d permitted reads, %0d permitted writes, %0d denied, %0d refused), %0d pairs on one ordered key, %0d on two streams, %0d answered ahead of an older one, %0d AXI IDs traded",
             overlap.num(), reads, writes, denied, refused, same_key, two_streams, overtaken,
             env.sb.ids_traded);
    $display("repeated tags: %0d refusals answered ahead of an older request of their tag, %0d governed reads passed by a response with their header fields, %0d of %0d OUTSTANDING reads not zero",
             refused_early, governed_passed, busy_reads, RepeatRounds);
    check(same_key != 0 && two_streams != 0 && overtaken != 0,
          "repeated tags never met on one ordered key, on two streams or out of request order");
    check(reads != 0 && writes != 0 && denied != 0 && refused != 0,
          "repeated tags never included a permitted read, a permitted write, a denied and a refused request");
    check(refused_early != 0 && governed_passed != 0, $sformatf(
          "%0d refusals answered ahead of an older request of their tag and %0d governed reads passed by a response with their header fields, expected some of each",
          refused_early, governed_passed));

    // Check that twins left cases open for a read of OUTSTANDING and for a decision
    if (twins)
      check(env.rate_model.narrowed[NARROW_READ] != 0 && env.rate_model.decisions_opened != 0,
            $sformatf("twins: %0d reads of OUTSTANDING dropped cases and %0d decisions depended on open cases, expected some of each",
                      env.rate_model.narrowed[NARROW_READ], env.rate_model.decisions_opened));
  endtask
