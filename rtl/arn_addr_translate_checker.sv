// Address translation checker

module arn_addr_translate_checker
  import arn_pkg::*;
#(
    parameter int unsigned NumWindows = NUM_WINDOWS
) (
    input logic clk,
    input logic rst_n,
    input logic [1:0] req_valid,
    input req_t [1:0] req,
    input window_t [NumWindows-1:0] window,
    input logic [NumWindows-1:0][PAGE_W-1:0] window_keep,
    input logic translate_enable,
    input logic [EPOCH_W-1:0] table_epoch,
    input logic [1:0] count_valid,
    input logic [EPOCH_W-1:0] count_epoch,
    input logic [1:0][NumWindows-1:0] hit,
    input logic [1:0][NumWindows-1:0] first_hit,
    input logic [1:0] out_valid,
    input req_t [1:0] out_req,
    input xlat_t [1:0] out_xlat,
    input logic [EPOCH_W-1:0] out_epoch
);

  logic [NumWindows-1:0][PAGE_W-1:0] low_mask;
  logic [1:0] expect_any;
  logic [1:0][WINDOW_IDX_W-1:0] expect_window;
  logic [1:0][PAGE_W-1:0] expect_page;
  logic [1:0] expect_translate;
  req_t [1:0] expect_req;
  xlat_t [1:0] expect_xlat;
  logic [1:0] held_valid;
  req_t [1:0] held_req;
  xlat_t [1:0] held_xlat;
  logic [EPOCH_W-1:0] held_epoch;

  // Decode the keep masks
  always_comb begin
    for (int w = 0; w < NumWindows; w++) begin
      int unsigned size;
      size = (window[w].size > WINDOW_SIZE_W'(PAGE_W)) ? PAGE_W : int'(window[w].size);
      low_mask[w] = ~({PAGE_W{1'b1}} << size);
    end
  end

  // Find the lowest hitting window
  always_comb begin
    for (int lane = 0; lane < 2; lane++) begin
      expect_any[lane] = 1'b0;
      expect_window[lane] = '0;
      expect_page[lane] = req[lane].start_page;
      for (int w = NumWindows - 1; w >= 0; w--) begin
        logic [PAGE_W-1:0] kept;
        kept = req[lane].start_page & low_mask[w];
        if (window[w].enable && window[w].partition == req[lane].partition
            && (req[lane].start_page & ~low_mask[w]) == (window[w].in_base & ~low_mask[w])
            && !(req[lane].straddle && kept == low_mask[w])) begin
          expect_any[lane] = 1'b1;
          expect_window[lane] = WINDOW_IDX_W'(w);
          expect_page[lane] = (window[w].out_base & ~low_mask[w]) | kept;
        end
      end
      expect_translate[lane] = translate_enable && req[lane].malformed == RSN_NONE
          && expect_any[lane];
      expect_req[lane] = req[lane];
      expect_xlat[lane].received_page = req[lane].start_page;
      expect_xlat[lane].enabled = translate_enable;
      expect_xlat[lane].window_hit = expect_translate[lane];
      expect_xlat[lane].window = '0;
      if (expect_translate[lane]) begin
        expect_req[lane].start_page = expect_page[lane];
        expect_req[lane].addr = {expect_page[lane], req[lane].addr[PAGE_OFFSET_W-1:0]};
        expect_xlat[lane].window = expect_window[lane];
      end
    end
  end

  // Hold the expected output
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      held_valid <= '0;
    end else begin
      held_valid <= req_valid;
    end
  end

  always_ff @(posedge clk) begin
    held_req   <= expect_req;
    held_xlat  <= expect_xlat;
    held_epoch <= table_epoch;
  end

  // Table inputs
  for (genvar w = 0; w < NumWindows; w++) begin : g_window
    assert property (@(posedge clk) disable iff (!rst_n) window_keep[w] == low_mask[w])
    else $error("arn_addr_translate: window %0d keep mask differs from its size", w);
  end

  // Lane order and valid
  assert property (@(posedge clk) disable iff (!rst_n) req_valid[1] |-> req_valid[0])
  else $error("arn_addr_translate: request on lane 1 without lane 0");

  assert property (@(posedge clk) !rst_n |=> out_valid == '0)
  else $error("arn_addr_translate: request valid after a reset cycle");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid == held_valid)
  else $error("arn_addr_translate: output valid is not the last cycle's request");

  // Epoch counting at translation
  assert property (@(posedge clk) disable iff (!rst_n) count_valid == req_valid)
  else $error("arn_addr_translate: count_valid differs from the translated requests");

  assert property (@(posedge clk) disable iff (!rst_n) |count_valid |-> count_epoch == table_epoch)
  else $error("arn_addr_translate: counted epoch differs from the table epoch");

  assert property (@(posedge clk) disable iff (!rst_n) |out_valid |-> out_epoch == held_epoch)
  else $error("arn_addr_translate: carried epoch differs from the translation cycle");

  for (genvar lane = 0; lane < 2; lane++) begin : g_lane
    // Only the lowest hit selected
    assert property (@(posedge clk) disable iff (!rst_n) req_valid[lane] |-> $onehot0(
        first_hit[lane]
    ) && ((first_hit[lane] != '0) == (hit[lane] != '0)))
    else $error("arn_addr_translate: lane %0d selected windows not one-hot", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[lane] |-> (hit[lane] != '0) == expect_any[lane]
        && (!expect_any[lane] || first_hit[lane][expect_window[lane]]))
    else
      $error(
          "arn_addr_translate: lane %0d selected window %0d is not the lowest hit",
          lane,
          expect_window[lane]
      );

    // Translated page and result
    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[lane] |-> out_req[lane] == held_req[lane])
    else
      $error(
          "arn_addr_translate: lane %0d translated page %h, expected %h",
          lane,
          out_req[lane].start_page,
          held_req[lane].start_page
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[lane] |-> out_xlat[lane].received_page == held_xlat[lane].received_page
        && out_xlat[lane].enabled == held_xlat[lane].enabled)
    else $error("arn_addr_translate: lane %0d received page or enable lost", lane);

    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[lane] |-> out_xlat[lane].window_hit == held_xlat[lane].window_hit
        && out_xlat[lane].window == held_xlat[lane].window)
    else
      $error(
          "arn_addr_translate: lane %0d window %b/%0d, expected %b/%0d",
          lane,
          out_xlat[lane].window_hit,
          out_xlat[lane].window,
          held_xlat[lane].window_hit,
          held_xlat[lane].window
      );

    assert property (@(posedge clk) disable iff (!rst_n)
        out_valid[lane] && out_xlat[lane].window_hit |-> out_req[lane].start_page
        == out_req[lane].addr[ADDR_W-1:PAGE_OFFSET_W])
    else $error("arn_addr_translate: lane %0d start page and address disagree", lane);
  end

endmodule

bind arn_addr_translate arn_addr_translate_checker #(
    .NumWindows(NumWindows)
) checker_inst (
    .clk(clk),
    .rst_n(rst_n),
    .req_valid(req_in.valid),
    .req(req_in.req),
    .window(table_in.window),
    .window_keep(table_in.window_keep),
    .translate_enable(table_in.translate_enable[PortIndex]),
    .table_epoch(table_in.epoch),
    .count_valid(epoch_count.count_valid),
    .count_epoch(epoch_count.count_epoch),
    .hit(hit),
    .first_hit(first_hit),
    .out_valid(req_out.valid),
    .out_req(req_out.req),
    .out_xlat(req_out.xlat),
    .out_epoch(req_out.epoch)
);
