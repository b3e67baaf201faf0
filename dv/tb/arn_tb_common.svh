// Shared testbench types and reporting

typedef bit [FLIT_W-1:0] line_t;
typedef bit [AXI_STRB_W-1:0] strobe_t;

localparam longint unsigned PAGE_BYTES = 4096;
localparam longint unsigned LINE_BYTES = 128;
localparam int unsigned MAX_PRINTED_ERRORS = 40;
localparam bit [31:0] ID_VALUE = 32'h4152_4E01;

// APB register addresses
localparam bit [15:0] REG_ID = 16'h0000;
localparam bit [15:0] REG_PARAMS = 16'h0004;
localparam bit [15:0] REG_IRQ_STATUS = 16'h0010;
localparam bit [15:0] REG_IRQ_ENABLE = 16'h0014;
localparam bit [15:0] REG_COMMIT = 16'h0100;
localparam bit [15:0] REG_TABLE_STATUS = 16'h0104;
localparam bit [15:0] REG_IDENT_BASE = 16'h0400;
localparam bit [15:0] REG_TRANSLATE_OFFSET = 16'h0004;
localparam bit [15:0] REG_WINDOW_BASE = 16'h0800;
localparam bit [15:0] REG_REGION_BASE = 16'h1000;
localparam int unsigned IRQ_COMMIT_DONE = 3;

// Regulators per port, set by the top from its parameter
int unsigned tb_num_regulators = NUM_REGULATORS;

// Virtual interfaces, filled in by the top
virtual arn_tb_link_if link_vifs[NUM_PORTS];
virtual arn_tb_axi_if axi_vifs[NUM_PORTS];
virtual arn_tb_cfg_if cfg_vif;
virtual arn_tb_probe_if probe_vif;

// Check counts
int unsigned checks_passed;
int unsigned checks_failed;

function automatic void report_error(string message);
  checks_failed++;
  if (checks_failed <= MAX_PRINTED_ERRORS)
    $display("[%0d] ERROR: %s", (cfg_vif != null) ? cfg_vif.cycle : 0, message);
  if (checks_failed == MAX_PRINTED_ERRORS) $display("further errors are counted but not printed");
endfunction

function automatic void check(bit condition, string message);
  if (condition) checks_passed++;
  else report_error(message);
endfunction

// Deterministic default memory contents, so reads of unwritten lines carry data
function automatic line_t initial_line(int unsigned port, longint unsigned line_index);
  line_t value;
  longint unsigned state;
  state = (line_index * 64'h9E37_79B9_7F4A_7C15) ^ (longint'(port + 1) << 56);
  for (int w = 0; w < FLIT_W / 64; w++) begin
    state ^= state >> 31;
    state *= 64'hBF58_476D_1CE4_E5B9;
    state ^= state >> 29;
    state += 64'h94D0_49BB_1331_11EB;
    value[w*64+:64] = state;
  end
  return value;
endfunction

function automatic line_t random_line();
  line_t value;
  for (int w = 0; w < FLIT_W / 32; w++) value[w*32+:32] = $urandom;
  return value;
endfunction

function automatic int unsigned random_range(int unsigned low, int unsigned high);
  return low + ($urandom % (high - low + 1));
endfunction

// Draw, here or anywhere in the testbench, only in a statement of its own or in the condition
// of an if, never inside ?:, on the right of && or ||, or in a case expression. Verilator 5.052
// can move, repeat or always make such a draw, and differently with and without coverage,
// which make draws (part of make lint) reports.
function automatic bit chance(int unsigned percent);
  return ($urandom % 100) < percent;
endfunction

// Byte strobe of [first, last] within one line
function automatic strobe_t line_strobe(longint unsigned line_index, longint unsigned first,
                                        longint unsigned last);
  strobe_t strobe = '0;
  longint unsigned base = line_index * LINE_BYTES;
  for (int b = 0; b < AXI_STRB_W; b++) begin
    if (base + b >= first && base + b <= last) strobe[b] = 1'b1;
  end
  return strobe;
endfunction

function automatic line_t strobe_mask(strobe_t strobe);
  line_t mask = '0;
  for (int b = 0; b < AXI_STRB_W; b++) if (strobe[b]) mask[b*8+:8] = 8'hFF;
  return mask;
endfunction

function automatic line_t merge_line(line_t old_value, line_t new_value, strobe_t strobe);
  line_t mask = strobe_mask(strobe);
  return (old_value & ~mask) | (new_value & mask);
endfunction

// AXI5 atomic on one line, size being the outbound size in bytes
function automatic line_t atomic_result(line_t old_line, line_t operand, int unsigned offset,
                                        int unsigned size, opcode_e opcode, amo_e amo);
  line_t result = old_line;
  longint unsigned old_value = 0;
  longint unsigned operand_value = 0;
  longint unsigned new_value;
  longint signed old_signed;
  longint signed operand_signed;
  int unsigned bits = size * 8;
  int unsigned window;
  int unsigned half;
  int unsigned swap_offset;
  bit equal;

  case (opcode)
    OP_ATOMIC_SWAP: begin
      for (int b = 0; b < size; b++) result[(offset+b)*8+:8] = operand[(offset+b)*8+:8];
    end

    // The compare value sits on the addressed half of the window, the swap value on the other
    OP_ATOMIC_COMPARE: begin
      half = size / 2;
      window = offset & ~(size - 1);
      swap_offset = (offset == window) ? window + half : window;
      equal = 1'b1;
      for (int b = 0; b < half; b++)
        if (old_line[(offset+b)*8+:8] != operand[(offset+b)*8+:8]) equal = 1'b0;
      if (equal)
        for (int b = 0; b < half; b++)
          result[(offset+b)*8+:8] = operand[(swap_offset+b)*8+:8];
    end

    default: begin
      for (int b = 0; b < size; b++) begin
        old_value[b*8+:8] = old_line[(offset+b)*8+:8];
        operand_value[b*8+:8] = operand[(offset+b)*8+:8];
      end
      old_signed = longint'(old_value << (64 - bits)) >>> (64 - bits);
      operand_signed = longint'(operand_value << (64 - bits)) >>> (64 - bits);
      case (amo)
        AMO_ADD: new_value = old_value + operand_value;
        AMO_CLR: new_value = old_value & ~operand_value;
        AMO_EOR: new_value = old_value ^ operand_value;
        AMO_SET: new_value = old_value | operand_value;
        AMO_SMAX: new_value = (operand_signed > old_signed) ? operand_value : old_value;
        AMO_SMIN: new_value = (operand_signed < old_signed) ? operand_value : old_value;
        AMO_UMAX: new_value = (operand_value > old_value) ? operand_value : old_value;
        default: new_value = (operand_value < old_value) ? operand_value : old_value;
      endcase
      for (int b = 0; b < size; b++) result[(offset+b)*8+:8] = new_value[b*8+:8];
    end
  endcase
  return result;
endfunction

function automatic int unsigned log2_size(int unsigned size);
  int unsigned result = 0;
  while ((1 << result) < size) result++;
  return result;
endfunction

function automatic int unsigned order_set(bit [SRC_W-1:0] source, bit [STREAM_W-1:0] stream,
                                          int unsigned num_sets);
  bit [11:0] folded;
  folded = {4'b0, source[7:0]} ^ {source[11:8], 4'b0} ^ {4'b0, stream, 2'b0};
  return folded % num_sets;
endfunction
