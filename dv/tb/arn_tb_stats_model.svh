// Statistics counter reference model

typedef bit [STAT_W-1:0] stat_count_t;
typedef stat_count_t stat_table_t[NUM_PORTS][NUM_STATS];

typedef struct {
  longint unsigned cycle;
  stat_event_t events;
} stat_stamp_t;

typedef struct {
  longint unsigned cycle;
  int unsigned headers;
} header_flit_t;

function automatic int unsigned stat_field(stat_event_t events, int unsigned kind);
  case (kind)
    STAT_ACCEPTED: return events.accepted;
    STAT_PERMITTED: return events.permitted;
    STAT_DENIED: return events.denied;
    STAT_MALFORMED: return events.malformed;
    STAT_FABRIC_ERROR: return events.fabric_error;
    STAT_REFUSED: return events.refused;
    default: return events.responses;
  endcase
endfunction

function automatic string stat_name(int unsigned kind);
  case (kind)
    STAT_ACCEPTED: return "ACCEPTED";
    STAT_PERMITTED: return "PERMITTED";
    STAT_DENIED: return "DENIED";
    STAT_MALFORMED: return "MALFORMED";
    STAT_FABRIC_ERROR: return "FABRIC_ERROR";
    STAT_REFUSED: return "REFUSED";
    default: return "RESPONSES";
  endcase
endfunction

function automatic bit [15:0] stat_address(int unsigned port, int unsigned kind);
  return 16'h0300 + 16'(port * 32 + kind * 4);
endfunction

