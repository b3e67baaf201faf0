// Address translation tests

// AR or AW transfer as the subordinate took it
typedef struct {
  longint unsigned cycle;
  longint unsigned valid_cycle;
  bit write;
  int unsigned id;
  longint unsigned addr;
  int unsigned len;
} xlat_transfer_t;

typedef struct {
  longint unsigned addr;
  int unsigned beats;
} xlat_burst_t;

// Outcome of one request under one table
typedef struct {
  bit well_formed;
  bit permit;
  reason_e reason;
  bit window_hit;
  int unsigned window;
  longint unsigned page;
  longint unsigned addr;
  bit region_hit;
  int unsigned region;
} xlat_outcome_t;

// Directed request with its outcome, window and region -1 for none
typedef struct {
  string label;
  opcode_e opcode;
  longint unsigned addr;
  int unsigned length;
  bit [PART_W-1:0] partition;
  bit [SRC_W-1:0] source;
  reason_e reason;
  int window;
  longint unsigned translated;
  int region;
} xlat_case_t;

// Register read with the cycle of its setup phase
typedef struct {
  longint unsigned setup;
  bit value;
} xlat_sample_t;

// Windows, translation enables, regions and identities of one bank
class arn_tb_xlat_bank;
  window_t windows[NUM_WINDOWS];
  bit translate_enable[NUM_PORTS];
  region_t regions[];
  ident_t idents[NUM_PORTS];
  longint unsigned access_cycle;

  function new(int unsigned num_regions);
    regions = new[num_regions];
    foreach (windows[w]) windows[w] = '0;
    foreach (translate_enable[p]) translate_enable[p] = 1'b0;
    foreach (regions[r]) regions[r] = '0;
    foreach (idents[p]) begin
      idents[p].source_low = '0;
      idents[p].source_high = '1;
      idents[p].partition_mask = '1;
    end
    access_cycle = 0;
  endfunction

  function arn_tb_xlat_bank copy();
    arn_tb_xlat_bank other = new(regions.size());
    other.windows = windows;
    other.translate_enable = translate_enable;
    other.regions = regions;
    other.idents = idents;
    other.access_cycle = access_cycle;
    return other;
  endfunction
endclass

