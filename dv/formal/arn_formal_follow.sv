// Tracked request of a proof

module arn_formal_follow
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [SeqW-1:0] tracked,

    input logic rx_header_fire,
    input logic [SLOTS_PER_FLIT-1:0] rx_used,
    input logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] rx_seq,
    input req_hdr_t [SLOTS_PER_FLIT-1:0] rx_hdr,
    input formal_table_t table_state,

    output logic accepted,
    output req_hdr_t hdr,
    output logic [15:0] reasons,
    output logic permitted,
    output logic denied,
    // Start pages on AXI of the tables that permit the request
    output logic [FormalPages-1:0] permitted_page
);

  logic [15:0] reasons_before;
  logic [FormalPages-1:0] permitted_page_before;
  reason_e reason_now;
  judged_t judged_now;

  // Capture the tracked header as it is accepted
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      accepted <= 1'b0;
    end else begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        if (rx_header_fire && rx_used[slot] && rx_seq[slot] == tracked) begin
          accepted <= 1'b1;
          hdr <= rx_hdr[slot];
        end
      end
    end
  end

  // Collect the outcome under every table active since the cycle after acceptance,
  // because a request accepted before a commit may be compared under either table
  assign reason_now = decide(hdr, table_state);
  assign judged_now = judged_page(hdr, table_state);
  assign reasons = reasons_before | (accepted ? (16'd1 << reason_now) : 16'd0);
  assign permitted = reasons[RSN_NONE];
  assign denied = (reasons & ~16'd1) != '0;
  assign permitted_page = permitted_page_before
      | ((accepted && reason_now == RSN_NONE) ? (1 << judged_now.page[PageBits-1:0]) : '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reasons_before <= '0;
      permitted_page_before <= '0;
    end else begin
      reasons_before <= reasons;
      permitted_page_before <= permitted_page;
    end
  end

endmodule
