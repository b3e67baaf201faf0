// Denied requests stay off AXI

module arn_formal_deny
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
  formal_table_t committed;
  logic ar_fire;
  logic [SeqW-1:0] ar_seq;
  logic [AXI_ADDR_W-1:0] araddr;
  logic aw_fire;
  logic [SeqW-1:0] aw_seq;
  logic [AXI_ADDR_W-1:0] awaddr;

  logic accepted;
  req_hdr_t hdr;
  logic permitted;
  logic [FormalPages-1:0] permitted_page;
  logic [1:0] bursts;
  logic [PAGE_W-1:0] first_page;
  logic tracked_ar;
  logic tracked_aw;
  logic [AXI_ADDR_W-1:0] tracked_addr;
  logic address_ok;

  // Hold reset in the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Pick the tracked request once. The register has no initial value, so the solver
  // chooses it.
  always_ff @(posedge clk) tracked <= tracked;

  arn_formal_env env (
      .clk(clk),
      .rst_n(rst_n),
      .free(free),
      .rx_header_fire(rx_header_fire),
      .rx_used(rx_used),
      .rx_seq(rx_seq),
      .rx_hdr(rx_hdr),
      .rx_data_fire(),
      .rx_accepted(),
      .committed(committed),
      .ar_fire(ar_fire),
      .arid(),
      .ar_seq(ar_seq),
      .araddr(araddr),
      .aw_fire(aw_fire),
      .awid(),
      .aw_seq(aw_seq),
      .awaddr(awaddr),
      .r_fire(),
      .rid(),
      .rresp(),
      .rlast(),
      .b_fire(),
      .bid(),
      .bresp(),
      .fabric_ready_ok(),
      .tx_header_fire(),
      .tx_ready(),
      .tx_valid(),
      .tx_used(),
      .tx_hdr(),
      .tx_framing_ok(),
      .tx_stable_ok()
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
      .reasons(),
      .permitted(permitted),
      .denied(),
      .permitted_page(permitted_page)
  );

  assign tracked_ar   = ar_fire && ar_seq == tracked;
  assign tracked_aw   = aw_fire && aw_seq == tracked;
  assign tracked_addr = tracked_ar ? araddr : awaddr;

  // Take the first burst to a page that a permitting table translates the request to, at the
  // header's byte offset, and the second to the start of the page after it
  always_comb begin
    if (bursts == '0) begin
      address_ok = tracked_addr[PAGE_OFFSET_W-1:0] == hdr.addr[PAGE_OFFSET_W-1:0]
          && tracked_addr[ADDR_W-1:PAGE_OFFSET_W+PageBits] == '0
          && permitted_page[tracked_addr[PAGE_OFFSET_W+PageBits-1:PAGE_OFFSET_W]];
    end else begin
      address_ok = tracked_addr == {first_page + 1'b1, PAGE_OFFSET_W'(0)};
    end
  end

  // Count the bursts of the tracked request
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bursts <= '0;
    end else if (tracked_ar || tracked_aw) begin
      bursts <= bursts + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if ((tracked_ar || tracked_aw) && bursts == '0) begin
      first_page <= tracked_addr[ADDR_W-1:PAGE_OFFSET_W];
    end
  end

  // Only a request permitted under a table it could see reaches AXI, on its own channel
  always_comb begin
    if (rst_n) begin
      assert (!tracked_ar || (accepted && permitted && uses_ar(hdr)));
      assert (!tracked_aw || (accepted && permitted && !uses_ar(hdr)));
      assert (!(tracked_ar || tracked_aw) || bursts < bursts_of(hdr));
      assert (!(tracked_ar || tracked_aw) || address_ok);
    end
  end

endmodule
