// Responses the fabric owes a request

package arn_formal_tracker_pkg;
  import arn_pkg::*;

  localparam int unsigned OwedW = 2;

  typedef logic [OwedW-1:0] owed_t;

  // A straddling READ or WRITE is split into two bursts with one ID
  function automatic owed_t read_bursts(req_t req);
    case (req.opcode)
      OP_READ: return req.straddle ? owed_t'(2) : owed_t'(1);
      OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: return owed_t'(1);
      default: return '0;
    endcase
  endfunction

  function automatic owed_t write_responses(req_t req);
    case (req.opcode)
      OP_WRITE: return req.straddle ? owed_t'(2) : owed_t'(1);
      OP_ATOMIC_STORE, OP_ATOMIC_LOAD, OP_ATOMIC_SWAP, OP_ATOMIC_COMPARE: return owed_t'(1);
      default: return '0;
    endcase
  endfunction

endpackage
