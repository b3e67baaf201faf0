  // Address channel stall tests, included in the test class

  localparam int unsigned StallRequests = 128;
  localparam int unsigned StallLeadRequests = 24;
  localparam int unsigned StallFirstFaults = 8;
  localparam int unsigned StallFaultSpacing = 8;
  localparam int unsigned StallFaultKinds = 7;
  localparam int unsigned StallSources = 8;
  localparam int unsigned StallStreams = 3;
  localparam int unsigned StallWaitCycles = 1000;
  localparam int unsigned StallWDrainCycles = 16;
  localparam int unsigned StallCreditLag = 2;
  localparam bit [SRC_W-1:0] StallSource = 12'h600;
  localparam bit [SRC_W-1:0] StallFaultSource = 12'hA00;
  localparam bit [PART_W-1:0] StallPartition = 8'h01;
  localparam longint unsigned StallDeniedBase = 64'h900000;

  task run_stall_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "ar_stall_faults": stall_faults(1'b0);
      "aw_stall_faults": stall_faults(1'b1);
      default: found = 1'b0;
    endcase
  endtask

  // Fault on the next idle key: 0 denied write with its data flit, 1 denied read, 2 and 3 read
  // of length 0, 4 reserved opcode, 5 read with a data flit, 6 read longer than 256 bytes
  function arn_tb_request stall_fault(arn_tb_flit_source source, int unsigned kind,
                                      ref int unsigned next_fault);
    arn_tb_request req;
    bit [SRC_W-1:0] fault_source = StallFaultSource + SRC_W'(next_fault);
    longint unsigned addr = StallDeniedBase + next_fault * 64'h80;
    next_fault++;
    if (kind == 0) begin
      req = source.build(OP_WRITE, addr, 64, fault_source, 1, 1'b0, StallPartition);
      req.expected_reason = RSN_NO_MATCH;
      return req;
    end
    req = source.build(OP_READ, addr, 64, fault_source, 1, 1'b0, StallPartition);
    case (kind)
      1: req.expected_reason = RSN_NO_MATCH;
      4: begin
        req.hdr.opcode = opcode_e'(7 + next_fault % 9);
        req.expected_reason = RSN_OPCODE;
      end
      5: begin
        source.set_dcount(req, 1);
        req.expected_reason = RSN_DCOUNT;
      end
      6: begin
        req.hdr.length = 300;
        req.expected_reason = RSN_LENGTH;
      end
      default: begin
        req.hdr.length = 0;
        req.expected_reason = RSN_LENGTH;
      end
    endcase
    return req;
  endfunction

  // First cycle of the progress count of a fault, or 0 while its header flit is still in the
  // receive buffer
  function longint unsigned stall_count_start(arn_tb_flit_source source, arn_tb_request req);
    longint unsigned start = 0;

    // Count from the handshake, or from the credit pulse less its zero-load lag when the
    // header flit waited in the receive buffer
    foreach (source.flit_cycles[i]) begin
      if (source.flit_cycles[i] != req.header_cycle) continue;
      if (i >= source.credit_cycles.size()) return 0;
      start = source.credit_cycles[i] - StallCreditLag;
      if (req.header_cycle > start) start = req.header_cycle;
    end

    // Wait for the last declared data flit
    if (req.data.size() != 0 && req.data_done_cycle > start) start = req.data_done_cycle;
    return start;
  endfunction

  // Cycles from start up to stop in which no response flit left
  function longint unsigned idle_link_cycles(arn_tb_rsp_sink sink, longint unsigned start,
                                             longint unsigned stop);
    longint unsigned busy = 0;
    foreach (sink.flit_cycles[c])
      if (sink.flit_cycles[c] >= start && sink.flit_cycles[c] < stop) busy++;
    return stop - start - busy;
  endfunction

  // AR or AW held low behind permitted requests of several keys, with faults on idle keys and
  // more permitted requests behind them, every flit offered back to back
  task stall_faults(bit writes);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_axi_memory memory = env.memories[0];
    arn_tb_rsp_sink sink = env.sinks[0];
    arn_tb_request permitted[$];
    arn_tb_request faults[$];
    arn_tb_request req;
    string channel = "AR";
    string kind = "reads";
    int unsigned next_fault = 0;
    int unsigned flits = 0;
    int unsigned waited = 0;
    int unsigned answered;
    int unsigned taken;
    int unsigned handshakes;
    longint unsigned start;
    longint unsigned counted;
    longint unsigned release_cycle;
    longint unsigned worst = 0;
    longint unsigned least_after = '1;
    longint unsigned most_after = 0;
    int unsigned late = 0;

    if (writes) begin
      channel = "AW";
      kind = "writes";
    end

    // Open pages 0x100 to 0x1FF to partition 1
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1, 1, StallPartition));
    env.program_regions(regions);
    env.commit();

    // Hold the address channel low and record both link directions
    memory.latency_min = 2;
    memory.latency_mean = 4;
    if (writes) memory.aw_ready_percent = 0;
    else memory.ar_ready_percent = 0;
    sink.ready_percent = 100;
    source.record_flits = 1'b1;
    source.flit_cycles.delete();
    source.credit_cycles.delete();
    sink.record_flits = 1'b1;
    sink.flit_cycles.delete();
    source.start_measure();

    // Queue the lead requests, the first faults and the rest with a fault between every few
    for (int k = 0; k < StallRequests; k++) begin
      if (k == StallLeadRequests) begin
        for (int i = 0; i < StallFirstFaults; i++) begin
          faults.push_back(stall_fault(source, (i < 4) ? i : i - 1, next_fault));
          source.send('{faults[$]});
        end
      end else if (k > StallLeadRequests && k % StallFaultSpacing == 0) begin
        faults.push_back(stall_fault(source, k / StallFaultSpacing % StallFaultKinds, next_fault));
        source.send('{faults[$]});
      end
      req = source.build(writes ? OP_WRITE : OP_READ, 64'h100000 + k * 64'h1000, 64,
                         StallSource + SRC_W'(k % StallSources), STREAM_W'(k % StallStreams),
                         1'b0, StallPartition);
      req.expected_reason = RSN_NONE;
      permitted.push_back(req);
      source.send('{req});
    end
    foreach (permitted[i]) flits += 1 + permitted[i].data.size();
    foreach (faults[i]) flits += 1 + faults[i].data.size();
    $display("[%0d] %s: %0d permitted 64-byte %s on %0d keys and %0d faults on idle keys in %0d flits, %sREADY low",
             env.now(), name, permitted.size(), kind,
             StallSources * StallStreams, faults.size(), flits, channel);

    // Wait for every flit to be taken and every fault answered
    while ((!source.idle() || any_pending(faults)) && waited < StallWaitCycles) begin
      env.wait_cycles(1);
      waited++;
      if (waited % 200 == 0)
        $display("[%0d] %0d of %0d flits taken, %0d credits left, held off %0d cycles",
                 env.now(), source.flits_sent, flits, source.credits, source.held_off_cycles);
    end
    source.measure = 1'b0;

    // Judge the intake while the channel is low
    answered = 0;
    foreach (faults[i]) if (faults[i].responded) answered++;
    handshakes = writes ? memory.aw_count : memory.ar_count;
    taken = 0;
    foreach (permitted[i]) if (permitted[i].header_cycle != 0) taken++;
    $display("[%0d] %sREADY low for %0d cycles: %0d of %0d flits taken, %0d of %0d permitted requests, %0d of %0d faults answered, link held off %0d cycles, %sVALID %0d",
             env.now(), channel, waited, source.flits_sent, flits, taken, permitted.size(),
             answered, faults.size(), source.held_off_cycles, channel,
             writes ? memory.aw_was_valid : memory.ar_was_valid);
    check(handshakes == 0, $sformatf("%0d %s handshakes while %sREADY was low", handshakes,
                                     channel, channel));
    check(writes ? memory.aw_was_valid : memory.ar_was_valid, $sformatf(
          "%sVALID low with %0d permitted requests taken", channel, taken));
    check(source.flits_sent == flits, $sformatf(
          "port took %0d of %0d flits in %0d cycles with %sREADY low and %0d permitted requests, far below every tag, read line and fault slot limit",
          source.flits_sent, flits, waited, channel, taken));
    check(source.held_off_cycles == 0, $sformatf(
          "link held off for %0d cycles with %sREADY low, first %0d flits taken",
          source.held_off_cycles, channel, source.flits_sent));
    // Let the last data flits reach W, which they do a few cycles after their handshake
    if (writes) begin
      for (int cycle = 0; cycle < StallWDrainCycles && memory.w_count < permitted.size(); cycle++)
        env.wait_cycles(1);
      check(memory.w_count == permitted.size(), $sformatf(
            "%0d W beats of %0d permitted writes while AWREADY was low", memory.w_count,
            permitted.size()));
    end

    // Judge every fault by the count of the progress bound, from its header flit
    foreach (faults[i]) begin
      req = faults[i];
      if (req.header_cycle == 0) begin
        report_error($sformatf("fault %0d (reason %0d) never taken while %sREADY was low", i,
                               req.expected_reason, channel));
        continue;
      end
      start = stall_count_start(source, req);
      if (start == 0) begin
        report_error($sformatf("%s still in the receive buffer after %0d cycles", req.describe(),
                               env.now() - req.header_cycle));
        continue;
      end
      counted = idle_link_cycles(sink, start, req.responded ? req.response_valid_cycle :
                                 env.now());
      if (counted > worst) worst = counted;
      check(req.responded && counted <= FirstPairFaultValid, $sformatf(
            "%s %s after %0d idle link cycles from cycle %0d (bound %0d), %sREADY low",
            req.describe(), req.responded ? "answered" : "still waiting", counted, start,
            FirstPairFaultValid, channel));
      if (i < StallFirstFaults || !req.responded)
        $display("[%0d] fault %0d, reason %0d: header flit at %0d, count from %0d, %s, %0d idle link cycles",
                 env.now(), i, req.expected_reason, req.header_cycle, start,
                 req.responded ? $sformatf("valid at %0d", req.response_valid_cycle) :
                 "not answered", counted);
    end
    $display("[%0d] faults answered with %sREADY low took at most %0d idle link cycles", env.now(),
             channel, worst);

    // Release the channel and let every request complete
    release_cycle = env.now();
    if (writes) memory.aw_ready_percent = 100;
    else memory.ar_ready_percent = 100;
    env.drain(20000);
    foreach (faults[i]) begin
      if (!faults[i].responded || faults[i].response_valid_cycle < release_cycle) continue;
      late++;
      if (faults[i].response_valid_cycle - release_cycle < least_after)
        least_after = faults[i].response_valid_cycle - release_cycle;
      if (faults[i].response_valid_cycle - release_cycle > most_after)
        most_after = faults[i].response_valid_cycle - release_cycle;
    end
    if (late != 0)
      $display("[%0d] %0d faults answered %0d to %0d cycles after %sREADY rose", env.now(), late,
               least_after, most_after, channel);
    foreach (permitted[i])
      check(permitted[i].responded && permitted[i].response.status == ST_OK, $sformatf(
            "%s not answered OK after %sREADY rose", permitted[i].describe(), channel));
  endtask
