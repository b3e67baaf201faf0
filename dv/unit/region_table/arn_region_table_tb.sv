// Region table and register testbench

module arn_region_table_tb;

  localparam int unsigned MaxCycles = 100000;

  logic clk;
  logic done_small;
  logic done_full;
  int unsigned passed_small;
  int unsigned failed_small;
  int unsigned passed_full;
  int unsigned failed_full;

  // Generate the clock
  initial begin
    clk = 0;
    forever #5 clk = !clk;
  end

  arn_region_table_env #(
      .NumRegions(8),
      .NumWindows(4),
      .NumRegulators(2),
      .Seed(5)
  ) small_env (
      .clk(clk),
      .done(done_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  arn_region_table_env #(
      .NumRegions(128),
      .NumWindows(64),
      .NumRegulators(16),
      .Seed(7)
  ) full_env (
      .clk(clk),
      .done(done_full),
      .passed(passed_full),
      .failed(failed_full)
  );

  // Report once both sizes finish, or end a hung run
  initial begin
    automatic int unsigned cycles = 0;
    @(posedge clk);
    while (!(done_small === 1'b1 && done_full === 1'b1) && cycles < MaxCycles) begin
      @(posedge clk);
      cycles++;
    end
    if (cycles >= MaxCycles) begin
      $display("watchdog: no finish after %0d cycles", cycles);
      $display("%0d passed, %0d failed", passed_small + passed_full,
               failed_small + failed_full + 1);
      $fatal(1, "region table test hung");
    end
    $display("%0d passed, %0d failed", passed_small + passed_full, failed_small + failed_full);
    if (failed_small + failed_full != 0) begin
      $fatal(1, "region table test failed");
    end
    $finish;
  end

endmodule
