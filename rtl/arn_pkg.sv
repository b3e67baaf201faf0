// Arnsberg-FW shared definitions

package arn_pkg;

  // Block sizes
  localparam int unsigned NUM_PORTS = 4;
  localparam int unsigned NUM_REGIONS = 128;
  localparam int unsigned NUM_WINDOWS = 64;
  localparam int unsigned NUM_REGULATORS = 16;
  localparam int unsigned NUM_TAGS = 1024;
  localparam int unsigned NUM_FAULT_SLOTS = 2048;
  localparam int unsigned NUM_READ_LINES = 1024;
  localparam int unsigned NUM_ORDER_SETS = 256;
  localparam int unsigned NUM_ORDER_WAYS = 8;
  localparam int unsigned NUM_ORDER_OVERFLOW = 32;
  localparam int unsigned RX_DEPTH = 64;
  localparam int unsigned WDB_DEPTH = 64;
  localparam int unsigned DQ_DEPTH = 16;
  localparam int unsigned LOG_DEPTH = 2048;
  localparam int unsigned LOG_BANKS = 8;
  localparam int unsigned LOG_COUNT_W = $clog2(LOG_DEPTH) + 1;
  localparam int unsigned LOG_ENTRY_W = 192;
  localparam int unsigned COAL_TIMER_W = 16;
  localparam int unsigned DROP_COUNT_W = 32;
  localparam int unsigned STAT_W = 32;

  // Flits and lines
  localparam int unsigned FLIT_BYTES = 128;
  localparam int unsigned FLIT_W = FLIT_BYTES * 8;
  localparam int unsigned SLOTS_PER_FLIT = 4;
  localparam int unsigned SLOT_W = FLIT_W / SLOTS_PER_FLIT;
  localparam int unsigned LINE_OFFSET_W = 7;
  localparam int unsigned MAX_LINES = 3;

  // Addresses and pages
  localparam int unsigned ADDR_W = 52;
  localparam int unsigned PAGE_OFFSET_W = 12;
  localparam int unsigned PAGE_W = ADDR_W - PAGE_OFFSET_W;
  localparam int unsigned LINE_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned LINES_PER_PAGE_W = PAGE_OFFSET_W - LINE_OFFSET_W;

  // Header fields
  localparam int unsigned OPCODE_W = 4;
  localparam int unsigned AMO_W = 3;
  localparam int unsigned RTAG_W = 12;
  localparam int unsigned SRC_W = 12;
  localparam int unsigned PART_W = 8;
  localparam int unsigned NUM_PARTITIONS = 1 << PART_W;
  localparam int unsigned STREAM_W = 6;
  localparam int unsigned LEN_W = 9;
  localparam int unsigned MAX_LEN = 256;
  localparam int unsigned DCOUNT_W = 2;
  localparam int unsigned CACHE_W = 4;
  localparam int unsigned QOS_W = 4;
  localparam int unsigned PRIORITY_W = 8;
  localparam int unsigned EPOCH_W = 2;
  localparam int unsigned NUM_EPOCHS = 1 << EPOCH_W;
  localparam int unsigned REGION_IDX_W = 7;
  localparam int unsigned WINDOW_IDX_W = 6;
  localparam int unsigned WINDOW_SIZE_W = 6;

  // Bandwidth regulators. The level holds 14 integer and 16 fraction bits of AXI data beats.
  localparam int unsigned REGULATOR_IDX_W = 4;
  localparam int unsigned RATE_W = 17;
  localparam int unsigned BURST_W = 14;
  localparam int unsigned LEVEL_FRAC_W = 16;
  localparam int unsigned LEVEL_W = BURST_W + LEVEL_FRAC_W;
  localparam int unsigned LIMIT_W = 11;
  localparam int unsigned OUTSTANDING_W = 11;
  localparam int unsigned REFUSAL_W = 32;
  localparam int unsigned MIN_BURST = 3;
  localparam int unsigned RESET_LIMIT = 1024;

  // AXI5 manager
  localparam int unsigned AXI_DATA_W = FLIT_W;
  localparam int unsigned AXI_STRB_W = AXI_DATA_W / 8;
  localparam int unsigned AXI_ADDR_W = ADDR_W;
  localparam int unsigned AXI_LEN_W = 8;
  localparam int unsigned AXI_SIZE_W = 3;
  localparam int unsigned AXI_BURST_W = 2;
  localparam int unsigned AXI_RESP_W = 2;
  localparam int unsigned AXI_ATOP_W = 6;
  localparam int unsigned AXI_PROT_W = 3;
  localparam logic [AXI_SIZE_W-1:0] AXI_SIZE_LINE = 3'd7;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [AXI_BURST_W-1:0] AXI_BURST_WRAP = 2'b10;
  localparam logic [AXI_PROT_W-1:0] AXI_PROT_DEFAULT = 3'b010;

  // APB4 widths
  localparam int unsigned APB_ADDR_W = 16;
  localparam int unsigned APB_DATA_W = 32;
  localparam int unsigned APB_STRB_W = APB_DATA_W / 8;

  // Request opcodes
  typedef enum logic [OPCODE_W-1:0] {
    OP_NOP            = 4'd0,
    OP_READ           = 4'd1,
    OP_WRITE          = 4'd2,
    OP_ATOMIC_STORE   = 4'd3,
    OP_ATOMIC_LOAD    = 4'd4,
    OP_ATOMIC_SWAP    = 4'd5,
    OP_ATOMIC_COMPARE = 4'd6
  } opcode_e;

  // Atomic operations in AWATOP[2:0]
  typedef enum logic [AMO_W-1:0] {
    AMO_ADD  = 3'd0,
    AMO_CLR  = 3'd1,
    AMO_EOR  = 3'd2,
    AMO_SET  = 3'd3,
    AMO_SMAX = 3'd4,
    AMO_SMIN = 3'd5,
    AMO_UMAX = 3'd6,
    AMO_UMIN = 3'd7
  } amo_e;

  // AWATOP per atomic type
  localparam logic [AXI_ATOP_W-1:0] ATOP_NONE = 6'b00_0000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_STORE = 6'b01_0000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_LOAD = 6'b10_0000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_SWAP = 6'b11_0000;
  localparam logic [AXI_ATOP_W-1:0] ATOP_COMPARE = 6'b11_0001;

  // Response status
  typedef enum logic [1:0] {
    ST_OK           = 2'd0,
    ST_POISON       = 2'd1,
    ST_FAULT        = 2'd2,
    ST_FABRIC_ERROR = 2'd3
  } status_e;

  // Reason codes. Their order is not the decision precedence, because TRANSLATE was added
  // after the response codes.
  typedef enum logic [3:0] {
    RSN_NONE       = 4'd0,
    RSN_OPCODE     = 4'd1,
    RSN_LENGTH     = 4'd2,
    RSN_ALIGN      = 4'd3,
    RSN_DCOUNT     = 4'd4,
    RSN_SOURCE     = 4'd5,
    RSN_PARTITION  = 4'd6,
    RSN_NO_MATCH   = 4'd7,
    RSN_STRADDLE   = 4'd8,
    RSN_PERMISSION = 4'd9,
    RSN_SLVERR     = 4'd10,
    RSN_DECERR     = 4'd11,
    RSN_TRANSLATE  = 4'd12,
    RSN_RATE       = 4'd13
  } reason_e;

  // Drop counters, TRANSLATE last
  localparam int unsigned NUM_VIOL_REASONS = 10;

  // AXI response codes
  typedef enum logic [AXI_RESP_W-1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // Request header slot
  typedef struct packed {
    logic [119:0] reserved2;
    logic [QOS_W-1:0] qos;
    logic [CACHE_W-1:0] cache;
    logic [11:0] reserved1;
    logic [ADDR_W-1:0] addr;
    logic [6:0] reserved0;
    logic [LEN_W-1:0] length;
    logic [DCOUNT_W-1:0] dcount;
    logic [STREAM_W-1:0] stream;
    logic [PART_W-1:0] partition;
    logic [SRC_W-1:0] source;
    logic [RTAG_W-1:0] rtag;
    logic unordered;
    amo_e amo;
    opcode_e opcode;
  } req_hdr_t;

  // Response header slot
  typedef struct packed {
    logic [213:0] reserved;
    logic [STREAM_W-1:0] stream;
    logic [SRC_W-1:0] source;
    logic [RTAG_W-1:0] rtag;
    logic [DCOUNT_W-1:0] dcount;
    reason_e reason;
    status_e status;
    opcode_e opcode;
  } rsp_hdr_t;

  // Request in the check pipeline
  typedef struct packed {
    opcode_e opcode;
    amo_e amo;
    logic unordered;
    logic [RTAG_W-1:0] rtag;
    logic [SRC_W-1:0] source;
    logic [PART_W-1:0] partition;
    logic [STREAM_W-1:0] stream;
    logic [DCOUNT_W-1:0] dcount;
    logic [LEN_W-1:0] length;
    logic [ADDR_W-1:0] addr;
    logic [CACHE_W-1:0] cache;
    logic [QOS_W-1:0] qos;
    reason_e malformed;
    logic [PAGE_W-1:0] start_page;
    logic straddle;
    logic [1:0] lines;
  } req_t;

  // Translation result
  typedef struct packed {
    // Keep the page as received, because the request carries the translated one.
    logic [PAGE_W-1:0] received_page;
    logic enabled;
    logic window_hit;
    logic [WINDOW_IDX_W-1:0] window;
  } xlat_t;

  // Governing regulator of a request
  typedef struct packed {
    logic valid;
    logic [REGULATOR_IDX_W-1:0] index;
  } regulator_t;

  // Range matcher decision
  typedef struct packed {
    req_t req;
    xlat_t xlat;
    regulator_t regulator;
    logic permit;
    reason_e reason;
    logic region_hit;
    logic [REGION_IDX_W-1:0] region;
    logic [EPOCH_W-1:0] epoch;
  } dec_t;

  // Region table entry
  typedef struct packed {
    logic enable;
    logic perm_read;
    logic perm_write;
    logic perm_atomic;
    logic [PRIORITY_W-1:0] priority_level;
    logic [PART_W-1:0] partition;
    logic [SRC_W-1:0] source_low;
    logic [SRC_W-1:0] source_high;
    logic [PAGE_W-1:0] base_page;
    logic [PAGE_W-1:0] limit_page;
  } region_t;

  // Shadow bank translation window
  typedef struct packed {
    logic enable;
    logic [PART_W-1:0] partition;
    logic [WINDOW_SIZE_W-1:0] size;
    logic [PAGE_W-1:0] in_base;
    logic [PAGE_W-1:0] out_base;
  } window_t;

  // Port identity settings
  typedef struct packed {
    logic [SRC_W-1:0] source_low;
    logic [SRC_W-1:0] source_high;
    logic [NUM_PARTITIONS-1:0] partition_mask;
  } ident_t;

  // Port violation record
  typedef struct packed {
    logic window_hit;
    logic [WINDOW_IDX_W-1:0] window;
    logic [PAGE_W-1:0] xlat_page;
    logic [SRC_W-1:0] source;
    logic [PART_W-1:0] partition;
    opcode_e opcode;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0] length;
    logic region_hit;
    logic [REGION_IDX_W-1:0] region;
    reason_e reason;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
  } viol_t;

  // Violation log entry. The release 1.0 fields stay in the low 128 bits.
  typedef struct packed {
    logic [16:0] reserved_high;
    logic window_hit;
    logic [WINDOW_IDX_W-1:0] window;
    logic [PAGE_W-1:0] xlat_page;
    logic [10:0] reserved_low;
    logic [1:0] port;
    logic [SRC_W-1:0] source;
    logic [PART_W-1:0] partition;
    opcode_e opcode;
    logic [ADDR_W-1:0] addr;
    logic [LEN_W-1:0] length;
    logic region_hit;
    logic [REGION_IDX_W-1:0] region;
    reason_e reason;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
  } log_entry_t;

  // Bridge address queue burst
  typedef struct packed {
    logic [ADDR_W-1:0] addr;
    logic [PAGE_W-1:0] next_page;
    logic split;
    logic [DCOUNT_W-1:0] first_len;
    logic [DCOUNT_W-1:0] second_len;
    logic [CACHE_W-1:0] cache;
    logic [QOS_W-1:0] qos;
  } bridge_burst_t;

  // Bridge write queue burst
  typedef struct packed {
    bridge_burst_t burst;
    logic [AXI_SIZE_W-1:0] size;
    logic [AXI_ATOP_W-1:0] atop;
  } bridge_write_t;

  // Bridge write data disposition
  typedef struct packed {
    logic forward;
    logic [DCOUNT_W-1:0] dcount;
    logic [DCOUNT_W-1:0] first_lines;
    logic [LINE_OFFSET_W-1:0] first_offset;
    logic [LINE_OFFSET_W-1:0] last_offset;
  } bridge_disposition_t;

  // Statistics counters, register order
  typedef enum logic [2:0] {
    STAT_ACCEPTED     = 3'd0,
    STAT_PERMITTED    = 3'd1,
    STAT_DENIED       = 3'd2,
    STAT_MALFORMED    = 3'd3,
    STAT_FABRIC_ERROR = 3'd4,
    STAT_RESPONSES    = 3'd5,
    STAT_REFUSED      = 3'd6
  } stat_e;

  localparam int unsigned NUM_STATS = 7;

  // Statistics events of one cycle
  typedef struct packed {
    logic [1:0] accepted;
    logic [1:0] permitted;
    logic [1:0] denied;
    logic [1:0] malformed;
    logic [1:0] fabric_error;
    logic [1:0] responses;
    logic [1:0] refused;
  } stat_event_t;

  // Opcode classes
  function automatic logic is_atomic(opcode_e opcode);
    return opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE};
  endfunction

  function automatic logic is_reserved_opcode(logic [OPCODE_W-1:0] opcode);
    return opcode > OP_ATOMIC_COMPARE;
  endfunction

  function automatic logic returns_data(opcode_e opcode);
    return opcode inside {OP_READ, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE};
  endfunction

  // One-hot drop counter select
  function automatic logic [NUM_VIOL_REASONS-1:0] drop_select(reason_e reason);
    logic [NUM_VIOL_REASONS-1:0] select;
    select = '0;
    case (reason)
      RSN_NONE: select = '0;
      RSN_OPCODE: select[0] = 1'b1;
      RSN_LENGTH: select[1] = 1'b1;
      RSN_ALIGN: select[2] = 1'b1;
      RSN_DCOUNT: select[3] = 1'b1;
      RSN_SOURCE: select[4] = 1'b1;
      RSN_PARTITION: select[5] = 1'b1;
      RSN_NO_MATCH: select[6] = 1'b1;
      RSN_STRADDLE: select[7] = 1'b1;
      RSN_PERMISSION: select[8] = 1'b1;
      RSN_SLVERR: select = '0;
      RSN_DECERR: select = '0;
      RSN_TRANSLATE: select[9] = 1'b1;
      RSN_RATE: select = '0;
      default: select = '0;
    endcase
    return select;
  endfunction

  // Log entry of a record
  function automatic log_entry_t log_entry(logic [1:0] port, viol_t record);
    log_entry_t entry;
    entry = '0;
    entry.window_hit = record.window_hit;
    entry.window = record.window;
    entry.xlat_page = record.xlat_page;
    entry.port = port;
    entry.source = record.source;
    entry.partition = record.partition;
    entry.opcode = record.opcode;
    entry.addr = record.addr;
    entry.length = record.length;
    entry.region_hit = record.region_hit;
    entry.region = record.region;
    entry.reason = record.reason;
    entry.stream = record.stream;
    entry.rtag = record.rtag;
    return entry;
  endfunction

  // Range matcher resolve groups
  function automatic int unsigned resolve_levels(int unsigned regions);
    return (regions > 2) ? $clog2(regions) : 1;
  endfunction

  function automatic int unsigned resolve_group_size(int unsigned regions);
    return 1 << ((resolve_levels(regions) + 1) / 2);
  endfunction

  function automatic int unsigned resolve_groups(int unsigned regions);
    return (1 << resolve_levels(regions)) / resolve_group_size(regions);
  endfunction

  function automatic int unsigned resolve_group_pairs(int unsigned regions);
    return resolve_group_size(regions) * (resolve_group_size(regions) - 1) / 2;
  endfunction

  // Bit of a pair in a group order word. The first index must be below the second.
  function automatic int unsigned resolve_pair(int unsigned first, int unsigned second,
                                               int unsigned group_size);
    return first * group_size - first * (first + 1) / 2 + second - first - 1;
  endfunction

endpackage
