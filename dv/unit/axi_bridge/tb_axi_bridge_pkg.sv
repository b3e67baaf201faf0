// AXI5 bridge testbench classes

package tb_axi_bridge_pkg;
  import arn_pkg::*;

  typedef logic [FLIT_W-1:0] flit_t;
  typedef logic [AXI_STRB_W-1:0] strobe_t;

  localparam longint unsigned LineBytes = FLIT_BYTES;
  localparam longint unsigned PageBytes = 64'd1 << PAGE_OFFSET_W;
  localparam longint unsigned AddrMask = (64'd1 << ADDR_W) - 1;
  localparam longint unsigned NumPages = 64'd1 << PAGE_W;

  // Every dropped flit carries this word on top, and no forwarded flit does
  localparam logic [31:0] DropMark = 32'hD5_0D_D5_0D;

  // Cycles a tag round waits for one header flit of records to be taken
  localparam int unsigned TagRoundWait = 400;

  typedef enum int {
    KIND_READ,
    KIND_WRITE,
    KIND_ATOMIC,
    KIND_DENIED
  } kind_e;

  function automatic flit_t random_flit(bit dropped);
    flit_t flit;
    for (int word = 0; word < FLIT_W / 32; word++) begin
      flit[word*32+:32] = $urandom;
    end
    if (dropped) begin
      flit[FLIT_W-1-:32] = DropMark;
    end else if (flit[FLIT_W-1-:32] == DropMark) begin
      flit[FLIT_W-1] = !flit[FLIT_W-1];
    end
    return flit;
  endfunction

  function automatic longint unsigned random_addr();
    longint unsigned addr;
    addr = {$urandom, $urandom};
    return addr & AddrMask;
  endfunction

  // Place the byte window of a request as the geometry rules do
  function automatic void request_window(input opcode_e opcode, input longint unsigned addr,
                                         input int unsigned length, output longint unsigned first,
                                         output longint unsigned last);
    first = addr;
    if (opcode == OP_ATOMIC_COMPARE) begin
      first = addr - (addr % length);
    end
    last = first + length - 1;
  endfunction

  // Wrap an AtomicCompare that is aligned only to half its length, else increment
  function automatic logic [1:0] expected_awburst(req_t req);
    if (req.opcode == OP_ATOMIC_COMPARE && req.addr % req.length != 0) begin
      return 2'b10;
    end
    return 2'b01;
  endfunction

  // One issued record and its data flits
  class bridge_record;
    int unsigned index;
    bit permit;
    int unsigned tag;
    req_t req;
    flit_t flits[$];
    longint unsigned data_end;
    int unsigned responses;
    longint issue_cycle = -1;
    longint ar_latency = -1;
    longint aw_latency = -1;
    longint w_latency = -1;
  endclass

  // One expected AR or AW burst
  class burst_item;
    bridge_record record;
    longint unsigned addr;
    int unsigned len;
    int unsigned size;
    int unsigned atop;
    bit first;
  endclass

  // One expected W beat
  class beat_item;
    bridge_record record;
    flit_t data;
    strobe_t strobe;
    bit last;
  endclass

  // Record generator
  class bridge_generator;
    int unsigned num_tags;
    int unsigned next_index;
    int unsigned next_tag;
    longint unsigned flits_declared;
    int unsigned crossing_pct = 40;

    function new(int unsigned num_tags);
      this.num_tags = num_tags;
    endfunction

    function void restart();
      flits_declared = 0;
    endfunction

    // Fill the geometry fields as the header unpacker does
    function void finish(bridge_record record);
      longint unsigned first;
      longint unsigned last;
      request_window(record.req.opcode, record.req.addr, record.req.length, first, last);
      record.req.start_page = PAGE_W'(first >> PAGE_OFFSET_W);
      record.req.straddle = (first >> PAGE_OFFSET_W) != (last >> PAGE_OFFSET_W);
      record.req.lines = 2'((last / LineBytes) - (first / LineBytes) + 1);
      record.req.malformed = RSN_NONE;
      if (record.req.opcode == OP_READ) begin
        record.req.dcount = '0;
      end else if (record.req.opcode == OP_WRITE) begin
        record.req.dcount = record.req.lines;
      end else begin
        record.req.dcount = 2'd1;
      end
      if (record.permit) begin
        record.tag = next_tag;
        next_tag   = (next_tag + 1) % num_tags;
      end else begin
        record.tag = $urandom_range(num_tags - 1);
      end
      for (int flit = 0; flit < int'(record.req.dcount); flit++) begin
        record.flits.push_back(random_flit(!record.permit));
      end
      flits_declared += record.req.dcount;
      record.data_end = flits_declared;
      record.index = next_index++;
    endfunction

    function bridge_record blank(bit permit);
      bridge_record record = new();
      record.permit = permit;
      record.req = '0;
      record.req.amo = amo_e'($urandom_range(7));
      record.req.unordered = 1'($urandom);
      record.req.rtag = RTAG_W'($urandom);
      record.req.source = SRC_W'($urandom);
      record.req.partition = PART_W'($urandom);
      record.req.stream = STREAM_W'($urandom);
      record.req.cache = CACHE_W'($urandom);
      record.req.qos = QOS_W'($urandom);
      return record;
    endfunction

    function longint unsigned place(int unsigned length, int unsigned align);
      longint unsigned addr;
      longint unsigned page;
      page = random_addr() >> PAGE_OFFSET_W;
      if (page >= NumPages - 1) begin
        page = NumPages - 2;
      end
      if ($urandom_range(99) < crossing_pct) begin
        addr = (page << PAGE_OFFSET_W) + PageBytes - $urandom_range(300, 1);
      end else begin
        addr = (page << PAGE_OFFSET_W) + $urandom_range(PageBytes - 1);
      end
      return addr - (addr % align);
    endfunction

    function int unsigned data_length();
      int unsigned pick = $urandom_range(3);
      case (pick)
        0: return $urandom_range(16, 1);
        1: return $urandom_range(256, 200);
        default: return $urandom_range(MAX_LEN, 1);
      endcase
    endfunction

    function bridge_record make_access(opcode_e opcode, longint unsigned addr, int unsigned length,
                                       bit permit);
      bridge_record record = blank(permit);
      record.req.opcode = opcode;
      record.req.addr   = ADDR_W'(addr);
      record.req.length = LEN_W'(length);
      finish(record);
      return record;
    endfunction

    function bridge_record make_atomic(opcode_e opcode, amo_e amo, longint unsigned addr,
                                       int unsigned length, bit permit);
      bridge_record record = blank(permit);
      record.req.opcode = opcode;
      record.req.amo = amo;
      record.req.addr = ADDR_W'(addr);
      record.req.length = LEN_W'(length);
      finish(record);
      return record;
    endfunction

    function bridge_record random_atomic(bit permit);
      opcode_e opcode;
      int unsigned length;
      opcode = opcode_e'($urandom_range(OP_ATOMIC_COMPARE, OP_ATOMIC_STORE));
      if (opcode == OP_ATOMIC_COMPARE) begin
        length = 2 << $urandom_range(4);
        return make_atomic(
            opcode, amo_e'($urandom_range(7)), place(length, length / 2), length, permit
        );
      end
      length = 1 << $urandom_range(3);
      return make_atomic(opcode, amo_e'($urandom_range(7)), place(length, length), length, permit);
    endfunction

    // A malformed header keeps whatever data count it declared
    function bridge_record random_malformed();
      bridge_record record = blank(1'b0);
      record.req.opcode = opcode_e'($urandom_range(15, 1));
      record.req.addr = ADDR_W'(random_addr());
      record.req.length = LEN_W'($urandom);
      record.req.malformed = reason_e'($urandom_range(RSN_DCOUNT, RSN_OPCODE));
      record.req.dcount = DCOUNT_W'($urandom_range(3, 1));
      record.req.start_page = PAGE_W'(record.req.addr >> PAGE_OFFSET_W);
      record.req.lines = 2'($urandom);
      record.req.straddle = 1'($urandom);
      record.tag = $urandom_range(num_tags - 1);
      for (int flit = 0; flit < int'(record.req.dcount); flit++) begin
        record.flits.push_back(random_flit(1'b1));
      end
      flits_declared += record.req.dcount;
      record.data_end = flits_declared;
      record.index = next_index++;
      return record;
    endfunction

    function bridge_record make(kind_e kind);
      int unsigned length;
      int unsigned pick = $urandom_range(2);
      case (kind)
        KIND_READ: begin
          length = data_length();
          return make_access(OP_READ, place(length, 1), length, 1'b1);
        end
        KIND_WRITE: begin
          length = data_length();
          return make_access(OP_WRITE, place(length, 1), length, 1'b1);
        end
        KIND_ATOMIC: return random_atomic(1'b1);
        default: begin
          case (pick)
            0: begin
              length = data_length();
              return make_access(OP_WRITE, place(length, 1), length, 1'b0);
            end
            1: return random_atomic(1'b0);
            default: return random_malformed();
          endcase
        end
      endcase
    endfunction

    function bridge_record make_random();
      int unsigned pick = $urandom_range(99);
      if (pick < 25) return make(KIND_READ);
      if (pick < 55) return make(KIND_WRITE);
      if (pick < 75) return make(KIND_ATOMIC);
      return make(KIND_DENIED);
    endfunction
  endclass

  // Reference model of the AXI traffic a record must produce
  class bridge_model;
    burst_item ar_expected[$];
    burst_item aw_expected[$];
    beat_item  w_expected [$];

    function void clear();
      ar_expected.delete();
      aw_expected.delete();
      w_expected.delete();
    endfunction

    function int unsigned atomic_top(opcode_e opcode, amo_e amo);
      case (opcode)
        OP_ATOMIC_STORE: return 'b010000 + int'(amo);
        OP_ATOMIC_LOAD: return 'b100000 + int'(amo);
        OP_ATOMIC_SWAP: return 'b110000;
        default: return 'b110001;
      endcase
    endfunction

    // Group the lines of the window into one burst per page
    function void add_bursts(bridge_record record, ref burst_item bursts[$], input bit write);
      longint unsigned first;
      longint unsigned last;
      burst_item burst;
      request_window(record.req.opcode, record.req.addr, record.req.length, first, last);
      for (longint unsigned line = first / LineBytes; line <= last / LineBytes; line++) begin
        longint unsigned line_base = line * LineBytes;
        if (burst == null || (line_base % PageBytes) == 0) begin
          if (burst != null) begin
            bursts.push_back(burst);
          end
          burst = new();
          burst.record = record;
          burst.first = (line == first / LineBytes);
          burst.addr = burst.first ? longint'(record.req.addr) : line_base;
          burst.len = 0;
          burst.size = 7;
          burst.atop = 0;
        end else begin
          burst.len++;
        end
        if (write) begin
          beat_item beat = new();
          beat.record = record;
          beat.data   = record.flits[line-first/LineBytes];
          for (int lane_byte = 0; lane_byte < AXI_STRB_W; lane_byte++) begin
            beat.strobe[lane_byte] = (line_base + lane_byte >= first)
                && (line_base + lane_byte <= last);
          end
          beat.last = (line == last / LineBytes) || (((line + 1) * LineBytes) % PageBytes == 0);
          w_expected.push_back(beat);
        end
      end
      bursts.push_back(burst);
    endfunction

    // Count one RLAST per read burst, one B per write burst and both for a loading atomic
    function void add(bridge_record record);
      int unsigned bursts_before;
      if (!record.permit) begin
        return;
      end
      case (record.req.opcode)
        OP_READ: begin
          bursts_before = ar_expected.size();
          add_bursts(record, ar_expected, 1'b0);
          record.responses = ar_expected.size() - bursts_before;
        end
        OP_WRITE: begin
          bursts_before = aw_expected.size();
          add_bursts(record, aw_expected, 1'b1);
          record.responses = aw_expected.size() - bursts_before;
        end
        default: begin
          burst_item burst = new();
          beat_item beat = new();
          longint unsigned first;
          longint unsigned last;
          longint unsigned line_base;
          request_window(record.req.opcode, record.req.addr, record.req.length, first, last);
          line_base = first - (first % LineBytes);
          burst.record = record;
          burst.first = 1'b1;
          burst.addr = record.req.addr;
          burst.len = 0;
          burst.size = 0;
          while ((1 << burst.size) < int'(record.req.length)) begin
            burst.size++;
          end
          burst.atop = atomic_top(record.req.opcode, record.req.amo);
          record.responses = (record.req.opcode == OP_ATOMIC_STORE) ? 1 : 2;
          aw_expected.push_back(burst);
          beat.record = record;
          beat.data   = record.flits[0];
          for (int lane_byte = 0; lane_byte < AXI_STRB_W; lane_byte++) begin
            beat.strobe[lane_byte] = (line_base + lane_byte >= first)
                && (line_base + lane_byte <= last);
          end
          beat.last = 1'b1;
          w_expected.push_back(beat);
        end
      endcase
    endfunction
  endclass

  // Pass and fail counts of one configuration
  class bridge_scoreboard;
    string name;
    int unsigned passed;
    int unsigned failed;
    int unsigned errors_shown;

    function new(string name);
      this.name = name;
    endfunction

    function void check(bit condition, string what);
      if (condition) begin
        passed++;
      end else begin
        failed++;
        if (errors_shown < 40) begin
          errors_shown++;
          $display("[%s] FAIL: %s", name, what);
        end
      end
    endfunction
  endclass

  // Issue interface driver, in the place of the tracker
  class issue_driver #(
      int unsigned TagW = 10
  );
    virtual arn_issue_if #(.TagW(TagW)) vif;
    bridge_record pending[$];
    int unsigned rate_pct = 60;
    int unsigned pair_pct = 50;
    int unsigned sent;
    int unsigned stalled_cycles;
    int unsigned busy[];
    int unsigned reused_tags;
    int unsigned taken;
    int unsigned ready_low_cycles;
    int first_low_taken = -1;

    function new(virtual arn_issue_if #(.TagW(TagW)) vif, int unsigned num_tags);
      this.vif = vif;
      busy = new[num_tags];
    endfunction

    function void clear();
      pending.delete();
      sent = 0;
      foreach (busy[tag]) begin
        busy[tag] = 0;
      end
    endfunction

    function void watch_ready();
      taken = 0;
      ready_low_cycles = 0;
      first_low_taken = -1;
    endfunction

    function void drive(bit in_reset);
      vif.valid = '0;
      vif.permit = '0;
      sent = 0;
      if (!in_reset && !vif.ready) begin
        ready_low_cycles++;
        if (first_low_taken < 0) begin
          first_low_taken = taken;
        end
      end
      if (!in_reset && pending.size() != 0 && !vif.ready) begin
        stalled_cycles++;
      end
      if (in_reset || pending.size() == 0 || !vif.ready || $urandom_range(99) >= rate_pct) begin
        return;
      end
      sent = (pending.size() >= 2 && $urandom_range(99) < pair_pct) ? 2 : 1;
      for (int lane = 0; lane < 2; lane++) begin
        if (lane < int'(sent)) begin
          vif.valid[lane] = 1'b1;
          vif.permit[lane] = pending[lane].permit;
          vif.tag[lane] = TagW'(pending[lane].tag);
          vif.req[lane] = pending[lane].req;
        end else begin
          vif.permit[lane] = 1'($urandom);
          vif.tag[lane] = TagW'($urandom);
          vif.req[lane] = '0;
        end
      end
    endfunction

    function void observe(longint cycle);
      repeat (sent) begin
        bridge_record record = pending.pop_front();
        record.issue_cycle = cycle;
        if (record.permit) begin
          reused_tags += (busy[record.tag] != 0);
          busy[record.tag] += record.responses;
        end
        taken++;
      end
    endfunction
  endclass

  // Write data flit source
  class data_driver;
    virtual arn_flit_if vif;
    flit_t flits[$];
    longint unsigned accepted;
    longint unsigned limit = '1;
    int unsigned rate_pct = 70;
    bit hold;
    bit presenting;

    function new(virtual arn_flit_if vif);
      this.vif = vif;
    endfunction

    function void clear();
      flits.delete();
      accepted = 0;
      presenting = 0;
      limit = '1;
      hold = 0;
    endfunction

    function void drive(bit in_reset);
      bit chance = $urandom_range(99) < rate_pct;
      if (in_reset) begin
        presenting = 0;
      end else if (!presenting && flits.size() != 0 && !hold && accepted < limit && chance) begin
        presenting = 1;
      end
      vif.valid = presenting;
      vif.flit  = presenting ? flits[0] : '0;
    endfunction

    function void observe();
      if (vif.valid && vif.ready) begin
        void'(flits.pop_front());
        accepted++;
        presenting = 0;
      end
    endfunction
  endclass

  // AXI5 subordinate with random readiness, R beats and B responses
  class axi_subordinate #(
      int unsigned TagW = 10
  );
    virtual arn_axi_if #(.IdW(TagW)) vif;
    int unsigned ar_ready_pct = 70;
    int unsigned aw_ready_pct = 70;
    int unsigned w_ready_pct = 70;
    int unsigned r_pct = 40;
    int unsigned b_pct = 40;
    bit ar_hold;
    bit aw_hold;
    int unsigned finished_id[$];

    int unsigned read_id[$];
    int unsigned read_beats[$];
    int unsigned write_id[$];
    int unsigned w_bursts;
    int unsigned b_id[$];
    int r_pick;
    int b_pick;

    function new(virtual arn_axi_if #(.IdW(TagW)) vif);
      this.vif = vif;
    endfunction

    function void clear();
      read_id.delete();
      read_beats.delete();
      write_id.delete();
      b_id.delete();
      finished_id.delete();
      w_bursts = 0;
      ar_hold  = 0;
      aw_hold  = 0;
      r_pick   = -1;
      b_pick   = -1;
    endfunction

    function bit outstanding();
      return read_id.size() != 0 || write_id.size() != 0 || b_id.size() != 0;
    endfunction

    function void drive(bit in_reset);
      vif.arready = !in_reset && !ar_hold && $urandom_range(99) < ar_ready_pct;
      vif.awready = !in_reset && !aw_hold && $urandom_range(99) < aw_ready_pct;
      vif.wready = !in_reset && $urandom_range(99) < w_ready_pct;

      // Interleave R beats of every open burst
      r_pick = -1;
      if (!in_reset && read_id.size() != 0 && $urandom_range(99) < r_pct) begin
        r_pick = $urandom_range(read_id.size() - 1);
      end
      vif.rvalid = (r_pick >= 0);
      if (r_pick >= 0) begin
        vif.rid = TagW'(read_id[r_pick]);
        vif.rdata = random_flit(1'b0);
      end else begin
        vif.rid = TagW'($urandom);
        vif.rdata = '0;
      end
      vif.rresp = AXI_RESP_W'($urandom);
      if (r_pick >= 0) begin
        vif.rlast = read_beats[r_pick] == 1;
      end else begin
        vif.rlast = 1'($urandom);
      end

      // Answer complete writes in any order
      b_pick = -1;
      if (!in_reset && b_id.size() != 0 && $urandom_range(99) < b_pct) begin
        b_pick = $urandom_range(b_id.size() - 1);
      end
      vif.bvalid = (b_pick >= 0);
      vif.bid = TagW'(b_pick >= 0 ? b_id[b_pick] : $urandom);
      vif.bresp = AXI_RESP_W'($urandom);
    endfunction

    function void observe();
      if (vif.arvalid && vif.arready) begin
        read_id.push_back(vif.arid);
        read_beats.push_back(int'(vif.arlen) + 1);
      end
      if (vif.awvalid && vif.awready) begin
        write_id.push_back(vif.awid);
        if (vif.awatop[5]) begin
          read_id.push_back(vif.awid);
          read_beats.push_back(1);
        end
      end
      if (vif.wvalid && vif.wready && vif.wlast) begin
        w_bursts++;
      end
      while (w_bursts != 0 && write_id.size() != 0) begin
        b_id.push_back(write_id.pop_front());
        w_bursts--;
      end
      if (r_pick >= 0 && vif.rready) begin
        read_beats[r_pick]--;
        if (read_beats[r_pick] == 0) begin
          finished_id.push_back(read_id[r_pick]);
          read_id.delete(r_pick);
          read_beats.delete(r_pick);
        end
      end
      if (b_pick >= 0 && vif.bready) begin
        finished_id.push_back(b_id[b_pick]);
        b_id.delete(b_pick);
      end
    endfunction
  endclass

  // Channel monitor and checks against the reference model
  class axi_monitor #(
      int unsigned TagW = 10
  );
    virtual arn_axi_if #(.IdW(TagW)) vif;
    virtual arn_fabric_rsp_if #(.TagW(TagW)) rsp;
    bridge_model model;
    bridge_scoreboard board;
    data_driver data;

    bit ar_open;
    bit aw_open;
    bit w_open;
    int unsigned aw_order[$];
    int unsigned w_order[$];
    longint first_ar_cycle = -1;
    longint last_ar_cycle;
    longint first_w_cycle = -1;
    longint last_w_cycle;
    int unsigned ar_count;
    int unsigned aw_count;
    int unsigned aw_valid_cycles;
    int unsigned w_count;
    int unsigned r_count;
    int unsigned b_count;
    longint min_ar_latency = -1;
    longint min_aw_latency = -1;

    bit r_taken;
    logic [TagW-1:0] r_id;
    flit_t r_data;
    logic [AXI_RESP_W-1:0] r_resp;
    logic r_last;
    bit b_taken;
    logic [TagW-1:0] b_id;
    logic [AXI_RESP_W-1:0] b_resp;

    bit reset_ok = 1;
    bit ready_ok = 1;

    function new(virtual arn_axi_if #(.IdW(TagW)) vif, virtual arn_fabric_rsp_if #(.TagW(TagW)) rsp,
                 bridge_model model, bridge_scoreboard board, data_driver data);
      this.vif   = vif;
      this.rsp   = rsp;
      this.model = model;
      this.board = board;
      this.data  = data;
    endfunction

    function void clear();
      ar_open = 0;
      aw_open = 0;
      w_open  = 0;
      aw_order.delete();
      w_order.delete();
      r_taken = 0;
      b_taken = 0;
    endfunction

    function string burst_text(string channel, burst_item burst);
      return $sformatf(
          "%s of record %0d: id %0d addr %h len %0d size %0d atop %b",
          channel,
          burst.record.index,
          burst.record.tag,
          burst.addr,
          burst.len,
          burst.size,
          burst.atop[5:0]
      );
    endfunction

    function void check_ar(longint cycle);
      burst_item burst;
      if (!vif.arvalid) begin
        return;
      end
      if (model.ar_expected.size() == 0) begin
        board.check(0, $sformatf("AR burst with no read expected (addr %h)", vif.araddr));
        return;
      end
      burst = model.ar_expected[0];
      if (!ar_open && burst.first) begin
        burst.record.ar_latency = cycle - burst.record.issue_cycle;
        if (min_ar_latency < 0 || burst.record.ar_latency < min_ar_latency) begin
          min_ar_latency = burst.record.ar_latency;
        end
      end
      ar_open = 1;
      if (!vif.arready) begin
        return;
      end
      board.check(
          vif.arid == TagW'(burst.record.tag) && vif.araddr == ADDR_W'(burst.addr)
          && vif.arlen == AXI_LEN_W'(burst.len) && vif.arsize == 3'd7 && vif.arburst == 2'b01
          && vif.arcache == burst.record.req.cache && vif.arprot == 3'b010
          && vif.arqos == burst.record.req.qos,
          $sformatf(
          "%s, seen id %0d addr %h len %0d size %0d burst %0d cache %0d prot %0d qos %0d",
          burst_text(
              "AR", burst
          ),
          vif.arid,
          vif.araddr,
          vif.arlen,
          vif.arsize,
          vif.arburst,
          vif.arcache,
          vif.arprot,
          vif.arqos
          ));
      void'(model.ar_expected.pop_front());
      if (first_ar_cycle < 0) begin
        first_ar_cycle = cycle;
      end
      last_ar_cycle = cycle;
      ar_open = 0;
      ar_count++;
    endfunction

    function void check_aw(longint cycle);
      burst_item burst;
      if (!vif.awvalid) begin
        return;
      end
      aw_valid_cycles++;
      if (model.aw_expected.size() == 0) begin
        board.check(0, $sformatf("AW burst with no write expected (addr %h)", vif.awaddr));
        return;
      end
      burst = model.aw_expected[0];
      if (!aw_open) begin
        board.check(data.accepted >= burst.record.data_end, $sformatf(
                    "%s valid with %0d of its %0d flits in",
                    burst_text(
                        "AW", burst
                    ),
                    data.accepted,
                    burst.record.data_end
                    ));
        if (burst.first) begin
          burst.record.aw_latency = cycle - burst.record.issue_cycle;
          if (min_aw_latency < 0 || burst.record.aw_latency < min_aw_latency) begin
            min_aw_latency = burst.record.aw_latency;
          end
        end
      end
      aw_open = 1;
      if (!vif.awready) begin
        return;
      end
      board.check(
          vif.awid == TagW'(burst.record.tag) && vif.awaddr == ADDR_W'(burst.addr)
          && vif.awlen == AXI_LEN_W'(burst.len) && vif.awsize == AXI_SIZE_W'(burst.size)
          && vif.awburst == expected_awburst(burst.record.req) && vif.awcache == burst.record.req.cache
          && vif.awprot == 3'b010 && vif.awqos == burst.record.req.qos
          && vif.awatop == AXI_ATOP_W'(burst.atop),
          $sformatf(
          "%s, seen id %0d addr %h len %0d size %0d burst %0d atop %b cache %0d prot %0d qos %0d",
          burst_text(
              "AW", burst
          ),
          vif.awid,
          vif.awaddr,
          vif.awlen,
          vif.awsize,
          vif.awburst,
          vif.awatop,
          vif.awcache,
          vif.awprot,
          vif.awqos
          ));
      void'(model.aw_expected.pop_front());
      aw_order.push_back(burst.record.index);
      aw_open = 0;
      aw_count++;
    endfunction

    function void check_w(longint cycle);
      beat_item beat;
      if (vif.wvalid && !w_open && model.w_expected.size() != 0) begin
        beat = model.w_expected[0];
        if (beat.record.w_latency < 0) begin
          beat.record.w_latency = cycle - beat.record.issue_cycle;
        end
      end
      w_open = vif.wvalid && !vif.wready;
      if (!(vif.wvalid && vif.wready)) begin
        return;
      end
      board.check(vif.wdata[FLIT_W-1-:32] != DropMark, "dropped data flit seen on W");
      if (model.w_expected.size() == 0) begin
        board.check(0, "W beat with no write data expected");
        return;
      end
      beat = model.w_expected.pop_front();
      board.check(vif.wdata == beat.data && vif.wstrb == beat.strobe && vif.wlast == beat.last,
                  $sformatf(
                  "W beat of record %0d: data %s, strobe %h expected %h, last %0d expected %0d",
                  beat.record.index,
                  vif.wdata == beat.data ? "equal" : "differs",
                  vif.wstrb,
                  beat.strobe,
                  vif.wlast,
                  beat.last
                  ));
      if (vif.wlast) begin
        w_order.push_back(beat.record.index);
      end
      if (first_w_cycle < 0) begin
        first_w_cycle = cycle;
      end
      last_w_cycle = cycle;
      w_count++;
    endfunction

    // Match the W bursts against the AW bursts in the order both were taken
    function void check_order();
      while (aw_order.size() != 0 && w_order.size() != 0) begin
        int unsigned aw_record = aw_order.pop_front();
        int unsigned w_record = w_order.pop_front();
        board.check(aw_record == w_record, $sformatf(
                    "W burst of record %0d where the AW order has record %0d", w_record, aw_record
                    ));
      end
    endfunction

    // Check that every R and B beat comes out one cycle after it is taken
    function void check_responses();
      if (r_taken) begin
        board.check(
            rsp.r_valid && rsp.r_tag == r_id && rsp.r_data == r_data
                    && rsp.r_resp == r_resp && rsp.r_last == r_last,
            $sformatf("R beat of id %0d not passed on as taken", r_id));
        r_count++;
      end else if (rsp.r_valid) begin
        board.check(0, "R beat passed on that was never taken");
      end
      if (b_taken) begin
        board.check(rsp.b_valid && rsp.b_tag == b_id && rsp.b_resp == b_resp, $sformatf(
                    "B response of id %0d not passed on as taken", b_id));
        b_count++;
      end else if (rsp.b_valid) begin
        board.check(0, "B response passed on that was never taken");
      end
      r_taken = vif.rvalid && vif.rready;
      r_id = vif.rid;
      r_data = vif.rdata;
      r_resp = vif.rresp;
      r_last = vif.rlast;
      b_taken = vif.bvalid && vif.bready;
      b_id = vif.bid;
      b_resp = vif.bresp;
    endfunction

    function void observe(bit in_reset, longint cycle);
      if (in_reset) begin
        if (vif.arvalid || vif.awvalid || vif.wvalid || vif.rready || vif.bready
            || data.vif.ready) begin
          reset_ok = 0;
        end
        clear();
        return;
      end
      if (!vif.rready || !vif.bready) begin
        ready_ok = 0;
      end
      check_ar(cycle);
      check_aw(cycle);
      check_w(cycle);
      check_order();
      check_responses();
    endfunction
  endclass

  // One bridge configuration with its test sequence
  class bridge_env #(
      int unsigned TagW = 10,
      int unsigned NumTags = 1024,
      int unsigned WdbDepth = 64
  );
    string name;
    virtual tb_axi_bridge_control_if control;
    bridge_generator generator;
    bridge_model model;
    bridge_scoreboard board;
    issue_driver #(TagW) issue;
    data_driver data;
    axi_subordinate #(TagW) subordinate;
    axi_monitor #(TagW) monitor;
    longint cycle;
    bit in_reset;

    function new(string name, virtual tb_axi_bridge_control_if control,
                 virtual arn_issue_if #(.TagW(TagW)) issue_vif, virtual arn_flit_if data_vif,
                 virtual arn_axi_if #(.IdW(TagW)) axi_vif,
                 virtual arn_fabric_rsp_if #(.TagW(TagW)) rsp_vif);
      this.name = name;
      this.control = control;
      generator = new(NumTags);
      model = new();
      board = new(name);
      issue = new(issue_vif, NumTags);
      data = new(data_vif);
      subordinate = new(axi_vif);
      monitor = new(axi_vif, rsp_vif, model, board, data);
      clear();
    endfunction

    function void clear();
      generator.restart();
      model.clear();
      issue.clear();
      data.clear();
      subordinate.clear();
      monitor.clear();
    endfunction

    function void note(string text);
      $display("[%s] cycle %0d: %s", name, cycle, text);
    endfunction

    // Advance one clock: drive after the falling edge, sample what the rising edge will take
    task step();
      @(negedge control.clk);
      cycle++;
      control.rst_n = !in_reset;
      // Let reset reach the ready outputs before the drivers read them
      #1;
      issue.drive(in_reset);
      data.drive(in_reset);
      subordinate.drive(in_reset);
      #1;
      monitor.observe(in_reset, cycle);
      data.observe();
      issue.observe(cycle);
      subordinate.observe();

      // Free the tags whose last response has come back
      while (subordinate.finished_id.size() != 0) begin
        int unsigned tag = subordinate.finished_id.pop_front();
        if (issue.busy[tag] != 0) begin
          issue.busy[tag]--;
        end
      end
    endtask

    task run_cycles(int unsigned count);
      repeat (count) step();
    endtask

    function void queue_record(bridge_record record);
      model.add(record);
      issue.pending.push_back(record);
      foreach (record.flits[flit]) begin
        data.flits.push_back(record.flits[flit]);
      end
    endfunction

    function bit drained();
      return issue.pending.size() == 0 && data.flits.size() == 0
          && model.ar_expected.size() == 0 && model.aw_expected.size() == 0
          && model.w_expected.size() == 0 && !subordinate.outstanding();
    endfunction

    task drain(string phase, int unsigned limit);
      int unsigned waited = 0;
      while (!drained() && waited < limit) begin
        step();
        waited++;
      end
      board.check(drained(), $sformatf(
                  "%s did not drain in %0d cycles (%0d issues, %0d flits, %0d AR, %0d AW, %0d W left)",
                  phase,
                  limit,
                  issue.pending.size(),
                  data.flits.size(),
                  model.ar_expected.size(),
                  model.aw_expected.size(),
                  model.w_expected.size()
                  ));
      run_cycles(4);
    endtask

    function void set_readiness(int unsigned ar, int unsigned aw, int unsigned w);
      subordinate.ar_ready_pct = ar;
      subordinate.aw_ready_pct = aw;
      subordinate.w_ready_pct  = w;
    endfunction

    task reset_phase(int unsigned cycles);
      in_reset = 1;
      monitor.reset_ok = 1;
      run_cycles(cycles);
      board.check(monitor.reset_ok, "VALID, RREADY, BREADY or data ready high in reset");
      clear();
      in_reset = 0;
    endtask

    // Issue one directed case at zero load and measure the address latency
    task zero_load_case(string label, bridge_record first, bridge_record second = null);
      issue.rate_pct = 0;
      queue_record(first);
      if (second != null) begin
        queue_record(second);
      end
      while (data.flits.size() != 0) begin
        step();
      end
      run_cycles(3);
      issue.rate_pct = 100;
      issue.pair_pct = (second != null) ? 100 : 0;
      drain(label, 200);
      check_latency(label, first, 2);
      if (first.permit && first.req.opcode != OP_READ) begin
        board.check(first.w_latency == 2, $sformatf(
                    "%s: first W beat %0d cycles after issue, expected 2", label, first.w_latency));
      end
      if (second != null) begin
        // Two records for one channel leave one cycle apart
        check_latency(label, second, (first.permit && same_channel(first, second)) ? 3 : 2);
      end
    endtask

    function bit same_channel(bridge_record first, bridge_record second);
      return (first.req.opcode == OP_READ) == (second.req.opcode == OP_READ);
    endfunction

    function void check_latency(string label, bridge_record record, longint expected);
      if (!record.permit) begin
        return;
      end
      if (record.req.opcode == OP_READ) begin
        board.check(
            record.ar_latency == expected, $sformatf(
            "%s: AR valid %0d cycles after issue, expected %0d", label, record.ar_latency, expected
            ));
        note($sformatf("%s: ARVALID %0d cycles after issue", label, record.ar_latency));
      end else begin
        board.check(
            record.aw_latency == expected, $sformatf(
            "%s: AW valid %0d cycles after issue, expected %0d", label, record.aw_latency, expected
            ));
        note($sformatf("%s: AWVALID %0d cycles after issue", label, record.aw_latency));
      end
    endfunction

    task latency_phase();
      longint unsigned page_end;
      note("zero-load address latency");
      set_readiness(100, 100, 100);
      data.rate_pct = 100;
      page_end = (generator.place(1, 1) | (PageBytes - 1)) + 1;
      zero_load_case("read", generator.make_access(OP_READ, generator.place(64, 1), 64, 1'b1));
      zero_load_case("split read", generator.make_access(OP_READ, page_end - 100, 200, 1'b1));
      zero_load_case("write", generator.make_access(OP_WRITE, page_end - 3000, 256, 1'b1));
      zero_load_case("split write", generator.make_access(OP_WRITE, page_end - 60, 256, 1'b1));
      zero_load_case("atomic compare", generator.make_atomic(
                     OP_ATOMIC_COMPARE, AMO_ADD, page_end - 16, 32, 1'b1));
      zero_load_case("write behind a dropped record", generator.make_access(
                     OP_WRITE, page_end - 200, 8, 1'b0), generator.make_access(
                     OP_WRITE, page_end - 900, 130, 1'b1));
      zero_load_case("read and write in one cycle", generator.make_access(
                     OP_READ, page_end - 64, 128, 1'b1), generator.make_atomic(
                     OP_ATOMIC_LOAD, AMO_SMAX, page_end - 8, 8, 1'b1));
      zero_load_case("two writes in one cycle", generator.make_access(
                     OP_WRITE, page_end - 1000, 1, 1'b1), generator.make_access(
                     OP_WRITE, page_end - 300, 3, 1'b1));
    endtask

    // Stream single-line reads and writes with every channel ready
    task throughput_phase();
      int unsigned reads_before;
      int unsigned beats_before;
      note("throughput with every channel ready");
      set_readiness(100, 100, 100);
      issue.rate_pct = 100;
      issue.pair_pct = 50;
      data.rate_pct  = 100;
      for (int index = 0; index < 200; index++) begin
        longint unsigned line = generator.place(LineBytes, LineBytes);
        int unsigned offset = $urandom_range(LineBytes - 1);
        queue_record(generator.make_access(
                     OP_WRITE, line + offset, $urandom_range(LineBytes - offset, 1), 1'b1));
      end
      beats_before = monitor.w_count;
      monitor.first_w_cycle = -1;
      drain("write throughput", 1000);
      board.check(
          monitor.w_count - beats_before == monitor.last_w_cycle - monitor.first_w_cycle + 1,
          $sformatf(
          "%0d W beats in %0d cycles",
          monitor.w_count - beats_before,
          monitor.last_w_cycle - monitor.first_w_cycle + 1
          ));
      note($sformatf(
           "%0d W beats in %0d cycles",
           monitor.w_count - beats_before,
           monitor.last_w_cycle - monitor.first_w_cycle + 1
           ));
      for (int index = 0; index < 200; index++) begin
        queue_record(generator.make_access(
                     OP_READ, generator.place(LineBytes, LineBytes), LineBytes, 1'b1));
      end
      reads_before = monitor.ar_count;
      monitor.first_ar_cycle = -1;
      drain("read throughput", 1000);
      board.check(
          monitor.ar_count - reads_before == monitor.last_ar_cycle - monitor.first_ar_cycle + 1,
          $sformatf(
          "%0d AR bursts in %0d cycles",
          monitor.ar_count - reads_before,
          monitor.last_ar_cycle - monitor.first_ar_cycle + 1
          ));
      note($sformatf(
           "%0d AR bursts in %0d cycles",
           monitor.ar_count - reads_before,
           monitor.last_ar_cycle - monitor.first_ar_cycle + 1
           ));
    endtask

    // Cover every atomic type, operation and size, compare in both halves of its window
    task atomic_phase();
      note("every atomic type, operation and size");
      set_readiness(70, 70, 70);
      issue.rate_pct = 70;
      data.rate_pct  = 70;
      for (int opcode = OP_ATOMIC_STORE; opcode <= OP_ATOMIC_SWAP; opcode++) begin
        for (int amo = 0; amo < 8; amo++) begin
          for (int length = 1; length <= 8; length *= 2) begin
            queue_record(
                generator.make_atomic(
                opcode_e'(opcode), amo_e'(amo), generator.place(length, length), length, 1'b1));
          end
        end
      end
      for (int length = 2; length <= 32; length *= 2) begin
        for (int half = 0; half < 2; half++) begin
          longint unsigned window = generator.place(length, length);
          queue_record(
              generator.make_atomic(
              OP_ATOMIC_COMPARE, amo_e'($urandom_range(7)), window + half * length / 2, length, 1'b1
              ));
        end
      end
      drain("atomics", 3000);
    endtask

    // Hold every data flit back and check that no AW goes out early
    task data_hold_phase();
      bridge_record first_write;
      int unsigned  reads_before;
      note("data held back for 400 cycles");
      set_readiness(100, 100, 100);
      issue.rate_pct = 100;
      issue.pair_pct = 50;
      data.hold = 1;
      first_write = generator.make_access(OP_WRITE, generator.place(256, 1) | 64, 256, 1'b1);
      queue_record(first_write);
      queue_record(generator.make(KIND_READ));
      queue_record(generator.make(KIND_DENIED));
      queue_record(generator.make(KIND_ATOMIC));
      queue_record(generator.make(KIND_READ));
      queue_record(generator.make(KIND_WRITE));
      monitor.aw_valid_cycles = 0;
      reads_before = monitor.ar_count;
      run_cycles(400);
      board.check(monitor.aw_valid_cycles == 0, $sformatf(
                  "AWVALID high for %0d cycles with no data in", monitor.aw_valid_cycles));
      board.check(monitor.ar_count - reads_before >= 2, "reads held up behind missing write data");
      note($sformatf("all but the last flit of a %0d-flit write", first_write.flits.size()));
      data.limit = data.accepted + first_write.flits.size() - 1;
      data.hold  = 0;
      run_cycles(200);
      board.check(monitor.aw_valid_cycles == 0, $sformatf(
                  "AWVALID high for %0d cycles with the last flit missing", monitor.aw_valid_cycles
                  ));
      data.limit = '1;
      drain("data hold", 2000);
    endtask

    // Hold AWREADY low and check that write data still flows
    task aw_stall_phase();
      int unsigned writes_before;
      int unsigned beats_before;
      int unsigned permitted = 0;
      note("AWREADY held low for 1000 cycles");
      set_readiness(80, 0, 60);
      subordinate.aw_hold = 1;
      issue.rate_pct = 50;
      data.rate_pct = 60;
      writes_before = monitor.aw_count;
      beats_before = monitor.w_count;
      // Stop short of the tag count, because every permitted record holds its tag
      for (int index = 0; index < 12 && permitted + 2 <= NumTags; index++) begin
        queue_record(generator.make(index % 3 == 0 ? KIND_ATOMIC : KIND_WRITE));
        permitted++;
        if (index % 4 == 1) begin
          queue_record(generator.make(KIND_DENIED));
          queue_record(generator.make(KIND_READ));
          permitted++;
        end
      end
      run_cycles(1000);
      board.check(monitor.aw_count == writes_before, "AW taken while AWREADY was low");
      board.check(model.w_expected.size() == 0 && monitor.w_count > beats_before, $sformatf(
                  "W waited on AWREADY: %0d beats sent, %0d still expected",
                  monitor.w_count - beats_before,
                  model.w_expected.size()
                  ));
      note($sformatf("%0d W beats sent before any AW was taken", monitor.w_count - beats_before));
      subordinate.aw_hold = 0;
      set_readiness(80, 80, 80);
      drain("AW stall", 2000);
    endtask

    // Hold WREADY low behind one-line writes that fill the write data buffer. The bridge must
    // still take the records of every buffered flit and of one more header flit, whose data
    // cannot enter, because the tracker would otherwise hold later faults on W.
    task wdb_full_phase();
      int unsigned buffered = WdbDepth + 1;
      int unsigned records = buffered + SLOTS_PER_FLIT;
      int unsigned beats_before;
      bit permit;
      note($sformatf("WREADY low behind %0d one-line records", records));
      set_readiness(100, 100, 0);
      issue.rate_pct = 100;
      issue.pair_pct = 50;
      data.rate_pct  = 100;
      beats_before   = monitor.w_count;
      for (int index = 0; index < int'(records); index++) begin
        permit = index < int'(buffered) || index % 2 == 0;
        queue_record(generator.make_access(
                     OP_WRITE, generator.place(LineBytes, LineBytes), LineBytes, permit));
      end
      run_cycles(400);
      board.check(data.flits.size() == SLOTS_PER_FLIT, $sformatf(
                  "%0d flits left to enter, expected %0d", data.flits.size(), SLOTS_PER_FLIT));
      board.check(issue.pending.size() == 0, $sformatf(
                  "%0d of %0d records not taken with the write data buffer full",
                  issue.pending.size(),
                  records
                  ));
      board.check(monitor.w_count == beats_before, "W beat taken with WREADY low");
      note($sformatf(
           "%0d of %0d records taken with WREADY low", records - issue.pending.size(), records));
      set_readiness(100, 100, 40);
      drain("write data buffer full", 3000);
    endtask

    // Draw one record of a tag round. A denied record always carries data, because the tracker
    // keeps denied reads from the bridge.
    function bridge_record tag_round_record(int unsigned read_pct, int unsigned atomic_pct,
                                            int unsigned denied_pct);
      if ($urandom_range(99) < denied_pct) begin
        return generator.make(KIND_DENIED);
      end
      if ($urandom_range(99) < read_pct) begin
        return generator.make(KIND_READ);
      end
      if ($urandom_range(99) < atomic_pct) begin
        return generator.make(KIND_ATOMIC);
      end
      return generator.make(KIND_WRITE);
    endfunction

    // Issue records until every tag is in flight. Queue them one header flit at a time, and the
    // next only once the data of the last has entered, because the tracker never runs further
    // ahead of the data than that.
    task fill_tags(string label, int unsigned read_pct, int unsigned atomic_pct,
                   int unsigned denied_pct, output int unsigned reads, output int unsigned splits);
      int unsigned  permitted = 0;
      int unsigned  waited;
      bridge_record record;
      reads  = 0;
      splits = 0;
      forever begin
        waited = 0;
        while ((issue.pending.size() != 0 || data.flits.size() != 0) && waited < TagRoundWait) begin
          step();
          waited++;
        end
        if (waited == TagRoundWait || permitted == NumTags) begin
          break;
        end
        for (int slot = 0; slot < SLOTS_PER_FLIT && permitted < NumTags; slot++) begin
          record = tag_round_record(read_pct, atomic_pct, denied_pct);
          if (record.permit) begin
            permitted++;
            if (record.req.opcode == OP_READ) begin
              reads++;
              splits += record.req.straddle;
            end
          end
          queue_record(record);
        end
      end
      board.check(issue.pending.size() == 0, $sformatf(
                  "%s: %0d records still waiting after %0d cycles, issue ready low for %0d cycles",
                  label,
                  issue.pending.size(),
                  waited,
                  issue.ready_low_cycles
                  ));
    endtask

    function int unsigned tags_in_flight();
      int unsigned count = 0;
      foreach (issue.busy[tag]) begin
        count += (issue.busy[tag] != 0);
      end
      return count;
    endfunction

    function void check_ready(string label);
      board.check(issue.ready_low_cycles == 0, $sformatf(
                  "%s: issue ready low for %0d cycles, first after %0d records",
                  label,
                  issue.ready_low_cycles,
                  issue.first_low_taken
                  ));
    endfunction

    // Hold ARREADY or AWREADY low until every tag is in flight, then release it
    task tag_hold_round(string label, bit write);
      int unsigned reads;
      int unsigned splits;
      int unsigned bursts_before;
      int unsigned beats_before;
      note($sformatf(
           "%s: %s held low while all %0d tags are issued",
           label,
           write ? "AWREADY" : "ARREADY",
           NumTags
           ));
      set_readiness(100, 100, 100);
      subordinate.ar_hold = !write;
      subordinate.aw_hold = write;
      issue.rate_pct = 100;
      issue.pair_pct = 100;
      data.rate_pct = 100;
      issue.watch_ready();
      bursts_before = write ? monitor.aw_count : monitor.ar_count;
      beats_before  = monitor.w_count;
      fill_tags(label, write ? 0 : 100, write ? 40 : 0, 0, reads, splits);
      run_cycles(20);

      // Check the held channel with every tag in flight
      board.check(tags_in_flight() == NumTags, $sformatf(
                  "%s: %0d of %0d tags in flight", label, tags_in_flight(), NumTags));
      board.check((write ? monitor.aw_count : monitor.ar_count) == bursts_before, $sformatf(
                  "%s: address taken while its ready was low", label));
      if (write) begin
        board.check(model.w_expected.size() == 0 && data.flits.size() == 0, $sformatf(
                    "%s: W waited on AWREADY, %0d beats sent, %0d still expected",
                    label,
                    monitor.w_count - beats_before,
                    model.w_expected.size()
                    ));
        note($sformatf(
             "%s: %0d W beats sent with AWREADY low", label, monitor.w_count - beats_before));
      end else begin
        note($sformatf("%s: %0d reads, %0d of them split at a page", label, reads, splits));
      end
      check_ready(label);
      note($sformatf(
           "%s: %0d of %0d tags in flight, issue ready low for %0d cycles",
           label,
           tags_in_flight(),
           NumTags,
           issue.ready_low_cycles
           ));

      // Release the channel and check every burst against the model
      subordinate.ar_hold = 0;
      subordinate.aw_hold = 0;
      drain(label, 20 * NumTags + 2000);
      note($sformatf(
           "%s: %0d bursts checked after the release",
           label,
           (write ? monitor.aw_count : monitor.ar_count) - bursts_before
           ));
    endtask

    // Issue every tag under random address backpressure with denied records in between
    task tag_mixed_round(string label);
      int unsigned reads;
      int unsigned splits;
      int unsigned ready_pct = $urandom_range(40, 10);
      note($sformatf("%s: all %0d tags with ARREADY and AWREADY at %0d%%", label, NumTags, ready_pct
           ));
      set_readiness(ready_pct, ready_pct, 70);
      issue.rate_pct = 80;
      issue.pair_pct = 50;
      data.rate_pct  = 90;
      issue.watch_ready();
      fill_tags(label, 40, 40, 25, reads, splits);
      drain(label, 40 * NumTags + 2000);
      check_ready(label);
      note($sformatf(
           "%s: %0d reads, %0d of them split, issue ready low for %0d cycles",
           label,
           reads,
           splits,
           issue.ready_low_cycles
           ));
    endtask

    // Two rounds of each, so that the address queues wrap
    task every_tag_phase();
      for (int round = 1; round <= 2; round++) begin
        tag_hold_round($sformatf("AR hold round %0d", round), 1'b0);
      end
      for (int round = 1; round <= 2; round++) begin
        tag_hold_round($sformatf("AW hold round %0d", round), 1'b1);
      end
      for (int round = 1; round <= 2; round++) begin
        tag_mixed_round($sformatf("mixed tag round %0d", round));
      end
    endtask

    task random_phase(string label, int unsigned records, int unsigned ready_pct,
                      int unsigned data_pct);
      note($sformatf("random %s: %0d records", label, records));
      set_readiness(ready_pct, ready_pct, ready_pct);
      issue.rate_pct = 70;
      issue.pair_pct = 50;
      data.rate_pct  = data_pct;
      for (int index = 0; index < int'(records); index++) begin
        queue_record(generator.make_random());
        if (issue.pending.size() > 64) begin
          while (issue.pending.size() > 32) begin
            step();
          end
        end
      end
      drain({"random ", label}, 20 * records + 2000);
      note($sformatf(
           "random %s done: %0d AR, %0d AW, %0d W, %0d R, %0d B so far",
           label,
           monitor.ar_count,
           monitor.aw_count,
           monitor.w_count,
           monitor.r_count,
           monitor.b_count
           ));
    endtask

    // Reset in mid-traffic, then issue in the first cycle after it
    task reset_traffic_phase();
      note("reset in mid-traffic");
      set_readiness(60, 60, 60);
      issue.rate_pct = 80;
      for (int index = 0; index < 60; index++) begin
        queue_record(generator.make_random());
      end
      run_cycles(150);
      reset_phase(6);
      issue.rate_pct = 100;
      issue.pair_pct = 100;
      data.rate_pct  = 100;
      queue_record(generator.make(KIND_WRITE));
      queue_record(generator.make(KIND_READ));
      step();
      board.check(issue.pending.size() == 0 && data.accepted == 1,
                  "issue or data not taken in the first cycle after reset");
      drain("first cycle after reset", 500);
      random_phase("after reset", 200, 70, 80);
    endtask

    task run();
      note("start");
      in_reset = 1;
      reset_phase(10);
      latency_phase();
      board.check(monitor.ready_ok, "RREADY or BREADY low out of reset");
      atomic_phase();
      throughput_phase();
      data_hold_phase();
      aw_stall_phase();
      wdb_full_phase();
      every_tag_phase();
      random_phase("mixed", 12000, 70, 70);
      random_phase("slow fabric", 3000, 25, 90);
      random_phase("slow data", 3000, 95, 20);
      reset_traffic_phase();
      board.check(monitor.ready_ok, "RREADY or BREADY low out of reset");
      note($sformatf(
           "done: %0d AR, %0d AW, %0d W, %0d R, %0d B checked, minimum latency AR %0d AW %0d",
           monitor.ar_count,
           monitor.aw_count,
           monitor.w_count,
           monitor.r_count,
           monitor.b_count,
           monitor.min_ar_latency,
           monitor.min_aw_latency
           ));
      note($sformatf("issue held off by a full queue in %0d cycles", issue.stalled_cycles));
      note($sformatf("%0d permitted records issued on a tag still in flight", issue.reused_tags));
    endtask
  endclass

endpackage
