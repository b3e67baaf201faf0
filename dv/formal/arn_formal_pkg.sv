// Formal reference decision

package arn_formal_pkg;
  import arn_pkg::*;

  localparam int unsigned FormalRegions = 8;
  localparam int unsigned FormalWindows = 4;
  localparam int unsigned SeqW = 8;
  // Addresses stay in the lowest pages and sources in the lowest IDs, to keep the
  // comparators that the solvers must match small. This also keeps every READ and WRITE
  // clear of the top of the address space.
  localparam int unsigned PageBits = 4;
  localparam int unsigned FormalPages = 1 << PageBits;
  localparam int unsigned SourceBits = 4;
  // Window sizes above PageBits act alike on these pages
  localparam int unsigned SizeBits = 3;

  // Header slots the source may fill, the others stay NOP, and the requests of one trace
  localparam int unsigned UsedSlots = 2;
  localparam int unsigned MaxRequests = 6;

  // Choices left to the solver in each cycle, driven from the top-level inputs because
  // an undriven variable read in two places becomes two independent values
  localparam int unsigned FormalTagW = 3;

  // Regulators of the port, and the settings that make a governed request's outcome certain
  // within one trace. With at most MaxRequests requests of up to three beats, a level that
  // started at a burst of DeepBurst or more always covers the tracked request, and a limit
  // of MaxRequests or more never binds.
  localparam int unsigned FormalRegulators = 2;
  localparam int unsigned FormalRegulatorW = 1;
  localparam int unsigned DeepBurst = MaxRequests * MAX_LINES;
  localparam int unsigned OpenLimit = MaxRequests;

  // Settings each regulator is written with, loaded at reset
  typedef struct packed {
    logic [PART_W-1:0]  partition;
    logic [RATE_W-1:0]  rate;
    logic [BURST_W-1:0] burst;
    logic [LIMIT_W-1:0] limit;
  } rate_setting_t;

  // Regulator register write of one cycle
  typedef struct packed {
    logic write;
    logic [FormalRegulatorW-1:0] index;
    logic [1:0] word;
    logic enable;
    rate_setting_t [FormalRegulators-1:0] setting;
  } rate_free_t;

  // Regulator of the tracked request, as the settings written so far decide it
  typedef struct packed {
    logic looked_up;
    logic governed;
    logic [FormalRegulatorW-1:0] index;
    logic decided;
    logic refuse;
    logic accept;
  } rate_verdict_t;

  // Table of one commit, as far as port 0 sees it
  typedef struct packed {
    window_t [FormalWindows-1:0] window;
    logic translate;
    region_t [FormalRegions-1:0] region;
    ident_t ident;
  } formal_table_t;

  typedef struct packed {
    logic offer;
    req_hdr_t [SLOTS_PER_FLIT-1:0] choice;
    logic commit;
    formal_table_t new_table;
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
    rate_free_t rate;
    logic [SeqW-1:0] pick;
    // Reset request of the harness simulation, unused by the proofs
    logic restart;
  } free_t;

  // Byte span of one header, as the request geometry defines it
  typedef struct packed {
    logic [ADDR_W-1:0] first_byte;
    logic [ADDR_W-1:0] last_byte;
    logic [PAGE_W-1:0] start_page;
    logic [PAGE_W-1:0] last_page;
    logic [1:0] lines;
    logic straddle;
  } span_t;

  function automatic logic legal_atomic_length(logic [LEN_W-1:0] length);
    return length inside {9'd1, 9'd2, 9'd4, 9'd8};
  endfunction

  function automatic logic legal_compare_length(logic [LEN_W-1:0] length);
    return length inside {9'd2, 9'd4, 9'd8, 9'd16, 9'd32};
  endfunction

  function automatic span_t span_of(req_hdr_t hdr);
    span_t span;
    logic [LEN_W-1:0] length;
    logic [LINE_W-1:0] first_line;
    logic [LINE_W-1:0] last_line;

    // Align an AtomicCompare to its full length
    length = (hdr.length == '0) ? LEN_W'(1) : hdr.length;
    span.first_byte = hdr.addr;
    if (hdr.opcode == OP_ATOMIC_COMPARE) begin
      span.first_byte = hdr.addr & ~ADDR_W'(length - 1'b1);
    end
    span.last_byte = span.first_byte + ADDR_W'(length) - 1'b1;

    // Take lines and pages from the first and last byte
    first_line = span.first_byte[ADDR_W-1:LINE_OFFSET_W];
    last_line = span.last_byte[ADDR_W-1:LINE_OFFSET_W];
    span.lines = 2'(last_line - first_line + 1'b1);
    span.start_page = span.first_byte[ADDR_W-1:PAGE_OFFSET_W];
    span.last_page = span.last_byte[ADDR_W-1:PAGE_OFFSET_W];
    span.straddle = span.start_page != span.last_page;
    return span;
  endfunction

  // Malformed checks in table order, NONE when well formed
  function automatic reason_e malformed_reason(req_hdr_t hdr);
    logic [3:0] code;
    span_t span;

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
    span = span_of(hdr);
    case (hdr.opcode)
      OP_READ:  if (hdr.dcount != '0) return RSN_DCOUNT;
      OP_WRITE: if (hdr.dcount != span.lines) return RSN_DCOUNT;
      default:  if (hdr.dcount != 2'd1) return RSN_DCOUNT;
    endcase
    return RSN_NONE;
  endfunction

  // Window size as a page count exponent, 41 to 63 taken as 40
  function automatic int unsigned window_log(window_t window);
    return (int'(window.size) > PAGE_W) ? PAGE_W : int'(window.size);
  endfunction

  // Page bits below the window size, which translation keeps
  function automatic logic [PAGE_W-1:0] offset_mask(window_t window);
    return ~({PAGE_W{1'b1}} << window_log(window));
  endfunction

  // Window hit of a request by its start page, straddle and partition
  function automatic logic window_hits(window_t window, logic [PAGE_W-1:0] page, logic straddle,
                                       logic [PART_W-1:0] partition);
    int unsigned size_log;
    logic last_page;
    size_log  = window_log(window);
    last_page = (page & offset_mask(window)) == offset_mask(window);
    return window.enable && window.partition == partition
        && (page >> size_log) == (window.in_base >> size_log) && !(straddle && last_page);
  endfunction

  function automatic logic [PAGE_W-1:0] window_page(window_t window, logic [PAGE_W-1:0] page);
    return (window.out_base & ~offset_mask(window)) | (page & offset_mask(window));
  endfunction

  // Start page that the regions judge, translated by the lowest-indexed window that hits
  typedef struct packed {
    logic hit;
    logic [PAGE_W-1:0] page;
  } judged_t;

  function automatic judged_t judged_page(req_hdr_t hdr, formal_table_t table_state);
    judged_t judged;
    span_t   span;
    span = span_of(hdr);
    judged.hit = 1'b0;
    judged.page = span.start_page;
    if (table_state.translate) begin
      for (int w = 0; w < FormalWindows; w++) begin
        if (!judged.hit && window_hits(
                table_state.window[w], span.start_page, span.straddle, hdr.partition
            )) begin
          judged.hit  = 1'b1;
          judged.page = window_page(table_state.window[w], span.start_page);
        end
      end
    end
    return judged;
  endfunction

  // Access decision of a well-formed header, NONE when permitted
  function automatic reason_e access_reason(req_hdr_t hdr, formal_table_t table_state);
    region_t [FormalRegions-1:0] region;
    ident_t ident;
    judged_t judged;
    logic [PAGE_W-1:0] last_page;
    logic found;
    int unsigned winner;
    logic grant;

    region = table_state.region;
    ident  = table_state.ident;
    if (hdr.source < ident.source_low || hdr.source > ident.source_high) begin
      return RSN_SOURCE;
    end
    if (!ident.partition_mask[hdr.partition]) begin
      return RSN_PARTITION;
    end
    judged = judged_page(hdr, table_state);
    if (table_state.translate && !judged.hit) begin
      return RSN_TRANSLATE;
    end

    // Find the winner on the judged pages, the lower index on equal priority
    last_page = judged.page + PAGE_W'(span_of(hdr).straddle);
    found = 1'b0;
    winner = 0;
    for (int r = 0; r < FormalRegions; r++) begin
      if (region[r].enable && region[r].base_page <= region[r].limit_page
          && region[r].base_page <= last_page && region[r].limit_page >= judged.page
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
    if (region[winner].base_page > judged.page || last_page > region[winner].limit_page) begin
      return RSN_STRADDLE;
    end
    case (hdr.opcode)
      OP_READ:  grant = region[winner].perm_read;
      OP_WRITE: grant = region[winner].perm_write;
      default:  grant = region[winner].perm_atomic;
    endcase
    return grant ? RSN_NONE : RSN_PERMISSION;
  endfunction

  function automatic reason_e decide(req_hdr_t hdr, formal_table_t table_state);
    reason_e reason;
    reason = malformed_reason(hdr);
    if (reason == RSN_NONE) begin
      reason = access_reason(hdr, table_state);
    end
    return reason;
  endfunction

  // Reasons of a well-formed request that the table denies
  function automatic logic access_denial(reason_e reason);
    return reason inside {RSN_SOURCE, RSN_PARTITION, RSN_TRANSLATE, RSN_NO_MATCH, RSN_STRADDLE,
                          RSN_PERMISSION};
  endfunction

  // AXI transfers a permitted request makes
  function automatic logic [1:0] bursts_of(req_hdr_t hdr);
    if (hdr.opcode == OP_READ || hdr.opcode == OP_WRITE) begin
      return span_of(hdr).straddle ? 2'd2 : 2'd1;
    end
    return 2'd1;
  endfunction

  function automatic logic uses_ar(req_hdr_t hdr);
    return hdr.opcode == OP_READ;
  endfunction

  // Data flits of the response header
  function automatic logic [DCOUNT_W-1:0] response_dcount(req_hdr_t hdr, reason_e reason);
    if (reason inside {RSN_OPCODE, RSN_LENGTH, RSN_ALIGN, RSN_DCOUNT, RSN_RATE}) begin
      return '0;
    end
    if (hdr.opcode == OP_READ) begin
      return span_of(hdr).lines;
    end
    // Count a fabric error as OK
    if (!(reason inside {RSN_NONE, RSN_SLVERR, RSN_DECERR})) begin
      return '0;
    end
    return (hdr.opcode inside {OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}) ? 2'd1 : 2'd0;
  endfunction

endpackage
