// Bridge proof reference

package arn_formal_bridge_pkg;
  import arn_pkg::*;
  import arn_formal_pkg::*;

  localparam int unsigned BridgeTags = 8;
  localparam int unsigned BridgeTagW = $clog2(BridgeTags);
  localparam int unsigned BridgeDepth = 2;
  // Flit counts wrap at this width, far above the gap between flits received and declared
  localparam int unsigned FlitSeqW = 5;
  // Declared flits still to come, at most two records of three lines
  localparam int unsigned FlitHistoryW = 3;
  localparam int unsigned FlitHistory = 1 << FlitHistoryW;
  localparam int unsigned OrderW = 4;

  // Inputs of one cycle. R and B stay idle, because the bridge only registers them.
  typedef struct packed {
    logic [1:0] issue_valid;
    logic [1:0] issue_permit;
    logic [1:0][BridgeTagW-1:0] issue_tag;
    req_t [1:0] issue_req;
    logic data_valid;
    logic data_mark;
    logic arready;
    logic awready;
    logic wready;
  } bridge_free_t;

  // Bursts and W beats a tag still owes on AXI, and its turn on its channel
  typedef struct packed {
    logic read;
    logic split;
    logic [1:0] bursts_left;
    logic [1:0] beats_left;
    logic [OrderW-1:0] order;
  } owed_t;

  // Burst fields of one request
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [ADDR_W-1:0] next_page_addr;
    logic [AXI_LEN_W-1:0] first_len;
    logic [AXI_LEN_W-1:0] second_len;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_ATOP_W-1:0] atop;
    logic [CACHE_W-1:0] cache;
    logic [QOS_W-1:0] qos;
  } burst_expect_t;

  function automatic req_hdr_t header_of(req_t req);
    req_hdr_t hdr;
    hdr = '0;
    hdr.opcode = req.opcode;
    hdr.amo = req.amo;
    hdr.addr = req.addr;
    hdr.length = req.length;
    hdr.dcount = req.dcount;
    return hdr;
  endfunction

  // Tracker rules for a permitted record: well formed, geometry as the byte span gives it
  function automatic logic permitted_legal(req_t req);
    req_hdr_t hdr;
    span_t span;
    hdr  = header_of(req);
    span = span_of(hdr);
    return req.opcode != OP_NOP && malformed_reason(
        hdr
    ) == RSN_NONE && span.last_byte >= span.first_byte && req.start_page == span.start_page &&
        req.straddle == span.straddle && req.lines == span.lines;
  endfunction

  function automatic logic [AXI_SIZE_W-1:0] log2_length(logic [LEN_W-1:0] length);
    logic [AXI_SIZE_W-1:0] size;
    size = '0;
    for (int b = 0; b < LEN_W; b++) begin
      if (length[b]) size = AXI_SIZE_W'(b);
    end
    return size;
  endfunction

  // Bursts and beats a permitted record owes, from the AXI5 manager rules
  function automatic owed_t owed_of(req_t req);
    owed_t owed;
    span_t span;
    span = span_of(header_of(req));
    owed = '0;
    owed.read = req.opcode == OP_READ;
    if (req.opcode == OP_READ || req.opcode == OP_WRITE) begin
      owed.split = span.straddle;
      owed.bursts_left = span.straddle ? 2'd2 : 2'd1;
      owed.beats_left = (req.opcode == OP_WRITE) ? span.lines : 2'd0;
    end else begin
      owed.bursts_left = 2'd1;
      owed.beats_left  = 2'd1;
    end
    return owed;
  endfunction

  function automatic burst_expect_t burst_fields(req_t req);
    burst_expect_t burst;
    span_t span;
    logic [LINE_W-1:0] first_line;
    logic [1:0] lines_first;

    // Split at the end of the first page
    span = span_of(header_of(req));
    first_line = span.first_byte[ADDR_W-1:LINE_OFFSET_W];
    lines_first = span.lines;
    if (span.straddle) begin
      lines_first = 2'((1 << LINES_PER_PAGE_W) - int'(first_line[LINES_PER_PAGE_W-1:0]));
    end

    burst = '0;
    burst.addr = req.addr;
    burst.next_page_addr = {span.start_page + 1'b1, PAGE_OFFSET_W'(0)};
    burst.cache = req.cache;
    burst.qos = req.qos;
    if (req.opcode == OP_READ || req.opcode == OP_WRITE) begin
      burst.first_len = AXI_LEN_W'(lines_first - 1'b1);
      burst.second_len = AXI_LEN_W'(span.lines - lines_first - 1'b1);
      burst.size = AXI_SIZE_LINE;
      burst.atop = ATOP_NONE;
    end else begin
      burst.size = log2_length(req.length);
      case (req.opcode)
        OP_ATOMIC_STORE: burst.atop = ATOP_STORE | AXI_ATOP_W'(req.amo);
        OP_ATOMIC_LOAD: burst.atop = ATOP_LOAD | AXI_ATOP_W'(req.amo);
        OP_ATOMIC_SWAP: burst.atop = ATOP_SWAP;
        default: burst.atop = ATOP_COMPARE;
      endcase
    end
    return burst;
  endfunction

endpackage
