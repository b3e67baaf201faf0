// Request tracker synthesis wrapper

module arn_req_tracker_syn
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumFaultSlots = NUM_FAULT_SLOTS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    parameter int unsigned DqDepth = DQ_DEPTH,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW
) (
    input logic clk,
    input logic rst_n,

    input  logic [1:0] dec_valid,
    input  dec_t [1:0] dec,
    output logic [1:0] release_count,

    output logic [1:0] issue_valid,
    output logic [1:0] issue_permit,
    output logic [1:0][TagW-1:0] issue_tag,
    output req_t [1:0] issue_req,
    input logic issue_ready,

    input logic r_valid,
    input logic [TagW-1:0] r_tag,
    input logic [AXI_DATA_W-1:0] r_data,
    input axi_resp_e r_resp,
    input logic r_last,
    input logic b_valid,
    input logic [TagW-1:0] b_tag,
    input axi_resp_e b_resp,

    output logic [1:0] alloc_valid,
    output logic [1:0] alloc_fault,
    output logic [1:0][IndexW-1:0] alloc_index,
    output logic [1:0] alloc_ordered,
    output logic [1:0][SRC_W-1:0] alloc_source_id,
    output logic [1:0][STREAM_W-1:0] alloc_stream,
    output logic [1:0][RTAG_W-1:0] alloc_rtag,
    output opcode_e [1:0] alloc_opcode,
    output status_e [1:0] alloc_status,
    output reason_e [1:0] alloc_reason,
    output logic [1:0][DCOUNT_W-1:0] alloc_dcount,
    output logic [1:0][EPOCH_W-1:0] alloc_epoch,
    output regulator_t [1:0] alloc_regulator,
    output logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,
    input logic alloc_ready,

    output logic [1:0] done_valid,
    output logic [1:0][TagW-1:0] done_tag,
    output status_e [1:0] done_status,
    output reason_e [1:0] done_reason,
    output logic done_data_valid,
    output logic [LineIdxW-1:0] done_data_line,
    output logic [AXI_DATA_W-1:0] done_data,

    input logic [1:0] retire_tag_valid,
    input logic [1:0][TagW-1:0] retire_tag,
    input logic [1:0] retire_fault_valid,
    input logic [1:0][FaultW-1:0] retire_fault,
    input logic retire_line_valid,
    input logic [LineIdxW-1:0] retire_line,

    input logic [1:0] count_valid,
    input logic [EPOCH_W-1:0] count_epoch,
    input logic [1:0] uncount_valid,
    input logic [1:0][EPOCH_W-1:0] uncount_epoch,
    output logic [NUM_EPOCHS-1:0] epoch_busy
);

  arn_dec_if decision ();
  arn_issue_if #(.TagW(TagW)) issue ();
  arn_fabric_rsp_if #(.TagW(TagW)) fabric_rsp ();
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

  // Decisions
  assign decision.valid = dec_valid;
  assign decision.dec = dec;
  assign release_count = decision.release_count;

  // Issue to the bridge
  assign issue_valid = issue.valid;
  assign issue_permit = issue.permit;
  assign issue_tag = issue.tag;
  assign issue_req = issue.req;
  assign issue.ready = issue_ready;

  // Fabric responses
  assign fabric_rsp.r_valid = r_valid;
  assign fabric_rsp.r_tag = r_tag;
  assign fabric_rsp.r_data = r_data;
  assign fabric_rsp.r_resp = r_resp;
  assign fabric_rsp.r_last = r_last;
  assign fabric_rsp.b_valid = b_valid;
  assign fabric_rsp.b_tag = b_tag;
  assign fabric_rsp.b_resp = b_resp;

  // Allocations
  assign alloc_valid = alloc.valid;
  assign alloc_fault = alloc.fault;
  assign alloc_index = alloc.index;
  assign alloc_ordered = alloc.ordered;
  assign alloc_source_id = alloc.source_id;
  assign alloc_stream = alloc.stream;
  assign alloc_rtag = alloc.rtag;
  assign alloc_opcode = alloc.opcode;
  assign alloc_status = alloc.status;
  assign alloc_reason = alloc.reason;
  assign alloc_dcount = alloc.dcount;
  assign alloc_epoch = alloc.epoch;
  assign alloc_regulator = alloc.regulator;
  assign alloc_line = alloc.line;
  assign alloc.ready = alloc_ready;

  // Fabric completions
  assign done_valid = done.valid;
  assign done_tag = done.tag;
  assign done_status = done.status;
  assign done_reason = done.reason;
  assign done_data_valid = done.data_valid;
  assign done_data_line = done.data_line;
  assign done_data = done.data;

  // Retirement
  assign retire.tag_valid = retire_tag_valid;
  assign retire.tag = retire_tag;
  assign retire.fault_valid = retire_fault_valid;
  assign retire.fault = retire_fault;
  assign retire.line_valid = retire_line_valid;
  assign retire.line = retire_line;

  // Epoch accounting
  assign epoch.count_valid = count_valid;
  assign epoch.count_epoch = count_epoch;
  assign epoch.uncount_valid = uncount_valid;
  assign epoch.uncount_epoch = uncount_epoch;
  assign epoch_busy = epoch.busy;

  arn_req_tracker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .DqDepth(DqDepth)
  ) req_tracker (
      .clk(clk),
      .rst_n(rst_n),
      .dec_in(decision),
      .issue(issue),
      .fabric_rsp(fabric_rsp),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch(epoch)
  );

endmodule
