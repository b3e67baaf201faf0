// AXI5 bridge unit test

`timescale 1ns / 1ps

module tb_axi_bridge;

  localparam int unsigned WatchdogCycles = 400_000;

  logic clk;
  logic start_full;
  logic start_small;
  logic done_full;
  logic done_small;
  int unsigned passed_full;
  int unsigned failed_full;
  int unsigned passed_small;
  int unsigned failed_small;

  tb_axi_bridge_harness #(
      .Name("full"),
      .NumTags(1024),
      .WdbDepth(64)
  ) full_config (
      .clk(clk),
      .start(start_full),
      .done(done_full),
      .passed(passed_full),
      .failed(failed_full)
  );

  tb_axi_bridge_harness #(
      .Name("small"),
      .NumTags(8),
      .WdbDepth(4)
  ) small_config (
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

  // Run the configurations one after the other
  initial begin
    int unsigned passed;
    int unsigned failed;
    start_full  = 1'b0;
    start_small = 1'b0;
    $display("AXI5 bridge unit test");
    #1 start_full = 1'b1;
    wait (done_full);
    start_small = 1'b1;
    wait (done_small);
    passed = passed_full + passed_small;
    failed = failed_full + failed_small;
    $display("full: %0d passed, %0d failed; small: %0d passed, %0d failed", passed_full,
             failed_full, passed_small, failed_small);
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "AXI5 bridge unit test failed");
    end
    $finish;
  end

  // End a hung run as a failure
  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $display("%0d passed, %0d failed", passed_full + passed_small, failed_full + failed_small + 1);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

endmodule
