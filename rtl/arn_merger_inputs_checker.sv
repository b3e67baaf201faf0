// Response merger input rules

// Turn every rule into an assumption for the merger proof, which then assumes the same rules
// that simulation checks.
`ifdef ARN_FORMAL_MERGER
`define ARN_MERGER_RULE(ante, cons, msg) \
  always_comb if (rst_n && (ante)) assume (cons);
`else
`define ARN_MERGER_RULE(ante, cons, msg) \
  assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons)) else $error msg;
`endif

module arn_merger_inputs_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    // The AR or AW of a tag is valid two cycles after its allocation, and AXI5 answers it no
    // earlier than the cycle after its handshake. No register between R or B and done is assumed.
    parameter int unsigned MinDoneLatency = 3,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    // Allocations, lane 0 older
    input logic [1:0] alloc_valid,
    input logic alloc_ready,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input opcode_e [1:0] alloc_opcode,
    input status_e [1:0] alloc_status,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,

    // Completed tags
    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,
    input status_e [1:0] done_status,

    // Retired slots
    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault
);

  // Track owned and done slots
  logic [NumTags-1:0] tag_owned;
  logic [NumTags-1:0] tag_done;
  logic [NumFaultSlots-1:0] fault_owned;
  logic [1:0] slot_owned;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owned <= '0;
      tag_done <= '0;
      fault_owned <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_tag_valid[lane]) begin
          tag_owned[retire_tag[lane]] <= 1'b0;
          tag_done[retire_tag[lane]] <= 1'b0;
        end
        if (retire_fault_valid[lane]) begin
          fault_owned[retire_fault[lane]] <= 1'b0;
        end
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (alloc_valid[lane] && !alloc_fault[lane]) begin
          tag_owned[TagW'(alloc_index[lane])] <= 1'b1;
        end
        if (alloc_valid[lane] && alloc_fault[lane]) begin
          fault_owned[FaultW'(alloc_index[lane])] <= 1'b1;
        end
        if (done_valid[lane]) begin
          tag_done[done_tag[lane]] <= 1'b1;
        end
      end
    end
  end

  // Remember recent tag allocations
  localparam int unsigned RecentCycles = MinDoneLatency - 1;

  logic [RecentCycles-1:0][1:0] recent_valid;
  logic [RecentCycles-1:0][1:0][TagW-1:0] recent_tag;
  logic [1:0] done_early;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      recent_valid <= '0;
    end else begin
      recent_valid[0] <= alloc_valid & ~alloc_fault;
      for (int age = 1; age < RecentCycles; age++) begin
        recent_valid[age] <= recent_valid[age-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      recent_tag[0][lane] <= TagW'(alloc_index[lane]);
    end
    for (int age = 1; age < RecentCycles; age++) begin
      recent_tag[age] <= recent_tag[age-1];
    end
  end

  // Flag early dones
  always_comb begin
    done_early = '0;
    for (int lane = 0; lane < 2; lane++) begin
      for (int age = 0; age < RecentCycles; age++) begin
        for (int alloc_lane = 0; alloc_lane < 2; alloc_lane++) begin
          if (recent_valid[age][alloc_lane] && recent_tag[age][alloc_lane] == done_tag[lane]) begin
            done_early[lane] = 1'b1;
          end
        end
      end
    end
  end

  // Look up slot ownership
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      slot_owned[lane] = alloc_fault[lane] ? fault_owned[FaultW'(alloc_index[lane])]
                                           : tag_owned[TagW'(alloc_index[lane])];
    end
  end

  // Require lane order and ready
  `ARN_MERGER_RULE(alloc_valid[1], alloc_valid[0],
                   ("arn_merger_inputs: allocation in lane 1 without lane 0"))
  `ARN_MERGER_RULE(alloc_valid != '0, alloc_ready,
                   ("arn_merger_inputs: allocation while the merger is not ready"))

  // Require opposite slot parity
  `ARN_MERGER_RULE(alloc_valid == 2'b11, alloc_index[0][0] != alloc_index[1][0],
                   ("arn_merger_inputs: two slots of one parity allocated in one cycle"))

  for (genvar lane = 0; lane < 2; lane++) begin : g_alloc
    // Require free slots in range
    `ARN_MERGER_RULE(alloc_valid[lane], !slot_owned[lane],
                     ("arn_merger_inputs: slot %0d (fault %0d) allocated again before it retired",
                      alloc_index[lane], alloc_fault[lane]))
    `ARN_MERGER_RULE(alloc_valid[lane],
                     32'(alloc_index[lane]) < (alloc_fault[lane] ? NumFaultSlots : NumTags),
                     ("arn_merger_inputs: slot index %0d out of range", alloc_index[lane]))

    // Forbid NOP allocations
    `ARN_MERGER_RULE(alloc_valid[lane], alloc_opcode[lane] != OP_NOP,
                     ("arn_merger_inputs: allocation with opcode NOP"))

    // Check allocation status and count
    `ARN_MERGER_RULE(alloc_valid[lane] && !alloc_fault[lane], alloc_status[lane] == ST_OK,
                     ("arn_merger_inputs: tag allocated with a final status"))
    `ARN_MERGER_RULE(alloc_valid[lane] && alloc_fault[lane],
                     alloc_status[lane] == ST_POISON || alloc_status[lane] == ST_FAULT,
                     ("arn_merger_inputs: fault slot allocated with status %0d",
                      alloc_status[lane]))
    `ARN_MERGER_RULE(alloc_valid[lane] && alloc_status[lane] == ST_FAULT,
                     alloc_dcount[lane] == '0,
                     ("arn_merger_inputs: FAULT allocated with data flits"))

    // Check each done
    `ARN_MERGER_RULE(done_valid[lane], tag_owned[done_tag[lane]] && !tag_done[done_tag[lane]],
                     ("arn_merger_inputs: done for tag %0d that is not in flight",
                      done_tag[lane]))
    `ARN_MERGER_RULE(done_valid[lane], !done_early[lane],
                     ("arn_merger_inputs: done for tag %0d within %0d cycles of its allocation",
                      done_tag[lane], MinDoneLatency - 1))
    `ARN_MERGER_RULE(done_valid[lane],
                     done_status[lane] == ST_OK || done_status[lane] == ST_FABRIC_ERROR,
                     ("arn_merger_inputs: done with status %0d", done_status[lane]))
  end

  // Require done lane order
  `ARN_MERGER_RULE(done_valid[1], done_valid[0],
                   ("arn_merger_inputs: done in lane 1 without lane 0"))
  `ARN_MERGER_RULE(done_valid == 2'b11, done_tag[0] != done_tag[1],
                   ("arn_merger_inputs: one tag done twice in a cycle"))

endmodule

`undef ARN_MERGER_RULE

`ifndef ARN_FORMAL_MERGER
bind arn_req_tracker arn_merger_inputs_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots)
) merger_inputs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc.valid),
    .alloc_ready(alloc.ready),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .alloc_opcode(alloc.opcode),
    .alloc_status(alloc.status),
    .alloc_dcount(alloc.dcount),
    .done_valid(done.valid),
    .done_tag(done.tag),
    .done_status(done.status),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag),
    .retire_fault_valid(retire.fault_valid),
    .retire_fault(retire.fault)
);
`endif
