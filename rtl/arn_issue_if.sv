// Decided requests from the tracker to the AXI5 bridge

interface arn_issue_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS)
);

  // Lane 0 is older than lane 1
  logic [1:0] valid;
  logic [1:0] permit;
  logic [1:0][TagW-1:0] tag;
  req_t [1:0] req;

  // Room for two records in every bridge queue
  logic ready;

  modport source(output valid, output permit, output tag, output req, input ready);
  modport sink(input valid, input permit, input tag, input req, output ready);

endinterface
