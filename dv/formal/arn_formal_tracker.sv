// Tracker ownership proof

module arn_formal_tracker
  import arn_pkg::*;
  import arn_formal_tracker_pkg::*;
#(
    parameter int unsigned NumTags = 8,
    parameter int unsigned NumFaultSlots = 8,
    parameter int unsigned NumReadLines = 8,
    parameter int unsigned DqDepth = 4,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned FaultW = $clog2(NumFaultSlots),
    localparam int unsigned LineIdxW = $clog2(NumReadLines)
) (
    input logic clk,

    input logic [1:0] free_dec_valid,
    input logic [1:0] free_permit,
    input logic [1:0][OPCODE_W-1:0] free_opcode,
    input logic [1:0][1:0] free_lines,
    input logic [1:0] free_straddle,
    input logic [1:0][DCOUNT_W-1:0] free_dcount,
    input logic [1:0] free_malformed,
    input logic [1:0] free_refused,
    input logic [1:0] free_unordered,

    input logic free_issue_ready,
    input logic free_alloc_ready,

    input logic free_r_valid,
    input logic [TagW-1:0] free_r_tag,
    input logic free_r_last,
    input logic [AXI_RESP_W-1:0] free_r_resp,
    input logic free_b_valid,
    input logic [TagW-1:0] free_b_tag,
    input logic [AXI_RESP_W-1:0] free_b_resp,

    input logic [1:0] free_retire_tag_valid,
    input logic [1:0][TagW-1:0] free_retire_tag,
    input logic [1:0] free_retire_fault_valid,
    input logic [1:0][FaultW-1:0] free_retire_fault,
    input logic free_retire_line_valid,
    input logic [LineIdxW-1:0] free_retire_line
);

  localparam int unsigned CreditW = $clog2(DqDepth + 1) + 1;
  localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW;
  localparam int unsigned CopyW = 5;
  localparam int unsigned OwnerChecks = 9;
  localparam int unsigned CountChecks = 11;
  localparam int unsigned IdChecks = 7;
  localparam int unsigned StageSlots = 4;
  localparam int unsigned StageLines = StageSlots * MAX_LINES;

  typedef logic [MAX_LINES-1:0][LineIdxW-1:0] line_set_t;

  // Records as the tracker's output stage holds them
  typedef struct packed {
    logic fault;
    logic [IndexW-1:0] index;
    logic ordered;
    logic [SRC_W-1:0] source_id;
    logic [STREAM_W-1:0] stream;
    logic [RTAG_W-1:0] rtag;
    opcode_e opcode;
    status_e status;
    reason_e reason;
    logic [DCOUNT_W-1:0] dcount;
    logic [EPOCH_W-1:0] epoch;
    regulator_t regulator;
    line_set_t line;
  } alloc_record_t;

  typedef struct packed {
    logic permit;
    logic [TagW-1:0] tag;
    req_t req;
  } issue_record_t;

  typedef struct packed {
    logic [1:0] alloc_valid;
    alloc_record_t [1:0] alloc;
    logic [1:0] issue_valid;
    issue_record_t [1:0] issue;
  } out_record_t;

  logic rst_n = 1'b0;
  logic [OwnerChecks-1:0] owner_holds;
  logic [CountChecks-1:0] count_holds;
  logic [IdChecks-1:0] id_holds;
  logic [TagW-1:0] tracked_tag;

  arn_dec_if decision ();
  arn_epoch_if epoch ();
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

  arn_req_tracker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .DqDepth(DqDepth)
  ) tracker (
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

  // Hold reset in the first cycle
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Pick the tracked tag once. The register has no initial value, so the solver chooses it,
  // and a proof for it holds for every tag.
  always_ff @(posedge clk) tracked_tag <= tracked_tag;

  // Drive decisions. Only the fields that steer intake are free, among them a refusal, which
  // takes a fault slot where another denied read takes a tag. Addresses, sources, streams,
  // regions, regulators and epochs feed no ownership property, so they are tied off.
  always_comb begin
    decision.valid = free_dec_valid;
    decision.dec   = '0;
    for (int lane = 0; lane < 2; lane++) begin
      decision.dec[lane].permit = free_permit[lane];
      decision.dec[lane].req.opcode = opcode_e'(free_opcode[lane]);
      decision.dec[lane].req.lines = free_lines[lane];
      decision.dec[lane].req.straddle = free_straddle[lane];
      decision.dec[lane].req.dcount = free_dcount[lane];
      decision.dec[lane].req.unordered = free_unordered[lane];
      decision.dec[lane].req.malformed = free_malformed[lane] ? RSN_OPCODE : RSN_NONE;
      decision.dec[lane].reason = free_permit[lane] ? RSN_NONE
          : free_refused[lane] ? RSN_RATE : RSN_PERMISSION;
    end
  end

  // Tie off the epoch counters, which no ownership property reads
  assign epoch.count_valid = '0;
  assign epoch.count_epoch = '0;
  assign epoch.uncount_valid = '0;
  assign epoch.uncount_epoch = '0;

  assign issue.ready = free_issue_ready;
  assign alloc.ready = free_alloc_ready;

  // Drive fabric responses, with the data path cut
  assign fabric_rsp.r_valid = free_r_valid;
  assign fabric_rsp.r_tag = free_r_tag;
  assign fabric_rsp.r_data = '0;
  assign fabric_rsp.r_resp = axi_resp_e'(free_r_resp);
  assign fabric_rsp.r_last = free_r_last;
  assign fabric_rsp.b_valid = free_b_valid;
  assign fabric_rsp.b_tag = free_b_tag;
  assign fabric_rsp.b_resp = axi_resp_e'(free_b_resp);

  assign retire.tag_valid = free_retire_tag_valid;
  assign retire.tag = free_retire_tag;
  assign retire.fault_valid = free_retire_fault_valid;
  assign retire.fault = free_retire_fault;
  assign retire.line_valid = free_retire_line_valid;
  assign retire.line = free_retire_line;

  // Decisions held by the tracker, as the unpacker's credits bound them
  logic [CreditW-1:0] decisions_held;
  logic [CreditW-1:0] decisions_next;

  assign decisions_next = decisions_held + CreditW'(decision.valid[0])
      + CreditW'(decision.valid[1]) - CreditW'(decision.release_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      decisions_held <= '0;
    end else begin
      decisions_held <= decisions_next;
    end
  end

  logic response_legal;
  logic retire_legal;
  logic [NumTags-1:0] owner_tag_owned;
  logic [NumTags-1:0] owner_tag_done;
  logic [NumFaultSlots-1:0] owner_fault_owned;
  logic [NumReadLines-1:0] owner_line_owned;
  owed_t [NumTags-1:0] owner_owed_r;
  owed_t [NumTags-1:0] owner_owed_b;

  arn_formal_tracker_owner #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines)
  ) owner (
      .clk(clk),
      .rst_n(rst_n),
      .tracked(tracked_tag),
      .alloc_valid(alloc.valid),
      .alloc_fault(alloc.fault),
      .alloc_index(alloc.index),
      .alloc_opcode(alloc.opcode),
      .alloc_dcount(alloc.dcount),
      .alloc_line(alloc.line),
      .issue_valid(issue.valid),
      .issue_permit(issue.permit),
      .issue_tag(issue.tag),
      .issue_req(issue.req),
      .r_valid(fabric_rsp.r_valid),
      .r_tag(fabric_rsp.r_tag),
      .r_last(fabric_rsp.r_last),
      .b_valid(fabric_rsp.b_valid),
      .b_tag(fabric_rsp.b_tag),
      .done_valid(done.valid),
      .done_tag(done.tag),
      .retire_tag_valid(retire.tag_valid),
      .retire_tag(retire.tag),
      .retire_fault_valid(retire.fault_valid),
      .retire_fault(retire.fault),
      .retire_line_valid(retire.line_valid),
      .retire_line(retire.line),
      .holds(owner_holds),
      .tag_owned(owner_tag_owned),
      .tag_done(owner_tag_done),
      .fault_owned(owner_fault_owned),
      .line_owned(owner_line_owned),
      .owed_r(owner_owed_r),
      .owed_b(owner_owed_b),
      .response_legal(response_legal),
      .retire_legal(retire_legal)
  );

  // Read the free lists
  logic [1:0][CopyW-1:0] tag_free;
  logic [1:0][NumTags / 2-1:0][CopyW-1:0] tag_listed;
  logic [1:0] tag_consistent;
  logic [1:0][CopyW-1:0] fault_free;
  logic [1:0][NumFaultSlots / 2-1:0][CopyW-1:0] fault_listed;
  logic [1:0] fault_consistent;
  logic [0:0][CopyW-1:0] line_free;
  logic [0:0][NumReadLines-1:0][CopyW-1:0] line_listed;
  logic [0:0] line_consistent;

  arn_formal_tracker_list #(
      .Depth(NumTags / 2)
  ) tag_even_count (
      .fresh_next(tracker.tag_even_list.fresh_next),
      .fresh_left(tracker.tag_even_list.fresh_left),
      .write_ptr(tracker.tag_even_list.write_ptr),
      .read_ptr(tracker.tag_even_list.read_ptr),
      .supply_count(tracker.tag_even_list.supply_count),
      .even_bank(tracker.tag_even_list.g_bank[0].free_ram.g_model.mem),
      .odd_bank(tracker.tag_even_list.g_bank[1].free_ram.g_model.mem),
      .pending_count(tracker.tag_even_list.pending_count),
      .fill_value(tracker.tag_even_list.fill_value),
      .prefetch(tracker.tag_even_list.prefetch),
      .prefetch_read_ptr(tracker.tag_even_list.prefetch_read_ptr),
      .prefetch_write_ptr(tracker.tag_even_list.prefetch_write_ptr),
      .prefetch_count(tracker.tag_even_list.prefetch_count),
      .free_count(tag_free[0]),
      .copies(tag_listed[0]),
      .consistent(tag_consistent[0])
  );

  arn_formal_tracker_list #(
      .Depth(NumTags / 2)
  ) tag_odd_count (
      .fresh_next(tracker.tag_odd_list.fresh_next),
      .fresh_left(tracker.tag_odd_list.fresh_left),
      .write_ptr(tracker.tag_odd_list.write_ptr),
      .read_ptr(tracker.tag_odd_list.read_ptr),
      .supply_count(tracker.tag_odd_list.supply_count),
      .even_bank(tracker.tag_odd_list.g_bank[0].free_ram.g_model.mem),
      .odd_bank(tracker.tag_odd_list.g_bank[1].free_ram.g_model.mem),
      .pending_count(tracker.tag_odd_list.pending_count),
      .fill_value(tracker.tag_odd_list.fill_value),
      .prefetch(tracker.tag_odd_list.prefetch),
      .prefetch_read_ptr(tracker.tag_odd_list.prefetch_read_ptr),
      .prefetch_write_ptr(tracker.tag_odd_list.prefetch_write_ptr),
      .prefetch_count(tracker.tag_odd_list.prefetch_count),
      .free_count(tag_free[1]),
      .copies(tag_listed[1]),
      .consistent(tag_consistent[1])
  );

  arn_formal_tracker_list #(
      .Depth(NumFaultSlots / 2)
  ) fault_even_count (
      .fresh_next(tracker.fault_even_list.fresh_next),
      .fresh_left(tracker.fault_even_list.fresh_left),
      .write_ptr(tracker.fault_even_list.write_ptr),
      .read_ptr(tracker.fault_even_list.read_ptr),
      .supply_count(tracker.fault_even_list.supply_count),
      .even_bank(tracker.fault_even_list.g_bank[0].free_ram.g_model.mem),
      .odd_bank(tracker.fault_even_list.g_bank[1].free_ram.g_model.mem),
      .pending_count(tracker.fault_even_list.pending_count),
      .fill_value(tracker.fault_even_list.fill_value),
      .prefetch(tracker.fault_even_list.prefetch),
      .prefetch_read_ptr(tracker.fault_even_list.prefetch_read_ptr),
      .prefetch_write_ptr(tracker.fault_even_list.prefetch_write_ptr),
      .prefetch_count(tracker.fault_even_list.prefetch_count),
      .free_count(fault_free[0]),
      .copies(fault_listed[0]),
      .consistent(fault_consistent[0])
  );

  arn_formal_tracker_list #(
      .Depth(NumFaultSlots / 2)
  ) fault_odd_count (
      .fresh_next(tracker.fault_odd_list.fresh_next),
      .fresh_left(tracker.fault_odd_list.fresh_left),
      .write_ptr(tracker.fault_odd_list.write_ptr),
      .read_ptr(tracker.fault_odd_list.read_ptr),
      .supply_count(tracker.fault_odd_list.supply_count),
      .even_bank(tracker.fault_odd_list.g_bank[0].free_ram.g_model.mem),
      .odd_bank(tracker.fault_odd_list.g_bank[1].free_ram.g_model.mem),
      .pending_count(tracker.fault_odd_list.pending_count),
      .fill_value(tracker.fault_odd_list.fill_value),
      .prefetch(tracker.fault_odd_list.prefetch),
      .prefetch_read_ptr(tracker.fault_odd_list.prefetch_read_ptr),
      .prefetch_write_ptr(tracker.fault_odd_list.prefetch_write_ptr),
      .prefetch_count(tracker.fault_odd_list.prefetch_count),
      .free_count(fault_free[1]),
      .copies(fault_listed[1]),
      .consistent(fault_consistent[1])
  );

  arn_formal_tracker_list #(
      .Depth(NumReadLines)
  ) line_count (
      .fresh_next(tracker.line_list.fresh_next),
      .fresh_left(tracker.line_list.fresh_left),
      .write_ptr(tracker.line_list.write_ptr),
      .read_ptr(tracker.line_list.read_ptr),
      .supply_count(tracker.line_list.supply_count),
      .even_bank(tracker.line_list.g_bank[0].free_ram.g_model.mem),
      .odd_bank(tracker.line_list.g_bank[1].free_ram.g_model.mem),
      .pending_count(tracker.line_list.pending_count),
      .fill_value(tracker.line_list.fill_value),
      .prefetch(tracker.line_list.prefetch),
      .prefetch_read_ptr(tracker.line_list.prefetch_read_ptr),
      .prefetch_write_ptr(tracker.line_list.prefetch_write_ptr),
      .prefetch_count(tracker.line_list.prefetch_count),
      .free_count(line_free[0]),
      .copies(line_listed[0]),
      .consistent(line_consistent[0])
  );

  out_record_t [1:0] stage_record;
  logic [1:0] stage_valid;
  alloc_record_t record;
  issue_record_t issued;
  alloc_record_t partner;
  issue_record_t partner_issue;
  logic issue_found;
  logic alloc_found;
  logic [StageSlots-1:0] staged_tag;
  logic [StageSlots-1:0] staged_fault;
  logic [StageSlots-1:0][IndexW-1:0] staged_index;
  logic [StageLines-1:0] staged_line;
  logic [StageLines-1:0][LineIdxW-1:0] staged_line_index;
  logic stage_paired;
  logic stage_tag;
  logic stage_issue;
  req_t stage_req;
  logic tag_placed_consistent;
  logic tag_placed_single;
  logic [1:0] tag_counts_add_up;
  logic fault_placed_consistent;
  logic fault_placed_single;
  logic [1:0] fault_counts_add_up;
  logic line_placed_consistent;
  logic line_placed_single;
  logic [0:0] line_counts_add_up;

  // Decode the output stage and its skid entry

  assign stage_record[0] = out_record_t'(tracker.out_stage.out_data);
  assign stage_record[1] = out_record_t'(tracker.out_stage.skid_data);
  assign stage_valid = {tracker.out_stage.skid_valid, tracker.out_stage.out_valid};

  // Compare the copy with the tracker's record field by field. The check holds in every state
  // when the layouts agree, so it is asserted from the first step, where a copy out of step
  // fails at once instead of leaving the induction undecided.
  logic layout_same;

  always_comb begin
    layout_same = stage_record[0].alloc_valid == tracker.record_out.alloc_valid
        && stage_record[0].issue_valid == tracker.record_out.issue_valid;
    for (int lane = 0; lane < 2; lane++) begin
      layout_same &= stage_record[0].alloc[lane].fault == tracker.record_out.alloc[lane].fault
          && stage_record[0].alloc[lane].index == tracker.record_out.alloc[lane].index
          && stage_record[0].alloc[lane].ordered == tracker.record_out.alloc[lane].ordered
          && stage_record[0].alloc[lane].source_id == tracker.record_out.alloc[lane].source_id
          && stage_record[0].alloc[lane].stream == tracker.record_out.alloc[lane].stream
          && stage_record[0].alloc[lane].rtag == tracker.record_out.alloc[lane].rtag
          && stage_record[0].alloc[lane].opcode == tracker.record_out.alloc[lane].opcode
          && stage_record[0].alloc[lane].status == tracker.record_out.alloc[lane].status
          && stage_record[0].alloc[lane].reason == tracker.record_out.alloc[lane].reason
          && stage_record[0].alloc[lane].dcount == tracker.record_out.alloc[lane].dcount
          && stage_record[0].alloc[lane].epoch == tracker.record_out.alloc[lane].epoch
          && stage_record[0].alloc[lane].regulator == tracker.record_out.alloc[lane].regulator
          && stage_record[0].alloc[lane].line == tracker.record_out.alloc[lane].line
          && stage_record[0].issue[lane].permit == tracker.record_out.issue[lane].permit
          && stage_record[0].issue[lane].tag == tracker.record_out.issue[lane].tag
          && stage_record[0].issue[lane].req == tracker.record_out.issue[lane].req;
    end
  end

  always_comb record_layout: assert (layout_same);

  // Gather the slots of the staged records
  always_comb begin
    stage_paired = 1'b1;
    stage_tag = 1'b0;
    stage_issue = 1'b0;
    stage_req = '0;
    for (int entry = 0; entry < 2; entry++) begin
      for (int lane = 0; lane < 2; lane++) begin
        record = stage_record[entry].alloc[lane];
        issued = stage_record[entry].issue[lane];
        staged_tag[entry*2+lane] = stage_valid[entry] && stage_record[entry].alloc_valid[lane]
            && !record.fault;
        staged_fault[entry*2+lane] = stage_valid[entry] && stage_record[entry].alloc_valid[lane]
            && record.fault;
        staged_index[entry*2+lane] = record.index;
        for (int line = 0; line < MAX_LINES; line++) begin
          staged_line[(entry*2+lane)*MAX_LINES+line] = staged_tag[entry*2+lane] &&
              returns_data(record.opcode) && DCOUNT_W'(line) < record.dcount;
          staged_line_index[(entry*2+lane)*MAX_LINES+line] = record.line[line];
        end
        if (staged_tag[entry*2+lane] && TagW'(record.index) == tracked_tag) begin
          stage_tag = 1'b1;
        end

        // Pair every permitted issue lane with a tag lane of its own record, and back
        issue_found = 1'b0;
        alloc_found = 1'b0;
        for (int other = 0; other < 2; other++) begin
          partner = stage_record[entry].alloc[other];
          partner_issue = stage_record[entry].issue[other];
          if (stage_record[entry].alloc_valid[other] && !partner.fault
              && TagW'(partner.index) == issued.tag) begin
            alloc_found = 1'b1;
          end
          if (stage_record[entry].issue_valid[other] && partner_issue.permit
              && partner_issue.tag == TagW'(record.index)) begin
            issue_found = 1'b1;
          end
        end
        if (stage_valid[entry] && stage_record[entry].issue_valid[lane] && issued.permit
            && !alloc_found) begin
          stage_paired = 1'b0;
        end
        if (stage_valid[entry] && stage_record[entry].alloc_valid[lane] && !record.fault
            && !issue_found) begin
          stage_paired = 1'b0;
        end
        if (stage_valid[entry] && stage_record[entry].issue_valid[lane] && issued.permit
            && issued.tag == tracked_tag) begin
          stage_issue = 1'b1;
          stage_req   = issued.req;
        end
      end
    end
  end

  // Locate every index in the free lists, the output stage, the owners and the registered retires
  arn_formal_tracker_place #(
      .Entries(NumTags),
      .Banks  (2),
      .Staged (StageSlots),
      .StagedW(IndexW),
      .Retires(2)
  ) tag_place (
      .listed_consistent(tag_consistent),
      .listed_free(tag_free),
      .listed_copies(tag_listed),
      .owned(owner_tag_owned),
      .staged_valid(staged_tag),
      .staged_index(staged_index),
      .retire_valid(tracker.retire_tag_valid),
      .retire_index(tracker.retire_tag),
      .consistent(tag_placed_consistent),
      .single(tag_placed_single),
      .counts_add_up(tag_counts_add_up)
  );

  arn_formal_tracker_place #(
      .Entries(NumFaultSlots),
      .Banks  (2),
      .Staged (StageSlots),
      .StagedW(IndexW),
      .Retires(2)
  ) fault_place (
      .listed_consistent(fault_consistent),
      .listed_free(fault_free),
      .listed_copies(fault_listed),
      .owned(owner_fault_owned),
      .staged_valid(staged_fault),
      .staged_index(staged_index),
      .retire_valid(tracker.retire_fault_valid),
      .retire_index(tracker.retire_fault),
      .consistent(fault_placed_consistent),
      .single(fault_placed_single),
      .counts_add_up(fault_counts_add_up)
  );

  arn_formal_tracker_place #(
      .Entries(NumReadLines),
      .Banks  (1),
      .Staged (StageLines),
      .Retires(1)
  ) line_place (
      .listed_consistent(line_consistent),
      .listed_free(line_free),
      .listed_copies(line_listed),
      .owned(owner_line_owned),
      .staged_valid(staged_line),
      .staged_index(staged_line_index),
      .retire_valid(tracker.retire_line_valid),
      .retire_index(tracker.retire_line),
      .consistent(line_placed_consistent),
      .single(line_placed_single),
      .counts_add_up(line_counts_add_up)
  );

  // Nothing is lost or doubled, and the free counts add up
  always_comb begin
    count_holds = '1;
