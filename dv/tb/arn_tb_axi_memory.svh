// AXI5 subordinate memory model

class arn_tb_axi_txn;
  axi_addr_t addr;
  w_beat_t beats[$];
  int unsigned beat_index;
  longint unsigned due;
  bit [1:0] resp;
  int unsigned error_beat;
  bit is_atomic;
  bit executed;
  line_t atomic_old;
endclass

class arn_tb_axi_memory;
  int unsigned port;
  virtual arn_tb_axi_if vif;
  arn_tb_scoreboard sb;
  arn_tb_stats_model stats;

  // Behaviour
  int unsigned latency_min = 2;
  int unsigned latency_mean = 20;
  int unsigned ar_ready_percent = 100;
  int unsigned aw_ready_percent = 100;
  int unsigned w_ready_percent = 100;

  // WREADY by cycle number modulo the pattern length, in place of the percentage when not empty
  bit w_ready_pattern[$];
  int unsigned r_valid_percent = 100;
  int unsigned b_valid_percent = 100;
  int unsigned error_percent = 0;
  int unsigned exokay_percent = 0;
  bit hold_aw;
  bit w_after_aw;
  int unsigned extra_latency[longint unsigned];

  // Collision mode holds back last R beats and B responses so they can be sent in the same
  // cycle while a header pair is decided, and sends the two B of a split write back to back
  bit collide;
  int unsigned hold_limit = 48;
  int unsigned window_first = 4;
  int unsigned window_last = 6;
  arn_tb_flit_source source;
  bit collision_driven;
  arn_tb_axi_txn last_b_txn;
  longint unsigned last_b_cycle;
  int unsigned rlast_b_collisions;
  int unsigned split_b_collisions;

  line_t lines[longint unsigned];

  // Transactions
  arn_tb_axi_txn reads[$];
  arn_tb_axi_txn writes_waiting[$];
  arn_tb_axi_txn writes_done[$];
  w_beat_t w_beats[$];
  arn_tb_axi_txn r_current;
  line_t last_rdata;
  bit last_rlast;
  arn_tb_axi_txn b_current;
  bit arready_driven;
  bit awready_driven;
  bit wready_driven;
  bit w_gated;
  bit ar_was_valid;
  bit aw_was_valid;
  longint unsigned ar_valid_since;
  longint unsigned aw_valid_since;

  int unsigned ar_count;
  int unsigned aw_count;
  int unsigned w_count;
  int unsigned w_withheld;

  // Handshake cycle of every W beat while recording
  bit record_w;
  longint unsigned w_cycles[$];

  // Pick number that last saw each ID, in place of a set of IDs built anew on every pick
  int unsigned id_pick[1 << 16];
  int unsigned pick_count;

  function new(int unsigned port, virtual arn_tb_axi_if vif, arn_tb_scoreboard sb);
    this.port = port;
    this.vif = vif;
    this.sb = sb;
    foreach (id_pick[i]) id_pick[i] = 0;
    pick_count = 0;
  endfunction

  function void clear();
    reads.delete();
    writes_waiting.delete();
    writes_done.delete();
    w_beats.delete();
    lines.delete();
    extra_latency.delete();
    r_current = null;
    b_current = null;
    last_b_txn = null;
    collision_driven = 1'b0;
    ar_was_valid = 1'b0;
    aw_was_valid = 1'b0;
    hold_aw = 1'b0;
  endfunction

  function bit idle();
    return reads.size() == 0 && writes_waiting.size() == 0 && writes_done.size() == 0 &&
        w_beats.size() == 0 && r_current == null && b_current == null;
  endfunction

  // Predict a FABRIC_ERROR event when the response just counted completed a request that saw an
  // error. Every counted response adds one, so only the last one finds the request done.
  function void note_fabric_end(arn_tb_request owner, longint unsigned now);
    if (stats == null || owner == null || !owner.fabric_done()) return;
    if (owner.worst_resp inside {AXI_SLVERR, AXI_DECERR}) stats.note_fabric_error(port, now);
  endfunction

  function line_t read_line(longint unsigned line_index);
    if (lines.exists(line_index)) return lines[line_index];
    return initial_line(port, line_index);
  endfunction

  function longint unsigned latency(longint unsigned addr);
    longint unsigned value = latency_min + $urandom % (2 * latency_mean + 1);
    if (extra_latency.exists(addr)) value += extra_latency[addr];
    return value;
  endfunction

  function void choose_error(arn_tb_axi_txn txn, int unsigned beats);
    bit error = 1'b0;
    bit exokay = 1'b0;
    txn.resp = AXI_OKAY;
    if (error_percent != 0) error = chance(error_percent);
    if (error) begin
      txn.resp = chance(50) ? AXI_SLVERR : AXI_DECERR;
    end else begin
      if (exokay_percent != 0) exokay = chance(exokay_percent);
      if (exokay) txn.resp = AXI_EXOKAY;
    end
    txn.error_beat = $urandom % beats;
  endfunction

  function opcode_e atomic_opcode(bit [5:0] atop);
    case (atop[5:4])
      2'b01: return OP_ATOMIC_STORE;
      2'b10: return OP_ATOMIC_LOAD;
      default: return atop[0] ? OP_ATOMIC_COMPARE : OP_ATOMIC_SWAP;
    endcase
  endfunction

  // Atomics change memory once, when their first response is sent
  function void execute_atomic(arn_tb_axi_txn txn);
    longint unsigned line_index = txn.addr.addr / LINE_BYTES;
    if (txn.executed) return;
    txn.executed = 1'b1;
    txn.atomic_old = read_line(line_index);
    if (!(txn.resp inside {AXI_OKAY, AXI_EXOKAY})) return;
    lines[line_index] = atomic_result(txn.atomic_old, txn.beats[0].data,
                                      txn.addr.addr % LINE_BYTES, 1 << txn.addr.size,
                                      atomic_opcode(txn.addr.atop), amo_e'(txn.addr.atop[2:0]));
  endfunction

  // Other burst of a split write, when it is still outstanding
  function arn_tb_axi_txn split_sibling(arn_tb_axi_txn txn);
    foreach (writes_waiting[i])
      if (writes_waiting[i] != txn && writes_waiting[i].addr.id == txn.addr.id)
        return writes_waiting[i];
    foreach (writes_done[i])
      if (writes_done[i] != txn && writes_done[i].addr.id == txn.addr.id) return writes_done[i];
    return null;
  endfunction

  function bit in_writes_done(arn_tb_axi_txn txn);
    foreach (writes_done[i]) if (writes_done[i] == txn) return 1'b1;
    return 1'b0;
  endfunction

  function bit last_beat_next(arn_tb_axi_txn txn);
    return !txn.is_atomic && txn.beat_index == txn.addr.len;
  endfunction

  // The first B of a split waits until the second can follow it in the next cycle
  function bit split_ready(arn_tb_axi_txn txn, longint unsigned now);
    arn_tb_axi_txn sibling = split_sibling(txn);
    if (sibling == null) return 1'b1;
    return in_writes_done(sibling) && sibling.due <= now + 1;
  endfunction

  function bit held(arn_tb_axi_txn txn, bit is_read, longint unsigned now);
    if (!collide) return 1'b0;
    if (is_read) return last_beat_next(txn) && now < txn.due + hold_limit;
    if (txn.is_atomic) return 1'b0;
    if (split_sibling(txn) != null) return !split_ready(txn, now);
    if (last_b_txn != null && last_b_txn.addr.id == txn.addr.id && last_b_cycle == now)
      return 1'b0;
    return now < txn.due + hold_limit;
  endfunction

  // Oldest transaction of each ID that is due, picked at random
  function arn_tb_axi_txn pick(ref arn_tb_axi_txn transactions[$], longint unsigned now,
                               input bit is_read);
    arn_tb_axi_txn eligible[$];
    bit [15:0] id;
    if (transactions.size() == 0) return null;

    // Start a new pick number, clearing the marks when the count wraps
    pick_count++;
    if (pick_count == 0) begin
      foreach (id_pick[i]) id_pick[i] = 0;
      pick_count = 1;
    end

    foreach (transactions[i]) begin
      id = transactions[i].addr.id;
      if (id_pick[id] == pick_count) continue;
      id_pick[id] = pick_count;
      if (transactions[i].due <= now && !held(transactions[i], is_read, now))
        eligible.push_back(transactions[i]);
    end
    if (eligible.size() == 0) return null;
    return eligible[$urandom%eligible.size()];
  endfunction

  // Header pair in its decision cycles when a response driven now is taken
  function bit pair_window(longint unsigned now);
    longint unsigned age;
    if (source == null || source.pair_cycle == 0) return 1'b0;
    age = now + 1 - source.pair_cycle;
    return age >= window_first && age <= window_last;
  endfunction

  // Last R beat of one read and B of another write, both due, for the same cycle
  function void pick_collision(longint unsigned now, output arn_tb_axi_txn read_txn,
                               output arn_tb_axi_txn write_txn);
    arn_tb_axi_txn reads_due[$];
    arn_tb_axi_txn writes_due[$];
    bit seen[bit [15:0]];
    read_txn = null;
    write_txn = null;
    foreach (reads[i]) begin
      if (seen.exists(reads[i].addr.id)) continue;
      seen[reads[i].addr.id] = 1'b1;
      if (reads[i].due <= now && last_beat_next(reads[i])) reads_due.push_back(reads[i]);
    end
    seen.delete();
    foreach (writes_done[i]) begin
      if (seen.exists(writes_done[i].addr.id)) continue;
      seen[writes_done[i].addr.id] = 1'b1;
      if (writes_done[i].due <= now && !writes_done[i].is_atomic &&
          split_sibling(writes_done[i]) == null)
        writes_due.push_back(writes_done[i]);
    end
    if (reads_due.size() == 0 || writes_due.size() == 0) return;
    read_txn = reads_due[$urandom%reads_due.size()];
    write_txn = writes_due[$urandom%writes_due.size()];
    if (read_txn.addr.id == write_txn.addr.id) begin
      read_txn = null;
      write_txn = null;
    end
  endfunction

  // Remove a finished transaction in place, keeping the order of the rest
  function void remove_txn(ref arn_tb_axi_txn transactions[$], input arn_tb_axi_txn txn);
    for (int i = transactions.size() - 1; i >= 0; i--)
      if (transactions[i] == txn) transactions.delete(i);
  endfunction

  function void pair_write_data(longint unsigned now);
    arn_tb_axi_txn txn;
    w_beat_t beat;
    while (writes_waiting.size() != 0 && w_beats.size() != 0) begin
      txn = writes_waiting[0];
      beat = w_beats.pop_front();
      txn.beats.push_back(beat);
      sb.on_w_beat(port, txn.addr, txn.beats.size() - 1, beat, now);
      if (txn.beats.size() == txn.addr.len + 1) begin
        void'(writes_waiting.pop_front());
        sb.on_w_burst(port, txn.addr, txn.beats);
        txn.due = now + latency(txn.addr.addr);
        choose_error(txn, 1);
        writes_done.push_back(txn);

        // Data-returning atomics also owe one R beat
        if (txn.is_atomic && atomic_opcode(txn.addr.atop) != OP_ATOMIC_STORE) reads.push_back(txn);
      end
    end
  endfunction

  task drive_r();
    arn_tb_axi_txn txn = r_current;
    bit [1:0] resp;
    if (txn.is_atomic) begin
      execute_atomic(txn);
      last_rdata = txn.atomic_old;
    end else begin
      last_rdata = read_line(txn.addr.addr / LINE_BYTES + txn.beat_index);
    end
    last_rlast = txn.is_atomic || txn.beat_index == txn.addr.len;
    resp = (txn.beat_index == txn.error_beat || txn.is_atomic) ? txn.resp : AXI_OKAY;
    if (!(resp inside {AXI_OKAY, AXI_EXOKAY})) last_rdata = random_line();
    vif.cb.rid <= txn.addr.id;
    vif.cb.rdata <= last_rdata;
    vif.cb.rresp <= resp;
    vif.cb.rlast <= last_rlast;
  endtask

  task run();
    longint unsigned now;
    arn_tb_axi_txn txn;
    axi_addr_t addr;
    w_beat_t beat;
    bit [1:0] resp;
    longint unsigned line_index;
    arn_tb_request owner;
    forever begin
      @(vif.cb);
      now = vif.cb.cycle;

      if (vif.cb.rst_n) begin
        // Address and data handshakes of the cycle that just ended
        if (vif.cb.arvalid && !arready_driven) coverage.cg_stall.sample(COV_AR);
        if (vif.cb.awvalid && !awready_driven) coverage.cg_stall.sample(COV_AW);
        if (vif.cb.wvalid && !wready_driven) coverage.cg_stall.sample(COV_W);
        if (vif.cb.arvalid && !ar_was_valid) ar_valid_since = now;
        ar_was_valid = vif.cb.arvalid;
        if (vif.cb.arvalid && arready_driven) begin
          addr = '{id: vif.cb.arid, addr: vif.cb.araddr, len: vif.cb.arlen, size: vif.cb.arsize,
                   burst: vif.cb.arburst, cache: vif.cb.arcache, prot: vif.cb.arprot,
                   qos: vif.cb.arqos, atop: 0, valid_cycle: ar_valid_since};
          ar_was_valid = 1'b0;
          ar_count++;
          sb.on_ar(port, addr);
          txn = new();
          txn.addr = addr;
          txn.due = now + latency(addr.addr);
          choose_error(txn, addr.len + 1);
          reads.push_back(txn);
        end

        if (vif.cb.awvalid && !aw_was_valid) aw_valid_since = now;
        aw_was_valid = vif.cb.awvalid;
        if (vif.cb.awvalid && awready_driven) begin
          addr = '{id: vif.cb.awid, addr: vif.cb.awaddr, len: vif.cb.awlen, size: vif.cb.awsize,
                   burst: vif.cb.awburst, cache: vif.cb.awcache, prot: vif.cb.awprot,
                   qos: vif.cb.awqos, atop: vif.cb.awatop, valid_cycle: aw_valid_since};
          aw_was_valid = 1'b0;
          aw_count++;
          sb.on_aw(port, addr);
          txn = new();
          txn.addr = addr;
          txn.is_atomic = addr.atop != 0;
          writes_waiting.push_back(txn);
        end

        if (vif.cb.wvalid && w_gated) w_withheld++;
        if (vif.cb.wvalid && wready_driven) begin
          beat = '{data: vif.cb.wdata, strobe: vif.cb.wstrb, last: vif.cb.wlast};
          w_beats.push_back(beat);
          w_count++;
          if (record_w) w_cycles.push_back(now);
        end
        pair_write_data(now);

        // Count the collision when both halves were taken together
        if (collision_driven && r_current != null && b_current != null && vif.cb.rready &&
            vif.cb.bready)
          rlast_b_collisions++;
        collision_driven = 1'b0;

        // Responses taken, RREADY and BREADY being checked in the top
        if (r_current != null && vif.cb.rready) begin
          txn = r_current;
          r_current = null;
          resp = (txn.beat_index == txn.error_beat || txn.is_atomic) ? txn.resp : AXI_OKAY;
          owner = sb.on_r(port, txn.addr.id, last_rdata, resp, last_rlast);
          note_fabric_end(owner, now);
          coverage.cg_axi_resp.sample(COV_R, resp);
          txn.beat_index++;
          if (txn.is_atomic || txn.beat_index == txn.addr.len + 1)
            remove_txn(reads, txn);
        end
        if (b_current != null && vif.cb.bready) begin
          txn = b_current;
          b_current = null;
          if (txn.is_atomic) begin
            execute_atomic(txn);
          end else if (txn.resp inside {AXI_OKAY, AXI_EXOKAY}) begin
            foreach (txn.beats[i]) begin
              line_index = txn.addr.addr / LINE_BYTES + i;
              lines[line_index] = merge_line(read_line(line_index), txn.beats[i].data,
                                             txn.beats[i].strobe);
            end
          end
          owner = sb.on_b(port, txn.addr.id, txn.resp);
          note_fabric_end(owner, now);
          coverage.cg_axi_resp.sample(COV_B, txn.resp);
          remove_txn(writes_done, txn);
          if (last_b_txn != null && last_b_txn != txn && last_b_txn.addr.id == txn.addr.id &&
              last_b_cycle + 1 == now)
            split_b_collisions++;
          last_b_txn = txn;
          last_b_cycle = now;
        end
      end

      if (!vif.cb.rst_req) begin
        clear();
        vif.cb.rvalid <= 1'b0;
        vif.cb.bvalid <= 1'b0;
        vif.cb.arready <= 1'b0;
        vif.cb.awready <= 1'b0;
        vif.cb.wready <= 1'b0;
        arready_driven = 1'b0;
        awready_driven = 1'b0;
        wready_driven = 1'b0;
        w_gated = 1'b0;
        continue;
      end

      // Pair a last R beat with a B while a header pair is decided
      if (collide && r_current == null && b_current == null && pair_window(now)) begin
        arn_tb_axi_txn read_txn;
        arn_tb_axi_txn write_txn;
        pick_collision(now, read_txn, write_txn);
        if (read_txn != null) begin
          r_current = read_txn;
          b_current = write_txn;
          collision_driven = 1'b1;
        end
      end

      // Next R beat, any due ID, so bursts interleave
      if (r_current != null && collision_driven) begin
        drive_r();
      end else if (r_current == null) begin
        if (chance(r_valid_percent)) begin
          r_current = pick(reads, now, 1'b1);
          if (r_current != null) drive_r();
        end
      end
      vif.cb.rvalid <= (r_current != null);

      if (b_current != null && collision_driven) begin
        vif.cb.bid <= b_current.addr.id;
        vif.cb.bresp <= b_current.resp;
      end else if (b_current == null) begin
        if (chance(b_valid_percent) || collide) begin
          b_current = pick(writes_done, now, 1'b0);
          if (b_current != null) begin
            vif.cb.bid <= b_current.addr.id;
            vif.cb.bresp <= b_current.resp;
          end
        end
      end
      vif.cb.bvalid <= (b_current != null);

      // Count a due response that the valid throttle held back
      if (r_current == null && r_valid_percent < 100 && reads.size() != 0 && reads[0].due <= now)
        coverage.cg_stall.sample(COV_R);
      if (b_current == null && b_valid_percent < 100 && writes_done.size() != 0 &&
          writes_done[0].due <= now)
        coverage.cg_stall.sample(COV_B);

      arready_driven = chance(ar_ready_percent);
      awready_driven = 1'b0;
      if (!hold_aw) awready_driven = chance(aw_ready_percent);
      wready_driven = (w_ready_pattern.size() != 0) ? w_ready_pattern[now % w_ready_pattern.size()] :
          chance(w_ready_percent);

      // Take W beats only for a burst whose AW is already in, as AXI lets a subordinate do
      w_gated = w_after_aw && writes_waiting.size() == 0;
      if (w_gated) wready_driven = 1'b0;
      vif.cb.arready <= arready_driven;
      vif.cb.awready <= awready_driven;
      vif.cb.wready <= wready_driven;
    end
  endtask
endclass
