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

// Directory state of one hart for one line
typedef enum int {
  DIR_I,
  DIR_S,
  DIR_OWNED
} tb_dir_e;

class tnl_l2_txn;
  tb_txn_kind_e              kind;
  tb_txn_phase_e             phase = PHASE_QUEUED;
  int unsigned               hart;
  l2_req_op_e                op;
  int unsigned               id;
  logic [LINE_ADDR_BITS-1:0] line;
  longint                    due_cycle;
  longint                    phase_cycle;
  bit                        error;
  bit                        done;
  logic [63:0]               write_mask;
endclass

class tnl_l2_line;
  tb_dir_e   core_state = DIR_I;
  bit        other_copy;
  bit        snooped_out;
  tnl_l2_txn waiting[$];
  tnl_l2_txn active;
  bit        hold_grant;
  bit        error_next_ownership;
  longint    request_cycle = -1;
  longint    grant_last_cycle = -1;
  int unsigned request_count;
  l2_req_op_e request_ops[$];
  l2_gnt_op_e grant_ops[$];
endclass

class tnl_l2_snoop;
  l2_snp_t   message;
  tnl_l2_txn txn;
  int unsigned waited;
endclass

class tnl_gnt_message;
  l2_gnt_t      head;
  logic [511:0] data;
  int unsigned  beats;
  int unsigned  sent;
  longint       ready_cycle;
  tnl_l2_txn    txn;
endclass