`ifdef FORMAL_TAG_COUNT
    count_holds[0] = tag_placed_consistent;
    count_holds[1] = tag_placed_single;
    count_holds[2] = tag_counts_add_up[0];
    count_holds[3] = tag_counts_add_up[1];
`endif
`ifdef FORMAL_FAULT
    count_holds[4] = fault_placed_consistent;
    count_holds[5] = fault_placed_single;
    count_holds[6] = fault_counts_add_up[0];
    count_holds[7] = fault_counts_add_up[1];
`endif
`ifdef FORMAL_LINE
    count_holds[8]  = line_placed_consistent;
    count_holds[9]  = line_placed_single;
    count_holds[10] = line_counts_add_up[0];
`endif
  end

  // Follow the tracked tag's response counts from allocation to retire
  logic  tracked_owned;
  logic  tracked_done;
  owed_t tracked_owed_r;
  owed_t tracked_owed_b;
  owed_t expected_r;
  owed_t expected_b;
  owed_t received_r;
  owed_t received_b;
  logic  write_pending;
  owed_t write_r;
  owed_t write_b;
  logic  done_pending;
  owed_t stage_owed_r;
  owed_t stage_owed_b;

  assign stage_owed_r = read_bursts(stage_req.opcode, stage_req.straddle);
  assign stage_owed_b = write_responses(stage_req.opcode, stage_req.straddle);
  assign tracked_owned = owner_tag_owned[tracked_tag];
  assign tracked_done = owner_tag_done[tracked_tag];
  assign tracked_owed_r = owner_owed_r[tracked_tag];
  assign tracked_owed_b = owner_owed_b[tracked_tag];
  assign expected_r = tracker.tag_state.expected_r[tracked_tag];
  assign expected_b = tracker.tag_state.expected_b[tracked_tag];
  assign received_r = tracker.tag_state.received_r[tracked_tag];
  assign received_b = tracker.tag_state.received_b[tracked_tag];

  always_comb begin
    write_pending = 1'b0;
    write_r = '0;
    write_b = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (tracker.tag_state.write_valid[lane] && tracker.tag_state.write_tag[lane] == tracked_tag)
      begin
        write_pending = 1'b1;
        write_r = tracker.tag_state.write_r_bursts[lane];
        write_b = tracker.tag_state.write_b_count[lane];
      end
    end
    done_pending = (done.valid[0] && done.tag[0] == tracked_tag)
        || (done.valid[1] && done.tag[1] == tracked_tag);
  end

  always_comb begin
    id_holds = '1;
