// Rate regulator unit testbench

module tb_rate_regulator;

  localparam int unsigned WatchdogCycles = 2_000_000;

  logic clk;
  logic start_full;
  logic start_small;
  logic done_full;
  logic done_small;
  int unsigned passed_full;
  int unsigned failed_full;
  int unsigned passed_small;
  int unsigned failed_small;

  rate_harness #(
      .Name("16 regulators"),
      .NumRegulators(16),
      .RandomCycles(200_000),
      .MinimumHits(20)
  ) full_size (
      .clk(clk),
      .start(start_full),
      .done(done_full),
      .passed(passed_full),
      .failed(failed_full)
  );

  rate_harness #(
      .Name("2 regulators"),
      .NumRegulators(2),
      .RandomCycles(40_000),
      .MinimumHits(5)
  ) small_size (
      .clk(clk),
      .start(start_small),
      .done(done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  // Generate the clock
  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Run the sizes one after the other
  initial begin
    int unsigned passed;
    int unsigned failed;
    start_full  = 1'b0;
    start_small = 1'b0;
    $display("rate regulator unit test");
    #1 start_full = 1'b1;
    wait (done_full);
    start_small = 1'b1;
    wait (done_small);
    passed = passed_full + passed_small;
    failed = failed_full + failed_small;
    $display("16 regulators: %0d passed, %0d failed; 2 regulators: %0d passed, %0d failed",
             passed_full, failed_full, passed_small, failed_small);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) $fatal(1, "rate regulator unit test failed");
    $finish;
  end

  // End a hung run as a failure
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed_full + passed_small, failed_full + failed_small + 1);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

endmodule
