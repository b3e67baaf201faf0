// Long regulator tests

// Request and its response as seen on the link
class arn_tb_rate_request;
  int unsigned port;
  req_hdr_t hdr;
  int unsigned ordinal;
  longint unsigned header_cycle;
  longint unsigned credit_cycle;
  longint unsigned decision_cycle;
  bit decided;
  bit responded;
  rsp_hdr_t response;
  longint unsigned valid_cycle;
  longint unsigned response_cycle;
  longint unsigned tx_flits_at_credit;
  longint unsigned tx_flits_at_valid;
  arn_tb_rate_request earlier;

  // Beats the request moves on AXI
  function int unsigned cost();
    longint unsigned first = hdr.addr;
    if (hdr.opcode != OP_READ && hdr.opcode != OP_WRITE) return 1;
    return int'((first + hdr.length - 1) / LINE_BYTES - first / LINE_BYTES + 1);
  endfunction

  function bit accepted();
    return responded && response.status inside {ST_OK, ST_FABRIC_ERROR};
  endfunction

  function bit refused();
    return responded && response.status == ST_FAULT && response.reason == RSN_RATE;
  endfunction

  function bit denied();
    return responded && response.status inside {ST_POISON, ST_FAULT} && response.reason != RSN_RATE;
  endfunction

  function bit [17:0] key();
    return {hdr.source, hdr.stream};
  endfunction
endclass

class arn_tb_rate_header_flit;
  arn_tb_rate_request requests[$];
endclass

// Link monitor that frames both directions of one port
class arn_tb_rate_monitor;
  int unsigned port;
  virtual arn_tb_link_if vif;

  arn_tb_rate_request requests[$];
  arn_tb_rate_request open[bit [23:0]];
  arn_tb_rate_request last_on_key[bit [17:0]];

  // One entry per flit awaiting its credit, null for a data flit
  arn_tb_rate_header_flit returns[$];
  int unsigned rx_data_left;

  int unsigned tx_data_left;
  longint unsigned tx_flits;
  longint unsigned tx_valid_since;
  longint unsigned tx_flits_at_valid;
  bit tx_was_valid;

  function new(int unsigned port, virtual arn_tb_link_if vif);
    this.port = port;
    this.vif = vif;
  endfunction

  function void clear();
    open.delete();
    last_on_key.delete();
    returns.delete();
    rx_data_left = 0;
    tx_data_left = 0;
    tx_was_valid = 1'b0;
  endfunction

  function void take_request_flit(line_t flit, longint unsigned cycle);
    arn_tb_rate_header_flit header;
    arn_tb_rate_request req;
    req_hdr_t hdr;

    // Count off the data flits of the last header flit
    if (rx_data_left != 0) begin
      rx_data_left--;
      returns.push_back(null);
      return;
    end

    // Record every header that is not NOP
    header = new();
    for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
      hdr = flit[s*SLOT_W+:SLOT_W];
      if (hdr.opcode == OP_NOP) continue;
      req = new();
      req.port = port;
      req.hdr = hdr;
      req.ordinal = header.requests.size();
      req.header_cycle = cycle;
      if (!hdr.unordered) begin
        if (last_on_key.exists(req.key())) req.earlier = last_on_key[req.key()];
        last_on_key[req.key()] = req;
      end
      open[{hdr.source, hdr.rtag}] = req;
      requests.push_back(req);
      header.requests.push_back(req);
      rx_data_left += hdr.dcount;
    end
    returns.push_back(header);
  endfunction

  // Credit pulse of the oldest flit, which fixes the decision cycles of a header flit
  function void take_credit(longint unsigned cycle);
    arn_tb_rate_header_flit header;
    if (returns.size() == 0) begin
      report_error($sformatf("port %0d: credit returned with no flit outstanding", port));
      return;
    end
    header = returns.pop_front();
    if (header == null) return;
    foreach (header.requests[i]) begin
      header.requests[i].credit_cycle = cycle;
      header.requests[i].decision_cycle = cycle + ((header.requests[i].ordinal < 2) ? 3 : 4);
      header.requests[i].decided = 1'b1;
      header.requests[i].tx_flits_at_credit = tx_flits;
    end
  endfunction

  function void take_response_flit(line_t flit, longint unsigned cycle);
    rsp_hdr_t rsp;
    arn_tb_rate_request req;
    if (tx_data_left != 0) begin
      tx_data_left--;
      return;
    end
    for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
      rsp = flit[s*SLOT_W+:SLOT_W];
      if (rsp.opcode == OP_NOP) continue;
      tx_data_left += rsp.dcount;
      if (!open.exists({rsp.source, rsp.rtag})) begin
        report_error($sformatf("port %0d: response to source 0x%0h rtag 0x%0h matches no request",
                               port, rsp.source, rsp.rtag));
        continue;
      end
      req = open[{rsp.source, rsp.rtag}];
      open.delete({rsp.source, rsp.rtag});
      req.responded = 1'b1;
      req.response = rsp;
      req.valid_cycle = tx_valid_since;
      req.response_cycle = cycle;
      req.tx_flits_at_valid = tx_flits_at_valid;
    end
  endfunction

  // Sample between edges, where every driver has settled for the coming edge
  task run();
    longint unsigned cycle;
    forever begin
      @(negedge vif.clk);
      if (!vif.rst_n) begin
        clear();
        continue;
      end
      cycle = vif.cycle;
      if (vif.rx_valid && vif.rx_ready) take_request_flit(vif.rx_flit, cycle);
      if (vif.rx_credit_return) take_credit(cycle);
      if (vif.tx_valid) begin
        if (!tx_was_valid) begin
          tx_valid_since = cycle;
          tx_flits_at_valid = tx_flits;
        end
        tx_was_valid = 1'b1;
        if (vif.tx_ready) begin
          take_response_flit(vif.tx_flit, cycle);
          tx_flits++;
          tx_was_valid = 1'b0;
        end
      end else begin
        tx_was_valid = 1'b0;
      end
    end
  endtask
