// Testbench environment

class arn_tb_env;
  int unsigned num_regions;
  int unsigned num_tags;
  virtual arn_tb_cfg_if cfg;

  arn_tb_model model;
  arn_tb_scoreboard sb;
  arn_tb_flit_source sources[NUM_PORTS];
  arn_tb_rsp_sink sinks[NUM_PORTS];
  arn_tb_axi_memory memories[NUM_PORTS];
  arn_tb_apb_driver apb;
  arn_tb_log_model log_model;
  arn_tb_stats_model stats_model;
  arn_tb_rate_model rate_model;

  int unsigned regions_written;

  function new(int unsigned num_regions, int unsigned num_tags,
               int unsigned num_windows = NUM_WINDOWS);
    this.num_regions = num_regions;
    this.num_tags = num_tags;
    cfg = cfg_vif;
    if (coverage == null) coverage = new();
    model = new(num_regions, num_tags, num_windows);
    sb = new(model, num_tags);
    foreach (sources[p]) begin
      sources[p] = new(p, link_vifs[p], sb);
      sinks[p] = new(p, link_vifs[p], sb);
      memories[p] = new(p, axi_vifs[p], sb);
    end
    apb = new(cfg, model, sb);
    log_model = new(probe_vif);
    stats_model = new(probe_vif);
    rate_model = new(model, sb, tb_num_regulators);

    // Feed the statistics model the response flits and fabric responses seen at the ports
    foreach (sinks[p]) begin
      sinks[p].stats = stats_model;
      memories[p].stats = stats_model;
    end
  endfunction

  function longint unsigned now();
    return cfg.cb.cycle;
  endfunction

  task start();
    apb.idle();
    fork
      log_model.run();
      stats_model.run();
      rate_model.run();
    join_none
    foreach (sources[p]) begin
      automatic int unsigned port = p;
      fork
        sources[port].run();
        sinks[port].run();
        memories[port].run();
      join_none
    end
  endtask

  task wait_cycles(int unsigned count);
    repeat (count) @(cfg.cb);
  endtask

  // Hold reset, drop everything in flight, release it at the next edge
  task reset_dut(int unsigned cycles);
    @(cfg.cb);
    cfg.cb.rst_req <= 1'b0;
    coverage.reset(!quiet());
    repeat (cycles + 2) @(cfg.cb);
    foreach (sources[p]) begin
      sources[p].clear();
      sinks[p].clear();
      memories[p].clear();
    end
    sb.reset();
    model.reset();
    log_model.reset();
    stats_model.reset();
    regions_written = 0;
    cfg.cb.rst_req <= 1'b1;
  endtask

  function bit quiet();
    foreach (sources[p]) if (!sources[p].idle() || !memories[p].idle()) return 1'b0;
    return sb.total_outstanding() == 0;
  endfunction

  // Wait for every request to be answered
  task drain(int unsigned limit = 200000);
    int unsigned waited = 0;
    while (!quiet() && waited < limit) begin
      @(cfg.cb);
      waited++;
      if (waited % 20000 == 0)
        $display("[%0d] draining, %0d requests outstanding", now(), sb.total_outstanding());
    end
    if (!quiet()) begin
      report_error($sformatf("drain timed out after %0d cycles with %0d requests outstanding",
                             limit, sb.total_outstanding()));
      foreach (memories[p])
        if (!memories[p].idle())
          report_error($sformatf("port %0d: AXI model still has transactions", p));
    end
    foreach (sources[p]) sources[p].release_completed();
  endtask

  // Table helpers
  function region_t make_region(longint unsigned base_page, longint unsigned limit_page,
                                bit read, bit write, bit atomic, int unsigned priority_level = 1,
                                bit [PART_W-1:0] partition = 0, bit [SRC_W-1:0] source_low = 0,
                                bit [SRC_W-1:0] source_high = 12'hFFF);
    region_t region = '0;
    region.enable = 1'b1;
    region.perm_read = read;
    region.perm_write = write;
    region.perm_atomic = atomic;
    region.priority_level = priority_level;
    region.partition = partition;
    region.source_low = source_low;
    region.source_high = source_high;
    region.base_page = base_page;
    region.limit_page = limit_page;
    return region;
  endfunction

  // Write regions 0 to n-1 and disable any written earlier beyond them
  task program_regions(region_t regions[$]);
    region_t disabled = '0;
    foreach (regions[r]) apb.write_region(r, regions[r]);
    for (int r = regions.size(); r < regions_written; r++)
      apb.write(REG_REGION_BASE + 16'(r * 32) + 16'h14, 32'h0);
    regions_written = regions.size();
  endtask

  task commit();
    bit accepted;
    apb.commit(accepted);
    check(accepted, $sformatf("COMMIT at cycle %0d refused", apb.last_access_cycle));
  endtask

  task read_commit_done(output bit done);
    bit [31:0] value;
    apb.read(REG_IRQ_STATUS, value);
    done = value[IRQ_COMMIT_DONE];
  endtask

  // COMMIT_DONE must be set 8 cycles after the commit when nothing older was outstanding, and
  // otherwise 24 cycles after the last response of an older table left
  function longint unsigned commit_done_deadline();
    longint unsigned deadline = model.version_cycle[model.latest_version()] + 8;
    foreach (sb.history[i])
      if (sb.history[i].responded && sb.history[i].chosen_version < model.latest_version() &&
          sb.history[i].response_cycle + 24 > deadline)
        deadline = sb.history[i].response_cycle + 24;
    return deadline;
  endfunction

  task wait_commit_done(string label);
    bit done = 1'b0;
    longint unsigned deadline = commit_done_deadline();
    while (!done) begin
      read_commit_done(done);
      if (!done && apb.last_access_cycle > deadline) begin
        report_error($sformatf("%s: COMMIT_DONE still clear at cycle %0d, due by %0d", label,
                               apb.last_access_cycle, deadline));
        break;
      end
    end
    if (done) checks_passed++;
  endtask

  // Every port busy with random traffic of count requests
  task traffic(int unsigned count, bit ports[NUM_PORTS]);
    foreach (sources[p]) begin
      automatic int unsigned port = p;
      if (ports[port]) fork
        sources[port].generate_traffic(count);
      join_none
    end
    #0;
  endtask

  function void set_backpressure(int unsigned percent);
    foreach (memories[p]) begin
      memories[p].ar_ready_percent = percent;
      memories[p].aw_ready_percent = percent;
      memories[p].w_ready_percent = percent;
      memories[p].r_valid_percent = percent;
      memories[p].b_valid_percent = percent;
      sinks[p].ready_percent = percent;
    end
  endfunction

  function void report_progress(string label);
    int unsigned sent = 0;
    foreach (sources[p]) sent += sources[p].requests_sent;
    $display("[%0d] %s: %0d requests sent, %0d responses checked (OK %0d, POISON %0d, FAULT %0d, FABRIC_ERROR %0d), %0d AXI transfers checked, %0d outstanding",
             now(), label, sent, sb.responses_checked, sb.status_count[ST_OK],
             sb.status_count[ST_POISON], sb.status_count[ST_FAULT],
             sb.status_count[ST_FABRIC_ERROR], sb.axi_checked, sb.total_outstanding());

    // Flush so a log redirected to a file shows progress while the test runs
    $fflush();
  endfunction
endclass
