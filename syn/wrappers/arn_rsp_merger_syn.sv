// Response merger synthesis wrapper

module arn_rsp_merger_syn
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned NumOrderSets = NUM_ORDER_SETS,
    parameter int unsigned NumOrderWays = NUM_ORDER_WAYS,
    parameter int unsigned NumOrderOverflow = NUM_ORDER_OVERFLOW,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    input logic [1:0] alloc_valid,
    input logic [1:0] alloc_fault,
    input logic [1:0][IndexW-1:0] alloc_index,
    input logic [1:0] alloc_ordered,
    input logic [1:0][SRC_W-1:0] alloc_source_id,
    input logic [1:0][STREAM_W-1:0] alloc_stream,
    input logic [1:0][RTAG_W-1:0] alloc_rtag,
    input opcode_e [1:0] alloc_opcode,
    input status_e [1:0] alloc_status,
    input reason_e [1:0] alloc_reason,
    input logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    input logic [1:0][EPOCH_W-1:0] alloc_epoch,
    input regulator_t [1:0] alloc_regulator,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    output logic alloc_ready,

    input logic [1:0] done_valid,
    input logic [1:0][TagW-1:0] done_tag,
    input status_e [1:0] done_status,
    input reason_e [1:0] done_reason,
    input logic done_data_valid,
    input logic [LineIdxW-1:0] done_data_line,
    input logic [AXI_DATA_W-1:0] done_data,

    output logic [1:0] retire_tag_valid,
    output logic [1:0][TagW-1:0] retire_tag,
    output logic [1:0] retire_fault_valid,
    output logic [1:0][FaultW-1:0] retire_fault,
    output logic retire_line_valid,
    output logic [LineIdxW-1:0] retire_line,

    output logic [1:0] uncount_valid,
    output logic [1:0][EPOCH_W-1:0] uncount_epoch,
    output regulator_t [1:0] uncount_regulator,

    output logic tx_valid,
    input logic tx_ready,
    output logic [FLIT_W-1:0] tx_flit
);

  arn_alloc_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) alloc ();
  arn_done_if #(
      .TagW(TagW),
      .LineIdxW(LineIdxW)
  ) done ();
  arn_retire_if #(
      .TagW(TagW),
      .FaultW(FaultW),
      .LineIdxW(LineIdxW)
  ) retire ();
  arn_epoch_if epoch ();
  arn_flit_if link_tx ();

  // Allocations
  assign alloc.valid = alloc_valid;
  assign alloc.fault = alloc_fault;
  assign alloc.index = alloc_index;
  assign alloc.ordered = alloc_ordered;
  assign alloc.source_id = alloc_source_id;
  assign alloc.stream = alloc_stream;
  assign alloc.rtag = alloc_rtag;
  assign alloc.opcode = alloc_opcode;
  assign alloc.status = alloc_status;
  assign alloc.reason = alloc_reason;
  assign alloc.dcount = alloc_dcount;
  assign alloc.epoch = alloc_epoch;
  assign alloc.regulator = alloc_regulator;
  assign alloc.line = alloc_line;
  assign alloc_ready = alloc.ready;

  // Fabric completions
  assign done.valid = done_valid;
  assign done.tag = done_tag;
  assign done.status = done_status;
  assign done.reason = done_reason;
  assign done.data_valid = done_data_valid;
  assign done.data_line = done_data_line;
  assign done.data = done_data;

  // Retirement
  assign retire_tag_valid = retire.tag_valid;
  assign retire_tag = retire.tag;
  assign retire_fault_valid = retire.fault_valid;
  assign retire_fault = retire.fault;
  assign retire_line_valid = retire.line_valid;
  assign retire_line = retire.line;
  assign uncount_valid = epoch.uncount_valid;
  assign uncount_epoch = epoch.uncount_epoch;
  assign uncount_regulator = epoch.uncount_regulator;

  // Response link
  assign tx_valid = link_tx.valid;
  assign tx_flit = link_tx.flit;
  assign link_tx.ready = tx_ready;

  arn_rsp_merger #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow)
  ) rsp_merger (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch_uncount(epoch),
      .link_tx(link_tx)
  );

endmodule
