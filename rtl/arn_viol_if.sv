// Violation records of one port

interface arn_viol_if
  import arn_pkg::*;
();

  logic [1:0] valid;
  viol_t [1:0] record;

  modport source(output valid, output record);
  modport sink(input valid, input record);

endinterface
