// Register access from the APB completer to a unit

interface arn_cfg_if
  import arn_pkg::*;
();

  // Read strobe in the APB setup phase, data in the next cycle
  logic read;
  logic [APB_DATA_W-1:0] rdata;

  // Write strobe in the APB access phase, refused with error
  logic write;
  logic [APB_DATA_W-1:0] wdata;
  logic [APB_STRB_W-1:0] wstrb;
  logic error;

  logic [APB_ADDR_W-1:0] addr;

  modport requester(
      output read,
      output write,
      output addr,
      output wdata,
      output wstrb,
      input rdata,
      input error
  );
  modport completer(
      input read,
      input write,
      input addr,
      input wdata,
      input wstrb,
      output rdata,
      output error
  );

endinterface
