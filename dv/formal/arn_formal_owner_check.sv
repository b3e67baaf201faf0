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

  logic [1:0] tag_taken;
  logic [1:0] fault_taken;
  logic [Takers-1:0] line_taken;
  logic [1:0] tag_take_legal;
  logic [1:0] tag_free_legal;
  logic tag_takes_distinct;
  logic tag_frees_distinct;
  logic [1:0] fault_take_legal;
  logic [1:0] fault_free_legal;
  logic fault_takes_distinct;
  logic fault_frees_distinct;
  logic [Takers-1:0] line_take_legal;
  logic line_free_legal;
  logic lines_distinct;

  // Decode the takers of one cycle
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      tag_taken[lane]   = alloc_valid[lane] && !alloc_fault[lane];
      fault_taken[lane] = alloc_valid[lane] && alloc_fault[lane];
      for (int line = 0; line < MAX_LINES; line++) begin
        line_taken[lane*MAX_LINES+line] = tag_taken[lane] && returns_data(alloc_opcode[lane]) &&
            DCOUNT_W'(line) < alloc_dcount[lane];
      end
    end
  end

  // Track the owners
  arn_owner_track #(
      .Entries(NumTags),
      .Takes  (2),
      .Frees  (2),
      .TakeW  (IndexW)
  ) tag_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(tag_taken),
      .take_index(alloc_index),
      .free_valid(retire_tag_valid),
      .free_index(retire_tag),
      .owned(),
      .take_legal(tag_take_legal),
      .free_legal(tag_free_legal),
      .takes_distinct(tag_takes_distinct),
      .frees_distinct(tag_frees_distinct)
  );

  arn_owner_track #(
      .Entries(NumFaultSlots),
      .Takes  (2),
      .Frees  (2),
      .TakeW  (IndexW)
  ) fault_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(fault_taken),
      .take_index(alloc_index),
      .free_valid(retire_fault_valid),
      .free_index(retire_fault),
      .owned(),
      .take_legal(fault_take_legal),
      .free_legal(fault_free_legal),
      .takes_distinct(fault_takes_distinct),
      .frees_distinct(fault_frees_distinct)
  );

  arn_owner_track #(
      .Entries(NumReadLines),
      .Takes  (Takers),
      .Frees  (1)
  ) line_track (
      .clk(clk),
      .rst_n(rst_n),
      .take_valid(line_taken),
      .take_index(alloc_line),
      .free_valid(retire_line_valid),
      .free_index(retire_line),
      .owned(),
      .take_legal(line_take_legal),
      .free_legal(line_free_legal),
      .takes_distinct(lines_distinct),
      .frees_distinct()
  );

  // One owner at a time
  always_comb begin
    if (rst_n) begin
      for (int lane = 0; lane < 2; lane++) begin
        assert (tag_take_legal[lane]);
        assert (fault_take_legal[lane]);
        assert (tag_free_legal[lane]);
        assert (fault_free_legal[lane]);
      end
      assert (tag_takes_distinct);
      assert (fault_takes_distinct);
      assert (tag_frees_distinct);
      assert (fault_frees_distinct);
      for (int taker = 0; taker < Takers; taker++) begin
        assert (line_take_legal[taker]);
      end
      assert (lines_distinct);
      assert (line_free_legal);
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
