// =============================================================================
// tnl_l2_home.svh : behavioral L2 home with a MESI directory
// =============================================================================

typedef enum int {
  TXN_CORE_REQUEST,
  TXN_VIRTUAL_READ,
  TXN_VIRTUAL_WRITE,
  TXN_INVALIDATE
} tb_txn_kind_e;

typedef enum int {
  PHASE_QUEUED,
  PHASE_SNOOP,
  PHASE_WAIT_GRANT,
  PHASE_SENDING,
  PHASE_WAIT_ACK,
  PHASE_DONE
} tb_txn_phase_e;

// Grant recorded per line: GrantData on GNT, or Grant on ACK in
typedef enum int {
  GRANT_DATA,
  GRANT_DATALESS
} tb_grant_e;

// Directory state of one cache for one line
typedef enum int {
  DIR_I,
  DIR_S,
  DIR_OWNED
} tb_dir_e;

class tnl_l2_txn;
  tb_txn_kind_e              kind;
  tb_txn_phase_e             phase = PHASE_QUEUED;
  bit                        ack_sent;
  int unsigned               hart;
  int unsigned               port;
  l2_req_op_e                op;
  int unsigned               id;
  logic [LINE_ADDR_BITS-1:0] line;
  longint                    accept_cycle;
  longint                    due_cycle;
  longint                    phase_cycle;
  int unsigned               snoops_open;
  bit                        error;
  bit                        done;
  longint                    grant_cycle;   // last GrantData beat or the Grant
  bit                        ack_overdue;
  bit                        hold_drawn;
  longint                    cross_wait;    // cycles behind another cache's grant without GrantAck
  logic [63:0]               write_mask;
  bit                        use_data;     // write write_data instead of fresh values
  logic [511:0]              write_data;
endclass

class tnl_l2_line;
  tb_dir_e     dir[MAX_HARTS];
  bit          snooped_out[MAX_HARTS];
  bit          other_copy;
  tnl_l2_txn   waiting[$];
  tnl_l2_txn   active;
  bit          hold_grant;
  bit          hold_last_beat;
  bit          error_next_ownership;
  longint      request_cycle = -1;
  longint      grant_last_cycle = -1;
  longint      grant_ack_cycle = -1;
  longint      wback_ack_cycle = -1;
  longint      bus_error_cycle = -1;
  int unsigned request_count;
  l2_req_op_e  request_ops[$];
  tb_grant_e   grant_ops[$];

  function bit held_by_any();
    foreach (dir[port]) if (dir[port] != DIR_I) return 1'b1;
    return 1'b0;
  endfunction
endclass

class tnl_l2_snoop;
  l2_snp_t     message;
  int unsigned port;
  tnl_l2_txn   txn;
  int unsigned waited;
endclass

class tnl_gnt_message;
  l2_gnt_t      head;
  logic [511:0] data;
  int unsigned  beats;
  int unsigned  sent;
  longint       ready_cycle;
  tnl_l2_txn    txn;
  int unsigned  io_index;
endclass

class tnl_ack_message;
  l2_ack_in_t  ack;
  longint      ready_cycle;
  tnl_l2_txn   txn;
  int unsigned io_index;
endclass

// RSP message taken off the channel, processed once its line has no GrantAck in transit
class tnl_rsp_message;
  l2_rsp_t      head;
  logic [511:0] data;
endclass

// Grants of some lines withheld until the block has acknowledged grants of
// others, as when another hart holds the first lines unacknowledged while it
// waits for the second ones
class tnl_l2_hold;
  logic [LINE_ADDR_BITS-1:0] held[$];
  logic [LINE_ADDR_BITS-1:0] awaited[$];
  longint                    ack_cycle[longint unsigned];
  longint                    armed_cycle;
  longint                    released_cycle = -1;
  bit                        reported;
  bit                        drawn;

  function bit holds(logic [LINE_ADDR_BITS-1:0] line);
    if (released_cycle >= 0) return 1'b0;
    foreach (held[i]) if (held[i] == line) return 1'b1;
    return 1'b0;
  endfunction

  function bit awaits(logic [LINE_ADDR_BITS-1:0] line);
    foreach (awaited[i]) if (awaited[i] == line) return 1'b1;
    return 1'b0;
  endfunction
endclass

// =============================================================================
// Channels of one cache
// =============================================================================
class tnl_l2_port;
  int unsigned              index;
  virtual tnl_tb_if         vif;
  bit                       in_reset = 1'b1;
  bit                       hold_requests;
  bit                       hold_snoops;

  tnl_l2_txn                request_by_id[int unsigned];
  longint                   victim_by_id[int unsigned];
  tnl_io_access             io_by_id[int unsigned];
  tnl_gnt_message           gnt_queue[$];
  tnl_gnt_message           gnt_presented;
  tnl_ack_message           ack_queue[$];
  tnl_ack_message           ack_presented;
  tnl_l2_txn                ack_transit[$];
  longint                   ack_transit_due[$];
  tnl_rsp_message           rsp_held[$];
  longint                   last_request[longint unsigned];
  logic [PA_BITS-1:0]       io_errors_expected[$];
  tnl_l2_snoop              snoop_queue[$];
  tnl_l2_snoop              snoop_presented;
  tnl_l2_snoop              snoop_inflight[$];
  logic [SNOOP_ID_BITS-1:0] next_snoop_id;
  bit                       rsp_middle;
  l2_rsp_t                  rsp_first;
  int unsigned              bus_errors_expected[longint unsigned];
  int unsigned              bus_errors_delivered[longint unsigned];

  function new(int unsigned index);
    this.index = index;
  endfunction

  function void clear();
    request_by_id.delete();
    victim_by_id.delete();
    io_by_id.delete();
    gnt_queue.delete();
    gnt_presented = null;
    ack_queue.delete();
    ack_presented = null;
    ack_transit.delete();
    ack_transit_due.delete();
    rsp_held.delete();
    last_request.delete();
    io_errors_expected.delete();
    snoop_queue.delete();
    snoop_presented = null;
    snoop_inflight.delete();
    rsp_middle = 1'b0;
    bus_errors_expected.delete();
    bus_errors_delivered.delete();
  endfunction

  function bit quiet();
    if (request_by_id.size() != 0 || victim_by_id.size() != 0 || io_by_id.size() != 0) return 1'b0;
    if (gnt_queue.size() != 0 || ack_queue.size() != 0 || ack_transit.size() != 0 || rsp_held.size() != 0) return 1'b0;
    return snoop_queue.size() == 0 && snoop_presented == null && snoop_inflight.size() == 0;
  endfunction
endclass

