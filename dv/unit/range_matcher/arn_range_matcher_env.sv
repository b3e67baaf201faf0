// Range matcher test environment

module arn_range_matcher_env
  import arn_pkg::*;
  import arn_decision_model_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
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

  localparam int unsigned Latency = 3;
  localparam logic [APB_ADDR_W-1:0] CommitAddr = 16'h0100;
  localparam logic [PAGE_W-1:0] LastPage = '1;

  typedef struct {
    int unsigned due;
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
  logic [NUM_PORTS-1:0][NUM_EPOCHS-1:0] epoch_busy;
  logic commit_accepted;
  logic commit_drained;

  arn_cfg_if cfg ();
  arn_table_if #(.NumRegions(NumRegions)) table_bus ();
  arn_req_if request ();
  arn_epoch_if epoch_bus ();
  arn_dec_if decision ();

  arn_region_table #(
      .NumRegions(NumRegions),
      .NumPorts  (NUM_PORTS)
  ) region_table (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .table_out(table_bus),
      .epoch_busy(epoch_busy),
      .commit_accepted(commit_accepted),
      .commit_drained(commit_drained)
  );

  arn_range_matcher #(
      .PortIndex (PortIndex),
      .NumRegions(NumRegions)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch_bus),
      .dec_out(decision)
  );

  assign epoch_busy = '0;
  assign decision.release_count = '0;
  assign epoch_bus.uncount_valid = '0;
  assign epoch_bus.uncount_epoch = '0;
  assign epoch_bus.busy = '0;

  arn_table_image shadow_model;
  arn_table_image active_model;
  arn_table_image race_table[2];
  logic [EPOCH_W-1:0] epoch_model;
  int unsigned cycle_count;
  pending_t pending_q[$];
  pair_t directed_q[$];
  int unsigned traffic_percent;
  int unsigned decisions_checked;
  int unsigned race_differences;
  int unsigned race_active;

  // Window of pages that requests and random regions are drawn from
  longint unsigned window_base;
  int unsigned window_pages;
  logic [PART_W-1:0] partitions[4];

  function automatic string name();
    return $sformatf("[%0d regions]", NumRegions);
  endfunction

  function automatic void check(bit condition, string what);
    if (condition) begin
      passed++;
    end else begin
      failed++;
      $display("%s FAIL cycle %0d: %s", name(), cycle_count, what);
    end
  endfunction

  // Register words of a region and an identity
  function automatic logic [APB_DATA_W-1:0] region_reg(region_t region, int unsigned word);
    case (word)
      0: return region.base_page[31:0];
      1: return 32'(region.base_page[39:32]);
      2: return region.limit_page[31:0];
      3: return 32'(region.limit_page[39:32]);
      4: return {4'b0, region.source_high, 4'b0, region.source_low};
      default:
      return {
        8'b0,
        region.partition,
        region.priority_level,
        4'b0,
        region.perm_atomic,
        region.perm_write,
        region.perm_read,
        region.enable
      };
    endcase
  endfunction

  function automatic logic [APB_DATA_W-1:0] ident_reg(ident_t ident, int unsigned word);
    if (word == 0) return {4'b0, ident.source_high, 4'b0, ident.source_low};
    return ident.partition_mask[32*(word-8)+:32];
  endfunction

  // Compare a decision with its expectation
  task automatic check_decision(int unsigned lane, pending_t entry);
    dec_t got = decision.dec[lane];
    expect_t want = entry.expected[lane];
    bit same = got.permit == want.permit && got.reason == want.reason
        && got.region_hit == want.region_hit && got.region == REGION_IDX_W'(want.region)
        && got.epoch == entry.epoch && got.req == entry.req[lane];
    decisions_checked++;
    check(same, $sformatf(
          "lane %0d page %h straddle %0d src %h part %0d op %0d mal %0d: got permit %0d %s hit %0d region %0d epoch %0d, want permit %0d %s hit %0d region %0d epoch %0d",
          lane,
          entry.req[lane].start_page,
          entry.req[lane].straddle,
          entry.req[lane].source,
          entry.req[lane].partition,
          entry.req[lane].opcode,
          entry.req[lane].malformed,
          got.permit,
          got.reason.name(),
          got.region_hit,
          got.region,
          got.epoch,
          want.permit,
          want.reason.name(),
          want.region_hit,
          want.region,
          entry.epoch
          ));
  endtask

  task automatic check_outputs();
    if (pending_q.size() > 0 && pending_q[0].due == cycle_count) begin
      pending_t entry = pending_q.pop_front();
      check(decision.valid == entry.valid, $sformatf(
            "decision valid %b, want %b", decision.valid, entry.valid));
      for (int lane = 0; lane < 2; lane++) begin
        if (entry.valid[lane] && decision.valid[lane]) check_decision(lane, entry);
      end
    end else begin
      check(decision.valid == '0, $sformatf("unexpected decision valid %b", decision.valid));
    end
  endtask

  // Random requests
  function automatic req_t random_request();
    req_t req;
    int unsigned pick;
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
    req.partition = (pick < 4) ? partitions[pick] : PART_W'($urandom);
    req.start_page = PAGE_W'(window_base + $urandom_range(0, window_pages - 1));
    req.straddle = ($urandom_range(0, 2) == 0) && req.start_page != LastPage;
    req.addr = {req.start_page, PAGE_OFFSET_W'($urandom)};
    req.malformed = RSN_NONE;
    if ($urandom_range(0, 11) == 0) begin
      req.malformed = reason_e'($urandom_range(RSN_OPCODE, RSN_DCOUNT));
      if (req.malformed == RSN_OPCODE) req.opcode = opcode_e'($urandom_range(7, 15));
    end
    return req;
  endfunction

  function automatic region_t random_region();
    region_t region;
    longint unsigned base = window_base + $urandom_range(0, window_pages - 1);
    longint unsigned span = ($urandom_range(0, 3) == 0) ? 0 : $urandom_range(0, window_pages / 2);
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

  // One clock cycle: check, drive traffic and one configuration access
  task automatic cycle(input logic cfg_write = 0, input logic [APB_ADDR_W-1:0] cfg_addr = '0,
                       input logic [APB_DATA_W-1:0] cfg_data = '0);
    pending_t entry;
    pair_t pair;
    bit have_pair = 0;

    @(negedge clk);
    cycle_count++;
    check_outputs();

    if (directed_q.size() > 0) begin
      pair = directed_q.pop_front();
      have_pair = 1;
    end else if ($urandom_range(1, 100) <= traffic_percent) begin
      pair.valid  = ($urandom_range(0, 2) == 0) ? 2'b01 : 2'b11;
      pair.req[0] = random_request();
      pair.req[1] = random_request();
      have_pair   = 1;
    end

    request.valid = have_pair ? pair.valid : 2'b00;
    request.req   = have_pair ? pair.req : request.req;
    if (have_pair && pair.valid != 0) begin
      entry.due   = cycle_count + Latency;
      entry.valid = pair.valid;
      entry.req   = pair.req;
      entry.epoch = epoch_model;
      for (int lane = 0; lane < 2; lane++) begin
        entry.expected[lane] = arn_decision_model::decide(active_model, PortIndex, pair.req[lane]);
      end
      if (race_active != 0 && pair.valid[0]) begin
        expect_t other;
        other = arn_decision_model::decide(race_table[0], PortIndex, pair.req[0]);
        if (other != arn_decision_model::decide(race_table[1], PortIndex, pair.req[0])) begin
          race_differences++;
        end
      end
      pending_q.push_back(entry);
    end

    cfg.write = cfg_write;
    cfg.addr  = cfg_addr;
    cfg.wdata = cfg_data;
    cfg.wstrb = '1;
    cfg.read  = 1'b0;

    #1;
    check(epoch_bus.count_valid == request.valid, "count_valid differs from the request valid");
    if (request.valid != 0) begin
      check(epoch_bus.count_epoch == epoch_model, $sformatf(
            "count_epoch %0d, want %0d", epoch_bus.count_epoch, epoch_model));
    end
    check(!cfg_write || !cfg.error, "configuration write refused");

    // A commit governs requests from the next cycle on
    if (cfg_write && cfg_addr == CommitAddr && cfg_data[0]) begin
      active_model = shadow_model.copy();
      epoch_model++;
    end
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) cycle();
  endtask

  // Write a table into the shadow bank, word by word, while traffic runs
  task automatic program_table(arn_table_image image);
    for (int r = 0; r < NumRegions; r++) begin
      for (int word = 0; word < 6; word++) begin
        cycle(1, APB_ADDR_W'(16'h1000 + r * 32 + word * 4), region_reg(image.regions[r], word));
      end
    end
    for (int p = 0; p < NUM_PORTS; p++) begin
      cycle(1, APB_ADDR_W'(16'h0400 + p * 64), ident_reg(image.idents[p], 0));
      for (int word = 8; word < 16; word++) begin
        cycle(1, APB_ADDR_W'(16'h0400 + p * 64 + word * 4), ident_reg(image.idents[p], word));
      end
    end
    shadow_model = image.copy();
  endtask

  task automatic commit();
    cycle(1, CommitAddr, 32'h1);
  endtask

  task automatic drain();
    traffic_percent = 0;
    idle(Latency + 2);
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

  task automatic push_single(req_t req);
    pair_t pair;
    pair.valid  = 2'b01;
    pair.req[0] = req;
    pair.req[1] = random_request();
    directed_q.push_back(pair);
  endtask

  // Check the model itself on hand-worked cases of the straddle table
  task automatic check_model_case(arn_table_image image, req_t req, bit permit, reason_e reason,
                                  int unsigned region);
    expect_t got = arn_decision_model::decide(image, PortIndex, req);
    check(
        got.permit == permit && got.reason == reason
          && (reason inside {RSN_NO_MATCH, RSN_SOURCE, RSN_PARTITION}
              || got.region == region),
        $sformatf(
        "model case page %h straddle %0d: got %s region %0d, want %s region %0d",
        req.start_page,
        req.straddle,
        got.reason.name(),
        got.region,
        reason.name(),
        region
        ));
  endtask

  // Straddles at every page boundary case, equal priorities and disabled regions
  task automatic straddle_phase();
    longint unsigned base = 64'h00_FFFF_FFC0;
    arn_table_image image = new(NumRegions);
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

    check_model_case(image, make_request(base + 10, 0, OP_READ), 1, RSN_NONE, 0);
    check_model_case(image, make_request(base + 10, 1, OP_READ), 0, RSN_STRADDLE, 0);
    check_model_case(image, make_request(base + 9, 1, OP_READ), 0, RSN_STRADDLE, 0);
    check_model_case(image, make_request(base + 9, 0, OP_READ), 0, RSN_NO_MATCH, 0);
    check_model_case(image, make_request(base + 20, 1, OP_READ), 1, RSN_NONE, 1);
    check_model_case(image, make_request(base + 21, 1, OP_READ), 0, RSN_STRADDLE, 1);
    check_model_case(image, make_request(base + 20, 1, OP_WRITE), 0, RSN_PERMISSION, 1);
    check_model_case(image, make_request(base + 30, 0, OP_WRITE), 1, RSN_NONE, 2);
    check_model_case(image, make_request(base + 30, 1, OP_WRITE), 0, RSN_STRADDLE, 3);
    check_model_case(image, make_request(base + 44, 0, OP_WRITE), 0, RSN_PERMISSION, 4);
    check_model_case(image, make_request(base + 43, 1, OP_READ), 1, RSN_NONE, 4);
    check_model_case(image, make_request(base + 55, 0, OP_WRITE), 0, RSN_PERMISSION, 7);

    traffic_percent = 0;
    program_table(image);
    commit();
    for (longint unsigned page = base + 5; page < base + 66; page++) begin
      for (int straddle = 0; straddle < 2; straddle++) begin
        foreach (ops[k]) push_single(make_request(page, 1'(straddle), ops[k]));
      end
    end
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Source range and partition edges of the port identity and of a region
  task automatic identity_phase();
    arn_table_image image = new(NumRegions);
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
    image.idents[(PortIndex+1)%NUM_PORTS].source_low  = 12'h000;
    image.idents[(PortIndex+1)%NUM_PORTS].source_high = 12'h000;
    for (int k = 0; k < 5; k++) begin
      image.regions[k] = make_region(0, longint'(LastPage), 1, 1, 1, 1, mask_parts[k]);
    end
    image.regions[5] = make_region(0, longint'(LastPage), 1, 1, 1, 1, 1);
    image.regions[6] = make_region(100, 101, 9, 1, 0, 0, 31, 1, 12'h150, 12'h160);
    image.regions[7] = make_region(200, 199, 9, 1, 1, 1, 31);
    check_model_case(image, make_request(100, 0, OP_READ, 12'h0FF, 31), 0, RSN_SOURCE, 0);
    check_model_case(image, make_request(100, 0, OP_READ, 12'h1F1, 31), 0, RSN_SOURCE, 0);
    check_model_case(image, make_request(100, 0, OP_READ, 12'h100, 33), 0, RSN_PARTITION, 0);
    check_model_case(image, make_request(100, 0, OP_WRITE, 12'h150, 31), 0, RSN_PERMISSION, 6);
    check_model_case(image, make_request(100, 0, OP_WRITE, 12'h14F, 31), 1, RSN_NONE, 1);
    check_model_case(image, make_request(199, 1, OP_WRITE, 12'h100, 31), 1, RSN_NONE, 1);

    traffic_percent = 0;
    program_table(image);
    commit();
    foreach (try_sources[s]) begin
      foreach (try_parts[k]) begin
        for (longint unsigned page = 99; page < 102; page++) begin
          push_single(make_request(page, 0, OP_READ, try_sources[s], try_parts[k]));
          push_single(make_request(page, 1, OP_WRITE, try_sources[s], try_parts[k]));
        end
      end
    end
    foreach (other_sources[s]) push_single(make_request(100, 0, OP_READ, other_sources[s], 31));
    for (longint unsigned page = 198; page < 202; page++) begin
      push_single(make_request(page, 0, OP_READ, 12'h100, 31));
      push_single(make_request(page, 1, OP_READ, 12'h100, 31));
    end
    while (directed_q.size() > 0) cycle();
    drain();
  endtask

  // Random tables with overlapping regions and random traffic
  task automatic random_phase();
    longint unsigned bases[4] = '{64'h0, 64'h00_FFFF_FFE0, 64'hFF_FFFF_FFC0, 64'h12_3456_0000};
    for (int t = 0; t < RandomTables; t++) begin
      arn_table_image image = new(NumRegions);
      window_base  = bases[t%4];
      window_pages = (t % 3 == 0) ? 16 : 64;
      foreach (partitions[k]) partitions[k] = (k == 3) ? PART_W'($urandom) : PART_W'(k);
      foreach (image.regions[r]) image.regions[r] = random_region();
      if (t % 2 == 1) begin
        image.idents[PortIndex].source_low  = SRC_W'($urandom_range(0, 3));
        image.idents[PortIndex].source_high = SRC_W'($urandom_range(10, 15));
        for (int w = 0; w < NUM_PARTITIONS / 32; w++) begin
          image.idents[PortIndex].partition_mask[32*w+:32] = $urandom;
        end
      end
      traffic_percent = 70;
      program_table(image);
      commit();
      traffic_percent = 90;
      idle(600);
      $display("%s random table %0d done, %0d decisions checked", name(), t, decisions_checked);
    end
    drain();
  endtask

  // Commits landing around the compare stage, with two tables that disagree
  task automatic race_phase();
    longint unsigned base = 64'h00_0000_1000;
    $display("%s commits around the compare stage", name());
    window_base = base - 2;
    window_pages = 12;
    partitions = '{0, 0, 0, 1};
    race_table[0] = new(NumRegions);
    race_table[1] = new(NumRegions);
    // Spread the regions over both resolve stages: first and last group, and a group between
    race_table[0].regions[0] = make_region(base, base + 7, 5, 1, 0, 0);
    race_table[0].regions[NumRegions-1] = make_region(base, base + 7, 3, 1, 1, 1);
    race_table[0].regions[NumRegions/2] = make_region(base + 4, base + 4, 4, 0, 1, 0);
    race_table[1].regions[0] = make_region(base, base + 7, 3, 1, 1, 0);
    race_table[1].regions[NumRegions-1] = make_region(base, base + 7, 6, 1, 0, 0);
    race_table[1].regions[NumRegions/2] = make_region(base + 4, base + 5, 7, 0, 0, 1);
    race_table[1].regions[1] = make_region(base - 2, base + 9, 2, 1, 1, 1);
    race_table[1].idents[PortIndex].source_high = 12'h00B;
    race_differences = 0;
    for (int k = 0; k < RaceCommits; k++) begin
      traffic_percent = 50;
      program_table(race_table[k%2]);
      traffic_percent = 100;
      race_active = 1;
      idle(6);
      commit();
      idle(6);
      race_active = 0;
    end
    check(race_differences > RaceCommits * 4, $sformatf(
          "race tables differ on only %0d requests", race_differences));
    drain();
  endtask

  initial begin
    done = 0;
    passed = 0;
    failed = 0;
    cycle_count = 0;
    decisions_checked = 0;
    race_active = 0;
    traffic_percent = 0;
    void'($urandom(Seed));
    shadow_model = new(NumRegions);
    active_model = new(NumRegions);
    epoch_model = '0;
    window_base = 0;
    window_pages = 32;
    partitions = '{0, 1, 2, 255};
    request.valid = '0;
    request.req = '0;
    cfg.write = 0;
    cfg.read = 0;
    cfg.addr = '0;
    cfg.wdata = '0;
    cfg.wstrb = '0;

    // Reset, then reset-state traffic that must all miss
    rst_n = 0;
    repeat (4) @(negedge clk);
    rst_n = 1;
    $display("%s reset state", name());
    traffic_percent = 100;
    idle(300);
    drain();

    straddle_phase();
    identity_phase();
    random_phase();
    race_phase();

    check(pending_q.size() == 0, "decisions outstanding at the end");
    $display("%s done: %0d decisions checked, %0d passed, %0d failed", name(), decisions_checked,
             passed, failed);
    done = 1;
  end

endmodule
