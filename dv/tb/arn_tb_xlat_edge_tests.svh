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

  function new(arn_tb_test owner);
    super.new(owner);
  endfunction

  static task run_edge_test(arn_tb_test owner, string test_name, output bit found);
    arn_tb_xlat_edge_tests tests;
    found = 1'b1;
    case (test_name)
      "xlat_stage_timing", "xlat_commit_edge": begin
        tests = new(owner);
        tests.start_monitors();
        if (test_name == "xlat_stage_timing") tests.xlat_stage_timing();
        else tests.xlat_commit_edge();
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

    // Compare the fault figures of the two configurations
    foreach (env.sources[p]) begin
      check(figures[0][p].size() == figures[1][p].size(), $sformatf(
            "port %0d: %0d fault figures without translation, %0d with it", p,
            figures[0][p].size(), figures[1][p].size()));
      foreach (figures[0][p][i])
        if (i < figures[1][p].size())
          check(figures[0][p][i] == figures[1][p][i], $sformatf(
                "port %0d: fault %0d valid after %0d cycles without translation, %0d with it", p,
                i, figures[0][p][i], figures[1][p][i]));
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
        check(reason == RSN_NONE, $sformatf("lone request in slot %0d is denied %0d by the table",
                                            slot, reason));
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

  // Entry the log must hold for a denied outcome under a bank
  function log_entry_t outcome_entry(arn_tb_request req, xlat_outcome_t outcome,
                                     arn_tb_xlat_bank bank);
    longint unsigned page = outcome.page;
    if (bank.translate_enable[req.port] && !outcome.window_hit) page = 0;
    return make_entry(req, outcome.reason, outcome.region_hit ? int'(outcome.region) : -1,
                      outcome.window_hit ? int'(outcome.window) : -1, page);
  endfunction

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
endclass
