// Link flit source

class arn_tb_flit_group;
  arn_tb_request slots[SLOTS_PER_FLIT];
  int unsigned gap_before;
  int unsigned data_delay;
endclass

typedef struct {
  line_t flit;
  arn_tb_request req;
  bit is_header;
  int unsigned delay;
} flit_entry_t;

class arn_tb_flit_source;
  localparam int unsigned KindRead = 0;
  localparam int unsigned KindWrite = 1;
  localparam int unsigned KindAtomic = 2;
  localparam int unsigned KindMalformed = 3;

  int unsigned port;
  virtual arn_tb_link_if vif;
  arn_tb_scoreboard sb;

  // Traffic mix in percent of requests
  int unsigned read_weight = 35;
  int unsigned write_weight = 30;
  int unsigned atomic_weight = 20;
  int unsigned malformed_weight = 5;
  int unsigned unordered_percent = 10;
  int unsigned gap_percent = 20;
  int unsigned nop_percent = 15;
  int unsigned max_slots = 4;
  int unsigned max_outstanding = 900;
  int unsigned long_percent = 60;
  int unsigned long_min = 64;
  int unsigned long_max = 256;
  int unsigned rw_alignment = 1;
  longint unsigned page_low = 64'h100;
  longint unsigned page_high = 64'h13F;
  bit [SRC_W-1:0] sources[$] = '{12'h010};
  bit [PART_W-1:0] partitions[$] = '{8'h00};
  int unsigned num_streams = 4;
  int unsigned straddle_percent = 0;

  // Random requests that take the requester tag of the last request of their source
  int unsigned repeat_rtag_percent = 0;

  // Headers in every header flit, with no NOP slot, or 0 for a random count
  int unsigned fixed_slots = 0;

  // Kinds of the headers of one flit, shuffled for each flit, or drawn by weight when empty
  int unsigned flit_kinds[$];

  // Source and stream pairs drawn as one key instead of the two lists above, when not empty
  bit [SRC_W+STREAM_W-1:0] keys[$];

  // Pacing in hundredths of a flit per cycle, 0 for no limit
  int unsigned rate_hundredths = 0;
  int unsigned tokens;
  bit measure;
  longint unsigned wanted_cycles;
  longint unsigned measured_flits;
  longint unsigned measured_header_flits;
  longint unsigned measured_headers;
  longint unsigned held_off_cycles;
  longint unsigned not_ready_cycles;
  longint unsigned measured_returns;

  // No flit is offered before this handshake cycle, 0 for no hold
  longint unsigned hold_until = 0;

  // Handshake cycle of every flit while recording, and header flits taken while measuring
  // counted by the data flits of their group
  bit record_flits;
  longint unsigned flit_cycles[$];
  longint unsigned credit_cycles[$];
  longint unsigned header_flits_by_data[int unsigned];

  // Link state
  arn_tb_flit_group queue[$];
  flit_entry_t pending[$];
  int credits;
  bit driving;
  int unsigned flits_sent;
  int unsigned idle_percent;
  arn_tb_flit_group current_group;
  int unsigned requests_sent;
  bit [RTAG_W-1:0] next_rtag;
  bit [RTAG_W-1:0] last_rtag[bit [SRC_W-1:0]];
  int unsigned in_flight;
  bit stop_traffic;
  longint unsigned pair_cycle;

  // Lines touched by requests in flight, to keep reads and writes of one line apart
  int unsigned busy_write[longint unsigned];
  int unsigned busy_read[longint unsigned];

  function new(int unsigned port, virtual arn_tb_link_if vif, arn_tb_scoreboard sb);
    this.port = port;
    this.vif = vif;
    this.sb = sb;
    credits = RX_DEPTH;
  endfunction

  function void clear();
    queue.delete();
    pending.delete();
    busy_write.delete();
    busy_read.delete();
    in_flight = 0;
    driving = 1'b0;
  endfunction

  function void start_measure();
    measure = 1'b1;
    wanted_cycles = 0;
    measured_flits = 0;
    measured_header_flits = 0;
    measured_headers = 0;
    held_off_cycles = 0;
    not_ready_cycles = 0;
    header_flits_by_data.delete();
    measured_returns = 0;
  endfunction

  function bit idle();
    return queue.size() == 0 && pending.size() == 0;
  endfunction

  // Build a well-formed request with lane-aligned data
  function arn_tb_request build(opcode_e opcode, longint unsigned addr, int unsigned length,
                                bit [SRC_W-1:0] source = sources[0],
                                bit [STREAM_W-1:0] stream = 0, bit unordered = 1'b0,
                                bit [PART_W-1:0] partition = partitions[0], amo_e amo = AMO_ADD);
    arn_tb_request req = new();
    req_hdr_t hdr;
    longint unsigned first_byte;
    int unsigned lines;
    for (int w = 0; w < SLOT_W / 32; w++) hdr[w*32+:32] = $urandom;
    hdr.opcode = opcode;
    hdr.amo = amo;
    hdr.unordered = unordered;
    hdr.rtag = next_rtag++;
    hdr.source = source;
    hdr.partition = partition;
    hdr.stream = stream;
    hdr.length = length;
    hdr.addr = addr;
    first_byte = (opcode == OP_ATOMIC_COMPARE) ? (addr & ~longint'(length - 1)) : addr;
    lines = (first_byte + length - 1) / LINE_BYTES - first_byte / LINE_BYTES + 1;
    case (opcode)
      OP_READ: hdr.dcount = 0;
      OP_WRITE: hdr.dcount = lines;
      default: hdr.dcount = 1;
    endcase
    req.hdr = hdr;
    req.port = port;
    for (int k = 0; k < hdr.dcount; k++) req.data.push_back(random_line());
    return req;
  endfunction

  // Set the declared data count and make the data flits agree with it
  function void set_dcount(arn_tb_request req, int unsigned dcount);
    req.hdr.dcount = dcount;
    req.data.delete();
    for (int k = 0; k < dcount; k++) req.data.push_back(random_line());
  endfunction

  function void window_lines(arn_tb_request req, ref longint unsigned lines[$]);
    longint unsigned first_byte;
    first_byte = (req.hdr.opcode == OP_ATOMIC_COMPARE) ?
        (req.hdr.addr & ~longint'(req.hdr.length - 1)) : req.hdr.addr;
    lines.delete();
    for (longint unsigned l = first_byte / LINE_BYTES;
         l <= (first_byte + req.hdr.length - 1) / LINE_BYTES; l++)
      lines.push_back(l);
  endfunction

  function bit lines_free(arn_tb_request req);
    longint unsigned lines[$];
    window_lines(req, lines);
    foreach (lines[i]) begin
      if (busy_write.exists(lines[i])) return 1'b0;
      if (req.hdr.opcode != OP_READ && busy_read.exists(lines[i])) return 1'b0;
    end
    return 1'b1;
  endfunction

  function void mark_lines(arn_tb_request req, bit busy);
    longint unsigned lines[$];
    window_lines(req, lines);
    foreach (lines[i]) begin
      if (req.hdr.opcode == OP_READ) begin
        if (busy) busy_read[lines[i]]++;
        else if (--busy_read[lines[i]] == 0) busy_read.delete(lines[i]);
      end else begin
        if (busy) busy_write[lines[i]]++;
        else if (--busy_write[lines[i]] == 0) busy_write.delete(lines[i]);
      end
    end
  endfunction

  // Requests go to memory only when well formed, so only those hold lines
  function void track(arn_tb_request req);
    in_flight++;
    last_rtag[req.hdr.source] = req.hdr.rtag;
    if (req.hdr.opcode inside {[OP_READ : OP_ATOMIC_COMPARE]} && req.hdr.length != 0 &&
        req.hdr.length <= MAX_LEN)
      mark_lines(req, 1'b1);
  endfunction

  function void release_completed();
    arn_tb_request req;
    while (sb.completed[port].size() != 0) begin
      req = sb.completed[port].pop_front();
      if (in_flight != 0) in_flight--;
      if (req.hdr.opcode inside {[OP_READ : OP_ATOMIC_COMPARE]} && req.hdr.length != 0 &&
          req.hdr.length <= MAX_LEN)
        mark_lines(req, 1'b0);
    end
  endfunction

  function longint unsigned random_address(int unsigned alignment);
    longint unsigned page = page_low + ($urandom % (page_high - page_low + 1));
    longint unsigned offset = $urandom % PAGE_BYTES;
    return page * PAGE_BYTES + offset - (offset % alignment);
  endfunction

  function int unsigned random_length();
    if (chance(long_percent)) return random_range(long_min, long_max);
    return random_range(1, 256);
  endfunction

  // Address whose window of length bytes runs into the next page
  function longint unsigned straddle_address(int unsigned length);
    longint unsigned page = page_low + ($urandom % (page_high - page_low));
    return (page + 1) * PAGE_BYTES - random_range(1, length - 1);
  endfunction

  function longint unsigned line_address(longint unsigned addr, int unsigned length);
    if (straddle_percent != 0 && length > 1 && page_high > page_low) begin
      if (chance(straddle_percent)) return straddle_address(length);
    end
    return addr;
  endfunction

  // One random request of the given kind or of a weighted kind, or null when no free address
  // was found
  function arn_tb_request random_request(int kind = -1);
    arn_tb_request req;
    int unsigned pick;
    bit [SRC_W-1:0] source;
    bit [PART_W-1:0] partition;
    bit [STREAM_W-1:0] stream;
    bit unordered;
    int unsigned size;
    longint unsigned addr;
    int unsigned length;
    opcode_e opcode;
    bit [SRC_W+STREAM_W-1:0] key;

    // Draw the fields that every kind takes
    source = sources[$urandom%sources.size()];
    partition = partitions[$urandom%partitions.size()];
    stream = $urandom % num_streams;
    unordered = chance(unordered_percent);

    // Turn a weighted draw into a kind. It is drawn after the fields, the order in which the
    // build with coverage has always drawn them, so that the fixed seeds keep their stimulus.
    if (kind < 0) begin
      pick = $urandom % (read_weight + write_weight + atomic_weight + malformed_weight);
      if (pick < read_weight) kind = KindRead;
      else if (pick < read_weight + write_weight) kind = KindWrite;
      else if (pick < read_weight + write_weight + atomic_weight) kind = KindAtomic;
      else kind = KindMalformed;
    end

    // Draw the key into a variable first. Verilator evaluates the right side of an
    // assignment to a concatenation once per part, which would draw source and stream apart.
    if (keys.size() != 0) begin
      key = keys[$urandom%keys.size()];
      {source, stream} = key;
    end
    for (int attempt = 0; attempt < 16; attempt++) begin
      if (kind == KindRead || kind == KindWrite) begin
        addr = random_address(rw_alignment);
        length = random_length();
        addr = line_address(addr, length);
      end
      if (kind == KindRead) begin
        req = build(OP_READ, addr, length, source, stream, unordered, partition);
      end else if (kind == KindWrite) begin
        req = build(OP_WRITE, addr, length, source, stream, unordered, partition);
      end else if (kind == KindAtomic) begin
        opcode = opcode_e'(random_range(OP_ATOMIC_STORE, OP_ATOMIC_COMPARE));
        if (opcode == OP_ATOMIC_COMPARE) begin
          size = 2 << ($urandom % 5);
          req = build(opcode, random_address(size / 2), size, source, stream, unordered,
                      partition, amo_e'($urandom % 8));
        end else begin
          size = 1 << ($urandom % 4);
          req = build(opcode, random_address(size), size, source, stream, unordered, partition,
                      amo_e'($urandom % 8));
        end
      end else begin
        req = malformed_request(source, stream, unordered, partition);
      end
      if (lines_free(req)) begin
        if (repeat_rtag_percent != 0 && last_rtag.exists(source)) begin
          if (chance(repeat_rtag_percent)) req.hdr.rtag = last_rtag[source];
        end
        return req;
      end
      next_rtag--;
    end
    return null;
  endfunction

  // Malformed header of a random kind
  function arn_tb_request malformed_request(bit [SRC_W-1:0] source, bit [STREAM_W-1:0] stream,
                                           bit unordered, bit [PART_W-1:0] partition);
    arn_tb_request req;
    int unsigned kind = $urandom % 4;
    int unsigned size;
    case (kind)
      0: begin
        req = build(OP_READ, random_address(1), random_length(), source, stream, unordered,
                    partition);
        req.hdr.opcode = opcode_e'(random_range(7, 15));
        set_dcount(req, $urandom % 4);
      end
      1: begin
        case ($urandom % 4)
          0: begin
            req = build(OP_READ, random_address(1), 8, source, stream, unordered, partition);
            req.hdr.length = chance(50) ? 0 : random_range(257, 511);
          end
          1: begin
            req = build(OP_WRITE, random_address(1), 8, source, stream, unordered, partition);
            req.hdr.length = chance(50) ? 0 : random_range(257, 511);
            set_dcount(req, $urandom % 4);
          end
          2: begin
            req = build(OP_ATOMIC_LOAD, random_address(8), 8, source, stream, unordered,
                        partition);
            req.hdr.opcode = opcode_e'(random_range(OP_ATOMIC_STORE, OP_ATOMIC_SWAP));
            req.hdr.length = 9'(3 + 2 * ($urandom % 3));
          end
          default: begin
            req = build(OP_ATOMIC_COMPARE, random_address(32), 8, source, stream, unordered,
                        partition);
            req.hdr.length = chance(50) ? 1 : 64;
          end
        endcase
      end
      2: begin
        if (chance(50)) begin
          size = 2 << ($urandom % 3);
          req = build(opcode_e'(random_range(OP_ATOMIC_STORE, OP_ATOMIC_SWAP)),
                      random_address(size) + 1, size, source, stream, unordered, partition);
        end else begin
          size = 4 << ($urandom % 4);
          req = build(OP_ATOMIC_COMPARE, random_address(size) + 1, size, source, stream,
                      unordered, partition);
        end
        set_dcount(req, 1);
      end
      default: begin
        case ($urandom % 3)
          0: begin
            req = build(OP_READ, random_address(1), random_length(), source, stream, unordered,
                        partition);
            set_dcount(req, random_range(1, 3));
          end
          1: begin
            req = build(OP_WRITE, random_address(1), random_length(), source, stream, unordered,
                        partition);
            set_dcount(req, (req.hdr.dcount + random_range(1, 3)) % 4);
          end
          default: begin
            req = build(OP_ATOMIC_SWAP, random_address(8), 8, source, stream, unordered,
                        partition);
            set_dcount(req, chance(50) ? 0 : random_range(2, 3));
          end
        endcase
      end
    endcase
    return req;
  endfunction

  // Pack requests into header flits, NOP slots included
  function void send(arn_tb_request requests[$], int unsigned gap_before = 0,
                     int unsigned data_delay = 0, int first_slot = -1);
    arn_tb_flit_group group = new();
    int unsigned slot = (first_slot >= 0) ? first_slot : 0;
    group.gap_before = gap_before;
    group.data_delay = data_delay;
    foreach (requests[i]) begin
      group.slots[slot] = requests[i];
      track(requests[i]);
      slot++;
    end
    queue.push_back(group);
  endfunction

  // Exactly fixed_slots headers from slot 0, retried in later cycles while no free address is
  // found, so no header flit leaves short
  task fill_group(arn_tb_flit_group group, int unsigned count, ref int unsigned made);
    arn_tb_request req;
    int unsigned kinds[$] = flit_kinds;
    kinds.shuffle();
    for (int s = 0; s < fixed_slots && made < count; s++) begin
      req = random_request((kinds.size() != 0) ? int'(kinds[s%kinds.size()]) : -1);
      while (req == null) begin
        @(vif.cb);
        release_completed();
        req = random_request((kinds.size() != 0) ? int'(kinds[s%kinds.size()]) : -1);
      end
      group.slots[s] = req;
      track(req);
      made++;
    end
  endtask

  // Random traffic until count requests were queued
  task generate_traffic(int unsigned count);
    arn_tb_request requests[$];
    arn_tb_request req;
    arn_tb_flit_group group;
    int unsigned slots;
    int unsigned made = 0;
    while (made < count && !stop_traffic) begin
      release_completed();
      if (in_flight >= max_outstanding || queue.size() > 4) begin
        @(vif.cb);
        continue;
      end
      group = new();
      if (fixed_slots != 0) begin
        fill_group(group, count, made);
      end else begin
        slots = random_range(1, max_slots);
        for (int s = 0; s < SLOTS_PER_FLIT && slots > 0 && made < count; s++) begin
          if (chance(nop_percent)) continue;
          req = random_request();
          if (req == null) break;
          group.slots[s] = req;
          track(req);
          made++;
          slots--;
        end
      end
      group.gap_before = chance(gap_percent) ? random_range(1, 6) : 0;
      queue.push_back(group);
      if (group.slots[0] == null && group.slots[1] == null && group.slots[2] == null &&
          group.slots[3] == null)
        @(vif.cb);
    end
  endtask

  function line_t header_flit(arn_tb_flit_group group);
    line_t flit;
    req_hdr_t hdr;
    for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
      if (group.slots[s] != null) begin
        hdr = group.slots[s].hdr;
      end else begin
        for (int w = 0; w < SLOT_W / 32; w++) hdr[w*32+:32] = $urandom;
        hdr.opcode = OP_NOP;
      end
      flit[s*SLOT_W+:SLOT_W] = hdr;
    end
    return flit;
  endfunction

  function void expand(arn_tb_flit_group group);
    flit_entry_t entry;
    bit first_data = 1'b1;
    entry.flit = header_flit(group);
    entry.req = null;
    entry.is_header = 1'b1;
    entry.delay = group.gap_before;
    pending.push_back(entry);
    for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
      if (group.slots[s] == null) continue;
      foreach (group.slots[s].data[k]) begin
        entry.flit = group.slots[s].data[k];
        entry.req = group.slots[s];
        entry.is_header = 1'b0;
        entry.delay = first_data ? group.data_delay : 0;
        first_data = 1'b0;
        pending.push_back(entry);
      end
    end
  endfunction


  task run();
    flit_entry_t entry;
    longint unsigned cycle;
    bit idle;
    forever begin
      @(vif.cb);
      cycle = vif.cb.cycle;

      // Account for the cycle that just ended
      if (vif.cb.rst_n) begin
        if (driving) begin
          if (!vif.cb.rx_ready)
            report_error($sformatf("port %0d: rx_ready low while the link held %0d credits",
                                   port, credits));
          else begin
            entry = pending.pop_front();
            credits--;
            flits_sent++;
            if (record_flits) flit_cycles.push_back(cycle);
            if (entry.is_header) begin
              int unsigned ordinal = 0;
              int unsigned data_flits = 0;
              for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
                if (current_group.slots[s] == null) continue;
                current_group.slots[s].header_cycle = cycle;
                current_group.slots[s].slot = s;
                current_group.slots[s].ordinal = ordinal++;
                data_flits += current_group.slots[s].data.size();
                sb.on_request(current_group.slots[s]);
                requests_sent++;
              end
              if (measure) begin
                measured_header_flits++;
                measured_headers += ordinal;
                if (header_flits_by_data.exists(data_flits)) header_flits_by_data[data_flits]++;
                else header_flits_by_data[data_flits] = 1;
              end
              if (ordinal >= 2) pair_cycle = cycle;
              if (ordinal != 0) coverage.cg_request_flit.sample(ordinal);
            end else begin
              sb.on_data_flit(entry.req, cycle);
            end
          end
        end
        if (vif.cb.rx_credit_return) credits++;
        if (record_flits && vif.cb.rx_credit_return) credit_cycles.push_back(cycle);
        if (measure && vif.cb.rx_credit_return) measured_returns++;
        if (credits > RX_DEPTH) begin
          report_error($sformatf("port %0d: more credits returned than flits sent", port));
          credits = RX_DEPTH;
        end
      end
      driving = 1'b0;
      if (measure && vif.cb.rst_n && !vif.cb.rx_ready) not_ready_cycles++;

      // Reset drops the flit group in progress
      if (!vif.cb.rst_req) begin
        pending.delete();
        credits = RX_DEPTH;
        tokens = 0;
        vif.cb.rx_valid <= 1'b0;
        continue;
      end

      // Earn a share of a flit each cycle, capped to limit catch-up bursts
      if (rate_hundredths != 0) tokens = (tokens + rate_hundredths > 200) ? 200 :
          tokens + rate_hundredths;

      if (pending.size() == 0 && queue.size() != 0) begin
        current_group = queue.pop_front();
        expand(current_group);
      end
      if (pending.size() != 0 && pending[0].delay != 0) begin
        pending[0].delay--;
      end else if (cycle + 1 >= hold_until) begin
        idle = 1'b0;
        if (idle_percent != 0) idle = chance(idle_percent);
        if (!idle && pending.size() != 0 && (rate_hundredths == 0 || tokens >= 100)) begin
          if (measure) wanted_cycles++;
          if (credits > 0) begin
            driving = 1'b1;
            if (measure) measured_flits++;
            if (rate_hundredths != 0) tokens -= 100;
          end else if (measure) begin
            held_off_cycles++;
          end
        end
      end
      vif.cb.rx_valid <= driving;
      if (driving) vif.cb.rx_flit <= pending[0].flit;
    end
  endtask
endclass
