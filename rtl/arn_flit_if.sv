// Flit stream

interface arn_flit_if
  import arn_pkg::*;
();

  logic valid;
  logic ready;
  logic [FLIT_W-1:0] flit;

  modport source(output valid, output flit, input ready);
  modport sink(input valid, input flit, output ready);
  modport monitor(input valid, input flit, input ready);

endinterface
