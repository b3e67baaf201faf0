// Completed fabric requests

interface arn_done_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS),
    parameter int unsigned LineIdxW = $clog2(NUM_READ_LINES)
);

  // Tags with their last response
  logic [1:0] valid;
  logic [1:0][TagW-1:0] tag;
  status_e [1:0] status;
  reason_e [1:0] reason;

  // Read data buffer beat
  logic data_valid;
  logic [LineIdxW-1:0] data_line;
  logic [AXI_DATA_W-1:0] data;

  modport source(
      output valid,
      output tag,
      output status,
      output reason,
      output data_valid,
      output data_line,
      output data
  );
  modport sink(
      input valid,
      input tag,
      input status,
      input reason,
      input data_valid,
      input data_line,
      input data
  );

endinterface
