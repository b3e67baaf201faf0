// Register and commit test environment

module arn_region_table_env
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned Seed = 1,
    parameter int unsigned RandomAccesses = 600
) (
    input logic clk,
    output logic done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam logic [15:0] IdAddr = 16'h0000;
  localparam logic [15:0] ParamsAddr = 16'h0004;
  localparam logic [15:0] IrqStatusAddr = 16'h0010;
  localparam logic [15:0] IrqEnableAddr = 16'h0014;
  localparam logic [15:0] CommitAddr = 16'h0100;
  localparam logic [15:0] TableStatusAddr = 16'h0104;
  localparam logic [31:0] CommitDone = 32'h8;
  localparam int unsigned DrainBound = 6;

  logic rst_n;
  logic irq;
  logic [NUM_PORTS-1:0][NUM_EPOCHS-1:0] epoch_busy;
  logic commit_accepted;
  logic commit_drained;

  arn_apb_if apb ();
  arn_cfg_if table_cfg ();
  arn_log_if log ();
  arn_stats_if stats ();
  arn_table_if #(.NumRegions(NumRegions)) table_bus ();

  arn_regs #(
      .NumRegions(NumRegions),
      .NumPorts  (NUM_PORTS)
  ) regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .table_cfg(table_cfg),
      .log(log),
      .stats(stats),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained),
      .irq(irq)
  );

  // Hold the logger and statistics idle
  assign log.count = '0;
  assign log.oldest = '0;
  assign log.first_valid = 1'b0;
  assign log.first = '0;
  assign log.drop_count = '0;
  assign log.threshold_event = 1'b0;
  assign log.timer_event = 1'b0;
  assign log.drop_event = 1'b0;
  assign stats.count = '0;

  arn_region_table #(
      .NumRegions(NumRegions),
      .NumPorts  (NUM_PORTS)
  ) region_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(table_cfg),
      .table_out(table_bus),
      .epoch_busy(epoch_busy),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained)
  );

  // Register model: the value software last wrote into each shadow word
  logic [31:0] shadow_words[int unsigned];
  logic [31:0] active_words[int unsigned];
  logic [EPOCH_W-1:0] epoch_model;
  int unsigned cycle_count;
  int unsigned accepted_pulses;
  int unsigned drained_pulses;
  int unsigned drained_with_commit;
  logic [NumRegions-1:0][PRIORITY_W-1:0] last_priority;
  logic last_rst_n;

  function automatic string name();
    return $sformatf("[%0d regions]", NumRegions);
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%s FAIL cycle %0d: %s", name(), cycle_count, what);
    end
  endfunction

  // Writable bits of every shadow word, zero where nothing is mapped
  function automatic logic [31:0] writable(logic [15:0] addr);
    /* verilator no_inline_task */
    int unsigned offset;
    if (addr >= 16'h1000 && addr < 16'h1000 + NumRegions * 32) begin
      offset = addr[4:0] & 5'h1C;
      case (offset)
        'h00, 'h08: return 32'hFFFF_FFFF;
        'h04, 'h0C: return 32'h0000_00FF;
        'h10: return 32'h0FFF_0FFF;
        'h14: return 32'h00FF_FF0F;
        default: return 0;
      endcase
    end
    if (addr >= 16'h0400 && addr < 16'h0400 + NUM_PORTS * 64) begin
      offset = addr[5:0] & 6'h3C;
      if (offset == 0) return 32'h0FFF_0FFF;
      if (offset >= 'h20) return 32'hFFFF_FFFF;
    end
    return 0;
  endfunction

  function automatic logic [31:0] reset_word(logic [15:0] addr);
    /* verilator no_inline_task */
    if (addr >= 16'h0400 && addr < 16'h0400 + NUM_PORTS * 64) begin
      return 32'hFFFF_FFFF & writable(addr) & ((addr[5:0] == 0) ? 32'h0FFF_0000 : 32'hFFFF_FFFF);
    end
    return 0;
  endfunction

  function automatic logic [15:0] word_key(logic [15:0] addr);
    return addr & 16'hFFFC;
  endfunction

  function automatic logic [31:0] shadow_value(logic [15:0] addr);
    logic [15:0] key = word_key(addr);
    return shadow_words.exists(key) ? shadow_words[key] : reset_word(key);
  endfunction

  function automatic logic [31:0] active_value(logic [15:0] addr);
    logic [15:0] key = word_key(addr);
    return active_words.exists(key) ? active_words[key] : reset_word(key);
  endfunction

  // Decode the active bank that the model expects after the last commit
  function automatic region_t expected_region(int unsigned r);
    logic [15:0] base = 16'(16'h1000 + r * 32);
    logic [31:0] source = active_value(base + 16);
    logic [31:0] attr = active_value(base + 20);
    region_t region;
    region.base_page = {active_value(base + 4) [7:0], active_value(base)};
    region.limit_page = {active_value(base + 12) [7:0], active_value(base + 8)};
    region.source_low = source[11:0];
    region.source_high = source[27:16];
    region.enable = attr[0];
    region.perm_read = attr[1];
    region.perm_write = attr[2];
    region.perm_atomic = attr[3];
    region.priority_level = attr[15:8];
    region.partition = attr[23:16];
    return region;
  endfunction

  function automatic ident_t expected_ident(int unsigned p);
    logic [15:0] base = 16'(16'h0400 + p * 64);
    logic [31:0] source = active_value(base);
    ident_t ident;
    ident.source_low  = source[11:0];
    ident.source_high = source[27:16];
    for (int k = 0; k < 8; k++)
    ident.partition_mask[32*k+:32] = active_value(base + 16'(32 + 4 * k));
    return ident;
  endfunction

  function automatic logic [31:0] expected_read(logic [15:0] addr, logic [31:0] status_word,
                                                logic [31:0] enable_word);
    case (word_key(
        addr
    ))
      IdAddr: return 32'h4152_4E01;
      ParamsAddr: return {12'b0, 4'(NUM_PORTS), 16'(NumRegions)};
      IrqStatusAddr: return status_word;
      IrqEnableAddr: return enable_word;
      default: return shadow_value(addr) & writable(addr);
    endcase
  endfunction

  task automatic check_active_bank(string when);
    int unsigned bad = 0;
    for (int r = 0; r < NumRegions; r++) begin
      if (table_bus.region[r] != expected_region(r)) begin
        if (bad == 0)
          $display(
              "%s region %0d differs: %h vs %h", name(), r, table_bus.region[r], expected_region(r)
          );
        bad++;
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (table_bus.ident[p] != expected_ident(p)) bad++;
    end
    check(bad == 0, $sformatf("active bank %s: %0d entries differ", when, bad));
    check(table_bus.epoch == epoch_model, $sformatf(
          "epoch %s: %0d, want %0d", when, table_bus.epoch, epoch_model));
  endtask

  // Count the order bits that disagree with the priorities, each group's pairs taken in
  // ascending order of the first region, then of the second
  function automatic int unsigned order_errors(
      logic [NumRegions-1:0][PRIORITY_W-1:0] levels,
      logic [resolve_groups(NumRegions)-1:0][resolve_group_pairs(NumRegions)-1:0] order);
    int unsigned size = resolve_group_size(NumRegions);
    int unsigned errors = 0;
    for (int g = 0; g < resolve_groups(NumRegions); g++) begin
      int unsigned bit_index = 0;
      for (int i = 0; i < size; i++) begin
        for (int j = i + 1; j < size; j++) begin
          logic [PRIORITY_W:0] first_key = {levels[g*size+i], 1'b1};
          logic [PRIORITY_W:0] second_key = {levels[g*size+j], 1'b0};
          if (order[g][bit_index] != (first_key > second_key)) errors++;
          bit_index++;
        end
      end
    end
    return errors;
  endfunction

  // Cycle monitor: pulses, the priority copy and the group order

  // Sample late in the cycle, after every driver has settled. Registered outputs are
  // checked from the second cycle of a reset on, because the reset is synchronous.
  always @(negedge clk) begin
    #3;
    cycle_count++;
    if (rst_n) begin
      if (commit_accepted) accepted_pulses++;
      if (commit_drained) drained_pulses++;
      if (commit_drained && commit_accepted) drained_with_commit++;
      if (last_rst_n) begin
        check(table_bus.priority_stage1 == last_priority, "priority copy is not one cycle late");
        check(order_errors(last_priority, table_bus.order_stage1) == 0, $sformatf(
              "group order is not that of the priorities one cycle earlier (%0d bits)",
              order_errors(
                  last_priority, table_bus.order_stage1
              )
              ));
      end
    end else begin
      check(!apb.pready, "PREADY high during reset");
      if (!last_rst_n) check(!irq, "irq high during reset");
    end
    last_rst_n = rst_n;
    for (int r = 0; r < NumRegions; r++) last_priority[r] = table_bus.region[r].priority_level;
  end

  // APB requester
  task automatic apb_idle();
    @(negedge clk);
    apb.psel = 0;
    apb.penable = 0;
  endtask

  task automatic apb_transfer(bit write, logic [15:0] addr, logic [31:0] data, logic [3:0] strobe,
                              output logic [31:0] rdata, output bit slverr, output bit accepted);
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = write ? strobe : 4'b0;
    apb.pprot = 3'b000;
    @(negedge clk);
    apb.penable = 1;
    #1;
    while (!apb.pready) begin
      @(negedge clk);
      #1;
    end
    rdata = apb.prdata;
    slverr = apb.pslverr;
    accepted = commit_accepted;
  endtask

  task automatic apb_write(logic [15:0] addr, logic [31:0] data, logic [3:0] strobe = 4'hF);
    logic [31:0] rdata;
    bit slverr;
    bit accepted;
    logic [31:0] merged;
    apb_transfer(1, addr, data, strobe, rdata, slverr, accepted);
    check(!slverr, $sformatf("PSLVERR on a write to %h", addr));
    check(!accepted, $sformatf("commit_accepted on a write to %h", addr));
    merged = shadow_value(addr);
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    if (writable(addr) != 0) shadow_words[word_key(addr)] = merged & writable(addr);
  endtask

  task automatic apb_read_check(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    bit slverr;
    bit accepted;
    apb_transfer(0, addr, 0, 0, rdata, slverr, accepted);
    check(rdata == expected && !slverr, $sformatf(
          "read %h: %h, want %h (slverr %0d)", addr, rdata, expected, slverr));
  endtask

  task automatic apb_read(logic [15:0] addr, output logic [31:0] rdata);
    bit slverr;
    bit accepted;
    apb_transfer(0, addr, 0, 0, rdata, slverr, accepted);
  endtask

  // COMMIT, checked for acceptance against the busy flags of the next epoch
  task automatic apb_commit(bit expect_refused = 0, string what = "");
    logic [31:0] rdata;
    bit slverr;
    bit accepted;
    apb_transfer(1, CommitAddr, 32'h1, 4'hF, rdata, slverr, accepted);
    check(slverr == expect_refused && accepted == !expect_refused, $sformatf(
          "commit %s: slverr %0d accepted %0d, want refused %0d",
          what,
          slverr,
          accepted,
          expect_refused
          ));
    if (!expect_refused) begin
      active_words = shadow_words;
      epoch_model++;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) apb_idle();
  endtask

  task automatic reset_block(int unsigned cycles);
    @(negedge clk);
    rst_n = 0;
    apb.psel = 0;
    apb.penable = 0;
    repeat (cycles) @(negedge clk);
    rst_n = 1;
    shadow_words.delete();
    active_words.delete();
    epoch_model = 0;
  endtask

  // Release reset and present a setup phase in the same cycle
  task automatic first_access_after_reset(bit write, logic [15:0] addr, logic [31:0] data);
    @(negedge clk);
    rst_n = 0;
    apb.psel = 0;
    apb.penable = 0;
    repeat (2) @(negedge clk);
    rst_n = 1;
    shadow_words.delete();
    active_words.delete();
    epoch_model = 0;
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = write;
    apb.paddr = addr;
    apb.pwdata = data;
    apb.pstrb = write ? 4'hF : 4'h0;
    @(negedge clk);
    apb.penable = 1;
    #1;
    check(apb.pready && !apb.pslverr, "access in the first cycle after reset not completed");
    if (write) begin
      shadow_words[word_key(addr)] = data & writable(addr);
    end else begin
      check(apb.prdata == expected_read(addr, 0, 0), $sformatf(
            "read %h in the first cycle after reset: %h", addr, apb.prdata));
    end
    apb_idle();
  endtask

  function automatic logic [15:0] random_addr();
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4:
      return 16'(16'h1000 + $urandom_range(0, NumRegions - 1) * 32 + $urandom_range(0, 7) * 4);
      5, 6, 7:
      return 16'(16'h0400 + $urandom_range(0, NUM_PORTS - 1) * 64 + $urandom_range(0, 15) * 4);
      8: return 16'($urandom_range(0, 16'hFFFF) & 16'hFFFC);
      default: return 16'(16'h1000 + $urandom_range(0, 127) * 32 + $urandom_range(0, 7) * 4);
    endcase
  endfunction

  // Addresses that no register answers
  logic [15:0] unmapped[] = '{
      16'h0008,
      16'h0018,
      16'h0108,
      16'h01FC,
      16'h0200,
      16'h0204,
      16'h0210,
      16'h0220,
      16'h0240,
      16'h0260,
      16'h0300,
      16'h0314,
      16'h0380,
      16'h0500,
      16'h0FFC,
      16'h2000,
      16'hFFFC
  };

  // Every register at its reset value
  task automatic check_reset_values();
    apb_read_check(IdAddr, 32'h4152_4E01);
    apb_read_check(ParamsAddr, {12'b0, 4'(NUM_PORTS), 16'(NumRegions)});
    apb_read_check(IrqStatusAddr, 0);
    apb_read_check(IrqEnableAddr, 0);
    apb_read_check(CommitAddr, 0);
    apb_read_check(TableStatusAddr, 0);
    for (int r = 0; r < NumRegions; r++) begin
      for (int word = 0; word < 8; word++) apb_read_check(16'(16'h1000 + r * 32 + word * 4), 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int word = 0; word < 16; word++) begin
        apb_read_check(16'(16'h0400 + p * 64 + word * 4), reset_word(
                       16'(16'h0400 + p * 64 + word * 4)));
      end
    end
    foreach (unmapped[k]) apb_read_check(unmapped[k], 0);
    check_active_bank("after reset");
  endtask


  initial begin
    logic [31:0] rdata;
    logic [31:0] status_word;
    logic [31:0] enable_word;
    int unsigned waited;
    int unsigned pulses_before;

    done = 0;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    accepted_pulses = 0;
    drained_pulses = 0;
    drained_with_commit = 0;
    void'($urandom(Seed));
    epoch_busy = '0;
    apb.psel = 0;
    apb.penable = 0;
    apb.pwrite = 0;
    apb.paddr = 0;
    apb.pwdata = 0;
    apb.pstrb = 0;
    apb.pprot = 0;
    rst_n = 0;
    last_rst_n = 0;

    // Reset values, with a read in the first cycle after reset
    $display("%s reset values", name());
    reset_block(3);
    check_reset_values();

    // Access phase held through reset, completed in the first cycle after it
    $display("%s accesses across the end of reset", name());
    @(negedge clk);
    rst_n = 0;
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 0;
    apb.paddr = IdAddr;
    @(negedge clk);
    apb.penable = 1;
    @(negedge clk);
    rst_n = 1;
    #1;
    check(
        apb.pready && apb.prdata == 32'h4152_4E01, $sformatf(
        "read completed in the first cycle after reset: pready %0d data %h", apb.pready, apb.prdata
        ));
    apb_idle();

    // Setup phases in the first cycle after reset, a write and then a read
    first_access_after_reset(1, 16'h1014, 32'h0003_0701);
    apb_read_check(16'h1014, 32'h0003_0701);
    first_access_after_reset(0, ParamsAddr, 0);

    // Random writes and reads with byte strobes
    $display("%s random accesses with strobes", name());
    reset_block(2);
    for (int k = 0; k < RandomAccesses; k++) begin
      automatic logic [15:0] addr = random_addr();
      if ($urandom_range(0, 2) != 0) begin
        apb_write(addr, $urandom, 4'($urandom));
      end else begin
        apb_read_check(addr, expected_read(addr, 0, 0));
      end
      if ($urandom_range(0, 15) == 0) idle($urandom_range(1, 3));
    end
    foreach (shadow_words[key]) apb_read_check(16'(key), expected_read(16'(key), 0, 0));
    check_active_bank("before any commit");

    // Accepted commit loads the active bank and advances the epoch
    $display("%s commit accepted and refused", name());
    apb_commit(0, "after random writes");
    apb_idle();
    check_active_bank("after a commit");
    idle(DrainBound);
    apb_read_check(TableStatusAddr, {27'b0, 1'b0, 2'b0, 2'(epoch_model)});

    // Refused commit while the next epoch is busy on each port in turn
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(16'h1000 + 16'((p % NumRegions) * 32 + 20), $urandom);
      apb_write(16'(16'h0400 + p * 64 + 32), $urandom);
      epoch_busy[p][2'(epoch_model+1)] = 1;
      pulses_before = accepted_pulses;
      apb_commit(1, $sformatf("with port %0d busy in the next epoch", p));
      apb_idle();
      check(accepted_pulses == pulses_before, "commit_accepted pulsed for a refused commit");
      check_active_bank("after a refused commit");
      apb_read_check(IrqStatusAddr, CommitDone);
      epoch_busy = '0;
    end
    apb_commit(0, "after the refusals");
    apb_idle();
    check_active_bank("after the commit that follows refusals");

    // Back-to-back commits through every epoch, then one into the busy epoch
    $display("%s back-to-back commits", name());
    epoch_busy[1][2'(epoch_model)] = 1;
    pulses_before = accepted_pulses;
    for (int k = 0; k < NUM_EPOCHS - 1; k++) begin
      apb_write(16'h1000 + 16'((k % NumRegions) * 32), $urandom);
      apb_commit(0, $sformatf("back-to-back %0d", k));
    end
    apb_commit(1, "back-to-back into the busy epoch");
    apb_idle();
    check(accepted_pulses == pulses_before + NUM_EPOCHS - 1, "back-to-back pulse count");
    check_active_bank("after back-to-back commits");
    epoch_busy = '0;
    pulses_before = accepted_pulses;
    for (int k = 0; k < NUM_EPOCHS; k++) apb_commit(0, $sformatf("free back-to-back %0d", k));
    apb_idle();
    check(accepted_pulses == pulses_before + NUM_EPOCHS, "free back-to-back pulse count");
    check_active_bank("after free back-to-back commits");
    idle(DrainBound);
    apb_write(IrqStatusAddr, CommitDone);

    // Commit-done waits for the older epoch and raises irq
    $display("%s commit-done and irq", name());
    apb_write(IrqEnableAddr, 32'hF);
    idle(DrainBound);
    apb_write(IrqStatusAddr, CommitDone);
    idle(2);
    epoch_busy[2][2'(epoch_model)] = 1;
    pulses_before = drained_pulses;
    apb_commit(0, "with the old epoch busy");
    for (int k = 0; k < 20; k++) begin
      apb_idle();
      check(!irq, "irq while the old epoch is busy");
    end
    check(drained_pulses == pulses_before, "commit_drained while the old epoch is busy");
    apb_read_check(IrqStatusAddr, 0);
    apb_read_check(TableStatusAddr, {27'b0, 1'b1, 2'b0, 2'(epoch_model)});
    epoch_busy = '0;
    waited = 0;
    while (!irq && waited < DrainBound) begin
      apb_idle();
      waited++;
    end
    check(irq, $sformatf("irq not raised %0d cycles after the drain", waited));
    check(drained_pulses == pulses_before + 1, "one commit_drained pulse per commit");
    apb_read_check(IrqStatusAddr, CommitDone);
    apb_read_check(TableStatusAddr, {27'b0, 1'b0, 2'b0, 2'(epoch_model)});
    apb_write(IrqStatusAddr, 32'h7);
    apb_read_check(IrqStatusAddr, CommitDone);
    apb_write(IrqEnableAddr, 32'h0);
    idle(2);
    check(!irq, "irq with commit-done disabled");
    apb_write(IrqEnableAddr, 32'h0000_FF00, 4'b0010);
    idle(2);
    check(!irq, "irq enable written through a disabled byte lane");
    apb_write(IrqEnableAddr, 32'h8, 4'b0001);
    idle(2);
    check(irq, "irq after commit-done enabled again");
    apb_write(IrqStatusAddr, CommitDone);
    idle(2);
    check(!irq, "irq after commit-done cleared");
    apb_read_check(IrqStatusAddr, 0);
    idle(DrainBound);
    check(drained_pulses == pulses_before + 1, "second commit_drained pulse for one commit");
    apb_read_check(IrqStatusAddr, 0);

    // An accepted commit clears commit-done in the cycle an older epoch drains
    $display("%s commit in the cycle of a drain", name());
    epoch_busy[0][2'(epoch_model)] = 1;
    apb_commit(0, "first of the drain race");
    idle(DrainBound);
    epoch_busy[3][2'(epoch_model)] = 1;
    pulses_before = drained_with_commit;
    @(negedge clk);
    apb.psel = 1;
    apb.penable = 0;
    apb.pwrite = 1;
    apb.paddr = CommitAddr;
    apb.pwdata = 1;
    apb.pstrb = 4'hF;
    @(negedge clk);
    apb.penable   = 1;
    epoch_busy[0] = '0;
    #1;
    check(commit_accepted && commit_drained && !apb.pslverr,
          "commit and drain not in the same cycle");
    active_words = shadow_words;
    epoch_model++;
    apb_idle();
    check(drained_with_commit == pulses_before + 1, "drain race did not happen");
    apb_read_check(IrqStatusAddr, 0);
    apb_read_check(TableStatusAddr, {27'b0, 1'b1, 2'b0, 2'(epoch_model)});
    check(!irq, "irq after a commit that cleared commit-done");
    epoch_busy = '0;
    idle(DrainBound);
    apb_read_check(IrqStatusAddr, CommitDone);
    check_active_bank("after the drain race");

    // Reset in the middle of use
    $display("%s reset after use", name());
    reset_block(1);
    check_reset_values();

    done = 1;
    $display("%s done: %0d passed, %0d failed", name(), passed, failed);
  end

endmodule
