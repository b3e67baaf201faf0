// AXI5 bridge checker

module arn_axi_bridge_checker
  import arn_pkg::*;
#(
    parameter int unsigned TagW = 10,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    parameter int unsigned AwDepth = 16,
    localparam int unsigned WdbCountW = $clog2(WdbDepth + 1),
    localparam int unsigned WdbPtrW = (WdbDepth > 1) ? $clog2(WdbDepth) : 1,
    localparam int unsigned AwCountW = $clog2(AwDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Issued records
    input logic [1:0] issue_valid,
    input logic [1:0] issue_permit,
    input req_t [1:0] issue_req,
    input logic issue_ready,

    // Write data input
    input logic data_valid,
    input logic data_ready,

    // Read address
    input logic arvalid,
    input logic arready,
    input logic [TagW-1:0] arid,
    input logic [AXI_ADDR_W-1:0] araddr,
    input logic [AXI_LEN_W-1:0] arlen,
    input logic [AXI_SIZE_W-1:0] arsize,
    input logic [AXI_BURST_W-1:0] arburst,
    input logic [CACHE_W-1:0] arcache,
    input logic [AXI_PROT_W-1:0] arprot,
    input logic [QOS_W-1:0] arqos,

    // Write address
    input logic awvalid,
    input logic awready,
    input logic [TagW-1:0] awid,
    input logic [AXI_ADDR_W-1:0] awaddr,
    input logic [AXI_LEN_W-1:0] awlen,
    input logic [AXI_SIZE_W-1:0] awsize,
    input logic [AXI_BURST_W-1:0] awburst,
    input logic [CACHE_W-1:0] awcache,
    input logic [AXI_PROT_W-1:0] awprot,
    input logic [QOS_W-1:0] awqos,
    input logic [AXI_ATOP_W-1:0] awatop,

    // Write data
    input logic wvalid,
    input logic wready,
    input logic [AXI_DATA_W-1:0] wdata,
    input logic [AXI_STRB_W-1:0] wstrb,
    input logic wlast,

    // Read data and write response
    input logic rvalid,
    input logic rready,
    input logic [TagW-1:0] rid,
    input logic [AXI_DATA_W-1:0] rdata,
    input logic [AXI_RESP_W-1:0] rresp,
    input logic rlast,
    input logic bvalid,
    input logic bready,
    input logic [TagW-1:0] bid,
    input logic [AXI_RESP_W-1:0] bresp,

    // Fabric responses out
    input logic r_valid,
    input logic [TagW-1:0] r_tag,
    input logic [AXI_DATA_W-1:0] r_data,
    input logic [AXI_RESP_W-1:0] r_resp,
    input logic r_last,
    input logic b_valid,
    input logic [TagW-1:0] b_tag,
    input logic [AXI_RESP_W-1:0] b_resp,

    // Queues and write release
    input logic ar_empty,
    input logic ar_load,
    input logic ar_pop,
    input logic ar_second,
    input logic [TagW-1:0] ar_head_id,
    input logic ar_head_split,
    input logic aw_empty,
    input logic aw_load,
    input logic aw_pop,
    input logic aw_second,
    input logic [TagW-1:0] aw_head_id,
    input logic aw_head_split,
    input logic aw_data_in,
    input logic [AwCountW-1:0] writes_released,
    input logic [WdbCountW-1:0] wdb_count,
    input logic [WdbPtrW-1:0] wdb_write_ptr,
    input logic [WdbPtrW-1:0] wdb_read_ptr,
    input logic [DCOUNT_W-1:0] beat,
    input logic [DCOUNT_W-1:0] disposition_dcount,
    input logic disposition_empty,
    input logic disposition_pop,
    input logic forward_beat
);

  localparam int unsigned LinesPerPage = 1 << LINES_PER_PAGE_W;
  // The largest atomic is a 32-byte AtomicCompare.
  localparam int unsigned MaxAtomicSize = 5;

  logic aw_compare_wraps;

  // Check reset values
  assert property (@(posedge clk) !rst_n |-> !arvalid && !awvalid && !wvalid)
  else $error("arn_axi_bridge: VALID driven in reset");

  assert property (@(posedge clk) rready == rst_n && bready == rst_n)
  else $error("arn_axi_bridge: RREADY or BREADY not high exactly out of reset");

  assert property (@(posedge clk) !rst_n |-> !data_ready)
  else $error("arn_axi_bridge: write data accepted in reset");

  // Check issued records
  assert property (@(posedge clk) disable iff (!rst_n) issue_valid[1] |-> issue_valid[0])
  else $error("arn_axi_bridge: issue lane 1 without lane 0");

  assert property (@(posedge clk) disable iff (!rst_n) (|issue_valid) |-> issue_ready)
  else $error("arn_axi_bridge: record issued without room");

  for (genvar lane = 0; lane < 2; lane++) begin : gen_issue_lane
    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && !issue_permit[lane] |-> issue_req[lane].dcount != '0)
    else $error("arn_axi_bridge: dropped record without data");

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_permit[lane] |->
        issue_req[lane].opcode inside {OP_READ, OP_WRITE, OP_ATOMIC_STORE, OP_ATOMIC_LOAD,
                                       OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE})
    else $error("arn_axi_bridge: permitted record with a bad opcode");

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_permit[lane] && issue_req[lane].opcode == OP_READ
        |-> issue_req[lane].dcount == '0)
    else $error("arn_axi_bridge: permitted read with data");

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_permit[lane] && issue_req[lane].opcode == OP_WRITE
        |-> issue_req[lane].dcount == issue_req[lane].lines && issue_req[lane].lines != '0)
    else $error("arn_axi_bridge: permitted write whose data count is not its line count");

    assert property (@(posedge clk) disable iff (!rst_n)
        issue_valid[lane] && issue_permit[lane] && is_atomic(
        issue_req[lane].opcode
    ) |-> issue_req[lane].dcount == 1 && !issue_req[lane].straddle)
    else $error("arn_axi_bridge: permitted atomic without exactly one line");
  end

  // Check the read address channel
  assert property (@(posedge clk) disable iff (!rst_n) arvalid && !arready |=> arvalid && $stable(
      {arid, araddr, arlen, arsize, arburst, arcache, arprot, arqos}
  ))
  else $error("arn_axi_bridge: AR payload changed before ARREADY");

  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> arsize == AXI_SIZE_LINE && arburst == AXI_BURST_INCR
      && arprot == AXI_PROT_DEFAULT && 32'(arlen) < MAX_LINES)
  else $error("arn_axi_bridge: AR burst shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      arvalid |-> 32'(araddr[PAGE_OFFSET_W-1:LINE_OFFSET_W]) + 32'(arlen) < LinesPerPage)
  else $error("arn_axi_bridge: AR burst crosses a page");

  assert property (@(posedge clk) disable iff (!rst_n) ar_second |-> arvalid)
  else $error("arn_axi_bridge: second read burst pending without the first on AR");

  // Check the write address channel
  assert property (@(posedge clk) disable iff (!rst_n) awvalid && !awready |=> awvalid && $stable(
      {awid, awaddr, awlen, awsize, awburst, awcache, awprot, awqos, awatop}
  ))
  else $error("arn_axi_bridge: AW payload changed before AWREADY");

  // Find wrapping AtomicCompare bursts
  assign aw_compare_wraps = awatop == ATOP_COMPARE
      && (awaddr[LINE_OFFSET_W-1:0] >> awsize) << awsize != awaddr[LINE_OFFSET_W-1:0];

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid |-> awburst == (aw_compare_wraps ? AXI_BURST_WRAP : AXI_BURST_INCR)
      && awprot == AXI_PROT_DEFAULT)
  else $error("arn_axi_bridge: AW burst type or protection");

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awatop == ATOP_NONE |-> awsize == AXI_SIZE_LINE && 32'(awlen) < MAX_LINES
      && 32'(awaddr[PAGE_OFFSET_W-1:LINE_OFFSET_W]) + 32'(awlen) < LinesPerPage)
  else $error("arn_axi_bridge: AW write burst shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awatop != ATOP_NONE |-> awlen == '0 && 32'(awsize) <= MaxAtomicSize)
  else $error("arn_axi_bridge: AW atomic shape");

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awatop != ATOP_NONE && awatop != ATOP_COMPARE
      |-> (64'(awaddr) & ((64'd1 << awsize) - 1)) == '0)
  else $error("arn_axi_bridge: atomic address not aligned to its size");

  assert property (@(posedge clk) disable iff (!rst_n)
      awvalid && awatop == ATOP_COMPARE && awsize != '0
      |-> (64'(awaddr) & ((64'd1 << (awsize - 1'b1)) - 1)) == '0)
  else $error("arn_axi_bridge: AtomicCompare address not aligned to half its size");

  assert property (@(posedge clk) disable iff (!rst_n) aw_second |-> awvalid)
  else $error("arn_axi_bridge: second write burst pending without the first on AW");

  // Check the write data channel
  assert property (@(posedge clk) disable iff (!rst_n) wvalid && !wready |=> wvalid && $stable(
      {wdata, wstrb, wlast}
  ))
  else $error("arn_axi_bridge: W payload changed before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n) wvalid |-> wstrb != '0)
  else $error("arn_axi_bridge: W beat without strobes");

  // Check R and B intake
  assert property (@(posedge clk) disable iff (!rst_n)
      rvalid && rready |=> r_valid && r_tag == $past(
      rid
  ) && r_data == $past(
      rdata
  ) && r_resp == $past(
      rresp
  ) && r_last == $past(
      rlast
  ))
  else $error("arn_axi_bridge: R beat not passed on");

  assert property (@(posedge clk) disable iff (!rst_n)
      bvalid && bready |=> b_valid && b_tag == $past(
      bid
  ) && b_resp == $past(
      bresp
  ))
  else $error("arn_axi_bridge: B response not passed on");

  assert property (@(posedge clk) disable iff (!rst_n) !(rvalid && rready) |=> !r_valid)
  else $error("arn_axi_bridge: R beat passed on twice");

  assert property (@(posedge clk) disable iff (!rst_n) !(bvalid && bready) |=> !b_valid)
  else $error("arn_axi_bridge: B response passed on twice");

  // Check address queues and registers
  assert property (@(posedge clk) disable iff (!rst_n) ar_pop |-> ar_load && !ar_empty)
  else $error("arn_axi_bridge: AR queue popped without a load");

  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> aw_load && !aw_empty)
  else $error("arn_axi_bridge: AW queue popped without a load");

  assert property (@(posedge clk) disable iff (!rst_n) ar_second |-> !ar_empty)
  else $error("arn_axi_bridge: second read burst without its record");

  assert property (@(posedge clk) disable iff (!rst_n)
      ar_second |-> ar_head_split && ar_head_id == arid)
  else $error("arn_axi_bridge: second read burst pending for another record");

  assert property (@(posedge clk) disable iff (!rst_n) aw_second |-> !aw_empty)
  else $error("arn_axi_bridge: second write burst without its record");

  assert property (@(posedge clk) disable iff (!rst_n)
      aw_second |-> aw_head_split && aw_head_id == awid)
  else $error("arn_axi_bridge: second write burst pending for another record");

  // Check write release
  assert property (@(posedge clk) disable iff (!rst_n) aw_load && !aw_second |-> aw_data_in)
  else $error("arn_axi_bridge: AW loaded before its data is in");

  assert property (@(posedge clk) disable iff (!rst_n) aw_pop |-> writes_released != '0)
  else $error("arn_axi_bridge: AW released without a data-complete record");

  assert property (@(posedge clk) disable iff (!rst_n) writes_released <= AwCountW'(AwDepth))
  else $error("arn_axi_bridge: released write count past the AW queue depth");

  assert property (@(posedge clk) disable iff (!rst_n) aw_empty |-> writes_released == '0)
  else $error("arn_axi_bridge: released writes counted with the AW queue empty");

  // Check write buffer and dispositions
  assert property (@(posedge clk) disable iff (!rst_n) wdb_count <= WdbCountW'(WdbDepth))
  else $error("arn_axi_bridge: write data buffer past its depth");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_ready == (wdb_count != WdbCountW'(WdbDepth)))
  else $error("arn_axi_bridge: write data ready does not follow buffer room");

  assert property (@(posedge clk) disable iff (!rst_n)
      32'(wdb_write_ptr) == (32'(wdb_read_ptr) + 32'(wdb_count)) % WdbDepth)
  else $error("arn_axi_bridge: write data pointers do not match the count");

  assert property (@(posedge clk) disable iff (!rst_n)
      !disposition_empty |-> disposition_dcount != '0 && beat < disposition_dcount)
  else $error("arn_axi_bridge: disposition head without data or past its last flit");

  assert property (@(posedge clk) disable iff (!rst_n) disposition_empty |-> beat == '0)
  else $error("arn_axi_bridge: beat count held with no disposition");

  assert property (@(posedge clk) disable iff (!rst_n) disposition_pop |-> !disposition_empty && wdb_count != '0)
  else $error("arn_axi_bridge: disposition retired without its flit");

  assert property (@(posedge clk) disable iff (!rst_n) forward_beat |-> !wvalid || wready)
  else $error("arn_axi_bridge: W beat overwritten before WREADY");

  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid && data_ready |-> wdb_count != WdbCountW'(WdbDepth))
  else $error("arn_axi_bridge: flit accepted into a full buffer");

endmodule

bind arn_axi_bridge arn_axi_bridge_checker #(
    .TagW(TagW),
    .WdbDepth(WdbDepth),
    .AwDepth(AwDepth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .issue_valid(issue.valid),
    .issue_permit(issue.permit),
    .issue_req(issue.req),
    .issue_ready(issue.ready),
    .data_valid(data_in.valid),
    .data_ready(data_in.ready),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .arid(axi.arid),
    .araddr(axi.araddr),
    .arlen(axi.arlen),
    .arsize(axi.arsize),
    .arburst(axi.arburst),
    .arcache(axi.arcache),
    .arprot(axi.arprot),
    .arqos(axi.arqos),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .awid(axi.awid),
    .awaddr(axi.awaddr),
    .awlen(axi.awlen),
    .awsize(axi.awsize),
    .awburst(axi.awburst),
    .awcache(axi.awcache),
    .awprot(axi.awprot),
    .awqos(axi.awqos),
    .awatop(axi.awatop),
    .wvalid(axi.wvalid),
    .wready(axi.wready),
    .wdata(axi.wdata),
    .wstrb(axi.wstrb),
    .wlast(axi.wlast),
    .rvalid(axi.rvalid),
    .rready(axi.rready),
    .rid(axi.rid),
    .rdata(axi.rdata),
    .rresp(axi.rresp),
    .rlast(axi.rlast),
    .bvalid(axi.bvalid),
    .bready(axi.bready),
    .bid(axi.bid),
    .bresp(axi.bresp),
    .r_valid(fabric_rsp.r_valid),
    .r_tag(fabric_rsp.r_tag),
    .r_data(fabric_rsp.r_data),
    .r_resp(fabric_rsp.r_resp),
    .r_last(fabric_rsp.r_last),
    .b_valid(fabric_rsp.b_valid),
    .b_tag(fabric_rsp.b_tag),
    .b_resp(fabric_rsp.b_resp),
    .ar_empty(ar_empty),
    .ar_load(ar_load),
    .ar_pop(ar_pop),
    .ar_second(ar_second),
    .ar_head_id(ar_head_id),
    .ar_head_split(ar_head.split),
    .aw_empty(aw_empty),
    .aw_load(aw_load),
    .aw_pop(aw_pop),
    .aw_second(aw_second),
    .aw_head_id(aw_head_id),
    .aw_head_split(aw_head.burst.split),
    .aw_data_in(aw_data_in),
    .writes_released(write_data.writes_released),
    .wdb_count(write_data.wdb_count),
    .wdb_write_ptr(write_data.wdb_write_ptr),
    .wdb_read_ptr(write_data.wdb_read_ptr),
    .beat(write_data.beat),
    .disposition_dcount(write_data.disposition_head.dcount),
    .disposition_empty(write_data.disposition_empty),
    .disposition_pop(write_data.disposition_pop),
    .forward_beat(write_data.forward_beat)
);
