// Per-tag response state

module arn_tracker_tag_state
  import arn_pkg::*;
#(
    parameter int unsigned NumTags = NUM_TAGS,
    parameter int unsigned NumReadLines = NUM_READ_LINES,
    localparam int unsigned TagW = $clog2(NumTags),
    localparam int unsigned LineIdxW = $clog2(NumReadLines),
    localparam int unsigned RspCountW = 2
) (
    input logic clk,
    input logic rst_n,

    // Allocations of the intake cycle
    input logic [1:0] alloc_valid,
    input logic [1:0][TagW-1:0] alloc_tag,
    input logic [1:0][RspCountW-1:0] alloc_r_bursts,
    input logic [1:0][RspCountW-1:0] alloc_b_count,
    input logic [1:0] alloc_has_lines,
    input logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] alloc_line,

    arn_fabric_rsp_if.sink fabric_rsp,
    arn_done_if.source done
);

  localparam int unsigned Banks = 2;
  localparam int unsigned BankDepth = NumTags / Banks;
  localparam int unsigned BankAddrW = (BankDepth > 1) ? $clog2(BankDepth) : 1;
  localparam int unsigned BeatW = $clog2(MAX_LINES + 1);
  localparam int unsigned LineSetW = MAX_LINES * LineIdxW;

  typedef logic [TagW-1:0] tag_t;
  typedef logic [RspCountW-1:0] rsp_count_t;
  typedef logic [MAX_LINES-1:0][LineIdxW-1:0] line_set_t;

  // Registered allocation writes
  logic [1:0] write_valid;
  tag_t [1:0] write_tag;
  rsp_count_t [1:0] write_r_bursts;
  rsp_count_t [1:0] write_b_count;
  logic [1:0] write_has_lines;
  line_set_t [1:0] write_line;

  // Fixed context and changing state. Neither is reset because allocation writes every field
  // before the tag can see a response.
  rsp_count_t expected_r[NumTags];
  rsp_count_t expected_b[NumTags];
  rsp_count_t received_r[NumTags];
  rsp_count_t received_b[NumTags];
  logic [BeatW-1:0] beat_index[NumTags];
  logic [AXI_RESP_W-1:0] worst[NumTags];

  // Line sets by tag parity
  logic [Banks-1:0] line_write_enable;
  logic [Banks-1:0][BankAddrW-1:0] line_write_addr;
  line_set_t [Banks-1:0] line_write_data;
  logic [Banks-1:0] line_read_enable;
  logic [BankAddrW-1:0] line_read_addr;
  line_set_t [Banks-1:0] line_read_data;

  // Merged response state
  tag_t r_tag;
  tag_t b_tag;
  logic r_same_b;
  logic r_with_b;
  logic b_with_rlast;
  logic [AXI_RESP_W-1:0] r_severity;
  logic [AXI_RESP_W-1:0] b_severity;
  logic [AXI_RESP_W-1:0] r_worst;
  logic [AXI_RESP_W-1:0] b_worst;
  rsp_count_t r_received_r;
  rsp_count_t r_received_b;
  rsp_count_t b_received_r;
  rsp_count_t b_received_b;
  logic r_complete;
  logic b_complete;

  // Data beat stage
  logic data_stage_valid;
  logic data_stage_bank;
  logic [BeatW-1:0] data_stage_beat;
  logic [AXI_DATA_W-1:0] data_stage_data;
  line_set_t data_stage_lines;

  // Rank and map responses
  function automatic logic [AXI_RESP_W-1:0] severity(axi_resp_e resp);
    return (resp == AXI_EXOKAY) ? AXI_OKAY : resp;
  endfunction

  function automatic logic [AXI_RESP_W-1:0] worse(logic [AXI_RESP_W-1:0] left,
                                                  logic [AXI_RESP_W-1:0] right);
    return (left > right) ? left : right;
  endfunction

  function automatic status_e final_status(logic [AXI_RESP_W-1:0] code);
    return (code == AXI_SLVERR || code == AXI_DECERR) ? ST_FABRIC_ERROR : ST_OK;
  endfunction

  function automatic reason_e final_reason(logic [AXI_RESP_W-1:0] code);
    if (code == AXI_DECERR) begin
      return RSN_DECERR;
    end
    if (code == AXI_SLVERR) begin
      return RSN_SLVERR;
    end
    return RSN_NONE;
  endfunction

  // Register allocation writes
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_valid <= '0;
    end else begin
      write_valid <= alloc_valid;
    end
  end

  always_ff @(posedge clk) begin
    write_tag <= alloc_tag;
    write_r_bursts <= alloc_r_bursts;
    write_b_count <= alloc_b_count;
    write_has_lines <= alloc_has_lines;
    write_line <= alloc_line;
  end

  // Merge same-tag R and B
  always_comb begin
    r_tag = fabric_rsp.r_tag;
    b_tag = fabric_rsp.b_tag;
    r_same_b = fabric_rsp.b_valid && (b_tag == r_tag);
    r_with_b = fabric_rsp.r_valid && (r_tag == b_tag);
    b_with_rlast = r_with_b && fabric_rsp.r_last;
    r_severity = severity(fabric_rsp.r_resp);
    b_severity = severity(fabric_rsp.b_resp);

    r_worst = worse(worst[r_tag], r_severity);
    if (r_same_b) begin
      r_worst = worse(r_worst, b_severity);
    end
    b_worst = worse(worst[b_tag], b_severity);
    if (r_with_b) begin
      b_worst = worse(b_worst, r_severity);
    end

    r_received_r = received_r[r_tag] + rsp_count_t'(fabric_rsp.r_last);
    r_received_b = received_b[r_tag] + rsp_count_t'(r_same_b);
    b_received_b = received_b[b_tag] + 1'b1;
    b_received_r = received_r[b_tag] + rsp_count_t'(b_with_rlast);

    // Report a tag completed by R and B together once, on the R side
    r_complete = fabric_rsp.r_valid && fabric_rsp.r_last && (r_received_r == expected_r[r_tag])
        && (r_received_b == expected_b[r_tag]);
    b_complete = fabric_rsp.b_valid && !b_with_rlast && (b_received_b == expected_b[b_tag])
        && (b_received_r == expected_r[b_tag]);
  end

  // Update per-tag state
  always_ff @(posedge clk) begin
    for (int lane = 0; lane < 2; lane++) begin
      if (write_valid[lane]) begin
        expected_r[write_tag[lane]] <= write_r_bursts[lane];
        expected_b[write_tag[lane]] <= write_b_count[lane];
        received_r[write_tag[lane]] <= '0;
        received_b[write_tag[lane]] <= '0;
        beat_index[write_tag[lane]] <= '0;
        worst[write_tag[lane]] <= AXI_OKAY;
      end
    end
    if (fabric_rsp.r_valid) begin
      beat_index[r_tag] <= beat_index[r_tag] + 1'b1;
      worst[r_tag] <= r_worst;
      received_r[r_tag] <= r_received_r;
    end
    if (fabric_rsp.b_valid) begin
      worst[b_tag] <= b_worst;
      received_b[b_tag] <= b_received_b;
    end
  end

  // Write line sets
  always_comb begin
    line_write_enable = '0;
    line_write_addr   = '0;
    line_write_data   = '0;
    for (int lane = 0; lane < 2; lane++) begin
      if (write_valid[lane] && write_has_lines[lane]) begin
        line_write_enable[write_tag[lane][0]] = 1'b1;
        line_write_addr[write_tag[lane][0]]   = BankAddrW'(write_tag[lane] >> 1);
        line_write_data[write_tag[lane][0]]   = write_line[lane];
      end
    end
  end

  // Read line sets per beat
  always_comb begin
    line_read_enable = '0;
    line_read_enable[r_tag[0]] = fabric_rsp.r_valid;
    line_read_addr = BankAddrW'(r_tag >> 1);
  end

  // Store line sets
  for (genvar bank = 0; bank < Banks; bank++) begin : g_line_bank
    arn_ram_1r1w #(
        .Width(LineSetW),
        .Depth(BankDepth)
    ) line_ram (
        .clk(clk),
        .write_enable(line_write_enable[bank]),
        .write_addr(line_write_addr[bank]),
        .write_data(line_write_data[bank]),
        .read_enable(line_read_enable[bank]),
        .read_addr(line_read_addr),
        .read_data(line_read_data[bank])
    );
  end

  // Stage the beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      data_stage_valid <= 1'b0;
    end else begin
      data_stage_valid <= fabric_rsp.r_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (fabric_rsp.r_valid) begin
      data_stage_bank <= r_tag[0];
      data_stage_beat <= beat_index[r_tag];
      data_stage_data <= fabric_rsp.r_data;
    end
  end

  // Write the read buffer
  assign data_stage_lines = line_read_data[data_stage_bank];
  assign done.data_valid = data_stage_valid;
  assign done.data_line = data_stage_lines[data_stage_beat];
  assign done.data = data_stage_data;

  // Report completions with the beat stage, because done must not lead its last data beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      done.valid <= '0;
    end else begin
      done.valid <= {r_complete && b_complete, r_complete || b_complete};
    end
  end

  always_ff @(posedge clk) begin
    done.tag[0] <= r_complete ? r_tag : b_tag;
    done.status[0] <= final_status(r_complete ? r_worst : b_worst);
    done.reason[0] <= final_reason(r_complete ? r_worst : b_worst);
    done.tag[1] <= b_tag;
    done.status[1] <= final_status(b_worst);
    done.reason[1] <= final_reason(b_worst);
  end

endmodule
