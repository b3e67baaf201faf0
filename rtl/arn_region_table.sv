// Shared region table

module arn_region_table
  import arn_pkg::*;
#(
    parameter int unsigned NumRegions = NUM_REGIONS,
    parameter int unsigned NumWindows = NUM_WINDOWS,
    parameter int unsigned NumPorts   = NUM_PORTS
) (
    input logic clk,
    input logic rst_n,

    arn_cfg_if.completer cfg,
    arn_table_if.table_side table_out,

    input logic [NumPorts-1:0][NUM_EPOCHS-1:0] epoch_busy,
    output logic commit_accepted,
    output logic commit_drained
);

  localparam int unsigned RegionSelW = (NumRegions > 1) ? $clog2(NumRegions) : 1;
  localparam int unsigned WindowSelW = (NumWindows > 1) ? $clog2(NumWindows) : 1;
  localparam int unsigned PortSelW = (NumPorts > 1) ? $clog2(NumPorts) : 1;

  // Register map
  localparam logic [APB_ADDR_W-1:0] CommitAddr = 16'h0100;
  localparam logic [APB_ADDR_W-1:0] TableStatusAddr = 16'h0104;
  localparam logic [APB_ADDR_W-1:0] IdentBase = 16'h0400;
  localparam int unsigned IdentStrideW = 6;
  localparam logic [APB_ADDR_W-1:0] WindowBase = 16'h0800;
  localparam int unsigned WindowStrideW = 5;
  localparam logic [APB_ADDR_W-1:0] RegionBase = 16'h1000;
  localparam int unsigned RegionStrideW = 5;
  localparam int unsigned WordOffsetW = 2;
  localparam int unsigned RegionWordW = RegionStrideW - WordOffsetW;
  localparam int unsigned WindowWordW = WindowStrideW - WordOffsetW;
  localparam int unsigned IdentWordW = IdentStrideW - WordOffsetW;
  localparam int unsigned MaskWords = NUM_PARTITIONS / APB_DATA_W;
  localparam int unsigned MaskSelW = $clog2(MaskWords);
  localparam int unsigned BusySettleCycles = 2;
  localparam int unsigned SettleW = $clog2(BusySettleCycles + 1);
  localparam int unsigned GroupSize = resolve_group_size(NumRegions);
  localparam int unsigned NumGroups = resolve_groups(NumRegions);
  localparam int unsigned GroupPairs = resolve_group_pairs(NumRegions);

  // Words of one region
  typedef enum logic [RegionWordW-1:0] {
    REGION_BASE_LO  = 3'd0,
    REGION_BASE_HI  = 3'd1,
    REGION_LIMIT_LO = 3'd2,
    REGION_LIMIT_HI = 3'd3,
    REGION_SOURCE   = 3'd4,
    REGION_ATTR     = 3'd5
  } region_word_e;

  // Words of one window
  typedef enum logic [WindowWordW-1:0] {
    WINDOW_IN_BASE_LO  = 3'd0,
    WINDOW_IN_BASE_HI  = 3'd1,
    WINDOW_OUT_BASE_LO = 3'd2,
    WINDOW_OUT_BASE_HI = 3'd3,
    WINDOW_ATTR        = 3'd4
  } window_word_e;

  // Identity words, upper-half masks
  localparam logic [IdentWordW-1:0] IdentSourceWord = 4'd0;
  localparam logic [IdentWordW-1:0] IdentTranslateWord = 4'd1;
  localparam logic [IdentWordW-1:0] IdentMaskWord = 4'(MaskWords);

  // Register word fields
  localparam int unsigned SourceLowLsb = 0;
  localparam int unsigned SourceHighLsb = 16;
  localparam int unsigned EnableBit = 0;
  localparam int unsigned ReadBit = 1;
  localparam int unsigned WriteBit = 2;
  localparam int unsigned AtomicBit = 3;
  localparam int unsigned PriorityLsb = 8;
  localparam int unsigned SizeLsb = 8;
  localparam int unsigned PartitionLsb = 16;
  localparam int unsigned TranslateBit = 0;
  localparam int unsigned PageHighW = PAGE_W - APB_DATA_W;

  typedef struct packed {
    logic [26:0] reserved_high;
    logic pending;
    logic [1:0] reserved_low;
    logic [EPOCH_W-1:0] epoch;
  } status_word_t;

  localparam ident_t IdentReset = '{source_low: '0, source_high: '1, partition_mask: '1};

  region_t [NumRegions-1:0] shadow_region;
  region_t [NumRegions-1:0] active_region;
  window_t [NumWindows-1:0] shadow_window;
  window_t [NumWindows-1:0] active_window;
  logic [NumWindows-1:0][PAGE_W-1:0] active_keep;
  ident_t [NumPorts-1:0] shadow_ident;
  ident_t [NumPorts-1:0] active_ident;
  logic [NumPorts-1:0] shadow_translate;
  logic [NumPorts-1:0] active_translate;
  logic [EPOCH_W-1:0] epoch;
  logic [EPOCH_W-1:0] next_epoch;
  logic [EPOCH_W-1:0] region_epoch;
  logic region_load;
  logic pending;
  logic [SettleW-1:0] settle;
  logic [NumGroups-1:0][GroupPairs-1:0] group_order;

  logic [APB_ADDR_W-1:0] word_addr;
  logic region_block;
  logic [RegionSelW-1:0] region_sel;
  logic [RegionWordW-1:0] region_word_sel;
  logic window_block;
  logic [WindowSelW-1:0] window_sel;
  logic [WindowWordW-1:0] window_word_sel;
  logic ident_block;
  logic [PortSelW-1:0] port_sel;
  logic [IdentWordW-1:0] ident_word_sel;
  logic commit_request;
  logic next_busy;
  logic older_idle;
  logic [APB_DATA_W-1:0] read_value;
  logic [APB_DATA_W-1:0] write_word;
  logic region_write;
  logic window_write;

  function automatic logic [APB_DATA_W-1:0] apply_strobe(
      logic [APB_DATA_W-1:0] current, logic [APB_DATA_W-1:0] data, logic [APB_STRB_W-1:0] strobe);
    logic [APB_DATA_W-1:0] merged;
    for (int b = 0; b < APB_STRB_W; b++) begin
      merged[8*b+:8] = strobe[b] ? data[8*b+:8] : current[8*b+:8];
    end
    return merged;
  endfunction

  function automatic logic [APB_DATA_W-1:0] source_word(logic [SRC_W-1:0] low,
                                                        logic [SRC_W-1:0] high);
    logic [APB_DATA_W-1:0] word;
    word = '0;
    word[SourceLowLsb+:SRC_W] = low;
    word[SourceHighLsb+:SRC_W] = high;
    return word;
  endfunction

  function automatic logic [APB_DATA_W-1:0] region_word(region_t region,
                                                        logic [RegionWordW-1:0] word);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (word)
      REGION_BASE_LO: value = region.base_page[APB_DATA_W-1:0];
      REGION_BASE_HI: value[PageHighW-1:0] = region.base_page[PAGE_W-1:APB_DATA_W];
      REGION_LIMIT_LO: value = region.limit_page[APB_DATA_W-1:0];
      REGION_LIMIT_HI: value[PageHighW-1:0] = region.limit_page[PAGE_W-1:APB_DATA_W];
      REGION_SOURCE: value = source_word(region.source_low, region.source_high);
      REGION_ATTR: begin
        value[EnableBit] = region.enable;
        value[ReadBit] = region.perm_read;
        value[WriteBit] = region.perm_write;
        value[AtomicBit] = region.perm_atomic;
        value[PriorityLsb+:PRIORITY_W] = region.priority_level;
        value[PartitionLsb+:PART_W] = region.partition;
      end
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] window_word(window_t window,
                                                        logic [WindowWordW-1:0] word);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    case (word)
      WINDOW_IN_BASE_LO: value = window.in_base[APB_DATA_W-1:0];
      WINDOW_IN_BASE_HI: value[PageHighW-1:0] = window.in_base[PAGE_W-1:APB_DATA_W];
      WINDOW_OUT_BASE_LO: value = window.out_base[APB_DATA_W-1:0];
      WINDOW_OUT_BASE_HI: value[PageHighW-1:0] = window.out_base[PAGE_W-1:APB_DATA_W];
      WINDOW_ATTR: begin
        value[EnableBit] = window.enable;
        value[SizeLsb+:WINDOW_SIZE_W] = window.size;
        value[PartitionLsb+:PART_W] = window.partition;
      end
      default: ;
    endcase
    return value;
  endfunction

  function automatic logic [APB_DATA_W-1:0] ident_word(ident_t ident, logic translate,
                                                       logic [IdentWordW-1:0] word);
    logic [APB_DATA_W-1:0] value;
    value = '0;
    if (word == IdentSourceWord) begin
      value = source_word(ident.source_low, ident.source_high);
    end else if (word == IdentTranslateWord) begin
      value[TranslateBit] = translate;
    end else if (word >= IdentMaskWord) begin
      value = ident.partition_mask[APB_DATA_W*word[MaskSelW-1:0]+:APB_DATA_W];
    end
    return value;
  endfunction

  function automatic ident_t ident_update(ident_t ident, logic [IdentWordW-1:0] word,
                                          logic [APB_DATA_W-1:0] value);
    ident_t updated;
    updated = ident;
    if (word == IdentSourceWord) begin
      updated.source_low  = value[SourceLowLsb+:SRC_W];
      updated.source_high = value[SourceHighLsb+:SRC_W];
    end else if (word >= IdentMaskWord) begin
      updated.partition_mask[APB_DATA_W*word[MaskSelW-1:0]+:APB_DATA_W] = value;
    end
    return updated;
  endfunction

  // Sizes from 41 to 63 keep every page bit, as 40 does.
  function automatic logic [PAGE_W-1:0] keep_mask(logic [WINDOW_SIZE_W-1:0] size);
    logic [PAGE_W-1:0] mask;
    for (int i = 0; i < PAGE_W; i++) begin
      mask[i] = WINDOW_SIZE_W'(i) < size;
    end
    return mask;
  endfunction

  // Decode the address blocks
  always_comb begin
    word_addr = {cfg.addr[APB_ADDR_W-1:WordOffsetW], WordOffsetW'(0)};
    region_block = (cfg.addr >= RegionBase)
        && (cfg.addr < RegionBase + APB_ADDR_W'(NumRegions << RegionStrideW));
    region_sel = RegionSelW'((cfg.addr - RegionBase) >> RegionStrideW);
    region_word_sel = cfg.addr[WordOffsetW+:RegionWordW];
    window_block = (cfg.addr >= WindowBase)
        && (cfg.addr < WindowBase + APB_ADDR_W'(NumWindows << WindowStrideW));
    window_sel = WindowSelW'((cfg.addr - WindowBase) >> WindowStrideW);
    window_word_sel = cfg.addr[WordOffsetW+:WindowWordW];
    ident_block = (cfg.addr >= IdentBase)
        && (cfg.addr < IdentBase + APB_ADDR_W'(NumPorts << IdentStrideW));
    port_sel = PortSelW'((cfg.addr - IdentBase) >> IdentStrideW);
    ident_word_sel = cfg.addr[WordOffsetW+:IdentWordW];
  end

  // Merge the strobed bytes
  assign write_word   = apply_strobe(read_value, cfg.wdata, cfg.wstrb);
  assign region_write = cfg.write && region_block;
  assign window_write = cfg.write && window_block;

  // Write the shadow regions
  for (genvar r = 0; r < NumRegions; r++) begin : g_shadow_region
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_region[r] <= '0;
      end else if (region_write && region_sel == RegionSelW'(r)) begin
        case (region_word_sel)
          REGION_BASE_LO: shadow_region[r].base_page[APB_DATA_W-1:0] <= write_word;
          REGION_BASE_HI:
          shadow_region[r].base_page[PAGE_W-1:APB_DATA_W] <= write_word[PageHighW-1:0];
          REGION_LIMIT_LO: shadow_region[r].limit_page[APB_DATA_W-1:0] <= write_word;
          REGION_LIMIT_HI:
          shadow_region[r].limit_page[PAGE_W-1:APB_DATA_W] <= write_word[PageHighW-1:0];
          REGION_SOURCE: begin
            shadow_region[r].source_low  <= write_word[SourceLowLsb+:SRC_W];
            shadow_region[r].source_high <= write_word[SourceHighLsb+:SRC_W];
          end
          REGION_ATTR: begin
            shadow_region[r].enable <= write_word[EnableBit];
            shadow_region[r].perm_read <= write_word[ReadBit];
            shadow_region[r].perm_write <= write_word[WriteBit];
            shadow_region[r].perm_atomic <= write_word[AtomicBit];
            shadow_region[r].priority_level <= write_word[PriorityLsb+:PRIORITY_W];
            shadow_region[r].partition <= write_word[PartitionLsb+:PART_W];
          end
          default: ;
        endcase
      end
    end
  end

  // Write the shadow windows
  for (genvar w = 0; w < NumWindows; w++) begin : g_shadow_window
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_window[w] <= '0;
      end else if (window_write && window_sel == WindowSelW'(w)) begin
        case (window_word_sel)
          WINDOW_IN_BASE_LO: shadow_window[w].in_base[APB_DATA_W-1:0] <= write_word;
          WINDOW_IN_BASE_HI:
          shadow_window[w].in_base[PAGE_W-1:APB_DATA_W] <= write_word[PageHighW-1:0];
          WINDOW_OUT_BASE_LO: shadow_window[w].out_base[APB_DATA_W-1:0] <= write_word;
          WINDOW_OUT_BASE_HI:
          shadow_window[w].out_base[PAGE_W-1:APB_DATA_W] <= write_word[PageHighW-1:0];
          WINDOW_ATTR: begin
            shadow_window[w].enable <= write_word[EnableBit];
            shadow_window[w].size <= write_word[SizeLsb+:WINDOW_SIZE_W];
            shadow_window[w].partition <= write_word[PartitionLsb+:PART_W];
          end
          default: ;
        endcase
      end
    end
  end

  // Write the shadow identities
  for (genvar p = 0; p < NumPorts; p++) begin : g_shadow_ident
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        shadow_ident[p] <= IdentReset;
        shadow_translate[p] <= 1'b0;
      end else if (cfg.write && ident_block && port_sel == PortSelW'(p)) begin
        shadow_ident[p] <= ident_update(shadow_ident[p], ident_word_sel, write_word);
        if (ident_word_sel == IdentTranslateWord) begin
          shadow_translate[p] <= write_word[TranslateBit];
        end
      end
    end
  end

  // Accept or refuse a commit
  always_comb begin
    next_epoch = epoch + 1'b1;
    next_busy  = 1'b0;
    older_idle = 1'b1;
    for (int p = 0; p < NumPorts; p++) begin
      next_busy |= epoch_busy[p][next_epoch];
      for (int e = 0; e < NUM_EPOCHS; e++) begin
        if (EPOCH_W'(e) != epoch && epoch_busy[p][e]) begin
          older_idle = 1'b0;
        end
      end
    end
  end

  assign commit_request = cfg.write && word_addr == CommitAddr && cfg.wdata[0];
  assign commit_accepted = commit_request && !next_busy;
  assign cfg.error = commit_request && next_busy;

  // Load the windows, enables and epoch. The keep masks are decoded here from the shadow
  // sizes so that the translation stage compares straight from flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int w = 0; w < NumWindows; w++) begin
        active_window[w] <= '0;
        active_keep[w]   <= '0;
      end
      active_translate <= '0;
      epoch <= '0;
    end else if (commit_accepted) begin
      active_window <= shadow_window;
      for (int w = 0; w < NumWindows; w++) begin
        active_keep[w] <= keep_mask(shadow_window[w].size);
      end
      active_translate <= shadow_translate;
      epoch <= next_epoch;
    end
  end

  // Load the regions and identities one edge later. A request reads its regions one cycle
  // after its windows, and the shadow bank cannot change in between because the next APB
  // transfer needs two more cycles to complete.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_load <= 1'b0;
    end else begin
      region_load <= commit_accepted;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int r = 0; r < NumRegions; r++) begin
        active_region[r] <= '0;
      end
      active_ident <= {NumPorts{IdentReset}};
    end else if (region_load) begin
      active_region <= shadow_region;
      active_ident  <= shadow_ident;
    end
  end

  // Track later copy epochs
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      region_epoch <= '0;
      table_out.stage1_epoch <= '0;
    end else begin
      region_epoch <= epoch;
      table_out.stage1_epoch <= region_epoch;
    end
  end

  // Track the drain of older epochs. A header that reads the old epoch in the access cycle is
  // counted at the end of that cycle and shows in the busy flags from the next one, so the two
  // settle cycles are margin on that path.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending <= 1'b0;
      settle  <= '0;
    end else if (commit_accepted) begin
      pending <= 1'b1;
      settle  <= SettleW'(BusySettleCycles);
    end else if (commit_drained) begin
      pending <= 1'b0;
    end else if (settle != '0) begin
      settle <= settle - 1'b1;
    end
  end

  assign commit_drained = pending && settle == '0 && older_idle;

  // Order pairs, lower wins ties
  for (genvar g = 0; g < NumGroups; g++) begin : g_order
    always_comb begin
      group_order[g] = '0;
      for (int i = 0; i < GroupSize; i++) begin
        for (int j = i + 1; j < GroupSize && g * GroupSize + j < NumRegions; j++) begin
          group_order[g][resolve_pair(i, j, GroupSize)] = active_region[
              g*GroupSize+i].priority_level >= active_region[g*GroupSize+j].priority_level;
        end
      end
    end
  end

  // Register stage-1 order and priorities
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_out.order_stage1 <= '1;
      table_out.priority_stage1 <= '0;
    end else begin
      table_out.order_stage1 <= group_order;
      for (int r = 0; r < NumRegions; r++) begin
        table_out.priority_stage1[r] <= active_region[r].priority_level;
      end
    end
  end

  // Drive the active table
  assign table_out.window = active_window;
  assign table_out.window_keep = active_keep;
  assign table_out.translate_enable = active_translate;
  assign table_out.epoch = epoch;
  assign table_out.region = active_region;
  assign table_out.ident = active_ident;
  assign table_out.region_epoch = region_epoch;

  // Read the shadow bank
  always_comb begin
    status_word_t status_word;
    status_word = '0;
    status_word.epoch = epoch;
    status_word.pending = pending;
    read_value = '0;
    if (region_block) begin
      read_value = region_word(shadow_region[region_sel], region_word_sel);
    end else if (window_block) begin
      read_value = window_word(shadow_window[window_sel], window_word_sel);
    end else if (ident_block) begin
      read_value = ident_word(shadow_ident[port_sel], shadow_translate[port_sel], ident_word_sel);
    end else if (word_addr == TableStatusAddr) begin
      read_value = status_word;
    end
  end

  always_ff @(posedge clk) begin
    if (cfg.read) begin
      cfg.rdata <= read_value;
    end
  end

endmodule
