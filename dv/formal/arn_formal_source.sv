// Formal request link

module arn_formal_source
  import arn_pkg::*;
  import arn_formal_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic offer,
    input req_hdr_t [SLOTS_PER_FLIT-1:0] choice,
    input logic [SeqW-1:0] marked,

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
  logic [SLOTS_PER_FLIT-1:0][DataW-1:0] slot_data_left;
  logic [SLOTS_PER_FLIT-1:0][SeqW-1:0] slot_data_seq;
  logic [SLOTS_PER_FLIT-1:0] data_owner;
  logic [SeqW-1:0] data_seq;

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

  // Find the header of the next data flit, the first slot that still owes one
  always_comb begin
    logic earlier;
    earlier  = 1'b0;
    data_seq = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      data_owner[slot] = !earlier && slot_data_left[slot] != '0;
      if (data_owner[slot]) begin
        data_seq = slot_data_seq[slot];
      end
      earlier = earlier || slot_data_left[slot] != '0;
    end
  end

  // Drive header flits from the choices, and data flits as zero but for the mark
  assign link_rx.valid = rst_n && (held || (offer && (!expect_header || accepted < SeqW'(SeqLimit))));
  assign link_rx.flit = expect_header ? FLIT_W'(next_hdr) : FLIT_W'(data_seq == marked);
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

  // Keep the data flits each slot of the last header flit still owes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      slot_data_left <= '0;
    end else if (header_fire) begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        slot_data_left[slot] <= slot_used[slot] ? DataW'(next_hdr[slot].dcount) : '0;
        slot_data_seq[slot]  <= slot_seq[slot];
      end
    end else if (data_fire) begin
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        if (slot_data_left[slot] != '0 && data_owner[slot]) begin
          slot_data_left[slot] <= slot_data_left[slot] - 1'b1;
        end
      end
    end
  end

endmodule
