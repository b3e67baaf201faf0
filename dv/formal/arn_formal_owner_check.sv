// Owners of the port's tags, fault slots and read lines

module arn_formal_owner_check
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input opcode_e [1:0] alloc_opcode,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,
    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault
);

  localparam int unsigned Takers = 2 * MAX_LINES;

  logic [NumTags-1:0] tag_owned;
  logic [NumFaultSlots-1:0] fault_owned;
  logic [NumReadLines-1:0] line_owned;
  logic [1:0] tag_taken;
  logic [1:0] fault_taken;
  logic [Takers-1:0] line_taken;
  logic [Takers-1:0][LineIdxW-1:0] line_index;
  logic lines_distinct;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tag_taken[lane]   = alloc_valid[lane] && !alloc_fault[lane];
      fault_taken[lane] = alloc_valid[lane] && alloc_fault[lane];
      for (int line = 0; line < MAX_LINES; line++) begin
        line_taken[lane*MAX_LINES+line] = tag_taken[lane] && returns_data(alloc_opcode[lane]) &&
            DCOUNT_W'(line) < alloc_dcount[lane];
        line_index[lane*MAX_LINES+line] = alloc_line[lane][line];
      end
    end

    // Read lines of one cycle differ from each other
    lines_distinct = 1'b1;
    for (int first = 0; first < Takers; first++) begin
      for (int second = first + 1; second < Takers; second++) begin
        if (line_taken[first] && line_taken[second]
            && line_index[first] == line_index[second]) begin
          lines_distinct = 1'b0;
        end
      end
    end
  end

  // Free on retire, then take on allocation
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owned   <= '0;
      fault_owned <= '0;
      line_owned  <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_tag_valid[lane]) begin
          tag_owned[retire_tag[lane]] <= 1'b0;
        end
        if (retire_fault_valid[lane]) begin
          fault_owned[retire_fault[lane]] <= 1'b0;
        end
      end
      if (retire_line_valid) begin
        line_owned[retire_line] <= 1'b0;
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (tag_taken[lane]) begin
          tag_owned[TagW'(alloc_index[lane])] <= 1'b1;
        end
        if (fault_taken[lane]) begin
          fault_owned[FaultW'(alloc_index[lane])] <= 1'b1;
        end
      end
      for (int taker = 0; taker < Takers; taker++) begin
        if (line_taken[taker]) begin
          line_owned[line_index[taker]] <= 1'b1;
        end
      end
    end
  end

  // One owner at a time
  always_comb begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        assert (!tag_taken[lane] || !tag_owned[TagW'(alloc_index[lane])]);
        assert (!fault_taken[lane] || !fault_owned[FaultW'(alloc_index[lane])]);
        assert (!retire_tag_valid[lane] || tag_owned[retire_tag[lane]]);
        assert (!retire_fault_valid[lane] || fault_owned[retire_fault[lane]]);
      end
      assert (!(tag_taken[0] && tag_taken[1] && alloc_index[0] == alloc_index[1]));
      assert (!(fault_taken[0] && fault_taken[1] && alloc_index[0] == alloc_index[1]));
      assert (!(retire_tag_valid[0] && retire_tag_valid[1] && retire_tag[0] == retire_tag[1]));
      assert (!(retire_fault_valid[0] && retire_fault_valid[1]
          && retire_fault[0] == retire_fault[1]));
      for (int taker = 0; taker < Takers; taker++) begin
        assert (!line_taken[taker] || !line_owned[line_index[taker]]);
      end
      assert (lines_distinct);
      assert (!retire_line_valid || line_owned[retire_line]);
    end
  end

endmodule

bind arn_port arn_formal_owner_check #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots),
    .NumReadLines(NumReadLines)
) formal_owner_check (
    .clk(clk),
    .rst_n(rst_n),
    .alloc_valid(alloc.valid),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .alloc_opcode(alloc.opcode),
    .alloc_dcount(alloc.dcount),
    .alloc_line(alloc.line),
    .retire_line_valid(retire.line_valid),
    .retire_line(retire.line),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag),
    .retire_fault_valid(retire.fault_valid),
    .retire_fault(retire.fault)
);
