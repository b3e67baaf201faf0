// Check pipeline requests

interface arn_req_if
  import arn_pkg::*;
();

  logic [1:0] valid;
  req_t [1:0] req;

  modport source(output valid, output req);
  modport sink(input valid, input req);

endinterface
