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
  // A fault on an idle key is handed to the merger in cycle 6, looked up and appended in cycle 7,
  // and its header flit is valid by cycle 11 in the stage budget of the interface specification,
  // which leaves 5 cycles from allocation to header. The retirement bound is a testbench assumption, tighter than the 16
  // cycles the specification allows for the epoch uncount.
  localparam int LatencyBudget = 5;
  localparam int RetireBound = 12;
  // A stall ends a few cycles after the entry it waits for frees, so ready can stay low for that
  // long after the live keys fall to the capacity
  localparam int StallTail = 8;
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
  int worst_retire;

  // Lookup hazards, counted from handshake and response cycles
  int seen_row_hazard;
  int seen_append_hazard;
  int seen_tail_before;
  int seen_tail_same;
  int seen_tail_after;
  int seen_stall_pair;
  int seen_lane1_held;
  int seen_pair_run;
  int pairs_taken;
  int ready_low_free;
  int blocked_offers;
  longint set_pair_last[int];
  longint set_pair_before[int];
  longint append_last[int];
  longint append_before[int];
  longint tail_left[int];
  longint crowded_cycle;
  longint last_pair_cycle;
  bit ready_before;
  bit stall_after_pair;
  int pair_run;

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

  // Give an item the wanted slot parity
  function automatic void steer_parity(alloc_item item, int parity);
    if (item.index % 2 == parity) begin
      return;
    end
    if (item.fault) begin
      flip_parity(free_faults, item);
    end else begin
      flip_parity(free_tags, item);
    end
  endfunction

  // Classify an allocation against the handshakes of the two cycles before it
  function automatic void note_allocation(alloc_item item);
    int key;
    int set;
    item.new_key = 1'b0;
    if (!item.ordered) begin
      return;
    end
    key = key_of(item.source, item.stream);
    set = set_of(item.source, item.stream, NumOrderSets);
    item.new_key = !model.pending.exists(key) || model.pending[key].size() == 0;
    if (item.new_key) begin
      if (set_pair_last.exists(set) && set_pair_last[set] == cycle - 1
          && set_pair_before[set] == cycle - 2) begin
        seen_row_hazard++;
      end
      if (tail_left.exists(key) && tail_left[key] == cycle - 1) begin
        seen_tail_after++;
      end
      return;
    end
    if (append_last.exists(key) && append_last[key] == cycle - 1
        && append_before[key] == cycle - 2) begin
      seen_append_hazard++;
    end
    if (!append_last.exists(key)) begin
      append_before[key] = -1;
      append_last[key]   = cycle;
    end else if (append_last[key] != cycle) begin
      append_before[key] = append_last[key];
      append_last[key]   = cycle;
    end
  endfunction

  // Record a pair of new keys of one set
  function automatic void note_pair(alloc_item first, alloc_item second);
    int set;
    if (!first.new_key || !second.new_key) begin
      return;
    end
    if (key_of(first.source, first.stream) == key_of(second.source, second.stream)) begin
      return;
    end
    set = set_of(first.source, first.stream, NumOrderSets);
    if (set != set_of(second.source, second.stream, NumOrderSets)) begin
      return;
    end
    set_pair_before[set] = set_pair_last.exists(set) ? set_pair_last[set] : -1;
    set_pair_last[set]   = cycle;
  endfunction

  // Allocation driver, the tracker side
  function automatic void drive_allocations();
    alloc.valid = '0;
    if (running && rst_n && !alloc.ready && send_queue.size() > 0
        && send_queue[0].send_cycle <= cycle) begin
      blocked_offers++;
    end
    if (running && rst_n && alloc.ready && send_queue.size() > 0
        && send_queue[0].send_cycle <= cycle) begin
      int count;
      alloc_item sent_items[$];
      sent_items.delete();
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
        sent_items.push_back(item);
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
        alloc.regulator[lane] = '0;
        for (int beat = 0; beat < MAX_LINES; beat++) begin
          alloc.line[lane][beat] = LineIdxW'(item.line[beat]);
        end
        item.alloc_cycle = cycle;
        item.sent = 1'b1;
        note_allocation(item);
        model.add(item);
        allocated++;
        if (item.fault) begin
          fault_owner[item.index] = item;
        end else begin
          tag_owner[item.index] = item;
          waiting.push_back(item);
        end
      end
      if (count == 2) begin
        note_pair(sent_items[0], sent_items[1]);
      end
    end
  endfunction

  // Fabric completions: one read beat per cycle, up to two done tags
  function automatic void drive_completions();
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
  endfunction

  // Drive allocations, then completions, in one process. Verilator 5.052 orders two processes
  // on the same edge differently with and without coverage, which changes the order of their
  // draws and whether a completion can follow its allocation on the same edge.
  always @(negedge clk) begin
    drive_allocations();
    drive_completions();
  end

  // Link ready
  always @(negedge clk) begin
    link_tx.ready = running && ($urandom_range(99, 0) < ready_percent);
  end

  // Classify the allocations that follow a list when its tail leaves
  function automatic void note_departure(alloc_item item);
    int key;
    bit same;
    bit earlier;
    if (!item.ordered) begin
      return;
    end
    key = key_of(item.source, item.stream);
    same = 1'b0;
    earlier = 1'b0;
    foreach (model.pending[key][position]) begin
      if (model.pending[key][position].alloc_cycle < cycle - 1) begin
        return;
      end
      if (model.pending[key][position].alloc_cycle == cycle - 1) begin
        earlier = 1'b1;
      end else begin
        same = 1'b1;
      end
    end
    if (earlier) begin
      seen_tail_before++;
    end else begin
      tail_left[key] = cycle;
      if (same) begin
        seen_tail_same++;
      end
    end
  endfunction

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
          note_departure(item);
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
    if (item.answered && cycle - item.header_cycle > worst_retire) begin
      worst_retire = int'(cycle - item.header_cycle);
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

  // Check intake against the live keys and count stalls that hold a pair
  function automatic void watch_intake();
    if (model.live_keys > int'(Capacity)) begin
      crowded_cycle = cycle;
    end
    if (!alloc.ready && cycle - crowded_cycle > StallTail) begin
      ready_low_free++;
      error($sformatf("ready low with %0d live ordered keys, which a set and the overflow table hold",
                      model.live_keys));
    end

    // Mark a stall that starts right after a pair was taken, and count it when intake resumes
    if (!alloc.ready && ready_before && last_pair_cycle == cycle - 1) begin
      stall_after_pair = 1'b1;
    end
    if (alloc.ready && !ready_before && stall_after_pair) begin
      seen_stall_pair++;
      stall_after_pair = 1'b0;
    end

    // Count pairs taken in three cycles in a row
    if (alloc.valid == 2'b11) begin
      last_pair_cycle = cycle;
      pairs_taken++;
      pair_run++;
    end else begin
      pair_run = 0;
    end
    if (pair_run >= 3) begin
      seen_pair_run++;
    end
    ready_before = alloc.ready;
  endfunction

  function automatic void monitor_cycle();
    if (!alloc.ready) begin
      seen_not_ready++;
    end
    watch_intake();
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
    worst_retire = 0;
    seen_row_hazard = 0;
    seen_append_hazard = 0;
    seen_tail_before = 0;
    seen_tail_same = 0;
    seen_tail_after = 0;
    seen_stall_pair = 0;
    seen_lane1_held = 0;
    seen_pair_run = 0;
    pairs_taken = 0;
    ready_low_free = 0;
    blocked_offers = 0;
    set_pair_last.delete();
    set_pair_before.delete();
    append_last.delete();
    append_before.delete();
    tail_left.delete();
    crowded_cycle = -1000;
    last_pair_cycle = -1000;
    ready_before = 1'b1;
    stall_after_pair = 1'b0;
    pair_run = 0;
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
      $display("[%s] pass %s (%0d allocations, %0d retired after their header cycle, at most %0d)",
               Name, title, allocated, late_retire, worst_retire);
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
    alloc_item probe;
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
    // Offer one more allocation, because the merger may take a pair past the stalled one before
    // it lowers ready
    probe = make_fault(order_key::in_set((set + 1) % NumOrderSets, NumOrderSets), 1'b0);
    send_queue.push_back(probe);
    wait_sent(behind);
    wait_cycles(40);
    if (stalled.answered || behind.answered || probe.answered) begin
      error("allocation passed a full set");
    end
    require_seen(seen_not_ready, "ready low on a full set");
    blockers[Capacity-1].done_due = cycle;
    wait_cycles(40);
    if (!stalled.answered || !behind.answered || !probe.answered) begin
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

  // Fault that sends no data flits, so only the pick decides its latency
  function automatic alloc_item make_plain_fault(order_key key);
    alloc_item item;
    item = make_fault(key, 1'b1);
    item.opcode = OP_WRITE;
    item.status = ST_FAULT;
    item.reason = RSN_PERMISSION;
    item.dcount = '0;
    return item;
  endfunction

  // Faults on idle keys one cycle behind a pair of faults on one key, at every phase of the pick
  // rotation. The second pair meets the successor of the first in its pick cycle.
  task automatic test_second_pair_chain();
    begin_test("second pair beside a successor");
    for (int round = 0; round < 16; round++) begin
      order_key keys[$];
      alloc_item first[2];
      alloc_item second[2];
      longint start;
      keys_in_set($urandom_range(NumOrderSets - 1, 0), 3, keys);
      start = cycle + 2 + round % 8;
      first[0] = make_plain_fault(keys[0]);
      first[1] = make_plain_fault(keys[0]);

      // Append the second pair's first fault to the chain in odd rounds
      second[0] = make_plain_fault((round % 2 == 0) ? keys[1] : keys[0]);
      second[1] = make_plain_fault(keys[2]);
      first[0].pair_next = 1'b1;
      second[0].pair_next = 1'b1;
      first[0].send_cycle = start;
      second[0].send_cycle = start + 1;
      foreach (first[index]) send_queue.push_back(first[index]);
      foreach (second[index]) send_queue.push_back(second[index]);
      wait_cycles(int'(start - cycle) + 16);

      if (!second[0].sent || second[0].alloc_cycle != first[0].alloc_cycle + 1) begin
        error($sformatf("round %0d: second pair not allocated one cycle behind the first", round));
      end
      check_latency(first[0]);
      check_latency(second[1]);
      if (round % 2 == 0) begin
        check_latency(second[0]);
      end else begin
        check_before(first[1], second[0], "second pair appended to the chain");
      end
      check_before(first[0], first[1], "chained pair");
      drain();
    end
    $display("[%s]   %0d latency checks, worst %0d cycles from allocation to header", Name,
             latency_checks, worst_latency);
    end_test("second pair beside a successor");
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
      alloc_item probes[$];

      // Fill every way of the set and the overflow table with tags that never complete
      set = $urandom_range(NumOrderSets - 1, 0);
      keys_in_set(set, Capacity + 2, keys);
      blockers.delete();
      probes.delete();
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
          // Offer a pair behind the waiting request, which the merger may take but not answer
          probes.push_back(make_fault(order_key::in_set((set + 1) % NumOrderSets, NumOrderSets),
                                      1'b0));
          probes.push_back(make_fault(order_key::any(), 1'b1));
          pair_up(probes[0], probes[1]);
          send_queue.push_back(probes[0]);
          send_queue.push_back(probes[1]);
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
        foreach (probes[index]) begin
          if (probes[index].answered) begin
            error($sformatf("%s passed a permitted request waiting for a way",
                            probes[index].describe()));
          end
        end
        if (alloc.ready) begin
          error("ready high with a pair offered behind a permitted request waiting for a way");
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

  // Pairs of allocations in both parity orders, written together and read together. The
  // slots come from shuffled free lists, so the lane 0 slot of every pair is steered to each
  // parity in turn.
  task automatic test_parity_banks();
    begin_test("context pairs across the parity banks");
    for (int round = 0; round < 16; round++) begin
      alloc_item first;
      alloc_item second;
      longint due;
      int parity;
      parity = (round / 2) % 2;

      // Send two faults on unrelated keys, eligible at once
      first = make_fault(order_key::any(), round % 2 == 0);
      second = make_fault(order_key::any(), 1'b0);
      steer_parity(first, parity);
      first.pair_next = 1'b1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      drain();

      // Send a tag and a fault slot in one cycle, in either lane order
      first  = make_tag(order_key::any(), 1'b0, cycle + 2, 1'b1);
      second = make_fault(order_key::any(), 1'b0);
      steer_parity((round % 2 == 0) ? first : second, parity);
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
      steer_parity(first, parity);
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

  // Release slow tags one at a time, a few cycles apart
  function automatic void release_spread(alloc_item items[$], int gap);
    int order[$];
    shuffle_pool(order, items.size());
    foreach (order[position]) begin
      items[order[position]].done_due = cycle + longint'(position * gap);
    end
  endfunction

  function automatic bit has_parity(int pool[$], int parity);
    foreach (pool[position]) begin
      if (pool[position] % 2 == parity) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Send two items in one cycle when their slots can have opposite parity, else one by one
  function automatic void pair_up(alloc_item first, alloc_item second);
    if (second.index % 2 == first.index % 2) begin
      if (second.fault && has_parity(free_faults, 1 - first.index % 2)) begin
        flip_parity(free_faults, second);
      end else if (!second.fault && has_parity(free_tags, 1 - first.index % 2)) begin
        flip_parity(free_tags, second);
      end
    end
    first.pair_next = second.index % 2 != first.index % 2;
  endfunction

  // New keys of one set taken as pairs in consecutive cycles, each with a follower
  task automatic test_row_hazard();
    begin_test("new keys of one set in consecutive cycles");
    for (int round = 0; round < 12; round++) begin
      int set;
      int prefill;
      longint start;
      order_key keys[$];
      alloc_item blockers[$];
      alloc_item heads[$];
      alloc_item followers[$];

      // Fill part of the set with slow tags
      set = $urandom_range(NumOrderSets - 1, 0);
      prefill = (round % 4) * int'(NumOrderWays) / 3 + round / 8;
      keys_in_set(set, prefill + 6, keys);
      blockers.delete();
      for (int entry = 0; entry < prefill; entry++) begin
        blockers.push_back(make_tag(keys[entry], 1'b1, -1, 1'b0));
        send_queue.push_back(blockers[$]);
      end
      wait_cycles(prefill / 2 + 8);

      // Send three pairs of new keys back to back, then one follower per key
      start = cycle + 1;
      heads.delete();
      followers.delete();
      for (int index = 0; index < 6; index++) begin
        if (round % 3 == 2 && index == 5) begin
          heads.push_back(make_header_fault(keys[prefill+index]));
        end else begin
          heads.push_back(make_tag(keys[prefill+index], 1'b1, -1, 1'b0, 2 + index % 2));
        end
        heads[$].send_cycle = start + index / 2;
        if (index % 2 == 1) begin
          pair_up(heads[index-1], heads[index]);
        end
      end
      for (int index = 0; index < 6; index++) begin
        followers.push_back(make_header_fault(keys[prefill+(index+round)%6]));
        followers[$].send_cycle = start + 3 + index / 2;
        if (index % 2 == 1 && round % 2 == 0) begin
          pair_up(followers[index-1], followers[index]);
        end
      end
      foreach (heads[index]) begin
        send_queue.push_back(heads[index]);
      end
      foreach (followers[index]) begin
        send_queue.push_back(followers[index]);
      end
      wait_cycles(30);

      // Release the heads one by one, then the blockers
      release_spread(heads, 4);
      wait_cycles(40);
      release_spread(blockers, 2);
      drain();
      foreach (followers[index]) begin
        check_before(heads[(index+round)%6], followers[index], "follower of a new key");
      end
    end
    $display("[%s]   %0d new keys after pairs of new keys of their set in the two cycles before",
             Name, seen_row_hazard);
    require_seen(seen_row_hazard, "new key after new-key pairs of its set in the two cycles before");
    end_test("new keys of one set in consecutive cycles");
  endtask

  // Appends to one list in consecutive cycles, singly and in pairs
  task automatic test_append_hazard();
    begin_test("appends to one list in consecutive cycles");
    for (int round = 0; round < 12; round++) begin
      int set;
      longint start;
      order_key keys[$];
      alloc_item head;
      alloc_item neighbour;
      alloc_item items[$];
      alloc_item slow[$];

      // Hold the list on a slow head, or let a quick head leave during the burst
      set = $urandom_range(NumOrderSets - 1, 0);
      keys_in_set(set, 2, keys);
      head = (round % 4 == 3) ? make_tag(keys[0], 1'b1, cycle + 8, 1'b0, 2) :
          make_tag(keys[0], 1'b1, -1, 1'b0, 2);
      send_queue.push_back(head);
      neighbour = make_tag(keys[1], 1'b1, -1, 1'b0, 2);
      send_queue.push_back(neighbour);
      wait_cycles(6);

      // Send one or two appends in each of eight cycles, mixing the key with a neighbour
      start = cycle + 1;
      items.delete();
      slow.delete();
      for (int step = 0; step < 8; step++) begin
        int lanes;
        lanes = ((round + step) % 3 == 0) ? 2 : 1;
        for (int lane = 0; lane < lanes; lane++) begin
          order_key key;
          alloc_item item;
          int kind;
          key  = (lane == 1 && round % 2 == 1) ? keys[1] : keys[0];
          kind = $urandom_range(2, 0);
          if (kind != 0 && free_tags.size() == 0) begin
            kind = 0;
          end else if (kind == 0 && free_faults.size() == 0) begin
            kind = 1;
          end
          unique case (kind)
            0: item = make_header_fault(key);
            1: item = make_tag(key, 1'b1, cycle + $urandom_range(12, 1), 1'b1, 2);
            default: begin
              item = make_tag(key, 1'b1, -1, 1'b0, 3);
              slow.push_back(item);
            end
          endcase
          item.send_cycle = start + step;
          if (lane == 1) begin
            pair_up(items[$], item);
          end
          items.push_back(item);
        end
      end
      foreach (items[index]) begin
        send_queue.push_back(items[index]);
      end
      wait_cycles(30);

      // Release the heads, then the slow appends
      head.done_due = cycle;
      neighbour.done_due = cycle + 3;
      wait_cycles(10);
      release_spread(slow, 3);
      drain();
      foreach (items[index]) begin
        if (items[index].source == keys[0].source && items[index].stream == keys[0].stream) begin
          check_before(head, items[index], "append behind the head");
        end
      end
    end
    $display("[%s]   %0d appends to a list appended in each of the two cycles before", Name,
             seen_append_hazard);
    require_seen(seen_append_hazard, "append to a list appended in each of the two cycles before");
    end_test("appends to one list in consecutive cycles");
  endtask

  // New allocations of a key around the cycle its last response leaves
  task automatic test_tail_leave();
    begin_test("allocation around the cycle the tail leaves");
    for (int round = 0; round < 36; round++) begin
      int delay;
      longint start;
      order_key key;
      alloc_item tail[$];
      alloc_item slow;
      alloc_item follower;

      // Send a quick tail: a fault, two faults in one cycle or a write done at once
      delay = round % 12;
      key = order_key::in_set($urandom_range(NumOrderSets - 1, 0), NumOrderSets);
      start = cycle + 2;
      tail.delete();
      unique case (round / 12)
        0: tail.push_back(make_header_fault(key));
        1: begin
          tail.push_back(make_header_fault(key));
          tail.push_back(make_header_fault(key));
          pair_up(tail[0], tail[1]);
        end
        default: tail.push_back(make_tag(key, 1'b1, start, 1'b0, 2));
      endcase
      foreach (tail[index]) begin
        tail[index].send_cycle = start;
        send_queue.push_back(tail[index]);
      end

      // Follow it with a slow tag and a fault of the same key
      slow = make_tag(key, 1'b1, -1, 1'b0, 2);
      follower = make_header_fault(key);
      slow.send_cycle = start + delay;
      follower.send_cycle = start + delay + round % 2;
      if (round % 2 == 0) begin
        pair_up(slow, follower);
      end
      send_queue.push_back(slow);
      send_queue.push_back(follower);
      wait_cycles(delay + 24);
      if (follower.answered) begin
        error($sformatf("%s answered ahead of a slow tag of its key", follower.describe()));
      end
      slow.done_due = cycle;
      drain();
      foreach (tail[index]) begin
        check_before(tail[index], slow, "slow tag behind the tail");
      end
      check_before(slow, follower, "fault behind the slow tag");
    end
    $display("[%s]   new allocations one cycle before, in and after the tail leaving: %0d %0d %0d",
             Name, seen_tail_before, seen_tail_same, seen_tail_after);
    require_seen(seen_tail_before, "allocation one cycle before its key's tail leaves");
    require_seen(seen_tail_same, "allocation in the cycle its key's tail leaves");
    require_seen(seen_tail_after, "allocation in the cycle after its key's tail left");
    end_test("allocation around the cycle the tail leaves");
  endtask

  // A stall on a full table or a marked set, with a pair taken behind it, and the resumption
  task automatic test_stall_resume();
    begin_test("stall and resumption with a pair behind");
    for (int round = 0; round < 12; round++) begin
      int set;
      int other;
      bit marked;
      int variant;
      bit shared;
      longint start;
      longint freed_at;
      order_key keys[$];
      order_key stalled_key;
      alloc_item blockers[$];
      alloc_item unlisted;
      alloc_item lead;
      alloc_item stalled;
      alloc_item first;
      alloc_item second;

      // Fill every way of the set and the overflow table with slow tags
      marked = round % 2 == 1;
      variant = (round / 2) % 3;
      shared = round >= 6;
      set = $urandom_range(NumOrderSets - 1, 0);
      other = (set + 1) % NumOrderSets;
      keys_in_set(set, Capacity + 3, keys);
      blockers.delete();
      for (int entry = 0; entry < Capacity; entry++) begin
        blockers.push_back(make_tag(keys[entry], 1'b1, -1, 1'b0));
        send_queue.push_back(blockers[entry]);
      end
      wait_sent(blockers[$]);
      wait_cycles(8);

      // Stall on a permitted new key, or on a fault that meets the mark of an unlisted fault
      start = cycle + 1;
      unlisted = null;
      stalled_key = keys[Capacity];
      if (marked) begin
        unlisted = make_header_fault(keys[Capacity]);
        unlisted.send_cycle = start;
        send_queue.push_back(unlisted);
        stalled_key = keys[Capacity+1];
        stalled = make_header_fault(stalled_key);
      end else begin
        stalled = make_tag(stalled_key, 1'b1, -1, 1'b0, 2);
      end
      lead = null;
      if (shared) begin
        lead = make_header_fault(order_key::in_set(other, NumOrderSets));
        lead.send_cycle = start;
        pair_up(lead, stalled);
        send_queue.push_back(lead);
      end
      stalled.send_cycle = start;
      send_queue.push_back(stalled);

      // Send a pair right behind it
      unique case (variant)
        0: begin
          first  = make_header_fault(stalled_key);
          second = make_header_fault(order_key::in_set(other, NumOrderSets));
        end
        1: begin
          first  = make_header_fault(order_key::in_set(other, NumOrderSets));
          second = make_tag(stalled_key, 1'b1, 0, 1'b0, 2);
        end
        default: begin
          first  = make_tag(keys[Capacity+2], 1'b1, 0, 1'b0, 2);
          second = make_header_fault(stalled_key);
        end
      endcase
      pair_up(first, second);
      first.send_cycle = start + 1;
      second.send_cycle = start + 1;
      send_queue.push_back(first);
      send_queue.push_back(second);
      wait_sent(second);
      wait_cycles(24);

      // Nothing behind a permitted allocation on a full table moves before an entry frees
      if (!marked && (stalled.answered || first.answered || second.answered)) begin
        error($sformatf("%s or the pair behind it answered before an entry freed",
                        stalled.describe()));
      end
      if (marked && !stalled.answered) begin
        error($sformatf("%s not answered after the unlisted fault left", stalled.describe()));
      end
      if (lead != null && !lead.answered) begin
        error($sformatf("%s in lane 0 not answered beside a stalled lane 1", lead.describe()));
      end

      // Free one entry, which the oldest waiting new key takes, then complete the stalled tag
      freed_at = cycle;
      blockers[0].done_due = cycle;
      wait_cycles(30);
      if (variant == 2 && !marked && first.answered) begin
        error($sformatf("%s took an entry already given to %s", first.describe(),
                        stalled.describe()));
      end
      stalled.done_due = cycle;
      wait_cycles(30);
      if (!stalled.answered) begin
        error($sformatf("%s not answered after an entry freed", stalled.describe()));
      end
      if (lead != null && !marked && lead.answered && stalled.answered
          && lead.header_cycle < freed_at && stalled.header_cycle > freed_at) begin
        seen_lane1_held++;
      end

      // Release the rest and check the order on the stalled key
      release_spread(blockers, 2);
      drain();
      if (marked) begin
        check_before(unlisted, stalled, "fault behind the mark");
      end else if (variant == 2) begin
        check_before(stalled, first, "new key waiting for the entry of the stalled key");
      end
      if (variant == 0) begin
        check_before(stalled, first, "append behind the stalled allocation");
      end else begin
        check_before(stalled, second, "append behind the stalled allocation");
      end
    end
    $display("[%s]   %0d stalls right after a pair was taken, %0d lane 1 allocations held alone",
             Name, seen_stall_pair, seen_lane1_held);
    require_seen(seen_stall_pair, "stall with a pair taken behind it, then resumption");
    require_seen(seen_lane1_held, "lane 1 held alone after lane 0 was taken");
    end_test("stall and resumption with a pair behind");
  endtask

  // Pick a quick allocation on a key, or nothing when no slot is free
  function automatic alloc_item make_quick(order_key key, bit ordered);
    alloc_item item;
    bit fault;
    fault = (free_tags.size() == 0) || (free_faults.size() > 0 && $urandom_range(1, 0) == 1);
    if (fault && free_faults.size() == 0) begin
      return null;
    end
    if (fault) begin
      item = make_header_fault(key);
      item.ordered = ordered;
    end else begin
      item = make_tag(key, ordered, cycle + $urandom_range(8, 1), 1'b1, 2 + $urandom_range(1, 0));
    end
    return item;
  endfunction

  // Intake at full rate while the live keys stay below the table capacity
  task automatic test_throughput();
    order_key keys[$];
    order_key spread[$];
    int count;
    int first_keys;
    int head;
    int offered;
    longint started;
    alloc_item opening[$];
    begin_test("allocation pairs at full rate below the table capacity");

    // Draw one key fewer than a set and the overflow table hold, mostly in two sets. The first
    // set gets at least five keys when the row hazard is required, for the opening below.
    count = Capacity - 1;
    first_keys = (count + 1) / 2;
    if (count > 5 && first_keys < 5) begin
      first_keys = 5;
    end
    keys_in_set($urandom_range(NumOrderSets - 1, 0), first_keys, keys);
    keys_in_set($urandom_range(NumOrderSets - 1, 0), count - first_keys, spread);
    foreach (spread[index]) begin
      bit fresh;
      fresh = 1'b1;
      foreach (keys[position]) begin
        if (keys[position].source == spread[index].source
            && keys[position].stream == spread[index].stream) begin
          fresh = 1'b0;
        end
      end
      if (fresh) begin
        keys.push_back(spread[index]);
      end
    end

    // Open with pairs back to back, because the random pairs below miss one or the other lookup
    // hazard on some seeds. When the first set has five keys, two pairs of new keys of that set
    // lead. A new key with a slow head follows, appended to in three cycles in a row.
    head = 0;
    if (count > 5) begin
      for (int index = 0; index < 4; index++) begin
        opening.push_back(make_quick(keys[index], 1'b1));
      end
      head = 4;
    end
    opening.push_back(make_tag(keys[head], 1'b1, cycle + 16, 1'b1));
    opening.push_back(make_quick(keys[head], 1'b1));
    for (int step = 0; step < 2; step++) begin
      opening.push_back(make_quick(keys[head], 1'b1));
      opening.push_back(make_quick(keys[$urandom_range(keys.size() - 1, 0)], 1'b1));
    end
    for (int index = 1; index < opening.size(); index += 2) begin
      pair_up(opening[index-1], opening[index]);
    end
    foreach (opening[index]) begin
      send_queue.push_back(opening[index]);
    end

    // Offer a pair in every cycle that two slots are free
    started = cycle;
    pairs_taken = 0;
    offered = 0;
    while (cycle - started < 4000 && cycle - last_progress < HangLimit) begin
      while (send_queue.size() < 4) begin
        alloc_item first;
        alloc_item second;
        first = make_quick(keys[$urandom_range(keys.size() - 1, 0)], $urandom_range(7, 0) != 0);
        if (first == null) begin
          break;
        end
        send_queue.push_back(first);
        second = make_quick(keys[$urandom_range(keys.size() - 1, 0)], $urandom_range(7, 0) != 0);
        if (second == null) begin
          break;
        end
        pair_up(first, second);
        send_queue.push_back(second);
      end
      offered = allocated + send_queue.size();
      @(negedge clk);
    end
    drain();
    $display("[%s]   %0d allocations offered, %0d pairs taken in %0d cycles, %0d in runs of three",
             Name, offered, pairs_taken, cycle - started, seen_pair_run);
    $display("[%s]   %0d cycles with an allocation offered and ready low", Name, blocked_offers);
    $display("[%s]   %0d new keys after pairs of new keys of their set in the two cycles before",
             Name, seen_row_hazard);
    if (blocked_offers != 0) begin
      error($sformatf("ready low in %0d cycles with an allocation offered and at most %0d keys",
                      blocked_offers, count));
    end
    require_seen(seen_pair_run, "allocation pairs taken in three cycles in a row");
    // Five new keys of one set need more keys than the small table holds
    if (count > 5) begin
      require_seen(seen_row_hazard,
                   "new key after new-key pairs of its set in the two cycles before");
    end
    require_seen(seen_append_hazard, "append to a list appended in each of the two cycles before");
    end_test("allocation pairs at full rate below the table capacity");
  endtask

  // Random traffic
  task automatic test_random();
    order_key crowded[$];
    order_key shared[$];
    int crowded_set;
    int made;
    int reported;
    int steer_from;
    int steered;
    begin_test("random traffic");
    crowded_set = $urandom_range(NumOrderSets - 1, 0);
    keys_in_set(crowded_set, Capacity + 4, crowded);
    for (int index = 0; index < 24; index++) begin
      shared.push_back(order_key::any());
    end
    made = 0;
    reported = 0;
    steer_from = $urandom_range(RandomCount / 2, RandomCount / 4);
    steered = 0;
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
        // Steer draws to a slow tag on each crowded key in turn until an allocation is held.
        // The crowded keys outnumber a set and the overflow table, so the last ones must wait.
        if (seen_hold == 0 && made >= steer_from && steered < crowded.size()) begin
          if (free_tags.size() > 0) begin
            if (steered == 0) begin
              $display("[%s]   no allocation held after %0d allocations, steering to set %0d",
                       Name, made, crowded_set);
            end
            due = cycle + $urandom_range(600, 150);
            send_queue.push_back(make_tag(crowded[steered], 1'b1, due, 1'b1));
            steered++;
            made++;
          end
        end else begin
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
        end
        if (made % 1000 == 0 && made != reported) begin
          reported = made;
          $display("[%s]   %0d allocations made, %0d answered", Name, made, model.answered);
        end
      end
      @(negedge clk);
    end
    drain();
    $display("[%s]   %0d cycles with an allocation held, %0d slow tags steered", Name, seen_hold,
             steered);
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
    test_second_pair_chain();
    test_full_set_fault();
    test_parity_banks();
    test_overflow();
    test_single_key_drain();
    test_row_hazard();
    test_append_hazard();
    test_tail_leave();
    test_stall_resume();
    test_throughput();
    test_random();
    finished = 1'b1;
  end

endmodule
