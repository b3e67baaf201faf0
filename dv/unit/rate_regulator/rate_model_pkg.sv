// Rate regulator cycle model

package rate_model_pkg;
  import arn_pkg::*;

  localparam longint unsigned LevelOne = 64'd1 << LEVEL_FRAC_W;
  localparam longint unsigned MaxRate = (64'd1 << RATE_W) - 1;
  localparam longint unsigned MaxBurst = (64'd1 << BURST_W) - 1;
  localparam longint unsigned MaxLimit = (64'd1 << LIMIT_W) - 1;
  localparam longint unsigned OutstandingMask = (64'd1 << OUTSTANDING_W) - 1;
  localparam longint unsigned RefusalMask = (64'd1 << REFUSAL_W) - 1;
  localparam longint unsigned ResetBurst = MIN_BURST;
  localparam longint unsigned ResetLimit = RESET_LIMIT;

  typedef enum int unsigned {
    WORD_CONTROL,
    WORD_RATE,
    WORD_BURST,
    WORD_LIMIT,
    WORD_LEVEL,
    WORD_OUTSTANDING,
    WORD_REFUSALS,
    WORD_RESERVED
  } word_e;

  function automatic int unsigned regulator_of(bit [APB_ADDR_W-1:0] addr);
    return int'(addr[8:5]);
  endfunction

  function automatic word_e word_of(bit [APB_ADDR_W-1:0] addr);
    return word_e'(addr[4:2]);
  endfunction

  // Byte address of a word, port 0, with random low bits
  function automatic bit [APB_ADDR_W-1:0] address(int unsigned regulator, word_e word);
    return APB_ADDR_W'(32'h2000 + 32'h20 * regulator + 4 * int'(word) + $urandom_range(3));
  endfunction

  function automatic bit [APB_DATA_W-1:0] strobe_mask(bit [APB_STRB_W-1:0] strobe);
    bit [APB_DATA_W-1:0] mask;
    for (int lane = 0; lane < APB_STRB_W; lane++) mask[lane*8+:8] = {8{strobe[lane]}};
    return mask;
  endfunction

  // Inputs of one cycle
  class rate_cycle;
    bit reset;
    bit [PART_W-1:0] lookup_partition[2];
    bit check_valid[2];
    bit [REGULATOR_IDX_W-1:0] check_index[2];
    bit [1:0] check_cost[2];
    bit uncount_valid[2];
    bit uncount_governed[2];
    bit [REGULATOR_IDX_W-1:0] uncount_index[2];
    bit [EPOCH_W-1:0] uncount_epoch[2];
    bit clear_refusals;
    bit read;
    bit write;
    bit [APB_ADDR_W-1:0] addr;
    bit [APB_DATA_W-1:0] wdata;
    bit [APB_STRB_W-1:0] wstrb;

    // Fill the fields that carry no meaning in this cycle with noise
    function new();
      foreach (lookup_partition[lane]) begin
        lookup_partition[lane] = PART_W'($urandom);
        check_index[lane] = REGULATOR_IDX_W'($urandom);
        check_cost[lane] = 2'($urandom);
        uncount_governed[lane] = 1'($urandom);
        uncount_index[lane] = REGULATOR_IDX_W'($urandom);
        uncount_epoch[lane] = EPOCH_W'($urandom);
      end
      addr = APB_ADDR_W'($urandom);
      wdata = $urandom;
      wstrb = APB_STRB_W'($urandom);
    endfunction

    function bit retires(int lane);
      return uncount_valid[lane] && uncount_governed[lane];
    endfunction

    function string describe();
      string text;
      text = $sformatf("lookup %02h/%02h", lookup_partition[0], lookup_partition[1]);
      foreach (check_valid[lane])
        if (check_valid[lane])
          text = {text, $sformatf(", check %s r%0d cost %0d", lane ? "B" : "A", check_index[lane],
                                  check_cost[lane])};
      foreach (uncount_valid[lane])
        if (retires(lane)) text = {text, $sformatf(", retire r%0d", uncount_index[lane])};
      if (clear_refusals) text = {text, ", clear"};
      if (read) text = {text, $sformatf(", read %04h", addr)};
      if (write) text = {text, $sformatf(", write %04h = %08h/%b", addr, wdata, wstrb)};
      return text;
    endfunction
  endclass

  // Registers and state of one port's regulators
  class rate_model;
    int unsigned count;
    bit enable[];
    bit [PART_W-1:0] partition[];
    longint unsigned rate[];
    longint unsigned burst[];
    longint unsigned limit[];
    longint unsigned level[];
    longint unsigned outstanding[];
    longint unsigned refusals[];
    longint unsigned refused_last[];

    // What the last cycle did, for the cover points and the stimulus
    bit accepted[2];
    bit write_refused;
    bit burst_clamped;
    bit top_clamped[];
    longint unsigned level_before[];

    function new(int unsigned count);
      this.count = count;
      enable = new[count];
      partition = new[count];
      rate = new[count];
      burst = new[count];
      limit = new[count];
      level = new[count];
      outstanding = new[count];
      refusals = new[count];
      refused_last = new[count];
      top_clamped = new[count];
      level_before = new[count];
      reset();
    endfunction

    function void reset();
      for (int r = 0; r < count; r++) begin
        enable[r] = 1'b0;
        partition[r] = '0;
        rate[r] = 0;
        burst[r] = ResetBurst;
        limit[r] = ResetLimit;
        level[r] = 0;
        outstanding[r] = 0;
        refusals[r] = 0;
        refused_last[r] = 0;
        top_clamped[r] = 1'b0;
      end
      accepted = '{2{1'b0}};
      write_refused = 1'b0;
      burst_clamped = 1'b0;
    endfunction

    // Lowest enabled regulator of a partition
    function regulator_t lookup(bit [PART_W-1:0] wanted);
      regulator_t result;
      result = '0;
      for (int r = 0; r < count; r++)
        if (enable[r] && partition[r] == wanted) begin
          result.valid = 1'b1;
          result.index = REGULATOR_IDX_W'(r);
          return result;
        end
      return result;
    endfunction

    function int unsigned enabled_on(bit [PART_W-1:0] wanted);
      int unsigned found = 0;
      for (int r = 0; r < count; r++) if (enable[r] && partition[r] == wanted) found++;
      return found;
    endfunction

    // Acceptance of both lanes, lane 0 older
    function void check(rate_cycle item, output bit result[2]);
      int unsigned first;
      int unsigned second;
      result = '{2{1'b0}};
      if (item.check_valid[0]) begin
        first = item.check_index[0];
        result[0] = level[first] >= item.check_cost[0] * LevelOne && outstanding[first] < limit[first];
      end
      if (!item.check_valid[1]) return;
      second = item.check_index[1];
      if (item.check_valid[0] && result[0] && first == second)
        result[1] = level[second] - item.check_cost[0] * LevelOne >= item.check_cost[1] * LevelOne
            && outstanding[second] + 1 < limit[second];
      else
        result[1] = level[second] >= item.check_cost[1] * LevelOne
            && outstanding[second] < limit[second];
    endfunction

    function bit [APB_DATA_W-1:0] field_word(int unsigned r, word_e word);
      if (r >= count) return '0;
      case (word)
        WORD_CONTROL: return {16'b0, partition[r], 7'b0, enable[r]};
        WORD_RATE: return APB_DATA_W'(rate[r]);
        WORD_BURST: return APB_DATA_W'(burst[r]);
        WORD_LIMIT: return APB_DATA_W'(limit[r]);
        WORD_LEVEL: return APB_DATA_W'(level[r]);
        WORD_OUTSTANDING: return APB_DATA_W'(outstanding[r]);
        WORD_REFUSALS: return APB_DATA_W'(refusals[r]);
        default: return '0;
      endcase
    endfunction

    function bit [APB_DATA_W-1:0] read_word(bit [APB_ADDR_W-1:0] addr);
      return field_word(regulator_of(addr), word_of(addr));
    endfunction

    function bit [APB_DATA_W-1:0] merged(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                                         bit [APB_STRB_W-1:0] wstrb);
      bit [APB_DATA_W-1:0] mask;
      mask = strobe_mask(wstrb);
      return (read_word(addr) & ~mask) | (wdata & mask);
    endfunction

    // Refusal of a write, judged on the state held in its access cycle
    function bit refuses(bit [APB_ADDR_W-1:0] addr, bit [APB_DATA_W-1:0] wdata,
                         bit [APB_STRB_W-1:0] wstrb);
      bit [APB_DATA_W-1:0] value;
      int unsigned r;
      r = regulator_of(addr);
      if (r >= count) return 1'b0;
      value = merged(addr, wdata, wstrb);
      case (word_of(addr))
        WORD_CONTROL: return value[15:8] != partition[r] && outstanding[r] != 0;
        WORD_BURST: return value[BURST_W-1:0] < MIN_BURST;
        default: return 1'b0;
      endcase
    endfunction

    // Advance over the clock edge at the end of a cycle
    function void end_cycle(rate_cycle item);
      longint unsigned cost[];
      longint unsigned accepts[];
      longint unsigned retires[];
      longint unsigned refused_now[];
      longint unsigned next_level;
      bit [APB_DATA_W-1:0] value;
      int unsigned r;

      if (item.reset) begin
        reset();
        return;
      end

      cost = new[count];
      accepts = new[count];
      retires = new[count];
      refused_now = new[count];
      check(item, accepted);
      write_refused = item.write && refuses(item.addr, item.wdata, item.wstrb);
      value = item.write ? merged(item.addr, item.wdata, item.wstrb) : '0;
      burst_clamped = 1'b0;

      // Tally the lanes per regulator
      for (int lane = 0; lane < 2; lane++) begin
        if (item.check_valid[lane]) begin
          r = item.check_index[lane];
          if (accepted[lane]) begin
            cost[r] += item.check_cost[lane];
            accepts[r]++;
          end else begin
            refused_now[r]++;
          end
        end
        if (item.retires(lane)) retires[item.uncount_index[lane]]++;
      end

      // Update every regulator
      for (int k = 0; k < count; k++) begin
        level_before[k] = level[k];
        next_level = level[k] - cost[k] * LevelOne + rate[k];
        top_clamped[k] = next_level > burst[k] * LevelOne;
        level[k] = top_clamped[k] ? burst[k] * LevelOne : next_level;
        outstanding[k] = (outstanding[k] + accepts[k] - retires[k]) & OutstandingMask;
        refusals[k] = item.clear_refusals ? 0 : (refusals[k] + refused_last[k]) & RefusalMask;
        refused_last[k] = refused_now[k];
      end

      // Apply the write on top of the update
      r = regulator_of(item.addr);
      if (!item.write || write_refused || r >= count) return;
      case (word_of(item.addr))
        WORD_CONTROL: begin
          if (value[0] && !enable[r]) level[r] = burst[r] * LevelOne;
          enable[r] = value[0];
          partition[r] = value[15:8];
        end
        WORD_RATE: rate[r] = value[RATE_W-1:0];
        WORD_BURST: begin
          burst[r] = value[BURST_W-1:0];
          if (level[r] > burst[r] * LevelOne) begin
            level[r] = burst[r] * LevelOne;
            burst_clamped = 1'b1;
          end
        end
        WORD_LIMIT: limit[r] = value[LIMIT_W-1:0];
        default: ;
      endcase
    endfunction
  endclass

endpackage
