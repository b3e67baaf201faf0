// Rate regulator testbench harness for one size

module rate_harness #(
    parameter string Name = "regulators",
    parameter int unsigned NumRegulators = 16,
    parameter int unsigned RandomCycles = 10000,
    parameter int unsigned MinimumHits = 10
) (
    input logic clk,
    input logic start,
    output logic done,
    output int unsigned passed,
    output int unsigned failed
);
  import rate_tb_pkg::*;

  rate_control_if control (.clk(clk));
  arn_rate_if check_bus ();
  arn_epoch_if retire_bus ();
  arn_cfg_if cfg_bus ();

  arn_rate_regulator #(
      .NumRegulators(NumRegulators)
  ) dut (
      .clk(clk),
      .rst_n(control.rst_n),
      .check(check_bus),
      .retire(retire_bus),
      .cfg(cfg_bus),
      .clear_refusals(control.clear_refusals)
  );

  rate_env env;

  // Hold the inputs idle in reset until started
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    control.rst_n = 1'b0;
    control.clear_refusals = 1'b0;
    check_bus.lookup_partition = '0;
    check_bus.check_valid = '0;
    check_bus.check_index = '0;
    check_bus.check_cost = '0;
    retire_bus.count_valid = '0;
    retire_bus.count_epoch = '0;
    retire_bus.uncount_valid = '0;
    retire_bus.uncount_epoch = '0;
    retire_bus.uncount_regulator = '0;
    cfg_bus.read = 1'b0;
    cfg_bus.write = 1'b0;
    cfg_bus.addr = '0;
    cfg_bus.wdata = '0;
    cfg_bus.wstrb = '0;
    env = new(Name, NumRegulators, control, check_bus, retire_bus, cfg_bus);
    wait (start);
    env.run(RandomCycles, MinimumHits);
    passed = env.board.passed;
    failed = env.board.failed;
    done = 1'b1;
  end

endmodule
