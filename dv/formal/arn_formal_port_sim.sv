// Port proof harnesses in simulation

module arn_formal_port_sim;
  import arn_pkg::*;
  import arn_formal_pkg::*;

  localparam int unsigned Cycles = 200000;
  localparam int unsigned TraceCycles = 64;
  localparam int unsigned Partitions = 2;

  logic clk = 1'b0;
  free_t free;

  int unsigned traces;

  // Drive both harnesses from one stream, so that they see the same traces
  arn_formal_deny deny (
      .clk (clk),
      .free(free)
  );

  arn_formal_response #(
      .Bound(12)
  ) response (
      .clk (clk),
      .free(free)
  );

  always #5 clk = !clk;

  function automatic logic [LEN_W-1:0] draw_length(opcode_e opcode);
    case (opcode)
      OP_READ, OP_WRITE: return LEN_W'($urandom_range(MAX_LEN, 1));
      OP_ATOMIC_COMPARE: return LEN_W'(2 << $urandom_range(4));
      default: return LEN_W'(1 << $urandom_range(3));
    endcase
  endfunction

  // Draw a header, malformed one time in sixteen and NOP one time in eight
  function automatic req_hdr_t draw_header();
    req_hdr_t hdr;
    span_t span;

    hdr = '0;
    hdr.opcode = opcode_e'($urandom_range(OP_ATOMIC_COMPARE, OP_READ));
    if ($urandom_range(7) == 0) begin
      hdr.opcode = OP_NOP;
    end
    hdr.amo = amo_e'($urandom_range(7));
    hdr.unordered = 1'($urandom());
    hdr.source = SRC_W'($urandom_range(15));
    hdr.partition = PART_W'($urandom_range(Partitions - 1));
    hdr.stream = STREAM_W'($urandom_range(3));
    hdr.length = draw_length(hdr.opcode);
    hdr.addr = ADDR_W'({$urandom_range(FormalPages - 1), PAGE_OFFSET_W'($urandom())});
    if ($urandom_range(3) == 0) begin
      hdr.addr[PAGE_OFFSET_W-1:8] = '1;
    end
    if (hdr.opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP}) begin
      hdr.addr &= ~ADDR_W'(hdr.length - 1'b1);
    end else if (hdr.opcode == OP_ATOMIC_COMPARE) begin
      hdr.addr &= ~ADDR_W'((hdr.length >> 1) - 1'b1);
    end
    span = span_of(hdr);
    hdr.dcount = (hdr.opcode == OP_READ) ? 2'd0 : (hdr.opcode == OP_WRITE) ? span.lines : 2'd1;
    if ($urandom_range(15) == 0) begin
      hdr.dcount = DCOUNT_W'($urandom());
    end
    return hdr;
  endfunction

  function automatic window_t draw_window();
    window_t window;
    window.enable = $urandom_range(3) != 0;
    window.partition = PART_W'($urandom_range(Partitions - 1));
    window.size = WINDOW_SIZE_W'($urandom_range(4));
    window.in_base = PAGE_W'($urandom_range(FormalPages - 1));
    window.out_base = PAGE_W'($urandom_range(FormalPages - 1));
    return window;
  endfunction

  function automatic region_t draw_region();
    region_t region;
    region.enable = $urandom_range(7) != 0;
    region.perm_read = $urandom_range(5) != 0;
    region.perm_write = $urandom_range(5) != 0;
    region.perm_atomic = $urandom_range(5) != 0;
    region.priority_level = PRIORITY_W'($urandom_range(3));
    region.partition = PART_W'($urandom_range(Partitions - 1));
    region.source_low = SRC_W'($urandom_range(2));
    region.source_high = SRC_W'($urandom_range(15, 12));
    region.base_page = PAGE_W'($urandom_range(1));
    region.limit_page = PAGE_W'($urandom_range(FormalPages - 1, FormalPages - 4));
    return region;
  endfunction

  // Draw a table that permits most well-formed requests
  function automatic formal_table_t draw_table();
    formal_table_t table_state;
    for (int w = 0; w < FormalWindows; w++) begin
      table_state.window[w] = draw_window();
    end
    table_state.translate = $urandom_range(3) == 0;
    for (int r = 0; r < FormalRegions; r++) begin
      table_state.region[r] = draw_region();
    end
    table_state.ident.source_low = '0;
    table_state.ident.source_high = SRC_W'($urandom_range(7) == 0 ? 13 : 15);
    table_state.ident.partition_mask = '1;
    if ($urandom_range(7) == 0) begin
      table_state.ident.partition_mask[$urandom_range(Partitions-1)] = 1'b0;
    end
    return table_state;
  endfunction

  // Draw settings that give certain refusals, certain acceptance and cases between
  function automatic rate_setting_t draw_setting();
    rate_setting_t setting;
    int unsigned   burst_kind;
    int unsigned   limit_kind;
    burst_kind = $urandom_range(2);
    limit_kind = $urandom_range(3);
    setting.partition = PART_W'($urandom_range(Partitions - 1));
    setting.rate = RATE_W'($urandom_range(1) == 0 ? $urandom_range(1 << 15) : $urandom());
    case (burst_kind)
      0: setting.burst = BURST_W'($urandom_range(5, 3));
      1: setting.burst = BURST_W'($urandom_range(DeepBurst + 8, DeepBurst));
      default: setting.burst = BURST_W'($urandom());
    endcase
    case (limit_kind)
      0: setting.limit = '0;
      1: setting.limit = LIMIT_W'($urandom_range(OpenLimit - 1, 1));
      2: setting.limit = LIMIT_W'($urandom_range(RESET_LIMIT, OpenLimit));
      default: setting.limit = LIMIT_W'($urandom());
    endcase
    return setting;
  endfunction

  // Drive the free inputs between clock edges, restarting a trace every TraceCycles
  initial begin
    free = '0;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk);
      free.restart = cycle % TraceCycles == 0;
      if (free.restart) begin
        traces++;
      end
      free.pick  = SeqW'($urandom_range(MaxRequests - 1));
      free.offer = $urandom_range(3) != 0;
      for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
        free.choice[slot] = draw_header();
      end
      free.commit = $urandom_range(3) == 0;
      free.new_table = draw_table();
      free.arready = $urandom_range(3) != 0;
      free.awready = $urandom_range(3) != 0;
      free.wready = $urandom_range(3) != 0;
      free.rvalid = $urandom_range(1) != 0;
      free.rid = FormalTagW'($urandom());
      free.rresp = AXI_RESP_W'($urandom_range(7) == 0 ? $urandom() : 0);
      free.bvalid = $urandom_range(1) != 0;
      free.bid = FormalTagW'($urandom());
      free.bresp = AXI_RESP_W'($urandom_range(7) == 0 ? $urandom() : 0);
      free.tx_ready = $urandom_range(3) != 0;
      free.rate.write = $urandom_range(1) == 0;
      free.rate.index = FormalRegulatorW'($urandom());
      free.rate.word = $urandom_range(1) == 0 ? 2'd0 : 2'($urandom());
      free.rate.enable = $urandom_range(3) != 0;
      for (int r = 0; r < FormalRegulators; r++) begin
        free.rate.setting[r] = draw_setting();
      end
      if (cycle % 20000 == 0) begin
        $display("port sim: cycle %0d, %0d traces, %0d refusals answered", cycle, traces,
                 response.refusal_answered);
      end
    end

    // Require every cover of both harnesses
    $display("port sim: %0d traces", traces);
    $display("port sim: deny covers: refusal %0d, regulated on AXI %0d, accepted on AXI %0d",
             deny.refusal_reached, deny.regulated_on_axi, deny.accepted_on_axi);
    $display("port sim: deny covers: tracked data on W %0d", deny.tracked_on_w);
    $display("port sim: response covers: refusal %0d, unforced refusal %0d, refusal in bound %0d",
             response.refusal_answered, response.refusal_unforced, response.refusal_in_bound);
    $display("port sim: response covers: regulated OK %0d", response.regulated_answered);
    if (deny.refusal_reached == 0 || deny.regulated_on_axi == 0 || deny.accepted_on_axi == 0
        || deny.tracked_on_w == 0 || response.refusal_answered == 0
        || response.refusal_unforced == 0 || response.refusal_in_bound == 0
        || response.regulated_answered == 0) begin
      $fatal(1, "port sim: a cover was never reached");
    end
    $display("port sim: passed");
    $finish;
  end

endmodule
