// Tracker input rules checker

module arn_tracker_inputs_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] dec_valid,
    input logic [1:0] release_count,

    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input logic [1:0][TagW-1:0] issue_tag,
    input logic [1:0][OPCODE_W-1:0] issue_opcode,
    input logic [1:0] issue_straddle,

    input logic r_valid,
    input logic [TagW-1:0] r_tag,
    input logic r_last,
    input logic b_valid,
    input logic [TagW-1:0] b_tag,

    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input opcode_e [1:0] alloc_opcode,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,

    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line
);

  localparam int unsigned CreditW = $clog2(DqDepth + 1) + 1;
  localparam int unsigned OwedW = 2;

  typedef logic [OwedW-1:0] owed_t;

  logic [CreditW-1:0] decisions_held;
  logic [CreditW-1:0] decisions_next;
  owed_t [NumTags-1:0] owed_r;
  owed_t [NumTags-1:0] owed_b;
  logic [NumTags-1:0] tag_owned;
  logic [NumTags-1:0] tag_done;
  logic [NumFaultSlots-1:0] fault_owned;
  logic [NumReadLines-1:0] line_owned;

  // A straddling READ or WRITE is split into two bursts with one ID
  function automatic owed_t read_bursts(logic [OPCODE_W-1:0] opcode, logic straddle);
    case (opcode_e'(opcode))
      OP_READ: return straddle ? owed_t'(2) : owed_t'(1);
      OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: return owed_t'(1);
      default: return '0;
    endcase
  endfunction

  function automatic owed_t write_responses(logic [OPCODE_W-1:0] opcode, logic straddle);
    case (opcode_e'(opcode))
      OP_WRITE: return straddle ? owed_t'(2) : owed_t'(1);
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: return owed_t'(1);
      default: return '0;
    endcase
  endfunction

  // Count decisions held by the tracker
  assign decisions_next = decisions_held + CreditW'(dec_valid[0]) + CreditW'(dec_valid[1])
      - CreditW'(release_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decisions_held <= '0;
    end else begin
      decisions_held <= decisions_next;
    end
  end

  // Count the bursts and write responses each AXI ID still expects
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      owed_r <= '0;
      owed_b <= '0;
    end else begin
      if (r_valid && r_last) begin
        owed_r[r_tag] <= owed_r[r_tag] - 1'b1;
      end
      if (b_valid) begin
        owed_b[b_tag] <= owed_b[b_tag] - 1'b1;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (issue_valid[lane] && issue_permit[lane]) begin
          owed_r[issue_tag[lane]] <= read_bursts(issue_opcode[lane], issue_straddle[lane]);
          owed_b[issue_tag[lane]] <= write_responses(issue_opcode[lane], issue_straddle[lane]);
        end
      end
    end
  end

  // Follow owners from the alloc record to retire
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owned   <= '0;
      tag_done    <= '0;
      fault_owned <= '0;
      line_owned  <= '0;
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
      if (retire_line_valid) begin
        line_owned[retire_line] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_valid[lane] && alloc_fault[lane]) begin
          fault_owned[FaultW'(alloc_index[lane])] <= 1'b1;
        end
        if (alloc_valid[lane] && !alloc_fault[lane]) begin
          tag_owned[TagW'(alloc_index[lane])] <= 1'b1;
          for (int line = 0; line < MAX_LINES; line++) begin
            if (returns_data(alloc_opcode[lane]) && DCOUNT_W'(line) < alloc_dcount[lane]) begin
              line_owned[alloc_line[lane][line]] <= 1'b1;
            end
          end
        end
      end
    end
  end

  // Decisions from the range matcher
  assert property (@(posedge clk) disable iff (!rst_n) dec_valid[1] |-> dec_valid[0])
  else $error("arn_tracker_inputs: decision lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) decisions_next <= CreditW'(DqDepth))
  else $error("arn_tracker_inputs: %0d decisions held, over the credits", decisions_next);

  // Fabric responses from the bridge
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> owed_r[r_tag] != '0)
  else $error("arn_tracker_inputs: R beat for tag %0d, which expects no burst", r_tag);

  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> owed_b[b_tag] != '0)
  else $error("arn_tracker_inputs: B response for tag %0d, which expects none", b_tag);

  // Retires from the merger
  for (genvar lane = 0; lane < 2; lane++) begin : g_retire
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_tag_valid[lane] |-> tag_owned[retire_tag[lane]] && tag_done[retire_tag[lane]])
    else $error("arn_tracker_inputs: tag %0d retired before done", retire_tag[lane]);

    assert property (@(posedge clk) disable iff (!rst_n)
        retire_fault_valid[lane] |-> fault_owned[retire_fault[lane]])
    else $error("arn_tracker_inputs: fault slot %0d retired while free", retire_fault[lane]);
  end

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_tag_valid == 2'b11 |-> retire_tag[0] != retire_tag[1])
  else $error("arn_tracker_inputs: tag %0d retired twice in a cycle", retire_tag[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_fault_valid == 2'b11 |-> retire_fault[0] != retire_fault[1])
  else $error("arn_tracker_inputs: fault slot %0d retired twice in a cycle", retire_fault[0]);

  assert property (@(posedge clk) disable iff (!rst_n)
      retire_line_valid |-> line_owned[retire_line])
  else $error("arn_tracker_inputs: read line %0d retired while free", retire_line);

endmodule

bind arn_port arn_tracker_inputs_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots),
    .NumReadLines(NumReadLines),
    .DqDepth(DqDepth)
) tracker_inputs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .dec_valid(decision.valid),
    .release_count(decision.release_count),
    .issue_valid(issue.valid),
    .issue_permit(issue.permit),
    .issue_tag(issue.tag),
    .issue_opcode({issue.req[1].opcode, issue.req[0].opcode}),
    .issue_straddle({issue.req[1].straddle, issue.req[0].straddle}),
    .r_valid(fabric_rsp.r_valid),
    .r_tag(fabric_rsp.r_tag),
    .r_last(fabric_rsp.r_last),
    .b_valid(fabric_rsp.b_valid),
    .b_tag(fabric_rsp.b_tag),
    .alloc_valid(alloc.valid),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .alloc_opcode(alloc.opcode),
    .alloc_dcount(alloc.dcount),
    .alloc_line(alloc.line),
    .done_valid(done.valid),
    .done_tag(done.tag),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag),
    .retire_fault_valid(retire.fault_valid),
    .retire_fault(retire.fault),
    .retire_line_valid(retire.line_valid),
    .retire_line(retire.line)
);
