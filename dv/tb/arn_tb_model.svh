// Firewall reference model

class arn_tb_model;
  int unsigned num_regions;
  int unsigned num_windows;
  int unsigned num_tags;
  int unsigned num_regulators;

  // Tables in force, one per accepted commit since reset
  arn_tb_table shadow;
  arn_tb_table versions[$];
  longint unsigned version_cycle[$];

  // Memory shadow of each port, by line of the fabric address
  line_t memory[NUM_PORTS][longint unsigned];

  bit [3:0] irq_enable;

  function new(int unsigned num_regions, int unsigned num_tags,
               int unsigned num_windows = NUM_WINDOWS);
    this.num_regions = num_regions;
    this.num_windows = num_windows;
    this.num_tags = num_tags;
    num_regulators = tb_num_regulators;
    shadow = new(num_regions, num_windows);
    reset();
  endfunction

  function void reset();
    arn_tb_table initial_table = new(num_regions, num_windows);
    shadow.reset();
    versions.delete();
    version_cycle.delete();
    versions.push_back(initial_table);
    version_cycle.push_back(0);
    foreach (memory[p]) memory[p].delete();
    irq_enable = '0;
  endfunction

  function int unsigned latest_version();
    return versions.size() - 1;
  endfunction

  function int unsigned epoch_of(int unsigned version);
    return version % NUM_EPOCHS;
  endfunction

  // A commit governs the requests translated after its access cycle. Their regions and
  // identities load one edge later than the windows but come from the same commit, so one
  // version serves the whole decision.
  function int unsigned version_at(longint unsigned xlat_cycle);
    for (int v = versions.size() - 1; v > 0; v--) if (version_cycle[v] < xlat_cycle) return v;
    return 0;
  endfunction

  function void commit(longint unsigned access_cycle);
    versions.push_back(shadow.copy());
    version_cycle.push_back(access_cycle);
  endfunction

  // Memory shadow
  function line_t read_line(int unsigned port, longint unsigned line_index);
    if (memory[port].exists(line_index)) return memory[port][line_index];
    return initial_line(port, line_index);
  endfunction

  function void write_line(int unsigned port, longint unsigned line_index, line_t value,
                           strobe_t strobe);
    memory[port][line_index] = merge_line(read_line(port, line_index), value, strobe);
  endfunction

  // Malformed checks and geometry
  function void decode(arn_tb_request req);
    bit [OPCODE_W-1:0] opcode = req.hdr.opcode;
    int unsigned length = req.hdr.length;
    longint unsigned addr = req.hdr.addr;
    longint unsigned first_line;
    int unsigned first_page_lines;

    req.malformed = RSN_NONE;
    if (opcode > OP_ATOMIC_COMPARE) req.malformed = RSN_OPCODE;
    else if (opcode inside {OP_READ, OP_WRITE} && (length == 0 || length > MAX_LEN))
      req.malformed = RSN_LENGTH;
    else if (opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP} &&
             !(length inside {1, 2, 4, 8}))
      req.malformed = RSN_LENGTH;
    else if (opcode == OP_ATOMIC_COMPARE && !(length inside {2, 4, 8, 16, 32}))
      req.malformed = RSN_LENGTH;
    else if (opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP} && addr % length != 0)
      req.malformed = RSN_ALIGN;
    else if (opcode == OP_ATOMIC_COMPARE && addr % (length / 2) != 0) req.malformed = RSN_ALIGN;

    // Window and geometry
    req.first_byte = (opcode == OP_ATOMIC_COMPARE) ? (addr & ~longint'(length - 1)) : addr;
    req.last_byte = req.first_byte + (length == 0 ? 0 : length - 1);
    first_line = req.first_byte / LINE_BYTES;
    req.lines = req.last_byte / LINE_BYTES - first_line + 1;
    req.start_page = req.first_byte / PAGE_BYTES;
    req.straddle = (req.last_byte / PAGE_BYTES) != req.start_page;

    if (req.malformed == RSN_NONE) begin
      if (opcode == OP_READ && req.hdr.dcount != 0) req.malformed = RSN_DCOUNT;
      else if (opcode == OP_WRITE && req.hdr.dcount != req.lines) req.malformed = RSN_DCOUNT;
      else if (is_atomic(opcode_e'(opcode)) && req.hdr.dcount != 1) req.malformed = RSN_DCOUNT;
    end

    // Bursts a permitted request must produce
    req.bursts.delete();
    req.r_expected = 0;
    req.b_expected = 0;
    if (req.malformed != RSN_NONE) return;
    if (is_atomic(req.hdr.opcode)) begin
      req.bursts.push_back('{addr: addr, beats: 1, first_flit: 0});
      req.b_expected = 1;
      req.r_expected = (req.hdr.opcode == OP_ATOMIC_STORE) ? 0 : 1;
      return;
    end
    if (req.straddle) begin
      first_page_lines = ((req.start_page + 1) * PAGE_BYTES - 1) / LINE_BYTES - first_line + 1;
      req.bursts.push_back('{addr: addr, beats: first_page_lines, first_flit: 0});
      req.bursts.push_back('{addr: (req.start_page + 1) * PAGE_BYTES,
                             beats: req.lines - first_page_lines,
                             first_flit: first_page_lines});
    end else begin
      req.bursts.push_back('{addr: addr, beats: req.lines, first_flit: 0});
    end
    if (req.hdr.opcode == OP_READ) req.r_expected = req.lines;
    else req.b_expected = req.bursts.size();
  endfunction

  // Page bits a window keeps, below its size. A size above 40 acts as 40.
  function bit [PAGE_W-1:0] window_kept(window_t entry);
    int unsigned size = (entry.size > PAGE_W) ? PAGE_W : entry.size;
    return (size == PAGE_W) ? '1 : (PAGE_W'(1) << size) - 1'b1;
  endfunction

  // Whether an enabled window of a partition holds a page
  function bit window_holds(window_t entry, bit [PART_W-1:0] partition, bit [PAGE_W-1:0] page);
    bit [PAGE_W-1:0] kept = window_kept(entry);
    return entry.enable && entry.partition == partition &&
        (page & ~kept) == (entry.in_base & ~kept);
  endfunction

  // Whether a window would translate a decoded request, other windows aside. A straddle must not
  // start on the window's last page.
  function bit window_hits_request(window_t entry, arn_tb_request req);
    bit [PAGE_W-1:0] start = PAGE_W'(req.start_page);
    bit [PAGE_W-1:0] kept = window_kept(entry);
    return window_holds(entry, req.hdr.partition, start) &&
        !(req.straddle && (start & kept) == kept);
  endfunction

  // Window lookup of a decoded request as port would see it in bank. Returns 0 when the port
  // translates and no window hits. The page is the start page the regions judge: translated on
  // a hit, as received on a port that does not translate, and 0 on a miss.
  function bit translate(arn_tb_request req, int unsigned port, arn_tb_table bank,
                         output bit [PAGE_W-1:0] page, output bit hit, output int unsigned window);
    bit [PAGE_W-1:0] start = PAGE_W'(req.start_page);
    bit [PAGE_W-1:0] kept;
    page = start;
    hit = 1'b0;
    window = 0;
    if (!bank.translate_enable[port]) return 1'b1;

    // Take the lowest hitting window
    page = '0;
    for (int w = 0; w < bank.num_windows; w++) begin
      if (!window_hits_request(bank.windows[w], req)) continue;
      kept = window_kept(bank.windows[w]);
      page = (bank.windows[w].out_base & ~kept) | (start & kept);
      hit = 1'b1;
      window = w;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Windows that hit the request, for the overlap cover point
  function int unsigned window_hits(arn_tb_request req, arn_tb_table bank);
    int unsigned hits = 0;
    foreach (bank.windows[w]) if (window_hits_request(bank.windows[w], req)) hits++;
    return hits;
  endfunction

  // A straddling request that no window hits while its two pages lie in two windows
  function bit splits_windows(arn_tb_request req, arn_tb_table bank);
    bit [PAGE_W-1:0] start = PAGE_W'(req.start_page);
    bit first = 1'b0;
    bit second = 1'b0;
    if (!req.straddle || window_hits(req, bank) != 0) return 1'b0;
    foreach (bank.windows[w]) begin
      if (window_holds(bank.windows[w], req.hdr.partition, start)) first = 1'b1;
      if (window_holds(bank.windows[w], req.hdr.partition, start + 1'b1)) second = 1'b1;
    end
    return first && second;
  endfunction

  // Access decision against one table version
  function decision_t decide(arn_tb_request req, int unsigned version);
    arn_tb_table table_in_force = versions[version];
    ident_t ident = table_in_force.idents[req.port];
    decision_t result = '{permit: 1'b0, reason: req.malformed, region_hit: 1'b0, region: 0,
                          translating: 1'b0, window_hit: 1'b0, window: 0, page: '0};
    longint unsigned start_page;
    longint unsigned last_page;
    bit translated;
    int winner = -1;
    region_t region;
    bit grant;

    if (req.malformed != RSN_NONE) return result;

    // Translate first, because the log shows the window of every denial
    result.translating = table_in_force.translate_enable[req.port];
    translated = translate(req, req.port, table_in_force, result.page, result.window_hit,
                           result.window);
    start_page = result.page;
    last_page = start_page + req.straddle;

    // Check the identity on the request as received
    if (req.hdr.source < ident.source_low || req.hdr.source > ident.source_high) begin
      result.reason = RSN_SOURCE;
      return result;
    end
    if (!ident.partition_mask[req.hdr.partition]) begin
      result.reason = RSN_PARTITION;
      return result;
    end
    if (!translated) begin
      result.reason = RSN_TRANSLATE;
      return result;
    end

    // Highest priority hit on the translated pages, lower index on a tie
    for (int r = 0; r < num_regions; r++) begin
      region = table_in_force.regions[r];
      if (!region.enable) continue;
      if (region.base_page > last_page || region.limit_page < start_page) continue;
      if (region.base_page > region.limit_page) continue;
      if (req.hdr.source < region.source_low || req.hdr.source > region.source_high) continue;
      if (req.hdr.partition != region.partition) continue;
      if (winner < 0 || region.priority_level > table_in_force.regions[winner].priority_level)
        winner = r;
    end
    if (winner < 0) begin
      result.reason = RSN_NO_MATCH;
      return result;
    end

    region = table_in_force.regions[winner];
    result.region_hit = 1'b1;
    result.region = winner;
    if (region.base_page > start_page || last_page > region.limit_page) begin
      result.reason = RSN_STRADDLE;
      return result;
    end
    case (req.hdr.opcode)
      OP_READ: grant = region.perm_read;
      OP_WRITE: grant = region.perm_write;
      default: grant = region.perm_atomic;
    endcase
    if (!grant) begin
      result.reason = RSN_PERMISSION;
      return result;
    end
    result.permit = 1'b1;
    result.reason = RSN_NONE;
    return result;
  endfunction

  // Fabric address of a burst when the request starts on the given page. Translation keeps the
  // byte offset, and the second burst starts on the page after.
  function longint unsigned burst_address(arn_tb_request req, int unsigned burst,
                                          bit [PAGE_W-1:0] page);
    return req.bursts[burst].addr - req.start_page * PAGE_BYTES + longint'(page) * PAGE_BYTES;
  endfunction

  // Fabric line of data flit k of a request issued on its fabric page
  function longint unsigned fabric_line(arn_tb_request req, int unsigned flit);
    return (longint'(req.fabric_page) * PAGE_BYTES + req.first_byte % PAGE_BYTES) / LINE_BYTES +
        flit;
  endfunction

  // Response header for a decision, with the fabric status of permitted requests
  function rsp_hdr_t expected_header(arn_tb_request req, decision_t decision);
    rsp_hdr_t rsp = '0;
    rsp.opcode = req.hdr.opcode;
    rsp.rtag = req.hdr.rtag;
    rsp.source = req.hdr.source;
    rsp.stream = req.hdr.stream;
    if (!decision.permit) begin
      rsp.reason = decision.reason;
      if (req.malformed == RSN_NONE && req.hdr.opcode == OP_READ) begin
        rsp.status = ST_POISON;
        rsp.dcount = req.lines;
      end else begin
        rsp.status = ST_FAULT;
        rsp.dcount = 0;
      end
      return rsp;
    end
    case (req.hdr.opcode)
      OP_READ: rsp.dcount = req.lines;
      OP_WRITE, OP_ATOMIC_STORE: rsp.dcount = 0;
      default: rsp.dcount = 1;
    endcase
    if (req.worst_resp == AXI_DECERR) begin
      rsp.status = ST_FABRIC_ERROR;
      rsp.reason = RSN_DECERR;
    end else if (req.worst_resp == AXI_SLVERR) begin
      rsp.status = ST_FABRIC_ERROR;
      rsp.reason = RSN_SLVERR;
    end else begin
      rsp.status = ST_OK;
      rsp.reason = RSN_NONE;
    end
    return rsp;
  endfunction

  // Register reads that the model predicts exactly
  function bit expected_read(bit [15:0] addr, output bit [31:0] value);
    value = '0;
    if (addr == REG_ID) value = ID_VALUE;
    else if (addr == REG_PARAMS)
      value = {4'(num_regulators - 1), 8'(num_windows), 4'(NUM_PORTS), 16'(num_regions)};
    else if (addr == REG_IRQ_ENABLE) value = {28'b0, irq_enable};
    else if (addr == REG_COMMIT) value = '0;
    else if (addr == REG_IRQ_STATUS || addr == REG_TABLE_STATUS) return 1'b0;
    else if (addr >= 16'h0200 && addr < 16'h0400) return 1'b0;
    // The regulator model checks its registers at the bus
    else if (addr >= 16'h2000 && addr < 16'h2800) return 1'b0;
    else value = shadow.read_word(addr);
    return 1'b1;
  endfunction

  function void register_write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe);
    if (addr == REG_IRQ_ENABLE) begin
      for (int b = 0; b < 1; b++) if (strobe[b]) irq_enable = data[3:0];
      return;
    end
    shadow.write_word(addr, data, strobe);
  endfunction
endclass
