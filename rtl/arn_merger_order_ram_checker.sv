// Order RAM checker

module arn_merger_order_ram_checker #(
    parameter int unsigned Width = 29,
    parameter int unsigned NumOrderSets = 256,
    parameter int unsigned NumOrderWays = 8,
    localparam int unsigned SetW = (NumOrderSets > 1) ? $clog2(NumOrderSets) : 1,
    localparam int unsigned WayW = (NumOrderWays > 1) ? $clog2(NumOrderWays) : 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] write_enable,
    input logic [1:0][SetW-1:0] write_set,
    input logic [1:0][WayW-1:0] write_way,
    input logic [1:0][Width-1:0] write_data,
    input logic [1:0][NumOrderWays-1:0] way_write,
    input logic [1:0][SetW-1:0] read_set,
    input logic [1:0][NumOrderWays-1:0][Width-1:0] read_data
);

  // Plain memory of the newest value of every way, lane 1 last
  logic [Width-1:0] shadow[NumOrderSets][NumOrderWays];
  logic [NumOrderSets-1:0][NumOrderWays-1:0] shadow_written;
  logic [1:0][NumOrderWays-1:0][Width-1:0] expected;
  logic [1:0][NumOrderWays-1:0] expected_written;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_written <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (write_enable[lane]) begin
          shadow_written[write_set[lane]][write_way[lane]] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (write_enable[lane]) begin
        shadow[write_set[lane]][write_way[lane]] <= write_data[lane];
      end
    end
  end

  // Sample the memory as the read sees it, before this cycle's writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expected_written <= '0;
    end else begin
      for (int port = 0; port < 2; port++) begin
        expected_written[port] <= shadow_written[read_set[port]];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int port = 0; port < 2; port++) begin
      for (int way = 0; way < NumOrderWays; way++) begin
        expected[port][way] <= shadow[read_set[port]][way];
      end
    end
  end

  // Copy writes
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(way_write[lane]))
    else $error("arn_merger_order_ram: write lane %0d writes two ways in one cycle", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        (way_write[lane] != '0) == write_enable[lane])
    else $error("arn_merger_order_ram: write lane %0d enable lost on the way copies", lane);
  end

  // The lane table picks the newest copy of every way
  for (genvar port = 0; port < 2; port++) begin : g_port
    for (genvar way = 0; way < NumOrderWays; way++) begin : g_way
      assert property (@(posedge clk) disable iff (!rst_n)
          expected_written[port][way] |-> (read_data[port][way] == expected[port][way]))
      else
        $error(
            "arn_merger_order_ram: read port %0d way %0d returned %h, last written %h",
            port,
            way,
            read_data[port][way],
            expected[port][way]
        );
    end
  end

endmodule

bind arn_merger_order_ram arn_merger_order_ram_checker #(
    .Width(Width),
    .NumOrderSets(NumOrderSets),
    .NumOrderWays(NumOrderWays)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .write_enable(write_enable),
    .write_set(write_set),
    .write_way(write_way),
    .write_data(write_data),
    .way_write(way_write),
    .read_set(read_set),
    .read_data(read_data)
);
