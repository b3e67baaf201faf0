// Flit receiver testbench

module tb_flit_rx;
  import arn_pkg::*;

  parameter int unsigned RxDepth = RX_DEPTH;
  localparam longint WatchdogCycles = 300_000;
  localparam int PhaseTimeout = 50_000;

  typedef struct {
    logic [FLIT_W-1:0] flit;
    longint accept_cycle;
  } expect_t;

  logic clk;
  logic rst_n;
  logic credit_return;

  arn_flit_if link_rx ();
  arn_flit_if header_out ();
  arn_flit_if data_out ();

  arn_flit_rx #(
      .RxDepth(RxDepth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(credit_return),
      .header_out(header_out),
      .data_out(data_out)
  );

  int passed;
  int failed;
  int errors;
  longint cycle;

  // Link side
  logic [FLIT_W-1:0] send_queue[$];
  bit send_kind[$];
  bit obey_credits;
  bit preload;
  int gap_percent;
  int link_credits;
  int taken;
  int returned;
  bit head_left;

  // Consumers
  int header_ready_percent;
  int data_ready_percent;
  bit unpacker_consumer;
  bit stall_data_in_second_pair;
  longint header_taken_cycles[$];
  int frame_cycles[$];

  // Model and scoreboard
  int model_data_left;
  bit kind_queue[$];
  expect_t header_expect[$];
  expect_t data_expect[$];
  int headers_seen;
  int data_seen;
  bit check_latency;
  bit check_first_after_reset;
  bit first_after_reset;
  bit header_was_stalled;
  bit data_was_stalled;
  logic [FLIT_W-1:0] header_last;
  logic [FLIT_W-1:0] data_last;
  bit reset_seen;
  int handshakes;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Count cycles, stop a hung run
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WatchdogCycles) begin
      $display("[flit_rx] watchdog expired at cycle %0d", cycle);
      $fatal(1, "watchdog");
    end
  end

  task automatic report_error(string message);
    errors++;
    if (errors <= 20) begin
      $display("[flit_rx] ERROR cycle %0d: %s", cycle, message);
    end
  endtask

  // Drive link flits, spending credits when asked to
  always @(posedge clk) begin
    bit send_now;
    if (!rst_n) begin
      link_credits = RxDepth;
    end else begin
      link_credits += (credit_return ? 1 : 0) - ((link_rx.valid && link_rx.ready) ? 1 : 0);
    end
    if (!rst_n && !preload) begin
      link_rx.valid <= 1'b0;
      kind_queue.delete();
    end else if (!link_rx.valid || (link_rx.ready && rst_n)) begin
      send_now = preload || ($urandom_range(99) >= gap_percent);
      if (send_queue.size() != 0 && (!obey_credits || link_credits > 0) && send_now) begin
        link_rx.valid <= 1'b1;
        link_rx.flit  <= send_queue.pop_front();
        kind_queue.push_back(send_kind.pop_front());
      end else begin
        link_rx.valid <= 1'b0;
        link_rx.flit  <= {(FLIT_W / 32) {$urandom}};
      end
    end
  end

  function automatic int header_count(logic [FLIT_W-1:0] flit);
    req_hdr_t slot;
    int count;
    count = 0;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      slot = flit[index*SLOT_W+:SLOT_W];
      if (slot.opcode != OP_NOP) begin
        count++;
      end
    end
    return count;
  endfunction

  // Drive consumer readiness. As the unpacker, the header side is busy for
  // the cycle after it takes a flit of three or four headers.
  always @(posedge clk) begin
    bit second_pair;
    second_pair = unpacker_consumer && header_out.valid && header_out.ready &&
        (header_count(header_out.flit) > 2);
    if (header_out.valid && header_out.ready) begin
      header_taken_cycles.push_back(cycle);
    end
    if (unpacker_consumer) begin
      header_out.ready <= !second_pair;
    end else begin
      header_out.ready <= ($urandom_range(99) < header_ready_percent);
    end
    if (second_pair && stall_data_in_second_pair) begin
      data_out.ready <= 1'b0;
    end else begin
      data_out.ready <= ($urandom_range(99) < data_ready_percent);
    end
  end

  // Classify accepted flits by data count
  function automatic int declared_data(logic [FLIT_W-1:0] flit);
    req_hdr_t slot;
    int count;
    count = 0;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      slot = flit[index*SLOT_W+:SLOT_W];
      if (slot.opcode != OP_NOP) begin
        count += int'(slot.dcount);
      end
    end
    return count;
  endfunction

  task automatic check_output(string name, logic valid, logic ready, logic [FLIT_W-1:0] flit,
                              ref expect_t expected[$], ref bit was_stalled,
                              ref logic [FLIT_W-1:0] last, ref int seen);
    longint latency;
    if (was_stalled && (!valid || flit !== last)) begin
      report_error($sformatf("%s flit dropped or changed while stalled", name));
    end
    if (valid && !was_stalled) begin
      if (expected.size() == 0) begin
        report_error($sformatf("%s flit with nothing expected", name));
      end else begin
        if (flit !== expected[0].flit) begin
          report_error($sformatf("%s flit %0d differs from the model", name, seen));
        end
        if ((check_latency || first_after_reset) && cycle != expected[0].accept_cycle + 1) begin
          latency = cycle - expected[0].accept_cycle;
          report_error($sformatf("%s flit shown %0d cycles after it was taken", name, latency));
        end
      end
    end
    if (valid && ready && expected.size() != 0) begin
      void'(expected.pop_front());
      seen++;
      handshakes++;
    end
    was_stalled = valid && !ready;
    last = flit;
  endtask

  // Compare both outputs with the model
  always @(posedge clk) begin
    bit is_header;
    bit generated_kind;
    int credits_held;
    if (!rst_n) begin
      if (link_rx.ready !== 1'b0 || credit_return !== 1'b0) begin
        report_error("ready or credit during reset");
      end
      if (reset_seen && (header_out.valid !== 1'b0 || data_out.valid !== 1'b0)) begin
        report_error("output valid during reset");
      end
      reset_seen = 1'b1;
      model_data_left = 0;
      header_expect.delete();
      data_expect.delete();
      header_was_stalled = 1'b0;
      data_was_stalled = 1'b0;
      taken = 0;
      returned = 0;
      head_left = 1'b0;
      first_after_reset = check_first_after_reset;
    end else begin
      reset_seen   = 1'b0;

      // Ready whenever the link holds a credit
      credits_held = int'(RxDepth) - taken + returned;
      if (obey_credits && credits_held > 0 && link_rx.ready !== 1'b1) begin
        report_error($sformatf("ready low with %0d link credits", credits_held));
      end

      if (first_after_reset && preload && !(link_rx.valid && link_rx.ready)) begin
        report_error("flit not taken in the first cycle after reset");
      end
      preload = 1'b0;

      // Outputs
      if (header_out.valid === 1'b1 && data_out.valid === 1'b1) begin
        report_error("header and data valid together");
      end
      check_output("header", header_out.valid, header_out.ready, header_out.flit, header_expect,
                   header_was_stalled, header_last, headers_seen);
      check_output("data", data_out.valid, data_out.ready, data_out.flit, data_expect,
                   data_was_stalled, data_last, data_seen);
      if (header_out.valid && !data_out.valid) begin
        first_after_reset = 1'b0;
      end

      // Link handshake
      if (link_rx.valid && link_rx.ready) begin
        taken++;
        is_header = (model_data_left == 0);
        generated_kind = kind_queue.pop_front();
        if (generated_kind != is_header) begin
          report_error($sformatf("model and generator disagree on the kind of flit %0d", taken));
        end
        if (is_header) begin
          model_data_left = declared_data(link_rx.flit);
          header_expect.push_back('{flit: link_rx.flit, accept_cycle: cycle});
        end else begin
          model_data_left--;
          data_expect.push_back('{flit: link_rx.flit, accept_cycle: cycle});
        end
      end

      // Credits
      if (credit_return) begin
        returned++;
        if (returned > taken) begin
          report_error("more credits returned than flits taken");
        end
      end

      // Credit in the cycle after a flit leaves the head
      if (credit_return !== head_left) begin
        report_error($sformatf(
                     "credit %b in the cycle after a head exit of %b", credit_return, head_left));
      end
      head_left = (header_out.valid && header_out.ready) || (data_out.valid && data_out.ready);
    end
  end

  // Frame builders
  function automatic logic [FLIT_W-1:0] random_flit();
    logic [FLIT_W-1:0] flit;
    for (int word = 0; word < FLIT_W / 32; word++) begin
      flit[word*32+:32] = $urandom;
    end
    return flit;
  endfunction

  task automatic push_frame(int opcode[SLOTS_PER_FLIT], int dcount[SLOTS_PER_FLIT]);
    logic [FLIT_W-1:0] flit;
    req_hdr_t slot;
    int data_flits;
    int headers;
    flit = random_flit();
    data_flits = 0;
    headers = 0;
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      slot = flit[index*SLOT_W+:SLOT_W];
      slot.opcode = opcode_e'(opcode[index]);
      slot.dcount = DCOUNT_W'(dcount[index]);
      flit[index*SLOT_W+:SLOT_W] = slot;
      if (opcode[index] != OP_NOP) begin
        data_flits += dcount[index];
        headers++;
      end
    end

    // Cycles of the frame at the intake limits, one flit per cycle and a
    // second cycle of header checks for three or four headers
    frame_cycles.push_back((headers > 2 && data_flits == 0) ? 2 : 1 + data_flits);
    send_queue.push_back(flit);
    send_kind.push_back(1'b1);
    for (int index = 0; index < data_flits; index++) begin
      send_queue.push_back(random_flit());
      send_kind.push_back(1'b0);
    end
  endtask

  task automatic push_random_frame();
    int opcode[SLOTS_PER_FLIT];
    int dcount[SLOTS_PER_FLIT];
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      opcode[index] = ($urandom_range(99) < 30) ? 0 : int'($urandom_range(15, 1));
      dcount[index] = int'($urandom_range(3));
    end
    push_frame(opcode, dcount);
  endtask

  // Step the test sequence just past a clock edge
  task automatic tick(int count);
    repeat (count) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic reset_dut(int cycles);
    tick(1);
    rst_n <= 1'b0;
    send_queue.delete();
    send_kind.delete();
    tick(cycles);
    rst_n <= 1'b1;
  endtask

  task automatic start_phase(string name, bit credits, int gap, int header_ready, int data_ready);
    $display("[flit_rx] cycle %0d: phase %s", cycle, name);
    obey_credits = credits;
    gap_percent = gap;
    header_ready_percent = header_ready;
    data_ready_percent = data_ready;
    check_latency = 1'b0;
    errors = 0;
    headers_seen = 0;
    data_seen = 0;
  endtask

  task automatic wait_drained();
    int waited;
    waited = 0;
    while ((send_queue.size() != 0 || link_rx.valid || header_expect.size() != 0 ||
            data_expect.size() != 0) && waited < PhaseTimeout) begin
      tick(1);
      waited++;
      if (waited == PhaseTimeout / 2) begin
        header_ready_percent = 100;
        data_ready_percent   = 100;
      end
    end
    if (waited >= PhaseTimeout) begin
      report_error($sformatf(
                   "phase timed out, %0d header and %0d data flits missing",
                   header_expect.size(),
                   data_expect.size()
                   ));
    end
    tick(3);
    if (returned != taken) begin
      report_error($sformatf("%0d credits returned for %0d flits taken", returned, taken));
    end
  endtask

  task automatic end_phase(string name);
    wait_drained();
    if (errors == 0) begin
      passed++;
      $display("[flit_rx] phase %s passed (%0d header, %0d data flits)", name, headers_seen,
               data_seen);
    end else begin
      failed++;
      $display("[flit_rx] phase %s FAILED with %0d errors", name, errors);
    end
  endtask

  // Lone flits reach their output the cycle after the handshake
  task automatic test_bypass_latency();
    start_phase("bypass_latency", 1'b1, 90, 100, 100);
    check_latency = 1'b1;
    for (int frame = 0; frame < 40; frame++) begin
      push_random_frame();
    end
    end_phase("bypass_latency");
  endtask

  // Directed framing cases
  task automatic test_framing();
    int opcode[SLOTS_PER_FLIT];
    int dcount[SLOTS_PER_FLIT];
    int total;
    start_phase("framing", 1'b1, 20, 70, 70);

    // Header flits with 0 to 12 data flits
    for (total = 0; total <= 12; total++) begin
      for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
        opcode[index] = OP_WRITE;
        dcount[index] = (total > 3 * index) ? ((total - 3 * index > 3) ? 3 : total - 3 * index) : 0;
      end
      push_frame(opcode, dcount);
    end

    // All-NOP flits whose ignored data counts are set
    for (int round = 0; round < 4; round++) begin
      opcode = '{0, 0, 0, 0};
      dcount = '{3, 2, 1, 3};
      push_frame(opcode, dcount);
    end

    // Reserved opcodes declare data too
    for (int code = 7; code <= 15; code++) begin
      opcode = '{code, 0, 22 - code, 0};
      dcount = '{code % 4, 3, 1, 2};
      push_frame(opcode, dcount);
    end

    // Malformed headers with data: a read with data, an atomic with three
    opcode = '{OP_READ, 0, 0, OP_ATOMIC_SWAP};
    dcount = '{3, 0, 0, 3};
    push_frame(opcode, dcount);
    opcode = '{OP_ATOMIC_COMPARE, OP_NOP, OP_READ, 0};
    dcount = '{2, 3, 1, 0};
    push_frame(opcode, dcount);

    // Mixed slot patterns
    for (int pattern = 0; pattern < 16; pattern++) begin
      for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
        opcode[index] = pattern[index] ? int'($urandom_range(6, 1)) : 0;
        dcount[index] = int'($urandom_range(3));
      end
      push_frame(opcode, dcount);
    end
    end_phase("framing");
  endtask

  // Random stalls on either output
  task automatic test_backpressure();
    int header_ready[4] = '{30, 100, 10, 60};
    int data_ready  [4] = '{100, 30, 60, 10};
    start_phase("backpressure", 1'b1, 10, 30, 100);
    for (int round = 0; round < 4; round++) begin
      header_ready_percent = header_ready[round];
      data_ready_percent = data_ready[round];
      gap_percent = (round % 2 == 0) ? 0 : 40;
      for (int frame = 0; frame < 150; frame++) begin
        push_random_frame();
      end
      while (send_queue.size() > 20) begin
        tick(1);
      end
      $display("[flit_rx] cycle %0d: backpressure round %0d, %0d flits taken", cycle, round, taken);
    end
    end_phase("backpressure");
  endtask

  // Fill the buffer past the credits, then drain at one flit per cycle
  task automatic test_full();
    int window;
    int taken_before;
    start_phase("buffer_full", 1'b0, 0, 0, 0);
    taken_before = taken;
    for (int frame = 0; frame < 60; frame++) begin
      push_random_frame();
    end
    tick(3 * RxDepth);
    $display("[flit_rx] stalled: %0d flits taken, %0d credits outstanding, ready %b",
             taken - taken_before, taken - returned, link_rx.ready);
    if (taken - taken_before != RxDepth + 1) begin
      report_error($sformatf(
                   "%0d flits taken into a %0d-entry buffer and the output register",
                   taken - taken_before,
                   RxDepth
                   ));
    end
    if (taken - returned != RxDepth + 1) begin
      report_error($sformatf("%0d credits outstanding with the buffer full", taken - returned));
    end
    if (link_rx.ready !== 1'b0) begin
      report_error("ready high with the buffer full");
    end
    header_ready_percent = 100;
    data_ready_percent   = 100;
    tick(1);
    handshakes = 0;
    window = (send_queue.size() > 2 * RxDepth) ? 2 * RxDepth : send_queue.size();
    tick(window);
    if (handshakes < window) begin
      report_error($sformatf("%0d flits left in %0d cycles", handshakes, window));
    end
    $display("[flit_rx] %0d flits left in %0d cycles after the stall", handshakes, window);
    end_phase("buffer_full");
  endtask

  // Back-to-back flits with both consumers ready
  task automatic test_throughput();
    longint start_cycle;
    start_phase("throughput", 1'b1, 0, 100, 100);
    check_latency = 1'b1;
    for (int frame = 0; frame < 100; frame++) begin
      push_random_frame();
    end
    start_cycle = cycle;
    handshakes  = 0;
    wait_drained();
    $display("[flit_rx] %0d flits passed in %0d cycles", handshakes, cycle - start_cycle);
    end_phase("throughput");
  endtask

  // Reset under traffic, a flit in the first cycle after each reset
  task automatic test_reset();
    start_phase("reset_mid_traffic", 1'b1, 20, 60, 60);
    for (int round = 0; round < 6; round++) begin
      for (int frame = 0; frame < 40; frame++) begin
        push_random_frame();
      end
      tick($urandom_range(120, 20));
      $display("[flit_rx] cycle %0d: reset with %0d flits taken", cycle, taken);
      tick(1);
      rst_n <= 1'b0;
      send_queue.delete();
      send_kind.delete();
      tick($urandom_range(4, 1));
      for (int frame = 0; frame < 20; frame++) begin
        push_random_frame();
      end
      preload = 1'b1;
      check_first_after_reset = 1'b1;
      tick(1);
      rst_n <= 1'b1;
      tick(1);
      check_first_after_reset = 1'b0;
    end
    end_phase("reset_mid_traffic");
  endtask

  // A frame of 64-byte reads and writes, writes first in slots 1 and 3
  task automatic push_mixed_frame(int headers, int writes);
    int write_order[SLOTS_PER_FLIT] = '{2, 0, 3, 1};
    int opcode[SLOTS_PER_FLIT];
    int dcount[SLOTS_PER_FLIT];
    for (int index = 0; index < SLOTS_PER_FLIT; index++) begin
      if (index >= headers) begin
        opcode[index] = OP_NOP;
        dcount[index] = 0;
      end else if (write_order[index] < writes) begin
        opcode[index] = OP_WRITE;
        dcount[index] = 1;
      end else begin
        opcode[index] = OP_READ;
        dcount[index] = 0;
      end
    end
    push_frame(opcode, dcount);
  endtask

  // Frames at the link rate behind a consumer that checks headers as the unpacker does
  task automatic test_unpacker_rate(int headers, int writes, int frames);
    string  name;
    longint measured;
    longint expected_cycles;
    name = $sformatf("unpacker_rate_%0dh_%0dw", headers, writes);
    start_phase(name, 1'b1, 0, 100, 100);
    unpacker_consumer = 1'b1;

    // Flits wait in the buffer only when header checks bind
    check_latency = !(headers > 2 && writes == 0);
    frame_cycles.delete();
    header_taken_cycles.delete();
    for (int frame = 0; frame < frames; frame++) begin
      push_mixed_frame(headers, writes);
    end
    wait_drained();

    // Compare the spacing of header flits with the intake limits
    expected_cycles = 0;
    for (int frame = 0; frame < frames - 1; frame++) begin
      expected_cycles += frame_cycles[frame];
    end
    measured = (header_taken_cycles.size() == 0) ? 0 :
        header_taken_cycles[$] - header_taken_cycles[0];
    $display(
        "[flit_rx] %0d header flits of %0d headers and %0d writes: %0d cycles apart in all, %0d expected, %.3f flits per cycle",
        header_taken_cycles.size(), headers, writes, measured, expected_cycles,
        real'(headers_seen + data_seen) / real'(measured + frame_cycles[frames-1]));
    if (header_taken_cycles.size() != frames || measured != expected_cycles) begin
      report_error($sformatf(
                   "%0d header flits over %0d cycles, expected %0d over %0d",
                   header_taken_cycles.size(),
                   measured,
                   frames,
                   expected_cycles
                   ));
    end
    unpacker_consumer = 1'b0;
    end_phase(name);
  endtask

  // Data flits stalled in the cycle of the second pair, and at random
  task automatic test_second_pair_backpressure();
    start_phase("second_pair_backpressure", 1'b1, 0, 100, 70);
    unpacker_consumer = 1'b1;
    stall_data_in_second_pair = 1'b1;
    for (int frame = 0; frame < 300; frame++) begin
      push_mixed_frame(int'($urandom_range(4, 1)), int'($urandom_range(4)));
    end
    wait_drained();
    unpacker_consumer = 1'b0;
    stall_data_in_second_pair = 1'b0;
    end_phase("second_pair_backpressure");
  endtask

  // Reset in the cycle after a header flit of four headers is taken, or
  // among its data flits, then a flit in the first cycle after reset
  task automatic test_reset_mid_flit();
    int opcode[SLOTS_PER_FLIT];
    int dcount[SLOTS_PER_FLIT];
    start_phase("reset_mid_flit", 1'b1, 0, 100, 100);
    unpacker_consumer = 1'b1;
    for (int round = 0; round < 8; round++) begin
      push_mixed_frame(4, 3);

      // Malformed headers that declare data
      opcode = '{OP_READ, OP_ATOMIC_SWAP, 11, OP_WRITE};
      dcount = '{3, 2, 1, 1};
      push_frame(opcode, dcount);
      push_mixed_frame(4, 2);
      if (round < 4) begin
        @(posedge clk iff (header_out.valid === 1'b1 && header_out.ready === 1'b1));
      end else begin
        @(posedge clk iff (data_out.valid === 1'b1 && data_out.ready === 1'b1));
      end
      #1;
      if (round < 4) begin
        $display("[flit_rx] cycle %0d: reset in the second pair cycle", cycle);
      end else begin
        $display("[flit_rx] cycle %0d: reset among data flits", cycle);
      end
      rst_n <= 1'b0;
      send_queue.delete();
      send_kind.delete();
      tick($urandom_range(3, 1));
      push_mixed_frame(4, 2);
      preload = 1'b1;
      check_first_after_reset = 1'b1;
      tick(1);
      rst_n <= 1'b1;
      tick(1);
      check_first_after_reset = 1'b0;
      wait_drained();
    end
    unpacker_consumer = 1'b0;
    end_phase("reset_mid_flit");
  endtask

  initial begin
    passed = 0;
    failed = 0;
    cycle = 0;
    rst_n = 1'b0;
    preload = 1'b0;
    obey_credits = 1'b1;
    gap_percent = 100;
    header_ready_percent = 100;
    data_ready_percent = 100;
    check_latency = 1'b0;
    unpacker_consumer = 1'b0;
    stall_data_in_second_pair = 1'b0;
    check_first_after_reset = 1'b0;
    first_after_reset = 1'b0;
    reset_seen = 1'b0;
    model_data_left = 0;
    $display("[flit_rx] RxDepth %0d", RxDepth);
    reset_dut(3);

    test_bypass_latency();
    test_framing();
    test_backpressure();
    test_full();
    test_throughput();
    test_reset();
    test_unpacker_rate(4, 2, 100);
    test_unpacker_rate(4, 0, 100);
    test_unpacker_rate(4, 4, 60);
    test_unpacker_rate(3, 1, 100);
    test_unpacker_rate(2, 1, 100);
    test_second_pair_backpressure();
    test_reset_mid_flit();

    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "flit_rx unit test failed");
    end
    $finish;
  end

endmodule
