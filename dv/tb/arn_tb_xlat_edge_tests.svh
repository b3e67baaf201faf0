// Address translation edge tests

class arn_tb_xlat_edge_tests extends arn_tb_xlat_tests;
  // Zero-load stage figures, the same with translation on and off
  localparam int unsigned SecondPairAxiValid = FirstPairAxiValid + 1;
  localparam int unsigned SecondPairFaultValid = FirstPairFaultValid + 1;

  // Pages of the stage timing test
  localparam longint unsigned TimingInPage = 64'h3000;
  localparam longint unsigned TimingOutPage = 64'h100;
  localparam longint unsigned TimingMissPage = 64'h5000;

  // Pages of the commit edge test
  localparam longint unsigned ProbePage = 64'h300;
  localparam longint unsigned LeadPage = 64'h310;
  localparam longint unsigned FirstOut = 64'h2000;
  localparam longint unsigned SecondOut = 64'h2100;
  localparam longint unsigned LeadOut = 64'h2200;
  localparam int unsigned EdgeKinds = 3;

  // Pages of the corner test
  localparam longint unsigned CornerPage = 64'h800;
  localparam int unsigned MixedRequests = 200;

  function new(arn_tb_test owner);
    super.new(owner);
  endfunction

  static task run_edge_test(arn_tb_test owner, string test_name, output bit found);
    arn_tb_xlat_edge_tests tests;
    found = 1'b1;
    case (test_name)
      "xlat_stage_timing", "xlat_commit_edge", "xlat_corners": begin
        tests = new(owner);
        tests.start_monitors();
        if (test_name == "xlat_stage_timing") tests.xlat_stage_timing();
        else if (test_name == "xlat_commit_edge") tests.xlat_commit_edge();
        else tests.xlat_corners();
      end
      default: found = 1'b0;
    endcase
  endtask

  // Stage timing with translation off and on

  task xlat_stage_timing();
    region_t regions[$];
    int unsigned figures[2][NUM_PORTS][$];
    int unsigned port_figures[$];
    write_window(5, make_window(1, 0, 6, TimingInPage, TimingOutPage));
    regions.push_back(env.make_region(TimingOutPage, TimingOutPage + 16'h2F, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(TimingOutPage + 16'h20, TimingOutPage + 16'h2F, 1, 0, 0, 2,
                                      0));
    program_regions(regions);
    commit();
    env.set_backpressure(100);
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 4;
      env.memories[p].latency_mean = 0;
    end

    for (int translating = 0; translating < 2; translating++) begin
      if (translating) begin
        foreach (env.sources[p]) set_translate(p, 1'b1);
        commit();
      end
      env.drain();
      env.wait_cycles(20);
      $display("[%0d] stage timing with translation %s", env.now(), translating ? "on" : "off");
      foreach (env.sources[p]) begin
        port_stage_timing(p, translating, port_figures);
        figures[translating][p] = port_figures;
      end
    end

    // Compare the fault figures of the two runs. Both come from the design, so a difference
    // fails the test but a match adds no passed check.
    foreach (env.sources[p]) begin
      if (figures[0][p].size() != figures[1][p].size()) begin
        report_error($sformatf("port %0d: %0d fault figures without translation, %0d with it", p,
                               figures[0][p].size(), figures[1][p].size()));
        continue;
      end
      foreach (figures[0][p][i])
        if (figures[0][p][i] != figures[1][p][i])
          report_error($sformatf(
                       "port %0d: fault %0d valid after %0d cycles without translation, %0d with it",
                       p, i, figures[0][p][i], figures[1][p][i]));
      $display("port %0d: %0d fault figures compared between the two runs", p,
               figures[0][p].size());
    end
  endtask

  // Received page of a page offset, and the page the fabric sees
  function longint unsigned timing_page(bit translating, int unsigned offset);
    return (translating ? TimingInPage : TimingOutPage) + offset;
  endfunction

  // Expected reason from the test's own table, also set on the request for the scoreboard
  function reason_e expect_reason(int unsigned port, arn_tb_request req);
    xlat_outcome_t outcome = judge(port, req.hdr, banks[$]);
    req.expected_reason = outcome.reason;
    req.timing_slack = 0;
    return outcome.reason;
  endfunction

  // First transfer of a request at an exact cycle and address
  function void check_axi_at(arn_tb_request req, longint unsigned addr, int unsigned cycles,
                             string label);
    xlat_transfer_t seen[$];
    observed(req, seen);
    if (seen.size() == 0) begin
      report_error($sformatf("port %0d, %s: no AR or AW", req.port, label));
      return;
    end
    $display("latency: port %0d, %s, %s valid after %0d cycles at 0x%0h", req.port, label,
             seen[0].write ? "AW" : "AR", seen[0].valid_cycle - req.header_cycle, seen[0].addr);
    check(seen[0].write == req.uses_aw() && seen[0].addr == addr, $sformatf(
          "port %0d, %s: %s at 0x%0h, expected 0x%0h", req.port, label,
          seen[0].write ? "AW" : "AR", seen[0].addr, addr));
    check(seen[0].valid_cycle == req.header_cycle + cycles, $sformatf(
          "port %0d, %s: valid %0d cycles after the header flit, expected %0d", req.port, label,
          seen[0].valid_cycle - req.header_cycle, cycles));
  endfunction

  function arn_tb_request timing_fault(arn_tb_flit_source source, bit translating, int unsigned kind,
                                       int unsigned index);
    arn_tb_request req;
    case (kind)
      0: req = source.build(OP_READ, (TimingMissPage + index) * PAGE_BYTES + 64'h40, 64, 12'h010,
                            STREAM_W'(20 + index % 40));
      1: req = source.build(OP_READ, timing_page(translating, 16'h38) * PAGE_BYTES + index * 64'h80,
                            64, 12'h010, STREAM_W'(20 + index % 40));
      default: req = source.build(OP_WRITE, timing_page(translating, 16'h24) * PAGE_BYTES +
                                  index * 64'h80, 64, 12'h010, STREAM_W'(20 + index % 40));
    endcase
    return req;
  endfunction

  task port_stage_timing(int unsigned port, bit translating, output int unsigned figures[$]);
    arn_tb_flit_source source = env.sources[port];
    arn_tb_request req;
    arn_tb_request group[$];
    longint unsigned addr;
    int unsigned figure;
    int unsigned index = 0;
    opcode_e opcode;
    reason_e reason;
    figures.delete();

    // Lone reads and writes in every slot
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++)
      for (int write = 0; write < 2; write++) begin
        addr = slot * 64'h100 + write * 64'h800;
        req = source.build(write ? OP_WRITE : OP_READ,
                           timing_page(translating, slot) * PAGE_BYTES + addr, 64);
        reason = expect_reason(port, req);
        if (reason != RSN_NONE)
          report_error($sformatf("lone request in slot %0d is denied %0d by the table", slot,
                                 reason));
        source.send('{req}, 0, 0, slot);
        env.drain();
        check_axi_at(req, (TimingOutPage + slot) * PAGE_BYTES + addr, FirstPairAxiValid,
                     $sformatf("lone %s in slot %0d", write ? "WRITE" : "READ", slot));
      end

    // Four headers in one flit, the second pair one cycle behind
    group.delete();
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      opcode = (slot % 2) ? OP_WRITE : OP_READ;
      group.push_back(source.build(opcode, timing_page(translating, 8 + slot) * PAGE_BYTES +
                                   64'h200, 64, 12'h010, STREAM_W'(8 + slot)));
      void'(expect_reason(port, group[$]));
    end
    source.send(group);
    env.drain();
    foreach (group[i])
      check_axi_at(group[i], (TimingOutPage + 8 + i) * PAGE_BYTES + 64'h200,
                   (i < 2) ? FirstPairAxiValid : SecondPairAxiValid,
                   $sformatf("%s as header %0d of four", (i % 2) ? "WRITE" : "READ", i));

    // Faults alone in every slot, then as third and fourth header behind reads
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++)
      for (int kind = 0; kind < 3; kind++) begin
        req = timing_fault(source, translating, kind, index++);
        reason = expect_reason(port, req);
        source.send('{req}, 0, 0, slot);
        env.drain();
        figure = req.response_valid_cycle - req.header_cycle;
        figures.push_back(figure);
        $display("latency: port %0d, lone fault reason %0d in slot %0d valid after %0d cycles",
                 port, reason, slot, figure);
        check(req.responded && reason != RSN_NONE && figure <= FirstPairFaultValid, $sformatf(
              "port %0d: lone fault reason %0d in slot %0d valid after %0d cycles (budget %0d)",
              port, reason, slot, figure, FirstPairFaultValid));
      end
    for (int slot = 2; slot < SLOTS_PER_FLIT; slot++)
      for (int kind = 0; kind < 3; kind++) begin
        group.delete();
        for (int s = 0; s < slot; s++) begin
          group.push_back(source.build(OP_READ, timing_page(translating, 4 + s) * PAGE_BYTES +
                                       index * 64'h40, 64, 12'h010, STREAM_W'(2 + s)));
          void'(expect_reason(port, group[$]));
        end
        req = timing_fault(source, translating, kind, index++);
        reason = expect_reason(port, req);
        group.push_back(req);
        source.send(group);
        env.drain();
        figure = req.response_valid_cycle - req.header_cycle;
        figures.push_back(figure);
        $display("latency: port %0d, fault reason %0d in slot %0d behind reads valid after %0d cycles",
                 port, reason, slot, figure);
        check(req.responded && reason != RSN_NONE && figure <= SecondPairFaultValid, $sformatf(
              "port %0d: fault reason %0d in slot %0d behind reads valid after %0d cycles (budget %0d)",
              port, reason, slot, figure, SecondPairFaultValid));
      end
  endtask

  // COMMIT around the translation cycle of a lone header

  function region_t closed_region();
    region_t region = '0;
    return region;
  endfunction

  // Load one of the two tables of an edge kind into the shadow bank. Kind 0 turns translation
  // on or off. Kind 1 moves the window and bars partition 0 in one commit, so a request that took
  // new windows and regions with the old identity is permitted, which neither table allows.
  // Kind 2 enables the window and moves the region behind it.
  task load_edge_table(int unsigned kind, bit phase);
    region_t regions[$];
    ident_t ident = banks[0].idents[0];
    window_t window = make_window(1, 0, 0, ProbePage, FirstOut);
    bit translating = 1'b1;
    repeat (3) regions.push_back(closed_region());
    regions.push_back(env.make_region(LeadOut, LeadOut, 1, 0, 0, 1, 1));
    case (kind)
      0: begin
        translating = phase;
        regions[0] = env.make_region(FirstOut, FirstOut, 1, 0, 0, 1, 0);
        regions[1] = env.make_region(ProbePage, ProbePage, 1, 0, 0, 1, 0);
        regions[2] = env.make_region(LeadPage, LeadPage, 1, 0, 0, 1, 1);
      end
      1: begin
        window.out_base = PAGE_W'(phase ? SecondOut : FirstOut);
        ident.partition_mask[0] = !phase;
        regions[0] = env.make_region(SecondOut, SecondOut, 1, 0, 0, 1, 0);
      end
      default: begin
        window.enable = phase;
        window.out_base = PAGE_W'(SecondOut);
        regions[0] = env.make_region(phase ? SecondOut : FirstOut, phase ? SecondOut : FirstOut,
                                     1, 0, 0, 1, 0);
      end
    endcase
    write_window(0, window);
    write_window(1, make_window(1, 1, 0, LeadPage, LeadOut));
    write_ident(0, ident);
    set_translate(0, translating);
    program_regions(regions);
  endtask

  task xlat_commit_edge();
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request probe;
    arn_tb_request group[$];
    xlat_sample_t samples[$];
    xlat_transfer_t seen[$];
    xlat_outcome_t outcome;
    xlat_outcome_t other;
    log_entry_t expected[$];
    longint unsigned handshake;
    longint unsigned translation;
    longint unsigned access;
    longint unsigned last_old;
    longint unsigned bound;
    longint unsigned first_set;
    int unsigned bank;
    int unsigned differing = 0;
    int offset;
    bit second_pair;
    bit phase;
    bit any_old;
    string label;
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.clear_counts();
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 4;
    end

    for (int kind = 0; kind < EdgeKinds; kind++) begin
      phase = 1'b0;
      load_edge_table(kind, phase);
      commit();
      env.drain();
      env.wait_cycles(IdleDoneLag + 4);
      test.log_write(LogClear, 32'h1);

      for (int round = 0; round < 14; round++) begin
        offset = round % 7 - 3;
        second_pair = round >= 7;
        phase = !phase;
        label = $sformatf("kind %0d round %0d", kind, round);
        load_edge_table(kind, phase);

        // Place the header flit and the COMMIT access cycle
        group.delete();
        if (second_pair) begin
          group.push_back(source.build(OP_READ, LeadPage * PAGE_BYTES + round * 64'h80, 64,
                                       12'h010, 2, 1'b0, 8'd1));
          group.push_back(source.build(OP_READ, LeadPage * PAGE_BYTES + round * 64'h80 + 64'h40, 32,
                                       12'h010, 3, 1'b0, 8'd1));
        end
        probe = source.build(OP_READ, ProbePage * PAGE_BYTES + 64'h800 + round * 64'h40, 64,
                             12'h010, 1, 1'b0, 8'd0);
        group.push_back(probe);
        foreach (group[i]) group[i].timing_slack = 0;
        handshake = env.now() + 12;
        translation = translation_cycle(handshake, second_pair ? 2 : 0);
        access = translation + longint'(offset);
        source.hold_until = handshake;
        source.send(group, 0, 0, second_pair ? 0 : $urandom % SLOTS_PER_FLIT);
        test.wait_until(access - 3);
        commit();
        check(env.apb.last_access_cycle == access, $sformatf(
              "%s: COMMIT access in cycle %0d, wanted %0d", label, env.apb.last_access_cycle,
              access));
        poll_commit_done(group, samples);
        env.drain();
        source.hold_until = 0;
        check(probe.header_cycle == handshake, $sformatf(
              "%s: header flit taken in cycle %0d, wanted %0d", label, probe.header_cycle,
              handshake));

        // Outcome of the table the translation cycle reads
        bank = bank_at(translation);
        outcome = judge(0, probe.hdr, banks[bank]);
        other = judge(0, probe.hdr, banks[banks.size() - 1 - (bank == banks.size() - 1)]);
        if (!same_outcome(outcome, other)) differing++;
        observed(probe, seen);
        check(probe.responded && probe.response.status == denied_status(OP_READ, outcome.reason) &&
              probe.response.reason == outcome.reason, $sformatf(
              "%s: COMMIT %0d cycles after the translation cycle, answered status %0d reason %0d, the %s table gives reason %0d",
              label, offset, probe.response.status, probe.response.reason,
              (bank == banks.size() - 1) ? "new" : "old", outcome.reason));
        if (outcome.permit)
          check(transfers_fit(probe.hdr, outcome.addr, seen), $sformatf(
                "%s: AR%s, expected 0x%0h from the %s table", label, describe_transfers(seen),
                outcome.addr, (bank == banks.size() - 1) ? "new" : "old"));
        else
          check(seen.size() == 0, $sformatf("%s: denied probe reached AXI%s", label,
                                            describe_transfers(seen)));

        // Log entry from the same table
        expected.delete();
        if (!outcome.permit) expected.push_back(outcome_entry(probe, outcome, banks[bank]));
        env.wait_cycles(8);
        pop_expected(label, expected);

        // COMMIT_DONE not before the last old-table response, and in time after it
        any_old = 1'b0;
        last_old = 0;
        foreach (group[i])
          if (old_table(translation_cycle(group[i].header_cycle, group[i].ordinal), access)) begin
            any_old = 1'b1;
            if (group[i].response_cycle > last_old) last_old = group[i].response_cycle;
          end
        bound = any_old ? last_old + DoneLag : access + IdleDoneLag;
        first_set = 0;
        foreach (samples[i]) begin
          if (any_old && samples[i].setup <= last_old)
            check(!samples[i].value, $sformatf(
                  "%s: COMMIT_DONE read set in cycle %0d, the last old-table response left in cycle %0d",
                  label, samples[i].setup, last_old));
          if (samples[i].value && first_set == 0) first_set = samples[i].setup;
        end
        check(first_set != 0 && first_set <= bound + 3, $sformatf(
              "%s: COMMIT_DONE first read set in cycle %0d, due by cycle %0d", label, first_set,
              bound));
        $display("[%0d] %s: %s, COMMIT %0d cycles after the translation cycle, %s table, reason %0d, AXI%s, COMMIT_DONE read set from cycle %0d",
                 env.now(), label, second_pair ? "third header" : "lone header", offset,
                 (bank == banks.size() - 1) ? "new" : "old", probe.response.reason,
                 describe_transfers(seen), first_set);
      end
    end
    check(differing >= EdgeKinds * 14, $sformatf(
          "only %0d of %0d rounds had tables that decide the probe differently", differing,
          EdgeKinds * 14));
  endtask

  // Window and region corners, then ports with and without translation side by side

  // Window 1 lies inside window 2, and window 0 holds the same pages for partition 1
  task corner_table();
    region_t regions[$];
    write_window(0, make_window(1, 1, 4, CornerPage, 64'h300));
    write_window(1, make_window(1, 0, 2, CornerPage + 4, 64'h324));
    write_window(2, make_window(1, 0, 4, CornerPage, 64'h340));

    // Region 1 holds only page 0x349 and outranks region 0 beside it
    regions.push_back(env.make_region(64'h340, 64'h348, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h349, 64'h349, 1, 1, 0, 5, 0));
    regions.push_back(env.make_region(64'h34A, 64'h34F, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h300, 64'h30F, 1, 1, 1, 1, 1));
    regions.push_back(env.make_region(64'h320, 64'h327, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(CornerPage, CornerPage + 15, 1, 0, 0, 1, 0));
    regions.push_back(env.make_region(CornerPage, CornerPage + 15, 1, 0, 0, 1, 1));
    program_regions(regions);
    foreach (env.sources[p]) set_translate(p, p % 2 == 0);
    commit();
  endtask

  function void translated_corner_cases(ref xlat_case_t cases[$]);
    add_case(cases, "straddling read from the last page of a lower window", OP_READ, 64'h807F80,
             256, RSN_NONE, 2, 64'h347F80);
    add_case(cases, "straddling write from the last page of a lower window", OP_WRITE,
             64'h807FC0, 128, RSN_NONE, 2, 64'h347FC0);
    add_case(cases, "same page without a straddle", OP_READ, 64'h807100, 64, RSN_NONE, 1,
             64'h327100);
    add_case(cases, "lower window of another partition", OP_READ, 64'h802040, 64, RSN_NONE, 2,
             64'h342040);
    add_case(cases, "partition of the lower window", OP_READ, 64'h802040, 64, RSN_NONE, 0,
             64'h302040, -1, 1);
    add_case(cases, "straddle from the last page of the partition 1 window", OP_READ, 64'h80FFC0,
             128, RSN_TRANSLATE, -1, 0, -1, 1);
    add_case(cases, "region on the second translated page only", OP_READ, 64'h808FC0, 128,
             RSN_STRADDLE, 2, 64'h348FC0, 1);
    add_case(cases, "store through the larger window", OP_ATOMIC_STORE, 64'h80C008, 8, RSN_NONE, 2,
             64'h34C008);
    add_case(cases, "compare at the upper half through the lower window", OP_ATOMIC_COMPARE,
             64'h806018, 16, RSN_NONE, 1, 64'h326018);
    add_case(cases, "load on a translated page without atomic permission", OP_ATOMIC_LOAD,
             64'h809000, 4, RSN_PERMISSION, 2, 64'h349000, 1);
  endfunction

  // A port without translation reaches the received pages whatever the windows hold
  function void received_corner_cases(ref xlat_case_t cases[$]);
    add_case(cases, "straddling read at the received address", OP_READ, 64'h807F80, 256, RSN_NONE,
             -1, 64'h807F80);
    add_case(cases, "straddling write at the received address", OP_WRITE, 64'h807FC0, 128,
             RSN_PERMISSION, -1, 0, 5);
    add_case(cases, "store at the received address", OP_ATOMIC_STORE, 64'h80C008, 8,
             RSN_PERMISSION, -1, 0, 5);
    add_case(cases, "partition 1 read at the received address", OP_READ, 64'h802040, 64,
             RSN_NONE, -1, 64'h802040, -1, 1);
    add_case(cases, "read across the region 1 page", OP_READ, 64'h808FC0, 128, RSN_NONE, -1,
             64'h808FC0);
    add_case(cases, "page that no window or region holds", OP_READ, 64'h810000, 64, RSN_NO_MATCH,
             -1, 0);
  endfunction

  // Random traffic with translation on the even ports only, every violation matched to its entry
  task mixed_traffic();
    region_t regions[$];
    ident_t ident;
    arn_tb_request in_order[NUM_PORTS][$];
    arn_tb_request req;
    xlat_outcome_t outcome;
    log_entry_t entry;
    log_entry_t expected;
    bit [31:0] count;
    int unsigned used[NUM_PORTS];
    int unsigned permitted_writes[NUM_PORTS];
    int unsigned permitted_reads[NUM_PORTS];
    int unsigned permission_denials[NUM_PORTS];
    int unsigned window_entries[NUM_PORTS];
    int unsigned total = 0;
    int unsigned from;
    int unsigned differing;

    // Load the layout, open the out pages and only reads on the received pages
    make_layout(GapPages);
    program_layout();
    regions.push_back(env.make_region(OutPage, OutPage + Variants * InPages - 1, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(InPage, InPage + InPages - 1, 1, 0, 0, 1, 0));
    program_regions(regions);
    ident = '0;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    foreach (env.sources[p]) begin
      write_ident(p, ident);
      set_translate(p, p % 2 == 0);
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012, 12'hC00};
      env.sources[p].straddle_percent = 10;
    end
    commit();
    env.drain();
    test.log_write(LogClear, 32'h1);

    // Run the traffic
    $display("[%0d] %0d requests a port, translation on ports 0 and 2 only", env.now(),
             MixedRequests);
    from = env.sb.history.size();
    test.run_traffic(MixedRequests, test.all_ports);
    env.drain();
    env.wait_cycles(8);
    check_tables(name, from, differing);

    // Count the outcomes that tell the two kinds of port apart
    foreach (used[p]) begin
      used[p] = 0;
      permitted_writes[p] = 0;
      permitted_reads[p] = 0;
      permission_denials[p] = 0;
      window_entries[p] = 0;
    end
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded) continue;
      if (req.response.status == ST_OK && req.hdr.opcode != OP_READ) permitted_writes[req.port]++;
      if (req.response.status == ST_OK && req.hdr.opcode == OP_READ) permitted_reads[req.port]++;
      if (req.response.reason == RSN_PERMISSION) permission_denials[req.port]++;
      if (req.response.status inside {ST_POISON, ST_FAULT}) begin
        in_order[req.port].push_back(req);
        total++;
      end
    end
    foreach (env.sources[p]) begin
      $display("port %0d: %0d writes and atomics permitted, %0d reads permitted, %0d PERMISSION denials",
               p, permitted_writes[p], permitted_reads[p], permission_denials[p]);
      if (p % 2 == 0)
        check(permitted_writes[p] != 0 && permission_denials[p] == 0, $sformatf(
              "port %0d translates, yet %0d writes were permitted and %0d denied PERMISSION", p,
              permitted_writes[p], permission_denials[p]));
      else
        check(permitted_writes[p] == 0 && permission_denials[p] != 0 && permitted_reads[p] != 0,
              $sformatf(
              "port %0d passes addresses unchanged, yet %0d writes were permitted, %0d denied PERMISSION and %0d reads permitted",
              p, permitted_writes[p], permission_denials[p], permitted_reads[p]));
    end

    // Pop every entry and compare it with the next violation of its port
    test.log_read(LogCount, count);
    check(count == total && total < LOG_DEPTH, $sformatf(
          "LOG_COUNT %0d, expected %0d violations", count, total));
    $display("[%0d] popping %0d entries", env.now(), count);
    for (int i = 0; i < count; i++) begin
      read_entry(LogEntryLow, LogEntryHigh, entry);
      test.log_write(LogPop, 32'h1);
      if (used[entry.port] >= in_order[entry.port].size()) begin
        report_error($sformatf("entry %0d (%s) beyond the %0d violations of its port", i,
                               describe_entry(entry), in_order[entry.port].size()));
        continue;
      end
      req = in_order[entry.port][used[entry.port]++];
      if (req.malformed != RSN_NONE) begin
        expected = make_entry(req, req.malformed, -1, -1, 0);
      end else begin
        outcome = judge(req.port, req.hdr, banks[$]);
        expected = outcome_entry(req, outcome, banks[$]);
      end
      if (expected.window_hit) window_entries[entry.port]++;
      check(entry == expected, $sformatf("entry %0d is %s, expected %s", i, describe_entry(entry),
                                         describe_entry(expected)));
    end
    foreach (env.sources[p]) begin
      $display("port %0d: %0d entries, %0d of them with a window", p, used[p], window_entries[p]);
      check((p % 2 == 0) == (window_entries[p] != 0), $sformatf(
            "port %0d: %0d entries with a window", p, window_entries[p]));
    end
  endtask

  task xlat_corners();
    xlat_case_t translated_cases[$];
    xlat_case_t received_cases[$];
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.clear_counts();
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 4;
    end

    // Send the directed cases on every port
    corner_table();
    translated_corner_cases(translated_cases);
    received_corner_cases(received_cases);
    foreach (env.sources[p]) begin
      $display("[%0d] port %0d: %0d corner cases, translation %s", env.now(), p,
               (p % 2 == 0) ? translated_cases.size() : received_cases.size(),
               (p % 2 == 0) ? string'("on") : string'("off"));
      if (p % 2 == 0) run_cases(p, translated_cases, 1'b1);
      else run_cases(p, received_cases, 1'b0);
    end

    mixed_traffic();
  endtask
endclass
