// Resources freed on retire

interface arn_retire_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS),
    parameter int unsigned FaultW = $clog2(NUM_FAULT_SLOTS),
    parameter int unsigned LineIdxW = $clog2(NUM_READ_LINES)
);

  logic [1:0] tag_valid;
  logic [1:0][TagW-1:0] tag;

  logic [1:0] fault_valid;
  logic [1:0][FaultW-1:0] fault;

  logic line_valid;
  logic [LineIdxW-1:0] line;

  modport source(
      output tag_valid,
      output tag,
      output fault_valid,
      output fault,
      output line_valid,
      output line
  );
  modport sink(
      input tag_valid,
      input tag,
      input fault_valid,
      input fault,
      input line_valid,
      input line
  );

endinterface
