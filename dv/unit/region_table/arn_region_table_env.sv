// Register and commit test environment

module arn_region_table_env
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumRegulators = NUM_REGULATORS,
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
  localparam logic [15:0] LogCountAddr = 16'h0200;
  localparam logic [15:0] LogEntryAddr = 16'h0210;
  localparam logic [15:0] LogEntryHighAddr = 16'h02A0;
  localparam logic [15:0] FirstStatusAddr = 16'h0220;
  localparam logic [15:0] FirstEntryAddr = 16'h0230;
  localparam logic [15:0] FirstEntryHighAddr = 16'h02B0;
  localparam logic [15:0] DropCountAddr = 16'h0260;
  localparam logic [15:0] DropTranslateAddr = 16'h0284;
  localparam logic [15:0] StatsAddr = 16'h0300;
  localparam logic [15:0] StatsClearAddr = 16'h0380;
  localparam logic [15:0] IdentBase = 16'h0400;
  localparam logic [15:0] WindowBase = 16'h0800;
  localparam logic [15:0] RegionBase = 16'h1000;
  localparam logic [15:0] RegulatorBase = 16'h2000;
  localparam logic [15:0] RegulatorEnd = 16'h2800;
  localparam logic [31:0] CommitDone = 32'h8;
  localparam int unsigned DrainBound = 6;
  localparam int unsigned MaxWindowSize = 40;
  localparam int unsigned PrintedFailures = 20;

  typedef enum {
    BANK_SHADOW,
    BANK_ACTIVE,
    BANK_CYCLE
  } bank_e;

  logic rst_n;
  logic irq;
  logic [NUM_PORTS-1:0][NUM_EPOCHS-1:0] epoch_busy;
  logic commit_accepted;
  logic commit_drained;

  arn_apb_if apb ();
  arn_cfg_if table_cfg ();
  arn_cfg_if rate_cfg ();
  arn_log_if log ();
  arn_stats_if stats ();
  arn_table_if #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows)
  ) table_bus ();

  arn_regs #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
      .NumRegulators(NumRegulators),
      .NumPorts(NUM_PORTS)
  ) regs (
      .clk(clk),
      .rst_n(rst_n),
      .apb(apb),
      .table_cfg(table_cfg),
      .rate_cfg(rate_cfg),
      .log(log),
      .stats(stats),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained),
      .irq(irq)
  );

  // Hold the logger and the statistics at fixed values
  logic [LOG_COUNT_W-1:0] log_count_value;
  log_entry_t oldest_value;
  log_entry_t first_value;
  logic [NUM_VIOL_REASONS-1:0][DROP_COUNT_W-1:0] drop_value;

  assign log.count = log_count_value;
  assign log.oldest = oldest_value;
  assign log.first_valid = 1'b1;
  assign log.first = first_value;
  assign log.drop_count = drop_value;
  assign log.threshold_event = 1'b0;
  assign log.timer_event = 1'b0;
  assign log.drop_event = 1'b0;
  logic [NUM_PORTS-1:0][NUM_STATS-1:0][STAT_W-1:0] stats_value;
  int unsigned stats_clears = 0;

  assign stats.count = stats_value;

  // Regulator window completer. It keeps the words written through rate_cfg, returns them in
  // the cycle after the read strobe and refuses every write while refuse_writes is set. The
  // error is raised outside writes as well, because the register block must pass it on only
  // for a write.
  logic [31:0] completer_words[int unsigned];
  logic [31:0] regulator_words[int unsigned];
  bit refuse_writes = 0;
  int unsigned rate_reads = 0;
  int unsigned rate_writes = 0;

  assign rate_cfg.error = refuse_writes;

  always @(posedge clk) begin
    logic [15:0] key;
    key = word_key(rate_cfg.addr);
    if (!completer_words.exists(key)) completer_words[key] = unwritten_regulator_word(key);
    if (rate_cfg.read) begin
      rate_cfg.rdata <= completer_words[key];
      rate_reads <= rate_reads + 1;
    end
    if (rate_cfg.write) begin
      rate_writes <= rate_writes + 1;
      if (!refuse_writes) begin
        completer_words[key] = merge_strobed(completer_words[key], rate_cfg.wdata, rate_cfg.wstrb);
      end
    end
  end

  arn_region_table #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows),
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

  // Register model: the value software last wrote into each shadow word, and the words the
  // last accepted commit copied
  logic [31:0] shadow_words[int unsigned];
  logic [31:0] active_words[int unsigned];
  logic [EPOCH_W-1:0] epoch_model;
  int unsigned cycle_count;
  int unsigned cycle_failures;
  int unsigned accepted_pulses;
  int unsigned drained_pulses;
  int unsigned drained_with_commit;
  logic [NumRegions-1:0][PRIORITY_W-1:0] last_priority;
  logic last_rst_n;

  // Cycle model: the table outputs as the APB pins and busy flags of each cycle leave them
  logic [31:0] cycle_words[int unsigned];
  window_t [NumWindows-1:0] cycle_window;
  logic [NumWindows-1:0][PAGE_W-1:0] cycle_keep;
  logic [NUM_PORTS-1:0] cycle_translate;
  region_t [NumRegions-1:0] cycle_region;
  ident_t [NUM_PORTS-1:0] cycle_ident;
  logic [EPOCH_W-1:0] cycle_epoch;
  logic [EPOCH_W-1:0] cycle_region_epoch;
  logic [EPOCH_W-1:0] cycle_stage1_epoch;
  logic cycle_region_load;
  bit cycle_model_ready;

  function automatic string name();
    return $sformatf("[%0d regions, %0d windows]", NumRegions, NumWindows);
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%s FAIL cycle %0d: %s", name(), cycle_count, what);
    end
  endfunction

  // Print only the first few failures of the checks made in every cycle, which repeat
  function automatic void check_cycle(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      cycle_failures++;
      if (cycle_failures <= PrintedFailures) begin
        $display("%s FAIL cycle %0d: %s", name(), cycle_count, what);
      end
    end
  endfunction

  function automatic logic [15:0] word_key(logic [15:0] addr);
    return addr & 16'hFFFC;
  endfunction

  function automatic logic [31:0] merge_strobed(logic [31:0] current, logic [31:0] data,
                                                logic [3:0] strobe);
    logic [31:0] merged = current;
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    return merged;
  endfunction

  // Regulator words read before any write carry their own address
  function automatic logic [31:0] unwritten_regulator_word(logic [15:0] addr);
    return {16'hA5C3, word_key(addr)};
  endfunction

  function automatic bit in_regulator_window(logic [15:0] addr);
    return addr >= RegulatorBase && addr < RegulatorEnd;
  endfunction

  function automatic logic [31:0] regulator_word(logic [15:0] addr);
    logic [15:0] key = word_key(addr);
    if (regulator_words.exists(key)) return regulator_words[key];
    return unwritten_regulator_word(key);
  endfunction

  // Counter c of port p at StatsAddr + 0x20 p + 4 c, word 7 of each block reserved
  function automatic bit stats_word(logic [15:0] addr, output logic [31:0] value);
    int unsigned offset = int'(word_key(addr)) - int'(StatsAddr);
    value = 0;
    if (word_key(addr) < StatsAddr || offset >= NUM_PORTS * 32) return 0;
    if (offset % 32 / 4 < NUM_STATS) value = stats_value[offset/32][offset%32/4];
    return 1;
  endfunction

  // Draw every counter value, port 3 counter 6 first as foreach on the packed array would.
  // Without coverage Verilator 5.052 joins draws into neighbouring words of a packed array
  // into one wide draw that fills them the other way round, so draw into an unpacked array.
  function automatic void draw_stats_values();
    int unsigned drawn[NUM_PORTS * NUM_STATS];
    for (int k = NUM_PORTS * NUM_STATS - 1; k >= 0; k--) begin
      drawn[k] = $urandom;
    end
    foreach (stats_value[p, c]) stats_value[p][c] = drawn[p * NUM_STATS + c];
  endfunction

  function automatic logic [15:0] stats_addr(int unsigned p, int unsigned c);
    return 16'(StatsAddr + p * 32 + c * 4);
  endfunction

  function automatic logic [15:0] region_addr(int unsigned r, int unsigned offset);
    return 16'(RegionBase + r * 32 + offset);
  endfunction

  function automatic logic [15:0] window_addr(int unsigned w, int unsigned offset);
    return 16'(WindowBase + w * 32 + offset);
  endfunction

  function automatic logic [15:0] ident_addr(int unsigned p, int unsigned offset);
    return 16'(IdentBase + p * 64 + offset);
  endfunction

  // Writable bits of every shadow word, zero where nothing is mapped
  function automatic logic [31:0] writable(logic [15:0] addr);
    /* verilator no_inline_task */
    int unsigned offset;
    if (addr >= RegionBase && addr < RegionBase + NumRegions * 32) begin
      offset = addr[4:0] & 5'h1C;
      case (offset)
        'h00, 'h08: return 32'hFFFF_FFFF;
        'h04, 'h0C: return 32'h0000_00FF;
        'h10: return 32'h0FFF_0FFF;
        'h14: return 32'h00FF_FF0F;
        default: return 0;
      endcase
    end
    if (addr >= WindowBase && addr < WindowBase + NumWindows * 32) begin
      offset = addr[4:0] & 5'h1C;
      case (offset)
        'h00, 'h08: return 32'hFFFF_FFFF;
        'h04, 'h0C: return 32'h0000_00FF;
        'h10: return 32'h00FF_3F01;
        default: return 0;
      endcase
    end
    if (addr >= IdentBase && addr < IdentBase + NUM_PORTS * 64) begin
      offset = addr[5:0] & 6'h3C;
      if (offset == 0) return 32'h0FFF_0FFF;
      if (offset == 4) return 32'h0000_0001;
      if (offset >= 'h20) return 32'hFFFF_FFFF;
    end
    return 0;
  endfunction

  function automatic logic [31:0] reset_word(logic [15:0] addr);
    /* verilator no_inline_task */
    logic [15:0] key = word_key(addr);
    if (key >= IdentBase && key < IdentBase + NUM_PORTS * 64) begin
      if (key[5:0] == 0) return 32'h0FFF_0000;
      if (key[5:0] >= 'h20) return 32'hFFFF_FFFF;
    end
    return 0;
  endfunction

  function automatic logic [31:0] bank_word(bank_e bank, logic [15:0] addr);
    logic [15:0] key = word_key(addr);
    case (bank)
      BANK_SHADOW: if (shadow_words.exists(key)) return shadow_words[key];
      BANK_ACTIVE: if (active_words.exists(key)) return active_words[key];
      default: if (cycle_words.exists(key)) return cycle_words[key];
    endcase
    return reset_word(key);
  endfunction

  // Decode the model banks into table entries
  function automatic region_t decode_region(bank_e bank, int unsigned r);
    logic [31:0] source = bank_word(bank, region_addr(r, 16));
    logic [31:0] attr = bank_word(bank, region_addr(r, 20));
    region_t region;
    region.base_page = {
      bank_word(bank, region_addr(r, 4)) [7:0], bank_word(bank, region_addr(r, 0))
    };
    region.limit_page = {
      bank_word(bank, region_addr(r, 12)) [7:0], bank_word(bank, region_addr(r, 8))
    };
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

  function automatic window_t decode_window(bank_e bank, int unsigned w);
    logic [31:0] attr = bank_word(bank, window_addr(w, 16));
    window_t window;
    window.in_base = {bank_word(bank, window_addr(w, 4)) [7:0], bank_word(bank, window_addr(w, 0))};
    window.out_base = {
      bank_word(bank, window_addr(w, 12)) [7:0], bank_word(bank, window_addr(w, 8))
    };
    window.enable = attr[0];
    window.size = attr[13:8];
    window.partition = attr[23:16];
    return window;
  endfunction

  function automatic ident_t decode_ident(bank_e bank, int unsigned p);
    logic [31:0] source = bank_word(bank, ident_addr(p, 0));
    ident_t ident;
    ident.source_low  = source[11:0];
    ident.source_high = source[27:16];
    for (int k = 0; k < 8; k++)
    ident.partition_mask[32*k+:32] = bank_word(bank, ident_addr(p, 32 + 4 * k));
    return ident;
  endfunction

  function automatic logic decode_translate(bank_e bank, int unsigned p);
    logic [31:0] word = bank_word(bank, ident_addr(p, 4));
    return word[0];
  endfunction

  // Page bits that a window of this size keeps from the request
  function automatic logic [PAGE_W-1:0] keep_of_size(logic [WINDOW_SIZE_W-1:0] size);
    int unsigned kept = (size > MaxWindowSize) ? MaxWindowSize : int'(size);
    logic [PAGE_W-1:0] mask = '0;
    for (int i = 0; i < int'(kept); i++) mask[i] = 1'b1;
    return mask;
  endfunction

  // Logger words as the register map places them
  function automatic bit log_word(logic [15:0] addr, output logic [31:0] value);
    logic [15:0] key = word_key(addr);
    logic [15:0] oldest_addr;
    logic [15:0] first_addr;
    for (int k = 0; k < 6; k++) begin
      if (k < 4) begin
        oldest_addr = 16'(LogEntryAddr + 4 * k);
        first_addr  = 16'(FirstEntryAddr + 4 * k);
      end else begin
        oldest_addr = 16'(LogEntryHighAddr + 4 * (k - 4));
        first_addr  = 16'(FirstEntryHighAddr + 4 * (k - 4));
      end
      if (key == oldest_addr) begin
        value = oldest_value[32*k+:32];
        return 1;
      end
      if (key == first_addr) begin
        value = first_value[32*k+:32];
        return 1;
      end
    end
    for (int n = 1; n <= 9; n++) begin
      if (key == 16'(DropCountAddr + 4 * (n - 1))) begin
        value = drop_value[n-1];
        return 1;
      end
    end
    if (key == DropTranslateAddr) begin
      value = drop_value[9];
      return 1;
    end
    if (key == LogCountAddr) begin
      value = 32'(log_count_value);
      return 1;
    end
    if (key == FirstStatusAddr) begin
      value = 32'h1;
      return 1;
    end
    value = 0;
    return 0;
  endfunction

  function automatic logic [31:0] params_word();
    return {4'(NumRegulators - 1), 8'(NumWindows), 4'(NUM_PORTS), 16'(NumRegions)};
  endfunction

  function automatic logic [31:0] expected_read(logic [15:0] addr, logic [31:0] status_word,
                                                logic [31:0] enable_word);
    logic [31:0] value;
    case (word_key(
        addr
    ))
      IdAddr: return 32'h4152_4E01;
      ParamsAddr: return params_word();
      IrqStatusAddr: return status_word;
      IrqEnableAddr: return enable_word;
      default: begin
        if (log_word(addr, value)) return value;
        if (stats_word(addr, value)) return value;
        if (in_regulator_window(addr)) return regulator_word(addr);
        return bank_word(BANK_SHADOW, addr) & writable(addr);
      end
    endcase
  endfunction

  // Active bank after the last commit, once both loads and the priority copies are done
  task automatic check_active_bank(string when);
    int unsigned bad = 0;
    idle(3);
    for (int r = 0; r < NumRegions; r++) begin
      if (table_bus.region[r] != decode_region(BANK_ACTIVE, r)) begin
        if (bad == 0)
          $display(
              "%s region %0d differs: %h vs %h",
              name(),
              r,
              table_bus.region[r],
              decode_region(
                  BANK_ACTIVE, r
              )
          );
        bad++;
      end
    end
    for (int w = 0; w < NumWindows; w++) begin
      if (table_bus.window[w] != decode_window(BANK_ACTIVE, w)) begin
        if (bad == 0)
          $display(
              "%s window %0d differs: %h vs %h",
              name(),
              w,
              table_bus.window[w],
              decode_window(
                  BANK_ACTIVE, w
              )
          );
        bad++;
      end
      if (table_bus.window_keep[w] != keep_of_size(decode_window(BANK_ACTIVE, w).size)) bad++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (table_bus.ident[p] != decode_ident(BANK_ACTIVE, p)) bad++;
      if (table_bus.translate_enable[p] != decode_translate(BANK_ACTIVE, p)) bad++;
    end
    check(bad == 0, $sformatf("active bank %s: %0d entries differ", when, bad));
    check(
        table_bus.epoch == epoch_model && table_bus.region_epoch == epoch_model
          && table_bus.stage1_epoch == epoch_model,
        $sformatf(
        "epochs %s: %0d, %0d, %0d, want %0d",
        when,
        table_bus.epoch,
        table_bus.region_epoch,
        table_bus.stage1_epoch,
        epoch_model
        ));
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

  // Decide a commit from the pins of this cycle
  function automatic bit commit_expected();
    bit next_busy = 0;
    for (int p = 0; p < NUM_PORTS; p++) next_busy |= epoch_busy[p][2'(cycle_epoch+1)];
    return rst_n && apb.psel && apb.penable && apb.pwrite && word_key(
        apb.paddr
    ) == CommitAddr && apb.pwdata[0] && !next_busy;
  endfunction

  // Compare the table outputs of this cycle with the cycle model
  task automatic compare_cycle_model();
    int unsigned window_errors = 0;
    int unsigned keep_errors = 0;
    int unsigned region_errors = 0;
    for (int w = 0; w < NumWindows; w++) begin
      if (table_bus.window[w] != cycle_window[w]) window_errors++;
      if (table_bus.window_keep[w] != cycle_keep[w]) keep_errors++;
    end
    for (int r = 0; r < NumRegions; r++) begin
      if (table_bus.region[r] != cycle_region[r]) region_errors++;
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (table_bus.ident[p] != cycle_ident[p]) region_errors++;
    end
    check_cycle(window_errors == 0, $sformatf(
                "%0d windows differ from the cycle model (epoch %0d)", window_errors, cycle_epoch));
    check_cycle(keep_errors == 0, $sformatf(
                "%0d window keep masks differ from the cycle model", keep_errors));
    check_cycle(table_bus.translate_enable == cycle_translate, $sformatf(
                "translation enables %b, want %b", table_bus.translate_enable, cycle_translate));
    check_cycle(table_bus.epoch == cycle_epoch, $sformatf(
                "epoch %0d, want %0d", table_bus.epoch, cycle_epoch));
    check_cycle(region_errors == 0, $sformatf(
                "%0d regions or identities differ from the cycle model (region epoch %0d)",
                region_errors,
                cycle_region_epoch
                ));
    check_cycle(table_bus.region_epoch == cycle_region_epoch, $sformatf(
                "region epoch %0d, want %0d", table_bus.region_epoch, cycle_region_epoch));
    check_cycle(table_bus.stage1_epoch == cycle_stage1_epoch, $sformatf(
                "stage-1 epoch %0d, want %0d", table_bus.stage1_epoch, cycle_stage1_epoch));
    check_cycle(commit_accepted == commit_expected(), $sformatf(
                "commit_accepted %0d, want %0d", commit_accepted, commit_expected()));
  endtask

  // Advance the cycle model over the coming clock edge
  task automatic advance_cycle_model();
    bit write_access;
    bit accept;
    logic [31:0] merged;
    if (!rst_n) begin
      cycle_words.delete();
      for (int w = 0; w < NumWindows; w++) begin
        cycle_window[w] = '0;
        cycle_keep[w]   = '0;
      end
      for (int r = 0; r < NumRegions; r++) cycle_region[r] = '0;
      for (int p = 0; p < NUM_PORTS; p++) cycle_ident[p] = decode_ident(BANK_CYCLE, p);
      cycle_translate = '0;
      cycle_epoch = 0;
      cycle_region_epoch = 0;
      cycle_stage1_epoch = 0;
      cycle_region_load = 0;
      cycle_model_ready = 1;
      return;
    end
    if (!cycle_model_ready) return;
    write_access = apb.psel && apb.penable && apb.pwrite;
    accept = commit_expected();

    // Take the loads from the shadow bank before this cycle's write
    cycle_stage1_epoch = cycle_region_epoch;
    cycle_region_epoch = cycle_epoch;
    if (cycle_region_load) begin
      for (int r = 0; r < NumRegions; r++) cycle_region[r] = decode_region(BANK_CYCLE, r);
      for (int p = 0; p < NUM_PORTS; p++) cycle_ident[p] = decode_ident(BANK_CYCLE, p);
    end
    if (accept) begin
      for (int w = 0; w < NumWindows; w++) begin
        cycle_window[w] = decode_window(BANK_CYCLE, w);
        cycle_keep[w]   = keep_of_size(cycle_window[w].size);
      end
      for (int p = 0; p < NUM_PORTS; p++) cycle_translate[p] = decode_translate(BANK_CYCLE, p);
      cycle_epoch++;
    end
    cycle_region_load = accept;

    // Merge the written bytes into the shadow word
    if (write_access && writable(apb.paddr) != 0) begin
      merged = bank_word(BANK_CYCLE, apb.paddr);
      for (int b = 0; b < 4; b++) begin
        if (apb.pstrb[b]) merged[8*b+:8] = apb.pwdata[8*b+:8];
      end
      cycle_words[word_key(apb.paddr)] = merged & writable(apb.paddr);
    end
  endtask

  // Cycle monitor: the cycle model, pulses, the priority copy and the group order

  // Sample late in the cycle, after every driver has settled. Registered outputs are
  // checked from the second cycle of a reset on, because the reset is synchronous.
  always @(negedge clk) begin
    #3;
    cycle_count++;
    if (cycle_model_ready) compare_cycle_model();
    advance_cycle_model();
    if (rst_n) begin
      if (stats.clear) stats_clears++;
      if (commit_accepted) accepted_pulses++;
      if (commit_drained) drained_pulses++;
      if (commit_drained && commit_accepted) drained_with_commit++;
      if (last_rst_n) begin
        check_cycle(table_bus.priority_stage1 == last_priority,
                    "priority copy is not one cycle late");
        check_cycle(order_errors(last_priority, table_bus.order_stage1) == 0, $sformatf(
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
    merged = bank_word(BANK_SHADOW, addr);
    for (int b = 0; b < 4; b++) begin
      if (strobe[b]) merged[8*b+:8] = data[8*b+:8];
    end
    if (writable(addr) != 0) shadow_words[word_key(addr)] = merged & writable(addr);
    if (in_regulator_window(addr)) begin
      regulator_words[word_key(addr)] = merge_strobed(regulator_word(addr), data, strobe);
    end
  endtask

  task automatic apb_read_check(logic [15:0] addr, logic [31:0] expected);
    logic [31:0] rdata;
    bit slverr;
    bit accepted;
    apb_transfer(0, addr, 0, 0, rdata, slverr, accepted);
    check(rdata == expected && !slverr, $sformatf(
          "read %h: %h, want %h (slverr %0d)", addr, rdata, expected, slverr));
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

  // Table addresses, some beyond the mapped regions and windows, with random byte offsets
  function automatic logic [15:0] random_addr();
    logic [15:0] addr;
    case ($urandom_range(
        0, 12
    ))
      0, 1, 2, 3: addr = region_addr($urandom_range(0, NumRegions - 1), $urandom_range(0, 7) * 4);
      4, 5: addr = window_addr($urandom_range(0, NumWindows - 1), $urandom_range(0, 7) * 4);
      6: addr = window_addr($urandom_range(0, NumWindows - 1), 16);
      7: addr = window_addr($urandom_range(0, 63), $urandom_range(0, 7) * 4);
      8, 9: addr = ident_addr($urandom_range(0, NUM_PORTS - 1), $urandom_range(0, 15) * 4);
      10: addr = 16'($urandom_range(16'h0400, 16'hFFFF));
      11: addr = 16'($urandom_range(RegulatorBase, RegulatorEnd - 1));
      default: addr = region_addr($urandom_range(0, 127), $urandom_range(0, 7) * 4);
    endcase
    return addr | 16'($urandom_range(0, 3));
  endfunction

  // Addresses that no register answers
  logic [15:0] unmapped[] = '{
      16'h0008,
      16'h0018,
      16'h0108,
      16'h01FC,
      16'h0204,
      16'h0224,
      16'h022C,
      16'h0288,
      16'h02A8,
      16'h02B8,
      16'h031C,
      16'h037C,
      16'h0380,
      16'h0408,
      16'h041C,
      16'h0500,
      16'h07FC,
      16'h0814,
      16'h081C,
      16'h1018,
      16'h2800,
      16'h3000,
      16'hFFFC
  };

  // Every register at its reset value
  task automatic check_reset_values();
    apb_read_check(IdAddr, 32'h4152_4E01);
    apb_read_check(ParamsAddr, params_word());
    if (NumRegions == 128 && NumWindows == 64 && NumRegulators == 16) begin
      apb_read_check(ParamsAddr, 32'hF404_0080);
    end
    apb_read_check(IrqStatusAddr, 0);
    apb_read_check(IrqEnableAddr, 0);
    apb_read_check(CommitAddr, 0);
    apb_read_check(TableStatusAddr, 0);
    for (int r = 0; r < NumRegions; r++) begin
      for (int word = 0; word < 8; word++) apb_read_check(region_addr(r, word * 4), 0);
    end
    for (int w = 0; w < NumWindows; w++) begin
      for (int word = 0; word < 8; word++) apb_read_check(window_addr(w, word * 4), 0);
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      for (int word = 0; word < 16; word++) begin
        apb_read_check(ident_addr(p, word * 4), reset_word(ident_addr(p, word * 4)));
      end
    end
    foreach (unmapped[k]) apb_read_check(unmapped[k], 0);
    check_active_bank("after reset");
  endtask

  // Registers of the window block past the last window, written and read back as zero
  task automatic check_unmapped_windows();
    logic [15:0] outside[$];
    if (NumWindows < 64) begin
      for (int word = 0; word < 8; word++) outside.push_back(window_addr(NumWindows, word * 4));
      for (int word = 0; word < 8; word++) outside.push_back(window_addr(63, word * 4));
    end
    for (int word = 5; word < 8; word++) outside.push_back(window_addr(0, word * 4));
    for (int word = 2; word < 8; word++) outside.push_back(ident_addr(0, word * 4));
    foreach (outside[k]) apb_write(outside[k], 32'hFFFF_FFFF);
    foreach (outside[k]) apb_read_check(outside[k], 0);
    for (int w = 0; w < NumWindows; w++) begin
      for (int word = 0; word < 5; word++) begin
        apb_read_check(window_addr(w, word * 4), expected_read(window_addr(w, word * 4), 0, 0));
      end
    end
  endtask

  // Regulator words at the window's edges and at regulator boundaries
  logic [15:0] regulator_edges[] = '{
      16'h2000,
      16'h2004,
      16'h201C,
      16'h2020,
      16'h21E8,
      16'h2200,
      16'h25FC,
      16'h27FC
  };

  logic [15:0] regulator_neighbours[] = '{16'h1FFC, 16'h2800, 16'h2A00, 16'hA000};

  // Whole regulator window to the completer, refused writes with PSLVERR
  task automatic check_regulator_window();
    logic [31:0] rdata;
    logic [31:0] held;
    bit slverr;
    bit accepted;
    int unsigned reads_before = rate_reads;
    int unsigned writes_before = rate_writes;
    foreach (regulator_edges[k]) begin
      apb_write(regulator_edges[k], $urandom, 4'($urandom_range(1, 15)));
      apb_read_check(regulator_edges[k], regulator_word(regulator_edges[k]));
    end
    idle(1);
    check(
        rate_writes == writes_before + regulator_edges.size()
          && rate_reads == reads_before + regulator_edges.size(),
        $sformatf(
        "%0d regulator writes and %0d reads strobed, want %0d of each",
        rate_writes - writes_before,
        rate_reads - reads_before,
        regulator_edges.size()
        ));

    // Neighbours of the window are not strobed
    reads_before  = rate_reads;
    writes_before = rate_writes;
    foreach (regulator_neighbours[k]) begin
      apb_write(regulator_neighbours[k], 32'hFFFF_FFFF);
      apb_read_check(regulator_neighbours[k], expected_read(regulator_neighbours[k], 0, 0));
    end
    idle(1);
    check(rate_writes == writes_before && rate_reads == reads_before,
          "regulator strobes for an address outside the window");

    // Refused writes change nothing and raise PSLVERR only for a regulator write
    refuse_writes = 1;
    foreach (regulator_edges[k]) begin
      held = regulator_word(regulator_edges[k]);
      apb_transfer(1, regulator_edges[k], ~held, 4'hF, rdata, slverr, accepted);
      check(slverr, $sformatf("no PSLVERR for a refused write to %h", regulator_edges[k]));
      apb_transfer(0, regulator_edges[k], 0, 0, rdata, slverr, accepted);
      check(!slverr && rdata == held, $sformatf(
            "read %h with the error raised: %h, want %h (slverr %0d)",
            regulator_edges[k],
            rdata,
            held,
            slverr
            ));
    end
    apb_transfer(1, IrqEnableAddr, 0, 4'hF, rdata, slverr, accepted);
    check(!slverr, "PSLVERR for an IRQ_ENABLE write while regulator writes are refused");
    apb_transfer(1, region_addr(0, 0), 0, 4'hF, rdata, slverr, accepted);
    check(!slverr, "PSLVERR for a region write while regulator writes are refused");
    shadow_words[word_key(region_addr(0, 0))] = 0;
    refuse_writes = 0;
    apb_idle();
    foreach (regulator_edges[k]) begin
      apb_read_check(regulator_edges[k], regulator_word(regulator_edges[k]));
    end
  endtask

  // Seven counters per port, the eighth word reserved, and the STATS_CLEAR strobe
  task automatic check_stats_words();
    int unsigned clears_before;
    for (int pass = 0; pass < 2; pass++) begin
      draw_stats_values();
      for (int p = 0; p < NUM_PORTS; p++) begin
        for (int c = 0; c < 8; c++) begin
          apb_read_check(stats_addr(p, c), expected_read(stats_addr(p, c), 0, 0));
        end
      end
    end
    check(stats_value[1][STAT_REFUSED] != 0, "REFUSED of port 1 drawn as zero");
    apb_read_check(stats_addr(1, 6), stats_value[1][STAT_REFUSED]);

    clears_before = stats_clears;
    apb_write(StatsClearAddr, 32'h1);
    idle(1);
    check(stats_clears == clears_before + 1, $sformatf(
          "%0d statistics clear strobes for one STATS_CLEAR write", stats_clears - clears_before));
    clears_before = stats_clears;
    apb_write(StatsClearAddr, 32'hFFFF_FFFE);
    apb_write(16'h0384, 32'h1);
    apb_write(stats_addr(0, 6), 32'h1);
    apb_read_check(StatsClearAddr, 0);
    idle(1);
    check(stats_clears == clears_before, "statistics clear strobe without bit 0 of STATS_CLEAR");
  endtask

  // Keep masks of the window sizes at their bounds
  typedef struct {
    logic [WINDOW_SIZE_W-1:0] size;
    logic [PAGE_W-1:0] keep;
  } size_case_t;

  size_case_t size_cases[] = '{
      '{6'd0, 40'h00_0000_0000},
      '{6'd1, 40'h00_0000_0001},
      '{6'd12, 40'h00_0000_0FFF},
      '{6'd39, 40'h7F_FFFF_FFFF},
      '{6'd40, 40'hFF_FFFF_FFFF},
      '{6'd41, 40'hFF_FFFF_FFFF},
      '{6'd63, 40'hFF_FFFF_FFFF}
  };

  initial begin
    logic [31:0] status_word;
    logic [31:0] enable_word;
    int unsigned waited;
    int unsigned pulses_before;
    int unsigned probe_window;
    int unsigned probe_region;
    logic [EPOCH_W-1:0] old_epoch;
    window_t old_window;
    region_t old_region;
    ident_t old_ident;
    logic old_translate;

    done = 0;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    cycle_failures = 0;
    accepted_pulses = 0;
    drained_pulses = 0;
    drained_with_commit = 0;
    cycle_model_ready = 0;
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
    log_count_value = LOG_COUNT_W'($urandom);
    for (int k = 0; k < LOG_ENTRY_W / 32; k++) begin
      oldest_value[32*k+:32] = $urandom;
      first_value[32*k+:32]  = $urandom;
    end
    for (int n = 0; n < NUM_VIOL_REASONS; n++) drop_value[n] = $urandom;
    draw_stats_values();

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

    // Setup phases in the first cycle after reset, writes and then a read
    first_access_after_reset(1, 16'h1014, 32'h0003_0701);
    apb_read_check(16'h1014, 32'h0003_0701);
    first_access_after_reset(1, window_addr(0, 16), 32'hFFFF_FFFF);
    apb_read_check(window_addr(0, 16), 32'h00FF_3F01);
    first_access_after_reset(0, ParamsAddr, 0);

    // Logger words, with the upper entry words at their own addresses
    $display("%s logger words", name());
    for (int k = 0; k < 4; k++) begin
      apb_read_check(16'(LogEntryAddr + 4 * k), oldest_value[32*k+:32]);
      apb_read_check(16'(FirstEntryAddr + 4 * k), first_value[32*k+:32]);
    end
    for (int k = 4; k < 6; k++) begin
      apb_read_check(16'(LogEntryHighAddr + 4 * (k - 4)), oldest_value[32*k+:32]);
      apb_read_check(16'(FirstEntryHighAddr + 4 * (k - 4)), first_value[32*k+:32]);
    end
    for (int n = 1; n <= 9; n++) apb_read_check(16'(DropCountAddr + 4 * (n - 1)), drop_value[n-1]);
    apb_read_check(DropTranslateAddr, drop_value[9]);
    apb_read_check(LogCountAddr, 32'(log_count_value));
    apb_read_check(FirstStatusAddr, 32'h1);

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

    // Unmapped window addresses
    $display("%s unmapped window addresses", name());
    check_unmapped_windows();

    // Regulator window and statistics words
    $display("%s regulator window", name());
    check_regulator_window();
    $display("%s statistics words and STATS_CLEAR", name());
    check_stats_words();

    // Translation enables through their byte lane, committed as a pattern
    $display("%s translation enables", name());
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(ident_addr(p, 4), 32'hFFFF_FFFF);
      apb_read_check(ident_addr(p, 4), 32'h1);
      apb_write(ident_addr(p, 4), 32'h0, 4'b1110);
      apb_read_check(ident_addr(p, 4), 32'h1);
      apb_write(ident_addr(p, 4), 32'(p % 2), 4'b0001);
      apb_read_check(ident_addr(p, 4), 32'(p % 2));
    end
    apb_commit(0, "with alternate translation enables");
    apb_idle();
    check(table_bus.translate_enable == 4'b1010, $sformatf(
          "translation enables %b after committing 1010", table_bus.translate_enable));

    // Accepted commit loads the active bank and advances the epoch
    $display("%s commit accepted and refused", name());
    apb_commit(0, "after random writes");
    apb_idle();
    check_active_bank("after a commit");
    idle(DrainBound);
    apb_read_check(TableStatusAddr, {27'b0, 1'b0, 2'b0, 2'(epoch_model)});

    // Refused commit while the next epoch is busy on each port in turn
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(region_addr(p % NumRegions, 20), $urandom);
      apb_write(window_addr(p % NumWindows, 16), $urandom);
      apb_write(ident_addr(p, 32), $urandom);
      apb_write(ident_addr(p, 4), 32'(!decode_translate(BANK_ACTIVE, p)));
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

    // Windows and enables load at the commit edge, regions and identities one edge later
    $display("%s two-edge load", name());
    probe_window = 1 % NumWindows;
    probe_region = 2 % NumRegions;
    apb_write(window_addr(probe_window, 0), 32'h1234_5000);
    apb_write(window_addr(probe_window, 4), 32'h5A);
    apb_write(window_addr(probe_window, 8), 32'h0ABC_D000);
    apb_write(window_addr(probe_window, 12), 32'hA5);
    apb_write(window_addr(probe_window, 16), 32'h0033_0501);
    apb_write(ident_addr(2, 4), 32'(!decode_translate(BANK_ACTIVE, 2)));
    apb_write(region_addr(probe_region, 20), bank_word(BANK_SHADOW, region_addr(probe_region, 20)
              ) ^ 32'h0000_FF01);
    apb_write(ident_addr(1, 0), bank_word(BANK_SHADOW, ident_addr(1, 0)) ^ 32'h0001_0001);
    old_epoch = epoch_model;
    old_window = decode_window(BANK_ACTIVE, probe_window);
    old_region = decode_region(BANK_ACTIVE, probe_region);
    old_ident = decode_ident(BANK_ACTIVE, 1);
    old_translate = decode_translate(BANK_ACTIVE, 2);
    apb_commit(0, "for the two-edge load");
    apb_idle();
    #2;
    check(decode_window(BANK_ACTIVE, probe_window) != old_window,
          "two-edge case leaves the window unchanged");
    check(table_bus.window[probe_window] == decode_window(BANK_ACTIVE, probe_window
          ) && table_bus.window_keep[probe_window] == keep_of_size(5),
          "window not loaded at the commit edge");
    check(table_bus.translate_enable[2] == !old_translate,
          "translation enable not loaded at the commit edge");
    check(table_bus.epoch == epoch_model, "epoch not advanced at the commit edge");
    check(table_bus.region[probe_region] == old_region && table_bus.ident[1] == old_ident,
          "region or identity loaded at the commit edge");
    check(table_bus.region_epoch == old_epoch, "region epoch advanced at the commit edge");
    apb_idle();
    #2;
    check(table_bus.region[probe_region] == decode_region(BANK_ACTIVE, probe_region
          ) && table_bus.region[probe_region] != old_region, "region not loaded one edge later");
    check(table_bus.ident[1] == decode_ident(BANK_ACTIVE, 1) && table_bus.ident[1] != old_ident,
          "identity not loaded one edge later");
    check(table_bus.region_epoch == epoch_model && table_bus.stage1_epoch == old_epoch,
          "region epoch not one edge behind the epoch");
    apb_idle();
    #2;
    check(table_bus.stage1_epoch == epoch_model, "stage-1 epoch not one edge behind the regions");

    // Keep masks at the size bounds
    $display("%s window sizes", name());
    foreach (size_cases[k]) begin
      automatic int unsigned w = k % NumWindows;
      apb_write(window_addr(w, 16), {16'h0001, 2'b0, size_cases[k].size, 8'h01});
      apb_commit(0, $sformatf("with a window of size %0d", size_cases[k].size));
      idle(1);
      check(table_bus.window_keep[w] == size_cases[k].keep, $sformatf(
            "keep mask of size %0d: %h, want %h",
            size_cases[k].size,
            table_bus.window_keep[w],
            size_cases[k].keep
            ));
    end
    check_active_bank("after the size cases");

    // Back-to-back commits through every epoch, then one into the busy epoch
    $display("%s back-to-back commits", name());
    epoch_busy[1][2'(epoch_model)] = 1;
    pulses_before = accepted_pulses;
    for (int k = 0; k < NUM_EPOCHS - 1; k++) begin
      apb_write(region_addr(k % NumRegions, 0), $urandom);
      apb_write(window_addr(k % NumWindows, 8), $urandom);
      apb_commit(0, $sformatf("back-to-back %0d", k));
    end
    apb_commit(1, "back-to-back into the busy epoch");
    apb_idle();
    check(accepted_pulses == pulses_before + NUM_EPOCHS - 1, "back-to-back pulse count");
    check_active_bank("after back-to-back commits");
    epoch_busy = '0;

    // Commits two cycles apart, the first of them bringing a new table
    for (int r = 0; r < NumRegions; r += 3) apb_write(region_addr(r, 20), $urandom);
    for (int w = 0; w < NumWindows; w += 3) apb_write(window_addr(w, 16), $urandom);
    for (int p = 0; p < NUM_PORTS; p++) begin
      apb_write(ident_addr(p, 0), $urandom);
      apb_write(ident_addr(p, 4), $urandom);
    end
    pulses_before = accepted_pulses;
    for (int k = 0; k < NUM_EPOCHS + 1; k++) apb_commit(0, $sformatf("free back-to-back %0d", k));
    apb_idle();
    check(accepted_pulses == pulses_before + NUM_EPOCHS + 1, "free back-to-back pulse count");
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
