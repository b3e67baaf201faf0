// Bridge write data engine

module arn_bridge_wdata
  import arn_pkg::*;
#(
    parameter int unsigned WdbDepth = WDB_DEPTH,
    parameter int unsigned DispositionDepth = 32,
    parameter int unsigned AwDepth = 16,
    localparam int unsigned WdbPtrW = (WdbDepth > 1) ? $clog2(WdbDepth) : 1,
    localparam int unsigned WdbCountW = $clog2(WdbDepth + 1),
    localparam int unsigned AwCountW = $clog2(AwDepth + 1),
    // A write waits here only while it holds a disposition record, and only for the data flits of
    // its own header flit, which the link delivers before the next header flit
    localparam int unsigned PendingDepth = (DispositionDepth < 16) ? DispositionDepth : 16
) (
    input logic clk,
    input logic rst_n,

    arn_flit_if.sink data_in,

    // Disposition records in decision order
    input logic [1:0] disposition_push,
    input logic [1:0] disposition_forward,
    input logic [1:0][DCOUNT_W-1:0] disposition_dcount,
    input logic [1:0][DCOUNT_W-1:0] disposition_first_lines,
    input logic [1:0][LINE_OFFSET_W-1:0] disposition_first_offset,
    input logic [1:0][LINE_OFFSET_W-1:0] disposition_last_offset,
    output logic room_for_two,

    // Write address release
    input  logic aw_pop,
    output logic aw_data_in,

    // Write data channel
    output logic wvalid,
    input logic wready,
    output logic [AXI_DATA_W-1:0] wdata,
    output logic [AXI_STRB_W-1:0] wstrb,
    output logic wlast
);

  // Flit counts are compared as signed distances. Size them for the widest gap, which is a full
  // buffer of flits ahead of their records or the flits of every queued record still to come.
  localparam int unsigned FlitCountW = $clog2(
      WdbDepth + MAX_LINES * DispositionDepth + PendingDepth
  ) + 2;
  localparam int unsigned LineBytes = FLIT_BYTES;

  bridge_disposition_t [1:0] disposition_in;
  bridge_disposition_t disposition_head;
  logic disposition_empty;
  logic disposition_room;
  logic disposition_pop;

  logic [WdbCountW-1:0] wdb_count;
  logic [WdbPtrW-1:0] wdb_write_ptr;
  logic [WdbPtrW-1:0] wdb_read_ptr;
  logic flit_accept;
  logic flit_present;

  logic [DCOUNT_W-1:0] beat;
  logic last_flit;
  logic burst_end;
  logic w_advance;
  logic handle;
  logic forward_beat;
  logic [LINE_OFFSET_W-1:0] strobe_low;
  logic [LINE_OFFSET_W-1:0] strobe_high;
  logic [AXI_STRB_W-1:0] strobe;
  logic w_valid_q;

  logic [FlitCountW-1:0] received_flits;
  logic [FlitCountW-1:0] declared_flits;
  logic [1:0][FlitCountW-1:0] flit_end;
  logic [1:0] forward_push;
  logic [1:0] bypass;
  logic [1:0] pending_push;
  logic [1:0][FlitCountW-1:0] pending_push_data;
  logic [FlitCountW-1:0] pending_head;
  logic pending_empty;
  logic pending_room;
  logic pending_pop;
  logic [AwCountW-1:0] writes_released;

  // Compare flit counts
  function automatic logic flits_reached(logic [FlitCountW-1:0] received,
                                         logic [FlitCountW-1:0] target);
    logic [FlitCountW-1:0] distance;
    distance = received - target;
    return !distance[FlitCountW-1];
  endfunction

  // Advance a buffer pointer
  function automatic logic [WdbPtrW-1:0] next_ptr(logic [WdbPtrW-1:0] ptr);
    return (ptr == WdbPtrW'(WdbDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Queue dispositions in decision order
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      disposition_in[lane] = '{
          forward: disposition_forward[lane],
          dcount: disposition_dcount[lane],
          first_lines: disposition_first_lines[lane],
          first_offset: disposition_first_offset[lane],
          last_offset: disposition_last_offset[lane]
      };
    end
  end

  arn_bridge_queue #(
      .Width($bits(bridge_disposition_t)),
      .Depth(DispositionDepth)
  ) disposition_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(disposition_push),
      .push_data(disposition_in),
      .pop(disposition_pop),
      .head(disposition_head),
      .empty(disposition_empty),
      .room_for_two(disposition_room)
  );

  // Accept flits into the buffer
  assign data_in.ready = rst_n && (wdb_count != WdbCountW'(WdbDepth));
  assign flit_accept = data_in.valid && data_in.ready;
  assign flit_present = (wdb_count != '0);

  // Take the head flit
  assign last_flit = (beat == disposition_head.dcount - 1'b1);
  assign burst_end = last_flit || (beat == disposition_head.first_lines - 1'b1);
  assign w_advance = !w_valid_q || wready;
  assign handle = !disposition_empty && flit_present && (!disposition_head.forward || w_advance);
  assign forward_beat = handle && disposition_head.forward;
  assign disposition_pop = handle && last_flit;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      wdb_write_ptr <= '0;
      wdb_read_ptr <= '0;
      wdb_count <= '0;
      beat <= '0;
    end else begin
      if (flit_accept) begin
        wdb_write_ptr <= next_ptr(wdb_write_ptr);
      end
      if (handle) begin
        wdb_read_ptr <= next_ptr(wdb_read_ptr);
        beat <= last_flit ? '0 : beat + 1'b1;
      end
      wdb_count <= wdb_count + WdbCountW'(flit_accept) - WdbCountW'(handle);
    end
  end

  // Read flits straight into the W payload, which must hold while WREADY is low. The flop array
  // holds it in its read register. With ARN_ASAP7_MACROS the full-size buffer is a register file
  // and the wrapper registers only the row and field read, so the hold relies on the macro
  // keeping its read data between reads, which its LIB does not state.
  arn_ram_1r1w #(
      .Width(FLIT_W),
      .Depth(WdbDepth)
  ) wdb (
      .clk(clk),
      .write_enable(flit_accept),
      .write_addr(wdb_write_ptr),
      .write_data(data_in.flit),
      .read_enable(forward_beat),
      .read_addr(wdb_read_ptr),
      .read_data(wdata)
  );

  // Build the line strobe
  assign strobe_low  = (beat == '0) ? disposition_head.first_offset : '0;
  assign strobe_high = last_flit ? disposition_head.last_offset : LINE_OFFSET_W'(LineBytes - 1);

  always_comb begin
    for (int lane_byte = 0; lane_byte < AXI_STRB_W; lane_byte++) begin
      strobe[lane_byte] = (LINE_OFFSET_W'(lane_byte) >= strobe_low)
          && (LINE_OFFSET_W'(lane_byte) <= strobe_high);
    end
  end

  // Hold W until taken
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_valid_q <= 1'b0;
    end else if (forward_beat) begin
      w_valid_q <= 1'b1;
    end else if (wready) begin
      w_valid_q <= 1'b0;
    end
  end

  // Capture WSTRB and WLAST
  always_ff @(posedge clk) begin
    if (forward_beat) begin
      wstrb <= strobe;
      wlast <= burst_end;
    end
  end

  assign wvalid = w_valid_q && rst_n;

  // Count received and declared flits
  always_comb begin
    flit_end[0] = declared_flits + FlitCountW'(disposition_push[0] ? disposition_dcount[0] : '0);
    flit_end[1] = flit_end[0] + FlitCountW'(disposition_push[1] ? disposition_dcount[1] : '0);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      received_flits <= '0;
      declared_flits <= '0;
    end else begin
      received_flits <= received_flits + FlitCountW'(flit_accept);
      declared_flits <= flit_end[1];
    end
  end

  // Release writes in order. A write whose data is already in bypasses the pending queue when
  // no older write waits.
  assign forward_push = disposition_push & disposition_forward;

  always_comb begin
    bypass[0] = forward_push[0] && pending_empty && flits_reached(received_flits, flit_end[0]);
    bypass[1] = forward_push[1] && pending_empty && (bypass[0] || !forward_push[0])
        && flits_reached(received_flits, flit_end[1]);
    for (int lane = 0; lane < 2; lane++) begin
      pending_push[lane] = forward_push[lane] && !bypass[lane];
      pending_push_data[lane] = flit_end[lane];
    end
  end

  arn_bridge_queue #(
      .Width(FlitCountW),
      .Depth(PendingDepth)
  ) pending_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push(pending_push),
      .push_data(pending_push_data),
      .pop(pending_pop),
      .head(pending_head),
      .empty(pending_empty),
      .room_for_two(pending_room)
  );

  // Release the pending head
  assign pending_pop = !pending_empty && flits_reached(received_flits, pending_head);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writes_released <= '0;
    end else begin
      writes_released <= writes_released + AwCountW'(bypass[0]) + AwCountW'(bypass[1])
          + AwCountW'(pending_pop) - AwCountW'(aw_pop);
    end
  end

  assign aw_data_in   = (writes_released != '0);
  assign room_for_two = disposition_room && pending_room;

endmodule
