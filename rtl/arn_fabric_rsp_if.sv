// Fabric R and B beats

interface arn_fabric_rsp_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS)
);

  logic r_valid;
  logic [TagW-1:0] r_tag;
  logic [AXI_DATA_W-1:0] r_data;
  axi_resp_e r_resp;
  logic r_last;

  logic b_valid;
  logic [TagW-1:0] b_tag;
  axi_resp_e b_resp;

  modport source(
      output r_valid,
      output r_tag,
      output r_data,
      output r_resp,
      output r_last,
      output b_valid,
      output b_tag,
      output b_resp
  );
  modport sink(
      input r_valid,
      input r_tag,
      input r_data,
      input r_resp,
      input r_last,
      input b_valid,
      input b_tag,
      input b_resp
  );

endinterface
