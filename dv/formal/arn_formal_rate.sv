// Formal regulator settings

module arn_formal_rate
  import arn_pkg::*;
  import arn_formal_pkg::*;
#(
    parameter bit Regulated = 1'b1
) (
    input logic clk,
    input logic rst_n,
    input rate_free_t free,
    input logic [SeqW-1:0] tracked,

    input logic rx_header_fire,
    input logic rx_data_fire,
    input logic [SLOTS_PER_FLIT-1:0] rx_used,
    input logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] rx_seq,
    input req_hdr_t [SLOTS_PER_FLIT-1:0] rx_hdr,
    input logic credit_return,

    arn_cfg_if.requester cfg,
    output rate_verdict_t verdict
);

  localparam int unsigned FlitW = 8;
  localparam logic [APB_ADDR_W-1:0] RegulatorBase = APB_ADDR_W'('h2000);
  localparam int unsigned RegulatorStride = 'h20;

  typedef enum logic [1:0] {
    WORD_CONTROL = 2'd0,
    WORD_RATE    = 2'd1,
    WORD_BURST   = 2'd2,
    WORD_LIMIT   = 2'd3
  } word_e;

  rate_setting_t [FormalRegulators-1:0] setting;
  logic [FormalRegulators-1:0][BURST_W-1:0] setting_burst;
  logic [FormalRegulators-1:0] enable;
  logic [FormalRegulators-1:0] burst_written;
  logic [FormalRegulators-1:0] limit_written;
  logic [FormalRegulators-1:0] deep;
  logic [FormalRegulators-1:0] limit_zero;
  logic [FormalRegulators-1:0] limit_open;
  logic [FormalRegulators-1:0] burst_deep;
  logic wrote;
  logic writing;
  word_e word;
  rate_setting_t written;

  logic [FlitW-1:0] flits;
  logic [FlitW-1:0] credits;
  logic [FlitW-1:0] tracked_flit;
  logic tracked_in;
  logic [PART_W-1:0] tracked_partition;
  logic [2:0] since_pulse;
  logic lookup_now;
  logic decision_now;
  logic found;
  logic [FormalRegulatorW-1:0] found_index;

  // Load the settings at reset. A burst below 3 is written as 3, which is always legal.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setting <= free.setting;
    end
  end

  always_comb begin
    for (int r = 0; r < FormalRegulators; r++) begin
      setting_burst[r] = (setting[r].burst < BURST_W'(MIN_BURST)) ? BURST_W'(MIN_BURST)
          : setting[r].burst;
      burst_deep[r] = setting_burst[r] >= BURST_W'(DeepBurst);
      limit_zero[r] = limit_written[r] && setting[r].limit == '0;
      limit_open[r] = !limit_written[r] || setting[r].limit >= LIMIT_W'(OpenLimit);
    end
  end

  // Write one word of one regulator, at most every other cycle as APB allows. Each word only
  // ever takes its setting, so a partition moves only away from its reset value while the
  // regulator has never been enabled, and no write is refused.
  assign writing = Regulated && rst_n && free.write && !wrote;
  assign word = word_e'(free.word);
  assign written = setting[free.index];

  always_comb begin
    cfg.read = 1'b0;
    cfg.write = writing;
    cfg.addr  = RegulatorBase + APB_ADDR_W'(RegulatorStride * int'(free.index))
        + APB_ADDR_W'(4 * int'(word));
    cfg.wstrb = '1;
    cfg.wdata = '0;
    case (word)
      WORD_CONTROL: cfg.wdata = APB_DATA_W'({written.partition, 7'd0, free.enable});
      WORD_RATE:    cfg.wdata = APB_DATA_W'(written.rate);
      WORD_BURST:   cfg.wdata = APB_DATA_W'(setting_burst[free.index]);
      default:      cfg.wdata = APB_DATA_W'(written.limit);
    endcase
  end

  // Follow the settings. Enabling loads the level with the burst, and a lower burst caps it.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wrote <= 1'b0;
      enable <= '0;
      burst_written <= '0;
      limit_written <= '0;
      deep <= '0;
    end else begin
      wrote <= writing;
      if (writing) begin
        case (word)
          WORD_CONTROL: begin
            enable[free.index] <= free.enable;
            if (free.enable && !enable[free.index]) begin
              deep[free.index] <= burst_written[free.index] && burst_deep[free.index];
            end
          end
          WORD_BURST: begin
            burst_written[free.index] <= 1'b1;
            deep[free.index] <= deep[free.index] && burst_deep[free.index];
          end
          WORD_LIMIT: limit_written[free.index] <= 1'b1;
          default: ;
        endcase
      end
    end
  end

  // Number the flits taken, and find the credit pulse of the tracked header's flit
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      flits <= '0;
      credits <= '0;
      tracked_in <= 1'b0;
    end else begin
      if (rx_header_fire || rx_data_fire) begin
        flits <= flits + 1'b1;
      end
      if (credit_return) begin
        credits <= credits + 1'b1;
      end
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        if (rx_header_fire && rx_used[slot] && rx_seq[slot] == tracked) begin
          tracked_in <= 1'b1;
          tracked_flit <= flits;
          tracked_partition <= rx_hdr[slot].partition;
        end
      end
    end
  end

  // Count from the pulse to the lookup and the decision of the first header pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_pulse <= '0;
    end else if (since_pulse != '0 && since_pulse != 3'd4) begin
      since_pulse <= since_pulse + 1'b1;
    end else if (tracked_in && since_pulse == '0 && credit_return && credits == tracked_flit) begin
      since_pulse <= 3'd1;
    end
  end

  assign lookup_now   = since_pulse == 3'd1;
  assign decision_now = since_pulse == 3'd3;

  // Find the lowest enabled regulator of the partition
  always_comb begin
    found = 1'b0;
    found_index = '0;
    for (int r = FormalRegulators - 1; r >= 0; r--) begin
      if (enable[r] && setting[r].partition == tracked_partition) begin
        found = 1'b1;
        found_index = FormalRegulatorW'(r);
      end
    end
  end

  // Keep the regulator found at the lookup and judge the decision by its settings then. A
  // limit only ever changes from its reset value to its setting, so a zero limit at the lookup
  // still holds at the decision.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      verdict <= '0;
    end else begin
      if (lookup_now) begin
        verdict.looked_up <= 1'b1;
        verdict.governed <= found;
        verdict.index <= found_index;
        verdict.refuse <= found && limit_zero[found_index];
      end
      if (decision_now) begin
        verdict.decided <= 1'b1;
        verdict.refuse  <= verdict.governed && limit_zero[verdict.index];
        verdict.accept  <= verdict.governed && limit_open[verdict.index] && deep[verdict.index];
      end
    end
  end

endmodule
