// Violation records of one port

interface arn_viol_if
  import arn_pkg::*;
();

  logic [1:0] valid;
  viol_t [1:0] viol;

  modport source(output valid, output viol);
  modport sink(input valid, input viol);

endinterface