class arn_tb_xlat_tests;
  localparam longint unsigned InPage = 64'h100;
  localparam int unsigned InPages = 64;
  localparam int unsigned MaxLayoutSize = 3;
  localparam longint unsigned OutPage = 64'h10000;
  localparam int unsigned Variants = 1024;
  localparam bit [15:0] WindowBase = 16'h0800;
  localparam int unsigned WindowWords = 5;
  localparam bit [15:0] TranslateOffset = 16'h0004;
  localparam bit [15:0] LogCount = 16'h0200;
  localparam bit [15:0] LogPop = 16'h0204;
  localparam bit [15:0] LogClear = 16'h0208;
  localparam bit [15:0] LogEntryLow = 16'h0210;
  localparam bit [15:0] LogEntryHigh = 16'h02A0;
  localparam bit [15:0] FirstStatus = 16'h0220;
  localparam bit [15:0] FirstEntryLow = 16'h0230;
  localparam bit [15:0] FirstEntryHigh = 16'h02B0;
  localparam bit [31:0] ParamsValue = 32'hF404_0080;
  localparam int unsigned EntryWords = LOG_ENTRY_W / 32;

  // Stage budget and targets
  localparam int unsigned TranslationStage = 2;
  localparam int unsigned DecisionStage = 5;
  localparam int unsigned FirstPairAxiValid = 9;
  localparam int unsigned AxiValidTarget = 10;
  localparam int unsigned FirstPairFaultValid = 12;
  localparam int unsigned FaultTarget = 14;
  localparam int unsigned CommitLatencyTarget = 8;
  localparam int unsigned DoneLag = 24;
  localparam int unsigned IdleDoneLag = 8;

  // Load figures of the throughput target
  localparam int unsigned ThroughputCycles = 100000;
  localparam int unsigned FloodCycles = 20000;
  localparam int unsigned CommitInterval = 5000;
  localparam int unsigned OfferedHundredths = 81;
  localparam int unsigned GapPages = 6;

  // TRANSLATE drops wanted before the reset of xlat_reset
  localparam int unsigned ResetDrops = 100;

  // Windows of the sizes from 41 to 62
  localparam int unsigned WideSizes = 22;
  localparam int unsigned WideWindow = 16;
  localparam int unsigned WidePartition = 4;
  localparam longint unsigned PageMask = 64'hFF_FFFF_FFFF;

  arn_tb_test test;
  arn_tb_env env;
  string name;

  // Shadow bank as written, and every committed bank since reset
  arn_tb_xlat_bank shadow;
  arn_tb_xlat_bank banks[$];

  // AR and AW transfers of every port, and their indices by channel and ID
  xlat_transfer_t transfers[NUM_PORTS][$];
  int unsigned transfer_index[NUM_PORTS][int unsigned][$];

  window_t layout[$];
  int unsigned layout_index[$];
  bit flood_stop;

  function new(arn_tb_test owner);
    test = owner;
    env = owner.env;
    name = owner.name;
    reset_mirror();
  endfunction

  static task run_test(arn_tb_test owner, string test_name);
    arn_tb_xlat_tests tests = new(owner);
    tests.start_monitors();
    case (test_name)
      "xlat_windows": tests.xlat_windows();
      "xlat_commit": tests.xlat_commit();
      "xlat_latency": tests.xlat_latency();
      "xlat_throughput": tests.xlat_throughput();
      "xlat_flood": tests.xlat_flood();
      "xlat_log": tests.xlat_log();
      "xlat_reset": tests.xlat_reset();
      default: report_error($sformatf("unknown translation test %s", test_name));
    endcase
  endtask

  function void reset_mirror();
    shadow = new(env.num_regions);
    banks.delete();
    banks.push_back(shadow.copy());
    foreach (transfers[p]) begin
      transfers[p].delete();
      transfer_index[p].delete();
    end
  endfunction

  // AXI monitors

  // Sample at the falling edge, where VALID and the READY driven for the next edge are settled
  task monitor(int unsigned port);
    virtual arn_tb_axi_if vif = axi_vifs[port];
    bit ar_open = 1'b0;
    bit aw_open = 1'b0;
    longint unsigned ar_since = 0;
    longint unsigned aw_since = 0;
    forever begin
      @(negedge vif.clk);
      if (vif.rst_n !== 1'b1) begin
        ar_open = 1'b0;
        aw_open = 1'b0;
        continue;
      end
      if (vif.arvalid === 1'b1) begin
        if (!ar_open) ar_since = vif.cycle;
        ar_open = 1'b1;
        if (vif.arready === 1'b1) begin
          record(port, '{cycle: vif.cycle, valid_cycle: ar_since, write: 1'b0, id: vif.arid,
                         addr: vif.araddr, len: vif.arlen});
          ar_open = 1'b0;
        end
      end else begin
        ar_open = 1'b0;
      end
      if (vif.awvalid === 1'b1) begin
        if (!aw_open) aw_since = vif.cycle;
        aw_open = 1'b1;
        if (vif.awready === 1'b1) begin
          record(port, '{cycle: vif.cycle, valid_cycle: aw_since, write: 1'b1, id: vif.awid,
                         addr: vif.awaddr, len: vif.awlen});
          aw_open = 1'b0;
        end
      end else begin
        aw_open = 1'b0;
      end
    end
  endtask

  function void record(int unsigned port, xlat_transfer_t transfer);
    transfer_index[port][{transfer.write, 16'(transfer.id)}].push_back(transfers[port].size());
    transfers[port].push_back(transfer);
  endfunction

  task start_monitors();
    foreach (axi_vifs[p]) begin
      automatic int unsigned port = p;
      fork
        monitor(port);
      join_none
    end
  endtask

  // Transfers of a request, from its header flit to its response
  function void observed(arn_tb_request req, ref xlat_transfer_t seen[$]);
    int unsigned key = {req.uses_aw(), 16'(req.axi_id)};
    xlat_transfer_t transfer;
    seen.delete();
    if (req.bursts_issued == 0 || !transfer_index[req.port].exists(key)) return;
    foreach (transfer_index[req.port][key][i]) begin
      transfer = transfers[req.port][transfer_index[req.port][key][i]];
      if (transfer.cycle > req.header_cycle && transfer.cycle <= req.response_cycle)
        seen.push_back(transfer);
    end
  endfunction

  // Shadow bank writes

  function bit [15:0] window_address(int unsigned index, int unsigned offset);
    return WindowBase + 16'(index * 32 + offset);
  endfunction

  function bit [31:0] window_word(window_t window, int unsigned offset);
    case (offset)
      0: return window.in_base[31:0];
      4: return {24'b0, window.in_base[39:32]};
      8: return window.out_base[31:0];
      12: return {24'b0, window.out_base[39:32]};
      16: return {8'b0, window.partition, 2'b0, window.size, 7'b0, window.enable};
      default: return '0;
    endcase
  endfunction

  // Window after a write of one of its words with byte strobes
  function window_t stored_window(window_t window, int unsigned offset, bit [31:0] data,
                                  bit [3:0] strobe);
    bit [31:0] word = window_word(window, offset);
    for (int b = 0; b < 4; b++) if (strobe[b]) word[b*8+:8] = data[b*8+:8];
    case (offset)
      0: window.in_base[31:0] = word;
      4: window.in_base[39:32] = word[7:0];
      8: window.out_base[31:0] = word;
      12: window.out_base[39:32] = word[7:0];
      16: begin
        window.enable = word[0];
        window.size = word[13:8];
        window.partition = word[23:16];
      end
      default: ;
    endcase
    return window;
  endfunction

  function window_t make_window(bit enable, bit [PART_W-1:0] partition, int unsigned size,
                                longint unsigned in_base, longint unsigned out_base);
    window_t window = '0;
    window.enable = enable;
    window.partition = partition;
    window.size = WINDOW_SIZE_W'(size);
    window.in_base = PAGE_W'(in_base);
    window.out_base = PAGE_W'(out_base);
    return window;
  endfunction

  task write_window(int unsigned index, window_t window);
    for (int offset = 0; offset < WindowWords * 4; offset += 4)
      env.apb.write(window_address(index, offset), window_word(window, offset));
    shadow.windows[index] = window;
  endtask

  task write_window_word(int unsigned index, int unsigned offset, bit [31:0] data,
                         bit [3:0] strobe = 4'hF);
    env.apb.write(window_address(index, offset), data, strobe);
    shadow.windows[index] = stored_window(shadow.windows[index], offset, data, strobe);
  endtask

  // Disable every window that the shadow bank holds enabled
  task clear_windows();
    foreach (shadow.windows[w])
      if (shadow.windows[w].enable) write_window_word(w, 16, 32'h0);
  endtask

  task set_translate(int unsigned port, bit enable);
    env.apb.write(REG_IDENT_BASE + 16'(port * 64) + TranslateOffset, {31'b0, enable});
    shadow.translate_enable[port] = enable;
  endtask

  task write_ident(int unsigned port, ident_t ident);
    env.apb.write_ident(port, ident);
    shadow.idents[port] = ident;
  endtask

  task program_regions(region_t regions[$]);
    int unsigned written = env.regions_written;
    env.program_regions(regions);
    foreach (regions[r]) shadow.regions[r] = regions[r];
    for (int r = regions.size(); r < written; r++) begin
      shadow.regions[r].enable = 1'b0;
      shadow.regions[r].perm_read = 1'b0;
      shadow.regions[r].perm_write = 1'b0;
      shadow.regions[r].perm_atomic = 1'b0;
      shadow.regions[r].priority_level = '0;
      shadow.regions[r].partition = '0;
    end
  endtask

  task write_region(int unsigned index, region_t region);
    env.apb.write_region(index, region);
    shadow.regions[index] = region;
  endtask

  // Commit the shadow bank, telling the log model of the access
  task commit();
    bit accepted;
    env.apb.commit(accepted);
    env.log_model.on_access(REG_COMMIT, 32'h1, 4'hF, !accepted, env.apb.last_access_cycle);
    check(accepted, $sformatf("COMMIT at cycle %0d refused", env.apb.last_access_cycle));
    if (!accepted) return;
    shadow.access_cycle = env.apb.last_access_cycle;
    banks.push_back(shadow.copy());
  endtask

  // Bank that governs a translation cycle
  function int unsigned bank_at(longint unsigned cycle);
    for (int b = banks.size() - 1; b > 0; b--) if (banks[b].access_cycle < cycle) return b;
    return 0;
  endfunction

  // Translation and decision from the interface specification

  function bit well_formed(req_hdr_t hdr);
    int unsigned length = hdr.length;
    longint unsigned first_byte = hdr.addr;
    int unsigned lines = 0;
    if (length != 0) lines = (first_byte + length - 1) / LINE_BYTES - first_byte / LINE_BYTES + 1;
    case (hdr.opcode)
      OP_READ: return length >= 1 && length <= MAX_LEN && hdr.dcount == 0;
      OP_WRITE: return length >= 1 && length <= MAX_LEN && hdr.dcount == lines;
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP:
      return length inside {1, 2, 4, 8} && hdr.addr % length == 0 && hdr.dcount == 1;
      OP_ATOMIC_COMPARE:
      return length inside {2, 4, 8, 16, 32} && hdr.addr % (length / 2) == 0 && hdr.dcount == 1;
      default: return 1'b0;
    endcase
  endfunction

  function longint unsigned first_byte_of(req_hdr_t hdr, longint unsigned addr);
    if (hdr.opcode == OP_ATOMIC_COMPARE) return addr & ~longint'(hdr.length - 1);
    return addr;
  endfunction

  function xlat_outcome_t judge(int unsigned port, req_hdr_t hdr, arn_tb_xlat_bank bank);
    xlat_outcome_t result;
    ident_t ident = bank.idents[port];
    window_t window;
    region_t region;
    longint unsigned first_byte = first_byte_of(hdr, hdr.addr);
    longint unsigned start_page = first_byte / PAGE_BYTES;
    longint unsigned last_page;
    longint unsigned low_mask;
    bit straddle = (first_byte + hdr.length - 1) / PAGE_BYTES != start_page;
    int unsigned size;
    int winner = -1;
    bit grant;

    result.well_formed = well_formed(hdr);
    result.permit = 1'b0;
    result.reason = RSN_NONE;
    result.window_hit = 1'b0;
    result.window = 0;
    result.page = start_page;
    result.addr = hdr.addr;
    result.region_hit = 1'b0;
    result.region = 0;
    if (!result.well_formed) return result;

    // Lowest-indexed hitting window
    if (bank.translate_enable[port]) begin
      for (int w = 0; w < NUM_WINDOWS; w++) begin
        window = bank.windows[w];
        size = (window.size > PAGE_W) ? PAGE_W : window.size;
        low_mask = (64'h1 << size) - 1;
        if (!window.enable || window.partition != hdr.partition) continue;
        if ((start_page & ~low_mask) != (longint'(window.in_base) & ~low_mask)) continue;
        if (straddle && (start_page & low_mask) == low_mask) continue;
        result.window_hit = 1'b1;
        result.window = w;
        result.page = (longint'(window.out_base) & ~low_mask) | (start_page & low_mask);
        break;
      end
      result.addr = (result.page * PAGE_BYTES) | (hdr.addr % PAGE_BYTES);
    end
    last_page = result.page + straddle;

    // Identity, then translation, then regions
    if (hdr.source < ident.source_low || hdr.source > ident.source_high) begin
      result.reason = RSN_SOURCE;
      return result;
    end
    if (!ident.partition_mask[hdr.partition]) begin
      result.reason = RSN_PARTITION;
      return result;
    end
    if (bank.translate_enable[port] && !result.window_hit) begin
      result.reason = RSN_TRANSLATE;
      return result;
    end
    foreach (bank.regions[r]) begin
      region = bank.regions[r];
      if (!region.enable || region.base_page > region.limit_page) continue;
      if (region.base_page > last_page || region.limit_page < result.page) continue;
      if (hdr.source < region.source_low || hdr.source > region.source_high) continue;
      if (hdr.partition != region.partition) continue;
      if (winner < 0 || region.priority_level > bank.regions[winner].priority_level) winner = r;
    end
    if (winner < 0) begin
      result.reason = RSN_NO_MATCH;
      return result;
    end
    region = bank.regions[winner];
    result.region_hit = 1'b1;
    result.region = winner;
    if (region.base_page > result.page || last_page > region.limit_page) begin
      result.reason = RSN_STRADDLE;
      return result;
    end
    case (hdr.opcode)
      OP_READ: grant = region.perm_read;
      OP_WRITE: grant = region.perm_write;
      default: grant = region.perm_atomic;
    endcase
    if (!grant) begin
      result.reason = RSN_PERMISSION;
      return result;
    end
    result.permit = 1'b1;
    return result;
  endfunction

  // AR or AW bursts of a permitted request at its AXI address
  function void expected_bursts(req_hdr_t hdr, longint unsigned addr, ref xlat_burst_t bursts[$]);
    longint unsigned first_byte = first_byte_of(hdr, addr);
    longint unsigned last_byte = first_byte + hdr.length - 1;
    int unsigned lines = last_byte / LINE_BYTES - first_byte / LINE_BYTES + 1;
    int unsigned first_lines;
    bursts.delete();
    if (is_atomic(hdr.opcode)) begin
      bursts.push_back('{addr: addr, beats: 1});
    end else if (last_byte / PAGE_BYTES != first_byte / PAGE_BYTES) begin
      first_lines = (PAGE_BYTES - first_byte % PAGE_BYTES + LINE_BYTES - 1) / LINE_BYTES;
      bursts.push_back('{addr: addr, beats: first_lines});
      bursts.push_back('{addr: (first_byte / PAGE_BYTES + 1) * PAGE_BYTES,
                         beats: lines - first_lines});
    end else begin
      bursts.push_back('{addr: addr, beats: lines});
    end
  endfunction

  function bit transfers_fit(req_hdr_t hdr, longint unsigned addr, xlat_transfer_t seen[$]);
    xlat_burst_t bursts[$];
    expected_bursts(hdr, addr, bursts);
    if (seen.size() != bursts.size()) return 1'b0;
    foreach (bursts[i])
      if (seen[i].addr != bursts[i].addr || seen[i].len + 1 != bursts[i].beats) return 1'b0;
    return 1'b1;
  endfunction

  function string describe_transfers(xlat_transfer_t seen[$]);
    string text = "";
    foreach (seen[i]) text = {text, $sformatf(" 0x%0h/%0d", seen[i].addr, seen[i].len)};
    return (seen.size() == 0) ? " none" : text;
  endfunction

  function bit outcome_fits(arn_tb_request req, xlat_outcome_t outcome, xlat_transfer_t seen[$]);
    bit permitted = req.response.status inside {ST_OK, ST_FABRIC_ERROR};
    if (outcome.permit != permitted) return 1'b0;
    if (!permitted) return req.response.reason == outcome.reason;
    return transfers_fit(req.hdr, outcome.addr, seen);
  endfunction

  function bit same_outcome(xlat_outcome_t a, xlat_outcome_t b);
    if (a.permit != b.permit) return 1'b0;
    return a.permit ? a.addr == b.addr : a.reason == b.reason;
  endfunction

  // Banks a request may have read, and those whose outcome it shows
  function void matching_banks(arn_tb_request req, ref int unsigned matched[$], output bit differ,
                               output int unsigned low, output int unsigned high);
    xlat_transfer_t seen[$];
    xlat_outcome_t first;
    xlat_outcome_t outcome;
    int unsigned pinned;
    low = bank_at(req.header_cycle + TranslationStage + (req.ordinal >= 2));
    high = bank_at(req.response_cycle);
    pinned = bank_at(req.xlat_cycle);
    observed(req, seen);
    matched.delete();
    differ = 1'b0;
    for (int unsigned b = low; b <= high; b++) begin
      outcome = judge(req.port, req.hdr, banks[b]);
      if (b == low) first = outcome;
      else if (!same_outcome(first, outcome)) differ = 1'b1;

      // The credit pulse of the header flit gives the one table of the translation cycle
      if (req.xlat_pinned && b != pinned) continue;
      if (outcome_fits(req, outcome, seen)) matched.push_back(b);
    end
    if (req.xlat_pinned) begin
      low = pinned;
      high = pinned;
    end
  endfunction

  // Each request must show the outcome of one table its translation cycle may have read, and a
  // port never goes back to an older table
  task check_tables(string label, int unsigned from, output int unsigned differing);
    int unsigned floor[NUM_PORTS];
    int unsigned matched[$];
    int unsigned low;
    int unsigned high;
    int unsigned judged = 0;
    bit differ;
    arn_tb_request req;
    xlat_transfer_t seen[$];
    differing = 0;
    foreach (floor[p]) floor[p] = 0;
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded || !well_formed(req.hdr)) continue;
      matching_banks(req, matched, differ, low, high);
      judged++;
      if (differ) differing++;
      if (matched.size() == 0) begin
        observed(req, seen);
        report_error($sformatf(
                     "%s: %s answered status %0d reason %0d with AXI%s, which no table from %0d to %0d gives",
                     label, req.describe(), req.response.status, req.response.reason,
                     describe_transfers(seen), low, high));
        continue;
      end
      checks_passed++;
      check(matched[$] >= floor[req.port], $sformatf(
            "%s: %s shows table %0d at most after an earlier header of its port used table %0d",
            label, req.describe(), matched[$], floor[req.port]));
      if (matched[0] > floor[req.port]) floor[req.port] = matched[0];
    end
    $display("[%0d] %s: %0d requests judged against their tables, %0d of them under tables that decide them differently",
             env.now(), label, judged, differing);
  endtask

  // Expected responses and log entries

  function status_e denied_status(opcode_e opcode, reason_e reason);
    if (reason == RSN_NONE) return ST_OK;
    return (opcode == OP_READ && !(reason inside {[RSN_OPCODE : RSN_DCOUNT]})) ? ST_POISON :
        ST_FAULT;
  endfunction

  function log_entry_t make_entry(arn_tb_request req, reason_e reason, int region, int window,
                                  longint unsigned page);
    log_entry_t entry = '0;
    entry.rtag = req.hdr.rtag;
    entry.stream = req.hdr.stream;
    entry.reason = reason;
    entry.region_hit = region >= 0;
    entry.region = (region >= 0) ? REGION_IDX_W'(region) : '0;
    entry.length = req.hdr.length;
    entry.addr = req.hdr.addr;
    entry.opcode = req.hdr.opcode;
    entry.partition = req.hdr.partition;
    entry.source = req.hdr.source;
    entry.port = 2'(req.port);
    entry.window_hit = window >= 0;
    entry.window = (window >= 0) ? WINDOW_IDX_W'(window) : '0;
    entry.xlat_page = PAGE_W'(page);
    return entry;
  endfunction

  // Entry the log must hold for a denied outcome under a bank
  function log_entry_t outcome_entry(arn_tb_request req, xlat_outcome_t outcome,
                                     arn_tb_xlat_bank bank);
    longint unsigned page = outcome.page;
    if (bank.translate_enable[req.port] && !outcome.window_hit) page = 0;
    return make_entry(req, outcome.reason, outcome.region_hit ? int'(outcome.region) : -1,
                      outcome.window_hit ? int'(outcome.window) : -1, page);
  endfunction

  function string describe_entry(log_entry_t entry);
    return $sformatf(
        "port %0d reason %0d region %0d (hit %0d) window %0d (hit %0d) xlat_page 0x%0h addr 0x%0h op %0d len %0d src 0x%0h part 0x%0h stream %0d rtag 0x%0h reserved 0x%0h/0x%0h",
        entry.port, entry.reason, entry.region, entry.region_hit, entry.window, entry.window_hit,
        entry.xlat_page, entry.addr, entry.opcode, entry.length, entry.source, entry.partition,
        entry.stream, entry.rtag, entry.reserved_low, entry.reserved_high);
  endfunction

  // Six words of the oldest or the first-error entry, each compared with the log model
  task read_entry(bit [15:0] low_base, bit [15:0] high_base, output log_entry_t entry);
    bit [31:0] word;
    for (int k = 0; k < EntryWords; k++) begin
      test.log_read((k < 4) ? low_base + 16'(4 * k) : high_base + 16'(4 * (k - 4)), word);
      entry[k*32+:32] = word;
    end
  endtask

  // Pop every entry and compare it with the list
  task pop_expected(string label, log_entry_t expected[$]);
    bit [31:0] count;
    log_entry_t entry;
    test.log_read(LogCount, count);
    check(count == expected.size(), $sformatf("%s: LOG_COUNT %0d, expected %0d entries", label,
                                              count, expected.size()));
    foreach (expected[i]) begin
      if (i >= count) break;
      read_entry(LogEntryLow, LogEntryHigh, entry);
      check(entry == expected[i], $sformatf("%s: entry %0d is %s, expected %s", label, i,
                                            describe_entry(entry), describe_entry(expected[i])));
      test.log_write(LogPop, 32'h1);
    end
  endtask

  // Directed requests

  function void add_case(ref xlat_case_t cases[$], input string label, opcode_e opcode,
                         longint unsigned addr, int unsigned length, reason_e reason, int window,
                         longint unsigned translated, int region = -1,
                         bit [PART_W-1:0] partition = 0, bit [SRC_W-1:0] source = 12'h010);
    cases.push_back('{label: label, opcode: opcode, addr: addr, length: length,
                      partition: partition, source: source, reason: reason, window: window,
                      translated: translated, region: region});
  endfunction

  // Send one request alone and check its answer and its AR or AW transfers
  task send_case(int unsigned port, xlat_case_t item, output arn_tb_request req);
    arn_tb_flit_source source = env.sources[port];
    xlat_transfer_t seen[$];
    xlat_outcome_t outcome;
    xlat_burst_t bursts[$];
    int unsigned first = transfers[port].size();
    status_e status = denied_status(item.opcode, item.reason);
    req = source.build(item.opcode, item.addr, item.length, item.source, $urandom % 64, 1'b0,
                       item.partition, amo_e'($urandom % 8));
    req.expected_reason = item.reason;

    // Guard against a wrong line in the case table
    outcome = judge(port, req.hdr, banks[$]);
    if (outcome.reason != item.reason || outcome.window_hit != (item.window >= 0) ||
        (item.window >= 0 && (outcome.window != item.window || outcome.addr != item.translated)))
      report_error($sformatf("case \"%s\": the table gives reason %0d window %0d (hit %0d) addr 0x%0h",
                             item.label, outcome.reason, outcome.window, outcome.window_hit,
                             outcome.addr));

    source.send('{req}, 0, 0, $urandom % SLOTS_PER_FLIT);
    env.drain();
    for (int i = first; i < transfers[port].size(); i++) seen.push_back(transfers[port][i]);
    check(req.responded && req.response.status == status && req.response.reason == item.reason,
          $sformatf("port %0d, %s: answered status %0d reason %0d, expected status %0d reason %0d",
                    port, item.label, req.response.status, req.response.reason, status,
                    item.reason));
    if (item.reason == RSN_NONE) begin
      expected_bursts(req.hdr, item.translated, bursts);
      check(transfers_fit(req.hdr, item.translated, seen), $sformatf(
            "port %0d, %s: AXI%s, expected %0d bursts from 0x%0h", port, item.label,
            describe_transfers(seen), bursts.size(), item.translated));
    end else begin
      check(seen.size() == 0, $sformatf("port %0d, %s: denied request reached AXI%s", port,
                                        item.label, describe_transfers(seen)));
    end
    $display("[%0d] port %0d, %s: status %0d reason %0d, AXI%s", env.now(), port, item.label,
             req.response.status, req.response.reason, describe_transfers(seen));
  endtask

  // Send the cases one at a time on a port, then check the entries of the denied ones
  task run_cases(int unsigned port, xlat_case_t cases[$], bit translating);
    arn_tb_request req;
    log_entry_t expected[$];
    longint unsigned page;
    test.log_write(LogClear, 32'h1);
    foreach (cases[i]) begin
      send_case(port, cases[i], req);
      if (cases[i].reason == RSN_NONE) continue;
      if (cases[i].reason inside {[RSN_OPCODE : RSN_DCOUNT]}) page = 0;
      else if (!translating) page = first_byte_of(req.hdr, req.hdr.addr) / PAGE_BYTES;
      else if (cases[i].window >= 0) page = cases[i].translated / PAGE_BYTES;
      else page = 0;
      expected.push_back(make_entry(req, cases[i].reason, cases[i].region, cases[i].window, page));
    end
    env.wait_cycles(8);
    pop_expected($sformatf("port %0d", port), expected);
  endtask

  // Windows over received pages, each case of the translation rules on one of them
  task windows_table();
    region_t regions[$];
    write_window(0, make_window(0, 0, 4, 64'h500, 64'h100));
    write_window(1, make_window(1, 1, 4, 64'h520, 64'h120));
    write_window(2, make_window(1, 0, 2, 64'h548, 64'h150));
    write_window(3, make_window(1, 0, 4, 64'h540, 64'h160));
    write_window(4, make_window(1, 0, 4, 64'h580, 64'h170));
    write_window(5, make_window(1, 0, 2, 64'h584, 64'h180));
    write_window(6, make_window(1, 0, 1, 64'h5A0, 64'h190));
    write_window(7, make_window(1, 0, 1, 64'h5A2, 64'h192));
    write_window(8, make_window(1, 0, 3, 64'h5C0, 64'h1C8));
    write_window(9, make_window(1, 0, 0, 64'h5E0, 64'h1E0));
    write_window(10, make_window(1, 0, 4, 64'h6A5, 64'h1AB));
    write_window(11, make_window(1, 0, 8, 64'h80_0000_0000, 64'h200));
    write_window(12, make_window(1, 0, 8, 64'h300, 64'hFF_FFFF_FF00));
    write_window(13, make_window(0, 0, 4, 64'h600, 64'h1F0));
    write_window(14, make_window(1, 0, 4, 64'h600, 64'h1D0));
    write_window(15, make_window(1, 0, 0, 64'h640, 64'h900));
    write_window(62, make_window(1, 3, 63, 64'h12_3456_789A, 64'hA9_8765_4321));
    write_window(63, make_window(1, 2, 40, 64'hFF_0000_1234, 64'h00_FFFF_0000));

    // Sizes 41 to 62 on windows 16 to 37, each alone in its partition. Every in_base bit differs
    // from the page it must hit, so any size below 40 misses.
    for (int i = 0; i < WideSizes; i++)
      write_window(WideWindow + i, make_window(1, WidePartition + i, 41 + i,
                                               ~wide_page(i) & PageMask,
                                               wide_page(i) ^ 64'h5A_A5C3_3C00));

    // Region 7 would permit a request that skipped translation
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h100, 64'h1FF, 1, 1, 1, 1, 1));
    regions.push_back(env.make_region(64'h200, 64'h2FF, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'hFF_FFFF_FF00, 64'hFF_FFFF_FFFF, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h700, 64'h70F, 1, 1, 1, 1, 2));
    regions.push_back(env.make_region(64'h720, 64'h72F, 1, 1, 1, 1, 3));
    regions.push_back(env.make_region(64'h1D8, 64'h1D8, 1, 0, 0, 5, 0));
    regions.push_back(env.make_region(64'h500, 64'h6FF, 1, 1, 1, 1, 0));
    for (int i = 0; i < WideSizes; i++)
      regions.push_back(env.make_region(wide_page(i), wide_page(i), 1, 1, 1, 1,
                                        WidePartition + i));
    program_regions(regions);
    foreach (env.sources[p]) set_translate(p, 1'b1);
    commit();
  endtask

  // Page of the requests through the window of size 41 + i
  function longint unsigned wide_page(int unsigned i);
    return 64'h80_0000_005A | (longint'(i) << 28) | (longint'(i) << 12);
  endfunction

  function void window_cases(ref xlat_case_t cases[$]);
    longint unsigned addr;
    add_case(cases, "hit", OP_READ, 64'h541040, 64, RSN_NONE, 3, 64'h161040);
    add_case(cases, "lower index inside a larger window", OP_READ, 64'h549100, 128, RSN_NONE, 2,
             64'h151100);
    add_case(cases, "lower index around a smaller window", OP_WRITE, 64'h585200, 100, RSN_NONE, 4,
             64'h175200);
    add_case(cases, "disabled window", OP_READ, 64'h505000, 64, RSN_TRANSLATE, -1, 0);
    add_case(cases, "disabled window of lower index", OP_ATOMIC_LOAD, 64'h603080, 8, RSN_NONE, 14,
             64'h1D3080);
    add_case(cases, "partition mismatch", OP_READ, 64'h523000, 32, RSN_TRANSLATE, -1, 0);
    add_case(cases, "partition match", OP_READ, 64'h523000, 32, RSN_NONE, 1, 64'h123000, -1, 1);
    add_case(cases, "read across two windows with adjacent out_base", OP_READ, 64'h5A1F80, 256,
             RSN_TRANSLATE, -1, 0);
    add_case(cases, "write across two windows with adjacent out_base", OP_WRITE, 64'h5A1FC0, 128,
             RSN_TRANSLATE, -1, 0);
    add_case(cases, "read straddling inside a window", OP_READ, 64'h5C2F40, 256, RSN_NONE, 8,
             64'h1CAF40);
    add_case(cases, "write straddling inside a window", OP_WRITE, 64'h5C5FC0, 200, RSN_NONE, 8,
             64'h1CDFC0);
    add_case(cases, "straddle from the last page of a window", OP_READ, 64'h5C7FC0, 128,
             RSN_TRANSLATE, -1, 0);
    add_case(cases, "window of one page", OP_READ, 64'h5E0123, 64, RSN_NONE, 9, 64'h1E0123);
    add_case(cases, "atomic in a window of one page", OP_ATOMIC_SWAP, 64'h5E0808, 8, RSN_NONE, 9,
             64'h1E0808);
    add_case(cases, "straddle in a window of one page", OP_WRITE, 64'h5E0FC0, 100, RSN_TRANSLATE,
             -1, 0);
    add_case(cases, "window of 2^40 pages", OP_READ, 64'h705000, 64, RSN_NONE, 63, 64'h705000, -1,
             2);
    add_case(cases, "straddle in a window of 2^40 pages", OP_WRITE, 64'h70AFC0, 128, RSN_NONE, 63,
             64'h70AFC0, -1, 2);
    add_case(cases, "size 63 acting as 40", OP_READ, 64'h724010, 16, RSN_NONE, 62, 64'h724010, -1,
             3);
    add_case(cases, "base bits below the size set", OP_READ, 64'h6A3040, 64, RSN_NONE, 10,
             64'h1A3040);
    add_case(cases, "last page with base bits below the size set", OP_WRITE, 64'h6AF000, 64,
             RSN_NONE, 10, 64'h1AF000);
    add_case(cases, "page past a window", OP_READ, 64'h6B0000, 64, RSN_TRANSLATE, -1, 0);
    add_case(cases, "window mapping downward", OP_READ, 64'h80_0000_0042_100, 64, RSN_NONE, 11,
             64'h242100);
    add_case(cases, "read mapped upward to the top page", OP_READ, 64'h3FFF80, 128, RSN_NONE, 12,
             64'hF_FFFF_FFFF_FF80);
    add_case(cases, "write mapped upward to the top page", OP_WRITE, 64'h3FFF00, 256, RSN_NONE,
             12, 64'hF_FFFF_FFFF_FF00);
    add_case(cases, "compare mapped upward", OP_ATOMIC_COMPARE, 64'h310018, 16, RSN_NONE, 12,
             64'hF_FFFF_FFF1_0018);
    add_case(cases, "permission after translation", OP_WRITE, 64'h608000, 64, RSN_PERMISSION, 14,
             64'h1D8000, 6);
    add_case(cases, "no region after translation", OP_READ, 64'h640200, 64, RSN_NO_MATCH, 15,
             64'h900200);
    add_case(cases, "straddle after translation", OP_READ, 64'h608FC0, 128, RSN_STRADDLE, 14,
             64'h1D8FC0, 6);

    // Sizes 41 to 62 keep the whole page, so the address passes unchanged
    for (int i = 0; i < WideSizes; i++) begin
      addr = wide_page(i) * PAGE_BYTES + 64'h240;
      add_case(cases, $sformatf("size %0d acting as 40", 41 + i), (i % 2) ? OP_WRITE : OP_READ,
               addr, 64, RSN_NONE, WideWindow + i, addr, -1, WidePartition + i);
      addr = (wide_page(i) + 1) * PAGE_BYTES + 64'h80;
      add_case(cases, $sformatf("no region through size %0d", 41 + i), OP_READ, addr, 64,
               RSN_NO_MATCH, WideWindow + i, addr, -1, WidePartition + i);
    end
  endfunction

  task xlat_windows();
    xlat_case_t cases[$];
    windows_table();
    window_cases(cases);
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 4;
    end
    foreach (env.sources[p]) begin
      $display("[%0d] port %0d: %0d translation cases", env.now(), p, cases.size());
      run_cases(p, cases, 1'b1);
    end
  endtask

  // Windows over the traffic pages. A received page maps to out page OutPage + 64 * variant +
  // its offset, so every translated line belongs to one received line whatever the table. The
  // link keeps reads and writes of one received line apart, and this keeps them apart at the
  // fabric too.

  function window_t variant_window(int unsigned offset, int unsigned size, int unsigned variant,
                                   bit [PART_W-1:0] partition, bit junk);
    window_t window;
    longint unsigned low_mask = (64'h1 << size) - 1;
    window = make_window(1'b1, partition, size, InPage + offset,
                         OutPage + variant * InPages + offset);
    if (junk) begin
      window.in_base |= PAGE_W'({$urandom, $urandom} & low_mask);
      window.out_base |= PAGE_W'({$urandom, $urandom} & low_mask);
    end
    return window;
  endfunction

  function int unsigned window_variant(window_t window);
    return ((window.out_base - OutPage) / InPages) % Variants;
  endfunction

  // Windows of partition 0 over the received pages, sizes 1 to 8 pages, with the given number
  // of pages left without a window
  function void make_layout(int unsigned gap_pages);
    bit gap[InPages];
    int unsigned offset = 0;
    int unsigned size;
    int unsigned indices[$];
    bit clear;
    foreach (gap[o]) gap[o] = 1'b0;
    for (int g = 0; g < gap_pages; g++) begin
      do offset = $urandom % InPages; while (gap[offset]);
      gap[offset] = 1'b1;
    end
    layout.delete();
    offset = 0;
    while (offset < InPages) begin
      if (gap[offset]) begin
        offset++;
        continue;
      end
      size = $urandom % (MaxLayoutSize + 1);
      do begin
        clear = offset % (1 << size) == 0 && offset + (1 << size) <= InPages;
        for (int o = offset; clear && o < offset + (1 << size); o++) if (gap[o]) clear = 1'b0;
        if (!clear) size--;
      end while (!clear);
      layout.push_back(variant_window(offset, size, $urandom % Variants, 0, chance(30)));
      offset += 1 << size;
    end
    for (int w = 0; w < NUM_WINDOWS; w++) indices.push_back(w);
    indices.shuffle();
    layout_index.delete();
    foreach (layout[i]) layout_index.push_back(indices[i]);
  endfunction

  task program_layout();
    int unsigned pages = 0;
    clear_windows();
    foreach (layout[i]) begin
      write_window(layout_index[i], layout[i]);
      pages += 1 << layout[i].size;
    end
    $display("[%0d] %0d windows cover %0d of %0d received pages", env.now(), layout.size(), pages,
             InPages);
  endtask

  // Move every window of the layout to another variant
  task move_layout();
    int unsigned variant;
    foreach (layout[i]) begin
      do variant = $urandom % Variants; while (variant == window_variant(layout[i]));
      layout[i].out_base = PAGE_W'(OutPage + variant * InPages +
                                   (layout[i].out_base - OutPage) % InPages);
      write_window_word(layout_index[i], 8, layout[i].out_base[31:0]);
    end
  endtask

  // Commit tests

  task xlat_commit();
    int unsigned from;
    int unsigned differing;
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 30;
    end
    from = env.sb.history.size();
    commit_churn();
    commit_sweep();
    translate_toggle();
    commit_latency();
    env.drain();
    check_tables("xlat_commit", from, differing);
    check(differing != 0, "no request was in flight across a commit that changed its outcome");
  endtask

  // Regions over the out pages and the received pages, some of them churned
  function void churn_regions(ref region_t regions[$]);
    longint unsigned half = OutPage + Variants / 2 * InPages;
    longint unsigned top = OutPage + Variants * InPages - 1;
    regions.delete();
    regions.push_back(env.make_region(OutPage, half - 1, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(half, top, 1, 0, 0, 1, 0));
    regions.push_back(env.make_region(OutPage, top, 1, 1, 1, 1, 1));
    regions.push_back(env.make_region(InPage, InPage + InPages - 1, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(InPage, InPage + InPages - 1, 1, 1, 1, 1, 1));
    regions.push_back(env.make_region(InPage + 16, InPage + 31, 1, 0, 0, 3, 0));
    regions.push_back(env.make_region(OutPage + 100 * InPages, OutPage + 300 * InPages, 0, 1, 0,
                                      2, 0));
    regions.push_back(env.make_region(OutPage + 700 * InPages, OutPage + 900 * InPages, 1, 1, 1,
                                      4, 0, 12'h000, 12'h100));
  endfunction

  // One random change of windows, identities, enables or regions, then a commit
  task churn_once(ref region_t regions[$]);
    window_t window;
    ident_t ident;
    int unsigned size;
    int unsigned port;
    int unsigned index;
    repeat (random_range(1, 4)) begin
      size = $urandom % 7;
      window = variant_window(($urandom % InPages) & ~((1 << size) - 1), size, $urandom % Variants,
                              chance(80) ? 8'd0 : 8'd1, chance(40));
      window.enable = chance(85);
      write_window($urandom % NUM_WINDOWS, window);
    end
    if (chance(30)) begin
      port = $urandom % NUM_PORTS;
      ident = shadow.idents[port];
      ident.source_high = chance(50) ? 12'hFFF : 12'h7FF;
      ident.partition_mask[1] = chance(70);
      write_ident(port, ident);
    end
    if (chance(25)) begin
      port = $urandom % NUM_PORTS;
      set_translate(port, !shadow.translate_enable[port]);
    end
    if (chance(40)) begin
      index = 5 + $urandom % 3;
      regions[index].perm_read = chance(50);
      regions[index].perm_write = chance(50);
      regions[index].perm_atomic = chance(50);
      regions[index].priority_level = $urandom % 5;
      write_region(index, regions[index]);
    end
    commit();
  endtask

  // Windows, identities, enables and regions rewritten under random traffic on every port
  task commit_churn();
    region_t regions[$];
    int unsigned commits = 0;
    bit done = 1'b0;
    $display("[%0d] tables rewritten and committed under traffic", env.now());
    make_layout(GapPages);
    program_layout();
    for (int i = 0; i < 4; i++) begin
      window_t window = variant_window(8 * i, 3, $urandom % Variants, 8'd1, 1'b0);
      write_window(NUM_WINDOWS - 1 - i, window);
    end
    churn_regions(regions);
    program_regions(regions);
    foreach (env.sources[p]) set_translate(p, 1'b1);
    commit();

    env.set_backpressure(80);
    foreach (env.sources[p]) begin
      env.sources[p].sources = '{12'h010, 12'h011, 12'h123, 12'h800};
      env.sources[p].partitions = '{8'd0, 8'd1};
      env.sources[p].num_streams = 8;
      env.sources[p].unordered_percent = 15;
      env.sources[p].malformed_weight = 4;
      env.sources[p].straddle_percent = 10;
      env.sources[p].idle_percent = 10;
      env.memories[p].error_percent = 3;
    end
    fork
      begin
        test.run_traffic(1000, test.all_ports);
        done = 1'b1;
      end
      while (!done) begin
        env.wait_cycles(random_range(150, 350));
        if (done) break;
        churn_once(regions);
        commits++;
      end
    join
    env.drain();
    $display("[%0d] %0d commits under traffic", env.now(), commits);
    check(commits >= 5, $sformatf("only %0d commits fell within the traffic", commits));
    foreach (env.sources[p]) begin
      env.sources[p].straddle_percent = 0;
      env.sources[p].idle_percent = 0;
      env.sources[p].malformed_weight = 5;
      env.memories[p].error_percent = 0;
    end
    env.set_backpressure(100);
  endtask

  // Sample COMMIT_DONE until the requests are answered and it has been seen set
  task poll_commit_done(arn_tb_request requests[$], ref xlat_sample_t samples[$]);
    bit [31:0] value;
    bit answered;
    bit seen = 1'b0;
    samples.delete();
    for (int i = 0; i < 100; i++) begin
      env.apb.read(REG_IRQ_STATUS, value);
      samples.push_back('{setup: env.apb.last_access_cycle - 1, value: value[IRQ_COMMIT_DONE]});
      seen |= value[IRQ_COMMIT_DONE];
      answered = 1'b1;
      foreach (requests[r]) if (!requests[r].responded) answered = 1'b0;
      if (answered && seen) return;
    end
  endtask

  // Read the old table in or before the COMMIT access cycle and the new one after it. The
  // windows load at the edge that ends the access cycle, so the access cycle itself is old.
  function bit old_table(longint unsigned translation, longint unsigned access);
    return translation <= access;
  endfunction

  // Translation cycle at zero load, one cycle later for the third and fourth headers
  function longint unsigned translation_cycle(longint unsigned handshake, int unsigned ordinal);
    return handshake + TranslationStage + (ordinal >= 2);
  endfunction

  // COMMIT in each cycle around the translation cycle of a lone read, or of a third header. The
  // two tables move its window, the region behind it and the range of port 0 together. The probe
  // source lies in the range of the table it must read only, so a request that took its window
  // from one table and its identity or regions from the other is denied.
  task commit_sweep();
    arn_tb_flit_source source = env.sources[0];
    region_t regions[$];
    ident_t idents[2];
    arn_tb_request probe;
    arn_tb_request group[$];
    arn_tb_xlat_bank old_bank;
    arn_tb_xlat_bank new_bank;
    xlat_sample_t samples[$];
    xlat_transfer_t seen[$];
    xlat_outcome_t old_outcome;
    xlat_outcome_t new_outcome;
    xlat_outcome_t expected;
    xlat_outcome_t other;
    longint unsigned out_pages[2] = '{64'h2000, 64'h2100};
    bit [SRC_W-1:0] probe_sources[2] = '{12'h010, 12'h020};
    bit [SRC_W-1:0] shared_source = 12'h018;
    longint unsigned handshake;
    longint unsigned translation;
    longint unsigned access;
    longint unsigned last_old;
    longint unsigned bound;
    longint unsigned expected_addr;
    longint unsigned first_set;
    int unsigned current = 0;
    int unsigned expected_table;
    int unsigned first;
    int unsigned old_samples;
    int unsigned old_requests;
    int offset;
    bit second_pair;
    bit old_used;
    string seen_table;
    bit covered[2][int];
    $display("[%0d] COMMIT around the translation cycle of a lone header and of a third header",
             env.now());

    // Set up table 0 on port 0
    clear_windows();
    write_window(0, make_window(1, 0, 0, 64'h300, out_pages[0]));
    write_window(1, make_window(1, 0, 0, 64'h310, 64'h2200));
    regions.push_back(env.make_region(out_pages[0], out_pages[0], 1, 0, 0, 1, 0));
    regions.push_back(env.make_region(64'h2200, 64'h2200, 1, 1, 1, 1, 0));
    program_regions(regions);
    foreach (idents[t]) idents[t] = banks[0].idents[0];
    idents[0].source_low = probe_sources[0];
    idents[0].source_high = shared_source;
    idents[1].source_low = shared_source;
    idents[1].source_high = probe_sources[1];
    write_ident(0, idents[0]);
    foreach (env.sources[p]) set_translate(p, 1'b1);
    commit();
    env.drain();
    env.wait_cycles(IdleDoneLag + 4);

    for (int round = 0; round < 28; round++) begin
      offset = round % 7 - 3;
      second_pair = round >= 14;

      // Load the other table into the shadow bank
      write_window_word(0, 8, out_pages[1-current][31:0]);
      regions[0] = env.make_region(out_pages[1-current], out_pages[1-current], 1, 0, 0, 1, 0);
      write_region(0, regions[0]);
      env.apb.write(REG_IDENT_BASE, {4'b0, idents[1-current].source_high, 4'b0,
                                     idents[1-current].source_low});
      shadow.idents[0] = idents[1-current];

      // Place the header flit and the COMMIT access cycle
      handshake = env.now() + 12;
      translation = translation_cycle(handshake, second_pair ? 2 : 0);
      access = translation + longint'(offset);
      old_used = old_table(translation, access);
      expected_table = old_used ? current : 1 - current;
      group.delete();
      if (second_pair) begin
        group.push_back(source.build(OP_READ, 64'h310000 + round * 64'h80, 64, shared_source, 2));
        group.push_back(source.build(OP_READ, 64'h310040 + round * 64'h80, 32, shared_source, 3));
      end
      probe = source.build(OP_READ, 64'h300000 + round * 64'h80, 64, probe_sources[expected_table],
                           1);
      probe.expected_reason = RSN_NONE;
      group.push_back(probe);
      first = transfers[0].size();
      source.hold_until = handshake;
      source.send(group, 0, 0, second_pair ? 0 : round % SLOTS_PER_FLIT);
      test.wait_until(access - 3);
      commit();
      check(env.apb.last_access_cycle == access, $sformatf(
            "round %0d: COMMIT access in cycle %0d, wanted %0d", round, env.apb.last_access_cycle,
            access));
      poll_commit_done(group, samples);
      env.drain();
      source.hold_until = 0;
      check(probe.header_cycle == handshake, $sformatf(
            "round %0d: header flit taken in cycle %0d, wanted %0d", round, probe.header_cycle,
            handshake));

      // Check the page of every AR on the two probe pages
      expected_addr = out_pages[expected_table] * PAGE_BYTES + probe.hdr.addr % PAGE_BYTES;
      for (int i = first; i < transfers[0].size(); i++)
        if (transfers[0][i].addr / PAGE_BYTES inside {out_pages[0], out_pages[1]})
          check(transfers[0][i].addr == expected_addr, $sformatf(
                "round %0d: COMMIT %0d cycles after the translation cycle, AR at 0x%0h, expected 0x%0h from the %s table",
                round, offset, transfers[0][i].addr, expected_addr, old_used ? "old" : "new"));

      // Name the table whose outcome the probe shows
      old_bank = banks[banks.size()-2];
      new_bank = banks[$];
      old_outcome = judge(0, probe.hdr, old_bank);
      new_outcome = judge(0, probe.hdr, new_bank);
      expected = old_used ? old_outcome : new_outcome;
      other = old_used ? new_outcome : old_outcome;
      check(expected.permit && expected.addr == expected_addr && !other.permit, $sformatf(
            "round %0d: the tables do not permit the probe at 0x%0h under the %s table alone",
            round, expected_addr, old_used ? "old" : "new"));
      observed(probe, seen);
      if (outcome_fits(probe, old_outcome, seen)) seen_table = "old";
      else if (outcome_fits(probe, new_outcome, seen)) seen_table = "new";
      else seen_table = "neither";
      check(probe.responded && seen_table == (old_used ? "old" : "new"), $sformatf(
            "round %0d: COMMIT %0d cycles after the translation cycle, probe answered status %0d reason %0d with AXI%s, which is the %s table, expected the %s table",
            round, offset, probe.response.status, probe.response.reason, describe_transfers(seen),
            seen_table, old_used ? "old" : "new"));

      // COMMIT_DONE clear until the last old-epoch response has left
      old_requests = 0;
      last_old = 0;
      foreach (group[i])
        if (old_table(translation_cycle(group[i].header_cycle, group[i].ordinal), access)) begin
          old_requests++;
          if (group[i].response_cycle > last_old) last_old = group[i].response_cycle;
        end
      bound = (old_requests != 0) ? last_old + DoneLag : access + IdleDoneLag;
      first_set = 0;
      old_samples = 0;
      foreach (samples[i]) begin
        if (old_requests != 0 && samples[i].setup <= last_old) begin
          old_samples++;
          check(!samples[i].value, $sformatf(
                "round %0d: COMMIT_DONE set in cycle %0d, the last old-epoch response left in cycle %0d",
                round, samples[i].setup, last_old));
        end
        if (samples[i].value && first_set == 0) first_set = samples[i].setup;
      end
      check(old_requests == 0 || old_samples != 0, $sformatf(
            "round %0d: no read of COMMIT_DONE before the last old-epoch response in cycle %0d",
            round, last_old));

      // Allow one read interval past the bound, because COMMIT_DONE is sampled every third cycle
      check(first_set != 0 && first_set <= bound + 3, $sformatf(
            "round %0d: COMMIT_DONE first read set in cycle %0d, due by cycle %0d", round,
            first_set, bound));
      covered[second_pair][offset] = 1'b1;
      $display("[%0d] round %0d: %s, COMMIT %0d cycles after the translation cycle, %s table expected, %s table seen, %0d old-epoch requests, COMMIT_DONE read clear %0d times before cycle %0d and set from cycle %0d (due by %0d)",
               env.now(), round, second_pair ? "third header" : "lone header", offset,
               old_used ? "old" : "new", seen_table, old_requests, old_samples, last_old,
               first_set, bound);
      current = 1 - current;
    end
    for (int pair = 0; pair < 2; pair++)
      for (int d = -3; d <= 3; d++)
        check(covered[pair].exists(d), $sformatf(
              "no COMMIT %0d cycles after the translation cycle of a %s", d,
              pair ? "third header" : "lone header"));
  endtask

  // Translation turned on and then off by commits under traffic on every port
  task translate_toggle();
    region_t regions[$];
    arn_tb_request req;
    int unsigned from = env.sb.history.size();
    int unsigned translated[NUM_PORTS];
    int unsigned passed[NUM_PORTS];
    int unsigned matched[$];
    int unsigned low;
    int unsigned high;
    int unsigned total;
    int unsigned toggles[$];
    int unsigned edge_requests[2][NUM_PORTS];
    longint unsigned edge_cycle;
    string direction[2] = '{"on", "off"};
    bit differ;
    bit all_on;
    bit all_off;
    $display("[%0d] translation turned on and off under traffic", env.now());
    make_layout(GapPages);
    program_layout();
    regions.push_back(env.make_region(OutPage, OutPage + Variants * InPages - 1, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(InPage, InPage + InPages - 1, 1, 1, 1, 1, 0));
    program_regions(regions);
    foreach (env.sources[p]) begin
      set_translate(p, 1'b0);
      write_ident(p, banks[0].idents[p]);
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012};
      env.sources[p].partitions = '{8'd0};
      env.sources[p].malformed_weight = 0;
      env.sources[p].straddle_percent = 10;
      translated[p] = 0;
      passed[p] = 0;
    end
    commit();
    env.set_backpressure(85);

    fork
      test.run_traffic(600, test.all_ports);
      begin
        total = env.sb.history.size();
        while (env.sb.history.size() < total + NUM_PORTS * 200) env.wait_cycles(5);
        foreach (env.sources[p]) set_translate(p, 1'b1);
        commit();
        toggles.push_back(banks.size() - 1);
        $display("[%0d] translation turned on", env.now());
        while (env.sb.history.size() < total + NUM_PORTS * 400) env.wait_cycles(5);
        foreach (env.sources[p]) set_translate(p, 1'b0);
        commit();
        toggles.push_back(banks.size() - 1);
        $display("[%0d] translation turned off", env.now());
      end
    join
    env.drain();

    // Sort the requests by whether the tables they match translate
    foreach (edge_requests[t, p]) edge_requests[t][p] = 0;
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded || !well_formed(req.hdr)) continue;
      edge_cycle = translation_cycle(req.header_cycle, req.ordinal);
      foreach (toggles[t])
        if (edge_cycle == banks[toggles[t]].access_cycle + 1) edge_requests[t][req.port]++;
      matching_banks(req, matched, differ, low, high);
      if (matched.size() == 0) continue;
      all_on = 1'b1;
      all_off = 1'b1;
      foreach (matched[m])
        if (banks[matched[m]].translate_enable[req.port]) all_off = 1'b0;
        else all_on = 1'b0;
      if (all_on) translated[req.port]++;
      if (all_off) passed[req.port]++;
    end
    foreach (env.sources[p]) begin
      $display("port %0d: %0d requests translated, %0d passed unchanged", p, translated[p],
               passed[p]);
      check(translated[p] != 0 && passed[p] != 0, $sformatf(
            "port %0d: %0d requests translated and %0d passed unchanged", p, translated[p],
            passed[p]));
    end

    // Require headers in the first translation cycle after each toggle, where an enable that
    // loads one edge late would pass an untranslated address to the new regions
    foreach (toggles[t]) begin
      total = 0;
      foreach (env.sources[p]) total += edge_requests[t][p];
      $display("translation turned %s: %0d requests in the first translation cycle after the COMMIT access (ports %0d %0d %0d %0d)",
               direction[t], total, edge_requests[t][0], edge_requests[t][1],
               edge_requests[t][2], edge_requests[t][3]);
      check(total != 0, $sformatf(
            "no request in the first translation cycle after the COMMIT that turned translation %s",
            direction[t]));
    end
    env.set_backpressure(100);
    foreach (env.sources[p]) env.sources[p].straddle_percent = 0;
  endtask

  // A burst of reads at two headers per cycle with a COMMIT that moves every window in its
  // middle
  task commit_latency();
    arn_tb_flit_source source = env.sources[0];
    region_t regions[$];
    arn_tb_request reads[$];
    arn_tb_request group[$];
    arn_tb_request req;
    longint unsigned access;
    int unsigned matched[$];
    int unsigned low;
    int unsigned high;
    int unsigned new_bank;
    int first_new;
    int lag;
    int worst = 0;
    bit differ;
    bit uses_new;
    $display("[%0d] commit latency under a burst of translated reads", env.now());
    make_layout(0);
    program_layout();
    regions.push_back(env.make_region(OutPage, OutPage + Variants * InPages - 1, 1, 1, 1, 1, 0));
    program_regions(regions);
    set_translate(0, 1'b1);
    commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 3;

    for (int round = 0; round < 4; round++) begin
      move_layout();
      reads.delete();
      for (int f = 0; f < 48; f++) begin
        group.delete();
        for (int s = 0; s < 2; s++) begin
          group.push_back(source.build(OP_READ, (InPage + $urandom % InPages) * PAGE_BYTES +
                                       (f * 2 + s) % 64 * 64'h40, 64, 12'h010, $urandom % 16));
          group[$].timing_slack = 0;
          reads.push_back(group[$]);
        end
        source.send(group);
      end
      while (reads[0].header_cycle == 0) env.wait_cycles(1);
      test.wait_until(reads[0].header_cycle + 20 + round);
      commit();
      access = env.apb.last_access_cycle;
      new_bank = banks.size() - 1;
      env.drain();

      // Table of each read from its AR, in header order
      first_new = -1;
      foreach (reads[i]) begin
        req = reads[i];
        matching_banks(req, matched, differ, low, high);
        uses_new = matched.size() != 0 && matched[0] == new_bank;
        check(matched.size() == 1, $sformatf("round %0d: %s matches %0d tables", round,
                                             req.describe(), matched.size()));
        if (req.header_cycle >= access)
          check(uses_new, $sformatf(
                "round %0d: %s accepted in cycle %0d used the table before the COMMIT access in cycle %0d",
                round, req.describe(), req.header_cycle, access));
        if (first_new >= 0)
          check(uses_new, $sformatf("round %0d: %s used the old table after a header that used the new one",
                                    round, req.describe()));
        if (uses_new && first_new < 0) first_new = i;
      end
      if (first_new <= 0) begin
        report_error($sformatf("round %0d: the burst did not straddle the commit", round));
        continue;
      end
      lag = int'(reads[first_new].header_cycle + DecisionStage + (reads[first_new].ordinal >= 2)) -
          int'(access);
      if (lag > worst) worst = lag;
      $display("[%0d] round %0d: COMMIT access in cycle %0d, first header under the new table accepted in cycle %0d and decided %0d cycles after the access",
               env.now(), round, access, reads[first_new].header_cycle, lag);
      check(lag <= CommitLatencyTarget, $sformatf(
            "round %0d: first decision under the new table %0d cycles after the COMMIT access",
            round, lag));
    end
    $display("commit latency with translation: at most %0d cycles (target %0d)", worst,
             CommitLatencyTarget);
  endtask

  // Latency with translation on

  task xlat_latency();
    region_t regions[$];

    // Every window enabled, each on its own page
    for (int w = 0; w < NUM_WINDOWS; w++)
      write_window(w, make_window(1, 0, 0, 64'h3000 + w, (w == 62) ? 64'h900 : 64'h100 + w));
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0));
    regions.push_back(env.make_region(64'h120, 64'h12F, 1, 0, 0, 2, 0));
    program_regions(regions);
    foreach (env.sources[p]) set_translate(p, 1'b1);
    commit();
    foreach (env.memories[p]) begin
      env.memories[p].latency_min = 4;
      env.memories[p].latency_mean = 0;
    end
    env.wait_cycles(20);
    foreach (env.sources[p]) port_latency(p);
  endtask

  // First AR or AW of a lone request, with its address and cycles from the header flit
  task lone_axi(int unsigned port, arn_tb_request req, int unsigned first, longint unsigned addr,
                string label, int unsigned budget);
    int unsigned figure;
    xlat_transfer_t seen[$];
    for (int i = first; i < transfers[port].size(); i++) seen.push_back(transfers[port][i]);
    if (seen.size() == 0) begin
      report_error($sformatf("port %0d, %s: no AR or AW", port, label));
      return;
    end
    figure = seen[0].valid_cycle - req.header_cycle;
    $display("latency: port %0d, %s, flit to %s valid %0d cycles at 0x%0h", port, label,
             seen[0].write ? "AW" : "AR", figure, seen[0].addr);
    check(seen[0].write == req.uses_aw() && seen[0].addr == addr, $sformatf(
          "port %0d, %s: first transfer %s at 0x%0h, expected %s at 0x%0h", port, label,
          seen[0].write ? "AW" : "AR", seen[0].addr, req.uses_aw() ? "AW" : "AR", addr));
    check(figure <= budget && figure <= AxiValidTarget, $sformatf(
          "port %0d, %s: %0d cycles to valid (stage budget %0d, target %0d)", port, label, figure,
          budget, AxiValidTarget));
  endtask

  task fault_latency(int unsigned port, arn_tb_request req, string label, int unsigned budget);
    int unsigned figure = req.response_valid_cycle - req.header_cycle;
    $display("latency: port %0d, %s, flit to response valid %0d cycles, reason %0d", port, label,
             figure, req.response.reason);
    check(req.responded && req.response.reason == req.expected_reason, $sformatf(
          "port %0d, %s: reason %0d, expected %0d", port, label, req.response.reason,
          req.expected_reason));
    check(figure <= budget && figure <= FaultTarget, $sformatf(
          "port %0d, %s: %0d cycles to response (stage budget %0d, target %0d)", port, label,
          figure, budget, FaultTarget));
  endtask

  function arn_tb_request latency_fault(arn_tb_flit_source source, int unsigned kind,
                                        int unsigned index, bit [STREAM_W-1:0] stream);
    arn_tb_request req;
    case (kind)
      0: begin
        req = source.build(OP_READ, 64'h5000000 + index * 64'h1000, 64, 12'h010, stream);
        req.expected_reason = RSN_TRANSLATE;
      end
      1: begin
        req = source.build(OP_WRITE, 64'h5000080 + index * 64'h1000, 64, 12'h010, stream);
        req.expected_reason = RSN_TRANSLATE;
      end
      2: begin
        req = source.build(OP_READ, 64'h303E000 + index * 64'h80, 64, 12'h010, stream);
        req.expected_reason = RSN_NO_MATCH;
      end
      default: begin
        req = source.build(OP_WRITE, 64'h3020000 + index * 64'h80, 64, 12'h010, stream);
        req.expected_reason = RSN_PERMISSION;
      end
    endcase
    return req;
  endfunction

  task port_latency(int unsigned port);
    arn_tb_flit_source source = env.sources[port];
    arn_tb_request req;
    arn_tb_request group[$];
    int unsigned first;
    int unsigned window;
    string kinds[4] = '{"TRANSLATE read", "TRANSLATE write", "NO_MATCH read", "PERMISSION write"};

    // Lone permitted requests, through windows 63, 0, 31 and 17
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      window = (slot == 0) ? 63 : (slot == 1) ? 0 : (slot == 2) ? 31 : 17;
      req = source.build(OP_READ, (64'h3000 + window) * PAGE_BYTES + slot * 64'h100, 64);
      req.expected_reason = RSN_NONE;
      first = transfers[port].size();
      source.send('{req}, 0, 0, slot);
      env.drain();
      lone_axi(port, req, first, (64'h100 + window) * PAGE_BYTES + slot * 64'h100,
               $sformatf("lone READ in slot %0d", slot), FirstPairAxiValid);
      req = source.build(OP_WRITE, (64'h3000 + window) * PAGE_BYTES + 64'h800 + slot * 64'h100,
                         64);
      req.expected_reason = RSN_NONE;
      first = transfers[port].size();
      source.send('{req}, 0, 0, slot);
      env.drain();
      lone_axi(port, req, first, (64'h100 + window) * PAGE_BYTES + 64'h800 + slot * 64'h100,
               $sformatf("lone WRITE in slot %0d", slot), FirstPairAxiValid);
    end

    // Permitted read in slot 2 or 3 behind writes denied for translation
    for (int slot = 2; slot < SLOTS_PER_FLIT; slot++) begin
      group.delete();
      for (int s = 0; s < slot; s++) begin
        group.push_back(source.build(OP_WRITE, 64'h6000000 + s * 64'h1000, 64, 12'h010, 8 + s));
        group[$].expected_reason = RSN_TRANSLATE;
      end
      req = source.build(OP_READ, 64'h3005000 + slot * 64'h100, 64, 12'h010, 12);
      req.expected_reason = RSN_NONE;
      group.push_back(req);
      first = transfers[port].size();
      source.send(group);
      env.drain();
      lone_axi(port, req, first, 64'h105000 + slot * 64'h100,
               $sformatf("READ in slot %0d behind TRANSLATE writes", slot), AxiValidTarget);
    end

    // Faults alone in each slot, then as third and fourth header behind reads of other streams
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++)
      for (int kind = 0; kind < 4; kind++) begin
        req = latency_fault(source, kind, slot * 4 + kind, 20 + kind);
        source.send('{req}, 0, 0, slot);
        env.drain();
        fault_latency(port, req, $sformatf("lone %s in slot %0d", kinds[kind], slot),
                      FirstPairFaultValid);
      end
    for (int slot = 2; slot < SLOTS_PER_FLIT; slot++)
      for (int kind = 0; kind < 4; kind++) begin
        group.delete();
        group.push_back(source.build(OP_READ, 64'h3001000 + kind * 64'h80, 64, 12'h010, 30));
        group.push_back(source.build(OP_READ, 64'h3002000 + kind * 64'h80, 64, 12'h010, 31));
        if (slot == 3) begin
          group.push_back(source.build(OP_READ, 64'h3003000 + kind * 64'h80, 64, 12'h010, 32));
        end
        req = latency_fault(source, kind, 16 + slot * 4 + kind, 40 + kind);
        group.push_back(req);
        source.send(group);
        env.drain();
        fault_latency(port, req, $sformatf("%s in slot %0d behind reads", kinds[kind], slot),
                      FirstPairFaultValid + 1);
      end
  endtask

  // Throughput and flood with translation

  // Throughput mix over the received pages, the sources above 0xBFF denied by identity and the
  // pages without a window denied TRANSLATE
  task throughput_setup(bit ports[NUM_PORTS]);
    region_t regions[$];
    ident_t ident;
    make_layout(GapPages);
    program_layout();
    regions.push_back(env.make_region(OutPage, OutPage + Variants * InPages - 1, 1, 1, 1, 1, 0,
                                      12'h000, 12'hBFF));
    program_regions(regions);
    ident = '0;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    foreach (env.sources[p]) begin
      write_ident(p, ident);
      set_translate(p, 1'b1);
    end
    commit();

    env.set_backpressure(80);
    foreach (env.sources[p]) begin
      if (!ports[p]) continue;
      env.sources[p].sources = '{12'h010, 12'h011, 12'h012, 12'h013, 12'h014, 12'h015, 12'h016,
                                 12'h017, 12'h018, 12'hC00};
      env.sources[p].read_weight = 33;
      env.sources[p].write_weight = 33;
      env.sources[p].atomic_weight = 34;
      env.sources[p].malformed_weight = 0;
      env.sources[p].long_percent = 100;
      env.sources[p].gap_percent = 0;
      env.sources[p].idle_percent = 0;
      env.sources[p].num_streams = 16;
      env.sources[p].max_outstanding = 4000;
      env.sources[p].rate_hundredths = OfferedHundredths;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 398;
      env.sinks[p].ready_percent = OfferedHundredths;
    end
  endtask

  // Share of offered load that a port sustained, reported and checked
  function void check_sustained(int unsigned port, int unsigned cycles);
    real offered = real'(env.sources[port].wanted_cycles) / cycles;
    real accepted = real'(env.sources[port].measured_flits) / cycles;
    real sustained = (env.sources[port].wanted_cycles == 0) ? 0.0 :
        real'(env.sources[port].measured_flits) / real'(env.sources[port].wanted_cycles);
    $display("port %0d: offered %.3f flits/cycle, accepted %.3f flits/cycle, %.2f%% of offered load sustained",
             port, offered, accepted, 100.0 * sustained);
    check(sustained >= 0.97, $sformatf("port %0d sustained %.2f%% of offered load, below 97%%",
                                       port, 100.0 * sustained));
    check(offered >= 0.8, $sformatf("port %0d offered only %.3f flits/cycle", port, offered));
  endfunction

  // Move the windows and commit at the fixed interval until the run ends
  task moving_commits(longint unsigned start, int unsigned cycles);
    for (int block = 1; block <= cycles / CommitInterval; block++) begin
      test.wait_until(start + block * CommitInterval);
      if (block % 2 == 0) env.report_progress(name);
      if (block * CommitInterval < cycles) begin
        move_layout();
        commit();
      end
    end
  endtask

  task xlat_throughput();
    longint unsigned start;
    int unsigned from;
    int unsigned differing;
    int unsigned answered[NUM_PORTS];
    int unsigned violating[NUM_PORTS];
    int unsigned translate[NUM_PORTS];
    arn_tb_request req;
    real share;
    throughput_setup(test.all_ports);
    from = env.sb.history.size();

    // Offer the mix on every port while the windows move
    start = env.now();
    foreach (env.sources[p]) env.sources[p].start_measure();
    env.traffic(32'hFFFF_FFFF, test.all_ports);
    moving_commits(start, ThroughputCycles);
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b0;
      env.sources[p].stop_traffic = 1'b1;
    end
    foreach (env.sources[p]) check_sustained(p, ThroughputCycles);
    env.drain();

    // Check the share of violations and that TRANSLATE was among them
    foreach (answered[p]) begin
      answered[p] = 0;
      violating[p] = 0;
      translate[p] = 0;
    end
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded) continue;
      answered[req.port]++;
      if (req.response.status inside {ST_POISON, ST_FAULT}) violating[req.port]++;
      if (req.response.reason == RSN_TRANSLATE) translate[req.port]++;
    end
    foreach (answered[p]) begin
      share = (answered[p] == 0) ? 0.0 : real'(violating[p]) / answered[p];
      $display("port %0d: %0d requests answered, %.1f%% violating, %0d denied TRANSLATE", p,
               answered[p], 100.0 * share, translate[p]);
      check(share >= 0.15 && share <= 0.25, $sformatf(
            "port %0d: %.1f%% of requests violating, the mix should give about 20%%", p,
            100.0 * share));
      check(translate[p] != 0, $sformatf("port %0d: no request denied TRANSLATE", p));
    end
    check_tables("xlat_throughput", from, differing);
  endtask

  // Violations that miss every window: one-line reads and atomics, no request data on the reads
  // and no response data on the atomics
  function arn_tb_request translate_miss(arn_tb_flit_source source, bit read);
    longint unsigned page = 64'h7000 + $urandom % 256;
    int unsigned size = 1 << ($urandom % 4);
    bit [SRC_W-1:0] tenant = 12'h010 + 12'($urandom % 16);
    bit [STREAM_W-1:0] stream = $urandom % 64;
    arn_tb_request req;
    if (read)
      req = source.build(OP_READ, page * PAGE_BYTES + ($urandom % 32) * LINE_BYTES +
                         $urandom % 64, random_range(1, 64), tenant, stream);
    else
      req = source.build(opcode_e'(random_range(OP_ATOMIC_STORE, OP_ATOMIC_SWAP)), page *
                         PAGE_BYTES + ($urandom % (PAGE_BYTES / size)) * size, size, tenant,
                         stream, 1'b0, 8'h00, amo_e'($urandom % 8));
    req.expected_reason = RSN_TRANSLATE;
    return req;
  endfunction

  task translate_flood(int unsigned port, longint unsigned stop_cycle);
    arn_tb_flit_source source = env.sources[port];
    arn_tb_request group[$];
    while (env.now() < stop_cycle && !flood_stop) begin
      source.release_completed();
      if (source.queue.size() < 2) begin
        group.delete();
        for (int s = 0; s < SLOTS_PER_FLIT; s++) group.push_back(translate_miss(source, s < 2));
        group.shuffle();
        source.send(group);
      end else begin
        env.wait_cycles(1);
      end
    end
  endtask

  // Log entries of a denied request, one for each table its translation cycle may have read
  function void flood_entries(arn_tb_request req, ref log_entry_t candidates[$]);
    int unsigned low = bank_at(translation_cycle(req.header_cycle, req.ordinal));
    int unsigned high = bank_at(req.response_cycle);
    xlat_outcome_t outcome;
    candidates.delete();
    if (req.malformed != RSN_NONE) begin
      candidates.push_back(make_entry(req, req.malformed, -1, -1, 0));
      return;
    end
    for (int unsigned b = low; b <= high; b++) begin
      outcome = judge(req.port, req.hdr, banks[b]);
      if (!outcome.permit) candidates.push_back(outcome_entry(req, outcome, banks[b]));
    end
  endfunction

  // Entry of a request under one table, and whether that table denies it
  function bit entry_under(arn_tb_request req, int unsigned bank, output log_entry_t entry);
    xlat_outcome_t outcome = judge(req.port, req.hdr, banks[bank]);
    entry = outcome_entry(req, outcome, banks[bank]);
    return !outcome.permit;
  endfunction

  // Move every window once the log is half full, so that its entries come from two tables
  task fill_commit(output int unsigned bank);
    while (env.log_model.entries_added < LOG_DEPTH / 2) env.wait_cycles(1);
    move_layout();
    commit();
    bank = banks.size() - 1;
    $display("[%0d] windows moved by a COMMIT with %0d of %0d entries logged", env.now(),
             env.log_model.entries_added, LOG_DEPTH);
    if (env.log_model.entries_added >= LOG_DEPTH)
      report_error("the log was full before the COMMIT that moves the windows");
  endtask

  task xlat_flood();
    bit others[NUM_PORTS] = '{0, 1, 1, 1};
    longint unsigned start;
    int unsigned from;
    int unsigned differing;
    int unsigned popped = 0;
    int unsigned unpinned = 0;
    int unsigned translate_misses = 0;
    bit [31:0] translate_drops;
    arn_tb_request in_order[NUM_PORTS][$];
    arn_tb_request req;
    log_entry_t entry;
    log_entry_t candidates[$];
    string listed;
    bit fits;
    bit differ;
    bit [31:0] count;
    int unsigned used[NUM_PORTS];
    int unsigned fill_bank;
    int unsigned old_entries = 0;
    int unsigned new_entries = 0;
    log_entry_t old_entry;
    log_entry_t new_entry;
    bit old_denies;
    bit new_denies;

    throughput_setup(others);
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.check_irq = 1'b1;
    env.log_model.clear_counts();
    test.log_write(REG_COAL_THRESHOLD, 32'd1024);
    test.log_write(REG_COAL_TIMER, 32'd500);
    test.log_write(REG_IRQ_ENABLE, 32'h7);
    test.log_write(LogClear, 32'h3);
    env.sinks[0].ready_percent = 100;
    env.drain();
    from = env.sb.history.size();

    // Flood port 0 with TRANSLATE misses while ports 1 to 3 carry the mix
    $display("[%0d] port 0 flooding with TRANSLATE misses, ports 1 to 3 at %0d hundredths of a flit per cycle",
             env.now(), OfferedHundredths);
    start = env.now();
    foreach (env.sources[p]) env.sources[p].start_measure();
    env.traffic(32'hFFFF_FFFF, others);
    flood_stop = 1'b0;
    fork
      translate_flood(0, start + FloodCycles);
    join_none
    fill_commit(fill_bank);
    moving_commits(start, FloodCycles);
    foreach (env.sources[p]) begin
      env.sources[p].measure = 1'b0;
      if (p != 0) env.sources[p].stop_traffic = 1'b1;
    end
    for (int p = 1; p < NUM_PORTS; p++) check_sustained(p, FloodCycles);
    $display("port 0: a flit offered in %0d of %0d cycles, %.3f flits/cycle accepted, %0d violation records",
             env.sources[0].wanted_cycles, FloodCycles,
             real'(env.sources[0].measured_flits) / FloodCycles,
             env.log_model.records_by_port[0]);
    check(env.sources[0].wanted_cycles >= FloodCycles - 100, $sformatf(
          "port 0 was offered a flit in only %0d of %0d cycles", env.sources[0].wanted_cycles,
          FloodCycles));
    env.drain();
    env.wait_cycles(8);
    env.log_model.final_check();
    $display("[%0d] %0d records, %0d logged, %0d dropped", env.now(), env.log_model.records_seen,
             env.log_model.entries_added, env.log_model.records_dropped);
    check(env.log_model.entries_added == LOG_DEPTH && env.log_model.records_dropped != 0,
          $sformatf("%0d entries added and %0d records dropped, expected a full log with drops",
                    env.log_model.entries_added, env.log_model.records_dropped));

    // Denied requests of each port in request order
    foreach (test.logged_by_reason[r]) test.logged_by_reason[r] = 0;
    foreach (used[p]) used[p] = 0;
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded || !(req.response.status inside {ST_POISON, ST_FAULT})) continue;
      in_order[req.port].push_back(req);
      if (req.port == 0) begin
        check(req.response.reason == RSN_TRANSLATE, $sformatf(
              "flooding %s denied with reason %0d", req.describe(), req.response.reason));
        translate_misses++;
      end
    end

    // Pop every entry and match it to the next denied request of its port
    test.log_read(LogCount, count);
    check(count == LOG_DEPTH, $sformatf("LOG_COUNT %0d after the flood", count));
    $display("[%0d] popping %0d entries", env.now(), count);
    for (int i = 0; i < count; i++) begin
      read_entry(LogEntryLow, LogEntryHigh, entry);
      test.log_write(LogPop, 32'h1);
      popped++;
      if (popped % 512 == 0) $display("[%0d] %0d entries popped", env.now(), popped);
      if (is_violation(entry.reason)) test.logged_by_reason[drop_counter(entry.reason)]++;
      if (used[entry.port] >= in_order[entry.port].size()) begin
        report_error($sformatf("entry %0d (%s) beyond the %0d violations of its port", i,
                               describe_entry(entry), in_order[entry.port].size()));
        continue;
      end
      req = in_order[entry.port][used[entry.port]++];

      // Accept the entry of any table the request may have read
      flood_entries(req, candidates);
      fits = 1'b0;
      differ = 1'b0;
      foreach (candidates[c]) begin
        if (entry == candidates[c]) fits = 1'b1;
        if (candidates[c] != candidates[0]) differ = 1'b1;
      end
      if (differ) unpinned++;
      if (fits) begin
        checks_passed++;

        // Count the entries that only the table before or after the fill commit gives
        old_denies = entry_under(req, fill_bank - 1, old_entry);
        new_denies = entry_under(req, fill_bank, new_entry);
        if (old_denies && entry == old_entry && !(new_denies && entry == new_entry))
          old_entries++;
        if (new_denies && entry == new_entry && !(old_denies && entry == old_entry))
          new_entries++;
      end else begin
        listed = "";
        foreach (candidates[c]) begin
          if (c != 0) listed = {listed, " or"};
          listed = {listed, " ", describe_entry(candidates[c])};
        end
        if (candidates.size() == 0) listed = " no entry, as every one permits it";
        report_error($sformatf("entry %0d is %s, the tables that %s may have read give%s", i,
                               describe_entry(entry), req.describe(), listed));
      end
    end
    $display("[%0d] %0d entries compared with their tables, %0d of them under tables that log them differently",
             env.now(), popped, unpinned);
    $display("[%0d] %0d entries fit only the table before the fill commit, %0d only the table after it",
             env.now(), old_entries, new_entries);
    if (old_entries == 0 || new_entries == 0)
      report_error($sformatf(
                   "%0d entries fit only the table before the fill commit and %0d only the table after it, expected both",
                   old_entries, new_entries));

    // Logged and dropped add up to the violations the model predicts for each reason
    test.check_reasons("xlat_flood", from);
    check(translate_misses != 0 && test.logged_by_reason[drop_counter(RSN_TRANSLATE)] != 0,
          $sformatf("%0d TRANSLATE misses on port 0, %0d of them logged", translate_misses,
                    test.logged_by_reason[drop_counter(RSN_TRANSLATE)]));

    // Clear the drop counters and read every one back
    test.log_read(drop_count_address(drop_counter(RSN_TRANSLATE)), translate_drops);
    check(translate_drops != 0,
          "DROP_COUNT_TRANSLATE reads 0 before the drop counters are cleared");
    $display("[%0d] clearing %0d TRANSLATE drops with LOG_CLEAR bit 1", env.now(),
             translate_drops);
    test.log_write(LogClear, 32'h2);
    test.check_drops_zero("LOG_CLEAR bit 1");
    check_tables("xlat_flood", from, differing);

    // Statistics with translation on, once every port is idle
    test.check_stats_at_idle("xlat_flood at idle", 1'b1);
  endtask

  // Log entries

  task xlat_log();
    region_t regions[$];
    ident_t ident;
    xlat_case_t cases[$];
    xlat_case_t port_cases[$];
    arn_tb_request req;
    arn_tb_request first_req;
    log_entry_t expected[$];
    log_entry_t first_expected;
    log_entry_t entry;
    bit [31:0] value;
    env.log_model.sb = env.sb;
    env.log_model.enabled = 1'b1;
    env.log_model.clear_counts();

    // Windows, regions and identities for every logged reason
    write_window(3, make_window(1, 0, 2, 64'h700, 64'h120));
    write_window(9, make_window(1, 0, 0, 64'h710, 64'h900));
    write_window(20, make_window(1, 8'hEE, 1, 64'h730, 64'h130));
    write_window(63, make_window(1, 0, 0, 64'h740, 64'h940));
    regions.push_back(env.make_region(64'h100, 64'h13F, 1, 1, 1, 1, 0, 12'h000, 12'h7FF));
    regions.push_back(env.make_region(64'h120, 64'h121, 1, 0, 0, 2, 0));
    program_regions(regions);
    ident.source_low = 12'h000;
    ident.source_high = 12'hBFF;
    ident.partition_mask = '1;
    ident.partition_mask[8'hEE] = 1'b0;
    foreach (env.sources[p]) begin
      write_ident(p, ident);
      set_translate(p, p != 3);
    end
    commit();
    env.memories[0].latency_min = 2;
    env.memories[0].latency_mean = 4;
    test.log_write(LogClear, 32'h3);

    // Entries of every reason on a translating port, the first of them through window 3
    add_case(cases, "PERMISSION through window 3", OP_WRITE, 64'h700080, 64, RSN_PERMISSION, 3,
             64'h120080, 1);
    add_case(cases, "TRANSLATE", OP_READ, 64'h7F0000, 64, RSN_TRANSLATE, -1, 0);
    add_case(cases, "SOURCE with a window hit", OP_READ, 64'h701000, 64, RSN_SOURCE, 3, 64'h121000,
             -1, 0, 12'hC00);
    add_case(cases, "SOURCE without a window hit", OP_WRITE, 64'h7F1000, 64, RSN_SOURCE, -1, 0, -1,
             0, 12'hC00);
    add_case(cases, "PARTITION with a window hit", OP_READ, 64'h731000, 64, RSN_PARTITION, 20,
             64'h131000, -1, 8'hEE);
    add_case(cases, "PARTITION without a window hit", OP_READ, 64'h7F2000, 64, RSN_PARTITION, -1,
             0, -1, 8'hEE);
    add_case(cases, "NO_MATCH through window 9", OP_READ, 64'h710040, 64, RSN_NO_MATCH, 9,
             64'h900040);
    add_case(cases, "NO_MATCH by region source", OP_READ, 64'h702000, 64, RSN_NO_MATCH, 3,
             64'h122000, -1, 0, 12'h800);
    add_case(cases, "STRADDLE through window 3", OP_READ, 64'h701FC0, 128, RSN_STRADDLE, 3,
             64'h121FC0, 1);
    add_case(cases, "NO_MATCH through window 63", OP_ATOMIC_STORE, 64'h740010, 4, RSN_NO_MATCH, 63,
             64'h940010);
    first_req = null;
    foreach (cases[i]) begin
      send_case(0, cases[i], req);
      expected.push_back(make_entry(req, cases[i].reason, cases[i].region, cases[i].window,
                                    (cases[i].window >= 0) ? cases[i].translated / PAGE_BYTES : 0));
      if (first_req == null) first_req = req;
    end

    // Malformed on a translating port
    req = env.sources[0].build(OP_READ, 64'h700100, 64, 12'h010, 5);
    req.hdr.opcode = opcode_e'(9);
    req.expected_reason = RSN_OPCODE;
    env.sources[0].send('{req});
    env.drain();
    expected.push_back(make_entry(req, RSN_OPCODE, -1, -1, 0));

    // Port 3 does not translate, so its entries show the received page
    add_case(port_cases, "NO_MATCH untranslated", OP_READ, 64'h710000, 64, RSN_NO_MATCH, -1, 0);
    add_case(port_cases, "PERMISSION untranslated", OP_WRITE, 64'h120000, 64, RSN_PERMISSION, -1, 0,
             1);
    foreach (port_cases[i]) begin
      send_case(3, port_cases[i], req);
      expected.push_back(make_entry(req, port_cases[i].reason, port_cases[i].region, -1,
                                    req.hdr.addr / PAGE_BYTES));
    end
    req = env.sources[3].build(OP_READ, 64'h120000, 64, 12'h010, 6);
    req.hdr.length = 0;
    req.expected_reason = RSN_LENGTH;
    env.sources[3].send('{req});
    env.drain();
    expected.push_back(make_entry(req, RSN_LENGTH, -1, -1, 0));

    // Ports 1 and 2
    for (int p = 1; p <= 2; p++) begin
      send_case(p, cases[0], req);
      expected.push_back(make_entry(req, RSN_PERMISSION, 1, 3, 64'h120));
      send_case(p, cases[1], req);
      expected.push_back(make_entry(req, RSN_TRANSLATE, -1, -1, 0));
    end

    // Move window 3 and cover its pages with window 1 too, then read every entry
    $display("[%0d] committing a table that moves window 3 before the entries are read",
             env.now());
    write_window_word(3, 8, 32'h138);
    write_window(1, make_window(1, 0, 2, 64'h700, 64'h940));
    commit();
    env.wait_cycles(8);
    test.log_read(FirstStatus, value);
    check(value == 1, $sformatf("FIRST_STATUS %0d with entries logged", value));
    first_expected = make_entry(first_req, RSN_PERMISSION, 1, 3, 64'h120);
    read_entry(FirstEntryLow, FirstEntryHigh, entry);
    check(entry == first_expected, $sformatf("FIRST_ENTRY is %s, expected %s",
                                             describe_entry(entry), describe_entry(first_expected)));
    pop_expected("entries judged before the window moved", expected);

    // The same request again is judged by the new table
    expected.delete();
    cases.delete();
    add_case(cases, "PERMISSION request through the moved window", OP_WRITE, 64'h700080, 64,
             RSN_NO_MATCH, 1, 64'h940080);
    add_case(cases, "NO_MATCH through window 1", OP_READ, 64'h702040, 64, RSN_NO_MATCH, 1,
             64'h942040);
    send_case(0, cases[0], req);
    expected.push_back(make_entry(req, RSN_NO_MATCH, -1, 1, 64'h940));
    read_entry(FirstEntryLow, FirstEntryHigh, entry);
    check(entry == first_expected, "FIRST_ENTRY changed after later violations");
    pop_expected("entry judged after the window moved", expected);

    // A clear empties the first error, and the next violation is captured with its window
    test.log_write(LogClear, 32'h1);
    test.log_read(FirstStatus, value);
    check(value == 0, "FIRST_STATUS set after LOG_CLEAR");
    read_entry(FirstEntryLow, FirstEntryHigh, entry);
    check(entry == '0, $sformatf("FIRST_ENTRY is %s after LOG_CLEAR", describe_entry(entry)));
    send_case(2, cases[1], req);
    env.wait_cycles(8);
    test.log_read(FirstStatus, value);
    check(value == 1, "FIRST_STATUS clear after a violation");
    read_entry(FirstEntryLow, FirstEntryHigh, entry);
    first_expected = make_entry(req, RSN_NO_MATCH, -1, 1, 64'h942);
    check(entry == first_expected, $sformatf("FIRST_ENTRY after LOG_CLEAR is %s, expected %s",
                                             describe_entry(entry), describe_entry(first_expected)));
    test.log_write(LogClear, 32'h1);

    window_readback();
  endtask

  // Shadow read-back of every window and translation enable, and the reserved words beside them
  task window_readback();
    bit [31:0] value;
    bit [31:0] data;
    bit [3:0] strobe;
    bit [15:0] addr;
    $display("[%0d] window and TRANSLATE register read-back", env.now());
    env.apb.read(REG_PARAMS, value);
    check(value == ParamsValue, $sformatf("PARAMS reads 0x%08h, expected 0x%08h", value,
                                          ParamsValue));
    for (int w = 0; w < NUM_WINDOWS; w++)
      for (int offset = 0; offset < 32; offset += 4) begin
        data = {$urandom};
        strobe = 4'($urandom);
        addr = window_address(w, offset);
        env.apb.write(addr, data, strobe);
        if (offset < WindowWords * 4)
          shadow.windows[w] = stored_window(shadow.windows[w], offset, data, strobe);
        env.apb.read(addr, value);
        check(value == window_word(shadow.windows[w], offset), $sformatf(
              "window %0d offset 0x%0h reads 0x%08h after a write of 0x%08h with strobes 0x%0h, expected 0x%08h",
              w, offset, value, data, strobe, window_word(shadow.windows[w], offset)));
      end

    // Read every window again, so a write that reached another window shows
    for (int w = 0; w < NUM_WINDOWS; w++)
      for (int offset = 0; offset < 32; offset += 4) begin
        env.apb.read(window_address(w, offset), value);
        check(value == window_word(shadow.windows[w], offset), $sformatf(
              "window %0d offset 0x%0h reads 0x%08h after every window was written, expected 0x%08h",
              w, offset, value, window_word(shadow.windows[w], offset)));
      end

    // TRANSLATE and the reserved identity words
    foreach (env.sources[p]) begin
      for (int i = 0; i < 4; i++) begin
        data = {$urandom};
        strobe = (i == 0) ? 4'hF : 4'($urandom);
        addr = REG_IDENT_BASE + 16'(p * 64) + TranslateOffset;
        env.apb.write(addr, data, strobe);
        if (strobe[0]) shadow.translate_enable[p] = data[0];
        env.apb.read(addr, value);
        check(value == {31'b0, shadow.translate_enable[p]}, $sformatf(
              "port %0d TRANSLATE reads 0x%08h after a write of 0x%08h with strobes 0x%0h, expected %0d",
              p, value, data, strobe, shadow.translate_enable[p]));
      end
      for (int offset = 8; offset < 32; offset += 4) begin
        addr = REG_IDENT_BASE + 16'(p * 64 + offset);
        env.apb.write(addr, {$urandom});
        env.apb.read(addr, value);
        check(value == 0, $sformatf("reserved identity word 0x%04h reads 0x%08h", addr, value));
      end
    end
  endtask

  // Reset

  // Count the window hits and TRANSLATE denials of each port. A hit must be permitted by the
  // table the scoreboard matched, through a window, and reach AXI at its translated address.
  function void translation_counts(int unsigned from, output int unsigned hits[NUM_PORTS],
                                   output int unsigned misses[NUM_PORTS]);
    arn_tb_request req;
    decision_t chosen;
    xlat_transfer_t seen[$];
    longint unsigned translated;
    foreach (hits[p]) begin
      hits[p] = 0;
      misses[p] = 0;
    end
    for (int i = from; i < env.sb.history.size(); i++) begin
      req = env.sb.history[i];
      if (!req.responded || req.malformed != RSN_NONE) continue;
      chosen = env.sb.decision(req, req.chosen_version);
      if (!chosen.translating) continue;
      observed(req, seen);
      if (chosen.permit && chosen.window_hit &&
          req.response.status inside {ST_OK, ST_FABRIC_ERROR}) begin
        translated = longint'(chosen.page) * PAGE_BYTES + req.hdr.addr % PAGE_BYTES;
        if (transfers_fit(req.hdr, translated, seen)) hits[req.port]++;
      end else if (chosen.reason == RSN_TRANSLATE && req.response.reason == RSN_TRANSLATE &&
                   seen.size() == 0) begin
        misses[req.port]++;
      end
    end
  endfunction

  // Commit windows over the traffic pages with translation on every port, run traffic, and
  // require window hits and TRANSLATE denials on every port
  task translated_traffic(string label, int unsigned count);
    region_t regions[$];
    int unsigned hits[NUM_PORTS];
    int unsigned misses[NUM_PORTS];
    int unsigned from;
    int unsigned differing;

    // Commit the layout, the gap pages left without a window
    $display("[%0d] %s: translation turned on for every port", env.now(), label);
    make_layout(GapPages);
    program_layout();
    regions.push_back(env.make_region(OutPage, OutPage + Variants * InPages - 1, 1, 1, 1, 1, 0));
    program_regions(regions);
    foreach (env.sources[p]) set_translate(p, 1'b1);
    commit();

    // Run traffic over every page
    from = env.sb.history.size();
    test.run_traffic(count, test.all_ports);
    env.drain();
    check_tables(label, from, differing);

    // Check hits and misses on every port
    translation_counts(from, hits, misses);
    foreach (hits[p]) begin
      $display("[%0d] %s: port %0d had %0d window hits at translated AXI addresses and %0d TRANSLATE denials",
               env.now(), label, p, hits[p], misses[p]);
      check(hits[p] != 0, $sformatf("%s: port %0d had no request permitted through a window",
                                    label, p));
      check(misses[p] != 0, $sformatf("%s: port %0d had no request denied TRANSLATE", label, p));
    end
  endtask

  task xlat_reset();
    arn_tb_request first[NUM_PORTS];
    arn_tb_request req;
    region_t regions[$];
    xlat_transfer_t seen[$];
    int unsigned translated;
    int unsigned seen_from;
    longint unsigned out_of_reset;
    bit [31:0] value;
    bit busy;
    log_entry_t entry;
    int unsigned from;
    int unsigned differing;
    longint unsigned start;
    bit [31:0] translate_drops;

    // Fill the log with TRANSLATE misses on port 0 until some are dropped
    throughput_setup(test.all_ports);
    env.log_model.clear_counts();
    $display("[%0d] port 0 flooding with TRANSLATE misses until the log is full", env.now());
    start = env.now();
    flood_stop = 1'b0;
    fork
      translate_flood(0, start + FloodCycles);
    join_none
    while (env.log_model.drop_count[drop_counter(RSN_TRANSLATE)] < ResetDrops &&
           env.now() < start + FloodCycles)
      env.wait_cycles(10);
    flood_stop = 1'b1;
    env.drain();
    $display("[%0d] %0d entries logged and %0d records dropped after %0d cycles of flooding",
             env.now(), env.log_model.entries_added, env.log_model.records_dropped,
             env.now() - start);
    if (env.log_model.drop_count[drop_counter(RSN_TRANSLATE)] < ResetDrops)
      report_error($sformatf("only %0d TRANSLATE records dropped after %0d cycles of flooding",
                             env.log_model.drop_count[drop_counter(RSN_TRANSLATE)],
                             FloodCycles));

    // Traffic through windows on every port, with AXI transactions open
    foreach (env.sources[p]) begin
      env.sources[p].rate_hundredths = 0;
      env.sources[p].max_outstanding = 900;
      env.memories[p].latency_min = 200;
      env.memories[p].latency_mean = 100;
      env.sinks[p].ready_percent = 80;
    end
    foreach (test.target[p]) test.target[p] = env.sources[p].requests_sent + 100000;
    env.traffic(100000, test.all_ports);
    env.wait_cycles(1500);
    env.report_progress("before reset");
    busy = 1'b1;
    foreach (env.sources[p]) begin
      translated = 0;
      foreach (transfers[p][i]) if (transfers[p][i].addr >= OutPage * PAGE_BYTES) translated++;
      $display("port %0d: %0d requests outstanding, %0d translated transfers", p,
               env.sb.outstanding[p], translated);
      if (env.sb.outstanding[p] == 0 || env.memories[p].idle() || translated == 0) busy = 1'b0;
    end
    check(busy, "not every port had translated requests and AXI transactions in flight at the reset");
    $display("[%0d] %0d violation records logged and %0d dropped before the reset", env.now(),
             env.log_model.entries_added, env.log_model.records_dropped);

    // Read DROP_COUNT_TRANSLATE against the log model just before the reset
    test.log_read(drop_count_address(drop_counter(RSN_TRANSLATE)), translate_drops);
    $display("[%0d] DROP_COUNT_TRANSLATE reads %0d before the reset", env.now(), translate_drops);
    check(translate_drops != 0, "DROP_COUNT_TRANSLATE reads 0 before the reset");

    // Reset, then a header flit on every port and a window write in the first cycle
    $display("[%0d] reset with translated requests in flight", env.now());
    foreach (env.sources[p]) env.sources[p].stop_traffic = 1'b1;
    env.reset_dut(5);
    reset_mirror();
    foreach (env.sources[p]) begin
      env.sources[p].stop_traffic = 1'b0;
      first[p] = env.sources[p].build((p == 1) ? OP_WRITE : OP_READ,
                                      (InPage + 4 * p) * PAGE_BYTES + 64'h40, 64);
      first[p].expected_reason = RSN_NO_MATCH;
      env.sources[p].send('{first[p]});
    end
    fork
      write_window_word(7, 8, 32'h0000_1234);
    join_none
    while (!env.cfg.cb.rst_n) env.wait_cycles(1);
    out_of_reset = env.now();
    env.wait_cycles(40);
    check(env.apb.last_access_cycle == out_of_reset + 1, $sformatf(
          "window write set up in the first cycle after reset (%0d) completed in cycle %0d",
          out_of_reset, env.apb.last_access_cycle));
    foreach (first[p]) begin
      check(first[p].header_cycle == out_of_reset, $sformatf(
            "port %0d took its first flit in cycle %0d, reset ended in cycle %0d", p,
            first[p].header_cycle, out_of_reset));
      check(first[p].responded && first[p].response.reason == RSN_NO_MATCH, $sformatf(
            "port %0d: first request after reset answered reason %0d, expected NO_MATCH", p,
            first[p].response.reason));
    end

    // Every window is disabled and every translation enable clear after reset
    $display("[%0d] reset ended in cycle %0d, reading back the windows", env.now(), out_of_reset);
    for (int w = 0; w < NUM_WINDOWS; w++)
      for (int offset = 0; offset < WindowWords * 4; offset += 4) begin
        env.apb.read(window_address(w, offset), value);
        check(value == window_word(shadow.windows[w], offset), $sformatf(
              "window %0d offset 0x%0h reads 0x%08h after reset, expected 0x%08h", w, offset,
              value, window_word(shadow.windows[w], offset)));
      end
    foreach (env.sources[p]) begin
      env.apb.read(REG_IDENT_BASE + 16'(p * 64) + TranslateOffset, value);
      check(value == 0, $sformatf("port %0d TRANSLATE reads 0x%08h after reset", p, value));
    end
    env.apb.read(REG_TABLE_STATUS, value);
    check(value == 0, $sformatf("TABLE_STATUS 0x%08h after reset", value));

    // Read every drop counter, TRANSLATE included
    $display("[%0d] reading the drop counters, DROP_COUNT_TRANSLATE %0d before the reset",
             env.now(), translate_drops);
    test.check_drops_zero("reset");

    // Pages that were translated before the reset are denied NO_MATCH
    foreach (env.sources[p]) begin
      for (int i = 0; i < 8; i++) begin
        req = env.sources[p].build(i % 2 ? OP_WRITE : OP_READ,
                                   (InPage + 8 * i + p) * PAGE_BYTES + 64'h200, 64);
        req.expected_reason = RSN_NO_MATCH;
        env.sources[p].send('{req});
      end
    end
    env.drain();

    // Regions alone committed, so requests reach AXI at their received address
    $display("[%0d] regions committed without windows", env.now());
    regions.push_back(env.make_region(InPage, InPage + InPages - 1, 1, 1, 1, 1, 0));
    program_regions(regions);
    commit();
    test.log_write(LogClear, 32'h1);
    foreach (env.sources[p]) begin
      seen_from = transfers[p].size();
      req = env.sources[p].build(OP_READ, (InPage + 5) * PAGE_BYTES + 64'h300 + p * 64'h80, 64);
      req.expected_reason = RSN_NONE;
      env.sources[p].send('{req});
      env.drain();
      seen.delete();
      for (int i = seen_from; i < transfers[p].size(); i++) seen.push_back(transfers[p][i]);
      check(transfers_fit(req.hdr, req.hdr.addr, seen), $sformatf(
            "port %0d: read of 0x%0h after reset reached AXI at%s", p, req.hdr.addr,
            describe_transfers(seen)));
    end
    req = env.sources[2].build(OP_READ, 64'h200000, 64);
    req.expected_reason = RSN_NO_MATCH;
    env.sources[2].send('{req});
    env.drain();
    env.wait_cycles(8);
    read_entry(LogEntryLow, LogEntryHigh, entry);
    check(entry == make_entry(req, RSN_NO_MATCH, -1, -1, 64'h200), $sformatf(
          "entry after reset is %s, expected the received page without a window",
          describe_entry(entry)));
    test.log_write(LogClear, 32'h1);

    // Traffic runs as before
    $display("[%0d] traffic after reset", env.now());
    from = env.sb.history.size();
    foreach (env.sources[p]) begin
      env.sources[p].rate_hundredths = 0;
      env.memories[p].latency_min = 2;
      env.memories[p].latency_mean = 20;
    end
    test.run_traffic(300, test.all_ports);
    env.drain();
    check_tables("xlat_reset", from, differing);

    translated_traffic("translation after reset", 300);
  endtask
endclass