`ifdef FORMAL_AXI_ID
    // Pair issue and tag lanes in each staged record
    id_holds[0] = stage_paired && stage_issue == stage_tag;
    // Write a tag's state only while its record is staged
    id_holds[1] = !write_pending || stage_issue;
    // Match the tag state to the staged request
    id_holds[2] = !stage_issue || (write_pending ? (write_r == stage_owed_r
        && write_b == stage_owed_b) : (expected_r == stage_owed_r && expected_b == stage_owed_b
        && received_r == '0 && received_b == '0));
    // Owe responses to owned tags only
    id_holds[3] = tracked_owned || (tracked_owed_r == '0 && tracked_owed_b == '0);
    // Owe nothing once done
    id_holds[4] = !tracked_done || (tracked_owned && tracked_owed_r == '0 && tracked_owed_b == '0);
    // Count every expected response as received or owed
    id_holds[5] = !tracked_owned || tracked_done || (expected_r == received_r + tracked_owed_r
        && expected_b == received_b + tracked_owed_b);
    // Report a complete tag as done
    id_holds[6] = !tracked_owned || tracked_done || tracked_owed_r != '0 || tracked_owed_b != '0
        || (expected_r == '0 && expected_b == '0) || done_pending;
`endif
  end

  // Prove every property and invariant of the task. The induction step assumes all of them
  // in the step before, so each one can lean on the others.
  always_comb begin
    if (rst_n) begin
      assert (owner_holds[0]);
      assert (owner_holds[1]);
      assert (owner_holds[2]);
      assert (owner_holds[3]);
      assert (owner_holds[4]);
      assert (owner_holds[5]);
      assert (owner_holds[6]);
      assert (owner_holds[7]);
      assert (owner_holds[8]);
      assert (count_holds[0]);
      assert (count_holds[1]);
      assert (count_holds[2]);
      assert (count_holds[3]);
      assert (count_holds[4]);
      assert (count_holds[5]);
      assert (count_holds[6]);
      assert (count_holds[7]);
      assert (count_holds[8]);
      assert (count_holds[9]);
      assert (count_holds[10]);
      assert (id_holds[0]);
      assert (id_holds[1]);
      assert (id_holds[2]);
      assert (id_holds[3]);
      assert (id_holds[4]);
      assert (id_holds[5]);
      assert (id_holds[6]);
    end
  end

  // Keep the inputs to the rules of their drivers
  always_comb begin
    if (rst_n) begin
      assume (!decision.valid[1] || decision.valid[0]);
      assume (decisions_next <= CreditW'(DqDepth));
      assume (response_legal);
      assume (retire_legal);
    end
  end

endmodule
