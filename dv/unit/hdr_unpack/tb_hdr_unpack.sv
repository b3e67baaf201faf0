// Header unpacker testbench

module tb_hdr_unpack;
  import arn_pkg::*;
  import unpack_model_pkg::*;

  parameter int unsigned DqDepth = DQ_DEPTH;
  localparam longint WatchdogCycles = 400_000;
  localparam int PhaseTimeout = 100_000;
  localparam int RandomFlits = 4000;

  logic clk;
  logic rst_n;

  arn_flit_if header_in ();
  arn_dec_if dq ();
  arn_req_if req_out ();

  arn_hdr_unpack #(
      .DqDepth(DqDepth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .header_in(header_in),
      .dq_credit(dq),
      .req_out(req_out)
  );

  int passed;
  int failed;
  int errors;
  longint cycle;

  // Stimulus controls
  logic [FLIT_W-1:0] flit_queue[$];
  int data_queue[$];
  int flit_data;
  int data_wait;
  int data_stall_percent;
  bit preload;
  int gap_percent;
  int release_percent;
  int hold_percent;
  bit release_hold;

  // Model state
  int model_second_count;
  req_t model_second_req[2];
  bit model_in_reset;
  bit reset_edge_seen;
  bit first_after_reset;
  longint take_cycles[$];
  int model_credits;
  int outstanding;
  int unreleased;
  int seen_headers;
  int expected_headers;
  logic [1:0] expected_valid;
  req_t expected_req[2];
  int last_issue_cycle;

  assign dq.valid = '0;
  assign dq.dec   = '0;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles, stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("[hdr_unpack] watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic report_error(string message);
    errors++;
    if (errors <= 20) begin
      $display("[hdr_unpack] ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // Drive header flits with random gaps. After each flit the head of the
  // receive buffer carries its data flits, so the flit source idles for them.
  always @(posedge clk) begin
    if (!rst_n) begin
      data_wait = 0;
      if (!preload) begin
        header_in.valid <= 1'b0;
      end else if (!header_in.valid && flit_queue.size() != 0) begin
        header_in.valid <= 1'b1;
        header_in.flit  <= flit_queue.pop_front();
        flit_data = data_queue.pop_front();
      end
    end else if (!header_in.valid || header_in.ready) begin
      if (header_in.valid) begin
        data_wait = flit_data;
      end
      if (data_wait > 0) begin
        header_in.valid <= 1'b0;
        header_in.flit  <= {(FLIT_W / 32) {$urandom}};
        if ($urandom_range(99) >= data_stall_percent) begin
          data_wait--;
        end
      end else if (flit_queue.size() != 0 && $urandom_range(99) >= gap_percent) begin
        header_in.valid <= 1'b1;
        header_in.flit  <= flit_queue.pop_front();
        flit_data = data_queue.pop_front();
      end else begin
        header_in.valid <= 1'b0;
        header_in.flit  <= {(FLIT_W / 32) {$urandom}};
      end
    end
  end

  // Predict every cycle and compare
  always @(posedge clk) begin
    req_hdr_t slot_hdr[SLOTS_PER_FLIT];
    int used[$];
    bit expected_ready;
    int release_now;
    int lanes_seen;

    // Check the registered pair, also in the first cycle of a reset
    lanes_seen = 0;
    if (!model_in_reset) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (req_out.valid[lane] !== expected_valid[lane]) begin
          report_error(
              $sformatf(
              "lane %0d valid %b, expected %b", lane, req_out.valid[lane], expected_valid[lane]));
        end else if (expected_valid[lane]) begin
          string diff;
          diff = unpack_model::compare(expected_req[lane], req_out.req[lane]);
          if (diff != "") begin
            report_error($sformatf("lane %0d %s", lane, diff));
          end
        end
        if (req_out.valid[lane] === 1'b1) begin
          lanes_seen++;
        end
      end
    end else if (reset_edge_seen && req_out.valid !== 2'b00) begin
      report_error("request valid during reset");
    end

    if (!rst_n) begin
      reset_edge_seen = model_in_reset && cycle != 0;
      model_in_reset = 1'b1;
      model_second_count = 0;
      model_credits = DqDepth;
      outstanding = 0;
      unreleased = 0;
      expected_valid = '0;
      first_after_reset = 1'b1;
      dq.release_count <= '0;
    end else begin
      model_in_reset = 1'b0;
      reset_edge_seen = 1'b0;
      if (lanes_seen != 0) begin
        last_issue_cycle = int'(cycle);
      end
      seen_headers += lanes_seen;
      outstanding += lanes_seen - int'(dq.release_count);
      unreleased += lanes_seen;
      if (outstanding > int'(DqDepth)) begin
        report_error($sformatf("%0d headers outstanding past the queue depth", outstanding));
      end

      // Predict this cycle. The second pair issues from the unpacker's own
      // register and no flit is taken meanwhile.
      expected_valid = '0;
      if (model_second_count != 0) begin
        if (header_in.ready !== 1'b0) begin
          report_error("ready high in the cycle of the second pair");
        end
        for (int lane = 0; lane < model_second_count; lane++) begin
          expected_valid[lane] = 1'b1;
          expected_req[lane]   = model_second_req[lane];
        end
        model_second_count = 0;
      end else if (header_in.valid) begin
        used.delete();
        for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
          slot_hdr[slot] = header_in.flit[slot*SLOT_W+:SLOT_W];
          if (slot_hdr[slot].opcode != OP_NOP) begin
            used.push_back(slot);
          end
        end
        expected_ready = (model_credits >= used.size());
        if (header_in.ready !== expected_ready) begin
          report_error($sformatf(
                       "ready %b, expected %b with %0d headers and %0d credits",
                       header_in.ready,
                       expected_ready,
                       used.size(),
                       model_credits
                       ));
        end
        if (expected_ready) begin
          take_cycles.push_back(cycle);
          model_credits -= used.size();
          for (int rank = 0; rank < used.size(); rank++) begin
            if (rank < 2) begin
              expected_valid[rank] = 1'b1;
              expected_req[rank]   = unpack_model::predict(slot_hdr[used[rank]]);
            end else begin
              model_second_req[rank-2] = unpack_model::predict(slot_hdr[used[rank]]);
              model_second_count++;
            end
          end
        end
      end
      if (first_after_reset && header_in.valid && !(header_in.ready === 1'b1)) begin
        report_error("header flit not taken in the first cycle after reset");
      end
      first_after_reset = 1'b0;
      model_credits += int'(dq.release_count);

      // Return decision queue entries
      release_now = 0;
      if ($urandom_range(99) < hold_percent) begin
        release_hold = !release_hold;
      end
      if (!release_hold && unreleased > 0 && $urandom_range(99) < release_percent) begin
        release_now = (unreleased >= 2 && (release_percent == 100 || $urandom_range(1) != 0)) ? 2 :
            1;
      end
      unreleased -= release_now;
      dq.release_count <= 2'(release_now);
    end
  end

  // Header builders
  function automatic req_hdr_t random_fields();
    logic [SLOT_W-1:0] bits;
    for (int word = 0; word < SLOT_W / 32; word++) begin
      bits[word*32+:32] = $urandom;
    end
    return req_hdr_t'(bits);
  endfunction

  function automatic req_hdr_t make_hdr(int opcode, int length, longint unsigned addr, int dcount);
    req_hdr_t hdr;
    hdr = random_fields();
    hdr.opcode = opcode_e'(opcode);
    hdr.length = LEN_W'(length);
    hdr.addr = ADDR_W'(addr);
    hdr.dcount = DCOUNT_W'(dcount);
    return hdr;
  endfunction

  function automatic req_hdr_t nop_hdr();
    req_hdr_t hdr;
    hdr = random_fields();
    hdr.opcode = OP_NOP;
    return hdr;
  endfunction

  function automatic int correct_dcount(req_hdr_t hdr);
    req_t req;
    req = unpack_model::predict(hdr);
    if (hdr.opcode == OP_READ) begin
      return 0;
    end else if (hdr.opcode == OP_WRITE) begin
      return int'(req.lines);
    end
    return 1;
  endfunction

  function automatic req_hdr_t random_header();
    req_hdr_t hdr;
    int opcode;
    int length;
    longint unsigned addr;
    hdr = random_fields();
    opcode = ($urandom_range(99) < 5) ? int'($urandom_range(15, 7)) : int'($urandom_range(6, 1));
    if ($urandom_range(99) < 85) begin
      unique case (opcode)
        OP_READ, OP_WRITE: begin
          length = ($urandom_range(3) == 0) ? (64 << $urandom_range(2)) :
              int'($urandom_range(256, 1));
        end
        OP_ATOMIC_COMPARE: length = 2 << $urandom_range(4);
        default: length = 1 << $urandom_range(3);
      endcase
    end else begin
      length = int'($urandom_range(511));
    end
    addr = {$urandom, $urandom};
    if ($urandom_range(1) != 0) begin
      addr[PAGE_OFFSET_W-1:0] = PAGE_OFFSET_W'(4096 - $urandom_range(300, 1));
    end
    if (opcode > OP_WRITE && length != 0 && $urandom_range(99) < 85) begin
      if (opcode == OP_ATOMIC_COMPARE && length > 1) begin
        addr = addr - (addr % (length / 2));
      end else begin
        addr = addr - (addr % length);
      end
    end
    hdr.opcode = opcode_e'(opcode);
    hdr.length = LEN_W'(length);
    hdr.addr   = ADDR_W'(addr);
    hdr.dcount = ($urandom_range(99) < 85) ? DCOUNT_W'(correct_dcount(hdr)) : DCOUNT_W'($urandom);
    return hdr;
  endfunction

  task automatic push_flit(req_hdr_t slots[SLOTS_PER_FLIT], int data_flits = 0);
    logic [FLIT_W-1:0] flit;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      flit[slot*SLOT_W+:SLOT_W] = slots[slot];
      if (slots[slot].opcode != OP_NOP) begin
        expected_headers++;
      end
    end
    flit_queue.push_back(flit);
    data_queue.push_back(data_flits);
  endtask

  task automatic push_single(req_hdr_t hdr);
    req_hdr_t slots[SLOTS_PER_FLIT];
    int position;
    position = int'($urandom_range(SLOTS_PER_FLIT - 1));
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      slots[slot] = (slot == position) ? hdr : nop_hdr();
    end
    push_flit(slots);
  endtask

  // Check the model against a hand-worked case, then send it
  task automatic directed(string label, int opcode, int length, longint unsigned addr, int dcount,
                          reason_e reason, int lines, bit straddle);
    req_hdr_t hdr;
    req_t expected;
    hdr = make_hdr(opcode, length, addr, dcount);
    expected = unpack_model::predict(hdr);
    if (expected.malformed != reason) begin
      report_error($sformatf(
                   "%s: model reason %0d, hand value %0d", label, expected.malformed, reason));
    end
    if (!(reason inside {RSN_OPCODE, RSN_LENGTH}) &&
        (int'(expected.lines) != lines || expected.straddle != straddle)) begin
      report_error($sformatf(
                   "%s: model lines %0d straddle %0d, hand values %0d %0d",
                   label,
                   expected.lines,
                   expected.straddle,
                   lines,
                   straddle
                   ));
    end
    push_single(hdr);
  endtask

  task automatic reset_dut();
    @(posedge clk);
    rst_n <= 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic start_phase(string name, int gap, int release_chance, int hold_chance);
    $display("[hdr_unpack] cycle %0d: phase %s", cycle, name);
    gap_percent = gap;
    data_stall_percent = 0;
    release_percent = release_chance;
    hold_percent = hold_chance;
    release_hold = 1'b0;
    errors = 0;
    seen_headers = 0;
    expected_headers = 0;
  endtask

  task automatic wait_drained();
    int waited;
    waited = 0;
    while ((flit_queue.size() != 0 || header_in.valid || expected_valid != '0 ||
            seen_headers != expected_headers) && waited < PhaseTimeout) begin
      @(posedge clk);
      waited++;
      if (waited % 2000 == 0) begin
        release_hold = 1'b0;
        hold_percent = 0;
      end
    end
    if (waited >= PhaseTimeout) begin
      report_error($sformatf(
                   "phase timed out with %0d of %0d headers seen", seen_headers, expected_headers));
    end
    repeat (4) @(posedge clk);
  endtask

  task automatic end_phase(string name);
    wait_drained();
    if (errors == 0) begin
      passed++;
      $display("[hdr_unpack] phase %s passed (%0d headers)", name, seen_headers);
    end else begin
      failed++;
      $display("[hdr_unpack] phase %s FAILED with %0d errors", name, errors);
    end
  endtask

  // Malformed reasons and their precedence
  task automatic test_malformed();
    start_phase("malformed", 0, 100, 0);
    directed("reserved 7", 7, 64, 'h1000, 0, RSN_OPCODE, 1, 0);
    directed("reserved 15 over length", 15, 0, 'h3, 3, RSN_OPCODE, 0, 0);
    directed("reserved 9 over length", 9, 300, 'h40, 1, RSN_OPCODE, 0, 0);
    directed("read length 0", OP_READ, 0, 'h0, 0, RSN_LENGTH, 0, 0);
    directed("read 257 over dcount", OP_READ, 257, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("write 511", OP_WRITE, 511, 'h80, 3, RSN_LENGTH, 0, 0);
    directed("write 0", OP_WRITE, 0, 'h80, 0, RSN_LENGTH, 0, 0);
    directed("store 3 over align", OP_ATOMIC_STORE, 3, 'h1, 0, RSN_LENGTH, 0, 0);
    directed("load 16", OP_ATOMIC_LOAD, 16, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("swap 0", OP_ATOMIC_SWAP, 0, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("compare 1", OP_ATOMIC_COMPARE, 1, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("compare 64", OP_ATOMIC_COMPARE, 64, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("compare 24", OP_ATOMIC_COMPARE, 24, 'h0, 1, RSN_LENGTH, 0, 0);
    directed("store align over dcount", OP_ATOMIC_STORE, 4, 'h1002, 0, RSN_ALIGN, 1, 0);
    directed("load align", OP_ATOMIC_LOAD, 8, 'h2_3004, 1, RSN_ALIGN, 1, 0);
    directed("swap align", OP_ATOMIC_SWAP, 2, 'h1, 1, RSN_ALIGN, 1, 0);
    directed("load align across page", OP_ATOMIC_LOAD, 8, 'h5FFC, 1, RSN_ALIGN, 2, 1);
    directed("compare 32 align", OP_ATOMIC_COMPARE, 32, 'h7_0008, 1, RSN_ALIGN, 1, 0);
    directed("compare 4 align", OP_ATOMIC_COMPARE, 4, 'h7_0001, 1, RSN_ALIGN, 1, 0);
    directed("read dcount", OP_READ, 64, 'h0, 1, RSN_DCOUNT, 1, 0);
    directed("write 1 line dcount 2", OP_WRITE, 64, 'h0, 2, RSN_DCOUNT, 1, 0);
    directed("write 2 lines dcount 1", OP_WRITE, 64, 'h70, 1, RSN_DCOUNT, 2, 0);
    directed("write 3 lines dcount 2", OP_WRITE, 256, 'h1, 2, RSN_DCOUNT, 3, 0);
    directed("write 2 lines dcount 0", OP_WRITE, 256, 'h0, 0, RSN_DCOUNT, 2, 0);
    directed("store dcount 0", OP_ATOMIC_STORE, 8, 'h0, 0, RSN_DCOUNT, 1, 0);
    directed("load dcount 2", OP_ATOMIC_LOAD, 1, 'h5, 2, RSN_DCOUNT, 1, 0);
    directed("compare dcount 0", OP_ATOMIC_COMPARE, 16, 'h10, 0, RSN_DCOUNT, 1, 0);
    directed("read 1", OP_READ, 1, 'h0, 0, RSN_NONE, 1, 0);
    directed("write 3 lines", OP_WRITE, 256, 'h7F, 3, RSN_NONE, 3, 0);
    directed("store 1 at page end", OP_ATOMIC_STORE, 1, 'hFFF, 1, RSN_NONE, 1, 0);
    directed("swap 8 at page end", OP_ATOMIC_SWAP, 8, 'h3FF8, 1, RSN_NONE, 1, 0);
    end_phase("malformed");
  endtask

  // AtomicCompare in both halves of its window
  task automatic test_compare_windows();
    longint unsigned page_base;
    start_phase("compare_windows", 0, 100, 0);
    for (int size = 2; size <= 32; size = size * 2) begin
      page_base = longint'({$urandom, $urandom} & 64'hF_FFFF_FFFF_F000);
      directed($sformatf("compare %0d lower half at page end", size), OP_ATOMIC_COMPARE, size,
               page_base + 4096 - size, 1, RSN_NONE, 1, 0);
      directed($sformatf("compare %0d upper half at page end", size), OP_ATOMIC_COMPARE, size,
               page_base + 4096 - size / 2, 1, RSN_NONE, 1, 0);
      directed($sformatf("compare %0d lower half at line end", size), OP_ATOMIC_COMPARE, size,
               page_base + 128 - size, 1, RSN_NONE, 1, 0);
      directed($sformatf("compare %0d upper half at line end", size), OP_ATOMIC_COMPARE, size,
               page_base + 256 - size / 2, 1, RSN_NONE, 1, 0);
      if (size >= 4) begin
        directed($sformatf("compare %0d quarter offset", size), OP_ATOMIC_COMPARE, size,
                 page_base + 4096 - size / 4, 1, RSN_ALIGN, 1, 0);
      end
    end
    directed("compare 16 at 0xFF8", OP_ATOMIC_COMPARE, 16, 'h12_3FF8, 1, RSN_NONE, 1, 0);
    end_phase("compare_windows");
  endtask

  // Page straddle and line counts
  task automatic test_geometry();
    start_phase("geometry", 0, 100, 0);
    directed("read 2 across page", OP_READ, 2, 'h4_0FFF, 0, RSN_NONE, 2, 1);
    directed("read 1 at page end", OP_READ, 1, 'h4_0FFF, 0, RSN_NONE, 1, 0);
    directed("read 256 from 0xF80", OP_READ, 256, 'h4_0F80, 0, RSN_NONE, 2, 1);
    directed("read 256 to page end", OP_READ, 256, 'h4_0F00, 0, RSN_NONE, 2, 0);
    directed("read 256 three lines across page", OP_READ, 256, 'h4_0F81, 0, RSN_NONE, 3, 1);
    directed("read 128 one line", OP_READ, 128, 'h4_0080, 0, RSN_NONE, 1, 0);
    directed("read 128 two lines", OP_READ, 128, 'h4_0040, 0, RSN_NONE, 2, 0);
    directed("read 3 lines in page", OP_READ, 200, 'h4_0070, 0, RSN_NONE, 3, 0);
    directed("write 128 at last line", OP_WRITE, 128, 'h9_9F80, 1, RSN_NONE, 1, 0);
    directed("write 129 across page", OP_WRITE, 129, 'h9_9F80, 2, RSN_NONE, 2, 1);
    directed("write 130 three lines across page", OP_WRITE, 130, 'h9_9FFF, 3, RSN_NONE, 3, 1);
    directed("write 1 at page start", OP_WRITE, 1, 'h9_A000, 1, RSN_NONE, 1, 0);
    directed("write 256 aligned", OP_WRITE, 256, 'h9_A000, 2, RSN_NONE, 2, 0);
    end_phase("geometry");
  endtask

  // Every slot pattern, NOP slots skipped
  task automatic test_nop_patterns();
    req_hdr_t slots[SLOTS_PER_FLIT];
    start_phase("nop_patterns", 0, 100, 0);
    for (int round = 0; round < 4; round++) begin
      for (int pattern = 0; pattern < (1 << SLOTS_PER_FLIT); pattern++) begin
        for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
          slots[slot] = pattern[slot] ? random_header() : nop_hdr();
        end
        push_flit(slots);
      end
      gap_percent = (round < 2) ? 0 : 50;
    end
    end_phase("nop_patterns");
  endtask

  // Issue stops without credits and resumes on release
  task automatic test_credits();
    req_hdr_t slots[SLOTS_PER_FLIT];
    int stalled_at;
    start_phase("credit_exhaustion", 0, 100, 0);
    release_hold = 1'b1;
    for (int flit = 0; flit < 12; flit++) begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        slots[slot] = (flit % 4 == 1 && slot == 0) ? nop_hdr() : random_header();
      end
      push_flit(slots);
    end
    repeat (60) @(posedge clk);
    stalled_at = seen_headers;
    if (seen_headers > int'(DqDepth) || seen_headers <= int'(DqDepth) - SLOTS_PER_FLIT) begin
      report_error($sformatf("%0d headers issued with %0d credits", seen_headers, DqDepth));
    end
    if (!(header_in.valid && !header_in.ready)) begin
      report_error("header flit not held while credits are exhausted");
    end
    repeat (30) @(posedge clk);
    if (seen_headers != stalled_at) begin
      report_error("headers issued while credits are exhausted");
    end
    $display("[hdr_unpack] %0d headers issued before the credits ran out", stalled_at);
    release_percent = 5;
    release_hold = 1'b0;
    for (int waited = 0; waited < 400 && seen_headers == stalled_at; waited++) begin
      @(posedge clk);
    end
    if (seen_headers == stalled_at) begin
      report_error("issue did not resume after release");
    end
    release_percent = 100;
    end_phase("credit_exhaustion");
  endtask

  // One flit per cycle, one pair per cycle
  task automatic test_throughput(int headers_per_flit, int flits);
    req_hdr_t slots[SLOTS_PER_FLIT];
    longint start_cycle;
    int cycles;
    int pairs;
    string name;
    name = $sformatf("throughput_%0d", headers_per_flit);
    start_phase(name, 0, 100, 0);
    for (int flit = 0; flit < flits; flit++) begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        slots[slot] = (slot < headers_per_flit) ? random_header() : nop_hdr();
      end
      push_flit(slots);
    end
    start_cycle = cycle;
    wait_drained();
    cycles = last_issue_cycle - int'(start_cycle);
    pairs  = flits * ((headers_per_flit + 1) / 2);
    $display("[hdr_unpack] %0d flits of %0d headers issued in %0d cycles", flits, headers_per_flit,
             cycles);
    if (cycles > pairs + 4) begin
      report_error($sformatf("%0d cycles for %0d pairs", cycles, pairs));
    end
    end_phase(name);
  endtask

  // A flit of 64-byte reads and writes with the data flits its slots declare
  function automatic void mixed_flit(ref req_hdr_t slots[SLOTS_PER_FLIT], input int headers,
                                     input int writes, output int data_flits);
    int write_order[SLOTS_PER_FLIT] = '{2, 0, 3, 1};
    longint unsigned base;
    data_flits = 0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      base = longint'({$urandom, $urandom} & 64'hF_FFFF_FFFF_FFC0);
      if (slot >= headers) begin
        slots[slot] = nop_hdr();
      end else if (write_order[slot] < writes) begin
        slots[slot] = make_hdr(OP_WRITE, 64, base, 1);
        data_flits++;
      end else begin
        slots[slot] = make_hdr(OP_READ, 64, base, 0);
      end
    end
  endfunction

  // Header flits followed by their data flits, one flit per cycle
  task automatic test_intake_rate(int headers, int writes, int flits);
    req_hdr_t slots[SLOTS_PER_FLIT];
    string name;
    int data_flits;
    int per_flit;
    longint expected_cycles;
    longint measured;
    name = $sformatf("intake_rate_%0dh_%0dw", headers, writes);
    start_phase(name, 0, 100, 0);
    take_cycles.delete();
    for (int flit = 0; flit < flits; flit++) begin
      mixed_flit(slots, headers, writes, data_flits);
      push_flit(slots, data_flits);
    end
    wait_drained();

    // Expect one cycle per flit, and two per header flit of three or four headers
    per_flit = 1 + data_flits;
    if (headers > 2 && per_flit < 2) begin
      per_flit = 2;
    end
    expected_cycles = longint'(flits - 1) * per_flit;
    measured = (take_cycles.size() == 0) ? 0 : take_cycles[$] - take_cycles[0];
    $display(
        "[hdr_unpack] %0d header flits of %0d headers with %0d data flits each: taken over %0d cycles, %0d expected, %.3f flits per cycle",
        take_cycles.size(), headers, data_flits, measured, expected_cycles,
        real'(flits * (1 + data_flits)) / real'(measured + per_flit));
    if (take_cycles.size() != flits || measured != expected_cycles) begin
      report_error($sformatf(
                   "%0d flits taken over %0d cycles, expected %0d over %0d",
                   take_cycles.size(),
                   measured,
                   flits,
                   expected_cycles
                   ));
    end
    end_phase(name);
  endtask

  // Data flits stalled at the head while the second pair issues, and flits
  // of three or four headers back to back
  task automatic test_second_pair_backpressure();
    req_hdr_t slots[SLOTS_PER_FLIT];
    int data_flits;
    start_phase("second_pair_backpressure", 0, 100, 0);
    data_stall_percent = 50;
    for (int flit = 0; flit < 400; flit++) begin
      mixed_flit(slots, int'($urandom_range(4, 1)), int'($urandom_range(4)), data_flits);
      push_flit(slots, ($urandom_range(3) == 0) ? 0 : data_flits);
    end
    end_phase("second_pair_backpressure");
  endtask

  // Malformed headers that declare data, with a full header flit right behind
  task automatic test_malformed_with_data();
    req_hdr_t slots[SLOTS_PER_FLIT];
    int data_flits;
    start_phase("malformed_with_data", 0, 100, 0);
    for (int round = 0; round < 8; round++) begin
      slots[0] = make_hdr(OP_READ, 64, 'h1000 * round, 3);
      slots[1] = make_hdr(OP_WRITE, 64, 'h2000 * round + 'h40, 1);
      slots[2] = make_hdr(9 + round % 6, 64, 'h40, 2);
      slots[3] = make_hdr(OP_ATOMIC_SWAP, 8, 'h3003, 3);
      push_flit(slots, 9);
      mixed_flit(slots, 4, 2, data_flits);
      push_flit(slots, (round % 2 == 0) ? 0 : data_flits);
    end
    end_phase("malformed_with_data");
  endtask

  // Reset in the cycle of the second pair or among the data flits, then a
  // header flit in the first cycle after reset
  task automatic reset_after_take(int delay);
    req_hdr_t slots[SLOTS_PER_FLIT];
    int data_flits;
    @(posedge clk iff (header_in.valid === 1'b1 && header_in.ready === 1'b1));
    repeat (delay) @(posedge clk);
    rst_n <= 1'b0;
    @(posedge clk);
    flit_queue.delete();
    data_queue.delete();

    // Count what was seen once the model has passed the first reset edge
    repeat (1 + $urandom_range(2)) @(posedge clk);
    expected_headers = seen_headers;
    mixed_flit(slots, 4, 2, data_flits);
    push_flit(slots, data_flits);
    preload = 1'b1;
    @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
    preload = 1'b0;
  endtask

  task automatic test_reset_mid_flit();
    req_hdr_t slots[SLOTS_PER_FLIT];
    int data_flits;
    start_phase("reset_mid_flit", 0, 100, 0);
    for (int round = 0; round < 8; round++) begin
      mixed_flit(slots, 4 - round % 2, 3, data_flits);
      push_flit(slots, data_flits);
      mixed_flit(slots, 4, 2, data_flits);
      push_flit(slots, data_flits);
      if (round < 4) begin
        $display("[hdr_unpack] cycle %0d: reset in the second pair cycle", cycle);
      end else begin
        $display("[hdr_unpack] cycle %0d: reset among the data flits", cycle);
      end
      reset_after_take((round < 4) ? 0 : 2);
      wait_drained();
    end
    end_phase("reset_mid_flit");
  endtask

  // Random headers, gaps and credit patterns
  task automatic test_random();
    req_hdr_t slots[SLOTS_PER_FLIT];
    int gaps[3] = '{0, 30, 70};
    int releases[3] = '{100, 40, 8};
    start_phase("random", 0, 100, 0);
    for (int chunk = 0; chunk < RandomFlits / 500; chunk++) begin
      gap_percent = gaps[$urandom_range(2)];
      release_percent = releases[$urandom_range(2)];
      hold_percent = ($urandom_range(1) != 0) ? 2 : 0;

      // Clear a hold left from the chunk before, which nothing would toggle back
      if (hold_percent == 0) begin
        release_hold = 1'b0;
      end
      for (int flit = 0; flit < 500; flit++) begin
        for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
          slots[slot] = ($urandom_range(99) < 25) ? nop_hdr() : random_header();
        end
        push_flit(slots);
      end
      while (flit_queue.size() > 50) begin
        @(posedge clk);
      end
      $display("[hdr_unpack] cycle %0d: random chunk %0d, gap %0d%%, release %0d%%, %0d headers",
               cycle, chunk, gap_percent, release_percent, seen_headers);
    end
    hold_percent = 0;
    release_hold = 1'b0;
    release_percent = 100;
    end_phase("random");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    gap_percent = 0;
    release_percent = 100;
    hold_percent = 0;
    release_hold = 1'b0;
    seen_headers = 0;
    expected_headers = 0;
    last_issue_cycle = 0;
    data_stall_percent = 0;
    data_wait = 0;
    flit_data = 0;
    preload = 1'b0;
    model_in_reset = 1'b1;
    reset_edge_seen = 1'b0;
    model_second_count = 0;
    $display("[hdr_unpack] DqDepth %0d", DqDepth);
    reset_dut();

    test_malformed();
    test_compare_windows();
    test_geometry();
    test_nop_patterns();
    test_credits();
    reset_dut();
    test_throughput(2, 200);
    test_throughput(4, 100);
    test_intake_rate(4, 2, 100);
    test_intake_rate(4, 0, 100);
    test_intake_rate(4, 4, 60);
    test_intake_rate(3, 1, 100);
    test_intake_rate(2, 1, 100);
    test_second_pair_backpressure();
    test_malformed_with_data();
    test_reset_mid_flit();
    test_random();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "hdr_unpack unit test failed");
    end
    $finish;
  end

endmodule
