// Rate regulator testbench classes

package rate_tb_pkg;
  import arn_pkg::*;
  import rate_model_pkg::*;

  localparam int unsigned MaxShown = 30;
  localparam longint unsigned LevelWrap = 64'd1 << LEVEL_W;

  typedef enum int unsigned {
    CASE_PAIR_ONE_LEVEL,
    CASE_A_REFUSED_B_ACCEPTED,
    CASE_LIMIT_ZERO,
    CASE_RATE_ZERO,
    CASE_BURST_BELOW_LEVEL,
    CASE_BURST_REFUSED,
    CASE_PARTITION_REFUSED,
    CASE_PARTITION_MOVED,
    CASE_DISABLE_OUTSTANDING,
    CASE_ENABLE_OUTSTANDING,
    CASE_TWO_IN_TWO_OUT,
    CASE_SHARED_PARTITION,
    CASE_CLEAR_AFTER_REFUSAL,
    CASE_CLEAR_WITH_REFUSAL,
    CASE_LARGEST_SETTINGS,
    CASE_LIMIT_ABOVE_TAGS,
    CASE_SETTING_BESIDE_CHECK,
    CASE_CONTROL_BESIDE_LOOKUP,
    CASE_RETIRE_DISABLED,
    CASE_SHADOWED_CHECK,
    NUM_CASES
  } case_e;

  typedef enum int unsigned {
    PHASE_MIXED,
    PHASE_SCARCE,
    PHASE_CHURN,
    PHASE_FILL,
    NUM_PHASES
  } phase_e;

  // Name a check result. A conditional of two literals would pad the shorter one.
  function automatic string outcome(bit accepted);
    if (accepted) return "accepted";
    return "refused";
  endfunction

  // Outputs seen in one cycle
  class rate_observed;
    regulator_t lookup_result[2];
    logic check_accept[2];
    logic [APB_DATA_W-1:0] rdata;
    logic error;
  endclass

  // Inputs onto the buses
  class rate_driver;
    virtual rate_control_if control;
    virtual arn_rate_if check_bus;
    virtual arn_epoch_if retire_bus;
    virtual arn_cfg_if cfg_bus;

    function new(virtual rate_control_if control, virtual arn_rate_if check_bus,
                 virtual arn_epoch_if retire_bus, virtual arn_cfg_if cfg_bus);
      this.control = control;
      this.check_bus = check_bus;
      this.retire_bus = retire_bus;
      this.cfg_bus = cfg_bus;
    endfunction

    function void drive(rate_cycle item);
      logic [1:0][PART_W-1:0] partitions;
      logic [1:0] valid;
      logic [1:0][REGULATOR_IDX_W-1:0] index;
      logic [1:0][1:0] cost;
      logic [1:0] uncount;
      logic [1:0][EPOCH_W-1:0] epoch;
      regulator_t [1:0] retired;

      for (int lane = 0; lane < 2; lane++) begin
        partitions[lane] = item.lookup_partition[lane];
        valid[lane] = item.check_valid[lane];
        index[lane] = item.check_index[lane];
        cost[lane] = item.check_cost[lane];
        uncount[lane] = item.uncount_valid[lane];
        epoch[lane] = item.uncount_epoch[lane];
        retired[lane].valid = item.uncount_governed[lane];
        retired[lane].index = item.uncount_index[lane];
      end

      control.rst_n = !item.reset;
      control.clear_refusals = item.clear_refusals;
      check_bus.lookup_partition = partitions;
      check_bus.check_valid = valid;
      check_bus.check_index = index;
      check_bus.check_cost = cost;
      retire_bus.count_valid = '0;
      retire_bus.count_epoch = '0;
      retire_bus.uncount_valid = uncount;
      retire_bus.uncount_epoch = epoch;
      retire_bus.uncount_regulator = retired;
      cfg_bus.read = item.read;
      cfg_bus.write = item.write;
      cfg_bus.addr = item.addr;
      cfg_bus.wdata = item.wdata;
      cfg_bus.wstrb = item.wstrb;
    endfunction
  endclass

  // Outputs off the buses
  class rate_monitor;
    virtual arn_rate_if check_bus;
    virtual arn_cfg_if cfg_bus;

    function new(virtual arn_rate_if check_bus, virtual arn_cfg_if cfg_bus);
      this.check_bus = check_bus;
      this.cfg_bus = cfg_bus;
    endfunction

    function rate_observed sample();
      rate_observed seen;
      seen = new();
      for (int lane = 0; lane < 2; lane++) begin
        seen.lookup_result[lane] = check_bus.lookup_result[lane];
        seen.check_accept[lane] = check_bus.check_accept[lane];
      end
      seen.rdata = cfg_bus.rdata;
      seen.error = cfg_bus.error;
      return seen;
    endfunction
  endclass

  // Comparison of the outputs with the model, cycle by cycle
  class rate_scoreboard;
    string name;
    rate_model model;
    int unsigned passed;
    int unsigned failed;
    bit read_due;
    bit [APB_ADDR_W-1:0] read_addr;
    bit [APB_DATA_W-1:0] read_expected;
    longint unsigned read_burst;
    longint unsigned lookups;
    longint unsigned accepts_checked;
    longint unsigned reads_checked;
    longint unsigned errors_checked;

    function new(string name, rate_model model);
      this.name = name;
      this.model = model;
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
        return;
      end
      failed++;
      if (failed <= MaxShown) $display("[%s] FAIL: %s", name, what);
    endfunction

    // Format a message only for a failing check. Formatting every passing one took a third of
    // the run time.
    function void compare(rate_cycle item, rate_observed seen, longint unsigned cycle);
      regulator_t expected;
      bit accepted[2];
      bit good;
      bit refused;

      // Read data of the previous setup phase
      if (read_due) begin
        good = seen.rdata === read_expected;
        check(good, good ? "" : $sformatf(
              "cycle %0d: read of %04h (r%0d %s) gave %08h, expected %08h", cycle, read_addr,
              regulator_of(read_addr), word_of(read_addr).name(), seen.rdata, read_expected));
        good = seen.rdata <= read_burst * LevelOne;
        if (word_of(read_addr) == WORD_LEVEL && regulator_of(read_addr) < model.count)
          check(good, good ? "" : $sformatf(
                "cycle %0d: LEVEL of r%0d read as %08h, above BURST %0d", cycle,
                regulator_of(read_addr), seen.rdata, read_burst));
        reads_checked++;
        read_due = 1'b0;
      end

      // Lookups of both lanes
      for (int lane = 0; lane < 2; lane++) begin
        expected = model.lookup(item.lookup_partition[lane]);
        good = seen.lookup_result[lane].valid === expected.valid
            && (!expected.valid || seen.lookup_result[lane].index === expected.index);
        check(good, good ? "" : $sformatf("cycle %0d: lane %0d lookup of partition %02h gave %0b/%0d, expected %0b/%0d",
                        cycle, lane, item.lookup_partition[lane], seen.lookup_result[lane].valid,
                        seen.lookup_result[lane].index, expected.valid, expected.index));
        lookups++;
      end

      // Acceptance where a check is valid
      model.check(item, accepted);
      for (int lane = 0; lane < 2; lane++) begin
        if (!item.check_valid[lane]) continue;
        good = seen.check_accept[lane] === accepted[lane];
        check(good, good ? "" : $sformatf(
              "cycle %0d: lane %s on r%0d cost %0d %s, expected %s (%s; LEVEL %08h, OUTSTANDING %0d, LIMIT %0d)",
              cycle, lane ? "B" : "A", item.check_index[lane], item.check_cost[lane],
              outcome(seen.check_accept[lane]), outcome(accepted[lane]), item.describe(),
              model.level[item.check_index[lane]], model.outstanding[item.check_index[lane]],
              model.limit[item.check_index[lane]]));
        accepts_checked++;
      end

      // Refusal of a write
      if (item.write) begin
        refused = model.refuses(item.addr, item.wdata, item.wstrb);
        good = seen.error === refused;
        check(good, good ? "" : $sformatf(
              "cycle %0d: write of %08h/%b to %04h (r%0d %s) error %b, expected %b", cycle,
              item.wdata, item.wstrb, item.addr, regulator_of(item.addr),
              word_of(item.addr).name(), seen.error, refused));
        errors_checked++;
      end

      // Data for the next cycle
      if (item.read) begin
        read_due = 1'b1;
        read_addr = item.addr;
        read_expected = model.read_word(item.addr);
        if (regulator_of(item.addr) < model.count) read_burst = model.burst[regulator_of(item.addr)];
      end
    endfunction
  endclass

  // Requests accepted and not yet retired, per regulator
  class rate_ledger;
    longint unsigned pending[NUM_REGULATORS][$];
    longint unsigned total;

    function void clear();
      foreach (pending[r]) pending[r].delete();
      total = 0;
    endfunction

    function int unsigned size(int unsigned r);
      return pending[r].size();
    endfunction

    function string record(rate_cycle item, bit accepted[2], longint unsigned cycle);
      for (int lane = 0; lane < 2; lane++) begin
        if (item.check_valid[lane] && accepted[lane]) begin
          pending[item.check_index[lane]].push_back(cycle);
          total++;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (!item.retires(lane)) continue;
        if (pending[item.uncount_index[lane]].size() == 0)
          return $sformatf("retire on r%0d without an accepted request", item.uncount_index[lane]);
        void'(pending[item.uncount_index[lane]].pop_front());
        total--;
      end
      return "";
    endfunction
  endclass

  // One register access for the random requester
  class apb_access;
    bit write;
    bit [APB_ADDR_W-1:0] addr;
    bit [APB_DATA_W-1:0] wdata;
    bit [APB_STRB_W-1:0] wstrb;

    function new(bit write, bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata = '0,
                 bit [APB_STRB_W-1:0] wstrb = '1);
      this.write = write;
      this.addr = addr;
      this.wdata = wdata;
      this.wstrb = wstrb;
    endfunction
  endclass

  // Random traffic and register accesses
  class rate_stimulus;
    int unsigned count;
    rate_model model;
    rate_ledger ledger;
    apb_access queued[$];
    apb_access current;
    bit access_next;

    // Knobs of the phase
    bit [PART_W-1:0] pool[$];
    int unsigned check_percent = 60;
    int unsigned pair_percent = 50;
    int unsigned same_percent = 50;
    int unsigned governed_percent = 70;
    int unsigned retire_percent = 30;
    int unsigned clear_percent = 1;
    int unsigned apb_percent = 30;
    int unsigned write_percent = 50;
    int unsigned fill_target = NUM_REGULATORS;
    bit filling;

    function new(int unsigned count, rate_model model, rate_ledger ledger);
      this.count = count;
      this.model = model;
      this.ledger = ledger;
      pool = '{8'h11, 8'h22, 8'h33, 8'h44};
    endfunction

    function void clear();
      queued.delete();
      current = null;
      access_next = 1'b0;
    endfunction

    function bit [PART_W-1:0] some_partition();
      if ($urandom_range(99) < 90) return pool[$urandom_range(pool.size() - 1)];
      return PART_W'($urandom);
    endfunction

    function int unsigned some_regulator();
      return $urandom_range(count - 1);
    endfunction

    // Setting values, mostly near the interesting ends
    function bit [APB_DATA_W-1:0] some_rate();
      case ($urandom_range(7))
        0: return 0;
        1: return 1;
        2: return MaxRate;
        3: return $urandom_range(MaxRate);
        4: return $urandom_range(2048);
        default: return $urandom_range(32'h6000, 32'h18000);
      endcase
    endfunction

    function bit [APB_DATA_W-1:0] some_burst();
      case ($urandom_range(7))
        0: return $urandom_range(MIN_BURST - 1);
        1: return MaxBurst;
        2: return $urandom_range(MaxBurst);
        3: return MIN_BURST;
        default: return $urandom_range(MIN_BURST, 12);
      endcase
    endfunction

    function bit [APB_DATA_W-1:0] some_limit();
      case ($urandom_range(7))
        0: return 0;
        1: return $urandom_range(1025, MaxLimit);
        2: return $urandom_range(MaxLimit);
        default: return $urandom_range(1, 8);
      endcase
    endfunction

    // Unlisted bits carry noise, which the block must drop
    function apb_access random_write(int unsigned r);
      word_e word;
      bit [APB_DATA_W-1:0] value;
      bit [APB_DATA_W-1:0] noise;
      bit [APB_STRB_W-1:0] strobe;
      apb_access access;
      word = word_e'($urandom_range(9) < 8 ? $urandom_range(3) : $urandom_range(4, 7));
      noise = $urandom;
      case (word)
        WORD_CONTROL: begin
          value = model.field_word(r, WORD_CONTROL);
          value[0] = $urandom_range(99) < 70;
          if ($urandom_range(99) < 50) value[15:8] = some_partition();
          noise[15:8] = 8'b0;
          noise[0] = 1'b0;
        end
        WORD_RATE: begin
          value = some_rate();
          noise[RATE_W-1:0] = '0;
        end
        WORD_BURST: begin
          value = some_burst();
          if ($urandom_range(99) < 30 && model.level[r] >= (MIN_BURST + 1) * LevelOne)
            value = $urandom_range(MIN_BURST, model.level[r] / LevelOne - 1);
          noise[BURST_W-1:0] = '0;
        end
        WORD_LIMIT: begin
          value = some_limit();
          noise[LIMIT_W-1:0] = '0;
        end
        default: value = $urandom;
      endcase
      strobe = $urandom_range(99) < 80 ? 4'hF : 4'($urandom);
      access = new(1'b1, address(r, word), value | noise, strobe);
      return access;
    endfunction

    function apb_access random_access();
      apb_access access;
      int unsigned r;
      r = $urandom_range(99) < 90 ? some_regulator() : $urandom_range(NUM_REGULATORS - 1);
      if ($urandom_range(99) < write_percent && r < count) return random_write(r);
      access = new(1'b0, address(r, word_e'($urandom_range(7))));
      return access;
    endfunction

    // Register accesses, one setup and one access cycle each
    function void add_access(rate_cycle item);
      if (access_next) begin
        item.addr = current.addr;
        item.write = current.write;
        item.wdata = current.wdata;
        item.wstrb = current.wstrb;
        access_next = 1'b0;
        return;
      end
      if (queued.size() != 0) current = queued.pop_front();
      else if ($urandom_range(99) < apb_percent) current = random_access();
      else return;
      item.addr = current.addr;
      item.read = !current.write;
      access_next = 1'b1;
    endfunction

    function void add_checks(rate_cycle item);
      regulator_t found;
      for (int lane = 0; lane < 2; lane++) begin
        if ($urandom_range(99) >= (lane ? pair_percent : check_percent)) continue;
        item.check_valid[lane] = 1'b1;
        item.check_cost[lane] = 2'($urandom_range(1, MAX_LINES));
        if (lane == 1 && item.check_valid[0] && $urandom_range(99) < same_percent) begin
          item.check_index[1] = item.check_index[0];
          continue;
        end
        found = model.lookup(item.lookup_partition[lane]);
        if (fill_target < count) item.check_index[lane] = REGULATOR_IDX_W'(fill_target);
        else if (found.valid && $urandom_range(99) < governed_percent)
          item.check_index[lane] = found.index;
        else item.check_index[lane] = REGULATOR_IDX_W'(some_regulator());
      end
    endfunction

    // Keep the requests of a regulator that is being filled
    function bit can_retire(int unsigned r, int unsigned taken);
      return ledger.size(r) > taken && !(filling && r == fill_target);
    endfunction

    // Retire only what the ledger holds, sometimes two of the checked regulator
    function void add_retires(rate_cycle item);
      int unsigned taken[NUM_REGULATORS];
      int unsigned r;
      bit doubled;
      doubled = item.check_valid[0] && item.check_valid[1] && !filling
          && item.check_index[0] == item.check_index[1]
          && ledger.size(item.check_index[0]) >= 2 && $urandom_range(99) < 30;
      for (int lane = 0; lane < 2; lane++) begin
        if (doubled) begin
          r = item.check_index[0];
        end else begin
          if ($urandom_range(99) >= retire_percent || ledger.total == 0) begin
            item.uncount_valid[lane] = $urandom_range(99) < 10;
            item.uncount_governed[lane] = item.uncount_valid[lane] ? 1'b0 : 1'($urandom);
            continue;
          end
          r = some_regulator();
          for (int tries = 0; tries < count && !can_retire(r, taken[r]); tries++)
            r = (r + 1) % count;
          if (!can_retire(r, taken[r])) continue;
        end
        taken[r]++;
        item.uncount_valid[lane] = 1'b1;
        item.uncount_governed[lane] = 1'b1;
        item.uncount_index[lane] = REGULATOR_IDX_W'(r);
      end
    endfunction

    // Drop checks whose acceptance would need more tags than the port has
    function void keep_tags(rate_cycle item);
      bit accepted[2];
      model.check(item, accepted);
      while (ledger.total + accepted[0] + accepted[1] > NUM_TAGS) begin
        if (item.check_valid[1]) item.check_valid[1] = 1'b0;
        else item.check_valid[0] = 1'b0;
        model.check(item, accepted);
      end
    endfunction

    function rate_cycle next();
      rate_cycle item;
      item = new();
      foreach (item.lookup_partition[lane]) item.lookup_partition[lane] = some_partition();
      add_access(item);
      add_checks(item);

      // Put a pair beside half of the BURST writes
      if (item.write && word_of(item.addr) == WORD_BURST && regulator_of(item.addr) < count
          && $urandom_range(99) < 50) begin
        foreach (item.check_valid[lane]) begin
          item.check_valid[lane] = 1'b1;
          item.check_index[lane] = REGULATOR_IDX_W'(regulator_of(item.addr));
          item.check_cost[lane] = 2'($urandom_range(1, MAX_LINES));
        end
      end
      keep_tags(item);
      add_retires(item);
      item.clear_refusals = $urandom_range(999) < clear_percent * 10;
      return item;
    endfunction

    // Settings of a phase, written through the requester ahead of random accesses
    function void start_phase(phase_e phase);
      apb_access access;
      int unsigned limit;
      check_percent = 60;
      pair_percent = 50;
      same_percent = 50;
      retire_percent = 30;
      clear_percent = 1;
      apb_percent = 30;
      write_percent = 50;
      fill_target = NUM_REGULATORS;
      filling = 1'b0;
      case (phase)
        PHASE_SCARCE: begin
          check_percent = 80;
          pair_percent = 70;
          retire_percent = 40;
          clear_percent = 3;
          for (int r = 0; r < count; r++) begin
            queue_write(r, WORD_RATE, $urandom_range(0, 32'h4000));
            queue_write(r, WORD_BURST, $urandom_range(MIN_BURST, 6));
            queue_write(r, WORD_LIMIT, $urandom_range(0, 4));
          end
        end
        PHASE_CHURN: begin
          apb_percent = 80;
          write_percent = 80;
          retire_percent = 45;
        end
        PHASE_FILL: begin
          fill_target = some_regulator();
          limit = $urandom_range(NUM_TAGS + 1, MaxLimit);
          check_percent = 90;
          pair_percent = 90;
          retire_percent = 60;
          filling = 1'b1;
          apb_percent = 20;
          write_percent = 0;
          queue_write(fill_target, WORD_RATE, MaxRate);
          queue_write(fill_target, WORD_BURST, MaxBurst);
          queue_write(fill_target, WORD_LIMIT, limit);
          queue_write(fill_target, WORD_CONTROL, 0);
          queue_write(fill_target, WORD_CONTROL, 1);
        end
        default: ;
      endcase
    endfunction

    function void queue_write(int unsigned r, word_e word, bit [APB_DATA_W-1:0] value);
      apb_access access;
      if (word == WORD_CONTROL) value = {16'b0, model.partition[r], 7'b0, value[0]};
      access = new(1'b1, address(r, word), value);
      queued.push_back(access);
    endfunction

    // Drain the filled regulator once it passes the tag count
    function void follow_fill();
      if (!filling) return;
      if (ledger.size(fill_target) >= NUM_TAGS - 1) begin
        filling = 1'b0;
        check_percent = 20;
        pair_percent = 20;
        retire_percent = 95;
      end
    endfunction
  endclass

  // Cover points of the cases
  class rate_coverage;
    covergroup cg_regulator_case with function sample (int unsigned which);
      cp_case: coverpoint which {
        bins pair_one_level = {CASE_PAIR_ONE_LEVEL};
        bins a_refused_b_accepted = {CASE_A_REFUSED_B_ACCEPTED};
        bins limit_zero = {CASE_LIMIT_ZERO};
        bins rate_zero = {CASE_RATE_ZERO};
        bins burst_below_level = {CASE_BURST_BELOW_LEVEL};
        bins burst_refused = {CASE_BURST_REFUSED};
        bins partition_refused = {CASE_PARTITION_REFUSED};
        bins partition_moved = {CASE_PARTITION_MOVED};
        bins disable_outstanding = {CASE_DISABLE_OUTSTANDING};
        bins enable_outstanding = {CASE_ENABLE_OUTSTANDING};
        bins two_in_two_out = {CASE_TWO_IN_TWO_OUT};
        bins shared_partition = {CASE_SHARED_PARTITION};
        bins clear_after_refusal = {CASE_CLEAR_AFTER_REFUSAL};
        bins clear_with_refusal = {CASE_CLEAR_WITH_REFUSAL};
        bins largest_settings = {CASE_LARGEST_SETTINGS};
        bins limit_above_tags = {CASE_LIMIT_ABOVE_TAGS};
        bins setting_beside_check = {CASE_SETTING_BESIDE_CHECK};
        bins control_beside_lookup = {CASE_CONTROL_BESIDE_LOOKUP};
        bins retire_disabled = {CASE_RETIRE_DISABLED};
        bins shadowed_check = {CASE_SHADOWED_CHECK};
      }
    endgroup

    covergroup cg_regulator_check with function sample (int unsigned lane, int unsigned cost,
                                                          bit accepted);
      cp_lane: coverpoint lane {bins lane[] = {[0 : 1]};}
      cp_cost: coverpoint cost {bins cost[] = {[1 : MAX_LINES]};}
      cp_accepted: coverpoint accepted;
      x_lane_cost_accepted: cross cp_lane, cp_cost, cp_accepted;
    endgroup

    function new();
      cg_regulator_case = new();
      cg_regulator_check = new();
    endfunction
  endclass

  // Both sizes sample one coverage object. With one object per size, built in two harness
  // instances, Verilator 5.052 wrote stale memory into the bin counts of the data file.
  rate_coverage coverage;

  // One regulator block with its model, stimulus and checks
  class rate_env;
    string name;
    int unsigned count;
    rate_driver driver;
    rate_monitor monitor;
    rate_model model;
    rate_scoreboard board;
    rate_ledger ledger;
    rate_stimulus stimulus;
    longint unsigned hits[NUM_CASES];
    virtual rate_control_if control;
    longint unsigned cycle;
    rate_observed seen;
    rate_observed setup_seen;
    bit refused_partition[NUM_REGULATORS];

    function new(string name, int unsigned count, virtual rate_control_if control,
                 virtual arn_rate_if check_bus, virtual arn_epoch_if retire_bus,
                 virtual arn_cfg_if cfg_bus);
      this.name = name;
      this.count = count;
      this.control = control;
      driver = new(control, check_bus, retire_bus, cfg_bus);
      monitor = new(check_bus, cfg_bus);
      model = new(count);
      board = new(name, model);
      ledger = new();
      stimulus = new(count, model, ledger);
      if (coverage == null) coverage = new();
    endfunction

    function void reach(case_e which);
      hits[which]++;
      coverage.cg_regulator_case.sample(which);
    endfunction

    function void note(string text);
      $display("[%s] cycle %0d: %s", name, cycle, text);
    endfunction

    // Cases judged on the state held in the cycle
    function void cover_held(rate_cycle item, bit accepted[2]);
      int unsigned first;
      int unsigned r;
      bit [APB_DATA_W-1:0] value;
      first = item.check_index[0];

      // Pairs on one regulator
      if (item.check_valid[0] && item.check_valid[1] && item.check_index[1] == first) begin
        if (accepted[0] && !accepted[1] && model.outstanding[first] + 1 < model.limit[first])
          reach(CASE_PAIR_ONE_LEVEL);
        if (!accepted[0] && accepted[1]) reach(CASE_A_REFUSED_B_ACCEPTED);
        if (accepted[0] && accepted[1] && item.retires(0) && item.retires(1)
            && item.uncount_index[0] == first && item.uncount_index[1] == first)
          reach(CASE_TWO_IN_TWO_OUT);
      end

      // Single checks
      for (int lane = 0; lane < 2; lane++) begin
        if (!item.check_valid[lane]) continue;
        r = item.check_index[lane];
        coverage.cg_regulator_check.sample(lane, item.check_cost[lane], accepted[lane]);
        if (model.limit[r] == 0) reach(CASE_LIMIT_ZERO);
        if (model.rate[r] == 0 && accepted[lane]) reach(CASE_RATE_ZERO);
        if (model.limit[r] > NUM_TAGS && model.outstanding[r] >= NUM_TAGS - 16 && accepted[lane])
          reach(CASE_LIMIT_ABOVE_TAGS);
      end
      foreach (item.lookup_partition[lane])
        if (model.enabled_on(item.lookup_partition[lane]) >= 2) reach(CASE_SHARED_PARTITION);

      // Clears beside refusals
      if (item.clear_refusals) begin
        bit earlier = 1'b0;
        for (int k = 0; k < count; k++) if (model.refused_last[k] != 0) earlier = 1'b1;
        if (earlier) reach(CASE_CLEAR_AFTER_REFUSAL);
        if ((item.check_valid[0] && !accepted[0]) || (item.check_valid[1] && !accepted[1]))
          reach(CASE_CLEAR_WITH_REFUSAL);
      end

      // Retires on disabled regulators and checks on shadowed ones
      for (int lane = 0; lane < 2; lane++) begin
        if (item.retires(lane) && item.uncount_index[lane] < count
            && !model.enable[item.uncount_index[lane]])
          reach(CASE_RETIRE_DISABLED);
        if (!item.check_valid[lane] || !accepted[lane]) continue;
        r = item.check_index[lane];
        if (model.enable[r] && model.lookup(model.partition[r]).index != REGULATOR_IDX_W'(r))
          reach(CASE_SHADOWED_CHECK);
      end

      // Settings written beside checks and lookups
      r = regulator_of(item.addr);
      if (item.write && r < count && !model.refuses(item.addr, item.wdata, item.wstrb)) begin
        value = model.merged(item.addr, item.wdata, item.wstrb);
        if (word_of(item.addr) inside {WORD_RATE, WORD_BURST, WORD_LIMIT}
            && ((item.check_valid[0] && item.check_index[0] == r)
                || (item.check_valid[1] && item.check_index[1] == r)))
          reach(CASE_SETTING_BESIDE_CHECK);
        if (word_of(item.addr) == WORD_CONTROL
            && (value[0] != model.enable[r] || value[15:8] != model.partition[r]))
          foreach (item.lookup_partition[lane])
            if (item.lookup_partition[lane] == model.partition[r]
                || item.lookup_partition[lane] == value[15:8]) begin
              reach(CASE_CONTROL_BESIDE_LOOKUP);
              break;
            end
      end

      // Writes of CONTROL and BURST
      if (!item.write || r >= count) return;
      value = model.merged(item.addr, item.wdata, item.wstrb);
      if (word_of(item.addr) == WORD_BURST && model.refuses(item.addr, item.wdata, item.wstrb))
        reach(CASE_BURST_REFUSED);
      if (word_of(item.addr) != WORD_CONTROL) return;
      if (model.refuses(item.addr, item.wdata, item.wstrb)) begin
        reach(CASE_PARTITION_REFUSED);
        refused_partition[r] = 1'b1;
        return;
      end
      if (value[15:8] != model.partition[r] && refused_partition[r]) begin
        reach(CASE_PARTITION_MOVED);
        refused_partition[r] = 1'b0;
      end
      if (model.outstanding[r] != 0 && model.enable[r] && !value[0])
        reach(CASE_DISABLE_OUTSTANDING);
      if (model.outstanding[r] != 0 && !model.enable[r] && value[0])
        reach(CASE_ENABLE_OUTSTANDING);
    endfunction

    // Cases judged on the update
    function void cover_update(rate_cycle item, bit accepted[2]);
      int unsigned r;
      r = regulator_of(item.addr);
      if (model.burst_clamped && item.check_valid[0] && item.check_valid[1] && accepted[0]
          && accepted[1] && item.check_index[0] == r && item.check_index[1] == r)
        reach(CASE_BURST_BELOW_LEVEL);
      for (int k = 0; k < count; k++)
        if (model.rate[k] == MaxRate && model.burst[k] == MaxBurst
            && model.level_before[k] + model.rate[k] >= LevelWrap)
          reach(CASE_LARGEST_SETTINGS);
    endfunction

    // Drive one cycle, compare its outputs and advance the model over its end
    task step(rate_cycle item);
      bit accepted[2];
      string problem;
      @(negedge control.clk);
      driver.drive(item);
      #1;
      seen = monitor.sample();
      if (item.reset) begin
        board.read_due = 1'b0;
        model.end_cycle(item);
        ledger.clear();
        stimulus.clear();
        refused_partition = '{default: 1'b0};
        cycle++;
        return;
      end
      board.compare(item, seen, cycle);
      model.check(item, accepted);
      cover_held(item, accepted);
      model.end_cycle(item);
      cover_update(item, accepted);
      problem = ledger.record(item, accepted, cycle);
      board.check(problem == "", $sformatf("cycle %0d: testbench: %s", cycle, problem));
      cycle++;
    endtask

    // Hold the block in reset with idle inputs once the run ends
    function void park();
      rate_cycle item;
      item = new();
      item.reset = 1'b1;
      driver.drive(item);
    endfunction

    task reset(int unsigned cycles);
      rate_cycle item;
      repeat (cycles) begin
        item = new();
        item.reset = 1'b1;
        step(item);
      end
    endtask

    // Directed helpers
    function rate_cycle blank();
      rate_cycle item;
      item = new();
      return item;
    endfunction

    task idle(int unsigned cycles);
      repeat (cycles) step(blank());
    endtask

    function rate_cycle pair(int first, int first_cost, int second = -1, int second_cost = 1);
      rate_cycle item;
      item = new();
      if (first >= 0) begin
        item.check_valid[0] = 1'b1;
        item.check_index[0] = REGULATOR_IDX_W'(first);
        item.check_cost[0] = 2'(first_cost);
      end
      if (second >= 0) begin
        item.check_valid[1] = 1'b1;
        item.check_index[1] = REGULATOR_IDX_W'(second);
        item.check_cost[1] = 2'(second_cost);
      end
      return item;
    endfunction

    function void add_retire(rate_cycle item, int lane, int r);
      item.uncount_valid[lane] = 1'b1;
      item.uncount_governed[lane] = 1'b1;
      item.uncount_index[lane] = REGULATOR_IDX_W'(r);
    endfunction

    // Step a check cycle and hold the block to the outcome worked out by hand
    task expect_checks(string what, rate_cycle item, bit first, bit second = 1'b0);
      step(item);
      check_seen(what, item, first, second);
    endtask

    // Hold the outputs of the cycle just stepped to the outcome worked out by hand
    function void check_seen(string what, rate_cycle item, bit first, bit second = 1'b0,
                             rate_observed from = null);
      if (from == null) from = seen;
      if (item.check_valid[0])
        board.check(from.check_accept[0] === first, $sformatf(
                    "%s: lane A %s", what, outcome(!first)));
      if (item.check_valid[1])
        board.check(from.check_accept[1] === second, $sformatf(
                    "%s: lane B %s", what, outcome(!second)));
    endfunction

    function void check_seen_lookup(string what, int lane, bit found, int unsigned index = 0,
                                    rate_observed from = null);
      if (from == null) from = seen;
      board.check(from.lookup_result[lane].valid === found
                  && (!found || from.lookup_result[lane].index === REGULATOR_IDX_W'(index)),
                  $sformatf("%s: lane %0d lookup gave %0b/%0d, expected %0b/%0d", what, lane,
                            from.lookup_result[lane].valid, from.lookup_result[lane].index, found,
                            index));
    endfunction

    // Write in the access cycle given, after a setup cycle of its own
    task write(int unsigned r, word_e word, bit [APB_DATA_W-1:0] value,
               bit [APB_STRB_W-1:0] strobe = '1, rate_cycle access = null, rate_cycle setup = null);
      bit [APB_ADDR_W-1:0] addr;
      addr = address(r, word);
      if (setup == null) setup = blank();
      setup.addr = addr;
      step(setup);
      setup_seen = seen;
      if (access == null) access = blank();
      access.addr = addr;
      access.write = 1'b1;
      access.wdata = value;
      access.wstrb = strobe;
      step(access);
    endtask

    task expect_write(string what, int unsigned r, word_e word, bit [APB_DATA_W-1:0] value,
                      bit refused, bit [APB_STRB_W-1:0] strobe = '1, rate_cycle access = null,
                      rate_cycle setup = null);
      write(r, word, value, strobe, access, setup);
      board.check(seen.error === refused, $sformatf(
                  "%s: write of %08h to r%0d %s %s", what, value, r, word.name(),
                  refused ? "not refused" : "refused"));
    endtask

    task read(int unsigned r, word_e word, output bit [APB_DATA_W-1:0] value,
              input rate_cycle setup = null);
      rate_cycle access;
      bit [APB_ADDR_W-1:0] addr;
      addr = address(r, word);
      if (setup == null) setup = blank();
      setup.addr = addr;
      setup.read = 1'b1;
      step(setup);
      access = blank();
      access.addr = addr;
      step(access);
      value = seen.rdata;
    endtask

    task expect_read(string what, int unsigned r, word_e word, bit [APB_DATA_W-1:0] expected,
                     rate_cycle setup = null);
      bit [APB_DATA_W-1:0] value;
      read(r, word, value, setup);
      board.check(value === expected, $sformatf("%s: r%0d %s read %08h, expected %08h", what, r,
                                                word.name(), value, expected));
    endtask

    task configure(int unsigned r, bit [PART_W-1:0] partition, longint unsigned rate,
                   longint unsigned burst, longint unsigned limit);
      write(r, WORD_CONTROL, {16'b0, partition, 8'b0});
      write(r, WORD_RATE, APB_DATA_W'(rate));
      write(r, WORD_BURST, APB_DATA_W'(burst));
      write(r, WORD_LIMIT, APB_DATA_W'(limit));
      write(r, WORD_CONTROL, {16'b0, partition, 8'b1});
    endtask

    // Retire every request that the ledger holds
    task drain();
      rate_cycle item;
      int unsigned r;
      while (ledger.total != 0) begin
        item = blank();
        for (int lane = 0; lane < 2; lane++) begin
          r = 0;
          while (r < count && ledger.size(r) <= (lane == 1 && item.retires(0)
                 && item.uncount_index[0] == r ? 1 : 0)) r++;
          if (r < count) add_retire(item, lane, r);
        end
        step(item);
      end
    endtask

    `include "rate_directed.svh"

    task random_run(int unsigned cycles, int unsigned phase_cycles);
      phase_e phase;
      note($sformatf("random run of %0d cycles", cycles));
      for (int unsigned done = 0; done < cycles; done++) begin
        if (done % phase_cycles == 0) begin
          phase = phase_e'((done / phase_cycles) % NUM_PHASES);
          stimulus.start_phase(phase);
        end
        if (done == cycles / 2) begin
          note("reset in mid-run");
          reset(3);
          stimulus.start_phase(phase);
        end
        stimulus.follow_fill();
        step(stimulus.next());
        if (done % 50000 == 0 && done != 0)
          note($sformatf("%0d random cycles, %0d passed, %0d failed", done, board.passed,
                         board.failed));
      end
    endtask

    // Count a case that the random run missed as a failure, but a reached one as no check
    function void report_cases(longint unsigned directed_hits[NUM_CASES], longint unsigned minimum);
      case_e which;
      longint unsigned reached;
      for (int k = 0; k < NUM_CASES; k++) begin
        which = case_e'(k);
        reached = hits[k] - directed_hits[k];
        $display("[%s] %-26s %0d times in the random run", name, which.name(), reached);
        if (reached < minimum) begin
          board.failed++;
          $display("[%s] FAIL: %s reached %0d times in the random run, fewer than %0d", name,
                   which.name(), reached, minimum);
        end
      end
    endfunction

    task run(int unsigned random_cycles, longint unsigned minimum);
      longint unsigned directed_hits[NUM_CASES];
      note($sformatf("%0d regulators", count));
      reset(3);
      directed();
      directed_hits = hits;
      random_run(random_cycles, 2000);
      report_cases(directed_hits, minimum);
      park();
      note($sformatf("%0d lookups, %0d checks, %0d reads and %0d writes compared",
                     board.lookups, board.accepts_checked, board.reads_checked,
                     board.errors_checked));
      note($sformatf("%0d passed, %0d failed", board.passed, board.failed));
    endtask
  endclass

endpackage
