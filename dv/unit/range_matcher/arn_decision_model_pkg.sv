// Check pipeline reference model

package arn_decision_model_pkg;
  import arn_pkg::*;

  localparam int unsigned MaxWindowSize = PAGE_W;

  typedef struct {
    req_t req;
    xlat_t xlat;
    bit permit;
    reason_e reason;
    bit region_hit;
    int unsigned region;
  } expect_t;

  // Hold one complete table as software programs it
  class arn_table_image;
    window_t windows[];
    bit translate_enable[NUM_PORTS];
    region_t regions[];
    ident_t idents[NUM_PORTS];

    function new(int unsigned num_regions, int unsigned num_windows);
      windows = new[num_windows];
      foreach (windows[w]) windows[w] = '0;
      regions = new[num_regions];
      foreach (regions[r]) regions[r] = '0;
      foreach (idents[p]) begin
        translate_enable[p] = 0;
        idents[p].source_low = '0;
        idents[p].source_high = '1;
        idents[p].partition_mask = '1;
      end
    endfunction

    function arn_table_image copy();
      arn_table_image image = new(regions.size(), windows.size());
      foreach (windows[w]) image.windows[w] = windows[w];
      foreach (regions[r]) image.regions[r] = regions[r];
      foreach (idents[p]) begin
        image.idents[p] = idents[p];
        image.translate_enable[p] = translate_enable[p];
      end
      return image;
    endfunction
  endclass

  class arn_decision_model;

    // Clamp sizes above 40
    static function int unsigned window_size(window_t window);
      return (window.size > MaxWindowSize) ? MaxWindowSize : int'(window.size);
    endfunction

    // Mark the page bits a window keeps
    static function logic [PAGE_W-1:0] keep_mask(window_t window);
      int unsigned size = window_size(window);
      logic [PAGE_W-1:0] mask = '0;
      for (int unsigned bit_index = 0; bit_index < size; bit_index++) mask[bit_index] = 1'b1;
      return mask;
    endfunction

    // Match one window
    static function bit window_hit(window_t window, req_t req);
      logic [PAGE_W-1:0] keep = keep_mask(window);
      if (!window.enable || window.partition != req.partition) return 0;
      if (((req.start_page ^ window.in_base) & ~keep) != '0) return 0;
      return !(req.straddle && (req.start_page & keep) == keep);
    endfunction

    static function logic [PAGE_W-1:0] translate_page(window_t window, logic [PAGE_W-1:0] page);
      logic [PAGE_W-1:0] keep = keep_mask(window);
      return (window.out_base & ~keep) | (page & keep);
    endfunction

    // Translate through the lowest hitting window
    static function void translate(arn_table_image image, int unsigned port, req_t req,
                                   output req_t translated, output xlat_t xlat);
      translated = req;
      xlat = '0;
      xlat.received_page = req.start_page;
      xlat.enabled = image.translate_enable[port];
      if (!xlat.enabled || req.malformed != RSN_NONE) return;

      foreach (image.windows[w]) begin
        if (window_hit(image.windows[w], req)) begin
          xlat.window_hit = 1'b1;
          xlat.window = WINDOW_IDX_W'(w);
          translated.start_page = translate_page(image.windows[w], req.start_page);
          translated.addr = {translated.start_page, req.addr[PAGE_OFFSET_W-1:0]};
          return;
        end
      end
    endfunction

    // Compare pages as plain integers so that the page after the last one does not wrap
    static function bit page_overlap(region_t region, longint unsigned first,
                                     longint unsigned last);
      for (longint unsigned page = first; page <= last; page++) begin
        if (longint'(region.base_page) <= page && page <= longint'(region.limit_page)) return 1;
      end
      return 0;
    endfunction

    static function bit page_cover(region_t region, longint unsigned first, longint unsigned last);
      return longint'(region.base_page) <= first && last <= longint'(region.limit_page);
    endfunction

    static function bit operation_allowed(region_t region, opcode_e opcode);
      case (opcode)
        OP_READ: return region.perm_read;
        OP_WRITE: return region.perm_write;
        OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE:
        return region.perm_atomic;
        default: return 1'b0;
      endcase
    endfunction

    // Judge the regions on the translated pages, with the levels of the winner pick taken from
    // level_image
    static function void match_regions(arn_table_image image, arn_table_image level_image,
                                       req_t req, inout expect_t result);
      longint unsigned first = req.start_page;
      longint unsigned last = first + (req.straddle ? 1 : 0);
      int winner = -1;

      // Pick the highest level, the first index on a tie
      foreach (image.regions[r]) begin
        region_t region = image.regions[r];
        if (region.enable && page_overlap(
                region, first, last
            ) && req.source >= region.source_low && req.source <= region.source_high &&
                req.partition == region.partition) begin
          if (winner < 0 || level_image.regions[r].priority_level
                > level_image.regions[winner].priority_level) begin
            winner = r;
          end
        end
      end
      if (winner < 0) begin
        result.reason = RSN_NO_MATCH;
        return;
      end

      // Cover, then grant
      result.region_hit = 1;
      result.region = winner;
      if (!page_cover(image.regions[winner], first, last)) begin
        result.reason = RSN_STRADDLE;
      end else if (!operation_allowed(image.regions[winner], req.opcode)) begin
        result.reason = RSN_PERMISSION;
      end else begin
        result.permit = 1;
      end
    endfunction

    // Decide with windows, regions and priority levels from up to three images. The race test
    // uses the split to show that a decision mixing two tables would differ from both.
    static function expect_t decide_split(arn_table_image window_image,
                                          arn_table_image region_image, arn_table_image level_image,
                                          int unsigned port, req_t req);
      expect_t result;
      ident_t  ident = region_image.idents[port];

      result = '{req: req, xlat: '0, permit: 0, reason: RSN_NONE, region_hit: 0, region: 0};
      translate(window_image, port, req, result.req, result.xlat);

      // Keep the reason of a malformed header
      if (req.malformed != RSN_NONE) begin
        result.reason = req.malformed;
        return result;
      end

      // Check the identity on the request as received
      if (req.source < ident.source_low || req.source > ident.source_high) begin
        result.reason = RSN_SOURCE;
        return result;
      end
      if (!ident.partition_mask[req.partition]) begin
        result.reason = RSN_PARTITION;
        return result;
      end

      // Deny a translating port's miss
      if (result.xlat.enabled && !result.xlat.window_hit) begin
        result.reason = RSN_TRANSLATE;
        return result;
      end

      match_regions(region_image, level_image, result.req, result);
      return result;
    endfunction

    static function expect_t decide(arn_table_image image, int unsigned port, req_t req);
      return decide_split(image, image, image, port, req);
    endfunction

    static function bit same(expect_t first, expect_t second);
      return first.req == second.req && first.xlat == second.xlat
          && first.permit == second.permit && first.reason == second.reason
          && first.region_hit == second.region_hit && first.region == second.region;
    endfunction

  endclass

endpackage
