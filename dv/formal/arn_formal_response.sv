// One response per request, in bounded time

// Give every check as an immediate assertion for SymbiYosys and as a concurrent one in
// simulation, and every cover as a cover statement or a hit count
`ifdef ARN_FORMAL_SIM
`define ARN_RESPONSE_CHECK(name, ante, cons) \
  name: assert property (@(posedge clk) disable iff (!rst_n) (ante) |-> (cons)) \
    else $error("response check %s failed", `"name`");
`define ARN_RESPONSE_COVER(name, cond) \
  int unsigned name = 0; \
  always @(posedge clk) if (rst_n && (cond)) name <= name + 1;
`else
`define ARN_RESPONSE_CHECK(name, ante, cons) \
  always_comb if (rst_n) name: assert (!(ante) || (cons));
`define ARN_RESPONSE_COVER(name, cond) \
  always_comb if (rst_n) name: cover (cond);
`endif

module arn_formal_response
  import arn_pkg::*;
  import arn_formal_pkg::*;
#(
    parameter int unsigned Bound = 12
) (
    input logic  clk,
    input free_t free
);

  localparam int unsigned NumTags = 8;
  localparam int unsigned TagW = $clog2(NumTags);
  localparam int unsigned WaitW = $clog2(Bound + 2);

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
  rate_verdict_t rate;

  logic accepted;
  req_hdr_t hdr;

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
      .rate_verdict(rate),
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
      .reasons(),
      .permitted(),
      .denied(),
      .permitted_page()
  );

  // Data flits of the tracked request
  logic [3:0] data_before;
  logic [3:0] data_end;
  logic [3:0] data_seen;
  logic data_done;

  always_comb begin
    data_before = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      if (rx_used[slot] && rx_seq[slot] < tracked) begin
        data_before = data_before + 4'(rx_hdr[slot].dcount);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_seen <= '0;
      data_end  <= '0;
    end else begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        if (rx_header_fire && rx_used[slot] && rx_seq[slot] == tracked) begin
          data_end  <= data_before + 4'(rx_hdr[slot].dcount);
          data_seen <= '0;
        end
      end
      if (accepted && rx_data_fire && data_seen != 4'hf) begin
        data_seen <= data_seen + 1'b1;
      end
    end
  end

  assign data_done = accepted && data_seen >= data_end;

  // Take the tracked header also in its handshake cycle, which the wait counts from
  logic arriving;
  req_hdr_t arriving_hdr;
  logic [3:0] arriving_data;

  always_comb begin
    arriving = 1'b0;
    arriving_hdr = '0;
    arriving_data = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      if (rx_header_fire && rx_used[slot] && rx_seq[slot] == tracked) begin
        arriving = 1'b1;
        arriving_hdr = rx_hdr[slot];
        arriving_data = data_before + 4'(rx_hdr[slot].dcount);
      end
    end
  end

  // Fabric responses of the tracked request, by the tag it showed on AXI
  logic issued;
  logic [TagW-1:0] tag;
  logic [1:0] bursts_issued;
  logic [1:0] rlast_seen;
  logic [1:0] b_seen;
  logic [1:0] rlast_owed;
  logic [1:0] b_owed;
  logic [AXI_RESP_W-1:0] worst;
  logic tracked_ar;
  logic tracked_aw;
  logic fabric_done;

  assign tracked_ar = ar_fire && ar_seq == tracked;
  assign tracked_aw = aw_fire && aw_seq == tracked;

  always_comb begin
    rlast_owed = '0;
    b_owed = '0;
    case (hdr.opcode)
      OP_READ: rlast_owed = bursts_of(hdr);
      OP_WRITE: b_owed = bursts_of(hdr);
      OP_ATOMIC_STORE: b_owed = 2'd1;
      default: begin
        rlast_owed = 2'd1;
        b_owed = 2'd1;
      end
    endcase
  end

  // Rank DECERR over SLVERR over OKAY, with EXOKAY as OKAY
  function automatic logic [AXI_RESP_W-1:0] worse(logic [AXI_RESP_W-1:0] a,
                                                  logic [AXI_RESP_W-1:0] b);
    logic [AXI_RESP_W-1:0] rank_a;
    logic [AXI_RESP_W-1:0] rank_b;
    rank_a = (a == AXI_EXOKAY) ? AXI_OKAY : a;
    rank_b = (b == AXI_EXOKAY) ? AXI_OKAY : b;
    return (rank_a > rank_b) ? rank_a : rank_b;
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issued <= 1'b0;
      bursts_issued <= '0;
      rlast_seen <= '0;
      b_seen <= '0;
      worst <= AXI_OKAY;
    end else begin
      if (tracked_ar || tracked_aw) begin
        issued <= 1'b1;
        tag <= tracked_ar ? arid : awid;
        bursts_issued <= bursts_issued + 1'b1;
      end
      if (issued && r_fire && rid == tag) begin
        worst <= worse(worst, rresp);
        if (rlast) begin
          rlast_seen <= rlast_seen + 1'b1;
        end
      end
      if (issued && b_fire && bid == tag) begin
        worst  <= worse(worst, bresp);
        b_seen <= b_seen + 1'b1;
      end
      if (issued && r_fire && rid == tag && b_fire && bid == tag) begin
        worst <= worse(worse(worst, rresp), bresp);
      end
    end
  end

  assign fabric_done = issued && bursts_issued == bursts_of(
      hdr
  ) && rlast_seen == rlast_owed && b_seen == b_owed;

  // Responses of the tracked request and of every older one
  logic [SLOTS_PER_FLIT-1:0] tracked_slot;
  logic [SLOTS_PER_FLIT-1:0] older_slot;
  logic [SeqW-1:0] older_answered;
  logic [SeqW-1:0] older_now;
  logic responded;
  logic [2:0] tracked_now;
  rsp_hdr_t response;

  always_comb begin
    older_now = '0;
    tracked_now = '0;
    response = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      tracked_slot[slot] = tx_used[slot] && tx_hdr[slot].rtag[SeqW-1:0] == tracked;
      older_slot[slot] = tx_used[slot] && tx_hdr[slot].rtag[SeqW-1:0] < tracked;
      older_now = older_now + SeqW'(older_slot[slot]);
      tracked_now = tracked_now + 3'(tracked_slot[slot]);
      if (tracked_slot[slot]) begin
        response = tx_hdr[slot];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      older_answered <= '0;
      responded <= 1'b0;
    end else begin
      older_answered <= older_answered + older_now;
      if (tracked_now != '0) begin
        responded <= 1'b1;
      end
    end
  end

  // Expected status and reason. A well-formed request is taken as permitted when it showed
  // on AXI, which the deny proof ties to the access decision. A refusal needs a regulator that
  // governs the request and does not have to accept it.
  reason_e malformed;
  reason_e fabric_reason;
  logic status_ok;

  assign malformed = malformed_reason(hdr);
  assign fabric_reason = (worst == AXI_DECERR) ? RSN_DECERR
      : (worst == AXI_SLVERR) ? RSN_SLVERR : RSN_NONE;

  always_comb begin
    status_ok = 1'b0;
    if (malformed != RSN_NONE) begin
      status_ok = response.status == ST_FAULT && response.reason == malformed;
    end else begin
      case (response.status)
        ST_POISON: status_ok = hdr.opcode == OP_READ && !issued && access_denial(response.reason);
        ST_FAULT:
        status_ok = !issued && ((hdr.opcode != OP_READ && access_denial(response.reason)) ||
                                (response.reason == RSN_RATE && rate.governed && !rate.accept));
        default:
        status_ok = fabric_done && !rate.refuse
            && response.status == ((fabric_reason == RSN_NONE) ? ST_OK : ST_FABRIC_ERROR)
            && response.reason == fabric_reason;
      endcase
    end
  end

  // Wait of the tracked response once it is the oldest and complete, in cycles with tx
  // ready in which no other flit leaves. Complete means malformed, or permitted with every
  // fabric response in. A well-formed denied request is left out, because telling it apart
  // needs the decision.
  logic eligible;
  logic [WaitW-1:0] waited;

  assign eligible = older_answered == tracked && !responded
      && ((accepted && data_done && (malformed != RSN_NONE || fabric_done))
      || (arriving && arriving_data == '0 && malformed_reason(
      arriving_hdr
  ) != RSN_NONE));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      waited <= '0;
    end else if (eligible && tx_ready && !tx_valid && waited != '1) begin
      waited <= waited + 1'b1;
    end
  end

  // Count the same wait for every request as if it were complete from its handshake, which
  // holds for one that its regulator must refuse, denied or refused. The verdict comes only
  // with the lookup, so the count is checked once it is known.
  logic fault_eligible;
  logic [WaitW-1:0] fault_waited;

  assign fault_eligible = older_answered == tracked && !responded
      && ((accepted && data_done) || (arriving && arriving_data == '0));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fault_waited <= '0;
    end else if (fault_eligible && tx_ready && !tx_valid && fault_waited != '1) begin
      fault_waited <= fault_waited + 1'b1;
    end
  end

  // Check every response against the accepted requests
  logic fields_echoed;
  logic [DCOUNT_W-1:0] expected_dcount;

  assign fields_echoed = response.opcode == hdr.opcode && response.rtag == hdr.rtag
      && response.source == hdr.source && response.stream == hdr.stream;
  assign expected_dcount = response_dcount(hdr, response.reason);

  for (genvar slot = 0; slot < SLOTS_PER_FLIT; slot++) begin : g_slot
    `ARN_RESPONSE_CHECK(accepted_rtag, tx_used[slot], tx_hdr[slot].rtag[SeqW-1:0] < rx_accepted)
  end

  `ARN_RESPONSE_CHECK(one_slot, 1'b1, tracked_now <= 3'd1)
  `ARN_RESPONSE_CHECK(answered_once, tracked_now != '0, !responded)
  `ARN_RESPONSE_CHECK(answered_accepted, tracked_now != '0, accepted)
  `ARN_RESPONSE_CHECK(echoed_fields, tracked_now != '0, fields_echoed)
  `ARN_RESPONSE_CHECK(status_reason, tracked_now != '0, status_ok)
  `ARN_RESPONSE_CHECK(data_count, tracked_now != '0, response.dcount == expected_dcount)
  `ARN_RESPONSE_CHECK(answered_after_axi, tracked_ar || tracked_aw, !responded)
  `ARN_RESPONSE_CHECK(progress, 1'b1, waited <= WaitW'(Bound))
  `ARN_RESPONSE_CHECK(refusal_progress, rate.refuse, fault_waited <= WaitW'(Bound))
  `ARN_RESPONSE_CHECK(framing, 1'b1, tx_framing_ok)
  `ARN_RESPONSE_CHECK(stable, 1'b1, tx_stable_ok)
  `ARN_RESPONSE_CHECK(fabric_ready, 1'b1, fabric_ready_ok)

  // Reach refusals, forced and not, and regulated requests answered OK
  `ARN_RESPONSE_COVER(refusal_answered, tracked_now != '0 && response.reason == RSN_RATE)
  `ARN_RESPONSE_COVER(refusal_unforced,
                      tracked_now != '0 && response.reason == RSN_RATE && !rate.refuse)
  `ARN_RESPONSE_COVER(refusal_in_bound, tracked_now != '0 && rate.refuse && fault_eligible)
  `ARN_RESPONSE_COVER(regulated_answered,
                      tracked_now != '0 && response.status == ST_OK && rate.governed)

endmodule

`undef ARN_RESPONSE_CHECK
`undef ARN_RESPONSE_COVER
