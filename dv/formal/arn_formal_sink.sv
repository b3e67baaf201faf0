// Formal response link

module arn_formal_sink
  import arn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic free_ready,

    arn_flit_if.sink link_tx,

    output logic header_fire,
    output logic [SLOTS_PER_FLIT-1:0] slot_used,
    output rsp_hdr_t [SLOTS_PER_FLIT-1:0] slot_hdr,
    output logic framing_ok,
    output logic stable_ok
);

  localparam int unsigned DataW = 4;
  localparam int unsigned FieldsW = OPCODE_W + 2 + 4 + DCOUNT_W + RTAG_W + SRC_W + STREAM_W;

  logic expect_header;
  logic [DataW-1:0] data_left;
  logic [DataW-1:0] data_declared;
  logic stalled;
  logic [SLOTS_PER_FLIT-1:0][FieldsW-1:0] fields;
  logic [SLOTS_PER_FLIT-1:0][FieldsW-1:0] stalled_fields;

  assign link_tx.ready = free_ready;
  assign header_fire   = link_tx.valid && link_tx.ready && expect_header;

  // Split a header flit into its slots
  always_comb begin
    data_declared = '0;
    framing_ok = 1'b1;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      slot_hdr[slot]  = link_tx.flit[slot*SLOT_W+:SLOT_W];
      slot_used[slot] = header_fire && slot_hdr[slot].opcode != OP_NOP;
      if (slot_used[slot]) begin
        data_declared = data_declared + DataW'(slot_hdr[slot].dcount);
      end

      // Used slots first, then all-zero slots
      if (header_fire && slot_hdr[slot].opcode == OP_NOP && slot_hdr[slot] != '0) begin
        framing_ok = 1'b0;
      end
      if (slot > 0 && slot_used[slot] && !slot_used[slot-1]) begin
        framing_ok = 1'b0;
      end
    end
    if (header_fire && !slot_used[0]) begin
      framing_ok = 1'b0;
    end
  end

  // Follow the framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_header <= 1'b1;
      data_left <= '0;
    end else if (header_fire) begin
      data_left <= data_declared;
      expect_header <= data_declared == '0;
    end else if (link_tx.valid && link_tx.ready) begin
      data_left <= data_left - 1'b1;
      expect_header <= data_left == DataW'(1);
    end
  end

  // Hold valid and header fields while the link stalls. Data flit payload is left out,
  // because no proof reads it.
  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      fields[slot] = link_tx.flit[slot*SLOT_W+:FieldsW];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stalled <= 1'b0;
    end else begin
      stalled <= link_tx.valid && !link_tx.ready;
    end
    stalled_fields <= fields;
  end

  assign stable_ok = !stalled || (link_tx.valid && fields == stalled_fields);

endmodule
