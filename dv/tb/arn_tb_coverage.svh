// Test plan cover points

typedef enum int unsigned {
  COV_AR,
  COV_AW,
  COV_W,
  COV_R,
  COV_B,
  COV_TX
} cov_channel_e;

typedef enum int unsigned {
  COV_PERMITTED,
  COV_DENIED,
  COV_MALFORMED,
  COV_REFUSED
} cov_verdict_e;

typedef enum int unsigned {
  COV_WAY,
  COV_OVERFLOW,
  COV_TABLE_FULL
} cov_place_e;

typedef enum int unsigned {
  COV_LOG_FULL,
  COV_LOG_DROP,
  COV_LOG_FULL_TIMER
} cov_log_e;

typedef enum int unsigned {
  COV_SPLIT_WINDOWS,
  COV_COMMIT_TRANSLATION
} cov_translation_e;

typedef enum int unsigned {
  COV_RATE_PAIR_ACCEPTED,
  COV_RATE_A_REFUSED_B_ACCEPTED,
  COV_RATE_B_REFUSED_BY_A,
  COV_RATE_REFUSED_LEVEL,
  COV_RATE_REFUSED_LIMIT,
  COV_RATE_LIMIT_ZERO,
  COV_RATE_ZERO_RATE,
  COV_RATE_SHARED_PARTITION,
  COV_RATE_STALE_LOOKUP,
  COV_RATE_WRITE_AT_LOOKUP,
  COV_RATE_WRITE_AT_DECISION,
  COV_RATE_ENABLE_LEVEL,
  COV_RATE_BURST_CLAMP,
  COV_RATE_BURST_CLAMP_PAIR,
  COV_RATE_BURST_REFUSED,
  COV_RATE_PARTITION_REFUSED,
  COV_RATE_RETIRE_DISABLED,
  COV_RATE_CLEAR
} cov_regulator_e;

