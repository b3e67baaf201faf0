// Register block checker

module arn_regs_checker
  import arn_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic psel,
    input logic penable,
    input logic pwrite,
    input logic [APB_ADDR_W-1:2] paddr_word,
    input logic commit_bit,
    input logic pready,
    input logic pslverr,
    input logic irq,
    input logic log_pop,
    input logic clear_log,
    input logic clear_drops,
    input logic stats_clear,
    input logic rate_read,
    input logic rate_write,
    input logic [3:0] irq_status,
    input logic [3:0] irq_enable
);

  localparam logic [APB_ADDR_W-1:0] CommitAddr = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] LogPopAddr = 16'h0204;
  localparam logic [APB_ADDR_W-1:0] LogClearAddr = 16'h0208;
  localparam logic [APB_ADDR_W-1:0] StatsClearAddr = 16'h0380;
  localparam logic [4:0] RegulatorBlock = 5'b00100;

  logic write_phase;
  logic read_setup;
  logic [APB_ADDR_W-1:0] word_addr;
  logic regulator_window;

  assign write_phase = rst_n && psel && penable && pwrite;
  assign read_setup = psel && !penable && !pwrite;
  assign word_addr = {paddr_word, 2'b00};
  assign regulator_window = word_addr[15:11] == RegulatorBlock;

  // Ready and error
  assert property (@(posedge clk) pready == rst_n)
  else $error("arn_regs: PREADY does not follow reset");

  assert property (@(posedge clk) pslverr |-> write_phase
      && (word_addr == CommitAddr && commit_bit || regulator_window))
  else $error("arn_regs: PSLVERR outside the access phase of a COMMIT or regulator write");

  // Regulator window strobes
  assert property (@(posedge clk) disable iff (!rst_n) rate_read |-> read_setup && regulator_window)
  else $error("arn_regs: regulator read strobe outside the setup phase of a regulator read");

  assert property (@(posedge clk) rate_write |-> write_phase && regulator_window)
  else $error("arn_regs: regulator write strobe outside the access phase of a regulator write");

  assert property (@(posedge clk) disable iff (!rst_n) psel && regulator_window
      |-> rate_read == read_setup && rate_write == write_phase)
  else $error("arn_regs: regulator access without its strobe");

  // Interrupt
  assert property (@(posedge clk) !rst_n |-> !irq)
  else $error("arn_regs: irq high during reset");

  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> irq == $past(
      |(irq_status & irq_enable)
  ))
  else $error("arn_regs: irq does not follow the enabled status of the previous cycle");

  // Logger and statistics strobes
  assert property (@(posedge clk) log_pop |-> write_phase && word_addr == LogPopAddr)
  else $error("arn_regs: pop strobe outside a LOG_POP write");

  assert property (@(posedge clk) clear_log || clear_drops |-> write_phase
      && word_addr == LogClearAddr)
  else $error("arn_regs: log clear strobe outside a LOG_CLEAR write");

  assert property (@(posedge clk) stats_clear |-> write_phase && word_addr == StatsClearAddr)
  else $error("arn_regs: statistics clear strobe outside a STATS_CLEAR write");

  // One-cycle strobes
  assert property (@(posedge clk) log_pop |=> !log_pop)
  else $error("arn_regs: pop strobe longer than one cycle");

  assert property (@(posedge clk) clear_log |=> !clear_log)
  else $error("arn_regs: log clear strobe longer than one cycle");

  assert property (@(posedge clk) clear_drops |=> !clear_drops)
  else $error("arn_regs: drop clear strobe longer than one cycle");

  assert property (@(posedge clk) stats_clear |=> !stats_clear)
  else $error("arn_regs: statistics clear strobe longer than one cycle");

endmodule

bind arn_regs arn_regs_checker checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .psel(apb.psel),
    .penable(apb.penable),
    .pwrite(apb.pwrite),
    .paddr_word(apb.paddr[APB_ADDR_W-1:2]),
    .commit_bit(apb.pwdata[0]),
    .pready(apb.pready),
    .pslverr(apb.pslverr),
    .irq(irq),
    .log_pop(log.pop),
    .clear_log(log.clear_log),
    .clear_drops(log.clear_drops),
    .stats_clear(stats.clear),
    .rate_read(rate_cfg.read),
    .rate_write(rate_cfg.write),
    .irq_status(irq_status),
    .irq_enable(irq_enable)
);
