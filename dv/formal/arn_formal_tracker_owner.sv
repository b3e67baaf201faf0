// Owners of the tracker's tags, fault slots and read lines

module arn_formal_tracker_owner
  import arn_pkg::*;
  import arn_formal_tracker_pkg::*;
#(
    parameter int unsigned NumTags = 8,
    parameter int unsigned NumFaultSlots = 8,
    parameter int unsigned NumReadLines = 8,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW,
    localparam int unsigned Checks = 9
) (
    input logic clk,
    input logic rst_n,
    input logic [TagW-1:0] tracked,

    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input opcode_e [1:0] alloc_opcode,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,

    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input logic [1:0][TagW-1:0] issue_tag,
    input req_t [1:0] issue_req,

    input logic r_valid,
    input logic [TagW-1:0] r_tag,
    input logic r_last,
    input logic b_valid,
    input logic [TagW-1:0] b_tag,

    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,

    output logic [Checks-1:0] holds,

    // Owners from the alloc record until retire, and the responses each AXI ID is owed
    output logic [NumTags-1:0] tag_owned,
    output logic [NumTags-1:0] tag_done,
    output logic [NumFaultSlots-1:0] fault_owned,
    output logic [NumReadLines-1:0] line_owned,
    output owed_t [NumTags-1:0] owed_r,
    output owed_t [NumTags-1:0] owed_b,

    output logic response_legal,
    output logic retire_legal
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
  logic [1:0][3:0] lane_holds;
  logic [Takers-1:0] taker_holds;
  logic [1:0] issue_permitted;
  owed_t [1:0] issue_owed_r;
  owed_t [1:0] issue_owed_b;
  logic [1:0] issue_with_alloc;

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

    for (int lane = 0; lane < 2; lane++) begin
      issue_permitted[lane] = issue_valid[lane] && issue_permit[lane];
      issue_owed_r[lane] = read_bursts(issue_req[lane].opcode, issue_req[lane].straddle);
      issue_owed_b[lane] = write_responses(issue_req[lane].opcode, issue_req[lane].straddle);
      issue_with_alloc[lane] = 1'b0;
      for (int slot = 0; slot < 2; slot++) begin
        if (tag_taken[slot] && TagW'(alloc_index[slot]) == issue_tag[lane]) begin
          issue_with_alloc[lane] = 1'b1;
        end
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
      .owned(tag_owned),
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
      .owned(fault_owned),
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
      .owned(line_owned),
      .take_legal(line_take_legal),
      .free_legal(line_free_legal),
      .takes_distinct(lines_distinct),
      .frees_distinct()
  );

  // Mark a tag done until it retires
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

  // Count responses owed from the issue on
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
        if (issue_permitted[lane]) begin
          owed_r[issue_tag[lane]] <= issue_owed_r[lane];
          owed_b[issue_tag[lane]] <= issue_owed_b[lane];
        end
      end
    end
  end

  // Rules of the bridge and the merger
  always_comb begin
    response_legal = (!r_valid || owed_r[r_tag] != '0) && (!b_valid || owed_b[b_tag] != '0);

    retire_legal = &tag_free_legal && &fault_free_legal && tag_frees_distinct
        && fault_frees_distinct && line_free_legal;
    for (int lane = 0; lane < 2; lane++) begin
      if (retire_tag_valid[lane] && !tag_done[retire_tag[lane]]) begin
        retire_legal = 1'b0;
      end
    end
  end

  // Take only what is free, never the same to both lanes
  always_comb begin
    lane_holds  = '1;
    taker_holds = '1;
`ifdef FORMAL_TAG
    for (int lane = 0; lane < 2; lane++) begin
      lane_holds[lane][0] = tag_take_legal[lane];
    end
`endif
`ifdef FORMAL_FAULT
    for (int lane = 0; lane < 2; lane++) begin
      lane_holds[lane][1] = fault_take_legal[lane];
    end
`endif
`ifdef FORMAL_LINE
    for (int taker = 0; taker < Takers; taker++) begin
      taker_holds[taker] = line_take_legal[taker];
    end
`endif

    // Reuse the tracked AXI ID only after every response of its previous request has
    // arrived and left
`ifdef FORMAL_AXI_ID
    for (int lane = 0; lane < 2; lane++) begin
      lane_holds[lane][2] = !(issue_permitted[lane] && issue_tag[lane] == tracked)
          || (issue_with_alloc[lane] && !tag_owned[tracked] && owed_r[tracked] == '0
          && owed_b[tracked] == '0);
      lane_holds[lane][3] = !(done_valid[lane] && done_tag[lane] == tracked)
          || (tag_owned[tracked] && !tag_done[tracked] && owed_r[tracked] == '0
          && owed_b[tracked] == '0);
    end
`endif
  end

  // Gather the checks of the enabled tasks
  always_comb begin
    holds = '1;
    holds[0] = lane_holds[0][0] && lane_holds[1][0];
    holds[2] = lane_holds[0][1] && lane_holds[1][1];
    holds[4] = &taker_holds;
    holds[6] = lane_holds[0][2] && lane_holds[1][2];
    holds[7] = lane_holds[0][3] && lane_holds[1][3];
`ifdef FORMAL_TAG
    holds[1] = tag_takes_distinct;
`endif
`ifdef FORMAL_FAULT
    holds[3] = fault_takes_distinct;
`endif
`ifdef FORMAL_LINE
    holds[5] = lines_distinct;
`endif
`ifdef FORMAL_AXI_ID
    holds[8] = !(done_valid == 2'b11 && done_tag[0] == tracked && done_tag[1] == tracked);
`endif
  end

endmodule