class arn_tb_coverage;
  bit [3:0] irq_enable;

  // Response outcome by slot, status and reason
  covergroup cg_outcome with function sample (int unsigned slot, int unsigned outcome);
    cp_slot: coverpoint slot {bins slot[] = {[0 : SLOTS_PER_FLIT - 1]};}
    cp_outcome: coverpoint outcome {
      bins ok = {ST_OK * 16 + RSN_NONE};
      bins fabric_slverr = {ST_FABRIC_ERROR * 16 + RSN_SLVERR};
      bins fabric_decerr = {ST_FABRIC_ERROR * 16 + RSN_DECERR};
      bins fault_opcode = {ST_FAULT * 16 + RSN_OPCODE};
      bins fault_length = {ST_FAULT * 16 + RSN_LENGTH};
      bins fault_align = {ST_FAULT * 16 + RSN_ALIGN};
      bins fault_dcount = {ST_FAULT * 16 + RSN_DCOUNT};
      bins poison_source = {ST_POISON * 16 + RSN_SOURCE};
      bins poison_partition = {ST_POISON * 16 + RSN_PARTITION};
      bins poison_no_match = {ST_POISON * 16 + RSN_NO_MATCH};
      bins poison_straddle = {ST_POISON * 16 + RSN_STRADDLE};
      bins poison_permission = {ST_POISON * 16 + RSN_PERMISSION};
      bins fault_source = {ST_FAULT * 16 + RSN_SOURCE};
      bins fault_partition = {ST_FAULT * 16 + RSN_PARTITION};
      bins fault_no_match = {ST_FAULT * 16 + RSN_NO_MATCH};
      bins fault_straddle = {ST_FAULT * 16 + RSN_STRADDLE};
      bins fault_permission = {ST_FAULT * 16 + RSN_PERMISSION};
      bins fault_rate = {ST_FAULT * 16 + RSN_RATE};
    }
    x_slot_outcome: cross cp_slot, cp_outcome;
  endgroup

  // Opcodes by verdict
  covergroup cg_opcode with function sample (int unsigned opcode, int unsigned verdict);
    cp_opcode: coverpoint opcode {
      bins read = {OP_READ};
      bins write = {OP_WRITE};
      bins atomic_store = {OP_ATOMIC_STORE};
      bins atomic_load = {OP_ATOMIC_LOAD};
      bins atomic_swap = {OP_ATOMIC_SWAP};
      bins atomic_compare = {OP_ATOMIC_COMPARE};
    }
    cp_verdict: coverpoint verdict {
      bins permitted = {COV_PERMITTED};
      bins denied = {COV_DENIED};
      bins malformed = {COV_MALFORMED};
      bins refused = {COV_REFUSED};
    }
    x_opcode_verdict: cross cp_opcode, cp_verdict;
  endgroup

  // Reserved opcodes, always malformed
  covergroup cg_reserved with function sample (int unsigned opcode);
    cp_reserved: coverpoint opcode {bins reserved[] = {[7 : 15]};}
  endgroup

  // Atomic operations that reach AXI
  covergroup cg_amo with function sample (int unsigned opcode, int unsigned amo);
    cp_opcode: coverpoint opcode {
      bins atomic_store = {OP_ATOMIC_STORE};
      bins atomic_load = {OP_ATOMIC_LOAD};
    }
    cp_amo: coverpoint amo {bins amo[] = {[0 : 7]};}
    x_opcode_amo: cross cp_opcode, cp_amo;
  endgroup

  // Headers in one request or response header flit
  covergroup cg_request_flit with function sample (int unsigned headers);
    cp_headers: coverpoint headers {bins headers[] = {[1 : SLOTS_PER_FLIT]};}
  endgroup

  covergroup cg_response_flit with function sample (int unsigned headers);
    cp_headers: coverpoint headers {bins headers[] = {[1 : SLOTS_PER_FLIT]};}
  endgroup

  // Page-straddling reads and writes
  covergroup cg_straddle with function sample (int unsigned opcode, int unsigned verdict);
    cp_opcode: coverpoint opcode {
      bins read = {OP_READ};
      bins write = {OP_WRITE};
    }
    cp_verdict: coverpoint verdict {
      bins permitted = {COV_PERMITTED};
      bins denied = {COV_DENIED};
    }
    x_opcode_verdict: cross cp_opcode, cp_verdict;
  endgroup

  // Commits by new epoch with requests in flight, the busiest port's count, and refusals
  covergroup cg_commit with function sample (int unsigned epoch, int unsigned in_flight);
    cp_epoch: coverpoint epoch {bins epoch[] = {[0 : NUM_EPOCHS - 1]};}
    cp_in_flight: coverpoint in_flight {
      bins some = {[1 : 999]};
      bins most_tags = {[1000 : NUM_TAGS - 1]};
      bins every_tag = {[NUM_TAGS : 32'hFFFF_FFFF]};
    }
  endgroup

  covergroup cg_commit_refused with function sample (bit refused);
    cp_refused: coverpoint refused {bins refused = {1};}
  endgroup

  // Order-list place of a newly live key
  covergroup cg_order with function sample (int unsigned place);
    cp_place: coverpoint place {
      bins way = {COV_WAY};
      bins overflow = {COV_OVERFLOW};
      bins table_full = {COV_TABLE_FULL};
    }
  endgroup

  // Violation log events
  covergroup cg_log with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins full = {COV_LOG_FULL};
      bins drop = {COV_LOG_DROP};
      bins full_and_timer = {COV_LOG_FULL_TIMER};
    }
  endgroup

  // Interrupt sources read as set, and raising irq while enabled
  covergroup cg_irq with function sample (int unsigned source, bit raised);
    cp_source: coverpoint source {
      bins threshold = {IRQ_THRESHOLD};
      bins timer = {IRQ_TIMER};
      bins drop = {IRQ_DROP};
      bins commit_done = {IRQ_COMMIT_DONE};
    }
    cp_raised: coverpoint raised {bins irq = {1};}
    x_source_raised: cross cp_source, cp_raised;
  endgroup

  // AXI response codes on R and B
  covergroup cg_axi_resp with function sample (int unsigned channel, int unsigned resp);
    cp_channel: coverpoint channel {
      bins r = {COV_R};
      bins b = {COV_B};
    }
    cp_resp: coverpoint resp {
      bins okay = {AXI_OKAY};
      bins exokay = {AXI_EXOKAY};
      bins slverr = {AXI_SLVERR};
      bins decerr = {AXI_DECERR};
    }
    x_channel_resp: cross cp_channel, cp_resp;
  endgroup

  // Stalls on every channel
  covergroup cg_stall with function sample (int unsigned channel);
    cp_channel: coverpoint channel {
      bins ar = {COV_AR};
      bins aw = {COV_AW};
      bins w = {COV_W};
      bins r = {COV_R};
      bins b = {COV_B};
      bins tx = {COV_TX};
    }
  endgroup

  // Reason codes of checked responses
  covergroup cg_reason with function sample (int unsigned reason);
    cp_reason: coverpoint reason {
      bins none = {RSN_NONE};
      bins opcode = {RSN_OPCODE};
      bins length = {RSN_LENGTH};
      bins align = {RSN_ALIGN};
      bins dcount = {RSN_DCOUNT};
      bins source = {RSN_SOURCE};
      bins partition = {RSN_PARTITION};
      bins no_match = {RSN_NO_MATCH};
      bins straddle = {RSN_STRADDLE};
      bins permission = {RSN_PERMISSION};
      bins slverr = {RSN_SLVERR};
      bins decerr = {RSN_DECERR};
      bins translate = {RSN_TRANSLATE};
      bins rate = {RSN_RATE};
    }
  endgroup

  // Translating window by index and size, and how many windows hit the same request
  covergroup cg_window with function sample (int unsigned window, int unsigned size,
                                             int unsigned hits);
    cp_window: coverpoint window {
      bins first = {0};
      bins middle = {[1 : NUM_WINDOWS - 2]};
      bins last = {NUM_WINDOWS - 1};
    }
    cp_size: coverpoint size {
      bins one_page = {0};
      bins between = {[1 : PAGE_W - 1]};
      // Sizes from 40 up act as the whole space, and xlat_windows sends every one
      bins whole_space = {[PAGE_W : (1 << WINDOW_SIZE_W) - 1]};
    }
    cp_hits: coverpoint hits {
      bins alone = {1};
      bins overlapping = {[2 : NUM_WINDOWS]};
    }
  endgroup

  // TRANSLATE on a straddle across two windows, and a COMMIT in a translation cycle
  covergroup cg_translation with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins straddle_two_windows = {COV_SPLIT_WINDOWS};
      bins commit_in_translation = {COV_COMMIT_TRANSLATION};
    }
  endgroup

  // Regulator checks and register writes as the regulator model saw them
  covergroup cg_regulator with function sample (int unsigned event_kind);
    cp_event: coverpoint event_kind {
      bins pair_accepted = {COV_RATE_PAIR_ACCEPTED};
      bins a_refused_b_accepted = {COV_RATE_A_REFUSED_B_ACCEPTED};
      bins b_refused_by_a = {COV_RATE_B_REFUSED_BY_A};
      bins refused_level = {COV_RATE_REFUSED_LEVEL};
      bins refused_limit = {COV_RATE_REFUSED_LIMIT};
      bins limit_zero = {COV_RATE_LIMIT_ZERO};
      bins zero_rate = {COV_RATE_ZERO_RATE};
      bins shared_partition = {COV_RATE_SHARED_PARTITION};
      bins stale_lookup = {COV_RATE_STALE_LOOKUP};
      bins write_at_lookup = {COV_RATE_WRITE_AT_LOOKUP};
      bins write_at_decision = {COV_RATE_WRITE_AT_DECISION};
      bins enable_level = {COV_RATE_ENABLE_LEVEL};
      bins burst_clamp = {COV_RATE_BURST_CLAMP};
      bins burst_clamp_pair = {COV_RATE_BURST_CLAMP_PAIR};
      bins burst_refused = {COV_RATE_BURST_REFUSED};
      bins partition_refused = {COV_RATE_PARTITION_REFUSED};
      bins retire_disabled = {COV_RATE_RETIRE_DISABLED};
      bins clear = {COV_RATE_CLEAR};
    }
  endgroup

  // Resets with and without traffic in flight
  covergroup cg_reset with function sample (bit busy);
    cp_busy: coverpoint busy {
      bins idle = {0};
      bins mid_traffic = {1};
    }
  endgroup

  function new();
    cg_outcome = new();
    cg_opcode = new();
    cg_reserved = new();
    cg_amo = new();
    cg_request_flit = new();
    cg_response_flit = new();
    cg_straddle = new();
    cg_commit = new();
    cg_commit_refused = new();
    cg_order = new();
    cg_log = new();
    cg_irq = new();
    cg_axi_resp = new();
    cg_stall = new();
    cg_reset = new();
    cg_reason = new();
    cg_window = new();
    cg_translation = new();
    cg_regulator = new();
  endfunction

  function void reset(bit busy);
    cg_reset.sample(busy);
    irq_enable = '0;
  endfunction

  // Sample a checked response against its request
  function void on_response(int unsigned slot, bit malformed, bit straddle, rsp_hdr_t rsp,
                            req_hdr_t hdr);
    int unsigned verdict;
    cg_outcome.sample(slot, rsp.status * 16 + rsp.reason);
    if (malformed) verdict = COV_MALFORMED;
    else if (rsp.reason == RSN_RATE) verdict = COV_REFUSED;
    else if (rsp.status inside {ST_OK, ST_FABRIC_ERROR}) verdict = COV_PERMITTED;
    else verdict = COV_DENIED;
    cg_opcode.sample(hdr.opcode, verdict);
    if (malformed) cg_reserved.sample(hdr.opcode);
    if (verdict == COV_PERMITTED) cg_amo.sample(hdr.opcode, hdr.amo);
    if (straddle && !malformed) cg_straddle.sample(hdr.opcode, verdict);
  endfunction

  // Sample where the scoreboard's order-list model placed a new key
  function void on_order_place(cov_place_e place);
    cg_order.sample(place);
  endfunction

  function void on_commit(bit accepted, int unsigned epoch, int unsigned busiest);
    if (!accepted) cg_commit_refused.sample(1'b1);
    else if (busiest != 0) cg_commit.sample(epoch, busiest);
  endfunction

  // Register accesses as the APB requester saw them
  function void on_apb(bit write, bit [15:0] addr, bit [31:0] data, bit irq);
    if (write && addr == REG_IRQ_ENABLE) irq_enable = data[3:0];
    if (!write && addr == REG_IRQ_STATUS)
      for (int b = 0; b < 4; b++) if (data[b]) cg_irq.sample(b, irq && irq_enable[b]);
  endfunction

  // Sample the translation of a checked response as the reference model decided it
  function void on_reason(reason_e reason);
    cg_reason.sample(reason);
  endfunction

  function void on_window(int unsigned window, int unsigned size, int unsigned hits);
    cg_window.sample(window, size, hits);
  endfunction

  function void on_split_windows();
    cg_translation.sample(COV_SPLIT_WINDOWS);
  endfunction

  function void on_commit_in_translation();
    cg_translation.sample(COV_COMMIT_TRANSLATION);
  endfunction

  function void on_regulator(cov_regulator_e event_kind);
    cg_regulator.sample(event_kind);
  endfunction

  function void on_log(bit full, bit drop, bit timer);
    if (full) cg_log.sample(COV_LOG_FULL);
    if (drop) cg_log.sample(COV_LOG_DROP);
    if (drop && timer) cg_log.sample(COV_LOG_FULL_TIMER);
  endfunction
endclass
