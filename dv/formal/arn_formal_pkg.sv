// Formal reference decision

package arn_formal_pkg;
  import arn_pkg::*;

  localparam int unsigned FormalRegions = 8;
  localparam int unsigned SeqW = 8;
  // Addresses stay in the lowest pages and sources in the lowest IDs, to keep the
  // comparators that the solvers must match small. This also keeps every READ and WRITE
  // clear of the top of the address space.
  localparam int unsigned PageBits = 4;
  localparam int unsigned SourceBits = 4;

  // Header slots the source may fill, the others stay NOP, and the requests of one trace
  localparam int unsigned UsedSlots = 2;
  localparam int unsigned MaxRequests = 6;

  // Choices left to the solver in each cycle, driven from the top-level inputs because
  // an undriven variable read in two places becomes two independent values
  localparam int unsigned FormalTagW = 3;

  typedef struct packed {
    logic offer;
    req_hdr_t [SLOTS_PER_FLIT-1:0] choice;
    logic commit;
    region_t [FormalRegions-1:0] new_region;
    ident_t new_ident;
    logic arready;
    logic awready;
    logic wready;
    logic rvalid;
    logic [FormalTagW-1:0] rid;
    logic [AXI_RESP_W-1:0] rresp;
    logic bvalid;
    logic [FormalTagW-1:0] bid;
    logic [AXI_RESP_W-1:0] bresp;
    logic tx_ready;
  } free_t;

  // Window of one header, as the request geometry defines it
  typedef struct packed {
    logic [ADDR_W-1:0] first_byte;
    logic [ADDR_W-1:0] last_byte;
    logic [PAGE_W-1:0] start_page;
    logic [PAGE_W-1:0] last_page;
    logic [1:0] lines;
    logic straddle;
  } window_t;

  function automatic logic legal_atomic_length(logic [LEN_W-1:0] length);
    return length inside {9'd1, 9'd2, 9'd4, 9'd8};
  endfunction

  function automatic logic legal_compare_length(logic [LEN_W-1:0] length);
    return length inside {9'd2, 9'd4, 9'd8, 9'd16, 9'd32};
  endfunction

  function automatic window_t window_of(req_hdr_t hdr);
    window_t window;
    logic [LEN_W-1:0] length;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;

    // Align an AtomicCompare to its full length
    length = (hdr.length == '0) ? LEN_W'(1) : hdr.length;
    window.first_byte = hdr.addr;
    if (hdr.opcode == OP_ATOMIC_COMPARE) begin
      window.first_byte = hdr.addr & ~ADDR_W'(length - 1'b1);
    end
    window.last_byte = window.first_byte + ADDR_W'(length) - 1'b1;

    // Take lines and pages from the first and last byte
    first_line = window.first_byte[ADDR_W-1:LINE_OFFSET_W];
    last_line = window.last_byte[ADDR_W-1:LINE_OFFSET_W];
    window.lines = 2'(last_line - first_line + 1'b1);
    window.start_page = window.first_byte[ADDR_W-1:PAGE_OFFSET_W];
    window.last_page = window.last_byte[ADDR_W-1:PAGE_OFFSET_W];
    window.straddle = window.start_page != window.last_page;
    return window;
  endfunction

  // Malformed checks in table order, NONE when well formed
  function automatic reason_e malformed_reason(req_hdr_t hdr);
    logic [3:0] code;
    window_t window;

    code = hdr.opcode;
    if (code > 4'd6) begin
      return RSN_OPCODE;
    end

    // Check the length
    case (hdr.opcode)
      OP_READ, OP_WRITE: begin
        if (hdr.length == '0 || hdr.length > LEN_W'(MAX_LEN)) return RSN_LENGTH;
      end
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP: begin
        if (!legal_atomic_length(hdr.length)) return RSN_LENGTH;
      end
      OP_ATOMIC_COMPARE: begin
        if (!legal_compare_length(hdr.length)) return RSN_LENGTH;
      end
      default: ;
    endcase

    // Check the alignment
    case (hdr.opcode)
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP: begin
        if ((hdr.addr & ADDR_W'(hdr.length - 1'b1)) != '0) return RSN_ALIGN;
      end
      OP_ATOMIC_COMPARE: begin
        if ((hdr.addr & ADDR_W'((hdr.length >> 1) - 1'b1)) != '0) return RSN_ALIGN;
      end
      default: ;
    endcase

    // Check the declared data flits
    window = window_of(hdr);
    case (hdr.opcode)
      OP_READ:  if (hdr.dcount != '0) return RSN_DCOUNT;
      OP_WRITE: if (hdr.dcount != window.lines) return RSN_DCOUNT;
      default:  if (hdr.dcount != 2'd1) return RSN_DCOUNT;
    endcase
    return RSN_NONE;
  endfunction

  // Access decision of a well-formed header, NONE when permitted
  function automatic reason_e access_reason(req_hdr_t hdr, region_t [FormalRegions-1:0] region,
                                            ident_t ident);
    window_t window;
    logic found;
    int unsigned winner;
    logic grant;

    if (hdr.source < ident.source_low || hdr.source > ident.source_high) begin
      return RSN_SOURCE;
    end
    if (!ident.partition_mask[hdr.partition]) begin
      return RSN_PARTITION;
    end

    // Find the winner, the lower index on equal priority
    window = window_of(hdr);
    found  = 1'b0;
    winner = 0;
    for (int r = 0; r < FormalRegions; r++) begin
      if (region[r].enable && region[r].base_page <= region[r].limit_page
          && region[r].base_page <= window.last_page && region[r].limit_page >= window.start_page
          && region[r].source_low <= hdr.source && hdr.source <= region[r].source_high
          && region[r].partition == hdr.partition) begin
        if (!found || region[r].priority_level > region[winner].priority_level) begin
          found  = 1'b1;
          winner = r;
        end
      end
    end
    if (!found) begin
      return RSN_NO_MATCH;
    end

    // Check cover and grant of the winner only
    if (region[winner].base_page > window.start_page
        || window.last_page > region[winner].limit_page) begin
      return RSN_STRADDLE;
    end
    case (hdr.opcode)
      OP_READ:  grant = region[winner].perm_read;
      OP_WRITE: grant = region[winner].perm_write;
      default:  grant = region[winner].perm_atomic;
    endcase
    return grant ? RSN_NONE : RSN_PERMISSION;
  endfunction

  function automatic reason_e decide(req_hdr_t hdr, region_t [FormalRegions-1:0] region,
                                     ident_t ident);
    reason_e reason;
    reason = malformed_reason(hdr);
    if (reason == RSN_NONE) begin
      reason = access_reason(hdr, region, ident);
    end
    return reason;
  endfunction

  // AXI transfers a permitted request makes
  function automatic logic [1:0] bursts_of(req_hdr_t hdr);
    if (hdr.opcode == OP_READ || hdr.opcode == OP_WRITE) begin
      return window_of(hdr).straddle ? 2'd2 : 2'd1;
    end
    return 2'd1;
  endfunction

  function automatic logic uses_ar(req_hdr_t hdr);
    return hdr.opcode == OP_READ;
  endfunction

  // Data flits of the response header
  function automatic logic [DCOUNT_W-1:0] response_dcount(req_hdr_t hdr, reason_e reason);
    if (reason inside {RSN_OPCODE, RSN_LENGTH, RSN_ALIGN, RSN_DCOUNT}) begin
      return '0;
    end
    if (hdr.opcode == OP_READ) begin
      return window_of(hdr).lines;
    end
    if (reason != RSN_NONE) begin
      return '0;
    end
    return (hdr.opcode inside {OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}) ? 2'd1 : 2'd0;
  endfunction

endpackage
