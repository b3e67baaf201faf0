// Denied requests stay off AXI

// Give every check as an immediate assertion for SymbiYosys and as a concurrent one in
// simulation, and every cover as a cover statement or a hit count
`ifdef ARN_FORMAL_SIM
`define ARN_DENY_CHECK(name, ante, cons) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons)) \
    else $error("deny check %s failed", `"name`");
`define ARN_DENY_COVER(name, cond) \
  int unsigned name = 0; \
  always @(posedge clk) if (rst_n && (cond)) name <= name + 1;
`else
`define ARN_DENY_CHECK(name, ante, cons) \
  always_comb if (rst_n) name: assert (!(ante) || (cons));
`define ARN_DENY_COVER(name, cond) \
  always_comb if (rst_n) name: cover (cond);
`endif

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
  logic w_fire;
  logic w_mark;
  logic rate_refused_write;
  rate_verdict_t rate;

  logic accepted;
  req_hdr_t hdr;
  logic permitted;
  logic denied;
  logic [FormalPages-1:0] permitted_page;
  logic [1:0] bursts;
  logic [PAGE_W-1:0] first_page;
  logic tracked_ar;
  logic tracked_aw;
  logic [AXI_ADDR_W-1:0] tracked_addr;
  logic address_ok;
  logic data_allowed;

  // Hold reset in the first cycle, and in simulation whenever the driver restarts
`ifdef ARN_FORMAL_SIM
  always_ff @(posedge clk) rst_n <= !free.restart;
`else
  always_ff @(posedge clk) rst_n <= 1'b1;
`endif

  // Pick the tracked request in reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tracked <= free.pick;
    end
  end

  arn_formal_env #(
      .Regulated(1'b1)
  ) env (
      .clk(clk),
      .rst_n(rst_n),
      .free(free),
      .tracked(tracked),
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
      .w_fire(w_fire),
      .w_mark(w_mark),
      .r_fire(),
      .rid(),
      .rresp(),
      .rlast(),
      .b_fire(),
      .bid(),
      .bresp(),
      .fabric_ready_ok(),
      .rate_verdict(rate),
      .rate_refused_write(rate_refused_write),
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
      .denied(denied),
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

  // Send only a request permitted under a table it could see to AXI, on its own channel
  `ARN_DENY_CHECK(permitted_ar, tracked_ar, accepted && permitted && uses_ar(hdr))
  `ARN_DENY_CHECK(permitted_aw, tracked_aw, accepted && permitted && !uses_ar(hdr))
  `ARN_DENY_CHECK(burst_count, tracked_ar || tracked_aw, bursts < bursts_of(hdr))
  `ARN_DENY_CHECK(burst_address, tracked_ar || tracked_aw, address_ok)

  // Keep a refused request and its data off AXI, and send data only after the decision
  assign data_allowed = accepted && permitted && !uses_ar(hdr) && rate.decided && !rate.refuse;

  `ARN_DENY_CHECK(refused_off_axi, tracked_ar || tracked_aw, rate.decided && !rate.refuse)
  `ARN_DENY_CHECK(refused_data_off_w, w_fire && w_mark, data_allowed)
  `ARN_DENY_CHECK(rate_write_taken, 1'b1, !rate_refused_write)

  // Reach a certain refusal, regulated requests on AXI and the tracked data on W
  `ARN_DENY_COVER(refusal_reached, rate.decided && rate.refuse && permitted && !denied)
  `ARN_DENY_COVER(regulated_on_axi, (tracked_ar || tracked_aw) && rate.governed)
  `ARN_DENY_COVER(accepted_on_axi, (tracked_ar || tracked_aw) && rate.accept)
  `ARN_DENY_COVER(tracked_on_w, w_fire && w_mark)

endmodule

`undef ARN_DENY_CHECK
`undef ARN_DENY_COVER
