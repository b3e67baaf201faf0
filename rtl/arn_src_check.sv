// Port identity check

module arn_src_check
  import arn_pkg::*;
(
    input ident_t ident,
    input logic [SRC_W-1:0] source,
    input logic [PART_W-1:0] partition,
    output logic source_fail,
    output logic partition_fail
);

  assign source_fail = (source < ident.source_low) || (source > ident.source_high);
  assign partition_fail = !ident.partition_mask[partition];

endmodule
