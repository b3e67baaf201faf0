// Response merger unit testbench

module tb_rsp_merger;

  localparam int CycleLimit = 2_000_000;

  logic clk;
  logic start_full;
  logic start_small;
  logic finished_full;
  logic finished_small;
  int   passed_full;
  int   failed_full;
  int   passed_small;
  int   failed_small;

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  rsp_merger_env #(
      .Name("full"),
      .RandomCount(20000)
  ) full_size (
      .clk(clk),
      .start(start_full),
      .finished(finished_full),
      .passed(passed_full),
      .failed(failed_full)
  );

  rsp_merger_env #(
      .Name("small"),
      .NumTags(8),
      .NumFaultSlots(8),
      .NumReadLines(8),
      .NumOrderSets(2),
      .NumOrderWays(2),
      .NumOrderOverflow(2),
      .RandomCount(10000)
  ) small_size (
      .clk(clk),
      .start(start_small),
      .finished(finished_small),
      .passed(passed_small),
      .failed(failed_small)
  );

  // Run both sizes in turn
  initial begin
    start_full  = 1'b0;
    start_small = 1'b0;
    #10;
    start_full = 1'b1;
    wait (finished_full);
    start_small = 1'b1;
    wait (finished_small);
    $display("%0d passed, %0d failed", passed_full + passed_small, failed_full + failed_small);
    if (failed_full + failed_small != 0) begin
      $fatal(1, "response merger unit test failed");
    end
    $finish;
  end

  // Watchdog
  initial begin
    repeat (CycleLimit) @(posedge clk);
    $display("%0d passed, %0d failed", passed_full + passed_small, failed_full + failed_small + 1);
    $fatal(1, "watchdog: cycle limit reached");
  end

endmodule
