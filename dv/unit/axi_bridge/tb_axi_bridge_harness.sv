// Bridge testbench harness for one configuration

module tb_axi_bridge_harness #(
    parameter string Name = "bridge",
    parameter int unsigned NumTags = 1024,
    parameter int unsigned WdbDepth = 64,
    localparam int unsigned TagW = $clog2(NumTags)
) (
    input logic clk,
    input logic start,
    output logic done,
    output int unsigned passed,
    output int unsigned failed
);
  import tb_axi_bridge_pkg::*;

  tb_axi_bridge_control_if control (.clk(clk));
  arn_flit_if data_in ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_axi_if #(.IdW(TagW)) axi ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();

  arn_axi_bridge #(
      .NumTags (NumTags),
      .WdbDepth(WdbDepth)
  ) dut (
      .clk(clk),
      .rst_n(control.rst_n),
      .data_in(data_in),
      .issue(issue),
      .axi(axi),
      .fabric_rsp(fabric_rsp)
  );

  bridge_env #(
      .TagW(TagW),
      .NumTags(NumTags),
      .WdbDepth(WdbDepth)
  ) env;

  // Run the test sequence when started
  initial begin
    done = 1'b0;
    passed = 0;
    failed = 0;
    control.rst_n = 1'b0;
    issue.valid = '0;
    data_in.valid = 1'b0;
    axi.arready = 1'b0;
    axi.awready = 1'b0;
    axi.wready = 1'b0;
    axi.rvalid = 1'b0;
    axi.bvalid = 1'b0;
    env = new(Name, control, issue, data_in, axi, fabric_rsp);
    wait (start);
    env.run();
    passed = env.board.passed;
    failed = env.board.failed;
    done   = 1'b1;
  end

endmodule
