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
    input logic issue,
    input logic issue_first,
    input logic second_pair,
    input logic [SlotCountW-1:0] header_count,
    input logic [CreditW-1:0] credits
);

  localparam int unsigned OutstandingW = CreditW + 2;

  logic [OutstandingW-1:0] outstanding;

  // Count headers issued and not yet released
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OutstandingW'(req_valid[0]) + OutstandingW'(req_valid[1]) -
          OutstandingW'(release_count);
    end
  end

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

  assert property (issue && (lane_select[1] != '0) |-> lane_select[1] > lane_select[0])
  else $error("arn_hdr_unpack: lane 1 older than lane 0");

  // Never issue a NOP slot
  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    assert property (req_valid[lane] |-> req[lane].opcode != OP_NOP)
    else $error("arn_hdr_unpack: NOP slot issued");
  end

  // Second pair follows the first at once
  assert property (second_pair |-> issue && header_ready)
  else $error("arn_hdr_unpack: second pair delayed");

  // Credit accounting
  assert property (credits <= CreditW'(DqDepth))
  else $error("arn_hdr_unpack: credits past the decision queue depth");

  assert property (issue_first |-> credits >= CreditW'(header_count))
  else $error("arn_hdr_unpack: headers issued without credit");

  assert property (OutstandingW'(release_count) <= outstanding)
  else $error("arn_hdr_unpack: more credits released than headers issued");

  assert property (outstanding <= OutstandingW'(DqDepth))
  else $error("arn_hdr_unpack: decision queue overrun");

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
    .issue(issue),
    .issue_first(issue_first),
    .second_pair(second_pair),
    .header_count(header_count),
    .credits(credits)
);
