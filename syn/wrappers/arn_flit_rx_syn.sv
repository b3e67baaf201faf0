// Receive path synthesis wrapper

module arn_flit_rx_syn
  import arn_pkg::*;
#(
    parameter int unsigned RxDepth = RX_DEPTH,
    parameter int unsigned DqDepth = DQ_DEPTH
) (
    input logic clk,
    input logic rst_n,

    input logic rx_valid,
    output logic rx_ready,
    input logic [FLIT_W-1:0] rx_flit,
    output logic rx_credit_return,

    output logic data_valid,
    input logic data_ready,
    output logic [FLIT_W-1:0] data_flit,

    input logic [1:0] release_count,

    output logic [1:0] req_valid,
    output req_t [1:0] req
);

  arn_flit_if link_rx ();
  arn_flit_if header_flit ();
  arn_flit_if data_flit_bus ();
  arn_dec_if decision ();
  arn_req_if request ();

  // Link
  assign link_rx.valid = rx_valid;
  assign link_rx.flit = rx_flit;
  assign rx_ready = link_rx.ready;

  // Write data flits to the bridge
  assign data_valid = data_flit_bus.valid;
  assign data_flit = data_flit_bus.flit;
  assign data_flit_bus.ready = data_ready;

  // Decision queue credits and requests to the matcher
  assign decision.release_count = release_count;
  assign decision.valid = '0;
  assign decision.dec = '0;
  assign req_valid = request.valid;
  assign req = request.req;

  // Keep the header flits inside the unit, because the unpacker decodes the receiver's head
  // register without a register between them.
  arn_flit_rx #(
      .RxDepth(RxDepth)
  ) flit_rx (
      .clk(clk),
      .rst_n(rst_n),
      .link_rx(link_rx),
      .credit_return(rx_credit_return),
      .header_out(header_flit),
      .data_out(data_flit_bus)
  );

  arn_hdr_unpack #(
      .DqDepth(DqDepth)
  ) hdr_unpack (
      .clk(clk),
      .rst_n(rst_n),
      .header_in(header_flit),
      .dq_credit(decision),
      .req_out(request)
  );

endmodule
