// Address translation synthesis wrapper

module arn_addr_translate_syn
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex  = 0,
    parameter int unsigned NumWindows = NUM_WINDOWS
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] req_valid,
    input req_t [1:0] req,

    input window_t [NumWindows-1:0] window,
    input logic [NumWindows-1:0][PAGE_W-1:0] window_keep,
    input logic translate_enable,
    input logic [EPOCH_W-1:0] table_epoch,

    output logic [1:0] xlat_valid,
    output req_t [1:0] xlat_req,
    output xlat_t [1:0] xlat,
    output logic [EPOCH_W-1:0] xlat_epoch
);

  arn_req_if request ();
  arn_table_if #(.NumWindows(NumWindows)) table_bus ();
  arn_epoch_if epoch ();
  arn_xlat_if translated ();

  // Drive the windows from the ports, with the one enable this port reads
  assign request.valid = req_valid;
  assign request.req = req;
  assign table_bus.window = window;
  assign table_bus.window_keep = window_keep;
  assign table_bus.epoch = table_epoch;

  for (genvar p = 0; p < NUM_PORTS; p++) begin : g_enable
    assign table_bus.translate_enable[p] = (p == PortIndex) ? translate_enable : 1'b0;
  end

  arn_addr_translate #(
      .PortIndex (PortIndex),
      .NumWindows(NumWindows)
  ) addr_translate (
      .clk(clk),
      .rst_n(rst_n),
      .req_in(request),
      .table_in(table_bus),
      .epoch_count(epoch),
      .req_out(translated)
  );

  assign xlat_valid = translated.valid;
  assign xlat_req = translated.req;
  assign xlat = translated.xlat;
  assign xlat_epoch = translated.epoch;

endmodule
