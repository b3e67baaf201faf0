// Bandwidth regulator reference model

localparam bit [15:0] REG_REGULATOR_BASE = 16'h2000;
localparam bit [15:0] REG_STATS_CLEAR = 16'h0380;
localparam bit [15:0] REGULATOR_CONTROL = 16'h00;
localparam bit [15:0] REGULATOR_RATE = 16'h04;
localparam bit [15:0] REGULATOR_BURST = 16'h08;
localparam bit [15:0] REGULATOR_LIMIT = 16'h0C;
localparam bit [15:0] REGULATOR_LEVEL = 16'h10;
localparam bit [15:0] REGULATOR_OUTSTANDING = 16'h14;
localparam bit [15:0] REGULATOR_REFUSALS = 16'h18;
localparam longint unsigned LEVEL_ONE = 1 << LEVEL_FRAC_W;

// Kept for every regulator of every port
typedef struct packed {
  bit enable;
  bit [PART_W-1:0] partition;
  bit [RATE_W-1:0] rate;
  bit [BURST_W-1:0] burst;
  bit [LIMIT_W-1:0] limit;
  bit [LEVEL_W-1:0] level;
  bit [OUTSTANDING_W-1:0] outstanding;
  bit [REFUSAL_W-1:0] refusals;
} regulator_state_t;

typedef regulator_state_t regulator_bank_t[NUM_PORTS][NUM_REGULATORS];

typedef struct {
  bit is_header;
  int unsigned headers;
  longint unsigned cycle;
} rx_flit_t;

// One completed APB access
typedef struct {
  bit write;
  bit [15:0] addr;
  bit [31:0] wdata;
  bit [3:0] strobe;
  bit [31:0] rdata;
  bit slverr;
  longint unsigned cycle;
} apb_seen_t;

function automatic bit is_regulator_address(bit [15:0] addr);
  return addr >= REG_REGULATOR_BASE && addr < REG_REGULATOR_BASE + 16'(NUM_PORTS * 16'h200);
endfunction

function automatic bit [15:0] regulator_address(int unsigned port, int unsigned index,
                                                bit [15:0] offset);
  return REG_REGULATOR_BASE + 16'(port * 16'h200 + index * 16'h20) + offset;
endfunction

function automatic regulator_state_t regulator_reset_value();
  regulator_state_t state = '0;
  state.burst = BURST_W'(MIN_BURST);
  state.limit = LIMIT_W'(RESET_LIMIT);
  return state;
endfunction

function automatic int unsigned request_cost(arn_tb_request req);
  return is_atomic(req.hdr.opcode) ? 1 : req.lines;
endfunction

