// Bandwidth regulator directed tests

typedef enum int unsigned {
  SWEEP_ENABLE_ON,
  SWEEP_ENABLE_OFF,
  SWEEP_PARTITION_TO,
  SWEEP_PARTITION_FROM,
  SWEEP_RATE,
  SWEEP_BURST,
  SWEEP_LIMIT
} sweep_setting_e;

class arn_tb_rate_tests;
  localparam bit [PART_W-1:0] Open = 8'd0;
  localparam bit [PART_W-1:0] Tenant = 8'd1;
  localparam bit [PART_W-1:0] Other = 8'd2;
  localparam int unsigned Partitions = 4;
  localparam longint unsigned TenantPage = 64'h100;
  localparam longint unsigned Pages = 64'h100;
  localparam bit [RATE_W-1:0] FullRate = '1;
  localparam int SweepLow = -3;
  localparam int SweepHigh = 5;
  localparam int unsigned FirstPairFault = 12;
  localparam int unsigned SecondPairFault = 13;
  localparam int unsigned FaultTarget = 14;
  localparam int unsigned FirstPairAxi = 9;
  localparam int unsigned AxiTarget = 10;
  localparam int unsigned PortRequests = 200;
  localparam int unsigned PortPartitions = 5;

  // Regulators 0 and 1 of ports 0 to 3 in the two phases of reg_ports. No two ports share a
  // pair of partitions, and the rates, bursts and limits of a regulator index differ by port.
  bit [PART_W-1:0] port_partition[2][NUM_PORTS][2] = '{
      '{'{8'd1, 8'd2}, '{8'd2, 8'd3}, '{8'd3, 8'd1}, '{8'd4, 8'd2}},
      '{'{8'd3, 8'd4}, '{8'd1, 8'd2}, '{8'd2, 8'd4}, '{8'd1, 8'd3}}};
  bit [RATE_W-1:0] port_rate[2][NUM_PORTS][2] = '{
      '{'{17'h0C00, 17'h1800}, '{17'h0600, 17'h0000}, '{17'h2400, 17'h0300},
        '{17'h0180, 17'h1200}},
      '{'{17'h0900, 17'h1E00}, '{17'h0F00, 17'h00C0}, '{17'h0000, 17'h1500},
        '{17'h1B00, 17'h0480}}};
  int unsigned port_burst[2][NUM_PORTS][2] = '{
      '{'{6, 3}, '{4, 10}, '{8, 5}, '{3, 12}},
      '{'{5, 7}, '{9, 3}, '{12, 4}, '{6, 8}}};
  int unsigned port_limit[2][NUM_PORTS][2] = '{
      '{'{3, 1024}, '{2, 1024}, '{1, 6}, '{4, 2}},
      '{'{2, 5}, '{1, 3}, '{1024, 2}, '{1024, 1}}};

  arn_tb_test test;
  arn_tb_env env;
  string name;
  longint unsigned next_addr;

  function new(arn_tb_test owner);
    test = owner;
    env = owner.env;
    name = owner.name;
    next_addr = TenantPage * PAGE_BYTES;
  endfunction

  static task run_rate_test(arn_tb_test owner, string test_name, output bit found);
    arn_tb_rate_tests tests;
    found = 1'b1;
    tests = new(owner);
    case (test_name)
      "reg_corners": tests.reg_corners();
      "reg_latency": tests.reg_latency();
      "reg_reset": tests.reg_reset();
      "reg_commit": tests.reg_commit();
      "reg_registers": begin
        owner.expect_responses = 1'b0;
        tests.reg_registers();
      end
      "reg_ports": tests.reg_ports();
      default: found = 1'b0;
    endcase
  endtask

  // Helpers

  // One region per partition over the tenant pages, every operation granted
  task open_partitions();
    region_t regions[$];
    for (int part = 0; part < Partitions; part++)
      regions.push_back(env.make_region(TenantPage, TenantPage + Pages - 1, 1, 1, 1, 1, part));
    env.program_regions(regions);
    env.commit();
  endtask

  // Fresh lines for every request, so reads and writes never meet
  function longint unsigned fresh_address(int unsigned lines = 1);
    longint unsigned addr = next_addr;
    next_addr += LINE_BYTES * 4;
    if (next_addr >= (TenantPage + Pages) * PAGE_BYTES - LINE_BYTES * 4)
      next_addr = TenantPage * PAGE_BYTES;
    return addr;
  endfunction

  // Read of one to three lines on its own key
  function arn_tb_request tenant_read(int unsigned port, bit [PART_W-1:0] partition,
                                      int unsigned lines = 1, bit [STREAM_W-1:0] stream = 0,
                                      bit [SRC_W-1:0] source = 12'h010);
    longint unsigned addr = fresh_address();

    // Start a three-line read half a line in, because a read is at most 256 bytes
    if (lines == 3)
      return env.sources[port].build(OP_READ, addr + LINE_BYTES / 2, 2 * LINE_BYTES, source,
                                     stream, 1'b0, partition);
    return env.sources[port].build(OP_READ, addr, lines * LINE_BYTES, source, stream, 1'b0,
                                   partition);
  endfunction

  function arn_tb_request tenant_request(int unsigned port, opcode_e opcode,
                                         bit [PART_W-1:0] partition, bit [STREAM_W-1:0] stream);
    longint unsigned addr = fresh_address();
    int unsigned length = (opcode == OP_READ || opcode == OP_WRITE) ? 64 :
        (opcode == OP_ATOMIC_COMPARE ? 16 : 8);
    return env.sources[port].build(opcode, addr, length, 12'h020, stream, 1'b0, partition,
                                   AMO_ADD);
  endfunction

  task regulator_write(int unsigned port, int unsigned index, bit [15:0] offset,
                       bit [31:0] value, output bit slverr, input bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    env.apb.access(1'b1, regulator_address(port, index, offset), value, strobe, unused, slverr);
  endtask

  task regulator_read(int unsigned port, int unsigned index, bit [15:0] offset,
                      output bit [31:0] value);
    env.apb.read(regulator_address(port, index, offset), value);
  endtask

  // Settings first, then the control word, so that the enable fills the level to the burst
  task configure(int unsigned port, int unsigned index, bit enable, bit [PART_W-1:0] partition,
                 bit [RATE_W-1:0] rate, int unsigned burst, int unsigned limit);
    bit slverr;
    regulator_write(port, index, REGULATOR_CONTROL, {16'b0, partition, 8'b0}, slverr);
    check(!slverr, $sformatf("%s: PSLVERR disabling port %0d regulator %0d", name, port, index));
    regulator_write(port, index, REGULATOR_RATE, 32'(rate), slverr);
    regulator_write(port, index, REGULATOR_BURST, burst, slverr);
    check(!slverr, $sformatf("%s: PSLVERR on BURST %0d of port %0d regulator %0d", name, burst,
                             port, index));
    regulator_write(port, index, REGULATOR_LIMIT, limit, slverr);
    regulator_write(port, index, REGULATOR_CONTROL, {16'b0, partition, 7'b0, enable}, slverr);
  endtask

  task disable_all();
    bit slverr;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int r = 0; r < env.model.num_regulators; r++)
        if (env.rate_model.regulators[p][r].enable)
          regulator_write(p, r, REGULATOR_CONTROL, {16'b0,
                          env.rate_model.regulators[p][r].partition, 8'b0}, slverr);
  endtask

  // Send requests in one header flit and wait for every answer
  task send_and_drain(int unsigned port, arn_tb_request requests[$], int first_slot = -1);
    env.sources[port].send(requests, 0, 0, first_slot);
    env.drain();
  endtask

  function void expect_outcome(arn_tb_request req, bit refused);
    req.expected_reason = refused ? RSN_RATE : RSN_NONE;
  endfunction

  task wait_decided(arn_tb_request req);
    int unsigned waited = 0;
    while (req.rate_outcome == RATE_PENDING && waited < 2000) begin
      env.wait_cycles(1);
      waited++;
    end
    check(req.rate_outcome != RATE_PENDING, $sformatf("%s: %s never decided", name,
                                                      req.describe()));
  endtask

  function bit [31:0] level_value(longint unsigned beats);
    return 32'(beats * LEVEL_ONE);
  endfunction

  // Read a regulator register and compare it with a figure the test works out on its own
  task expect_register(int unsigned port, int unsigned index, bit [15:0] offset,
                       bit [31:0] expected, string label);
    bit [31:0] value;
    regulator_read(port, index, offset, value);
    check(value == expected, $sformatf("%s: %s of port %0d regulator %0d reads 0x%08h, expected 0x%08h",
                                       name, label, port, index, value, expected));
  endtask

  // Corner cases

  task reg_corners();
    open_partitions();
    env.set_backpressure(100);
    env.memories[0].latency_min = 4;
    env.memories[0].latency_mean = 4;
    shared_level();
    lane_a_refused();
    limit_zero();
    zero_rate();
    refused_burst();
    sweep_all();
    partition_refused();
    disable_with_outstanding();
    shared_partition();
    refusal_between_permitted();
    ordered_overload();
    disable_all();
    test.check_stats_at_idle("reg_corners at idle", 1'b1);
    clear_refusals();
  endtask

  // STATS_CLEAR empties REFUSALS of every regulator
  task clear_refusals();
    bit [31:0] counted;
    regulator_read(0, 6, REGULATOR_REFUSALS, counted);
    check(counted != 0, $sformatf("%s: no refusals counted before STATS_CLEAR", name));
    env.apb.write(REG_STATS_CLEAR, 32'h1);
    expect_register(0, 6, REGULATOR_REFUSALS, 0, "REFUSALS after STATS_CLEAR");
    expect_register(0, 3, REGULATOR_REFUSALS, 0, "REFUSALS after STATS_CLEAR");
    $display("[%0d] %s: STATS_CLEAR emptied REFUSALS of %0d", env.now(), name, counted);
  endtask

  // Two three-line reads on one regulator with the level for one: lane A takes it
  task shared_level();
    arn_tb_request first;
    arn_tb_request second;
    bit [31:0] counted;
    $display("[%0d] %s: two lanes, level for one", env.now(), name);
    configure(0, 0, 1'b1, Tenant, 0, 3, 1024);
    regulator_read(0, 0, REGULATOR_REFUSALS, counted);
    first = tenant_read(0, Tenant, 3, 0);
    second = tenant_read(0, Tenant, 3, 1);
    expect_outcome(first, 1'b0);
    expect_outcome(second, 1'b1);
    send_and_drain(0, '{first, second});
    check(first.decision_cycle == second.decision_cycle && second.rate_lane_b, $sformatf(
          "%s: the pair was decided at cycles %0d and %0d", name, first.decision_cycle,
          second.decision_cycle));
    expect_register(0, 0, REGULATOR_LEVEL, 0, "LEVEL after the pair");
    expect_register(0, 0, REGULATOR_REFUSALS, counted + 1, "REFUSALS after the pair");
  endtask

  // Lane A needs more than the level and is refused, lane B fits and is accepted
  task lane_a_refused();
    arn_tb_request drain;
    arn_tb_request first;
    arn_tb_request second;
    $display("[%0d] %s: lane A refused, lane B accepted", env.now(), name);
    configure(0, 0, 1'b1, Tenant, 0, 3, 1024);
    drain = tenant_read(0, Tenant, 1);
    expect_outcome(drain, 1'b0);
    send_and_drain(0, '{drain});
    first = tenant_read(0, Tenant, 3, 0);
    second = tenant_read(0, Tenant, 1, 1);
    expect_outcome(first, 1'b1);
    expect_outcome(second, 1'b0);
    send_and_drain(0, '{first, second});
    expect_register(0, 0, REGULATOR_LEVEL, level_value(1), "LEVEL after lane B");

    // The same by the count: a pair takes both of LIMIT 2, and the third header is refused
    configure(0, 0, 1'b1, Tenant, 0, 64, 2);
    drain = tenant_read(0, Tenant, 1, 2);
    first = tenant_read(0, Tenant, 1, 0);
    second = tenant_read(0, Tenant, 1, 1);
    expect_outcome(drain, 1'b0);
    expect_outcome(first, 1'b0);
    expect_outcome(second, 1'b1);
    send_and_drain(0, '{drain, first, second});

    // At LIMIT 1 lane A takes the count and lane B is refused for it
    configure(0, 0, 1'b1, Tenant, 0, 64, 1);
    first = tenant_read(0, Tenant, 1, 0);
    second = tenant_read(0, Tenant, 1, 1);
    expect_outcome(first, 1'b0);
    expect_outcome(second, 1'b1);
    send_and_drain(0, '{first, second});
  endtask

  // LIMIT 0 refuses every opcode with a full level, answered FAULT RATE without data
  task limit_zero();
    arn_tb_request requests[$];
    opcode_e opcodes[$] = '{OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP,
                            OP_ATOMIC_COMPARE};
    $display("[%0d] %s: LIMIT 0 on every opcode", env.now(), name);
    configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
    foreach (opcodes[i]) begin
      requests.push_back(tenant_request(0, opcodes[i], Tenant, i));
      expect_outcome(requests[$], 1'b1);
    end
    env.sources[0].send(requests[0:3]);
    env.sources[0].send(requests[4:5]);
    env.drain();
    foreach (requests[i])
      check(requests[i].responded && requests[i].response.dcount == 0 &&
            requests[i].bursts_issued == 0, $sformatf("%s: refused %s answered with dcount %0d after %0d bursts",
                                                      name, requests[i].describe(),
                                                      requests[i].response.dcount,
                                                      requests[i].bursts_issued));
  endtask

  // RATE 0 never refills: BURST beats pass, then everything is refused
  task zero_rate();
    arn_tb_request request;
    bit [31:0] counted;
    $display("[%0d] %s: RATE 0", env.now(), name);
    configure(0, 0, 1'b1, Tenant, 0, 4, 1024);
    regulator_read(0, 0, REGULATOR_REFUSALS, counted);
    for (int i = 0; i < 6; i++) begin
      request = tenant_read(0, Tenant, 1, i);
      expect_outcome(request, i >= 4);
      send_and_drain(0, '{request});
      if (i == 4) env.wait_cycles(300);
    end
    expect_register(0, 0, REGULATOR_LEVEL, 0, "LEVEL at RATE 0");
    expect_register(0, 0, REGULATOR_REFUSALS, counted + 2, "REFUSALS at RATE 0");
  endtask

  // A BURST below 3 is refused with PSLVERR and changes nothing
  task refused_burst();
    bit slverr;
    bit [31:0] values[$] = '{0, 1, 2, 32'h0000_4002, 32'hFFFF_C000};
    $display("[%0d] %s: BURST below 3", env.now(), name);
    configure(0, 1, 1'b1, Other, 32'h100, 40, 1024);
    foreach (values[i]) begin
      regulator_write(0, 1, REGULATOR_BURST, values[i], slverr);
      check(slverr, $sformatf("%s: BURST write of 0x%08h accepted", name, values[i]));
      expect_register(0, 1, REGULATOR_BURST, 40, "BURST after a refused write");
    end

    // Strobes that leave a legal value, and one that leaves 2
    regulator_write(0, 1, REGULATOR_BURST, 32'h0000_0102, slverr, 4'h2);
    check(!slverr, $sformatf("%s: BURST write of byte 1 refused", name));
    expect_register(0, 1, REGULATOR_BURST, 32'h128, "BURST after a byte 1 write");
    regulator_write(0, 1, REGULATOR_BURST, 32'h0000_0002, slverr, 4'h3);
    check(slverr, $sformatf("%s: BURST write leaving 2 accepted", name));
    expect_register(0, 1, REGULATOR_BURST, 32'h128, "BURST after a refused strobe write");
    regulator_write(0, 1, REGULATOR_BURST, 3, slverr);
    check(!slverr, $sformatf("%s: BURST write of 3 refused", name));
    regulator_write(0, 1, REGULATOR_CONTROL, {16'b0, Other, 8'b0}, slverr);
  endtask

  // Settings written in every cycle around a lookup and a decision

  task sweep_all();
    for (int setting = SWEEP_ENABLE_ON; setting <= SWEEP_LIMIT; setting++)
      sweep(sweep_setting_e'(setting));
    configure(0, 0, 1'b0, Tenant, 0, 3, 1024);
  endtask

  // Before each round, leave regulator 0 in the state the write is measured against
  task sweep_prepare(sweep_setting_e setting);
    arn_tb_request drain;
    case (setting)
      SWEEP_ENABLE_ON: configure(0, 0, 1'b0, Tenant, FullRate, 64, 0);
      SWEEP_ENABLE_OFF: configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
      SWEEP_PARTITION_TO: configure(0, 0, 1'b1, Other, FullRate, 64, 0);
      SWEEP_PARTITION_FROM: configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
      SWEEP_LIMIT: configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
      SWEEP_BURST: configure(0, 0, 1'b1, Tenant, 0, 64, 1024);
      default: begin
        // Empty the level with a three-line read at RATE 0
        configure(0, 0, 1'b1, Tenant, 0, 3, 1024);
        drain = tenant_read(0, Tenant, 3, 9);
        expect_outcome(drain, 1'b0);
        send_and_drain(0, '{drain});
      end
    endcase
    env.wait_cycles(4);
  endtask

  task sweep_write(sweep_setting_e setting);
    bit slverr;
    case (setting)
      SWEEP_ENABLE_ON: regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 7'b0, 1'b1}, slverr);
      SWEEP_ENABLE_OFF: regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
      SWEEP_PARTITION_TO: regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 7'b0, 1'b1}, slverr);
      SWEEP_PARTITION_FROM: regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Other, 7'b0, 1'b1}, slverr);
      SWEEP_RATE: regulator_write(0, 0, REGULATOR_RATE, 32'(FullRate), slverr);
      SWEEP_BURST: regulator_write(0, 0, REGULATOR_BURST, 3, slverr);
      default: regulator_write(0, 0, REGULATOR_LIMIT, 16, slverr);
    endcase
    check(!slverr, $sformatf("%s: PSLVERR on the sweep write of setting %0d", name, setting));
  endtask

  // Outcome by the rules of the specification for a write in cycle write_cycle
  function bit sweep_refuses(sweep_setting_e setting, arn_tb_request req, bit lane_b,
                             longint unsigned write_cycle);
    case (setting)
      SWEEP_ENABLE_ON, SWEEP_PARTITION_TO: return write_cycle < req.lookup_cycle;
      SWEEP_ENABLE_OFF, SWEEP_PARTITION_FROM: return write_cycle >= req.lookup_cycle;
      SWEEP_RATE: return write_cycle + 2 > req.decision_cycle;
      SWEEP_BURST: return lane_b && write_cycle < req.decision_cycle;
      default: return write_cycle >= req.decision_cycle;
    endcase
  endfunction

  task sweep(sweep_setting_e setting);
    arn_tb_request requests[$];
    arn_tb_request lead;
    int offset;
    int unsigned rounds = 0;
    bit covered[int];
    bit refused;
    int unsigned refusals = 0;
    for (int delay = 0; delay < 16; delay++) begin
      sweep_prepare(setting);
      requests.delete();
      if (setting == SWEEP_BURST) begin
        requests.push_back(tenant_read(0, Tenant, 3, 0));
        requests.push_back(tenant_read(0, Tenant, 3, 1));
      end else begin
        requests.push_back(tenant_read(0, Tenant, 1, 0));
      end
      lead = requests[0];
      fork
        begin
          env.wait_cycles(delay);
          env.sources[0].send(requests, 0, 0, delay % 2);
        end
        begin
          env.wait_cycles(8);
          sweep_write(setting);
        end
      join
      wait_decided(requests[$]);
      env.drain();
      offset = int'(env.apb.last_access_cycle) - int'(lead.lookup_cycle);
      covered[offset] = 1'b1;
      foreach (requests[i]) begin
        refused = sweep_refuses(setting, requests[i], i == 1, env.apb.last_access_cycle);
        refusals += refused;
        check(requests[i].response.reason == (refused ? RSN_RATE : RSN_NONE), $sformatf(
              "%s: sweep of setting %0d, write %0d cycles after the lookup: %s answered reason %0d, expected %0d",
              name, setting, offset, requests[i].describe(), requests[i].response.reason,
              refused ? RSN_RATE : RSN_NONE));
      end
      rounds++;
    end
    for (int d = SweepLow; d <= SweepHigh; d++)
      check(covered.exists(d), $sformatf("%s: sweep of setting %0d never wrote %0d cycles from the lookup",
                                         name, setting, d));
    $display("[%0d] %s: setting %0d written in %0d rounds around the lookup, %0d refusals", env.now(),
             name, setting, rounds, refusals);

    // The level must stay within the burst after the clamp
    if (setting == SWEEP_BURST)
      check(env.rate_model.regulators[0][0].level <= level_value(3), $sformatf(
            "%s: level 0x%08h above BURST 3 after the sweep", name,
            env.rate_model.regulators[0][0].level));
  endtask

  // A PARTITION change with requests outstanding is refused, ENABLE included

  task partition_refused();
    arn_tb_request slow;
    bit slverr;
    $display("[%0d] %s: PARTITION write with requests outstanding", env.now(), name);
    configure(0, 2, 1'b1, Tenant, FullRate, 64, 1024);
    slow = tenant_read(0, Tenant, 1, 20);
    env.memories[0].extra_latency[slow.hdr.addr] = 400;
    expect_outcome(slow, 1'b0);
    env.sources[0].send('{slow});
    while (env.rate_model.regulators[0][2].outstanding == 0) env.wait_cycles(1);
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Other, 8'b0}, slverr);
    check(slverr, $sformatf("%s: PARTITION moved with a request outstanding", name));
    expect_register(0, 2, REGULATOR_CONTROL, {16'b0, Tenant, 7'b0, 1'b1}, "CONTROL after the refused move");

    // A write that changes only ENABLE, or keeps PARTITION, is accepted
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
    check(!slverr, $sformatf("%s: disable with a request outstanding refused", name));
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Other, 7'b0, 1'b1}, slverr, 4'h1);
    check(!slverr, $sformatf("%s: enable through byte 0 refused", name));
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Other, 7'b0, 1'b1}, slverr, 4'h2);
    check(slverr, $sformatf("%s: PARTITION moved through byte 1 with a request outstanding", name));
    env.drain();
    expect_register(0, 2, REGULATOR_OUTSTANDING, 0, "OUTSTANDING after the slow read");
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Other, 7'b0, 1'b1}, slverr);
    check(!slverr, $sformatf("%s: PARTITION move refused with nothing outstanding", name));
    regulator_write(0, 2, REGULATOR_CONTROL, {16'b0, Other, 8'b0}, slverr);
  endtask

  // Accepted requests stay counted against their regulator while it is disabled
  task disable_with_outstanding();
    arn_tb_request slow[$];
    arn_tb_request request;
    bit slverr;
    $display("[%0d] %s: disable and enable with requests outstanding", env.now(), name);
    configure(0, 0, 1'b1, Tenant, FullRate, 64, 2);
    for (int i = 0; i < 2; i++) begin
      slow.push_back(tenant_read(0, Tenant, 1, 21 + i));
      env.memories[0].extra_latency[slow[i].hdr.addr] = 500;
      expect_outcome(slow[i], 1'b0);
    end
    env.sources[0].send(slow);
    while (env.rate_model.regulators[0][0].outstanding != 2) env.wait_cycles(1);

    // Disabled: not regulated, and the count stays
    regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
    request = tenant_read(0, Tenant, 1, 23);
    expect_outcome(request, 1'b0);
    env.sources[0].send('{request});
    wait_decided(request);
    expect_register(0, 0, REGULATOR_OUTSTANDING, 2, "OUTSTANDING while disabled");

    // Enabled again: the count still binds
    regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 7'b0, 1'b1}, slverr);
    request = tenant_read(0, Tenant, 1, 24);
    expect_outcome(request, 1'b1);
    env.sources[0].send('{request});
    wait_decided(request);

    // Disabled again while the slow reads retire
    regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
    env.drain();
    expect_register(0, 0, REGULATOR_OUTSTANDING, 0, "OUTSTANDING after retiring while disabled");
    regulator_write(0, 0, REGULATOR_CONTROL, {16'b0, Tenant, 7'b0, 1'b1}, slverr);
    request = tenant_read(0, Tenant, 1, 25);
    expect_outcome(request, 1'b0);
    send_and_drain(0, '{request});
    configure(0, 0, 1'b0, Tenant, 0, 3, 1024);
  endtask

  // Two regulators on one partition: the lower index governs
  task shared_partition();
    arn_tb_request request;
    bit slverr;
    $display("[%0d] %s: two regulators on one partition", env.now(), name);
    configure(0, 5, 1'b1, Tenant, FullRate, 64, 1024);
    configure(0, 3, 1'b1, Tenant, FullRate, 64, 0);
    request = tenant_read(0, Tenant, 1, 26);
    expect_outcome(request, 1'b1);
    send_and_drain(0, '{request});
    expect_register(0, 3, REGULATOR_REFUSALS, 1, "REFUSALS of the lower regulator");
    expect_register(0, 5, REGULATOR_REFUSALS, 0, "REFUSALS of the higher regulator");
    regulator_write(0, 3, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
    request = tenant_read(0, Tenant, 1, 27);
    expect_outcome(request, 1'b0);
    send_and_drain(0, '{request});
    check(request.regulator == 5, $sformatf("%s: request governed by regulator %0d, expected 5",
                                            name, request.regulator));
    regulator_write(0, 5, REGULATOR_CONTROL, {16'b0, Tenant, 8'b0}, slverr);
  endtask

  // A refusal between two permitted headers of one ordered key waits for the first
  task refusal_between_permitted();
    arn_tb_request first;
    arn_tb_request refused;
    arn_tb_request last;
    $display("[%0d] %s: refusal between permitted headers on one key", env.now(), name);
    configure(0, 4, 1'b1, Tenant, FullRate, 64, 0);
    first = tenant_read(0, Open, 1, 30);
    refused = tenant_read(0, Tenant, 1, 30);
    last = tenant_read(0, Open, 1, 30);
    env.memories[0].extra_latency[first.hdr.addr] = 200;
    expect_outcome(first, 1'b0);
    expect_outcome(refused, 1'b1);
    expect_outcome(last, 1'b0);
    send_and_drain(0, '{first, refused, last});
    check(first.response_cycle <= refused.response_cycle &&
          refused.response_cycle <= last.response_cycle &&
          refused.response_cycle >= first.header_cycle + 200, $sformatf(
          "%s: responses at %0d, %0d and %0d, the refusal not held behind the slow read", name,
          first.response_cycle, refused.response_cycle, last.response_cycle));
    configure(0, 4, 1'b0, Tenant, 0, 3, 1024);
  endtask

  // One ordered key refused at two per cycle fills the fault slots, and intake then stops for
  // every tenant of the port until the slow head of the key answers
  task ordered_overload();
    localparam int unsigned Flits = 600;
    arn_tb_request slow;
    arn_tb_request requests[$];
    arn_tb_request refused[$];
    arn_tb_request probe;
    int unsigned waiting;
    int unsigned peak = 0;
    int unsigned taken;
    longint unsigned last_taken = 0;
    $display("[%0d] %s: one ordered key refused above one per cycle", env.now(), name);
    configure(0, 6, 1'b1, Tenant, FullRate, 64, 0);
    slow = tenant_read(0, Open, 1, 40);
    env.memories[0].extra_latency[slow.hdr.addr] = 4000;
    expect_outcome(slow, 1'b0);
    env.sources[0].send('{slow});
    for (int f = 0; f < Flits; f++) begin
      requests.delete();
      for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
        requests.push_back(env.sources[0].build(OP_READ, 64'h100000 + (s % 2) * LINE_BYTES, 64,
                                                12'h010, 40, 1'b0, Tenant));
        expect_outcome(requests[$], 1'b1);
        refused.push_back(requests[$]);
      end
      env.sources[0].send(requests);
    end

    // Watch the link stall while the head is out
    taken = env.sources[0].flits_sent;
    while (!slow.responded) begin
      env.wait_cycles(1);
      waiting = env.rate_model.refused_requests[0][6];
      if (waiting > peak) peak = waiting;
      if (env.sources[0].flits_sent != taken) last_taken = env.now();
      taken = env.sources[0].flits_sent;
      if (probe == null && env.now() > last_taken + 100) begin
        probe = tenant_read(0, Other, 1, 41, 12'h030);
        expect_outcome(probe, 1'b0);
        env.sources[0].send('{probe});
      end
    end
    env.drain();
    $display("[%0d] %s: %0d refusals decided at the peak, last flit taken at %0d, slow read answered at %0d",
             env.now(), name, peak, last_taken, slow.response_cycle);
    check(peak >= NUM_FAULT_SLOTS && peak <= NUM_FAULT_SLOTS + DQ_DEPTH, $sformatf(
          "%s: %0d refusals decided at the peak, expected the %0d fault slots and at most %0d decided behind them",
          name, peak, NUM_FAULT_SLOTS, DQ_DEPTH));
    check(slow.response_cycle > last_taken + 1000, $sformatf(
          "%s: the link took a flit at %0d, less than 1,000 cycles before the slow read answered at %0d",
          name, last_taken, slow.response_cycle));
    foreach (refused[i])
      if (i > 0)
        check(refused[i].response_cycle >= refused[i-1].response_cycle, $sformatf(
              "%s: %s answered at %0d before the request ahead of it", name,
              refused[i].describe(), refused[i].response_cycle));
    configure(0, 6, 1'b0, Tenant, 0, 3, 1024);
  endtask

  // Zero-load latency of refusals and accepted requests in every slot

  task reg_latency();
    arn_tb_flit_source source = env.sources[0];
    arn_tb_request requests[$];
    arn_tb_request req;
    int unsigned figure;
    open_partitions();
    env.set_backpressure(100);
    env.memories[0].latency_min = 4;
    env.memories[0].latency_mean = 0;
    configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
    configure(0, 1, 1'b1, Other, FullRate, 64, 1024);
    env.wait_cycles(20);

    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      // A lone refusal
      req = tenant_request(0, slot % 2 ? OP_WRITE : OP_READ, Tenant, slot);
      expect_outcome(req, 1'b1);
      send_and_drain(0, '{req}, slot);
      figure = req.response_valid_cycle - req.header_cycle;
      $display("[%0d] %s: refused %s in slot %0d, flit to response valid %0d cycles", env.now(),
               name, req.is_read() ? "READ" : "WRITE", slot, figure);
      check(figure <= FirstPairFault && figure <= FaultTarget, $sformatf(
            "%s: lone refusal in slot %0d took %0d cycles (budget %0d, target %0d)", name, slot,
            figure, FirstPairFault, FaultTarget));

      // A lone accepted read and write
      req = tenant_request(0, OP_READ, Other, slot + 8);
      expect_outcome(req, 1'b0);
      send_and_drain(0, '{req}, slot);
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("[%0d] %s: accepted READ in slot %0d, flit to ARVALID %0d cycles", env.now(), name,
               slot, figure);
      check(figure <= FirstPairAxi && figure <= AxiTarget, $sformatf(
            "%s: accepted READ in slot %0d took %0d cycles to ARVALID (target %0d)", name, slot,
            figure, AxiTarget));
      req = tenant_request(0, OP_WRITE, Other, slot + 8);
      expect_outcome(req, 1'b0);
      send_and_drain(0, '{req}, slot);
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("[%0d] %s: accepted WRITE in slot %0d, flit to AWVALID %0d cycles", env.now(),
               name, slot, figure);
      check(figure <= AxiTarget, $sformatf(
            "%s: accepted WRITE in slot %0d took %0d cycles to AWVALID (target %0d)", name, slot,
            figure, AxiTarget));
    end

    // Third and fourth headers behind accepted reads on other keys
    for (int slot = 2; slot < SLOTS_PER_FLIT; slot++) begin
      requests.delete();
      for (int s = 0; s < slot; s++) begin
        requests.push_back(tenant_request(0, OP_READ, Other, 16 + s));
        expect_outcome(requests[$], 1'b0);
      end
      req = tenant_request(0, OP_READ, Tenant, 20 + slot);
      expect_outcome(req, 1'b1);
      requests.push_back(req);
      send_and_drain(0, requests);
      figure = req.response_valid_cycle - req.header_cycle;
      $display("[%0d] %s: refusal as header %0d behind accepted reads, flit to response valid %0d cycles",
               env.now(), name, slot + 1, figure);
      check(figure <= SecondPairFault, $sformatf(
            "%s: refusal as header %0d took %0d cycles (budget %0d)", name, slot + 1, figure,
            SecondPairFault));

      requests.delete();
      for (int s = 0; s < slot; s++) begin
        requests.push_back(tenant_request(0, OP_READ, Tenant, 24 + s));
        expect_outcome(requests[$], 1'b1);
      end
      req = tenant_request(0, OP_READ, Other, 28 + slot);
      expect_outcome(req, 1'b0);
      requests.push_back(req);
      send_and_drain(0, requests);
      figure = req.axi_valid_cycle - req.header_cycle;
      $display("[%0d] %s: accepted READ as header %0d behind refusals, flit to ARVALID %0d cycles",
               env.now(), name, slot + 1, figure);
      check(figure <= AxiTarget, $sformatf(
            "%s: accepted READ as header %0d took %0d cycles to ARVALID (target %0d)", name,
            slot + 1, figure, AxiTarget));
    end
    disable_all();
  endtask

  // Reset with regulators busy on every port

  task reg_reset();
    bit [31:0] value;
    arn_tb_request first;
    longint unsigned out_of_reset;
    bit busy;
    open_partitions();
    env.set_backpressure(80);
    foreach (env.sources[p]) begin
      configure(p, 0, 1'b1, Tenant, 32'h4000, 12, 24);
      configure(p, 7, 1'b1, Other, 32'h8000, 6, 1024);
      env.sources[p].partitions = '{Open, Tenant, Other};
      env.sources[p].page_low = TenantPage;
      env.sources[p].page_high = TenantPage + 64'h3F;
      env.memories[p].latency_mean = 200;
    end
    foreach (test.target[p]) test.target[p] = env.sources[p].requests_sent + 100000;
    env.traffic(100000, test.all_ports);

    // Wait for partly drained levels and outstanding requests on every port
    for (int waited = 0; waited < 20000; waited += 10) begin
      env.wait_cycles(10);
      busy = 1'b1;
      foreach (env.sources[p])
        if (env.rate_model.regulators[p][0].outstanding == 0 ||
            env.rate_model.regulators[p][7].outstanding == 0 ||
            env.rate_model.regulators[p][0].level >= level_value(12) ||
            env.rate_model.regulators[p][0].refusals == 0)
          busy = 1'b0;
      if (busy && waited > 1000) break;
    end
    check(busy, $sformatf("%s: regulators never busy on every port before the reset", name));
    env.report_progress("before reset");
    foreach (env.sources[p])
      $display("[%0d] %s: port %0d regulator 0 level 0x%08h outstanding %0d refusals %0d, regulator 7 outstanding %0d",
               env.now(), name, p, env.rate_model.regulators[p][0].level,
               env.rate_model.regulators[p][0].outstanding,
               env.rate_model.regulators[p][0].refusals,
               env.rate_model.regulators[p][7].outstanding);

    // Reset, with a flit and a regulator read set up for the first cycle after it
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b1;
    env.reset_dut(4);
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b0;
    first = tenant_read(0, Tenant, 1, 50);
    first.expected_reason = RSN_NO_MATCH;
    env.sources[0].send('{first});
    fork
      regulator_read(0, 0, REGULATOR_BURST, value);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    env.wait_cycles(3);
    check(env.apb.last_access_cycle == out_of_reset + 1 && value == MIN_BURST, $sformatf(
          "%s: BURST read set up in the first cycle after reset (%0d) completed at %0d with 0x%08h",
          name, out_of_reset, env.apb.last_access_cycle, value));
    env.wait_cycles(30);
    check(first.responded && first.header_cycle == out_of_reset, $sformatf(
          "%s: flit of the first cycle after reset taken at %0d (reset ended at %0d), answered %0d",
          name, first.header_cycle, out_of_reset, first.responded));
    env.drain();
    every_register_at_reset("after the reset");

    // The regulators work again after reset
    open_partitions();
    foreach (env.sources[p]) begin
      configure(p, 0, 1'b1, Tenant, 32'h4000, 12, 24);
      env.memories[p].latency_mean = 20;
    end
    test.run_traffic(200, test.all_ports);
    env.drain();
  endtask

  // Every regulator register of every port holds its reset value
  task every_register_at_reset(string label, bit settings_only = 1'b0);
    arn_tb_test::bus_access_t accesses[$];
    bit [31:0] expected;
    arn_tb_test::reg_info_t info;
    int unsigned wrong = 0;
    for (int p = 0; p < NUM_PORTS; p++)
      for (int r = 0; r < NUM_REGULATORS; r++)
        for (int offset = 0; offset < (settings_only ? 16 : 32); offset += 4)
          accesses.push_back(test.read_access(regulator_address(p, r, offset)));
    test.bus_run(accesses);
    foreach (accesses[i]) begin
      info = test.register_info(accesses[i].addr);
      expected = info.reset_value;
      if (accesses[i].rdata != expected) wrong++;
      check(accesses[i].rdata == expected, $sformatf("%s %s: %s reads 0x%08h, reset value 0x%08h",
                                                     name, label, info.name, accesses[i].rdata,
                                                     expected));
    end
    $display("[%0d] %s %s: %0d regulator words read, %0d differ from their reset value", env.now(),
             name, label, accesses.size(), wrong);
  endtask

  // COMMIT with refusals in flight behind slow reads

  task reg_commit();
    localparam int unsigned Keys = 4;
    localparam int unsigned Behind = 6;
    arn_tb_request slow[$];
    arn_tb_request refused[$];
    arn_tb_request request;
    longint unsigned last_old;
    bit done;
    int unsigned polls = 0;
    int unsigned old_version;
    open_partitions();
    env.set_backpressure(100);
    configure(0, 0, 1'b1, Tenant, FullRate, 64, 0);
    for (int k = 0; k < Keys; k++) begin
      slow.push_back(tenant_read(0, Open, 1, 50 + k, 12'h020));
      env.memories[0].extra_latency[slow[k].hdr.addr] = 300 + 50 * k;
      expect_outcome(slow[k], 1'b0);
      env.sources[0].send('{slow[k]});
      for (int i = 0; i < Behind; i++) begin
        request = tenant_request(0, i % 2 ? OP_WRITE : OP_READ, Tenant, 50 + k);
        expect_outcome(request, 1'b1);
        refused.push_back(request);
      end
      env.sources[0].send(refused[k*Behind : k*Behind+3]);
      env.sources[0].send(refused[k*Behind+4 : k*Behind+Behind-1]);
    end
    foreach (refused[i]) wait_decided(refused[i]);
    old_version = env.model.latest_version();

    // Commit the same table, so that only the epoch moves
    open_partitions();
    foreach (refused[i])
      check(refused[i].rate_version == old_version && !refused[i].responded, $sformatf(
            "%s: %s not an old-table refusal in flight at the COMMIT", name,
            refused[i].describe()));

    // COMMIT_DONE stays clear while an old refusal is out
    while (test.any_pending(refused)) begin
      env.read_commit_done(done);
      polls++;
      check(!done || !test.any_pending(refused), $sformatf(
            "%s: COMMIT_DONE set at %0d with old-table refusals in flight", name,
            env.apb.last_access_cycle));
    end
    last_old = 0;
    foreach (refused[i]) if (refused[i].response_cycle > last_old) last_old = refused[i].response_cycle;
    env.wait_commit_done(name);
    $display("[%0d] %s: COMMIT_DONE polled %0d times while refusals were held, last old refusal left at %0d, done read at %0d",
             env.now(), name, polls, last_old, env.apb.last_access_cycle);
    env.drain();
    disable_all();
  endtask

  // Every regulator register: reset values, read-back, strobes, PARAMS

  task reg_registers();
    arn_tb_test::bus_access_t accesses[$];
    arn_tb_test::reg_info_t info;
    bit [31:0] value;
    bit [31:0] expected;
    bit [15:0] addr;
    bit [15:0] offsets[$] = '{REGULATOR_CONTROL, REGULATOR_RATE, REGULATOR_BURST, REGULATOR_LIMIT};
    int unsigned walked = 0;

    // PARAMS and the reset values
    env.apb.read(REG_PARAMS, value);
    check(value == {4'(env.model.num_regulators - 1), 28'h404_0080}, $sformatf(
          "%s: PARAMS reads 0x%08h", name, value));
    every_register_at_reset("at reset");

    // Each RW register through every strobe pattern
    for (int p = 0; p < NUM_PORTS; p++)
      for (int r = 0; r < env.model.num_regulators; r++)
        foreach (offsets[o]) begin
          addr = regulator_address(p, r, offsets[o]);
          strobe_walk(addr);
          walked++;
        end
    $display("[%0d] %s: %0d regulator registers walked through every strobe pattern", env.now(),
             name, walked);

    // BURST values around the PSLVERR bound on every port
    accesses.delete();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int burst = 0; burst <= MIN_BURST; burst++) begin
        accesses.push_back(test.write_access(regulator_address(p, 1, REGULATOR_BURST), 32'(burst)));
        accesses.push_back(test.read_access(regulator_address(p, 1, REGULATOR_BURST)));
      end
    test.bus_run(accesses);
    for (int i = 0; i < accesses.size(); i += 2) begin
      check(accesses[i].slverr == (accesses[i].wdata < MIN_BURST), $sformatf(
            "%s: BURST write of %0d to 0x%04h answered with PSLVERR %0d", name, accesses[i].wdata,
            accesses[i].addr, accesses[i].slverr));
      check(accesses[i+1].rdata == MIN_BURST, $sformatf(
            "%s: BURST reads %0d after a write of %0d", name, accesses[i+1].rdata,
            accesses[i].wdata));
    end

    // Writes to the RO and reserved words are ignored
    accesses.delete();
    for (int p = 0; p < NUM_PORTS; p++)
      for (int r = 0; r < env.model.num_regulators; r++)
        for (int offset = 16; offset < 32; offset += 4) begin
          addr = regulator_address(p, r, offset);
          accesses.push_back(test.read_access(addr));
          accesses.push_back(test.write_access(addr, $urandom, 4'hF));
          accesses.push_back(test.read_access(addr));
        end
    test.bus_run(accesses);
    for (int i = 0; i < accesses.size(); i += 3) begin
      info = test.register_info(accesses[i].addr);
      check(!accesses[i+1].slverr && accesses[i+2].rdata == accesses[i].rdata, $sformatf(
            "%s: %s read 0x%08h, then 0x%08h after a write of 0x%08h (PSLVERR %0d)", name,
            info.name, accesses[i].rdata, accesses[i+2].rdata, accesses[i+1].wdata,
            accesses[i+1].slverr));
    end
    accesses.delete();

    // Words past the last port and at byte offsets
    for (int addr_word = 16'h2800; addr_word < 16'h2900; addr_word += 4)
      accesses.push_back(test.read_access(16'(addr_word)));
    accesses.push_back(test.write_access(regulator_address(2, 9, REGULATOR_LIMIT) | 16'h3,
                                         32'h0000_0123));
    accesses.push_back(test.read_access(regulator_address(2, 9, REGULATOR_LIMIT) | 16'h1));
    test.bus_run(accesses);
    foreach (accesses[i]) begin
      if (accesses[i].write) begin
        check(!accesses[i].slverr, $sformatf("%s: PSLVERR on a write to 0x%04h", name,
                                             accesses[i].addr));
        continue;
      end
      info = test.register_info(accesses[i].addr & 16'hFFFC);
      expected = (accesses[i].addr & 16'hFFFC) == regulator_address(2, 9, REGULATOR_LIMIT) ?
          32'h123 : info.reset_value;
      check(accesses[i].rdata == expected, $sformatf("%s: %s at 0x%04h reads 0x%08h, expected 0x%08h",
                                                     name, info.name, accesses[i].addr,
                                                     accesses[i].rdata, expected));
    end

    // An enable fills LEVEL to BURST, read in the next cycle before any refill
    accesses.delete();
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_BURST), 37));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_RATE), 32'h1_0000));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_CONTROL), 32'h0301));
    accesses.push_back(test.read_access(regulator_address(1, 4, REGULATOR_LEVEL)));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_BURST), 5));
    accesses.push_back(test.read_access(regulator_address(1, 4, REGULATOR_LEVEL)));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_CONTROL), 32'h0300));
    accesses.push_back(test.read_access(regulator_address(1, 4, REGULATOR_LEVEL)));
    test.bus_run(accesses);
    check(accesses[3].rdata == level_value(37), $sformatf("%s: LEVEL 0x%08h after the enable, expected BURST 37",
                                                          name, accesses[3].rdata));
    check(accesses[5].rdata == level_value(5), $sformatf("%s: LEVEL 0x%08h after BURST 5", name,
                                                         accesses[5].rdata));
    check(accesses[7].rdata == level_value(5), $sformatf("%s: LEVEL 0x%08h when disabled at BURST 5",
                                                         name, accesses[7].rdata));
    accesses.delete();
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_BURST), MIN_BURST));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_RATE), 0));
    accesses.push_back(test.write_access(regulator_address(1, 4, REGULATOR_CONTROL), 0));
    accesses.push_back(test.write_access(regulator_address(2, 9, REGULATOR_LIMIT), RESET_LIMIT));
    test.bus_run(accesses);
    env.wait_cycles(8);
    every_register_at_reset("after the walk", 1'b1);
  endtask

  // One RW regulator register through all sixteen strobe patterns, each write read back
  task strobe_walk(bit [15:0] addr);
    arn_tb_test::bus_access_t accesses[$];
    arn_tb_test::reg_info_t info = test.register_info(addr);
    bit [31:0] value = info.reset_value;
    bit [31:0] merged;
    bit refuse;
    for (int strobe = 0; strobe < 16; strobe++) begin
      accesses.push_back(test.write_access(addr, $urandom, 4'(strobe)));
      accesses.push_back(test.read_access(addr));
    end
    accesses.push_back(test.write_access(addr, info.reset_value));
    accesses.push_back(test.read_access(addr));
    test.bus_run(accesses);
    for (int i = 0; i < accesses.size(); i += 2) begin
      merged = value;
      for (int b = 0; b < 4; b++)
        if (accesses[i].strobe[b]) merged[b*8+:8] = accesses[i].wdata[b*8+:8];
      merged &= info.mask;
      refuse = (addr % 16'h20 == REGULATOR_BURST) && merged < MIN_BURST;
      if (!refuse) value = merged;
      check(accesses[i].slverr == refuse, $sformatf("%s: %s write 0x%08h strobe 0x%0h, PSLVERR %0d",
                                                    name, info.name, accesses[i].wdata,
                                                    accesses[i].strobe, accesses[i].slverr));
      check(accesses[i+1].rdata == value, $sformatf(
            "%s: %s reads 0x%08h after write 0x%08h strobe 0x%0h, expected 0x%08h", name,
            info.name, accesses[i+1].rdata, accesses[i].wdata, accesses[i].strobe, value));
    end
  endtask

  // Regulators of every port under settings of their own

  // Every port with its own partitions, rates, bursts and limits on regulators 0 and 1, so that
  // a port governed by or read through the regulators of another port is answered differently
  task reg_ports();
    region_t regions[$];
    bit [31:0] value;
    int unsigned refused[NUM_PORTS][2];
    int unsigned accepted[NUM_PORTS][2];
    int unsigned port_refused[NUM_PORTS];
    int unsigned sweeps = 0;
    arn_tb_request req;
    bit refused_then;
    string change;

    // Keep the APB accesses for the replay, and permit every operation of partitions 0 to 4
    env.rate_model.keep_accesses = 1'b1;
    for (int part = 0; part < PortPartitions; part++)
      regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, part));
    env.program_regions(regions);
    env.commit();

    // Send a random mix on every partition, with a fabric slow enough for LIMIT to bind
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012};
      env.sources[p].partitions = '{8'd0, 8'd1, 8'd2, 8'd3, 8'd4};
      env.sources[p].num_streams = 8;
      env.sources[p].malformed_weight = 2;
      env.memories[p].latency_min = 4;
      env.memories[p].latency_mean = 40;
    end

    // Run each phase of settings on every port, reading every regulator word as it runs
    for (int phase = 0; phase < 2; phase++) begin
      foreach (env.sources[p])
        for (int r = 0; r < 2; r++)
          configure(p, r, 1'b1, port_partition[phase][p][r], port_rate[phase][p][r],
                    port_burst[phase][p][r], port_limit[phase][p][r]);
      $display("[%0d] %s phase %0d: regulators 0 and 1 of every port set", env.now(), name, phase);
      read_every_port();
      sweeps++;
      foreach (test.target[p]) test.target[p] = env.sources[p].requests_sent + PortRequests;
      env.traffic(PortRequests, test.all_ports);
      while (test.traffic_running()) begin
        read_every_port();
        sweeps++;
        env.wait_cycles(40);
      end
      env.drain();
      read_every_port();
      sweeps++;
      env.report_progress(name);
    end
    $display("[%0d] %s: %0d sweeps of the regulator words of every port, each read checked by the regulator model",
             env.now(), name, sweeps);

    // Count every port's outcomes by regulator
    foreach (refused[p, r]) begin
      refused[p][r] = 0;
      accepted[p][r] = 0;
    end
    foreach (port_refused[p]) port_refused[p] = 0;
    foreach (env.sb.history[i]) begin
      req = env.sb.history[i];
      if (req.rate_outcome == RATE_REFUSED) begin
        port_refused[req.port]++;
        if (req.regulator >= 0 && req.regulator < 2) refused[req.port][req.regulator]++;
      end
      if (req.rate_outcome == RATE_ACCEPTED && req.regulator >= 0 && req.regulator < 2)
        accepted[req.port][req.regulator]++;
    end

    // Read REFUSALS and REFUSED of every port against the refusals answered
    test.check_stats_at_idle({name, " at idle"}, 1'b1);
    foreach (env.sources[p]) begin
      for (int r = 0; r < 2; r++)
        expect_register(p, r, REGULATOR_REFUSALS, refused[p][r], "REFUSALS");
      env.apb.read(stat_address(p, STAT_REFUSED), value);
      check(value == port_refused[p], $sformatf("%s: port %0d REFUSED reads %0d, %0d refusals answered",
                                                name, p, value, port_refused[p]));
      $display("%s: port %0d, regulator 0 accepted %0d and refused %0d, regulator 1 accepted %0d and refused %0d",
               name, p, accepted[p][0], refused[p][0], accepted[p][1], refused[p][1]);
    end

    // Require every regulator to accept and refuse, and every other port's settings to change an
    // answer and its words to differ from a read. These counts only show that the cases occurred,
    // so a zero fails the test but a count adds no passed check.
    foreach (env.sources[p]) begin
      for (int r = 0; r < 2; r++)
        if (accepted[p][r] == 0 || refused[p][r] == 0)
          report_error($sformatf("%s: port %0d regulator %0d accepted %0d and refused %0d", name,
                                 p, r, accepted[p][r], refused[p][r]));
      foreach (env.sources[q]) begin
        if (q == p) continue;
        req = first_changed(p, q, refused_then);
        if (req == null)
          report_error($sformatf("%s: no answer of port %0d would change under the regulator settings of port %0d",
                                 name, p, q));
        else begin
          change = refused_then ? "refuse" : "not refuse";
          $display("%s: port %0d under the settings of port %0d would first %s %s, decided in cycle %0d",
                   name, p, q, change, req.describe(), req.decision_cycle);
        end
        $display("%s: reads of port %0d unlike port %0d: %0d of settings, %0d of LEVEL, OUTSTANDING and REFUSALS",
                 name, p, q, env.rate_model.reads_unlike[p][q][0], env.rate_model.reads_unlike[p][q][1]);
        for (int kind = 0; kind < 2; kind++)
          if (env.rate_model.reads_unlike[p][q][kind] == 0)
            report_error($sformatf("%s: no read of port %0d %s differs from port %0d", name, p,
                                   kind == 0 ? "settings" : "state", q));
      end
    end
  endtask

  // Every word of regulators 0 and 1 of every port
  task read_every_port();
    bit [31:0] value;
    foreach (env.sources[p])
      for (int r = 0; r < 2; r++)
        for (bit [15:0] offset = REGULATOR_CONTROL; offset <= REGULATOR_REFUSALS; offset += 4)
          regulator_read(p, r, offset, value);
  endtask

  // Register word of a setting
  function bit [31:0] setting_word(regulator_state_t state, bit [15:0] offset);
    case (offset)
      REGULATOR_CONTROL: return {16'b0, state.partition, 7'b0, state.enable};
      REGULATOR_RATE: return 32'(state.rate);
      REGULATOR_BURST: return 32'(state.burst);
      REGULATOR_LIMIT: return 32'(state.limit);
      default: return '0;
    endcase
  endfunction

  // Regulator after an accepted write that acts on the update of its access cycle
  function regulator_state_t applied_setting(regulator_state_t state, apb_seen_t access);
    bit [15:0] offset = access.addr % 16'h20;
    bit [31:0] word = setting_word(state, offset);
    for (int b = 0; b < 4; b++) if (access.strobe[b]) word[b*8+:8] = access.wdata[b*8+:8];
    case (offset)
      REGULATOR_CONTROL: begin
        if (word[0] && !state.enable) state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
        state.enable = word[0];
        state.partition = word[15:8];
      end
      REGULATOR_RATE: state.rate = word[RATE_W-1:0];
      REGULATOR_BURST: begin
        state.burst = word[BURST_W-1:0];
        if (state.level > longint'(state.burst) * LEVEL_ONE)
          state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
      end
      REGULATOR_LIMIT: state.limit = word[LIMIT_W-1:0];
      default: ;
    endcase
    return state;
  endfunction

  // Replay the lookups, decisions and retires of a port with the accepted regulator writes of
  // another port, and return the first request whose refusal would differ, or null. Until that
  // request every answer and retire is the one seen, so the replay is exact up to it.
  function arn_tb_request first_changed(int unsigned port, int unsigned other,
                                        output bit refused_then);
    regulator_state_t bank[NUM_REGULATORS];
    arn_tb_request reqs[$];
    int unsigned lookups[longint unsigned][$];
    int unsigned decisions[longint unsigned][$];
    int unsigned retires[longint unsigned][$];
    apb_seen_t writes[longint unsigned][$];
    int governed[$];
    bit taken_here[$];
    arn_tb_request req;
    longint unsigned start = 64'hFFFF_FFFF_FFFF_FFFF;
    longint unsigned stop = 0;
    int unsigned cost[NUM_REGULATORS];
    int unsigned taken[NUM_REGULATORS];
    int unsigned retired[NUM_REGULATORS];
    longint level;
    longint cap;
    bit refuse;
    int found;
    int unsigned index;
    int unsigned position;

    // Index the port's requests and the other port's writes by cycle
    refused_then = 1'b0;
    foreach (env.sb.history[i]) begin
      req = env.sb.history[i];
      if (req.port != port || req.rate_outcome == RATE_PENDING) continue;
      index = reqs.size();
      reqs.push_back(req);
      governed.push_back(-1);
      taken_here.push_back(1'b0);
      lookups[req.lookup_cycle].push_back(index);
      decisions[req.decision_cycle].push_back(index);
      if (req.rate_retire_cycle != 0) retires[req.rate_retire_cycle].push_back(index);
      if (req.lookup_cycle < start) start = req.lookup_cycle;
      if (req.rate_retire_cycle > stop) stop = req.rate_retire_cycle;
      if (req.decision_cycle > stop) stop = req.decision_cycle;
    end
    foreach (env.rate_model.accesses[i]) begin
      apb_seen_t access = env.rate_model.accesses[i];
      if (!access.write || access.slverr || !is_regulator_address(access.addr)) continue;
      position = (access.addr - REG_REGULATOR_BASE) % 16'h200;
      if ((access.addr - REG_REGULATOR_BASE) / 16'h200 != other ||
          position / 16'h20 >= env.model.num_regulators)
        continue;
      writes[access.cycle].push_back(access);
      if (access.cycle < start) start = access.cycle;
    end
    foreach (bank[r]) bank[r] = regulator_reset_value();

    // Step the cycles in the order of the regulator model
    for (longint unsigned cycle = start; cycle <= stop; cycle++) begin
      foreach (cost[r]) begin
        cost[r] = 0;
        taken[r] = 0;
        retired[r] = 0;
      end
      if (lookups.exists(cycle))
        foreach (lookups[cycle][i]) begin
          found = -1;
          for (int r = 0; r < env.model.num_regulators && found < 0; r++)
            if (bank[r].enable && bank[r].partition == reqs[lookups[cycle][i]].hdr.partition)
              found = r;
          governed[lookups[cycle][i]] = found;
        end
      if (decisions.exists(cycle))
        foreach (decisions[cycle][i]) begin
          index = decisions[cycle][i];
          req = reqs[index];
          refuse = 1'b0;
          found = governed[index];
          if (req.rate_permit && found >= 0) begin
            level = longint'(bank[found].level) - longint'(cost[found]) * LEVEL_ONE;
            if (level >= longint'(request_cost(req)) * LEVEL_ONE &&
                longint'(bank[found].outstanding) + taken[found] < bank[found].limit) begin
              cost[found] += request_cost(req);
              taken[found]++;
              taken_here[index] = 1'b1;
            end else begin
              refuse = 1'b1;
            end
          end
          if (refuse != (req.rate_outcome == RATE_REFUSED)) begin
            refused_then = refuse;
            return req;
          end
        end
      if (retires.exists(cycle))
        foreach (retires[cycle][i])
          if (taken_here[retires[cycle][i]]) retired[governed[retires[cycle][i]]]++;
      foreach (bank[r]) begin
        level = longint'(bank[r].level) - longint'(cost[r]) * LEVEL_ONE + longint'(bank[r].rate);
        cap = longint'(bank[r].burst) * LEVEL_ONE;
        bank[r].level = LEVEL_W'((level > cap) ? cap : level);
        bank[r].outstanding = OUTSTANDING_W'(longint'(bank[r].outstanding) + taken[r] - retired[r]);
      end
      if (writes.exists(cycle))
        foreach (writes[cycle][i]) begin
          position = (writes[cycle][i].addr - REG_REGULATOR_BASE) % 16'h200;
          bank[position/16'h20] = applied_setting(bank[position/16'h20], writes[cycle][i]);
        end
    end
    return null;
  endfunction
endclass