// =============================================================================
// Home
// =============================================================================
class tnl_l2_home;

  tnl_tb_cfg        cfg;
  tnl_ref_model     ref_model;
  tnl_l2_memory     memory;
  tnl_io_device     device;
  int unsigned      ports;
  tnl_l2_port       port[MAX_HARTS];

  tnl_l2_line       lines[longint unsigned];
  longint unsigned  busy_lines[$];
  logic [LINE_ADDR_BITS-1:0] shared_lines[$];
  bit               hold_requests;
  int unsigned      wback_delay;
  int               wback_latency = -1;   // fixed WbAck latency, or drawn like a grant
  int               wback_latency_max = -1;   // above wback_latency, WbAck drawn from the range between
  tnl_l2_hold       grant_holds[$];
  bit               holds_released;

  // Grants withheld at random
  int unsigned      drawn_holds;
  int unsigned      drawn_awaited;
  int unsigned      drawn_awaited_in_set;
  int unsigned      drawn_ended;
  longint           drawn_longest;
  int unsigned      drawn_set_peak;

  // Lines whose requests start in a given order of caches
  int unsigned      service_order[longint unsigned][$];
  longint           order_since[longint unsigned];
  int unsigned      order_limit = 2000;
  int unsigned      orders_kept;
  int unsigned      orders_lapsed;

  // Requests behind another cache's grant that has no GrantAck yet,
  // [holder][waiter] in this cycle
  bit               waits_on[MAX_HARTS][MAX_HARTS];
  longint           cross_wait_max;
  string            cross_wait_where = "none";

  // Statistics
  int unsigned      fills;
  int unsigned      grant_errors;
  int unsigned      wback_acks;
  int unsigned      snoops;
  int unsigned      writebacks;
  int unsigned      evicts;
  int unsigned      virtual_writes;
  int unsigned      requests;
  int unsigned      snoop_data_answers;
  int unsigned      snoop_wait_max;
  int unsigned      snooped_victims;
  int unsigned      held_rsp_messages;
  longint           ack_to_victim_min = -1;   // fewest cycles from a GrantAck to a victim message of its line
  int unsigned      requests_after_wback;     // requests within 8 cycles of the WbAck of their line

  // GrantAck delay after the last beat or Grant, over the whole run
  longint           ack_delay_max;
  longint           ack_delay_sum;
  int unsigned      ack_delay_count;

  // MSHR reuse on cacheable requests: REQ to first beat, last beat to GrantAck,
  // GrantAck to the next REQ with the same id
  longint           first_beat_sum;
  longint           install_sum;
  longint           reuse_gap_sum;
  int unsigned      first_beat_count;
  int unsigned      install_count;
  int unsigned      reuse_gap_count;
  longint           last_ack_by_id[int unsigned];

  // Finer split of the reuse gap from MSHR events: GrantAck to free, free to
  // allocation, and allocation to REQ for load lines and store lines
  longint           ack_free_sum;
  longint           free_alloc_sum;
  longint           alloc_req_sum[2];
  int unsigned      ack_free_count;
  int unsigned      free_alloc_count;
  int unsigned      alloc_req_count[2];
  longint           free_by_id[int unsigned];
  longint           alloc_by_id[int unsigned];
  bit               alloc_store_by_id[int unsigned];
  bit               acked_by_id[int unsigned];
  bit               freed_by_id[int unsigned];

  function new(tnl_tb_cfg cfg, tnl_ref_model ref_model, int unsigned ports = 1);
    if (ports == 0 || ports > MAX_HARTS) $fatal(1, "tnl_l2_home: %0d ports, the home serves 1 to %0d", ports, MAX_HARTS);
    this.cfg       = cfg;
    this.ref_model = ref_model;
    this.ports     = ports;
    memory = new();
    device = new();
    for (int p = 0; p < int'(ports); p++) port[p] = new(p);
  endfunction

  function void connect(int unsigned index, virtual tnl_tb_if vif);
    port[index].vif = vif;
  endfunction

  function tnl_l2_line line_state(logic [LINE_ADDR_BITS-1:0] line);
    longint unsigned key = longint'(line);
    if (!lines.exists(key)) lines[key] = new();
    return lines[key];
  endfunction

  function int unsigned latency();
    return rand_range(cfg.l2_latency_min, cfg.l2_latency_max);
  endfunction

  function int unsigned wback_cycles();
    if (wback_latency < 0) return latency();
    if (wback_latency_max > wback_latency) return rand_range(wback_latency, wback_latency_max);
    return wback_latency;
  endfunction

  function void mark_busy(logic [LINE_ADDR_BITS-1:0] line);
    foreach (busy_lines[i]) if (busy_lines[i] == longint'(line)) return;
    busy_lines.push_back(longint'(line));
  endfunction

  function string where(int unsigned index);
    return (ports > 1) ? $sformatf(" (cache %0d)", index) : "";
  endfunction

  // ===========================================================================
  // Grants held for GrantAcks of other lines
  // ===========================================================================
  function tnl_l2_hold hold_grants(logic [LINE_ADDR_BITS-1:0] held[$], logic [LINE_ADDR_BITS-1:0] awaited[$]);
    tnl_l2_hold hold = new();
    hold.held        = held;
    hold.awaited     = awaited;
    hold.armed_cycle = cycle;
    grant_holds.push_back(hold);
    return hold;
  endfunction

  function bit grant_withheld(logic [LINE_ADDR_BITS-1:0] line);
    foreach (grant_holds[i]) if (grant_holds[i].holds(line)) return 1'b1;
    return 1'b0;
  endfunction

  function void hold_acked(logic [LINE_ADDR_BITS-1:0] line);
    foreach (grant_holds[i]) begin
      tnl_l2_hold hold = grant_holds[i];
      if (hold.released_cycle >= 0 || !hold.awaits(line) || hold.ack_cycle.exists(longint'(line))) continue;
      hold.ack_cycle[longint'(line)] = cycle;
      if (hold.ack_cycle.size() == hold.awaited.size()) begin
        string text = $sformatf("held grants of %0d lines released, the last awaited GrantAck (line %h) came %0d cycles after the hold began",
                                hold.held.size(), {line, 6'b0}, cycle - hold.armed_cycle);
        hold.released_cycle = cycle;
        holds_released      = 1'b1;
        if (hold.drawn) begin
          drawn_ended++;
          if (cycle - hold.armed_cycle > drawn_longest) drawn_longest = cycle - hold.armed_cycle;
          tb_trace(text);
        end else begin
          tb_info(text);
        end
      end
    end
  endfunction

  // A grant falling due is withheld, at held_grant_rate, until the block has
  // acknowledged the grants of 1 to 3 other requests of its cache, lines of
  // its set first. A line whose grant already waits, directly or through other
  // holds, for this line's GrantAck is never awaited, so the waits stay acyclic.
  function void draw_hold(tnl_l2_txn txn);
    tnl_l2_port                bus = port[txn.port];
    logic [LINE_ADDR_BITS-1:0] held[$];
    logic [LINE_ADDR_BITS-1:0] set_lines[$];
    logic [LINE_ADDR_BITS-1:0] other_lines[$];
    logic [LINE_ADDR_BITS-1:0] awaited[$];
    int unsigned               wanted;
    int unsigned               in_set = 0;
    tnl_l2_hold                hold;
    txn.hold_drawn = 1'b1;
    if (cfg.held_grant_rate == 0 || !chance(cfg.held_grant_rate)) return;

    // Candidates
    foreach (bus.request_by_id[id]) begin
      tnl_l2_txn other = bus.request_by_id[id];
      if (other == txn || other.ack_sent || other.line == txn.line || grant_waits_on(other.line, txn.line)) continue;
      if (same_set(other.line, txn.line)) set_lines.push_back(other.line);
      else other_lines.push_back(other.line);
    end
    if (set_lines.size() + other_lines.size() == 0) return;

    // Awaited lines
    wanted = rand_range(1, 3);
    while (awaited.size() < wanted && set_lines.size() + other_lines.size() != 0) begin
      int unsigned pick;
      if (set_lines.size() != 0) begin
        pick = rand_below(set_lines.size());
        awaited.push_back(set_lines[pick]);
        set_lines.delete(pick);
        in_set++;
      end else begin
        pick = rand_below(other_lines.size());
        awaited.push_back(other_lines[pick]);
        other_lines.delete(pick);
      end
    end

    held.push_back(txn.line);
    hold = hold_grants(held, awaited);
    hold.drawn = 1'b1;
    drawn_holds++;
    drawn_awaited        += awaited.size();
    drawn_awaited_in_set += in_set;
    begin
      int unsigned withheld = 0;
      foreach (grant_holds[i]) begin
        if (grant_holds[i].drawn && grant_holds[i].released_cycle < 0 && same_set(grant_holds[i].held[0], txn.line)) withheld++;
      end
      if (withheld > drawn_set_peak) drawn_set_peak = withheld;
    end
    begin
      string text = "";
      foreach (awaited[k]) text = {text, $sformatf(" %h", {awaited[k], 6'b0})};
      tb_trace($sformatf("grant of %s id %0d line %h withheld for the GrantAcks of%s", txn.op.name(), txn.id, {txn.line, 6'b0}, text));
    end
  endfunction

  function bit same_set(logic [LINE_ADDR_BITS-1:0] first, logic [LINE_ADDR_BITS-1:0] second);
    return longint'(first) % cfg.dcache_sets == longint'(second) % cfg.dcache_sets;
  endfunction

  // Whether the grant of line waits, through open holds, for a GrantAck of target
  function bit grant_waits_on(logic [LINE_ADDR_BITS-1:0] line, logic [LINE_ADDR_BITS-1:0] target);
    logic [LINE_ADDR_BITS-1:0] open[$];
    bit                        seen[longint unsigned];
    open.push_back(line);
    while (open.size() != 0) begin
      logic [LINE_ADDR_BITS-1:0] next = open.pop_front();
      if (seen.exists(longint'(next))) continue;
      seen[longint'(next)] = 1'b1;
      foreach (grant_holds[i]) begin
        tnl_l2_hold hold = grant_holds[i];
        if (!hold.holds(next)) continue;
        foreach (hold.awaited[k]) begin
          if (hold.ack_cycle.exists(longint'(hold.awaited[k]))) continue;
          if (hold.awaited[k] == target) return 1'b1;
          open.push_back(hold.awaited[k]);
        end
      end
    end
    return 1'b0;
  endfunction

  function int unsigned drawn_open();
    int unsigned count = 0;
    foreach (grant_holds[i]) if (grant_holds[i].drawn && grant_holds[i].released_cycle < 0) count++;
    return count;
  endfunction

  // Released random holds leave the list, so that the scans of every cycle stay short
  function void prune_holds();
    tnl_l2_hold kept[$];
    if (!holds_released) return;
    holds_released = 1'b0;
    foreach (grant_holds[i]) if (!(grant_holds[i].drawn && grant_holds[i].released_cycle >= 0)) kept.push_back(grant_holds[i]);
    grant_holds = kept;
  endfunction

  function string drawn_report();
    real mean = (drawn_holds != 0) ? real'(drawn_awaited) / drawn_holds : 0.0;
    return $sformatf("%0d grants withheld behind %0.1f GrantAcks on average (%0d of %0d awaited lines in the held line's set), longest hold %0d cycles, %0d holds ended, at most %0d withheld at once in one set of %0d ways",
                     drawn_holds, mean, drawn_awaited_in_set, drawn_awaited, drawn_longest, drawn_ended, drawn_set_peak,
                     cfg.dcache_ways);
  endfunction

  // A held request past its due cycle by more than held_grant_limit fails the
  // run, once per hold
  function void check_holds();
    foreach (grant_holds[i]) begin
      tnl_l2_hold hold = grant_holds[i];
      longint     oldest = -1;
      string      text = "";
      if (hold.released_cycle >= 0 || hold.reported) continue;
      foreach (hold.held[k]) begin
        tnl_l2_txn txn = line_state(hold.held[k]).active;
        if (txn == null || txn.kind != TXN_CORE_REQUEST || txn.phase != PHASE_WAIT_GRANT || cycle < txn.due_cycle) continue;
        if (oldest < 0 || txn.due_cycle < oldest) oldest = txn.due_cycle;
      end
      if (oldest < 0 || cycle - oldest <= cfg.held_grant_limit) continue;
      hold.reported = 1'b1;
      foreach (hold.held[k]) text = {text, "\n    held ", held_status(hold.held[k])};
      foreach (hold.awaited[k]) text = {text, "\n    awaited ", awaited_status(hold, hold.awaited[k])};
      if (hold.drawn) text = {text, set_requests(hold.held[0]), open_holds(hold.held[0])};
      tb_fail($sformatf("grants held for GrantAcks of other lines not released within %0d cycles of their due cycle (hold from cycle %0d)%s",
                        cfg.held_grant_limit, hold.armed_cycle, text));
    end
  endfunction

  function string held_status(logic [LINE_ADDR_BITS-1:0] line);
    tnl_l2_txn txn = line_state(line).active;
    if (txn == null || txn.kind != TXN_CORE_REQUEST) return $sformatf("line %h: no request of the block", {line, 6'b0});
    if (txn.phase != PHASE_WAIT_GRANT) return $sformatf("line %h: %s id %0d REQ in cycle %0d, %s", {line, 6'b0}, txn.op.name(), txn.id,
                                                       txn.accept_cycle, txn.phase.name());
    return $sformatf("line %h: %s id %0d REQ in cycle %0d, grant due in cycle %0d and withheld for %0d cycles", {line, 6'b0},
                     txn.op.name(), txn.id, txn.accept_cycle, txn.due_cycle, cycle - txn.due_cycle);
  endfunction

  function string awaited_status(tnl_l2_hold hold, logic [LINE_ADDR_BITS-1:0] line);
    tnl_l2_line state = line_state(line);
    if (hold.ack_cycle.exists(longint'(line))) return $sformatf("line %h: GrantAck in cycle %0d", {line, 6'b0}, hold.ack_cycle[longint'(line)]);
    if (state.grant_last_cycle >= hold.armed_cycle || (hold.drawn && state.grant_last_cycle >= 0 && state.grant_last_cycle >= state.request_cycle)) begin
      return $sformatf("line %h: last grant beat in cycle %0d, no GrantAck for %0d cycles", {line, 6'b0}, state.grant_last_cycle,
                       cycle - state.grant_last_cycle);
    end
    if (state.request_cycle >= hold.armed_cycle || (hold.drawn && state.request_cycle >= 0)) begin
      return $sformatf("line %h: REQ in cycle %0d, not granted%s", {line, 6'b0}, state.request_cycle,
                       choose(grant_withheld(line), ", its grant withheld", ""));
    end
    return $sformatf("line %h: not requested", {line, 6'b0});
  endfunction

  // Every other open random hold, then the sets of the awaited grants that
  // have been delivered without a GrantAck, for a report
  function string open_holds(logic [LINE_ADDR_BITS-1:0] reported_line);
    string text = "";
    bit    listed[longint unsigned];
    listed[longint'(reported_line) % cfg.dcache_sets] = 1'b1;
    foreach (grant_holds[i]) begin
      tnl_l2_hold hold = grant_holds[i];
      if (!hold.drawn || hold.released_cycle >= 0 || hold.held[0] == reported_line) continue;
      text = {text, $sformatf("\n    open hold from cycle %0d on line %h awaits", hold.armed_cycle, {hold.held[0], 6'b0})};
      foreach (hold.awaited[k]) if (!hold.ack_cycle.exists(longint'(hold.awaited[k]))) text = {text, $sformatf(" %h", {hold.awaited[k], 6'b0})};
    end
    foreach (grant_holds[i]) begin
      tnl_l2_hold hold = grant_holds[i];
      if (!hold.drawn || hold.released_cycle >= 0) continue;
      foreach (hold.awaited[k]) begin
        tnl_l2_txn       txn = line_state(hold.awaited[k]).active;
        longint unsigned set = longint'(hold.awaited[k]) % cfg.dcache_sets;
        if (txn == null || txn.kind != TXN_CORE_REQUEST || txn.phase != PHASE_WAIT_ACK || listed.exists(set)) continue;
        listed[set] = 1'b1;
        text = {text, $sformatf("\n    set %0d, with a delivered grant of line %h:", set, {hold.awaited[k], 6'b0}), set_requests(hold.awaited[k])};
      end
    end
    return text;
  endfunction

  // Requests of the block in the set of a line, oldest first, and the other
  // lines of the set that the directory lists, for a report
  function string set_requests(logic [LINE_ADDR_BITS-1:0] line);
    tnl_l2_txn found[$];
    string     text = "";
    for (int p = 0; p < int'(ports); p++) begin
      foreach (port[p].request_by_id[id]) begin
        tnl_l2_txn txn = port[p].request_by_id[id];
        if (same_set(txn.line, line) && !txn.ack_sent) found.push_back(txn);
      end
    end
    found.sort() with (item.accept_cycle);
    foreach (found[i]) begin
      tnl_l2_txn txn = found[i];
      string     grant;
      if (txn.phase inside {PHASE_QUEUED, PHASE_SNOOP}) grant = txn.phase.name();
      else if (txn.phase == PHASE_WAIT_GRANT) grant = grant_withheld(txn.line) ? "grant withheld" : $sformatf("grant due in cycle %0d", txn.due_cycle);
      else if (txn.phase == PHASE_SENDING) grant = "grant being sent";
      else grant = $sformatf("last grant beat in cycle %0d, no GrantAck", txn.grant_cycle);
      text = {text, $sformatf("\n    set request %s id %0d line %h REQ in cycle %0d, %s%s", txn.op.name(), txn.id, {txn.line, 6'b0},
                             txn.accept_cycle, grant, where(txn.port))};
    end
    foreach (lines[key]) begin
      for (int p = 0; p < int'(ports); p++) begin
        bit in_flight = 1'b0;
        foreach (found[i]) if (found[i].port == p && found[i].line == key[LINE_ADDR_BITS-1:0]) in_flight = 1'b1;
        if (lines[key].dir[p] == DIR_I || in_flight || !same_set(key[LINE_ADDR_BITS-1:0], line)) continue;
        text = {text, $sformatf("\n    set line %h held in %s%s", {key[LINE_ADDR_BITS-1:0], 6'b0},
                               choose(lines[key].dir[p] == DIR_S, "S", "E or M"), where(p))};
      end
    end
    return text;
  endfunction

  // ===========================================================================
  // Service order and waits behind other caches' grants
  // ===========================================================================
  // Requests to one line are serialized in any order. A line given a service
  // order starts the requests of the listed caches first, in that order,
  // waiting up to order_limit cycles for each, then serves the rest as they came.
  function void set_service_order(logic [LINE_ADDR_BITS-1:0] line, int unsigned caches[$]);
    service_order[longint'(line)] = caches;
    order_since[longint'(line)]   = cycle;
  endfunction

  function bit order_pending(logic [LINE_ADDR_BITS-1:0] line);
    return service_order.exists(longint'(line));
  endfunction

  function int next_waiting(longint unsigned key, tnl_l2_line state);
    if (!service_order.exists(key)) return 0;
    foreach (state.waiting[i]) begin
      tnl_l2_txn txn = state.waiting[i];
      if (txn.kind != TXN_CORE_REQUEST || txn.port != service_order[key][0]) continue;
      void'(service_order[key].pop_front());
      order_since[key] = cycle;
      if (service_order[key].size() == 0) begin
        service_order.delete(key);
        orders_kept++;
      end
      return i;
    end
    if (cycle - order_since[key] <= order_limit) return -1;
    tb_info($sformatf("home: no request of cache %0d for line %h within %0d cycles, its service order lapses",
                      service_order[key][0], {key[LINE_ADDR_BITS-1:0], 6'b0}, order_limit));
    service_order.delete(key);
    orders_lapsed++;
    return 0;
  endfunction

  function void note_cross_wait(logic [LINE_ADDR_BITS-1:0] line, tnl_l2_line state);
    tnl_l2_txn holder = state.active;
    if (holder == null || holder.kind != TXN_CORE_REQUEST || holder.phase != PHASE_WAIT_ACK || holder.ack_sent) return;
    foreach (state.waiting[i]) begin
      tnl_l2_txn waiter = state.waiting[i];
      if (waiter.kind != TXN_CORE_REQUEST || waiter.port == holder.port) continue;
      waits_on[holder.port][waiter.port] = 1'b1;
      waiter.cross_wait++;
      if (waiter.cross_wait > cross_wait_max) begin
        cross_wait_max   = waiter.cross_wait;
        cross_wait_where = $sformatf("line %h, %s of cache %0d behind the grant of cache %0d", {line, 6'b0}, waiter.op.name(),
                                     waiter.port, holder.port);
      end
    end
  endfunction

  // ===========================================================================
  // Reset: memory is kept, the reset cache is forgotten
  // ===========================================================================
  function void set_reset(int unsigned index, bit value);
    port[index].in_reset = value;
  endfunction

  function void reset();
    for (int p = 0; p < int'(ports); p++) reset_port(p);
    device.reset();
  endfunction

  // A cache in reset loses every line. Its transactions are dropped, and a
  // snoop still open towards it counts as answered I without data.
  function void reset_port(int unsigned index);
    tnl_l2_port bus = port[index];
    foreach (bus.snoop_inflight[i]) snoop_lost(bus.snoop_inflight[i]);
    foreach (bus.snoop_queue[i]) snoop_lost(bus.snoop_queue[i]);
    if (bus.snoop_presented != null) snoop_lost(bus.snoop_presented);
    foreach (lines[key]) begin
      tnl_l2_line state = lines[key];
      tnl_l2_txn  kept[$];
      state.dir[index]         = DIR_I;
      state.snooped_out[index] = 1'b0;
      foreach (state.waiting[i]) begin
        if (!(state.waiting[i].kind == TXN_CORE_REQUEST && state.waiting[i].port == index)) kept.push_back(state.waiting[i]);
      end
      state.waiting = kept;
      if (state.active != null && state.active.kind == TXN_CORE_REQUEST && state.active.port == index) begin
        state.active.done = 1'b1;
        state.active      = null;
      end
      if (state.active != null || state.waiting.size() != 0) mark_busy(key[LINE_ADDR_BITS-1:0]);
      if (ports == 1) begin
        state.hold_grant     = 1'b0;
        state.hold_last_beat = 1'b0;
      end
    end
    bus.clear();
  endfunction

  function void snoop_lost(tnl_l2_snoop snoop);
    if (snoop.txn == null || snoop.txn.done) return;
    snoop_closed(line_state(snoop.message.line), snoop.txn);
  endfunction

  // ===========================================================================
  // Requests made up for other harts, and directed snoops
  // ===========================================================================
  // Harts that exist only inside the home are numbered from the port count up
  function tnl_l2_txn add_virtual(tb_txn_kind_e kind, logic [LINE_ADDR_BITS-1:0] line, int unsigned hart);
    tnl_l2_txn txn = new();
    txn.kind        = kind;
    txn.hart        = hart;
    txn.line        = line;
    line_state(line).waiting.push_back(txn);
    mark_busy(line);
    return txn;
  endfunction

  // A snoop outside any transaction, for a line the cache cannot hold
  function void stray_snoop(logic [LINE_ADDR_BITS-1:0] line, l2_snp_op_e op, int unsigned index = 0);
    send_snoop(index, op, line, null);
  endfunction

  function int unsigned sweep();
    int unsigned count = 0;
    foreach (lines[key]) begin
      if (lines[key].held_by_any()) begin
        void'(add_virtual(TXN_INVALIDATE, key[LINE_ADDR_BITS-1:0], ports));
        count++;
      end
    end
    return count;
  endfunction

  function bit quiet();
    for (int p = 0; p < int'(ports); p++) if (!port[p].quiet()) return 1'b0;
    return busy_lines.size() == 0;
  endfunction

  function bit core_holds_any();
    foreach (lines[key]) if (lines[key].held_by_any()) return 1'b1;
    return 1'b0;
  endfunction

  function int unsigned bus_errors_due(logic [LINE_ADDR_BITS-1:0] line, int unsigned index = 0);
    longint unsigned key = longint'(line);
    return port[index].bus_errors_expected.exists(key) ? port[index].bus_errors_expected[key] : 0;
  endfunction

  function void clear_reuse_stats();
    first_beat_sum   = 0;
    install_sum      = 0;
    reuse_gap_sum    = 0;
    first_beat_count = 0;
    install_count    = 0;
    reuse_gap_count  = 0;
    ack_free_sum     = 0;
    free_alloc_sum   = 0;
    alloc_req_sum    = '{0, 0};
    ack_free_count   = 0;
    free_alloc_count = 0;
    alloc_req_count  = '{0, 0};
  endfunction

  // Split of the gap, from the MSHR events the testbench samples
  function string reuse_split();
    real ack_free   = (ack_free_count != 0) ? real'(ack_free_sum) / ack_free_count : 0.0;
    real free_alloc = (free_alloc_count != 0) ? real'(free_alloc_sum) / free_alloc_count : 0.0;
    real load_req   = (alloc_req_count[0] != 0) ? real'(alloc_req_sum[0]) / alloc_req_count[0] : 0.0;
    real store_req  = (alloc_req_count[1] != 0) ? real'(alloc_req_sum[1]) / alloc_req_count[1] : 0.0;
    return $sformatf("GrantAck to free %0.1f, free to allocation %0.1f, allocation to REQ %0.1f for load lines and %0.1f for store lines, cycles on average (%0d, %0d, %0d, %0d samples)",
                     ack_free, free_alloc, load_req, store_req, ack_free_count, free_alloc_count,
                     alloc_req_count[0], alloc_req_count[1]);
  endfunction

  function void sample_mshr_events(virtual tnl_tb_if vif);
    for (int unsigned id = 0; id < cfg.mshr_entries; id++) begin
      if (vif.mshr_free[id]) begin
        if (acked_by_id.exists(id)) begin
          ack_free_sum += cycle - last_ack_by_id[id];
          ack_free_count++;
          acked_by_id.delete(id);
        end else begin
          freed_by_id[id] = 1'b1;
        end
        free_by_id[id] = cycle;
      end
      if (vif.mshr_alloc[id]) begin
        if (free_by_id.exists(id)) begin
          free_alloc_sum += cycle - free_by_id[id];
          free_alloc_count++;
        end
        freed_by_id.delete(id);
        acked_by_id.delete(id);
        alloc_by_id[id]       = cycle;
        alloc_store_by_id[id] = vif.mshr_alloc_store[id];
      end
    end
  endfunction

  function string reuse_stats();
    real first_beat = (first_beat_count != 0) ? real'(first_beat_sum) / first_beat_count : 0.0;
    real install    = (install_count != 0) ? real'(install_sum) / install_count : 0.0;
    real gap        = (reuse_gap_count != 0) ? real'(reuse_gap_sum) / reuse_gap_count : 0.0;
    return $sformatf("REQ to first beat %0.1f, last beat to GrantAck %0.1f, GrantAck to next REQ of the id %0.1f, cycles on average (%0d, %0d, %0d samples)",
                     first_beat, install, gap, first_beat_count, install_count, reuse_gap_count);
  endfunction

  function string ack_delay_report();
    real mean = (ack_delay_count != 0) ? real'(ack_delay_sum) / ack_delay_count : 0.0;
    return $sformatf("home: GrantAck after last beat max %0d mean %0.1f cycles over %0d grants", ack_delay_max, mean, ack_delay_count);
  endfunction

  function string final_check();
    for (int p = 0; p < int'(ports); p++) begin
      tnl_l2_port bus = port[p];
      foreach (bus.bus_errors_expected[key]) begin
        if (bus.bus_errors_expected[key] != 0) return $sformatf("no bus_error_o pulse for the refused ownership grant of line %h%s", {key[LINE_ADDR_BITS-1:0], 6'b0}, where(p));
      end
      foreach (bus.request_by_id[id]) return $sformatf("request id %0d for line %h never finished (phase %s)%s", id, {bus.request_by_id[id].line, 6'b0}, bus.request_by_id[id].phase.name(), where(p));
      foreach (bus.victim_by_id[id]) return $sformatf("WbAck for victim id %0d never delivered%s", id, where(p));
      foreach (bus.io_by_id[id]) return $sformatf("uncached access id %0d never answered%s", id, where(p));
      if (bus.io_errors_expected.size() != 0) return $sformatf("no bus_error_o pulse for the refused WriteNoSnoop to %h%s", bus.io_errors_expected[0], where(p));
    end
    return "";
  endfunction

  // ===========================================================================
  // Drive, at the start of each cycle
  // ===========================================================================
  function void drive();
    progress_lines();
    check_holds();
    prune_holds();
    if (cfg.virtual_rate != 0 && shared_lines.size() != 0 && chance(cfg.virtual_rate)) begin
      void'(add_virtual(chance(500) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ,
                        shared_lines[rand_below(shared_lines.size())], ports + rand_below(3)));
    end
    for (int p = 0; p < int'(ports); p++) drive_port(port[p]);
  endfunction

  function void drive_port(tnl_l2_port bus);
    virtual tnl_tb_if vif = bus.vif;
    if (bus.in_reset) begin
      vif.l2_req_ready    = chance(500);
      vif.l2_rsp_ready    = chance(500);
      vif.l2_snp_valid    = chance(500);
      vif.l2_snp          = {rand64()};
      vif.l2_gnt_valid    = chance(500);
      vif.l2_gnt          = {rand64(), rand64(), rand64(), rand64(), rand64()};
      vif.l2_ack_in_valid = chance(500);
      vif.l2_ack_in       = {rand64()};
      return;
    end
    vif.l2_req_ready = !hold_requests && !bus.hold_requests && !chance(cfg.req_stall);
    vif.l2_rsp_ready = bus.rsp_held.size() < 4 && !chance(cfg.rsp_stall);

    if (bus.snoop_presented == null && bus.snoop_queue.size() != 0 && !bus.hold_snoops) bus.snoop_presented = bus.snoop_queue.pop_front();
    vif.l2_snp_valid = (bus.snoop_presented != null);
    if (bus.snoop_presented != null) vif.l2_snp = bus.snoop_presented.message;

    if (bus.gnt_presented == null) bus.gnt_presented = choose_gnt(bus);
    vif.l2_gnt_valid = (bus.gnt_presented != null);
    if (bus.gnt_presented != null) begin
      l2_gnt_t flit;
      flit      = bus.gnt_presented.head;
      flit.beat = bus.gnt_presented.sent[0];
      flit.last = (bus.gnt_presented.sent == bus.gnt_presented.beats - 1);
      flit.data = bus.gnt_presented.data[256*bus.gnt_presented.sent+:256];
      vif.l2_gnt = flit;
    end

    // ACK in is always accepted, so a message presented here is delivered
    bus.ack_presented = choose_ack(bus);
    vif.l2_ack_in_valid = (bus.ack_presented != null);
    vif.l2_ack_in       = (bus.ack_presented != null) ? bus.ack_presented.ack : '0;
  endfunction

  function tnl_gnt_message choose_gnt(tnl_l2_port bus);
    tnl_gnt_message ready[$];
    if (cfg.gnt_gap != 0 && chance(cfg.gnt_gap)) return null;
    foreach (bus.gnt_queue[i]) begin
      tnl_gnt_message message = bus.gnt_queue[i];
      if (message.ready_cycle > cycle) continue;
      if (message.txn != null && line_state(message.txn.line).hold_grant) continue;
      if (message.txn != null && message.sent != 0 && line_state(message.txn.line).hold_last_beat) continue;
      if (message.sent != 0 && !chance(cfg.gnt_interleave)) return message;
      ready.push_back(message);
    end
    if (ready.size() == 0) return null;
    if (cfg.gnt_interleave != 0 && chance(cfg.gnt_interleave)) return ready[rand_below(ready.size())];
    return ready[0];
  endfunction

  function tnl_ack_message choose_ack(tnl_l2_port bus);
    foreach (bus.ack_queue[i]) begin
      tnl_ack_message message = bus.ack_queue[i];
      if (message.ready_cycle > cycle) continue;
      if (message.txn != null && line_state(message.txn.line).hold_grant) continue;
      bus.ack_queue.delete(i);
      return message;
    end
    return null;
  endfunction

  function void send_snoop(int unsigned index, l2_snp_op_e op, logic [LINE_ADDR_BITS-1:0] line, tnl_l2_txn txn);
    tnl_l2_port  bus = port[index];
    tnl_l2_snoop snoop = new();
    snoop.message.op       = op;
    snoop.message.snoop_id = bus.next_snoop_id;
    bus.next_snoop_id      = bus.next_snoop_id + 1'b1;
    snoop.message.line     = line;
    snoop.port             = index;
    snoop.txn              = txn;
    if (txn != null) txn.snoops_open++;
    bus.snoop_queue.push_back(snoop);
    snoops++;
  endfunction

  // ===========================================================================
  // Per-line serialization
  // ===========================================================================
  function void progress_lines();
    longint unsigned still_busy[$];
    for (int holder = 0; holder < MAX_HARTS; holder++) for (int waiter = 0; waiter < MAX_HARTS; waiter++) waits_on[holder][waiter] = 1'b0;
    foreach (busy_lines[i]) begin
      tnl_l2_line state = lines[busy_lines[i]];
      logic [LINE_ADDR_BITS-1:0] line = busy_lines[i][LINE_ADDR_BITS-1:0];
      if (state.active != null && state.active.done) state.active = null;
      if (state.active == null && state.waiting.size() != 0) begin
        int pick = next_waiting(busy_lines[i], state);
        if (pick >= 0) begin
          state.active = state.waiting[pick];
          state.waiting.delete(pick);
          start_txn(state, state.active);
        end
      end
      if (state.active != null) begin
        tnl_l2_txn txn = state.active;
        if (txn.phase == PHASE_WAIT_GRANT && cycle >= txn.due_cycle && !txn.hold_drawn) draw_hold(txn);
        if (txn.phase == PHASE_WAIT_GRANT && cycle >= txn.due_cycle && !state.hold_grant && !grant_withheld(line)) send_grant(state, txn);
        if (txn.phase == PHASE_WAIT_ACK && !txn.ack_sent && !txn.ack_overdue && cycle - txn.grant_cycle > cfg.ack_watch) begin
          tb_fail($sformatf("ack watchdog: no GrantAck for id %0d line %h %0d cycles after its last beat or Grant in cycle %0d, watchdog %0d%s",
                            txn.id, {line, 6'b0}, cycle - txn.grant_cycle, txn.grant_cycle, cfg.ack_watch, where(txn.port)));
          txn.ack_overdue = 1'b1;
        end
        if (txn.done) state.active = null;
      end
      note_cross_wait(line, state);
      if (state.active != null || state.waiting.size() != 0) still_busy.push_back(busy_lines[i]);
    end
    busy_lines = still_busy;
  endfunction

  function void start_txn(tnl_l2_line state, tnl_l2_txn txn);
    txn.phase_cycle = cycle;
    txn.snoops_open = 0;
    case (txn.kind)
      TXN_CORE_REQUEST: begin
        tb_dir_e mine = state.dir[txn.port];
        if (txn.op == REQ_READ_SHARED && mine != DIR_I) begin
          tb_fail($sformatf("ReadShared id %0d for line %h, which the cache holds in %s%s", txn.id, {txn.line, 6'b0}, mine.name(), where(txn.port)));
        end
        if (txn.op != REQ_READ_SHARED && mine == DIR_OWNED) begin
          tb_fail($sformatf("%s id %0d for line %h, which the cache already owns%s", txn.op.name(), txn.id, {txn.line, 6'b0}, where(txn.port)));
        end
        if (txn.op == REQ_READ_UNIQUE && mine == DIR_S) begin
          tb_fail($sformatf("ReadUnique id %0d for line %h, which the cache holds in S and must upgrade%s", txn.id, {txn.line, 6'b0}, where(txn.port)));
        end
        for (int p = 0; p < int'(ports); p++) begin
          if (p == int'(txn.port)) continue;
          if (txn.op == REQ_READ_SHARED && state.dir[p] == DIR_OWNED) send_snoop(p, SNP_SHARED, txn.line, txn);
          if (txn.op != REQ_READ_SHARED && state.dir[p] != DIR_I) send_snoop(p, SNP_INVALIDATE, txn.line, txn);
        end
        // The first beat is due latency cycles after the REQ transfer when the line was idle
        txn.due_cycle = (cycle - 1) + latency();
        txn.phase     = (txn.snoops_open != 0) ? PHASE_SNOOP : PHASE_WAIT_GRANT;
      end
      TXN_VIRTUAL_READ: begin
        for (int p = 0; p < int'(ports); p++) begin
          if (state.dir[p] == DIR_OWNED || chance(cfg.spurious_snoop)) send_snoop(p, SNP_SHARED, txn.line, txn);
        end
        if (txn.snoops_open != 0) txn.phase = PHASE_SNOOP;
        else finish_virtual(state, txn);
      end
      default: begin
        for (int p = 0; p < int'(ports); p++) begin
          if (state.dir[p] != DIR_I || (txn.kind == TXN_VIRTUAL_WRITE && chance(cfg.spurious_snoop))) begin
            send_snoop(p, SNP_INVALIDATE, txn.line, txn);
          end
        end
        if (txn.snoops_open != 0) txn.phase = PHASE_SNOOP;
        else finish_virtual(state, txn);
      end
    endcase
  endfunction

  function void snoop_closed(tnl_l2_line state, tnl_l2_txn txn);
    if (txn.snoops_open != 0) txn.snoops_open--;
    if (txn.snoops_open != 0) return;
    if (txn.kind == TXN_CORE_REQUEST) txn.phase = PHASE_WAIT_GRANT;
    else finish_virtual(state, txn);
    mark_busy(txn.line);
  endfunction

  function void finish_virtual(tnl_l2_line state, tnl_l2_txn txn);
    if (txn.kind == TXN_VIRTUAL_WRITE) begin
      logic [511:0] data = memory.read_line(txn.line);
      logic [63:0]  mask = '0;
      int unsigned  first = rand_below(64);
      int unsigned  count = rand_range(1, 16);
      for (int b = first; b < 64 && b < int'(first + count); b++) mask[b] = 1'b1;
      if (chance(300)) mask = mask | rand64();
      if (txn.write_mask != 0) mask = txn.write_mask;
      for (int b = 0; b < 64; b++) begin
        if (mask[b]) data[8*b+:8] = txn.use_data ? txn.write_data[8*b+:8] : ref_model.fresh_value({txn.line, 6'(b)});
      end
      memory.write_line(txn.line, data);
      ref_model.external_write(txn.hart, txn.line, mask, data);
      virtual_writes++;
    end
    if (txn.kind != TXN_INVALIDATE) state.other_copy = 1'b1;
    txn.phase = PHASE_DONE;
    txn.done  = 1'b1;
  endfunction

  function bit others_keep_copy(tnl_l2_line state, int unsigned index);
    if (state.other_copy) return 1'b1;
    for (int p = 0; p < int'(ports); p++) if (p != int'(index) && state.dir[p] != DIR_I) return 1'b1;
    return 1'b0;
  endfunction

  function void send_grant(tnl_l2_line state, tnl_l2_txn txn);
    bit ownership = (txn.op != REQ_READ_SHARED);
    if (ownership) begin
      txn.error = state.error_next_ownership;
      if (!txn.error && cfg.ownership_error != 0 && chance(cfg.ownership_error)) txn.error = ref_model.refusal_allowed(txn.line, txn.port);
    end else begin
      txn.error = chance(cfg.grant_error);
    end
    if (ownership) state.error_next_ownership = 1'b0;
    if (txn.error) grant_errors++;
    if (txn.error && ownership) port[txn.port].bus_errors_expected[longint'(txn.line)]++;
    txn.phase       = PHASE_SENDING;
    txn.phase_cycle = cycle;

    // Grant on ACK in for an Upgrade whose S copy the home still lists
    if (txn.op == REQ_UPGRADE && state.dir[txn.port] == DIR_S) begin
      tnl_ack_message message = new();
      message.ack.op      = ACK_GRANT;
      message.ack.id      = txn.id;
      message.ack.error   = txn.error;
      message.ready_cycle = cycle;
      message.txn         = txn;
      if (!txn.error) state.dir[txn.port] = DIR_OWNED;
      port[txn.port].ack_queue.push_back(message);
      return;
    end

    begin
      tnl_gnt_message message = new();
      message.head        = '0;
      message.head.op     = GNT_DATA;
      message.head.id     = txn.id;
      message.head.error  = txn.error;
      message.txn         = txn;
      message.ready_cycle = cycle;
      message.beats       = 2;
      message.data        = txn.error ? {8{rand64()}} : memory.read_line(txn.line);
      if (!ownership) begin
        if (others_keep_copy(state, txn.port)) message.head.state = MESI_S;
        else if (chance(cfg.grant_m_rate)) message.head.state = MESI_M;
        else message.head.state = chance(600) ? MESI_E : MESI_S;
      end else begin
        message.head.state = chance(cfg.grant_m_rate) ? MESI_M : MESI_E;
      end
      if (!txn.error) begin
        state.dir[txn.port] = (message.head.state == MESI_S) ? DIR_S : DIR_OWNED;
        if (ownership) state.other_copy = 1'b0;
      end
      port[txn.port].gnt_queue.push_back(message);
    end
  endfunction

  function void grant_delivered(tnl_l2_port bus, tnl_l2_txn txn, tb_grant_e kind, bit error);
    tnl_l2_line state = line_state(txn.line);
    txn.phase       = PHASE_WAIT_ACK;
    txn.phase_cycle = cycle;
    txn.grant_cycle = cycle;
    state.grant_last_cycle = cycle;
    state.grant_ops.push_back(kind);
    if (kind == GRANT_DATA && !error) fills++;
    // Loads merged onto any refused GrantData may end in an access fault, and
    // an atomic whose Upgrade is refused by a Grant may as well
    if (error) ref_model.note_grant_error(txn.line, bus.index, kind == GRANT_DATALESS);
    if (error && txn.op != REQ_READ_SHARED && kind == GRANT_DATALESS) refusal_delivered(bus, txn.line);
    if (!error && kind == GRANT_DATALESS) ref_model.note_owned_grant(txn.line, bus.index);
  endfunction

  // A pulse for a refused ownership grant may come only once the refusal has
  // reached the block
  function void refusal_delivered(tnl_l2_port bus, logic [LINE_ADDR_BITS-1:0] line);
    longint unsigned key = longint'(line);
    if (!bus.bus_errors_delivered.exists(key)) bus.bus_errors_delivered[key] = 0;
    bus.bus_errors_delivered[key]++;
    ref_model.note_refusal(line, bus.index);
  endfunction

  // ===========================================================================
  // Sample, at the end of each cycle
  // ===========================================================================
  function void sample();
    for (int p = 0; p < int'(ports); p++) if (!port[p].in_reset) sample_port(port[p]);
  endfunction

  // ACK out is taken ahead of RSP in the same cycle
  function void sample_port(tnl_l2_port bus);
    virtual tnl_tb_if vif = bus.vif;
    if (vif.l2_ack_out_valid) accept_grant_ack(bus, vif.l2_ack_out);
    if (ports == 1) sample_mshr_events(vif);
    while (bus.ack_transit.size() != 0 && bus.ack_transit_due[0] <= cycle) begin
      finish_grant_ack(bus, bus.ack_transit.pop_front());
      void'(bus.ack_transit_due.pop_front());
    end
    if (vif.l2_req_valid && vif.l2_req_ready) accept_request(bus, vif.l2_req);
    if (vif.l2_rsp_valid && vif.l2_rsp_ready) accept_rsp_flit(bus, vif.l2_rsp);
    process_held_rsp(bus);

    if (bus.snoop_presented != null && vif.l2_snp_ready) begin
      tb_trace($sformatf("SNP %s snoop %0d line %h%s", bus.snoop_presented.message.op.name(), bus.snoop_presented.message.snoop_id,
                         {bus.snoop_presented.message.line, 6'b0}, where(bus.index)));
      bus.snoop_inflight.push_back(bus.snoop_presented);
      bus.snoop_presented = null;
    end
    begin
      tnl_l2_snoop oldest = (bus.snoop_inflight.size() != 0) ? bus.snoop_inflight[0] : bus.snoop_presented;
      if (oldest != null && vif.l2_rsp_ready) begin
        oldest.waited++;
        if (oldest.waited > snoop_wait_max) snoop_wait_max = oldest.waited;
        if (oldest.waited == 129) begin
          tb_fail($sformatf("snoop %0d (%s line %h) not answered within 128 cycles with RSP ready%s",
                            oldest.message.snoop_id, oldest.message.op.name(), {oldest.message.line, 6'b0}, where(bus.index)));
        end
      end
    end

    if (bus.gnt_presented != null && vif.l2_gnt_ready) begin
      tnl_gnt_message message = bus.gnt_presented;
      bus.gnt_presented = null;
      tb_trace($sformatf("GNT %s id %0d state %s error %0d beat %0d%s", message.head.op.name(), message.head.id,
                         message.head.state.name(), message.head.error, message.sent, where(bus.index)));
      if (message.sent == 0 && message.txn != null) begin
        first_beat_sum += cycle - message.txn.accept_cycle;
        first_beat_count++;
      end
      message.sent++;
      // A refused GrantData counts from its first beat, which carries the error
      if (message.sent == 1 && message.head.op == GNT_DATA && message.head.error && message.txn != null &&
          message.txn.op != REQ_READ_SHARED) begin
        refusal_delivered(bus, message.txn.line);
      end
      if (message.sent == message.beats && message.head.op == GNT_DATA && !message.head.error && message.txn != null &&
          message.head.state inside {MESI_E, MESI_M}) begin
        ref_model.note_owned_grant(message.txn.line, bus.index);
      end
      if (message.sent == message.beats) begin
        foreach (bus.gnt_queue[i]) if (bus.gnt_queue[i] == message) begin bus.gnt_queue.delete(i); break; end
        if (message.head.op == GNT_READ_DATA) io_answered(bus, message.io_index);
        else grant_delivered(bus, message.txn, GRANT_DATA, message.head.error);
      end
    end

    if (bus.ack_presented != null) begin
      tnl_ack_message message = bus.ack_presented;
      bus.ack_presented = null;
      tb_trace($sformatf("ACK in %s id %0d error %0d%s", ack_name(message.ack.op), message.ack.id, message.ack.error, where(bus.index)));
      case (message.ack.op)
        ACK_GRANT:  grant_delivered(bus, message.txn, GRANT_DATALESS, message.ack.error);
        ACK_WB_ACK: begin
          if (bus.victim_by_id.exists(message.ack.id)) line_state(bus.victim_by_id[message.ack.id][LINE_ADDR_BITS-1:0]).wback_ack_cycle = cycle;
          bus.victim_by_id.delete(message.ack.id);
        end
        default:    io_answered(bus, message.io_index);
      endcase
    end

    if (vif.bus_error.valid) sample_bus_error(bus, vif.bus_error.addr);
  endfunction

  function void sample_bus_error(tnl_l2_port bus, logic [PA_BITS-1:0] addr);
    logic [LINE_ADDR_BITS-1:0] line = line_of(addr);
    longint unsigned           key = longint'(line);
    foreach (bus.io_errors_expected[i]) begin
      if (bus.io_errors_expected[i] == addr) begin
        bus.io_errors_expected.delete(i);
        return;
      end
    end
    if (addr[5:0] != 0) begin
      tb_fail($sformatf("bus_error_o address %h is neither a line address nor a refused WriteNoSnoop%s", addr, where(bus.index)));
      return;
    end
    if (bus.bus_errors_delivered.exists(key) && bus.bus_errors_delivered[key] != 0) begin
      bus.bus_errors_delivered[key]--;
      bus.bus_errors_expected[key]--;
      line_state(line).bus_error_cycle = cycle;
      void'(ref_model.drop_pending(line, bus.index));
    end else begin
      tb_fail($sformatf("bus_error_o for line %h without a refused ownership grant %s%s", {line, 6'b0},
                        choose(bus_errors_due(line, bus.index) != 0, "that has reached the block", "left to pulse"), where(bus.index)));
    end
  endfunction

  // ===========================================================================
  // ACK out: GrantAck
  // ===========================================================================
  function void accept_grant_ack(tnl_l2_port bus, l2_ack_out_t ack);
    tnl_l2_txn txn;
    string     at = where(bus.index);
    tb_trace($sformatf("ACK out GrantAck id %0d%s", ack.id, at));
    if (!bus.request_by_id.exists(ack.id)) begin
      tb_fail($sformatf("GrantAck id %0d with no request outstanding%s", ack.id, at));
      return;
    end
    txn = bus.request_by_id[ack.id];
    if (txn.phase != PHASE_WAIT_ACK || txn.ack_sent) begin
      tb_fail($sformatf("GrantAck id %0d for line %h %s%s", ack.id, {txn.line, 6'b0},
                        choose(txn.ack_sent, "a second time", $sformatf("before its grant was delivered (%s)", txn.phase.name())), at));
      return;
    end
    txn.ack_sent = 1'b1;
    if (txn.error) ref_model.note_grant_error_ack(txn.line, bus.index);
    note_ack_delay(txn);
    hold_acked(txn.line);
    line_state(txn.line).grant_ack_cycle = cycle;
    install_sum += cycle - txn.phase_cycle;
    install_count++;
    last_ack_by_id[ack.id] = cycle;
    // The MSHR may free in the cycle before its GrantAck leaves
    if (freed_by_id.exists(ack.id)) begin
      ack_free_sum += free_by_id[ack.id] - cycle;
      ack_free_count++;
      freed_by_id.delete(ack.id);
    end else begin
      acked_by_id[ack.id] = 1'b1;
    end
    bus.ack_transit.push_back(txn);
    bus.ack_transit_due.push_back(cycle + cfg.ack_out_delay);
  endfunction

  function void note_ack_delay(tnl_l2_txn txn);
    longint delay = longint'(cycle) - txn.grant_cycle;
    if (delay > ack_delay_max) ack_delay_max = delay;
    ack_delay_sum += delay;
    ack_delay_count++;
  endfunction

  // A request id is free again once its GrantAck has been sent
  function bit id_busy(tnl_l2_port bus, int unsigned id);
    if (bus.io_by_id.exists(id)) return 1'b1;
    return bus.request_by_id.exists(id) && !bus.request_by_id[id].ack_sent;
  endfunction

  function void finish_grant_ack(tnl_l2_port bus, tnl_l2_txn txn);
    if (bus.request_by_id.exists(txn.id) && bus.request_by_id[txn.id] == txn) bus.request_by_id.delete(txn.id);
    txn.phase = PHASE_DONE;
    txn.done  = 1'b1;
    mark_busy(txn.line);
  endfunction

  function bit grant_ack_in_transit(tnl_l2_port bus, logic [LINE_ADDR_BITS-1:0] line);
    foreach (bus.ack_transit[i]) if (bus.ack_transit[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // REQ
  // ===========================================================================
  function void accept_request(tnl_l2_port bus, l2_req_t request);
    logic [LINE_ADDR_BITS-1:0] line = line_of(request.addr);
    tnl_l2_txn                 txn;
    tnl_l2_line                state;
    string                     at = where(bus.index);
    tb_trace($sformatf("REQ %s id %0d addr %h%s", request.op.name(), request.id, request.addr, at));
    requests++;
    if (request.op inside {REQ_READ_NOSNOOP, REQ_WRITE_NOSNOOP}) begin
      accept_uncached(bus, request);
      return;
    end
    if (!(request.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) begin
      tb_fail($sformatf("REQ with undefined op %0d for %h%s", request.op, request.addr, at));
      return;
    end
    if (request.addr[5:0] != 0) tb_fail($sformatf("%s id %0d with address %h, not a line address%s", request.op.name(), request.id, request.addr, at));
    if (request.size != 0 || request.mask != 0 || request.data != 0) begin
      tb_fail_late("uncached fields", $sformatf("%s id %0d line %h has uncached fields set (size %0d mask %h data %h), they must be 0%s",
                        request.op.name(), request.id, request.addr, request.size, request.mask, request.data, at));
    end
    if (request.id >= cfg.mshr_entries) tb_fail($sformatf("%s with id %0d beyond MSHR_ENTRIES%s", request.op.name(), request.id, at));
    if (id_busy(bus, request.id)) begin
      tb_fail($sformatf("%s id %0d for line %h while id %0d is still in flight%s", request.op.name(), request.id, request.addr, request.id, at));
      return;
    end
    foreach (bus.victim_by_id[id]) begin
      if (bus.victim_by_id[id] == longint'(line)) begin
        tb_fail($sformatf("%s id %0d for line %h before the WbAck of its WriteBack or Evict (victim id %0d)%s",
                          request.op.name(), request.id, request.addr, id, at));
      end
    end
    foreach (bus.request_by_id[id]) begin
      tnl_l2_txn other = bus.request_by_id[id];
      if (other.line == line && !other.ack_sent) tb_fail($sformatf("%s for line %h while %s id %0d for it is in flight%s", request.op.name(), request.addr, other.op.name(), id, at));
    end
    txn = new();
    txn.kind         = TXN_CORE_REQUEST;
    txn.port         = bus.index;
    txn.hart         = bus.index;
    txn.op           = request.op;
    txn.id           = request.id;
    txn.line         = line;
    txn.accept_cycle = cycle;
    bus.request_by_id[request.id] = txn;
    if (ports == 1 && last_ack_by_id.exists(request.id)) begin
      reuse_gap_sum += cycle - last_ack_by_id[request.id];
      reuse_gap_count++;
    end
    if (ports == 1 && alloc_by_id.exists(request.id)) begin
      alloc_req_sum[alloc_store_by_id[request.id]] += cycle - alloc_by_id[request.id];
      alloc_req_count[alloc_store_by_id[request.id]]++;
      alloc_by_id.delete(request.id);
    end
    state = line_state(line);
    if (state.wback_ack_cycle >= 0 && cycle - state.wback_ack_cycle <= 8) requests_after_wback++;
    state.waiting.push_back(txn);
    bus.last_request[longint'(line)] = cycle;
    state.request_cycle = cycle;
    state.request_count++;
    state.request_ops.push_back(request.op);
    state.snooped_out[bus.index] = 1'b0;
    mark_busy(line);
  endfunction

  // ===========================================================================
  // Uncached device access
  // ===========================================================================
  function void accept_uncached(tnl_l2_port bus, l2_req_t request);
    tnl_io_access   entry;
    string          at = where(bus.index);
    logic [15:0]    lanes = size_mask(request.size, request.addr[2:0]);
    if (id_busy(bus, request.id)) begin
      tb_fail($sformatf("%s id %0d for %h while id %0d is still in flight%s", request.op.name(), request.id, request.addr, request.id, at));
      return;
    end
    if (lanes[15:8] != 0) tb_fail($sformatf("%s for %h size %0d crosses an 8-byte boundary%s", request.op.name(), request.addr, 1 << request.size, at));
    if (request.mask != lanes[7:0]) tb_fail($sformatf("%s for %h size %0d has mask %h, expected %h%s", request.op.name(), request.addr, 1 << request.size, request.mask, lanes[7:0], at));
    if (request.op == REQ_READ_NOSNOOP && request.data != 0) tb_fail_late("read data field", $sformatf("ReadNoSnoop for %h carries data %h%s", request.addr, request.data, at));
    entry = device.access(bus.index, request);
    bus.io_by_id[request.id] = entry;
    if (request.op == REQ_READ_NOSNOOP) begin
      tnl_gnt_message message = new();
      message.head        = '0;
      message.head.op     = GNT_READ_DATA;
      message.head.id     = request.id;
      message.head.error  = entry.error;
      message.beats       = 1;
      message.data        = {448'b0, entry.error ? rand64() : entry.data};
      message.ready_cycle = cycle + latency();
      message.io_index    = request.id;
      bus.gnt_queue.push_back(message);
    end else begin
      tnl_ack_message message = new();
      message.ack.op      = ACK_WRITE_ACK;
      message.ack.id      = request.id;
      message.ack.error   = entry.error;
      message.ready_cycle = cycle + latency();
      message.io_index    = request.id;
      bus.ack_queue.push_back(message);
      if (entry.error) bus.io_errors_expected.push_back(request.addr);
    end
  endfunction

  function void io_answered(tnl_l2_port bus, int unsigned id);
    if (!bus.io_by_id.exists(id)) return;
    bus.io_by_id[id].answer_cycle = cycle;
    bus.io_by_id.delete(id);
  endfunction

  // ===========================================================================
  // RSP: snoop responses, WriteBack, Evict
  // ===========================================================================
  function void accept_rsp_flit(tnl_l2_port bus, l2_rsp_t flit);
    string at = where(bus.index);
    tb_trace($sformatf("RSP %s id %0d snoop %0d line %h shared %0d data %0d beat %0d last %0d%s",
                       flit.op.name(), flit.id, flit.snoop_id, {flit.line, 6'b0}, flit.shared, flit.has_data, flit.beat, flit.last, at));
    if (!(flit.op inside {RSP_SNOOP, RSP_WRITEBACK, RSP_EVICT})) begin
      tb_fail($sformatf("RSP flit with op %0d for line %h, RSP carries only snoop responses, WriteBack and Evict%s", flit.op, {flit.line, 6'b0}, at));
      return;
    end
    if (!bus.rsp_middle) begin
      if (flit.op == RSP_WRITEBACK || (flit.op == RSP_SNOOP && flit.has_data)) begin
        if (flit.beat != 0 || flit.last) tb_fail($sformatf("first flit of %s line %h has beat %0d last %0d%s", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last, at));
        bus.rsp_middle = 1'b1;
        bus.rsp_first  = flit;
        return;
      end
      if (flit.beat != 0 || !flit.last) tb_fail($sformatf("single-flit %s line %h has beat %0d last %0d%s", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last, at));
      if (flit.has_data) tb_fail($sformatf("%s line %h has has_data set%s", flit.op.name(), {flit.line, 6'b0}, at));
      rsp_arrived(bus, flit, '0);
      return;
    end
    if (flit.op != bus.rsp_first.op || flit.line != bus.rsp_first.line || flit.id != bus.rsp_first.id ||
        flit.snoop_id != bus.rsp_first.snoop_id || flit.has_data != bus.rsp_first.has_data || flit.shared != bus.rsp_first.shared) begin
      tb_fail($sformatf("RSP flit %s line %h arrived between the two flits of %s line %h%s",
                        flit.op.name(), {flit.line, 6'b0}, bus.rsp_first.op.name(), {bus.rsp_first.line, 6'b0}, at));
    end
    if (flit.beat != 1 || !flit.last) tb_fail($sformatf("second flit of %s line %h has beat %0d last %0d%s", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last, at));
    bus.rsp_middle = 1'b0;
    rsp_arrived(bus, bus.rsp_first, {flit.data, bus.rsp_first.data});
  endfunction

  // The block sends no RSP message for a line before the GrantAck of that
  // line's latest grant. A GrantAck still in transit inside the home holds the
  // message, and every later one behind it, because RSP is ordered.
  function void rsp_arrived(tnl_l2_port bus, l2_rsp_t head, logic [511:0] data);
    tnl_rsp_message message = new();
    foreach (bus.request_by_id[id]) begin
      tnl_l2_txn txn = bus.request_by_id[id];
      if (txn.line == head.line && txn.phase == PHASE_WAIT_ACK && !txn.ack_sent) begin
        tb_fail($sformatf("%s for line %h sent before the GrantAck of its grant (id %0d)%s", head.op.name(), {head.line, 6'b0}, id, where(bus.index)));
      end
    end
    if (head.op != RSP_SNOOP && line_state(head.line).grant_ack_cycle >= 0) begin
      longint gap = cycle - line_state(head.line).grant_ack_cycle;
      if (ack_to_victim_min < 0 || gap < ack_to_victim_min) ack_to_victim_min = gap;
    end
    message.head = head;
    message.data = data;
    bus.rsp_held.push_back(message);
    if (bus.rsp_held.size() > 1 || grant_ack_in_transit(bus, head.line)) held_rsp_messages++;
  endfunction

  function void process_held_rsp(tnl_l2_port bus);
    while (bus.rsp_held.size() != 0 && !grant_ack_in_transit(bus, bus.rsp_held[0].head.line)) begin
      tnl_rsp_message message = bus.rsp_held.pop_front();
      handle_rsp(bus, message.head, message.data);
    end
  endfunction

  function void handle_rsp(tnl_l2_port bus, l2_rsp_t head, logic [511:0] data);
    tnl_l2_line state = line_state(head.line);
    tb_dir_e    mine = state.dir[bus.index];
    string      error;
    string      at = where(bus.index);
    if (head.op == RSP_SNOOP) begin
      handle_snoop_response(bus, head, data);
      return;
    end
    if (bus.victim_by_id.exists(head.id)) begin
      tb_fail($sformatf("%s victim id %0d line %h while that id waits for the WbAck of line %h%s", head.op.name(), head.id, {head.line, 6'b0},
                        {bus.victim_by_id[head.id][LINE_ADDR_BITS-1:0], 6'b0}, at));
    end
    foreach (bus.victim_by_id[id]) begin
      if (bus.victim_by_id[id] == longint'(head.line)) tb_fail($sformatf("%s of line %h while victim id %0d of that line waits for its WbAck%s", head.op.name(), {head.line, 6'b0}, id, at));
    end
    foreach (bus.request_by_id[id]) begin
      tnl_l2_txn other = bus.request_by_id[id];
      if (other.line == head.line && !other.ack_sent) begin
        tb_fail($sformatf("%s of line %h while %s id %0d for that line is in flight%s", head.op.name(), {head.line, 6'b0}, other.op.name(), id, at));
      end
    end
    if (head.op == RSP_WRITEBACK) begin
      writebacks++;
      if (mine != DIR_OWNED) tb_fail($sformatf("WriteBack victim id %0d of line %h, which the cache holds in %s%s", head.id, {head.line, 6'b0}, mine.name(), at));
      error = ref_model.resolve_line(head.line, data, "WriteBack", bus.index);
      if (error != "") tb_fail(error);
      memory.write_line(head.line, data);
    end else begin
      evicts++;
      // A victim taken by a snoop before its WriteBack or Evict left still sends an Evict
      if (mine == DIR_I && !state.snooped_out[bus.index]) begin
        tb_fail($sformatf("Evict victim id %0d of line %h, which the cache does not hold and no snoop took%s", head.id, {head.line, 6'b0}, at));
      end
      if (mine == DIR_I && state.snooped_out[bus.index]) snooped_victims++;
      if (mine == DIR_OWNED) begin
        error = ref_model.resolve_line(head.line, memory.read_line(head.line), "Evict (clean)", bus.index);
        if (error != "") tb_fail(error);
      end
    end
    state.dir[bus.index]         = DIR_I;
    state.snooped_out[bus.index] = 1'b0;
    bus.victim_by_id[head.id]    = longint'(head.line);
    begin
      tnl_ack_message message = new();
      // Every 16th WbAck of a run with grant errors carries the error bit,
      // which the cache must ignore. No random draw, so the stimulus is kept.
      message.ack.op      = ACK_WB_ACK;
      message.ack.id      = head.id;
      message.ack.error   = cfg.grant_error != 0 && wback_acks % 16 == 15;
      wback_acks++;
      message.ready_cycle = cycle + wback_cycles() + wback_delay;
      bus.ack_queue.push_back(message);
    end
  endfunction

  function void handle_snoop_response(tnl_l2_port bus, l2_rsp_t head, logic [511:0] data);
    tnl_l2_snoop snoop;
    tnl_l2_line  state = line_state(head.line);
    tb_dir_e     mine = state.dir[bus.index];
    string       error;
    string       at = where(bus.index);
    if (bus.snoop_inflight.size() == 0) begin
      tb_fail($sformatf("snoop response %0d for line %h with no snoop outstanding%s", head.snoop_id, {head.line, 6'b0}, at));
      return;
    end
    snoop = bus.snoop_inflight.pop_front();
    if (head.snoop_id != snoop.message.snoop_id || head.line != snoop.message.line) begin
      tb_fail($sformatf("snoop response %0d line %h out of order, expected %0d line %h%s",
                        head.snoop_id, {head.line, 6'b0}, snoop.message.snoop_id, {snoop.message.line, 6'b0}, at));
      return;
    end
    if (snoop.message.op == SNP_INVALIDATE && head.shared) tb_fail($sformatf("SnpInvalidate of line %h answered with final state S%s", {head.line, 6'b0}, at));
    if (head.shared && mine == DIR_I) tb_fail($sformatf("snoop of line %h answered S, the cache does not hold it%s", {head.line, 6'b0}, at));
    if (head.has_data) begin
      if (mine != DIR_OWNED) tb_fail($sformatf("snoop of line %h answered with data, the cache holds it in %s%s", {head.line, 6'b0}, mine.name(), at));
      error = ref_model.resolve_line(head.line, data, "snoop data", bus.index);
      if (error != "") tb_fail(error);
      memory.write_line(head.line, data);
      snoop_data_answers++;
    end else if (mine == DIR_OWNED) begin
      error = ref_model.resolve_line(head.line, memory.read_line(head.line), "snoop response without data", bus.index);
      if (error != "") tb_fail(error);
    end
    if (mine != DIR_I && !head.shared) state.snooped_out[bus.index] = 1'b1;
    state.dir[bus.index] = head.shared ? DIR_S : DIR_I;
    if (snoop.txn != null && !snoop.txn.done) snoop_closed(state, snoop.txn);
  endfunction

endclass
