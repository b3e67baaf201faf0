// Responses the fabric owes a request

package arn_formal_tracker_pkg;
  import arn_pkg::*;

  localparam int unsigned OwedW = 2;

  typedef logic [OwedW-1:0] owed_t;

  // A straddling READ or WRITE is split into two bursts with one ID
  function automatic owed_t read_bursts(opcode_e opcode, logic straddle);
    return (opcode == OP_READ) ? (straddle ? owed_t'(2) : owed_t'(1))
        : (opcode inside {OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE}) ? owed_t'(1)
        : owed_t'(0);
  endfunction

  function automatic owed_t write_responses(opcode_e opcode, logic straddle);
    return (opcode == OP_WRITE) ? (straddle ? owed_t'(2) : owed_t'(1)) :
        is_atomic(opcode) ? owed_t'(1) : owed_t'(0);
  endfunction

endpackage
