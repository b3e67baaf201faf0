// Order-slot allocations

interface arn_alloc_if
  import arn_pkg::*;
#(
    parameter int unsigned TagW = $clog2(NUM_TAGS),
    parameter int unsigned FaultW = $clog2(NUM_FAULT_SLOTS),
    parameter int unsigned LineIdxW = $clog2(NUM_READ_LINES)
);

  localparam int unsigned IndexW = (TagW > FaultW) ? TagW : FaultW;

  // Older request on lane 0
  logic [1:0] valid;

  // Fault slot or tag index
  logic [1:0] fault;
  logic [1:0][IndexW-1:0] index;

  // Response header fields
  logic [1:0] ordered;
  logic [1:0][SRC_W-1:0] source_id;
  logic [1:0][STREAM_W-1:0] stream;
  logic [1:0][RTAG_W-1:0] rtag;
  opcode_e [1:0] opcode;
  status_e [1:0] status;
  reason_e [1:0] reason;
  logic [1:0][DCOUNT_W-1:0] dcount;
  logic [1:0][EPOCH_W-1:0] epoch;
  regulator_t [1:0] regulator;

  // Read lines in flit order
  logic [1:0][MAX_LINES-1:0][LineIdxW-1:0] line;

  // Room for two allocations
  logic ready;

  modport source(
      output valid,
      output fault,
      output index,
      output ordered,
      output source_id,
      output stream,
      output rtag,
      output opcode,
      output status,
      output reason,
      output dcount,
      output epoch,
      output regulator,
      output line,
      input ready
  );
  modport sink(
      input valid,
      input fault,
      input index,
      input ordered,
      input source_id,
      input stream,
      input rtag,
      input opcode,
      input status,
      input reason,
      input dcount,
      input epoch,
      input regulator,
      input line,
      output ready
  );

endinterface
