// Request tracker checker

module arn_req_tracker_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned DqDepth = DQ_DEPTH,
    parameter int unsigned RecordW = 8,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] dec_valid,
    input logic [1:0] release_count,
    input logic [1:0] queue_valid,

    input logic [1:0] take,
    input logic [1:0] need_tag,
    input logic [1:0] need_fault,
    input logic [1:0][TagW-1:0] lane_tag,
    input logic [1:0][FaultW-1:0] lane_fault,

    input logic record_out_valid,
    input logic record_advance,
    input logic [RecordW-1:0] record_out,

    input logic [1:0] alloc_valid,
    input logic alloc_ready,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    input status_e [1:0] alloc_status,

    input logic [1:0] issue_valid,
    input logic issue_ready,

    input logic r_valid,
    input logic [TagW-1:0] r_tag,
    input logic b_valid,
    input logic [TagW-1:0] b_tag,

    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,

    input logic [1:0] state_alloc_valid,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,

    input logic [1:0] count_valid,
    input logic [EPOCH_W-1:0] count_epoch,
    input logic [1:0] uncount_valid,
    input logic [1:0][EPOCH_W-1:0] uncount_epoch,
    input logic [NUM_EPOCHS-1:0] busy
);

  localparam int unsigned CreditW = $clog2(DqDepth + 1) + 1;
  localparam int unsigned MaxOutstanding = DqDepth + NumTags + NumFaultSlots;

  // Shadow ownership
  logic [NumTags-1:0] tag_owned;
  logic [NumTags-1:0] tag_done;
  logic [NumFaultSlots-1:0] fault_owned;
  logic [NumReadLines-1:0] line_owned;
  logic [CreditW-1:0] decisions_held;
  int epoch_outstanding[NUM_EPOCHS];
  int epoch_next[NUM_EPOCHS];

  // Track tags and fault slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owned   <= '0;
      tag_done    <= '0;
      fault_owned <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_tag_valid[lane]) begin
          tag_owned[retire_tag[lane]] <= 1'b0;
          tag_done[retire_tag[lane]]  <= 1'b0;
        end
        if (retire_fault_valid[lane]) begin
          fault_owned[retire_fault[lane]] <= 1'b0;
        end
        if (done_valid[lane]) begin
          tag_done[done_tag[lane]] <= 1'b1;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (take[lane] && need_tag[lane]) begin
          tag_owned[lane_tag[lane]] <= 1'b1;
        end
        if (take[lane] && need_fault[lane]) begin
          fault_owned[lane_fault[lane]] <= 1'b1;
        end
      end
    end
  end

  // Track read lines
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      line_owned <= '0;
    end else begin
      if (retire_line_valid) begin
        line_owned[retire_line] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_valid[lane] && !alloc_fault[lane]) begin
          for (int line = 0; line < MAX_LINES; line++) begin
            if (line < int'(alloc_dcount[lane])) begin
              line_owned[alloc_line[lane][line]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Count held decisions
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decisions_held <= '0;
    end else begin
      decisions_held <= decisions_held + CreditW'(dec_valid[0]) + CreditW'(dec_valid[1])
          - CreditW'(release_count);
    end
  end

  // Count outstanding per epoch
  always_comb begin
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      epoch_next[e] = epoch_outstanding[e];
      for (int lane = 0; lane < 2; lane++) begin
        if (count_valid[lane] && count_epoch == EPOCH_W'(e)) begin
          epoch_next[e] = epoch_next[e] + 1;
        end
        if (uncount_valid[lane] && uncount_epoch[lane] == EPOCH_W'(e)) begin
          epoch_next[e] = epoch_next[e] - 1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int e = 0; e < NUM_EPOCHS; e++) begin
      epoch_outstanding[e] <= rst_n ? epoch_next[e] : 0;
    end
  end

  // Test line sets
  function automatic logic lines_free(logic [MAX_LINES-1:0][LineIdxW-1:0] lines,
                                      logic [DCOUNT_W-1:0] count, logic [NumReadLines-1:0] owned);
    for (int line = 0; line < MAX_LINES; line++) begin
      if (line < int'(count) && owned[lines[line]]) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic logic lines_distinct(logic [1:0] valid, logic [1:0] fault,
                                          logic [1:0][DCOUNT_W-1:0] count,
                                          logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] lines);
    for (int first = 0; first < 2 * MAX_LINES; first++) begin
      for (int second = first + 1; second < 2 * MAX_LINES; second++) begin
        int first_lane = first / MAX_LINES;
        int first_line = first % MAX_LINES;
        int second_lane = second / MAX_LINES;
        int second_line = second % MAX_LINES;
        if (valid[first_lane] && !fault[first_lane] && first_line < int'(count[first_lane])
            && valid[second_lane] && !fault[second_lane]
            && second_line < int'(count[second_lane])
            && lines[first_lane][first_line] == lines[second_lane][second_line]) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // Check lane order
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid[1] |-> dec_valid[0])
  else $error("arn_req_tracker: decision lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) alloc_valid[1] |-> alloc_valid[0])
  else $error("arn_req_tracker: alloc lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) issue_valid[1] |-> issue_valid[0])
  else $error("arn_req_tracker: issue lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) done_valid[1] |-> done_valid[0])
  else $error("arn_req_tracker: done lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) take[1] |-> take[0])
  else $error("arn_req_tracker: intake out of order");

  // Check decision queue credits
  assert property (@(posedge clk) disable iff (!rst_n) decisions_held <= CreditW'(DqDepth))
  else $error("arn_req_tracker: more decisions held than the queue has entries");

  assert property (@(posedge clk) disable iff (!rst_n) queue_valid[1] |-> queue_valid[0])
  else $error("arn_req_tracker: decision queue banks out of step");

  // Check record handshakes
  assert property (@(posedge clk) disable iff (!rst_n) (alloc_valid != '0) |-> alloc_ready)
  else $error("arn_req_tracker: alloc record sent without ready");

  assert property (@(posedge clk) disable iff (!rst_n) (issue_valid != '0) |-> issue_ready)
  else $error("arn_req_tracker: issue record sent without ready");

  assert property (@(posedge clk) disable iff (!rst_n) (issue_valid != '0) |-> (alloc_valid != '0))
  else $error("arn_req_tracker: issue record ahead of its alloc record");

  assert property (@(posedge clk) disable iff (!rst_n)
      (record_out_valid && !record_advance) |=> (record_out_valid && $stable(
      record_out
  )))
  else $error("arn_req_tracker: held record changed");

  // Check exclusive tags
  assert property (@(posedge clk) disable iff (!rst_n)
      (take[0] && need_tag[0]) |-> !tag_owned[lane_tag[0]])
  else $error("arn_req_tracker: tag %0d handed out twice", lane_tag[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      (take[1] && need_tag[1]) |-> !tag_owned[lane_tag[1]])
  else $error("arn_req_tracker: tag %0d handed out twice", lane_tag[1]);

  // Check opposite slot parity
  assert property (@(posedge clk) disable iff (!rst_n)
      (take == 2'b11) |-> ((need_tag[0] ? lane_tag[0][0] : lane_fault[0][0])
      != (need_tag[1] ? lane_tag[1][0] : lane_fault[1][0])))
  else $error("arn_req_tracker: two slots of one parity taken in one cycle");

  assert property (@(posedge clk) disable iff (!rst_n)
      (alloc_valid == 2'b11) |-> (alloc_index[0][0] != alloc_index[1][0]))
  else $error("arn_req_tracker: alloc record pair with slots of one parity");

  // Check exclusive fault slots
  assert property (@(posedge clk) disable iff (!rst_n)
      (take[0] && need_fault[0]) |-> !fault_owned[lane_fault[0]])
  else $error("arn_req_tracker: fault slot %0d handed out twice", lane_fault[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      (take[1] && need_fault[1]) |-> !fault_owned[lane_fault[1]])
  else $error("arn_req_tracker: fault slot %0d handed out twice", lane_fault[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      (take == 2'b11 && need_fault == 2'b11) |-> (lane_fault[0] != lane_fault[1]))
  else $error("arn_req_tracker: one fault slot to both lanes");

  // Check exclusive lines
  assert property (@(posedge clk) disable iff (!rst_n) lines_free(
      alloc_line[0], (alloc_valid[0] && !alloc_fault[0]) ? alloc_dcount[0] : '0, line_owned
  ) && lines_free(
      alloc_line[1], (alloc_valid[1] && !alloc_fault[1]) ? alloc_dcount[1] : '0, line_owned
  ) && lines_distinct(
      alloc_valid, alloc_fault, alloc_dcount, alloc_line
  ))
  else $error("arn_req_tracker: read line handed out twice");

  // Check tag record status
  for (genvar lane = 0; lane < 2; lane++) begin : g_alloc_status
    assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_valid[lane] && !alloc_fault[lane]) |-> (alloc_status[lane] == ST_OK))
    else $error("arn_req_tracker: tag record with a final status");
  end

  // Check retires
  assert property (@(posedge clk) disable iff (!rst_n)
      retire_tag_valid[0] |-> (tag_owned[retire_tag[0]] && tag_done[retire_tag[0]]))
  else $error("arn_req_tracker: tag %0d retired before done", retire_tag[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_tag_valid[1] |-> (tag_owned[retire_tag[1]] && tag_done[retire_tag[1]]))
  else $error("arn_req_tracker: tag %0d retired before done", retire_tag[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fault_valid[0] |-> fault_owned[retire_fault[0]])
  else $error("arn_req_tracker: free fault slot %0d retired", retire_fault[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fault_valid[1] |-> fault_owned[retire_fault[1]])
  else $error("arn_req_tracker: free fault slot %0d retired", retire_fault[1]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_line_valid |-> line_owned[retire_line])
  else $error("arn_req_tracker: free line %0d retired", retire_line);

  // Check responses for live tags
  assert property (@(posedge clk) disable iff (!rst_n)
      r_valid |-> (tag_owned[r_tag] && !tag_done[r_tag]))
  else $error("arn_req_tracker: R beat for idle tag %0d", r_tag);

  assert property (@(posedge clk) disable iff (!rst_n)
      b_valid |-> (tag_owned[b_tag] && !tag_done[b_tag]))
  else $error("arn_req_tracker: B response for idle tag %0d", b_tag);

  // Check no response at allocation
  for (genvar lane = 0; lane < 2; lane++) begin : g_alloc_write
    assert property (@(posedge clk) disable iff (!rst_n)
        state_alloc_valid[lane] |=> !(r_valid && r_tag == $past(
        lane_tag[lane]
    )) && !(b_valid && b_tag == $past(
        lane_tag[lane]
    )))
    else $error("arn_req_tracker: response in the allocation write cycle of its tag");
  end

  // Check done once
  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[0] |-> (tag_owned[done_tag[0]] && !tag_done[done_tag[0]]))
  else $error("arn_req_tracker: done for tag %0d not in flight", done_tag[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      done_valid[1] |-> (tag_owned[done_tag[1]] && !tag_done[done_tag[1]]
      && done_tag[1] != done_tag[0]))
  else $error("arn_req_tracker: done for tag %0d not in flight", done_tag[1]);

  // Check epoch counters
  for (genvar e = 0; e < NUM_EPOCHS; e++) begin : g_epoch
    assert property (@(posedge clk) disable iff (!rst_n)
        epoch_outstanding[e] >= 0 && epoch_outstanding[e] <= int'(MaxOutstanding))
    else $error("arn_req_tracker: epoch %0d count %0d out of range", e, epoch_outstanding[e]);

    assert property (@(posedge clk) disable iff (!rst_n) busy[e] == (epoch_outstanding[e] != 0))
    else $error("arn_req_tracker: busy[%0d] wrong", e);
  end

endmodule

bind arn_req_tracker arn_req_tracker_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots),
    .NumReadLines(NumReadLines),
    .DqDepth(DqDepth),
    .RecordW($bits(record_out))
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid(dec_in.valid),
    .release_count(dec_in.release_count),
    .queue_valid(queue_valid),
    .take(take),
    .need_tag(need_tag),
    .need_fault(need_fault),
    .lane_tag(lane_tag),
    .lane_fault(lane_fault),
    .record_out_valid(record_out_valid),
    .record_advance(record_advance),
    .record_out(record_out),
    .alloc_valid(alloc.valid),
    .alloc_ready(alloc.ready),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .alloc_dcount(alloc.dcount),
    .alloc_line(alloc.line),
    .alloc_status(alloc.status),
    .issue_valid(issue.valid),
    .issue_ready(issue.ready),
    .r_valid(fabric_rsp.r_valid),
    .r_tag(fabric_rsp.r_tag),
    .b_valid(fabric_rsp.b_valid),
    .b_tag(fabric_rsp.b_tag),
    .done_valid(done.valid),
    .done_tag(done.tag),
    .state_alloc_valid(state_alloc_valid),
    .retire_tag_valid(retire_tag_valid),
    .retire_tag(retire_tag),
    .retire_fault_valid(retire_fault_valid),
    .retire_fault(retire_fault),
    .retire_line_valid(retire_line_valid),
    .retire_line(retire_line),
    .count_valid(epoch.count_valid),
    .count_epoch(epoch.count_epoch),
    .uncount_valid(epoch.uncount_valid),
    .uncount_epoch(epoch.uncount_epoch),
    .busy(epoch.busy)
);
