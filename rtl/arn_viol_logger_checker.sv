// Violation logger checker

module arn_viol_logger_checker
  import arn_pkg::*;
#(
    parameter int unsigned Records = 2 * NUM_PORTS,
    parameter int unsigned DropCountW = DROP_COUNT_W,
    localparam int unsigned RecordCountW = $clog2(Records + 1),
    localparam int unsigned BankSelectW = $clog2(LOG_BANKS),
    localparam int unsigned EntryIndexW = $clog2(LOG_DEPTH),
    localparam int unsigned BankAddrW = $clog2(LOG_DEPTH / LOG_BANKS)
) (
    input logic clk,
    input logic rst_n,

    input logic clear_log,
    input logic clear_drops,

    input logic [Records-1:0] intake_valid,
    input viol_t [Records-1:0] intake_record,
    input logic [Records-1:0] intake_fit,
    input logic [LOG_COUNT_W-1:0] free_count,

    input logic [Records-1:0] place_fit,
    input logic [RecordCountW-1:0] place_count,
    input logic [LOG_BANKS-1:0][Records-1:0] place_select,

    input logic [LOG_BANKS-1:0] write_enable,
    input logic [LOG_BANKS-1:0][BankAddrW-1:0] write_addr,
    input log_entry_t [LOG_BANKS-1:0] write_data,
    input logic [RecordCountW-1:0] write_count,

    input logic [RecordCountW-1:0] add_count,
    input logic [LOG_COUNT_W-1:0] log_count,
    input log_entry_t oldest,
    input logic first_valid,
    input log_entry_t first,
    input logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_count,
    input logic drop_event
);

  typedef logic [RecordCountW-1:0] record_count_t;

  localparam logic [DROP_COUNT_W-1:0] DropMax = DROP_COUNT_W'((64'd1 << DropCountW) - 1);

  logic settled;
  logic [Records-1:0] expected_fit;
  record_count_t expected_fitted;
  log_entry_t [Records-1:0] expected_entry;
  logic expected_drop;

  // Expected writes, two cycles later
  record_count_t fitted_delay1;
  record_count_t fitted_delay2;
  log_entry_t [Records-1:0] entry_delay1;
  log_entry_t [Records-1:0] entry_delay2;
  record_count_t written;
  record_count_t written_delay1;
  logic [EntryIndexW-1:0] next_entry;
  logic [2:0] drop_delay;
  logic write_mismatch;
  logic [Records-1:0] select_count_bad;
  logic [Records-1:0] reason_bad;

  // Expected drops, three cycles later
  record_count_t [NUM_VIOL_REASONS-1:0] expected_drops;
  record_count_t [NUM_VIOL_REASONS-1:0] drops_delay1;
  record_count_t [NUM_VIOL_REASONS-1:0] drops_delay2;
  record_count_t [NUM_VIOL_REASONS-1:0] drops_delay3;
  logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W:0] drop_sum;
  logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_next;

  // Fit and compact independently
  always_comb begin
    record_count_t ahead;
    ahead = '0;
    expected_fit = '0;
    expected_fitted = '0;
    expected_entry = '0;
    expected_drop = 1'b0;
    expected_drops = '0;
    for (int index = 0; index < Records; index++) begin
      if (intake_valid[index]) begin
        if (LOG_COUNT_W'(ahead) < free_count) begin
          expected_fit[index] = 1'b1;
          expected_entry[expected_fitted] = log_entry(2'(index / 2), intake_record[index]);
          if (!intake_record[index].region_hit) begin
            expected_entry[expected_fitted].region = '0;
          end
          if (!intake_record[index].window_hit) begin
            expected_entry[expected_fitted].window = '0;
          end
          expected_fitted = expected_fitted + 1'b1;
        end else begin
          expected_drop = 1'b1;
          if (intake_record[index].reason == RSN_TRANSLATE) begin
            expected_drops[NUM_VIOL_REASONS-1] = expected_drops[NUM_VIOL_REASONS-1] + 1'b1;
          end else begin
            for (int counter = 0; counter < NUM_VIOL_REASONS - 1; counter++) begin
              if (int'(intake_record[index].reason) == counter + 1) begin
                expected_drops[counter] = expected_drops[counter] + 1'b1;
              end
            end
          end
        end
        ahead = ahead + 1'b1;
      end
    end
  end

  // Follow records through clears
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      settled <= 1'b0;
      fitted_delay1 <= '0;
      fitted_delay2 <= '0;
      written_delay1 <= '0;
      next_entry <= '0;
      drop_delay <= '0;
      drops_delay1 <= '0;
      drops_delay2 <= '0;
      drops_delay3 <= '0;
    end else begin
      settled <= 1'b1;
      fitted_delay1 <= clear_log ? '0 : expected_fitted;
      fitted_delay2 <= clear_log ? '0 : fitted_delay1;
      written_delay1 <= clear_log ? '0 : written;
      next_entry <= clear_log ? '0 : next_entry + EntryIndexW'(written);
      drop_delay <= {drop_delay[1:0], expected_drop};
      drops_delay1 <= clear_drops ? '0 : expected_drops;
      drops_delay2 <= clear_drops ? '0 : drops_delay1;
      drops_delay3 <= clear_drops ? '0 : drops_delay2;
    end
  end

  always_ff @(posedge clk) begin
    entry_delay1 <= expected_entry;
    entry_delay2 <= entry_delay1;
  end

  // Check bank write order
  always_comb begin
    written = '0;
    for (int bank = 0; bank < LOG_BANKS; bank++) begin
      written = written + record_count_t'(write_enable[bank]);
    end
    write_mismatch = 1'b0;
    for (int bank = 0; bank < LOG_BANKS; bank++) begin
      logic [BankSelectW-1:0] position;
      logic [EntryIndexW-1:0] entry;
      position = BankSelectW'(bank) - next_entry[BankSelectW-1:0];
      entry = next_entry + EntryIndexW'(position);
      if (write_enable[bank] != (record_count_t'(position) < written)) begin
        write_mismatch = 1'b1;
      end else if (write_enable[bank]) begin
        if (write_addr[bank] != BankAddrW'(entry >> BankSelectW)
            || write_data[bank] != entry_delay2[position]) begin
          write_mismatch = 1'b1;
        end
      end
    end
  end

  // Count banks per record
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      record_count_t takers;
      takers = '0;
      for (int bank = 0; bank < LOG_BANKS; bank++) begin
        takers = takers + record_count_t'(place_select[bank][index]);
      end
      select_count_bad[index] = (takers != record_count_t'(place_fit[index]));
    end
  end

  // Flag non-violation records
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      reason_bad[index] = intake_valid[index] && !(intake_record[index].reason
          inside {[RSN_OPCODE : RSN_PERMISSION], RSN_TRANSLATE});
    end
  end

  // Predict saturating drop counts
  always_comb begin
    for (int counter = 0; counter < NUM_VIOL_REASONS; counter++) begin
      drop_sum[counter] = {1'b0, drop_count[counter]} + (DROP_COUNT_W + 1)'(drops_delay3[counter]);
      drop_next[counter] = (drop_sum[counter] > {1'b0, DropMax}) ? DropMax
                                                                 : DROP_COUNT_W'(drop_sum[counter]);
    end
  end

  // Record reasons
  assert property (@(posedge clk) disable iff (!rst_n) reason_bad == '0)
  else $error("arn_viol_logger: record with reason code outside 1 to 9 and 12");

  // Fit decision
  assert property (@(posedge clk) disable iff (!rst_n) intake_fit == expected_fit)
  else $error("arn_viol_logger: fit decision wrong");

  // Log occupancy
  assert property (@(posedge clk) disable iff (!rst_n) log_count <= LOG_COUNT_W'(LOG_DEPTH))
  else $error("arn_viol_logger: count %0d past the log depth", log_count);

  assert property (@(posedge clk) disable iff (!rst_n)
      int'(free_count) + int'(log_count) + int'(place_count) + int'(write_count)
      + int'(add_count) == LOG_DEPTH)
  else $error("arn_viol_logger: free %0d, held %0d and in flight %0d do not add up", free_count,
              log_count, int'(place_count) + int'(write_count) + int'(add_count));

  assert property (@(posedge clk) disable iff (!rst_n) place_count == $countones(place_fit))
  else $error("arn_viol_logger: placement count disagrees with its fit flags");

  // One record per bank
  for (genvar bank = 0; bank < LOG_BANKS; bank++) begin : g_bank
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(place_select[bank]))
    else $error("arn_viol_logger: two records placed on bank %0d", bank);
  end

  assert property (@(posedge clk) disable iff (!rst_n) select_count_bad == '0)
  else $error("arn_viol_logger: fitted record placed on no bank or on several");

  // No record lost or duplicated
  assert property (@(posedge clk) disable iff (!rst_n) written == fitted_delay2)
  else $error("arn_viol_logger: %0d bank writes for %0d fitted records", written, fitted_delay2);

  assert property (@(posedge clk) disable iff (!rst_n) !write_mismatch)
  else $error("arn_viol_logger: bank write out of entry order or with the wrong data");

  assert property (@(posedge clk) disable iff (!rst_n) write_count == written)
  else $error("arn_viol_logger: write count disagrees with the bank enables");

  assert property (@(posedge clk) disable iff (!rst_n) add_count == written_delay1)
  else $error("arn_viol_logger: added count disagrees with the bank writes");

  // Drop counters and event
  for (genvar reason = 0; reason < NUM_VIOL_REASONS; reason++) begin : g_reason
    assert property (@(posedge clk) disable iff (!rst_n)
        settled && !$past(clear_drops) |-> drop_count[reason] >= $past(drop_count[reason]))
    else $error("arn_viol_logger: drop counter %0d decreased", reason);

    assert property (@(posedge clk) disable iff (!rst_n)
        settled && $past(clear_drops) |-> drop_count[reason] == '0)
    else $error("arn_viol_logger: drop counter %0d not cleared", reason);

    assert property (@(posedge clk) disable iff (!rst_n)
        settled && !$past(clear_drops) |-> drop_count[reason] == $past(drop_next[reason]))
    else $error("arn_viol_logger: drop counter %0d is %0d, expected %0d", reason,
                drop_count[reason], $past(drop_next[reason]));
  end

  assert property (@(posedge clk) disable iff (!rst_n) settled |-> drop_event == drop_delay[2])
  else $error("arn_viol_logger: drop event out of step with the dropped records");

  // Empty log reads zero
  assert property (@(posedge clk) disable iff (!rst_n) log_count == '0 |-> oldest == '0)
  else $error("arn_viol_logger: oldest entry not zero with the log empty");

  assert property (@(posedge clk) disable iff (!rst_n) !first_valid |-> first == '0)
  else $error("arn_viol_logger: first entry not zero without a first error");

endmodule

bind arn_viol_logger arn_viol_logger_checker #(
    .Records(Records),
    .DropCountW(DropCountW)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .clear_log(log.clear_log),
    .clear_drops(log.clear_drops),
    .intake_valid(intake_valid),
    .intake_record(intake_record),
    .intake_fit(intake_fit),
    .free_count(free_count),
    .place_fit(place_fit),
    .place_count(place_count),
    .place_select(place_select),
    .write_enable(write_enable),
    .write_addr(write_addr),
    .write_data(write_data),
    .write_count(write_count),
    .add_count(add_count),
    .log_count(log_count),
    .oldest(log.oldest),
    .first_valid(log.first_valid),
    .first(log.first),
    .drop_count(log.drop_count),
    .drop_event(log.drop_event)
);
