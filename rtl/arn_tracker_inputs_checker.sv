// Tracker input rules checker

module arn_tracker_inputs_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags)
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

    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag
);

  localparam int unsigned CreditW = $clog2(DqDepth + 1) + 1;
  localparam int unsigned OwedW = 2;

  typedef logic [OwedW-1:0] owed_t;

  logic  [CreditW-1:0] decisions_held;
  logic  [CreditW-1:0] decisions_next;
  owed_t [NumTags-1:0] owed_r;
  owed_t [NumTags-1:0] owed_b;
  logic  [NumTags-1:0] tag_done;

  // A straddling READ or WRITE is split into two bursts with one ID.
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

  // Count held decisions
  assign decisions_next = decisions_held + CreditW'(dec_valid[0]) + CreditW'(dec_valid[1])
      - CreditW'(release_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decisions_held <= '0;
    end else begin
      decisions_held <= decisions_next;
    end
  end

  // Count owed responses per ID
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

  // Track done tags
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_done <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_tag_valid[lane]) begin
          tag_done[retire_tag[lane]] <= 1'b0;
        end
        if (done_valid[lane]) begin
          tag_done[done_tag[lane]] <= 1'b1;
        end
      end
    end
  end

  // Check decision credits. Lane order is checked in arn_req_tracker_checker.
  assert property (@(posedge clk) disable iff (!rst_n) decisions_next <= CreditW'(DqDepth))
  else $error("arn_tracker_inputs: %0d decisions held, over the credits", decisions_next);

  // Check fabric responses
  assert property (@(posedge clk) disable iff (!rst_n) r_valid |-> owed_r[r_tag] != '0)
  else $error("arn_tracker_inputs: R beat for tag %0d, which expects no burst", r_tag);

  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> owed_b[b_tag] != '0)
  else $error("arn_tracker_inputs: B response for tag %0d, which expects none", b_tag);

  // Check that tags retire after done. Ownership of retired tags, fault slots and read lines,
  // and two lanes retiring one index, are checked by arn_port_checker on the same interfaces.
  for (genvar lane = 0; lane < 2; lane++) begin : g_retire
    assert property (@(posedge clk) disable iff (!rst_n)
        retire_tag_valid[lane] |-> tag_done[retire_tag[lane]])
    else $error("arn_tracker_inputs: tag %0d retired before done", retire_tag[lane]);
  end

endmodule

bind arn_port arn_tracker_inputs_checker #(
    .NumTags(NumTags),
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
    .done_valid(done.valid),
    .done_tag(done.tag),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag)
);
