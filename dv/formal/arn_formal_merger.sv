// Response merger proofs

module arn_formal_merger
  import arn_pkg::*;
#(
    parameter int unsigned Check = 0,
    parameter int unsigned NumOrderSets = 2,
    parameter int unsigned NumOrderWays = 1,
    parameter int unsigned NumOrderOverflow = 1,
    // Cycles from the merger's allocation (stage budget cycle 7) to the response header flit
    // (cycle 12), only those with tx_valid low unless Absolute is set
    parameter int unsigned Bound = 5,
    // The fault bound applies at zero load: nothing pending or allocated but the other headers
    // of the fault's flit. Clear to follow every fault with nothing earlier pending on its key.
    parameter bit ZeroLoad = 1'b1,
    // Check the stage budget's figure as it stands: with the link taking a flit in every cycle
    // and no data flits, count every cycle up to the fault's header flit, not only the idle
    // ones. The fault task sets it, the answer bound counts idle cycles only.
    parameter bit Absolute = 1'b0
) (
    input logic clk,

    // Allocations
    input logic [1:0] f_alloc_valid,
    input logic [1:0] f_alloc_fault,
    input logic [1:0][2:0] f_alloc_index,
    input logic [1:0] f_alloc_ordered,
    input logic [1:0][2:0] f_alloc_key,
    input opcode_e [1:0] f_alloc_opcode,
    input status_e [1:0] f_alloc_status,
    input reason_e [1:0] f_alloc_reason,
    input logic [1:0][DCOUNT_W-1:0] f_alloc_dcount,
    input logic [1:0][EPOCH_W-1:0] f_alloc_epoch,
    input logic [1:0][MAX_LINES-1:0][1:0] f_alloc_line,

    // Done events
    input logic [1:0] f_done_valid,
    input logic [1:0][2:0] f_done_tag,
    input status_e [1:0] f_done_status,
    input reason_e [1:0] f_done_reason,

    // Response link, and the choice of the followed allocations
    input logic f_tx_ready,
    input logic [1:0] f_first,
    input logic [1:0] f_second
);

  localparam int unsigned NumTags = 8;
  localparam int unsigned NumFaultSlots = 8;
  localparam int unsigned NumReadLines = 4;
  localparam int unsigned NumSlots = NumTags + NumFaultSlots;
  localparam int unsigned TagW = 3;
  localparam int unsigned FaultW = 3;
  localparam int unsigned LineIdxW = 2;
  localparam int unsigned SlotW = 4;
  localparam int unsigned KeyW = 3;
  localparam int unsigned DataW = 4;
  localparam int unsigned CountW = 6;
  localparam int unsigned WaitW = $clog2(Bound + 2);

  // A tag's done reaches the merger three cycles after its allocation at the earliest, because
  // its AR or AW is valid two cycles after the allocation and AXI5 answers one cycle later.
  localparam int unsigned MinDoneLatency = 3;

  typedef logic [SlotW-1:0] slot_t;
  typedef logic [KeyW-1:0] key_t;
  typedef logic [1:0] label_t;

  logic rst_n = 1'b0;
  always_ff @(posedge clk) rst_n <= 1'b1;

  // Source and stream of a key. Bit 0 of the source chooses the set of two, so each set holds
  // four keys, two of them on one source and two streams.
  function automatic logic [SRC_W-1:0] key_source(key_t key);
    return SRC_W'(key[1:0]);
  endfunction

  function automatic logic [STREAM_W-1:0] key_stream(key_t key);
    return STREAM_W'(key[2]);
  endfunction

  function automatic slot_t slot_of(logic fault, logic [2:0] index);
    return {fault, index};
  endfunction

  // ---------------------------------------------------------------------------------------
  // Merger and its interfaces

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

  slot_t [1:0] alloc_slot;
  label_t [1:0] label;

  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      alloc_slot[lane] = slot_of(f_alloc_fault[lane], f_alloc_index[lane]);
      alloc.valid[lane] = f_alloc_valid[lane];
      alloc.fault[lane] = f_alloc_fault[lane];
      alloc.index[lane] = f_alloc_index[lane];
      alloc.ordered[lane] = f_alloc_ordered[lane];
      alloc.source_id[lane] = key_source(f_alloc_key[lane]);
      alloc.stream[lane] = key_stream(f_alloc_key[lane]);
      alloc.rtag[lane] = RTAG_W'(label[lane]);
      alloc.opcode[lane] = f_alloc_opcode[lane];
      alloc.status[lane] = f_alloc_status[lane];
      alloc.reason[lane] = f_alloc_reason[lane];
      alloc.dcount[lane] = f_alloc_dcount[lane];
      alloc.epoch[lane] = f_alloc_epoch[lane];
      alloc.regulator[lane] = '0;
      alloc.line[lane] = f_alloc_line[lane];
    end
    done.valid = f_done_valid;
    done.tag = f_done_tag;
    done.status = f_done_status;
    done.reason = f_done_reason;
    done.data_valid = 1'b0;
    done.data_line = '0;
    done.data = '0;
    link_tx.ready = f_tx_ready;
  end

  arn_rsp_merger #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .NumReadLines(NumReadLines),
      .NumOrderSets(NumOrderSets),
      .NumOrderWays(NumOrderWays),
      .NumOrderOverflow(NumOrderOverflow)
  ) dut (
      .clk(clk),
      .rst_n(rst_n),
      .alloc(alloc),
      .done(done),
      .retire(retire),
      .epoch_uncount(epoch),
      .link_tx(link_tx)
  );

  // The tracker's rules, as assumptions
  arn_merger_inputs_checker #(
      .NumTags(NumTags),
      .NumFaultSlots(NumFaultSlots),
      .MinDoneLatency(MinDoneLatency)
  ) inputs (
      .clk(clk),
      .rst_n(rst_n),
      .alloc_valid(alloc.valid),
      .alloc_ready(alloc.ready),
      .alloc_fault(alloc.fault),
      .alloc_index(alloc.index),
      .alloc_opcode(alloc.opcode),
      .alloc_status(alloc.status),
      .alloc_dcount(alloc.dcount),
      .done_valid(done.valid),
      .done_tag(done.tag),
      .done_status(done.status),
      .retire_tag_valid(retire.tag_valid),
      .retire_tag(retire.tag),
      .retire_fault_valid(retire.fault_valid),
      .retire_fault(retire.fault)
  );

  if (Absolute) begin : g_absolute
    always_comb begin
      if (rst_n) begin
        assume (f_tx_ready);
        assume (f_alloc_dcount == '0);
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Response link: follow the framing and read the labels of the header slots

  logic expect_header;
  logic [DataW-1:0] data_left;
  logic [DataW-1:0] data_declared;
  logic header_fire;
  logic framing_ok;
  logic idle;
  rsp_hdr_t [SLOTS_PER_FLIT-1:0] tx_hdr;
  logic [SLOTS_PER_FLIT-1:0] tx_used;
  label_t [SLOTS_PER_FLIT-1:0] tx_label;

  assign header_fire = link_tx.valid && link_tx.ready && expect_header;
  assign idle = link_tx.ready && !link_tx.valid;

  always_comb begin
    data_declared = '0;
    framing_ok = 1'b1;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      tx_hdr[slot] = link_tx.flit[slot*SLOT_W+:SLOT_W];
      tx_used[slot] = header_fire && tx_hdr[slot].opcode != OP_NOP;
      tx_label[slot] = tx_hdr[slot].rtag[1:0];
      if (tx_used[slot]) begin
        data_declared = data_declared + DataW'(tx_hdr[slot].dcount);
      end
      if (slot > 0 && tx_used[slot] && !tx_used[slot-1]) begin
        framing_ok = 1'b0;
      end
    end
    if (header_fire && !tx_used[0]) begin
      framing_ok = 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_header <= 1'b1;
      data_left <= '0;
    end else if (header_fire) begin
      data_left <= data_declared;
      expect_header <= data_declared == '0;
    end else if (link_tx.valid && link_tx.ready) begin
      data_left <= data_left - 1'b1;
      expect_header <= data_left == DataW'(1);
    end
  end

  // Responses of this flit, in all, with each label bit, and before each slot
  logic [2:0] response_count;

  always_comb begin
    response_count = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      response_count = response_count + 3'(tx_used[slot]);
    end
  end

  logic [1:0] label_leaving;
  logic [SLOTS_PER_FLIT-1:0][1:0] label_before;
  logic [1:0][2:0] label_count;

  always_comb begin
    label_leaving = '0;
    label_count = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      label_before[slot] = label_leaving;
      for (int bit_index = 0; bit_index < 2; bit_index++) begin
        if (tx_used[slot] && tx_label[slot][bit_index]) begin
          label_leaving[bit_index] = 1'b1;
          label_count[bit_index] = label_count[bit_index] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Ordering: an earlier allocation A and a later one B of one ordered key, labelled 1 and 2

  if (Check == 0) begin : g_order
    logic a_chosen;
    logic a_left;
    key_t a_key;
    logic b_chosen;
    logic [1:0] a_now;
    logic [1:0] b_now;
    logic a_pending;

    // A is pending until its response leaves, and gone in the cycle it leaves
    assign a_pending = a_chosen && !a_left && !label_leaving[0];

    always_comb begin
      a_now = '0;
      b_now = '0;
      if (!a_chosen) begin
        a_now[0] = alloc.valid[0] && f_alloc_ordered[0] && f_first[0];
        a_now[1] = alloc.valid[1] && f_alloc_ordered[1] && f_first[1] && !a_now[0];
      end
      if (!b_chosen) begin
        for (int lane = 0; lane < 2; lane++) begin
          b_now[lane] = alloc.valid[lane] && f_alloc_ordered[lane] && f_second[lane]
              && a_pending && f_alloc_key[lane] == a_key;
        end
        b_now[1] = b_now[1] || (a_now[0] && alloc.valid[1] && f_alloc_ordered[1]
            && f_second[1] && f_alloc_key[1] == f_alloc_key[0]);
        b_now[1] = b_now[1] && !b_now[0];
      end
      for (int lane = 0; lane < 2; lane++) begin
        label[lane] = {b_now[lane], a_now[lane]};
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        a_chosen <= 1'b0;
        a_left <= 1'b0;
        b_chosen <= 1'b0;
      end else begin
        if (a_now != '0) begin
          a_chosen <= 1'b1;
        end
        if (a_chosen && label_leaving[0]) begin
          a_left <= 1'b1;
        end
        if (b_now != '0) begin
          b_chosen <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (a_now[0]) begin
        a_key <= f_alloc_key[0];
      end else if (a_now[1]) begin
        a_key <= f_alloc_key[1];
      end
    end

    // B never leaves while A is pending: A left in an earlier cycle or an earlier slot
    always_comb begin
      if (rst_n) begin
        for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
          assert (!(tx_used[slot] && tx_label[slot][1] && b_chosen)
              || a_left || label_before[slot][0]);
          // Reached: B answered behind A, in a later flit and in the same flit
          cover (tx_used[slot] && tx_label[slot][1] && b_chosen && a_left);
          cover (tx_used[slot] && tx_label[slot][1] && b_chosen && label_before[slot][0]);
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Exactly once: one slot S that the solver fixes for the trace. Its allocations carry the
  // label {1, generation}, all others 0.

  if (Check == 1) begin : g_once
    slot_t tracked;
    logic s_pending;
    logic s_held;
    logic s_gen;
    logic s_done;
    logic [1:0] s_alloc;
    logic s_leaving;
    logic s_retiring;

    // The solver chooses the slot in the reset cycle, and it never changes. A register that
    // only keeps its value would be optimized into a free value in every cycle.
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tracked <= slot_of(f_alloc_fault[0], f_alloc_index[0]);
      end
    end

    always_comb begin
      for (int lane = 0; lane < 2; lane++) begin
        s_alloc[lane] = alloc.valid[lane] && alloc_slot[lane] == tracked;
        label[lane] = s_alloc[lane] ? {1'b1, !s_gen} : 2'b00;
      end
      s_leaving = label_leaving[1];
      s_retiring = 1'b0;
      for (int lane = 0; lane < 2; lane++) begin
        if (retire.tag_valid[lane] && slot_of(1'b0, retire.tag[lane]) == tracked) begin
          s_retiring = 1'b1;
        end
        if (retire.fault_valid[lane] && slot_of(1'b1, retire.fault[lane]) == tracked) begin
          s_retiring = 1'b1;
        end
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        s_pending <= 1'b0;
        s_held <= 1'b0;
        s_gen <= 1'b0;
        s_done <= 1'b0;
      end else begin
        if (s_leaving) begin
          s_pending <= 1'b0;
        end
        if (s_retiring) begin
          s_held <= 1'b0;
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (done.valid[lane] && slot_of(1'b0, done.tag[lane]) == tracked) begin
            s_done <= 1'b1;
          end
        end
        if (s_alloc != '0) begin
          s_pending <= 1'b1;
          s_held <= 1'b1;
          s_gen <= !s_gen;
          s_done <= 1'b0;
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assert (framing_ok);
        for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
          if (tx_used[slot]) begin
            if (tx_label[slot][1]) begin
              // S allocated and not answered, in its current allocation, once in the flit,
              // and a tag only after its done
              assert (s_pending);
              assert (tx_label[slot][0] == s_gen);
              assert (!label_before[slot][1]);
              assert (tracked[SlotW-1] || s_done);
            end
          end
        end

        // S retires only once it has been answered, and once per allocation
        if (s_retiring) begin
          assert (s_held);
          assert (!s_pending || s_leaving);
        end
        assert (!(retire.tag_valid == 2'b11 && retire.tag[0] == retire.tag[1]));
        assert (!(retire.fault_valid == 2'b11 && retire.fault[0] == retire.fault[1]));
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Progress of one followed allocation F, labelled 2. For the answer bound, allocations
  // before F are labelled 1; for the fault bound, the ordered allocations of one key K that
  // the solver fixes are labelled 1.

  if (Check == 2 || Check == 3) begin : g_progress
    key_t key_k;
    logic following;
    logic f_left;
    logic f_fault;
    logic [TagW-1:0] f_tag;
    logic f_done;
    logic f_first_on_key;
    logic f_alone;
    logic f_pair_second;
    logic [1:0] since_f;
    logic disturbed;
    logic [CountW-1:0] pending_all;
    logic [1:0] allocs_last;
    logic [CountW-1:0] older_than_flit;
    logic [1:0] f_now;
    logic [1:0] marked;
    logic [CountW-1:0] marked_pending;
    logic [CountW-1:0] marked_after;
    logic tracking;
    logic complete;
    logic [WaitW-1:0] waited;

    // The solver chooses K in the reset cycle, and it never changes
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        key_k <= f_alloc_key[0];
      end
    end

    // Labels, and the allocation followed
    always_comb begin
      f_now = '0;
      marked = '0;
      if (!following) begin
        f_now[0] = alloc.valid[0] && f_first[0];
        f_now[1] = alloc.valid[1] && f_first[1] && !f_now[0];
      end
      for (int lane = 0; lane < 2; lane++) begin
        if (Check == 2) begin
          // Earlier than F: before it is chosen, and lane 0 beside it
          marked[lane] = alloc.valid[lane] && !following && !f_now[lane]
              && !(lane == 1 && f_now[0]);
        end else begin
          marked[lane] = alloc.valid[lane] && f_alloc_ordered[lane] && f_alloc_key[lane] == key_k;
        end
        label[lane] = {f_now[lane], marked[lane]};
      end
    end

    // Marked allocations not yet answered, after this cycle's responses
    assign marked_after = marked_pending - CountW'(label_count[0]);

    // Allocations pending from before the previous cycle, after this cycle's responses. An
    // allocation of the previous cycle cannot be answered yet, so every response of this cycle
    // is one of them.
    assign older_than_flit = pending_all - CountW'(response_count) - CountW'(allocs_last[0])
        - CountW'(allocs_last[1]);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pending_all <= '0;
        allocs_last <= '0;
      end else begin
        pending_all <= pending_all - CountW'(response_count) + CountW'(alloc.valid[0])
            + CountW'(alloc.valid[1]);
        allocs_last <= alloc.valid;
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        marked_pending <= '0;
        following <= 1'b0;
        f_left <= 1'b0;
        f_done <= 1'b0;
      end else begin
        if (f_now != '0) begin
          f_done <= 1'b0;
        end
        marked_pending <= marked_after + CountW'(marked[0]) + CountW'(marked[1]);
        if (f_now != '0) begin
          following <= 1'b1;
        end
        if (following && label_leaving[1]) begin
          f_left <= 1'b1;
        end
        for (int lane = 0; lane < 2; lane++) begin
          if (following && done.valid[lane] && done.tag[lane] == f_tag) begin
            f_done <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk) begin
      for (int lane = 0; lane < 2; lane++) begin
        if (f_now[lane]) begin
          f_fault <= f_alloc_fault[lane];
          f_tag <= f_alloc_index[lane];
          // Nothing earlier pending on F's list: F unordered, or of key K with no marked
          // allocation pending and none beside it in lane 0
          f_first_on_key <= !f_alloc_ordered[lane] || (f_alloc_key[lane] == key_k
              && marked_after == '0 && !(lane == 1 && marked[0]));
          // Nothing else pending but the other headers of F's flit: the previous cycle's
          // allocations and lane 0 beside it
          f_alone <= older_than_flit == '0;
          f_pair_second <= allocs_last != '0;
        end
      end
    end

    // At zero load nothing is allocated after F but the second pair of its flit, in the cycle
    // after F when F is in the first pair
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        since_f <= '0;
        disturbed <= 1'b0;
      end else if (following) begin
        if (since_f != 2'd3) begin
          since_f <= since_f + 1'b1;
        end
        if (alloc.valid != '0 && (since_f != '0 || f_pair_second)) begin
          disturbed <= 1'b1;
        end
      end
    end

    // F as it stands in this cycle, its allocation cycle included
    always_comb begin
      tracking = (following && !f_left) || f_now != '0;
      complete = 1'b0;
      if (f_now != '0) begin
        // A fault slot is complete at once, a tag with its done
        complete = (f_now[0] && f_alloc_fault[0]) || (f_now[1] && f_alloc_fault[1]);
      end else if (following) begin
        complete = f_fault || f_done;
        for (int lane = 0; lane < 2; lane++) begin
          if (done.valid[lane] && done.tag[lane] == f_tag) begin
            complete = 1'b1;
          end
        end
      end
    end

    // Cycles in which the link would take a flit and none is offered, until F leaves: for the
    // answer bound once F is complete with every earlier allocation answered, for the fault
    // bound from F's allocation
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        waited <= '0;
      end else if (tracking && !label_leaving[1] && (idle || Absolute) && waited != '1
          && (Check == 3 || (complete && marked_after == '0))) begin
        waited <= waited + 1'b1;
      end
    end

    always_comb begin
      if (rst_n) begin
        if (Check == 2) begin
          assert (waited <= WaitW'(Bound));
          cover (f_left && waited == WaitW'(Bound));
        end
        if (Check == 3 && following && f_fault && f_first_on_key
            && ((f_alone && !disturbed) || !ZeroLoad)) begin
          assert (waited <= WaitW'(Bound));
          cover (f_left && waited == WaitW'(Bound));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------------------
  // Scenarios that the depth must reach, for the cover task. Allocations carry no label, and
  // responses are told apart inside the merger.

  if (Check == 4) begin : g_cover
    logic [NumSlots-1:0] retiring;
    logic [NumSlots-1:0] retired;

    assign label = '0;

    // Slots whose response header left, as the merger retires them
    always_comb begin
      retiring = '0;
      for (int lane = 0; lane < 2; lane++) begin
        if (retire.tag_valid[lane]) begin
          retiring[slot_of(1'b0, retire.tag[lane])] = 1'b1;
        end
        if (retire.fault_valid[lane]) begin
          retiring[slot_of(1'b1, retire.fault[lane])] = 1'b1;
        end
      end
    end

    // Two pairs of one ordered key in consecutive cycles, the second appended as the merger
    // sees the second header pair of a flit: four slots of one list, all answered
    logic pair_last;
    key_t pair_key;
    slot_t [1:0] pair_slot;
    logic quad_seen;
    logic [NumSlots-1:0] quad;
    logic pair_now;

    assign pair_now = alloc.valid == 2'b11 && f_alloc_ordered == 2'b11
        && f_alloc_key[0] == f_alloc_key[1];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pair_last <= 1'b0;
        quad_seen <= 1'b0;
        quad <= '0;
        retired <= '0;
      end else begin
        pair_last <= pair_now;
        retired <= retired | retiring;
        if (!quad_seen && pair_now && pair_last && f_alloc_key[0] == pair_key) begin
          quad_seen <= 1'b1;
          quad <= (NumSlots'(1) << pair_slot[0]) | (NumSlots'(1) << pair_slot[1])
              | (NumSlots'(1) << alloc_slot[0]) | (NumSlots'(1) << alloc_slot[1]);
          retired <= '0;
        end
      end
      pair_key <= f_alloc_key[0];
      pair_slot <= alloc_slot;
    end

    // Appends on both lanes in one cycle behind an existing list, and an append in the cycle
    // its list's tail is emitted, answered afterwards
    logic both_appended;
    logic [NumSlots-1:0] tail_append;

    assign both_appended = dut.order_table.listed == 2'b11 && dut.order_table.hit[0]
        && (dut.order_table.hit[1] || dut.order_table.chain);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        tail_append <= '0;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          if (dut.order_table.listed[lane] && dut.order_table.hit[lane]
              && dut.order_table.tail_leaving[lane]) begin
            tail_append[dut.request_slot[lane]] <= 1'b1;
          end
        end
      end
    end

    // A tag answered, retired and allocated again
    logic [NumSlots-1:0] answered;
    logic [NumSlots-1:0] again;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        answered <= '0;
        again <= '0;
      end else begin
        answered <= answered | retiring;
        for (int lane = 0; lane < 2; lane++) begin
          if (alloc.valid[lane] && answered[alloc_slot[lane]]) begin
            again[alloc_slot[lane]] <= 1'b1;
          end
        end
      end
    end

    // A fault answered without a list
    logic [NumSlots-1:0] bypassed;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        bypassed <= '0;
      end else begin
        for (int lane = 0; lane < 2; lane++) begin
          if (dut.list_bypass[lane]) begin
            bypassed[dut.request_slot[lane]] <= 1'b1;
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        cover (quad_seen && (quad & ~(retired | retiring)) == '0);
        cover (both_appended);
        cover ((tail_append & retiring) != '0);
        cover (again[NumTags-1:0] != '0);
        cover ((bypassed & retiring) != '0);
        cover (dut.lookup_stale);
      end
    end
  end

endmodule
