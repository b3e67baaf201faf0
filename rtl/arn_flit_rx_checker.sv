// Flit receiver checker

module arn_flit_rx_checker
  import arn_pkg::*;
#(
    parameter int unsigned RxDepth = RX_DEPTH,
    localparam int unsigned CountW = $clog2(RxDepth + 1),
    localparam int unsigned MaxDataFlits = SLOTS_PER_FLIT * ((1 << DCOUNT_W) - 1),
    localparam int unsigned DataLeftW = $clog2(MaxDataFlits + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic link_valid,
    input logic link_ready,
    input logic [FLIT_W-1:0] link_flit,
    input logic credit_return,
    input logic header_valid,
    input logic header_ready,
    input logic [FLIT_W-1:0] header_flit,
    input logic data_valid,
    input logic data_ready,
    input logic [FLIT_W-1:0] data_flit,
    input logic ram_write,
    input logic ram_read,
    input logic [CountW-1:0] ram_count,
    input logic head_valid,
    input logic credit_pending,
    input logic [DataLeftW-1:0] data_left
);

  localparam int unsigned OwedW = CountW + 1;

  logic [OwedW-1:0] credits_owed;
  logic head_open;
  logic [FLIT_W-1:0] link_flit_q;

  // Track credits owed
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credits_owed <= '0;
    end else begin
      credits_owed <= credits_owed + OwedW'(link_valid && link_ready) - OwedW'(credit_return);
    end
  end

  always_ff @(posedge clk) begin
    link_flit_q <= link_flit;
  end

  assign head_open = !(header_valid || data_valid) || (header_valid && header_ready) ||
      (data_valid && data_ready);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // Quiet while in reset
  assert property (disable iff (1'b0) !rst_n |-> !link_ready && !credit_return)
  else $error("arn_flit_rx: ready or credit during reset");

  // Payloads hold while stalled
  assert property (link_valid && !link_ready |=> link_valid && $stable(link_flit))
  else $error("arn_flit_rx: link flit changed while stalled");

  assert property (header_valid && !header_ready |=> header_valid && $stable(header_flit))
  else $error("arn_flit_rx: header flit changed while stalled");

  assert property (data_valid && !data_ready |=> data_valid && $stable(data_flit))
  else $error("arn_flit_rx: data flit changed while stalled");

  // One output at a time
  assert property (!(header_valid && data_valid))
  else $error("arn_flit_rx: header and data valid together");

  // Buffer overflow and underflow
  assert property (ram_write |-> (ram_count < CountW'(RxDepth)) || ram_read)
  else $error("arn_flit_rx: receive buffer overflow");

  assert property (ram_read |-> ram_count != '0)
  else $error("arn_flit_rx: receive buffer underflow");

  assert property (ram_count <= CountW'(RxDepth))
  else $error("arn_flit_rx: buffer count past depth");

  // Head refills whenever open
  assert property (link_valid && link_ready && head_open && ram_count == '0
                   |=> (header_valid || data_valid) && header_flit == link_flit_q)
  else $error("arn_flit_rx: flit taken into an empty buffer not at the head next cycle");

  assert property (head_open && ram_count != '0 |-> ram_read)
  else $error("arn_flit_rx: buffered flit not moved to an open head");

  // Credits match flits taken
  assert property (credit_return |-> credits_owed != '0)
  else $error("arn_flit_rx: credit returned for no flit");

  assert property (credits_owed == OwedW'(ram_count) + OwedW'(head_valid) + OwedW'(credit_pending))
  else $error("arn_flit_rx: credits owed differ from buffered flits");

  // Credit only for a flit that left the head
  assert property (credit_return |-> $past(head_open && (header_valid || data_valid)))
  else $error("arn_flit_rx: credit without a flit leaving the head");

  // Framing count in range
  assert property (data_left <= DataLeftW'(MaxDataFlits))
  else $error("arn_flit_rx: data count past the limit of one header flit");

endmodule

bind arn_flit_rx arn_flit_rx_checker #(
    .RxDepth(RxDepth)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .link_valid(link_rx.valid),
    .link_ready(link_rx.ready),
    .link_flit(link_rx.flit),
    .credit_return(credit_return),
    .header_valid(header_out.valid),
    .header_ready(header_out.ready),
    .header_flit(header_out.flit),
    .data_valid(data_out.valid),
    .data_ready(data_out.ready),
    .data_flit(data_out.flit),
    .ram_write(ram_write),
    .ram_read(ram_read),
    .ram_count(ram_count),
    .head_valid(head_valid),
    .credit_pending(credit_pending),
    .data_left(data_left)
);
