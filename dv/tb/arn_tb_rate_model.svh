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
localparam int unsigned MAX_RATE_BRANCHES = 4096;

// What removed open cases of the regulator model
typedef enum int unsigned {
  NARROW_READ,
  NARROW_WRITE,
  NARROW_DATA,
  NARROW_DECISION,
  NARROW_KINDS
} narrow_kind_e;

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

// One case of the regulator model, a way that the open retires and decisions of a port can
// have gone
class arn_tb_rate_branch;
  regulator_state_t regulators[NUM_REGULATORS];
  regulator_state_t held[4][NUM_REGULATORS];
  arn_tb_request picks[$];
  rate_outcome_e outcomes[int unsigned];

  // Per-cycle sums of the decisions
  int unsigned cost[NUM_REGULATORS];
  int unsigned taken[NUM_REGULATORS];
  int unsigned refused[NUM_REGULATORS];
  int unsigned refused_before[NUM_REGULATORS];

  function arn_tb_rate_branch copy();
    arn_tb_rate_branch other = new();
    other.regulators = regulators;
    other.held = held;
    other.picks = picks;
    other.outcomes = outcomes;
    other.cost = cost;
    other.taken = taken;
    other.refused = refused;
    other.refused_before = refused_before;
    return other;
  endfunction

  function int pick_index(arn_tb_request req);
    foreach (picks[i]) if (picks[i] == req) return i;
    return -1;
  endfunction

  function rate_outcome_e outcome(arn_tb_request req);
    if (req.rate_outcome == RATE_EITHER && outcomes.exists(req.seq)) return outcomes[req.seq];
    return req.rate_outcome;
  endfunction

  // Regulator whose OUTSTANDING a retire of req lowers, -1 for none, -2 when req was refused
  function int counted_by(arn_tb_request req);
    case (outcome(req))
      RATE_ACCEPTED: return req.regulator;
      RATE_REFUSED: return -2;
      default: return -1;
    endcase
  endfunction

  // Whether two branches lead to the same checks from cycle on
  function bit same_as(arn_tb_rate_branch other, longint unsigned cycle);
    if (picks.size() != other.picks.size() || outcomes.num() != other.outcomes.num()) return 1'b0;
    foreach (regulators[r])
      if (regulators[r] != other.regulators[r] || held[cycle%4][r] != other.held[cycle%4][r] ||
          refused_before[r] != other.refused_before[r])
        return 1'b0;
    foreach (picks[i]) if (other.pick_index(picks[i]) < 0) return 1'b0;
    foreach (outcomes[seq])
      if (!other.outcomes.exists(seq) || other.outcomes[seq] != outcomes[seq]) return 1'b0;
    return 1'b1;
  endfunction
endclass

// A retiring response header that fits requests counted in different places
class arn_tb_rate_retire;
  arn_tb_left_header left;
  arn_tb_request candidates[$];
  longint unsigned cycle;
  bit resolved;
endclass

