// Request tracker

module arn_req_tracker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines)
) (
    input logic clk,
    input logic rst_n,

    arn_dec_if.sink dec_in,
    arn_issue_if.source issue,
    arn_fabric_rsp_if.sink fabric_rsp,
    arn_alloc_if.source alloc,
    arn_done_if.source done,
    arn_retire_if.sink retire,
    arn_epoch_if.counter epoch
);

  localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW;
  localparam int unsigned Banks = 2;
  localparam int unsigned QueueBankDepth = DqDepth / Banks;
  localparam int unsigned TagListDepth = NumTags / Banks;
  localparam int unsigned TagListW = TagW - 1;
  localparam int unsigned FaultListDepth = NumFaultSlots / Banks;
  localparam int unsigned FaultListW = FaultW - 1;
  localparam int unsigned LineHeads = MAX_LINES;
  localparam int unsigned LineHeadCountW = $clog2(LineHeads + 1);
  localparam int unsigned LineNeedW = $clog2(MAX_LINES + 1);
  localparam int unsigned PairCountW = 2;
  localparam int unsigned RspCountW = 2;
  // Credits bound the check pipeline and the decision queue together by DqDepth.
  localparam int unsigned MaxOutstanding = DqDepth + NumTags + NumFaultSlots;
  localparam int unsigned EpochCountW = $clog2(MaxOutstanding + 1);

  typedef logic [LineIdxW-1:0] line_index_t;
  typedef logic [MAX_LINES-1:0][LineIdxW-1:0] line_set_t;

  typedef struct packed {
    logic fault;
    logic [IndexW-1:0] index;
    logic ordered;
    logic [SRC_W-1:0] source_id;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
    opcode_e opcode;
    status_e status;
    reason_e reason;
    logic [DCOUNT_W-1:0] dcount;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
    line_set_t line;
  } alloc_record_t;

  typedef struct packed {
    logic permit;
    logic [TagW-1:0] tag;
    req_t req;
  } issue_record_t;

  typedef struct packed {
    logic [1:0] alloc_valid;
    alloc_record_t [1:0] alloc;
    logic [1:0] issue_valid;
    issue_record_t [1:0] issue;
  } out_record_t;

  // Decision queue
  logic [Banks-1:0] queue_push;
  dec_t [Banks-1:0] queue_push_data;
  logic [Banks-1:0] queue_pop;
  dec_t queue_head[Banks];
  logic [Banks-1:0] queue_empty;
  logic queue_read_bank;
  logic queue_write_bank;
  logic [1:0] queue_valid;
  dec_t queue_first;
  dec_t queue_second;

  // Intake
  logic [1:0] candidate_valid;
  dec_t [1:0] candidate;
  logic [1:0] need_tag;
  logic [1:0] need_fault;
  logic [1:0][LineNeedW-1:0] need_lines;
  logic [1:0] needs_issue;
  logic out_room;
  logic [1:0] take;
  logic [PairCountW-1:0] take_count;
  logic [PairCountW-1:0] queue_pop_count;
  logic [PairCountW-1:0] incoming_used;
  logic [PairCountW-1:0] incoming_push_count;
  dec_t [1:0] incoming_push;

  // Free lists
  logic tag_even_head_count;
  logic tag_odd_head_count;
  logic [0:0][TagListW-1:0] tag_even_head;
  logic [0:0][TagListW-1:0] tag_odd_head;
  logic tag_even_take;
  logic tag_odd_take;
  logic [1:0][TagW-1:0] lane_tag;
  logic [1:0] retire_tag_valid;
  logic [1:0][TagW-1:0] retire_tag;
  logic [1:0] tag_even_free;
  logic [1:0] tag_odd_free;
  logic [1:0][TagListW-1:0] tag_free_index;

  logic [LineHeadCountW-1:0] line_head_count;
  line_set_t line_head;
  logic [LineHeadCountW-1:0] line_take_count;
  line_set_t [1:0] lane_line;
  logic retire_line_valid;
  line_index_t retire_line;

  logic fault_even_head_count;
  logic fault_odd_head_count;
  logic [0:0][FaultListW-1:0] fault_even_head;
  logic [0:0][FaultListW-1:0] fault_odd_head;
  logic fault_even_take;
  logic fault_odd_take;
  logic [1:0][FaultW-1:0] lane_fault;
  logic [1:0] retire_fault_valid;
  logic [1:0][FaultW-1:0] retire_fault;
  logic [1:0] fault_even_free;
  logic [1:0] fault_odd_free;
  logic [1:0][FaultListW-1:0] fault_free_index;

  // Slot offers and parity
  logic [1:0][1:0] slot_ready;
  logic [1:0] slot_odd;

  // Records and output stage
  alloc_record_t [1:0] alloc_record;
  issue_record_t [1:0] issue_record;
  out_record_t record_in;
  out_record_t record_out;
  logic record_out_valid;
  logic record_advance;

  // Per-tag allocation writes
  logic [1:0] state_alloc_valid;
  logic [1:0][RspCountW-1:0] state_r_bursts;
  logic [1:0][RspCountW-1:0] state_b_count;
  logic [1:0] state_has_lines;

  // Epoch accounting
  logic [NUM_EPOCHS-1:0][EpochCountW-1:0] epoch_count;
  logic [NUM_EPOCHS-1:0][EpochCountW-1:0] epoch_count_next;

  function automatic logic [LineNeedW-1:0] lines_needed(logic permit, opcode_e opcode,
                                                        logic [1:0] lines);
    if (!permit) begin
      return '0;
    end
    if (opcode == OP_READ) begin
      return LineNeedW'(lines);
    end
    if (returns_data(opcode)) begin
      return LineNeedW'(1);
    end
    return '0;
  endfunction

  // Interleave two queue FIFOs
  for (genvar bank = 0; bank < Banks; bank++) begin : g_queue_bank
    logic [$clog2(QueueBankDepth+1)-1:0] unused_count;
    logic unused_full;

    arn_fifo #(
        .Width($bits(dec_t)),
        .Depth(QueueBankDepth)
    ) decision_fifo (
        .clk(clk),
        .rst_n(rst_n),
        .push(queue_push[bank]),
        .push_data(queue_push_data[bank]),
        .pop(queue_pop[bank]),
        .head(queue_head[bank]),
        .empty(queue_empty[bank]),
        .full(unused_full),
        .count(unused_count)
    );
  end

  // Pick the two oldest
  always_comb begin
    queue_valid[0] = !queue_empty[queue_read_bank];
    queue_valid[1] = !queue_empty[!queue_read_bank];
    queue_first = queue_head[queue_read_bank];
    queue_second = queue_head[!queue_read_bank];

    candidate_valid[0] = queue_valid[0] || dec_in.valid[0];
    candidate[0] = queue_valid[0] ? queue_first : dec_in.dec[0];
    if (queue_valid[1]) begin
      candidate_valid[1] = 1'b1;
      candidate[1] = queue_second;
    end else if (queue_valid[0]) begin
      candidate_valid[1] = dec_in.valid[0];
      candidate[1] = dec_in.dec[0];
    end else begin
      candidate_valid[1] = dec_in.valid[1];
      candidate[1] = dec_in.dec[1];
    end
  end

  // Decode what each candidate needs
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      need_tag[lane] = candidate[lane].permit;
      need_fault[lane] = !candidate[lane].permit;
      need_lines[lane] = lines_needed(candidate[lane].permit, candidate[lane].req.opcode,
                                      candidate[lane].req.lines);
      needs_issue[lane] = candidate[lane].permit || (candidate[lane].req.dcount != '0);
    end
  end

  // Offer slot heads per lane
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      slot_ready[lane] = need_tag[lane] ? {tag_odd_head_count, tag_even_head_count}
                                        : {fault_odd_head_count, fault_even_head_count};
    end
  end

  // Give the two slots of one cycle opposite parity, because the merger banks its context by
  // parity. Lane 0 prefers even and takes odd when lane 1 could then only get an even slot.
  always_comb begin
    slot_odd[0] = !slot_ready[0][0]
        || (candidate_valid[1] && slot_ready[0][1] && slot_ready[1][0] && !slot_ready[1][1]);
    slot_odd[1] = !slot_odd[0];
  end

  // Take decisions in order
  always_comb begin
    logic slot_ok;
    logic line_ok;

    slot_ok = slot_ready[0] != '0;
    line_ok = need_lines[0] <= LineNeedW'(line_head_count);
    take[0] = candidate_valid[0] && out_room && slot_ok && line_ok;

    slot_ok = slot_ready[1][slot_odd[1]];
    line_ok = (LineNeedW + 1)'(need_lines[0]) + (LineNeedW + 1)'(need_lines[1])
        <= (LineNeedW + 1)'(line_head_count);
    take[1] = take[0] && candidate_valid[1] && slot_ok && line_ok;

    take_count = PairCountW'(take[0]) + PairCountW'(take[1]);
  end

  // Hand out tags and faults
  always_comb begin
    tag_even_take = 1'b0;
    tag_odd_take = 1'b0;
    fault_even_take = 1'b0;
    fault_odd_take = 1'b0;
    for (int lane = 0; lane < 2; lane++) begin
      lane_tag[lane]   = slot_odd[lane] ? {tag_odd_head[0], 1'b1} : {tag_even_head[0], 1'b0};
      lane_fault[lane] = slot_odd[lane] ? {fault_odd_head[0], 1'b1} : {fault_even_head[0], 1'b0};
      if (take[lane] && need_tag[lane]) begin
        if (slot_odd[lane]) begin
          tag_odd_take = 1'b1;
        end else begin
          tag_even_take = 1'b1;
        end
      end
      if (take[lane] && need_fault[lane]) begin
        if (slot_odd[lane]) begin
          fault_odd_take = 1'b1;
        end else begin
          fault_even_take = 1'b1;
        end
      end
    end
  end

  // Hand out lines
  always_comb begin
    lane_line[0] = line_head;
    lane_line[1] = '0;
    for (int line = 0; line < MAX_LINES; line++) begin
      for (int head = 0; head < LineHeads; head++) begin
        if (head == line + int'(need_lines[0])) begin
          lane_line[1][line] = line_head[head];
        end
      end
    end
    line_take_count = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (take[lane]) begin
        line_take_count = line_take_count + LineHeadCountW'(need_lines[lane]);
      end
    end
  end

  // Pop taken, queue leftovers
  always_comb begin
    queue_pop_count = PairCountW'(take[0] && queue_valid[0])
        + PairCountW'(take[1] && queue_valid[1]);
    incoming_used = take_count - queue_pop_count;
    incoming_push = '0;
    incoming_push_count = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (dec_in.valid[lane] && PairCountW'(lane) >= incoming_used) begin
        incoming_push[incoming_push_count[0]] = dec_in.dec[lane];
        incoming_push_count = incoming_push_count + 1'b1;
      end
    end

    queue_pop = '0;
    queue_pop[queue_read_bank] = queue_pop_count != '0;
    queue_pop[!queue_read_bank] = queue_pop_count == 2'd2;
    queue_push = '0;
    queue_push_data = '0;
    queue_push[queue_write_bank] = incoming_push_count != '0;
    queue_push_data[queue_write_bank] = incoming_push[0];
    queue_push[!queue_write_bank] = incoming_push_count == 2'd2;
    queue_push_data[!queue_write_bank] = incoming_push[1];
  end

  // Toggle the queue banks
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_read_bank  <= 1'b0;
      queue_write_bank <= 1'b0;
    end else begin
      queue_read_bank  <= queue_read_bank ^ queue_pop_count[0];
      queue_write_bank <= queue_write_bank ^ incoming_push_count[0];
    end
  end

  // Return credits a cycle later
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dec_in.release_count <= '0;
    end else begin
      dec_in.release_count <= take_count;
    end
  end

  // Register the retires
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      retire_tag_valid   <= '0;
      retire_fault_valid <= '0;
      retire_line_valid  <= 1'b0;
    end else begin
      retire_tag_valid   <= retire.tag_valid;
      retire_fault_valid <= retire.fault_valid;
      retire_line_valid  <= retire.line_valid;
    end
  end

  always_ff @(posedge clk) begin
    retire_tag   <= retire.tag;
    retire_fault <= retire.fault;
    retire_line  <= retire.line;
  end

  // Split frees by parity
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tag_even_free[lane] = retire_tag_valid[lane] && !retire_tag[lane][0];
      tag_odd_free[lane] = retire_tag_valid[lane] && retire_tag[lane][0];
      tag_free_index[lane] = retire_tag[lane][TagW-1:1];
      fault_even_free[lane] = retire_fault_valid[lane] && !retire_fault[lane][0];
      fault_odd_free[lane] = retire_fault_valid[lane] && retire_fault[lane][0];
      fault_free_index[lane] = retire_fault[lane][FaultW-1:1];
    end
  end

  // Keep free tags by parity
  arn_tracker_free_list #(
      .Depth(TagListDepth),
      .Heads(1),
      .Frees(2)
  ) tag_even_list (
      .clk(clk),
      .rst_n(rst_n),
      .head_count(tag_even_head_count),
      .head_index(tag_even_head),
      .take_count(tag_even_take),
      .free_valid(tag_even_free),
      .free_index(tag_free_index)
  );

  arn_tracker_free_list #(
      .Depth(TagListDepth),
      .Heads(1),
      .Frees(2)
  ) tag_odd_list (
      .clk(clk),
      .rst_n(rst_n),
      .head_count(tag_odd_head_count),
      .head_index(tag_odd_head),
      .take_count(tag_odd_take),
      .free_valid(tag_odd_free),
      .free_index(tag_free_index)
  );

  // Keep free lines
  arn_tracker_free_list #(
      .Depth(NumReadLines),
      .Heads(LineHeads),
      .Frees(1)
  ) line_list (
      .clk(clk),
      .rst_n(rst_n),
      .head_count(line_head_count),
      .head_index(line_head),
      .take_count(line_take_count),
      .free_valid(retire_line_valid),
      .free_index(retire_line)
  );

  // Keep fault slots by parity
  arn_tracker_free_list #(
      .Depth(FaultListDepth),
      .Heads(1),
      .Frees(2)
  ) fault_even_list (
      .clk(clk),
      .rst_n(rst_n),
      .head_count(fault_even_head_count),
      .head_index(fault_even_head),
      .take_count(fault_even_take),
      .free_valid(fault_even_free),
      .free_index(fault_free_index)
  );

  arn_tracker_free_list #(
      .Depth(FaultListDepth),
      .Heads(1),
      .Frees(2)
  ) fault_odd_list (
      .clk(clk),
      .rst_n(rst_n),
      .head_count(fault_odd_head_count),
      .head_index(fault_odd_head),
      .take_count(fault_odd_take),
      .free_valid(fault_odd_free),
      .free_index(fault_free_index)
  );

  // Build the records
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      line_set_t lines;
      lines = '0;
      for (int line = 0; line < MAX_LINES; line++) begin
        if (line < int'(need_lines[lane])) begin
          lines[line] = lane_line[lane][line];
        end
      end
      alloc_record[lane].fault = !candidate[lane].permit;
      alloc_record[lane].index = need_tag[lane] ? IndexW'(lane_tag[lane])
                                                : IndexW'(lane_fault[lane]);
      alloc_record[lane].ordered = !candidate[lane].req.unordered;
      alloc_record[lane].source_id = candidate[lane].req.source;
      alloc_record[lane].stream = candidate[lane].req.stream;
      alloc_record[lane].rtag = candidate[lane].req.rtag;
      alloc_record[lane].opcode = candidate[lane].req.opcode;
      alloc_record[lane].epoch = candidate[lane].epoch;
      alloc_record[lane].regulator = candidate[lane].permit ? candidate[lane].regulator : '0;
      alloc_record[lane].line = lines;

      // Give denials and refusals their final status
      if (candidate[lane].permit) begin
        alloc_record[lane].status = ST_OK;
        alloc_record[lane].reason = RSN_NONE;
        alloc_record[lane].dcount = DCOUNT_W'(need_lines[lane]);
      end else if (candidate[lane].req.opcode == OP_READ
                   && candidate[lane].req.malformed == RSN_NONE
                   && candidate[lane].reason != RSN_RATE) begin
        alloc_record[lane].status = ST_POISON;
        alloc_record[lane].reason = candidate[lane].reason;
        alloc_record[lane].dcount = candidate[lane].req.lines;
      end else begin
        alloc_record[lane].status = ST_FAULT;
        alloc_record[lane].reason = candidate[lane].reason;
        alloc_record[lane].dcount = '0;
      end
      issue_record[lane].permit = candidate[lane].permit;
      issue_record[lane].tag = candidate[lane].permit ? lane_tag[lane] : '0;
      issue_record[lane].req = candidate[lane].req;
    end

    record_in.alloc_valid = take;
    record_in.alloc = alloc_record;
    record_in.issue_valid = '0;
    record_in.issue = '0;
    if (take[0] && needs_issue[0]) begin
      record_in.issue_valid[0] = 1'b1;
      record_in.issue[0] = issue_record[0];
      if (take[1] && needs_issue[1]) begin
        record_in.issue_valid[1] = 1'b1;
        record_in.issue[1] = issue_record[1];
      end
    end else if (take[1] && needs_issue[1]) begin
      record_in.issue_valid[0] = 1'b1;
      record_in.issue[0] = issue_record[1];
    end
  end

  // Advance the alloc and issue records together, because a done must not reach the merger
  // ahead of its alloc record.
  assign record_advance = alloc.ready && (issue.ready || (record_out.issue_valid == '0));

  arn_tracker_out_stage #(
      .Width($bits(out_record_t))
  ) out_stage (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(take[0]),
      .in_data(record_in),
      .in_room(out_room),
      .out_valid(record_out_valid),
      .out_data(record_out),
      .out_ready(record_advance)
  );

  // Drive the record interfaces
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      alloc.valid[lane] = record_out_valid && record_advance && record_out.alloc_valid[lane];
      alloc.fault[lane] = record_out.alloc[lane].fault;
      alloc.index[lane] = record_out.alloc[lane].index;
      alloc.ordered[lane] = record_out.alloc[lane].ordered;
      alloc.source_id[lane] = record_out.alloc[lane].source_id;
      alloc.stream[lane] = record_out.alloc[lane].stream;
      alloc.rtag[lane] = record_out.alloc[lane].rtag;
      alloc.opcode[lane] = record_out.alloc[lane].opcode;
      alloc.status[lane] = record_out.alloc[lane].status;
      alloc.reason[lane] = record_out.alloc[lane].reason;
      alloc.dcount[lane] = record_out.alloc[lane].dcount;
      alloc.epoch[lane] = record_out.alloc[lane].epoch;
      alloc.regulator[lane] = record_out.alloc[lane].regulator;
      alloc.line[lane] = record_out.alloc[lane].line;

      issue.valid[lane] = record_out_valid && record_advance && record_out.issue_valid[lane];
      issue.permit[lane] = record_out.issue[lane].permit;
      issue.tag[lane] = record_out.issue[lane].tag;
      issue.req[lane] = record_out.issue[lane].req;
    end
  end

  // Set expected tag responses
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic straddle;
      straddle = candidate[lane].req.straddle;
      state_alloc_valid[lane] = take[lane] && need_tag[lane];
      state_r_bursts[lane] = '0;
      state_b_count[lane] = '0;
      state_has_lines[lane] = need_lines[lane] != '0;
      case (candidate[lane].req.opcode)
        OP_READ: state_r_bursts[lane] = straddle ? RspCountW'(2) : RspCountW'(1);
        OP_WRITE: state_b_count[lane] = straddle ? RspCountW'(2) : RspCountW'(1);
        OP_ATOMIC_STORE: state_b_count[lane] = RspCountW'(1);
        OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: begin
          state_r_bursts[lane] = RspCountW'(1);
          state_b_count[lane]  = RspCountW'(1);
        end
        default: ;
      endcase
    end
  end

  arn_tracker_tag_state #(
      .NumTags(NumTags),
      .NumReadLines(NumReadLines)
  ) tag_state (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(state_alloc_valid),
      .alloc_tag(lane_tag),
      .alloc_r_bursts(state_r_bursts),
      .alloc_b_count(state_b_count),
      .alloc_has_lines(state_has_lines),
      .alloc_line(lane_line),
      .fabric_rsp(fabric_rsp),
      .done(done)
  );

  // Count requests per epoch
  always_comb begin
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      epoch_count_next[e] = epoch_count[e];
      for (int lane = 0; lane < 2; lane++) begin
        if (epoch.count_valid[lane] && epoch.count_epoch == EPOCH_W'(e)) begin
          epoch_count_next[e] = epoch_count_next[e] + 1'b1;
        end
        if (epoch.uncount_valid[lane] && epoch.uncount_epoch[lane] == EPOCH_W'(e)) begin
          epoch_count_next[e] = epoch_count_next[e] - 1'b1;
        end
      end
    end
  end

  // Register counts and busy flags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      epoch_count <= '0;
      epoch.busy  <= '0;
    end else begin
      epoch_count <= epoch_count_next;
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        epoch.busy[e] <= epoch_count_next[e] != '0;
      end
    end
  end

endmodule
