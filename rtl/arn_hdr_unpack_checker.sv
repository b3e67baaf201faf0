// Header unpacker checker

module arn_hdr_unpack_checker
  import arn_pkg::*;
#(
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned CreditW = $clog2(DqDepth + 1),
    localparam int unsigned SlotCountW = $clog2(SLOTS_PER_FLIT + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic header_valid,
    input logic header_ready,
    input logic [FLIT_W-1:0] header_flit,
    input logic [1:0] release_count,
    input logic [1:0] req_valid,
    input req_t [1:0] req,
    input logic [1:0][SLOTS_PER_FLIT-1:0] lane_select,
    input logic issue_first,
    input logic second_pair,
    input logic [1:0] second_pending,
    input logic [SlotCountW-1:0] header_count,
    input logic [CreditW-1:0] credits
);

  localparam int unsigned OutstandingW = CreditW + 2;

  req_hdr_t [SLOTS_PER_FLIT-1:0] slot_hdr;
  req_hdr_t [SLOTS_PER_FLIT-1:0] ranked_hdr;
  logic [SLOTS_PER_FLIT-1:0] ranked_valid;
  logic [1:0] first_expect_valid;
  req_hdr_t [1:0] first_expect;
  logic [1:0] second_stage_valid;
  req_hdr_t [1:0] second_stage;
  logic [1:0] second_expect_valid;
  req_hdr_t [1:0] second_expect;
  logic [1:0] expect_valid;
  req_hdr_t [1:0] expect_hdr;
  logic [OutstandingW-1:0] outstanding;
  logic [OutstandingW-1:0] credit_sum;

  // Rank the offered headers
  assign slot_hdr = header_flit;

  always_comb begin
    int rank;
    rank = 0;
    ranked_hdr = '0;
    ranked_valid = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      if (slot_hdr[slot].opcode != OP_NOP) begin
        ranked_hdr[rank]   = slot_hdr[slot];
        ranked_valid[rank] = 1'b1;
        rank++;
      end
    end
  end

  // Expect ranks 0-1 one cycle after the flit is taken and ranks 2-3 one cycle after that.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_expect_valid  <= '0;
      second_stage_valid  <= '0;
      second_expect_valid <= '0;
    end else begin
      first_expect_valid  <= (header_valid && header_ready) ? ranked_valid[1:0] : '0;
      second_stage_valid  <= (header_valid && header_ready) ? ranked_valid[3:2] : '0;
      second_expect_valid <= second_stage_valid;
    end
  end

  always_ff @(posedge clk) begin
    first_expect  <= ranked_hdr[1:0];
    second_stage  <= ranked_hdr[3:2];
    second_expect <= second_stage;
  end

  assign expect_valid = first_expect_valid | second_expect_valid;
  assign expect_hdr   = (second_expect_valid != '0) ? second_expect : first_expect;

  // Count unreleased headers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingW'(req_valid[0]) + OutstandingW'(req_valid[1]) -
          OutstandingW'(release_count);
    end
  end

  assign credit_sum = OutstandingW'(credits) + outstanding + OutstandingW'(req_valid[0]) +
      OutstandingW'(req_valid[1]) + OutstandingW'(second_pending[0]) +
      OutstandingW'(second_pending[1]);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Header flit holds while stalled
  assert property (header_valid && !header_ready |=> header_valid && $stable(header_flit))
  else $error("arn_hdr_unpack: header flit changed while stalled");

  // Lane order
  assert property (req_valid[1] |-> req_valid[0])
  else $error("arn_hdr_unpack: lane 1 valid without lane 0");

  assert property ($onehot0(lane_select[0]) && $onehot0(lane_select[1]))
  else $error("arn_hdr_unpack: lane takes more than one slot");

  assert property (issue_first && (lane_select[1] != '0) |-> lane_select[1] > lane_select[0])
  else $error("arn_hdr_unpack: lane 1 older than lane 0");

  // No NOP slot issued
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (req_valid[lane] |-> req[lane].opcode != OP_NOP)
    else $error("arn_hdr_unpack: NOP slot issued");

    // Headers once in rank order
    assert property (req_valid[lane] |-> req[lane].opcode == expect_hdr[lane].opcode
        && req[lane].rtag == expect_hdr[lane].rtag && req[lane].addr == expect_hdr[lane].addr
        && req[lane].source == expect_hdr[lane].source
        && req[lane].stream == expect_hdr[lane].stream)
    else $error("arn_hdr_unpack: lane %0d issued another header than its rank", lane);
  end

  assert property (req_valid == expect_valid)
  else $error("arn_hdr_unpack: headers of a flit not issued exactly once");

  // Second pair right after first
  assert property (issue_first && (header_count > SlotCountW'(2)) |=> second_pair)
  else $error("arn_hdr_unpack: second pair delayed");

  assert property (second_pair |=> !second_pair)
  else $error("arn_hdr_unpack: second pair held past one cycle");

  assert property (second_pair |-> !header_ready)
  else $error("arn_hdr_unpack: header flit taken while the second pair is pending");

  assert property (!((first_expect_valid != '0) && (second_expect_valid != '0)))
  else $error("arn_hdr_unpack: first pair of a flit in the cycle of the second pair ahead");

  // Credit accounting
  assert property (credits <= CreditW'(DqDepth))
  else $error("arn_hdr_unpack: credits past the decision queue depth");

  assert property (issue_first |-> credits >= CreditW'(header_count))
  else $error("arn_hdr_unpack: headers issued without credit");

  assert property (OutstandingW'(release_count) <= outstanding)
  else $error("arn_hdr_unpack: more credits released than headers issued");

  assert property (outstanding <= OutstandingW'(DqDepth))
  else $error("arn_hdr_unpack: decision queue overrun");

  assert property (credit_sum == OutstandingW'(DqDepth))
  else $error("arn_hdr_unpack: credits, held and issued headers differ from the queue depth");

endmodule

bind arn_hdr_unpack arn_hdr_unpack_checker #(
    .DqDepth(DqDepth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .header_valid(header_in.valid),
    .header_ready(header_in.ready),
    .header_flit(header_in.flit),
    .release_count(dq_credit.release_count),
    .req_valid(req_out.valid),
    .req(req_out.req),
    .lane_select(lane_select),
    .issue_first(issue_first),
    .second_pair(second_pair),
    .second_pending(second_pending),
    .header_count(header_count),
    .credits(credits)
);