class arn_tb_stats_model;
  virtual arn_tb_probe_if probe;

  // Nonzero boundary events of each port since reset, with the cycle they were seen in
  stat_stamp_t stamps[NUM_PORTS][$];

  // Access cycles of STATS_CLEAR writes with bit 0 set
  longint unsigned clear_cycles[$];

  longint unsigned cycles_sampled;

  // Response header flits taken on tx_flit and headers left to retire, by port
  header_flit_t header_flits[NUM_PORTS][$];
  int unsigned headers_waiting[NUM_PORTS];

  // Boundary cycles of predicted FABRIC_ERROR events, by port
  longint unsigned fabric_error_cycles[NUM_PORTS][$];

  int unsigned responses_predicted;
  int unsigned fabric_errors_predicted;

  function new(virtual arn_tb_probe_if probe);
    this.probe = probe;
  endfunction

  // Record a response header flit as the sink takes it
  function void note_header_flit(int unsigned port, longint unsigned cycle, int unsigned headers);
    header_flits[port].push_back('{cycle: cycle, headers: headers});
  endfunction

  // Record the cycle a fabric error reaches the boundary, three cycles after the last response
  function void note_fabric_error(int unsigned port, longint unsigned response_cycle);
    fabric_error_cycles[port].push_back(response_cycle + 3);
  endfunction

  // Retire the headers of cycle - 1, at most two and oldest first, giving the RESPONSES count
  // at the boundary in cycle
  function int unsigned responses_due(int unsigned port, longint unsigned cycle);
    int unsigned retired;
    while (header_flits[port].size() != 0 && header_flits[port][0].cycle < cycle)
      headers_waiting[port] += header_flits[port].pop_front().headers;
    retired = (headers_waiting[port] < 2) ? headers_waiting[port] : 2;
    headers_waiting[port] -= retired;
    return retired;
  endfunction

  function int unsigned fabric_errors_due(int unsigned port, longint unsigned cycle);
    int unsigned due = 0;
    while (fabric_error_cycles[port].size() != 0 && fabric_error_cycles[port][0] <= cycle) begin
      if (fabric_error_cycles[port][0] == cycle) due++;
      else report_error($sformatf("port %0d: FABRIC_ERROR event due at cycle %0d was never compared",
                                  port, fabric_error_cycles[port][0]));
      void'(fabric_error_cycles[port].pop_front());
    end
    return due;
  endfunction

  // Compare RESPONSES and FABRIC_ERROR at the boundary with the port-side prediction
  function void check_predicted(int unsigned port, longint unsigned cycle, stat_event_t events);
    int unsigned responses = responses_due(port, cycle);
    int unsigned fabric_errors = fabric_errors_due(port, cycle);
    responses_predicted += responses;
    fabric_errors_predicted += fabric_errors;
    if (responses != 0 || events.responses != 0)
      check(events.responses == responses, $sformatf(
            "port %0d: stat_event RESPONSES %0d at cycle %0d, %0d predicted from tx_flit", port,
            events.responses, cycle, responses));
    if (fabric_errors != 0 || events.fabric_error != 0)
      check(events.fabric_error == fabric_errors, $sformatf(
            "port %0d: stat_event FABRIC_ERROR %0d at cycle %0d, %0d predicted from R and B",
            port, events.fabric_error, cycle, fabric_errors));
  endfunction

  // Nothing predicted may be left once the ports have been idle
  function void final_check();
    foreach (header_flits[p])
      check(header_flits[p].size() == 0 && headers_waiting[p] == 0 &&
            fabric_error_cycles[p].size() == 0, $sformatf(
            "port %0d: %0d response headers and %0d fabric errors predicted but never at the boundary",
            p, headers_waiting[p] + header_flits[p].size(), fabric_error_cycles[p].size()));
    $display("[%0d] statistics boundary: %0d RESPONSES and %0d FABRIC_ERROR events predicted from the ports",
             cfg_vif.cycle, responses_predicted, fabric_errors_predicted);
  endfunction

  function void clear_predictions();
    foreach (header_flits[p]) begin
      header_flits[p].delete();
      headers_waiting[p] = 0;
      fabric_error_cycles[p].delete();
    end
  endfunction

  // Sample the boundary every cycle outside reset
  task run();
    stat_event_t events;
    longint unsigned cycle;
    forever begin
      @(probe.cb);
      if (cfg_vif.cb.rst_n !== 1'b1) begin
        clear_predictions();
        continue;
      end
      cycle = cfg_vif.cb.cycle;
      cycles_sampled++;
      foreach (stamps[p]) begin
        events = probe.cb.stat_event[p];
        check_predicted(p, cycle, events);
        if (events == '0) continue;
        check_cycle(p, cycle, events);
        stamps[p].push_back('{cycle: cycle, events: events});
      end
    end
  endtask

  // Fields of one decision or one response header arrive together
  function void check_cycle(int unsigned port, longint unsigned cycle, stat_event_t events);
    bit in_range = 1'b1;
    for (int kind = 0; kind < NUM_STATS; kind++) if (stat_field(events, kind) > 2) in_range = 1'b0;
    check(in_range, $sformatf("port %0d: stat_event 0x%03h at cycle %0d has a count above 2",
                              port, events, cycle));
    check(events.accepted == events.permitted + events.denied + events.malformed, $sformatf(
          "port %0d: stat_event at cycle %0d has ACCEPTED %0d, PERMITTED %0d, DENIED %0d, MALFORMED %0d",
          port, cycle, events.accepted, events.permitted, events.denied, events.malformed));
  endfunction

  function void reset();
    foreach (stamps[p]) stamps[p].delete();
    clear_cycles.delete();
    clear_predictions();
  endfunction

  // Record a STATS_CLEAR by its access cycle
  function void note_clear(longint unsigned access_cycle);
    clear_cycles.push_back(access_cycle);
  endfunction

  // Value held in cycle k, the events at the boundary from the last clear before k up to k - 2
  function stat_count_t expected_held(int unsigned port, int unsigned kind, longint unsigned cycle);
    longint unsigned first = 0;
    stat_count_t total = 0;
    foreach (clear_cycles[i]) if (clear_cycles[i] < cycle && clear_cycles[i] > first) first = clear_cycles[i];
    foreach (stamps[port][i]) begin
      if (stamps[port][i].cycle < first) continue;
      if (stamps[port][i].cycle + 2 > cycle) break;
      total += stat_field(stamps[port][i].events, kind);
    end
    return total;
  endfunction

  // A read with its setup phase in cycle k returns the value held in cycle k
  function stat_count_t expected_read(int unsigned port, int unsigned kind,
                                      longint unsigned access_cycle);
    return expected_held(port, kind, access_cycle - 1);
  endfunction

  // Whether the counter changes at the end of the cycle (an event two cycles earlier)
  function bit changes_after(int unsigned port, int unsigned kind, longint unsigned cycle);
    foreach (stamps[port][i])
      if (stamps[port][i].cycle + 1 == cycle && stat_field(stamps[port][i].events, kind) != 0)
        return 1'b1;
    return 1'b0;
  endfunction

  function stat_table_t probe_totals();
    stat_table_t totals;
    foreach (totals[p, kind]) totals[p][kind] = 0;
    foreach (stamps[p]) foreach (stamps[p][i])
      for (int kind = 0; kind < NUM_STATS; kind++)
        totals[p][kind] += stat_field(stamps[p][i].events, kind);
    return totals;
  endfunction

  // Counts from the reference model view of every request since reset
  function stat_table_t model_totals(arn_tb_scoreboard sb);
    stat_table_t totals;
    arn_tb_request req;
    decision_t decision;
    rsp_hdr_t expected;
    foreach (totals[p, kind]) totals[p][kind] = 0;
    foreach (sb.history[i]) begin
      req = sb.history[i];
      totals[req.port][STAT_ACCEPTED]++;
      if (!req.responded) continue;
      decision = sb.decision(req, req.chosen_version);
      if (req.malformed != RSN_NONE) totals[req.port][STAT_MALFORMED]++;
      else if (decision.permit) totals[req.port][STAT_PERMITTED]++;
      else totals[req.port][STAT_DENIED]++;
      expected = sb.model.expected_header(req, decision);
      totals[req.port][STAT_RESPONSES]++;
      if (expected.status == ST_FABRIC_ERROR) totals[req.port][STAT_FABRIC_ERROR]++;
    end
    return totals;
  endfunction

  // At idle, the boundary events since reset must add up to the model counts
  function void check_idle(arn_tb_scoreboard sb, string label);
    stat_table_t expected = model_totals(sb);
    stat_table_t seen = probe_totals();
    foreach (expected[p, kind])
      check(seen[p][kind] == expected[p][kind], $sformatf(
            "%s: port %0d boundary %s events total %0d, model counts %0d", label, p,
            stat_name(kind), seen[p][kind], expected[p][kind]));
  endfunction
endclass
