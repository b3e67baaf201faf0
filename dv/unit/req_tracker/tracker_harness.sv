// Request tracker harness

module tracker_harness
  import arn_pkg::*;
  import tracker_tb_pkg::*;
#(
    parameter string Name = "full",
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned DqDepth = DQ_DEPTH,
    parameter int unsigned RandomDecisions = 20000,
    parameter int unsigned LatencyMax = 120,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines)
) (
    input  logic clk,
    output logic finished,
    output int   passed,
    output int   failed
);

  typedef struct {
    int cycle;
    logic [1:0] valid;
    dec_t dec[2];
    logic [EPOCH_W-1:0] epoch;
  } pair_t;

  typedef struct {
    int cycle;
    int tag;
    int seq;
  } due_t;

  typedef struct {
    int cycle;
    int tag;
    int line;
    logic [AXI_DATA_W-1:0] data;
  } write_t;

  typedef struct {
    int cycle;
    int r_tag;
    int b_tag;
  } fabric_step_t;

  logic rst_n;

  arn_dec_if decision ();
  arn_epoch_if epoch ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();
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

  arn_req_tracker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .DqDepth(DqDepth)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .dec_in(decision),
      .issue(issue),
      .fabric_rsp(fabric_rsp),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch(epoch)
  );

  tracker_stimulus stimulus;
  tracker_scoreboard scoreboard;

  // Reference state
  int cycle;
  int credits;
  int delivered;
  int next_alloc;
  int issue_allocs;
  int issue_records;
  int last_alloc_cycle;
  int tags_live;
  int faults_live;
  int lines_live;
  logic [EPOCH_W-1:0] table_epoch;
  int epoch_model[NUM_EPOCHS];
  tracker_expect expects[$];
  int issue_order[$];
  tracker_flight flights[NumTags];
  int fault_seq[NumFaultSlots];
  int line_tag[NumReadLines];
  dec_t stim_q[$];
  pair_t count_q[$];
  pair_t deliver_q[$];
  int r_list[$];
  int b_list[$];
  write_t writes_q[$];
  due_t done_due[$];
  due_t tag_retire_q[$];
  due_t fault_retire_q[$];
  int line_retire_q[$];
  logic [EPOCH_W-1:0] uncount_q[$];
  fabric_step_t fabric_plan[$];

  // Knobs the tests turn
  int issue_pct;
  int alloc_ready_pct;
  int issue_ready_pct;
  int r_pct;
  int b_pct;
  int latency_max;
  int retire_delay_max;
  int epoch_period;
  logic hold_fabric;
  logic hold_fault_retire;

  function automatic int pick(int low, int high);
    return low + int'($urandom_range(high - low));
  endfunction

  // Reset the model
  function automatic void clear_model();
    credits = DqDepth;
    delivered = 0;
    next_alloc = 0;
    issue_allocs = 0;
    issue_records = 0;
    last_alloc_cycle = cycle;
    tags_live = 0;
    faults_live = 0;
    lines_live = 0;
    table_epoch = '0;
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      epoch_model[e] = 0;
    end
    expects.delete();
    issue_order.delete();
    for (int tag = 0; tag < NumTags; tag++) begin
      flights[tag] = null;
    end
    for (int slot = 0; slot < NumFaultSlots; slot++) begin
      fault_seq[slot] = -1;
    end
    for (int line = 0; line < NumReadLines; line++) begin
      line_tag[line] = -1;
    end
    stim_q.delete();
    count_q.delete();
    deliver_q.delete();
    r_list.delete();
    b_list.delete();
    writes_q.delete();
    done_due.delete();
    tag_retire_q.delete();
    fault_retire_q.delete();
    line_retire_q.delete();
    uncount_q.delete();
    fabric_plan.delete();
  endfunction

  // Give an issued tag its fabric responses
  function automatic void start_fabric(int tag);
    tracker_flight flight = flights[tag];
    tracker_expect expect_item = expects[flight.seq];
    int first_burst;
    beat_t beat;
    if (expect_item.r_bursts > 0) begin
      int beats = (expect_item.dec.req.opcode == OP_READ) ? int'(expect_item.dec.req.lines) : 1;
      first_burst = (expect_item.r_bursts == 2) ? pick(1, beats - 1) : beats;
      for (int k = 0; k < beats; k++) begin
        beat.last = (k == first_burst - 1) || (k == beats - 1);
        beat.resp = stimulus.response();
        beat.data = stimulus.data();
        flight.r_beats.push_back(beat);
      end
      r_list.push_back(tag);
    end
    for (int k = 0; k < expect_item.b_count; k++) begin
      flight.b_resps.push_back(stimulus.response());
    end
    if (expect_item.b_count > 0) begin
      b_list.push_back(tag);
    end
    flight.ready_cycle = cycle + pick(1, latency_max);
  endfunction

  function automatic void note_sent(tracker_flight flight, int when);
    if (flight.r_beats.size() == 0 && flight.b_resps.size() == 0) begin
      flight.all_sent = 1'b1;
      flight.last_sent_cycle = when;
      done_due.push_back('{cycle: when, tag: flight.tag, seq: flight.seq});
    end
  endfunction

  function automatic void remove_tag(ref int list[$], input int tag);
    foreach (list[k]) begin
      if (list[k] == tag) begin
        list.delete(k);
        return;
      end
    end
  endfunction

  // Check one alloc record
  function automatic void check_alloc(int lane);
    tracker_expect expect_item;
    int seq = next_alloc;
    int index = int'(alloc.index[lane]);
    next_alloc++;
    last_alloc_cycle = cycle;
    if (seq >= delivered) begin
      scoreboard.check(1'b0, $sformatf("alloc record %0d without a decision", seq));
      return;
    end
    expect_item = expects[seq];
    expect_item.alloc_seen = 1'b1;
    expect_item.index = index;
    if (expect_item.issue) begin
      issue_allocs++;
    end
    scoreboard.check(alloc.fault[lane] == expect_item.fault, $sformatf("alloc %0d fault flag", seq
                     ));
    scoreboard.check(
        alloc.status[lane] == expect_item.status, $sformatf(
        "alloc %0d status %0d, expected %0d", seq, alloc.status[lane], expect_item.status));
    scoreboard.check(alloc.reason[lane] == expect_item.reason, $sformatf("alloc %0d reason", seq));
    scoreboard.check(
        int'(alloc.dcount[lane]) == expect_item.dcount, $sformatf(
        "alloc %0d dcount %0d, expected %0d", seq, alloc.dcount[lane], expect_item.dcount));
    scoreboard.check(alloc.ordered[lane] == !expect_item.dec.req.unordered, $sformatf(
                     "alloc %0d ordered", seq));
    scoreboard.check(
        alloc.source_id[lane] == expect_item.dec.req.source &&
                 alloc.stream[lane] == expect_item.dec.req.stream &&
                 alloc.rtag[lane] == expect_item.dec.req.rtag &&
                 alloc.opcode[lane] == expect_item.dec.req.opcode &&
                 alloc.epoch[lane] == expect_item.dec.epoch,
        $sformatf("alloc %0d echoed fields", seq));

    if (expect_item.fault) begin
      if (index >= int'(NumFaultSlots) || fault_seq[index] != -1) begin
        scoreboard.check(1'b0, $sformatf("alloc %0d fault slot %0d not free", seq, index));
        return;
      end
      fault_seq[index] = seq;
      faults_live++;
      fault_retire_q.push_back('{cycle: cycle + pick(1, retire_delay_max), tag: index, seq: seq
                               });
    end else begin
      tracker_flight flight;
      if (index >= int'(NumTags) || flights[index] != null) begin
        scoreboard.check(1'b0, $sformatf("alloc %0d tag %0d not free", seq, index));
        return;
      end
      flight = new(seq, index);
      flight.epoch = expect_item.dec.epoch;
      flights[index] = flight;
      tags_live++;
      for (int k = 0; k < expect_item.lines_owned; k++) begin
        int line = int'(alloc.line[lane][k]);
        flight.lines[k] = line;
        if (line >= int'(NumReadLines) || line_tag[line] != -1) begin
          scoreboard.check(1'b0, $sformatf("alloc %0d line %0d not free", seq, line));
        end else begin
          line_tag[line] = index;
          lines_live++;
          flight.line_count++;
        end
      end
      if (expect_item.issue_seen) begin
        scoreboard.check(expect_item.issue_tag == index, $sformatf("issue tag of %0d", seq));
        start_fabric(index);
      end
    end
  endfunction

  // Check one issue record
  function automatic void check_issue(int lane);
    tracker_expect expect_item;
    int seq;
    if (issue_order.size() == 0) begin
      scoreboard.check(1'b0, "issue record without a decision");
      return;
    end
    seq = issue_order.pop_front();
    expect_item = expects[seq];
    issue_records++;
    scoreboard.check(issue.permit[lane] == expect_item.dec.permit, $sformatf("issue %0d permit", seq
                     ));
    scoreboard.check(issue.req[lane] == expect_item.dec.req, $sformatf("issue %0d request", seq));
    if (expect_item.dec.permit) begin
      expect_item.issue_seen = 1'b1;
      expect_item.issue_tag  = int'(issue.tag[lane]);
      if (expect_item.alloc_seen) begin
        scoreboard.check(expect_item.index == expect_item.issue_tag, $sformatf(
                         "issue tag of %0d", seq));
        if (flights[expect_item.index] != null && flights[expect_item.index].seq == seq) begin
          start_fabric(expect_item.index);
        end
      end
    end
  endfunction

  // Check one read data buffer write
  function automatic void check_write();
    write_t write;
    if (writes_q.size() == 0) begin
      scoreboard.check(1'b0, "data beat written that the fabric never sent");
      return;
    end
    write = writes_q.pop_front();
    scoreboard.check(
        int'(done.data_line) == write.line && done.data == write.data, $sformatf(
        "beat of tag %0d went to line %0d, expected %0d", write.tag, done.data_line, write.line));
    scoreboard.check(cycle - write.cycle <= 2, $sformatf("beat of tag %0d written late", write.tag
                     ));
    if (flights[write.tag] != null) begin
      flights[write.tag].data_written++;
    end
  endfunction

  // Check one done event
  function automatic void check_done(int lane);
    int tag = int'(done.tag[lane]);
    tracker_flight flight = flights[tag];
    if (flight == null) begin
      scoreboard.check(1'b0, $sformatf("done for idle tag %0d", tag));
      return;
    end
    scoreboard.check(!flight.done_seen, $sformatf("second done for tag %0d", tag));
    scoreboard.check(flight.all_sent, $sformatf("done for tag %0d before its last response", tag));
    scoreboard.check(cycle - flight.last_sent_cycle <= 1, $sformatf("done for tag %0d late", tag));
    scoreboard.check(flight.data_written == flight.line_count, $sformatf(
                     "done for tag %0d before its data", tag));
    scoreboard.check(expects[flight.seq].alloc_seen, $sformatf(
                     "done for tag %0d before its alloc", tag));
    scoreboard.check(
        done.status[lane] == flight.expected_status() &&
                 done.reason[lane] == flight.expected_reason(),
        $sformatf(
        "done status of tag %0d is %0d/%0d, expected %0d/%0d",
        tag,
        done.status[lane],
        done.reason[lane],
        flight.expected_status(),
        flight.expected_reason()
        ));
    flight.done_seen = 1'b1;
    tag_retire_q.push_back('{cycle: cycle + pick(1, retire_delay_max), tag: tag, seq: flight.seq
                           });
  endfunction

  // Sample what the tracker did this cycle
  function automatic void observe();
    credits += int'(decision.release_count);
    scoreboard.check(credits <= int'(DqDepth), "more credits returned than taken");

    for (int e = 0; e < NUM_EPOCHS; e++) begin
      scoreboard.check(epoch.busy[e] == (epoch_model[e] != 0), $sformatf(
                       "busy[%0d] is %0d with %0d outstanding", e, epoch.busy[e], epoch_model[e]));
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (epoch.count_valid[lane]) begin
        epoch_model[epoch.count_epoch]++;
      end
      if (epoch.uncount_valid[lane]) begin
        epoch_model[epoch.uncount_epoch[lane]]--;
      end
    end

    scoreboard.check(alloc.valid == '0 || alloc.ready, "alloc record without ready");
    scoreboard.check(issue.valid == '0 || issue.ready, "issue record without ready");
    scoreboard.check(!alloc.valid[1] || alloc.valid[0], "alloc lane 1 alone");
    scoreboard.check(!issue.valid[1] || issue.valid[0], "issue lane 1 alone");
    scoreboard.check(!done.valid[1] || done.valid[0], "done lane 1 alone");
    scoreboard.check(
        alloc.valid != 2'b11 || alloc.index[0][0] != alloc.index[1][0], $sformatf(
        "alloc pair %0d and %0d with slots of one parity", alloc.index[0], alloc.index[1]));
    for (int lane = 0; lane < 2; lane++) begin
      if (alloc.valid[lane]) begin
        check_alloc(lane);
      end
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (issue.valid[lane]) begin
        check_issue(lane);
      end
    end
    if (done.data_valid) begin
      check_write();
    end
    for (int lane = 0; lane < 2; lane++) begin
      if (done.valid[lane]) begin
        check_done(lane);
      end
    end

    // Flag overdue beats and completions
    while (writes_q.size() != 0 && writes_q[0].cycle + 2 < cycle) begin
      scoreboard.check(1'b0, $sformatf("beat of tag %0d never written", writes_q[0].tag));
      void'(writes_q.pop_front());
    end
    while (done_due.size() != 0 && done_due[0].cycle + 1 < cycle) begin
      due_t due = done_due.pop_front();
      tracker_flight flight = flights[due.tag];
      scoreboard.check(flight == null || flight.seq != due.seq || flight.done_seen, $sformatf(
                       "no done for tag %0d", due.tag));
    end
  endfunction

  // Inputs of the next cycle
  logic [1:0] next_dec_valid;
  dec_t [1:0] next_dec;
  logic [1:0] next_count_valid;
  logic [EPOCH_W-1:0] next_count_epoch;
  logic next_r_valid;
  int next_r_tag;
  beat_t next_beat;
  logic next_b_valid;
  int next_b_tag;
  axi_resp_e next_b_resp;
  logic [1:0] next_retire_tag_valid;
  int next_retire_tag[2];
  logic [1:0] next_retire_fault_valid;
  int next_retire_fault[2];
  logic next_retire_line_valid;
  int next_retire_line;
  logic [1:0] next_uncount_valid;
  logic [1:0][EPOCH_W-1:0] next_uncount_epoch;

  // Choose the unpacker, fabric and merger inputs of the next cycle
  function automatic void plan_next_cycle();
    int upcoming;

    next_dec_valid = '0;
    next_dec = '0;
    next_count_valid = '0;
    next_count_epoch = '0;
    next_r_valid = 1'b0;
    next_r_tag = 0;
    next_beat = '{last: 1'b0, resp: AXI_OKAY, data: '0};
    next_b_valid = 1'b0;
    next_b_tag = 0;
    next_b_resp = AXI_OKAY;
    next_retire_tag_valid = '0;
    next_retire_tag = '{0, 0};
    next_retire_fault_valid = '0;
    next_retire_fault = '{0, 0};
    next_retire_line_valid = 1'b0;
    next_retire_line = 0;
    next_uncount_valid = '0;
    next_uncount_epoch = '0;
    upcoming = cycle + 1;

    if (rst_n) begin
      observe();

      // Change the table epoch now and then
      if (epoch_period != 0 && $urandom_range(epoch_period - 1) == 0) begin
        table_epoch = table_epoch + 1'b1;
      end

      // Issue headers on credit, counted one cycle and decided four cycles later
      if (stim_q.size() != 0 && credits != 0 && pick(0, 99) < issue_pct) begin
        pair_t pair;
        int count = (credits >= 2 && stim_q.size() >= 2 && $urandom_range(3) != 0) ? 2 : 1;
        pair.valid = (count == 2) ? 2'b11 : 2'b01;
        pair.epoch = table_epoch;
        for (int lane = 0; lane < 2; lane++) begin
          pair.dec[lane] = '0;
          if (lane < count) begin
            pair.dec[lane] = stim_q.pop_front();
            pair.dec[lane].epoch = table_epoch;
          end
        end
        credits -= count;
        pair.cycle = upcoming + 1;
        count_q.push_back(pair);
        pair.cycle = upcoming + 4;
        deliver_q.push_back(pair);
      end

      if (count_q.size() != 0 && count_q[0].cycle == upcoming) begin
        pair_t pair = count_q.pop_front();
        next_count_valid = pair.valid;
        next_count_epoch = pair.epoch;
      end

      if (deliver_q.size() != 0 && deliver_q[0].cycle == upcoming) begin
        pair_t pair = deliver_q.pop_front();
        next_dec_valid = pair.valid;
        for (int lane = 0; lane < 2; lane++) begin
          next_dec[lane] = pair.dec[lane];
          if (pair.valid[lane]) begin
            tracker_expect expect_item = new(pair.dec[lane], delivered);
            expects.push_back(expect_item);
            if (expect_item.issue) begin
              issue_order.push_back(delivered);
            end
            delivered++;
          end
        end
      end

      // Answer for the fabric, planned steps first
      if (fabric_plan.size() != 0 && fabric_plan[0].cycle == upcoming) begin
        fabric_step_t step = fabric_plan.pop_front();
        if (step.r_tag >= 0) begin
          next_r_valid = 1'b1;
          next_r_tag   = step.r_tag;
        end
        if (step.b_tag >= 0) begin
          next_b_valid = 1'b1;
          next_b_tag   = step.b_tag;
        end
      end else if (!hold_fabric) begin
        int ready_r[$];
        int ready_b[$];
        foreach (r_list[k]) begin
          if (flights[r_list[k]].ready_cycle <= upcoming) begin
            ready_r.push_back(r_list[k]);
          end
        end
        foreach (b_list[k]) begin
          if (flights[b_list[k]].ready_cycle <= upcoming) begin
            ready_b.push_back(b_list[k]);
          end
        end
        if (ready_r.size() != 0 && pick(0, 99) < r_pct) begin
          next_r_valid = 1'b1;
          next_r_tag   = ready_r[$urandom_range(ready_r.size()-1)];
        end
        if (ready_b.size() != 0 && pick(0, 99) < b_pct) begin
          next_b_valid = 1'b1;
          next_b_tag   = ready_b[$urandom_range(ready_b.size()-1)];
        end
      end

      if (next_r_valid) begin
        tracker_flight flight = flights[next_r_tag];
        next_beat = flight.r_beats.pop_front();
        flight.note(next_beat.resp);
        writes_q.push_back('{cycle: upcoming, tag: next_r_tag,
                           line: flight.lines[flight.beats_sent], data: next_beat.data});
        flight.beats_sent++;
        if (flight.r_beats.size() == 0) begin
          remove_tag(r_list, next_r_tag);
        end
      end
      if (next_b_valid) begin
        tracker_flight flight = flights[next_b_tag];
        next_b_resp = flight.b_resps.pop_front();
        flight.note(next_b_resp);
        if (flight.b_resps.size() == 0) begin
          remove_tag(b_list, next_b_tag);
        end
      end
      if (next_r_valid) begin
        note_sent(flights[next_r_tag], upcoming);
      end
      if (next_b_valid && !(next_r_valid && next_r_tag == next_b_tag)) begin
        note_sent(flights[next_b_tag], upcoming);
      end

      // Retire responses some cycles after done, and their lines one a cycle after them
      foreach (tag_retire_q[k]) begin
        if (next_retire_tag_valid != 2'b11 && tag_retire_q[k].cycle <= upcoming && $urandom_range(
                3
            ) != 0) begin
          int tag = tag_retire_q[k].tag;
          int lane = next_retire_tag_valid[0] ? 1 : 0;
          next_retire_tag_valid[lane] = 1'b1;
          next_retire_tag[lane] = tag;
          tag_retire_q[k].cycle = -1;
          for (int line = 0; line < flights[tag].line_count; line++) begin
            line_retire_q.push_back(flights[tag].lines[line]);
          end
          uncount_q.push_back(flights[tag].epoch);
          flights[tag] = null;
          tags_live--;
        end
      end
      for (int k = tag_retire_q.size() - 1; k >= 0; k--) begin
        if (tag_retire_q[k].cycle < 0) begin
          tag_retire_q.delete(k);
        end
      end

      if (!hold_fault_retire) begin
        foreach (fault_retire_q[k]) begin
          if (next_retire_fault_valid != 2'b11 && fault_retire_q[k].cycle <= upcoming &&
              $urandom_range(
                  3
              ) != 0) begin
            int slot = fault_retire_q[k].tag;
            int lane = next_retire_fault_valid[0] ? 1 : 0;
            next_retire_fault_valid[lane] = 1'b1;
            next_retire_fault[lane] = slot;
            fault_retire_q[k].cycle = -1;
            uncount_q.push_back(expects[fault_seq[slot]].dec.epoch);
            fault_seq[slot] = -1;
            faults_live--;
          end
        end
        for (int k = fault_retire_q.size() - 1; k >= 0; k--) begin
          if (fault_retire_q[k].cycle < 0) begin
            fault_retire_q.delete(k);
          end
        end
      end

      if (line_retire_q.size() != 0 && $urandom_range(3) != 0) begin
        next_retire_line_valid = 1'b1;
        next_retire_line = line_retire_q.pop_front();
        line_tag[next_retire_line] = -1;
        lines_live--;
      end

      for (int lane = 0; lane < 2; lane++) begin
        if (uncount_q.size() != 0 && $urandom_range(3) != 0) begin
          next_uncount_valid[lane] = 1'b1;
          next_uncount_epoch[lane] = uncount_q.pop_front();
        end
      end
    end

  endfunction

  always @(posedge clk) begin
    plan_next_cycle();

    // Drive the next cycle
    decision.valid <= next_dec_valid;
    decision.dec <= next_dec;
    epoch.count_valid <= next_count_valid;
    epoch.count_epoch <= next_count_epoch;
    epoch.uncount_valid <= next_uncount_valid;
    epoch.uncount_epoch <= next_uncount_epoch;
    fabric_rsp.r_valid <= next_r_valid;
    fabric_rsp.r_tag <= TagW'(next_r_tag);
    fabric_rsp.r_data <= next_beat.data;
    fabric_rsp.r_resp <= next_beat.resp;
    fabric_rsp.r_last <= next_beat.last;
    fabric_rsp.b_valid <= next_b_valid;
    fabric_rsp.b_tag <= TagW'(next_b_tag);
    fabric_rsp.b_resp <= next_b_resp;
    retire.tag_valid <= next_retire_tag_valid;
    retire.fault_valid <= next_retire_fault_valid;
    retire.line_valid <= next_retire_line_valid;
    retire.line <= LineIdxW'(next_retire_line);
    for (int lane = 0; lane < 2; lane++) begin
      retire.tag[lane]   <= TagW'(next_retire_tag[lane]);
      retire.fault[lane] <= FaultW'(next_retire_fault[lane]);
    end
    alloc.ready <= rst_n && pick(0, 99) < alloc_ready_pct;
    issue.ready <= rst_n && pick(0, 99) < issue_ready_pct;
    cycle <= cycle + 1;
  end

  // Sequence the tests on the falling edge
  function automatic logic drained();
    return stim_q.size() == 0 && count_q.size() == 0 && deliver_q.size() == 0 &&
        next_alloc == delivered && issue_order.size() == 0 && tags_live == 0 &&
        faults_live == 0 && lines_live == 0 && uncount_q.size() == 0 &&
        epoch_model[0] == 0 && epoch_model[1] == 0 && epoch_model[2] == 0 &&
        epoch_model[3] == 0;
  endfunction

  task automatic begin_test(string test_name);
    scoreboard = new($sformatf("%s/%s", Name, test_name));
    $display("[%s] start", scoreboard.name);
    issue_pct = 100;
    alloc_ready_pct = 100;
    issue_ready_pct = 100;
    r_pct = 90;
    b_pct = 90;
    latency_max = 20;
    retire_delay_max = 10;
    epoch_period = 0;
    hold_fabric = 1'b0;
    hold_fault_retire = 1'b0;
    @(negedge clk);
    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    clear_model();
    rst_n = 1'b1;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  // Wait until intake stops making progress
  task automatic wait_stall(int quiet, int limit);
    int start = cycle;
    while (cycle - last_alloc_cycle < quiet && cycle - start < limit) begin
      @(negedge clk);
    end
  endtask

  task automatic end_test(int limit);
    int start = cycle;
    while (!drained() && cycle - start < limit) begin
      @(negedge clk);
    end
    scoreboard.check(drained(), $sformatf(
                     "not drained, %0d of %0d allocated, %0d tags %0d slots %0d lines held",
                     next_alloc,
                     delivered,
                     tags_live,
                     faults_live,
                     lines_live
                     ));
    wait_cycles(3);
    scoreboard.check(epoch.busy == '0, "busy flags left set");
    scoreboard.check(credits == int'(DqDepth), $sformatf("credits %0d after drain", credits));
    if (scoreboard.errors == 0) begin
      passed++;
      $display("[%s] passed, %0d decisions, %0d checks", scoreboard.name, delivered,
               scoreboard.checks);
    end else begin
      failed++;
      $display("[%s] FAILED, %0d errors in %0d checks", scoreboard.name, scoreboard.errors,
               scoreboard.checks);
    end
  endtask

  function automatic dec_t shaped(kind_e kind, int lines, logic straddle);
    dec_t dec = stimulus.make(kind, '0);
    if (lines != 0) begin
      dec.req.lines = 2'(lines);
      if (dec.req.opcode == OP_WRITE) begin
        dec.req.dcount = 2'(lines);
      end
    end
    dec.req.straddle = straddle;
    return dec;
  endfunction

  // Place a pair on dec_in in a chosen cycle
  task automatic send_pair_at(int when, dec_t first, dec_t second);
    pair_t pair;
    pair.valid = 2'b11;
    pair.epoch = table_epoch;
    pair.dec[0] = first;
    pair.dec[1] = second;
    pair.dec[0].epoch = table_epoch;
    pair.dec[1].epoch = table_epoch;
    credits -= 2;
    pair.cycle = when - 3;
    count_q.push_back(pair);
    pair.cycle = when;
    deliver_q.push_back(pair);
  endtask

  // Land RLAST, B and two allocations in one cycle, then R and B of an atomic, then a B pair
  task automatic test_same_cycle();
    int tag_read;
    int tag_write;
    int tag_load;
    int tag_split;
    int when;
    begin_test("same_cycle");
    hold_fabric = 1'b1;
    stim_q.push_back(shaped(KIND_READ, 1, 1'b0));
    stim_q.push_back(shaped(KIND_WRITE, 1, 1'b0));
    stim_q.push_back(shaped(KIND_LOAD, 0, 1'b0));
    stim_q.push_back(shaped(KIND_WRITE_SPLIT, 2, 1'b1));
    while (next_alloc < 4 || issue_order.size() != 0) begin
      @(negedge clk);
    end
    wait_cycles(4);
    tag_read = expects[0].index;
    tag_write = expects[1].index;
    tag_load = expects[2].index;
    tag_split = expects[3].index;

    when = cycle + 6;
    send_pair_at(when, shaped(KIND_READ, 2, 1'b0), shaped(KIND_WRITE, 1, 1'b0));
    fabric_plan.push_back('{cycle: when, r_tag: tag_read, b_tag: tag_write});
    fabric_plan.push_back('{cycle: when + 3, r_tag: tag_load, b_tag: tag_load});
    fabric_plan.push_back('{cycle: when + 5, r_tag: -1, b_tag: tag_split});
    fabric_plan.push_back('{cycle: when + 6, r_tag: -1, b_tag: tag_split});

    while (cycle < when + 1) begin
      @(negedge clk);
    end
    scoreboard.check(alloc.valid == 2'b11, "two allocations in the cycle of RLAST and B");
    scoreboard.check(
        done.valid == 2'b11 &&
                 ((int'(done.tag[0]) == tag_read && int'(done.tag[1]) == tag_write) ||
                  (int'(done.tag[0]) == tag_write && int'(done.tag[1]) == tag_read)),
        "done for the RLAST tag and the B tag together");
    wait_cycles(3);
    scoreboard.check(done.valid == 2'b01 && int'(done.tag[0]) == tag_load,
                     "one done for R and B of an atomic");
    wait_cycles(2);
    scoreboard.check(done.valid == '0, "no done after the first B of a split write");
    wait_cycles(1);
    scoreboard.check(done.valid == 2'b01 && int'(done.tag[0]) == tag_split,
                     "done after the second of two back-to-back B");
    hold_fabric = 1'b0;
    end_test(2000);
  endtask

  // Pair a tag with a fault slot until every fault slot is held. Both parities of tag stay free,
  // so every pair must be taken in one cycle however the held fault slots fall.
  task automatic test_slot_parity();
    int together = 0;
    int lane_zero_odd = 0;
    begin_test("slot_parity");
    hold_fault_retire = 1'b1;
    latency_max = 4;
    retire_delay_max = 4;
    for (int round = 0; round < int'(NumFaultSlots); round++) begin
      int   when = cycle + 6;
      logic fault_first = (round % 4 == 3);
      if (fault_first) begin
        send_pair_at(when, shaped(KIND_DENIED_WRITE, 0, 1'b0), shaped(KIND_WRITE, 1, 1'b0));
      end else begin
        send_pair_at(when, shaped(KIND_WRITE, 1, 1'b0), shaped(KIND_DENIED_READ, 0, 1'b0));
      end
      while (cycle < when + 1) begin
        @(negedge clk);
      end
      if (alloc.valid == 2'b11 && alloc.fault == {!fault_first, fault_first}) begin
        together++;
        if (alloc.index[0][0]) begin
          lane_zero_odd++;
        end
      end
      wait_cycles(12);
    end
    scoreboard.check(
        together == int'(NumFaultSlots), $sformatf(
        "%0d of %0d tag and fault slot pairs taken in one cycle", together, NumFaultSlots));
    scoreboard.check(faults_live == int'(NumFaultSlots), $sformatf(
                     "%0d fault slots held, expected all %0d", faults_live, NumFaultSlots));
    $display("[%s] %0d pairs in one cycle, %0d with lane 0 odd", scoreboard.name, together,
             lane_zero_odd);
    hold_fault_retire = 1'b0;
    end_test(50 * NumFaultSlots);
  endtask

  // Run out of tags, stall, resume on retire
  task automatic test_tag_exhaustion();
    begin_test("tag_exhaustion");
    hold_fabric = 1'b1;
    for (int k = 0; k < int'(NumTags) + 6; k++) begin
      stim_q.push_back(shaped(KIND_WRITE, 0, 1'b0));
    end
    stim_q.push_back(shaped(KIND_DENIED_WRITE, 0, 1'b0));
    wait_stall(200, 20 * NumTags);
    scoreboard.check(next_alloc == int'(NumTags), $sformatf(
                     "%0d allocations before the tag stall, expected %0d", next_alloc, NumTags));
    scoreboard.check(tags_live == int'(NumTags), "every tag in use at the stall");
    hold_fabric = 1'b0;
    end_test(50 * NumTags);
  endtask

  // Run out of read lines while tags are left
  task automatic test_line_exhaustion();
    int fit = NumReadLines / 3;
    begin_test("line_exhaustion");
    hold_fabric = 1'b1;
    for (int k = 0; k < fit + 3; k++) begin
      stim_q.push_back(shaped(KIND_READ, 3, k % 2 == 1));
    end
    stim_q.push_back(shaped(KIND_LOAD, 0, 1'b0));
    wait_stall(200, 20 * NumReadLines);
    scoreboard.check(next_alloc == fit, $sformatf(
                     "%0d allocations before the line stall, expected %0d", next_alloc, fit));
    scoreboard.check(lines_live == 3 * fit, "lines in use at the stall");
    hold_fabric = 1'b0;
    end_test(50 * NumReadLines);
  endtask

  // Run out of fault slots
  task automatic test_fault_exhaustion();
    begin_test("fault_exhaustion");
    hold_fault_retire = 1'b1;
    for (int k = 0; k < int'(NumFaultSlots) + 6; k++) begin
      stim_q.push_back(shaped(kind_e'(pick(int'(KIND_DENIED_READ), int'(KIND_MALFORMED))), 0, 1'b0
                       ));
    end
    stim_q.push_back(shaped(KIND_READ, 1, 1'b0));
    wait_stall(200, 20 * NumFaultSlots);
    scoreboard.check(
        next_alloc == int'(NumFaultSlots), $sformatf(
        "%0d allocations before the fault slot stall, expected %0d", next_alloc, NumFaultSlots));
    hold_fault_retire = 1'b0;
    end_test(50 * NumFaultSlots);
  endtask

  // Hold each record channel off, then both
  task automatic test_backpressure();
    int sent;
    int sent_with_issue;
    int issued;
    begin_test("backpressure");
    for (int k = 0; k < 3 * int'(DqDepth); k++) begin
      stim_q.push_back(stimulus.make(KIND_RANDOM, '0));
    end
    for (int phase = 0; phase < 3; phase++) begin
      issue_ready_pct = (phase == 1) ? 100 : 0;
      alloc_ready_pct = (phase == 0) ? 100 : 0;
      wait_cycles(1);
      sent = next_alloc;
      sent_with_issue = issue_allocs;
      issued = issue_records;
      wait_cycles(300);

      // With only issue held off, a fault without data may still pass on the alloc channel
      if (phase == 0) begin
        scoreboard.check(issue_records == issued && issue_allocs == sent_with_issue, $sformatf(
                         "%0d issue records and %0d alloc records needing one sent while held off",
                         issue_records - issued,
                         issue_allocs - sent_with_issue
                         ));
        $display("[%s] %0d alloc records without an issue record passed while issue was held",
                 scoreboard.name, next_alloc - sent);
      end else begin
        scoreboard.check(next_alloc == sent, $sformatf(
                         "%0d records sent while held off", next_alloc - sent));
      end
      issue_ready_pct = 100;
      alloc_ready_pct = 100;
      wait_cycles(40);
    end
    end_test(2000);
  endtask

  // Random traffic with changing backpressure
  task automatic test_random();
    int reported = 0;
    begin_test("random");
    latency_max = LatencyMax;
    retire_delay_max = 40;
    epoch_period = 300;
    for (int k = 0; k < int'(RandomDecisions); k++) begin
      stim_q.push_back(stimulus.make(KIND_RANDOM, '0));
    end
    while (stim_q.size() != 0) begin
      wait_cycles(500);
      issue_pct = pick(30, 100);
      alloc_ready_pct = pick(40, 100);
      issue_ready_pct = pick(40, 100);
      r_pct = pick(50, 100);
      b_pct = pick(50, 100);
      if (next_alloc - reported >= 5000) begin
        reported = next_alloc;
        $display("[%s] %0d of %0d decisions allocated", scoreboard.name, next_alloc,
                 RandomDecisions);
      end
    end
    issue_pct = 100;
    alloc_ready_pct = 100;
    issue_ready_pct = 100;
    end_test(20 * RandomDecisions);
  endtask

  initial begin
    rst_n = 1'b0;
    cycle = 0;
    passed = 0;
    failed = 0;
    finished = 1'b0;
    stimulus = new();
    scoreboard = new(Name);
    clear_model();
    test_same_cycle();
    test_tag_exhaustion();
    test_line_exhaustion();
    test_fault_exhaustion();
    test_slot_parity();
    test_backpressure();
    test_random();
    finished = 1'b1;
  end

endmodule
