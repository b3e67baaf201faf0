// Response merger testbench classes

package rsp_merger_tb_pkg;
  import arn_pkg::*;

  typedef bit [FLIT_W-1:0] flit_t;

  // Order-list set of a key, as the ordering rules fold it
  function automatic int set_of(bit [SRC_W-1:0] source, bit [STREAM_W-1:0] stream, int sets);
    bit [7:0] fold;
    fold = source[7:0] ^ {source[11:8], 4'b0} ^ {stream, 2'b0};
    return int'(fold) % sets;
  endfunction

  function automatic int key_of(bit [SRC_W-1:0] source, bit [STREAM_W-1:0] stream);
    return int'({source, stream});
  endfunction

  // Ordering key
  class order_key;
    bit [SRC_W-1:0] source;
    bit [STREAM_W-1:0] stream;

    function new(bit [SRC_W-1:0] source = '0, bit [STREAM_W-1:0] stream = '0);
      this.source = source;
      this.stream = stream;
    endfunction

    // Make a random key that folds to the given set
    static function order_key in_set(int set, int sets);
      order_key key;
      bit [7:0] fold;
      bit [3:0] high;
      bit [STREAM_W-1:0] stream;
      fold = 8'($urandom_range(255, 0));
      fold = fold - 8'(int'(fold) % sets) + 8'(set);
      high = 4'($urandom_range(15, 0));
      stream = STREAM_W'($urandom_range(63, 0));
      key = new({high, fold ^ {high, 4'b0} ^ {stream, 2'b0}}, stream);
      return key;
    endfunction

    static function order_key any();
      order_key key;
      key = new(SRC_W'($urandom_range(4095, 0)), STREAM_W'($urandom_range(63, 0)));
      return key;
    endfunction
  endclass

  // One allocation as the tracker hands it over, and its progress
  class alloc_item;
    int id;
    bit fault;
    int index;
    bit ordered;
    bit [SRC_W-1:0] source;
    bit [STREAM_W-1:0] stream;
    bit [RTAG_W-1:0] rtag;
    opcode_e opcode;
    status_e status;
    reason_e reason;
    bit [DCOUNT_W-1:0] dcount;
    bit [EPOCH_W-1:0] epoch;
    int line[MAX_LINES];

    // Fabric outcome of a tag
    status_e final_status;
    reason_e final_reason;
    longint done_due;
    int beats_written;
    bit done;

    // Sending controls
    bit pair_next;
    longint send_cycle;

    // Progress seen at the ports
    bit new_key;
    longint alloc_cycle;
    longint header_cycle;
    int answer_rank;
    bit sent;
    bit answered;
    bit retired;
    int lines_freed;

    function int beats();
      return (!fault && returns_data(opcode)) ? int'(dcount) : 0;
    endfunction

    function string describe();
      return $sformatf(
          "%s %0d (rtag %0d, source 0x%03h, stream %0d, %s)",
          fault ? "fault" : "tag",
          index,
          rtag,
          source,
          stream,
          ordered ? "ordered" : "unordered"
      );
    endfunction
  endclass

  // Reference model of response content and order
  class merger_model;
    alloc_item by_rtag[int];
    alloc_item pending[int][$];
    flit_t line_data[int];
    int answered;
    int live_keys;

    function void add(alloc_item item);
      by_rtag[int'(item.rtag)] = item;
      if (item.ordered) begin
        int key;
        key = key_of(item.source, item.stream);
        if (!pending.exists(key) || pending[key].size() == 0) begin
          live_keys++;
        end
        pending[key].push_back(item);
      end
    endfunction

    function void write_line(int line, flit_t data);
      line_data[line] = data;
    endfunction

    function status_e status_of(alloc_item item);
      return item.fault ? item.status : item.final_status;
    endfunction

    function reason_e reason_of(alloc_item item);
      return item.fault ? item.reason : item.final_reason;
    endfunction

    function rsp_hdr_t header_of(alloc_item item);
      rsp_hdr_t header;
      header = '0;
      header.opcode = item.opcode;
      header.status = status_of(item);
      header.reason = reason_of(item);
      header.dcount = item.dcount;
      header.rtag = item.rtag;
      header.source = item.source;
      header.stream = item.stream;
      return header;
    endfunction

    // Data flits of a response and the line each one frees (-1 for none)
    function void data_of(alloc_item item, ref flit_t flits[$], ref int lines[$]);
      status_e status;
      status = status_of(item);
      if (status == ST_FAULT) begin
        return;
      end
      for (int beat = 0; beat < int'(item.dcount); beat++) begin
        if (status == ST_OK) begin
          flits.push_back(line_data.exists(item.line[beat]) ? line_data[item.line[beat]] : '0);
        end else begin
          flits.push_back('0);
        end
        lines.push_back(item.fault ? -1 : item.line[beat]);
      end
    endfunction

    // Match a response header to its allocation and check content and order
    function string take(rsp_hdr_t header, output alloc_item item);
      int key;
      rsp_hdr_t expected;
      item = null;
      if (!by_rtag.exists(int'(header.rtag))) begin
        return $sformatf("response with unknown rtag %0d", header.rtag);
      end
      item = by_rtag[int'(header.rtag)];
      expected = header_of(item);
      if (!item.fault && !item.done) begin
        return $sformatf("response for %s before its done", item.describe());
      end
      if (header != expected) begin
        return $sformatf("header of %s is %h, expected %h", item.describe(), header[41:0],
                         expected[41:0]);
      end
      by_rtag.delete(int'(header.rtag));
      item.answered = 1'b1;
      answered++;
      if (item.ordered) begin
        key = key_of(item.source, item.stream);
        if (pending[key].size() == 0) begin
          return $sformatf("%s answered but not pending on its key", item.describe());
        end
        if (pending[key][0] != item) begin
          return $sformatf("%s answered ahead of %s", item.describe(), pending[key][0].describe());
        end
        void'(pending[key].pop_front());
        if (pending[key].size() == 0) begin
          live_keys--;
        end
      end
      return "";
    endfunction
  endclass

endpackage
