// Eligible slot lane

module arn_merger_event_lane #(
    parameter  int unsigned SlotW  = 11,
    parameter  int unsigned Depth  = 1024,
    localparam int unsigned PtrW   = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountW = $clog2(Depth + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic [SlotW-1:0] push_slot,
    input logic pop,
    output logic head_valid,
    output logic [SlotW-1:0] head_slot
);

  localparam int unsigned StageDepth = 3;
  localparam int unsigned StageCountW = $clog2(StageDepth + 1);
  localparam int unsigned LevelW = StageCountW + 1;

  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic [CountW-1:0] stored;
  logic read_pending;
  logic [SlotW-1:0] read_data;

  logic stage_push;
  logic [SlotW-1:0] stage_push_data;
  logic stage_empty;

  // Unused full flag
  /* verilator lint_off UNUSEDSIGNAL */
  logic stage_full;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [StageCountW-1:0] stage_count;
  logic [LevelW-1:0] stage_level;

  logic bypass;
  logic store;
  logic fetch;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(Depth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Leave the pop of this cycle out of the stage level, because it arrives late from the pick.
  // The stage holds one extra entry to sustain one pop per cycle.
  assign stage_level = LevelW'(stage_count) + LevelW'(read_pending);

  // Bypass the empty RAM
  assign bypass = push && (stored == '0) && !read_pending && (stage_level < LevelW'(StageDepth));
  assign store = push && !bypass;
  assign fetch = (stored != '0) && (stage_level < LevelW'(StageDepth));

  assign stage_push = bypass || read_pending;
  assign stage_push_data = read_pending ? read_data : push_slot;

  // Advance the pointers
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      stored <= '0;
      read_pending <= 1'b0;
    end else begin
      if (store) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (fetch) begin
        read_ptr <= next_ptr(read_ptr);
      end
      stored <= stored + CountW'(store) - CountW'(fetch);
      read_pending <= fetch;
    end
  end

  // Store the body
  arn_ram_1r1w #(
      .Width(SlotW),
      .Depth(Depth)
  ) body (
      .clk(clk),
      .write_enable(store),
      .write_addr(write_ptr),
      .write_data(push_slot),
      .read_enable(fetch),
      .read_addr(read_ptr),
      .read_data(read_data)
  );

  // Head stage
  arn_fifo #(
      .Width(SlotW),
      .Depth(StageDepth)
  ) stage (
      .clk(clk),
      .rst_n(rst_n),
      .push(stage_push),
      .push_data(stage_push_data),
      .pop(pop),
      .head(head_slot),
      .empty(stage_empty),
      .full(stage_full),
      .count(stage_count)
  );

  assign head_valid = !stage_empty;

endmodule
