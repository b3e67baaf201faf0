// Translated request pair

interface arn_xlat_if
  import arn_pkg::*;
();

  // Translated requests, lane 0 older
  logic [1:0] valid;
  req_t [1:0] req;
  xlat_t [1:0] xlat;

  // Table epoch of both lanes
  logic [EPOCH_W-1:0] epoch;

  modport source(output valid, output req, output xlat, output epoch);
  modport sink(input valid, input req, input xlat, input epoch);

endinterface
