// Request transaction

typedef struct {
  bit permit;
  reason_e reason;
  bit region_hit;
  int unsigned region;
  bit translating;
  bit window_hit;
  int unsigned window;
  bit [PAGE_W-1:0] page;
} decision_t;

// Regulator outcome of a request, known from its decision cycle on unless the regulator model
// holds cases that judge it differently (RATE_EITHER)
typedef enum int unsigned {
  RATE_PENDING,
  RATE_UNGOVERNED,
  RATE_ACCEPTED,
  RATE_REFUSED,
  RATE_EITHER
} rate_outcome_e;

typedef struct {
  longint unsigned addr;
  int unsigned beats;
  int unsigned first_flit;
} burst_t;

class arn_tb_request;
  int unsigned port;
  int unsigned seq;
  req_hdr_t hdr;
  line_t data[$];

  // Stimulus timing
  int unsigned data_delay;
  int timing_slack = -1;
  int expected_reason = -1;

  // Link timing as seen at the port
  longint unsigned header_cycle;
  int unsigned slot;
  int unsigned ordinal;
  int unsigned data_flits_sent;
  longint unsigned data_done_cycle;

  // Geometry
  reason_e malformed;
  longint unsigned first_byte;
  longint unsigned last_byte;
  int unsigned lines;
  longint unsigned start_page;
  bit straddle;

  // Decisions by table version, picked by the translation cycle
  longint unsigned xlat_cycle;
  bit xlat_pinned;
  int unsigned version_low;
  int unsigned version_high;
  bit version_open;
  decision_t decisions[int unsigned];
  bit issue_ruled_out;

  // Regulator lookup and check, timed from the credit pulse of the header flit
  rate_outcome_e rate_outcome;
  int regulator = -1;
  bit rate_lane_b;
  bit rate_permit;
  int unsigned rate_version;
  longint unsigned credit_cycle;
  longint unsigned lookup_cycle;
  longint unsigned decision_cycle;
  longint unsigned rate_retire_cycle;

  // Fabric side, with the start page the first AR or AW carried
  burst_t bursts[$];
  bit [PAGE_W-1:0] fabric_page;
  bit [15:0] axi_id;
  int unsigned bursts_issued;
  int unsigned bursts_written;
  int unsigned r_expected;
  int unsigned b_expected;
  int unsigned r_seen;
  int unsigned b_seen;
  axi_resp_e worst_resp;
  line_t read_lines[$];

  // W beats as they left, by burst and beat, checked once the transfers' owner is known
  line_t w_data[$];
  strobe_t w_strobe[$];
  bit w_last[$];
  int unsigned w_burst[$];
  int unsigned w_index[$];
  int unsigned w_checked;

  // Group of the scoreboard's transfer index while outstanding
  longint unsigned transfer_hash;

  // Response
  bit responded;
  rsp_hdr_t response;
  longint unsigned response_cycle;
  longint unsigned response_valid_cycle;
  longint unsigned axi_valid_cycle;
  int unsigned chosen_version;

  function new();
    worst_resp = AXI_OKAY;
  endfunction

  function bit is_read();
    return hdr.opcode == OP_READ;
  endfunction

  function bit uses_aw();
    return hdr.opcode == OP_WRITE || is_atomic(hdr.opcode);
  endfunction

  function bit fabric_done();
    return bursts_issued == bursts.size() && r_seen == r_expected && b_seen == b_expected;
  endfunction

  function bit [17:0] key();
    return {hdr.source, hdr.stream};
  endfunction

  function string describe();
    return $sformatf(
        "port %0d req %0d (op %0d len %0d addr 0x%0h src 0x%0h stream %0d rtag 0x%0h slot %0d hs %0d)",
        port, seq, hdr.opcode, hdr.length, hdr.addr, hdr.source, hdr.stream, hdr.rtag, slot,
        header_cycle);
  endfunction
endclass
