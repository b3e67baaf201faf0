// Header unpacker reference model

package unpack_model_pkg;
  import arn_pkg::*;

  localparam int unsigned LineBytes = 128;
  localparam int unsigned PageBytes = 4096;

  // Expected unpacked request of one non-NOP header slot
  class unpack_model;

    static function bit is_atomic_size(int unsigned length);
      return length inside {1, 2, 4, 8};
    endfunction

    static function bit is_compare_size(int unsigned length);
      return length inside {2, 4, 8, 16, 32};
    endfunction

    static function req_t predict(req_hdr_t hdr);
      req_t req;
      int unsigned opcode;
      int unsigned length;
      longint unsigned addr;
      longint unsigned first;
      longint unsigned last;
      int unsigned lines;
      bit is_rw;
      bit is_amo;
      bit is_compare;

      opcode = int'(hdr.opcode);
      length = int'(hdr.length);
      addr = longint'(hdr.addr);

      // Copied fields
      req = '0;
      req.opcode = hdr.opcode;
      req.amo = hdr.amo;
      req.unordered = hdr.unordered;
      req.rtag = hdr.rtag;
      req.source = hdr.source;
      req.partition = hdr.partition;
      req.stream = hdr.stream;
      req.dcount = hdr.dcount;
      req.length = hdr.length;
      req.addr = hdr.addr;
      req.cache = hdr.cache;
      req.qos = hdr.qos;

      // Window of bytes touched
      first = addr;
      if (opcode == OP_ATOMIC_COMPARE && length != 0) begin
        first = addr - (addr % length);
      end
      last = first + length - 1;
      lines = int'(last / LineBytes - first / LineBytes + 1);
      req.start_page = PAGE_W'(first / PageBytes);
      req.straddle = (first / PageBytes) != (last / PageBytes);
      req.lines = 2'(lines);

      // First failing check
      is_rw = opcode inside {OP_READ, OP_WRITE};
      is_amo = opcode inside {OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP};
      is_compare = (opcode == OP_ATOMIC_COMPARE);
      if (opcode > OP_ATOMIC_COMPARE) begin
        req.malformed = RSN_OPCODE;
      end else if (is_rw && (length < 1 || length > 256)) begin
        req.malformed = RSN_LENGTH;
      end else if (is_amo && !is_atomic_size(length)) begin
        req.malformed = RSN_LENGTH;
      end else if (is_compare && !is_compare_size(length)) begin
        req.malformed = RSN_LENGTH;
      end else if (is_amo && addr % length != 0) begin
        req.malformed = RSN_ALIGN;
      end else if (is_compare && addr % (length / 2) != 0) begin
        req.malformed = RSN_ALIGN;
      end else if (opcode == OP_READ && hdr.dcount != 0) begin
        req.malformed = RSN_DCOUNT;
      end else if (opcode == OP_WRITE && int'(hdr.dcount) != lines) begin
        req.malformed = RSN_DCOUNT;
      end else if ((is_amo || is_compare) && hdr.dcount != 1) begin
        req.malformed = RSN_DCOUNT;
      end else begin
        req.malformed = RSN_NONE;
      end
      return req;
    endfunction

    // Geometry is defined only where opcode and length are legal
    static function string compare(req_t expected, req_t actual);
      string diff;
      req_t  masked_expected;
      req_t  masked_actual;

      masked_expected = expected;
      masked_actual   = actual;
      if (expected.malformed inside {RSN_OPCODE, RSN_LENGTH}) begin
        masked_expected.start_page = '0;
        masked_expected.straddle = 1'b0;
        masked_expected.lines = '0;
        masked_actual.start_page = '0;
        masked_actual.straddle = 1'b0;
        masked_actual.lines = '0;
      end
      if (masked_expected == masked_actual) begin
        return "";
      end
      diff = $sformatf(
          "op %0d len %0d addr %h: expected malformed %0d page %h straddle %0d lines %0d",
          expected.opcode,
          expected.length,
          expected.addr,
          expected.malformed,
          expected.start_page,
          expected.straddle,
          expected.lines
      );
      diff = {
        diff,
        $sformatf(
            ", got op %0d malformed %0d page %h straddle %0d lines %0d rtag %h/%h",
            actual.opcode,
            actual.malformed,
            actual.start_page,
            actual.straddle,
            actual.lines,
            expected.rtag,
            actual.rtag
        )
      };
      return diff;
    endfunction

  endclass

endpackage
