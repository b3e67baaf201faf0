// Header unpacker

module arn_hdr_unpack
  import arn_pkg::*;
#(
    parameter  int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned CreditW = $clog2(DqDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    arn_flit_if.sink  header_in,
    arn_dec_if.credit dq_credit,
    arn_req_if.source req_out
);

  localparam int unsigned NumLanes = 2;
  localparam int unsigned SlotCountW = $clog2(SLOTS_PER_FLIT + 1);
  localparam logic [LEN_W-1:0] AtomicMaxLen = LEN_W'(8);
  localparam logic [LEN_W-1:0] CompareMinLen = LEN_W'(2);
  localparam logic [LEN_W-1:0] CompareMaxLen = LEN_W'(32);

  req_hdr_t [SLOTS_PER_FLIT-1:0] slot_hdr;
  req_t [SLOTS_PER_FLIT-1:0] slot_req;
  logic [SLOTS_PER_FLIT-1:0] slot_used;
  logic [SLOTS_PER_FLIT-1:0][SlotCountW-1:0] slot_rank;
  logic [SlotCountW-1:0] header_count;

  logic [NumLanes-1:0][SLOTS_PER_FLIT-1:0] lane_select;
  logic [NumLanes-1:0][SLOTS_PER_FLIT-1:0] second_select;
  logic [NumLanes-1:0] lane_valid;
  logic [NumLanes-1:0] second_valid;
  req_t [NumLanes-1:0] lane_req;
  req_t [NumLanes-1:0] second_req;

  logic second_pair;
  logic [NumLanes-1:0] second_pending;
  req_t [NumLanes-1:0] second_held;
  logic [CreditW-1:0] credits;
  logic [CreditW-1:0] credits_taken;
  logic credit_ok;
  logic take;
  logic issue_first;

  if (DqDepth < SLOTS_PER_FLIT) begin : g_depth_check
    $error("arn_hdr_unpack: DqDepth must cover the headers of one flit");
  end

  function automatic logic is_power_of_two(logic [LEN_W-1:0] value);
    return (value != '0) && ((value & (value - 1'b1)) == '0);
  endfunction

  // Decode one header slot. The lint waiver covers the reserved bits, which are ignored.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic req_t unpack_slot(req_hdr_t hdr);
    /* verilator lint_on UNUSEDSIGNAL */
    req_t unpacked;
    logic [LEN_W-1:0] length_mask;
    logic [LEN_W-1:0] align_mask;
    logic [ADDR_W-1:0] first_byte;
    logic [PAGE_OFFSET_W:0] page_end;
    logic [1:0] line_step;
    logic length_ok;
    logic align_ok;
    logic dcount_ok;

    // Copy fields
    unpacked = '0;
    unpacked.opcode = hdr.opcode;
    unpacked.amo = hdr.amo;
    unpacked.unordered = hdr.unordered;
    unpacked.rtag = hdr.rtag;
    unpacked.source = hdr.source;
    unpacked.partition = hdr.partition;
    unpacked.stream = hdr.stream;
    unpacked.dcount = hdr.dcount;
    unpacked.length = hdr.length;
    unpacked.addr = hdr.addr;
    unpacked.cache = hdr.cache;
    unpacked.qos = hdr.qos;

    // Align an AtomicCompare window to its full length, although the address itself need only
    // be aligned to half of it.
    length_mask = hdr.length - 1'b1;
    first_byte = hdr.addr;
    if (hdr.opcode == OP_ATOMIC_COMPARE) begin
      first_byte = hdr.addr & ~ADDR_W'(length_mask);
    end

    // Count pages and lines
    page_end = {1'b0, first_byte[PAGE_OFFSET_W-1:0]} + (PAGE_OFFSET_W + 1)'(length_mask);
    line_step = 2'(((LEN_W + 1)'(first_byte[LINE_OFFSET_W-1:0]) + (LEN_W + 1)'(length_mask)) >>
        LINE_OFFSET_W);
    unpacked.start_page = first_byte[ADDR_W-1:PAGE_OFFSET_W];
    unpacked.straddle = page_end[PAGE_OFFSET_W];
    unpacked.lines = line_step + 2'd1;

    // Check length, alignment, data count
    align_mask = length_mask;
    if (hdr.opcode == OP_ATOMIC_COMPARE) begin
      align_mask = (hdr.length >> 1) - 1'b1;
    end

    unique case (hdr.opcode)
      OP_READ, OP_WRITE: begin
        length_ok = (hdr.length != '0) && (hdr.length <= LEN_W'(MAX_LEN));
        align_ok  = 1'b1;
      end
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP: begin
        length_ok = is_power_of_two(hdr.length) && (hdr.length <= AtomicMaxLen);
        align_ok  = (hdr.addr[LEN_W-1:0] & align_mask) == '0;
      end
      OP_ATOMIC_COMPARE: begin
        length_ok = is_power_of_two(hdr.length) && (hdr.length >= CompareMinLen) &&
            (hdr.length <= CompareMaxLen);
        align_ok = (hdr.addr[LEN_W-1:0] & align_mask) == '0;
      end
      default: begin
        length_ok = 1'b1;
        align_ok  = 1'b1;
      end
    endcase

    unique case (hdr.opcode)
      OP_READ:  dcount_ok = (hdr.dcount == '0);
      OP_WRITE: dcount_ok = (hdr.dcount == unpacked.lines);
      default:  dcount_ok = (hdr.dcount == DCOUNT_W'(1));
    endcase

    // Pick the first failing check
    if (is_reserved_opcode(hdr.opcode)) begin
      unpacked.malformed = RSN_OPCODE;
    end else if (!length_ok) begin
      unpacked.malformed = RSN_LENGTH;
    end else if (!align_ok) begin
      unpacked.malformed = RSN_ALIGN;
    end else if (!dcount_ok) begin
      unpacked.malformed = RSN_DCOUNT;
    end else begin
      unpacked.malformed = RSN_NONE;
    end

    return unpacked;
  endfunction

  // Unpack every slot in parallel
  assign slot_hdr = header_in.flit;

  always_comb begin
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      slot_req[slot]  = unpack_slot(slot_hdr[slot]);
      slot_used[slot] = (slot_hdr[slot].opcode != OP_NOP);
    end
  end

  // Rank the non-NOP headers
  always_comb begin
    header_count = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      slot_rank[slot] = header_count;
      header_count = header_count + SlotCountW'(slot_used[slot]);
    end
  end

  // Split ranks into two pairs
  always_comb begin
    for (int lane = 0; lane < NumLanes; lane++) begin
      lane_req[lane]   = '0;
      second_req[lane] = '0;
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        lane_select[lane][slot] = slot_used[slot] && (slot_rank[slot] == SlotCountW'(lane));
        second_select[lane][slot] = slot_used[slot] &&
            (slot_rank[slot] == SlotCountW'(NumLanes + lane));
        if (lane_select[lane][slot]) begin
          lane_req[lane] = lane_req[lane] | slot_req[slot];
        end
        if (second_select[lane][slot]) begin
          second_req[lane] = second_req[lane] | slot_req[slot];
        end
      end
      lane_valid[lane]   = |lane_select[lane];
      second_valid[lane] = |second_select[lane];
    end
  end

  // Take the whole flit only with credits for every header. The second pair issues from its
  // own register, so the receive buffer head moves on.
  assign credit_ok = (credits >= CreditW'(header_count));
  assign header_in.ready = rst_n && !second_pair && credit_ok;
  assign take = header_in.valid && header_in.ready;
  assign issue_first = take && (header_count != '0);
  assign second_pair = second_pending[0];

  assign credits_taken = issue_first ? CreditW'(header_count) : '0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      second_pending <= '0;
      credits <= CreditW'(DqDepth);
    end else begin
      second_pending <= issue_first ? second_valid : '0;
      credits <= credits - credits_taken + CreditW'(dq_credit.release_count);
    end
  end

  always_ff @(posedge clk) begin
    if (issue_first) begin
      second_held <= second_req;
    end
  end

  // Register the pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_out.valid <= '0;
    end else if (second_pair) begin
      req_out.valid <= second_pending;
    end else begin
      req_out.valid <= issue_first ? lane_valid : '0;
    end
  end

  always_ff @(posedge clk) begin
    if (second_pair) begin
      req_out.req <= second_held;
    end else if (issue_first) begin
      req_out.req <= lane_req;
    end
  end

endmodule
