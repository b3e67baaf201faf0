// Response link sink

class arn_tb_rsp_sink;
  int unsigned port;
  virtual arn_tb_link_if vif;
  arn_tb_scoreboard sb;
  arn_tb_stats_model stats;

  int unsigned ready_percent = 100;
  bit ready_driven;

  // Header flit being collected
  rsp_hdr_t headers[$];
  line_t data[$];
  int unsigned data_expected;
  longint unsigned header_cycle;
  longint unsigned header_valid_cycle;
  longint unsigned valid_since;
  bit was_valid;

  // Handshake cycle of every response flit while recording
  bit record_flits;
  longint unsigned flit_cycles[$];

  function new(int unsigned port, virtual arn_tb_link_if vif, arn_tb_scoreboard sb);
    this.port = port;
    this.vif = vif;
    this.sb = sb;
  endfunction

  function void clear();
    headers.delete();
    data.delete();
    data_expected = 0;
    was_valid = 1'b0;
  endfunction

  function void deliver();
    line_t flits[$];
    int unsigned next = 0;
    foreach (headers[i]) begin
      flits.delete();
      for (int k = 0; k < headers[i].dcount; k++) flits.push_back(data[next++]);
      sb.on_response(port, headers[i], flits, header_cycle, header_valid_cycle);
    end
    headers.delete();
    data.delete();
  endfunction

  function void take(line_t flit, longint unsigned cycle, longint unsigned first_valid);
    rsp_hdr_t slot;
    bit ended;
    if (data_expected != 0) begin
      data.push_back(flit);
      data_expected--;
      if (data_expected == 0) deliver();
      return;
    end

    // Check slots 0 to n-1 used and the rest all zero
    header_cycle = cycle;
    header_valid_cycle = first_valid;
    ended = 1'b0;
    for (int s = 0; s < SLOTS_PER_FLIT; s++) begin
      slot = flit[s*SLOT_W+:SLOT_W];
      if (slot.opcode == OP_NOP) begin
        check(slot == '0, $sformatf("port %0d: unused response slot %0d is not all zero", port, s));
        ended = 1'b1;
        continue;
      end
      check(!ended, $sformatf("port %0d: response slot %0d used after an empty slot", port, s));
      check(slot.reserved == '0, $sformatf("port %0d: reserved response bits set in slot %0d",
                                           port, s));
      headers.push_back(slot);
      sb.on_response_header(port, slot, cycle);
      data_expected += slot.dcount;
    end
    check(headers.size() != 0, $sformatf("port %0d: response header flit without a response",
                                         port));
    if (stats != null) stats.note_header_flit(port, cycle, headers.size());
    coverage.cg_response_flit.sample(headers.size());
    if (data_expected == 0) deliver();
  endfunction

  task run();
    longint unsigned cycle;
    forever begin
      @(vif.cb);
      cycle = vif.cb.cycle;
      if (vif.cb.rst_n && vif.cb.tx_valid) begin
        if (!ready_driven) coverage.cg_stall.sample(COV_TX);
        if (!was_valid) valid_since = cycle;
        was_valid = 1'b1;
        if (ready_driven) begin
          if (record_flits) flit_cycles.push_back(cycle);
          take(vif.cb.tx_flit, cycle, valid_since);
          was_valid = 1'b0;
        end
      end else begin
        was_valid = 1'b0;
      end
      if (!vif.cb.rst_req) begin
        clear();
        ready_driven = 1'b0;
      end else begin
        ready_driven = chance(ready_percent);
      end
      vif.cb.tx_ready <= ready_driven;
    end
  endtask
endclass
