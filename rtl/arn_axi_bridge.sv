// AXI5 bridge

module arn_axi_bridge
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned WdbDepth = WDB_DEPTH,
    // Hold the burst of every tag, because a queued burst holds its tag until its response
    // leaves. Room for two is asked while all tags but one can be queued, hence two more.
    parameter int unsigned ArDepth = NumTags + 2,
    parameter int unsigned AwDepth = NumTags + 2,
    // Size the disposition queue for a full write data buffer of one-line records, one flit of
    // headers whose data is still to come and the pair kept free for the tracker. A smaller queue
    // makes decisions, and the faults behind them, wait for W beats.
    parameter int unsigned DispositionDepth = WdbDepth + 2 * SLOTS_PER_FLIT,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic rst_n,

    arn_flit_if.sink data_in,
    arn_issue_if.sink issue,
    arn_axi_if.manager axi,
    arn_fabric_rsp_if.source fabric_rsp
);

  localparam int unsigned LinesPerPage = 1 << LINES_PER_PAGE_W;
  localparam int unsigned MaxAtomicSize = (1 << AXI_SIZE_W) - 1;
  localparam int unsigned ArEntryW = TagW + $bits(bridge_burst_t);
  localparam int unsigned AwEntryW = TagW + $bits(bridge_write_t);
  // Keep queues of up to 16 entries in flops, and give deeper ones a front of 8, which a transfer
  // of one back store word per cycle keeps filled
  localparam int unsigned FlatDepth = 16;
  localparam int unsigned AddrFrontDepth = 8;

  req_t [1:0] req;
  logic [1:0] ar_push;
  logic [1:0] aw_push;
  bridge_burst_t [1:0] read_in;
  bridge_write_t [1:0] write_in;
  logic [1:0][ArEntryW-1:0] ar_entry_in;
  logic [1:0][AwEntryW-1:0] aw_entry_in;

  logic [1:0] disposition_push;
  logic [1:0] disposition_forward;
  logic [1:0][DCOUNT_W-1:0] disposition_dcount;
  logic [1:0][DCOUNT_W-1:0] disposition_first_lines;
  logic [1:0][LINE_OFFSET_W-1:0] disposition_first_offset;
  logic [1:0][LINE_OFFSET_W-1:0] disposition_last_offset;
  logic write_room;

  logic [ArEntryW-1:0] ar_head_entry;
  logic [TagW-1:0] ar_head_id;
  bridge_burst_t ar_head;
  logic ar_empty;
  logic ar_room;
  logic ar_valid_q;
  logic ar_second;
  logic ar_advance;
  logic ar_load;
  logic ar_pop;

  logic [AwEntryW-1:0] aw_head_entry;
  logic [TagW-1:0] aw_head_id;
  bridge_write_t aw_head;
  logic aw_empty;
  logic aw_room;
  logic aw_valid_q;
  logic aw_second;
  logic aw_advance;
  logic aw_load;
  logic aw_wrap;
  logic aw_pop;
  logic aw_data_in;

  // Size of an atomic
  function automatic logic [AXI_SIZE_W-1:0] atomic_size(logic [LEN_W-1:0] length);
    logic [AXI_SIZE_W-1:0] size;
    size = '0;
    for (int bit_index = 1; bit_index <= MaxAtomicSize; bit_index++) begin
      if (length[bit_index]) begin
        size = AXI_SIZE_W'(bit_index);
      end
    end
    return size;
  endfunction

  // AWATOP of an atomic
  function automatic logic [AXI_ATOP_W-1:0] atomic_op(opcode_e opcode, amo_e amo);
    case (opcode)
      OP_ATOMIC_STORE: return ATOP_STORE | AXI_ATOP_W'(amo);
      OP_ATOMIC_LOAD: return ATOP_LOAD | AXI_ATOP_W'(amo);
      OP_ATOMIC_SWAP: return ATOP_SWAP;
      OP_ATOMIC_COMPARE: return ATOP_COMPARE;
      default: return ATOP_NONE;
    endcase
  endfunction

  // Form bursts of issued records
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic atomic;
      logic [LINES_PER_PAGE_W-1:0] line_in_page;
      logic [DCOUNT_W-1:0] first_lines;
      logic [LINE_OFFSET_W-1:0] window_offset;

      req[lane] = issue.req[lane];
      atomic = is_atomic(req[lane].opcode);

      ar_push[lane] = issue.valid[lane] && issue.permit[lane] && req[lane].opcode == OP_READ;
      aw_push[lane] = issue.valid[lane] && issue.permit[lane] && req[lane].opcode != OP_READ;
      disposition_push[lane] = issue.valid[lane] && (req[lane].dcount != '0);
      disposition_forward[lane] = issue.permit[lane];

      // Split at the page boundary
      line_in_page = req[lane].addr[PAGE_OFFSET_W-1:LINE_OFFSET_W];
      if (req[lane].straddle && !atomic) begin
        first_lines = DCOUNT_W'(LinesPerPage - 32'(line_in_page));
      end else begin
        first_lines = req[lane].lines;
      end

      read_in[lane] = '{
          addr: req[lane].addr,
          next_page: req[lane].start_page + 1'b1,
          split: req[lane].straddle && !atomic,
          first_len: atomic ? '0 : first_lines - 1'b1,
          second_len: req[lane].lines - first_lines - 1'b1,
          cache: req[lane].cache,
          qos: req[lane].qos
      };
      write_in[lane] = '{
          burst: read_in[lane],
          size: atomic ? atomic_size(req[lane].length) : AXI_SIZE_LINE,
          atop: atomic_op(req[lane].opcode, req[lane].amo)
      };
      ar_entry_in[lane] = {issue.tag[lane], read_in[lane]};
      aw_entry_in[lane] = {issue.tag[lane], write_in[lane]};

      // Find the byte window
      window_offset = req[lane].addr[LINE_OFFSET_W-1:0];
      if (req[lane].opcode == OP_ATOMIC_COMPARE) begin
        window_offset = window_offset & ~LINE_OFFSET_W'(req[lane].length - 1'b1);
      end
      disposition_dcount[lane] = req[lane].dcount;
      disposition_first_lines[lane] = first_lines;
      disposition_first_offset[lane] = window_offset;
      disposition_last_offset[lane] = window_offset + LINE_OFFSET_W'(req[lane].length - 1'b1);
    end
  end

  // Take records with room
  assign issue.ready = rst_n && ar_room && aw_room && write_room;

  // Queue read bursts, deep ones behind a flop front
  if (ArDepth > FlatDepth) begin : gen_ar_deep
    arn_bridge_addr_queue #(
        .Width(ArEntryW),
        .Depth(ArDepth),
        .FrontDepth(AddrFrontDepth)
    ) ar_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(ar_push),
        .push_data(ar_entry_in),
        .pop(ar_pop),
        .head(ar_head_entry),
        .empty(ar_empty),
        .room_for_two(ar_room)
    );
  end else begin : gen_ar_flat
    arn_bridge_queue #(
        .Width(ArEntryW),
        .Depth(ArDepth)
    ) ar_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(ar_push),
        .push_data(ar_entry_in),
        .pop(ar_pop),
        .head(ar_head_entry),
        .empty(ar_empty),
        .room_for_two(ar_room)
    );
  end

  assign {ar_head_id, ar_head} = ar_head_entry;

  // Load the next read burst
  assign ar_advance = !ar_valid_q || axi.arready;
  assign ar_load = ar_advance && !ar_empty;
  assign ar_pop = ar_load && (ar_second || !ar_head.split);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_q <= 1'b0;
      ar_second  <= 1'b0;
    end else begin
      if (ar_load) begin
        ar_valid_q <= 1'b1;
        ar_second  <= !ar_second && ar_head.split;
      end else if (axi.arready) begin
        ar_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (ar_load) begin
      axi.arid <= ar_head_id;
      if (ar_second) begin
        axi.araddr <= {ar_head.next_page, PAGE_OFFSET_W'(0)};
        axi.arlen  <= AXI_LEN_W'(ar_head.second_len);
      end else begin
        axi.araddr <= ar_head.addr;
        axi.arlen  <= AXI_LEN_W'(ar_head.first_len);
      end
      axi.arcache <= ar_head.cache;
      axi.arqos   <= ar_head.qos;
    end
  end

  // Drive the AR channel
  assign axi.arvalid = ar_valid_q && rst_n;
  assign axi.arsize  = AXI_SIZE_LINE;
  assign axi.arburst = AXI_BURST_INCR;
  assign axi.arprot  = AXI_PROT_DEFAULT;

  // Queue write bursts, deep ones behind a flop front
  if (AwDepth > FlatDepth) begin : gen_aw_deep
    arn_bridge_addr_queue #(
        .Width(AwEntryW),
        .Depth(AwDepth),
        .FrontDepth(AddrFrontDepth)
    ) aw_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(aw_push),
        .push_data(aw_entry_in),
        .pop(aw_pop),
        .head(aw_head_entry),
        .empty(aw_empty),
        .room_for_two(aw_room)
    );
  end else begin : gen_aw_flat
    arn_bridge_queue #(
        .Width(AwEntryW),
        .Depth(AwDepth)
    ) aw_queue (
        .clk(clk),
        .rst_n(rst_n),
        .push(aw_push),
        .push_data(aw_entry_in),
        .pop(aw_pop),
        .head(aw_head_entry),
        .empty(aw_empty),
        .room_for_two(aw_room)
    );
  end

  assign {aw_head_id, aw_head} = aw_head_entry;

  // Load writes with data in
  assign aw_advance = !aw_valid_q || axi.awready;
  assign aw_load = aw_advance && !aw_empty && (aw_second || aw_data_in);
  assign aw_pop = aw_load && (aw_second || !aw_head.burst.split);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_q <= 1'b0;
      aw_second  <= 1'b0;
    end else begin
      if (aw_load) begin
        aw_valid_q <= 1'b1;
        aw_second  <= !aw_second && aw_head.burst.split;
      end else if (axi.awready) begin
        aw_valid_q <= 1'b0;
      end
    end
  end

  // Wrap a half-aligned AtomicCompare
  assign aw_wrap = aw_head.atop == ATOP_COMPARE
      && (aw_head.burst.addr[LINE_OFFSET_W-1:0] & ~({LINE_OFFSET_W{1'b1}} << aw_head.size)) != '0;

  always_ff @(posedge clk) begin
    if (aw_load) begin
      axi.awid <= aw_head_id;
      if (aw_second) begin
        axi.awaddr <= {aw_head.burst.next_page, PAGE_OFFSET_W'(0)};
        axi.awlen  <= AXI_LEN_W'(aw_head.burst.second_len);
      end else begin
        axi.awaddr <= aw_head.burst.addr;
        axi.awlen  <= AXI_LEN_W'(aw_head.burst.first_len);
      end
      axi.awsize  <= aw_head.size;
      axi.awburst <= aw_wrap ? AXI_BURST_WRAP : AXI_BURST_INCR;
      axi.awcache <= aw_head.burst.cache;
      axi.awqos   <= aw_head.burst.qos;
      axi.awatop  <= aw_head.atop;
    end
  end

  // Drive AWVALID and AWPROT
  assign axi.awvalid = aw_valid_q && rst_n;
  assign axi.awprot  = AXI_PROT_DEFAULT;

  // Buffer and forward write data
  arn_bridge_wdata #(
      .WdbDepth(WdbDepth),
      .DispositionDepth(DispositionDepth),
      .AwDepth(AwDepth)
  ) write_data (
      .clk(clk),
      .rst_n(rst_n),
      .data_in(data_in),
      .disposition_push(disposition_push),
      .disposition_forward(disposition_forward),
      .disposition_dcount(disposition_dcount),
      .disposition_first_lines(disposition_first_lines),
      .disposition_first_offset(disposition_first_offset),
      .disposition_last_offset(disposition_last_offset),
      .room_for_two(write_room),
      .aw_pop(aw_pop),
      .aw_data_in(aw_data_in),
      .wvalid(axi.wvalid),
      .wready(axi.wready),
      .wdata(axi.wdata),
      .wstrb(axi.wstrb),
      .wlast(axi.wlast)
  );

  // Register R and B beats
  assign axi.rready = rst_n;
  assign axi.bready = rst_n;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fabric_rsp.r_valid <= 1'b0;
      fabric_rsp.b_valid <= 1'b0;
    end else begin
      fabric_rsp.r_valid <= axi.rvalid;
      fabric_rsp.b_valid <= axi.bvalid;
    end
  end

  always_ff @(posedge clk) begin
    if (axi.rvalid) begin
      fabric_rsp.r_tag  <= axi.rid;
      fabric_rsp.r_data <= axi.rdata;
      fabric_rsp.r_resp <= axi_resp_e'(axi.rresp);
      fabric_rsp.r_last <= axi.rlast;
    end
    if (axi.bvalid) begin
      fabric_rsp.b_tag  <= axi.bid;
      fabric_rsp.b_resp <= axi_resp_e'(axi.bresp);
    end
  end

endmodule
