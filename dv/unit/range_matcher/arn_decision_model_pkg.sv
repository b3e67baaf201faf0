// Access decision reference model

package arn_decision_model_pkg;
  import arn_pkg::*;

  typedef struct {
    bit permit;
    reason_e reason;
    bit region_hit;
    int unsigned region;
  } expect_t;

  // One complete table, as software programs it
  class arn_table_image;
    region_t regions[];
    ident_t  idents [NUM_PORTS];

    function new(int unsigned num_regions);
      regions = new[num_regions];
      foreach (regions[r]) regions[r] = '0;
      foreach (idents[p]) begin
        idents[p].source_low = '0;
        idents[p].source_high = '1;
        idents[p].partition_mask = '1;
      end
    endfunction

    function arn_table_image copy();
      arn_table_image image = new(regions.size());
      foreach (regions[r]) image.regions[r] = regions[r];
      foreach (idents[p]) image.idents[p] = idents[p];
      return image;
    endfunction
  endclass

  class arn_decision_model;

    // Pages as plain integers, so the page after the last one does not wrap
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

    static function expect_t decide(arn_table_image image, int unsigned port, req_t req);
      expect_t result;
      ident_t ident = image.idents[port];
      longint unsigned first = req.start_page;
      longint unsigned last = first + (req.straddle ? 1 : 0);
      int winner = -1;

      result = '{permit: 0, reason: RSN_NONE, region_hit: 0, region: 0};

      // Malformed headers keep their own reason
      if (req.malformed != RSN_NONE) begin
        result.reason = req.malformed;
        return result;
      end

      // Port identity
      if (req.source < ident.source_low || req.source > ident.source_high) begin
        result.reason = RSN_SOURCE;
        return result;
      end
      if (!ident.partition_mask[req.partition]) begin
        result.reason = RSN_PARTITION;
        return result;
      end

      // Highest priority hit, first index on a tie
      foreach (image.regions[r]) begin
        region_t region = image.regions[r];
        if (region.enable && page_overlap(
                region, first, last
            ) && req.source >= region.source_low && req.source <= region.source_high &&
                req.partition == region.partition) begin
          if (winner < 0 || region.priority_level > image.regions[winner].priority_level) begin
            winner = r;
          end
        end
      end
      if (winner < 0) begin
        result.reason = RSN_NO_MATCH;
        return result;
      end

      result.region_hit = 1;
      result.region = winner;
      if (!page_cover(image.regions[winner], first, last)) begin
        result.reason = RSN_STRADDLE;
      end else if (!operation_allowed(image.regions[winner], req.opcode)) begin
        result.reason = RSN_PERMISSION;
      end else begin
        result.permit = 1;
      end
      return result;
    endfunction

  endclass

endpackage
