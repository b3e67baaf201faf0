// Port invariant checker

module arn_port_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW,
    localparam int unsigned OutstandingW = $clog2(NumTags + NumFaultSlots + 64) + 1
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] decision_valid,
    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic arvalid,
    input logic arready,
    input logic [TagW-1:0] arid,
    input logic awvalid,
    input logic awready,
    input logic [TagW-1:0] awid
);

  logic [NumTags-1:0] tag_owned;
  logic [NumFaultSlots-1:0] fault_owned;
  logic [OutstandingW-1:0] outstanding;
  logic [1:0] decided;
  logic [1:0] retired;

  assign decided = 2'(decision_valid[0]) + 2'(decision_valid[1]);
  assign retired = 2'(retire_tag_valid[0]) + 2'(retire_tag_valid[1]) +
      2'(retire_fault_valid[0]) + 2'(retire_fault_valid[1]);

  // Track owners of tags and fault slots
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tag_owned   <= '0;
      fault_owned <= '0;
      outstanding <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        if (retire_tag_valid[lane]) begin
          tag_owned[retire_tag[lane]] <= 1'b0;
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
      end
      outstanding <= outstanding + OutstandingW'(decided) - OutstandingW'(retired);
    end
  end

  // One owner per tag and fault slot
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_valid[lane] && !alloc_fault[lane]) |-> !tag_owned[TagW'(alloc_index[lane])])
    else $error("arn_port: tag allocated while still owned");

    assert property (@(posedge clk) disable iff (!rst_n)
        (alloc_valid[lane] && alloc_fault[lane]) |-> !fault_owned[FaultW'(alloc_index[lane])])
    else $error("arn_port: fault slot allocated while still owned");

    assert property (@(posedge clk) disable iff (!rst_n)
        retire_tag_valid[lane] |-> tag_owned[retire_tag[lane]])
    else $error("arn_port: response for a tag that is not outstanding");

    assert property (@(posedge clk) disable iff (!rst_n)
        retire_fault_valid[lane] |-> fault_owned[retire_fault[lane]])
    else $error("arn_port: response for a fault slot that is not outstanding");
  end

  // Only permitted requests reach AXI, because only they own tags
  assert property (@(posedge clk) disable iff (!rst_n) (arvalid && arready) |-> tag_owned[arid])
  else $error("arn_port: AR for a tag no permitted request owns");

  assert property (@(posedge clk) disable iff (!rst_n) (awvalid && awready) |-> tag_owned[awid])
  else $error("arn_port: AW for a tag no permitted request owns");

  // Never more responses than accepted requests
  assert property (@(posedge clk) disable iff (!rst_n)
      OutstandingW'(retired) <= outstanding + OutstandingW'(decided))
  else $error("arn_port: more responses than accepted requests");

endmodule

bind arn_port arn_port_checker #(
    .NumTags(NumTags),
    .NumFaultSlots(NumFaultSlots)
) port_checker (
    .clk(clk),
    .rst_n(rst_n),
    .decision_valid(decision.valid),
    .alloc_valid(alloc.valid),
    .alloc_fault(alloc.fault),
    .alloc_index(alloc.index),
    .retire_tag_valid(retire.tag_valid),
    .retire_tag(retire.tag),
    .retire_fault_valid(retire.fault_valid),
    .retire_fault(retire.fault),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid)
);
