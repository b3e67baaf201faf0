// Top-level tests

class arn_tb_test;
  arn_tb_env env;
  string name;
  int unsigned seed;
  longint unsigned max_cycles;
  bit all_ports[NUM_PORTS] = '{1, 1, 1, 1};
  bit port_zero[NUM_PORTS] = '{1, 0, 0, 0};

  // Cleared by tests that send no request
  bit expect_responses = 1'b1;

  function new(int unsigned num_regions, int unsigned num_tags,
               int unsigned num_windows = NUM_WINDOWS);
    env = new(num_regions, num_tags, num_windows);
  endfunction

  task run();
    if (!$value$plusargs("test=%s", name)) name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 400000;
    void'($urandom(seed));
    $display("test %s, seed %0d, %0d regions, %0d windows, %0d tags", name, seed, env.num_regions,
             env.model.num_windows, env.num_tags);

    // Watchdog
    fork
      begin
        env.wait_cycles(max_cycles);
        report_error($sformatf("watchdog: test %s still running after %0d cycles", name,
                               max_cycles));
        finish();
      end
    join_none

    env.start();
    env.reset_dut(4);
    env.wait_cycles(2);

    case (name)
      "smoke": smoke();
      "all_ports": all_ports_test();
      "xlat_ports": xlat_ports();
      "random": random_test();
      "stress": stress();
      "overlap_equal_priority": overlap_equal_priority();
      "straddle_write": straddle_write();
      "denied_between": denied_between();
      "commit_inflight": commit_inflight();
      "two_commits": two_commits();
      "commit_sweep": commit_sweep();
      "aw_backpressure": aw_backpressure();
      "fault_bypass": fault_bypass(1'b0);
      "fault_bypass_same_set": fault_bypass(1'b1);
      "equal_tags": equal_tags();
      "compare_sizes": compare_sizes();
      "commit_done_overlap": commit_done_overlap();
      "aw_waits_data": aw_waits_data();
      "reset_mid": reset_mid();
      "latency": latency();
      "registers": begin
        expect_responses = 1'b0;
        registers();
      end
      "full_set_fault": full_set(1'b1);
      "full_set_permitted": full_set(1'b0);
      "list_reuse_race": list_reuse_race();
      "same_cycle_pair": same_cycle_pair();
      "commit_refused": commit_refused();
      "aw_before_w_fabric": aw_before_w_fabric();
      "tracker_collisions": tracker_collisions();
      "throughput": throughput();
      "xlat_windows", "xlat_commit", "xlat_latency", "xlat_throughput", "xlat_flood", "xlat_log",
          "xlat_reset":
      arn_tb_xlat_tests::run_test(this, name);
      default: begin
        bit found;
        run_intake_test(name, found);
        if (!found) run_log_test(name, found);
        if (!found) run_reg_test(name, found);
        if (!found) run_order_test(name, found);
        if (!found) run_gap_test(name, found);
        if (!found) run_stall_test(name, found);
        if (!found) arn_tb_xlat_edge_tests::run_edge_test(this, name, found);
        if (!found) arn_tb_rate_tests::run_rate_test(this, name, found);
        if (!found) arn_tb_rate_perf_tests::run_rate_test(this, name, found);
        if (!found) report_error($sformatf("unknown test %s", name));
      end
    endcase

    env.drain();

    // Every accepted flit returns its credit, and nothing arrives after the last response
    env.wait_cycles(20);
    foreach (env.sources[p])
      check(env.sources[p].credits == RX_DEPTH, $sformatf(
            "port %0d: link holds %0d of %0d credits at the end", p, env.sources[p].credits,
            RX_DEPTH));
    env.sb.final_check();
    env.stats_model.final_check();
    env.rate_model.final_check();
    env.report_progress("done");
    finish();
  endtask

  function void finish();
    check(env.sb.responses_checked != 0 || !expect_responses, "test checked no response");
    $display("%0d passed, %0d failed", checks_passed, checks_failed);
    if (checks_failed != 0) $fatal(1, "test %s failed", name);
    $finish;
  endfunction

  // A permissive table over the default traffic pages
  task open_table();
    region_t regions[$];
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
  endtask

  task wait_traffic(bit ports[NUM_PORTS], int unsigned limit = 300000);
    bit busy = 1'b1;
    int unsigned waited = 0;
    while (busy && waited < limit) begin
      env.wait_cycles(1000);
      waited += 1000;
      env.report_progress(name);
      busy = 1'b0;
      foreach (ports[p]) if (ports[p] && env.sources[p].requests_sent < target[p]) busy = 1'b1;
    end
  endtask

  int unsigned target[NUM_PORTS];

  task run_traffic(int unsigned count, bit ports[NUM_PORTS]);
    foreach (target[p]) target[p] = env.sources[p].requests_sent + (ports[p] ? count : 0);
    env.traffic(count, ports);
    wait_traffic(ports);
  endtask

  // One port end to end
  task smoke();
    open_table();
    env.sources[0].malformed_weight = 5;
    run_traffic(300, port_zero);
  endtask

  task all_ports_test();
    open_table();
    run_traffic(400, all_ports);
  endtask

  // Translation enables of ports 0 to 3 in the two phases of xlat_ports. Each port has its own
  // pair, so a port that reads another port's enable is answered differently in some phase.
  bit xlat_port_enables[2][NUM_PORTS] = '{'{1, 1, 0, 0}, '{1, 0, 1, 0}};

  // Identity ranges of xlat_ports over the sources 0x010, 0x110, 0x210 and 0x310
  bit [SRC_W-1:0] xlat_port_low[NUM_PORTS] = '{12'h000, 12'h100, 12'h000, 12'h200};
  bit [SRC_W-1:0] xlat_port_high[NUM_PORTS] = '{12'h2FF, 12'h3FF, 12'h1FF, 12'h3FF};

  // Decision of a request had its port read the enable or the identity of another port
  function decision_t borrowed_decision(arn_tb_request req, int unsigned version,
                                        int unsigned other, bit borrow_enable);
    arn_tb_table borrowed = env.model.versions[version].copy();
    decision_t result;
    if (borrow_enable) borrowed.translate_enable[req.port] = borrowed.translate_enable[other];
    else borrowed.idents[req.port] = borrowed.idents[other];
    env.model.versions.push_back(borrowed);
    result = env.model.decide(req, env.model.latest_version());
    void'(env.model.versions.pop_back());
    return result;
  endfunction

  // Same response status and reason, and the same fabric page when permitted
  function bit same_answer(decision_t a, decision_t b);
    return a.permit == b.permit && a.reason == b.reason && (!a.permit || a.page == b.page);
  endfunction

  // Whether the ports showed the given decision, by the response status and reason and, when
  // permitted, by the page of the first AR or AW
  function bit answer_shows(arn_tb_request req, decision_t decision);
    bit permitted = req.response.status inside {ST_OK, ST_FABRIC_ERROR};
    if (!req.responded || permitted != decision.permit) return 1'b0;
    if (permitted) return req.bursts_issued != 0 && req.fabric_page == decision.page;
    return req.bursts_issued == 0 && req.response.reason == decision.reason;
  endfunction

  function string describe_answer(arn_tb_request req);
    if (req.bursts_issued == 0)
      return $sformatf("status %0d reason %0d with no AR or AW matched to it",
                       req.response.status, req.response.reason);
    return $sformatf("status %0d reason %0d at page 0x%0h", req.response.status,
                     req.response.reason, req.fabric_page);
  endfunction

  function string describe_decision(decision_t decision);
    if (decision.permit) return $sformatf("a permit at page 0x%0h", decision.page);
    return $sformatf("reason %0d", decision.reason);
  endfunction

  // Every port with its own identity and translation enable under windows over part of the
  // traffic pages, so that any port reading another port's select is answered differently
  task xlat_ports();
    region_t regions[$];
    ident_t ident;
    window_t window;
    decision_t decision;
    decision_t borrowed;
    arn_tb_request req;
    string borrowed_from;
    string select_name[2] = '{"enable", "identity"};
    int unsigned version;
    bit shown;
    int unsigned translated[NUM_PORTS];
    int unsigned untranslated[NUM_PORTS];
    int unsigned misses[NUM_PORTS];
    int unsigned barred[NUM_PORTS];
    int unsigned enable_exposed[NUM_PORTS][NUM_PORTS];
    int unsigned ident_exposed[NUM_PORTS][NUM_PORTS];
    longint unsigned in_pages[4] = '{64'h100, 64'h118, 64'h120, 64'h130};
    longint unsigned out_pages[4] = '{64'h2000, 64'h2040, 64'h2080, 64'h2100};
    int unsigned sizes[4] = '{4, 3, 5, 2};
    bit [PART_W-1:0] window_partitions[4] = '{8'd0, 8'd0, 8'd1, 8'd0};

    // Program windows over part of the traffic pages
    foreach (in_pages[w]) begin
      window = '0;
      window.enable = 1'b1;
      window.partition = window_partitions[w];
      window.size = WINDOW_SIZE_W'(sizes[w]);
      window.in_base = PAGE_W'(in_pages[w]);
      window.out_base = PAGE_W'(out_pages[w]);
      env.apb.write_window(w, window);
    end

    // Permit translated pages, and only reads of received pages in partition 0
    regions.push_back(env.make_region(64'h2000, 64'h21FF, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h2000, 64'h21FF, 1, 1, 1, 1, 1));
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 0, 0, 1, 0));
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 0, 1, 1));
    regions.push_back(env.make_region(64'h2040, 64'h2047, 1, 0, 0, 2, 0));
    env.program_regions(regions);

    // Give each port its own identity
    foreach (env.sources[p]) begin
      ident.source_low = xlat_port_low[p];
      ident.source_high = xlat_port_high[p];
      ident.partition_mask = '1;
      ident.partition_mask[1] = (p != 3);
      env.apb.write_ident(p, ident);
    end

    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h110, 12'h210, 12'h310};
      env.sources[p].partitions = '{8'd0, 8'd0, 8'd1};
      env.sources[p].num_streams = 8;
      env.sources[p].straddle_percent = 10;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 20;
    end

    // Run each phase of enables on every port
    foreach (xlat_port_enables[phase]) begin
      foreach (env.sources[p]) env.apb.write_translate(p, xlat_port_enables[phase][p]);
      env.commit();
      $display("[%0d] xlat_ports phase %0d: translation enables %0d%0d%0d%0d on ports 0 to 3",
               env.now(), phase, xlat_port_enables[phase][0], xlat_port_enables[phase][1],
               xlat_port_enables[phase][2], xlat_port_enables[phase][3]);
      run_traffic(150, all_ports);
      env.drain();
    end

    // Compare every answer at the ports with the model under its own port's selects
    foreach (translated[p]) begin
      translated[p] = 0;
      untranslated[p] = 0;
      misses[p] = 0;
      barred[p] = 0;
      foreach (enable_exposed[p][q]) begin
        enable_exposed[p][q] = 0;
        ident_exposed[p][q] = 0;
      end
    end
    foreach (env.sb.history[i]) begin
      req = env.sb.history[i];
      if (!req.responded || req.malformed != RSN_NONE) continue;
      version = env.model.version_at(req.xlat_cycle);
      if (env.model.version_at(req.response_cycle) != version) begin
        report_error($sformatf("xlat_ports: %s was in flight across a commit", req.describe()));
        continue;
      end
      decision = env.sb.decision(req, version);
      shown = answer_shows(req, decision);

      // Name the selects of other ports whose answer the port gave instead
      borrowed_from = "";
      foreach (env.sources[q]) begin
        if (q == req.port) continue;
        for (int kind = 0; kind < 2; kind++) begin
          borrowed = borrowed_decision(req, version, q, kind == 0);
          if (same_answer(decision, borrowed)) continue;
          if (shown && kind == 0) enable_exposed[req.port][q]++;
          if (shown && kind == 1) ident_exposed[req.port][q]++;
          if (!shown && answer_shows(req, borrowed))
            borrowed_from = {borrowed_from, (borrowed_from == "") ? "" : " or",
                             $sformatf(" the %s of port %0d", select_name[kind], q)};
        end
      end
      if (borrowed_from != "") borrowed_from = {", as if the port read", borrowed_from};
      check(shown, $sformatf("xlat_ports: %s answered %s, the model gives %s%s", req.describe(),
                             describe_answer(req), describe_decision(decision), borrowed_from));
      if (!shown) continue;

      // Count the outcomes seen
      if (decision.permit && decision.window_hit) translated[req.port]++;
      if (decision.permit && !decision.translating) untranslated[req.port]++;
      if (decision.reason == RSN_TRANSLATE) misses[req.port]++;
      if (decision.reason inside {RSN_SOURCE, RSN_PARTITION}) barred[req.port]++;
    end

    // Require the stimulus to reach every outcome and every borrowed select. These counts only
    // show that the cases occurred, so a zero fails the test but a count adds no passed check.
    foreach (env.sources[p]) begin
      $display("xlat_ports: port %0d, answers as the model: %0d permitted through a window, %0d permitted untranslated, %0d TRANSLATE, %0d SOURCE or PARTITION",
               p, translated[p], untranslated[p], misses[p], barred[p]);
      $display("xlat_ports: port %0d, answers that the enable of ports 0 to 3 would change %0d %0d %0d %0d, the identity %0d %0d %0d %0d",
               p, enable_exposed[p][0], enable_exposed[p][1], enable_exposed[p][2],
               enable_exposed[p][3], ident_exposed[p][0], ident_exposed[p][1],
               ident_exposed[p][2], ident_exposed[p][3]);
      if ((xlat_port_enables[0][p] || xlat_port_enables[1][p]) &&
          (translated[p] == 0 || misses[p] == 0))
        report_error($sformatf(
                     "xlat_ports: port %0d translates but showed no window hit or no miss", p));
      if ((!xlat_port_enables[0][p] || !xlat_port_enables[1][p]) && untranslated[p] == 0)
        report_error($sformatf(
                     "xlat_ports: port %0d has translation off but showed no untranslated permit",
                     p));
      if (barred[p] == 0)
        report_error($sformatf("xlat_ports: port %0d showed no SOURCE or PARTITION denial", p));
      foreach (env.sources[q]) begin
        if (q == p) continue;
        if (enable_exposed[p][q] == 0)
          report_error($sformatf(
                       "xlat_ports: no answer of port %0d would change with the enable of port %0d",
                       p, q));
        if (ident_exposed[p][q] == 0)
          report_error($sformatf(
                       "xlat_ports: no answer of port %0d would change with the identity of port %0d",
                       p, q));
      end
    end
  endtask

  // Random table over pages 0x100 to 0x13F with overlaps, gaps and restricted identities
  task random_table(output region_t regions[$]);
    longint unsigned base;
    regions.delete();
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0));
    for (int r = 1; r < 14; r++) begin
      base = 64'h100 + $urandom % 64;
      regions.push_back(env.make_region(
                        base, base + $urandom % 6, chance(70), chance(60), chance(60),
                        $urandom % 4, $urandom % 3, chance(70) ? 12'h000 : 12'h010,
                        chance(70) ? 12'hFFF : 12'h011));
    end
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 0, 1, 1, 1));
  endtask

  task random_test();
    region_t regions[$];
    ident_t ident;
    random_table(regions);
    env.program_regions(regions);
    ident.source_low = 12'h000;
    ident.source_high = 12'h7FF;
    ident.partition_mask = '1;
    ident.partition_mask[2] = 1'b0;
    env.apb.write_ident(3, ident);
    env.commit();

    env.set_backpressure(70);
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h123, 12'h800};
      env.sources[p].partitions = '{8'd0, 8'd1, 8'd2};
      env.sources[p].num_streams = 8;
      env.sources[p].unordered_percent = 15;
      env.sources[p].malformed_weight = 8;
      env.sources[p].repeat_rtag_percent = 5;
      env.sources[p].idle_percent = 10;
      env.memories[p].error_percent = 4;
      env.memories[p].latency_mean = 60;
    end

    // Churn the table at a quarter, half and three quarters of the traffic. The traffic takes
    // only a few thousand cycles, so a fixed wait would let it end before the first commit.
    fork
      begin
        for (int quarter = 1; quarter <= 3; quarter++) begin
          while (sent_total() < quarter * NUM_PORTS * 1500 / 4) env.wait_cycles(10);
          regions[1 + $urandom % 13].perm_write ^= 1'b1;
          regions[1 + $urandom % 13].priority_level = $urandom % 4;
          env.program_regions(regions);
          env.commit();
          churned++;
          $display("[%0d] committed a changed table", env.now());
        end
      end
    join_none
    run_traffic(1500, all_ports);
    for (int waited = 0; waited < 2000 && churned < 3; waited++) env.wait_cycles(1);
    check(churned == 3, $sformatf("%0d of 3 table changes committed during the traffic", churned));
    check_repeated_tags();
  endtask

  // Report the requests sent under the tag of an outstanding one of their source
  function void check_repeated_tags();
    $display("[%0d] %0d requests repeated the tag of an outstanding request", env.now(),
             env.sb.tags_repeated);
    check(env.sb.tags_repeated != 0, "no request repeated the tag of an outstanding request");
  endfunction

  int unsigned churned;

  function int unsigned sent_total();
    int unsigned total = 0;
    foreach (env.sources[p]) total += env.sources[p].requests_sent;
    return total;
  endfunction

  // Many keys, long fabric latency and slow response links, so tags, lines, fault slots and
  // order-list ways run out at small sizes
  task stress();
    region_t regions[$];
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h120, 64'h12F, 1, 0, 0, 2, 0));
    env.program_regions(regions);
    env.commit();
    env.set_backpressure(60);
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012, 12'h013, 12'h110, 12'h210, 12'h310,
                                 12'h410};
      env.sources[p].partitions = '{8'd0, 8'd0, 8'd0, 8'd1};
      env.sources[p].num_streams = 64;
      env.sources[p].unordered_percent = 10;
      env.sources[p].malformed_weight = 10;
      env.sources[p].repeat_rtag_percent = 5;
      env.sources[p].max_outstanding = 3000;
      env.memories[p].latency_mean = 300;
      env.memories[p].error_percent = 2;
      env.memories[p].exokay_percent = 5;
      env.sinks[p].ready_percent = 40;
    end
    run_traffic(2500, all_ports);
    check_repeated_tags();
  endtask

  // Equal priorities, the lower index wins
  task overlap_equal_priority();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request req;
    int unsigned sent = 0;
    int unsigned matched = 0;
    arn_tb_request all_sent[$];

    // Region 0 would deny everything if a disabled region could win a tie
    regions.push_back(env.make_region(64'h200, 64'h20F, 0, 0, 0, 4));
    regions[0].enable = 1'b0;
    regions.push_back(env.make_region(64'h200, 64'h20F, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h204, 64'h20B, 1, 0, 0, 4));
    regions.push_back(env.make_region(64'h208, 64'h20F, 1, 1, 1, 4));
    regions.push_back(env.make_region(64'h206, 64'h209, 0, 1, 1, 4));
    env.program_regions(regions);
    env.commit();

    // Region 1 wins pages 0x200-0x203 over the disabled region 0
    for (int i = 0; i < 16; i++) begin
      req = source.build(i % 2 ? OP_WRITE : OP_READ, 64'h200000 + i * 64'h300, 64);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      all_sent.push_back(req);
    end

    // Region 2 wins the overlap with region 3 (pages 0x208-0x20B) and refuses writes
    for (int i = 0; i < 40; i++) begin
      req = source.build(OP_WRITE, 64'h208000 + i * 64'h100 + ($urandom % 64), 64);
      req.expected_reason = RSN_PERMISSION;
      source.send('{req});
      all_sent.push_back(req);
      req = source.build(OP_READ, 64'h208000 + i * 64'h100 + 64'h80 + ($urandom % 64), 64);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      all_sent.push_back(req);
    end

    // Region 2 still wins where regions 2, 3 and 4 hit (pages 0x208-0x209)
    for (int i = 0; i < 20; i++) begin
      req = source.build(OP_READ, 64'h208000 + i * 64'h100, 32);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      all_sent.push_back(req);
      req = source.build(OP_ATOMIC_SWAP, 64'h209000 + i * 64'h80, 8);
      req.expected_reason = RSN_PERMISSION;
      source.send('{req});
      all_sent.push_back(req);
    end

    // Region 2 wins by index over region 4 on pages 0x206-0x207
    for (int i = 0; i < 20; i++) begin
      req = source.build(OP_READ, 64'h206000 + i * 64'h80, 16);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      all_sent.push_back(req);
    end
    env.drain();

    // Count the answers that carried the expected reason
    foreach (all_sent[i]) begin
      sent++;
      if (all_sent[i].responded && all_sent[i].response.reason == all_sent[i].expected_reason)
        matched++;
    end
    $display("overlap_equal_priority: %0d of %0d requests answered with the expected reason",
             matched, sent);
    check(sent == 156 && matched == sent, $sformatf(
          "%0d of %0d overlap requests answered with the expected reason", matched, sent));
  endtask

  // Writes across a page boundary
  function bit crosses_page(arn_tb_request req);
    return (req.hdr.addr + req.hdr.length - 1) / PAGE_BYTES != req.hdr.addr / PAGE_BYTES;
  endfunction

  task straddle_write();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request req;
    arn_tb_request straddles[$];
    int unsigned permitted = 0;
    int unsigned denied = 0;
    regions.push_back(env.make_region(64'h300, 64'h301, 1, 1, 1));
    regions.push_back(env.make_region(64'h310, 64'h310, 1, 1, 1, 2));
    regions.push_back(env.make_region(64'h311, 64'h311, 1, 1, 1, 2));
    regions.push_back(env.make_region(64'h320, 64'h320, 1, 1, 1, 2));
    env.program_regions(regions);
    env.commit();

    // Send writes that one region covers on both pages
    for (int i = 0; i < 16; i++) begin
      req = source.build(OP_WRITE, 64'h301000 - 1 - i * 16, 32 + i * 14);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      straddles.push_back(req);
    end
    req = source.build(OP_WRITE, 64'h301000 - 129, 256);
    req.expected_reason = RSN_NONE;
    source.send('{req});
    straddles.push_back(req);
    req = source.build(OP_WRITE, 64'h301000 - 1, 256);
    req.expected_reason = RSN_NONE;
    source.send('{req});
    straddles.push_back(req);

    // The winner covers only the first page
    for (int i = 0; i < 8; i++) begin
      req = source.build(OP_WRITE, 64'h311000 - 64 + i, 128);
      req.expected_reason = RSN_STRADDLE;
      source.send('{req});
      straddles.push_back(req);
    end

    // The winner covers only the second page
    req = source.build(OP_WRITE, 64'h310000 - 64, 128);
    req.expected_reason = RSN_STRADDLE;
    source.send('{req});
    straddles.push_back(req);

    // Nothing covers the second page
    req = source.build(OP_WRITE, 64'h321000 - 100, 200);
    req.expected_reason = RSN_STRADDLE;
    source.send('{req});
    straddles.push_back(req);

    // Read everything back through the straddles
    env.drain();
    for (int i = 0; i < 8; i++) begin
      req = source.build(OP_READ, 64'h301000 - 200 + i * 8, 256);
      req.expected_reason = RSN_NONE;
      source.send('{req});
      straddles.push_back(req);
    end
    req = source.build(OP_READ, 64'h311000 - 64, 128);
    req.expected_reason = RSN_STRADDLE;
    source.send('{req});
    straddles.push_back(req);
    env.drain();

    // Every request crossed a page, and each permitted one took two bursts
    foreach (straddles[i]) begin
      check(crosses_page(straddles[i]), $sformatf("%s does not cross a page",
                                                  straddles[i].describe()));
      if (straddles[i].responded && straddles[i].response.status == ST_OK) begin
        permitted++;
        check(straddles[i].bursts_issued == 2, $sformatf("%s took %0d bursts, expected 2",
                                                         straddles[i].describe(),
                                                         straddles[i].bursts_issued));
      end else if (straddles[i].responded && straddles[i].response.reason == RSN_STRADDLE) begin
        denied++;
      end
    end
    $display("straddle_write: %0d straddles permitted in two bursts, %0d denied with STRADDLE",
             permitted, denied);
    check(permitted == 26 && denied == 11, $sformatf(
          "%0d straddles permitted and %0d denied, expected 26 and 11", permitted, denied));
  endtask

  // A denied header between two permitted ones of one ordered stream
  task denied_between();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request first;
    arn_tb_request denied;
    arn_tb_request last;
    int unsigned held = 0;
    int unsigned slow_delay = 200;
    regions.push_back(env.make_region(64'h100, 64'h10F, 1, 0, 0));
    regions.push_back(env.make_region(64'h110, 64'h11F, 1, 1, 1));
    env.program_regions(regions);
    env.commit();

    for (int i = 0; i < 20; i++) begin
      first = source.build(OP_READ, 64'h100000 + i * 64'h400, 200, 12'h010, 3);
      env.memories[0].extra_latency[first.hdr.addr] = slow_delay;
      first.expected_reason = RSN_NONE;
      if (i % 2 == 0) denied = source.build(OP_WRITE, 64'h101000 + i * 64'h200, 130, 12'h010, 3);
      else denied = source.build(OP_READ, 64'h200000 + i * 64'h200, 130, 12'h010, 3);
      denied.expected_reason = (i % 2 == 0) ? RSN_PERMISSION : RSN_NO_MATCH;
      last = source.build(OP_WRITE, 64'h110000 + i * 64'h200, 64, 12'h010, 3);
      last.expected_reason = RSN_NONE;
      source.send('{first, denied, last}, 0, 0, i % 2);
      env.drain();
      check(first.response_cycle <= denied.response_cycle &&
            denied.response_cycle <= last.response_cycle,
            $sformatf("round %0d: responses left out of order", i));

      // Check that one flit carried all three and the slow read held the denied one back
      check(first.header_cycle == denied.header_cycle && denied.header_cycle == last.header_cycle,
            $sformatf("round %0d: headers taken at %0d, %0d and %0d, not in one flit", i,
                      first.header_cycle, denied.header_cycle, last.header_cycle));
      check(first.response_cycle >= first.header_cycle + slow_delay, $sformatf(
            "round %0d: slow read answered %0d cycles after the flit, before its fabric delay",
            i, first.response_cycle - first.header_cycle));
      held++;
    end
    $display("denied_between: %0d denied headers held behind a slow read of their stream", held);
  endtask

  // Every tag of port 0 in flight across a commit
  task commit_inflight();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request probe;
    arn_tb_request old_reads[$];
    bit done;
    int unsigned in_flight = env.num_tags;
    int unsigned at_commit;
    longint unsigned access;
    longint unsigned irq_rise = 0;
    longint unsigned last_retired = 0;
    longint unsigned done_cycle;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.apb.write(REG_IRQ_ENABLE, 32'h8);
    env.model.irq_enable = 4'h8;

    env.memories[0].latency_min = 3000;
    env.memories[0].latency_mean = 200;
    for (int i = 0; i < in_flight; i++) begin
      requests.push_back(source.build(OP_READ, 64'h100000 + i * 64'h80, 64));
      old_reads.push_back(requests[$]);
      if (requests.size() == 4) begin
        source.send(requests);
        requests.delete();
      end
    end
    if (requests.size() != 0) source.send(requests);
    while (env.memories[0].ar_count < in_flight) env.wait_cycles(10);
    $display("[%0d] %0d reads in flight", env.now(), env.sb.outstanding[0]);

    // New table refuses reads
    regions[0] = env.make_region(64'h100, 64'h1FF, 0, 1, 1);
    env.program_regions(regions);
    at_commit = env.sb.outstanding[0];
    env.commit();
    access = env.apb.last_access_cycle;

    // Check that every tag was still in use at the access cycle
    check(at_commit == env.num_tags && env.memories[0].ar_count == env.num_tags, $sformatf(
          "%0d requests outstanding and %0d AR before the commit, expected %0d", at_commit,
          env.memories[0].ar_count, env.num_tags));
    foreach (old_reads[i])
      check(!old_reads[i].responded || old_reads[i].response_cycle > access, $sformatf(
            "%s answered before the COMMIT access at %0d", old_reads[i].describe(), access));

    // Watch irq, which follows COMMIT_DONE by one cycle once the COMMIT has cleared it
    fork
      begin
        while (env.now() < access + 2 || env.cfg.cb.irq) env.wait_cycles(1);
        while (!env.cfg.cb.irq) env.wait_cycles(1);
        irq_rise = env.now();
      end
    join_none
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 5;
    for (int i = 0; i < 16; i++) begin
      probe = source.build(OP_READ, 64'h180000 + i * 64'h80, 64);
      probe.timing_slack = 0;
      probe.expected_reason = RSN_PERMISSION;
      source.send('{probe}, 4);
    end

    // Commit-done stays clear while the old reads are out
    read_and_expect_clear("old reads in flight");
    poll_commit_done(old_reads);
    env.drain();
    env.wait_commit_done("commit_inflight");
    env.wait_cycles(2);
    check(env.cfg.cb.irq, "irq low with COMMIT_DONE set and enabled");

    // Lag of COMMIT_DONE behind the last response header of the old table
    foreach (old_reads[i])
      if (old_reads[i].response_cycle > last_retired) last_retired = old_reads[i].response_cycle;
    done_cycle = irq_rise - 1;
    $display("commit with %0d requests in flight: last old-table response header left at %0d, COMMIT_DONE set from %0d (irq from %0d), %0d cycles later",
             at_commit, last_retired, done_cycle, irq_rise, done_cycle - last_retired);
    check(irq_rise != 0 && done_cycle > last_retired && done_cycle <= last_retired + 24,
          $sformatf("COMMIT_DONE set from cycle %0d, the last old-table response left at %0d",
                    done_cycle, last_retired));
  endtask

  function bit any_pending(arn_tb_request requests[$]);
    foreach (requests[i]) if (!requests[i].responded) return 1'b1;
    return 1'b0;
  endfunction

  task read_and_expect_clear(string label);
    bit done;
    env.read_commit_done(done);
    check(!done, $sformatf("%s: COMMIT_DONE set at cycle %0d", label, env.apb.last_access_cycle));
  endtask

  // The scoreboard checks every set COMMIT_DONE against the requests of older tables
  task poll_commit_done(arn_tb_request requests[$]);
    bit done;
    int unsigned polls = 0;
    int unsigned seen_set = 0;
    while (any_pending(requests)) begin
      env.read_commit_done(done);
      polls++;
      if (done) seen_set++;
      env.wait_cycles(20);
    end
    $display("[%0d] COMMIT_DONE polled %0d times, set in %0d", env.now(), polls, seen_set);
  endtask

  // Two commits 60 cycles apart, each with requests in flight
  task two_commits();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request probe;
    longint unsigned first_commit;
    arn_tb_request old_reads[$];
    arn_tb_request middle_reads[$];
    int unsigned batch = (env.num_tags > 64) ? env.num_tags / 2 - 16 : env.num_tags / 4;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();

    env.memories[0].latency_min = 2500;
    env.memories[0].latency_mean = 100;
    for (int i = 0; i < batch; i++) begin
      requests.push_back(source.build(OP_READ, 64'h100000 + i * 64'h80, 64));
      old_reads.push_back(requests[$]);
      if (requests.size() == 4) begin
        source.send(requests);
        requests.delete();
      end
    end
    while (env.memories[0].ar_count < batch) env.wait_cycles(5);

    // Table A denies writes, table B denies reads
    regions[0] = env.make_region(64'h100, 64'h1FF, 1, 0, 1);
    env.program_regions(regions);
    env.commit();
    first_commit = env.apb.last_access_cycle;

    // The middle epoch is small enough to be decided before the second commit
    env.memories[0].latency_min = 4500;
    for (int i = 0; i < 80; i++) begin
      requests.push_back(source.build(OP_READ, 64'h140000 + i * 64'h80, 64));
      middle_reads.push_back(requests[$]);
      old_reads.push_back(requests[$]);
      if (requests.size() == 4) begin
        source.send(requests);
        requests.delete();
      end
    end
    regions[0] = env.make_region(64'h100, 64'h1FF, 0, 1, 1);
    env.apb.write_region(0, regions[0]);
    while (env.now() < first_commit + 57) env.wait_cycles(1);
    env.commit();
    $display("[%0d] commits at cycles %0d and %0d", env.now(), first_commit,
             env.apb.last_access_cycle);
    foreach (middle_reads[i])
      check(middle_reads[i].xlat_cycle != 0 &&
                middle_reads[i].xlat_cycle <= env.apb.last_access_cycle,
            "a read of the middle epoch was not decided before the second commit");

    // Probes from the access cycle on must see table B
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 5;
    for (int i = 0; i < 8; i++) begin
      probe = source.build(OP_READ, 64'h1C0000 + i * 64'h80, 64);
      probe.timing_slack = 0;
      probe.expected_reason = RSN_PERMISSION;
      source.send('{probe});
      probe = source.build(OP_WRITE, 64'h1C8000 + i * 64'h80, 64);
      probe.timing_slack = 0;
      probe.expected_reason = RSN_NONE;
      source.send('{probe});
    end
    while (any_pending(old_reads)) begin
      read_and_expect_clear("older epochs in flight");
      env.wait_cycles(40);
    end
    $display("[%0d] both older epochs drained", env.now());
    env.drain();
    env.wait_commit_done("two_commits");
  endtask

  // COMMIT in each cycle around a lone request's translation stage
  task commit_sweep();
    region_t table_read[$];
    region_t table_write[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request req;
    int offset;
    bit covered[int];
    bit read_table_active;
    int unsigned slot;
    table_read.push_back(env.make_region(64'h100, 64'h1FF, 1, 0, 0, 3));
    table_read.push_back(env.make_region(64'h100, 64'h1FF, 0, 1, 1, 2));
    table_write.push_back(env.make_region(64'h100, 64'h1FF, 0, 1, 1, 3));
    table_write.push_back(env.make_region(64'h100, 64'h1FF, 1, 0, 0, 2));
    env.program_regions(table_read);
    env.commit();
    read_table_active = 1'b1;

    for (int round = 0; round < 48; round++) begin
      // Shadow gets the other table, the commit lands at a chosen distance from the request
      if (read_table_active) env.program_regions(table_write);
      else env.program_regions(table_read);
      slot = (round % 3 == 2) ? 3 : 0;
      req = source.build(OP_WRITE, 64'h100000 + round * 64'h1000, 64);
      req.timing_slack = 0;
      env.memories[0].extra_latency[req.hdr.addr] = 120;
      fork
        begin
          env.wait_cycles(round % 8);
          source.send('{req}, 0, 0, slot);
        end
        begin
          env.wait_cycles(4);
          env.commit();
        end
      join
      read_table_active = !read_table_active;
      while (req.xlat_cycle == 0) env.wait_cycles(1);
      offset = int'(env.apb.last_access_cycle) - int'(req.xlat_cycle);
      covered[offset] = 1'b1;

      // Commit-done must wait for the lone request when it used the old table
      repeat (6) begin
        if (req.responded) break;
        read_and_record_done();
      end
      env.drain();
      env.wait_commit_done($sformatf("commit_sweep round %0d", round));
      $display("[%0d] round %0d: slot %0d, commit access %0d cycles after the translation cycle, status %0d reason %0d",
               env.now(), round, slot, offset, req.response.status, req.response.reason);
    end
    for (int d = -3; d <= 3; d++)
      check(covered.exists(d), $sformatf("commit_sweep did not cover offset %0d", d));
  endtask

  // The scoreboard checks each set COMMIT_DONE against the requests then outstanding
  task read_and_record_done();
    bit done;
    env.read_commit_done(done);
  endtask

  // AW held off with an atomic heading a stream and two-line reads behind it
  task aw_backpressure();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request atomic_load;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();

    env.memories[0].hold_aw = 1'b1;
    atomic_load = source.build(OP_ATOMIC_LOAD, 64'h1F0008, 8, 12'h010, 5, 1'b0, 0, AMO_UMAX);
    source.send('{atomic_load});
    for (int i = 0; i < 600; i++) begin
      requests.push_back(source.build(OP_READ, 64'h100040 + i * 64'h100, 128, 12'h010, 5));
      if (requests.size() == 4) begin
        source.send(requests);
        requests.delete();
      end
    end
    env.wait_cycles(1000);
    check(env.memories[0].aw_count == 0, "AW handshake while AWREADY was held low");
    $display("[%0d] releasing AW, %0d reads issued, %0d outstanding, %0d read lines held",
             env.now(), env.memories[0].ar_count, env.sb.outstanding[0], env.sb.lines_held[0]);

    // Check that the reads ran out of read lines while the atomic kept its own
    check(env.memories[0].ar_count < 600 && env.sb.lines_held[0] + 2 >= NUM_READ_LINES &&
              env.sb.lines_held[0] < NUM_READ_LINES, $sformatf(
          "%0d reads issued holding %0d of %0d read lines while AW was held",
          env.memories[0].ar_count, env.sb.lines_held[0], NUM_READ_LINES));
    env.memories[0].hold_aw = 1'b0;
    env.drain();
  endtask

  // Denied requests behind a slow read, then one on an idle stream
  task fault_bypass(bit same_set);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request slow;
    arn_tb_request lone;
    bit [SRC_W-1:0] lone_source = same_set ? 12'h014 : 12'h020;
    bit [STREAM_W-1:0] lone_stream = same_set ? 0 : 7;
    int unsigned latency;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    if (same_set)
      check(order_set(12'h010, 1, NUM_ORDER_SETS) == order_set(lone_source, lone_stream,
                                                               NUM_ORDER_SETS),
            "fault_bypass_same_set keys fold to different sets");

    slow = source.build(OP_READ, 64'h100000, 64, 12'h010, 1);
    env.memories[0].extra_latency[slow.hdr.addr] = 4000;
    source.send('{slow});
    for (int i = 0; i < 600; i++) begin
      requests.push_back(source.build(OP_WRITE, 64'h300000 + i * 64'h80, 64, 12'h010, 1));
      requests[$].expected_reason = RSN_NO_MATCH;
      if (requests.size() == 4) begin
        source.send(requests);
        requests.delete();
      end
    end
    // Every flit must have left the receive buffer, so all 600 are decided
    while (!source.idle() || source.credits != RX_DEPTH) env.wait_cycles(1);
    env.wait_cycles(30);
    check(env.sb.outstanding[0] == 601, $sformatf("%0d requests outstanding behind the slow read",
                                                  env.sb.outstanding[0]));

    lone = source.build(OP_WRITE, 64'h380000, 64, lone_source, lone_stream);
    lone.expected_reason = RSN_NO_MATCH;
    source.send('{lone});
    while (lone.xlat_cycle == 0) env.wait_cycles(1);
    while (!lone.responded && env.now() < lone.header_cycle + 200) env.wait_cycles(1);
    latency = lone.response_valid_cycle - lone.header_cycle;
    $display("fault on an idle stream (source 0x%0h stream %0d) answered %0d cycles after its flit",
             lone_source, lone_stream, latency);
    check(lone.responded && latency <= 14, $sformatf(
          "fault on an idle stream took %0d cycles (target 14)", latency));
    check(!slow.responded, "slow read answered before its fabric response");
    env.drain();
  endtask

  // Two sources with the same requester tag and stream
  task equal_tags();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[1];
    arn_tb_request a;
    arn_tb_request b;
    regions.push_back(env.make_region(64'h400, 64'h40F, 1, 1, 1, 1, 0, 12'h020, 12'h020));
    regions.push_back(env.make_region(64'h410, 64'h41F, 1, 1, 1, 1, 0, 12'h021, 12'h021));
    env.program_regions(regions);
    env.commit();
    for (int i = 0; i < 64; i++) begin
      a = source.build(OP_READ, 64'h400000 + i * 64'h100, 128, 12'h020, 9);
      b = source.build(OP_READ, 64'h410000 + i * 64'h100, 128, 12'h021, 9);
      b.hdr.rtag = a.hdr.rtag;
      a.expected_reason = RSN_NONE;
      b.expected_reason = RSN_NONE;
      source.send('{a, b});
      if (i % 8 == 0) begin
        a = source.build(OP_READ, 64'h410000 + i * 64'h100, 64, 12'h020, 9);
        b = source.build(OP_READ, 64'h400000 + i * 64'h100, 64, 12'h021, 9);
        b.hdr.rtag = a.hdr.rtag;
        a.expected_reason = RSN_NO_MATCH;
        b.expected_reason = RSN_NO_MATCH;
        source.send('{b, a});
      end
    end
    env.drain();
  endtask

  // AtomicCompare of every size at both halves of its window, then every store and load op
  task compare_sizes();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[2];
    arn_tb_request req;
    longint unsigned addr;
    longint unsigned line_index;
    line_t current;
    int unsigned size;
    int unsigned half;
    int unsigned offset;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();

    for (int s = 0; s < 5; s++) begin
      size = 2 << s;
      half = size / 2;
      for (int upper = 0; upper < 2; upper++) begin
        for (int match = 0; match < 2; match++) begin
          // Line ends and page ends included
          for (int place = 0; place < 3; place++) begin
            case (place)
              0: offset = 0;
              1: offset = LINE_BYTES - size;
              default: offset = ($urandom % (LINE_BYTES / size)) * size;
            endcase
            addr = 64'h100000 + (s * 12 + upper * 6 + match * 3 + place) * PAGE_BYTES;
            if (place == 1) addr += PAGE_BYTES - LINE_BYTES;
            addr += offset + upper * half;
            req = source.build(OP_ATOMIC_COMPARE, addr, size);
            line_index = (addr & ~longint'(size - 1)) / LINE_BYTES;
            current = env.model.read_line(2, line_index);
            if (match) for (int b = 0; b < half; b++)
              req.data[0][((addr%LINE_BYTES)+b)*8+:8] = current[((addr%LINE_BYTES)+b)*8+:8];
            req.expected_reason = RSN_NONE;
            source.send('{req});
            env.drain();
            req = source.build(OP_READ, line_index * LINE_BYTES, 128);
            source.send('{req});
            env.drain();
          end
        end
      end
    end

    // Every store and load operation at every size
    for (int op = 0; op < 8; op++) begin
      for (int s = 0; s < 4; s++) begin
        size = 1 << s;
        addr = 64'h180000 + (op * 4 + s) * LINE_BYTES + ($urandom % (LINE_BYTES / size)) * size;
        req = source.build(chance(50) ? OP_ATOMIC_LOAD : OP_ATOMIC_STORE, addr, size, 12'h010, 0,
                           1'b0, 0, amo_e'(op));
        source.send('{req});
        env.drain();
        req = source.build(OP_READ, addr & ~longint'(LINE_BYTES - 1), 128);
        source.send('{req});
        env.drain();
      end
    end
  endtask

  // Commit-done across overlapping commits
  task commit_done_overlap();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request first_batch[$];
    int unsigned drained_reads = 0;
    bit done;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.wait_commit_done("first commit with nothing in flight");

    // Commit with old reads in flight, which clears the bit set earlier
    env.memories[0].latency_min = 1500;
    env.memories[0].latency_mean = 50;
    for (int i = 0; i < 64; i++) requests.push_back(source.build(OP_READ, 64'h100000 + i * 64'h80, 64));
    foreach (requests[i]) source.send('{requests[i]});
    while (env.memories[0].ar_count < 64) env.wait_cycles(5);
    env.commit();
    read_and_expect_clear("accepted COMMIT with old reads in flight");

    // A second commit while the first drains, with reads of the middle epoch in flight
    first_batch = requests;
    requests.delete();
    for (int i = 0; i < 64; i++) requests.push_back(source.build(OP_READ, 64'h140000 + i * 64'h80, 64));
    env.memories[0].latency_min = 3000;
    foreach (requests[i]) source.send('{requests[i]});
    while (env.memories[0].ar_count < 128) env.wait_cycles(5);
    env.commit();
    env.memories[0].latency_min = 2;
    read_and_expect_clear("middle epoch still in flight");

    // Poll while the middle epoch is out, counting reads after the first epoch drained. A read
    // counts only when a middle read is still out once it completes, because the last one can
    // leave during the access.
    while (any_pending(requests)) begin
      env.read_commit_done(done);
      if (!any_pending(first_batch) && any_pending(requests)) begin
        drained_reads++;
        check(!done, $sformatf("COMMIT_DONE set at cycle %0d with the middle epoch in flight",
                               env.apb.last_access_cycle));
      end
      env.wait_cycles(20);
    end
    $display("[%0d] COMMIT_DONE read %0d times between the drain of the first epoch and the middle one",
             env.now(), drained_reads);
    check(drained_reads != 0, "no COMMIT_DONE read fell after the first epoch drained");
    env.drain();
    env.wait_commit_done("commit_done_overlap");

    // Software clears the bit, a commit with nothing in flight sets it again
    env.apb.write(REG_IRQ_STATUS, 32'h8);
    read_and_expect_clear("after W1C");
    env.commit();
    env.wait_commit_done("commit with nothing in flight");
  endtask

  // AW of a write waits for its data flits
  task aw_waits_data();
    region_t regions[$];
    arn_tb_request held;
    int unsigned others_before;
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1));
    env.program_regions(regions);
    env.commit();

    held = env.sources[0].build(OP_WRITE, 64'h100040, 256);
    env.sources[0].send('{held}, 0, 500);
    foreach (target[p]) target[p] = env.sources[p].requests_sent + (p != 0 ? 200 : 0);
    env.traffic(200, '{0, 1, 1, 1});
    env.wait_cycles(30);
    others_before = env.memories[1].aw_count + env.memories[2].aw_count + env.memories[3].aw_count;
    env.wait_cycles(400);
    check(env.memories[0].aw_count == 0, "port 0 presented AW before its data flits");
    check(env.memories[1].aw_count + env.memories[2].aw_count + env.memories[3].aw_count >
              others_before, "other ports stopped writing while port 0 waited for data");
    wait_traffic('{0, 1, 1, 1});
    env.drain();
    check(held.axi_valid_cycle > held.data_done_cycle, $sformatf(
          "AWVALID at %0d, last data flit at %0d", held.axi_valid_cycle, held.data_done_cycle));
  endtask

  // Reset in mid-traffic, then a flit and an APB read in the first cycle after it
  task reset_mid();
    arn_tb_request first;
    bit [31:0] value;
    longint unsigned out_of_reset;
    open_table();
    env.set_backpressure(80);
    foreach (target[p]) target[p] = env.sources[p].requests_sent + 100000;
    env.traffic(100000, all_ports);
    env.wait_cycles(2000);
    env.report_progress("before reset");

    // Stop the generators, then drop everything in flight
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b1;
    foreach (env.sources[p])
      check(env.sb.outstanding[p] != 0, $sformatf("port %0d: nothing outstanding at the reset", p));
    env.reset_dut(6);
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b0;
    first = env.sources[0].build(OP_READ, 64'h100000, 64);
    first.expected_reason = RSN_NO_MATCH;
    env.sources[0].send('{first});
    fork
      env.apb.read(REG_ID, value);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    env.wait_cycles(3);
    check(env.apb.last_access_cycle == out_of_reset + 1 && value == ID_VALUE, $sformatf(
          "APB read set up in the first cycle after reset (%0d) completed at %0d with 0x%08h",
          out_of_reset, env.apb.last_access_cycle, value));
    env.wait_cycles(30);
    check(first.responded, "flit sent in the first cycle after reset was not answered");
    check(first.header_cycle == out_of_reset, $sformatf(
          "first flit after reset accepted at cycle %0d, reset ended at %0d", first.header_cycle,
          out_of_reset));
    env.drain();

    env.set_backpressure(80);
    open_table();
    run_traffic(300, all_ports);
  endtask

  // Register map, strobes and read-back
  task registers();
    bit [31:0] value;
    region_t region;
    ident_t ident;
    env.apb.read(REG_ID, value);
    env.apb.read(REG_PARAMS, value);
    env.apb.read(REG_COMMIT, value);
    env.apb.read(REG_TABLE_STATUS, value);
    env.apb.read(REG_IRQ_ENABLE, value);

    // Writes to RO registers are ignored
    env.apb.write(REG_ID, 32'h1234_5678);
    env.apb.write(REG_PARAMS, 32'h1234_5678);
    env.apb.read(REG_ID, value);
    env.apb.read(REG_PARAMS, value);

    // Identity reset values, then random values with random strobes
    for (int p = 0; p < NUM_PORTS; p++) begin
      env.apb.read(REG_IDENT_BASE + 16'(p * 64), value);
      for (int k = 0; k < 8; k++) env.apb.read(REG_IDENT_BASE + 16'(p * 64 + 32 + 4 * k), value);
    end
    for (int i = 0; i < 250; i++) begin
      bit [15:0] addr;
      case ($urandom % 5)
        0: addr = REG_IDENT_BASE + 16'(($urandom % NUM_PORTS) * 64);
        1: addr = REG_IDENT_BASE + 16'(($urandom % NUM_PORTS) * 64 + 32 + 4 * ($urandom % 8));
        2: addr = REG_IDENT_BASE + 16'(($urandom % NUM_PORTS) * 64) + REG_TRANSLATE_OFFSET;
        3: addr = REG_WINDOW_BASE + 16'(($urandom % env.model.num_windows) * 32 + 4 * ($urandom % 5));
        default: addr = REG_REGION_BASE + 16'(($urandom % env.num_regions) * 32 + 4 * ($urandom % 6));
      endcase
      env.apb.write(addr, $urandom, 4'($urandom));
      env.apb.read(addr, value);
    end

    // Unmapped and reserved addresses read 0
    env.apb.read(16'h0008, value);
    env.apb.read(REG_IDENT_BASE + 16'h0008, value);
    env.apb.read(REG_WINDOW_BASE + 16'h0014, value);
    env.apb.read(REG_WINDOW_BASE + 16'h001C, value);
    if (env.model.num_windows < NUM_WINDOWS)
      env.apb.read(REG_WINDOW_BASE + 16'(env.model.num_windows * 32), value);
    env.apb.read(REG_REGION_BASE + 16'h0018, value);
    env.apb.read(REG_REGION_BASE + 16'h001C, value);
    if (env.num_regions * 32 < 16'hF000)
      env.apb.read(REG_REGION_BASE + 16'(env.num_regions * 32), value);
    env.apb.read(16'hFFFC, value);

    // Epoch after commits, and a COMMIT write without bit 0
    for (int i = 0; i < 5; i++) begin
      env.commit();
      env.apb.read(REG_TABLE_STATUS, value);
    end
    env.apb.write(REG_COMMIT, 32'h0);
    check(!env.apb.last_slverr, "COMMIT write without bit 0 raised PSLVERR");
    env.apb.read(REG_TABLE_STATUS, value);
  endtask

  // Zero-load latency per slot
  task latency();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request req;
    arn_tb_request denied;
    arn_tb_request requests[$];
    int unsigned figure;
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 4;
    env.memories[0].latency_mean = 0;
    env.wait_cycles(20);

    for (int slot = 0; slot < 4; slot++) begin
      req = source.build(OP_READ, 64'h100000 + slot * 64'h1000, 64);
      source.send('{req}, 0, 0, slot);
      env.drain();
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("latency: READ in slot %0d, flit to ARVALID %0d cycles", slot, figure);
      check(figure <= 10, $sformatf("READ in slot %0d: %0d cycles to ARVALID (target 10)", slot,
                                    figure));
      req = source.build(OP_WRITE, 64'h100400 + slot * 64'h1000, 64);
      source.send('{req}, 0, 0, slot);
      env.drain();
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("latency: WRITE in slot %0d, flit to AWVALID %0d cycles", slot, figure);
      check(figure <= 10, $sformatf("WRITE in slot %0d: %0d cycles to AWVALID (target 10)", slot,
                                    figure));
    end

    // Permitted request in slot 2 or 3 behind denied headers
    for (int slot = 2; slot < 4; slot++) begin
      requests.delete();
      for (int s = 0; s < slot; s++) begin
        denied = source.build(OP_WRITE, 64'h200000 + s * 64'h100, 64);
        requests.push_back(denied);
      end
      req = source.build(OP_READ, 64'h100800 + slot * 64'h1000, 64);
      requests.push_back(req);
      source.send(requests);
      env.drain();
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("latency: READ in slot %0d behind denied headers, flit to ARVALID %0d cycles", slot,
               figure);
      check(figure <= 10, $sformatf("READ in slot %0d behind denied: %0d cycles (target 10)",
                                    slot, figure));
    end

    // Fault with nothing pending
    for (int slot = 0; slot < 4; slot++) begin
      req = source.build(OP_WRITE, 64'h200000 + slot * 64'h100, 64, 12'h010, slot);
      source.send('{req}, 0, 0, slot);
      env.drain();
      figure = req.response_valid_cycle - req.header_cycle;
      $display("latency: fault in slot %0d, flit to response valid %0d cycles", slot, figure);
      check(figure <= 14, $sformatf("fault in slot %0d: %0d cycles to response (target 14)", slot,
                                    figure));
    end
  endtask

  // Key index i folds onto the set of (0x010, 0), since the source and stream terms cancel
  function bit [SRC_W-1:0] set_source(int unsigned index);
    return 12'h010 ^ SRC_W'(index << 2);
  endfunction

  function bit [STREAM_W-1:0] set_stream(int unsigned index);
    return STREAM_W'(index);
  endfunction

  // Place requests at slot positions counted across consecutive header flits
  function void send_at(arn_tb_flit_source source, arn_tb_request requests[$],
                        int unsigned positions[$], int unsigned last_gap = 0);
    arn_tb_flit_group groups[$];
    arn_tb_flit_group group;
    int unsigned flits = 0;
    foreach (positions[i])
      if (positions[i] / SLOTS_PER_FLIT + 1 > flits) flits = positions[i] / SLOTS_PER_FLIT + 1;
    for (int f = 0; f < flits; f++) begin
      group = new();
      groups.push_back(group);
    end
    foreach (requests[i]) begin
      groups[positions[i]/SLOTS_PER_FLIT].slots[positions[i]%SLOTS_PER_FLIT] = requests[i];
      source.track(requests[i]);
    end
    if (flits > 1) groups[$].gap_before = last_gap;
    foreach (groups[f]) source.queue.push_back(groups[f]);
  endfunction

  function longint unsigned first_response(arn_tb_request requests[$]);
    longint unsigned earliest = '1;
    foreach (requests[i])
      if (requests[i].responded && requests[i].response_cycle < earliest)
        earliest = requests[i].response_cycle;
    return earliest;
  endfunction

  // Eight ordered reads on eight keys of one set, R held for 2,000 cycles
  task hold_full_set(output arn_tb_request reads[$]);
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request group[$];
    int unsigned issued = env.memories[0].ar_count;
    reads.delete();
    for (int k = 0; k < NUM_ORDER_WAYS; k++) begin
      check(order_set(set_source(k), set_stream(k), NUM_ORDER_SETS) ==
                order_set(set_source(0), set_stream(0), NUM_ORDER_SETS),
            $sformatf("key %0d folds to another set", k));
      reads.push_back(source.build(OP_READ, 64'h100000 + k * 64'h1000, 64, set_source(k),
                                   set_stream(k)));
      reads[$].expected_reason = RSN_NONE;
      env.memories[0].extra_latency[reads[$].hdr.addr] = 2000;
      group.push_back(reads[$]);
      if (group.size() == SLOTS_PER_FLIT) begin
        source.send(group);
        group.delete();
      end
    end
    if (group.size() != 0) source.send(group);
    while (env.memories[0].ar_count < issued + NUM_ORDER_WAYS && !any_responded(reads))
      env.wait_cycles(1);
    env.wait_cycles(4);
    $display("[%0d] %0d reads hold every way of set 0x%02h", env.now(), reads.size(),
             order_set(set_source(0), set_stream(0), NUM_ORDER_SETS));
  endtask

  function bit any_responded(arn_tb_request requests[$]);
    foreach (requests[i]) if (requests[i].responded) return 1'b1;
    return 1'b0;
  endfunction

  function void report_fault(int round, string label, arn_tb_request req);
    string outcome = req.responded ? "response valid" : "still unanswered";
    longint unsigned cycles = (req.responded ? req.response_valid_cycle : env.now()) -
        req.header_cycle;
    $display("[%0d] round %0d, %s key fault in slot %0d: flit at %0d, %s %0d cycles later",
             env.now(), round, label, req.slot, req.header_cycle, outcome, cycles);
  endfunction

  // A full order-list set, then two more keys of that set in consecutive header flits and
  // then in one header flit
  task full_set(bit denied);
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request reads[$];
    arn_tb_request ninth;
    arn_tb_request tenth;
    arn_tb_request followers[$];
    longint unsigned earliest_read;
    longint unsigned offset;
    int unsigned latency;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 4;

    for (int round = 0; round < 2; round++) begin
      offset = round * 64'h10000;
      hold_full_set(reads);

      // Build the ninth and tenth keys of the set
      if (denied) begin
        ninth = source.build(OP_WRITE, 64'h300000 + offset, 64, set_source(8), set_stream(8));
        ninth.expected_reason = RSN_NO_MATCH;
        tenth = source.build(OP_WRITE, 64'h300080 + offset, 64, set_source(9), set_stream(9));
        tenth.expected_reason = RSN_NO_MATCH;
      end else begin
        ninth = source.build(OP_READ, 64'h108000 + offset, 128, set_source(8), set_stream(8));
        ninth.expected_reason = RSN_NONE;
        tenth = source.build(OP_READ, 64'h109000 + offset, 200, set_source(9), set_stream(9));
        tenth.expected_reason = RSN_NONE;
      end
      if (round == 0) begin
        source.send('{ninth});
        source.send('{tenth});
      end else begin
        source.send('{ninth, tenth});
      end

      // Queue more on a held key and on the new keys to exercise per-key order
      followers.delete();
      if (!denied) begin
        followers.push_back(source.build(OP_READ, 64'h100800 + offset, 64, set_source(0),
                                         set_stream(0)));
        followers.push_back(source.build(OP_WRITE, 64'h108800 + offset, 96, set_source(8),
                                         set_stream(8)));
        followers.push_back(source.build(OP_READ, 64'h109800 + offset, 256, set_source(9),
                                         set_stream(9)));
        followers.push_back(source.build(OP_READ, 64'h300000 + offset, 64, set_source(8),
                                         set_stream(8)));
        followers[$].expected_reason = RSN_NO_MATCH;
        source.send(followers);
      end

      if (denied) begin
        while (ninth.header_cycle == 0) env.wait_cycles(1);
        while (!(ninth.responded && tenth.responded) && !any_responded(reads) &&
               env.now() < ninth.header_cycle + 2500)
          env.wait_cycles(1);
        earliest_read = first_response(reads);
        latency = ninth.responded ? ninth.response_valid_cycle - ninth.header_cycle :
            env.now() - ninth.header_cycle;
        report_fault(round, "ninth", ninth);
        report_fault(round, "tenth", tenth);
        check(ninth.responded && latency <= 14, $sformatf(
              "round %0d: fault on an idle key of a full set took %0d cycles (target 14)", round,
              latency));
        check(ninth.responded && ninth.response_cycle < earliest_read, $sformatf(
              "round %0d: fault on an idle key of a full set waited for a fabric response",
              round));
        check(tenth.responded && tenth.response_cycle < earliest_read, $sformatf(
              "round %0d: second fault on an idle key of a full set waited for a fabric response",
              round));
      end

      env.drain();
      $display("[%0d] round %0d: reads answered from %0d, ninth key at %0d, tenth key at %0d",
               env.now(), round, first_response(reads), ninth.response_cycle,
               tenth.response_cycle);

      // Check that the new keys of the full set never waited for a held read
      if (!denied)
        check(ninth.response_cycle < first_response(reads) &&
                  tenth.response_cycle < first_response(reads), $sformatf(
              "round %0d: permitted reads of new keys of a full set answered at %0d and %0d, after a held read at %0d",
              round, ninth.response_cycle, tenth.response_cycle, first_response(reads)));
      foreach (followers[i])
        check(followers[i].responded, $sformatf("%s not answered", followers[i].describe()));
    end
  endtask

  // A fault in slot 0 and a read on its key at every later position of three header flits
  task list_reuse_race();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request fault;
    arn_tb_request read;
    int unsigned position;
    int unsigned gap;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 3;

    // Denied reads keep the header flits back to back, denied writes put a data flit between.
    // The last pass holds the read back by 0 to 10 idle cycles so its append sweeps across the
    // cycle in which the fault leaves and its list is freed.
    for (int pass = 0; pass < 3; pass++) begin
      for (int round = 0; round < 3 * SLOTS_PER_FLIT - 1; round++) begin
        position = (pass == 2) ? SLOTS_PER_FLIT : round + 1;
        gap = (pass == 2) ? round : 0;
        if (pass == 1) fault = source.build(OP_WRITE, 64'h300000 + round * 64'h100, 64, 12'h010, 3);
        else fault = source.build(OP_READ, 64'h300000 + round * 64'h100, 64, 12'h010, 3);
        fault.expected_reason = RSN_NO_MATCH;
        read = source.build(OP_READ, 64'h100000 + (pass * 16 + round) * 64'h1000, 128, 12'h010,
                            3);
        read.expected_reason = RSN_NONE;
        send_at(source, '{fault, read}, '{0, position}, gap);
        env.drain(5000);
        check(fault.responded && read.responded && fault.response_cycle <= read.response_cycle,
              $sformatf("pass %0d position %0d gap %0d: fault answered at %0d, read at %0d",
                        pass, position, gap, fault.response_cycle, read.response_cycle));
        $display("[%0d] pass %0d, read at flit %0d slot %0d after %0d idle cycles: fault answered at +%0d, read at +%0d",
                 env.now(), pass, position / SLOTS_PER_FLIT, position % SLOTS_PER_FLIT, gap,
                 fault.response_cycle - fault.header_cycle,
                 read.response_cycle - fault.header_cycle);
        if (!env.quiet()) begin
          report_error($sformatf("pass %0d position %0d hung, rounds stopped", pass, position));
          return;
        end
      end
    end
  endtask

  // Two headers of one idle key decided in the same cycle
  task same_cycle_pair();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request first;
    arn_tb_request second;
    bit [STREAM_W-1:0] stream;
    int unsigned round = 0;
    string kinds[3] = '{"read, read", "fault, read", "read, fault"};
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 2;

    for (int pair = 0; pair < 2; pair++) begin
      for (int kind = 0; kind < 3; kind++) begin
        for (int repeat_index = 0; repeat_index < 4; repeat_index++) begin
          stream = STREAM_W'(round % 64);
          if (kind == 1)
            first = source.build(OP_WRITE, 64'h300000 + round * 64'h100, 64, 12'h010, stream);
          else first = source.build(OP_READ, 64'h100000 + round * 64'h1000, 128, 12'h010, stream);
          if (kind == 2)
            second = source.build(OP_WRITE, 64'h300000 + round * 64'h100, 64, 12'h010, stream);
          else
            second = source.build(OP_READ, 64'h180000 + round * 64'h1000, 64, 12'h010, stream);
          first.expected_reason = (kind == 1) ? RSN_NO_MATCH : RSN_NONE;
          second.expected_reason = (kind == 2) ? RSN_NO_MATCH : RSN_NONE;

          // The older read is the slower one from the second repeat on
          if (kind != 1) env.memories[0].extra_latency[first.hdr.addr] = repeat_index * 20;
          source.send('{first, second}, 0, 0, pair * 2);
          env.drain(5000);
          check(first.responded && second.responded &&
                first.response_cycle <= second.response_cycle, $sformatf(
                "slots %0d and %0d (%s): answered at %0d and %0d", pair * 2, pair * 2 + 1,
                kinds[kind], first.response_cycle, second.response_cycle));
          $display("[%0d] slots %0d and %0d (%s), stream %0d: answered at +%0d and +%0d",
                   env.now(), pair * 2, pair * 2 + 1, kinds[kind], stream,
                   first.response_cycle - first.header_cycle,
                   second.response_cycle - second.header_cycle);
          round++;
        end
      end
    end
  endtask

  task read_table_status(output bit [EPOCH_W-1:0] epoch, output bit pending);
    bit [31:0] value;
    env.apb.read(REG_TABLE_STATUS, value);
    epoch = value[EPOCH_W-1:0];
    pending = value[4];
  endtask

  // A request outlives three commits, so the fourth is refused
  task commit_refused();
    region_t table_open[$];
    region_t table_closed[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request held;
    arn_tb_request probe;
    arn_tb_request probes[$];
    bit [EPOCH_W-1:0] epoch;
    bit [EPOCH_W-1:0] epoch_before;
    bit pending;
    bit accepted;
    bit done_before;
    bit done_after;
    longint unsigned cleared_cycle = 0;
    longint unsigned sample_cycles[$];
    bit sample_pending[$];
    table_open.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    table_closed.push_back(env.make_region(64'h100, 64'h1FF, 0, 1, 1));
    env.program_regions(table_open);
    env.commit();
    env.wait_commit_done("first commit");
    read_table_status(epoch, pending);
    check(!pending, "TABLE_STATUS.PENDING set with nothing in flight");

    held = source.build(OP_READ, 64'h100000, 64);
    held.expected_reason = RSN_NONE;
    env.memories[0].extra_latency[held.hdr.addr] = 3000;
    source.send('{held});
    while (env.memories[0].ar_count == 0) env.wait_cycles(1);
    $display("[%0d] read held under epoch %0d", env.now(), epoch);

    // Three accepted commits of the same table
    for (int k = 0; k < 3; k++) begin
      env.commit();
      read_table_status(epoch, pending);
      check(pending, $sformatf("TABLE_STATUS.PENDING clear after commit %0d with an older read out",
                               k + 2));
      $display("[%0d] commit accepted, epoch %0d, pending %0d", env.now(), epoch, pending);
    end

    // Fourth commit would reuse the held read's epoch
    env.program_regions(table_closed);
    read_table_status(epoch_before, pending);
    env.read_commit_done(done_before);
    env.apb.commit(accepted);
    check(!accepted, $sformatf("COMMIT at %0d accepted while its epoch had a read outstanding",
                               env.apb.last_access_cycle));
    $display("[%0d] fourth commit %s", env.now(), accepted ? "accepted" : "refused with PSLVERR");
    read_table_status(epoch, pending);
    env.read_commit_done(done_after);
    check(epoch == epoch_before, $sformatf("refused COMMIT moved the epoch from %0d to %0d",
                                           epoch_before, epoch));
    check(pending, "TABLE_STATUS.PENDING clear after the refused COMMIT");
    check(done_after == done_before, "refused COMMIT changed COMMIT_DONE");

    // Probes decided by the table before the refused commit
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 3;
    for (int i = 0; i < 4; i++) begin
      probe = source.build(OP_READ, 64'h180000 + i * 64'h80, 64, 12'h010, 1);
      probe.timing_slack = 0;
      probe.expected_reason = RSN_NONE;
      probes.push_back(probe);
      source.send('{probe});
    end
    while (any_pending(probes)) env.wait_cycles(1);
    $display("[%0d] probes answered under the unchanged table", env.now());

    // Sample PENDING until well past the held read's response, then judge each sample
    while (!(held.responded && env.apb.last_access_cycle > held.response_cycle + 24)) begin
      read_table_status(epoch, pending);
      sample_cycles.push_back(env.apb.last_access_cycle);
      sample_pending.push_back(pending);
    end
    foreach (sample_cycles[i]) begin
      if (sample_cycles[i] <= held.response_cycle)
        check(sample_pending[i], $sformatf(
              "TABLE_STATUS.PENDING clear at %0d, the held read left at %0d", sample_cycles[i],
              held.response_cycle));
      else if (sample_cycles[i] > held.response_cycle + 24)
        check(!sample_pending[i], $sformatf(
              "TABLE_STATUS.PENDING still set at %0d, the held read left at %0d",
              sample_cycles[i], held.response_cycle));
      if (!sample_pending[i] && cleared_cycle == 0) cleared_cycle = sample_cycles[i];
    end
    $display("[%0d] held read answered at %0d, PENDING first read clear at %0d (%0d samples)",
             env.now(), held.response_cycle, cleared_cycle, sample_cycles.size());

    // The shadow kept the closed table, so a commit now installs it
    env.wait_cycles(24);
    env.commit();
    probe = source.build(OP_READ, 64'h1A0000, 64);
    probe.timing_slack = 0;
    probe.expected_reason = RSN_PERMISSION;
    source.send('{probe}, 4);
    probe = source.build(OP_WRITE, 64'h1A1000, 64);
    probe.timing_slack = 0;
    probe.expected_reason = RSN_NONE;
    source.send('{probe});
    env.drain();
    env.wait_commit_done("commit after the drain");
  endtask

  // Write data waits for its AW at the subordinate
  task wait_until(longint unsigned cycle);
    while (env.now() < cycle) env.wait_cycles(1);
  endtask

  // Last R beat and B of different tags in one cycle while a header pair is decided, and the
  // two B of a split write on consecutive cycles
  task tracker_collisions();
    int unsigned rlast_b = 0;
    int unsigned split_b = 0;
    open_table();
    env.set_backpressure(85);
    foreach (env.sources[p]) begin
      env.memories[p].collide = 1'b1;
      env.memories[p].source = env.sources[p];
      env.memories[p].r_valid_percent = 100;
      env.memories[p].b_valid_percent = 100;
      env.memories[p].latency_mean = 40;
      env.memories[p].error_percent = 2;
      env.sources[p].straddle_percent = 30;
      env.sources[p].num_streams = 8;
      env.sources[p].unordered_percent = 15;
      env.sinks[p].ready_percent = 90;
    end
    run_traffic(3000, all_ports);
    env.drain();

    // Report and require both collisions
    foreach (env.memories[p]) begin
      $display("port %0d: %0d last R beats with a B during a header pair, %0d split B pairs",
               p, env.memories[p].rlast_b_collisions, env.memories[p].split_b_collisions);
      rlast_b += env.memories[p].rlast_b_collisions;
      split_b += env.memories[p].split_b_collisions;
    end
    check(rlast_b != 0, "no last R beat was returned with a B while a header pair was decided");
    check(split_b != 0, "no split write had its two B on consecutive cycles");
  endtask

  // Sustained load at the specified offered rate, with commits and violations in the mix
  localparam int unsigned ThroughputCycles = 100000;
  localparam int unsigned CommitInterval = 5000;
  localparam int unsigned OfferedHundredths = 81;

  // Table, traffic mix and fabric of the throughput target on every port
  task throughput_conditions(output region_t regions[$]);
    ident_t ident;

    // Table grants sources up to 0x7FF, identity up to 0xBFF
    regions.delete();
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0, 12'h000, 12'h7FF));
    env.program_regions(regions);
    ident = '0;
    ident.source_low = 12'h000;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    foreach (env.sources[p]) env.apb.write_ident(p, ident);
    env.commit();

    // One source in ten denied by the table and one by identity
    env.set_backpressure(80);
    foreach (env.sources[p]) begin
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
  endtask

  task throughput();
    region_t regions[$];
    longint unsigned start;
    real offered;
    real accepted;
    real sustained;
    throughput_conditions(regions);

    // Offer traffic and commit the same table at a fixed interval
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
        env.program_regions(regions);
        env.commit();
      end
    end
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b0;
      env.sources[p].stop_traffic = 1'b1;
    end

    // Report and check each port
    foreach (env.sources[p]) begin
      offered = real'(env.sources[p].wanted_cycles) / ThroughputCycles;
      accepted = real'(env.sources[p].measured_flits) / ThroughputCycles;
      sustained = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / real'(env.sources[p].wanted_cycles);
      $display("port %0d: offered %.3f flits/cycle, accepted %.3f flits/cycle, %.2f%% of offered load sustained",
               p, offered, accepted, 100.0 * sustained);
      check(sustained >= 0.97, $sformatf("port %0d sustained %.2f%% of offered load, below 97%%",
                                         p, 100.0 * sustained));
      check(offered >= 0.8, $sformatf("port %0d offered only %.3f flits/cycle", p, offered));
    end
  endtask

  task aw_before_w_fabric();
    region_t regions[$];
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request writes[$];
    arn_tb_request group[$];
    arn_tb_request req;
    int unsigned count = 0;
    int unsigned written = env.memories[0].w_count;
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.memories[0].w_after_aw = 1'b1;

    for (int phase = 0; phase < 4; phase++) begin
      // One write per header flit, four per flit, writes with reads, then slow AW and W
      if (phase == 3) begin
        env.memories[0].aw_ready_percent = 30;
        env.memories[0].w_ready_percent = 60;
      end
      for (int f = 0; f < 24; f++) begin
        group.delete();
        for (int s = 0; s < ((phase == 0) ? 1 : SLOTS_PER_FLIT); s++) begin
          if (phase >= 2 && s % 2 == 1) begin
            req = source.build(OP_READ, 64'h180000 + count * 64'h200, 200, 12'h010, s);
          end else begin
            req = source.build(OP_WRITE, 64'h100040 + count * 64'h400, 256, 12'h010, s);
            check(req.hdr.dcount == 3, "write does not span three lines");
            writes.push_back(req);
          end
          req.expected_reason = RSN_NONE;
          group.push_back(req);
          count++;
        end
        source.send(group);
      end
      env.drain();
      $display("[%0d] phase %0d: %0d writes answered, %0d W beats taken, WREADY withheld from a valid beat in %0d cycles",
               env.now(), phase, writes.size(), env.memories[0].w_count - written,
               env.memories[0].w_withheld);
    end
    check(env.memories[0].w_count - written == 3 * writes.size(), $sformatf(
          "%0d W beats for %0d three-line writes", env.memories[0].w_count - written,
          writes.size()));
    foreach (writes[i])
      check(writes[i].responded && writes[i].response.status == ST_OK,
            $sformatf("%s not answered OK", writes[i].describe()));

    // Read back every written window
    env.memories[0].aw_ready_percent = 100;
    env.memories[0].w_ready_percent = 100;
    foreach (writes[i]) begin
      req = source.build(OP_READ, writes[i].hdr.addr, 256);
      req.expected_reason = RSN_NONE;
      source.send('{req});
    end
    env.drain();
    $display("[%0d] %0d written windows read back", env.now(), writes.size());
  endtask
  `include "arn_tb_intake_tests.svh"
  `include "arn_tb_log_tests.svh"
  `include "arn_tb_reg_tests.svh"
  `include "arn_tb_order_tests.svh"
  `include "arn_tb_gap_tests.svh"
  `include "arn_tb_stall_tests.svh"
endclass
