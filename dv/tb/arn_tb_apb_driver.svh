// APB4 requester

class arn_tb_apb_driver;
  virtual arn_tb_cfg_if vif;
  arn_tb_model model;
  arn_tb_scoreboard sb;
  semaphore lock;

  longint unsigned last_access_cycle;
  bit last_slverr;
  int unsigned commits_refused;

  function new(virtual arn_tb_cfg_if vif, arn_tb_model model, arn_tb_scoreboard sb);
    this.vif = vif;
    this.model = model;
    this.sb = sb;
    lock = new(1);
  endfunction

  function void idle();
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= 1'b0;
    vif.cb.pprot <= '0;
  endfunction

  // Setup phase at the next edge, access phase one cycle later
  task access(bit write, bit [15:0] addr, bit [31:0] wdata, bit [3:0] strobe,
              output bit [31:0] rdata, output bit slverr);
    bit expected_valid;
    bit [31:0] expected;
    lock.get();
    @(vif.cb);
    vif.cb.psel <= 1'b1;
    vif.cb.penable <= 1'b0;
    vif.cb.pwrite <= write;
    vif.cb.paddr <= addr;
    vif.cb.pwdata <= wdata;
    vif.cb.pstrb <= strobe;
    vif.cb.pprot <= '0;
    @(vif.cb);
    vif.cb.penable <= 1'b1;
    @(vif.cb);
    while (!vif.cb.pready) @(vif.cb);
    rdata = vif.cb.prdata;
    slverr = vif.cb.pslverr;
    last_access_cycle = vif.cb.cycle;
    last_slverr = slverr;
    vif.cb.psel <= 1'b0;
    vif.cb.penable <= 1'b0;
    coverage.on_apb(write, addr, write ? wdata : rdata, vif.cb.irq);

    // Model side effects at the end of the access cycle
    if (write) begin
      if (addr == REG_COMMIT && wdata[0]) begin
        if (slverr) commits_refused++;
        else begin
          model.commit(last_access_cycle);
          sb.on_commit();
        end
        coverage.on_commit(!slverr, model.latest_version() % NUM_EPOCHS, busiest_port());
      end else begin
        if (!is_regulator_address(addr & 16'hFFFC))
          check(!slverr, $sformatf("PSLVERR on a write to 0x%04h", addr));
        model.register_write(addr, wdata, strobe);
      end
    end else begin
      check(!slverr, $sformatf("PSLVERR on a read of 0x%04h", addr));
      expected_valid = model.expected_read(addr, expected);
      if (expected_valid)
        check(rdata == expected, $sformatf("read of 0x%04h returned 0x%08h, expected 0x%08h",
                                           addr, rdata, expected));
      if (addr == REG_TABLE_STATUS)
        check(rdata[1:0] == model.latest_version() % NUM_EPOCHS, $sformatf(
              "TABLE_STATUS epoch %0d, expected %0d", rdata[1:0],
              model.latest_version() % NUM_EPOCHS));
      if (addr == REG_IRQ_STATUS && rdata[IRQ_COMMIT_DONE]) sb.on_commit_done_seen(last_access_cycle);
    end
    lock.put();
  endtask

  function int unsigned busiest_port();
    int unsigned busiest = 0;
    foreach (sb.outstanding[p]) if (sb.outstanding[p] > busiest) busiest = sb.outstanding[p];
    return busiest;
  endfunction

  task write(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe = 4'hF);
    bit [31:0] unused;
    bit slverr;
    access(1'b1, addr, data, strobe, unused, slverr);
  endtask

  task read(bit [15:0] addr, output bit [31:0] data);
    bit slverr;
    access(1'b0, addr, '0, '0, data, slverr);
  endtask

  task write_region(int unsigned index, region_t region);
    bit [15:0] base = REG_REGION_BASE + 16'(index * 32);
    write(base + 16'h00, region.base_page[31:0]);
    write(base + 16'h04, {24'b0, region.base_page[39:32]});
    write(base + 16'h08, region.limit_page[31:0]);
    write(base + 16'h0C, {24'b0, region.limit_page[39:32]});
    write(base + 16'h10, {4'b0, region.source_high, 4'b0, region.source_low});
    write(base + 16'h14, {8'b0, region.partition, region.priority_level, 4'b0, region.perm_atomic,
                          region.perm_write, region.perm_read, region.enable});
  endtask

  task write_window(int unsigned index, window_t window);
    bit [15:0] base = REG_WINDOW_BASE + 16'(index * 32);
    write(base + 16'h00, window.in_base[31:0]);
    write(base + 16'h04, {24'b0, window.in_base[39:32]});
    write(base + 16'h08, window.out_base[31:0]);
    write(base + 16'h0C, {24'b0, window.out_base[39:32]});
    write(base + 16'h10, {8'b0, window.partition, 2'b0, window.size, 7'b0, window.enable});
  endtask

  task write_translate(int unsigned port, bit enable);
    write(REG_IDENT_BASE + 16'(port * 64) + REG_TRANSLATE_OFFSET, {31'b0, enable});
  endtask

  task write_ident(int unsigned port, ident_t ident);
    bit [15:0] base = REG_IDENT_BASE + 16'(port * 64);
    write(base, {4'b0, ident.source_high, 4'b0, ident.source_low});
    for (int k = 0; k < 8; k++) write(base + 16'h20 + 16'(4 * k), ident.partition_mask[k*32+:32]);
  endtask

  // Returns 1 when the COMMIT was accepted
  task commit(output bit accepted);
    bit [31:0] unused;
    bit slverr;
    access(1'b1, REG_COMMIT, 32'h1, 4'hF, unused, slverr);
    accepted = !slverr;
  endtask
endclass
