// Free list contents as the tracker proof counts them

module arn_formal_tracker_list #(
    parameter int unsigned Depth = 4,
    localparam int unsigned IndexW = $clog2(Depth),
    localparam int unsigned BankDepth = Depth / 2,
    localparam int unsigned PrefetchDepth = 8,
    localparam int unsigned PrefetchPtrW = $clog2(PrefetchDepth),
    localparam int unsigned PrefetchCountW = $clog2(PrefetchDepth + 1),
    localparam int unsigned StoreCountW = $clog2(Depth + 1),
    localparam int unsigned FillCountW = 2,
    localparam int unsigned CopyW = 5
) (
    input logic [StoreCountW-1:0] fresh_next,
    input logic [StoreCountW-1:0] fresh_left,
    input logic [IndexW-1:0] write_ptr,
    input logic [IndexW-1:0] read_ptr,
    input logic [StoreCountW-1:0] supply_count,
    input logic [IndexW-1:0] even_bank[BankDepth],
    input logic [IndexW-1:0] odd_bank[BankDepth],
    input logic [FillCountW-1:0] pending_count,
    input logic [1:0][IndexW-1:0] fill_value,
    input logic [IndexW-1:0] prefetch[PrefetchDepth],
    input logic [PrefetchPtrW-1:0] prefetch_read_ptr,
    input logic [PrefetchPtrW-1:0] prefetch_write_ptr,
    input logic [PrefetchCountW-1:0] prefetch_count,

    output logic [CopyW-1:0] free_count,
    output logic [Depth-1:0][CopyW-1:0] copies,
    output logic consistent
);

  logic [StoreCountW:0] stored;
  logic [Depth-1:0][IndexW-1:0] position;
  logic [Depth-1:0][IndexW-1:0] stored_value;
  logic [Depth-1:0] stored_used;
  logic [PrefetchDepth-1:0][IndexW-1:0] prefetch_value;
  logic [PrefetchDepth-1:0] prefetch_used;

  // Line up the stored and prefetched entries, oldest first
  always_comb begin
    stored = (StoreCountW + 1)'(supply_count) - (StoreCountW + 1)'(fresh_left);
    free_count = CopyW'(supply_count) + CopyW'(pending_count) + CopyW'(prefetch_count);
    for (int offset = 0; offset < Depth; offset++) begin
      position[offset] = read_ptr + IndexW'(offset);
      stored_value[offset] = position[offset][0] ? odd_bank[position[offset]>>1]
                                                 : even_bank[position[offset]>>1];
      stored_used[offset] = (StoreCountW + 1)'(offset) < stored;
    end
    for (int offset = 0; offset < PrefetchDepth; offset++) begin
      prefetch_value[offset] = prefetch[prefetch_read_ptr+PrefetchPtrW'(offset)];
      prefetch_used[offset]  = PrefetchCountW'(offset) < prefetch_count;
    end
  end

  // Count the copies of each index, comparing against it rather than indexing by value
  always_comb begin
    for (int index = 0; index < Depth; index++) begin
      copies[index] = CopyW'((StoreCountW + 1)'(index) >= (StoreCountW + 1)'(fresh_next));
      for (int offset = 0; offset < Depth; offset++) begin
        copies[index] = copies[index]
            + CopyW'(stored_used[offset] && stored_value[offset] == IndexW'(index));
      end
      for (int lane = 0; lane < 2; lane++) begin
        copies[index] = copies[index]
            + CopyW'(FillCountW'(lane) < pending_count && fill_value[lane] == IndexW'(index));
      end
      for (int offset = 0; offset < PrefetchDepth; offset++) begin
        copies[index] = copies[index]
            + CopyW'(prefetch_used[offset] && prefetch_value[offset] == IndexW'(index));
      end
    end
  end

  // Keep the pointers and counters in step
  always_comb begin
    consistent = (StoreCountW + 1)'(fresh_next) + (StoreCountW + 1)'(fresh_left)
        == (StoreCountW + 1)'(Depth)
        && fresh_left <= supply_count && stored <= (StoreCountW + 1)'(Depth)
        && write_ptr == read_ptr + IndexW'(stored)
        && (PrefetchCountW + 1)'(prefetch_count) + (PrefetchCountW + 1)'(pending_count)
        <= (PrefetchCountW + 1)'(PrefetchDepth)
        && pending_count <= FillCountW'(2)
        && prefetch_write_ptr == prefetch_read_ptr + PrefetchPtrW'(prefetch_count);
  end

endmodule
