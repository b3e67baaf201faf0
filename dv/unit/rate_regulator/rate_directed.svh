// Directed rate regulator cases

// Check the lookup of one partition on both lanes
task expect_lookup(string what, bit [PART_W-1:0] partition, bit found, int unsigned index = 0);
  rate_cycle item;
  item = blank();
  item.lookup_partition = '{partition, partition};
  step(item);
  for (int lane = 0; lane < 2; lane++)
    board.check(seen.lookup_result[lane].valid === found
                && (!found || seen.lookup_result[lane].index === REGULATOR_IDX_W'(index)),
                $sformatf("%s: lane %0d lookup of %02h gave %0b/%0d, expected %0b/%0d", what, lane,
                          partition, seen.lookup_result[lane].valid,
                          seen.lookup_result[lane].index, found, index));
endtask

function bit [APB_DATA_W-1:0] control_word(bit [PART_W-1:0] partition, bit enable);
  return {16'b0, partition, 7'b0, enable};
endfunction

task reset_values();
  note("reset values");
  reset(2);
  for (int unsigned r = 0; r < NUM_REGULATORS; r++) begin
    bit mapped;
    mapped = r < count;
    expect_read("reset", r, WORD_CONTROL, 0);
    expect_read("reset", r, WORD_RATE, 0);
    expect_read("reset", r, WORD_BURST, mapped ? MIN_BURST : 0);
    expect_read("reset", r, WORD_LIMIT, mapped ? RESET_LIMIT : 0);
    expect_read("reset", r, WORD_LEVEL, 0);
    expect_read("reset", r, WORD_OUTSTANDING, 0);
    expect_read("reset", r, WORD_REFUSALS, 0);
    expect_read("reset", r, WORD_RESERVED, 0);
  end
  expect_lookup("reset", 8'h00, 1'b0);

  // Enable on the reset RATE and BURST, which no write has set
  write(count - 1, WORD_CONTROL, control_word(8'h00, 1'b1));
  expect_read("enabled on the reset settings", count - 1, WORD_LEVEL, MIN_BURST * LevelOne);
  expect_checks("cost 1 on the reset settings", pair(count - 1, 1), 1'b1);
  expect_read("charged on the reset settings", count - 1, WORD_LEVEL,
              (MIN_BURST - 1) * LevelOne);
endtask

task pair_one_level();
  int unsigned r;
  note("two lanes on one regulator with level for one");
  reset(2);
  r = count - 1;
  configure(r, 8'h5A, 0, 4, RESET_LIMIT);
  expect_read("full after enable", r, WORD_LEVEL, 4 * LevelOne);
  expect_checks("costs 3 and 2 at level 4", pair(r, 3, r, 2), 1'b1, 1'b0);
  expect_read("after the pair", r, WORD_LEVEL, 1 * LevelOne);
  expect_read("after the pair", r, WORD_OUTSTANDING, 1);
  expect_read("after the pair", r, WORD_REFUSALS, 1);

  // Refill by enabling again, then fit both exactly
  write(r, WORD_CONTROL, control_word(8'h5A, 1'b0));
  write(r, WORD_CONTROL, control_word(8'h5A, 1'b1));
  expect_checks("costs 2 and 2 at level 4", pair(r, 2, r, 2), 1'b1, 1'b1);
  expect_checks("costs 1 and 1 at level 0", pair(r, 1, r, 1), 1'b0, 1'b0);
  idle(1);
  expect_read("after both pairs", r, WORD_LEVEL, 0);
  expect_read("after both pairs", r, WORD_OUTSTANDING, 3);
  expect_read("after both pairs", r, WORD_REFUSALS, 3);
  drain();
endtask

task lane_b_only();
  int unsigned r;
  int unsigned other;
  note("lane A refused and lane B accepted");
  reset(2);
  r = 0;
  other = count - 1;
  configure(r, 8'h21, 0, 3, RESET_LIMIT);
  expect_checks("cost 1 at level 3", pair(r, 1), 1'b1);
  expect_checks("costs 3 and 2 at level 2", pair(r, 3, r, 2), 1'b0, 1'b1);
  expect_read("after lane B", r, WORD_LEVEL, 0);
  expect_read("after lane B", r, WORD_OUTSTANDING, 2);

  // Lane B held by the count that lane A takes
  write(r, WORD_LIMIT, 3);
  write(r, WORD_CONTROL, control_word(8'h21, 1'b0));
  write(r, WORD_CONTROL, control_word(8'h21, 1'b1));
  expect_checks("two at OUTSTANDING 2 of LIMIT 3", pair(r, 1, r, 1), 1'b1, 1'b0);
  expect_checks("one at OUTSTANDING 3 of LIMIT 3", pair(r, 1), 1'b0);

  // Lane B on another regulator is checked on its own
  configure(other, 8'h22, 0, 3, RESET_LIMIT);
  expect_checks("lane A at its limit, lane B elsewhere", pair(r, 1, other, 3), 1'b0, 1'b1);
  drain();
endtask

task limit_zero();
  int unsigned r;
  note("limit 0");
  reset(2);
  r = 0;
  configure(r, 8'h30, 32'h8000, 8, 0);
  repeat (3) expect_checks("pair at LIMIT 0", pair(r, 1, r, 1), 1'b0, 1'b0);
  repeat (2) expect_checks("single at LIMIT 0", pair(r, 1), 1'b0);
  idle(1);
  expect_read("no count at LIMIT 0", r, WORD_OUTSTANDING, 0);
  expect_read("full level at LIMIT 0", r, WORD_LEVEL, 8 * LevelOne);
  expect_read("every check refused", r, WORD_REFUSALS, 8);
  write(r, WORD_LIMIT, 1);
  expect_checks("pair at LIMIT 1", pair(r, 1, r, 1), 1'b1, 1'b0);
  drain();
endtask

task rate_zero();
  int unsigned r;
  longint unsigned written;
  longint unsigned stopped;
  note("rate 0 and the smallest rate");
  reset(2);
  r = count - 1;
  configure(r, 8'h40, 0, 10, RESET_LIMIT);
  expect_checks("costs 3 and 3 at level 10", pair(r, 3, r, 3), 1'b1, 1'b1);
  idle(50);
  expect_read("no refill at RATE 0", r, WORD_LEVEL, 4 * LevelOne);

  // One fraction step per cycle from the end of the access cycle after the write
  write(r, WORD_RATE, 1);
  written = cycle - 1;
  idle(20);
  expect_read("RATE 1", r, WORD_LEVEL, 4 * LevelOne + (cycle - written - 1));
  write(r, WORD_RATE, 0);
  stopped = cycle - 1;
  expect_read("RATE 1 then 0", r, WORD_LEVEL, 4 * LevelOne + (stopped - written));
  idle(10);
  expect_read("RATE 1 then 0, later", r, WORD_LEVEL, 4 * LevelOne + (stopped - written));
  drain();
endtask

task burst_below_level();
  int unsigned r;
  rate_cycle item;
  bit [APB_DATA_W-1:0] value;
  note("BURST written below LEVEL in the cycle of an accepted pair");
  reset(2);
  r = 0;
  configure(r, 8'h50, LevelOne, 100, RESET_LIMIT);
  idle(2);
  expect_read("full", r, WORD_LEVEL, 100 * LevelOne);
  expect_write("BURST 5 beside a pair", r, WORD_BURST, 5, 1'b0, '1, pair(r, 1, r, 2));
  board.check(seen.check_accept[0] === 1'b1 && seen.check_accept[1] === 1'b1,
              "pair beside the BURST write not accepted");
  expect_read("clamped to the new BURST", r, WORD_LEVEL, 5 * LevelOne);
  expect_read("new BURST", r, WORD_BURST, 5);

  // Keep checking and reading with traffic of every cost
  for (int k = 0; k < 60; k++) begin
    item = pair(r, $urandom_range(1, 3), $urandom_range(99) < 50 ? r : -1, $urandom_range(1, 3));
    if (ledger.size(r) != 0 && $urandom_range(99) < 60) add_retire(item, 0, r);
    read(r, WORD_LEVEL, value, item);
    board.check(value <= 5 * LevelOne, $sformatf("LEVEL %08h above BURST 5", value));
  end
  drain();
endtask

task burst_refused();
  int unsigned r;
  note("BURST below 3 refused");
  reset(2);
  r = count - 1;
  expect_write("BURST 2", r, WORD_BURST, 2, 1'b1);
  expect_write("BURST 0", r, WORD_BURST, 0, 1'b1);
  expect_write("BURST field 1 under unlisted bits", r, WORD_BURST, 32'hFFFF_C001, 1'b1);
  expect_read("unchanged", r, WORD_BURST, MIN_BURST);
  expect_write("BURST 3", r, WORD_BURST, 3, 1'b0);
  expect_write("BURST 0x100", r, WORD_BURST, 32'h100, 1'b0);
  configure(r, 8'h60, 0, 32'h100, RESET_LIMIT);

  // Merge the strobed bytes before the test
  expect_write("low byte 2", r, WORD_BURST, 32'h0000_0002, 1'b0, 4'b0001);
  expect_read("merged", r, WORD_BURST, 32'h102);
  expect_write("second byte 0", r, WORD_BURST, 32'h0000_0000, 1'b1, 4'b0010);
  expect_write("upper bytes only", r, WORD_BURST, 32'hFFFF_0000, 1'b0, 4'b1100);
  expect_write("no strobe", r, WORD_BURST, 32'h0, 1'b0, 4'b0000);
  expect_read("after refused and empty writes", r, WORD_BURST, 32'h102);
  expect_read("LEVEL kept", r, WORD_LEVEL, 32'h100 * LevelOne);
endtask

task partition_change();
  int unsigned r;
  rate_cycle item;
  note("PARTITION write with requests outstanding");
  reset(2);
  r = 0;
  configure(r, 8'h61, LevelOne, 8, RESET_LIMIT);
  expect_checks("two accepted", pair(r, 1, r, 1), 1'b1, 1'b1);
  expect_write("move with 2 outstanding", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b1);
  expect_read("not moved", r, WORD_CONTROL, control_word(8'h61, 1'b1));
  expect_lookup("old partition", 8'h61, 1'b1, r);
  expect_lookup("new partition", 8'h62, 1'b0);
  expect_write("disable in place", r, WORD_CONTROL, control_word(8'h61, 1'b0), 1'b0);
  expect_write("enable in place", r, WORD_CONTROL, control_word(8'h61, 1'b1), 1'b0);
  expect_write("strobe on ENABLE only", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b0, 4'b0001);
  expect_write("strobe on PARTITION", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b1, 4'b0010);
  expect_write("disabled move refused too", r, WORD_CONTROL, control_word(8'h62, 1'b0), 1'b1);

  // The count is held in the access cycle, so a retire beside the write is too late
  item = blank();
  add_retire(item, 0, r);
  step(item);
  expect_write("move with 1 outstanding", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b1);
  item = blank();
  add_retire(item, 1, r);
  expect_write("move beside the last retire", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b1,
               '1, item);
  expect_write("move with none outstanding", r, WORD_CONTROL, control_word(8'h62, 1'b1), 1'b0);
  expect_read("moved", r, WORD_CONTROL, control_word(8'h62, 1'b1));
  expect_lookup("new partition after the move", 8'h62, 1'b1, r);
  expect_lookup("old partition after the move", 8'h61, 1'b0);
endtask

task disable_enable();
  int unsigned r;
  rate_cycle item;
  note("disable and enable with requests outstanding");
  reset(2);
  r = count - 1;
  configure(r, 8'h70, 32'h4000, 6, RESET_LIMIT);
  expect_checks("pair", pair(r, 1, r, 1), 1'b1, 1'b1);
  expect_checks("single", pair(r, 1), 1'b1);
  expect_write("disable", r, WORD_CONTROL, control_word(8'h70, 1'b0), 1'b0);
  expect_lookup("disabled", 8'h70, 1'b0);

  // A request looked up before the disable still counts
  expect_checks("check after disable", pair(r, 1), 1'b1);
  item = blank();
  add_retire(item, 0, r);
  step(item);
  idle(30);
  expect_read("count while disabled", r, WORD_OUTSTANDING, 3);
  expect_read("refilled while disabled", r, WORD_LEVEL, 6 * LevelOne);

  // Empty the bucket, then enable
  write(r, WORD_RATE, 0);
  expect_checks("empty the bucket", pair(r, 3, r, 3), 1'b1, 1'b1);
  expect_read("empty", r, WORD_LEVEL, 0);
  expect_write("enable", r, WORD_CONTROL, control_word(8'h70, 1'b1), 1'b0);
  expect_read("refilled by the enable", r, WORD_LEVEL, 6 * LevelOne);
  expect_read("count after enable", r, WORD_OUTSTANDING, 5);
  expect_lookup("enabled again", 8'h70, 1'b1, r);
  expect_checks("spend 2", pair(r, 2), 1'b1);
  expect_write("enable while enabled", r, WORD_CONTROL, control_word(8'h70, 1'b1), 1'b0);
  expect_read("no refill without a change", r, WORD_LEVEL, 4 * LevelOne);
  drain();
  expect_read("all retired", r, WORD_OUTSTANDING, 0);
endtask

task two_in_two_out();
  int unsigned r;
  rate_cycle item;
  note("two accepts and two retires in one cycle");
  reset(2);
  r = 0;
  configure(r, 8'h80, MaxRate, 20, RESET_LIMIT);
  expect_checks("first pair", pair(r, 1, r, 1), 1'b1, 1'b1);
  item = pair(r, 2, r, 3);
  add_retire(item, 0, r);
  add_retire(item, 1, r);
  expect_checks("pair beside two retires", item, 1'b1, 1'b1);
  expect_read("count unchanged", r, WORD_OUTSTANDING, 2);
  item = blank();
  add_retire(item, 0, r);
  add_retire(item, 1, r);
  step(item);
  expect_read("two retired", r, WORD_OUTSTANDING, 0);
endtask

task shared_partition();
  int unsigned low;
  int unsigned middle;
  int unsigned high;
  rate_cycle item;
  note("two regulators on one partition");
  reset(2);
  low = 0;
  high = count - 1;
  middle = count > 2 ? count / 2 : high;
  configure(high, 8'h90, 0, 3, RESET_LIMIT);
  expect_lookup("high only", 8'h90, 1'b1, high);
  configure(middle, 8'h90, 0, 3, RESET_LIMIT);
  configure(low, 8'h90, 0, 3, RESET_LIMIT);
  repeat (5) expect_lookup("lowest wins", 8'h90, 1'b1, low);
  expect_write("disable the lowest", low, WORD_CONTROL, control_word(8'h90, 1'b0), 1'b0);
  expect_lookup("next lowest", 8'h90, 1'b1, middle);
  expect_write("enable the lowest", low, WORD_CONTROL, control_word(8'h90, 1'b1), 1'b0);
  expect_lookup("lowest again", 8'h90, 1'b1, low);
  expect_write("move the lowest", low, WORD_CONTROL, control_word(8'h91, 1'b1), 1'b0);
  expect_lookup("after the move", 8'h90, 1'b1, middle);
  expect_lookup("moved one", 8'h91, 1'b1, low);

  // Count each request against the regulator that took it
  configure(high, 8'h92, 0, 6, 4);
  expect_lookup("higher alone on 92", 8'h92, 1'b1, high);
  expect_checks("pair on the higher", pair(high, 1, high, 1), 1'b1, 1'b1);
  configure(low, 8'h92, 0, 6, 4);
  expect_lookup("lowest on 92", 8'h92, 1'b1, low);
  expect_checks("lane A on the lowest, lane B still on the higher", pair(low, 2, high, 2), 1'b1,
                1'b1);
  item = pair(high, 1, high, 1);
  add_retire(item, 0, high);
  add_retire(item, 1, low);
  expect_checks("pair on the higher at OUTSTANDING 3 of 4 beside retires of both", item, 1'b1,
                1'b0);
  expect_read("higher after its pair", high, WORD_OUTSTANDING, 3);
  expect_read("lowest after its retire", low, WORD_OUTSTANDING, 0);
  expect_read("higher after its pair", high, WORD_LEVEL, 1 * LevelOne);
  expect_read("lowest after its request", low, WORD_LEVEL, 4 * LevelOne);
  expect_read("higher refused lane B", high, WORD_REFUSALS, 1);
  expect_read("lowest refused nothing", low, WORD_REFUSALS, 0);

  // Disable the lowest with requests outstanding
  expect_checks("pair on the lowest", pair(low, 1, low, 1), 1'b1, 1'b1);
  item = blank();
  item.lookup_partition = '{8'h92, 8'h92};
  add_retire(item, 0, low);
  expect_write("disable the lowest beside a retire", low, WORD_CONTROL, control_word(8'h92, 1'b0),
               1'b0, '1, item);
  check_seen_lookup("lookup in the disable cycle", 0, 1'b1, low);
  check_seen_lookup("lookup in the disable cycle", 1, 1'b1, low);
  expect_lookup("higher governs again", 8'h92, 1'b1, high);
  item = pair(low, 1);
  add_retire(item, 0, low);
  add_retire(item, 1, high);
  expect_checks("lowest checked after its disable", item, 1'b1);
  item = blank();
  add_retire(item, 0, low);
  step(item);
  expect_read("lowest retired while disabled", low, WORD_OUTSTANDING, 0);
  expect_read("higher after a retire", high, WORD_OUTSTANDING, 2);
  expect_write("move the lowest with none outstanding", low, WORD_CONTROL,
               control_word(8'h93, 1'b0), 1'b0);
  expect_write("move the higher with 2 outstanding", high, WORD_CONTROL, control_word(8'h93, 1'b1),
               1'b1);
  expect_lookup("higher kept", 8'h92, 1'b1, high);
  drain();
endtask

task refusal_clear();
  int unsigned r;
  int unsigned other;
  rate_cycle item;
  note("REFUSALS clear beside refusals");
  reset(2);
  r = 0;
  other = count - 1;
  configure(r, 8'hA0, 0, 3, 0);
  configure(other, 8'hA1, 0, 3, 0);
  repeat (3) step(pair(r, 1));
  idle(2);
  expect_read("three refusals", r, WORD_REFUSALS, 3);

  // Refusals two cycles and one cycle before the clear, and beside it
  step(pair(r, 1));
  step(pair(r, 1, other, 1));
  item = pair(r, 1, r, 2);
  item.clear_refusals = 1'b1;
  step(item);
  expect_read("right after the clear", r, WORD_REFUSALS, 0);
  expect_read("refusals of the clear cycle", r, WORD_REFUSALS, 2);
  expect_read("other regulator lost its refusal", other, WORD_REFUSALS, 0);

  // A read set up in the clear cycle still sees the old count
  item = pair(r, 1);
  item.clear_refusals = 1'b1;
  expect_read("read in the clear cycle", r, WORD_REFUSALS, 2, item);
  expect_read("after the second clear", r, WORD_REFUSALS, 1);

  // Clears in two cycles in a row
  step(pair(r, 1));
  item = pair(r, 1);
  item.clear_refusals = 1'b1;
  step(item);
  item = blank();
  item.clear_refusals = 1'b1;
  step(item);
  expect_read("clears in a row", r, WORD_REFUSALS, 0);
endtask

task largest_settings();
  int unsigned r;
  longint unsigned written;
  longint unsigned expected;
  longint unsigned top;
  note("largest RATE and BURST");
  reset(2);
  r = count - 1;
  top = MaxBurst * LevelOne;
  configure(r, 8'hB0, MaxRate, MaxBurst, MaxLimit);
  idle(3);
  expect_read("full at the largest BURST", r, WORD_LEVEL, top);
  expect_checks("pair at the top", pair(r, 1, r, 1), 1'b1, 1'b1);
  expect_read("two beats less the refill", r, WORD_LEVEL, top - 2 * LevelOne + MaxRate);
  expect_read("clamped again", r, WORD_LEVEL, top);

  // Refill from 3 beats to the top at the largest rate
  write(r, WORD_RATE, 0);
  write(r, WORD_BURST, MIN_BURST);
  write(r, WORD_BURST, MaxBurst);
  expect_read("clamped by BURST 3", r, WORD_LEVEL, MIN_BURST * LevelOne);
  write(r, WORD_RATE, MaxRate);
  written = cycle - 1;
  while (1) begin
    expected = MIN_BURST * LevelOne + (cycle - written - 1) * MaxRate;
    if (expected > top) expected = top;
    expect_read("refill at the largest RATE", r, WORD_LEVEL, expected);
    if (expected == top) break;
    if (top - expected > 600 * MaxRate) idle(500);
  end
  idle(5);
  expect_read("held at the top", r, WORD_LEVEL, top);
  drain();
endtask

task limit_above_tags();
  int unsigned r;
  longint unsigned held;
  longint unsigned limit_steps[3];
  rate_cycle item;
  note("LIMIT above 1,024");
  reset(2);
  r = 0;
  limit_steps = '{NUM_TAGS + 1, 1030, MaxLimit};

  // Every tag of the port in use on one regulator, so no further request can be accepted
  foreach (limit_steps[k]) begin
    configure(r, 8'hC0, MaxRate, MaxBurst, limit_steps[k]);
    held = 0;
    while (held < NUM_TAGS) begin
      expect_checks($sformatf("pair at OUTSTANDING %0d of LIMIT %0d", held, limit_steps[k]),
                    pair(r, 1, r, 1), 1'b1, 1'b1);
      held += 2;
    end
    expect_read("every tag", r, WORD_OUTSTANDING, NUM_TAGS);
    drain();
  end

  // The limit at the tag count binds on lane B
  write(r, WORD_LIMIT, NUM_TAGS);
  held = 0;
  while (held < NUM_TAGS - 1) begin
    item = pair(r, 1, held + 2 < NUM_TAGS ? r : -1, 1);
    expect_checks("fill to LIMIT 1,024", item, 1'b1, 1'b1);
    held += item.check_valid[1] ? 2 : 1;
  end
  expect_checks("lane B at the last tag", pair(r, 1, r, 1), 1'b1, 1'b0);
  expect_checks("at LIMIT 1,024", pair(r, 1), 1'b0);
  expect_read("LIMIT 1,024 reached", r, WORD_OUTSTANDING, NUM_TAGS);
  drain();
  expect_read("all retired", r, WORD_OUTSTANDING, 0);
endtask

task words_and_strobes();
  int unsigned r;
  note("read-only, reserved and unmapped words, strobes");
  reset(2);
  r = count - 1;
  configure(r, 8'hD0, 32'h1234, 7, 9);
  expect_write("LEVEL", r, WORD_LEVEL, '1, 1'b0);
  expect_write("OUTSTANDING", r, WORD_OUTSTANDING, '1, 1'b0);
  expect_write("REFUSALS", r, WORD_REFUSALS, '1, 1'b0);
  expect_write("reserved", r, WORD_RESERVED, '1, 1'b0);
  expect_read("LEVEL kept", r, WORD_LEVEL, 7 * LevelOne);
  expect_read("OUTSTANDING kept", r, WORD_OUTSTANDING, 0);
  expect_read("reserved", r, WORD_RESERVED, 0);
  expect_write("RATE byte 2", r, WORD_RATE, '1, 1'b0, 4'b0100);
  expect_read("RATE byte 2", r, WORD_RATE, 32'h1_1234);
  expect_write("LIMIT byte 1", r, WORD_LIMIT, 32'h0000_0500, 1'b0, 4'b0010);
  expect_read("LIMIT byte 1", r, WORD_LIMIT, 32'h509);
  expect_write("CONTROL unlisted bits", r, WORD_CONTROL, 32'hFFFF_D0FE, 1'b0);
  expect_read("CONTROL unlisted bits", r, WORD_CONTROL, control_word(8'hD0, 1'b0));

  // Regulators above the parameter read 0 and take no write
  for (int unsigned other = count; other < NUM_REGULATORS; other++) begin
    expect_write("unmapped BURST 0", other, WORD_BURST, 0, 1'b0);
    expect_write("unmapped CONTROL", other, WORD_CONTROL, control_word(8'hD1, 1'b1), 1'b0);
    expect_read("unmapped", other, WORD_BURST, 0);
    expect_read("unmapped", other, WORD_CONTROL, 0);
    expect_lookup("unmapped", 8'hD1, 1'b0);
  end
endtask

// Read LEVEL of every regulator and hold it to BURST
task sweep_levels(string what);
  bit [APB_DATA_W-1:0] value;
  for (int unsigned r = 0; r < count; r++) begin
    read(r, WORD_LEVEL, value);
    board.check(value <= model.burst[r] * LevelOne, $sformatf(
                "%s: r%0d LEVEL %08h above BURST %0d", what, r, value, model.burst[r]));
  end
endtask

task burst_under_pair();
  int unsigned r;
  int unsigned other;
  rate_cycle item;
  note("BURST lowered under pairs of three-line requests");
  reset(2);
  r = count - 1;
  other = 0;

  // Refuse BURST 2 and clamp to BURST 3 beside costs 3 and 3
  configure(r, 8'h51, 0, 64, RESET_LIMIT);
  item = pair(r, 3, r, 3);
  expect_write("BURST 2 beside costs 3 and 3 at LEVEL 64", r, WORD_BURST, 2, 1'b1, '1, item);
  check_seen("costs 3 and 3 at LEVEL 64", item, 1'b1, 1'b1);
  expect_read("charged under the refused BURST", r, WORD_LEVEL, 58 * LevelOne);
  expect_read("BURST kept", r, WORD_BURST, 64);
  item = pair(r, 3, r, 3);
  expect_write("BURST 3 beside costs 3 and 3 at LEVEL 58", r, WORD_BURST, 3, 1'b0, '1, item);
  check_seen("costs 3 and 3 at LEVEL 58", item, 1'b1, 1'b1);
  expect_read("clamped to BURST 3", r, WORD_LEVEL, 3 * LevelOne);

  // Charge below the new BURST with a refill of 1.5 beats
  write(r, WORD_BURST, 6);
  write(r, WORD_CONTROL, control_word(8'h51, 1'b0));
  write(r, WORD_CONTROL, control_word(8'h51, 1'b1));
  write(r, WORD_RATE, 32'h18000);
  item = pair(r, 3, r, 3);
  expect_write("BURST 3 beside costs 3 and 3 at LEVEL 6", r, WORD_BURST, 3, 1'b0, '1, item);
  check_seen("costs 3 and 3 at LEVEL 6", item, 1'b1, 1'b1);
  expect_read("charged and refilled under BURST 3", r, WORD_LEVEL, 32'h18000);

  // Lower BURST under lane A, then under lane B, with the other lane elsewhere
  configure(r, 8'h51, MaxRate, 8, RESET_LIMIT);
  configure(other, 8'h52, 0, 10, RESET_LIMIT);
  item = pair(r, 3, other, 3);
  expect_write("BURST 3 beside lane A on it", r, WORD_BURST, 3, 1'b0, '1, item);
  check_seen("lane A on the written regulator", item, 1'b1, 1'b1);
  expect_read("lane A clamped", r, WORD_LEVEL, 3 * LevelOne);
  expect_read("lane B charged", other, WORD_LEVEL, 7 * LevelOne);
  write(r, WORD_BURST, 6);
  idle(2);
  item = pair(other, 3, r, 3);
  expect_write("BURST 4 beside lane B on it", r, WORD_BURST, 4, 1'b0, '1, item);
  check_seen("lane B on the written regulator", item, 1'b1, 1'b1);
  expect_read("lane B clamped", r, WORD_LEVEL, 4 * LevelOne);
  expect_read("lane A charged", other, WORD_LEVEL, 4 * LevelOne);

  // Clamp from the largest LEVEL, then raise BURST beside a pair
  configure(r, 8'h51, MaxRate, MaxBurst, RESET_LIMIT);
  item = pair(r, 3, r, 3);
  expect_write("BURST 3 beside costs 3 and 3 at the largest LEVEL", r, WORD_BURST, 3, 1'b0, '1,
               item);
  check_seen("costs 3 and 3 at the largest LEVEL", item, 1'b1, 1'b1);
  expect_read("clamped from the top", r, WORD_LEVEL, 3 * LevelOne);
  item = pair(r, 3, r, 3);
  expect_write("BURST 4 beside costs 3 and 3 at LEVEL 3", r, WORD_BURST, 4, 1'b0, '1, item);
  check_seen("costs 3 and 3 at LEVEL 3", item, 1'b1, 1'b0);
  expect_read("one refill above zero", r, WORD_LEVEL, MaxRate);
  sweep_levels("after the clamps");
  drain();
endtask

task settings_timing();
  int unsigned r;
  int unsigned held;
  rate_cycle item;
  rate_cycle setup;
  note("settings written around lookups and checks");
  reset(2);
  r = 0;
  configure(r, 8'hE0, 0, 8, RESET_LIMIT);

  // Look up with the ENABLE and PARTITION held before the access ends
  setup = blank();
  setup.lookup_partition = '{8'hE0, 8'hE0};
  item = blank();
  item.lookup_partition = '{8'hE0, 8'hE0};
  expect_write("disable beside a lookup", r, WORD_CONTROL, control_word(8'hE0, 1'b0), 1'b0, '1,
               item, setup);
  check_seen_lookup("lookup in the disable setup cycle", 0, 1'b1, r, setup_seen);
  check_seen_lookup("lookup in the disable setup cycle", 1, 1'b1, r, setup_seen);
  check_seen_lookup("lookup in the disable cycle", 0, 1'b1, r);
  check_seen_lookup("lookup in the disable cycle", 1, 1'b1, r);
  expect_lookup("lookup after the disable", 8'hE0, 1'b0);
  setup = blank();
  setup.lookup_partition = '{8'hE0, 8'hE0};
  item = blank();
  item.lookup_partition = '{8'hE0, 8'hE0};
  expect_write("enable beside a lookup", r, WORD_CONTROL, control_word(8'hE0, 1'b1), 1'b0, '1,
               item, setup);
  check_seen_lookup("lookup in the enable setup cycle", 0, 1'b0, 0, setup_seen);
  check_seen_lookup("lookup in the enable cycle", 0, 1'b0);
  check_seen_lookup("lookup in the enable cycle", 1, 1'b0);
  expect_lookup("lookup after the enable", 8'hE0, 1'b1, r);
  item = blank();
  item.lookup_partition = '{8'hE0, 8'hE1};
  expect_write("move beside lookups of both partitions", r, WORD_CONTROL,
               control_word(8'hE1, 1'b1), 1'b0, '1, item);
  check_seen_lookup("old partition in the move cycle", 0, 1'b1, r);
  check_seen_lookup("new partition in the move cycle", 1, 1'b0);
  item = blank();
  item.lookup_partition = '{8'hE0, 8'hE1};
  step(item);
  check_seen_lookup("old partition after the move", 0, 1'b0);
  check_seen_lookup("new partition after the move", 1, 1'b1, r);

  // Refill with the RATE held in the access cycle, so the new RATE adds from the next one
  expect_checks("costs 3 and 3 at LEVEL 8", pair(r, 3, r, 3), 1'b1, 1'b1);
  expect_checks("cost 1 at LEVEL 2", pair(r, 1), 1'b1);
  setup = pair(r, 2);
  item = pair(r, 2);
  expect_write("RATE 1 beat beside cost 2 at LEVEL 1", r, WORD_RATE, 32'h10000, 1'b0, '1, item,
               setup);
  check_seen("cost 2 in the RATE setup cycle", setup, 1'b0, 1'b0, setup_seen);
  check_seen("cost 2 in the RATE access cycle", item, 1'b0);
  expect_checks("cost 2 one cycle after the RATE write", pair(r, 2), 1'b0);
  expect_checks("cost 2 two cycles after the RATE write", pair(r, 2), 1'b1);
  item = pair(r, 2);
  expect_write("RATE 0 beside cost 2 at LEVEL 2", r, WORD_RATE, 0, 1'b0, '1, item);
  check_seen("cost 2 in the RATE 0 access cycle", item, 1'b1);
  expect_read("refilled by the old RATE in the access cycle", r, WORD_LEVEL, 1 * LevelOne);

  // Charge at the LEVEL held, then clamp to the new BURST
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b0));
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b1));
  write(r, WORD_BURST, 3);
  expect_checks("costs 3 and 3 in the cycle after BURST 3", pair(r, 3, r, 3), 1'b1, 1'b0);
  write(r, WORD_BURST, 8);
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b0));
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b1));
  item = pair(r, 3, r, 3);
  expect_write("BURST 3 beside costs 3 and 3 at LEVEL 8", r, WORD_BURST, 3, 1'b0, '1, item);
  check_seen("costs 3 and 3 in the BURST access cycle", item, 1'b1, 1'b1);
  expect_checks("cost 3 after BURST 3 at LEVEL 2", pair(r, 3), 1'b0);

  // Check against the LIMIT held in the access cycle
  held = ledger.size(r);
  expect_read("count before the LIMIT writes", r, WORD_OUTSTANDING, held);
  item = pair(r, 1, r, 1);
  expect_write("LIMIT at OUTSTANDING beside a pair", r, WORD_LIMIT, held, 1'b0, '1, item);
  check_seen("pair in the LIMIT access cycle", item, 1'b1, 1'b1);
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b0));
  write(r, WORD_CONTROL, control_word(8'hE1, 1'b1));
  expect_checks("cost 1 after LIMIT below OUTSTANDING", pair(r, 1), 1'b0);
  write(r, WORD_LIMIT, held + 3);
  expect_checks("pair in the cycle after LIMIT one above", pair(r, 1, r, 1), 1'b1, 1'b0);
  drain();
endtask

task disable_retires();
  int unsigned r;
  rate_cycle item;
  note("retires after a disable");
  reset(2);
  r = 0;
  configure(r, 8'h71, 0, 8, 4);
  expect_checks("first pair", pair(r, 1, r, 1), 1'b1, 1'b1);
  expect_checks("second pair", pair(r, 1, r, 1), 1'b1, 1'b1);

  // Disable and enable beside retires
  item = pair(r, 1);
  add_retire(item, 0, r);
  expect_write("disable at LIMIT beside a retire and a check", r, WORD_CONTROL,
               control_word(8'h71, 1'b0), 1'b0, '1, item);
  check_seen("check at LIMIT in the disable cycle", item, 1'b0);
  item = blank();
  add_retire(item, 0, r);
  add_retire(item, 1, r);
  step(item);
  expect_read("two retired while disabled", r, WORD_OUTSTANDING, 1);
  item = blank();
  add_retire(item, 1, r);
  expect_write("enable beside the last retire", r, WORD_CONTROL, control_word(8'h71, 1'b1), 1'b0,
               '1, item);
  expect_read("none outstanding after the enable", r, WORD_OUTSTANDING, 0);
  expect_read("refilled by the enable", r, WORD_LEVEL, 8 * LevelOne);
  expect_read("refusal in the disable cycle", r, WORD_REFUSALS, 1);
  expect_checks("full LIMIT again", pair(r, 3, r, 3), 1'b1, 1'b1);
  expect_checks("to LIMIT 4", pair(r, 1, r, 1), 1'b1, 1'b1);

  // Disable, enable and disable again with retires between
  write(r, WORD_CONTROL, control_word(8'h71, 1'b0));
  item = blank();
  add_retire(item, 0, r);
  add_retire(item, 1, r);
  step(item);
  expect_write("enable with 2 outstanding", r, WORD_CONTROL, control_word(8'h71, 1'b1), 1'b0);
  expect_read("refilled again", r, WORD_LEVEL, 8 * LevelOne);
  expect_write("disable with 2 outstanding", r, WORD_CONTROL, control_word(8'h71, 1'b0), 1'b0);
  item = blank();
  add_retire(item, 1, r);
  step(item);
  item = blank();
  add_retire(item, 0, r);
  step(item);
  expect_read("all retired while disabled", r, WORD_OUTSTANDING, 0);
  expect_write("move with none outstanding", r, WORD_CONTROL, control_word(8'h72, 1'b0), 1'b0);
  expect_lookup("disabled on the old partition", 8'h71, 1'b0);
  expect_lookup("disabled on the new partition", 8'h72, 1'b0);
  expect_read("refusals kept", r, WORD_REFUSALS, 1);
endtask

task directed();
  reset_values();
  pair_one_level();
  lane_b_only();
  limit_zero();
  rate_zero();
  burst_below_level();
  burst_under_pair();
  burst_refused();
  partition_change();
  disable_enable();
  disable_retires();
  two_in_two_out();
  shared_partition();
  settings_timing();
  refusal_clear();
  largest_settings();
  limit_above_tags();
  words_and_strobes();
  note($sformatf("directed cases done, %0d passed, %0d failed", board.passed, board.failed));
endtask
