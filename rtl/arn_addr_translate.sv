// Address translation stage

module arn_addr_translate
  import arn_pkg::*;
#(
    parameter int unsigned PortIndex  = 0,
    parameter int unsigned NumWindows = NUM_WINDOWS
) (
    input logic clk,
    input logic rst_n,
    arn_req_if.sink req_in,
    arn_table_if.lookup table_in,
    arn_epoch_if.compare epoch_count,
    arn_xlat_if.source req_out
);

  localparam int unsigned NumLanes = 2;

  logic [NumLanes-1:0][NumWindows-1:0] hit;
  logic [NumLanes-1:0][NumWindows-1:0] lower_hit;
  logic [NumLanes-1:0][NumWindows-1:0] first_hit;
  logic [NumLanes-1:0][PAGE_W-1:0] selected_base;
  logic [NumLanes-1:0][PAGE_W-1:0] selected_keep;
  logic [NumLanes-1:0][WINDOW_IDX_W-1:0] selected_window;
  logic [NumLanes-1:0][PAGE_W-1:0] translated_page;
  logic [NumLanes-1:0] window_hit;
  req_t [NumLanes-1:0] translated_req;
  xlat_t [NumLanes-1:0] xlat;

  if (NumWindows < 1 || NumWindows > (1 << WINDOW_IDX_W)) begin : g_size_check
    $error("arn_addr_translate: NumWindows outside the window index range");
  end

  // Count under the table epoch
  assign epoch_count.count_valid = req_in.valid;
  assign epoch_count.count_epoch = table_in.epoch;

  for (genvar lane = 0; lane < NumLanes; lane++) begin : g_lane
    req_t request;

    assign request = req_in.req[lane];

    // Compare against every window
    for (genvar w = 0; w < NumWindows; w++) begin : g_window
      logic [PAGE_W-1:0] keep;
      logic page_match;
      logic last_page;

      assign keep = table_in.window_keep[w];
      assign page_match = ((request.start_page ^ table_in.window[w].in_base) & ~keep) == '0;
      assign last_page = &(request.start_page | ~keep);
      assign hit[lane][w] = table_in.window[w].enable
          && request.partition == table_in.window[w].partition && page_match
          && !(request.straddle && last_page);
    end

    // Keep the lowest hit
    always_comb begin
      lower_hit[lane] = hit[lane] << 1;
      for (int span = 1; span < NumWindows; span = span * 2) begin
        lower_hit[lane] = lower_hit[lane] | (lower_hit[lane] << span);
      end
      first_hit[lane] = hit[lane] & ~lower_hit[lane];
    end

    // Select the winning window
    always_comb begin
      selected_base[lane]   = '0;
      selected_keep[lane]   = '0;
      selected_window[lane] = '0;
      for (int w = 0; w < NumWindows; w++) begin
        if (first_hit[lane][w]) begin
          selected_base[lane] |= table_in.window[w].out_base;
          selected_keep[lane] |= table_in.window_keep[w];
          selected_window[lane] |= WINDOW_IDX_W'(w);
        end
      end
    end

    // Replace the upper page bits
    assign translated_page[lane] = (request.start_page & selected_keep[lane])
        | (selected_base[lane] & ~selected_keep[lane]);
    assign window_hit[lane] = table_in.translate_enable[PortIndex]
        && request.malformed == RSN_NONE && (hit[lane] != '0);

    // Rewrite the translated page
    always_comb begin
      translated_req[lane] = request;
      if (window_hit[lane]) begin
        translated_req[lane].start_page = translated_page[lane];
        translated_req[lane].addr[ADDR_W-1:PAGE_OFFSET_W] = translated_page[lane];
      end
      xlat[lane].received_page = request.start_page;
      xlat[lane].enabled = table_in.translate_enable[PortIndex];
      xlat[lane].window_hit = window_hit[lane];
      xlat[lane].window = window_hit[lane] ? selected_window[lane] : '0;
    end
  end

  // Register the translated pair
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      req_out.valid <= '0;
    end else begin
      req_out.valid <= req_in.valid;
    end
  end

  always_ff @(posedge clk) begin
    req_out.req   <= translated_req;
    req_out.xlat  <= xlat;
    req_out.epoch <= table_in.epoch;
  end

endmodule
