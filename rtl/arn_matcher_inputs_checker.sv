// Range matcher input rules

module arn_matcher_inputs_checker
  import arn_pkg::*;
#(
    parameter  int unsigned NumRegions = NUM_REGIONS,
    localparam int unsigned NumGroups  = resolve_groups(NumRegions),
    localparam int unsigned GroupSize  = resolve_group_size(NumRegions),
    localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions)
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] req_valid,
    input req_t [1:0] req,
    input region_t [NumRegions-1:0] region,
    input logic [NumGroups-1:0][GroupPairs-1:0] order_stage1,
    input logic [NumRegions-1:0][PRIORITY_W-1:0] priority_stage1
);

  logic [NumRegions-1:0][PRIORITY_W-1:0] level;
  logic [NumGroups-1:0][GroupPairs-1:0] order;
  logic [1:0][ADDR_W-1:0] first_byte;
  logic [1:0][ADDR_W-1:0] last_byte;

  // Order the regions of each group. On equal levels the lower index is ahead.
  always_comb begin
    order = '0;
    for (int r = 0; r < NumRegions; r++) begin
      level[r] = region[r].priority_level;
    end
    for (int g = 0; g < NumGroups; g++) begin
      for (int j = 1; j < GroupSize; j++) begin
        for (int i = 0; i < j; i++) begin
          if (g * GroupSize + j < NumRegions) begin
            order[g][resolve_pair(i, j, GroupSize)] = level[g*GroupSize+i] >= level[g*GroupSize+j];
          end
        end
      end
    end
  end

  // Place each request window
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic [LEN_W-1:0] length;
      length = (req[lane].length == '0) ? LEN_W'(1) : req[lane].length;
      first_byte[lane] = req[lane].addr;
      if (req[lane].opcode == OP_ATOMIC_COMPARE) begin
        first_byte[lane] = req[lane].addr & ~ADDR_W'(length - 1'b1);
      end
      last_byte[lane] = first_byte[lane] + ADDR_W'(length) - 1'b1;
    end
  end

  // Resolve stage priority copies
  assert property (@(posedge clk) rst_n |=> priority_stage1 == $past(level))
  else $error("arn_matcher_inputs: priority copy is not the last cycle's table");

  assert property (@(posedge clk) rst_n |=> order_stage1 == $past(order))
  else $error("arn_matcher_inputs: group order is not the last cycle's table");

  // Unpacker reasons and geometry
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> req[lane].malformed inside {RSN_NONE, RSN_OPCODE, RSN_LENGTH,
                                                        RSN_ALIGN, RSN_DCOUNT})
    else $error("arn_matcher_inputs: lane %0d malformed reason out of range", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] && req[lane].malformed == RSN_NONE |->
        req[lane].opcode inside {OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                                 OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE})
    else
      $error(
          "arn_matcher_inputs: lane %0d well-formed request with opcode %0d", lane, req[lane].opcode
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] && req[lane].malformed == RSN_NONE |->
        last_byte[lane] >= first_byte[lane]
        && req[lane].start_page == first_byte[lane][ADDR_W-1:PAGE_OFFSET_W]
        && req[lane].straddle == (first_byte[lane][ADDR_W-1:PAGE_OFFSET_W]
                                  != last_byte[lane][ADDR_W-1:PAGE_OFFSET_W]))
    else $error("arn_matcher_inputs: lane %0d pages differ from the request window", lane);
  end

endmodule

bind arn_port arn_matcher_inputs_checker #(
    .NumRegions(NumRegions)
) matcher_inputs_checker (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(request.valid),
    .req(request.req),
    .region(table_in.region),
    .order_stage1(table_in.order_stage1),
    .priority_stage1(table_in.priority_stage1)
);
