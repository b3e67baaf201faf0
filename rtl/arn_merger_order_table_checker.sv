// Order-list table checker

module arn_merger_order_table_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned SlotW = 11,
    parameter int unsigned EntryW = 6,
    localparam int unsigned SetW = (NumOrderSets > 1) ? $clog2(NumOrderSets) : 1,
    localparam int unsigned WayW = (NumOrderWays > 1) ? $clog2(NumOrderWays) : 1,
    localparam int unsigned KeyW = SRC_W + STREAM_W
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0][SetW-1:0] read_set,
    input logic [1:0] alloc_valid,
    input logic [1:0][SlotW-1:0] alloc_slot,
    input logic [1:0][KeyW-1:0] key,
    input logic [1:0][SetW-1:0] set,
    input logic [1:0] listed,
    input logic [1:0][EntryW-1:0] alloc_entry,
    input logic [1:0][NumOrderWays-1:0] row_valid,
    input logic [1:0][NumOrderWays-1:0][KeyW-1:0] row_key,
    input logic [1:0][NumOrderWays-1:0][SlotW-1:0] row_tail
);

  // Shadow ways, written at decision
  logic [KeyW-1:0] shadow_key[NumOrderSets][NumOrderWays];
  logic [SlotW-1:0] shadow_tail[NumOrderSets][NumOrderWays];
  logic [1:0][NumOrderWays-1:0][KeyW-1:0] expected_key;
  logic [1:0][NumOrderWays-1:0][SlotW-1:0] expected_tail;

  // Record each decision
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (listed[lane] && !alloc_entry[lane][EntryW-1]) begin
        shadow_key[set[lane]][WayW'(alloc_entry[lane])]  <= key[lane];
        shadow_tail[set[lane]][WayW'(alloc_entry[lane])] <= alloc_slot[lane];
      end
    end
  end

  // Read the expected rows
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      for (int way = 0; way < NumOrderWays; way++) begin
        expected_key[lane][way]  = shadow_key[set[lane]][way];
        expected_tail[lane][way] = shadow_tail[set[lane]][way];
      end
    end
  end

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // Check the row set
    assert property (@(posedge clk) disable iff (!rst_n)
        alloc_valid[lane] |-> (set[lane] == $past(read_set[lane])))
    else $error("arn_merger_order_table: lane %0d looked up a row read for another set", lane);

    // Check rows against decisions
    for (genvar way = 0; way < NumOrderWays; way++) begin : g_way
      assert property (@(posedge clk) disable iff (!rst_n)
          (alloc_valid[lane] && row_valid[lane][way])
          |-> (row_key[lane][way] == expected_key[lane][way]))
      else
        $error(
            "arn_merger_order_table: lane %0d set %0d way %0d key %h, decided %h",
            lane,
            set[lane],
            way,
            row_key[lane][way],
            expected_key[lane][way]
        );

      assert property (@(posedge clk) disable iff (!rst_n)
          (alloc_valid[lane] && row_valid[lane][way])
          |-> (row_tail[lane][way] == expected_tail[lane][way]))
      else
        $error(
            "arn_merger_order_table: lane %0d set %0d way %0d tail %0d, decided %0d",
            lane,
            set[lane],
            way,
            row_tail[lane][way],
            expected_tail[lane][way]
        );
    end
  end

endmodule

bind arn_merger_order_table arn_merger_order_table_checker #(
    .NumOrderSets(NumOrderSets),
    .NumOrderWays(NumOrderWays),
    .SlotW(SlotW),
    .EntryW(EntryW)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .read_set(read_set),
    .alloc_valid(alloc_valid),
    .alloc_slot(alloc_slot),
    .key(key),
    .set(set),
    .listed(listed),
    .alloc_entry(alloc_entry),
    .row_valid(row_valid),
    .row_key(row_key),
    .row_tail(row_tail)
);
