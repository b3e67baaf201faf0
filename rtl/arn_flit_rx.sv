// Flit receiver

module arn_flit_rx
  import arn_pkg::*;
#(
    parameter int unsigned RxDepth = RX_DEPTH,
    localparam int unsigned PtrW = (RxDepth > 1) ? $clog2(RxDepth) : 1,
    localparam int unsigned CountW = $clog2(RxDepth + 1)
) (
    input logic clk,
    input logic rst_n,

    arn_flit_if.sink link_rx,
    output logic credit_return,
    arn_flit_if.source header_out,
    arn_flit_if.source data_out
);

  localparam int unsigned MaxDataFlits = SLOTS_PER_FLIT * ((1 << DCOUNT_W) - 1);
  localparam int unsigned DataLeftW = $clog2(MaxDataFlits + 1);

  typedef struct packed {
    logic is_header;
    logic [FLIT_W-1:0] flit;
  } entry_t;

  localparam int unsigned EntryW = $bits(entry_t);

  req_hdr_t [SLOTS_PER_FLIT-1:0] incoming_slot;
  logic [DataLeftW-1:0] declared_data;
  logic [DataLeftW-1:0] data_left;
  logic accept;
  entry_t incoming;

  logic [CountW-1:0] ram_count;
  logic [CountW-1:0] ram_count_next;
  logic ram_empty;
  logic ram_full;
  logic [PtrW-1:0] write_ptr;
  logic [PtrW-1:0] read_ptr;
  logic ram_write;
  logic ram_read;
  entry_t ram_entry;

  logic head_valid;
  logic head_from_ram;
  entry_t bypass_entry;
  entry_t head;
  logic head_pop;
  logic head_open;
  logic bypass;
  logic credit_pending;

  function automatic logic [PtrW-1:0] next_ptr(logic [PtrW-1:0] ptr);
    return (ptr == PtrW'(RxDepth - 1)) ? '0 : ptr + 1'b1;
  endfunction

  // Accept while room remains
  assign link_rx.ready = rst_n && !ram_full;
  assign accept = link_rx.valid && link_rx.ready;

  // Count the declared data flits
  assign incoming_slot = link_rx.flit;

  always_comb begin
    declared_data = '0;
    for (int slot = 0; slot < SLOTS_PER_FLIT; slot++) begin
      if (incoming_slot[slot].opcode != OP_NOP) begin
        declared_data = declared_data + DataLeftW'(incoming_slot[slot].dcount);
      end
    end
  end

  // Frame by data count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_left <= '0;
    end else if (accept) begin
      data_left <= (data_left == '0) ? declared_data : data_left - 1'b1;
    end
  end

  assign incoming = '{is_header: (data_left == '0), flit: link_rx.flit};

  // Both outputs share one head register, so a data flit stalled by the bridge also holds
  // back the header flits behind it.
  assign head = head_from_ram ? ram_entry : bypass_entry;
  assign header_out.valid = head_valid && head.is_header;
  assign data_out.valid = head_valid && !head.is_header;
  assign header_out.flit = head.flit;
  assign data_out.flit = head.flit;

  assign head_pop = (header_out.valid && header_out.ready) || (data_out.valid && data_out.ready);
  assign head_open = !head_valid || head_pop;

  // Refill from buffer or link
  assign ram_read = head_open && !ram_empty;
  assign bypass = head_open && ram_empty && accept;
  assign ram_write = accept && !bypass;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_valid <= 1'b0;
      head_from_ram <= 1'b0;
    end else if (head_open) begin
      head_valid <= ram_read || bypass;
      head_from_ram <= ram_read;
    end
  end

  always_ff @(posedge clk) begin
    if (bypass) begin
      bypass_entry <= incoming;
    end
  end

  // Receive buffer
  always_comb begin
    ram_count_next = ram_count;
    if (ram_write && !ram_read) begin
      ram_count_next = ram_count + 1'b1;
    end else if (ram_read && !ram_write) begin
      ram_count_next = ram_count - 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ram_count <= '0;
      ram_empty <= 1'b1;
      ram_full  <= 1'b0;
      write_ptr <= '0;
      read_ptr  <= '0;
    end else begin
      ram_count <= ram_count_next;
      ram_empty <= (ram_count_next == '0);
      ram_full  <= (ram_count_next == CountW'(RxDepth));
      if (ram_write) begin
        write_ptr <= next_ptr(write_ptr);
      end
      if (ram_read) begin
        read_ptr <= next_ptr(read_ptr);
      end
    end
  end

  // The head must hold on ram_entry while stalled. The flop array holds its read register, and
  // with ARN_ASAP7_MACROS this relies on the register file, whose LIB does not state it.
  arn_ram_1r1w #(
      .Width(EntryW),
      .Depth(RxDepth)
  ) buffer_ram (
      .clk(clk),
      .write_enable(ram_write),
      .write_addr(write_ptr),
      .write_data(incoming),
      .read_enable(ram_read),
      .read_addr(read_ptr),
      .read_data(ram_entry)
  );

  // Credit flits leaving the head. The head register is an entry beyond RxDepth, so the link
  // still never finds the buffer full while it holds a credit.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_pending <= 1'b0;
    end else begin
      credit_pending <= head_pop;
    end
  end

  assign credit_return = rst_n && credit_pending;

endmodule
