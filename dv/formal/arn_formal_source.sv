// Formal request link

module arn_formal_source
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic offer,
    input req_hdr_t [SLOTS_PER_FLIT-1:0] choice,

    arn_flit_if.source link_rx,

    output logic header_fire,
    output logic [SLOTS_PER_FLIT-1:0] slot_used,
    output logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] slot_seq,
    output req_hdr_t [SLOTS_PER_FLIT-1:0] slot_hdr,
    output logic data_fire,
    output logic [SeqW-1:0] accepted
);

  localparam int unsigned SeqLimit = MaxRequests - UsedSlots + 1;
  localparam int unsigned DataW = 4;

  req_hdr_t [SLOTS_PER_FLIT-1:0] held_hdr;
  req_hdr_t [SLOTS_PER_FLIT-1:0] next_hdr;
  logic held;
  logic expect_header;
  logic [DataW-1:0] data_left;
  logic [DataW-1:0] data_declared;
  logic [SeqW-1:0] rank;

  // Stamp each header with its sequence number
  always_comb begin
    rank = accepted;
    data_declared = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      next_hdr[slot] = held ? held_hdr[slot] : choice[slot];
      next_hdr[slot].addr = ADDR_W'(next_hdr[slot].addr[PAGE_OFFSET_W+PageBits-1:0]);
      next_hdr[slot].source = SRC_W'(next_hdr[slot].source[SourceBits-1:0]);
      if (slot >= UsedSlots) begin
        next_hdr[slot] = '0;
      end
      next_hdr[slot].reserved0 = '0;
      next_hdr[slot].reserved1 = '0;
      next_hdr[slot].reserved2 = '0;
      next_hdr[slot].rtag = {next_hdr[slot].unordered, 3'b000, rank};
      next_hdr[slot].cache = rank[CACHE_W-1:0];
      next_hdr[slot].qos = rank[SeqW-1:CACHE_W];
      slot_used[slot] = next_hdr[slot].opcode != OP_NOP;
      slot_seq[slot] = rank;
      if (slot_used[slot]) begin
        rank = rank + 1'b1;
        data_declared = data_declared + DataW'(next_hdr[slot].dcount);
      end
    end
  end

  assign slot_hdr = next_hdr;

  // Drive header flits from the choices and data flits as zero
  assign link_rx.valid = rst_n && (held || (offer && (!expect_header || accepted < SeqW'(SeqLimit))));
  assign link_rx.flit = expect_header ? FLIT_W'(next_hdr) : '0;
  assign header_fire = link_rx.valid && link_rx.ready && expect_header;
  assign data_fire = link_rx.valid && link_rx.ready && !expect_header;

  // Keep an offered flit until it is taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held <= 1'b0;
    end else begin
      held <= link_rx.valid && !link_rx.ready;
    end
    held_hdr <= next_hdr;
  end

  // Follow the framing
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_header <= 1'b1;
      data_left <= '0;
      accepted <= '0;
    end else begin
      if (header_fire) begin
        accepted <= rank;
        data_left <= data_declared;
        expect_header <= data_declared == '0;
      end else if (data_fire) begin
        data_left <= data_left - 1'b1;
        expect_header <= data_left == DataW'(1);
      end
    end
  end

endmodule
