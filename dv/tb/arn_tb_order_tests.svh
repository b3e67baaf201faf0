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

  // Offer traffic for the full run, committing at the fixed interval, and judge every port
  task measure_throughput();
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
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b1;
      env.sources[p].wanted_cycles = 0;
      env.sources[p].measured_flits = 0;
    end
    env.traffic(32'hFFFF_FFFF, all_ports);
    for (int block = 1; block <= ThroughputCycles / CommitInterval; block++) begin
      wait_until(start + block * CommitInterval);
      if (block % 2 == 0) env.report_progress(name);
      if (block * CommitInterval < ThroughputCycles) begin
        env.program_regions(order_regions);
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
      offered = real'(env.sources[p].wanted_cycles) / ThroughputCycles;
      accepted = real'(env.sources[p].measured_flits) / ThroughputCycles;
      sustained = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / real'(env.sources[p].wanted_cycles);
      $display("port %0d: offered %.3f flits/cycle, accepted %.3f flits/cycle, %.2f%% of offered load sustained, at most %0d requests outstanding and %0d active keys in one set",
               p, offered, accepted, 100.0 * sustained, peak_outstanding[p], peak_set_keys[p]);
      check(sustained >= 0.97, $sformatf("port %0d sustained %.2f%% of offered load, below 97%%",
                                         p, 100.0 * sustained));
      check(offered >= 0.8, $sformatf("port %0d offered only %.3f flits/cycle", p, offered));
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
    measure_throughput();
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
    measure_throughput();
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
