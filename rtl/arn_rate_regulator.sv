// Bandwidth regulators

module arn_rate_regulator
  import arn_pkg::*;
#(
    parameter int unsigned NumRegulators = NUM_REGULATORS
) (
    input logic clk,
    input logic rst_n,

    arn_rate_if.regulator check,
    arn_epoch_if.rate retire,
    arn_cfg_if.completer cfg,
    input logic clear_refusals
);

  // Register map
  localparam int unsigned WordOffsetW = 2;
  localparam int unsigned WordSelW = 3;
  localparam int unsigned IndexLsb = WordOffsetW + WordSelW;
  localparam int unsigned BlockLsb = IndexLsb + REGULATOR_IDX_W;
  localparam int unsigned EnableBit = 0;
  localparam int unsigned PartitionLsb = 8;

  localparam int unsigned ChargeW = 3;
  localparam int unsigned BeatsW = LEVEL_W - LEVEL_FRAC_W;
  localparam int unsigned SpillW = BeatsW + 2;

  typedef enum logic [WordSelW-1:0] {
    WORD_CONTROL     = 3'd0,
    WORD_RATE        = 3'd1,
    WORD_BURST       = 3'd2,
    WORD_LIMIT       = 3'd3,
    WORD_LEVEL       = 3'd4,
    WORD_OUTSTANDING = 3'd5,
    WORD_REFUSALS    = 3'd6
  } regulator_word_e;

  typedef logic [LEVEL_W-1:0] level_t;
  typedef logic [ChargeW-1:0] charge_t;
  typedef logic [LEVEL_W:0] sum_t;
  typedef logic signed [SpillW-1:0] spill_t;

  // Settings
  logic [NumRegulators-1:0] enable;
  logic [NumRegulators-1:0][PART_W-1:0] partition;
  logic [NumRegulators-1:0][RATE_W-1:0] rate;
  logic [NumRegulators-1:0][BURST_W-1:0] burst;
  logic [NumRegulators-1:0][LIMIT_W-1:0] limit;

  // State
  level_t [NumRegulators-1:0] level;
  logic [NumRegulators-1:0][OUTSTANDING_W-1:0] outstanding;
  logic [NumRegulators-1:0][REFUSAL_W-1:0] refusals;
  logic [1:0] refused;
  logic [1:0][REGULATOR_IDX_W-1:0] refused_index;

  // Register access
  logic [REGULATOR_IDX_W-1:0] access_index;
  regulator_word_e access_word;
  logic access_mapped;
  logic access_enable;
  logic [PART_W-1:0] access_partition;
  logic [RATE_W-1:0] access_rate;
  logic [BURST_W-1:0] access_burst;
  logic [LIMIT_W-1:0] access_limit;
  level_t access_level;
  logic [OUTSTANDING_W-1:0] access_outstanding;
  logic [REFUSAL_W-1:0] access_refusals;
  logic [APB_DATA_W-1:0] read_value;
  logic [NumRegulators-1:0] staged_enable;
  logic [NumRegulators-1:0][PART_W-1:0] staged_partition;
  logic [NumRegulators-1:0][RATE_W-1:0] staged_rate;
  logic [NumRegulators-1:0][BURST_W-1:0] staged_burst;
  logic [NumRegulators-1:0][LIMIT_W-1:0] staged_limit;
  logic [NumRegulators-1:0] write_hit;
  logic [NumRegulators-1:0] write_refused;
  logic [NumRegulators-1:0] write_taken;
  logic [NumRegulators-1:0] burst_lowered;
  logic [NumRegulators-1:0] level_load;

  // Update terms
  sum_t level_sum[NumRegulators];
  spill_t spill_held[NumRegulators];
  spill_t spill_written[NumRegulators];
  logic [BURST_W-1:0] level_cap[NumRegulators];
  level_t level_next[NumRegulators];
  logic [OUTSTANDING_W-1:0] outstanding_held[NumRegulators];
  logic [OUTSTANDING_W-1:0] outstanding_next[NumRegulators];

  // Check terms
  charge_t pair_cost;
  logic [1:0][NumRegulators-1:0] chosen;
  logic [NumRegulators-1:0] room;
  logic [NumRegulators-1:0] room_pair;
  logic [NumRegulators-1:0] hit_first;
  logic [NumRegulators-1:0] hit_second_alone;
  logic [NumRegulators-1:0] hit_second_pair;
  logic [NumRegulators-1:0] pass_second;
  logic [NumRegulators-1:0] take_first;
  logic [NumRegulators-1:0] take_second;

  function automatic logic [APB_DATA_W-1:0] apply_strobe(
      logic [APB_DATA_W-1:0] current, logic [APB_DATA_W-1:0] data, logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < APB_STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic level_t beats(charge_t cost);
    return level_t'(cost) << LEVEL_FRAC_W;
  endfunction

  // Count the whole beats by which LEVEL + RATE rises above the cap, rounded up
  function automatic spill_t spill_over(sum_t sum, logic [BURST_W-1:0] cap);
    logic [SpillW-1:0] ceiling;
    ceiling = SpillW'(sum[LEVEL_W:LEVEL_FRAC_W]) + SpillW'(sum[LEVEL_FRAC_W-1:0] != '0);
    return spill_t'(ceiling - SpillW'(cap));
  endfunction

  // Give min(LEVEL - cost + RATE, cap). LEVEL - cost + RATE is above the cap exactly when the
  // spill is above the cost. The difference is taken only at or below the cap, where it cannot
  // wrap, because the check keeps the cost within LEVEL.
  // A lowered BURST only adds the test against the written value, because a level above the old
  // BURST is above the lowered one too. Keep this an OR and not a select of the two spills:
  // synthesis shares the subtracts of a selected pair, which puts the write decode in front of
  // the subtract and the compare.
  function automatic level_t settle(level_t refilled, spill_t held, spill_t written,
                                    logic lowered, logic [BURST_W-1:0] cap, charge_t cost);
    if (held > spill_t'({1'b0, cost}) || lowered && written > spill_t'({1'b0, cost})) begin
      return {cap, LEVEL_FRAC_W'(0)};
    end
    return refilled - beats(cost);
  endfunction

  // Find the governing regulators
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      check.lookup_result[lane] = '0;
      for (int r = NumRegulators - 1; r >= 0; r--) begin
        if (enable[r] && partition[r] == check.lookup_partition[lane]) begin
          check.lookup_result[lane].valid = 1'b1;
          check.lookup_result[lane].index = REGULATOR_IDX_W'(r);
        end
      end
    end
  end

  // Decode the register address
  assign access_index  = cfg.addr[IndexLsb+:REGULATOR_IDX_W];
  assign access_word   = regulator_word_e'(cfg.addr[WordOffsetW+:WordSelW]);
  assign access_mapped = 32'(access_index) < NumRegulators;

  // Ignore the byte offset and the port bits, which the top decodes before steering here.
  /* verilator lint_off UNUSEDSIGNAL */
  logic unused_addr;
  assign unused_addr = ^{cfg.addr[APB_ADDR_W-1:BlockLsb], cfg.addr[WordOffsetW-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  // Select the addressed regulator
  always_comb begin
    access_enable = 1'b0;
    access_partition = '0;
    access_rate = '0;
    access_burst = '0;
    access_limit = '0;
    access_level = '0;
    access_outstanding = '0;
    access_refusals = '0;
    for (int r = 0; r < NumRegulators; r++) begin
      if (access_index == REGULATOR_IDX_W'(r)) begin
        access_enable = enable[r];
        access_partition = partition[r];
        access_rate = rate[r];
        access_burst = burst[r];
        access_limit = limit[r];
        access_level = level[r];
        access_outstanding = outstanding[r];
        access_refusals = refusals[r];
      end
    end
  end

  // Lay out the addressed word
  always_comb begin
    read_value = '0;
    if (access_mapped) begin
      case (access_word)
        WORD_CONTROL: begin
          read_value[EnableBit] = access_enable;
          read_value[PartitionLsb+:PART_W] = access_partition;
        end
        WORD_RATE: read_value[RATE_W-1:0] = access_rate;
        WORD_BURST: read_value[BURST_W-1:0] = access_burst;
        WORD_LIMIT: read_value[LIMIT_W-1:0] = access_limit;
        WORD_LEVEL: read_value[LEVEL_W-1:0] = access_level;
        WORD_OUTSTANDING: read_value[OUTSTANDING_W-1:0] = access_outstanding;
        WORD_REFUSALS: read_value = access_refusals;
        default: ;
      endcase
    end
  end

  // Hold the read data
  always_ff @(posedge clk) begin
    if (cfg.read) begin
      cfg.rdata <= read_value;
    end
  end

  // Stage the write on every regulator
  // Each regulator merges the write data with its own settings and judges the write on its
  // own, so the level clamp and the level load wait only for the address compare and never
  // for the select of the addressed regulator.
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      logic [APB_DATA_W-1:0] control_word;
      control_word = apply_strobe(APB_DATA_W'({partition[r], (PartitionLsb - 1)'(0), enable[r]}),
                                  cfg.wdata, cfg.wstrb);
      staged_enable[r] = control_word[EnableBit];
      staged_partition[r] = control_word[PartitionLsb+:PART_W];
      staged_rate[r] = RATE_W'(apply_strobe(APB_DATA_W'(rate[r]), cfg.wdata, cfg.wstrb));
      staged_burst[r] = BURST_W'(apply_strobe(APB_DATA_W'(burst[r]), cfg.wdata, cfg.wstrb));
      staged_limit[r] = LIMIT_W'(apply_strobe(APB_DATA_W'(limit[r]), cfg.wdata, cfg.wstrb));
    end
  end

  // Refuse a short burst or a partition move under load
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      write_hit[r] = cfg.write && access_mapped && access_index == REGULATOR_IDX_W'(r);
      write_refused[r] = 1'b0;
      if (access_word == WORD_BURST && staged_burst[r] < BURST_W'(MIN_BURST)) begin
        write_refused[r] = 1'b1;
      end
      if (access_word == WORD_CONTROL && staged_partition[r] != partition[r]
          && outstanding[r] != '0) begin
        write_refused[r] = 1'b1;
      end
      write_taken[r] = write_hit[r] && !write_refused[r];
      level_load[r] = write_taken[r] && access_word == WORD_CONTROL && staged_enable[r]
          && !enable[r];
      burst_lowered[r] = write_taken[r] && access_word == WORD_BURST && staged_burst[r] < burst[r];
    end
  end

  assign cfg.error = |(write_hit & write_refused);

  // Write the settings
  for (genvar r = 0; r < NumRegulators; r++) begin : g_settings
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable[r] <= 1'b0;
        partition[r] <= '0;
        rate[r] <= '0;
        burst[r] <= BURST_W'(MIN_BURST);
        limit[r] <= LIMIT_W'(RESET_LIMIT);
      end else if (write_taken[r]) begin
        case (access_word)
          WORD_CONTROL: begin
            enable[r] <= staged_enable[r];
            partition[r] <= staged_partition[r];
          end
          WORD_RATE: rate[r] <= staged_rate[r];
          WORD_BURST: burst[r] <= staged_burst[r];
          WORD_LIMIT: limit[r] <= staged_limit[r];
          default: ;
        endcase
      end
    end
  end

  // Refill every regulator ahead of the check
  // The sum and its spill over BURST come from registers alone. A burst write that lowers
  // BURST clamps through the spill over the written value as well, so the write data never
  // passes through an adder of the full level.
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      level_sum[r] = sum_t'(level[r]) + sum_t'(rate[r]);
      spill_held[r] = spill_over(level_sum[r], burst[r]);
      spill_written[r] = spill_over(level_sum[r], staged_burst[r]);
      level_cap[r] = burst_lowered[r] ? staged_burst[r] : burst[r];
    end
  end

  // Drop the retires
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      logic [1:0] retired;
      retired = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (retire.uncount_valid[lane] && retire.uncount_regulator[lane].valid
            && retire.uncount_regulator[lane].index == REGULATOR_IDX_W'(r)) begin
          retired = retired + 1'b1;
        end
      end
      outstanding_held[r] = outstanding[r] - OUTSTANDING_W'(retired);
    end
  end

  // Check every regulator against both lanes
  // Each regulator judges the lanes that name it from its own level and count, so the check
  // index only enables a local result and never selects a regulator's state.
  assign pair_cost = charge_t'(check.check_cost[0]) + charge_t'(check.check_cost[1]);

  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      logic [BeatsW-1:0] level_beats;
      level_beats = level[r][LEVEL_W-1:LEVEL_FRAC_W];
      for (int lane = 0; lane < 2; lane++) begin
        chosen[lane][r] = check.check_index[lane] == REGULATOR_IDX_W'(r);
      end
      room[r] = outstanding[r] < limit[r];
      room_pair[r] = {1'b0, outstanding[r]} + 1'b1 < {1'b0, limit[r]};
      hit_first[r] = chosen[0][r] && room[r] && level_beats >= BeatsW'(check.check_cost[0]);
      hit_second_alone[r] = chosen[1][r] && room[r]
          && level_beats >= BeatsW'(check.check_cost[1]);
      hit_second_pair[r] = chosen[1][r] && room_pair[r] && level_beats >= BeatsW'(pair_cost);
    end
  end

  // Select late on the valids
  // Lane B meets the level that lane A left only on lane A's own regulator, so the pair
  // test needs no compare of the two indices. Only these gates sit between check_valid and
  // the state flops.
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      take_first[r]  = check.check_valid[0] && hit_first[r];
      pass_second[r] = take_first[r] ? hit_second_pair[r] : hit_second_alone[r];
      take_second[r] = check.check_valid[1] && pass_second[r];
    end
  end

  assign check.check_accept[0] = |hit_first;
  assign check.check_accept[1] = |pass_second;

  // Charge the accepted costs
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      level_t refilled;
      level_t charged[4];
      refilled = level_t'(level_sum[r]);
      charged[0] = settle(refilled, spill_held[r], spill_written[r], burst_lowered[r],
                          level_cap[r], '0);
      charged[1] = settle(refilled, spill_held[r], spill_written[r], burst_lowered[r],
                          level_cap[r], charge_t'(check.check_cost[0]));
      charged[2] = settle(refilled, spill_held[r], spill_written[r], burst_lowered[r],
                          level_cap[r], charge_t'(check.check_cost[1]));
      charged[3] = settle(refilled, spill_held[r], spill_written[r], burst_lowered[r],
                          level_cap[r], pair_cost);
      level_next[r] = charged[{take_second[r], take_first[r]}];
      case ({
        take_second[r], take_first[r]
      })
        2'b01, 2'b10: outstanding_next[r] = outstanding_held[r] + 1'b1;
        2'b11: outstanding_next[r] = outstanding_held[r] + OUTSTANDING_W'(2);
        default: outstanding_next[r] = outstanding_held[r];
      endcase
    end
  end

  // Update the level and count
  for (genvar r = 0; r < NumRegulators; r++) begin : g_state
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        level[r] <= '0;
        outstanding[r] <= '0;
      end else begin
        level[r] <= level_load[r] ? {burst[r], LEVEL_FRAC_W'(0)} : level_next[r];
        outstanding[r] <= outstanding_next[r];
      end
    end
  end

  // Register the refusals. The index is data, read only under its reset valid bit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused <= '0;
    end else begin
      refused <= check.check_valid & ~check.check_accept;
    end
  end

  always_ff @(posedge clk) begin
    refused_index <= check.check_index;
  end

  // Count refusals a cycle late
  for (genvar r = 0; r < NumRegulators; r++) begin : g_refusals
    always_ff @(posedge clk) begin
      if (!rst_n || clear_refusals) begin
        refusals[r] <= '0;
      end else begin
        refusals[r] <= refusals[r]
            + REFUSAL_W'(refused[0] && refused_index[0] == REGULATOR_IDX_W'(r))
            + REFUSAL_W'(refused[1] && refused_index[1] == REGULATOR_IDX_W'(r));
      end
    end
  end

endmodule
