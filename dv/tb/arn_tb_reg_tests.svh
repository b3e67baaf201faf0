  // Register map and statistics tests, included in the test class

  typedef enum {
    ACCESS_UNMAPPED,
    ACCESS_RO,
    ACCESS_RW,
    ACCESS_WO,
    ACCESS_W1C
  } access_e;

  typedef struct {
    access_e access;
    bit [31:0] reset_value;
    bit [31:0] mask;
    string name;
  } reg_info_t;

  typedef struct {
    bit write;
    bit [15:0] addr;
    bit [31:0] wdata;
    bit [3:0] strobe;
    bit [31:0] rdata;
    bit slverr;
    longint unsigned cycle;
  } bus_access_t;

  localparam bit [15:0] RegLogPop = 16'h0204;
  localparam bit [15:0] RegLogClear = 16'h0208;
  localparam bit [15:0] RegCoalThreshold = 16'h0240;
  localparam bit [15:0] RegCoalTimer = 16'h0244;
  localparam bit [15:0] RegStatsClear = 16'h0380;
  localparam int unsigned CounterReadsPerBurst = 24;

  task run_reg_test(string test_name, output bit found);
    found = 1'b1;
    case (test_name)
      "stats_traffic": stats_traffic();
      "stats_clear": stats_clear();
      "register_map": register_map();
      "reset_stats": reset_stats();
      default: found = 1'b0;
    endcase
  endtask

  // Register map as listed in the interface specification, word addresses only
  function reg_info_t register_info(bit [15:0] addr);
    reg_info_t info = '{access: ACCESS_UNMAPPED, reset_value: 0, mask: 0, name: "unmapped"};
    int unsigned index;
    int unsigned offset;
    string name;
    if (addr[1:0] != 0) return info;

    // Control and status
    case (addr)
      16'h0000: return '{ACCESS_RO, 32'h4152_4E01, 32'hFFFF_FFFF, "ID"};
      16'h0004:
      return '{ACCESS_RO, {4'(env.model.num_regulators - 1), 8'(env.model.num_windows),
                            4'(NUM_PORTS), 16'(env.num_regions)}, 32'hFFFF_FFFF, "PARAMS"};
      16'h0010: return '{ACCESS_W1C, 32'h0, 32'h0000_000F, "IRQ_STATUS"};
      16'h0014: return '{ACCESS_RW, 32'h0, 32'h0000_000F, "IRQ_ENABLE"};
      16'h0100: return '{ACCESS_WO, 32'h0, 32'h0, "COMMIT"};
      16'h0104: return '{ACCESS_RO, 32'h0, 32'h0000_0013, "TABLE_STATUS"};
      16'h0200: return '{ACCESS_RO, 32'h0, 32'h0000_0FFF, "LOG_COUNT"};
      16'h0204: return '{ACCESS_WO, 32'h0, 32'h0, "LOG_POP"};
      16'h0208: return '{ACCESS_WO, 32'h0, 32'h0, "LOG_CLEAR"};
      16'h0220: return '{ACCESS_RO, 32'h0, 32'h0000_0001, "FIRST_STATUS"};
      16'h0240: return '{ACCESS_RW, 32'h0, 32'h0000_0FFF, "COAL_THRESHOLD"};
      16'h0244: return '{ACCESS_RW, 32'h0, 32'h0000_FFFF, "COAL_TIMER"};
      16'h0380: return '{ACCESS_WO, 32'h0, 32'h0, "STATS_CLEAR"};
      default: ;
    endcase

    // Log entry words and drop counters
    if (addr >= 16'h0210 && addr <= 16'h021C)
      return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("LOG_ENTRY%0d", (addr - 16'h0210) / 4)};
    if (addr >= 16'h0230 && addr <= 16'h023C)
      return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("FIRST_ENTRY%0d", (addr - 16'h0230) / 4)};
    if (addr >= 16'h02A0 && addr <= 16'h02A4)
      return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("LOG_ENTRY%0d", (addr - 16'h02A0) / 4 + 4)};
    if (addr >= 16'h02B0 && addr <= 16'h02B4)
      return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("FIRST_ENTRY%0d", (addr - 16'h02B0) / 4 + 4)};
    if (addr >= 16'h0260 && addr <= 16'h0280)
      return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("DROP_COUNT_%0d", (addr - 16'h0260) / 4 + 1)};
    if (addr == 16'h0284) return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, "DROP_COUNT_TRANSLATE"};

    // Statistics counters
    if (addr >= 16'h0300 && addr < 16'h0380) begin
      index = (addr - 16'h0300) / 32;
      offset = (addr - 16'h0300) % 32;
      if (offset < 4 * NUM_STATS)
        return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, $sformatf("port %0d %s", index, stat_name(offset / 4))};
      return info;
    end

    // Regulators, up to NumRegulators of each port
    if (is_regulator_address(addr)) begin
      index = ((addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
      offset = addr % 16'h20;
      if (index >= env.model.num_regulators) return info;
      name = $sformatf("port %0d regulator %0d", (addr - REG_REGULATOR_BASE) / 16'h200, index);
      case (offset)
        REGULATOR_CONTROL: return '{ACCESS_RW, 32'h0, 32'h0000_FF01, {name, " CONTROL"}};
        REGULATOR_RATE: return '{ACCESS_RW, 32'h0, 32'h0001_FFFF, {name, " RATE"}};
        REGULATOR_BURST: return '{ACCESS_RW, MIN_BURST, 32'h0000_3FFF, {name, " BURST"}};
        REGULATOR_LIMIT: return '{ACCESS_RW, RESET_LIMIT, 32'h0000_07FF, {name, " LIMIT"}};
        REGULATOR_LEVEL: return '{ACCESS_RO, 32'h0, 32'h3FFF_FFFF, {name, " LEVEL"}};
        REGULATOR_OUTSTANDING: return '{ACCESS_RO, 32'h0, 32'h0000_07FF, {name, " OUTSTANDING"}};
        REGULATOR_REFUSALS: return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, {name, " REFUSALS"}};
        default: return info;
      endcase
    end

    // Port identities
    if (addr >= 16'h0400 && addr < 16'h0500) begin
      index = (addr - 16'h0400) / 64;
      offset = (addr - 16'h0400) % 64;
      if (offset == 0)
        return '{ACCESS_RW, 32'h0FFF_0000, 32'h0FFF_0FFF, $sformatf("port %0d SOURCE_RANGE", index)};
      if (offset == 4)
        return '{ACCESS_RW, 32'h0, 32'h0000_0001, $sformatf("port %0d TRANSLATE", index)};
      if (offset >= 32)
        return '{ACCESS_RW, 32'hFFFF_FFFF, 32'hFFFF_FFFF, $sformatf("port %0d PARTITION_MASK_%0d", index, (offset - 32) / 4)};
      return info;
    end

    // Windows
    if (addr >= 16'h0800 && int'(addr) < 32'h0800 + 32 * env.model.num_windows) begin
      index = (addr - 16'h0800) / 32;
      offset = (addr - 16'h0800) % 32;
      case (offset)
        0: return '{ACCESS_RW, 32'h0, 32'hFFFF_FFFF, $sformatf("window %0d IN_BASE_LO", index)};
        4: return '{ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("window %0d IN_BASE_HI", index)};
        8: return '{ACCESS_RW, 32'h0, 32'hFFFF_FFFF, $sformatf("window %0d OUT_BASE_LO", index)};
        12: return '{ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("window %0d OUT_BASE_HI", index)};
        16: return '{ACCESS_RW, 32'h0, 32'h00FF_3F01, $sformatf("window %0d ATTR", index)};
        default: return info;
      endcase
    end

    // Regions
    if (addr >= 16'h1000 && int'(addr) < 32'h1000 + 32 * env.num_regions) begin
      index = (addr - 16'h1000) / 32;
      offset = (addr - 16'h1000) % 32;
      case (offset)
        0: return '{ACCESS_RW, 32'h0, 32'hFFFF_FFFF, $sformatf("region %0d BASE_LO", index)};
        4: return '{ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("region %0d BASE_HI", index)};
        8: return '{ACCESS_RW, 32'h0, 32'hFFFF_FFFF, $sformatf("region %0d LIMIT_LO", index)};
        12: return '{ACCESS_RW, 32'h0, 32'h0000_00FF, $sformatf("region %0d LIMIT_HI", index)};
        16: return '{ACCESS_RW, 32'h0, 32'h0FFF_0FFF, $sformatf("region %0d SOURCE", index)};
        20: return '{ACCESS_RW, 32'h0, 32'h00FF_FF0F, $sformatf("region %0d ATTR", index)};
        default: return info;
      endcase
    end

    // Regulators, never enabled by these tests, so LEVEL and the counts stay at zero
    if (addr >= 16'h2000 && addr < 16'h2800) begin
      string regulator;
      index = (addr - 16'h2000) / 32;
      offset = (addr - 16'h2000) % 32;
      regulator = $sformatf("port %0d regulator %0d", index / 16, index % 16);
      if (index % 16 >= NUM_REGULATORS) return info;
      case (offset)
        0: return '{ACCESS_RW, 32'h0, 32'h0000_FF01, {regulator, " CONTROL"}};
        4: return '{ACCESS_RW, 32'h0, 32'h0001_FFFF, {regulator, " RATE"}};
        8: return '{ACCESS_RW, 32'h3, 32'h0000_3FFF, {regulator, " BURST"}};
        12: return '{ACCESS_RW, 32'h400, 32'h0000_07FF, {regulator, " LIMIT"}};
        16: return '{ACCESS_RO, 32'h0, 32'h3FFF_FFFF, {regulator, " LEVEL"}};
        20: return '{ACCESS_RO, 32'h0, 32'h0000_07FF, {regulator, " OUTSTANDING"}};
        24: return '{ACCESS_RO, 32'h0, 32'hFFFF_FFFF, {regulator, " REFUSALS"}};
        default: return info;
      endcase
    end
    return info;
  endfunction

  // Run accesses back to back: each setup phase follows the previous access phase directly
  task bus_run(ref bus_access_t accesses[$]);
    int unsigned waits;
    env.apb.lock.get();
    @(env.cfg.cb);
    foreach (accesses[i]) begin
      env.cfg.cb.psel <= 1'b1;
      env.cfg.cb.penable <= 1'b0;
      env.cfg.cb.pwrite <= accesses[i].write;
      env.cfg.cb.paddr <= accesses[i].addr;
      env.cfg.cb.pwdata <= accesses[i].wdata;
      env.cfg.cb.pstrb <= accesses[i].strobe;
      env.cfg.cb.pprot <= 3'($urandom);
      @(env.cfg.cb);
      env.cfg.cb.penable <= 1'b1;
      @(env.cfg.cb);
      waits = 0;
      while (!env.cfg.cb.pready && waits < 100) begin
        @(env.cfg.cb);
        waits++;
      end
      check(waits == 0, $sformatf("access to 0x%04h waited %0d cycles for PREADY",
                                  accesses[i].addr, waits));
      accesses[i].rdata = env.cfg.cb.prdata;
      accesses[i].slverr = env.cfg.cb.pslverr;
      accesses[i].cycle = env.cfg.cb.cycle;
      apply_access(accesses[i]);
    end
    env.cfg.cb.psel <= 1'b0;
    env.cfg.cb.penable <= 1'b0;
    env.apb.lock.put();
  endtask

  // Keep the reference models in step with every completed write
  function void apply_access(bus_access_t access);
    env.apb.last_access_cycle = access.cycle;
    env.apb.last_slverr = access.slverr;
    if (!access.write) return;
    if (access.addr == REG_COMMIT) begin
      if (!access.wdata[0]) return;
      if (access.slverr) env.apb.commits_refused++;
      else begin
        env.model.commit(access.cycle);
        env.sb.on_commit();
      end
      return;
    end
    if (access.addr == RegStatsClear && access.wdata[0]) env.stats_model.note_clear(access.cycle);
    env.model.register_write(access.addr, access.wdata, access.strobe);
  endfunction

  function bus_access_t read_access(bit [15:0] addr);
    return '{write: 1'b0, addr: addr, wdata: '0, strobe: '0, rdata: '0, slverr: 1'b0, cycle: 0};
  endfunction

  function bus_access_t write_access(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
    return '{write: 1'b1, addr: addr, wdata: data, strobe: strobe, rdata: '0, slverr: 1'b0,
             cycle: 0};
  endfunction

  task bus_read(bit [15:0] addr, output bit [31:0] value);
    bus_access_t accesses[$];
    accesses.push_back(read_access(addr));
    bus_run(accesses);
    check(!accesses[0].slverr, $sformatf("PSLVERR on a read of 0x%04h", addr));
    value = accesses[0].rdata;
  endtask

  task bus_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bus_access_t accesses[$];
    accesses.push_back(write_access(addr, data, strobe));
    bus_run(accesses);
    check(!accesses[0].slverr, $sformatf("PSLVERR on a write to 0x%04h", addr));
  endtask

  // Statistics counter reads

  // Check one counter read against the boundary stamps
  function void check_counter_read(bus_access_t access, ref int unsigned changing);
    int unsigned port = (access.addr - 16'h0300) / 32;
    int unsigned kind = ((access.addr - 16'h0300) % 32) / 4;
    stat_count_t expected = env.stats_model.expected_read(port, kind, access.cycle);
    check(!access.slverr, $sformatf("PSLVERR on a read of 0x%04h", access.addr));
    check(access.rdata == expected, $sformatf(
          "port %0d %s read 0x%08h (setup cycle %0d), boundary events give 0x%08h", port,
          stat_name(kind), access.rdata, access.cycle - 1, expected));
    if (env.stats_model.changes_after(port, kind, access.cycle - 1)) changing++;
  endfunction

  task random_counter_reads(int unsigned count, ref int unsigned changing);
    bus_access_t accesses[$];
    for (int i = 0; i < count; i++)
      accesses.push_back(read_access(stat_address($urandom % NUM_PORTS, $urandom % NUM_STATS)));
    bus_run(accesses);
    foreach (accesses[i]) check_counter_read(accesses[i], changing);
  endtask

  // Read every counter back to back, and at idle without a clear compare with the model totals
  task check_all_counters(string label, bit idle, bit since_reset);
    bus_access_t accesses[$];
    stat_table_t read_value;
    stat_table_t expected;
    int unsigned changing = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int kind = 0; kind < NUM_STATS; kind++) accesses.push_back(read_access(stat_address(p, kind)));
    bus_run(accesses);
    foreach (accesses[i]) begin
      check_counter_read(accesses[i], changing);
      read_value[i/NUM_STATS][i%NUM_STATS] = accesses[i].rdata;
    end
    if (idle) begin
      expected = env.stats_model.model_totals(env.sb);
      check(changing == 0, $sformatf("%s: %0d counters changed at idle", label, changing));
      for (int p = 0; p < NUM_PORTS; p++) begin
        check(read_value[p][STAT_ACCEPTED] == read_value[p][STAT_PERMITTED] +
              read_value[p][STAT_DENIED] + read_value[p][STAT_MALFORMED] +
              read_value[p][STAT_REFUSED], $sformatf(
              "%s: port %0d ACCEPTED %0d is not PERMITTED %0d + DENIED %0d + MALFORMED %0d + REFUSED %0d",
              label, p, read_value[p][STAT_ACCEPTED], read_value[p][STAT_PERMITTED],
              read_value[p][STAT_DENIED], read_value[p][STAT_MALFORMED],
              read_value[p][STAT_REFUSED]));
        if (since_reset)
          for (int kind = 0; kind < NUM_STATS; kind++)
            check(read_value[p][kind] == expected[p][kind], $sformatf(
                  "%s: port %0d %s reads %0d, model counts %0d", label, p, stat_name(kind),
                  read_value[p][kind], expected[p][kind]));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++)
      $display("[%0d] %s: port %0d counters %0d accepted, %0d permitted, %0d denied, %0d malformed, %0d fabric errors, %0d responses, %0d refused",
               env.now(), label, p, read_value[p][0], read_value[p][1], read_value[p][2],
               read_value[p][3], read_value[p][4], read_value[p][5], read_value[p][6]);
  endtask

  // Let the last events reach the counters, then compare boundary, model and registers
  task check_stats_at_idle(string label, bit since_reset);
    env.drain();
    env.wait_cycles(20);
    env.stats_model.check_idle(env.sb, label);
    check_all_counters(label, 1'b1, since_reset);
  endtask

  // Traffic with every outcome on every port

  // Random table and identities, so requests are permitted, denied for every reason, malformed
  // or answered with SLVERR and DECERR
  task stats_setup();
    region_t regions[$];
    ident_t ident;
    random_table(regions);
    env.program_regions(regions);
    ident.source_low = 12'h000;
    ident.source_high = 12'h7FF;
    ident.partition_mask = '1;
    ident.partition_mask[2] = 1'b0;
    foreach (env.sources[p]) env.apb.write_ident(p, ident);
    env.commit();

    // Police partition 1 tightly, so that every port also refuses requests
    foreach (env.sources[p]) begin
      env.apb.write(regulator_address(p, 0, REGULATOR_RATE), 32'h2000);
      env.apb.write(regulator_address(p, 0, REGULATOR_BURST), 4);
      env.apb.write(regulator_address(p, 0, REGULATOR_LIMIT), 8);
      env.apb.write(regulator_address(p, 0, REGULATOR_CONTROL), 32'h0101);
    end

    env.set_backpressure(75);
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h123, 12'h800};
      env.sources[p].partitions = '{8'd0, 8'd0, 8'd1, 8'd2};
      env.sources[p].num_streams = 8;
      env.sources[p].unordered_percent = 15;
      env.sources[p].malformed_weight = 10;
      env.sources[p].idle_percent = 10;
      env.sources[p].straddle_percent = 10;
      env.memories[p].error_percent = 8;
      env.memories[p].latency_mean = 40;
    end
  endtask

  // Expect REFUSED events only on a port with a regulator enabled
  function void check_every_kind(string label);
    stat_table_t totals = env.stats_model.model_totals(env.sb);
    bit governed[NUM_PORTS];
    foreach (governed[p]) begin
      governed[p] = 1'b0;
      for (int r = 0; r < env.model.num_regulators; r++)
        if (env.rate_model.regulators[p][r].enable) governed[p] = 1'b1;
    end
    foreach (totals[p, kind])
      if (kind != STAT_REFUSED || governed[p])
        check(totals[p][kind] != 0, $sformatf("%s: port %0d saw no %s event", label, p,
                                              stat_name(kind)));
  endfunction

  function bit traffic_running();
    foreach (env.sources[p]) if (env.sources[p].requests_sent < target[p]) return 1'b1;
    return !env.quiet();
  endfunction

  task stats_traffic();
    int unsigned changing = 0;
    stats_setup();

    // Read counters while traffic runs
    foreach (target[p]) target[p] = env.sources[p].requests_sent + 4000;
    env.traffic(4000, all_ports);
    while (traffic_running()) begin
      random_counter_reads(CounterReadsPerBurst, changing);
      env.wait_cycles($urandom % 200);
    end
    $display("[%0d] counter reads during traffic done, %0d of them in a cycle the counter changed",
             env.now(), changing);
    env.report_progress(name);

    check_stats_at_idle("stats_traffic at idle", 1'b1);
    check_every_kind("stats_traffic");
    held_fabric_error();
  endtask

  // An ordered SLVERR or DECERR read held behind a slow read of its key counts as a fabric error
  // once its fabric response has arrived, and as a response only when its header is sent
  task held_fabric_error();
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request slow;
    arn_tb_request fast;
    stat_table_t sent;
    bit [31:0] fabric_errors;
    bit [31:0] responses;

    open_table();
    env.drain();
    env.wait_cycles(20);
    sent = env.stats_model.model_totals(env.sb);
    env.memories[0].error_percent = 100;
    slow = source.build(OP_READ, 64'h100000, 64);
    fast = source.build(OP_READ, 64'h101000, 64);
    env.memories[0].extra_latency[slow.hdr.addr] = 800;
    source.send('{slow, fast});
    while (!(fast.bursts_issued != 0 && fast.fabric_done())) env.wait_cycles(1);
    env.wait_cycles(30);
    bus_read(stat_address(0, STAT_FABRIC_ERROR), fabric_errors);
    bus_read(stat_address(0, STAT_RESPONSES), responses);
    check(!slow.responded && !fast.responded, "held read answered before the counters were read");
    check(fabric_errors == sent[0][STAT_FABRIC_ERROR] + 1, $sformatf(
          "port 0 FABRIC_ERROR reads %0d while its FABRIC_ERROR response waits behind a slow read, expected %0d with that fabric response arrived",
          fabric_errors, sent[0][STAT_FABRIC_ERROR] + 1));
    check(responses == sent[0][STAT_RESPONSES], $sformatf(
          "port 0 RESPONSES reads %0d with two responses held, %0d were sent", responses,
          sent[0][STAT_RESPONSES]));
    $display("[%0d] fabric error held behind a slow read: FABRIC_ERROR %0d, RESPONSES %0d, %0d and %0d sent",
             env.now(), fabric_errors, responses, sent[0][STAT_FABRIC_ERROR],
             sent[0][STAT_RESPONSES]);
    env.memories[0].error_percent = 0;
    check_stats_at_idle("after the held fabric error", 1'b1);
  endtask

  // STATS_CLEAR in mid-traffic, with reads around it

  task clear_burst(string label, bit [31:0] clear_data, bit [3:0] strobe);
    bus_access_t accesses[$];
    int unsigned changing = 0;
    int unsigned port = $urandom % NUM_PORTS;
    accesses.push_back(read_access(stat_address(port, STAT_ACCEPTED)));
    accesses.push_back(read_access(stat_address(port, STAT_RESPONSES)));
    accesses.push_back(write_access(RegStatsClear, clear_data, strobe));
    for (int kind = 0; kind < NUM_STATS; kind++)
      accesses.push_back(read_access(stat_address(port, kind)));
    accesses.push_back(read_access(stat_address(port, STAT_ACCEPTED)));
    accesses.push_back(read_access(RegStatsClear));
    bus_run(accesses);
    foreach (accesses[i]) begin
      if (accesses[i].write) check(!accesses[i].slverr, $sformatf("%s: PSLVERR on STATS_CLEAR", label));
      else if (accesses[i].addr == RegStatsClear)
        check(accesses[i].rdata == 0 && !accesses[i].slverr, $sformatf(
              "%s: STATS_CLEAR read 0x%08h", label, accesses[i].rdata));
      else check_counter_read(accesses[i], changing);
    end

    // The read right behind an accepted clear holds no event
    if (clear_data[0])
      check(accesses[3].rdata == 0, $sformatf(
            "%s: port %0d ACCEPTED read 0x%08h in the cycle after STATS_CLEAR", label, port,
            accesses[3].rdata));
    $display("[%0d] %s: STATS_CLEAR 0x%0h strobe 0x%0h at cycle %0d, port %0d ACCEPTED %0d before, %0d after",
             env.now(), label, clear_data, strobe, accesses[2].cycle, port, accesses[0].rdata,
             accesses[3].rdata);
  endtask

  task stats_clear();
    int unsigned changing = 0;
    int unsigned round = 0;
    stats_setup();

    foreach (target[p]) target[p] = env.sources[p].requests_sent + 3000;
    env.traffic(3000, all_ports);
    env.wait_cycles(1500);
    while (traffic_running()) begin
      round++;
      random_counter_reads(CounterReadsPerBurst, changing);
      case (round % 8)
        1: clear_burst("clear", 32'h1, 4'hF);
        3: clear_burst("clear with PSTRB 0", 32'hFFFF_FFFF, 4'h0);
        5: clear_burst("write with bit 0 clear", 32'hFFFF_FFFE, 4'hF);
        default: ;
      endcase
      env.wait_cycles($urandom % 150);
    end
    $display("[%0d] %0d rounds of reads, %0d reads in a cycle the counter changed", env.now(),
             round, changing);
    check(changing >= 10, $sformatf("only %0d counter reads fell in a cycle the counter changed",
                                    changing));
    check(env.stats_model.clear_cycles.size() >= 2, $sformatf(
          "only %0d STATS_CLEAR writes during traffic", env.stats_model.clear_cycles.size()));
    env.report_progress(name);

    check_stats_at_idle("stats_clear at idle", 1'b0);
    check_every_kind("stats_clear");

    // A final clear at idle empties every counter
    bus_write(RegStatsClear, 32'h1);
    check_all_counters("after a clear at idle", 1'b1, 1'b0);
  endtask

  // Reset in mid-traffic

  task reset_stats();
    bus_access_t accesses[$];
    int unsigned changing = 0;
    longint unsigned out_of_reset;
    reg_info_t info;
    stats_setup();
    foreach (target[p]) target[p] = env.sources[p].requests_sent + 100000;
    env.traffic(100000, all_ports);
    env.wait_cycles(3000);
    random_counter_reads(CounterReadsPerBurst, changing);
    check_all_counters("before reset", 1'b0, 1'b0);
    env.report_progress("before reset");

    // Stop the generators and reset with everything in flight
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b1;
    foreach (env.sources[p])
      check(env.sb.outstanding[p] != 0, $sformatf("port %0d: nothing outstanding at the reset", p));
    env.reset_dut(5);
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b0;

    // Read counters from the first cycle after reset, back to back
    accesses.push_back(read_access(stat_address(0, STAT_RESPONSES)));
    for (int p = 0; p < NUM_PORTS; p++)
      for (int kind = 0; kind < NUM_STATS; kind++) accesses.push_back(read_access(stat_address(p, kind)));
    fork
      bus_run(accesses);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    while (accesses[$].cycle == 0) env.wait_cycles(1);
    check(accesses[0].cycle == out_of_reset + 1, $sformatf(
          "counter read set up in the first cycle after reset (%0d) completed at %0d",
          out_of_reset, accesses[0].cycle));
    foreach (accesses[i]) begin
      info = register_info(accesses[i].addr);
      check(accesses[i].rdata == 0 && !accesses[i].slverr, $sformatf(
            "%s read 0x%08h (slverr %0d) at cycle %0d after reset", info.name, accesses[i].rdata,
            accesses[i].slverr, accesses[i].cycle));
    end
    $display("[%0d] reset left cycle %0d, %0d counter reads from cycle %0d returned zero",
             env.now(), out_of_reset, accesses.size(), accesses[0].cycle - 1);

    // Counting restarts from zero
    stats_setup();
    foreach (target[p]) target[p] = env.sources[p].requests_sent + 600;
    env.traffic(600, all_ports);
    env.wait_cycles(500);
    random_counter_reads(CounterReadsPerBurst, changing);
    check_stats_at_idle("reset_stats at idle", 1'b1);
    check_every_kind("reset_stats after reset");
  endtask

  // Register map walk

  function void check_map_read(bus_access_t access, bit [31:0] expected, string label);
    reg_info_t info = register_info(access.addr);
    check(!access.slverr, $sformatf("%s: PSLVERR on a read of 0x%04h (%s)", label, access.addr,
                                    info.name));
    check(access.rdata == expected, $sformatf("%s: 0x%04h (%s) read 0x%08h, expected 0x%08h",
                                              label, access.addr, info.name, access.rdata,
                                              expected));
  endfunction

  // Read every word of the 64 KiB map and compare with the reset table
  task sweep_map(string label, bit [31:0] irq_status = 0, bit [31:0] table_status = 0);
    bus_access_t accesses[$];
    reg_info_t info;
    bit [31:0] expected;
    int unsigned mismatches = checks_failed;
    for (int unsigned addr = 0; addr < 32'h10000; addr += 4)
      accesses.push_back(read_access(16'(addr)));
    bus_run(accesses);
    foreach (accesses[i]) begin
      info = register_info(accesses[i].addr);
      expected = (info.access == ACCESS_WO) ? 32'h0 : info.reset_value;
      if (accesses[i].addr == REG_IRQ_STATUS) expected = irq_status;
      if (accesses[i].addr == REG_TABLE_STATUS) expected = table_status;
      check_map_read(accesses[i], expected, label);
    end
    $display("[%0d] %s: %0d words read, %0d mismatches", env.now(), label, accesses.size(),
             checks_failed - mismatches);
  endtask

  // Write every unmapped word and RO register; none of them may change anything
  task ignored_writes();
    bus_access_t accesses[$];
    reg_info_t info;
    for (int unsigned addr = 0; addr < 32'h10000; addr += 4) begin
      info = register_info(16'(addr));
      if (info.access inside {ACCESS_UNMAPPED, ACCESS_RO})
        accesses.push_back(write_access(16'(addr), {16'(addr), ~16'(addr)}, 4'($urandom)));
    end
    bus_run(accesses);
    foreach (accesses[i]) begin
      info = register_info(accesses[i].addr);
      check(!accesses[i].slverr, $sformatf("PSLVERR on a write to 0x%04h (%s)", accesses[i].addr,
                                           info.name));
    end
    $display("[%0d] %0d writes to unmapped and RO words", env.now(), accesses.size());
  endtask

  // Each RW register through all sixteen strobe patterns, every write read back at once
  task strobe_walk(bit [15:0] addr);
    bus_access_t accesses[$];
    reg_info_t info = register_info(addr);
    bit [31:0] value = info.reset_value;
    bit [31:0] data;
    for (int strobe = 0; strobe < 16; strobe++) begin
      data = $urandom;
      accesses.push_back(write_access(addr, data, 4'(strobe)));
      accesses.push_back(read_access(addr));
    end
    accesses.push_back(write_access(addr, info.reset_value));
    accesses.push_back(read_access(addr));
    bus_run(accesses);
    for (int i = 0; i < accesses.size(); i += 2) begin
      for (int b = 0; b < 4; b++)
        if (accesses[i].strobe[b]) value[b*8+:8] = accesses[i].wdata[b*8+:8];
      value &= info.mask;
      check(!accesses[i].slverr, $sformatf("PSLVERR on a write to 0x%04h (%s)", addr, info.name));
      check_map_read(accesses[i+1], value, $sformatf("write 0x%08h strobe 0x%0h",
                                                     accesses[i].wdata, accesses[i].strobe));
    end
  endtask

  // Distinct values in every region word, read back after all are written
  task region_decode();
    bus_access_t writes[$];
    bus_access_t reads[$];
    reg_info_t info;
    bit [31:0] value;
    for (int r = 0; r < env.num_regions; r++)
      for (int offset = 0; offset < 24; offset += 4) begin
        value = {8'(r), 8'(offset), 16'($urandom)};
        writes.push_back(write_access(REG_REGION_BASE + 16'(r * 32 + offset), value));
        reads.push_back(read_access(REG_REGION_BASE + 16'(r * 32 + offset)));
      end
    for (int w = 0; w < env.model.num_windows; w++)
      for (int offset = 0; offset < 20; offset += 4) begin
        value = {8'(w), 8'(offset), 16'($urandom)};
        writes.push_back(write_access(REG_WINDOW_BASE + 16'(w * 32 + offset), value));
        reads.push_back(read_access(REG_WINDOW_BASE + 16'(w * 32 + offset)));
      end
    for (int p = 0; p < NUM_PORTS; p++)
      for (int offset = 0; offset < 64; offset += 4) begin
        if (offset > REG_TRANSLATE_OFFSET && offset < 32) continue;
        writes.push_back(write_access(REG_IDENT_BASE + 16'(p * 64 + offset), $urandom));
        reads.push_back(read_access(REG_IDENT_BASE + 16'(p * 64 + offset)));
      end
    bus_run(writes);
    bus_run(reads);
    foreach (reads[i]) begin
      info = register_info(writes[i].addr);
      check(!writes[i].slverr, $sformatf("PSLVERR on a write to 0x%04h", writes[i].addr));
      check_map_read(reads[i], writes[i].wdata & info.mask, "distinct values");
      writes[i].wdata = info.reset_value;
    end

    // Restore the reset values
    bus_run(writes);
    $display("[%0d] %0d table words written with distinct values and restored", env.now(),
             writes.size());
  endtask

  // COMMIT_DONE through W1C, PSTRB and the interrupt
  task irq_walk(output bit [EPOCH_W-1:0] epoch);
    bus_access_t accesses[$];
    longint unsigned enable_cycle;
    bit [31:0] value;
    bit irq_seen[$];

    env.commit();
    epoch = 1;
    env.wait_cycles(10);
    accesses.push_back(read_access(REG_IRQ_STATUS));
    accesses.push_back(write_access(REG_IRQ_STATUS, 32'h7));
    accesses.push_back(read_access(REG_IRQ_STATUS));
    accesses.push_back(write_access(REG_IRQ_ENABLE, 32'h8, 4'h1));
    bus_run(accesses);
    check_map_read(accesses[0], 32'h8, "COMMIT_DONE after an idle commit");
    check_map_read(accesses[2], 32'h8, "IRQ_STATUS after writing 0 to COMMIT_DONE");

    // irq follows IRQ_ENABLE one cycle after the write takes effect
    enable_cycle = accesses[3].cycle;
    for (int i = 0; i < 3; i++) begin
      env.wait_cycles(1);
      irq_seen.push_back(env.cfg.cb.irq);
      check(env.now() == enable_cycle + 1 + i, $sformatf("irq sampled at %0d, expected %0d",
                                                         env.now(), enable_cycle + 1 + i));
    end
    check(irq_seen[0] == 1'b0 && irq_seen[1] == 1'b1 && irq_seen[2] == 1'b1, $sformatf(
          "irq %0d%0d%0d in the three cycles after IRQ_ENABLE was written at %0d", irq_seen[0],
          irq_seen[1], irq_seen[2], enable_cycle));

    // Clear COMMIT_DONE with PSTRB 0, since W1C ignores PSTRB
    bus_write(REG_IRQ_STATUS, 32'hFFFF_FFF8, 4'h0);
    enable_cycle = env.apb.last_access_cycle;
    irq_seen.delete();
    for (int i = 0; i < 2; i++) begin
      env.wait_cycles(1);
      irq_seen.push_back(env.cfg.cb.irq);
    end
    check(irq_seen[0] == 1'b1 && irq_seen[1] == 1'b0, $sformatf(
          "irq %0d%0d in the two cycles after COMMIT_DONE was cleared at %0d", irq_seen[0],
          irq_seen[1], enable_cycle));
    bus_write(REG_IRQ_ENABLE, 32'h0);
    bus_read(REG_IRQ_STATUS, value);
    check(value == 0, $sformatf("IRQ_STATUS 0x%08h after the clear", value));
  endtask

  // WO registers read 0 after a write
  task wo_walk();
    bus_access_t accesses[$];
    accesses.push_back(write_access(REG_COMMIT, 32'hFFFF_FFFE));
    accesses.push_back(read_access(REG_COMMIT));
    accesses.push_back(write_access(RegLogPop, 32'h1));
    accesses.push_back(read_access(RegLogPop));
    accesses.push_back(write_access(RegLogClear, 32'h3));
    accesses.push_back(read_access(RegLogClear));
    accesses.push_back(write_access(RegStatsClear, 32'h1));
    accesses.push_back(read_access(RegStatsClear));
    accesses.push_back(read_access(REG_TABLE_STATUS));
    bus_run(accesses);
    for (int i = 0; i < 8; i += 2) begin
      check(!accesses[i].slverr, $sformatf("PSLVERR on a write to 0x%04h", accesses[i].addr));
      check_map_read(accesses[i+1], 32'h0, "WO register after a write");
    end
    check_map_read(accesses[8], 32'h1, "TABLE_STATUS after a COMMIT write with bit 0 clear");
  endtask

  // A read outlives three commits, so the fourth COMMIT is refused
  task refused_commit();
    region_t regions[$];
    arn_tb_request held;
    bus_access_t accesses[$];
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1));
    env.program_regions(regions);
    env.commit();
    env.wait_cycles(30);
    held = env.sources[0].build(OP_READ, 64'h100000, 64);
    held.expected_reason = RSN_NONE;
    env.memories[0].extra_latency[held.hdr.addr] = 2500;
    env.sources[0].send('{held});
    while (env.memories[0].ar_count == 0) env.wait_cycles(1);
    for (int k = 0; k < 3; k++) env.commit();

    accesses.push_back(read_access(REG_TABLE_STATUS));
    accesses.push_back(write_access(REG_COMMIT, 32'h1));
    accesses.push_back(read_access(REG_TABLE_STATUS));
    accesses.push_back(write_access(REG_COMMIT, 32'h0));
    accesses.push_back(write_access(REG_COMMIT, 32'h1, 4'h0));
    accesses.push_back(read_access(REG_ID));
    bus_run(accesses);
    check(accesses[1].slverr, $sformatf("COMMIT at %0d accepted while its epoch had a read out",
                                        accesses[1].cycle));
    check(accesses[4].slverr, $sformatf("COMMIT with PSTRB 0 at %0d accepted while its epoch had a read out",
                                        accesses[4].cycle));
    foreach (accesses[i])
      if (i != 1 && i != 4)
        check(!accesses[i].slverr, $sformatf("PSLVERR on access %0d (0x%04h) beside a refused COMMIT",
                                             i, accesses[i].addr));
    check(accesses[0].rdata == accesses[2].rdata, $sformatf(
          "TABLE_STATUS 0x%08h before and 0x%08h after a refused COMMIT", accesses[0].rdata,
          accesses[2].rdata));
    check_map_read(accesses[5], 32'h4152_4E01, "ID after a refused COMMIT");
    $display("[%0d] COMMIT refused at cycles %0d and %0d, TABLE_STATUS 0x%08h", env.now(),
             accesses[1].cycle, accesses[4].cycle, accesses[2].rdata);
    env.drain();
  endtask

  // Accesses at byte offsets 1 to 3 act on the whole word, because PADDR[1:0] is ignored
  task byte_offset_walk(bit [15:0] registers[$]);
    bus_access_t accesses[$];
    bit [15:0] fixed[$] = '{REG_ID, REG_PARAMS};
    bit [31:0] data[$];
    bit [31:0] expected;
    reg_info_t info;
    int unsigned skew;

    // Write each register at one offset, read it back at another and at the word
    foreach (registers[i]) begin
      data.push_back($urandom);
      skew = 1 + $urandom % 3;
      accesses.push_back(write_access(registers[i] | 16'(skew), data[i]));
      accesses.push_back(read_access(registers[i] | 16'(1 + skew % 3)));
      accesses.push_back(read_access(registers[i]));
    end
    foreach (fixed[i])
      for (int offset = 1; offset < 4; offset++) accesses.push_back(read_access(fixed[i] | 16'(offset)));
    bus_run(accesses);

    // Compare, and keep the register model in step with the word written
    foreach (registers[i]) begin
      info = register_info(registers[i]);
      expected = data[i] & info.mask;
      env.model.register_write(registers[i], data[i], 4'hF);
      check(!accesses[3*i].slverr, $sformatf("PSLVERR on a write to 0x%04h", accesses[3*i].addr));
      check(accesses[3*i+1].rdata == expected, $sformatf(
            "%s written at 0x%04h, read 0x%08h at 0x%04h, expected 0x%08h", info.name,
            accesses[3*i].addr, accesses[3*i+1].rdata, accesses[3*i+1].addr, expected));
      check(accesses[3*i+2].rdata == expected, $sformatf(
            "%s written at 0x%04h, read 0x%08h at the word, expected 0x%08h", info.name,
            accesses[3*i].addr, accesses[3*i+2].rdata, expected));
    end
    for (int i = 3 * registers.size(); i < accesses.size(); i++) begin
      info = register_info(accesses[i].addr & 16'hFFFC);
      check(accesses[i].rdata == info.reset_value && !accesses[i].slverr, $sformatf(
            "%s read 0x%08h at 0x%04h, expected 0x%08h", info.name, accesses[i].rdata,
            accesses[i].addr, info.reset_value));
    end
    $display("[%0d] %0d registers written and read at byte offsets", env.now(),
             registers.size() + fixed.size());
  endtask

  task register_map();
    bit [EPOCH_W-1:0] epoch;
    bus_access_t accesses[$];
    longint unsigned out_of_reset;
    bit [15:0] rw_registers[$];
    int unsigned walked_regions[$];
    int unsigned walked_windows[$];
    reg_info_t params;

    // Reset values, then writes that must change nothing
    sweep_map("reset values");
    ignored_writes();
    sweep_map("after writes to unmapped and RO words");

    // RW registers with every strobe pattern
    rw_registers = '{REG_IRQ_ENABLE, RegCoalThreshold, RegCoalTimer};
    for (int p = 0; p < NUM_PORTS; p++) begin
      rw_registers.push_back(REG_IDENT_BASE + 16'(p * 64));
      rw_registers.push_back(REG_IDENT_BASE + 16'(p * 64) + REG_TRANSLATE_OFFSET);
      for (int k = 0; k < 8; k++) rw_registers.push_back(REG_IDENT_BASE + 16'(p * 64 + 32 + 4 * k));
    end
    walked_windows = '{0, 1, env.model.num_windows / 2, env.model.num_windows - 1};
    foreach (walked_windows[i])
      for (int offset = 0; offset < 20; offset += 4)
        rw_registers.push_back(REG_WINDOW_BASE + 16'(walked_windows[i] * 32 + offset));
    walked_regions = '{0, 1, env.num_regions / 2, env.num_regions - 1};
    foreach (walked_regions[i])
      for (int offset = 0; offset < 24; offset += 4)
        rw_registers.push_back(REG_REGION_BASE + 16'(walked_regions[i] * 32 + offset));
    foreach (rw_registers[i]) strobe_walk(rw_registers[i]);
    $display("[%0d] %0d RW registers walked through every strobe pattern", env.now(),
             rw_registers.size());
    region_decode();
    sweep_map("after the RW walk");

    // Interrupt status, WO registers and a refused COMMIT
    irq_walk(epoch);
    wo_walk();
    refused_commit();
    byte_offset_walk(rw_registers);

    // Leave non-reset values, then reset and access in the first cycle after it
    accesses.push_back(write_access(REG_IRQ_ENABLE, 32'hF));
    accesses.push_back(write_access(RegCoalThreshold, 32'h123));
    accesses.push_back(write_access(RegCoalTimer, 32'h4567));
    accesses.push_back(write_access(REG_IDENT_BASE + 16'h40, 32'h0456_0123));
    accesses.push_back(write_access(REG_REGION_BASE + 16'h14, 32'h0001_0F0F));
    bus_run(accesses);
    env.reset_dut(3);
    accesses.delete();
    accesses.push_back(read_access(REG_PARAMS));
    accesses.push_back(write_access(REG_IDENT_BASE + 16'h80, 32'h0ABC_0DEF, 4'h5));
    accesses.push_back(read_access(REG_IDENT_BASE + 16'h80));
    accesses.push_back(read_access(REG_IRQ_ENABLE));
    accesses.push_back(write_access(REG_IDENT_BASE + 16'h80, 32'h0FFF_0000));
    fork
      bus_run(accesses);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    while (accesses[$].cycle == 0) env.wait_cycles(1);
    check(accesses[0].cycle == out_of_reset + 1, $sformatf(
          "APB read set up in the first cycle after reset (%0d) completed at %0d", out_of_reset,
          accesses[0].cycle));
    params = register_info(REG_PARAMS);
    check_map_read(accesses[0], params.reset_value, "first cycle after reset");
    check_map_read(accesses[2], 32'h0FBC_00EF, "write in the second access after reset");
    check_map_read(accesses[3], 32'h0, "IRQ_ENABLE after reset");
    $display("[%0d] reset left cycle %0d, first access completed at %0d", env.now(), out_of_reset,
             accesses[0].cycle);
    sweep_map("after a second reset");
  endtask
