// Matcher proof harness in simulation

module arn_formal_matcher_sim;
  import arn_pkg::*;
  import arn_formal_pkg::*;
  import arn_formal_matcher_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned ResetEvery = 40000;
  localparam int unsigned SmallPages = 16;

  logic clk = 1'b0;
  matcher_free_t free;

  int unsigned decisions;
  int unsigned translated;
  int unsigned reason_count[16];

  arn_formal_matcher harness (
      .clk (clk),
      .free(free)
  );

  always #5 clk = !clk;

  function automatic logic [PAGE_W-1:0] draw_page();
    case ($urandom_range(7))
      0: return PAGE_W'($urandom_range(SmallPages - 1)) | {PAGE_W{1'b1}} << 4;
      1: return {$urandom(), 8'($urandom())};
      default: return PAGE_W'($urandom_range(SmallPages - 1));
    endcase
  endfunction

  function automatic logic [LEN_W-1:0] draw_length(opcode_e opcode);
    case (opcode)
      OP_READ, OP_WRITE: return LEN_W'($urandom_range(MAX_LEN, 1));
      OP_ATOMIC_COMPARE: return LEN_W'(2 << $urandom_range(4));
      default: return LEN_W'(1 << $urandom_range(3));
    endcase
  endfunction

  // Draw a request as the unpacker gives it, malformed one time in eight
  function automatic req_t draw_request();
    req_t req;
    req_hdr_t hdr;
    span_t span;

    req = '0;
    req.amo = amo_e'($urandom_range(7));
    req.unordered = 1'($urandom());
    req.rtag = RTAG_W'($urandom());
    req.source = SRC_W'($urandom_range(15));
    req.partition = PART_W'($urandom_range(3));
    req.stream = STREAM_W'($urandom());
    req.cache = CACHE_W'($urandom());
    req.qos = QOS_W'($urandom());
    req.opcode = opcode_e'($urandom_range(OP_ATOMIC_COMPARE, OP_READ));
    req.length = draw_length(req.opcode);
    req.addr = {draw_page(), PAGE_OFFSET_W'($urandom())};
    if ($urandom_range(3) == 0) begin
      req.addr[PAGE_OFFSET_W-1:8] = '1;
    end
    if (req.opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP}) begin
      req.addr &= ~ADDR_W'(req.length - 1'b1);
    end else if (req.opcode == OP_ATOMIC_COMPARE) begin
      req.addr &= ~ADDR_W'((req.length >> 1) - 1'b1);
    end

    // Keep a READ or WRITE below the top of the address space
    hdr = '0;
    hdr.opcode = req.opcode;
    hdr.addr = req.addr;
    hdr.length = req.length;
    span = span_of(hdr);
    if (span.last_byte < span.first_byte) begin
      req.addr[ADDR_W-1] = 1'b0;
      hdr.addr = req.addr;
      span = span_of(hdr);
    end

    req.start_page = span.start_page;
    req.straddle = span.straddle;
    req.lines = span.lines;
    req.dcount = (req.opcode == OP_READ) ? 2'd0 : (req.opcode == OP_WRITE) ? span.lines : 2'd1;
    if ($urandom_range(7) == 0) begin
      req.malformed  = reason_e'($urandom_range(RSN_DCOUNT, RSN_OPCODE));
      req.start_page = PAGE_W'({$urandom(), $urandom()});
    end
    return req;
  endfunction

  function automatic window_t draw_window();
    window_t window;
    window.enable = $urandom_range(3) != 0;
    window.partition = PART_W'($urandom_range(3));
    case ($urandom_range(3))
      0: window.size = WINDOW_SIZE_W'($urandom());
      1: window.size = WINDOW_SIZE_W'(PAGE_W);
      default: window.size = WINDOW_SIZE_W'($urandom_range(4));
    endcase
    window.in_base  = draw_page();
    window.out_base = draw_page();
    return window;
  endfunction

  function automatic region_t draw_region();
    region_t region;
    region.enable = $urandom_range(3) != 0;
    region.perm_read = $urandom_range(3) != 0;
    region.perm_write = $urandom_range(3) != 0;
    region.perm_atomic = $urandom_range(3) != 0;
    region.priority_level = PRIORITY_W'($urandom_range(3));
    region.partition = PART_W'($urandom_range(3));
    region.source_low = SRC_W'($urandom_range(4));
    region.source_high = SRC_W'($urandom_range(15, 3));
    region.base_page = PAGE_W'($urandom_range(SmallPages + 1));
    region.limit_page = region.base_page + PAGE_W'($urandom_range(7));
    if ($urandom_range(7) == 0) begin
      region.limit_page = '1;
    end
    return region;
  endfunction

  function automatic ident_t draw_ident();
    ident_t ident;
    ident.source_low = SRC_W'($urandom_range(7) == 0);
    ident.source_high = SRC_W'($urandom_range(7) == 0 ? 14 : 15);
    ident.partition_mask = '1;
    ident.partition_mask[$urandom_range(3)] = $urandom_range(3) != 0;
    return ident;
  endfunction

  // Drive the free inputs between clock edges
  initial begin
    free = '0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      free.rst_n = cycle >= 2 && (cycle % ResetEvery) != 0;
      free.valid = 2'($urandom_range(2) == 0 ? 0 : ($urandom_range(1) == 0 ? 1 : 3));
      for (int lane = 0; lane < 2; lane++) begin
        free.req[lane] = draw_request();
      end
      free.commit = $urandom_range(3) == 0;
      for (int w = 0; w < MatcherWindows; w++) begin
        free.window[w] = draw_window();
      end
      free.translate_enable = NUM_PORTS'($urandom());
      for (int r = 0; r < MatcherRegions; r++) begin
        free.region[r] = draw_region();
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        free.ident[p] = draw_ident();
      end

      // Govern about half the requests and refuse about a quarter of the checks
      for (int lane = 0; lane < 2; lane++) begin
        free.regulator[lane].valid = $urandom_range(1) == 0;
        free.regulator[lane].index = REGULATOR_IDX_W'($urandom());
        free.accept[lane] = $urandom_range(3) != 0;
      end
      if (cycle % 20000 == 0) begin
        $display("matcher sim: cycle %0d, %0d decisions, %0d translated", cycle, decisions,
                 translated);
      end
    end

    // Require every reason of the access rule and translated permits
    $display("matcher sim: %0d decisions, %0d translated", decisions, translated);
    for (int reason = 0; reason < 16; reason++) begin
      if (reason_count[reason] != 0) begin
        $display("matcher sim: reason %0d in %0d decisions", reason, reason_count[reason]);
      end
    end
    foreach (reason_count[reason]) begin
      if (reason <= RSN_PERMISSION || reason == RSN_TRANSLATE || reason == RSN_RATE) begin
        if (reason_count[reason] == 0) begin
          $fatal(1, "matcher sim: no decision with reason %0d", reason);
        end
      end
    end
    $display("matcher sim: passed");
    $finish;
  end

  // Count the decisions
  always @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (harness.started && harness.rst_n && harness.decision.valid[lane]) begin
        decisions++;
        reason_count[harness.decision.dec[lane].reason]++;
        if (harness.decision.dec[lane].xlat.window_hit && harness.decision.dec[lane].permit) begin
          translated++;
        end
      end
    end
  end

endmodule
