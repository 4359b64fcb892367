// =============================================================================
// tnl_mp_hart.svh : core model of one hart of the four-hart bench
// =============================================================================

class tnl_mp_op;

  // ===========================================================================
  // Program fields, kept when the op is fetched again
  // ===========================================================================
  int unsigned     serial;
  int unsigned     program_index;
  uop_type_e       kind;
  amo_op_e         amo_op;
  bit              aq;
  bit              rl;
  logic [3:0]      pred;
  logic [3:0]      succ;
  bit              tso;
  bit              io;
  logic [XLEN-1:0] addr;
  logic [11:0]     offset;
  mem_size_e       size;
  logic [XLEN-1:0] data;
  string           label;
  int              result_slot = -1;

  // ===========================================================================
  // Run state
  // ===========================================================================
  rob_tag_t             rob;
  lq_tag_t              lq;
  sq_tag_t              sq;
  logic [PREG_BITS-1:0] dest;
  bit                   has_dest;
  bit                   tags_known;
  longint               dispatch_cycle = -1;
  bit                   load_issued;
  bit                   sta_issued;
  bit                   std_issued;
  longint               issue_cycle = -1;
  bit                   completed;
  bit                   exc;
  exc_cause_e           cause;
  logic [XLEN-1:0]      tval;
  longint               complete_cycle = -1;
  bit                   refused;
  bit                   wb_valid;
  logic [XLEN-1:0]      wb_data;
  longint               wb_cycle = -1;
  longint               perform_cycle = -1;
  bit                   killed;
  longint               kill_cycle = -1;
  bit                   committed;
  bit                   write_registered;
  bit                   write_inferred;
  logic [XLEN-1:0]      inferred_data;
  tnl_mp_event          event_record;

  function tnl_mp_op refetch(int unsigned new_serial);
    tnl_mp_op copy = new();
    copy.serial        = new_serial;
    copy.program_index = program_index;
    copy.kind          = kind;
    copy.amo_op        = amo_op;
    copy.aq            = aq;
    copy.rl            = rl;
    copy.pred          = pred;
    copy.succ          = succ;
    copy.tso           = tso;
    copy.io            = io;
    copy.addr          = addr;
    copy.offset        = offset;
    copy.size          = size;
    copy.data          = data;
    copy.label         = label;
    copy.result_slot   = result_slot;
    return copy;
  endfunction

  function bit takes_lq();
    return kind != UOP_STORE;
  endfunction

  function bit takes_sq();
    return kind inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  function bit uses_load_port();
    return kind inside {UOP_LOAD, UOP_AMO, UOP_LR, UOP_SC};
  endfunction

  function bit uses_std();
    return kind inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  function int unsigned bytes();
    return 1 << size;
  endfunction

  function string describe();
    string text;
    case (kind)
      UOP_LOAD:  text = "load";
      UOP_STORE: text = "store";
      UOP_AMO:   text = {"amo", amo_name(amo_op)};
      UOP_LR:    text = "lr";
      UOP_SC:    text = "sc";
      default:   text = tso ? "fence.tso" : $sformatf("fence %s,%s", set_name(pred), set_name(succ));
    endcase
    if (aq) text = {text, ".aq"};
    if (rl) text = {text, ".rl"};
    if (label != "") text = {text, " ", label};
    text = {text, $sformatf(" #%0d rob=%s", serial, rob_str(rob))};
    if (kind != UOP_FENCE) text = {text, $sformatf(" pa=%h size=%0d", addr, bytes())};
    return text;
  endfunction

endclass

