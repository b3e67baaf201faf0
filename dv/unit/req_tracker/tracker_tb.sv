// Request tracker unit testbench

module tracker_tb;

  localparam int unsigned CycleLimit = 400000;
  localparam int unsigned Sizes = 3;
  localparam int unsigned TestsPerSize = 7;

  logic clk;
  logic full_finished;
  logic medium_finished;
  logic small_finished;
  int   full_passed;
  int   full_failed;
  int   medium_passed;
  int   medium_failed;
  int   small_passed;
  int   small_failed;

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // Full size, a size where fresh and recycled indices mix, and the formal size
  tracker_harness #(
      .Name("full"),
      .NumTags(1024),
      .NumFaultSlots(1024),
      .NumReadLines(1024),
      .DqDepth(16),
      .RandomDecisions(20000),
      .LatencyMax(120)
  ) full_size (
      .clk(clk),
      .finished(full_finished),
      .passed(full_passed),
      .failed(full_failed)
  );

  tracker_harness #(
      .Name("medium"),
      .NumTags(64),
      .NumFaultSlots(64),
      .NumReadLines(64),
      .DqDepth(16),
      .RandomDecisions(8000),
      .LatencyMax(150)
  ) medium_size (
      .clk(clk),
      .finished(medium_finished),
      .passed(medium_passed),
      .failed(medium_failed)
  );

  tracker_harness #(
      .Name("small"),
      .NumTags(8),
      .NumFaultSlots(8),
      .NumReadLines(8),
      .DqDepth(16),
      .RandomDecisions(8000),
      .LatencyMax(30)
  ) formal_size (
      .clk(clk),
      .finished(small_finished),
      .passed(small_passed),
      .failed(small_failed)
  );

  // Report once every size is done
  initial begin
    int passed;
    int failed;
    repeat (2) @(posedge clk);
    wait (full_finished === 1'b1 && medium_finished === 1'b1 && small_finished === 1'b1);
    passed = full_passed + medium_passed + small_passed;
    failed = full_failed + medium_failed + small_failed;
    if (passed + failed != int'(Sizes * TestsPerSize)) begin
      $display("only %0d of %0d tests ran", passed + failed, Sizes * TestsPerSize);
      failed = Sizes * TestsPerSize - passed;
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "request tracker unit test failed");
    end
    $finish;
  end

  // End a hung run as a failure
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("watchdog: %0d cycles without finishing", CycleLimit);
    $display("%0d passed, %0d failed", full_passed + medium_passed + small_passed,
             full_failed + medium_failed + small_failed + 1);
    $fatal(1, "request tracker unit test hung");
  end

endmodule
