// Check pipeline test environment

module arn_range_matcher_env
  import arn_pkg::*;
  import arn_decision_model_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned PortIndex = 0,
    parameter int unsigned Seed = 1,
    parameter int unsigned RandomTables = 12,
    parameter int unsigned RaceCommits = 12
) (
    input logic clk,
    output logic done,
    output int unsigned passed,
    output int unsigned failed
);

  localparam int unsigned TranslateLatency = 1;
  localparam int unsigned DecisionLatency = 4;
  localparam int RaceReach = 3;
  localparam int unsigned RaceOffsets = 2 * RaceReach + 1;
  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);
  localparam int unsigned OtherPort = (PortIndex + 1) % NUM_PORTS;
  localparam logic [PAGE_W-1:0] LastPage = '1;

  typedef struct {
    int unsigned cycle;
    logic [1:0] valid;
    req_t [1:0] req;
    expect_t expected[2];
    logic [EPOCH_W-1:0] epoch;
  } pending_t;

  typedef struct {
    logic [1:0] valid;
    req_t [1:0] req;
  } pair_t;

  logic rst_n;

  arn_table_if #(
      .NumRegions(NumRegions),
      .NumWindows(NumWindows)
  ) table_bus ();
  arn_req_if request ();
  arn_epoch_if epoch_bus ();
  arn_xlat_if translated ();
  arn_dec_if decision ();
  arn_rate_if rate ();

  arn_addr_translate #(
      .PortIndex (PortIndex),
      .NumWindows(NumWindows)
  ) translate_stage (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch_bus),
      .req_out(translated)
  );

  arn_range_matcher #(
      .PortIndex (PortIndex),
      .NumRegions(NumRegions)
  ) matcher (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(translated),
      .table_in(table_bus),
      .rate(rate),
      .dec_out(decision)
  );

  assign decision.release_count = '0;
  assign rate.lookup_result = '0;
  assign rate.check_accept = '0;
  assign epoch_bus.uncount_valid = '0;
  assign epoch_bus.uncount_epoch = '0;
  assign epoch_bus.busy = '0;

  // Model and bus tables
  arn_table_image shadow_model;
  arn_table_image active_model;
  arn_table_image window_load;
  arn_table_image region_load;
  logic [EPOCH_W-1:0] epoch_model;
  int last_access;

  int unsigned cycle_count;
  pending_t translate_q[$];
  pending_t decision_q[$];
  pair_t directed_q[$];
  int unsigned traffic_percent;
  int unsigned decisions_checked;
  int unsigned reason_count[16];
  int unsigned window_hits;

  // Requests of the cycles around a commit
  bit race_logging;
  pending_t race_log[$];
  int unsigned race_differences[RaceOffsets];
  int unsigned mix_differences[4];

  // Pages and partitions that requests and random tables are drawn from
  longint unsigned page_base;
  int unsigned page_span;
  longint unsigned out_bases[2];
  logic [PART_W-1:0] partitions[4];

  function automatic string name();
    return $sformatf("[%0d windows, %0d regions]", NumWindows, NumRegions);
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%s FAIL cycle %0d: %s", name(), cycle_count, what);
    end
  endfunction

  function automatic string describe(req_t req);
    return $sformatf(
        "page %h straddle %0d src %h part %0d op %0d mal %0d",
        req.start_page,
        req.straddle,
        req.source,
        req.partition,
        req.opcode,
        req.malformed
    );
  endfunction

  function automatic string describe_xlat(req_t req, xlat_t xlat);
    return $sformatf(
        "page %h addr %h received %h enabled %0d hit %0d window %0d",
        req.start_page,
        req.addr,
        xlat.received_page,
        xlat.enabled,
        xlat.window_hit,
        xlat.window
    );
  endfunction

  // Drive the table bus as the region table leaves reset
  task automatic reset_table();
    ident_t permissive;
    permissive.source_low = '0;
    permissive.source_high = '1;
    permissive.partition_mask = '1;
    table_bus.window = '0;
    table_bus.window_keep = '0;
    table_bus.translate_enable = '0;
    table_bus.epoch = '0;
    table_bus.region = '0;
    table_bus.ident = {NUM_PORTS{permissive}};
    table_bus.order_stage1 = '1;
    table_bus.priority_stage1 = '0;
    table_bus.region_epoch = '0;
    table_bus.stage1_epoch = '0;
  endtask

  // Move the bus over one clock edge
  task automatic advance_table();
    logic [NumGroups-1:0][GroupPairs-1:0] order;

    // Copy the priorities of the cycle that ends. Loops in this testbench stay rolled, because an
    // unrolled loop gets its own copy of every task it calls in each pass.
    order = '0;
    for (int g = 0; g < NumGroups; g++) begin
      /*verilator unroll_disable*/
      for (int i = 0; i < GroupSize; i++) begin
        /*verilator unroll_disable*/
        for (int j = i + 1; j < GroupSize && g * GroupSize + j < NumRegions; j++) begin
          order[g][resolve_pair(i, j, GroupSize)] = table_bus.region[
              g*GroupSize+i].priority_level >= table_bus.region[g*GroupSize+j].priority_level;
        end
      end
    end
    table_bus.order_stage1 = order;
    for (int r = 0; r < NumRegions; r++) begin
      /*verilator unroll_disable*/
      table_bus.priority_stage1[r] = table_bus.region[r].priority_level;
    end
    table_bus.stage1_epoch = table_bus.region_epoch;

    // Load regions and identities at the second edge of a commit
    if (region_load != null) begin
      for (int r = 0; r < NumRegions; r++) begin
        /*verilator unroll_disable*/
        table_bus.region[r] = region_load.regions[r];
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        /*verilator unroll_disable*/
        table_bus.ident[p] = region_load.idents[p];
      end
      table_bus.region_epoch = table_bus.epoch;
      region_load = null;
    end

    // Load windows, enables and epoch at the first edge
    if (window_load != null) begin
      for (int w = 0; w < NumWindows; w++) begin
        /*verilator unroll_disable*/
        table_bus.window[w] = window_load.windows[w];
        table_bus.window_keep[w] = arn_decision_model::keep_mask(window_load.windows[w]);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        /*verilator unroll_disable*/
        table_bus.translate_enable[p] = window_load.translate_enable[p];
      end
      table_bus.epoch = table_bus.epoch + 1'b1;
      region_load = window_load;
      window_load = null;
    end
  endtask

  // Compare the translated pair with its expectation
  task automatic check_translation(pending_t entry);
    check(translated.valid == entry.valid, $sformatf(
          "translated valid %b, want %b", translated.valid, entry.valid));
    if (translated.valid == '0 || entry.valid == '0) return;

    check(translated.epoch == entry.epoch, $sformatf(
          "translated epoch %0d, want %0d", translated.epoch, entry.epoch));
    for (int lane = 0; lane < 2; lane++) begin
      /*verilator unroll_disable*/
      if (entry.valid[lane] && translated.valid[lane]) begin
        expect_t want = entry.expected[lane];
        check(translated.req[lane] == want.req && translated.xlat[lane] == want.xlat, $sformatf(
              "translation lane %0d %s: got %s, want %s",
              lane,
              describe(
                  entry.req[lane]
              ),
              describe_xlat(
                  translated.req[lane], translated.xlat[lane]
              ),
              describe_xlat(
                  want.req, want.xlat
              )
              ));
      end
    end
  endtask

  // Compare a decision with its expectation
  task automatic check_decision(int unsigned lane, pending_t entry);
    dec_t got = decision.dec[lane];
    expect_t want = entry.expected[lane];
    bit same = got.permit == want.permit && got.reason == want.reason
        && got.region_hit == want.region_hit && got.region == REGION_IDX_W'(want.region)
        && got.epoch == entry.epoch && got.req == want.req && got.xlat == want.xlat;
    decisions_checked++;
    check(same, $sformatf(
          "lane %0d %s: got permit %0d %s hit %0d region %0d epoch %0d (%s), want permit %0d %s hit %0d region %0d epoch %0d (%s)",
          lane,
          describe(
              entry.req[lane]
          ),
          got.permit,
          got.reason.name(),
          got.region_hit,
          got.region,
          got.epoch,
          describe_xlat(
              got.req, got.xlat
          ),
          want.permit,
          want.reason.name(),
          want.region_hit,
          want.region,
          entry.epoch,
          describe_xlat(
              want.req, want.xlat
          )
          ));
  endtask

  task automatic check_outputs();
    if (translate_q.size() > 0 && translate_q[0].cycle + TranslateLatency == cycle_count) begin
      check_translation(translate_q.pop_front());
    end else begin
      check(translated.valid == '0, $sformatf("unexpected translated valid %b", translated.valid));
    end

    if (decision_q.size() > 0 && decision_q[0].cycle + DecisionLatency == cycle_count) begin
      pending_t entry = decision_q.pop_front();
      check(decision.valid == entry.valid, $sformatf(
            "decision valid %b, want %b", decision.valid, entry.valid));
      for (int lane = 0; lane < 2; lane++) begin
        /*verilator unroll_disable*/
        if (entry.valid[lane] && decision.valid[lane]) check_decision(lane, entry);
      end
    end else begin
      check(decision.valid == '0, $sformatf("unexpected decision valid %b", decision.valid));
    end
  endtask

  // Draw a request
  function automatic req_t random_request();
    req_t req;
    int unsigned pick;
    logic [PART_W-1:0] partition;
    req.opcode = opcode_e'($urandom_range(1, 6));
    req.amo = amo_e'($urandom_range(0, 7));
    req.unordered = 1'($urandom);
    req.rtag = RTAG_W'($urandom);
    req.stream = STREAM_W'($urandom);
    req.dcount = DCOUNT_W'($urandom);
    req.length = LEN_W'($urandom);
    req.cache = CACHE_W'($urandom);
    req.qos = QOS_W'($urandom);
    req.lines = 2'($urandom_range(1, 3));
    req.source = ($urandom_range(0, 9) == 0) ? SRC_W'($urandom) : SRC_W'($urandom_range(0, 15));
    pick = $urandom_range(0, 4);

    // Draw the partition in a statement of its own. The field straddles two words of the
    // request, and without coverage Verilator 5.052 repeats a ?: arm with its draw in each.
    if (pick < 4) begin
      partition = partitions[pick];
    end else begin
      partition = PART_W'($urandom);
    end
    req.partition = partition;
    req.start_page = PAGE_W'(page_base + $urandom_range(0, page_span - 1));
    req.straddle = ($urandom_range(0, 2) == 0) && req.start_page != LastPage;
    req.addr = {req.start_page, PAGE_OFFSET_W'($urandom)};
    req.malformed = RSN_NONE;
    if ($urandom_range(0, 11) == 0) begin
      req.malformed = reason_e'($urandom_range(RSN_OPCODE, RSN_DCOUNT));
      if (req.malformed == RSN_OPCODE) req.opcode = opcode_e'($urandom_range(7, 15));
    end
    return req;
  endfunction

  // Draw a window, mostly small so that many requests miss
  function automatic window_t random_window();
    window_t window;
    int unsigned pick = $urandom_range(0, 99);
    window.enable = $urandom_range(0, 7) != 0;
    window.partition = partitions[$urandom_range(0, 3)];
    if (pick < 90) begin
      window.size = WINDOW_SIZE_W'($urandom_range(0, 6));
    end else if (pick < 97) begin
      window.size = WINDOW_SIZE_W'($urandom_range(7, 40));
    end else begin
      window.size = WINDOW_SIZE_W'($urandom_range(41, 63));
    end
    window.in_base  = PAGE_W'(page_base + $urandom_range(0, page_span - 1));
    window.out_base = PAGE_W'(out_bases[$urandom_range(0, 1)] + $urandom_range(0, 63));
    return window;
  endfunction

  // Draw a region over the received or the translated pages
  function automatic region_t random_region();
    region_t region;
    int unsigned area = $urandom_range(0, 2);
    longint unsigned first = (area == 0) ? page_base : out_bases[area-1];
    longint unsigned base = first + $urandom_range(0, 63);
    longint unsigned span = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, 32);
    region.enable = $urandom_range(0, 6) != 0;
    region.perm_read = 1'($urandom);
    region.perm_write = 1'($urandom);
    region.perm_atomic = 1'($urandom);
    region.priority_level = ($urandom_range(0, 4) == 0) ? PRIORITY_W'($urandom) :
        PRIORITY_W'($urandom_range(0, 3));
    region.partition = partitions[$urandom_range(0, 3)];
    region.source_low = SRC_W'($urandom_range(0, 8));
    region.source_high = ($urandom_range(0, 7) == 0) ? SRC_W'($urandom_range(0, 15)) :
        SRC_W'($urandom_range(6, 4095));
    region.base_page = PAGE_W'(base);
    region.limit_page = (base + span > longint'(LastPage)) ? LastPage : PAGE_W'(base + span);
    if ($urandom_range(0, 15) == 0) region.limit_page = region.base_page - 1'b1;
    return region;
  endfunction

  // Run one clock cycle of checks, traffic and an optional commit
  task automatic run_cycle(bit commit_now);
    pending_t entry;
    pair_t pair;
    bit have_pair = 0;

    @(negedge clk);
    cycle_count++;
    advance_table();
    check_outputs();

    // Take a directed pair first, else draw one
    if (directed_q.size() > 0) begin
      pair = directed_q.pop_front();
      have_pair = 1;
    end else if ($urandom_range(1, 100) <= traffic_percent) begin
      pair.valid  = ($urandom_range(0, 2) == 0) ? 2'b01 : 2'b11;
      pair.req[0] = random_request();
      pair.req[1] = random_request();
      have_pair   = 1;
    end

    // Predict both lanes from the table of this translation cycle
    request.valid = have_pair ? pair.valid : 2'b00;
    request.req   = have_pair ? pair.req : request.req;
    if (have_pair && pair.valid != 0) begin
      entry.cycle = cycle_count;
      entry.valid = pair.valid;
      entry.req   = pair.req;
      entry.epoch = epoch_model;
      for (int lane = 0; lane < 2; lane++) begin
        entry.expected[lane] = arn_decision_model::decide(active_model, PortIndex, pair.req[lane]);
        if (pair.valid[lane]) begin
          reason_count[entry.expected[lane].reason]++;
          if (entry.expected[lane].xlat.window_hit) window_hits++;
        end
      end
      translate_q.push_back(entry);
      decision_q.push_back(entry);
      if (race_logging) race_log.push_back(entry);
    end

    // Check the count of this translation cycle
    #1;
    check(epoch_bus.count_valid == request.valid, $sformatf(
          "count_valid %b, want %b", epoch_bus.count_valid, request.valid));
    if (request.valid != 0) begin
      check(epoch_bus.count_epoch == epoch_model, $sformatf(
            "count_epoch %0d, want %0d", epoch_bus.count_epoch, epoch_model));
    end

    // Let a commit govern requests from the next cycle on
    if (commit_now) begin
      window_load  = shadow_model.copy();
      active_model = shadow_model.copy();
      epoch_model++;
      last_access = int'(cycle_count);
    end
  endtask

  // Run every cycle in one process. Verilator copies a task into each place that calls it, and
  // a copy of the cycle body at 128 regions is megabytes of C++.
  bit cycle_requested;
  bit cycle_commit;

  initial begin
    cycle_requested = 0;
    forever begin
      wait (cycle_requested);
      run_cycle(cycle_commit);
      cycle_requested = 0;
    end
  end

  // Hand one cycle to that process and wait for it to finish
  task automatic cycle(input bit commit_now = 0);
    cycle_commit = commit_now;
    cycle_requested = 1;
    wait (!cycle_requested);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) cycle();
  endtask

  task automatic commit(arn_table_image image);
    shadow_model = image.copy();
    cycle(1);
  endtask

  task automatic drain();
    traffic_percent = 0;
    idle(DecisionLatency + 2);
  endtask

  function automatic region_t make_region(
      longint unsigned base, longint unsigned limit, int unsigned level, bit read, bit write,
      bit atomic, logic [PART_W-1:0] partition = 0, bit enable = 1,
      logic [SRC_W-1:0] source_low = 0, logic [SRC_W-1:0] source_high = '1);
    region_t region;
    region.enable = enable;
    region.perm_read = read;
    region.perm_write = write;
    region.perm_atomic = atomic;
    region.priority_level = PRIORITY_W'(level);
    region.partition = partition;
    region.source_low = source_low;
    region.source_high = source_high;
    region.base_page = PAGE_W'(base);
    region.limit_page = PAGE_W'(limit);
    return region;
  endfunction

  function automatic window_t make_window(longint unsigned in_base, longint unsigned out_base,
                                          int unsigned size, logic [PART_W-1:0] partition,
                                          bit enable = 1);
    window_t window;
    window.enable = enable;
    window.partition = partition;
    window.size = WINDOW_SIZE_W'(size);
    window.in_base = PAGE_W'(in_base);
    window.out_base = PAGE_W'(out_base);
    return window;
  endfunction

  function automatic req_t make_request(longint unsigned page, bit straddle, opcode_e opcode,
                                        logic [SRC_W-1:0] source = 0,
                                        logic [PART_W-1:0] partition = 0);
    req_t req = random_request();
    req.start_page = PAGE_W'(page);
    req.straddle = straddle;
    req.opcode = opcode;
    req.source = source;
    req.partition = partition;
    req.malformed = RSN_NONE;
    req.addr = {req.start_page, PAGE_OFFSET_W'($urandom)};
    return req;
  endfunction

  // Send a request alone on lane 0, then on lane 1 behind a random one
  task automatic push_both_lanes(req_t req);
    pair_t pair;
    pair.valid  = 2'b01;
    pair.req[0] = req;
    pair.req[1] = random_request();
    directed_q.push_back(pair);
    pair.valid  = 2'b11;
    pair.req[1] = req;
    pair.req[0] = random_request();
    directed_q.push_back(pair);
  endtask

  // Check the model on a hand-worked case, then send the case. A negative window or region
  // means none, and page is the start page the regions judge.
  task automatic directed_case(arn_table_image image, req_t req, reason_e reason, int window,
                               longint unsigned page, int region = -1);
    expect_t got = arn_decision_model::decide(image, PortIndex, req);
    check(
        got.reason == reason && got.permit == (reason == RSN_NONE)
          && got.xlat.window_hit == (window >= 0)
          && got.xlat.window == WINDOW_IDX_W'((window >= 0) ? window : 0)
          && got.req.start_page == PAGE_W'(page)
          && got.region_hit == (region >= 0)
          && got.region == ((region >= 0) ? region : 0),
        $sformatf(
        "model case %s: got %s window %0d/%0d page %h region %0d/%0d, want %s window %0d page %h region %0d",
        describe(
            req
        ),
        got.reason.name(),
        got.xlat.window_hit,
        got.xlat.window,
        got.req.start_page,
        got.region_hit,
        got.region,
        reason.name(),
        window,
        page,
        region
        ));
    push_both_lanes(req);
  endtask

  // Translate through overlapping windows, a disabled window, the top page and straddles
  task automatic translate_phase();
    longint unsigned low_in = 64'h1_0000;
    longint unsigned part2_in = 64'h2_0000;
    longint unsigned tiny_in = 64'h3_0000;
    longint unsigned up_out = 64'h8_0000;
    longint unsigned down_out = 64'h100;
    arn_table_image  image = new(NumRegions, NumWindows);
    arn_table_image  plain;

    $display("%s translation cases", name());
    image.translate_enable[PortIndex] = 1;
    image.idents[PortIndex].source_high = 12'h0FF;
    image.idents[PortIndex].partition_mask[4] = 1'b0;

    // Base bits below the size are set on purpose and must be ignored
    image.windows[0] = make_window(low_in + 5, up_out + 10, 4, 1);
    image.windows[1] = make_window(low_in, down_out, 8, 1);
    image.windows[2] = make_window(part2_in, 64'h9_0000, 6, 2, 0);
    image.windows[3] = make_window(tiny_in, longint'(LastPage), 0, 3);

    image.regions[0] = make_region(up_out, up_out + 15, 1, 1, 1, 0, 1);
    image.regions[1] = make_region(up_out + 4, up_out + 4, 1, 1, 0, 0, 1);
    image.regions[2] = make_region(down_out, down_out + 63, 2, 1, 1, 1, 1);
    image.regions[3] = make_region(low_in, low_in + 255, 9, 1, 1, 1, 1);
    image.regions[4] = make_region(longint'(LastPage), longint'(LastPage), 1, 1, 1, 1, 3);
    image.regions[5] = make_region(down_out + 240, down_out + 240, 5, 1, 0, 0, 1);
    image.regions[6] = make_region(64'h9_0000, 64'h9_003F, 1, 1, 1, 1, 2);
    image.regions[7] = make_region(part2_in, part2_in + 63, 1, 1, 1, 1, 2);

    // Hits upward and downward, and ties after translation
    directed_case(image, make_request(low_in + 3, 0, OP_READ, 0, 1), RSN_NONE, 0, up_out + 3, 0);
    directed_case(image, make_request(low_in + 4, 0, OP_WRITE, 0, 1), RSN_NONE, 0, up_out + 4, 0);
    directed_case(image, make_request(low_in + 3, 0, OP_ATOMIC_SWAP, 0, 1), RSN_PERMISSION, 0,
                  up_out + 3, 0);
    directed_case(image, make_request(low_in + 32, 0, OP_READ, 0, 1), RSN_NONE, 1, down_out + 32,
                  2);
    directed_case(image, make_request(low_in + 64, 0, OP_READ, 0, 1), RSN_NO_MATCH, 1,
                  down_out + 64);

    // Straddles inside a window, from a window's last page and across windows
    directed_case(image, make_request(low_in + 14, 1, OP_READ, 0, 1), RSN_NONE, 0, up_out + 14, 0);
    directed_case(image, make_request(low_in + 15, 1, OP_READ, 0, 1), RSN_NONE, 1, down_out + 15,
                  2);
    directed_case(image, make_request(low_in + 239, 1, OP_READ, 0, 1), RSN_STRADDLE, 1,
                  down_out + 239, 5);
    directed_case(image, make_request(low_in + 255, 1, OP_READ, 0, 1), RSN_TRANSLATE, -1,
                  low_in + 255);

    // Partition mismatch, a disabled window and a miss
    directed_case(image, make_request(low_in + 4, 0, OP_READ, 0, 2), RSN_TRANSLATE, -1, low_in + 4);
    directed_case(image, make_request(part2_in + 5, 0, OP_READ, 0, 2), RSN_TRANSLATE, -1,
                  part2_in + 5);
    directed_case(image, make_request(64'h5_0000, 0, OP_READ, 0, 1), RSN_TRANSLATE, -1, 64'h5_0000);

    // Window of one page onto the top page
    directed_case(image, make_request(tiny_in, 0, OP_READ, 0, 3), RSN_NONE, 3, longint'(LastPage),
                  4);
    directed_case(image, make_request(tiny_in, 1, OP_READ, 0, 3), RSN_TRANSLATE, -1, tiny_in);
    directed_case(image, make_request(tiny_in + 1, 0, OP_READ, 0, 3), RSN_TRANSLATE, -1,
                  tiny_in + 1);

    // Identity ahead of translation, which still reports its window
    directed_case(image, make_request(low_in + 3, 0, OP_READ, 12'h100, 1), RSN_SOURCE, 0,
                  up_out + 3);
    directed_case(image, make_request(64'h5_0000, 0, OP_READ, 12'h100, 1), RSN_SOURCE, -1,
                  64'h5_0000);
    directed_case(image, make_request(low_in + 3, 0, OP_READ, 0, 4), RSN_PARTITION, -1, low_in + 3);

    // Malformed headers pass untranslated
    begin
      req_t req = make_request(low_in + 3, 0, OP_READ, 0, 1);
      req.malformed = RSN_ALIGN;
      directed_case(image, req, RSN_ALIGN, -1, low_in + 3);
    end

    traffic_percent = 0;
    commit(image);
    while (directed_q.size() > 0) cycle();
    drain();

    // Release 1.0 behaviour with the same windows, and another port translating
    $display("%s translation disabled", name());
    plain = image.copy();
    plain.translate_enable[PortIndex] = 0;
    plain.translate_enable[OtherPort] = 1;
    directed_case(plain, make_request(low_in + 3, 0, OP_READ, 0, 1), RSN_NONE, -1, low_in + 3, 3);
    directed_case(plain, make_request(low_in + 255, 1, OP_READ, 0, 1), RSN_STRADDLE, -1,
                  low_in + 255, 3);
    directed_case(plain, make_request(part2_in + 5, 0, OP_WRITE, 0, 2), RSN_NONE, -1, part2_in + 5,
                  7);
    directed_case(plain, make_request(64'h5_0000, 0, OP_READ, 0, 1), RSN_NO_MATCH, -1, 64'h5_0000);
    directed_case(plain, make_request(tiny_in, 0, OP_READ, 0, 3), RSN_NO_MATCH, -1, tiny_in);
    commit(plain);
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Try windows of 2^1 pages with adjacent outputs, and of 2^40 pages
  task automatic size_phase();
    longint unsigned pair_in = 64'h4_0000;
    arn_table_image image = new(NumRegions, NumWindows);
    longint unsigned wide_pages[4] = '{
        64'h0,
        64'h12_3456_789A,
        longint'(LastPage) - 1,
        longint'(LastPage)
    };

    $display("%s window sizes", name());
    image.translate_enable[PortIndex] = 1;
    image.windows[0] = make_window(pair_in, pair_in + 2, 1, 0);
    image.windows[1] = make_window(pair_in + 2, pair_in + 4, 1, 0);
    image.windows[2] = make_window(64'h1_2345, 64'hAB_CDEF_0123, 40, 5);
    image.windows[3] = make_window(64'hFF_0000_0000, 64'h0, 63, 6);
    image.regions[0] = make_region(pair_in + 2, pair_in + 5, 1, 1, 1, 1, 0);
    image.regions[1] = make_region(0, longint'(LastPage), 1, 1, 0, 0, 5);
    image.regions[2] = make_region(0, longint'(LastPage), 1, 0, 1, 0, 6);
    image.regions[3] = make_region(0, longint'(LastPage), 0, 1, 0, 0, 0);
    image.regions[4] = make_region(pair_in, pair_in + 1, 7, 0, 0, 0, 0);

    directed_case(image, make_request(pair_in, 0, OP_READ), RSN_NONE, 0, pair_in + 2, 0);
    directed_case(image, make_request(pair_in, 1, OP_READ), RSN_NONE, 0, pair_in + 2, 0);
    directed_case(image, make_request(pair_in + 1, 1, OP_READ), RSN_TRANSLATE, -1, pair_in + 1);
    directed_case(image, make_request(pair_in + 2, 1, OP_WRITE), RSN_NONE, 1, pair_in + 4, 0);
    directed_case(image, make_request(pair_in + 3, 1, OP_WRITE), RSN_TRANSLATE, -1, pair_in + 3);
    directed_case(image, make_request(pair_in + 3, 0, OP_WRITE), RSN_NONE, 1, pair_in + 5, 0);
    directed_case(image, make_request(pair_in + 4, 0, OP_READ), RSN_TRANSLATE, -1, pair_in + 4);
    foreach (wide_pages[k]) begin
      bit straddle = wide_pages[k] != longint'(LastPage);
      /*verilator unroll_disable*/
      directed_case(image, make_request(wide_pages[k], straddle, OP_READ, 0, 5), RSN_NONE, 2,
                    wide_pages[k], 1);
      directed_case(image, make_request(wide_pages[k], 0, OP_WRITE, 0, 6), RSN_NONE, 3,
                    wide_pages[k], 2);
      directed_case(image, make_request(wide_pages[k], 0, OP_WRITE, 0, 5), RSN_PERMISSION, 2,
                    wide_pages[k], 1);
    end

    traffic_percent = 0;
    commit(image);
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Send straddles at every page boundary case, equal priorities and disabled regions
  task automatic straddle_phase();
    longint unsigned base = 64'h00_FFFF_FFC0;
    arn_table_image image = new(NumRegions, NumWindows);
    opcode_e ops[3] = '{OP_READ, OP_WRITE, OP_ATOMIC_SWAP};

    $display("%s straddle and tie cases", name());
    image.regions[0] = make_region(base + 10, base + 10, 5, 1, 1, 1);
    image.regions[1] = make_region(base + 20, base + 21, 5, 1, 0, 0);
    image.regions[2] = make_region(base + 30, base + 31, 2, 1, 1, 1);
    image.regions[3] = make_region(base + 31, base + 31, 7, 1, 1, 1);
    image.regions[4] = make_region(base + 40, base + 45, 1, 1, 0, 0);
    image.regions[5] = make_region(base + 44, base + 44, 1, 0, 1, 0);
    image.regions[6] = make_region(base + 50, base + 60, 9, 1, 1, 1, 0, 0);
    image.regions[7] = make_region(base + 50, base + 60, 0, 1, 0, 0);

    directed_case(image, make_request(base + 10, 0, OP_READ), RSN_NONE, -1, base + 10, 0);
    directed_case(image, make_request(base + 10, 1, OP_READ), RSN_STRADDLE, -1, base + 10, 0);
    directed_case(image, make_request(base + 9, 1, OP_READ), RSN_STRADDLE, -1, base + 9, 0);
    directed_case(image, make_request(base + 9, 0, OP_READ), RSN_NO_MATCH, -1, base + 9);
    directed_case(image, make_request(base + 20, 1, OP_READ), RSN_NONE, -1, base + 20, 1);
    directed_case(image, make_request(base + 21, 1, OP_READ), RSN_STRADDLE, -1, base + 21, 1);
    directed_case(image, make_request(base + 20, 1, OP_WRITE), RSN_PERMISSION, -1, base + 20, 1);
    directed_case(image, make_request(base + 30, 0, OP_WRITE), RSN_NONE, -1, base + 30, 2);
    directed_case(image, make_request(base + 30, 1, OP_WRITE), RSN_STRADDLE, -1, base + 30, 3);
    directed_case(image, make_request(base + 44, 0, OP_WRITE), RSN_PERMISSION, -1, base + 44, 4);
    directed_case(image, make_request(base + 43, 1, OP_READ), RSN_NONE, -1, base + 43, 4);
    directed_case(image, make_request(base + 55, 0, OP_WRITE), RSN_PERMISSION, -1, base + 55, 7);

    traffic_percent = 0;
    commit(image);
    for (longint unsigned page = base + 5; page < base + 66; page++) begin
      /*verilator unroll_disable*/
      for (int straddle = 0; straddle < 2; straddle++) begin
        /*verilator unroll_disable*/
        foreach (ops[k]) begin
          /*verilator unroll_disable*/
          push_both_lanes(make_request(page, 1'(straddle), ops[k]));
        end
      end
    end
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Probe the source range and partition edges of the port identity and of a region
  task automatic identity_phase();
    arn_table_image image = new(NumRegions, NumWindows);
    logic [PART_W-1:0] mask_parts[5] = '{0, 31, 32, 128, 255};
    logic [PART_W-1:0] try_parts[8] = '{0, 31, 32, 128, 255, 1, 33, 254};
    logic [SRC_W-1:0] try_sources[8] = '{
        12'h000,
        12'h0FF,
        12'h100,
        12'h14F,
        12'h150,
        12'h160,
        12'h1F0,
        12'h1F1
    };
    logic [SRC_W-1:0] other_sources[2] = '{12'h161, 12'hFFF};

    $display("%s identity edges", name());
    image.idents[PortIndex].source_low = 12'h100;
    image.idents[PortIndex].source_high = 12'h1F0;
    image.idents[PortIndex].partition_mask = '0;
    foreach (mask_parts[k]) image.idents[PortIndex].partition_mask[mask_parts[k]] = 1'b1;
    image.idents[OtherPort].source_low  = 12'h000;
    image.idents[OtherPort].source_high = 12'h000;
    for (int k = 0; k < 5; k++) begin
      image.regions[k] = make_region(0, longint'(LastPage), 1, 1, 1, 1, mask_parts[k]);
    end
    image.regions[5] = make_region(0, longint'(LastPage), 1, 1, 1, 1, 1);
    image.regions[6] = make_region(100, 101, 9, 1, 0, 0, 31, 1, 12'h150, 12'h160);
    image.regions[7] = make_region(200, 199, 9, 1, 1, 1, 31);

    directed_case(image, make_request(100, 0, OP_READ, 12'h0FF, 31), RSN_SOURCE, -1, 100);
    directed_case(image, make_request(100, 0, OP_READ, 12'h1F1, 31), RSN_SOURCE, -1, 100);
    directed_case(image, make_request(100, 0, OP_READ, 12'h100, 33), RSN_PARTITION, -1, 100);
    directed_case(image, make_request(100, 0, OP_WRITE, 12'h150, 31), RSN_PERMISSION, -1, 100, 6);
    directed_case(image, make_request(100, 0, OP_WRITE, 12'h14F, 31), RSN_NONE, -1, 100, 1);
    directed_case(image, make_request(199, 1, OP_WRITE, 12'h100, 31), RSN_NONE, -1, 199, 1);

    traffic_percent = 0;
    commit(image);
    foreach (try_sources[s]) begin
      /*verilator unroll_disable*/
      foreach (try_parts[k]) begin
        /*verilator unroll_disable*/
        for (longint unsigned page = 99; page < 102; page++) begin
          /*verilator unroll_disable*/
          push_both_lanes(make_request(page, 0, OP_READ, try_sources[s], try_parts[k]));
          push_both_lanes(make_request(page, 1, OP_WRITE, try_sources[s], try_parts[k]));
        end
      end
    end
    foreach (other_sources[s]) begin
      /*verilator unroll_disable*/
      push_both_lanes(make_request(100, 0, OP_READ, other_sources[s], 31));
    end
    for (longint unsigned page = 198; page < 202; page++) begin
      /*verilator unroll_disable*/
      push_both_lanes(make_request(page, 0, OP_READ, 12'h100, 31));
      push_both_lanes(make_request(page, 1, OP_READ, 12'h100, 31));
    end
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Run random tables with overlapping windows and regions
  task automatic random_phase();
    longint unsigned bases[4] = '{64'h0, 64'h00_FFFF_FFE0, 64'hFF_FFFF_FFC0, 64'h12_3456_0000};
    longint unsigned outs [4] = '{64'h0, 64'h7F_0000_0000, 64'hFF_FFFF_FFC0, 64'h00_0123_4500};
    for (int t = 0; t < RandomTables; t++) begin
      arn_table_image image = new(NumRegions, NumWindows);
      /*verilator unroll_disable*/
      page_base = bases[t%4];
      page_span = (t % 3 == 0) ? 16 : 64;
      out_bases[0] = outs[(t+1)%4];
      out_bases[1] = outs[(t+2)%4];
      foreach (partitions[k]) partitions[k] = PART_W'(k);
      partitions[3] = PART_W'($urandom);
      foreach (image.windows[w]) image.windows[w] = random_window();
      foreach (image.regions[r]) image.regions[r] = random_region();
      foreach (image.translate_enable[p]) image.translate_enable[p] = 1'($urandom);
      image.translate_enable[PortIndex] = t % 4 != 3;
      if (t % 2 == 1) begin
        image.idents[PortIndex].source_low  = SRC_W'($urandom_range(0, 3));
        image.idents[PortIndex].source_high = SRC_W'($urandom_range(10, 15));
        for (int w = 0; w < NUM_PARTITIONS / 32; w++) begin
          image.idents[PortIndex].partition_mask[32*w+:32] = $urandom;
        end
      end
      traffic_percent = 90;
      commit(image);
      idle(600);
      $display("%s random table %0d done, %0d decisions checked", name(), t, decisions_checked);
    end
    drain();
  endtask

  // Count the race requests whose tables disagree, by translation cycle after the access, and
  // those a pipeline mixing the two tables would decide differently from both
  task automatic count_race(arn_table_image old_table, arn_table_image new_table, int access);
    while (race_log.size() > 0) begin
      pending_t entry = race_log.pop_front();
      int offset = int'(entry.cycle) - access;
      if (offset < -RaceReach || offset > RaceReach) continue;
      for (int lane = 0; lane < 2; lane++) begin
        /*verilator unroll_disable*/
        if (entry.valid[lane]) begin
          req_t req = entry.req[lane];
          expect_t old_result = arn_decision_model::decide(old_table, PortIndex, req);
          expect_t new_result = arn_decision_model::decide(new_table, PortIndex, req);
          expect_t mixed[4];
          mixed[0] =
              arn_decision_model::decide_split(new_table, old_table, old_table, PortIndex, req);
          mixed[1] =
              arn_decision_model::decide_split(old_table, new_table, new_table, PortIndex, req);
          mixed[2] =
              arn_decision_model::decide_split(old_table, old_table, new_table, PortIndex, req);
          mixed[3] =
              arn_decision_model::decide_split(new_table, new_table, old_table, PortIndex, req);
          if (!arn_decision_model::same(old_result, new_result)) begin
            race_differences[offset+RaceReach]++;
          end
          foreach (mixed[k]) begin
            if (!arn_decision_model::same(
                    mixed[k], old_result
                ) && !arn_decision_model::same(
                    mixed[k], new_result
                )) begin
              mix_differences[k]++;
            end
          end
        end
      end
    end
  endtask

  // Commit in every cycle around the translation stage, rotating three tables that disagree
  task automatic race_phase();
    longint unsigned source = 64'h2000;
    longint unsigned target = 64'h40_0000;
    int unsigned top_window = NumWindows - 1;
    int unsigned mid_region = NumRegions / 2;
    int unsigned top_region = NumRegions - 1;
    int unsigned trio[3] = '{0, mid_region, top_region};
    int unsigned trio_level[3][3] = '{'{3, 1, 2}, '{1, 2, 3}, '{2, 3, 1}};
    arn_table_image race_table[3];

    $display("%s commits around the translation stage", name());
    page_base  = source - 2;
    page_span  = 12;
    partitions = '{0, 0, 0, 1};
    foreach (race_table[k]) race_table[k] = new(NumRegions, NumWindows);

    // Span the received and the translated pages with three regions in two or three groups
    // whose winner changes with every table
    foreach (race_table[k]) begin
      /*verilator unroll_disable*/
      foreach (trio[m]) begin
        race_table[k].regions[trio[m]] =
            make_region(source - 2, target + 19, trio_level[k][m], m != 1, m != 0, 0);
      end
    end

    // Translate through one window per partition
    race_table[0].translate_enable[PortIndex] = 1;
    race_table[0].windows[0] = make_window(source, target, 3, 0);
    race_table[0].windows[top_window] = make_window(source + 4, target + 16, 2, 1);
    race_table[0].regions[1] = make_region(target + 4, target + 5, 6, 0, 1, 0);
    race_table[0].regions[2] = make_region(target + 2, target + 3, 7, 1, 1, 0);
    race_table[0].regions[3] = make_region(target + 16, target + 19, 4, 1, 0, 0, 1);

    // Move both partitions and reorder the levels of the narrow regions
    race_table[1].translate_enable[PortIndex] = 1;
    race_table[1].windows[0] = make_window(source, target + 16, 2, 0);
    race_table[1].windows[1] = make_window(source + 4, target + 4, 2, 0);
    race_table[1].windows[top_window] = make_window(source, target, 3, 1);
    race_table[1].regions[1] = make_region(target + 4, target + 5, 9, 1, 0, 0);
    race_table[1].regions[2] = make_region(target, target + 1, 5, 1, 1, 0);
    race_table[1].regions[3] = make_region(target, target + 7, 6, 0, 1, 0, 1);
    race_table[1].idents[PortIndex].source_high = 12'h00B;

    // Pass addresses through, with the windows of the first table left in place
    race_table[2].windows = race_table[0].windows;
    race_table[2].regions[1] = make_region(source + 2, source + 3, 8, 0, 1, 0);
    race_table[2].regions[3] = make_region(source, source + 9, 2, 1, 0, 0, 1);
    race_table[2].idents[PortIndex].partition_mask[1] = 1'b0;

    foreach (race_differences[k]) race_differences[k] = 0;
    foreach (mix_differences[k]) mix_differences[k] = 0;
    traffic_percent = 100;
    for (int k = 0; k < RaceCommits; k++) begin
      arn_table_image old_table = active_model;
      /*verilator unroll_disable*/
      race_logging = 1;
      idle(RaceReach + 1);
      commit(race_table[k%3]);
      idle(RaceReach + 1);
      race_logging = 0;
      count_race(old_table, race_table[k%3], last_access);
      idle(2);
    end

    // Show that the tables disagree at every offset and that each kind of mix is visible
    begin
      string offsets = "";
      string mixes = "";
      foreach (race_differences[k]) offsets = {offsets, $sformatf(" %0d", race_differences[k])};
      foreach (mix_differences[k]) mixes = {mixes, $sformatf(" %0d", mix_differences[k])};
      $display("%s tables differ on%s requests at offsets %0d to %0d, mixes on%s", name(), offsets,
               -RaceReach, RaceReach, mixes);
    end
    foreach (race_differences[k]) begin
      check(race_differences[k] >= RaceCommits, $sformatf(
            "tables differ on only %0d requests translated %0d cycles after the access",
            race_differences[k],
            k - RaceReach
            ));
    end
    foreach (mix_differences[k]) begin
      check(mix_differences[k] >= RaceCommits, $sformatf(
            "mix %0d of two tables differs from both on only %0d requests", k, mix_differences[k]));
    end

    // Commit in every other cycle, as fast as APB allows
    $display("%s back-to-back commits", name());
    for (int k = 0; k < RaceCommits; k++) begin
      /*verilator unroll_disable*/
      commit(race_table[(k+1)%3]);
      idle(1);
    end
    drain();
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    decisions_checked = 0;
    window_hits = 0;
    foreach (reason_count[k]) reason_count[k] = 0;
    race_logging = 0;
    traffic_percent = 0;
    void'($urandom(Seed));
    shadow_model = new(NumRegions, NumWindows);
    active_model = new(NumRegions, NumWindows);
    window_load = null;
    region_load = null;
    epoch_model = '0;
    last_access = -1;
    page_base = 0;
    page_span = 32;
    out_bases = '{64'h100, 64'h200};
    partitions = '{0, 1, 2, 255};
    request.valid = '0;
    request.req = '0;
    reset_table();

    // Reset, then check the first cycle out of reset before any request
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    check(translated.valid == '0 && decision.valid == '0, $sformatf(
          "valid out of reset: translated %b, decision %b", translated.valid, decision.valid));

    // Send reset-state traffic, which must all miss untranslated
    $display("%s reset state", name());
    traffic_percent = 100;
    idle(300);
    drain();

    straddle_phase();
    identity_phase();
    translate_phase();
    size_phase();
    random_phase();
    race_phase();

    // Show that the traffic reached every reason and translated
    foreach (reason_count[k]) begin
      if (k inside {RSN_NONE, [RSN_OPCODE : RSN_PERMISSION], RSN_TRANSLATE}) begin
        check(reason_count[k] > 0, $sformatf("no request expected with reason %s", reason_e'(k)));
      end
    end
    check(window_hits > 1000, $sformatf("only %0d requests translated", window_hits));

    check(translate_q.size() == 0 && decision_q.size() == 0, "requests outstanding at the end");
    $display("%s done: %0d decisions checked, %0d translated, %0d passed, %0d failed", name(),
             decisions_checked, window_hits, passed, failed);
    done = 1;
  end

endmodule
