// Responses in request order per key

module arn_formal_order
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic  clk,
    input free_t free
);

  localparam int unsigned NumTags = 8;
  localparam int unsigned TagW = $clog2(NumTags);

  logic [SeqW-1:0] tracked;
  logic rst_n = 1'b0;

  logic rx_header_fire;
  logic [SLOTS_PER_FLIT-1:0] rx_used;
  logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] rx_seq;
  req_hdr_t [SLOTS_PER_FLIT-1:0] rx_hdr;
  logic rx_data_fire;
  logic [SeqW-1:0] rx_accepted;
  formal_table_t committed;
  logic ar_fire;
  logic [TagW-1:0] arid;
  logic [SeqW-1:0] ar_seq;
  logic aw_fire;
  logic [TagW-1:0] awid;
  logic [SeqW-1:0] aw_seq;
  logic r_fire;
  logic [TagW-1:0] rid;
  logic [AXI_RESP_W-1:0] rresp;
  logic rlast;
  logic b_fire;
  logic [TagW-1:0] bid;
  logic [AXI_RESP_W-1:0] bresp;
  logic fabric_ready_ok;
  logic tx_header_fire;
  logic tx_ready;
  logic tx_valid;
  logic [SLOTS_PER_FLIT-1:0] tx_used;
  rsp_hdr_t [SLOTS_PER_FLIT-1:0] tx_hdr;
  logic tx_framing_ok;
  logic tx_stable_ok;

  logic accepted;
  req_hdr_t hdr;
  logic [15:0] reasons;
  logic permitted;
  logic denied;

  // Hold reset in the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Pick the tracked request once. The register has no initial value, so the solver
  // chooses it.
  always_ff @(posedge clk) tracked <= tracked;

  arn_formal_env env (
      .clk(clk),
      .rst_n(rst_n),
      .free(free),
      .tracked(tracked),
      .rx_header_fire(rx_header_fire),
      .rx_used(rx_used),
      .rx_seq(rx_seq),
      .rx_hdr(rx_hdr),
      .rx_data_fire(rx_data_fire),
      .rx_accepted(rx_accepted),
      .committed(committed),
      .ar_fire(ar_fire),
      .arid(arid),
      .ar_seq(ar_seq),
      .araddr(),
      .aw_fire(aw_fire),
      .awid(awid),
      .aw_seq(aw_seq),
      .awaddr(),
      .w_fire(),
      .w_mark(),
      .r_fire(r_fire),
      .rid(rid),
      .rresp(rresp),
      .rlast(rlast),
      .b_fire(b_fire),
      .bid(bid),
      .bresp(bresp),
      .fabric_ready_ok(fabric_ready_ok),
      .rate_verdict(),
      .rate_refused_write(),
      .tx_header_fire(tx_header_fire),
      .tx_ready(tx_ready),
      .tx_valid(tx_valid),
      .tx_used(tx_used),
      .tx_hdr(tx_hdr),
      .tx_framing_ok(tx_framing_ok),
      .tx_stable_ok(tx_stable_ok)
  );

  arn_formal_follow follow (
      .clk(clk),
      .rst_n(rst_n),
      .tracked(tracked),
      .rx_header_fire(rx_header_fire),
      .rx_used(rx_used),
      .rx_seq(rx_seq),
      .rx_hdr(rx_hdr),
      .table_state(committed),
      .accepted(accepted),
      .hdr(hdr),
      .reasons(reasons),
      .permitted(permitted),
      .denied(denied),
      .permitted_page()
  );

  // Responses of the tracked request and of later ones of its key
  logic [SLOTS_PER_FLIT-1:0] tracked_slot;
  logic [SLOTS_PER_FLIT-1:0] later_slot;
  logic [SLOTS_PER_FLIT-1:0] passed;
  logic responded;
  logic seen_here;

  always_comb begin
    seen_here = 1'b0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      tracked_slot[slot] = tx_used[slot] && tx_hdr[slot].rtag[SeqW-1:0] == tracked;
      later_slot[slot] = tx_used[slot] && tx_hdr[slot].rtag[SeqW-1:0] > tracked
          && !tx_hdr[slot].rtag[RTAG_W-1] && tx_hdr[slot].source == hdr.source
          && tx_hdr[slot].stream == hdr.stream;
      passed[slot] = accepted && !hdr.unordered && later_slot[slot] && !responded && !seen_here;
      seen_here = seen_here || tracked_slot[slot];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      responded <= 1'b0;
    end else if (tracked_slot != '0) begin
      responded <= 1'b1;
    end
  end

  // No later ordered response of the key leaves ahead of the tracked one
  always_comb begin
    if (rst_n) begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        assert (!passed[slot]);
      end
    end
  end

endmodule
