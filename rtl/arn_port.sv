// Firewall port

module arn_port
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex = 0,
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumRegulators = NUM_REGULATORS,
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    parameter int unsigned RxDepth = RX_DEPTH,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines)
) (
    input logic clk,
    input logic rst_n,

    arn_flit_if.sink link_rx,
    output logic credit_return,
    arn_flit_if.source link_tx,

    arn_axi_if.manager axi,

    arn_table_if.lookup table_in,
    arn_cfg_if.completer rate_cfg,
    input logic refusal_clear,
    output logic [NUM_EPOCHS-1:0] epoch_busy,

    arn_viol_if.source viol,
    output stat_event_t stat_event
);

  arn_flit_if header_flit ();
  arn_flit_if data_flit ();
  arn_req_if request ();
  arn_xlat_if translated ();
  arn_dec_if decision ();
  arn_rate_if rate ();
  arn_epoch_if epoch ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();
  arn_alloc_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) alloc ();
  arn_done_if #(
      .TagW(TagW),
      .LineIdxW(LineIdxW)
  ) done ();
  arn_retire_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) retire ();

  // Ingress
  arn_flit_rx #(
      .RxDepth(RxDepth)
  ) flit_rx (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(credit_return),
      .header_out(header_flit),
      .data_out(data_flit)
  );

  arn_hdr_unpack #(
      .DqDepth(DqDepth)
  ) hdr_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .header_in(header_flit),
      .dq_credit(decision),
      .req_out(request)
  );

  // Check pipeline
  arn_addr_translate #(
      .PortIndex (PortIndex),
      .NumWindows(NumWindows)
  ) addr_translate (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_in),
      .epoch_count(epoch),
      .req_out(translated)
  );

  arn_range_matcher #(
      .PortIndex (PortIndex),
      .NumRegions(NumRegions)
  ) range_matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(translated),
      .table_in(table_in),
      .rate(rate),
      .dec_out(decision)
  );

  arn_rate_regulator #(
      .NumRegulators(NumRegulators)
  ) rate_regulator (
      .clk(clk),
      .rst_n(rst_n),
      .check(rate),
      .retire(epoch),
      .cfg(rate_cfg),
      .clear_refusals(refusal_clear)
  );

  // Fabric side
  arn_req_tracker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .DqDepth(DqDepth)
  ) req_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .dec_in(decision),
      .issue(issue),
      .fabric_rsp(fabric_rsp),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch(epoch)
  );

  arn_axi_bridge #(
      .NumTags (NumTags),
      .WdbDepth(WdbDepth)
  ) axi_bridge (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(data_flit),
      .issue(issue),
      .axi(axi),
      .fabric_rsp(fabric_rsp)
  );

  arn_rsp_merger #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow)
  ) rsp_merger (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch_uncount(epoch),
      .link_tx(link_tx)
  );

  stat_event_t stat_next;
  logic [1:0] refused;
  logic [1:0][ADDR_W-1:0] received_addr;
  logic [1:0][PAGE_W-1:0] judged_page;

  assign epoch_busy = epoch.busy;

  // Log the address as received, and the judged page only when the regions saw one.
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      received_addr[lane] = {
        decision.dec[lane].xlat.received_page, decision.dec[lane].req.addr[PAGE_OFFSET_W-1:0]
      };
      judged_page[lane] = decision.dec[lane].req.start_page;
      if (decision.dec[lane].req.malformed != RSN_NONE
          || (decision.dec[lane].xlat.enabled && !decision.dec[lane].xlat.window_hit)) begin
        judged_page[lane] = '0;
      end
    end
  end

  // Find refusals
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      refused[lane] = decision.valid[lane] && !decision.dec[lane].permit
          && decision.dec[lane].reason == RSN_RATE;
    end
  end

  // Register the violation records
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      viol.valid <= '0;
    end else begin
      for (int lane = 0; lane < 2; lane++) begin
        viol.valid[lane] <= decision.valid[lane] && !decision.dec[lane].permit && !refused[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      viol.record[lane] <= '{
          window_hit: decision.dec[lane].xlat.window_hit,
          window: decision.dec[lane].xlat.window,
          xlat_page: judged_page[lane],
          source: decision.dec[lane].req.source,
          partition: decision.dec[lane].req.partition,
          opcode: decision.dec[lane].req.opcode,
          addr: received_addr[lane],
          length: decision.dec[lane].req.length,
          region_hit: decision.dec[lane].region_hit,
          region: decision.dec[lane].region,
          reason: decision.dec[lane].reason,
          stream: decision.dec[lane].req.stream,
          rtag: decision.dec[lane].req.rtag
      };
    end
  end

  // Count statistics events
  always_comb begin
    stat_next = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (decision.valid[lane]) begin
        stat_next.accepted = stat_next.accepted + 1'b1;
        if (decision.dec[lane].permit) begin
          stat_next.permitted = stat_next.permitted + 1'b1;
        end else if (refused[lane]) begin
          stat_next.refused = stat_next.refused + 1'b1;
        end else if (decision.dec[lane].req.malformed != RSN_NONE) begin
          stat_next.malformed = stat_next.malformed + 1'b1;
        end else begin
          stat_next.denied = stat_next.denied + 1'b1;
        end
      end
      if (done.valid[lane] && done.status[lane] == ST_FABRIC_ERROR) begin
        stat_next.fabric_error = stat_next.fabric_error + 1'b1;
      end
      if (retire.tag_valid[lane]) begin
        stat_next.responses = stat_next.responses + 1'b1;
      end
      if (retire.fault_valid[lane]) begin
        stat_next.responses = stat_next.responses + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stat_event <= '0;
    end else begin
      stat_event <= stat_next;
    end
  end

endmodule
