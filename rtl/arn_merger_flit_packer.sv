// Response flit packer

module arn_merger_flit_packer
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned QueueLaneDepth = 4,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned SlotW = $clog2(NumTags + NumFaultSlots),
    localparam int unsigned QueueCountW = $clog2(SLOTS_PER_FLIT * QueueLaneDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    // Emitted responses, lane 0 first
    input logic [1:0] push_valid,
    input rsp_hdr_t [1:0] push_header,
    input logic [1:0][SlotW-1:0] push_slot,
    input logic [1:0][EPOCH_W-1:0] push_epoch,
    input regulator_t [1:0] push_regulator,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] push_line,
    output logic [QueueCountW-1:0] room,

    // Read data beats
    input logic data_valid,
    input logic [LineIdxW-1:0] data_line,
    input logic [FLIT_W-1:0] data,

    arn_flit_if.source   link_tx,
    arn_retire_if.source retire,
    arn_epoch_if.retire  epoch_uncount
);

  localparam int unsigned Slots = SLOTS_PER_FLIT;
  localparam int unsigned MoveW = $clog2(Slots + 1);
  localparam int unsigned SlotIdxW = $clog2(Slots);
  localparam int unsigned QueueCap = Slots * QueueLaneDepth;

  typedef struct packed {
    logic [STREAM_W-1:0] stream;
    logic [SRC_W-1:0] source;
    logic [RTAG_W-1:0] rtag;
    logic [DCOUNT_W-1:0] dcount;
    reason_e reason;
    status_e status;
    opcode_e opcode;
  } header_fields_t;

  typedef struct packed {
    header_fields_t header;
    logic [SlotW-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
    logic [MAX_LINES-1:0][LineIdxW-1:0] line;
  } response_t;

  typedef struct packed {
    logic [SlotW-1:0] slot;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
  } retirement_t;

  typedef enum logic [1:0] {
    OUT_HEADER,
    OUT_LINE,
    OUT_ZERO
  } out_kind_e;

  // Response queue
  logic [MoveW-1:0] response_push_count;
  response_t [Slots-1:0] response_push;
  logic [MoveW-1:0] response_pop_count;
  response_t [Slots-1:0] response_head;
  logic [MoveW-1:0] response_head_count;
  logic [QueueCountW-1:0] response_count;

  // Output flit and its responses
  logic out_valid;
  out_kind_e out_kind;
  logic [LineIdxW-1:0] out_line;
  logic out_owns_line;
  logic [MoveW-1:0] flit_count;
  header_fields_t [Slots-1:0] flit_header;
  retirement_t [Slots-1:0] flit_retire;
  logic [Slots-1:0][DCOUNT_W-1:0] flit_data_total;
  logic [Slots-1:0][DCOUNT_W-1:0] flit_data_sent;
  logic [Slots-1:0] flit_data_stored;
  logic [Slots-1:0] flit_owns_lines;
  logic [Slots-1:0][MAX_LINES-1:0][LineIdxW-1:0] flit_line;

  logic advance;
  logic [Slots-1:0] data_pending;
  logic any_pending;
  logic [SlotIdxW-1:0] data_slot;
  logic [LineIdxW-1:0] data_line_next;
  logic read_enable;
  logic [FLIT_W-1:0] read_data;
  logic [MoveW-1:0] load_count;

  // Retirement queue
  logic header_leaving;
  logic [MoveW-1:0] retire_new;
  logic [MoveW-1:0] retire_from_queue;
  logic [MoveW-1:0] retire_from_new;
  logic [MoveW-1:0] retire_push_count;
  retirement_t [Slots-1:0] retire_push;
  retirement_t [Slots-1:0] retire_head;
  logic [MoveW-1:0] retire_head_count;
  logic [QueueCountW-1:0] retire_count;
  logic [QueueCountW-1:0] retire_count_next;
  logic [1:0] retire_lane_valid;
  retirement_t [1:0] retire_lane;

  // Accept emitted responses
  assign response_push_count = MoveW'(push_valid[0]) + MoveW'(push_valid[1]);

  always_comb begin
    response_push = '0;
    for (int lane = 0; lane < 2; lane++) begin
      response_push[lane] = '{
          header: '{
              stream: push_header[lane].stream,
              source: push_header[lane].source,
              rtag: push_header[lane].rtag,
              dcount: push_header[lane].dcount,
              reason: push_header[lane].reason,
              status: push_header[lane].status,
              opcode: push_header[lane].opcode
          },
          slot: push_slot[lane],
          epoch: push_epoch[lane],
          regulator: push_regulator[lane],
          line: push_line[lane]
      };
    end
  end

  // Queue responses and report room
  assign room = QueueCountW'(QueueCap) - response_count;

  arn_merger_wide_fifo #(
      .Width($bits(response_t)),
      .LaneDepth(QueueLaneDepth)
  ) response_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_count(response_push_count),
      .push_data(response_push),
      .pop_count(response_pop_count),
      .head_data(response_head),
      .head_count(response_head_count),
      .count(response_count)
  );

  // Find the next data flit
  assign advance = !out_valid || link_tx.ready;

  always_comb begin
    data_slot = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      data_pending[slot] = (MoveW'(slot) < flit_count)
          && (flit_data_sent[slot] != flit_data_total[slot]);
    end
    for (int slot = Slots - 1; slot >= 0; slot--) begin
      if (data_pending[slot]) begin
        data_slot = SlotIdxW'(slot);
      end
    end
    any_pending = |data_pending;
    data_line_next = flit_line[data_slot][flit_data_sent[data_slot]];
  end

  // Limit headers to retirement room
  always_comb begin
    logic [QueueCountW-1:0] retire_room;
    retire_room = QueueCountW'(QueueCap) - retire_count_next;
    load_count  = response_head_count;
    if (QueueCountW'(load_count) > retire_room) begin
      load_count = MoveW'(retire_room);
    end
    if (!advance || any_pending) begin
      load_count = '0;
    end
  end

  assign response_pop_count = load_count;
  assign read_enable = advance && any_pending && flit_data_stored[data_slot];

  // Load the output register
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_kind <= OUT_HEADER;
      flit_count <= '0;
      flit_data_sent <= '0;
    end else if (advance) begin
      if (any_pending) begin
        out_valid <= 1'b1;
        out_kind <= flit_data_stored[data_slot] ? OUT_LINE : OUT_ZERO;
        flit_data_sent[data_slot] <= flit_data_sent[data_slot] + 1'b1;
      end else if (load_count != '0) begin
        out_valid <= 1'b1;
        out_kind <= OUT_HEADER;
        flit_count <= load_count;
        flit_data_sent <= '0;
      end else begin
        out_valid  <= 1'b0;
        flit_count <= '0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (advance && any_pending) begin
      out_line <= data_line_next;
      out_owns_line <= flit_owns_lines[data_slot];
    end
    if (load_count != '0) begin
      for (int slot = 0; slot < Slots; slot++) begin
        if (MoveW'(slot) < load_count) begin
          flit_header[slot] <= response_head[slot].header;
          flit_retire[slot] <= '{
              slot: response_head[slot].slot,
              epoch: response_head[slot].epoch,
              regulator: response_head[slot].regulator
          };
          flit_line[slot] <= response_head[slot].line;
          flit_data_stored[slot] <= response_head[slot].header.status == ST_OK;
          flit_owns_lines[slot] <= response_head[slot].slot < SlotW'(NumTags);
          flit_data_total[slot] <= (response_head[slot].header.status == ST_FAULT) ?
              '0 : response_head[slot].header.dcount;
        end else begin
          flit_header[slot] <= '0;
          flit_data_total[slot] <= '0;
        end
      end
    end
  end

  // Read data buffer, whose read_data must hold while link_tx.ready is low
  arn_ram_1r1w #(
      .Width(FLIT_W),
      .Depth(NumReadLines)
  ) read_buffer (
      .clk(clk),
      .write_enable(data_valid),
      .write_addr(data_line),
      .write_data(data),
      .read_enable(read_enable),
      .read_addr(data_line_next),
      .read_data(read_data)
  );

  // Gate valid with reset so that no flit is offered in the first cycle of a reset
  assign link_tx.valid = out_valid && rst_n;

  // Drive the flit
  always_comb begin
    link_tx.flit = '0;
    unique case (out_kind)
      OUT_HEADER: begin
        for (int slot = 0; slot < Slots; slot++) begin
          link_tx.flit[slot*SLOT_W+:SLOT_W] = rsp_hdr_t'{
              reserved: '0,
              stream: flit_header[slot].stream,
              source: flit_header[slot].source,
              rtag: flit_header[slot].rtag,
              dcount: flit_header[slot].dcount,
              reason: flit_header[slot].reason,
              status: flit_header[slot].status,
              opcode: flit_header[slot].opcode
          };
        end
      end
      OUT_LINE: link_tx.flit = read_data;
      default:  link_tx.flit = '0;
    endcase
  end

  // Free a line as its data flit leaves, also when a fabric error zeroed the flit
  assign retire.line_valid = link_tx.valid && link_tx.ready && (out_kind != OUT_HEADER)
      && out_owns_line;
  assign retire.line = out_line;

  // Retire two slots per cycle
  assign header_leaving = link_tx.valid && link_tx.ready && (out_kind == OUT_HEADER);
  assign retire_new = header_leaving ? flit_count : '0;
  assign retire_from_queue = (retire_head_count > MoveW'(2)) ? MoveW'(2) : retire_head_count;

  always_comb begin
    logic [MoveW-1:0] lanes_left;
    lanes_left = MoveW'(2) - retire_from_queue;
    retire_from_new = (retire_new > lanes_left) ? lanes_left : retire_new;
    retire_push_count = retire_new - retire_from_new;
    retire_push = '0;
    for (int slot = 0; slot < Slots; slot++) begin
      if (MoveW'(slot) < retire_push_count) begin
        retire_push[slot] = flit_retire[SlotIdxW'(MoveW'(slot)+retire_from_new)];
      end
    end
    retire_lane_valid = '0;
    retire_lane = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (MoveW'(lane) < retire_from_queue) begin
        retire_lane_valid[lane] = 1'b1;
        retire_lane[lane] = retire_head[lane];
      end else if (MoveW'(lane) < retire_from_queue + retire_from_new) begin
        retire_lane_valid[lane] = 1'b1;
        retire_lane[lane] = flit_retire[SlotIdxW'(MoveW'(lane)-retire_from_queue)];
      end
    end
  end

  // Queue the remaining retirements
  assign retire_count_next = retire_count - QueueCountW'(retire_from_queue)
      + QueueCountW'(retire_push_count);

  arn_merger_wide_fifo #(
      .Width($bits(retirement_t)),
      .LaneDepth(QueueLaneDepth)
  ) retire_queue (
      .clk(clk),
      .rst_n(rst_n),
      .push_count(retire_push_count),
      .push_data(retire_push),
      .pop_count(retire_from_queue),
      .head_data(retire_head),
      .head_count(retire_head_count),
      .count(retire_count)
  );

  // Drive retirement and uncount
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      logic is_tag;
      is_tag = retire_lane[lane].slot < SlotW'(NumTags);
      retire.tag_valid[lane] = retire_lane_valid[lane] && is_tag;
      retire.tag[lane] = retire_lane[lane].slot[TagW-1:0];
      retire.fault_valid[lane] = retire_lane_valid[lane] && !is_tag;
      retire.fault[lane] = FaultW'(retire_lane[lane].slot - SlotW'(NumTags));
      epoch_uncount.uncount_valid[lane] = retire_lane_valid[lane];
      epoch_uncount.uncount_epoch[lane] = retire_lane[lane].epoch;
      epoch_uncount.uncount_regulator[lane] = '{
          valid: retire_lane_valid[lane] && is_tag && retire_lane[lane].regulator.valid,
          index: retire_lane[lane].regulator.index
      };
    end
  end

endmodule
