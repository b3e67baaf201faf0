// Scoreboard against the reference model

typedef struct {
  bit [15:0] id;
  longint unsigned addr;
  int unsigned len;
  int unsigned size;
  int unsigned burst;
  int unsigned cache;
  int unsigned prot;
  int unsigned qos;
  int unsigned atop;
  longint unsigned valid_cycle;
} axi_addr_t;

typedef struct {
  line_t data;
  strobe_t strobe;
  bit last;
} w_beat_t;

typedef struct {
  longint unsigned cycle;
  int unsigned version;
} done_seen_t;

// A response header as the scoreboard matched it when it left, for the regulator model
class arn_tb_left_header;
  rsp_hdr_t rsp;
  arn_tb_request pick;
  arn_tb_request fitting[$];
  line_t data[$];
  bit data_in;
endclass

class arn_tb_scoreboard;
  arn_tb_model model;
  int unsigned num_tags;

  // Outstanding requests of each port by source and requester tag, oldest first
  arn_tb_request by_tag[NUM_PORTS][bit [23:0]][$];

  // The same requests grouped by a hash of their transfers, so that a search for twins looks
  // at one small group instead of every outstanding request
  arn_tb_request by_transfer[NUM_PORTS][longint unsigned][$];
  arn_tb_request order_queue[NUM_PORTS][bit [17:0]][$];
  arn_tb_request ar_wait[NUM_PORTS][$];
  arn_tb_request aw_wait[NUM_PORTS][$];
  arn_tb_request tag_map[NUM_PORTS][int unsigned];
  arn_tb_request completed[NUM_PORTS][$];
  int unsigned next_seq[NUM_PORTS];
  int unsigned outstanding[NUM_PORTS];

  // Every request handled since reset, for directed checks
  arn_tb_request history[$];

  done_seen_t done_seen[$];

  // Order-list entries taken by the specification's rule, keys counted when they become live at
  // the header flit and freed when their last ordered response header leaves
  int unsigned set_live[NUM_PORTS][int unsigned];
  int unsigned set_ways[NUM_PORTS][int unsigned];
  bit in_overflow[NUM_PORTS][bit [17:0]];
  bit unlisted[NUM_PORTS][bit [17:0]];
  int unsigned overflow_used[NUM_PORTS];
  int unsigned overflow_peak[NUM_PORTS];
  int unsigned set_live_peak[NUM_PORTS];
  int unsigned full_table_keys[NUM_PORTS];

  // Read lines of permitted requests, from the first AR or AW to the response
  int unsigned lines_held[NUM_PORTS];

  // W beats of the burst in progress on each port
  w_beat_t w_open[NUM_PORTS][$];

  // Requests picked for the response headers of a flit whose data flits have not all arrived
  arn_tb_request header_picks[NUM_PORTS][$];

  // Answered requests whose response another outstanding one would have given as well, with
  // that one beside it. Its AXI ID stays in use until the design shows which was answered.
  arn_tb_request alike_answered[NUM_PORTS][$];
  arn_tb_request alike_waiting[NUM_PORTS][$];

  // Response headers in the order they left, until the regulator model retires them, and the
  // same until their data flits are in
  arn_tb_left_header left_headers[NUM_PORTS][$];
  arn_tb_left_header left_unanswered[NUM_PORTS][$];

  int unsigned twins_moved;
  int unsigned ids_traded;
  int unsigned tags_repeated;
  int unsigned responses_checked;
  int unsigned status_count[4];
  int unsigned axi_checked;

  function new(arn_tb_model model, int unsigned num_tags);
    this.model = model;
    this.num_tags = num_tags;
  endfunction

  function void reset();
    foreach (by_tag[p]) begin
      by_tag[p].delete();
      by_transfer[p].delete();
      order_queue[p].delete();
      ar_wait[p].delete();
      aw_wait[p].delete();
      tag_map[p].delete();
      completed[p].delete();
      outstanding[p] = 0;
      lines_held[p] = 0;
      w_open[p].delete();
      header_picks[p].delete();
      alike_answered[p].delete();
      alike_waiting[p].delete();
      left_headers[p].delete();
      left_unanswered[p].delete();
    end
    history.delete();
    done_seen.delete();
    clear_order_occupancy();
  endfunction

  function void clear_order_occupancy();
    foreach (set_live[p]) begin
      set_live[p].delete();
      set_ways[p].delete();
      in_overflow[p].delete();
      unlisted[p].delete();
      overflow_used[p] = 0;
      overflow_peak[p] = 0;
      set_live_peak[p] = 0;
      full_table_keys[p] = 0;
    end
  endfunction

  // A key with no ordered request outstanding takes a way of its set, else an overflow entry
  function void key_live(int unsigned port, bit [17:0] key);
    int unsigned set_index = order_set(key[17:STREAM_W], key[STREAM_W-1:0], NUM_ORDER_SETS);
    if (!set_live[port].exists(set_index)) begin
      set_live[port][set_index] = 0;
      set_ways[port][set_index] = 0;
    end
    set_live[port][set_index]++;
    if (set_live[port][set_index] > set_live_peak[port])
      set_live_peak[port] = set_live[port][set_index];
    if (set_ways[port][set_index] < NUM_ORDER_WAYS) begin
      set_ways[port][set_index]++;
      coverage.on_order_place(COV_WAY);
    end else if (overflow_used[port] < NUM_ORDER_OVERFLOW) begin
      in_overflow[port][key] = 1'b1;
      overflow_used[port]++;
      if (overflow_used[port] > overflow_peak[port]) overflow_peak[port] = overflow_used[port];
      coverage.on_order_place(COV_OVERFLOW);
    end else begin
      unlisted[port][key] = 1'b1;
      full_table_keys[port]++;
      coverage.on_order_place(COV_TABLE_FULL);
    end
  endfunction

  function void key_free(int unsigned port, bit [17:0] key);
    int unsigned set_index = order_set(key[17:STREAM_W], key[STREAM_W-1:0], NUM_ORDER_SETS);
    set_live[port][set_index]--;
    if (in_overflow[port].exists(key)) begin
      in_overflow[port].delete(key);
      overflow_used[port]--;
    end else if (unlisted[port].exists(key)) begin
      unlisted[port].delete(key);
    end else begin
      set_ways[port][set_index]--;
    end
  endfunction

  // Hash of the fields that same_transfers compares
  function longint unsigned hash_transfers(arn_tb_request req);
    return req.hdr.addr ^ {req.hdr.qos, req.hdr.cache, req.hdr.length, req.hdr.amo,
                           req.hdr.opcode, 40'b0};
  endfunction

  // Enter or remove a request under its tag, keeping the transfer groups in step
  function void list_request(int unsigned port, bit [23:0] tag_key, arn_tb_request req);
    if (is_listed(req)) unlist_request(port, tag_key, req);
    by_tag[port][tag_key].push_back(req);
    req.transfer_hash = hash_transfers(req);
    by_transfer[port][req.transfer_hash].push_back(req);
  endfunction

  function void unlist_request(int unsigned port, bit [23:0] tag_key, arn_tb_request req);
    longint unsigned hash = req.transfer_hash;
    for (int i = by_tag[port][tag_key].size() - 1; i >= 0; i--)
      if (by_tag[port][tag_key][i] == req) by_tag[port][tag_key].delete(i);
    if (by_tag[port][tag_key].size() == 0) by_tag[port].delete(tag_key);
    for (int i = by_transfer[port][hash].size() - 1; i >= 0; i--)
      if (by_transfer[port][hash][i] == req) by_transfer[port][hash].delete(i);
    if (by_transfer[port][hash].size() == 0) by_transfer[port].delete(hash);
  endfunction

  function int unsigned total_outstanding();
    int unsigned total = 0;
    foreach (outstanding[p]) total += outstanding[p];
    return total;
  endfunction

  // Candidate table versions
  function void candidate_versions(arn_tb_request req, ref int unsigned versions[$]);
    int unsigned high = model.latest_version();
    int unsigned observed;
    req.version_low = model.version_at(req.xlat_cycle);
    if (!req.version_open) begin
      req.version_high = model.version_at(req.xlat_cycle + req.timing_slack);
      if (req.version_high < high) high = req.version_high;
    end
    if (req.responded) begin
      observed = model.version_at(req.response_cycle);
      if (observed < high) high = observed;
    end
    versions.delete();
    for (int unsigned v = req.version_low; v <= high; v++) versions.push_back(v);
  endfunction

  function decision_t decision(arn_tb_request req, int unsigned version);
    if (!req.decisions.exists(version)) req.decisions[version] = model.decide(req, version);
    return req.decisions[version];
  endfunction

  function bit may_permit(arn_tb_request req);
    int unsigned versions[$];
    if (req.issue_ruled_out) return 1'b0;
    candidate_versions(req, versions);
    foreach (versions[i]) if (decision(req, versions[i]).permit) return 1'b1;
    return 1'b0;
  endfunction

  function bit must_permit(arn_tb_request req);
    int unsigned versions[$];
    candidate_versions(req, versions);
    foreach (versions[i]) if (!decision(req, versions[i]).permit) return 1'b0;
    return 1'b1;
  endfunction

  // Header flit accepted
  function void on_request(arn_tb_request req);
    bit [23:0] tag_key = {req.hdr.source, req.hdr.rtag};
    longint unsigned xlat_cycle = req.header_cycle + (req.ordinal < 2 ? 2 : 3);

    req.seq = next_seq[req.port]++;
    model.decode(req);
    req.xlat_cycle = xlat_cycle;
    req.version_open = req.timing_slack < 0;
    history.push_back(req);

    if (by_tag[req.port].exists(tag_key)) tags_repeated++;
    list_request(req.port, tag_key, req);
    outstanding[req.port]++;
    if (!req.hdr.unordered) begin
      if (!order_queue[req.port].exists(req.key())) key_live(req.port, req.key());
      order_queue[req.port][req.key()].push_back(req);
    end
    add_waiting(req);
  endfunction

  function void add_waiting(arn_tb_request req);
    int position;
    if (req.malformed != RSN_NONE || !may_permit(req)) return;
    if (req.is_read()) begin
      foreach (ar_wait[req.port][i]) if (ar_wait[req.port][i] == req) return;
      position = ar_wait[req.port].size();
      while (position > 0 && ar_wait[req.port][position-1].seq > req.seq) position--;
      ar_wait[req.port].insert(position, req);
    end else begin
      foreach (aw_wait[req.port][i]) if (aw_wait[req.port][i] == req) return;
      position = aw_wait[req.port].size();
      while (position > 0 && aw_wait[req.port][position-1].seq > req.seq) position--;
      aw_wait[req.port].insert(position, req);
    end
  endfunction

  function void remove_waiting(int unsigned port, arn_tb_request req);
    for (int i = ar_wait[port].size() - 1; i >= 0; i--) if (ar_wait[port][i] == req) ar_wait[port].delete(i);
    for (int i = aw_wait[port].size() - 1; i >= 0; i--) if (aw_wait[port][i] == req) aw_wait[port].delete(i);
  endfunction

  // A new table can permit requests that were denied by every earlier candidate
  function void on_commit();
    foreach (by_tag[p]) foreach (by_tag[p][k]) foreach (by_tag[p][k][i])
      if (by_tag[p][k][i].bursts_issued == 0) add_waiting(by_tag[p][k][i]);
  endfunction

  function void on_data_flit(arn_tb_request req, longint unsigned cycle);
    req.data_flits_sent++;
    req.data_done_cycle = cycle;
  endfunction

  // Whether an address is the next burst of req on its fabric page. Before the first burst that
  // page is still open, so every table that may permit the request offers its own.
  function bit next_burst_at(arn_tb_request req, longint unsigned addr,
                             output bit [PAGE_W-1:0] page);
    int unsigned versions[$];
    decision_t candidate;
    page = req.fabric_page;
    if (req.bursts_issued != 0) return model.burst_address(req, req.bursts_issued, page) == addr;
    candidate_versions(req, versions);
    foreach (versions[i]) begin
      candidate = decision(req, versions[i]);
      if (candidate.permit && model.burst_address(req, 0, candidate.page) == addr) begin
        page = candidate.page;
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Match an AR or AW to the oldest waiting request whose next burst it carries, with the cache,
  // QoS and atomic fields of its header
  function arn_tb_request match_address(int unsigned port, bit is_write, axi_addr_t addr);
    arn_tb_request waiting[$];
    arn_tb_request found;
    arn_tb_request req;
    burst_t burst;
    bit [PAGE_W-1:0] page;
    waiting = is_write ? aw_wait[port] : ar_wait[port];
    found = null;
    foreach (waiting[i]) begin
      req = waiting[i];
      burst = req.bursts[req.bursts_issued];
      if (burst.beats == addr.len + 1 && addr.cache == req.hdr.cache &&
          addr.qos == req.hdr.qos && (!is_write || addr.atop == expected_atop(req)) &&
          next_burst_at(req, addr.addr, page)) begin
        found = req;
        found.fabric_page = page;
        break;
      end
      // A request that the regulator model may have refused is refused when passed over
      if (req.bursts_issued == 0) begin
        if (must_permit(req) && req.rate_outcome != RATE_EITHER)
          report_error($sformatf("port %0d: %s at 0x%0h overtook permitted %s", port,
                                 is_write ? "AW" : "AR", addr.addr, req.describe()));
        else req.issue_ruled_out = 1'b1;
      end
    end
    waiting = waiting.find(r) with (!r.issue_ruled_out && r.bursts_issued < r.bursts.size() &&
                                r != found);
    if (found != null && found.bursts_issued + 1 < found.bursts.size()) begin
      waiting.push_back(found);
      waiting.sort(r) with (r.seq);
    end
    if (is_write) aw_wait[port] = waiting;
    else ar_wait[port] = waiting;
    return found;
  endfunction

  function void claim_id(int unsigned port, arn_tb_request req, axi_addr_t addr, string channel);
    if (addr.id >= num_tags)
      report_error($sformatf("port %0d: %s ID %0d outside the tag range", port, channel, addr.id));
    if (req.bursts_issued == 0) begin
      // Trade in a statement of its own, see chance()
      if (tag_map[port].exists(addr.id)) begin
        if (!trade_id(port, addr.id))
          report_error($sformatf("port %0d: %s ID %0d reused while %s is outstanding", port,
                                 channel, addr.id, tag_map[port][addr.id].describe()));
      end
      forget_spare_id(port, addr.id);
      tag_map[port][addr.id] = req;
      lines_held[port] += req.r_expected;
      req.axi_id = addr.id;
      req.axi_valid_cycle = addr.valid_cycle;
    end else begin
      check(addr.id == req.axi_id, $sformatf(
            "port %0d: second burst ID %0d differs from the first (%0d) for %s", port, addr.id,
            req.axi_id, req.describe()));
    end
    req.bursts_issued++;
  endfunction

  function void on_ar(int unsigned port, axi_addr_t addr);
    arn_tb_request req = match_address(port, 1'b0, addr);
    if (req == null) begin
      report_error($sformatf(
                   "port %0d: AR addr 0x%0h len %0d id %0d matches no permitted read (cycle %0d)",
                   port, addr.addr, addr.len, addr.id, addr.valid_cycle));
      return;
    end
    axi_checked++;
    check(addr.size == AXI_SIZE_LINE && addr.burst == AXI_BURST_INCR &&
          addr.prot == AXI_PROT_DEFAULT && addr.cache == req.hdr.cache && addr.qos == req.hdr.qos,
          $sformatf("port %0d: AR attributes size %0d burst %0d prot %0d cache %0d qos %0d for %s",
                    port, addr.size, addr.burst, addr.prot, addr.cache, addr.qos, req.describe()));
    claim_id(port, req, addr, "AR");
  endfunction

  function bit [5:0] expected_atop(arn_tb_request req);
    case (req.hdr.opcode)
      OP_ATOMIC_STORE: return ATOP_STORE | 6'(req.hdr.amo);
      OP_ATOMIC_LOAD: return ATOP_LOAD | 6'(req.hdr.amo);
      OP_ATOMIC_SWAP: return ATOP_SWAP;
      OP_ATOMIC_COMPARE: return ATOP_COMPARE;
      default: return ATOP_NONE;
    endcase
  endfunction

  function void on_aw(int unsigned port, axi_addr_t addr);
    arn_tb_request req = match_address(port, 1'b1, addr);
    int unsigned size;
    bit [AXI_BURST_W-1:0] burst;
    if (req == null) begin
      report_error($sformatf(
                   "port %0d: AW addr 0x%0h len %0d id %0d matches no permitted write (cycle %0d)",
                   port, addr.addr, addr.len, addr.id, addr.valid_cycle));
      return;
    end
    axi_checked++;
    size = is_atomic(req.hdr.opcode) ? log2_size(req.hdr.length) : AXI_SIZE_LINE;

    // AtomicCompare aligned only to half its size is a wrapping burst
    burst = (req.hdr.opcode == OP_ATOMIC_COMPARE && req.hdr.addr % req.hdr.length != 0) ?
        AXI_BURST_WRAP : AXI_BURST_INCR;
    check(addr.size == size && addr.burst == burst && addr.prot == AXI_PROT_DEFAULT &&
          addr.cache == req.hdr.cache && addr.qos == req.hdr.qos && addr.atop == expected_atop(req),
          $sformatf(
          "port %0d: AW attributes size %0d burst %0d prot %0d cache %0d qos %0d atop 0x%0h for %s",
          port, addr.size, addr.burst, addr.prot, addr.cache, addr.qos, addr.atop, req.describe()));
    check(req.data_flits_sent == req.hdr.dcount && addr.valid_cycle > req.data_done_cycle,
          $sformatf("port %0d: AWVALID at cycle %0d before the last data flit (%0d of %0d, cycle %0d) of %s",
                    port, addr.valid_cycle, req.data_flits_sent, req.hdr.dcount,
                    req.data_done_cycle, req.describe()));
    claim_id(port, req, addr, "AW");
  endfunction

  // One W beat against the line it must carry for request req
  function bit beat_fits(arn_tb_request req, int unsigned burst_number, int unsigned index,
                         w_beat_t beat);
    burst_t burst = req.bursts[burst_number];
    int unsigned flit = burst.first_flit + index;
    longint unsigned line_index = req.first_byte / LINE_BYTES + flit;
    strobe_t strobe = line_strobe(line_index, req.first_byte, req.last_byte);
    line_t mask = strobe_mask(strobe);
    if (index >= burst.beats) return 1'b0;
    return beat.strobe == strobe && (beat.data & mask) == (req.data[flit] & mask) &&
        beat.last == (index == burst.beats - 1);
  endfunction

  // Beats already written by the owner, then the beats of the open burst up to count
  function bit beats_fit(arn_tb_request owner, arn_tb_request req, int unsigned port,
                         int unsigned count);
    w_beat_t beat;
    foreach (owner.w_data[i]) begin
      beat = '{data: owner.w_data[i], strobe: owner.w_strobe[i], last: owner.w_last[i]};
      if (!beat_fits(req, owner.w_burst[i], owner.w_index[i], beat)) return 1'b0;
    end
    for (int unsigned k = 0; k < count; k++)
      if (!beat_fits(req, owner.bursts_written, k, w_open[port][k])) return 1'b0;
    return 1'b1;
  endfunction

  // One W beat as the memory model pairs it with its AW. The owner and, while it is open, every
  // later twin are candidates, and the beats so far must fit at least one of them. Report only
  // the beat that leaves no candidate, so one wrong beat gives one error here.
  function void on_w_beat(int unsigned port, axi_addr_t addr, int unsigned index, w_beat_t beat,
                          longint unsigned cycle);
    arn_tb_request owner;
    arn_tb_request twins[$];
    arn_tb_request candidates[$];
    arn_tb_request survivors[$];
    string names;

    if (index == 0) w_open[port].delete();
    w_open[port].push_back(beat);
    if (!tag_map[port].exists(addr.id)) return;
    owner = tag_map[port][addr.id];
    if (owner.bursts_written >= owner.bursts.size()) return;

    // Collect the candidates
    candidates.push_back(owner);
    if (binding_open(owner)) begin
      twins_of(owner, twins);
      foreach (twins[i]) if (twins[i].seq > owner.seq) candidates.push_back(twins[i]);
    end

    // Narrow them by the beats so far
    candidates = candidates.find(c) with (beats_fit(owner, c, port, w_open[port].size() - 1));
    if (candidates.size() == 0) return;
    survivors = candidates.find(c) with (beats_fit(owner, c, port, w_open[port].size()));
    foreach (candidates[i]) names = {names, $sformatf(" %0d", candidates[i].seq)};
    check(survivors.size() != 0, $sformatf(
          "port %0d: W beat %0d of burst %0d for AXI ID %0d at cycle %0d (WSTRB 0x%0h WLAST %0d) fits none of %0d candidate requests (req%s), owner so far %s",
          port, index, owner.bursts_written, addr.id, cycle, beat.strobe, beat.last,
          candidates.size(), names, owner.describe()));
  endfunction

  // One W burst, paired with its AW by the memory model
  function void on_w_burst(int unsigned port, axi_addr_t addr, w_beat_t beats[$]);
    arn_tb_request req;
    burst_t burst;
    if (!tag_map[port].exists(addr.id)) return;
    req = tag_map[port][addr.id];
    if (req.bursts_written >= req.bursts.size()) begin
      report_error($sformatf("port %0d: extra W burst for %s", port, req.describe()));
      return;
    end
    burst = req.bursts[req.bursts_written];
    check(beats.size() == burst.beats, $sformatf("port %0d: %0d W beats, expected %0d, for %s",
                                                 port, beats.size(), burst.beats, req.describe()));
    foreach (beats[i]) begin
      req.w_data.push_back(beats[i].data);
      req.w_strobe.push_back(beats[i].strobe);
      req.w_last.push_back(beats[i].last);
      req.w_burst.push_back(req.bursts_written);
      req.w_index.push_back(i);
    end
    req.bursts_written++;
    if (!binding_open(req)) check_w_beats(req);
  endfunction

  // Stored W beats against the data flits of the request that owns them
  function void check_w_beats(arn_tb_request req);
    burst_t burst;
    int unsigned flit;
    longint unsigned line_index;
    strobe_t strobe;
    line_t mask;
    for (int unsigned i = req.w_checked; i < req.w_data.size(); i++) begin
      burst = req.bursts[req.w_burst[i]];
      if (req.w_index[i] >= burst.beats) continue;
      flit = burst.first_flit + req.w_index[i];
      line_index = req.first_byte / LINE_BYTES + flit;
      strobe = line_strobe(line_index, req.first_byte, req.last_byte);
      mask = strobe_mask(strobe);
      check(req.w_strobe[i] == strobe, $sformatf(
            "port %0d: WSTRB of beat %0d is 0x%0h, expected 0x%0h, for %s", req.port,
            req.w_index[i], req.w_strobe[i], strobe, req.describe()));
      check((req.w_data[i] & mask) == (req.data[flit] & mask), $sformatf(
            "port %0d: WDATA of beat %0d differs from data flit %0d for %s", req.port,
            req.w_index[i], flit, req.describe()));
      check(req.w_last[i] == (req.w_index[i] == burst.beats - 1), $sformatf(
            "port %0d: WLAST %0d on beat %0d of %0d for %s", req.port, req.w_last[i],
            req.w_index[i], burst.beats, req.describe()));
    end
    req.w_checked = req.w_data.size();
  endfunction

  // Data of a written line as it left on W, or the data flit when no beat was stored
  function line_t written_line(arn_tb_request req, int unsigned flit);
    foreach (req.w_data[i])
      if (req.bursts[req.w_burst[i]].first_flit + req.w_index[i] == flit) return req.w_data[i];
    return req.data[flit];
  endfunction

  // Requests whose AXI transfers cannot be told apart
  function bit same_transfers(arn_tb_request a, arn_tb_request b);
    return a.port == b.port && a.hdr.opcode == b.hdr.opcode && a.hdr.amo == b.hdr.amo &&
        a.hdr.addr == b.hdr.addr && a.hdr.length == b.hdr.length &&
        a.hdr.cache == b.hdr.cache && a.hdr.qos == b.hdr.qos && a.malformed == RSN_NONE &&
        b.malformed == RSN_NONE;
  endfunction

  // Unanswered requests with the same transfers as req, in request order
  function void twins_of(arn_tb_request req, ref arn_tb_request twins[$]);
    arn_tb_request group[$];
    longint unsigned hash = hash_transfers(req);
    twins.delete();
    if (!by_transfer[req.port].exists(hash)) return;
    group = by_transfer[req.port][hash];
    foreach (group[i])
      if (group[i] != req && same_transfers(req, group[i])) twins.push_back(group[i]);
    twins.sort(r) with (r.seq);
  endfunction

  function bit could_permit(arn_tb_request req);
    int unsigned versions[$];
    candidate_versions(req, versions);
    foreach (versions[i]) if (decision(req, versions[i]).permit) return 1'b1;
    return 1'b0;
  endfunction

  // Transfers go to twins in decision order, so their owner is open while a later twin waits
  // and this or an earlier bound twin may still turn out denied
  function bit binding_open(arn_tb_request req);
    arn_tb_request twins[$];
    bit later = 1'b0;
    bit doubt = !must_permit(req);
    twins_of(req, twins);
    foreach (twins[i]) begin
      if (twins[i].seq > req.seq) later = 1'b1;
      else if (twins[i].bursts_issued != 0 && !must_permit(twins[i])) doubt = 1'b1;
    end
    return later && doubt;
  endfunction

  function void copy_binding(arn_tb_request from, arn_tb_request to);
    to.bursts_issued = from.bursts_issued;
    to.bursts_written = from.bursts_written;
    to.fabric_page = from.fabric_page;
    to.axi_id = from.axi_id;
    to.axi_valid_cycle = from.axi_valid_cycle;
    to.r_seen = from.r_seen;
    to.b_seen = from.b_seen;
    to.worst_resp = from.worst_resp;
    to.read_lines = from.read_lines;
    to.w_data = from.w_data;
    to.w_strobe = from.w_strobe;
    to.w_last = from.w_last;
    to.w_burst = from.w_burst;
    to.w_index = from.w_index;
    to.w_checked = 0;
    to.issue_ruled_out = 1'b0;
  endfunction

  // Hand the transfers bound to req on to the next twin, and each twin's own to the one after
  // it, until a twin without transfers takes them
  function void shift_binding(arn_tb_request req);
    arn_tb_request twins[$];
    arn_tb_request carry = new();
    arn_tb_request held;
    arn_tb_request empty = new();
    twins_of(req, twins);
    copy_binding(req, carry);
    copy_binding(empty, req);
    req.issue_ruled_out = 1'b1;
    foreach (twins[i]) begin
      if (twins[i].seq < req.seq) continue;
      held = new();
      copy_binding(twins[i], held);
      copy_binding(carry, twins[i]);
      tag_map[req.port][twins[i].axi_id] = twins[i];
      if (twins[i].uses_aw())
        check(twins[i].data_flits_sent == twins[i].hdr.dcount &&
              twins[i].axi_valid_cycle > twins[i].data_done_cycle, $sformatf(
              "port %0d: AWVALID at cycle %0d before the last data flit (%0d of %0d, cycle %0d) of %s",
              req.port, twins[i].axi_valid_cycle, twins[i].data_flits_sent, twins[i].hdr.dcount,
              twins[i].data_done_cycle, twins[i].describe()));
      $display("[%0d] port %0d: AXI ID %0d moves from req %0d to its twin req %0d, which an earlier table decided differently",
               (cfg_vif != null) ? cfg_vif.cycle : 0, req.port, twins[i].axi_id, req.seq,
               twins[i].seq);
      twins_moved++;
      if (twins[i].bursts_issued == twins[i].bursts.size()) remove_waiting(req.port, twins[i]);
      carry = held;
      if (carry.bursts_issued == 0) return;
    end
    report_error($sformatf("port %0d: AXI ID %0d matches no permitted twin of %s", req.port,
                           carry.axi_id, req.describe()));
  endfunction

  function void note_resp(arn_tb_request req, bit [1:0] resp);
    if (resp == AXI_DECERR) req.worst_resp = AXI_DECERR;
    else if (resp == AXI_SLVERR && req.worst_resp != AXI_DECERR) req.worst_resp = AXI_SLVERR;
  endfunction

  function void apply_atomic(arn_tb_request req);
    longint unsigned line_index = model.fabric_line(req, 0);
    line_t old_line = model.read_line(req.port, line_index);
    model.memory[req.port][line_index] = atomic_result(
        old_line, written_line(req, 0), req.hdr.addr % LINE_BYTES, req.hdr.length, req.hdr.opcode,
        req.hdr.amo);
  endfunction

  // Count an R beat against its request, which is returned, or null for a stray beat
  function arn_tb_request on_r(int unsigned port, bit [15:0] id, line_t data, bit [1:0] resp,
                               bit last);
    arn_tb_request req;
    longint unsigned line_index;
    line_t expected;
    bit expected_last;
    if (!tag_map[port].exists(id)) begin
      report_error($sformatf("port %0d: R beat for ID %0d with nothing outstanding", port, id));
      return null;
    end
    req = tag_map[port][id];
    if (req.r_seen >= req.r_expected) begin
      report_error($sformatf("port %0d: extra R beat for %s", port, req.describe()));
      return null;
    end
    line_index = model.fabric_line(req, req.r_seen);
    expected = model.read_line(port, line_index);
    if (resp inside {AXI_OKAY, AXI_EXOKAY})
      check(data == expected, $sformatf(
            "port %0d: memory line 0x%0h differs from the model shadow when read for %s", port,
            line_index, req.describe()));
    req.read_lines.push_back(expected);
    note_resp(req, resp);
    expected_last = (req.r_seen == req.bursts[0].beats - 1) || (req.r_seen == req.r_expected - 1);
    check(last == expected_last, $sformatf("port %0d: RLAST %0d on beat %0d of %s", port, last,
                                           req.r_seen, req.describe()));
    req.r_seen++;
    if (is_atomic(req.hdr.opcode) && resp inside {AXI_OKAY, AXI_EXOKAY}) apply_atomic(req);
    return req;
  endfunction

  // Count a B against its request, which is returned, or null for a stray B
  function arn_tb_request on_b(int unsigned port, bit [15:0] id, bit [1:0] resp);
    arn_tb_request req;
    burst_t burst;
    longint unsigned line_index;
    if (!tag_map[port].exists(id)) begin
      report_error($sformatf("port %0d: B for ID %0d with nothing outstanding", port, id));
      return null;
    end
    req = tag_map[port][id];
    if (req.b_seen >= req.b_expected) begin
      report_error($sformatf("port %0d: extra B for %s", port, req.describe()));
      return null;
    end
    note_resp(req, resp);
    if (resp inside {AXI_OKAY, AXI_EXOKAY}) begin
      if (req.hdr.opcode == OP_WRITE) begin
        burst = req.bursts[req.b_seen];
        for (int i = 0; i < burst.beats; i++) begin
          line_index = req.first_byte / LINE_BYTES + burst.first_flit + i;
          model.write_line(port, model.fabric_line(req, burst.first_flit + i),
                           written_line(req, burst.first_flit + i),
                           line_strobe(line_index, req.first_byte, req.last_byte));
        end
      end else if (req.hdr.opcode == OP_ATOMIC_STORE) begin
        apply_atomic(req);
      end
    end
    req.b_seen++;
    return req;
  endfunction

  // The tag is free once the header flit has left, before its data flits follow
  function void on_response_header(int unsigned port, rsp_hdr_t rsp, longint unsigned cycle);
    arn_tb_request req;
    arn_tb_request fitting[$];
    line_t no_data[$];
    arn_tb_left_header left = new();
    req = pick_answered(port, rsp, 1'b0, no_data, cycle, fitting);
    header_picks[port].push_back(req);
    left.rsp = rsp;
    left.pick = req;
    left.fitting = fitting;
    left_headers[port].push_back(left);
    left_unanswered[port].push_back(left);
    if (req == null) return;

    // Settle twins before the data flits, because R beats of a moved ID may still arrive
    settle_twins(req, rsp);
    if (req.bursts_issued != 0 && tag_map[port].exists(req.axi_id) && tag_map[port][req.axi_id] == req)
      tag_map[port].delete(req.axi_id);
  endfunction

  // A denied answer hands the transfers on to a later twin. A permitted answer without
  // transfers takes them from the earliest bound twin that may be denied, one twin at a time.
  function void settle_twins(arn_tb_request req, rsp_hdr_t rsp);
    arn_tb_request twins[$];
    arn_tb_request first;
    bit later = 1'b0;
    bit listed = is_listed(req);
    bit denied = rsp.status inside {ST_POISON, ST_FAULT};
    if (req.malformed != RSN_NONE || (req.bursts_issued != 0) != denied) return;
    twins_of(req, twins);
    if (twins.size() == 0) return;
    foreach (twins[i]) if (twins[i].seq > req.seq) later = 1'b1;
    if (req.bursts_issued != 0 && rsp.status inside {ST_POISON, ST_FAULT} && later &&
        !must_permit(req)) begin
      shift_binding(req);
      return;
    end
    if (req.bursts_issued != 0 || !(rsp.status inside {ST_OK, ST_FABRIC_ERROR}) ||
        !could_permit(req))
      return;
    for (int round = 0; round < twins.size() && req.bursts_issued == 0; round++) begin
      first = null;
      foreach (twins[i])
        if (first == null && twins[i].seq < req.seq && twins[i].bursts_issued != 0 &&
            !must_permit(twins[i]))
          first = twins[i];
      if (first == null) return;
      if (!listed) list_request(req.port, {req.hdr.source, req.hdr.rtag}, req);
      shift_binding(first);
      if (!listed) unlist_request(req.port, {req.hdr.source, req.hdr.rtag}, req);
    end
  endfunction

  // One response header and its data flits as they left the port
  function void on_response(int unsigned port, rsp_hdr_t rsp, line_t data[$],
                            longint unsigned cycle, longint unsigned valid_cycle);
    bit [23:0] tag_key = {rsp.source, rsp.rtag};
    arn_tb_request req;
    arn_tb_request head;
    bit [17:0] stream_key;
    int unsigned versions[$];
    decision_t candidate;
    rsp_hdr_t expected;
    rsp_hdr_t first_expected;
    bit matched;
    bit have_first;
    line_t expected_data;

    req = answered_request(port, rsp, data, cycle);
    if (req == null) begin
      report_error($sformatf(
                   "port %0d: response (op %0d status %0d reason %0d src 0x%0h rtag 0x%0h) for no outstanding request",
                   port, rsp.opcode, rsp.status, rsp.reason, rsp.source, rsp.rtag));
      return;
    end
    unlist_request(port, tag_key, req);
    outstanding[port]--;
    req.responded = 1'b1;
    req.response = rsp;
    req.response_cycle = cycle;
    req.response_valid_cycle = valid_cycle;
    responses_checked++;
    status_count[rsp.status]++;

    // Settle which of identical requests around a commit owns the transfers
    settle_twins(req, rsp);
    if (req.bursts_issued != 0) check_w_beats(req);

    // Stream order
    if (!req.hdr.unordered) begin
      stream_key = req.key();
      head = order_queue[port][stream_key][0];
      check(head == req, $sformatf("port %0d: %s answered before older %s of its stream", port,
                                   req.describe(), head.describe()));

      // Remove in place rather than copy, since one stream can hold a thousand requests
      for (int i = 0; i < order_queue[port][stream_key].size(); i++)
        if (order_queue[port][stream_key][i] == req) begin
          order_queue[port][stream_key].delete(i);
          break;
        end
      if (order_queue[port][stream_key].size() == 0) begin
        order_queue[port].delete(stream_key);
        key_free(port, stream_key);
      end
    end
    remove_waiting(port, req);

    // Header against every candidate table, or against the regulator model's refusal
    candidate_versions(req, versions);
    matched = 1'b0;
    have_first = 1'b0;
    check_regulated(port, req, rsp);
    if (answered_refused(req, rsp)) begin
      first_expected = refusal_header(req);
      have_first = 1'b1;
      matched = rsp == first_expected;
      req.chosen_version = req.rate_version;
      versions.delete();
    end
    // Newest first, so commit-done checks never blame an ambiguous request on an old table
    versions.reverse();
    foreach (versions[i]) begin
      candidate = decision(req, versions[i]);
      if (candidate.permit && req.bursts_issued == 0) continue;
      if (!candidate.permit && req.bursts_issued != 0) continue;
      if (candidate.permit && candidate.page != req.fabric_page) continue;
      expected = model.expected_header(req, candidate);
      if (!have_first) begin
        first_expected = expected;
        have_first = 1'b1;
      end
      if (rsp == expected) begin
        matched = 1'b1;
        req.chosen_version = versions[i];
        break;
      end
    end
    if (!have_first) begin
      if (req.bursts_issued != 0)
        report_error($sformatf(
                     "port %0d: %s reached AXI on page 0x%0h, which no candidate table permits",
                     port, req.describe(), req.fabric_page));
      else
        report_error($sformatf("port %0d: %s answered with status %0d but never reached AXI",
                               port, req.describe(), rsp.status));
    end else begin
      check(matched, $sformatf(
            "port %0d: %s answered op %0d status %0d reason %0d dcount %0d stream %0d, expected status %0d reason %0d dcount %0d%s",
            port, req.describe(), rsp.opcode, rsp.status, rsp.reason, rsp.dcount, rsp.stream,
            first_expected.status, first_expected.reason, first_expected.dcount,
            versions.size() > 1 ? " (one of several tables)" : ""));
    end
    if (req.bursts_issued != 0)
      check(req.fabric_done() && req.bursts_written == req.b_expected, $sformatf(
            "port %0d: %s answered before its fabric responses (R %0d of %0d, B %0d of %0d)", port,
            req.describe(), req.r_seen, req.r_expected, req.b_seen, req.b_expected));

    if (req.expected_reason >= 0)
      check(rsp.reason == req.expected_reason, $sformatf(
            "port %0d: %s has reason %0d, the test expects %0d", port, req.describe(), rsp.reason,
            req.expected_reason));

    if (matched) begin
      coverage.on_response(req.slot, req.malformed != RSN_NONE, req.straddle, rsp, req.hdr);
      sample_translation(req, rsp);
    end

    // Data flits
    if (matched) begin
      foreach (data[k]) begin
        expected_data = '0;
        if (rsp.status == ST_OK && k < req.read_lines.size()) expected_data = req.read_lines[k];
        check(data[k] == expected_data, $sformatf(
              "port %0d: response data flit %0d differs from the model for %s", port, k,
              req.describe()));
      end
    end

    // Commit-done seen while this old-table request was still outstanding
    if (matched) foreach (done_seen[i])
      if (req.chosen_version < done_seen[i].version && cycle >= done_seen[i].cycle)
        report_error($sformatf(
                     "COMMIT_DONE read as set at cycle %0d while %s of table %0d was outstanding",
                     done_seen[i].cycle, req.describe(), req.chosen_version));

    if (req.bursts_issued != 0 && tag_map[port].exists(req.axi_id) && tag_map[port][req.axi_id] == req)
      tag_map[port].delete(req.axi_id);
    if (req.bursts_issued != 0) lines_held[port] -= req.r_expected;
    completed[port].push_back(req);
  endfunction

  // A refused request is answered FAULT with reason RATE and no data, whatever its opcode
  function rsp_hdr_t refusal_header(arn_tb_request req);
    rsp_hdr_t rsp = '0;
    rsp.opcode = req.hdr.opcode;
    rsp.rtag = req.hdr.rtag;
    rsp.source = req.hdr.source;
    rsp.stream = req.hdr.stream;
    rsp.status = ST_FAULT;
    rsp.reason = RSN_RATE;
    return rsp;
  endfunction

  // A request that the regulator model may have refused takes the outcome its response shows
  function bit answered_refused(arn_tb_request req, rsp_hdr_t rsp);
    if (req.rate_outcome == RATE_EITHER) return rsp.status == ST_FAULT && rsp.reason == RSN_RATE;
    return req.rate_outcome == RATE_REFUSED;
  endfunction

  // Compare a response with the regulator outcome of its decision cycle
  function void check_regulated(int unsigned port, arn_tb_request req, rsp_hdr_t rsp);
    if (req.rate_outcome == RATE_PENDING) begin
      report_error($sformatf("port %0d: %s answered before the regulator model saw its decision",
                             port, req.describe()));
      return;
    end
    if (answered_refused(req, rsp)) begin
      check(rsp.status == ST_FAULT && rsp.reason == RSN_RATE && rsp.dcount == 0, $sformatf(
            "port %0d: %s refused by regulator %0d at cycle %0d, answered status %0d reason %0d dcount %0d",
            port, req.describe(), req.regulator, req.decision_cycle, rsp.status, rsp.reason,
            rsp.dcount));
      check(req.bursts_issued == 0, $sformatf("port %0d: refused %s reached AXI", port,
                                              req.describe()));
    end else if (rsp.reason == RSN_RATE) begin
      report_error($sformatf(
                   "port %0d: %s answered with reason RATE, the regulator model %s it at cycle %0d (regulator %0d)",
                   port, req.describe(), req.rate_outcome == RATE_ACCEPTED ? "accepted" :
                   "did not regulate", req.decision_cycle, req.regulator));
    end
  endfunction

  // Repeated requester tags

  function bit is_listed(arn_tb_request req);
    bit [23:0] tag_key = {req.hdr.source, req.hdr.rtag};
    if (!by_tag[req.port].exists(tag_key)) return 1'b0;
    foreach (by_tag[req.port][tag_key][i]) if (by_tag[req.port][tag_key][i] == req) return 1'b1;
    return 1'b0;
  endfunction

  function bit is_picked(int unsigned port, arn_tb_request req);
    foreach (header_picks[port][i]) if (header_picks[port][i] == req) return 1'b1;
    return 1'b0;
  endfunction

  // Oldest unanswered ordered request of a key, passing over those picked by response headers
  // when asked to
  function arn_tb_request stream_head(int unsigned port, bit [17:0] stream_key, bit skip_picked);
    if (!order_queue[port].exists(stream_key)) return null;
    foreach (order_queue[port][stream_key][i])
      if (!skip_picked || !is_picked(port, order_queue[port][stream_key][i]))
        return order_queue[port][stream_key][i];
    return null;
  endfunction

  // Whether the model would answer req in this cycle with this header, and with these data
  // flits when they are given
  function bit response_fits(arn_tb_request req, rsp_hdr_t rsp, bit with_data, line_t data[$],
                             longint unsigned cycle);
    int unsigned versions[$];
    int unsigned observed = model.version_at(cycle);
    decision_t candidate;
    line_t expected_data;
    bit header_fits = 1'b0;

    // A refused request fits its refusal only, which has no data
    if (req.rate_outcome == RATE_REFUSED)
      return rsp == refusal_header(req) && (!with_data || data.size() == 0);
    if (req.rate_outcome == RATE_EITHER && rsp == refusal_header(req))
      return !with_data || data.size() == 0;
    if (req.bursts_issued != 0 && !(req.fabric_done() && req.bursts_written == req.b_expected))
      return 1'b0;
    candidate_versions(req, versions);
    foreach (versions[i]) begin
      if (versions[i] > observed) continue;
      candidate = decision(req, versions[i]);
      if (candidate.permit != (req.bursts_issued != 0)) continue;
      if (candidate.permit && candidate.page != req.fabric_page) continue;
      if (rsp == model.expected_header(req, candidate)) header_fits = 1'b1;
    end
    if (!header_fits || !with_data) return header_fits;
    foreach (data[k]) begin
      expected_data = (rsp.status == ST_OK && k < req.read_lines.size()) ? req.read_lines[k] : '0;
      if (data[k] != expected_data) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Request that a response answers. The ordering rules let it answer the oldest ordered
  // request of its key and any unordered one of its stream. The first of these whose response
  // fits is taken, the ordered one first. When none fits, another request under the tag whose
  // response fits is taken, so that the order check names it, and otherwise the first allowed
  // or the oldest request, whose header check then fails. Every fitting request is returned in
  // fitting.
  //
  // A header passes over the requests picked by the earlier headers of its flit. With its data
  // flits it picks again among all unanswered requests, because the header picks of two
  // responses that differ only in their data can be crossed.
  function arn_tb_request pick_answered(int unsigned port, rsp_hdr_t rsp, bit with_data,
                                        line_t data[$], longint unsigned cycle,
                                        ref arn_tb_request fitting[$]);
    bit [23:0] tag_key = {rsp.source, rsp.rtag};
    arn_tb_request head = stream_head(port, {rsp.source, rsp.stream}, !with_data);
    arn_tb_request allowed[$];
    arn_tb_request others[$];
    arn_tb_request req;
    fitting.delete();
    if (!by_tag[port].exists(tag_key)) return null;

    // Split the requests under the tag by the ordering rules
    if (head != null && head.hdr.rtag == rsp.rtag && head.hdr.opcode == rsp.opcode)
      allowed.push_back(head);
    foreach (by_tag[port][tag_key][i]) begin
      req = by_tag[port][tag_key][i];
      if (req == head || (!with_data && is_picked(port, req))) continue;
      if (req.hdr.unordered && req.hdr.stream == rsp.stream && req.hdr.opcode == rsp.opcode)
        allowed.push_back(req);
      else others.push_back(req);
    end

    // Take the first allowed request that fits, then any other that fits
    foreach (allowed[i])
      if (response_fits(allowed[i], rsp, with_data, data, cycle)) fitting.push_back(allowed[i]);
    if (fitting.size() != 0) return fitting[0];
    foreach (others[i])
      if (response_fits(others[i], rsp, with_data, data, cycle)) fitting.push_back(others[i]);
    if (fitting.size() != 0) return fitting[0];
    if (allowed.size() != 0) return allowed[0];
    if (others.size() != 0) return others[0];
    return null;
  endfunction

  // Pick the request that a response answers, again with its data flits, and note the others
  // that would have given the same response
  function arn_tb_request answered_request(int unsigned port, rsp_hdr_t rsp, line_t data[$],
                                           longint unsigned cycle);
    arn_tb_request header_pick = null;
    arn_tb_request req;
    arn_tb_request fitting[$];
    arn_tb_left_header left = null;
    if (header_picks[port].size() != 0) header_pick = header_picks[port].pop_front();
    if (left_unanswered[port].size() != 0) left = left_unanswered[port].pop_front();
    req = pick_answered(port, rsp, 1'b1, data, cycle, fitting);
    if (req == null) return null;

    // Hand the data flits to the regulator model
    if (left != null) begin
      left.data = data;
      left.data_in = 1'b1;
    end

    // Give the header's pick its AXI ID back when the data flits name another request
    if (header_pick != null && header_pick != req && header_pick.bursts_issued != 0 &&
        !header_pick.responded)
      keep_id(port, header_pick);

    drop_alike(port, req);
    foreach (fitting[i])
      if (fitting[i] != req && fitting[i].bursts_issued != 0 && req.bursts_issued != 0) begin
        alike_answered[port].push_back(req);
        alike_waiting[port].push_back(fitting[i]);
      end
    return req;
  endfunction

  function void keep_id(int unsigned port, arn_tb_request req);
    if (!tag_map[port].exists(req.axi_id)) tag_map[port][req.axi_id] = req;
    else if (tag_map[port][req.axi_id] != req)
      report_error($sformatf("port %0d: AXI ID %0d taken by %s while %s still held it", port,
                             req.axi_id, tag_map[port][req.axi_id].describe(), req.describe()));
  endfunction

  function void drop_alike(int unsigned port, arn_tb_request req);
    for (int i = alike_waiting[port].size() - 1; i >= 0; i--)
      if (alike_waiting[port][i] == req || alike_answered[port][i] == req) begin
        alike_waiting[port].delete(i);
        alike_answered[port].delete(i);
      end
  endfunction

  // An answered request's ID taken again ends its pairs
  function void forget_spare_id(int unsigned port, bit [15:0] id);
    for (int i = alike_answered[port].size() - 1; i >= 0; i--)
      if (alike_answered[port][i].axi_id == id) begin
        alike_waiting[port].delete(i);
        alike_answered[port].delete(i);
      end
  endfunction

  // An ID taken again while a waiting request holds it is legal when that request gave the same
  // response as an answered one whose ID is still free. The design answered the waiting
  // request, so the two trade IDs.
  function bit trade_id(int unsigned port, bit [15:0] id);
    arn_tb_request holder = tag_map[port][id];
    arn_tb_request answered;
    foreach (alike_waiting[port][i]) begin
      answered = alike_answered[port][i];
      if (alike_waiting[port][i] != holder || tag_map[port].exists(answered.axi_id)) continue;
      $display("[%0d] port %0d: AXI ID %0d taken again, so the response of %s was that of %s",
               (cfg_vif != null) ? cfg_vif.cycle : 0, port, id, answered.describe(),
               holder.describe());
      tag_map[port][answered.axi_id] = holder;
      holder.axi_id = answered.axi_id;
      drop_alike(port, holder);
      drop_alike(port, answered);
      ids_traded++;
      return 1'b1;
    end
    return 1'b0;
  endfunction

  // Translation cover points of a checked response, from the table that decided it
  function void sample_translation(arn_tb_request req, rsp_hdr_t rsp);
    decision_t chosen = decision(req, req.chosen_version);
    arn_tb_table bank = model.versions[req.chosen_version];
    bit translating = 1'b0;
    bit commit_met = 1'b0;
    coverage.on_reason(rsp.reason);
    if (req.malformed != RSN_NONE) return;
    if (chosen.window_hit)
      coverage.on_window(chosen.window, bank.windows[chosen.window].size, model.window_hits(req, bank));
    if (chosen.reason == RSN_TRANSLATE && model.splits_windows(req, bank))
      coverage.on_split_windows();

    // Look for a COMMIT whose access falls in the translation cycle on a translating port
    for (int v = 1; v < model.versions.size(); v++)
      if (model.version_cycle[v] == req.xlat_cycle) begin
        commit_met = 1'b1;
        translating = model.versions[v].translate_enable[req.port] ||
            model.versions[v-1].translate_enable[req.port];
      end
    if (commit_met && translating) coverage.on_commit_in_translation();
  endfunction

  // COMMIT_DONE read as set in this access cycle
  function void on_commit_done_seen(longint unsigned cycle);
    int unsigned versions[$];
    done_seen.push_back('{cycle: cycle, version: model.latest_version()});
    foreach (by_tag[p])
      foreach (by_tag[p][k])
        foreach (by_tag[p][k][i]) begin
          candidate_versions(by_tag[p][k][i], versions);
          if (!by_tag[p][k][i].version_open && versions[$] < model.latest_version())
            report_error($sformatf("COMMIT_DONE set at cycle %0d while %s of an older table is outstanding",
                                   cycle, by_tag[p][k][i].describe()));
        end
  endfunction

  // Report anything left at the end of the test
  function void final_check();
    foreach (by_tag[p]) begin
      foreach (by_tag[p][k])
        foreach (by_tag[p][k][i])
          report_error($sformatf("no response for %s", by_tag[p][k][i].describe()));
      foreach (tag_map[p][id])
        if (!tag_map[p][id].responded)
          report_error($sformatf("port %0d: ID %0d still outstanding at the end", p, id));
    end
    check(total_outstanding() == 0, "requests outstanding at the end of the test");
  endfunction
endclass