class arn_tb_rate_model;
  arn_tb_model model;
  arn_tb_scoreboard sb;
  int unsigned num_regulators;

  // State of every port's first branch, for the tests and the cover points
  regulator_bank_t regulators;

  // The same in each of the last cycles, for reads that sample their setup cycle
  regulator_bank_t held[4];
  longint unsigned held_cycle[4];

  // Branches of each port, one unless a retire or a decision is still open
  arn_tb_rate_branch branches[NUM_PORTS][$];
  arn_tb_rate_retire open_retires[NUM_PORTS][$];
  arn_tb_request unsettled[NUM_PORTS][$];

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
  int unsigned retires_opened;
  int unsigned decisions_opened;
  int unsigned narrowed[NARROW_KINDS];
  int unsigned branch_peak;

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
    arn_tb_rate_branch branch;
    foreach (regulators[p, r]) begin
      regulators[p][r] = regulator_reset_value();
      accepted_requests[p][r] = 0;
      accepted_beats[p][r] = 0;
      refused_requests[p][r] = 0;
    end
    foreach (branches[p]) begin
      branch = new();
      branch.regulators = regulators[p];
      foreach (branch.held[c]) branch.held[c] = regulators[p];
      foreach (branch.refused_before[r]) branch.refused_before[r] = 0;
      branches[p].delete();
      branches[p].push_back(branch);
      open_retires[p].delete();
      unsettled[p].delete();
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
      end
      tx_data_left[p] = 0;
      ungoverned_requests[p] = 0;
      retired_requests[p] = 0;
    end
    foreach (reads_unlike[p, q, kind]) reads_unlike[p][q][kind] = 0;
    history_index = (sb != null) ? sb.history.size() : 0;
  endfunction

  function bit [31:0] field_value(regulator_state_t state, bit [15:0] offset);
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

  // Value of a regulator register held in a cycle by a branch, or by the first branch when none
  // is given, and 0 for reserved and unmapped words
  function bit [31:0] register_value(bit [15:0] addr, longint unsigned cycle,
                                     arn_tb_rate_branch branch = null);
    int unsigned port = (addr - REG_REGULATOR_BASE) / 16'h200;
    int unsigned index = ((addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    if (index >= num_regulators) return '0;
    if (held_cycle[cycle%4] != cycle)
      report_error($sformatf("regulator model holds no state for cycle %0d", cycle));
    if (branch != null) return field_value(branch.held[cycle%4][index], addr % 16'h20);
    return field_value(held[cycle%4][port][index], addr % 16'h20);
  endfunction

  // Value a read with its access phase in cycle access_cycle must return
  function bit [31:0] expected_read(bit [15:0] addr, longint unsigned access_cycle,
                                    arn_tb_rate_branch branch = null);
    return register_value(addr & 16'hFFFC, access_cycle - 1, branch);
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
    apb_seen_t access;
    int unsigned port;

    // Count the retirements of the cycle before, now that the response sink has matched them
    if (cfg_vif.mon.rst_n === 1'b1)
      foreach (retiring[p]) begin
        observe_outcomes(p);
        count_retired(p, cycle - 1);
        resolve_retires(p);
        settle(p, cycle - 1);
      end
    foreach (branches[p]) foreach (branches[p][b]) branches[p][b].held[cycle%4] = branches[p][b].regulators;
    mirror();
    held[cycle%4] = regulators;
    held_cycle[cycle%4] = cycle;
    if (cfg_vif.mon.rst_n !== 1'b1) begin
      reset_state();
      return;
    end

    foreach (branches[p]) foreach (branches[p][b]) clear_sums(branches[p][b]);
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
      decide(p, cycle);
      retire(p);
    end

    // Update every regulator at the end of the cycle
    foreach (branches[p]) foreach (branches[p][b]) update(p, branches[p][b]);
    foreach (taken_now[p]) taken_now[p] = branches[p][0].taken;

    // A write acts on the updated state
    if (access.cycle == cycle) begin
      if (access.write && is_regulator_address(access.addr)) begin
        port = (access.addr - REG_REGULATOR_BASE) / 16'h200;
        foreach (branches[port][b]) apply_write(branches[port][b], access, b == 0);
      end
      if (access.write && access.addr == REG_STATS_CLEAR && access.wdata[0]) begin
        foreach (branches[p]) foreach (branches[p][b]) foreach (branches[p][b].regulators[r]) begin
          if (b == 0 && branches[p][b].regulators[r].refusals != 0)
            coverage.on_regulator(COV_RATE_CLEAR);
          branches[p][b].regulators[r].refusals = '0;
        end
      end
    end
    foreach (branches[p]) foreach (branches[p][b]) branches[p][b].refused_before = branches[p][b].refused;
    mirror();
  endfunction

  function void mirror();
    foreach (regulators[p]) regulators[p] = branches[p][0].regulators;
  endfunction

  function void clear_sums(arn_tb_rate_branch branch);
    foreach (branch.cost[r]) begin
      branch.cost[r] = 0;
      branch.taken[r] = 0;
      branch.refused[r] = 0;
    end
  endfunction

  // Headers handed over by the flit sources, in request order per port
  function void pull_requests();
    arn_tb_request req;
    while (history_index < sb.history.size()) begin
      req = sb.history[history_index++];
      arrivals[req.port].push_back(req);
    end
  endfunction

  // Keep the branches of a port that explain what the port showed. When none does, the check
  // fails and every branch is kept, so that one error does not hide the checks behind it.
  function bit narrow(int unsigned port, narrow_kind_e kind, bit keep[$], string message);
    arn_tb_rate_branch kept[$];
    foreach (branches[port][b]) if (keep[b]) kept.push_back(branches[port][b]);
    check(kept.size() != 0, message);
    if (kept.size() == 0) return 1'b0;
    if (kept.size() < branches[port].size()) narrowed[kind]++;
    branches[port] = kept;
    return 1'b1;
  endfunction

  // APB access phase of this cycle, checked for regulator reads and refused writes
  function void sample_apb(longint unsigned cycle, output apb_seen_t access);
    bit [31:0] expected;
    bit refuse;
    bit keep[$];
    int unsigned port;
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
    port = (access.addr - REG_REGULATOR_BASE) / 16'h200;

    // Reads return the value held in their setup cycle, in one of the branches
    if (!access.write) begin
      expected = expected_read(access.addr, cycle);
      reads_checked++;
      count_unlike(access.addr, cycle, expected);
      foreach (branches[port][b])
        keep.push_back(access.rdata == expected_read(access.addr, cycle, branches[port][b]) &&
                       !access.slverr);
      void'(narrow(port, NARROW_READ, keep, $sformatf(
            "read of 0x%04h at cycle %0d returned 0x%08h (PSLVERR %0d), regulator model gives 0x%08h%s",
            access.addr, cycle, access.rdata, access.slverr, expected,
            branches[port].size() > 1 ? $sformatf(" in the first of %0d open cases", branches[port].size()) : "")));
      return;
    end
    foreach (branches[port][b])
      keep.push_back(access.slverr == write_refused(branches[port][b], access, cycle, b == 0));
    refuse = write_refused(branches[port][0], access, cycle, 1'b0);
    void'(narrow(port, NARROW_WRITE, keep, $sformatf(
          "write of 0x%08h strobe 0x%0h to 0x%04h at cycle %0d answered with PSLVERR %0d, regulator model gives %0d%s",
          access.wdata, access.strobe, access.addr, cycle, access.slverr, refuse,
          branches[port].size() > 1 ? $sformatf(" in the first of %0d open cases", branches[port].size()) : "")));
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
  function bit write_refused(arn_tb_rate_branch branch, apb_seen_t access, longint unsigned cycle,
                             bit sample);
    int unsigned index = ((access.addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    bit [15:0] offset = access.addr % 16'h20;
    regulator_state_t state;
    bit [31:0] word;
    if (index >= num_regulators) return 1'b0;
    state = branch.held[cycle%4][index];
    word = merged_word(access, register_value(access.addr, cycle, branch));
    if (offset == REGULATOR_CONTROL && word[15:8] != state.partition && state.outstanding != 0) begin
      if (sample) coverage.on_regulator(COV_RATE_PARTITION_REFUSED);
      return 1'b1;
    end
    if (offset == REGULATOR_BURST && word[BURST_W-1:0] < MIN_BURST) begin
      if (sample) coverage.on_regulator(COV_RATE_BURST_REFUSED);
      return 1'b1;
    end
    return 1'b0;
  endfunction

  function void apply_write(arn_tb_rate_branch branch, apb_seen_t access, bit sample);
    int unsigned port = (access.addr - REG_REGULATOR_BASE) / 16'h200;
    int unsigned index = ((access.addr - REG_REGULATOR_BASE) % 16'h200) / 16'h20;
    bit [15:0] offset = access.addr % 16'h20;
    regulator_state_t state;
    bit [31:0] word;
    if (index >= num_regulators || write_refused(branch, access, access.cycle, sample)) begin
      if (index < num_regulators && sample) writes_refused++;
      return;
    end
    state = branch.regulators[index];
    word = merged_word(access, register_value(access.addr, access.cycle, branch));
    case (offset)
      REGULATOR_CONTROL: begin
        if (word[0] && !state.enable) begin
          state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
          if (sample) coverage.on_regulator(COV_RATE_ENABLE_LEVEL);
        end
        state.enable = word[0];
        state.partition = word[15:8];
      end
      REGULATOR_RATE: state.rate = word[RATE_W-1:0];
      REGULATOR_BURST: begin
        state.burst = word[BURST_W-1:0];
        if (state.level > longint'(state.burst) * LEVEL_ONE) begin
          state.level = LEVEL_W'(longint'(state.burst) * LEVEL_ONE);
          if (sample) coverage.on_regulator(COV_RATE_BURST_CLAMP);
          if (sample && taken_now[port][index] == 2) coverage.on_regulator(COV_RATE_BURST_CLAMP_PAIR);
        end
      end
      REGULATOR_LIMIT: state.limit = word[LIMIT_W-1:0];
      default: ;
    endcase
    branch.regulators[index] = state;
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
  function void decide(int unsigned port, longint unsigned cycle);
    arn_tb_request lanes[$];
    arn_tb_request req;
    arn_tb_rate_branch first;
    rate_outcome_e outcomes[$];
    regulator_state_t state;
    longint unsigned need;
    bit alone_fits;
    bit agreed;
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

      // Judge the request in every branch
      outcomes.delete();
      agreed = 1'b1;
      foreach (branches[port][b]) begin
        outcomes.push_back(judge(branches[port][b], req));
        if (outcomes[b] != outcomes[0]) agreed = 1'b0;
      end

      // An outcome that the branches disagree on waits for the response or the AXI request
      if (!agreed) begin
        req.rate_outcome = RATE_EITHER;
        foreach (branches[port][b]) branches[port][b].outcomes[req.seq] = outcomes[b];
        unretired[port].push_back(req);
        unsettled[port].push_back(req);
        decisions_opened++;
        $display("[%0d] port %0d: regulator %0d decision of %s depends on %0d open cases",
                 cycle, port, req.regulator, req.describe(), branches[port].size());
        continue;
      end

      // Lane B sees what lane A took from its regulator in this cycle
      first = branches[port][0];
      state = first.regulators[req.regulator];
      need = longint'(request_cost(req)) * LEVEL_ONE;
      alone_fits = state.level >= need && state.outstanding < state.limit;
      req.rate_outcome = outcomes[0];
      if (req.rate_outcome == RATE_ACCEPTED) begin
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
        refused_requests[port][req.regulator]++;
        req.issue_ruled_out = 1'b1;
        sb.remove_waiting(port, req);
        if (alone_fits) coverage.on_regulator(COV_RATE_B_REFUSED_BY_A);
        if (state.limit == 0) coverage.on_regulator(COV_RATE_LIMIT_ZERO);
        else if (state.level < need) coverage.on_regulator(COV_RATE_REFUSED_LEVEL);
        else coverage.on_regulator(COV_RATE_REFUSED_LIMIT);
        if (state.rate == 0) coverage.on_regulator(COV_RATE_ZERO_RATE);
      end
      if (!state.enable || state.partition != req.hdr.partition)
        coverage.on_regulator(COV_RATE_STALE_LOOKUP);
      if (write_now[port] && write_offset_now[port] inside {REGULATOR_RATE, REGULATOR_BURST,
                                                              REGULATOR_LIMIT})
        coverage.on_regulator(COV_RATE_WRITE_AT_DECISION);
    end
  endfunction

  // Outcome of a governed request in one branch, with what lane A took in this cycle, and its
  // share of the cycle's sums
  function rate_outcome_e judge(arn_tb_rate_branch branch, arn_tb_request req);
    regulator_state_t state = branch.regulators[req.regulator];
    longint unsigned need = longint'(request_cost(req)) * LEVEL_ONE;
    longint unsigned level = state.level - longint'(branch.cost[req.regulator]) * LEVEL_ONE;
    if (level >= need && longint'(state.outstanding) + branch.taken[req.regulator] < state.limit) begin
      branch.cost[req.regulator] += request_cost(req);
      branch.taken[req.regulator]++;
      return RATE_ACCEPTED;
    end
    branch.refused[req.regulator]++;
    return RATE_REFUSED;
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

  function int unretired_index(int unsigned port, arn_tb_request req);
    foreach (unretired[port][i]) if (unretired[port][i] == req) return i;
    return -1;
  endfunction

  function bit holds(arn_tb_request list[$], arn_tb_request req);
    foreach (list[i]) if (list[i] == req) return 1'b1;
    return 1'b0;
  endfunction

  // A decision that the branches disagree on is settled by its AXI request, by an AXI request
  // of a later permitted request that passed it over, or by its response
  function void observe_outcomes(int unsigned port);
    rate_outcome_e seen;
    arn_tb_request req;
    bit keep[$];
    for (int i = 0; i < unsettled[port].size(); i++) begin
      req = unsettled[port][i];
      if (req.bursts_issued != 0) seen = RATE_ACCEPTED;
      else if (req.issue_ruled_out) seen = RATE_REFUSED;
      else if (!req.responded) continue;
      else if (req.response.status == ST_FAULT && req.response.reason == RSN_RATE) seen = RATE_REFUSED;
      else seen = RATE_ACCEPTED;
      keep.delete();
      foreach (branches[port][b]) keep.push_back(branches[port][b].outcome(req) == seen);
      void'(narrow(port, NARROW_DECISION, keep, $sformatf(
            "port %0d: regulator %0d %s %s, which no open case of the regulator model gives",
            port, req.regulator, seen == RATE_ACCEPTED ? "accepted" : "refused", req.describe())));
    end
  endfunction

  // Requests that a retiring header can have answered: those the scoreboard found fitting when
  // the header left, those that an open retire may have left behind, and those that the
  // scoreboard gave an earlier header with the same fields while the model retired another
  function void retire_candidates(int unsigned port, arn_tb_left_header left, longint unsigned cycle,
                                  ref arn_tb_request candidates[$]);
    line_t no_data[$];
    candidates.delete();
    foreach (left.fitting[i])
      if (unretired_index(port, left.fitting[i]) >= 0) candidates.push_back(left.fitting[i]);
    foreach (unretired[port][i])
      if (unretired[port][i].responded && !holds(candidates, unretired[port][i]) &&
          unretired[port][i].response_cycle < cycle &&
          unretired[port][i].hdr.source == left.rsp.source && unretired[port][i].hdr.rtag == left.rsp.rtag &&
          sb.response_fits(unretired[port][i], left.rsp, 1'b0, no_data, cycle))
        candidates.push_back(unretired[port][i]);
    if (candidates.size() == 0 && left.pick != null && unretired_index(port, left.pick) >= 0)
      candidates.push_back(left.pick);
    if (candidates.size() == 0)
      foreach (unretired[port][i])
        if (candidates.size() == 0 && unretired[port][i].hdr.source == left.rsp.source &&
            unretired[port][i].hdr.rtag == left.rsp.rtag && unretired[port][i].hdr.stream == left.rsp.stream &&
            unretired[port][i].hdr.opcode == left.rsp.opcode)
          candidates.push_back(unretired[port][i]);
    foreach (open_retires[port][o])
      foreach (open_retires[port][o].candidates[i])
        if (!holds(candidates, open_retires[port][o].candidates[i]) &&
            unretired_index(port, open_retires[port][o].candidates[i]) >= 0 &&
            sb.response_fits(open_retires[port][o].candidates[i], left.rsp, 1'b0, no_data, cycle))
          candidates.push_back(open_retires[port][o].candidates[i]);
  endfunction

  // Retire the headers that left in cycle. Requests that share their requester tag can give the
  // same header, so every branch is split on each request that the header fits and that the
  // branch still holds. The branches come together again once later retires, data flits,
  // register reads or decisions leave one way.
  function void count_retired(int unsigned port, longint unsigned cycle);
    rsp_hdr_t rsp;
    arn_tb_left_header left;
    arn_tb_rate_retire open;
    arn_tb_rate_branch grown[$];
    arn_tb_rate_branch child;
    string names;
    int where;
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
      open = new();
      open.left = left;
      open.cycle = cycle;
      retire_candidates(port, left, cycle, open.candidates);
      if (open.candidates.size() == 0) continue;

      // Split every branch on the candidates it holds
      grown.delete();
      foreach (branches[port][b])
        foreach (open.candidates[i]) begin
          where = branches[port][b].counted_by(open.candidates[i]);
          if (branches[port][b].pick_index(open.candidates[i]) >= 0 || where == -2) continue;
          if (where >= 0 && branches[port][b].regulators[where].outstanding == 0) continue;
          child = branches[port][b].copy();
          child.picks.push_back(open.candidates[i]);
          if (where >= 0) child.regulators[where].outstanding--;
          grown.push_back(child);
        end
      if (grown.size() == 0) begin
        names = "";
        foreach (open.candidates[i])
          names = {names, (i == 0) ? "" : ", ", open.candidates[i].describe(), $sformatf(
                   " (regulator %0d)", open.candidates[i].rate_outcome == RATE_ACCEPTED ?
                   open.candidates[i].regulator : -1)};
        report_error($sformatf("port %0d: response header at cycle %0d retired with none outstanding for %s",
                               port, cycle, names));
        continue;
      end
      if (grown.size() > MAX_RATE_BRANCHES) begin
        report_error($sformatf("port %0d: regulator model would hold %0d open cases at cycle %0d, more than %0d",
                               port, grown.size(), cycle, MAX_RATE_BRANCHES));
        continue;
      end
      branches[port] = grown;
      open_retires[port].push_back(open);
      if (grown.size() > 1) retires_opened++;
      if (grown.size() > branch_peak) branch_peak = grown.size();
    end
  endfunction

  // Once the data flits of an open retire are in, keep the branches whose pick they fit. A
  // branch that gave the fitting request to another open retire trades the two picks, and one
  // that holds it with the same count takes it instead, because neither changes its state.
  function void resolve_retires(int unsigned port);
    arn_tb_rate_retire open;
    arn_tb_request fits[$];
    arn_tb_request pick;
    arn_tb_rate_branch branch;
    bit keep[$];
    int other;
    foreach (open_retires[port][e]) begin
      open = open_retires[port][e];
      if (open.resolved || !open.left.data_in) continue;
      open.resolved = 1'b1;

      // One branch has nothing to choose, and the scoreboard checks the data flits
      if (branches[port].size() == 1) continue;
      fits.delete();
      foreach (open.candidates[i])
        if (sb.response_fits(open.candidates[i], open.left.rsp, 1'b1, open.left.data, open.cycle))
          fits.push_back(open.candidates[i]);
      if (fits.size() == 0) continue;
      keep.delete();
      foreach (branches[port][b]) begin
        branch = branches[port][b];
        pick = branch.picks[e];
        keep.push_back(holds(fits, pick));
        foreach (fits[f]) begin
          if (keep[b]) break;
          other = branch.pick_index(fits[f]);
          if (other >= 0 && holds(open_retires[port][other].candidates, pick)) begin
            branch.picks[other] = pick;
            branch.picks[e] = fits[f];
            keep[b] = 1'b1;
          end else if (other < 0 && unretired_index(port, fits[f]) >= 0 &&
                       branch.counted_by(fits[f]) == branch.counted_by(pick)) begin
            branch.picks[e] = fits[f];
            keep[b] = 1'b1;
          end
        end
      end
      void'(narrow(port, NARROW_DATA, keep, $sformatf(
            "port %0d: data flits of the response header retired at cycle %0d fit %s, which no open case of the regulator model retired",
            port, open.cycle, fits[0].describe())));
    end
  endfunction

  // Merge the branches that lead to the same checks, and settle every retire and decision that
  // all branches agree on
  function void settle(int unsigned port, longint unsigned cycle);
    bit agreed;
    if (branches[port].size() == 1 && open_retires[port].size() == 0 && unsettled[port].size() == 0)
      return;
    for (int b = 0; b < branches[port].size(); b++)
      for (int c = branches[port].size() - 1; c > b; c--)
        if (branches[port][b].same_as(branches[port][c], cycle)) branches[port].delete(c);

    for (int e = 0; e < open_retires[port].size();) begin
      agreed = 1'b1;
      foreach (branches[port][b])
        if (branches[port][b].picks[e] != branches[port][0].picks[e]) agreed = 1'b0;
      if (agreed || branches[port].size() == 1) settle_retire(port, e);
      else e++;
    end

    for (int i = 0; i < unsettled[port].size();) begin
      agreed = 1'b1;
      foreach (branches[port][b])
        if (branches[port][b].outcome(unsettled[port][i]) != branches[port][0].outcome(unsettled[port][i]))
          agreed = 1'b0;
      if (agreed) settle_outcome(port, i);
      else i++;
    end
  endfunction

  function void settle_retire(int unsigned port, int unsigned e);
    arn_tb_rate_retire open = open_retires[port][e];
    arn_tb_request req = branches[port][0].picks[e];
    int index = unretired_index(port, req);
    if (index >= 0) unretired[port].delete(index);
    req.rate_retire_cycle = open.cycle;
    if (branches[port][0].counted_by(req) >= 0 && held_cycle[open.cycle%4] == open.cycle &&
        !held[open.cycle%4][port][req.regulator].enable)
      coverage.on_regulator(COV_RATE_RETIRE_DISABLED);
    open_retires[port].delete(e);
    foreach (branches[port][b]) branches[port][b].picks.delete(e);
  endfunction

  function void settle_outcome(int unsigned port, int unsigned i);
    arn_tb_request req = unsettled[port][i];
    rate_outcome_e outcome = branches[port][0].outcome(req);
    int index;
    unsettled[port].delete(i);
    foreach (branches[port][b]) branches[port][b].outcomes.delete(req.seq);
    req.rate_outcome = outcome;
    if (outcome == RATE_ACCEPTED) begin
      accepted_requests[port][req.regulator]++;
      accepted_beats[port][req.regulator] += request_cost(req);
      return;
    end
    refused_requests[port][req.regulator]++;
    index = unretired_index(port, req);
    if (index >= 0) unretired[port].delete(index);
    req.issue_ruled_out = 1'b1;
    sb.remove_waiting(port, req);
  endfunction

  function void update(int unsigned port, arn_tb_rate_branch branch);
    regulator_state_t state;
    longint level;
    longint cap;
    foreach (branch.regulators[index]) begin
      state = branch.regulators[index];
      level = longint'(state.level) - longint'(branch.cost[index]) * LEVEL_ONE + longint'(state.rate);
      cap = longint'(state.burst) * LEVEL_ONE;
      if (level > cap) level = cap;
      if (level < 0) report_error($sformatf("port %0d regulator %0d level below zero", port, index));
      state.level = LEVEL_W'(level);
      state.outstanding = OUTSTANDING_W'(longint'(state.outstanding) + branch.taken[index]);
      state.refusals += branch.refused_before[index];
      branch.regulators[index] = state;
    end
  endfunction

  // Whether every accepted request has retired and every header was decided
  function bit settled(int unsigned port);
    return unretired[port].size() == 0 && retiring[port].size() == 0 && lookups[port].size() == 0 &&
        decisions[port].size() == 0 && arrivals[port].size() == 0 && branches[port].size() == 1 &&
        open_retires[port].size() == 0 && unsettled[port].size() == 0;
  endfunction

  function void final_check();
    int unsigned accepted_total = 0;
    int unsigned refused_total = 0;
    foreach (regulators[p]) begin
      check(settled(p), $sformatf(
            "port %0d: regulator model holds %0d unretired requests, %0d lookups, %0d decisions, %0d headers and %0d open cases at the end",
            p, unretired[p].size(), lookups[p].size(), decisions[p].size(), arrivals[p].size(),
            branches[p].size()));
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
    $display("[%0d] regulator model: %0d retires and %0d decisions left open, peak of %0d open cases, cases dropped by %0d register reads, %0d writes, %0d data flits and %0d decisions",
             cfg_vif.cycle, retires_opened, decisions_opened, branch_peak, narrowed[NARROW_READ],
             narrowed[NARROW_WRITE], narrowed[NARROW_DATA], narrowed[NARROW_DECISION]);
  endfunction
endclass