endclass

// Window of one regulator with the most accepted beats over its bound
typedef struct {
  longint excess;
  longint first_cycle;
  longint last_cycle;
  longint beats;
} rate_window_t;

class arn_tb_rate_perf_tests;
  localparam int unsigned RunCycles = 100000;
  localparam int unsigned CommitInterval = 5000;
  localparam int unsigned OfferedHundredths = 81;
  localparam longint RateOne = 65536;
  localparam int unsigned LargestRate = (1 << RATE_W) - 1;
  localparam int unsigned OpenLimit = 2047;
  localparam bit [15:0] RegulatorBase = 16'h2000;
  localparam longint unsigned TenantPage = 64'h100;
  localparam longint unsigned TenantPages = 64;

  // Conformance settings, rotated over the tenants of each port
  localparam int unsigned ConformanceRates[4] = '{655, 1966, 3277, 4588};
  localparam int unsigned ConformanceBursts[4] = '{3, 10, 50, 400};
  localparam real ConformanceOverload = 2.0;

  // Over-policing settings, one tenant a port
  localparam int unsigned PolicedRates[NUM_PORTS] = '{5243, 7864, 10486, 13107};
  localparam int unsigned PolicedBurst = 6;
  localparam real PolicedOverload = 3.0;
  localparam real PolicedShare = 0.97;

  // Isolation port, its tenants and the tenant that floods it
  localparam int unsigned IsolationPort = 0;
  localparam int unsigned IsolationHundredths = 60;
  localparam bit [PART_W-1:0] HogPartition = 8'd3;
  localparam bit [SRC_W-1:0] HogSource = 12'h030;
  localparam int unsigned HogStreams = 8;
  localparam int unsigned HogOnlyPercent = 50;
  localparam longint unsigned HogPage = 64'h200;
  localparam int unsigned HogRate = 6554;
  localparam int unsigned HogBurst = 6;
  localparam int unsigned HogLongRate = 39322;
  localparam int unsigned HogLongLimit = 32;
  localparam int unsigned LimitSettle = 2000;
  localparam real HogMinimum = 1.2;
  localparam real HogMaximum = 1.5;
  localparam int unsigned FaultTarget = 14;
  localparam int unsigned FaultCreditCycle = 2;
  localparam int unsigned MinimumFaults = 100;
  localparam int unsigned HandshakeBinCycles = 5;
  localparam int unsigned HandshakeBins = 20;
  localparam real KeptShare = 0.97;

  arn_tb_test test;
  arn_tb_env env;
  string name;
  arn_tb_rate_monitor monitors[NUM_PORTS];

  bit hog_long;
  int unsigned hog_stream;

  function new(arn_tb_test owner);
    test = owner;
    env = owner.env;
    name = owner.name;
  endfunction

  static task run_rate_test(arn_tb_test owner, string test_name, output bit found);
    arn_tb_rate_perf_tests tests;
    found = 1'b1;
    case (test_name)
      "reg_conformance", "reg_no_overpolicing", "reg_isolation", "reg_isolation_handshake",
          "reg_throughput": begin
        tests = new(owner);
        tests.start_monitors();
        case (test_name)
          "reg_conformance": tests.reg_conformance();
          "reg_no_overpolicing": tests.reg_no_overpolicing();
          "reg_isolation": tests.reg_isolation(1'b0);
          "reg_isolation_handshake": tests.reg_isolation(1'b1);
          default: tests.reg_throughput();
        endcase
      end
      default: found = 1'b0;
    endcase
  endtask

  task start_monitors();
    foreach (monitors[p]) begin
      automatic int unsigned port = p;
      monitors[port] = new(port, link_vifs[port]);
      fork
        monitors[port].run();
      join_none
    end
  endtask

  // Settings and table

  task set_regulator(int unsigned port, int unsigned index, bit [PART_W-1:0] partition,
                     int unsigned rate, int unsigned burst, int unsigned limit);
    bit [15:0] base = RegulatorBase + 16'(port * 16'h200) + 16'(index * 16'h20);
    env.apb.write(base + 16'h04, rate);
    env.apb.write(base + 16'h08, burst);
    env.apb.write(base + 16'h0C, limit);
    env.apb.write(base + 16'h00, {16'b0, partition, 7'b0, 1'b1});
  endtask

  // Give the first decision cycles under the new rate and under the new limit
  task change_regulator(int unsigned port, int unsigned index, int unsigned rate,
                        int unsigned limit, output longint unsigned rate_cycle,
                        output longint unsigned limit_cycle);
    bit [15:0] base = RegulatorBase + 16'(port * 16'h200) + 16'(index * 16'h20);
    env.apb.write(base + 16'h04, rate);
    rate_cycle = env.apb.last_access_cycle + 1;
    env.apb.write(base + 16'h0C, limit);
    limit_cycle = env.apb.last_access_cycle + 1;
  endtask

  // One region a tenant over the traffic pages, sources above 0x7FF denied by the regions and
  // those above 0xBFF by the identity
  task tenant_table(bit [PART_W-1:0] partitions[$], bit flood_pages, output region_t regions[$]);
    ident_t ident;
    regions.delete();
    foreach (partitions[i])
      regions.push_back(env.make_region(TenantPage, TenantPage + TenantPages - 1, 1, 1, 1, 1,
                                        partitions[i], 12'h000, 12'h7FF));
    if (flood_pages)
      regions.push_back(env.make_region(HogPage, HogPage + TenantPages - 1, 1, 1, 1, 1,
                                        HogPartition, 12'h000, 12'h7FF));
    env.program_regions(regions);
    ident = '0;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    foreach (env.sources[p]) env.apb.write_ident(p, ident);
    env.commit();
  endtask

  // Mix, pacing and fabric of the throughput target
  function void mission_traffic(int unsigned port, bit [PART_W-1:0] partitions[$]);
    env.memories[port].ar_ready_percent = 80;
    env.memories[port].aw_ready_percent = 80;
    env.memories[port].w_ready_percent = 80;
    env.memories[port].r_valid_percent = 80;
    env.memories[port].b_valid_percent = 80;
    env.memories[port].latency_min = 2;
    env.memories[port].latency_mean = 398;
    env.sources[port].sources = '{12'h010, 12'h011, 12'h012, 12'h013, 12'h014, 12'h015, 12'h016,
                                  12'h017, 12'h800, 12'hC00};
    env.sources[port].partitions = partitions;
    env.sources[port].read_weight = 33;
    env.sources[port].write_weight = 33;
    env.sources[port].atomic_weight = 34;
    env.sources[port].malformed_weight = 0;
    env.sources[port].long_percent = 100;
    env.sources[port].gap_percent = 0;
    env.sources[port].idle_percent = 0;
    env.sources[port].num_streams = 16;
    env.sources[port].max_outstanding = 4000;
    env.sources[port].rate_hundredths = OfferedHundredths;
    env.sinks[port].ready_percent = OfferedHundredths;
  endfunction

  // Measurements

  // Worst window by a prefix-sum scan. With G(k) = 2^16 x (beats decided before cycle k) -
  // RATE x k, a window of cycles i to j exceeds RATE x T by G(j + 1) - G(i), and between two
  // decisions G only falls, so only decision cycles need to be visited.
  function rate_window_t worst_window(longint beats_at[longint unsigned], longint rate);
    rate_window_t worst = '{excess: -(longint'(1) << 62), first_cycle: 0, last_cycle: 0, beats: 0};
    longint beats = 0;
    longint lowest = 0;
    longint lowest_beats = 0;
    longint lowest_cycle = 0;
    longint opening;
    longint closing;
    bit started = 1'b0;
    foreach (beats_at[c]) begin
      opening = beats * RateOne - rate * longint'(c);
      if (!started || opening < lowest) begin
        lowest = opening;
        lowest_beats = beats;
        lowest_cycle = longint'(c);
        started = 1'b1;
      end
      beats += beats_at[c];
      closing = beats * RateOne - rate * (longint'(c) + 1);
      if (closing - lowest > worst.excess)
        worst = '{excess: closing - lowest, first_cycle: lowest_cycle, last_cycle: longint'(c),
                  beats: beats - lowest_beats};
    end
    return worst;
  endfunction

  // Accepted beats of one tenant by decision cycle, within [from, to)
  function void beats_by_cycle(int unsigned port, bit [PART_W-1:0] partition, longint unsigned from,
                               longint unsigned to, ref longint beats_at[longint unsigned]);
    arn_tb_rate_request req;
    beats_at.delete();
    foreach (monitors[port].requests[i]) begin
      req = monitors[port].requests[i];
      if (req.hdr.partition != partition || !req.accepted()) continue;
      if (req.decision_cycle < from || req.decision_cycle >= to) continue;
      if (beats_at.exists(req.decision_cycle)) beats_at[req.decision_cycle] += req.cost();
      else beats_at[req.decision_cycle] = req.cost();
    end
  endfunction

  // Check the bound over every window and report the worst
  function void check_windows(string label, int unsigned port, bit [PART_W-1:0] partition,
                              longint unsigned from, longint unsigned to, int unsigned rate,
                              int unsigned burst);
    longint beats_at[longint unsigned];
    rate_window_t worst;
    real bound;
    beats_by_cycle(port, partition, from, to, beats_at);
    if (beats_at.size() == 0) begin
      report_error($sformatf("%s: port %0d partition %0d accepted nothing to judge", label, port,
                             partition));
      return;
    end
    worst = worst_window(beats_at, rate);
    bound = real'(rate) * (worst.last_cycle - worst.first_cycle + 1) / RateOne + burst;
    $display("%s: port %0d partition %0d, rate %0d burst %0d: worst window cycles %0d to %0d (%0d cycles) holds %0d beats against a bound of %.2f, %.2f beats over RATE x T",
             label, port, partition, rate, burst, worst.first_cycle, worst.last_cycle,
             worst.last_cycle - worst.first_cycle + 1, worst.beats, bound,
             real'(worst.excess) / RateOne);
    check(worst.excess <= longint'(burst) * RateOne, $sformatf(
          "%s: port %0d partition %0d accepted %0d beats in cycles %0d to %0d, above RATE x T / 2^16 + BURST = %.2f",
          label, port, partition, worst.beats, worst.first_cycle, worst.last_cycle, bound));
  endfunction

  // Offered, accepted and refused beats and requests of one tenant, by decision cycle
  function void tenant_totals(int unsigned port, bit [PART_W-1:0] partition, longint unsigned from,
                              longint unsigned to, output longint offered_beats,
                              output longint accepted_beats, output int unsigned refused);
    arn_tb_rate_request req;
    offered_beats = 0;
    accepted_beats = 0;
    refused = 0;
    foreach (monitors[port].requests[i]) begin
      req = monitors[port].requests[i];
      if (req.hdr.partition != partition || req.decision_cycle < from ||
          req.decision_cycle >= to)
        continue;
      if (req.accepted()) begin
        accepted_beats += req.cost();
        offered_beats += req.cost();
      end else if (req.refused()) begin
        refused++;
        offered_beats += req.cost();
      end
    end
  endfunction

  function void check_decided();
    foreach (monitors[p])
      foreach (monitors[p].requests[i])
        if (!monitors[p].requests[i].decided || !monitors[p].requests[i].responded) begin
          report_error($sformatf("port %0d: request of source 0x%0h rtag 0x%0h %s", p,
                                 monitors[p].requests[i].hdr.source,
                                 monitors[p].requests[i].hdr.rtag,
                                 monitors[p].requests[i].decided ? "never answered" :
                                     "never returned its header flit's credit"));
          return;
        end
  endfunction

  // Tests

  // Several tenants a port, each offered well above its regulator's rate
  task reg_conformance();
    bit [PART_W-1:0] partitions[$] = '{8'd1, 8'd2, 8'd3, 8'd4};
    region_t regions[$];
    longint unsigned start;
    longint offered;
    longint accepted;
    int unsigned refused;
    int unsigned rate;
    int unsigned burst;
    real allowance;

    // Set each port's regulators and permitted traffic
    tenant_table(partitions, 1'b0, regions);
    foreach (env.sources[p]) begin
      foreach (partitions[t]) begin
        rate = ConformanceRates[(t + p) % 4];
        burst = ConformanceBursts[(t + 3 * p) % 4];
        set_regulator(p, t, partitions[t], rate, burst, RESET_LIMIT);
      end
      mission_traffic(p, partitions);
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012, 12'h013, 12'h014, 12'h015, 12'h016,
                                 12'h017};
      env.sources[p].long_percent = 60;
    end
    $display("[%0d] %0d regulated tenants a port, offered well above their rates", env.now(),
             partitions.size());

    // Run and answer everything
    start = env.now();
    test.measure_throughput(regions, 1'b0, RunCycles);
    env.drain();
    check_decided();

    // Judge every regulator over all windows of the run
    foreach (env.sources[p]) begin
      foreach (partitions[t]) begin
        rate = ConformanceRates[(t + p) % 4];
        burst = ConformanceBursts[(t + 3 * p) % 4];
        check_windows("reg_conformance", p, partitions[t], start, 64'hFFFF_FFFF_FFFF_FFFF, rate,
                      burst);
        tenant_totals(p, partitions[t], start, 64'hFFFF_FFFF_FFFF_FFFF, offered, accepted,
                      refused);
        allowance = real'(rate) * RunCycles / RateOne;
        $display("reg_conformance: port %0d partition %0d offered %0d beats, accepted %0d, refused %0d requests, RATE x T is %.1f beats",
                 p, partitions[t], offered, accepted, refused, allowance);
        check(offered >= ConformanceOverload * allowance, $sformatf(
              "port %0d partition %0d offered %0d beats, less than %.1f times RATE x T (%.1f)", p,
              partitions[t], offered, ConformanceOverload, allowance));
        check(refused != 0 && accepted >= 0.5 * allowance, $sformatf(
              "port %0d partition %0d accepted %0d beats and refused %0d requests, so the bound was never approached",
              p, partitions[t], accepted, refused));
      end
    end
  endtask

  // One tenant a port on the throughput mix at several times its rate
  task reg_no_overpolicing();
    bit [PART_W-1:0] partitions[$] = '{8'd5};
    region_t regions[$];
    longint unsigned start;
    longint offered;
    longint accepted;
    int unsigned refused;
    real allowance;

    tenant_table(partitions, 1'b0, regions);
    foreach (env.sources[p]) begin
      set_regulator(p, 0, partitions[0], PolicedRates[p], PolicedBurst, RESET_LIMIT);
      mission_traffic(p, partitions);
    end
    $display("[%0d] one tenant a port on the throughput mix, burst %0d", env.now(), PolicedBurst);

    start = env.now();
    test.measure_throughput(regions, 1'b0, RunCycles);
    env.drain();
    check_decided();

    // Accepted beats decided within the run against RATE x T
    foreach (env.sources[p]) begin
      tenant_totals(p, partitions[0], start, start + RunCycles, offered, accepted, refused);
      allowance = real'(PolicedRates[p]) * RunCycles / RateOne;
      $display("reg_no_overpolicing: port %0d, rate %0d: offered %0d beats (%.2f times RATE x T), accepted %0d beats, %.2f%% of RATE x T = %.1f, target %.0f%%, %0d requests refused",
               p, PolicedRates[p], offered, real'(offered) / allowance, accepted,
               100.0 * accepted / allowance, allowance, 100.0 * PolicedShare, refused);
      check(offered >= PolicedOverload * allowance, $sformatf(
            "port %0d offered %0d beats, less than %.1f times RATE x T (%.1f)", p, offered,
            PolicedOverload, allowance));
      check(accepted >= PolicedShare * allowance, $sformatf(
            "port %0d accepted %0d beats, %.2f%% of RATE x T (%.1f), below %.0f%%", p, accepted,
            100.0 * accepted / allowance, allowance, 100.0 * PolicedShare));
    end
  endtask

  // One-line reads in the first phase, three-line reads in the second
  function arn_tb_request hog_read(arn_tb_flit_source source);
    longint unsigned page = HogPage + $urandom % TenantPages;
    longint unsigned addr;
    arn_tb_request req;
    if (hog_long) addr = page * PAGE_BYTES + ($urandom % 30) * LINE_BYTES + 64;
    else addr = page * PAGE_BYTES + ($urandom % 32) * LINE_BYTES + ($urandom % 2) * 64;
    req = source.build(OP_READ, addr, hog_long ? 256 : 64, HogSource, hog_stream, 1'b0,
                       HogPartition);
    hog_stream = (hog_stream + 1) % HogStreams;
    return req;
  endfunction

  // Half the header flits carry four requests of the flooding tenant, the others one request
  // of the other tenants and three of the flooding one
  task flood_port(longint unsigned stop_cycle);
    arn_tb_flit_source source = env.sources[IsolationPort];
    arn_tb_request group[$];
    arn_tb_request req;
    while (env.now() < stop_cycle) begin
      source.release_completed();
      if (source.queue.size() >= 2 || source.in_flight >= source.max_outstanding) begin
        env.wait_cycles(1);
        continue;
      end
      group.delete();
      if (!chance(HogOnlyPercent)) begin
        req = source.random_request();
        if (req != null) group.push_back(req);
      end
      while (group.size() < SLOTS_PER_FLIT) group.push_back(hog_read(source));
      group.shuffle();
      source.send(group);
    end
  endtask

  // Requests of one tenant on the port with their header flit taken in [from, to)
  function void tenant_requests(bit [PART_W-1:0] partition, longint unsigned from,
                                longint unsigned to, output int unsigned taken,
                                output int unsigned refused);
    arn_tb_rate_monitor monitor = monitors[IsolationPort];
    taken = 0;
    refused = 0;
    foreach (monitor.requests[i]) begin
      if (monitor.requests[i].hdr.partition != partition) continue;
      if (monitor.requests[i].header_cycle < from || monitor.requests[i].header_cycle >= to)
        continue;
      taken++;
      if (monitor.requests[i].refused()) refused++;
    end
  endfunction

  // Most accepted requests of the flooding tenant between their decision and their response
  // header leaving, from cycle from on. OUTSTANDING counts each at least that long.
  function int unsigned peak_outstanding(longint unsigned from);
    arn_tb_rate_monitor monitor = monitors[IsolationPort];
    int delta[longint unsigned];
    int count = 0;
    int peak = 0;
    foreach (monitor.requests[i]) begin
      if (monitor.requests[i].hdr.partition != HogPartition || !monitor.requests[i].accepted())
        continue;
      delta[monitor.requests[i].decision_cycle] = delta.exists(monitor.requests[i].decision_cycle) ?
          delta[monitor.requests[i].decision_cycle] + 1 : 1;
      delta[monitor.requests[i].response_cycle+1] = delta.exists(monitor.requests[i].response_cycle + 1) ?
          delta[monitor.requests[i].response_cycle+1] - 1 : -1;
    end
    foreach (delta[c]) begin
      count += delta[c];
      if (c >= from && count > peak) peak = count;
    end
    return peak;
  endfunction

  // Denials of the other tenants with nothing earlier pending on their stream, within the
  // fault target counted from the header flit's credit, less the response flits of others
  function void check_fault_latency(bit check_handshake);
    arn_tb_rate_monitor monitor = monitors[IsolationPort];
    arn_tb_rate_request req;
    int unsigned judged = 0;
    int unsigned late = 0;
    longint unsigned latency;
    longint unsigned raw;
    longint unsigned worst = 0;
    longint unsigned worst_raw = 0;
    foreach (monitor.requests[i]) begin
      req = monitor.requests[i];
      if (req.hdr.partition == HogPartition || !req.denied()) continue;
      if (req.earlier != null && req.earlier.response_cycle >= req.credit_cycle) continue;
      judged++;
      raw = req.valid_cycle - req.credit_cycle + FaultCreditCycle;
      latency = raw - (req.tx_flits_at_valid - req.tx_flits_at_credit);
      if (latency > worst) worst = latency;
      if (raw > worst_raw) worst_raw = raw;
      if (latency > FaultTarget) begin
        late++;
        report_error($sformatf(
                     "port %0d: denial of source 0x%0h stream %0d (credit at %0d) valid at %0d, %0d cycles after its flit by the credit and %0d without the %0d response flits of others",
                     IsolationPort, req.hdr.source, req.hdr.stream, req.credit_cycle,
                     req.valid_cycle, raw, latency, req.tx_flits_at_valid - req.tx_flits_at_credit));
      end
    end
    $display("reg_isolation: %0d denials of the other tenants on idle streams, at most %0d cycles from flit to response valid not counting other response flits (%0d counting them), %0d late",
             judged, worst, worst_raw, late);
    check(judged >= MinimumFaults, $sformatf(
          "only %0d denials of the other tenants on idle streams, fewer than %0d", judged,
          MinimumFaults));
    check_handshake_latency(check_handshake);
  endfunction

  // The same denials from the handshake of their header flit to that of their response header
  // flit, every cycle counted. Only reg_isolation_handshake holds this figure to the target.
  function void check_handshake_latency(bit check_handshake);
    arn_tb_rate_monitor monitor = monitors[IsolationPort];
    arn_tb_rate_request req;
    arn_tb_rate_request slowest;
    int unsigned counts[HandshakeBins];
    int unsigned judged = 0;
    int unsigned late = 0;
    longint unsigned latency;
    longint waited;
    longint unsigned worst = 0;
    longint worst_wait = 0;
    longint unsigned total = 0;
    real mean;
    string histogram = "";

    // Collect the figure of every judged denial
    foreach (monitor.requests[i]) begin
      req = monitor.requests[i];
      if (req.hdr.partition == HogPartition || !req.denied()) continue;
      if (req.earlier != null && req.earlier.response_cycle >= req.credit_cycle) continue;
      judged++;
      latency = req.response_cycle - req.header_cycle;
      waited = longint'(req.credit_cycle - req.header_cycle) - FaultCreditCycle;
      total += latency;
      if (latency > FaultTarget) late++;
      if (latency >= worst) begin
        worst = latency;
        slowest = req;
      end
      if (waited > worst_wait) worst_wait = waited;
      counts[(latency / HandshakeBinCycles < HandshakeBins) ? latency / HandshakeBinCycles :
           HandshakeBins - 1]++;
    end
    mean = (judged == 0) ? 0.0 : real'(total) / judged;

    // Report the distribution in bins of a few cycles
    foreach (counts[b]) begin
      if (counts[b] == 0) continue;
      if (b == HandshakeBins - 1)
        histogram = {histogram, $sformatf(" %0d+:%0d", b * HandshakeBinCycles, counts[b])};
      else
        histogram = {histogram, $sformatf(" %0d-%0d:%0d", b * HandshakeBinCycles,
                                          (b + 1) * HandshakeBinCycles - 1, counts[b])};
    end
    $display("%s: %0d denials of the other tenants on idle streams, from flit handshake to response handshake with every cycle counted: at most %0d cycles, mean %.2f, %0d above %0d cycles",
             name, judged, worst, mean, late, FaultTarget);
    $display("%s: cycles from flit handshake to response handshake (count):%s", name, histogram);
    $display("%s: header flits of these denials waited up to %0d cycles in the receive buffer beyond the zero-load credit lag",
             name, worst_wait);
    if (slowest != null)
      $display("%s: slowest denial, source 0x%0h stream %0d: flit at %0d, credit at %0d, response at %0d",
               name, slowest.hdr.source, slowest.hdr.stream, slowest.header_cycle,
               slowest.credit_cycle, slowest.response_cycle);

    // Hold the figure to the zero-load fault target
    if (!check_handshake) return;
    check(late == 0, $sformatf(
          "%0d of %0d denials of the other tenants took more than %0d cycles from flit handshake to response handshake, the slowest %0d cycles",
          late, judged, FaultTarget, worst));
  endfunction

  // One tenant floods a port far above its rate and then far above its limit
  task reg_isolation(bit check_handshake);
    bit [PART_W-1:0] partitions[$] = '{8'd1, 8'd2};
    arn_tb_flit_source source = env.sources[IsolationPort];
    region_t regions[$];
    longint unsigned start;
    longint unsigned phase_cycle;
    longint unsigned rate_cycle;
    longint unsigned change_cycle;
    longint unsigned end_cycle;
    longint unsigned wanted_first;
    longint unsigned sent_first;
    int unsigned taken;
    int unsigned refused;
    int unsigned peak;
    real hog_rate[2];
    real link_share;
    real kept;

    // Flooding tenant under a tight regulator, partition 1 under a loose one, partition 2 free
    tenant_table(partitions, 1'b1, regions);
    set_regulator(IsolationPort, 0, HogPartition, HogRate, HogBurst, RESET_LIMIT);
    set_regulator(IsolationPort, 1, partitions[0], RateOne, 64, OpenLimit);
    mission_traffic(IsolationPort, partitions);
    source.rate_hundredths = IsolationHundredths;
    env.sinks[IsolationPort].ready_percent = 100;

    // Flood far above the rate, committing at the fixed interval
    $display("[%0d] port %0d: partitions 1 and 2 on the throughput mix, partition %0d in the other slots of every header flit",
             env.now(), IsolationPort, HogPartition);
    start = env.now();
    phase_cycle = start + RunCycles / 2;
    end_cycle = start + RunCycles;
    source.start_measure();
    hog_long = 1'b0;
    fork
      flood_port(end_cycle);
    join_none
    for (int block = 1; block <= RunCycles / CommitInterval; block++) begin
      test.wait_until(start + block * CommitInterval);
      if (block % 2 == 0) env.report_progress(name);

      // Switch to long reads far above a tighter limit
      if (start + block * CommitInterval == phase_cycle) begin
        wanted_first = source.wanted_cycles;
        sent_first = source.measured_flits;
        hog_long = 1'b1;
        change_regulator(IsolationPort, 0, HogLongRate, HogLongLimit, rate_cycle, change_cycle);
        $display("[%0d] partition %0d now sends three-line reads against rate %0d and limit %0d",
                 env.now(), HogPartition, HogLongRate, HogLongLimit);
      end
      if (block * CommitInterval < RunCycles) begin
        env.program_regions(regions);
        env.commit();
      end
    end
    source.measure = 1'b0;
    env.drain();
    check_decided();

    // Offered rates and the share of its flits that the link took
    link_share = (source.wanted_cycles == 0) ? 0.0 :
        real'(source.measured_flits) / source.wanted_cycles;
    tenant_requests(HogPartition, start, phase_cycle, taken, refused);
    hog_rate[0] = real'(taken) / (phase_cycle - start);
    $display("reg_isolation: partition %0d, first phase: %.3f requests/cycle, %0d refused",
             HogPartition, hog_rate[0], refused);
    check(refused != 0, "the flooding tenant was never refused in the first phase");
    tenant_requests(HogPartition, phase_cycle, end_cycle, taken, refused);
    hog_rate[1] = real'(taken) / (end_cycle - phase_cycle);
    $display("reg_isolation: partition %0d, second phase: %.3f requests/cycle, %0d refused",
             HogPartition, hog_rate[1], refused);
    check(refused != 0, "the flooding tenant was never refused in the second phase");
    $display("reg_isolation: %.3f flits/cycle offered, %.2f%% taken (%.2f%% in the first phase, %.2f%% in the second)",
             real'(source.wanted_cycles) / RunCycles, 100.0 * link_share,
             100.0 * sent_first / wanted_first,
             100.0 * (source.measured_flits - sent_first) / (source.wanted_cycles - wanted_first));
    check(hog_rate[0] >= HogMinimum && hog_rate[1] >= HogMinimum &&
              hog_rate[0] <= HogMaximum && hog_rate[1] <= HogMaximum, $sformatf(
          "partition %0d offered %.3f and %.3f requests/cycle, outside %.1f to %.1f",
          HogPartition, hog_rate[0], hog_rate[1], HogMinimum, HogMaximum));

    // Hold the flooding tenant to each rate while it applies, then to its limit
    check_windows("reg_isolation first phase", IsolationPort, HogPartition, start, rate_cycle,
                  HogRate, HogBurst);
    check_windows("reg_isolation second phase", IsolationPort, HogPartition, rate_cycle,
                  64'hFFFF_FFFF_FFFF_FFFF, HogLongRate, HogBurst);
    peak = peak_outstanding(change_cycle + LimitSettle);
    $display("reg_isolation: partition %0d had at most %0d accepted requests outstanding from cycle %0d",
             HogPartition, peak, change_cycle + LimitSettle);
    check(peak <= HogLongLimit, $sformatf(
          "partition %0d had %0d accepted requests outstanding, limit %0d", HogPartition, peak,
          HogLongLimit));

    // The other tenants keep their load
    foreach (partitions[t]) begin
      tenant_requests(partitions[t], start, end_cycle, taken, refused);
      kept = (taken == 0) ? 0.0 : link_share * (taken - refused) / taken;
      $display("reg_isolation: partition %0d: %0d requests taken, %0d refused, %.2f%% of offered load kept, target %.0f%%",
               partitions[t], taken, refused, 100.0 * kept, 100.0 * KeptShare);
      check(kept >= KeptShare, $sformatf(
            "partition %0d kept %.2f%% of its offered load, below %.0f%%", partitions[t],
            100.0 * kept, 100.0 * KeptShare));
    end
    check_fault_latency(check_handshake);
  endtask

  // Throughput target with every tenant under a regulator that never binds
  task reg_throughput();
    bit [PART_W-1:0] partitions[$] = '{8'd0, 8'd1, 8'd2, 8'd3};
    region_t regions[$];
    longint offered;
    longint accepted;
    int unsigned refused;
    int unsigned refusals;
    real sustained;

    tenant_table(partitions, 1'b0, regions);
    foreach (env.sources[p]) begin
      foreach (partitions[t]) set_regulator(p, t, partitions[t], LargestRate, 64, OpenLimit);
      mission_traffic(p, partitions);
    end
    $display("[%0d] %0d tenants a port, each under a regulator at rate %0d and limit %0d",
             env.now(), partitions.size(), LargestRate, OpenLimit);
    test.measure_throughput(regions, 1'b1, RunCycles);
    env.drain();
    check_decided();

    // Report each port against the target. A bucket of 64 beats refilled at almost two beats
    // a cycle is never emptied by a quarter of 0.81 flits per cycle, so every refusal is an
    // error.
    foreach (env.sources[p]) begin
      refusals = 0;
      foreach (partitions[t]) begin
        tenant_totals(p, partitions[t], 0, 64'hFFFF_FFFF_FFFF_FFFF, offered, accepted, refused);
        refusals += refused;
      end
      sustained = (env.sources[p].wanted_cycles == 0) ? 0.0 :
          real'(env.sources[p].measured_flits) / env.sources[p].wanted_cycles;
      $display("reg_throughput: port %0d sustained %.2f%% of offered load, target %.0f%%, %0d requests refused",
               p, 100.0 * sustained, 100.0 * KeptShare, refusals);
      check(refusals == 0, $sformatf(
            "port %0d: %0d requests refused by regulators at the largest rate", p, refusals));
    end
  endtask
endclass
