// Tracker free list

module arn_tracker_free_list #(
    parameter int unsigned Depth = 16,
    parameter int unsigned Heads = 2,
    parameter int unsigned Frees = 2,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned HeadCountW = $clog2(Heads + 1)
) (
    input logic clk,
    input logic rst_n,

    // Pre-fetched free indices, oldest first
    output logic [HeadCountW-1:0] head_count,
    output logic [Heads-1:0][IndexW-1:0] head_index,
    input logic [HeadCountW-1:0] take_count,

    // Returned indices
    input logic [Frees-1:0] free_valid,
    input logic [Frees-1:0][IndexW-1:0] free_index
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = Depth / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned FillLanes = 2;
  localparam int unsigned FillCountW = $clog2(FillLanes + 1);
  localparam int unsigned PrefetchDepth = 8;
  localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth);
  localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1);
  localparam int unsigned StoreCountW = $clog2(Depth + 1);

  typedef logic [IndexW-1:0] index_t;

  // Never-used indices
  logic [StoreCountW-1:0] fresh_next;
  logic [StoreCountW-1:0] fresh_left;

  // Recycled indices in two banks
  logic [IndexW-1:0] write_ptr;
  logic [IndexW-1:0] read_ptr;
  logic [StoreCountW-1:0] supply_count;
  logic [Banks-1:0] bank_write_enable;
  logic [Banks-1:0][BankAddrW-1:0] bank_write_addr;
  index_t [Banks-1:0] bank_write_data;
  logic [Banks-1:0] bank_read_enable;
  logic [Banks-1:0][BankAddrW-1:0] bank_read_addr;
  index_t [Banks-1:0] bank_read_data;

  // Fills in flight
  logic [FillCountW-1:0] pending_count;
  logic [FillLanes-1:0] pending_fresh;
  index_t [FillLanes-1:0] pending_value;
  logic [FillLanes-1:0] pending_bank;

  // Prefetch ring
  index_t prefetch[PrefetchDepth];
  logic [PrefetchPtrW-1:0] prefetch_read_ptr;
  logic [PrefetchPtrW-1:0] prefetch_write_ptr;
  logic [PrefetchCountW-1:0] prefetch_count;

  logic [FillCountW-1:0] push_count;
  index_t [FillLanes-1:0] push_data;
  logic [FillCountW-1:0] fill_count;
  logic [FillCountW-1:0] fresh_fill;
  logic [FillCountW-1:0] stored_fill;
  logic [PrefetchCountW:0] prefetch_room;
  index_t [FillLanes-1:0] fill_value;

  // Present the heads
  always_comb begin
    head_count = (prefetch_count > PrefetchCountW'(Heads)) ? HeadCountW'(Heads)
                                                            : HeadCountW'(prefetch_count);
    for (int head = 0; head < Heads; head++) begin
      head_index[head] = prefetch[prefetch_read_ptr+PrefetchPtrW'(head)];
    end
  end

  // Compact returned indices
  always_comb begin
    push_count = '0;
    push_data  = '0;
    for (int lane = 0; lane < Frees; lane++) begin
      if (free_valid[lane]) begin
        push_data[push_count[0]] = free_index[lane];
        push_count = push_count + 1'b1;
      end
    end
  end

  // Steer pushes to the banks
  always_comb begin
    bank_write_enable = '0;
    bank_write_addr   = '0;
    bank_write_data   = '0;
    for (int lane = 0; lane < FillLanes; lane++) begin
      logic [IndexW-1:0] position;
      position = write_ptr + IndexW'(lane);
      if (FillCountW'(lane) < push_count) begin
        bank_write_enable[position[0]] = 1'b1;
        bank_write_addr[position[0]]   = BankAddrW'(position >> 1);
        bank_write_data[position[0]]   = push_data[lane];
      end
    end
  end

  // Size the fill from registered counts only. The never-used and stored indices are counted
  // together in supply_count to keep wide adders out of this path.
  always_comb begin
    prefetch_room = (PrefetchCountW + 1)'(PrefetchDepth) - (PrefetchCountW + 1)'(prefetch_count)
        - (PrefetchCountW + 1)'(pending_count);
    fill_count = FillCountW'(FillLanes);
    if (prefetch_room < (PrefetchCountW + 1)'(fill_count)) begin
      fill_count = FillCountW'(prefetch_room);
    end
    if (supply_count < StoreCountW'(fill_count)) begin
      fill_count = FillCountW'(supply_count);
    end
    fresh_fill  = (fresh_left < StoreCountW'(fill_count)) ? FillCountW'(fresh_left) : fill_count;
    stored_fill = fill_count - fresh_fill;
  end

  // Read the stored part
  always_comb begin
    bank_read_enable = '0;
    bank_read_addr   = '0;
    for (int lane = 0; lane < FillLanes; lane++) begin
      logic [IndexW-1:0] position;
      position = read_ptr + IndexW'(lane);
      if (FillCountW'(lane) < stored_fill) begin
        bank_read_enable[position[0]] = 1'b1;
        bank_read_addr[position[0]]   = BankAddrW'(position >> 1);
      end
    end
  end

  // Store recycled indices
  for (genvar bank = 0; bank < Banks; bank++) begin : g_bank
    arn_ram_1r1w #(
        .Width(IndexW),
        .Depth(BankDepth)
    ) free_ram (
        .clk(clk),
        .write_enable(bank_write_enable[bank]),
        .write_addr(bank_write_addr[bank]),
        .write_data(bank_write_data[bank]),
        .read_enable(bank_read_enable[bank]),
        .read_addr(bank_read_addr[bank]),
        .read_data(bank_read_data[bank])
    );
  end

  // Advance counters and pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      fresh_next <= '0;
      fresh_left <= StoreCountW'(Depth);
      write_ptr <= '0;
      read_ptr <= '0;
      supply_count <= StoreCountW'(Depth);
      pending_count <= '0;
      prefetch_read_ptr <= '0;
      prefetch_write_ptr <= '0;
      prefetch_count <= '0;
    end else begin
      fresh_next <= fresh_next + StoreCountW'(fresh_fill);
      fresh_left <= fresh_left - StoreCountW'(fresh_fill);
      write_ptr <= write_ptr + IndexW'(push_count);
      read_ptr <= read_ptr + IndexW'(stored_fill);
      supply_count <= supply_count + StoreCountW'(push_count) - StoreCountW'(fill_count);
      pending_count <= fill_count;
      prefetch_read_ptr <= prefetch_read_ptr + PrefetchPtrW'(take_count);
      prefetch_write_ptr <= prefetch_write_ptr + PrefetchPtrW'(pending_count);
      prefetch_count <= prefetch_count - PrefetchCountW'(take_count)
          + PrefetchCountW'(pending_count);
    end
  end

  // Register fill sources
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FillLanes; lane++) begin
      pending_fresh[lane] <= FillCountW'(lane) < fresh_fill;
      pending_value[lane] <= IndexW'(fresh_next) + IndexW'(lane);
      pending_bank[lane]  <= read_ptr[0] ^ (lane % Banks != 0) ^ fresh_fill[0];
    end
  end

  // Fill the ring
  always_comb begin
    for (int lane = 0; lane < FillLanes; lane++) begin
      fill_value[lane] = pending_fresh[lane] ? pending_value[lane]
                                             : bank_read_data[pending_bank[lane]];
    end
  end

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < FillLanes; lane++) begin
      if (FillCountW'(lane) < pending_count) begin
        prefetch[prefetch_write_ptr+PrefetchPtrW'(lane)] <= fill_value[lane];
      end
    end
  end

endmodule
