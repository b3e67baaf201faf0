// Unit register access

interface arn_cfg_if
  import arn_pkg::*;
();

  // Reads are strobed in the APB setup phase, and rdata must be valid in the next cycle.
  logic read;
  logic [APB_DATA_W-1:0] rdata;

  // Access-phase write and refusal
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