class tnl_l2_home;

  virtual tnl_tb_if vif;
  tnl_tb_cfg        cfg;
  tnl_ref_model     ref_model;
  tnl_l2_memory     memory;

  tnl_l2_line       lines[longint unsigned];
  longint unsigned  busy_lines[$];
  tnl_l2_txn        request_by_id[int unsigned];
  longint           victim_by_id[int unsigned];
  // A victim and the request of one MSHR allocation share its id, in either order
  bit               victim_paired[int unsigned];
  l2_req_t          last_request_by_id[int unsigned];
  tnl_gnt_message   gnt_queue[$];
  tnl_gnt_message   gnt_presented;
  tnl_l2_snoop      snoop_queue[$];
  tnl_l2_snoop      snoop_presented;
  tnl_l2_snoop      snoop_inflight[$];
  logic [SNOOP_ID_BITS-1:0] next_snoop_id;
  bit               rsp_middle;
  l2_rsp_t          rsp_first;
  int unsigned      bus_errors_expected[longint unsigned];
  logic [LINE_ADDR_BITS-1:0] shared_lines[$];
  bit               in_reset = 1'b1;
  bit               hold_requests;

  // Statistics
  int unsigned      fills;
  int unsigned      grant_errors;
  int unsigned      snoops;
  int unsigned      writebacks;
  int unsigned      evicts;
  int unsigned      virtual_writes;
  int unsigned      requests;
  int unsigned      snoop_data_answers;
  int unsigned      snoop_wait_max;
  int unsigned      snooped_victims;

  function new(virtual tnl_tb_if vif, tnl_tb_cfg cfg, tnl_ref_model ref_model);
    this.vif       = vif;
    this.cfg       = cfg;
    this.ref_model = ref_model;
    memory = new();
  endfunction

  function tnl_l2_line line_state(logic [LINE_ADDR_BITS-1:0] line);
    longint unsigned key = longint'(line);
    if (!lines.exists(key)) lines[key] = new();
    return lines[key];
  endfunction

  function int unsigned latency();
    return rand_range(cfg.l2_latency_min, cfg.l2_latency_max);
  endfunction

  function void mark_busy(logic [LINE_ADDR_BITS-1:0] line);
    foreach (busy_lines[i]) if (busy_lines[i] == longint'(line)) return;
    busy_lines.push_back(longint'(line));
  endfunction

  // ===========================================================================
  // Reset: the home is reset with the block, memory is kept
  // ===========================================================================
  function void reset();
    foreach (lines[key]) begin
      lines[key].core_state = DIR_I;
      lines[key].other_copy = 1'b0;
      lines[key].waiting.delete();
      lines[key].active     = null;
      lines[key].hold_grant = 1'b0;
    end
    busy_lines.delete();
    request_by_id.delete();
    victim_by_id.delete();
    victim_paired.delete();
    last_request_by_id.delete();
    gnt_queue.delete();
    gnt_presented   = null;
    snoop_queue.delete();
    snoop_presented = null;
    snoop_inflight.delete();
    rsp_middle      = 1'b0;
    bus_errors_expected.delete();
  endfunction

  // ===========================================================================
  // Requests made up for other harts, and directed snoops
  // ===========================================================================
  function tnl_l2_txn add_virtual(tb_txn_kind_e kind, logic [LINE_ADDR_BITS-1:0] line, int unsigned hart);
    tnl_l2_txn txn = new();
    txn.kind        = kind;
    txn.hart        = hart;
    txn.line        = line;
    line_state(line).waiting.push_back(txn);
    mark_busy(line);
    return txn;
  endfunction

  // A snoop outside any transaction, for a line the core cannot hold
  function void stray_snoop(logic [LINE_ADDR_BITS-1:0] line, l2_snp_op_e op);
    send_snoop(op, line, null);
  endfunction

  function int unsigned sweep();
    int unsigned count = 0;
    foreach (lines[key]) begin
      if (lines[key].core_state != DIR_I) begin
        void'(add_virtual(TXN_INVALIDATE, key[LINE_ADDR_BITS-1:0], 1));
        count++;
      end
    end
    return count;
  endfunction

  function bit quiet();
    if (request_by_id.size() != 0 || victim_by_id.size() != 0 || gnt_queue.size() != 0) return 1'b0;
    if (snoop_queue.size() != 0 || snoop_presented != null || snoop_inflight.size() != 0) return 1'b0;
    return busy_lines.size() == 0;
  endfunction

  function bit core_holds_any();
    foreach (lines[key]) if (lines[key].core_state != DIR_I) return 1'b1;
    return 1'b0;
  endfunction

  function string final_check();
    foreach (bus_errors_expected[key]) begin
      if (bus_errors_expected[key] != 0) return $sformatf("no bus_error_o pulse for the refused ownership grant of line %h", {key[LINE_ADDR_BITS-1:0], 6'b0});
    end
    foreach (request_by_id[id]) return $sformatf("request id %0d for line %h never finished (phase %s)", id, {request_by_id[id].line, 6'b0}, request_by_id[id].phase.name());
    foreach (victim_by_id[id]) return $sformatf("WbAck for id %0d never delivered", id);
    return "";
  endfunction

  // ===========================================================================
  // Drive, at the start of each cycle
  // ===========================================================================
  function void drive();
    if (in_reset) begin
      vif.l2_req_ready = chance(500);
      vif.l2_rsp_ready = chance(500);
      vif.l2_snp_valid = chance(500);
      vif.l2_snp       = {rand64()};
      vif.l2_gnt_valid = chance(500);
      vif.l2_gnt       = {rand64(), rand64(), rand64(), rand64(), rand64()};
      return;
    end
    vif.l2_req_ready = !hold_requests && !chance(cfg.req_stall);
    vif.l2_rsp_ready = !chance(cfg.rsp_stall);

    progress_lines();
    if (cfg.virtual_rate != 0 && shared_lines.size() != 0 && chance(cfg.virtual_rate)) begin
      void'(add_virtual(chance(500) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ,
                        shared_lines[rand_below(shared_lines.size())], rand_range(1, 3)));
    end

    if (snoop_presented == null && snoop_queue.size() != 0) snoop_presented = snoop_queue.pop_front();
    vif.l2_snp_valid = (snoop_presented != null);
    if (snoop_presented != null) vif.l2_snp = snoop_presented.message;

    if (gnt_presented == null) gnt_presented = choose_gnt();
    vif.l2_gnt_valid = (gnt_presented != null);
    if (gnt_presented != null) begin
      l2_gnt_t flit;
      flit      = gnt_presented.head;
      flit.beat = gnt_presented.sent[0];
      flit.last = (gnt_presented.sent == gnt_presented.beats - 1);
      flit.data = gnt_presented.data[256*gnt_presented.sent+:256];
      vif.l2_gnt = flit;
    end
  endfunction

  function tnl_gnt_message choose_gnt();
    tnl_gnt_message ready[$];
    if (cfg.gnt_gap != 0 && chance(cfg.gnt_gap)) return null;
    foreach (gnt_queue[i]) begin
      if (gnt_queue[i].ready_cycle > cycle) continue;
      if (gnt_queue[i].txn != null && line_state(gnt_queue[i].txn.line).hold_grant) continue;
      if (gnt_queue[i].sent != 0 && !chance(cfg.gnt_interleave)) return gnt_queue[i];
      ready.push_back(gnt_queue[i]);
    end
    if (ready.size() == 0) return null;
    if (cfg.gnt_interleave != 0 && chance(cfg.gnt_interleave)) return ready[rand_below(ready.size())];
    return ready[0];
  endfunction

  function void send_snoop(l2_snp_op_e op, logic [LINE_ADDR_BITS-1:0] line, tnl_l2_txn txn);
    tnl_l2_snoop snoop = new();
    snoop.message.op       = op;
    snoop.message.snoop_id = next_snoop_id;
    next_snoop_id          = next_snoop_id + 1'b1;
    snoop.message.line     = line;
    snoop.txn              = txn;
    snoop_queue.push_back(snoop);
    snoops++;
  endfunction

  // ===========================================================================
  // Per-line serialization
  // ===========================================================================
  function void progress_lines();
    longint unsigned still_busy[$];
    foreach (busy_lines[i]) begin
      tnl_l2_line state = lines[busy_lines[i]];
      logic [LINE_ADDR_BITS-1:0] line = busy_lines[i][LINE_ADDR_BITS-1:0];
      if (state.active != null && state.active.done) state.active = null;
      if (state.active == null && state.waiting.size() != 0) begin
        state.active = state.waiting.pop_front();
        start_txn(state, state.active);
      end
      if (state.active != null) begin
        tnl_l2_txn txn = state.active;
        if (txn.phase == PHASE_WAIT_GRANT && cycle >= txn.due_cycle && !state.hold_grant) send_grant(state, txn);
        if (txn.phase == PHASE_WAIT_ACK && cycle - txn.phase_cycle > 4000) begin
          tb_fail($sformatf("no GrantAck for id %0d line %h within 4000 cycles of its grant", txn.id, {line, 6'b0}));
          txn.phase_cycle = cycle;
        end
        if (txn.done) state.active = null;
      end
      if (state.active != null || state.waiting.size() != 0) still_busy.push_back(busy_lines[i]);
    end
    busy_lines = still_busy;
  endfunction

  function void start_txn(tnl_l2_line state, tnl_l2_txn txn);
    txn.phase_cycle = cycle;
    case (txn.kind)
      TXN_CORE_REQUEST: begin
        if (txn.op == REQ_READ_SHARED && state.core_state != DIR_I) begin
          tb_fail($sformatf("ReadShared id %0d for line %h, which the core holds in %s", txn.id, {txn.line, 6'b0}, state.core_state.name()));
        end
        if (txn.op != REQ_READ_SHARED && state.core_state == DIR_OWNED) begin
          tb_fail($sformatf("%s id %0d for line %h, which the core already owns", txn.op.name(), txn.id, {txn.line, 6'b0}));
        end
        txn.due_cycle = cycle + latency();
        txn.phase     = PHASE_WAIT_GRANT;
      end
      TXN_VIRTUAL_READ: begin
        if (state.core_state == DIR_OWNED || chance(cfg.spurious_snoop)) begin
          send_snoop(SNP_SHARED, txn.line, txn);
          txn.phase = PHASE_SNOOP;
        end else finish_virtual(state, txn);
      end
      default: begin
        if (state.core_state != DIR_I || (txn.kind == TXN_VIRTUAL_WRITE && chance(cfg.spurious_snoop))) begin
          send_snoop(SNP_INVALIDATE, txn.line, txn);
          txn.phase = PHASE_SNOOP;
        end else finish_virtual(state, txn);
      end
    endcase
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
        if (mask[b]) data[8*b+:8] = ref_model.fresh_value({txn.line, 6'(b)});
      end
      memory.write_line(txn.line, data);
      ref_model.external_write(txn.hart, txn.line, mask, data);
      virtual_writes++;
    end
    if (txn.kind != TXN_INVALIDATE) state.other_copy = 1'b1;
    txn.phase = PHASE_DONE;
    txn.done  = 1'b1;
  endfunction

  function void send_grant(tnl_l2_line state, tnl_l2_txn txn);
    tnl_gnt_message message = new();
    bit             ownership = (txn.op != REQ_READ_SHARED);
    message.head       = '0;
    message.head.id    = txn.id;
    message.txn        = txn;
    message.ready_cycle = cycle;
    txn.error = ownership ? state.error_next_ownership : chance(cfg.grant_error);
    if (ownership) state.error_next_ownership = 1'b0;
    if (txn.op == REQ_UPGRADE && state.core_state == DIR_S) begin
      message.head.op    = GNT_GRANT;
      message.head.state = MESI_M;
      message.beats      = 1;
    end else begin
      message.head.op = GNT_DATA;
      message.beats   = 2;
      message.data    = memory.read_line(txn.line);
      if (!ownership) begin
        if (state.other_copy) message.head.state = MESI_S;
        else if (chance(cfg.grant_m_rate)) message.head.state = MESI_M;
        else message.head.state = chance(600) ? MESI_E : MESI_S;
      end else begin
        message.head.state = chance(cfg.grant_m_rate) ? MESI_M : MESI_E;
      end
    end
    message.head.error = txn.error;
    if (txn.error) begin
      grant_errors++;
      if (message.beats == 2) message.data = {8{rand64()}};
      if (ownership) bus_errors_expected[longint'(txn.line)]++;
    end else begin
      state.core_state = (message.head.state == MESI_S) ? DIR_S : DIR_OWNED;
      if (ownership) state.other_copy = 1'b0;
    end
    gnt_queue.push_back(message);
    txn.phase       = PHASE_SENDING;
    txn.phase_cycle = cycle;
  endfunction

  // ===========================================================================
  // Sample, at the end of each cycle
  // ===========================================================================
  function void sample();
    if (in_reset) return;
    if (vif.l2_req_valid && vif.l2_req_ready) accept_request(vif.l2_req);
    if (vif.l2_rsp_valid && vif.l2_rsp_ready) accept_rsp_flit(vif.l2_rsp);

    if (snoop_presented != null) begin
      if (vif.l2_snp_ready) begin
        tb_trace($sformatf("SNP %s snoop %0d line %h", snoop_presented.message.op.name(), snoop_presented.message.snoop_id,
                           {snoop_presented.message.line, 6'b0}));
        snoop_inflight.push_back(snoop_presented);
        snoop_presented = null;
      end
    end
    begin
      tnl_l2_snoop oldest = (snoop_inflight.size() != 0) ? snoop_inflight[0] : snoop_presented;
      if (oldest != null && vif.l2_rsp_ready) begin
        oldest.waited++;
        if (oldest.waited > snoop_wait_max) snoop_wait_max = oldest.waited;
        if (oldest.waited == 129) begin
          tb_fail($sformatf("snoop %0d (%s line %h) not answered within 128 cycles with RSP ready",
                            oldest.message.snoop_id, oldest.message.op.name(), {oldest.message.line, 6'b0}));
        end
      end
    end

    if (gnt_presented != null && vif.l2_gnt_ready) begin
      tnl_gnt_message message = gnt_presented;
      gnt_presented = null;
      tb_trace($sformatf("GNT %s id %0d state %s error %0d beat %0d", message.head.op.name(), message.head.id,
                         message.head.state.name(), message.head.error, message.sent));
      message.sent++;
      if (message.sent == message.beats) begin
        foreach (gnt_queue[i]) if (gnt_queue[i] == message) begin gnt_queue.delete(i); break; end
        if (message.head.op == GNT_WB_ACK) victim_by_id.delete(message.head.id);
        else begin
          message.txn.phase       = PHASE_WAIT_ACK;
          message.txn.phase_cycle = cycle;
          line_state(message.txn.line).grant_last_cycle = cycle;
          line_state(message.txn.line).grant_ops.push_back(message.head.op);
          if (message.head.op == GNT_DATA && !message.head.error) fills++;
          if (message.head.error && message.txn.op == REQ_READ_SHARED) ref_model.note_grant_error(message.txn.line);
        end
      end
    end

    if (vif.bus_error.valid) begin
      logic [LINE_ADDR_BITS-1:0] line = line_of(vif.bus_error.addr);
      longint unsigned           key = longint'(line);
      if (vif.bus_error.addr[5:0] != 0) tb_fail($sformatf("bus_error_o address %h is not a line address", vif.bus_error.addr));
      if (bus_errors_expected.exists(key) && bus_errors_expected[key] != 0) begin
        bus_errors_expected[key]--;
        void'(ref_model.drop_pending(line));
      end else begin
        tb_fail($sformatf("bus_error_o for line %h without a refused ownership grant", {line, 6'b0}));
      end
    end
  endfunction

  function void accept_request(l2_req_t request);
    logic [LINE_ADDR_BITS-1:0] line = line_of(request.addr);
    tnl_l2_txn                 txn;
    tnl_l2_line                state;
    tb_trace($sformatf("REQ %s id %0d line %h", request.op.name(), request.id, request.addr));
    requests++;
    if (request.addr[5:0] != 0) tb_fail($sformatf("%s id %0d with address %h, not a line address", request.op.name(), request.id, request.addr));
    if (!(request.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) begin
      tb_fail($sformatf("unexpected %s request for %h, the uncached path is not built", request.op.name(), request.addr));
      return;
    end
    if (request.size != 0 || request.mask != 0 || request.data != 0) begin
      tb_fail_late("uncached fields", $sformatf("%s id %0d line %h has uncached fields set (size %0d mask %h data %h), they must be 0",
                        request.op.name(), request.id, request.addr, request.size, request.mask, request.data));
    end
    if (request.id >= cfg.mshr_entries) tb_fail($sformatf("%s with id %0d beyond MSHR_ENTRIES", request.op.name(), request.id));
    if (request_by_id.exists(request.id)) begin
      tb_fail($sformatf("%s id %0d for line %h while id %0d still has %s for line %h in flight",
                        request.op.name(), request.id, request.addr, request.id, request_by_id[request.id].op.name(),
                        {request_by_id[request.id].line, 6'b0}));
      return;
    end
    if (victim_by_id.exists(request.id) && !victim_paired[request.id]) begin
      victim_paired[request.id] = 1'b1;
    end else if (victim_by_id.exists(request.id) && request.op != REQ_READ_SHARED
                 && last_request_by_id.exists(request.id)
                 && last_request_by_id[request.id].op == REQ_READ_SHARED
                 && line_of(last_request_by_id[request.id].addr) == line) begin
      // Follow-up of a ReadShared that a store merged onto, same allocation
    end else if (victim_by_id.exists(request.id)) begin
      tb_fail_late("id before WbAck", $sformatf("%s id %0d for line %h sent before the WbAck of the WriteBack or Evict of line %h by that id",
                        request.op.name(), request.id, request.addr, {victim_by_id[request.id][LINE_ADDR_BITS-1:0], 6'b0}));
    end
    foreach (victim_by_id[id]) begin
      if (victim_by_id[id] == longint'(line)) tb_fail($sformatf("%s for line %h before the WbAck of its WriteBack or Evict", request.op.name(), request.addr));
    end
    foreach (request_by_id[id]) begin
      if (request_by_id[id].line == line) tb_fail($sformatf("%s for line %h while %s id %0d for it is in flight", request.op.name(), request.addr, request_by_id[id].op.name(), id));
    end
    last_request_by_id[request.id] = request;
    txn = new();
    txn.kind        = TXN_CORE_REQUEST;
    txn.op          = request.op;
    txn.id          = request.id;
    txn.line        = line;
    request_by_id[request.id] = txn;
    state = line_state(line);
    state.waiting.push_back(txn);
    state.request_cycle = cycle;
    state.request_count++;
    state.request_ops.push_back(request.op);
    state.snooped_out   = 1'b0;
    mark_busy(line);
  endfunction

  function void accept_rsp_flit(l2_rsp_t flit);
    tb_trace($sformatf("RSP %s id %0d snoop %0d line %h shared %0d data %0d beat %0d last %0d",
                       flit.op.name(), flit.id, flit.snoop_id, {flit.line, 6'b0}, flit.shared, flit.has_data, flit.beat, flit.last));
    if (!rsp_middle) begin
      if (flit.op == RSP_WRITEBACK || (flit.op == RSP_SNOOP && flit.has_data)) begin
        if (flit.beat != 0 || flit.last) tb_fail($sformatf("first flit of %s line %h has beat %0d last %0d", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last));
        rsp_middle = 1'b1;
        rsp_first  = flit;
        return;
      end
      if (flit.beat != 0 || !flit.last) tb_fail($sformatf("single-flit %s line %h has beat %0d last %0d", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last));
      if (flit.has_data) tb_fail($sformatf("%s line %h has has_data set", flit.op.name(), {flit.line, 6'b0}));
      handle_rsp(flit, '0);
      return;
    end
    if (flit.op != rsp_first.op || flit.line != rsp_first.line || flit.id != rsp_first.id ||
        flit.snoop_id != rsp_first.snoop_id || flit.has_data != rsp_first.has_data || flit.shared != rsp_first.shared) begin
      tb_fail($sformatf("RSP flit %s line %h arrived between the two flits of %s line %h",
                        flit.op.name(), {flit.line, 6'b0}, rsp_first.op.name(), {rsp_first.line, 6'b0}));
    end
    if (flit.beat != 1 || !flit.last) tb_fail($sformatf("second flit of %s line %h has beat %0d last %0d", flit.op.name(), {flit.line, 6'b0}, flit.beat, flit.last));
    rsp_middle = 1'b0;
    handle_rsp(rsp_first, {flit.data, rsp_first.data});
  endfunction

  function void handle_rsp(l2_rsp_t head, logic [511:0] data);
    tnl_l2_line state = line_state(head.line);
    string      error;
    case (head.op)
      RSP_GRANT_ACK: begin
        tnl_l2_txn txn;
        if (!request_by_id.exists(head.id)) begin
          tb_fail($sformatf("GrantAck id %0d line %h with no grant outstanding", head.id, {head.line, 6'b0}));
          return;
        end
        txn = request_by_id[head.id];
        if (txn.line != head.line) tb_fail($sformatf("GrantAck id %0d names line %h, the grant was for %h", head.id, {head.line, 6'b0}, {txn.line, 6'b0}));
        if (txn.phase != PHASE_WAIT_ACK) tb_fail($sformatf("GrantAck id %0d line %h before its grant was delivered (%s)", head.id, {head.line, 6'b0}, txn.phase.name()));
        request_by_id.delete(head.id);
        txn.phase = PHASE_DONE;
        txn.done  = 1'b1;
        mark_busy(txn.line);
      end
      RSP_WRITEBACK, RSP_EVICT: begin
        if (victim_by_id.exists(head.id)) tb_fail($sformatf("%s id %0d line %h while id %0d waits for its WbAck", head.op.name(), head.id, {head.line, 6'b0}, head.id));
        foreach (request_by_id[id]) begin
          if (request_by_id[id].line == head.line) tb_fail($sformatf("%s of line %h while %s id %0d for that line is in flight", head.op.name(), {head.line, 6'b0}, request_by_id[id].op.name(), id));
        end
        if (head.op == RSP_WRITEBACK) begin
          writebacks++;
          if (state.core_state != DIR_OWNED) tb_fail($sformatf("WriteBack id %0d of line %h, which the core holds in %s", head.id, {head.line, 6'b0}, state.core_state.name()));
          error = ref_model.resolve_line(head.line, data, "WriteBack");
          if (error != "") tb_fail(error);
          memory.write_line(head.line, data);
        end else begin
          evicts++;
          // A victim taken by a snoop before its WriteBack or Evict left still sends an Evict
          if (state.core_state == DIR_I && !state.snooped_out) begin
            tb_fail($sformatf("Evict id %0d of line %h, which the core does not hold and no snoop took", head.id, {head.line, 6'b0}));
          end
          if (state.core_state == DIR_I && state.snooped_out) snooped_victims++;
          if (state.core_state == DIR_OWNED) begin
            error = ref_model.resolve_line(head.line, memory.read_line(head.line), "Evict (clean)");
            if (error != "") tb_fail(error);
          end
        end
        state.core_state  = DIR_I;
        state.snooped_out = 1'b0;
        victim_by_id[head.id]  = longint'(head.line);
        victim_paired[head.id] = request_by_id.exists(head.id);
        begin
          tnl_gnt_message message = new();
          message.head        = '0;
          message.head.op     = GNT_WB_ACK;
          message.head.id     = head.id;
          message.beats       = 1;
          message.ready_cycle = cycle + latency();
          gnt_queue.push_back(message);
        end
      end
      default: handle_snoop_response(head, data);
    endcase
  endfunction

  function void handle_snoop_response(l2_rsp_t head, logic [511:0] data);
    tnl_l2_snoop snoop;
    tnl_l2_line  state = line_state(head.line);
    string       error;
    if (snoop_inflight.size() == 0) begin
      tb_fail($sformatf("snoop response %0d for line %h with no snoop outstanding", head.snoop_id, {head.line, 6'b0}));
      return;
    end
    snoop = snoop_inflight.pop_front();
    if (head.snoop_id != snoop.message.snoop_id || head.line != snoop.message.line) begin
      tb_fail($sformatf("snoop response %0d line %h out of order, expected %0d line %h",
                        head.snoop_id, {head.line, 6'b0}, snoop.message.snoop_id, {snoop.message.line, 6'b0}));
      return;
    end
    if (snoop.message.op == SNP_INVALIDATE && head.shared) tb_fail($sformatf("SnpInvalidate of line %h answered with final state S", {head.line, 6'b0}));
    if (head.shared && state.core_state == DIR_I) tb_fail($sformatf("snoop of line %h answered S, the core does not hold it", {head.line, 6'b0}));
    if (head.has_data) begin
      if (state.core_state != DIR_OWNED) tb_fail($sformatf("snoop of line %h answered with data, the core holds it in %s", {head.line, 6'b0}, state.core_state.name()));
      error = ref_model.resolve_line(head.line, data, "snoop data");
      if (error != "") tb_fail(error);
      memory.write_line(head.line, data);
      snoop_data_answers++;
    end else if (state.core_state == DIR_OWNED) begin
      error = ref_model.resolve_line(head.line, memory.read_line(head.line), "snoop response without data");
      if (error != "") tb_fail(error);
    end
    if (state.core_state != DIR_I && !head.shared) state.snooped_out = 1'b1;
    state.core_state = head.shared ? DIR_S : DIR_I;
    if (snoop.txn != null) begin
      finish_virtual(state, snoop.txn);
      mark_busy(snoop.txn.line);
    end
  endfunction

endclass
