// Region table bank

typedef enum int unsigned {
  TABLE_IDENT,
  TABLE_WINDOW,
  TABLE_REGION
} table_part_e;

class arn_tb_table;
  int unsigned num_regions;
  int unsigned num_windows;
  region_t regions[];
  window_t windows[];
  ident_t idents[NUM_PORTS];
  bit translate_enable[NUM_PORTS];

  function new(int unsigned num_regions, int unsigned num_windows = NUM_WINDOWS);
    this.num_regions = num_regions;
    this.num_windows = num_windows;
    regions = new[num_regions];
    windows = new[num_windows];
    reset();
  endfunction

  function void reset();
    foreach (regions[r]) regions[r] = '0;
    foreach (windows[w]) windows[w] = '0;
    foreach (idents[p]) begin
      idents[p].source_low = '0;
      idents[p].source_high = '1;
      idents[p].partition_mask = '1;
      translate_enable[p] = 1'b0;
    end
  endfunction

  function arn_tb_table copy();
    arn_tb_table other = new(num_regions, num_windows);
    other.regions = regions;
    other.windows = windows;
    other.idents = idents;
    other.translate_enable = translate_enable;
    return other;
  endfunction

  // Locate a shadow register, returns 0 when the address is not a table register
  function bit locate(bit [15:0] addr, output table_part_e part, output int unsigned index,
                      output int unsigned offset);
    part = TABLE_IDENT;
    index = 0;
    offset = 0;
    if (addr[1:0] != 0) return 1'b0;
    if (addr >= REG_IDENT_BASE && addr < REG_IDENT_BASE + 16'h0100) begin
      index = (addr - REG_IDENT_BASE) / 16'h40;
      offset = (addr - REG_IDENT_BASE) % 16'h40;
      return offset <= REG_TRANSLATE_OFFSET || offset >= 16'h20;
    end
    if (addr >= REG_WINDOW_BASE && int'(addr) < int'(REG_WINDOW_BASE) + 32 * num_windows) begin
      part = TABLE_WINDOW;
      index = (addr - REG_WINDOW_BASE) / 16'h20;
      offset = (addr - REG_WINDOW_BASE) % 16'h20;
      return offset < 16'h14;
    end
    if (addr >= REG_REGION_BASE && int'(addr) < int'(REG_REGION_BASE) + 32 * num_regions) begin
      part = TABLE_REGION;
      index = (addr - REG_REGION_BASE) / 16'h20;
      offset = (addr - REG_REGION_BASE) % 16'h20;
      return offset < 16'h18;
    end
    return 1'b0;
  endfunction

  function bit [31:0] read_word(bit [15:0] addr);
    table_part_e part;
    int unsigned index;
    int unsigned offset;
    region_t region;
    window_t window;
    if (!locate(addr, part, index, offset)) return '0;

    // Read an identity word
    if (part == TABLE_IDENT) begin
      if (offset == 0) return {4'b0, idents[index].source_high, 4'b0, idents[index].source_low};
      if (offset == REG_TRANSLATE_OFFSET) return {31'b0, translate_enable[index]};
      return idents[index].partition_mask[(offset-32)/4*32+:32];
    end

    // Read a window word
    if (part == TABLE_WINDOW) begin
      window = windows[index];
      case (offset)
        0: return window.in_base[31:0];
        4: return {24'b0, window.in_base[39:32]};
        8: return window.out_base[31:0];
        12: return {24'b0, window.out_base[39:32]};
        default: return {8'b0, window.partition, 2'b0, window.size, 7'b0, window.enable};
      endcase
    end

    // Read a region word
    region = regions[index];
    case (offset)
      0: return region.base_page[31:0];
      4: return {24'b0, region.base_page[39:32]};
      8: return region.limit_page[31:0];
      12: return {24'b0, region.limit_page[39:32]};
      16: return {4'b0, region.source_high, 4'b0, region.source_low};
      default:
      return {
        8'b0,
        region.partition,
        region.priority_level,
        4'b0,
        region.perm_atomic,
        region.perm_write,
        region.perm_read,
        region.enable
      };
    endcase
  endfunction

  function void write_word(bit [15:0] addr, bit [31:0] data, bit [3:0] strobe);
    table_part_e part;
    int unsigned index;
    int unsigned offset;
    bit [31:0] word;
    if (!locate(addr, part, index, offset)) return;
    word = read_word(addr);
    for (int b = 0; b < 4; b++) if (strobe[b]) word[b*8+:8] = data[b*8+:8];

    // Write an identity word
    if (part == TABLE_IDENT) begin
      if (offset == 0) begin
        idents[index].source_low = word[11:0];
        idents[index].source_high = word[27:16];
      end else if (offset == REG_TRANSLATE_OFFSET) begin
        translate_enable[index] = word[0];
      end else begin
        idents[index].partition_mask[(offset-32)/4*32+:32] = word;
      end
      return;
    end

    // Write a window word
    if (part == TABLE_WINDOW) begin
      case (offset)
        0: windows[index].in_base[31:0] = word;
        4: windows[index].in_base[39:32] = word[7:0];
        8: windows[index].out_base[31:0] = word;
        12: windows[index].out_base[39:32] = word[7:0];
        default: begin
          windows[index].enable = word[0];
          windows[index].size = word[13:8];
          windows[index].partition = word[23:16];
        end
      endcase
      return;
    end

    // Write a region word
    case (offset)
      0: regions[index].base_page[31:0] = word;
      4: regions[index].base_page[39:32] = word[7:0];
      8: regions[index].limit_page[31:0] = word;
      12: regions[index].limit_page[39:32] = word[7:0];
      16: begin
        regions[index].source_low = word[11:0];
        regions[index].source_high = word[27:16];
      end
      default: begin
        regions[index].enable = word[0];
        regions[index].perm_read = word[1];
        regions[index].perm_write = word[2];
        regions[index].perm_atomic = word[3];
        regions[index].priority_level = word[15:8];
        regions[index].partition = word[23:16];
      end
    endcase
  endfunction
endclass