class arn_tb_rate_model;
  arn_tb_model model;
  arn_tb_scoreboard sb;
  int unsigned num_regulators;

  regulator_bank_t regulators;

  // State held in each of the last cycles, for reads that sample their setup cycle
  regulator_bank_t held[4];
  longint unsigned held_cycle[4];

  // Flits taken on rx_flit awaiting their credit pulse, and headers awaiting their flit's pulse
  rx_flit_t rx_flits[NUM_PORTS][$];
  int unsigned rx_data_left[NUM_PORTS];
  arn_tb_request arrivals[NUM_PORTS][$];
  int unsigned history_index;

  // Headers between their credit pulse and their lookup, and until their decision
  arn_tb_request lookups[NUM_PORTS][$];
  arn_tb_request decisions[NUM_PORTS][$];

  // Permitted requests that were not refused, until their response header retires
  arn_tb_request unretired[NUM_PORTS][$];

  // Response headers taken on tx_flit and not yet retired, and those retired in the cycle before
  rsp_hdr_t leaving[NUM_PORTS][$];
  rsp_hdr_t retiring[NUM_PORTS][$];
  int unsigned tx_data_left[NUM_PORTS];

  // Refusals of the cycle before, which reach REFUSALS one cycle late
  int unsigned refused_before[NUM_PORTS][NUM_REGULATORS];

  // Requests accepted in this cycle, for the cover points of writes
  int unsigned taken_now[NUM_PORTS][NUM_REGULATORS];

  // Regulator writes in their access cycle, by port, for the cover points
  bit write_now[NUM_PORTS];
  bit [15:0] write_offset_now[NUM_PORTS];

  // Totals since reset
  longint unsigned accepted_requests[NUM_PORTS][NUM_REGULATORS];
  longint unsigned accepted_beats[NUM_PORTS][NUM_REGULATORS];
  longint unsigned refused_requests[NUM_PORTS][NUM_REGULATORS];
  longint unsigned ungoverned_requests[NUM_PORTS];
  longint unsigned retired_requests[NUM_PORTS];
  int unsigned writes_refused;
  int unsigned reads_checked;

  // Reads of a port whose value differs from the same word of another port, settings and state
  int unsigned reads_unlike[NUM_PORTS][NUM_PORTS][2];
  apb_seen_t accesses[$];
  bit keep_accesses;

  function new(arn_tb_model model, arn_tb_scoreboard sb, int unsigned num_regulators);
    this.model = model;
    this.sb = sb;
    this.num_regulators = num_regulators;
    reset_state();
  endfunction

  function void reset_state();
    foreach (regulators[p, r]) begin
      regulators[p][r] = regulator_reset_value();
      refused_before[p][r] = 0;
      accepted_requests[p][r] = 0;
      accepted_beats[p][r] = 0;
      refused_requests[p][r] = 0;
    end
    foreach (rx_flits[p]) begin
      rx_flits[p].delete();
      rx_data_left[p] = 0;
      arrivals[p].delete();
      lookups[p].delete();
      decisions[p].delete();
      unretired[p].delete();
      leaving[p].delete();
      retiring[p].delete();
      if (sb != null) begin
        sb.left_headers[p].delete();
        sb.left_unanswered[p].delete();
        sb.left_recount[p].delete();
      end
      tx_data_left[p] = 0;
      ungoverned_requests[p] = 0;
      retired_requests[p] = 0;
    end
    foreach (reads_unlike[p, q, kind]) reads_unlike[p][q][kind] = 0;
    history_index = (sb != null) ? sb.history.size() : 0;
  endfunction

  // Value of a regulator register held in a cycle, or 0 for reserved and unmapped words
  function bit [31:0] register_value(bit [15:0] addr, longint unsigned cycle);
    regulator_state_t state;
    int unsigned port = (addr - REG_REGULATOR_BASE) / 16'h200;
    int unsigned index = ((addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    bit [15:0] offset = addr % 16'h20;
    if (index >= num_regulators) return '0;
    if (held_cycle[cycle%4] != cycle)
      report_error($sformatf("regulator model holds no state for cycle %0d", cycle));
    state = held[cycle%4][port][index];
    case (offset)
      REGULATOR_CONTROL: return {16'b0, state.partition, 7'b0, state.enable};
      REGULATOR_RATE: return 32'(state.rate);
      REGULATOR_BURST: return 32'(state.burst);
      REGULATOR_LIMIT: return 32'(state.limit);
      REGULATOR_LEVEL: return 32'(state.level);
      REGULATOR_OUTSTANDING: return 32'(state.outstanding);
      REGULATOR_REFUSALS: return state.refusals;
      default: return '0;
    endcase
  endfunction

  // Value a read with its access phase in cycle access_cycle must return
  function bit [31:0] expected_read(bit [15:0] addr, longint unsigned access_cycle);
    return register_value(addr & 16'hFFFC, access_cycle - 1);
  endfunction

  function regulator_state_t state_of(int unsigned port, int unsigned index);
    return regulators[port][index];
  endfunction

  task run();
    forever begin
      @(cfg_vif.mon);
      step(cfg_vif.mon.cycle);
    end
  endtask

  // One clock cycle, in the order the specification applies its rules
  function void step(longint unsigned cycle);
    int unsigned cost[NUM_PORTS][NUM_REGULATORS];
    int unsigned taken[NUM_PORTS][NUM_REGULATORS];
    int unsigned refused[NUM_PORTS][NUM_REGULATORS];
    apb_seen_t access;
    bit write_accepted;
    regulator_state_t written;

    // Count the retirements of the cycle before, now that the response sink has matched them
    if (cfg_vif.mon.rst_n === 1'b1)
      foreach (retiring[p]) begin
        recount(p);
        count_retired(p, cycle - 1);
      end
    held[cycle%4] = regulators;
    held_cycle[cycle%4] = cycle;
    if (cfg_vif.mon.rst_n !== 1'b1) begin
      reset_state();
      return;
    end

    foreach (cost[p, r]) begin
      cost[p][r] = 0;
      taken[p][r] = 0;
      refused[p][r] = 0;
    end
    pull_requests();
    sample_apb(cycle, access);
    foreach (write_now[p]) write_now[p] = 1'b0;
    if (access.write && is_regulator_address(access.addr)) begin
      write_now[(access.addr - REG_REGULATOR_BASE) / 16'h200] = 1'b1;
      write_offset_now[(access.addr - REG_REGULATOR_BASE) / 16'h200] = access.addr % 16'h20;
    end

    for (int p = 0; p < NUM_PORTS; p++) begin
      if (link_vifs[p].mon.cycle != cycle)
        report_error($sformatf("port %0d monitor sampled cycle %0d in cycle %0d", p,
                               link_vifs[p].mon.cycle, cycle));
      take_rx(p, cycle);
      look_up(p, cycle);
      decide(p, cycle, cost[p], taken[p], refused[p]);
      retire(p);
    end

    // Update every regulator at the end of the cycle
    foreach (regulators[p, r]) update(p, r, cost[p][r], taken[p][r]);
    taken_now = taken;

    // A write acts on the updated state
    if (access.cycle == cycle) begin
      if (access.write && is_regulator_address(access.addr)) apply_write(access);
      if (access.write && access.addr == REG_STATS_CLEAR && access.wdata[0]) begin
        foreach (regulators[p, r]) begin
          if (regulators[p][r].refusals != 0) coverage.on_regulator(COV_RATE_CLEAR);
          regulators[p][r].refusals = '0;
        end
      end
    end
    refused_before = refused;
  endfunction

  // Headers handed over by the flit sources, in request order per port
  function void pull_requests();
    arn_tb_request req;
    while (history_index < sb.history.size()) begin
      req = sb.history[history_index++];
      arrivals[req.port].push_back(req);
    end
  endfunction

  // APB access phase of this cycle, checked for regulator reads and refused writes
  function void sample_apb(longint unsigned cycle, output apb_seen_t access);
    bit [31:0] expected;
    bit refuse;
    access = '{write: 1'b0, addr: '0, wdata: '0, strobe: '0, rdata: '0, slverr: 1'b0, cycle: 0};
    if (!(cfg_vif.mon.psel && cfg_vif.mon.penable && cfg_vif.mon.pready)) return;
    access.write = cfg_vif.mon.pwrite;
    access.addr = cfg_vif.mon.paddr & 16'hFFFC;
    access.wdata = cfg_vif.mon.pwdata;
    access.strobe = cfg_vif.mon.pstrb;
    access.rdata = cfg_vif.mon.prdata;
    access.slverr = cfg_vif.mon.pslverr;
    access.cycle = cycle;
    if (keep_accesses) accesses.push_back(access);
    if (!is_regulator_address(access.addr)) return;

    // Reads return the value held in their setup cycle
    if (!access.write) begin
      expected = expected_read(access.addr, cycle);
      reads_checked++;
      count_unlike(access.addr, cycle, expected);
      check(access.rdata == expected && !access.slverr, $sformatf(
            "read of 0x%04h at cycle %0d returned 0x%08h (PSLVERR %0d), regulator model gives 0x%08h",
            access.addr, cycle, access.rdata, access.slverr, expected));
      return;
    end
    refuse = write_refused(access, cycle);
    check(access.slverr == refuse, $sformatf(
          "write of 0x%08h strobe 0x%0h to 0x%04h at cycle %0d answered with PSLVERR %0d, regulator model gives %0d",
          access.wdata, access.strobe, access.addr, cycle, access.slverr, refuse));
  endfunction

  // Count the other ports whose same word holds another value, so a test can tell whether a
  // read steered to another port would be seen
  function void count_unlike(bit [15:0] addr, longint unsigned cycle, bit [31:0] expected);
    int unsigned port = (addr - REG_REGULATOR_BASE) / 16'h200;
    bit [15:0] position = (addr - REG_REGULATOR_BASE) % 16'h200;
    int unsigned kind = (position % 16'h20 < REGULATOR_LEVEL) ? 0 : 1;
    if (position / 16'h20 >= num_regulators || position % 16'h20 > REGULATOR_REFUSALS) return;
    for (int q = 0; q < NUM_PORTS; q++)
      if (q != port && expected_read(REG_REGULATOR_BASE + 16'(q * 16'h200) + position, cycle) != expected)
        reads_unlike[port][q][kind]++;
  endfunction

  // Word after a write with byte strobes
  function bit [31:0] merged_word(apb_seen_t access, bit [31:0] old_word);
    bit [31:0] word = old_word;
    for (int b = 0; b < 4; b++) if (access.strobe[b]) word[b*8+:8] = access.wdata[b*8+:8];
    return word;
  endfunction

  // A PARTITION change with requests outstanding, or a BURST below 3, is refused
  function bit write_refused(apb_seen_t access, longint unsigned cycle);
    int unsigned port = (access.addr - REG_REGULATOR_BASE) / 16'h200;
    int unsigned index = ((access.addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    bit [15:0] offset = access.addr % 16'h20;
    regulator_state_t state;
    bit [31:0] word;
    if (index >= num_regulators) return 1'b0;
    state = held[cycle%4][port][index];
    word = merged_word(access, register_value(access.addr, cycle));
    if (offset == REGULATOR_CONTROL && word[15:8] != state.partition && state.outstanding != 0) begin
      coverage.on_regulator(COV_RATE_PARTITION_REFUSED);
      return 1'b1;
    end
    if (offset == REGULATOR_BURST && word[BURST_W-1:0] < MIN_BURST) begin
      coverage.on_regulator(COV_RATE_BURST_REFUSED);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void apply_write(apb_seen_t access);
    int unsigned port = (access.addr - REG_REGULATOR_BASE) / 16'h200;
    int unsigned index = ((access.addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    bit [15:0] offset = access.addr % 16'h20;
    regulator_state_t state;
    bit [31:0] word;
    if (index >= num_regulators || write_refused(access, access.cycle)) begin
      if (index < num_regulators) writes_refused++;
      return;
    end
    state = regulators[port][index];
    word = merged_word(access, register_value(access.addr, access.cycle));
    case (offset)
      REGULATOR_CONTROL: begin
        if (word[0] && !state.enable) begin
          state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
          coverage.on_regulator(COV_RATE_ENABLE_LEVEL);
        end
        state.enable = word[0];
        state.partition = word[15:8];
      end
      REGULATOR_RATE: state.rate = word[RATE_W-1:0];
      REGULATOR_BURST: begin
        state.burst = word[BURST_W-1:0];
        if (state.level > longint'(state.burst) * LEVEL_ONE) begin
          state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
          coverage.on_regulator(COV_RATE_BURST_CLAMP);
          if (taken_now[port][index] == 2) coverage.on_regulator(COV_RATE_BURST_CLAMP_PAIR);
        end
      end
      REGULATOR_LIMIT: state.limit = word[LIMIT_W-1:0];
      default: ;
    endcase
    regulators[port][index] = state;
  endfunction

  // Framing of rx_flit and the credit pulses that fix every header's timing
  function void take_rx(int unsigned port, longint unsigned cycle);
    rx_flit_t flit;
    line_t value;
    bit [OPCODE_W-1:0] opcode;
    req_hdr_t hdr;
    if (link_vifs[port].mon.rx_valid && link_vifs[port].mon.rx_ready) begin
      value = link_vifs[port].mon.rx_flit;
      flit = '{is_header: rx_data_left[port] == 0, headers: 0, cycle: cycle};
      if (flit.is_header) begin
        for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
          hdr = value[s*SLOT_W+:SLOT_W];
          opcode = hdr.opcode;
          if (opcode == OP_NOP) continue;
          flit.headers++;
          rx_data_left[port] += hdr.dcount;
        end
      end else begin
        rx_data_left[port]--;
      end
      rx_flits[port].push_back(flit);
    end
    if (!link_vifs[port].mon.rx_credit_return) return;
    if (rx_flits[port].size() == 0) begin
      report_error($sformatf("port %0d: credit returned at cycle %0d with no flit held", port,
                             cycle));
      return;
    end
    flit = rx_flits[port].pop_front();
    if (flit.is_header) schedule(port, flit, cycle);
  endfunction

  // Lookup and decision cycles of the headers of a flit whose credit returned in cycle
  function void schedule(int unsigned port, rx_flit_t flit, longint unsigned cycle);
    arn_tb_request req;
    for (int ordinal = 0; ordinal < flit.headers; ordinal++) begin
      if (arrivals[port].size() == 0) begin
        report_error($sformatf("port %0d: header flit of cycle %0d holds %0d headers, the sources sent %0d",
                               port, flit.cycle, flit.headers, ordinal));
        return;
      end
      req = arrivals[port].pop_front();
      check(req.header_cycle == flit.cycle && req.ordinal == ordinal, $sformatf(
            "port %0d: credit of the header flit of cycle %0d belongs to %s (ordinal %0d)", port,
            flit.cycle, req.describe(), req.ordinal));
      check(cycle >= flit.cycle + 2, $sformatf(
            "port %0d: credit of the header flit of cycle %0d returned at %0d, before the unpacker can take it",
            port, flit.cycle, cycle));
      req.credit_cycle = cycle;
      pin_translation(req, cycle + (ordinal < 2 ? 0 : 1));
      req.lookup_cycle = cycle + (ordinal < 2 ? 1 : 2);
      req.decision_cycle = cycle + (ordinal < 2 ? 3 : 4);
      lookups[port].push_back(req);
    end
  endfunction

  // Judge the request by the one table of its translation cycle from now on
  function void pin_translation(arn_tb_request req, longint unsigned xlat_cycle);
    req.xlat_cycle = xlat_cycle;
    req.xlat_pinned = 1'b1;
    req.timing_slack = 0;
    req.version_open = 1'b0;
  endfunction

  // Lowest enabled regulator of the request's partition, from the settings of this cycle
  function void look_up(int unsigned port, longint unsigned cycle);
    arn_tb_request req;
    int found;
    int hits;
    while (lookups[port].size() != 0 && lookups[port][0].lookup_cycle <= cycle) begin
      req = lookups[port].pop_front();
      check(req.lookup_cycle == cycle, $sformatf("port %0d: lookup of %s due at %0d missed",
                                                 port, req.describe(), req.lookup_cycle));
      found = -1;
      hits = 0;
      for (int r = 0; r < num_regulators; r++)
        if (regulators[port][r].enable && regulators[port][r].partition == req.hdr.partition) begin
          if (found < 0) found = r;
          hits++;
        end
      req.regulator = found;
      if (hits > 1) coverage.on_regulator(COV_RATE_SHARED_PARTITION);
      if (write_now[port] && write_offset_now[port] == REGULATOR_CONTROL)
        coverage.on_regulator(COV_RATE_WRITE_AT_LOOKUP);
      decisions[port].push_back(req);
    end
  endfunction

  // Check the headers decided in this cycle, lane A first
  function void decide(int unsigned port, longint unsigned cycle,
                       ref int unsigned cost[NUM_REGULATORS], ref int unsigned taken[NUM_REGULATORS],
                       ref int unsigned refused[NUM_REGULATORS]);
    arn_tb_request lanes[$];
    arn_tb_request req;
    regulator_state_t state;
    longint unsigned level;
    longint unsigned need;
    bit alone_fits;
    while (decisions[port].size() != 0 && decisions[port][0].decision_cycle <= cycle) begin
      req = decisions[port].pop_front();
      check(req.decision_cycle == cycle, $sformatf("port %0d: decision of %s due at %0d missed",
                                                   port, req.describe(), req.decision_cycle));
      lanes.push_back(req);
    end
    if (lanes.size() > 2)
      report_error($sformatf("port %0d: %0d headers share decision cycle %0d", port, lanes.size(),
                             cycle));
    foreach (lanes[lane]) begin
      req = lanes[lane];
      req.rate_lane_b = lane != 0;
      req.rate_version = model.version_at(req.xlat_cycle);
      req.rate_permit = sb.decision(req, req.rate_version).permit;

      // A request its table denies must never reach AXI
      if (!req.rate_permit) begin
        req.issue_ruled_out = 1'b1;
        sb.remove_waiting(port, req);
      end
      if (!req.rate_permit || req.regulator < 0) begin
        req.rate_outcome = RATE_UNGOVERNED;
        ungoverned_requests[port]++;
        if (req.rate_permit) unretired[port].push_back(req);
        continue;
      end

      // Lane B sees what lane A took from its regulator in this cycle
      state = regulators[port][req.regulator];
      need = longint'(request_cost(req)) * LEVEL_ONE;
      level = state.level - longint'(cost[req.regulator]) * LEVEL_ONE;
      alone_fits = state.level >= need && state.outstanding < state.limit;
      if (level >= need && longint'(state.outstanding) + taken[req.regulator] < state.limit) begin
        req.rate_outcome = RATE_ACCEPTED;
        cost[req.regulator] += request_cost(req);
        taken[req.regulator]++;
        unretired[port].push_back(req);
        accepted_requests[port][req.regulator]++;
        accepted_beats[port][req.regulator] += request_cost(req);
        if (lane == 1 && lanes[0].rate_outcome == RATE_ACCEPTED &&
            lanes[0].regulator == req.regulator)
          coverage.on_regulator(COV_RATE_PAIR_ACCEPTED);
        if (lane == 1 && lanes[0].rate_outcome == RATE_REFUSED &&
            lanes[0].regulator == req.regulator)
          coverage.on_regulator(COV_RATE_A_REFUSED_B_ACCEPTED);
      end else begin
        req.rate_outcome = RATE_REFUSED;
        refused[req.regulator]++;
        refused_requests[port][req.regulator]++;
        req.issue_ruled_out = 1'b1;
        sb.remove_waiting(port, req);
        if (alone_fits) coverage.on_regulator(COV_RATE_B_REFUSED_BY_A);
        if (state.limit == 0) coverage.on_regulator(COV_RATE_LIMIT_ZERO);
        else if (state.level < need) coverage.on_regulator(COV_RATE_REFUSED_LEVEL);
        else coverage.on_regulator(COV_RATE_REFUSED_LIMIT);
        if (state.rate == 0) coverage.on_regulator(COV_RATE_ZERO_RATE);
      end
      if (!regulators[port][req.regulator].enable ||
          regulators[port][req.regulator].partition != req.hdr.partition)
        coverage.on_regulator(COV_RATE_STALE_LOOKUP);
      if (write_now[port] && write_offset_now[port] inside {REGULATOR_RATE, REGULATOR_BURST,
                                                              REGULATOR_LIMIT})
        coverage.on_regulator(COV_RATE_WRITE_AT_DECISION);
    end
  endfunction

  // Response headers retire two per cycle, oldest first, counting a flit leaving in this cycle
  function void retire(int unsigned port);
    line_t value;
    rsp_hdr_t rsp;
    if (link_vifs[port].mon.tx_valid && link_vifs[port].mon.tx_ready) begin
      value = link_vifs[port].mon.tx_flit;
      if (tx_data_left[port] != 0) tx_data_left[port]--;
      else
        for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
          rsp = value[s*SLOT_W+:SLOT_W];
          if (rsp.opcode == OP_NOP) break;
          leaving[port].push_back(rsp);
          tx_data_left[port] += rsp.dcount;
        end
    end
    for (int k = 0; k < 2 && leaving[port].size() != 0; k++) begin
      retired_requests[port]++;
      retiring[port].push_back(leaving[port].pop_front());
    end
  endfunction

  // Whether two permitted requests count against the same regulator until they retire
  function bit same_count(arn_tb_request a, arn_tb_request b);
    if (a.rate_outcome != RATE_ACCEPTED || b.rate_outcome != RATE_ACCEPTED)
      return a.rate_outcome != RATE_ACCEPTED && b.rate_outcome != RATE_ACCEPTED;
    return a.regulator == b.regulator;
  endfunction

  function int unretired_index(int unsigned port, arn_tb_request req);
    foreach (unretired[port][i]) if (unretired[port][i] == req) return i;
    return -1;
  endfunction

  // The data flits of a response can show that its header answered another request than the
  // one retired for it. Put that one back and retire the other instead.
  function void recount(int unsigned port);
    arn_tb_left_header left;
    int index;
    while (sb.left_recount[port].size() != 0) begin
      left = sb.left_recount[port].pop_front();
      index = unretired_index(port, left.answered);
      if (index < 0 || unretired_index(port, left.counted) >= 0) continue;
      unretired[port].delete(index);
      unretired[port].push_back(left.counted);
      if (left.counted.rate_outcome == RATE_ACCEPTED)
        regulators[port][left.counted.regulator].outstanding++;
      if (left.answered.rate_outcome == RATE_ACCEPTED)
        regulators[port][left.answered.regulator].outstanding--;
      left.answered.rate_retire_cycle = left.counted.rate_retire_cycle;
      left.counted.rate_retire_cycle = 0;
      left.counted = left.answered;
    end
  endfunction

  // Retire the headers that left in cycle, by the requests the scoreboard matched them to.
  // Requests that share their requester tag with another outstanding request can give the same
  // header, and the oldest with the header's fields need not be the one answered, so the match
  // is taken from the scoreboard, which knows the ordering rules and the fabric responses.
  function void count_retired(int unsigned port, longint unsigned cycle);
    rsp_hdr_t rsp;
    arn_tb_left_header left;
    arn_tb_request req;
    int index;
    while (retiring[port].size() != 0) begin
      rsp = retiring[port].pop_front();
      if (sb.left_headers[port].size() == 0) begin
        report_error($sformatf("port %0d: response header (src 0x%0h rtag 0x%0h) retired at cycle %0d before the response sink took it",
                               port, rsp.source, rsp.rtag, cycle));
        continue;
      end
      left = sb.left_headers[port].pop_front();
      check(left.rsp == rsp, $sformatf(
            "port %0d: response header retired at cycle %0d (src 0x%0h rtag 0x%0h) is not the one the response sink took (src 0x%0h rtag 0x%0h)",
            port, cycle, rsp.source, rsp.rtag, left.rsp.source, left.rsp.rtag));
      if (!(rsp.status inside {ST_OK, ST_FABRIC_ERROR})) continue;

      // Take the scoreboard's match, with the data flits when they are in, else the oldest
      // request with the header's fields
      if (left.answered != null) index = unretired_index(port, left.answered);
      else index = (left.pick != null) ? unretired_index(port, left.pick) : -1;
      if (index < 0)
        foreach (unretired[port][i])
          if (index < 0 && unretired[port][i].hdr.source == rsp.source &&
              unretired[port][i].hdr.rtag == rsp.rtag && unretired[port][i].hdr.stream == rsp.stream &&
              unretired[port][i].hdr.opcode == rsp.opcode)
            index = i;
      if (index < 0) continue;
      req = unretired[port][index];

      // Another request that the header fits and that counts elsewhere leaves the count open
      foreach (left.fitting[i])
        if (left.fitting[i] != req && unretired_index(port, left.fitting[i]) >= 0 &&
            !same_count(left.fitting[i], req))
          report_error($sformatf(
                       "port %0d: response header at cycle %0d fits %s and %s, which count against different regulators, so the regulator model cannot tell which retired",
                       port, cycle, req.describe(), left.fitting[i].describe()));
      unretired[port].delete(index);
      left.counted = req;
      req.rate_retire_cycle = cycle;
      if (req.rate_outcome != RATE_ACCEPTED) continue;
      if (regulators[port][req.regulator].outstanding == 0) begin
        report_error($sformatf("port %0d regulator %0d: %s retired with none outstanding", port,
                               req.regulator, req.describe()));
        continue;
      end
      regulators[port][req.regulator].outstanding--;
      if (held_cycle[cycle%4] == cycle && !held[cycle%4][port][req.regulator].enable)
        coverage.on_regulator(COV_RATE_RETIRE_DISABLED);
    end
  endfunction

  function void update(int unsigned port, int unsigned index, int unsigned cost,
                       int unsigned taken);
    regulator_state_t state = regulators[port][index];
    longint level = longint'(state.level) - longint'(cost) * LEVEL_ONE + longint'(state.rate);
    longint cap = longint'(state.burst) * LEVEL_ONE;
    if (level > cap) level = cap;
    if (level < 0) report_error($sformatf("port %0d regulator %0d level below zero", port, index));
    state.level = LEVEL_W'(level);
    state.outstanding = OUTSTANDING_W'(longint'(state.outstanding) + taken);
    state.refusals += refused_before[port][index];
    regulators[port][index] = state;
  endfunction

  // Whether every accepted request has retired and every header was decided
  function bit settled(int unsigned port);
    return unretired[port].size() == 0 && retiring[port].size() == 0 && lookups[port].size() == 0 &&
        decisions[port].size() == 0 && arrivals[port].size() == 0;
  endfunction

  function void final_check();
    int unsigned accepted_total = 0;
    int unsigned refused_total = 0;
    foreach (regulators[p]) begin
      check(settled(p), $sformatf(
            "port %0d: regulator model holds %0d unretired requests, %0d lookups, %0d decisions and %0d headers at the end",
            p, unretired[p].size(), lookups[p].size(), decisions[p].size(), arrivals[p].size()));
      foreach (regulators[p][r]) begin
        check(regulators[p][r].outstanding == 0, $sformatf(
              "port %0d regulator %0d: OUTSTANDING %0d in the model at the end", p, r,
              regulators[p][r].outstanding));
        accepted_total += accepted_requests[p][r];
        refused_total += refused_requests[p][r];
      end
    end
    $display("[%0d] regulator model: %0d accepted, %0d refused, %0d register reads checked, %0d writes refused",
             cfg_vif.cycle, accepted_total, refused_total, reads_checked, writes_refused);
  endfunction
endclass
