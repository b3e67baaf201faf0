// Violation logger

module arn_viol_logger
  import arn_pkg::*;
#(
    parameter int unsigned NumPorts   = NUM_PORTS,
    parameter int unsigned DropCountW = DROP_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    arn_viol_if.sink viol[NumPorts],
    arn_log_if.logger log
);

  localparam int unsigned Records = 2 * NumPorts;
  localparam int unsigned RecordCountW = $clog2(Records + 1);
  localparam int unsigned BankSelectW = $clog2(LOG_BANKS);
  localparam int unsigned EntryIndexW = $clog2(LOG_DEPTH);
  localparam int unsigned BankDepth = LOG_DEPTH / LOG_BANKS;
  localparam int unsigned BankAddrW = $clog2(BankDepth);
  localparam int unsigned PortW = $clog2(NumPorts);

  typedef logic [RecordCountW-1:0] record_count_t;
  typedef logic [DropCountW-1:0] drop_count_t;

  if (DropCountW < RecordCountW || DropCountW > DROP_COUNT_W) begin : g_drop_width_check
    $error("arn_viol_logger: DropCountW must hold one cycle of drops and fit DROP_COUNT_W");
  end

  // Intake at the port boundary
  logic [Records-1:0] intake_valid;
  viol_t [Records-1:0] intake_record;
  log_entry_t [Records-1:0] intake_entry;
  logic [Records-1:0][BankSelectW-1:0] intake_offset;
  logic [Records-1:0] intake_fit;
  logic [Records-1:0] intake_drop;
  record_count_t intake_total;
  record_count_t fit_count;
  logic [LOG_COUNT_W-1:0] free_count;
  logic [EntryIndexW-1:0] write_ptr;

  // Bank placement
  logic [Records-1:0] place_fit;
  logic [Records-1:0] place_drop;
  logic place_drop_any;
  record_count_t place_count;
  logic [Records-1:0][BankSelectW-1:0] place_offset;
  log_entry_t [Records-1:0] place_entry;
  logic [EntryIndexW-1:0] place_base;
  logic [LOG_BANKS-1:0][Records-1:0] place_select;
  logic [LOG_BANKS-1:0][BankAddrW-1:0] place_addr;
  log_entry_t [LOG_BANKS-1:0] place_data;
  logic [Records-1:0][NUM_VIOL_REASONS-1:0] place_drop_select;
  record_count_t [NUM_VIOL_REASONS-1:0] place_reason_drops;

  // Bank writes
  logic [LOG_BANKS-1:0] write_enable;
  logic [LOG_BANKS-1:0][BankAddrW-1:0] write_addr;
  log_entry_t [LOG_BANKS-1:0] write_data;
  record_count_t write_count;
  logic [BankSelectW-1:0] write_first_bank;
  record_count_t [NUM_VIOL_REASONS-1:0] write_reason_drops;
  logic write_drop_any;

  // Entries added
  record_count_t add_count;
  log_entry_t add_first;
  record_count_t [NUM_VIOL_REASONS-1:0] add_reason_drops;
  logic add_drop_any;

  // Log state
  logic [LOG_COUNT_W-1:0] log_count;
  logic [EntryIndexW-1:0] read_ptr;
  logic pop_taken;
  logic [LOG_BANKS-1:0] bank_read_enable;
  logic [LOG_BANKS-1:0][BankAddrW-1:0] bank_read_addr;
  log_entry_t [LOG_BANKS-1:0] bank_read_data;
  logic first_valid;
  log_entry_t first_entry;
  drop_count_t [NUM_VIOL_REASONS-1:0] drop_count;

  // Interrupt coalescing
  logic [LOG_COUNT_W-1:0] level;
  logic level_reached;
  logic threshold_event;
  logic timer_running;
  logic [COAL_TIMER_W-1:0] timer_remaining;
  logic timer_event;
  logic timer_start;

  // Gather records in log order
  for (genvar port = 0; port < NumPorts; port++) begin : g_intake
    assign intake_valid[2*port+:2]  = viol[port].valid;
    assign intake_record[2*port+:2] = viol[port].record;
  end

  assign pop_taken = log.pop && (log_count != '0);

  // Offset and fit each record
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      logic [Records-1:0] ahead;
      ahead = intake_valid & ~({Records{1'b1}} << index);
      intake_offset[index] = BankSelectW'($countones(ahead));
      intake_fit[index] = intake_valid[index]
          && (LOG_COUNT_W'(intake_offset[index]) < free_count);
    end
    intake_total = record_count_t'($countones(intake_valid));
    intake_drop = intake_valid & ~intake_fit;
    fit_count = (LOG_COUNT_W'(intake_total) <= free_count) ? intake_total
                                                           : record_count_t'(free_count);
  end

  // Reserve the fitted entries
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      free_count <= LOG_COUNT_W'(LOG_DEPTH);
      write_ptr <= '0;
      place_fit <= '0;
      place_count <= '0;
      place_drop <= '0;
      place_drop_any <= 1'b0;
    end else begin
      if (log.clear_log) begin
        free_count <= LOG_COUNT_W'(LOG_DEPTH);
        write_ptr <= '0;
        place_fit <= '0;
        place_count <= '0;
      end else begin
        free_count <= free_count - LOG_COUNT_W'(fit_count) + LOG_COUNT_W'(pop_taken);
        write_ptr <= write_ptr + EntryIndexW'(fit_count);
        place_fit <= intake_fit;
        place_count <= fit_count;
      end
      place_drop <= log.clear_drops ? '0 : intake_drop;

      // Keep the drop event through both clears, because the records still did not fit.
      place_drop_any <= |intake_drop;
    end
  end

  // Form the log entries
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      intake_entry[index] = log_entry(PortW'(index / 2), intake_record[index]);

      // Clear indexes of misses
      if (!intake_record[index].region_hit) begin
        intake_entry[index].region = '0;
      end
      if (!intake_record[index].window_hit) begin
        intake_entry[index].window = '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    place_base <= write_ptr;
    for (int index = 0; index < Records; index++) begin
      if (intake_valid[index]) begin
        place_offset[index] <= intake_offset[index];
        place_entry[index]  <= intake_entry[index];
      end
    end
  end

  // Rotate entries onto the banks
  always_comb begin
    for (int bank = 0; bank < LOG_BANKS; bank++) begin
      place_data[bank] = '0;
      for (int index = 0; index < Records; index++) begin
        place_select[bank][index] = place_fit[index]
            && (place_base[BankSelectW-1:0] + place_offset[index] == BankSelectW'(bank));
        if (place_select[bank][index]) begin
          place_data[bank] = place_data[bank] | place_entry[index];
        end
      end
      place_addr[bank] = place_base[EntryIndexW-1:BankSelectW]
          + BankAddrW'(BankSelectW'(bank) < place_base[BankSelectW-1:0]);
    end
  end

  // Select the drop counters
  always_comb begin
    for (int index = 0; index < Records; index++) begin
      place_drop_select[index] = place_drop[index] ? drop_select(place_entry[index].reason) : '0;
    end
  end

  // Count drops per reason
  always_comb begin
    place_reason_drops = '0;
    for (int counter = 0; counter < NUM_VIOL_REASONS; counter++) begin
      for (int index = 0; index < Records; index++) begin
        place_reason_drops[counter] = place_reason_drops[counter]
            + record_count_t'(place_drop_select[index][counter]);
      end
    end
  end

  // Register the bank writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_enable <= '0;
      write_count <= '0;
      write_reason_drops <= '0;
      write_drop_any <= 1'b0;
    end else begin
      for (int bank = 0; bank < LOG_BANKS; bank++) begin
        write_enable[bank] <= !log.clear_log && (place_select[bank] != '0);
      end
      write_count <= log.clear_log ? '0 : place_count;
      write_reason_drops <= log.clear_drops ? '0 : place_reason_drops;
      write_drop_any <= place_drop_any;
    end
  end

  always_ff @(posedge clk) begin
    write_addr <= place_addr;
    write_data <= place_data;
    write_first_bank <= place_base[BankSelectW-1:0];
  end

  // Read the banks of the oldest entry and the next one. The entry after a pop is then ready
  // a cycle later without the pop strobe reaching the read address.
  always_comb begin
    for (int bank = 0; bank < LOG_BANKS; bank++) begin
      bank_read_enable[bank] = (BankSelectW'(bank) == read_ptr[BankSelectW-1:0])
          || (BankSelectW'(bank) == read_ptr[BankSelectW-1:0] + 1'b1);
      bank_read_addr[bank] = read_ptr[EntryIndexW-1:BankSelectW]
          + BankAddrW'(BankSelectW'(bank) < read_ptr[BankSelectW-1:0]);
    end
  end

  // Let registered bank writes complete on a clear. They land in entries that the emptied log
  // no longer counts and that are written again before any read.
  for (genvar bank = 0; bank < LOG_BANKS; bank++) begin : g_bank
    arn_ram_1r1w #(
        .Width(LOG_ENTRY_W),
        .Depth(BankDepth)
    ) log_ram (
        .clk(clk),
        .write_enable(write_enable[bank]),
        .write_addr(write_addr[bank]),
        .write_data(write_data[bank]),
        .read_enable(bank_read_enable[bank]),
        .read_addr(bank_read_addr[bank]),
        .read_data(bank_read_data[bank])
    );
  end

  // Register the added batch
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      add_count <= '0;
      add_reason_drops <= '0;
      add_drop_any <= 1'b0;
    end else begin
      add_count <= log.clear_log ? '0 : write_count;
      add_reason_drops <= log.clear_drops ? '0 : write_reason_drops;
      add_drop_any <= write_drop_any;
    end
  end

  // Hold the first batch entry
  always_ff @(posedge clk) begin
    add_first <= write_data[write_first_bank];
  end

  // Add entries and apply pops
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_count <= '0;
      read_ptr <= '0;
    end else if (log.clear_log) begin
      log_count <= '0;
      read_ptr <= '0;
    end else begin
      log_count <= log_count + LOG_COUNT_W'(add_count) - LOG_COUNT_W'(pop_taken);
      read_ptr <= read_ptr + EntryIndexW'(pop_taken);
    end
  end

  // Capture the first error
  always_ff @(posedge clk) begin
    if (!rst_n || log.clear_log) begin
      first_valid <= 1'b0;
      first_entry <= '0;
    end else if (!first_valid && (add_count != '0)) begin
      first_valid <= 1'b1;
      first_entry <= add_first;
    end
  end

  // Count drops, saturating
  always_ff @(posedge clk) begin
    if (!rst_n || log.clear_drops) begin
      drop_count <= '0;
    end else begin
      for (int reason = 0; reason < NUM_VIOL_REASONS; reason++) begin
        logic [DropCountW:0] sum;
        sum = {1'b0, drop_count[reason]} + (DropCountW + 1)'(add_reason_drops[reason]);
        drop_count[reason] <= sum[DropCountW] ? '1 : sum[DropCountW-1:0];
      end
    end
  end

  // Compare the count after this cycle with the threshold. A pop is taken off late, in the
  // comparison, to keep it out of the sum.
  assign level = log_count + LOG_COUNT_W'(add_count);
  assign level_reached = pop_taken ? (level > log.threshold) : (level >= log.threshold);
  assign threshold_event = (add_count != '0) && !log.clear_log && (log.threshold != '0)
      && level_reached;

  // Run the coalescing timer
  assign timer_event = timer_running && (timer_remaining == COAL_TIMER_W'(1));
  assign timer_start = (add_count != '0) && !timer_running && !threshold_event
      && !log.clear_log && (log.timer != '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      timer_running <= 1'b0;
      timer_remaining <= '0;
    end else if (log.clear_log || timer_event || threshold_event) begin
      timer_running <= 1'b0;
    end else if (timer_start) begin
      timer_running <= 1'b1;
      timer_remaining <= log.timer;
    end else if (timer_running) begin
      timer_remaining <= timer_remaining - 1'b1;
    end
  end

  // Drive the register view
  assign log.count = log_count;
  assign log.oldest = (log_count != '0) ? bank_read_data[read_ptr[BankSelectW-1:0]] : '0;
  assign log.first_valid = first_valid;
  assign log.first = first_entry;
  always_comb begin
    for (int reason = 0; reason < NUM_VIOL_REASONS; reason++) begin
      log.drop_count[reason] = DROP_COUNT_W'(drop_count[reason]);
    end
  end

  assign log.threshold_event = threshold_event;
  assign log.timer_event = timer_event;
  assign log.drop_event = add_drop_any;

endmodule
