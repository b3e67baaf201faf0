// Response merger test environment

module rsp_merger_env
  import arn_pkg::*;
  import rsp_merger_tb_pkg::*;
#(
    parameter string Name = "full",
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    parameter int unsigned RandomCount = 4000
) (
    input  logic clk,
    input  logic start,
    output logic finished,
    output int   passed,
    output int   failed
);

  localparam int unsigned TagW = $clog2(NumTags);
  localparam int unsigned FaultW = $clog2(NumFaultSlots);
  localparam int unsigned LineIdxW = $clog2(NumReadLines);
  localparam int LatencyBudget = 4;
  localparam int RetireBound = 12;
  localparam int HangLimit = 20000;
  localparam int Capacity = NumOrderWays + NumOrderOverflow;

  logic rst_n;

  arn_alloc_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) alloc ();
  arn_done_if #(
      .TagW(TagW),
      .LineIdxW(LineIdxW)
  ) done ();
  arn_retire_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) retire ();
  arn_epoch_if epoch ();
  arn_flit_if link_tx ();

  arn_rsp_merger #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch_uncount(epoch),
      .link_tx(link_tx)
  );

  // Testbench state
  merger_model model;
  longint cycle;
  longint last_progress;
  int errors;
  bit running;
  int ready_percent;
  int next_id;
  int next_rtag;
  int allocated;
  int retired_count;
  alloc_item send_queue[$];
  alloc_item waiting[$];
  alloc_item finishing[$];
  alloc_item tag_owner[int];
  alloc_item fault_owner[int];
  int free_tags[$];
  int free_faults[$];
  int free_lines[$];
  flit_t expect_flit[$];
  int expect_line[$];

  // Scenario counters
  int seen_chain;
  int seen_keep;
  int seen_hold;
  int seen_forward;
  int seen_bypass;
  int seen_full_flit;
  int seen_not_ready;
  int seen_split_write[2];
  int seen_mixed_write;
  int seen_pair_read;
  int seen_bank_read;
  longint context_written[int];
  int late_retire;
  int worst_latency;
  int latency_checks;

  function automatic void error(string message);
    errors++;
    if (errors <= 10) begin
      $display("[%s] ERROR cycle %0d: %s", Name, cycle, message);
    end
  endfunction

  function automatic void shuffle_pool(ref int pool[$], input int size);
    pool.delete();
    for (int index = 0; index < size; index++) begin
      pool.insert($urandom_range(pool.size(), 0), index);
    end
  endfunction

  // Stimulus items
  function automatic alloc_item new_item(order_key key, bit ordered);
    alloc_item item;
    item = new();
    item.id = next_id++;
    item.ordered = ordered;
    item.source = key.source;
    item.stream = key.stream;
    // Skip requester tags still outstanding, because the model matches responses by rtag
    while (model.by_rtag.exists(next_rtag)) begin
      next_rtag = (next_rtag + 1) % (1 << RTAG_W);
    end
    item.rtag = RTAG_W'(next_rtag);
    next_rtag = (next_rtag + 1) % (1 << RTAG_W);
    item.epoch = EPOCH_W'($urandom_range(3, 0));
    item.done_due = -1;
    item.send_cycle = 0;
    for (int beat = 0; beat < MAX_LINES; beat++) begin
      item.line[beat] = $urandom_range(NumReadLines - 1, 0);
    end
    return item;
  endfunction

  // Keys of one set, all different
  function automatic void keys_in_set(int set, int count, ref order_key keys[$]);
    keys.delete();
    while (keys.size() < count) begin
      order_key key;
      bit fresh;
      key   = order_key::in_set(set, NumOrderSets);
      fresh = 1'b1;
      foreach (keys[index]) begin
        if (keys[index].source == key.source && keys[index].stream == key.stream) begin
          fresh = 1'b0;
        end
      end
      if (fresh) begin
        keys.push_back(key);
      end
    end
  endfunction

  function automatic bit can_make_fault();
    return free_faults.size() > 0;
  endfunction

  function automatic bit can_make_tag();
    return free_tags.size() > 0 && free_lines.size() >= MAX_LINES;
  endfunction

  function automatic alloc_item make_fault(order_key key, bit ordered);
    alloc_item item;
    item = new_item(key, ordered);
    item.fault = 1'b1;
    if (free_faults.size() == 0) begin
      error("testbench ran out of fault slots");
    end
    item.index = free_faults.pop_front();
    if ($urandom_range(2, 0) == 0) begin
      item.opcode = OP_READ;
      item.status = ST_POISON;
      item.reason = reason_e'($urandom_range(RSN_PERMISSION, RSN_SOURCE));
      item.dcount = DCOUNT_W'($urandom_range(3, 1));
    end else begin
      item.opcode = opcode_e'($urandom_range(15, 1));
      item.status = ST_FAULT;
      item.reason = reason_e'($urandom_range(RSN_PERMISSION, RSN_OPCODE));
      item.dcount = '0;
    end
    return item;
  endfunction

  function automatic alloc_item make_tag(order_key key, bit ordered, longint due, bit error_allowed,
                                         int opcode_choice = -1);
    alloc_item item;
    int choice;
    item = new_item(key, ordered);
    item.fault = 1'b0;
    if (free_tags.size() == 0) begin
      error("testbench ran out of tags");
    end
    item.index = free_tags.pop_front();
    choice = (opcode_choice >= 0) ? opcode_choice : $urandom_range(5, 0);
    if (free_lines.size() < MAX_LINES) begin
      choice = 2;
    end
    unique case (choice)
      0, 1: begin
        item.opcode = OP_READ;
        item.dcount = DCOUNT_W'($urandom_range(3, 1));
      end
      2: begin
        item.opcode = OP_WRITE;
        item.dcount = '0;
      end
      3: begin
        item.opcode = OP_ATOMIC_STORE;
        item.dcount = '0;
      end
      default: begin
        item.opcode = opcode_e'($urandom_range(OP_ATOMIC_COMPARE, OP_ATOMIC_LOAD));
        item.dcount = 1;
      end
    endcase
    for (int beat = 0; beat < int'(item.dcount); beat++) begin
      item.line[beat] = free_lines.pop_front();
    end
    item.status = ST_OK;
    item.reason = RSN_NONE;
    item.final_status = ST_OK;
    item.final_reason = RSN_NONE;
    if (error_allowed && $urandom_range(4, 0) == 0) begin
      item.final_status = ST_FABRIC_ERROR;
      item.final_reason = $urandom_range(1, 0) ? RSN_SLVERR : RSN_DECERR;
    end
    item.done_due = due;
    return item;
  endfunction

  // Move an item to a free slot of the other parity, putting its own slot back in the pool
  function automatic void flip_parity(ref int pool[$], input alloc_item item);
    foreach (pool[position]) begin
      if (pool[position] % 2 != item.index % 2) begin
        int index;
        index = pool[position];
        pool[position] = item.index;
        item.index = index;
        return;
      end
    end
    error($sformatf("no free slot of the other parity for %s", item.describe()));
  endfunction

  // Allocation driver, the tracker side
  always @(negedge clk) begin
    alloc.valid = '0;
    if (running && rst_n && alloc.ready && send_queue.size() > 0
        && send_queue[0].send_cycle <= cycle) begin
      int count;
      count = 1;
      // Give a pair slots of opposite parity, as the tracker does. A fault slot index has the
      // parity of its merger slot because NumTags is even.
      if (send_queue[0].pair_next) begin
        count = 2;
        if (send_queue[1].index % 2 == send_queue[0].index % 2 && send_queue[1].fault) begin
          flip_parity(free_faults, send_queue[1]);
        end else if (send_queue[1].index % 2 == send_queue[0].index % 2) begin
          flip_parity(free_tags, send_queue[1]);
        end
      end else if (send_queue.size() > 1 && send_queue[1].send_cycle <= cycle
                   && !send_queue[1].pair_next
                   && send_queue[1].index % 2 != send_queue[0].index % 2
                   && $urandom_range(
              1, 0
          ) == 1) begin
        count = 2;
      end
      for (int lane = 0; lane < count; lane++) begin
        alloc_item item;
        item = send_queue.pop_front();
        alloc.valid[lane] = 1'b1;
        alloc.fault[lane] = item.fault;
        alloc.index[lane] = item.index;
        alloc.ordered[lane] = item.ordered;
        alloc.source_id[lane] = item.source;
        alloc.stream[lane] = item.stream;
        alloc.rtag[lane] = item.rtag;
        alloc.opcode[lane] = item.opcode;
        alloc.status[lane] = item.status;
        alloc.reason[lane] = item.reason;
        alloc.dcount[lane] = item.dcount;
        alloc.epoch[lane] = item.epoch;
        for (int beat = 0; beat < MAX_LINES; beat++) begin
          alloc.line[lane][beat] = LineIdxW'(item.line[beat]);
        end
        item.alloc_cycle = cycle;
        item.sent = 1'b1;
        model.add(item);
        allocated++;
        if (item.fault) begin
          fault_owner[item.index] = item;
        end else begin
          tag_owner[item.index] = item;
          waiting.push_back(item);
        end
      end
    end
  end

  // Fabric completions: one read beat per cycle, up to two done tags
  always @(negedge clk) begin
    done.valid = '0;
    done.data_valid = 1'b0;
    if (running && rst_n) begin
      int lanes;
      bit beat_sent;
      for (int index = waiting.size() - 1; index >= 0; index--) begin
        if (waiting[index].done_due >= 0 && waiting[index].done_due <= cycle) begin
          finishing.insert($urandom_range(finishing.size(), 0), waiting[index]);
          waiting.delete(index);
        end
      end
      beat_sent = 1'b0;
      foreach (finishing[index]) begin
        if (!beat_sent && finishing[index].beats_written < finishing[index].beats()) begin
          flit_t data;
          for (int word = 0; word < FLIT_W / 32; word++) begin
            data[word*32+:32] = $urandom();
          end
          done.data_valid = 1'b1;
          done.data_line = LineIdxW'(finishing[index].line[finishing[index].beats_written]);
          done.data = data;
          model.write_line(finishing[index].line[finishing[index].beats_written], data);
          finishing[index].beats_written++;
          beat_sent = 1'b1;
        end
      end
      lanes = 0;
      for (int index = 0; index < finishing.size() && lanes < 2;) begin
        alloc_item item;
        item = finishing[index];
        if (item.beats_written == item.beats() && $urandom_range(3, 0) != 0) begin
          done.valid[lanes] = 1'b1;
          done.tag[lanes] = TagW'(item.index);
          done.status[lanes] = item.final_status;
          done.reason[lanes] = item.final_reason;
          item.done = 1'b1;
          finishing.delete(index);
          lanes++;
        end else begin
          index++;
        end
      end
    end
  end

  // Link ready
  always @(negedge clk) begin
    link_tx.ready = running && ($urandom_range(99, 0) < ready_percent);
  end

  // Link and retirement monitor
  function automatic void take_header(flit_t flit);
    int count;
    bit ended;
    count = 0;
    ended = 1'b0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      rsp_hdr_t header;
      alloc_item item;
      string message;
      header = flit[slot*SLOT_W+:SLOT_W];
      if (header == '0) begin
        ended = 1'b1;
      end else if (ended) begin
        error($sformatf("response header in slot %0d after an empty slot", slot));
      end else begin
        count++;
        message = model.take(header, item);
        if (message != "") begin
          error(message);
        end
        if (item != null) begin
          item.header_cycle = cycle;
          item.answer_rank  = model.answered;
          model.data_of(item, expect_flit, expect_line);
          last_progress = cycle;
        end
      end
    end
    if (count == 0) begin
      error("header flit without a response");
    end
    if (count == SLOTS_PER_FLIT) begin
      seen_full_flit++;
    end
  endfunction

  function automatic void take_retirement(alloc_item item, string kind, int index, int lane);
    if (item == null) begin
      error($sformatf("%s %0d retired but not allocated", kind, index));
      return;
    end
    if (!item.answered) begin
      error($sformatf("%s retired before its header left", item.describe()));
    end else if (cycle - item.header_cycle > RetireBound) begin
      error(
          $sformatf(
          "%s retired %0d cycles after its header left", item.describe(), cycle - item.header_cycle
          ));
    end else if (cycle != item.header_cycle) begin
      late_retire++;
    end
    if (!epoch.uncount_valid[lane] || epoch.uncount_epoch[lane] != item.epoch) begin
      error($sformatf("epoch uncount of %s wrong", item.describe()));
    end
    item.retired = 1'b1;
    retired_count++;
    last_progress = cycle;
  endfunction

  function automatic bit written_together(int first, int second);
    if (!context_written.exists(first) || !context_written.exists(second)) begin
      return 1'b0;
    end
    return context_written[first] == context_written[second];
  endfunction

  // Count context writes and reads that meet in one cycle, stamping each slot with its write cycle
  function automatic void watch_context();
    int read_slot [2];
    int write_slot[2];
    for (int lane = 0; lane < 2; lane++) begin
      read_slot[lane]  = int'(dut.context_ram.read_addr[lane]);
      write_slot[lane] = int'(dut.context_ram.write_addr[lane]);
    end
    if (dut.context_ram.read_enable == 2'b11) begin
      if (read_slot[0] % 2 == read_slot[1] % 2) begin
        seen_bank_read++;
      end
      if (written_together(read_slot[0], read_slot[1])) begin
        seen_pair_read++;
      end
    end
    if (dut.context_ram.write_enable == 2'b11) begin
      seen_split_write[write_slot[0]%2]++;
      if ((write_slot[0] < int'(NumTags)) != (write_slot[1] < int'(NumTags))) begin
        seen_mixed_write++;
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (dut.context_ram.write_enable[lane]) begin
        context_written[write_slot[lane]] = cycle;
      end
    end
  endfunction

  function automatic void monitor_cycle();
    if (!alloc.ready) begin
      seen_not_ready++;
    end
    if (dut.order_table.chain && dut.taken == 2'b11) begin
      seen_chain++;
    end
    if (dut.order_table.keep_list != '0) begin
      seen_keep++;
    end
    if (dut.held_valid != '0) begin
      seen_hold++;
    end
    if (dut.forward_valid != '0) begin
      seen_forward++;
    end
    if (dut.order_table.alloc_bypass != '0) begin
      seen_bypass++;
    end
    watch_context();

    // Flits
    if (link_tx.valid && link_tx.ready) begin
      if (expect_flit.size() == 0) begin
        if (retire.line_valid) begin
          error("line retired with a header flit");
        end
        take_header(link_tx.flit);
      end else begin
        flit_t expected;
        int line;
        expected = expect_flit.pop_front();
        line = expect_line.pop_front();
        if (link_tx.flit != expected) begin
          error("data flit content wrong");
        end
        if (line >= 0) begin
          if (!retire.line_valid || int'(retire.line) != line) begin
            error($sformatf("line %0d not retired with its data flit", line));
          end else begin
            free_lines.push_back(line);
          end
        end else if (retire.line_valid) begin
          error("line retired with a generated data flit");
        end
      end
    end else if (retire.line_valid) begin
      error("line retired without a data flit");
    end

    // Slots
    for (int lane = 0; lane < 2; lane++) begin
      if (retire.tag_valid[lane]) begin
        int index;
        index = int'(retire.tag[lane]);
        take_retirement(tag_owner.exists(index) ? tag_owner[index] : null, "tag", index, lane);
        if (tag_owner.exists(index)) begin
          tag_owner.delete(index);
          free_tags.push_back(index);
        end
      end
      if (retire.fault_valid[lane]) begin
        int index;
        index = int'(retire.fault[lane]);
        take_retirement(fault_owner.exists(index) ? fault_owner[index] : null, "fault", index,
                        lane);
        if (fault_owner.exists(index)) begin
          fault_owner.delete(index);
          free_faults.push_back(index);
        end
      end
      if (epoch.uncount_valid[lane] && !retire.tag_valid[lane] && !retire.fault_valid[lane]) begin
        error("epoch uncount without a retirement");
      end
    end
  endfunction

  always @(posedge clk) begin
    if (running && rst_n) begin
      monitor_cycle();
    end
    cycle++;
  end

  // Test sequencing
  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic begin_test(string title);
    $display("[%s] test %s", Name, title);
    running = 1'b0;
    rst_n = 1'b0;
    model = new();
    errors = 0;
    allocated = 0;
    retired_count = 0;
    send_queue.delete();
    waiting.delete();
    finishing.delete();
    tag_owner.delete();
    fault_owner.delete();
    expect_flit.delete();
    expect_line.delete();
    shuffle_pool(free_tags, NumTags);
    shuffle_pool(free_faults, NumFaultSlots);
    shuffle_pool(free_lines, NumReadLines);
    seen_chain = 0;
    seen_keep = 0;
    seen_hold = 0;
    seen_forward = 0;
    seen_bypass = 0;
    seen_full_flit = 0;
    seen_not_ready = 0;
    seen_split_write = '{0, 0};
    seen_mixed_write = 0;
    seen_pair_read = 0;
    seen_bank_read = 0;
    context_written.delete();
    late_retire = 0;
    worst_latency = 0;
    latency_checks = 0;
    ready_percent = 100;
    wait_cycles(4);
    rst_n = 1'b1;
    running = 1'b1;
    last_progress = cycle;
  endtask

  function automatic bit idle();
    return send_queue.size() == 0 && waiting.size() == 0 && finishing.size() == 0
        && expect_flit.size() == 0 && allocated == retired_count;
  endfunction

  task automatic drain();
    ready_percent = (ready_percent < 50) ? 50 : ready_percent;
    while (!idle() && cycle - last_progress < HangLimit) begin
      foreach (waiting[index]) begin
        if (waiting[index].done_due < 0) begin
          waiting[index].done_due = cycle;
        end
      end
      @(negedge clk);
    end
    if (!idle()) begin
      error($sformatf(
            "hang: %0d allocated, %0d retired, %0d queued",
            allocated,
            retired_count,
            send_queue.size()
            ));
    end
    wait_cycles(4);
  endtask

  task automatic end_test(string title);
    if (idle()) begin
      if (free_tags.size() != NumTags || free_faults.size() != NumFaultSlots
          || free_lines.size() != NumReadLines) begin
        error($sformatf(
              "resources not all freed: %0d tags, %0d faults, %0d lines",
              free_tags.size(),
              free_faults.size(),
              free_lines.size()
              ));
      end
    end
    running = 1'b0;
    if (errors == 0) begin
      passed++;
      $display("[%s] pass %s (%0d allocations, %0d retired after their header cycle)", Name, title,
               allocated, late_retire);
      if (latency_checks != 0) begin
        $display("[%s]   worst fault latency %0d cycles over %0d faults", Name, worst_latency,
                 latency_checks);
      end
    end else begin
      failed++;
      $display("[%s] FAIL %s (%0d errors)", Name, title, errors);
    end
  endtask

  function automatic void require_seen(int count, string what);
    if (count == 0) begin
      error($sformatf("scenario never reached: %s", what));
    end
  endfunction

  function automatic void check_latency(alloc_item item);
    if (!item.answered) begin
      error($sformatf("%s not answered", item.describe()));
    end else begin
      latency_checks++;
      if (item.header_cycle - item.alloc_cycle > worst_latency) begin
        worst_latency = int'(item.header_cycle - item.alloc_cycle);
      end
      if (item.header_cycle - item.alloc_cycle > LatencyBudget) begin
        error($sformatf(
              "%s took %0d cycles from allocation to header",
              item.describe(),
              item.header_cycle - item.alloc_cycle
              ));
      end
    end
  endfunction

  task automatic wait_sent(alloc_item item);
    while (!item.sent && cycle - last_progress < HangLimit) begin
      @(negedge clk);
    end
  endtask

  // Two appends to one list in one cycle
  task automatic test_chain();
    begin_test("two appends in one cycle");
    for (int round = 0; round < 8; round++) begin
      order_key  key;
      alloc_item first;
      alloc_item second;
      alloc_item third;
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      first = make_tag(key, 1'b1, cycle + 40, 1'b1);
      second = make_tag(key, 1'b1, cycle + 5, 1'b1);
      first.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      first = make_fault(key, 1'b1);
      second = make_fault(key, 1'b1);
      first.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      first = make_tag(key, 1'b1, cycle + 30, 1'b1);
      second = make_fault(key, 1'b1);
      third = make_tag(key, 1'b1, cycle + 3, 1'b1);
      second.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      send_queue.push_back(third);
      drain();
    end
    require_seen(seen_chain, "two appends to one list in one cycle");
    end_test("two appends in one cycle");
  endtask

  // Append in the cycle the tail of the list leaves
  task automatic test_tail_forward();
    begin_test("append while the tail leaves");
    for (int delay = 0; delay < 8; delay++) begin
      order_key  key;
      alloc_item first;
      alloc_item second;
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      first = make_fault(key, 1'b1);
      second = make_fault(key, 1'b1);
      first.send_cycle = cycle + 2;
      second.send_cycle = cycle + 2 + delay;
      send_queue.push_back(first);
      send_queue.push_back(second);
      drain();
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      first = make_tag(key, 1'b1, cycle + 6, 1'b0, 2);
      second = make_tag(key, 1'b1, cycle + 20, 1'b0, 2);
      second.send_cycle = cycle + 5 + delay;
      send_queue.push_back(first);
      send_queue.push_back(second);
      drain();
    end
    require_seen(seen_keep, "append in the cycle the tail leaves");
    end_test("append while the tail leaves");
  endtask

  // Every way of a set and every overflow entry in use, one more key stalls until one frees
  task automatic test_set_full();
    int set;
    alloc_item blockers[$];
    alloc_item stalled;
    alloc_item behind;
    order_key key;
    order_key keys[$];
    begin_test("set full stall and release");
    set = $urandom_range(NumOrderSets - 1, 0);
    keys_in_set(set, Capacity + 1, keys);
    for (int entry = 0; entry < Capacity; entry++) begin
      blockers.push_back(make_tag(keys[entry], 1'b1, -1, 1'b0));
      send_queue.push_back(blockers[entry]);
    end
    stalled = make_tag(keys[Capacity], 1'b1, 0, 1'b0);
    key = order_key::in_set((set + 1) % NumOrderSets, NumOrderSets);
    behind = make_fault(key, 1'b1);
    send_queue.push_back(stalled);
    send_queue.push_back(behind);
    wait_sent(behind);
    wait_cycles(40);
    if (stalled.answered || behind.answered) begin
      error("allocation passed a full set");
    end
    require_seen(seen_not_ready, "ready low on a full set");
    blockers[Capacity-1].done_due = cycle;
    wait_cycles(40);
    if (!stalled.answered || !behind.answered) begin
      error("stalled allocation not released after an overflow entry freed");
    end
    if (!alloc.ready) begin
      error("ready still low after release");
    end
    drain();
    require_seen(seen_hold, "allocation held");
    end_test("set full stall and release");
  endtask

  // Fault on an idle key beside a slow request of the same set
  task automatic test_fault_latency();
    int set;
    alloc_item slow;
    alloc_item quick;
    alloc_item queued;
    alloc_item loose;
    alloc_item pair_first;
    alloc_item pair_second;
    order_key slow_key;
    order_key keys[$];
    begin_test("fault latency beside a slow request");
    for (int round = 0; round < 4; round++) begin
      set = $urandom_range(NumOrderSets - 1, 0);
      keys_in_set(set, 3, keys);
      slow_key = keys[0];
      slow = make_tag(slow_key, 1'b1, -1, 1'b0, 0);
      send_queue.push_back(slow);
      wait_cycles(12);
      quick = make_fault(keys[1], 1'b1);
      send_queue.push_back(quick);
      wait_cycles(12);
      check_latency(quick);
      queued = make_fault(slow_key, 1'b1);
      loose  = make_fault(slow_key, 1'b0);
      send_queue.push_back(queued);
      send_queue.push_back(loose);
      wait_cycles(12);
      check_latency(loose);
      if (queued.answered) begin
        error("fault answered ahead of a pending request on its key");
      end
      pair_first = make_fault(keys[2], 1'b1);
      pair_second = make_fault(order_key::in_set((set + 1) % NumOrderSets, NumOrderSets), 1'b1);
      pair_first.pair_next = 1'b1;
      send_queue.push_back(pair_first);
      send_queue.push_back(pair_second);
      wait_cycles(12);
      check_latency(pair_first);
      check_latency(pair_second);
      slow.done_due = cycle;
      drain();
    end
    end_test("fault latency beside a slow request");
  endtask

  // Check that one response left before another
  function automatic void check_before(alloc_item earlier, alloc_item later, string what);
    if (!earlier.answered || !later.answered) begin
      error($sformatf("%s: %s or %s not answered", what, earlier.describe(), later.describe()));
    end else if (earlier.answer_rank >= later.answer_rank) begin
      error($sformatf("%s: %s left before %s", what, later.describe(), earlier.describe()));
    end
  endfunction

  // Faults on idle keys of a set whose ways all wait on slow tags
  task automatic test_full_set_fault();
    begin_test("faults on idle keys of a full set and a full overflow table");
    for (int round = 0; round < 3; round++) begin
      int set;
      order_key keys[$];
      alloc_item blockers[$];
      alloc_item first;
      alloc_item second;
      alloc_item follower;

      // Fill every way of the set and the overflow table with tags that never complete
      set = $urandom_range(NumOrderSets - 1, 0);
      keys_in_set(set, Capacity + 2, keys);
      blockers.delete();
      for (int entry = 0; entry < Capacity; entry++) begin
        blockers.push_back(make_tag(keys[entry], 1'b1, -1, 1'b0));
        send_queue.push_back(blockers[entry]);
      end
      wait_sent(blockers[Capacity-1]);
      wait_cycles(8);
      $display("[%s]   round %0d, set %0d full", Name, round, set);

      // Send two faults on idle keys and a follower on the first key
      first = make_fault(keys[Capacity], 1'b1);
      second = make_fault(keys[Capacity+1], 1'b1);
      follower = (round == 1) ? make_tag(keys[Capacity], 1'b1, 0, 1'b0) :
          make_fault(keys[Capacity], 1'b1);
      unique case (round)
        0: begin
          send_queue.push_back(first);
          send_queue.push_back(follower);
          send_queue.push_back(second);
        end
        1: begin
          first.pair_next = 1'b1;
          send_queue.push_back(first);
          send_queue.push_back(second);
          send_queue.push_back(follower);
        end
        default: begin
          first.pair_next = 1'b1;
          send_queue.push_back(first);
          send_queue.push_back(follower);
          send_queue.push_back(second);
        end
      endcase
      wait_sent(second);
      wait_cycles(24);

      // Check the faults against the slow tags
      check_latency(first);
      check_before(first, second, "second fault");
      if (round != 1) begin
        check_before(first, follower, "fault behind the first fault");
      end
      if (second.answered) begin
        $display("[%s]   second fault answered %0d cycles after its allocation", Name,
                 second.header_cycle - second.alloc_cycle);
      end
      foreach (blockers[way]) begin
        if (blockers[way].answered) begin
          error($sformatf("%s answered before its done", blockers[way].describe()));
        end
      end

      // A permitted request on an idle key waits for a way
      if (round == 1) begin
        if (follower.answered || !follower.sent) begin
          error($sformatf("%s did not wait for a way", follower.describe()));
        end
        if (alloc.ready) begin
          error("ready high while a permitted request waits for a way");
        end
      end

      // Release the slow tags
      foreach (blockers[way]) begin
        blockers[way].done_due = cycle;
      end
      drain();
      if (round == 1) begin
        check_before(first, follower, "permitted request behind the first fault");
      end
    end
    require_seen(seen_bypass, "fault taken without a list");
    end_test("faults on idle keys of a full set and a full overflow table");
  endtask

  // Fault without data flits, so that its response takes one header slot only
  function automatic alloc_item make_header_fault(order_key key);
    alloc_item item;
    item = make_fault(key, 1'b1);
    item.opcode = OP_WRITE;
    item.status = ST_FAULT;
    item.reason = RSN_PERMISSION;
    item.dcount = '0;
    return item;
  endfunction

  // Keys past a full set go to the overflow table without a stall, and faults on them are
  // answered at once
  task automatic test_overflow();
    begin_test("overflow use and release");
    for (int round = 0; round < 3; round++) begin
      int set;
      int spill;
      int faults;
      order_key keys[$];
      alloc_item blockers[$];
      alloc_item quick[$];
      alloc_item followers[$];

      // Fill the set, then all but the last few overflow entries, with slow tags
      faults = (NumOrderOverflow < 3) ? NumOrderOverflow : 3;
      spill = NumOrderOverflow - faults;
      set = $urandom_range(NumOrderSets - 1, 0);
      keys_in_set(set, Capacity, keys);
      blockers.delete();
      for (int entry = 0; entry < NumOrderWays + spill; entry++) begin
        blockers.push_back(make_tag(keys[entry], 1'b1, -1, 1'b0));
        send_queue.push_back(blockers[$]);
      end
      wait_sent(blockers[$]);
      wait_cycles(8);

      // Send faults on the remaining keys back to back, each with a slow tag behind it
      quick.delete();
      followers.delete();
      for (int index = 0; index < faults; index++) begin
        quick.push_back(make_header_fault(keys[NumOrderWays+spill+index]));
        quick[$].pair_next = (index % 2 == 0) && (index + 1 < faults);
        send_queue.push_back(quick[$]);
      end
      for (int index = 0; index < faults; index++) begin
        followers.push_back(make_tag(keys[NumOrderWays+spill+index], 1'b1, -1, 1'b0, 2));
        send_queue.push_back(followers[$]);
      end
      wait_sent(followers[$]);
      wait_cycles(12);
      $display("[%s]   round %0d, set %0d with %0d keys", Name, round, set, Capacity);
      foreach (quick[index]) begin
        check_latency(quick[index]);
      end
      if (seen_hold != 0 || seen_bypass != 0) begin
        error("set conflict stalled intake or took a fault without a list");
      end
      if (dut.order_table.overflow_valid != '1) begin
        error("overflow table not full after the spilled keys");
      end

      // Release everything and check that every entry frees
      foreach (blockers[index]) begin
        blockers[index].done_due = cycle + $urandom_range(20, 0);
      end
      foreach (followers[index]) begin
        followers[index].done_due = cycle + $urandom_range(20, 0);
      end
      drain();
      foreach (quick[index]) begin
        check_before(quick[index], followers[index], "overflow key order");
      end
      if (dut.order_table.overflow_valid != '0 || dut.order_table.way_valid[set] != '0) begin
        error("order-list entries still held after the drain");
      end
    end
    end_test("overflow use and release");
  endtask

  // One key with its responses ready drains at one response per cycle
  task automatic test_single_key_drain();
    int wanted = 24;
    begin_test("single key drains at one per cycle");
    for (int round = 0; round < 3; round++) begin
      order_key key;
      alloc_item head;
      alloc_item followers[$];
      longint span;
      int count;

      // Hold the head on a slow tag and queue ready responses behind it
      count = (wanted < NumTags - 1) ? wanted : NumTags - 1;
      if (count > NumFaultSlots) begin
        count = NumFaultSlots;
      end
      key = order_key::any();
      head = make_tag(key, 1'b1, -1, 1'b0, 2);
      send_queue.push_back(head);
      followers.delete();
      for (int index = 0; index < count; index++) begin
        if (round == 0 || (round == 2 && index % 2 == 0)) begin
          followers.push_back(make_tag(key, 1'b1, cycle + 2, 1'b0, (round == 0) ? 2 : 3));
        end else begin
          followers.push_back(make_header_fault(key));
        end
        send_queue.push_back(followers[$]);
      end
      wait_sent(followers[count-1]);
      wait_cycles(40);
      if (head.answered) begin
        error("slow head answered before its done");
      end

      // Release the head and time the followers at the link
      head.done_due = cycle;
      drain();
      span = followers[count-1].header_cycle - followers[0].header_cycle;
      $display("[%s]   round %0d, %0d responses on one key left over %0d cycles", Name, round,
               count, span + 1);
      if (span > longint'(count)) begin
        error($sformatf("%0d ready responses of one key took %0d cycles", count, span + 1));
      end
      for (int index = 1; index < count; index++) begin
        check_before(followers[index-1], followers[index], "single key order");
      end
    end
    end_test("single key drains at one per cycle");
  endtask

  // Pairs of allocations in both parity orders, written together and read together
  task automatic test_parity_banks();
    begin_test("context pairs across the parity banks");
    for (int round = 0; round < 16; round++) begin
      alloc_item first;
      alloc_item second;
      longint due;

      // Send two faults on unrelated keys, eligible at once
      first = make_fault(order_key::any(), round % 2 == 0);
      second = make_fault(order_key::any(), 1'b0);
      first.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      drain();

      // Send a tag and a fault slot in one cycle, in either lane order
      first  = make_tag(order_key::any(), 1'b0, cycle + 2, 1'b1);
      second = make_fault(order_key::any(), 1'b0);
      if (round % 2 == 0) begin
        first.pair_next = 1'b1;
        send_queue.push_back(first);
        send_queue.push_back(second);
      end else begin
        second.pair_next = 1'b1;
        send_queue.push_back(second);
        send_queue.push_back(first);
      end
      drain();

      // Send two tags whose fabric answers are due together
      due = cycle + 3;
      first = make_tag(order_key::any(), 1'b0, due, 1'b1);
      second = make_tag(order_key::any(), 1'b0, due, 1'b1);
      first.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      drain();
    end
    $display("[%s]   %0d even-odd and %0d odd-even pair writes, %0d tag and fault writes", Name,
             seen_split_write[0], seen_split_write[1], seen_mixed_write);
    $display("[%s]   %0d reads of a pair written together, %0d double reads of one bank", Name,
             seen_pair_read, seen_bank_read);
    require_seen(seen_split_write[0], "pair written with lane 0 even");
    require_seen(seen_split_write[1], "pair written with lane 0 odd");
    require_seen(seen_mixed_write, "tag and fault slot written in one cycle");
    require_seen(seen_pair_read, "pair written in one cycle read in one cycle");
    end_test("context pairs across the parity banks");
  endtask

  // Random traffic
  task automatic test_random();
    order_key crowded[$];
    order_key shared[$];
    int crowded_set;
    int made;
    int reported;
    begin_test("random traffic");
    crowded_set = $urandom_range(NumOrderSets - 1, 0);
    for (int index = 0; index < Capacity + 4; index++) begin
      crowded.push_back(order_key::in_set(crowded_set, NumOrderSets));
    end
    for (int index = 0; index < 24; index++) begin
      shared.push_back(order_key::any());
    end
    made = 0;
    reported = 0;
    while (made < RandomCount && cycle - last_progress < HangLimit) begin
      if (cycle % 400 == 0) begin
        unique case ($urandom_range(
            4, 0
        ))
          0: ready_percent = 100;
          1: ready_percent = 80;
          2: ready_percent = 50;
          3: ready_percent = 25;
          default: ready_percent = 0;
        endcase
      end
      if (ready_percent == 0 && cycle % 400 == 60) begin
        ready_percent = 90;
      end
      for (int count = $urandom_range(2, 0); count > 0 && send_queue.size() < 4; count--) begin
        order_key key;
        bit ordered;
        bit fault;
        longint due;
        int pick;
        pick = $urandom_range(9, 0);
        key = (pick < 4) ? crowded[$urandom_range(crowded.size()-1, 0)] : (pick < 8) ?
            shared[$urandom_range(shared.size()-1, 0)] : order_key::any();
        ordered = $urandom_range(4, 0) != 0;
        fault = $urandom_range(9, 0) < 4;
        due = cycle +
            (($urandom_range(9, 0) == 0) ? $urandom_range(600, 150) : $urandom_range(40, 1));
        if (fault && !can_make_fault()) begin
          fault = 1'b0;
        end
        if (!fault && !can_make_tag()) begin
          fault = 1'b1;
        end
        if (fault && can_make_fault()) begin
          send_queue.push_back(make_fault(key, ordered));
          made++;
        end else if (!fault) begin
          send_queue.push_back(make_tag(key, ordered, due, 1'b1));
          made++;
        end
        if (made % 1000 == 0 && made != reported) begin
          reported = made;
          $display("[%s]   %0d allocations made, %0d answered", Name, made, model.answered);
        end
      end
      @(negedge clk);
    end
    drain();
    require_seen(seen_full_flit, "header flit with four responses");
    require_seen(seen_hold, "allocation held on a full set");
    require_seen(seen_bypass, "fault taken without a list");
    require_seen(seen_bank_read, "two reads of one parity bank in one cycle");
    end_test("random traffic");
  endtask

  initial begin
    finished = 1'b0;
    passed = 0;
    failed = 0;
    running = 1'b0;
    rst_n = 1'b0;
    cycle = 0;
    next_id = 0;
    next_rtag = 0;
    ready_percent = 0;
    alloc.valid = '0;
    done.valid = '0;
    done.data_valid = 1'b0;
    wait (start);
    $display("[%s] %0d tags, %0d fault slots, %0d lines, %0d sets x %0d ways", Name, NumTags,
             NumFaultSlots, NumReadLines, NumOrderSets, NumOrderWays);
    $display("[%s] %0d overflow entries", Name, NumOrderOverflow);
    test_chain();
    test_tail_forward();
    test_set_full();
    test_fault_latency();
    test_full_set_fault();
    test_parity_banks();
    test_overflow();
    test_single_key_drain();
    test_random();
    finished = 1'b1;
  end

endmodule
