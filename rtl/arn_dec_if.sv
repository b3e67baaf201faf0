// Check pipeline decisions

interface arn_dec_if
  import arn_pkg::*;
();

  logic [1:0] valid;
  dec_t [1:0] dec;

  // Decision queue entries freed
  logic [1:0] release_count;

  modport source(output valid, output dec);
  modport sink(input valid, input dec, output release_count);
  modport credit(input release_count);
  modport monitor(input valid, input dec, input release_count);

endinterface