class tnl_mp_hart;

  virtual tnl_tb_if  vif;
  int unsigned       hart;
  tnl_tb_cfg         cfg;
  tnl_rvwmo_checker  rvwmo;
  tnl_mp_ref_model   ref_model;

  // ===========================================================================
  // Program and ROB
  // ===========================================================================
  tnl_mp_op    fetch_queue[$];
  tnl_mp_op    rob[$];
  tnl_mp_op    by_rob[int unsigned];
  tnl_mp_op    by_dest[int unsigned];
  tnl_mp_op    recent_killed[$];
  tnl_mp_op    waiting_load[$];
  tnl_mp_op    waiting_sta[$];
  tnl_mp_op    waiting_std[$];
  int unsigned dest_free[$];
  rob_tag_t    next_tag;
  int unsigned next_serial = 1;
  int unsigned next_program_index;

  // ===========================================================================
  // This cycle
  // ===========================================================================
  tnl_mp_op    load_pick[MAX_PIPES];
  tnl_mp_op    sta_pick;
  tnl_mp_op    std_pick;
  tnl_mp_op    dispatch_group[DISPATCH_WIDTH];
  bit          wake_pending[MAX_PIPES];
  logic [PREG_BITS-1:0] wake_dest[MAX_PIPES];
  bit          request_pending;
  rob_tag_t    request_rob;
  bit          in_reset = 1'b1;
  bit          nonint_seen;

  // ===========================================================================
  // Reservation bookkeeping for the checker
  // ===========================================================================
  int          last_lr = -1;
  bit          kill_since_lr;

  // ===========================================================================
  // Results and counters
  // ===========================================================================
  logic [XLEN-1:0] results[int unsigned];
  tnl_mp_op    new_writes[$];
  bit          hold_dispatch;
  int unsigned dispatched;
  int unsigned committed_ops;
  int unsigned flushes;
  int unsigned kills;
  int unsigned traps;
  int unsigned order_requests;
  int unsigned load_load_requests;
  int unsigned sc_passed;
  int unsigned sc_failed;
  int unsigned load_faults;
  int unsigned atomic_faults[int];
  longint      last_progress;
  bit          atomic_orphan;
  tnl_mp_event store_events[int unsigned];

  function new(virtual tnl_tb_if vif, int unsigned hart, tnl_tb_cfg cfg, tnl_rvwmo_checker rvwmo);
    this.vif     = vif;
    this.hart    = hart;
    this.cfg     = cfg;
    this.rvwmo = rvwmo;
    reset();
  endfunction

  function void reset();
    rob.delete();
    by_rob.delete();
    by_dest.delete();
    recent_killed.delete();
    waiting_load.delete();
    waiting_sta.delete();
    waiting_std.delete();
    dest_free.delete();
    for (int i = 0; i < (1 << PREG_BITS); i++) dest_free.push_back(i);
    next_tag        = '0;
    request_pending = 1'b0;
    for (int p = 0; p < MAX_PIPES; p++) begin
      wake_pending[p] = 1'b0;
      load_pick[p]    = null;
    end
    sta_pick = null;
    std_pick = null;
    for (int s = 0; s < DISPATCH_WIDTH; s++) dispatch_group[s] = null;
    last_progress = cycle;
  endfunction

  // ===========================================================================
  // Program construction
  // ===========================================================================
  function tnl_mp_op new_op(uop_type_e kind, logic [XLEN-1:0] addr, mem_size_e size, string label = "");
    tnl_mp_op op = new();
    op.serial        = next_serial++;
    op.program_index = next_program_index++;
    op.kind          = kind;
    op.addr          = addr;
    op.size          = size;
    op.label         = label;
    op.offset        = 12'(rand_below(4096));
    op.io            = (addr[PA_BITS-1:28] == 16'h0001);
    return op;
  endfunction

  function tnl_mp_op new_fence(logic [3:0] pred, logic [3:0] succ, bit tso = 0);
    tnl_mp_op op = new_op(UOP_FENCE, '0, SIZE_8);
    op.pred = pred;
    op.succ = succ;
    op.tso  = tso;
    return op;
  endfunction

  // Store data is drawn per byte from the checker so that loads name their store
  function void fresh_data(tnl_mp_op op);
    for (int i = 0; i < int'(op.bytes()); i++) op.data[8*i+:8] = rvwmo.fresh_value(op.addr[PA_BITS-1:0] + PA_BITS'(i));
  endfunction

  function void push(tnl_mp_op op);
    fetch_queue.push_back(op);
  endfunction

  function bit idle();
    return fetch_queue.size() == 0 && rob.size() == 0;
  endfunction

  function rob_tag_t commit_pointer();
    return (rob.size() != 0) ? rob[0].rob : next_tag;
  endfunction

  // ===========================================================================
  // Drive, at the start of each cycle
  // ===========================================================================
  function void drive();
    bit trap;
    bit flushed;
    vif.dispatch_valid   = '0;
    vif.issue_load_valid = '0;
    vif.issue_sta_valid  = 1'b0;
    vif.issue_std_valid  = 1'b0;
    vif.flush_valid      = 1'b0;
    vif.kill             = 1'b0;
    vif.sfence_valid     = 1'b0;
    for (int p = 0; p < MAX_PIPES; p++) load_pick[p] = null;
    sta_pick = null;
    std_pick = null;
    for (int s = 0; s < DISPATCH_WIDTH; s++) dispatch_group[s] = null;
    if (in_reset) begin
      vif.commit_ptr = '0;
      return;
    end
    while (recent_killed.size() != 0 && recent_killed[0].kill_cycle + 16 < cycle) void'(recent_killed.pop_front());

    trap = commit_stage();
    issue_stage();
    flushed = flush_stage(trap);
    if (!flushed) dispatch_stage();
    vif.commit_ptr = commit_pointer();
    if (idle()) last_progress = cycle;
  endfunction

  // ===========================================================================
  // Commit, and the events for the checker
  // ===========================================================================
  function bit commit_stage();
    int budget = chance(cfg.commit_rate) ? rand_range(1, RETIRE_WIDTH) : 0;
    while (budget > 0 && rob.size() != 0) begin
      tnl_mp_op op = rob[0];
      if (!op.completed) break;
      if (request_pending && !rob_older(op.rob, request_rob)) break;
      if (op.exc) begin
        if (vif.nonint) break;
        check_exception(op);
        return 1'b1;
      end
      if (op.kind != UOP_STORE && op.kind != UOP_FENCE && !op.wb_valid) begin
        tb_fail($sformatf("hart %0d: %s completed without data", hart, op.describe()));
        return 1'b0;
      end
      log_event(op);
      if (op.kind == UOP_STORE && !op.io) begin
        store_events[op.serial] = op.event_record;
        register_store(op);
      end
      if (op.takes_sq()) ref_model.note_sq_commit(hart);
      if (op.kind != UOP_LOAD && (op.kind != UOP_STORE || op.io)) ref_model.barriers[hart]++;
      if (op.result_slot >= 0) results[op.result_slot] = op.wb_data;
      op.committed = 1'b1;
      tb_trace($sformatf("hart %0d commit %s data %h", hart, op.describe(), op.wb_data));
      retire(op);
      void'(rob.pop_front());
      committed_ops++;
      last_progress = cycle;
      budget--;
    end
    return 1'b0;
  endfunction

  // A store enters the home's model as it commits, after the barriers
  // committed ahead of it and before any committed behind it
  function void register_store(tnl_mp_op op);
    tnl_op write = store_access(op);
    write.kind       = UOP_STORE;
    write.serial     = op.serial;
    write.store_data = op.data;
    ref_model.commit_store(write);
    op.write_registered = 1'b1;
  endfunction

  function tnl_op store_access(tnl_mp_op op);
    tnl_op access = new();
    access.hart  = hart;
    access.bytes = op.bytes();
    for (int b = 0; b < int'(op.bytes()); b++) access.byte_paddr[b] = op.addr[PA_BITS-1:0] + PA_BITS'(b);
    return access;
  endfunction

  // A load takes an access fault only from a refused fill of its line that
  // reached this hart while it was in flight, and an AMO or LR only from the
  // refused grant of its own ownership request, the AMO with a store access
  // fault and the LR with a load access fault. The op leaves no event and is
  // fetched again after the trap. A refused AMO or LR must not have performed.
  function void check_exception(tnl_mp_op op);
    logic [LINE_ADDR_BITS-1:0] line = line_of(op.addr[PA_BITS-1:0]);
    bit                        atomic = op.kind inside {UOP_AMO, UOP_LR};
    bit                        refused;
    exc_cause_e                expected;
    expected = (op.kind == UOP_AMO) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    if (atomic) refused = op.refused;
    else refused = op.kind == UOP_LOAD && ref_model.refused_between(hart, line, op.dispatch_cycle, op.complete_cycle);
    if (op.io || !refused) begin
      tb_fail($sformatf("hart %0d: %s raised cause %0d tval %h, and no grant %s was refused while it was in flight",
                        hart, op.describe(), op.cause, op.tval, atomic ? "of its own ownership request" : "of its line"));
      return;
    end
    if (op.cause != expected || op.tval != op.addr) begin
      tb_fail($sformatf("hart %0d: %s raised cause %0d tval %h after its refused grant, expected cause %0d tval %h",
                        hart, op.describe(), op.cause, op.tval, expected, op.addr));
      return;
    end
    if (atomic && op.perform_cycle >= 0) begin
      tb_fail($sformatf("hart %0d: %s raised nonint_o in cycle %0d and then faulted with cause %0d", hart, op.describe(), op.perform_cycle, op.cause));
      return;
    end
    if (op.write_inferred) begin
      tb_fail($sformatf("hart %0d: %s faulted with cause %0d after its write left the hart", hart, op.describe(), op.cause));
      return;
    end
    if (atomic) begin
      if (!atomic_faults.exists(int'(op.cause))) atomic_faults[int'(op.cause)] = 0;
      atomic_faults[int'(op.cause)]++;
    end else begin
      load_faults++;
    end
    tb_trace($sformatf("hart %0d trap %s cause %0d", hart, op.describe(), op.cause));
  endfunction

  function void log_event(tnl_mp_op op);
    tnl_mp_event ev = new();
    logic [63:0] written;
    ev.hart           = hart;
    ev.kind           = op.kind;
    ev.amo_op         = op.amo_op;
    ev.aq             = op.aq;
    ev.rl             = op.rl;
    ev.io             = op.io;
    ev.pred           = op.pred;
    ev.succ           = op.succ;
    ev.tso            = op.tso;
    ev.addr           = op.addr[PA_BITS-1:0];
    ev.bytes          = (op.kind == UOP_FENCE) ? 0 : op.bytes();
    ev.dispatch_cycle = op.dispatch_cycle;
    ev.read_cycle     = op.wb_cycle;
    ev.commit_cycle   = cycle;
    ev.perform_cycle  = (op.perform_cycle >= 0) ? op.perform_cycle : cycle;
    ev.reads          = op.kind inside {UOP_LOAD, UOP_AMO, UOP_LR};
    ev.writes         = op.kind inside {UOP_STORE, UOP_AMO};
    written           = op.data;
    if (op.kind == UOP_AMO) written = amo_apply(op.amo_op, op.bytes(), op.wb_data, op.data);
    if (op.kind == UOP_SC) begin
      if (op.wb_data > 1) tb_fail($sformatf("hart %0d: %s returned %h, an SC returns 0 or 1", hart, op.describe(), op.wb_data));
      ev.writes = (op.wb_data == 0);
      if (ev.writes) sc_passed++;
      else sc_failed++;
      ev.pair            = last_lr;
      ev.killed_since_lr = kill_since_lr;
      last_lr            = -1;
    end
    for (int i = 0; i < 8; i++) begin
      ev.rdata[i] = op.wb_data[8*i+:8];
      ev.wdata[i] = written[8*i+:8];
    end
    ev.note = op.label;
    op.event_record = ev;
    rvwmo.add_event(ev);
    if (op.kind == UOP_LR) begin
      last_lr       = ev.id;
      kill_since_lr = 1'b0;
    end
    if (op.kind == UOP_SC && ev.pair >= 0) rvwmo.events[ev.pair].pair = ev.id;
  endfunction

  function void retire(tnl_mp_op op);
    by_rob.delete(rob_key(op.rob));
    if (op.has_dest) begin
      by_dest.delete(op.dest);
      dest_free.push_back(op.dest);
    end
  endfunction

  // ===========================================================================
  // Issue in random order, at least two cycles after dispatch
  // ===========================================================================
  function tnl_mp_op pick(ref tnl_mp_op waiting[$], input bit load_port);
    tnl_mp_op candidates[$];
    foreach (waiting[i]) begin
      tnl_mp_op op = waiting[i];
      bit       taken = 1'b0;
      if (!op.tags_known || op.killed || cycle < op.dispatch_cycle + 2) continue;
      if (load_port) for (int p = 0; p < MAX_PIPES; p++) if (load_pick[p] == op) taken = 1'b1;
      if (!taken) candidates.push_back(op);
    end
    if (candidates.size() == 0) return null;
    return candidates[rand_below(candidates.size())];
  endfunction

  function void issue_stage();
    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      if (vif.issue_load_ready[p] && chance(cfg.issue_rate)) begin
        tnl_mp_op op = pick(waiting_load, 1);
        if (op != null) begin
          load_pick[p] = op;
          vif.issue_load_valid[p]    = 1'b1;
          vif.issue_load[p]          = '0;
          vif.issue_load[p].uop_type = op.kind;
          vif.issue_load[p].lq       = op.lq;
          vif.issue_load[p].sq       = op.sq;
          vif.issue_load[p].rob      = op.rob;
          vif.issue_load[p].dest     = op.dest;
          vif.issue_load[p].base     = op.addr - {{52{op.offset[11]}}, op.offset};
          vif.issue_load[p].offset   = op.offset;
          vif.issue_load[p].size     = op.size;
          vif.issue_load[p].sign     = (op.kind != UOP_LOAD);
          vif.issue_load[p].fp       = 1'b0;
        end
      end
    end
    if (vif.issue_sta_ready && chance(cfg.issue_rate)) begin
      sta_pick = pick(waiting_sta, 0);
      if (sta_pick != null) begin
        vif.issue_sta_valid  = 1'b1;
        vif.issue_sta.sq     = sta_pick.sq;
        vif.issue_sta.rob    = sta_pick.rob;
        vif.issue_sta.base   = sta_pick.addr - {{52{sta_pick.offset[11]}}, sta_pick.offset};
        vif.issue_sta.offset = sta_pick.offset;
        vif.issue_sta.size   = sta_pick.size;
      end
    end
    if (vif.issue_std_ready && chance(cfg.issue_rate)) begin
      std_pick = pick(waiting_std, 0);
      if (std_pick != null) begin
        vif.issue_std_valid = 1'b1;
        vif.issue_std.sq    = std_pick.sq;
        vif.issue_std.data  = std_pick.data;
      end
    end
  endfunction

  // ===========================================================================
  // Flushes: ordering requests, random flushes and kills
  // ===========================================================================
  // Random flushes spare the head and kills wait for nonint_o low, as a core
  // takes neither a mispredict nor an interrupt on an op that has performed.
  function bit flush_stage(bit trap);
    int target = -1;
    if (trap) begin
      request_pending = 1'b0;
      remove_from(0, 1'b1);
      traps++;
      kill_since_lr = 1'b1;
      return 1'b1;
    end
    if (rob.size() != 0 && !vif.nonint && cfg.kill_rate != 0 && chance(cfg.kill_rate)) begin
      request_pending = 1'b0;
      remove_from(0, 1'b1);
      kills++;
      kill_since_lr = 1'b1;
      return 1'b1;
    end
    if (request_pending) begin
      foreach (rob[i]) if (rob[i].rob == request_rob) target = i;
    end
    if (target < 0 && rob.size() > 1 && cfg.flush_rate != 0 && chance(cfg.flush_rate)) target = rand_range(1, rob.size() - 1);
    request_pending = 1'b0;
    if (target < 0) return 1'b0;
    remove_from(target, 1'b0);
    flushes++;
    return 1'b1;
  endfunction

  function void remove_from(int first, bit kill);
    tnl_mp_op removed[$];
    rob_tag_t from_tag;
    from_tag = (rob.size() != 0) ? rob[first].rob : next_tag;
    while (rob.size() > first) removed.push_front(rob.pop_back());
    foreach (removed[i]) begin
      tnl_mp_op op = removed[i];
      if (op.kind inside {UOP_AMO, UOP_LR} && op.load_issued && !op.completed) atomic_orphan = 1'b1;
      op.killed     = 1'b1;
      op.kill_cycle = cycle;
      retire(op);
      recent_killed.push_back(op);
      foreach (waiting_load[j]) if (waiting_load[j] == op) begin waiting_load.delete(j); break; end
      foreach (waiting_sta[j]) if (waiting_sta[j] == op) begin waiting_sta.delete(j); break; end
      foreach (waiting_std[j]) if (waiting_std[j] == op) begin waiting_std.delete(j); break; end
    end
    for (int i = removed.size() - 1; i >= 0; i--) fetch_queue.push_front(removed[i].refetch(next_serial++));
    next_tag = from_tag;
    tb_trace($sformatf("hart %0d %s from rob %s, %0d ops removed", hart, choose(kill, "kill", "flush"), rob_str(from_tag), removed.size()));
    if (kill) vif.kill = 1'b1;
    else begin
      vif.flush_valid = 1'b1;
      vif.flush_rob   = from_tag;
    end
  endfunction

  // ===========================================================================
  // Dispatch a group that fits the free counts
  // ===========================================================================
  function void dispatch_stage();
    int unsigned lq_left;
    int unsigned sq_left;
    int unsigned want;
    int unsigned taken;
    if (hold_dispatch || fetch_queue.size() == 0 || !chance(cfg.dispatch_rate)) return;
    lq_left = vif.lq_free;
    sq_left = vif.sq_free;
    want    = rand_range(1, DISPATCH_WIDTH);
    taken   = 0;
    for (int slot = 0; slot < DISPATCH_WIDTH && taken < want && fetch_queue.size() != 0; slot++) begin
      tnl_mp_op op = fetch_queue[0];
      if (cfg.sparse_slots != 0 && chance(cfg.sparse_slots)) continue;
      if (op.takes_lq() && lq_left == 0) break;
      if (op.takes_sq() && sq_left == 0) break;
      if (op.kind != UOP_STORE && op.kind != UOP_FENCE && dest_free.size() == 0) break;
      if (rob_distance(commit_pointer(), next_tag, cfg.rob_entries) + 2 >= cfg.rob_entries) break;
      void'(fetch_queue.pop_front());
      if (cfg.rob_gap_rate != 0 && chance(cfg.rob_gap_rate)) next_tag = rob_next(next_tag, cfg.rob_entries);
      op.rob            = next_tag;
      next_tag          = rob_next(next_tag, cfg.rob_entries);
      op.dispatch_cycle = cycle;
      if (op.takes_lq()) lq_left--;
      if (op.takes_sq()) sq_left--;
      if (op.kind != UOP_STORE && op.kind != UOP_FENCE) begin
        op.dest     = dest_free.pop_front();
        op.has_dest = 1'b1;
        by_dest[op.dest] = op;
      end
      if (op.uses_load_port()) waiting_load.push_back(op);
      if (op.kind == UOP_STORE) waiting_sta.push_back(op);
      if (op.uses_std()) waiting_std.push_back(op);
      by_rob[rob_key(op.rob)] = op;
      rob.push_back(op);
      dispatch_group[slot] = op;
      vif.dispatch_valid[slot]          = 1'b1;
      vif.dispatch_uop[slot]            = '0;
      vif.dispatch_uop[slot].uop_type   = op.kind;
      vif.dispatch_uop[slot].amo_op     = op.amo_op;
      vif.dispatch_uop[slot].aq         = op.aq;
      vif.dispatch_uop[slot].rl         = op.rl;
      vif.dispatch_uop[slot].fence_pred = op.tso ? 4'b0011 : op.pred;
      vif.dispatch_uop[slot].fence_succ = op.tso ? 4'b0011 : op.succ;
      vif.dispatch_uop[slot].fence_tso  = op.tso;
      vif.dispatch_uop[slot].rob        = op.rob;
      vif.dispatch_uop[slot].pc         = 64'h8000_0000 + 64'(hart) * 64'h10_0000 + 4 * longint'(op.program_index);
      dispatched++;
      taken++;
      tb_trace($sformatf("hart %0d dispatch slot %0d %s", hart, slot, op.describe()));
    end
  endfunction

  // ===========================================================================
  // Sample, at the end of each cycle
  // ===========================================================================
  function void sample();
    if (in_reset) return;
    // An AMO or passing SC at the head is performed when nonint_o rises
    if (vif.nonint && !nonint_seen && rob.size() != 0 && rob[0].perform_cycle < 0) rob[0].perform_cycle = cycle;
    nonint_seen = vif.nonint;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (dispatch_group[slot] == null) continue;
      dispatch_group[slot].lq         = vif.dispatch_lq[slot];
      dispatch_group[slot].sq         = vif.dispatch_sq[slot];
      dispatch_group[slot].tags_known = 1'b1;
    end
    sample_issue();
    note_store_backlog();

    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      writeback_t  wb   = vif.writeback[p];
      wakeup_t     wake = vif.wakeup[p];
      completion_t comp = vif.completion[p];
      tnl_mp_op    data_op = null;
      if (wake_pending[p] && (!wb.valid || wb.dest != wake_dest[p])) begin
        tb_fail($sformatf("hart %0d: wakeup of dest %0d on pipe %0d has no writeback or cancel of that dest next cycle", hart, wake_dest[p], p));
      end else if (!wake_pending[p] && wb.valid) begin
        tb_fail($sformatf("hart %0d: writeback on pipe %0d (dest %0d) without a wakeup", hart, p, wb.dest));
      end
      if (wb.valid && !wb.cancel && wake_pending[p]) data_op = sample_data(p, wb);
      wake_pending[p] = wake.valid;
      wake_dest[p]    = wake.dest;
      if (comp.valid) sample_completion(p, comp, data_op);
      else if (data_op != null) tb_fail($sformatf("hart %0d: %s wrote back data without a completion", hart, data_op.describe()));
    end
    if (vif.completion[cfg.load_pipes].valid) sample_completion(cfg.load_pipes, vif.completion[cfg.load_pipes], null);
    if (vif.flush_request.valid) sample_flush_request(vif.flush_request);
  endfunction

  // A committed store may still wait in the SQ unless the free count covers
  // every SQ entry that an op dispatched before this cycle holds
  function void note_store_backlog();
    int unsigned held = 0;
    foreach (rob[i]) if (rob[i].takes_sq() && rob[i].dispatch_cycle < longint'(cycle)) held++;
    ref_model.store_backlog[hart] = (int'(vif.sq_free) + held < int'(cfg.sq_entries));
    ref_model.note_sq_backlog(hart, int'(cfg.sq_entries) - int'(vif.sq_free) - int'(held));
  endfunction

  function void sample_issue();
    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      tnl_mp_op op = load_pick[p];
      if (op != null && vif.issue_load_ready[p]) begin
        op.load_issued = 1'b1;
        op.issue_cycle = cycle;
        foreach (waiting_load[i]) if (waiting_load[i] == op) begin waiting_load.delete(i); break; end
      end
    end
    if (sta_pick != null && vif.issue_sta_ready) begin
      sta_pick.sta_issued = 1'b1;
      foreach (waiting_sta[i]) if (waiting_sta[i] == sta_pick) begin waiting_sta.delete(i); break; end
    end
    if (std_pick != null && vif.issue_std_ready) begin
      std_pick.std_issued = 1'b1;
      foreach (waiting_std[i]) if (waiting_std[i] == std_pick) begin waiting_std.delete(i); break; end
    end
  endfunction

  function tnl_mp_op find_killed(rob_tag_t tag);
    for (int i = recent_killed.size() - 1; i >= 0; i--) if (recent_killed[i].rob == tag) return recent_killed[i];
    return null;
  endfunction

  function tnl_mp_op sample_data(int p, writeback_t wb);
    tnl_mp_op op = null;
    if (by_dest.exists(wb.dest)) op = by_dest[wb.dest];
    else begin
      for (int i = recent_killed.size() - 1; i >= 0; i--) begin
        if (recent_killed[i].has_dest && recent_killed[i].dest == wb.dest) begin
          op = recent_killed[i];
          break;
        end
      end
    end
    if (op == null) begin
      tb_fail($sformatf("hart %0d: data writeback on pipe %0d for dest %0d, which no op in flight has", hart, p, wb.dest));
      return null;
    end
    if (op.killed) begin
      if (op.kill_cycle < cycle) tb_fail($sformatf("hart %0d: %s wrote back data after its flush in cycle %0d", hart, op.describe(), op.kill_cycle));
      return null;
    end
    if (wb.rob != op.rob) tb_fail($sformatf("hart %0d: %s wrote back with ROB tag %s", hart, op.describe(), rob_str(wb.rob)));
    if (op.wb_valid) tb_fail($sformatf("hart %0d: %s wrote back data twice", hart, op.describe()));
    op.wb_valid = 1'b1;
    op.wb_data  = wb.data;
    op.wb_cycle = cycle;
    return op;
  endfunction

  function void sample_completion(int port, completion_t comp, tnl_mp_op data_op);
    tnl_mp_op op;
    if (by_rob.exists(rob_key(comp.rob))) op = by_rob[rob_key(comp.rob)];
    else begin
      op = find_killed(comp.rob);
      if (op == null || op.kill_cycle != cycle) begin
        tb_fail($sformatf("hart %0d: completion on port %0d for ROB tag %s, which is not in flight", hart, port, rob_str(comp.rob)));
      end
      return;
    end
    if ((port == int'(cfg.load_pipes)) != (op.kind == UOP_STORE)) begin
      tb_fail($sformatf("hart %0d: %s completed on port %0d", hart, op.describe(), port));
    end
    if (op.kind != UOP_STORE && op.kind != UOP_FENCE && !comp.exc && data_op != op) begin
      tb_fail($sformatf("hart %0d: %s completed without its data writeback in that cycle", hart, op.describe()));
    end
    if (op.completed) tb_fail($sformatf("hart %0d: %s completed twice", hart, op.describe()));
    op.completed      = 1'b1;
    op.complete_cycle = cycle;
    if (op.kind inside {UOP_AMO, UOP_LR}) atomic_orphan = 1'b0;
    op.exc            = comp.exc;
    op.cause          = comp.cause;
    op.tval           = comp.tval;
    if (comp.exc && op.wb_valid) tb_fail($sformatf("hart %0d: %s completed with an exception after writing back data", hart, op.describe()));
    if (op.refused && !comp.exc) begin
      tb_fail($sformatf("hart %0d: %s completed without an exception after the grant of its ownership request was refused",
                        hart, op.describe()));
    end
    if (!comp.exc && (op.kind == UOP_AMO || (op.kind == UOP_SC && op.wb_data == 0))) new_writes.push_back(op);
    if (op.kind == UOP_FENCE) op.wb_cycle = cycle;
  endfunction

  function void sample_flush_request(flush_request_t request);
    tnl_mp_op op;
    if (request.cause == FLUSH_ORDER) order_requests++;
    else load_load_requests++;
    if (!by_rob.exists(rob_key(request.rob))) begin
      op = find_killed(request.rob);
      if (op == null || op.kill_cycle != cycle) tb_fail($sformatf("hart %0d: flush request names ROB tag %s, which is not in flight", hart, rob_str(request.rob)));
      return;
    end
    op = by_rob[rob_key(request.rob)];
    if (!(op.kind inside {UOP_LOAD, UOP_LR})) tb_fail($sformatf("hart %0d: flush request names %s, not a load", hart, op.describe()));
    else if (request.cause == FLUSH_ORDER && !op.wb_valid) begin
      tb_fail_late("flush without data", $sformatf("hart %0d: ordering flush request names %s, which has written back no data",
                                                    hart, op.describe()));
    end
    if (!request_pending || rob_older(request.rob, request_rob)) request_rob = request.rob;
    request_pending = 1'b1;
  endfunction

endclass
