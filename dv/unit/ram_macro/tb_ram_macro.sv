// RAM wrappers on the register file models

module tb_ram_macro;

  localparam int unsigned NumCases = 9;

  logic clk = 1'b0;
  logic start = 1'b0;
  logic [NumCases-1:0] done;
  int unsigned errors[NumCases];

  always #1 clk = ~clk;

  // Stop a run that does not finish
  localparam int unsigned WatchdogCycles = 100000;

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no finish after %0d cycles", WatchdogCycles);
  end

  // Shapes of the design, packed and unpacked, plus uneven depths
  ram_macro_case #(.Width(1025), .Depth(64)) receive_buffer (clk, start, done[0], errors[0]);
  ram_macro_case #(.Width(1024), .Depth(1024), .Cycles(8000)) read_buffer (clk, start, done[1], errors[1]);
  ram_macro_case #(.Width(79), .Depth(2048)) slot_context (clk, start, done[2], errors[2]);
  ram_macro_case #(.Width(11), .Depth(2048)) slot_next (clk, start, done[3], errors[3]);
  ram_macro_case #(.Width(10), .Depth(512)) free_list (clk, start, done[4], errors[4]);
  ram_macro_case #(.Width(30), .Depth(512)) line_set (clk, start, done[5], errors[5]);
  ram_macro_case #(.Width(1), .Depth(8192)) single_bit (clk, start, done[6], errors[6]);
  ram_macro_case #(.Width(40), .Depth(200)) uneven_depth (clk, start, done[7], errors[7]);
  ram_macro_case #(.Width(100), .Depth(48)) shallow (clk, start, done[8], errors[8]);

  initial begin
    int unsigned passed;
    int unsigned failed;
    passed = 0;
    failed = 0;
    repeat (2) @(posedge clk);
    $display("[ram_macro] running %0d wrapper shapes", NumCases);
    start = 1'b1;
    wait (&done);

    for (int index = 0; index < NumCases; index++) begin
      if (errors[index] == 0) begin
        passed++;
      end else begin
        failed++;
        $display("[ram_macro] case %0d FAILED with %0d mismatches", index, errors[index]);
      end
    end
    $display("%0d passed, %0d failed", passed, failed);
    if (failed != 0) begin
      $fatal(1, "RAM wrapper mismatches");
    end
    $finish;
  end

endmodule
