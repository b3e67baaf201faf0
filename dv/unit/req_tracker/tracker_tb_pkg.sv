// Request tracker testbench classes

package tracker_tb_pkg;

  import arn_pkg::*;

  // Request kinds the directed tests ask for
  typedef enum int {
    KIND_RANDOM,
    KIND_READ,
    KIND_READ_SPLIT,
    KIND_WRITE,
    KIND_WRITE_SPLIT,
    KIND_STORE,
    KIND_LOAD,
    KIND_DENIED_READ,
    KIND_DENIED_WRITE,
    KIND_MALFORMED
  } kind_e;

  // Expected records of one decision, from the interface rules
  class tracker_expect;
    dec_t dec;
    int seq;
    logic fault;
    status_e status;
    reason_e reason;
    int dcount;
    int lines_owned;
    logic issue;
    int r_bursts;
    int b_count;
    logic alloc_seen;
    logic issue_seen;
    int index;
    int issue_tag;

    function new(dec_t dec, int seq);
      this.dec = dec;
      this.seq = seq;
      alloc_seen = 1'b0;
      issue_seen = 1'b0;
      index = -1;
      issue_tag = -1;
      fault = !dec.permit;
      lines_owned = 0;
      r_bursts = 0;
      b_count = 0;
      issue = dec.permit || dec.req.dcount != 0;
      if (dec.permit) begin
        status = ST_OK;
        reason = RSN_NONE;
        case (dec.req.opcode)
          OP_READ: begin
            lines_owned = int'(dec.req.lines);
            r_bursts = dec.req.straddle ? 2 : 1;
          end
          OP_WRITE: b_count = dec.req.straddle ? 2 : 1;
          OP_ATOMIC_STORE: b_count = 1;
          default: begin
            lines_owned = 1;
            r_bursts = 1;
            b_count = 1;
          end
        endcase
        dcount = lines_owned;
      end else if (dec.req.opcode == OP_READ && dec.req.malformed == RSN_NONE) begin
        status = ST_POISON;
        reason = dec.reason;
        dcount = int'(dec.req.lines);
      end else begin
        status = ST_FAULT;
        reason = dec.reason;
        dcount = 0;
      end
    endfunction
  endclass

  // One R beat or B response the fabric model owes
  typedef struct {
    logic last;
    axi_resp_e resp;
    logic [AXI_DATA_W-1:0] data;
  } beat_t;

  // Fabric-side life of one tag
  class tracker_flight;
    int seq;
    int tag;
    logic [EPOCH_W-1:0] epoch;
    int lines[MAX_LINES];
    int line_count;
    beat_t r_beats[$];
    axi_resp_e b_resps[$];
    int beats_sent;
    int data_written;
    int ready_cycle;
    int last_sent_cycle;
    logic all_sent;
    logic done_seen;
    axi_resp_e worst;

    function new(int seq, int tag);
      this.seq = seq;
      this.tag = tag;
      line_count = 0;
      beats_sent = 0;
      data_written = 0;
      all_sent = 1'b0;
      done_seen = 1'b0;
      worst = AXI_OKAY;
    endfunction

    function void note(axi_resp_e resp);
      int code = (resp == AXI_EXOKAY) ? 0 : int'(resp);
      int held = (worst == AXI_EXOKAY) ? 0 : int'(worst);
      if (code > held) begin
        worst = resp;
      end
    endfunction

    function status_e expected_status();
      return (worst == AXI_SLVERR || worst == AXI_DECERR) ? ST_FABRIC_ERROR : ST_OK;
    endfunction

    function reason_e expected_reason();
      if (worst == AXI_DECERR) begin
        return RSN_DECERR;
      end
      if (worst == AXI_SLVERR) begin
        return RSN_SLVERR;
      end
      return RSN_NONE;
    endfunction
  endclass

  // Decision generator
  class tracker_stimulus;
    int permit_pct = 75;
    int malformed_pct = 8;
    int error_pct = 6;

    function automatic int pick(int low, int high);
      return low + int'($urandom_range(high - low));
    endfunction

    function dec_t make(kind_e kind, logic [EPOCH_W-1:0] epoch);
      dec_t dec;
      int   roll;
      dec = '0;
      dec.epoch = epoch;
      dec.req.amo = amo_e'(pick(0, 7));
      dec.req.unordered = ($urandom_range(3) == 0);
      dec.req.rtag = RTAG_W'($urandom);
      dec.req.source = SRC_W'($urandom);
      dec.req.partition = PART_W'($urandom);
      dec.req.stream = STREAM_W'($urandom);
      dec.req.addr = {20'($urandom), 32'($urandom)};
      dec.req.cache = CACHE_W'($urandom);
      dec.req.qos = QOS_W'($urandom);
      dec.req.start_page = dec.req.addr[ADDR_W-1:PAGE_OFFSET_W];
      dec.region = REGION_IDX_W'($urandom);
      dec.region_hit = $urandom_range(1);

      if (kind == KIND_RANDOM) begin
        roll = pick(0, 99);
        if (roll < 4) begin
          kind = KIND_MALFORMED;
        end else if ($urandom_range(99) >= permit_pct) begin
          kind = ($urandom_range(1) == 0) ? KIND_DENIED_READ : KIND_DENIED_WRITE;
        end else if (roll < 30) begin
          kind = KIND_READ;
        end else if (roll < 40) begin
          kind = KIND_READ_SPLIT;
        end else if (roll < 60) begin
          kind = KIND_WRITE;
        end else if (roll < 68) begin
          kind = KIND_WRITE_SPLIT;
        end else if (roll < 80) begin
          kind = KIND_STORE;
        end else begin
          kind = KIND_LOAD;
        end
      end

      dec.permit = 1'b1;
      dec.reason = RSN_NONE;
      dec.req.malformed = RSN_NONE;
      unique case (kind)
        KIND_READ, KIND_DENIED_READ: begin
          dec.req.opcode = OP_READ;
          dec.req.lines  = 2'(pick(1, 3));
          dec.req.length = LEN_W'(pick(1, 256));
        end
        KIND_READ_SPLIT: begin
          dec.req.opcode = OP_READ;
          dec.req.lines = 2'(pick(2, 3));
          dec.req.straddle = 1'b1;
          dec.req.length = LEN_W'(pick(2, 256));
        end
        KIND_WRITE, KIND_DENIED_WRITE: begin
          dec.req.opcode = OP_WRITE;
          dec.req.lines  = 2'(pick(1, 3));
          dec.req.dcount = dec.req.lines;
          dec.req.length = LEN_W'(pick(1, 256));
        end
        KIND_WRITE_SPLIT: begin
          dec.req.opcode = OP_WRITE;
          dec.req.lines = 2'(pick(2, 3));
          dec.req.dcount = dec.req.lines;
          dec.req.straddle = 1'b1;
          dec.req.length = LEN_W'(pick(2, 256));
        end
        KIND_STORE: begin
          dec.req.opcode = OP_ATOMIC_STORE;
          dec.req.lines  = 2'd1;
          dec.req.dcount = 2'd1;
          dec.req.length = LEN_W'(1 << pick(0, 3));
        end
        KIND_LOAD: begin
          dec.req.opcode = opcode_e'(pick(int'(OP_ATOMIC_LOAD), int'(OP_ATOMIC_COMPARE)));
          dec.req.lines  = 2'd1;
          dec.req.dcount = 2'd1;
          dec.req.length = LEN_W'(1 << pick(0, 3));
        end
        default: begin
          dec.req.opcode = opcode_e'(pick(1, 15));
          dec.req.lines = 2'(pick(1, 3));
          dec.req.dcount = 2'(pick(0, 3));
          dec.req.length = LEN_W'(pick(0, 511));
          dec.req.malformed = is_reserved_opcode(dec.req.opcode) ? RSN_OPCODE :
              reason_e'(pick(2, 4));
        end
      endcase

      if (kind == KIND_DENIED_READ || kind == KIND_DENIED_WRITE) begin
        dec.permit = 1'b0;
        dec.reason = reason_e'(pick(int'(RSN_SOURCE), int'(RSN_PERMISSION)));
        dec.req.straddle = (dec.req.lines > 1) && ($urandom_range(3) == 0);
      end else if (kind == KIND_MALFORMED) begin
        dec.permit = 1'b0;
        dec.reason = dec.req.malformed;
      end
      return dec;
    endfunction

    function axi_resp_e response();
      int roll = pick(0, 99);
      if (roll < error_pct / 2) begin
        return AXI_DECERR;
      end
      if (roll < error_pct) begin
        return AXI_SLVERR;
      end
      return ($urandom_range(3) == 0) ? AXI_EXOKAY : AXI_OKAY;
    endfunction

    function logic [AXI_DATA_W-1:0] data();
      logic [AXI_DATA_W-1:0] value;
      for (int word = 0; word < AXI_DATA_W / 32; word++) begin
        value[word*32+:32] = $urandom;
      end
      return value;
    endfunction
  endclass

  // Per-test error count
  class tracker_scoreboard;
    string name;
    int errors;
    int checks;
    int printed;

    function new(string name);
      this.name = name;
      errors = 0;
      checks = 0;
      printed = 0;
    endfunction

    function void check(logic ok, string what);
      checks++;
      if (!ok) begin
        errors++;
        if (printed < 20) begin
          $display("[%s] ERROR %s", name, what);
          printed++;
        end
      end
    endfunction
  endclass

endpackage
