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

  localparam level_t ResetBurstLessRate = level_t'(MIN_BURST) << LEVEL_FRAC_W;

  // Settings
  logic [NumRegulators-1:0] enable;
  logic [NumRegulators-1:0][PART_W-1:0] partition;
  logic [NumRegulators-1:0][RATE_W-1:0] rate;
  logic [NumRegulators-1:0][BURST_W-1:0] burst;
  logic [NumRegulators-1:0][LIMIT_W-1:0] limit;
  level_t [NumRegulators-1:0] burst_less_rate;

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
  level_t [NumRegulators-1:0] rate_threshold;
  level_t [NumRegulators-1:0] burst_threshold;
  logic [NumRegulators-1:0] write_hit;
  logic [NumRegulators-1:0] write_refused;
  logic [NumRegulators-1:0] write_taken;
  logic burst_write;
  logic [NumRegulators-1:0] burst_lowered;
  logic [NumRegulators-1:0] level_load;

  // Update terms
  logic [BURST_W-1:0] level_cap[NumRegulators];
  level_t level_threshold[NumRegulators];
  level_t level_rest[NumRegulators];
  level_t level_next[NumRegulators];
  logic [OUTSTANDING_W-1:0] outstanding_held[NumRegulators];
  logic [OUTSTANDING_W-1:0] outstanding_next[NumRegulators];
  logic [NumRegulators-1:0] hit_first;
  logic [NumRegulators-1:0] hit_second_alone;
  logic [NumRegulators-1:0] hit_second_pair;
  logic [NumRegulators-1:0] take_first;
  logic [NumRegulators-1:0] take_second;

  // Check terms
  level_t [1:0] lane_level;
  logic [1:0][RATE_W-1:0] lane_rate;
  logic [1:0][BURST_W-1:0] lane_burst;
  level_t [1:0] lane_burst_less_rate;
  logic [1:0][BURST_W-1:0] lane_cap;
  level_t [1:0] lane_threshold;
  logic [1:0][OUTSTANDING_W-1:0] lane_outstanding;
  logic [1:0][LIMIT_W-1:0] lane_limit;
  charge_t pair_cost;
  logic pass_first;
  logic pass_second_alone;
  logic pass_second_pair;
  logic follow_first;
  logic pair;
  level_t charge_first;
  level_t charge_second;
  level_t charge_both;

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

  // Form burst - rate for the update. The fraction bits of the burst are zero, so only the
  // whole beats take a borrow of at most two, and no full-width subtract is needed.
  function automatic level_t less_rate(logic [BURST_W-1:0] cap, logic [RATE_W-1:0] refill_rate);
    logic [1:0] borrow;
    borrow = 2'(refill_rate[RATE_W-1]) + 2'(refill_rate[LEVEL_FRAC_W-1:0] != '0);
    return {cap - BURST_W'(borrow), LEVEL_FRAC_W'(0) - refill_rate[LEVEL_FRAC_W-1:0]};
  endfunction

  // Charge first, then compare and refill side by side. Topping up before the charge would
  // wrap the level when the burst is lowered under an accepted pair.
  function automatic level_t refill(level_t current, charge_t cost, logic [RATE_W-1:0] refill_rate,
                                    logic [BURST_W-1:0] cap, level_t threshold);
    level_t charged;
    charged = current - beats(cost);
    return (charged > threshold) ? {cap, LEVEL_FRAC_W'(0)} : charged + level_t'(refill_rate);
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
  // own, so the level clamp, the level load and the threshold wait only for the address
  // compare and never for the select of the addressed regulator.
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
      rate_threshold[r] = less_rate(burst[r], staged_rate[r]);
      burst_threshold[r] = less_rate(staged_burst[r], rate[r]);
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

  assign cfg.error   = |(write_hit & write_refused);
  assign burst_write = cfg.write && access_mapped && access_word == WORD_BURST;

  // Write the settings
  for (genvar r = 0; r < NumRegulators; r++) begin : g_settings
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        enable[r] <= 1'b0;
        partition[r] <= '0;
        rate[r] <= '0;
        burst[r] <= BURST_W'(MIN_BURST);
        limit[r] <= LIMIT_W'(RESET_LIMIT);
        burst_less_rate[r] <= ResetBurstLessRate;
      end else if (write_taken[r]) begin
        case (access_word)
          WORD_CONTROL: begin
            enable[r] <= staged_enable[r];
            partition[r] <= staged_partition[r];
          end
          WORD_RATE: begin
            rate[r] <= staged_rate[r];
            burst_less_rate[r] <= rate_threshold[r];
          end
          WORD_BURST: begin
            burst[r] <= staged_burst[r];
            burst_less_rate[r] <= burst_threshold[r];
          end
          WORD_LIMIT: limit[r] <= staged_limit[r];
          default: ;
        endcase
      end
    end
  end

  // Lower the cap under a burst write. Taking the smaller burst in the update itself gives
  // the clamp of the written level without a compare after the late select.
  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      level_cap[r] = burst_lowered[r] ? staged_burst[r] : burst[r];
      level_threshold[r] = burst_lowered[r] ? burst_threshold[r] : burst_less_rate[r];
    end
  end

  // Select the checked regulators
  always_comb begin
    lane_level = '0;
    lane_rate = '0;
    lane_burst = '0;
    lane_burst_less_rate = '0;
    lane_outstanding = '0;
    lane_limit = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int r = 0; r < NumRegulators; r++) begin
        if (check.check_index[lane] == REGULATOR_IDX_W'(r)) begin
          lane_level[lane] = level[r];
          lane_rate[lane] = rate[r];
          lane_burst[lane] = burst[r];
          lane_burst_less_rate[lane] = burst_less_rate[r];
          lane_outstanding[lane] = outstanding[r];
          lane_limit[lane] = limit[r];
        end
      end
    end
  end

  // Lower the cap of a checked regulator under a burst write. The write data is merged after
  // the select, because the check index settles long before the write data.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [BURST_W-1:0] written;
      logic lowered;
      written = BURST_W'(apply_strobe(APB_DATA_W'(lane_burst[lane]), cfg.wdata, cfg.wstrb));
      lowered = burst_write && access_index == check.check_index[lane]
          && written >= BURST_W'(MIN_BURST) && written < lane_burst[lane];
      lane_cap[lane] = lowered ? written : lane_burst[lane];
      lane_threshold[lane] = lowered ? less_rate(written, lane_rate[lane]) :
          lane_burst_less_rate[lane];
    end
  end

  // Check both lanes ahead of the valids
  always_comb begin
    logic [BeatsW-1:0] first_beats;
    logic [BeatsW-1:0] second_beats;
    logic [OUTSTANDING_W:0] second_after_first;
    first_beats = lane_level[0][LEVEL_W-1:LEVEL_FRAC_W];
    second_beats = lane_level[1][LEVEL_W-1:LEVEL_FRAC_W];
    second_after_first = {1'b0, lane_outstanding[1]} + 1'b1;
    pair_cost = charge_t'(check.check_cost[0]) + charge_t'(check.check_cost[1]);
    pass_first = first_beats >= BeatsW'(check.check_cost[0]) && lane_outstanding[0] < lane_limit[0];
    pass_second_alone = second_beats >= BeatsW'(check.check_cost[1])
        && lane_outstanding[1] < lane_limit[1];
    pass_second_pair = second_beats >= BeatsW'(pair_cost)
        && second_after_first < {1'b0, lane_limit[1]};
    follow_first = pass_first && check.check_index[0] == check.check_index[1];
  end

  // Charge the checked regulators
  assign charge_first = refill(
      lane_level[0], charge_t'(check.check_cost[0]), lane_rate[0], lane_cap[0], lane_threshold[0]
  );
  assign charge_both = refill(
      lane_level[0], pair_cost, lane_rate[0], lane_cap[0], lane_threshold[0]
  );
  assign charge_second = refill(
      lane_level[1], charge_t'(check.check_cost[1]), lane_rate[1], lane_cap[1], lane_threshold[1]
  );

  // Refill every regulator and drop its retires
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
      level_rest[r] = refill(level[r], '0, rate[r], level_cap[r], level_threshold[r]);
      hit_first[r] = pass_first && check.check_index[0] == REGULATOR_IDX_W'(r);
      hit_second_alone[r] = pass_second_alone && check.check_index[1] == REGULATOR_IDX_W'(r);
      hit_second_pair[r] = pass_second_pair && check.check_index[1] == REGULATOR_IDX_W'(r);
    end
  end

  // Select late on the valids. Everything above settles before the matcher resolves its
  // priorities, so only these gates sit between check_valid and the state flops.
  assign pair = check.check_valid[0] && follow_first;
  assign check.check_accept[0] = pass_first;
  assign check.check_accept[1] = pair ? pass_second_pair : pass_second_alone;

  always_comb begin
    for (int r = 0; r < NumRegulators; r++) begin
      take_first[r]  = check.check_valid[0] && hit_first[r];
      take_second[r] = check.check_valid[1] && (pair ? hit_second_pair[r] : hit_second_alone[r]);
      case ({
        take_second[r], take_first[r]
      })
        2'b01: begin
          level_next[r] = charge_first;
          outstanding_next[r] = outstanding_held[r] + 1'b1;
        end
        2'b10: begin
          level_next[r] = charge_second;
          outstanding_next[r] = outstanding_held[r] + 1'b1;
        end
        2'b11: begin
          level_next[r] = charge_both;
          outstanding_next[r] = outstanding_held[r] + OUTSTANDING_W'(2);
        end
        default: begin
          level_next[r] = level_rest[r];
          outstanding_next[r] = outstanding_held[r];
        end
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

  // Register the refusals
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      refused <= '0;
      refused_index <= '0;
    end else begin
      refused <= check.check_valid & ~check.check_accept;
      refused_index <= check.check_index;
    end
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
