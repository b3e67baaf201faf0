// Decided requests to the bridge

interface arn_issue_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS)
);

  // Older request on lane 0
  logic [1:0] valid;
  logic [1:0] permit;
  logic [1:0][TagW-1:0] tag;
  req_t [1:0] req;

  // Two free records per queue
  logic ready;

  modport source(output valid, output permit, output tag, output req, input ready);
  modport sink(input valid, input permit, input tag, input req, output ready);

endinterface
