// Formal port environment

module arn_formal_env
  import arn_pkg::*;
  import arn_formal_pkg::*;
#(
    parameter int unsigned NumTags = 8,
    parameter bit Regulated = 1'b0,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,
    input free_t free,
    // Request whose data flits carry a one in bit 0 and whose regulator is followed
    input logic [SeqW-1:0] tracked,

    // Request link
    output logic rx_header_fire,
    output logic [SLOTS_PER_FLIT-1:0] rx_used,
    output logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] rx_seq,
    output req_hdr_t [SLOTS_PER_FLIT-1:0] rx_hdr,
    output logic rx_data_fire,
    output logic [SeqW-1:0] rx_accepted,

    // Table of the commit whose windows are active
    output formal_table_t committed,

    // AXI
    output logic ar_fire,
    output logic [TagW-1:0] arid,
    output logic [SeqW-1:0] ar_seq,
    output logic [AXI_ADDR_W-1:0] araddr,
    output logic aw_fire,
    output logic [TagW-1:0] awid,
    output logic [SeqW-1:0] aw_seq,
    output logic [AXI_ADDR_W-1:0] awaddr,
    output logic w_fire,
    output logic w_mark,
    output logic r_fire,
    output logic [TagW-1:0] rid,
    output logic [AXI_RESP_W-1:0] rresp,
    output logic rlast,
    output logic b_fire,
    output logic [TagW-1:0] bid,
    output logic [AXI_RESP_W-1:0] bresp,
    output logic fabric_ready_ok,

    // Regulator of the tracked request
    output rate_verdict_t rate_verdict,
    output logic rate_refused_write,

    // Response link
    output logic tx_header_fire,
    output logic tx_ready,
    output logic tx_valid,
    output logic [SLOTS_PER_FLIT-1:0] tx_used,
    output rsp_hdr_t [SLOTS_PER_FLIT-1:0] tx_hdr,
    output logic tx_framing_ok,
    output logic tx_stable_ok
);

  arn_flit_if link_rx ();
  arn_flit_if link_tx ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_table_if #(
      .NumRegions(FormalRegions),
      .NumWindows(FormalWindows)
  ) table_bus ();
  arn_viol_if viol ();
  arn_cfg_if rate_cfg ();

  logic [NUM_EPOCHS-1:0] epoch_busy;
  logic credit_return;
  stat_event_t stat_event;

  arn_formal_source source (
      .clk(clk),
      .rst_n(rst_n),
      .offer(free.offer),
      .choice(free.choice),
      .marked(tracked),
      .link_rx(link_rx),
      .header_fire(rx_header_fire),
      .slot_used(rx_used),
      .slot_seq(rx_seq),
      .slot_hdr(rx_hdr),
      .data_fire(rx_data_fire),
      .accepted(rx_accepted)
  );

  arn_formal_table table_model (
      .clk(clk),
      .rst_n(rst_n),
      .commit(free.commit),
      .new_table(free.new_table),
      .table_out(table_bus),
      .epoch_busy(epoch_busy),
      .committed(committed)
  );

  arn_formal_rate #(
      .Regulated(Regulated)
  ) rate_model (
      .clk(clk),
      .rst_n(rst_n),
      .free(free.rate),
      .tracked(tracked),
      .rx_header_fire(rx_header_fire),
      .rx_data_fire(rx_data_fire),
      .rx_used(rx_used),
      .rx_seq(rx_seq),
      .rx_hdr(rx_hdr),
      .credit_return(credit_return),
      .cfg(rate_cfg),
      .verdict(rate_verdict)
  );

  arn_port #(
      .PortIndex(0),
      .NumRegions(FormalRegions),
      .NumWindows(FormalWindows),
      .NumRegulators(Regulated ? FormalRegulators : 1),
      .NumTags(NumTags),
      .NumFaultSlots(8),
      .NumReadLines(8),
      .NumOrderSets(2),
      .NumOrderWays(2),
      .NumOrderOverflow(2),
      .RxDepth(4),
      .WdbDepth(4),
      .DqDepth(8)
  ) port (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(credit_return),
      .link_tx(link_tx),
      .axi(axi),
      .table_in(table_bus),
      .rate_cfg(rate_cfg),
      .refusal_clear(1'b0),
      .epoch_busy(epoch_busy),
      .viol(viol),
      .stat_event(stat_event)
  );

  arn_formal_subordinate #(
      .NumTags(NumTags)
  ) subordinate (
      .clk(clk),
      .rst_n(rst_n),
      .free_arready(free.arready),
      .free_awready(free.awready),
      .free_wready(free.wready),
      .free_rvalid(free.rvalid),
      .free_rid(free.rid),
      .free_rresp(free.rresp),
      .free_bvalid(free.bvalid),
      .free_bid(free.bid),
      .free_bresp(free.bresp),
      .axi(axi),
      .ar_fire(ar_fire),
      .aw_fire(aw_fire),
      .r_fire(r_fire),
      .b_fire(b_fire)
  );

  arn_formal_sink sink (
      .clk(clk),
      .rst_n(rst_n),
      .free_ready(free.tx_ready),
      .link_tx(link_tx),
      .header_fire(tx_header_fire),
      .slot_used(tx_used),
      .slot_hdr(tx_hdr),
      .framing_ok(tx_framing_ok),
      .stable_ok(tx_stable_ok)
  );

  // Recover the sequence number from the cache and QoS fields
  assign arid = axi.arid;
  assign ar_seq = {axi.arqos, axi.arcache};
  assign araddr = axi.araddr;
  assign awid = axi.awid;
  assign aw_seq = {axi.awqos, axi.awcache};
  assign awaddr = axi.awaddr;
  assign w_fire = axi.wvalid && axi.wready;
  assign w_mark = axi.wdata[0];
  assign rate_refused_write = rate_cfg.write && rate_cfg.error;
  assign rid = axi.rid;
  assign rresp = axi.rresp;
  assign rlast = axi.rlast;
  assign bid = axi.bid;
  assign bresp = axi.bresp;
  assign fabric_ready_ok = !rst_n || (axi.rready && axi.bready);
  assign tx_ready = link_tx.ready;
  assign tx_valid = link_tx.valid;

endmodule
