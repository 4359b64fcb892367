// =============================================================================
// tnl_core_model.svh : bus-functional out-of-order core
// =============================================================================

typedef struct {
  longint       cycle;
  rob_tag_t     rob;
  int           serial;
  flush_cause_e cause;
} tb_flush_request_t;

class tnl_core_model;

  virtual tnl_tb_if vif;
  tnl_tb_cfg        cfg;
  tnl_ref_model     ref_model;
  tnl_xlate_model   xlate;
  tnl_io_device     device;
  int unsigned      hart;

  // ===========================================================================
  // Program and ROB
  // ===========================================================================
  tnl_op       fetch_queue[$];
  tnl_op       rob[$];
  tnl_op       by_rob[int unsigned];
  tnl_op       by_dest[int unsigned];
  tnl_op       lq_owner[int unsigned];
  tnl_op       sq_owner[int unsigned];
  tnl_op       recent_killed[$];
  longint      committed_at[int unsigned];
  tnl_op       waiting_load[$];
  tnl_op       waiting_sta[$];
  tnl_op       waiting_std[$];
  int unsigned dest_free[$];
  rob_tag_t    next_tag;
  int unsigned next_serial = 1;
  int unsigned next_program_index;

  // ===========================================================================
  // This cycle
  // ===========================================================================
  tnl_op       load_pick[MAX_PIPES];
  tnl_op       sta_pick;
  tnl_op       std_pick;
  tnl_op       dispatch_group[DISPATCH_WIDTH];
  bit          wake_pending[MAX_PIPES];
  logic [PREG_BITS-1:0] wake_dest[MAX_PIPES];
  bit          request_pending;
  rob_tag_t    request_rob;
  tnl_op       directed_flush;
  tnl_op       wanted_flush;
  bit          directed_kill;
  tnl_op       head_now;
  tnl_op       head_before;
  bit          in_reset = 1'b1;
  bit          nonint_before;
  tnl_op       nonint_op;
  bit          nonint_rise_check;
  longint      nonint_rise_cycle;

  // ===========================================================================
  // Controls and results visible to tests
  // ===========================================================================
  bit          hold_commit;
  bit          hold_flush;
  bit          hold_dispatch;
  bit          sfence_active;
  sfence_t     sfence_payload;
  int unsigned sfences_done;
  int unsigned committed_loads;
  int unsigned committed_stores;
  int unsigned traps;
  int unsigned flushes;
  int unsigned kills;
  int unsigned dispatched;
  longint      last_progress;
  tb_flush_request_t requests[$];
  tnl_op       trapped[$];

  // Atomics, reservation and I/O
  tnl_op       io_program[$];
  int unsigned io_log_seen;
  bit          reservation_valid;
  logic [PA_BITS-1:0] reservation_paddr;
  int unsigned reservation_seq;
  longint      reservation_cycle;
  int unsigned committed_atomics;
  int unsigned committed_io;
  int unsigned sc_passed;
  int unsigned sc_failed;
  int unsigned kills_deferred;
  int unsigned flushes_deferred;
  int unsigned flush_requests_order;
  int unsigned flush_requests_loadload;
  int unsigned flush_requests_no_data;
  int unsigned load_cancels;
  int unsigned order_cancels;
  tnl_op       committed_ops[int unsigned];   // last committed copy, by program index
  longint      reset_release_cycle = -1;
  longint      first_dispatch_cycle = -1;
  longint      first_issue_cycle = -1;
  longint      first_issuable_cycle = -1;

  function new(virtual tnl_tb_if vif, tnl_tb_cfg cfg, tnl_ref_model ref_model, tnl_xlate_model xlate,
               int unsigned hart = 0);
    this.vif       = vif;
    this.cfg       = cfg;
    this.ref_model = ref_model;
    this.xlate     = xlate;
    this.hart      = hart;
    reset();
  endfunction

  // ===========================================================================
  // Reset: everything in flight is lost
  // ===========================================================================
  function void reset();
    rob.delete();
    by_rob.delete();
    by_dest.delete();
    lq_owner.delete();
    sq_owner.delete();
    recent_killed.delete();
    committed_at.delete();
    waiting_load.delete();
    waiting_sta.delete();
    waiting_std.delete();
    dest_free.delete();
    for (int i = 0; i < (1 << PREG_BITS); i++) dest_free.push_back(i);
    next_tag        = '0;
    request_pending = 1'b0;
    directed_flush  = null;
    wanted_flush    = null;
    directed_kill   = 1'b0;
    head_now        = null;
    head_before     = null;
    sfence_active   = 1'b0;
    nonint_before   = 1'b0;
    nonint_op       = null;
    nonint_rise_check = 1'b0;
    reservation_valid = 1'b0;
    ref_model.window_atomic[hart] = null;
    io_program.delete();
    if (device != null) io_log_seen = device.log.size();
    for (int p = 0; p < MAX_PIPES; p++) begin
      wake_pending[p] = 1'b0;
      load_pick[p]    = null;
    end
    sta_pick = null;
    std_pick = null;
    for (int s = 0; s < DISPATCH_WIDTH; s++) dispatch_group[s] = null;
    last_progress = cycle;
    reset_release_cycle  = cycle;
    first_dispatch_cycle = -1;
    first_issue_cycle    = -1;
    first_issuable_cycle = -1;
  endfunction

  // The copy of a program op that committed, after any flushes
  function tnl_op final_op(tnl_op op);
    return committed_ops.exists(op.program_index) ? committed_ops[op.program_index] : null;
  endfunction

  // ===========================================================================
  // Program construction
  // ===========================================================================
  function tnl_op new_op(bit is_store, logic [XLEN-1:0] vaddr, mem_size_e size,
                         bit sign = 0, bit fp = 0, string label = "");
    tnl_op op = new();
    op.hart          = hart;
    op.serial        = next_serial++;
    op.program_index = next_program_index++;
    op.is_store      = is_store;
    op.kind          = is_store ? UOP_STORE : UOP_LOAD;
    op.vaddr         = vaddr;
    op.size          = size;
    op.sign          = sign;
    op.fp            = fp;
    op.label         = label;
    op.offset        = 12'(rand_below(4096));
    op.base          = vaddr - {{52{op.offset[11]}}, op.offset};
    op.store_data    = rand64();
    return op;
  endfunction

  function tnl_op new_atomic(uop_type_e kind, logic [XLEN-1:0] vaddr, mem_size_e size, amo_op_e amo_op = AMO_ADD,
                            bit aq = 0, bit rl = 0, string label = "");
    tnl_op op = new_op(0, vaddr, size, 0, 0, label);
    op.kind   = kind;
    op.amo_op = amo_op;
    op.aq     = aq;
    op.rl     = rl;
    op.sign   = 1'b1;
    op.offset = 12'(rand_below(4096));
    op.base   = vaddr - {{52{op.offset[11]}}, op.offset};
    // An AMO operand is any value, an SC stores fresh bytes like a store
    op.fresh_data = (kind == UOP_SC);
    return op;
  endfunction

  function tnl_op new_fence(logic [3:0] pred, logic [3:0] succ, bit tso = 0, string label = "");
    tnl_op op = new_op(0, '0, SIZE_1, 0, 0, label);
    op.kind       = UOP_FENCE;
    op.fence_pred = pred;
    op.fence_succ = succ;
    op.fence_tso  = tso;
    return op;
  endfunction

  function void push(tnl_op op);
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
    vif.dispatch_valid    = '0;
    vif.issue_load_valid  = '0;
    vif.issue_sta_valid   = 1'b0;
    vif.issue_std_valid   = 1'b0;
    vif.flush_valid       = 1'b0;
    vif.kill              = 1'b0;
    vif.window_fault_kill = 1'b0;
    vif.sfence_valid      = 1'b0;
    for (int p = 0; p < MAX_PIPES; p++) load_pick[p] = null;
    sta_pick = null;
    std_pick = null;
    for (int s = 0; s < DISPATCH_WIDTH; s++) dispatch_group[s] = null;
    if (in_reset) begin
      drive_reset_noise();
      return;
    end
    head_before = head_now;
    while (recent_killed.size() != 0 && recent_killed[0].kill_cycle + 16 < cycle) void'(recent_killed.pop_front());

    begin
      bit trap;
      trap = commit_stage();
      // The op the DUT sees at commit_ptr_i this cycle, even if a kill removes it now
      head_now = (rob.size() != 0) ? rob[0] : null;
      issue_stage();
      if (!flush_stage(trap)) dispatch_stage();
    end

    vif.commit_ptr   = commit_pointer();
    vif.sfence_valid = sfence_active;
    vif.sfence       = sfence_payload;
    if (rob.size() == 0) last_progress = cycle;
  endfunction

  // Inputs are offered during reset, which the block must ignore
  function void drive_reset_noise();
    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      vif.issue_load_valid[p] = chance(500);
      vif.issue_load[p]       = {rand64(), rand64(), rand64()};
    end
    vif.issue_sta_valid = chance(500);
    vif.issue_sta       = {rand64(), rand64()};
    vif.issue_std_valid = chance(500);
    vif.issue_std       = {rand64(), rand64()};
    vif.commit_ptr      = '0;
  endfunction

  // ===========================================================================
  // Commit from the head, and the trap of a faulting head
  // ===========================================================================
  function bit commit_stage();
    int budget;
    if (hold_commit) return 1'b0;
    budget = cfg.greedy ? RETIRE_WIDTH : (chance(cfg.commit_rate) ? rand_range(1, RETIRE_WIDTH) : 0);
    while (budget > 0 && rob.size() != 0) begin
      tnl_op op = rob[0];
      if (!op.completed || op.hold_commit) break;
      if (request_pending && !rob_older(op.rob, request_rob)) break;
      if (directed_flush != null && directed_flush == op) break;
      // A trap is a kill, so it waits while an older op keeps nonint_o up
      if (op.exc && vif.nonint && nonint_op != op) break;
      if (op.exc) begin
        check_exception(op);
        return 1'b1;
      end
      if (op.exp_exc) begin
        tb_fail($sformatf("%s completed without an exception, expected cause %0d tval %h",
                          op.describe(), op.exp_cause, op.exp_tval));
      end else begin
        commit_op(op);
      end
      if (op.takes_sq()) ref_model.note_sq_commit(hart);
      if (op.kind != UOP_LOAD && (op.kind != UOP_STORE || op.io)) ref_model.barriers[hart]++;
      op.committed    = 1'b1;
      op.commit_cycle = cycle;
      committed_ops[op.program_index] = op;
      tb_trace($sformatf("commit %s", op.describe()));
      committed_at[rob_key(op.rob)] = cycle;
      retire(op);
      void'(rob.pop_front());
      last_progress = cycle;
      budget--;
    end
    return 1'b0;
  endfunction

  function void commit_op(tnl_op op);
    string error;
    case (op.kind)
      UOP_STORE: begin
        if (op.io) io_committed(op);
        else ref_model.commit_store(op);
        committed_stores++;
      end
      UOP_FENCE: committed_atomics++;
      UOP_LOAD: begin
        if (!op.wb_valid) tb_fail($sformatf("%s completed without data", op.describe()));
        else if (op.io) io_committed(op);
        else begin
          error = ref_model.check_load(op);
          if (error != "") tb_fail(error);
        end
        committed_loads++;
      end
      default: begin
        if (!op.wb_valid) tb_fail($sformatf("%s completed without data", op.describe()));
        else commit_atomic(op);
        committed_atomics++;
      end
    endcase
  endfunction

  // LR reads like a load. An SC result of 0 must come with an intact reservation
  // of the same address, and the AMO result is the value it replaced.
  function void commit_atomic(tnl_op op);
    string error;
    if (op.kind inside {UOP_AMO, UOP_LR} && ref_model.atomic_refused_between(op)) begin
      tb_fail($sformatf("%s completed without an exception after the grant of its ownership request was refused", op.describe()));
    end
    case (op.kind)
      UOP_LR: begin
        error = ref_model.check_load(op);
        if (error != "") tb_fail(error);
        reservation_valid = 1'b1;
        reservation_paddr = op.byte_paddr[0];
        reservation_seq   = op.wb_seq;
        reservation_cycle = op.wb_cycle;
      end
      UOP_SC: begin
        if (op.wb_data == 0) begin
          sc_passed++;
          // The ISA lets an SC pass anywhere in the reservation set, here the LR's line
          if (!reservation_valid || line_of(reservation_paddr) != line_of(op.byte_paddr[0])) begin
            tb_fail($sformatf("%s succeeded without a reservation for its address (reservation %0d at %h)",
                              op.describe(), reservation_valid, reservation_paddr));
          end
          if (!op.effect_known) begin
            tb_fail_late("SC without nonint", $sformatf("%s passed but nonint_o did not rise before its result", op.describe()));
            ref_model.perform_atomic(op);
          end
          if (reservation_valid && !ref_model.reservation_intact(op.byte_paddr[0], reservation_seq, op.effect_seq)) begin
            tb_fail($sformatf("%s succeeded after another hart wrote its line since the LR", op.describe()));
          end
        end else begin
          sc_failed++;
          if (op.wb_data != 1) tb_fail($sformatf("%s wrote back %h, an SC result is 0 or 1", op.describe(), op.wb_data));
          if (op.effect_known) tb_fail($sformatf("%s failed after %s showed it passing its reservation check", op.describe(),
                                                 op.walk_window ? "line data holding its write" : "nonint_o"));
        end
        reservation_valid = 1'b0;
      end
      default: begin
        if (!op.effect_known) begin
          if (!op.walk_window) begin
            tb_fail_late("AMO without nonint", $sformatf("%s completed but nonint_o did not rise while it held its line", op.describe()));
          end
          ref_model.perform_atomic(op);
        end
        if (op.effect_deferred) begin
          string error = ref_model.settle_atomic(op);
          if (error != "") tb_fail(error);
        end
        if (op.wb_data != op.expected_result) begin
          tb_fail($sformatf("%s returned %h, expected %h (the value it replaced, operand %h)",
                            op.describe(), op.wb_data, op.expected_result, op.store_data));
        end
      end
    endcase
  endfunction

  function void check_exception(tnl_op op);
    bit allowed;
    if (op.walk_window && op.effect_known) tb_fail($sformatf("%s completed with cause %0d after line data held its write", op.describe(), op.cause));
    allowed = op.exp_exc && op.cause == op.exp_cause && op.tval == op.exp_tval;
    // A load waiting on a refused fill completes with an access fault
    if (!allowed && op.kind == UOP_LOAD && op.cause == EXC_LOAD_ACCESS && ref_model.grant_error_between(op) &&
        (op.tval == op.vaddr || (op.split && op.tval == op.second_part_vaddr))) begin
      allowed = 1'b1;
    end

    // Refused ownership of its own line: store access fault for an AMO, load access fault for an LR
    if (!allowed && op.kind inside {UOP_AMO, UOP_LR} && !op.io && op.tval == op.vaddr &&
        op.cause == ((op.kind == UOP_AMO) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS) && ref_model.atomic_refused_between(op)) begin
      allowed = 1'b1;
    end
    if (!allowed && op.io && op.io_matched && op.io_access.error && op.cause == (op.is_store ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS) &&
        op.tval == op.vaddr) begin
      allowed = 1'b1;
    end
    if (!allowed) begin
      if (op.exp_exc) begin
        tb_fail($sformatf("%s raised cause %0d tval %h, expected cause %0d tval %h",
                          op.describe(), op.cause, op.tval, op.exp_cause, op.exp_tval));
      end else begin
        tb_fail($sformatf("%s raised cause %0d tval %h, expected no exception (no grant for its lines was refused between its dispatch and completion)%s",
                          op.describe(), op.cause, op.tval,
                          ref_model.atomic_refused_between(op) ? $sformatf(", or cause %0d tval %h for its refused ownership grant",
                                                                           (op.kind == UOP_AMO) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS, op.vaddr) : ""));
      end
    end
    traps++;
    trapped.push_back(op);
  endfunction

  function void retire(tnl_op op);
    by_rob.delete(rob_key(op.rob));
    if (op.writes_rd()) begin
      by_dest.delete(op.dest);
      dest_free.push_back(op.dest);
    end
    if (op.takes_lq()) lq_owner.delete({op.lq.wrap, op.lq.idx});
    if (op.takes_sq()) sq_owner.delete({op.sq.wrap, op.sq.idx});
  endfunction

  // ===========================================================================
  // Issue in random order, at least two cycles after dispatch
  // ===========================================================================
  function bit ready_to_issue(tnl_op op, int kind);
    int unsigned delay;
    if (!op.tags_known || op.killed) return 1'b0;
    case (kind)
      0: begin
        if (op.hold_load) return 1'b0;
        delay = op.load_delay;
      end
      1: begin
        if (op.hold_sta) return 1'b0;
        delay = op.sta_delay;
      end
      default: begin
        if (op.hold_std) return 1'b0;
        delay = op.std_delay;
      end
    endcase
    return cycle >= op.dispatch_cycle + 2 + delay;
  endfunction

  function tnl_op pick(ref tnl_op waiting[$], input int kind, input int pipe);
    tnl_op candidates[$];
    foreach (waiting[i]) begin
      tnl_op op = waiting[i];
      bit    taken = 1'b0;
      if (!ready_to_issue(op, kind)) continue;
      if (kind == 0) begin
        if (op.force_pipe >= 0 && op.force_pipe != pipe) continue;
        for (int p = 0; p < pipe; p++) if (load_pick[p] == op) taken = 1'b1;
        if (taken) continue;
      end
      if (cfg.oldest_first) return op;
      candidates.push_back(op);
    end
    if (candidates.size() == 0) return null;
    return candidates[rand_below(candidates.size())];
  endfunction

  function void issue_stage();
    // First cycle after reset with an op the core would offer if ready were high
    if (first_issuable_cycle < 0) begin
      foreach (waiting_load[i]) if (ready_to_issue(waiting_load[i], 0)) first_issuable_cycle = cycle;
      foreach (waiting_sta[i]) if (ready_to_issue(waiting_sta[i], 1)) first_issuable_cycle = cycle;
      foreach (waiting_std[i]) if (ready_to_issue(waiting_std[i], 2)) first_issuable_cycle = cycle;
    end

    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      if (vif.issue_load_ready[p] && chance(cfg.issue_rate)) begin
        tnl_op op = pick(waiting_load, 0, p);
        if (op != null) begin
          load_pick[p] = op;
          vif.issue_load_valid[p]  = 1'b1;
          vif.issue_load[p].lq     = op.lq;
          vif.issue_load[p].sq     = op.sq;
          vif.issue_load[p].rob    = op.rob;
          vif.issue_load[p].dest   = op.dest;
          vif.issue_load[p].base   = op.base;
          vif.issue_load[p].offset = op.offset;
          vif.issue_load[p].size   = op.size;
          vif.issue_load[p].sign   = op.sign;
          vif.issue_load[p].fp     = op.fp;
          vif.issue_load[p].uop_type = op.kind;
        end
      end
    end
    if (vif.issue_sta_ready && chance(cfg.issue_rate)) begin
      sta_pick = pick(waiting_sta, 1, 0);
      if (sta_pick != null) begin
        vif.issue_sta_valid    = 1'b1;
        vif.issue_sta.sq       = sta_pick.sq;
        vif.issue_sta.rob      = sta_pick.rob;
        vif.issue_sta.base     = sta_pick.base;
        vif.issue_sta.offset   = sta_pick.offset;
        vif.issue_sta.size     = sta_pick.size;
      end
    end
    if (vif.issue_std_ready && chance(cfg.issue_rate)) begin
      std_pick = pick(waiting_std, 2, 0);
      if (std_pick != null) begin
        vif.issue_std_valid = 1'b1;
        vif.issue_std.sq    = std_pick.sq;
        vif.issue_std.data  = std_pick.store_data;
      end
    end
  endfunction

  // ===========================================================================
  // Flushes: ordering requests, directed, random, kills and traps
  // ===========================================================================
  function bit flush_stage(bit trap);
    int target = -1;
    bit want_kill;
    if (trap) begin
      tnl_op head = rob[0];
      vif.window_fault_kill = vif.nonint && head == nonint_op &&
                              ((head.io && head.kind == UOP_LOAD && head.cause == EXC_LOAD_ACCESS) ||
                               (head.walk_window && head.cause inside {EXC_STORE_PAGE, EXC_STORE_ACCESS}));
      remove_from(0, 1'b1, 1'b1);
      return 1'b1;
    end
    // Interrupts wait while the block reports a non-interruptible op
    want_kill = directed_kill || (rob.size() != 0 && cfg.kill_rate != 0 && chance(cfg.kill_rate));
    if (vif.nonint && want_kill) begin
      kills_deferred++;
    end else if (want_kill) begin
      directed_kill   = 1'b0;
      request_pending = 1'b0;
      directed_flush  = null;
      remove_from(0, 1'b1, 1'b0);
      kills++;
      return 1'b1;
    end
    // A wanted flush waits like an interrupt and lapses once its op has
    // committed, as the core then flushes only younger ops
    if (wanted_flush != null) begin
      if (wanted_flush.committed || wanted_flush.killed) begin
        wanted_flush = null;
      end else if (vif.nonint) begin
        flushes_deferred++;
      end else begin
        directed_flush = wanted_flush;
        wanted_flush   = null;
      end
    end
    // A held flush request keeps the named load and younger ops in flight
    for (int i = 0; i < rob.size(); i++) begin
      if (request_pending && !hold_flush && rob[i].rob == request_rob) begin
        target = i;
        break;
      end
      if (directed_flush != null && rob[i] == directed_flush) begin
        target = i;
        break;
      end
    end
    // A mispredicted branch is older than the ops it flushes, so an op at the
    // head that nothing uncommitted precedes is never flushed at random
    if (target < 0 && rob.size() != 0 && cfg.flush_rate != 0 && chance(cfg.flush_rate)) begin
      target = rand_below(rob.size());
      if (target == 0 && rob[0].at_head()) target = -1;
      // nor is a store held non-interruptible by its store-type walk
      if (target == 0 && vif.nonint) target = -1;
    end
    if (!hold_flush || target >= 0) request_pending = 1'b0;
    directed_flush  = null;
    if (target < 0) return 1'b0;
    remove_from(target, 1'b0, 1'b0);
    flushes++;
    return 1'b1;
  endfunction

  // Remove rob[first] and everything younger, and fetch them again
  function void remove_from(int first, bit kill, bit drop_first);
    tnl_op    removed[$];
    rob_tag_t from_tag;
    from_tag = (rob.size() != 0) ? rob[first].rob : next_tag;
    while (rob.size() > first) removed.push_front(rob.pop_back());
    foreach (removed[i]) begin
      tnl_op op = removed[i];
      bit    trapped_op = drop_first && i == 0;
      if (op.io_matched && !trapped_op) tb_fail($sformatf("%s removed by a %s after its uncached access was sent", op.describe(), choose(kill, "kill", "flush")));
      if (op.effect_known && !trapped_op) tb_fail($sformatf("%s removed by a %s after nonint_o showed it performed", op.describe(), choose(kill, "kill", "flush")));
      op.killed     = 1'b1;
      op.kill_cycle = cycle;
      if (ref_model.window_atomic[hart] == op) ref_model.window_atomic[hart] = null;
      retire(op);
      recent_killed.push_back(op);
    end
    foreach (removed[i]) drop_waiting(removed[i]);
    for (int i = removed.size() - 1; i >= 0; i--) begin
      if (drop_first && i == 0) continue;
      if (removed[i].no_refetch) continue;
      fetch_queue.push_front(removed[i].refetch(next_serial++));
    end
    next_tag = from_tag;
    if (kill) reservation_valid = 1'b0;
    tb_trace($sformatf("%s from rob %s, %0d ops removed", choose(kill, "kill", "flush"), rob_str(from_tag), removed.size()));
    if (kill) vif.kill = 1'b1;
    else begin
      vif.flush_valid = 1'b1;
      vif.flush_rob   = from_tag;
    end
  endfunction

  function void drop_waiting(tnl_op op);
    foreach (waiting_load[i]) if (waiting_load[i] == op) begin waiting_load.delete(i); break; end
    foreach (waiting_sta[i]) if (waiting_sta[i] == op) begin waiting_sta.delete(i); break; end
    foreach (waiting_std[i]) if (waiting_std[i] == op) begin waiting_std.delete(i); break; end
  endfunction

  // ===========================================================================
  // Dispatch a group that fits the free counts
  // ===========================================================================
  function void dispatch_stage();
    int unsigned lq_left;
    int unsigned sq_left;
    int unsigned want;
    int unsigned taken;
    if (hold_dispatch || sfence_active || fetch_queue.size() == 0) return;
    if (!cfg.greedy && !chance(cfg.dispatch_rate)) return;
    lq_left = vif.lq_free;
    sq_left = vif.sq_free;
    want    = cfg.greedy ? DISPATCH_WIDTH : rand_range(1, DISPATCH_WIDTH);
    taken   = 0;
    for (int slot = 0; slot < DISPATCH_WIDTH && taken < want && fetch_queue.size() != 0; slot++) begin
      tnl_op op = fetch_queue[0];
      if (cfg.sparse_slots != 0 && chance(cfg.sparse_slots)) continue;
      if (op.takes_lq() && lq_left == 0) break;
      if (op.writes_rd() && dest_free.size() == 0) break;
      if (op.takes_sq() && sq_left == 0) break;
      if (rob_distance(commit_pointer(), next_tag, cfg.rob_entries) + 2 >= cfg.rob_entries) break;
      void'(fetch_queue.pop_front());
      if (cfg.rob_gap_rate != 0 && chance(cfg.rob_gap_rate)) next_tag = rob_next(next_tag, cfg.rob_entries);
      xlate.translate_op(op);
      if (op.issues_data() && op.fresh_data && !op.data_assigned && !op.exp_exc && !op.io) begin
        for (int i = 0; i < int'(op.bytes); i++) op.store_data[8*i+:8] = ref_model.fresh_value(op.byte_paddr[i]);
        op.data_assigned = 1'b1;
      end
      op.rob            = next_tag;
      next_tag          = rob_next(next_tag, cfg.rob_entries);
      op.dispatch_cycle = cycle;
      op.dispatch_seq   = ref_model.seq;
      if (op.writes_rd()) begin
        op.dest = dest_free.pop_front();
        by_dest[op.dest] = op;
      end
      if (op.takes_lq()) lq_left--;
      if (op.takes_sq()) sq_left--;
      if (op.issues_load()) waiting_load.push_back(op);
      if (op.kind == UOP_STORE) waiting_sta.push_back(op);
      if (op.issues_data()) waiting_std.push_back(op);
      if (op.io) io_program.push_back(op);
      by_rob[rob_key(op.rob)] = op;
      rob.push_back(op);
      dispatch_group[slot] = op;
      vif.dispatch_valid[slot]          = 1'b1;
      vif.dispatch_uop[slot]            = '0;
      vif.dispatch_uop[slot].uop_type   = op.kind;
      vif.dispatch_uop[slot].amo_op     = op.amo_op;
      vif.dispatch_uop[slot].aq         = op.aq;
      vif.dispatch_uop[slot].rl         = op.rl;
      vif.dispatch_uop[slot].fence_pred = op.fence_pred;
      vif.dispatch_uop[slot].fence_succ = op.fence_succ;
      vif.dispatch_uop[slot].fence_tso  = op.fence_tso;
      vif.dispatch_uop[slot].rob        = op.rob;
      vif.dispatch_uop[slot].pc         = (op.pc >= 0) ? op.pc : 64'h8000_0000 + 4 * longint'(op.program_index);
      dispatched++;
      taken++;
      if (first_dispatch_cycle < 0) first_dispatch_cycle = cycle;
      tb_trace($sformatf("dispatch slot %0d %s", slot, op.describe()));
    end
  endfunction

  // ===========================================================================
  // Sample, at the end of each cycle
  // ===========================================================================
  // A committed store may still wait in the SQ unless the free count covers
  // every SQ entry that an op dispatched before this cycle holds
  function void note_store_backlog();
    int unsigned held = 0;
    foreach (rob[i]) if (rob[i].takes_sq() && rob[i].dispatch_cycle < longint'(cycle)) held++;
    ref_model.store_backlog[hart] = (int'(vif.sq_free) + held < int'(cfg.sq_entries));
    if (!ref_model.store_backlog[hart]) ref_model.backlog_clear_cycle[hart] = cycle;
    ref_model.note_sq_backlog(hart, int'(cfg.sq_entries) - int'(vif.sq_free) - int'(held));
  endfunction

  function void sample();
    tnl_op data_op[MAX_PIPES];
    bit    sfence_done;
    if (in_reset) return;
    sample_dispatch();
    sample_issue();
    note_store_backlog();

    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      writeback_t  wb   = vif.writeback[p];
      wakeup_t     wake = vif.wakeup[p];
      completion_t comp = vif.completion[p];
      data_op[p] = null;

      if (wake_pending[p]) begin
        if (!wb.valid) tb_fail($sformatf("wakeup of dest %0d on pipe %0d in cycle %0d has no writeback or cancel in the next cycle",
                                         wake_dest[p], p, cycle - 1));
        else if (wb.dest != wake_dest[p]) tb_fail($sformatf("writeback on pipe %0d has dest %0d, the wakeup of the previous cycle had dest %0d",
                                                            p, wb.dest, wake_dest[p]));
      end else if (wb.valid) begin
        tb_fail($sformatf("writeback on pipe %0d (dest %0d, cancel %0d) without a wakeup in the previous cycle", p, wb.dest, wb.cancel));
      end
      if (wb.valid) tb_trace($sformatf("writeback pipe %0d dest %0d cancel %0d data %h", p, wb.dest, wb.cancel, wb.data));
      if (wb.valid && !wb.cancel && wake_pending[p] && wb.dest == wake_dest[p]) data_op[p] = sample_data(p, wb);
      if (wb.valid && wb.cancel && wake_pending[p] && wb.dest == wake_dest[p]) sample_cancel(wb);

      wake_pending[p] = wake.valid;
      wake_dest[p]    = wake.dest;
      if (wake.valid) begin
        tb_trace($sformatf("wakeup pipe %0d dest %0d", p, wake.dest));
        sample_wakeup(p, wake);
      end

      if (comp.valid) sample_load_completion(p, comp, data_op[p]);
      else if (data_op[p] != null) tb_fail($sformatf("%s wrote back data on pipe %0d without a completion", data_op[p].describe(), p));
    end
    if (vif.completion[cfg.load_pipes].valid) sample_store_completion(vif.completion[cfg.load_pipes]);
    if (vif.flush_request.valid) sample_flush_request(vif.flush_request);

    sfence_done = 1'b0;
    if (sfence_active && vif.sfence_ready) begin
      sfence_done   = 1'b1;
      sfence_active = 1'b0;
      sfences_done++;
      if (!vif.walk_sfence_valid || vif.walk_sfence != sfence_payload) begin
        tb_fail($sformatf("sfence.vma %h completed without walk_sfence_valid_o carrying it in the same cycle (valid %0d payload %h)",
                          sfence_payload, vif.walk_sfence_valid, vif.walk_sfence));
      end
    end
    if (vif.walk_sfence_valid && !sfence_done) tb_fail("walk_sfence_valid_o without an sfence.vma transfer");

    sample_nonint();
    track_window_walk();
    while (device != null && io_log_seen < device.log.size()) begin
      tnl_io_access entry = device.log[io_log_seen];
      io_log_seen++;
      if (entry.port == hart) match_io(entry);
    end
  endfunction

  // ===========================================================================
  // Non-interruptible window and uncached accesses
  // ===========================================================================
  // An AMO or SC at the head that raises nonint_o has taken its line or passed
  // its reservation check, so its store is entered in the reference model now
  // The flag may stay high from one op to the next, so a head that is still
  // flagged two cycles after the previous op committed counts as raising it.
  // A store-type walk request offered in the cycle after the rise shows a walk
  // window, which is not the AMO's or SC's own, so the rise is judged then.
  function void sample_nonint();
    tnl_op head = (rob.size() != 0) ? rob[0] : null;
    bit    raised;
    if (nonint_rise_check && nonint_op != null) begin
      tnl_op op = nonint_op;
      if (vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD) begin
        op.walk_window = 1'b1;
        tb_trace($sformatf("nonint: store-type walk window of %s", op.describe()));
      end else if (op.kind inside {UOP_AMO, UOP_SC} && op.load_issued && !op.effect_known && !op.completed &&
                   !op.exp_exc && !op.killed && !op.walk_window) begin
        ref_model.perform_atomic(op);
        op.effect_cycle = nonint_rise_cycle;
        tb_trace($sformatf("nonint: %s performed, result %h", op.describe(), op.expected_result));
      end
    end
    nonint_rise_check = 1'b0;
    // The flag can pass from an older op's window into a walk window unseen
    if (vif.nonint && vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD && head != null &&
        head == nonint_op && head.store_like()) begin
      head.walk_window = 1'b1;
    end
    raised = vif.nonint && (!nonint_before ||
             (nonint_op != null && nonint_op != head && nonint_op.committed && cycle >= nonint_op.commit_cycle + 2));
    if (raised) begin
      nonint_op         = head;
      nonint_rise_check = head != null;
      nonint_rise_cycle = cycle;
    end
    nonint_before = vif.nonint;
  endfunction

  // A window AMO or SC can be performed from the answer of its own walk on,
  // and a walk that faults leaves it unperformed
  function void track_window_walk();
    tnl_op op = (rob.size() != 0) ? rob[0] : null;
    if (op == null || !op.walk_window || !(op.kind inside {UOP_AMO, UOP_SC}) || op.effect_known || op.completed) return;
    if (vif.walk_req_valid && vif.walk_req_ready && vif.walk_req.access != ACCESS_LOAD) op.walk_id = vif.walk_req.id;
    if (op.walk_id >= 0 && vif.walk_rsp_valid && vif.walk_rsp.id == op.walk_id) begin
      if (!vif.walk_rsp.page_fault && !vif.walk_rsp.access_fault) ref_model.window_atomic[hart] = op;
      op.walk_id = -1;
    end
  endfunction

  // Uncached accesses reach the device exactly once and in program order
  function void match_io(tnl_io_access entry);
    tnl_op op = null;
    while (io_program.size() != 0 && (io_program[0].io_matched || io_program[0].killed)) void'(io_program.pop_front());
    foreach (io_program[i]) begin
      if (!io_program[i].io_matched && !io_program[i].killed) begin
        op = io_program[i];
        break;
      end
    end
    if (op == null) begin
      tb_fail($sformatf("device access %s with no uncached op of this hart waiting for it", entry.describe()));
      return;
    end
    if (entry.write != op.is_store || entry.addr != op.byte_paddr[0] || entry.size != op.size) begin
      tb_fail($sformatf("device access %s, the next uncached op in program order is %s at PA %h", entry.describe(), op.describe(), op.byte_paddr[0]));
      return;
    end
    if (op.is_store) begin
      for (int i = 0; i < int'(op.bytes); i++) begin
        if (entry.data[8*(entry.addr[2:0]+i)+:8] != op.store_data[8*i+:8]) begin
          tb_fail($sformatf("device write %s carries other data than %s (data %h)", entry.describe(), op.describe(), op.store_data));
          break;
        end
      end
      if (!op.committed) tb_fail($sformatf("%s reached the device before it committed", op.describe()));
    end else if (rob.size() == 0 || rob[0] != op) begin
      tb_fail($sformatf("%s reached the device while it was not the oldest uncommitted op", op.describe()));
    end
    op.io_matched = 1'b1;
    op.io_access  = entry;
    tb_trace($sformatf("device %s for %s", entry.describe(), op.describe()));
  endfunction

  function void io_committed(tnl_op op);
    committed_io++;
    if (op.is_store) return;
    if (!op.io_matched) begin
      tb_fail($sformatf("%s completed without a device read", op.describe()));
      return;
    end
    begin
      logic [XLEN-1:0] expected = '0;
      int unsigned     n = op.bytes;
      for (int i = 0; i < int'(n); i++) expected[8*i+:8] = op.io_access.data[8*(op.io_access.addr[2:0]+i)+:8];
      if (n < 8) begin
        if (op.fp) expected = expected | ~((64'd1 << (8 * n)) - 1);
        else if (op.sign && expected[8*n-1]) expected = expected | ~((64'd1 << (8 * n)) - 1);
      end
      if (op.wb_data != expected) tb_fail($sformatf("%s returned %h, the device read gave %h", op.describe(), op.wb_data, expected));
    end
  endfunction

  // Committed uncached stores that never reached the device
  function int unsigned io_stores_unsent();
    int unsigned count = 0;
    foreach (io_program[i]) if (io_program[i].committed && !io_program[i].io_matched) count++;
    return count;
  endfunction

  function void sample_dispatch();
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      tnl_op op = dispatch_group[slot];
      if (op == null) continue;
      op.lq = vif.dispatch_lq[slot];
      op.sq = vif.dispatch_sq[slot];
      op.tags_known = 1'b1;
      if (op.takes_lq()) begin
        int unsigned key = {op.lq.wrap, op.lq.idx};
        if (op.lq.idx >= cfg.lq_entries) tb_fail($sformatf("%s got LQ index %0d beyond LQ_ENTRIES", op.describe(), op.lq.idx));
        if (lq_owner.exists(key)) tb_fail($sformatf("%s got LQ tag %0d/%0d, still held by %s", op.describe(), op.lq.idx, op.lq.wrap, lq_owner[key].describe()));
        lq_owner[key] = op;
      end
      if (op.takes_sq()) begin
        int unsigned key = {op.sq.wrap, op.sq.idx};
        if (op.sq.idx >= cfg.sq_entries) tb_fail($sformatf("%s got SQ index %0d beyond SQ_ENTRIES", op.describe(), op.sq.idx));
        if (sq_owner.exists(key)) tb_fail($sformatf("%s got SQ tag %0d/%0d, still held by %s", op.describe(), op.sq.idx, op.sq.wrap, sq_owner[key].describe()));
        sq_owner[key] = op;
      end
    end
    // Tags follow program order
    for (int i = rob.size() - 1; i > 0; i--) begin
      tnl_op op = rob[i];
      if (op.dispatch_cycle != cycle) break;
      for (int j = i - 1; j >= 0; j--) begin
        tnl_op older = rob[j];
        if (!older.tags_known) continue;
        if (older.takes_sq() && !sq_older(older.sq, op.sq)) begin
          tb_fail($sformatf("%s got SQ tag %0d/%0d, not younger than older %s with %0d/%0d",
                            op.describe(), op.sq.idx, op.sq.wrap, older.describe(), older.sq.idx, older.sq.wrap));
        end
        if (older.takes_lq() && op.takes_lq() && !lq_older(older.lq, op.lq)) begin
          tb_fail($sformatf("%s got LQ tag %0d/%0d, not younger than older %s with %0d/%0d",
                            op.describe(), op.lq.idx, op.lq.wrap, older.describe(), older.lq.idx, older.lq.wrap));
        end
        if (!older.takes_sq() && op.takes_sq() && sq_older(op.sq, older.sq)) begin
          tb_fail($sformatf("older %s has SQ tail %0d/%0d, younger than the tag %0d/%0d of %s",
                            older.describe(), older.sq.idx, older.sq.wrap, op.sq.idx, op.sq.wrap, op.describe()));
        end
        break;
      end
    end
  endfunction

  function void sample_issue();
    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      tnl_op op = load_pick[p];
      if (op != null && vif.issue_load_ready[p]) begin
        op.load_issued = 1'b1;
        op.issue_cycle = cycle;
        if (first_issue_cycle < 0) first_issue_cycle = cycle;
        op.issue_pipe  = p;
        tb_trace($sformatf("issue pipe %0d %s lq %0d sq %0d dest %0d", p, op.describe(), op.lq.idx, op.sq.idx, op.dest));
        foreach (waiting_load[i]) if (waiting_load[i] == op) begin waiting_load.delete(i); break; end
      end
    end
    if (sta_pick != null && vif.issue_sta_ready) begin
      sta_pick.sta_issued = 1'b1;
      sta_pick.sta_cycle  = cycle;
      if (first_issue_cycle < 0) first_issue_cycle = cycle;
      tb_trace($sformatf("issue sta %s sq %0d", sta_pick.describe(), sta_pick.sq.idx));
      foreach (waiting_sta[i]) if (waiting_sta[i] == sta_pick) begin waiting_sta.delete(i); break; end
    end
    if (std_pick != null && vif.issue_std_ready) begin
      std_pick.std_issued = 1'b1;
      std_pick.std_cycle  = cycle;
      if (first_issue_cycle < 0) first_issue_cycle = cycle;
      tb_trace($sformatf("issue std %s sq %0d data %h", std_pick.describe(), std_pick.sq.idx, std_pick.store_data));
      foreach (waiting_std[i]) if (waiting_std[i] == std_pick) begin waiting_std.delete(i); break; end
    end
  endfunction

  function tnl_op find_killed_rob(rob_tag_t tag);
    for (int i = recent_killed.size() - 1; i >= 0; i--) if (recent_killed[i].rob == tag) return recent_killed[i];
    return null;
  endfunction

  function tnl_op find_load(logic [PREG_BITS-1:0] dest);
    if (by_dest.exists(dest)) return by_dest[dest];
    for (int i = recent_killed.size() - 1; i >= 0; i--) begin
      if (recent_killed[i].writes_rd() && recent_killed[i].dest == dest) return recent_killed[i];
    end
    return null;
  endfunction

  function tnl_op sample_data(int p, writeback_t wb);
    tnl_op op = find_load(wb.dest);
    if (op == null) begin
      tb_fail($sformatf("data writeback on pipe %0d for dest %0d, which no load in flight has", p, wb.dest));
      return null;
    end
    if (op.killed) begin
      if (op.kill_cycle < cycle) tb_fail($sformatf("%s wrote back data on pipe %0d after it was flushed in cycle %0d", op.describe(), p, op.kill_cycle));
      return null;
    end
    if (!op.load_issued) tb_fail($sformatf("%s wrote back data before it was issued", op.describe()));
    if (wb.rob != op.rob) tb_fail($sformatf("%s wrote back with ROB tag %s on its dest %0d", op.describe(), rob_str(wb.rob), wb.dest));
    if (op.wb_valid) tb_fail($sformatf("%s wrote back data a second time (cycle %0d and %0d)", op.describe(), op.wb_cycle, cycle));
    op.wb_valid = 1'b1;
    op.wb_data  = wb.data;
    op.wb_cycle = cycle;
    op.wb_seq   = ref_model.seq;
    // Under the window of its store-type walk nonint_o is already high when
    // an AMO or SC is performed, so one that no line data has placed is
    // entered at its result
    if (op.walk_window && op.kind inside {UOP_AMO, UOP_SC} && !op.exp_exc) begin
      bit placed = op.effect_known;
      ref_model.close_window_atomic(op, op.wb_data);
      if (!placed && op.effect_known) tb_trace($sformatf("walk window: %s entered at its result %h", op.describe(), op.expected_result));
    end
    return op;
  endfunction

  function void sample_wakeup(int p, wakeup_t wake);
    tnl_op op = find_load(wake.dest);
    if (op == null) begin
      tb_fail($sformatf("wakeup on pipe %0d for dest %0d, which no load in flight has", p, wake.dest));
      return;
    end
    if (op.killed) return;
    if (!op.load_issued) tb_fail($sformatf("wakeup on pipe %0d for %s, which has not been issued", p, op.describe()));
    if (op.wb_valid) tb_fail($sformatf("wakeup on pipe %0d for %s, which already wrote back data", p, op.describe()));
    if (op.first_wakeup_cycle < 0) op.first_wakeup_cycle = cycle;
  endfunction

  // A store searches the LQ in its S3, three cycles after its address issue.
  // A younger overlapping load in S2 or S1 then is cancelled in S3 and its
  // writeback carries the cancel five or six cycles after that issue.
  function void sample_cancel(writeback_t wb);
    tnl_op load = find_load(wb.dest);
    if (load == null || load.killed) return;
    load_cancels++;
    foreach (rob[i]) begin
      tnl_op older = rob[i];
      if (older == load) break;
      if (older.kind == UOP_STORE && older.sta_issued && cycle - older.sta_cycle inside {[5:6]} &&
          bytes_overlap(older, load)) begin
        order_cancels++;
        tb_trace($sformatf("order cancel %s by %s", load.describe(), older.describe()));
        break;
      end
    end
  endfunction

  function bit bytes_overlap(tnl_op first, tnl_op second);
    for (int i = 0; i < int'(first.bytes); i++) begin
      for (int j = 0; j < int'(second.bytes); j++) begin
        if (first.byte_paddr[i] == second.byte_paddr[j]) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function tnl_op completing_op(int port, completion_t comp);
    int unsigned key = rob_key(comp.rob);
    tnl_op       op;
    if (by_rob.exists(key)) return by_rob[key];
    op = find_killed_rob(comp.rob);
    if (op != null && op.kill_cycle == cycle) return null;
    if (op != null) tb_fail($sformatf("completion on port %0d for %s, flushed in cycle %0d", port, op.describe(), op.kill_cycle));
    else if (committed_at.exists(key)) tb_fail($sformatf("completion on port %0d for ROB tag %s, committed in cycle %0d", port, rob_str(comp.rob), committed_at[key]));
    else tb_fail($sformatf("completion on port %0d for ROB tag %s, which is not in flight", port, rob_str(comp.rob)));
    return null;
  endfunction

  function void record_completion(tnl_op op, completion_t comp, int port);
    tb_trace($sformatf("complete port %0d %s exc %0d cause %0d tval %h", port, op.describe(), comp.exc, comp.cause, comp.tval));
    if (op.completed) tb_fail($sformatf("%s completed a second time on port %0d (first in cycle %0d)", op.describe(), port, op.complete_cycle));
    op.completed      = 1'b1;
    op.complete_cycle = cycle;
    op.exc            = comp.exc;
    op.cause          = comp.cause;
    op.tval           = comp.tval;
  endfunction

  function void sample_load_completion(int p, completion_t comp, tnl_op data_op);
    tnl_op op = completing_op(p, comp);
    if (op == null) return;
    if (op.kind == UOP_STORE) begin
      tb_fail($sformatf("%s completed on load port %0d", op.describe(), p));
      return;
    end
    if (!op.load_issued && op.kind != UOP_FENCE) tb_fail($sformatf("%s completed before it was issued", op.describe()));
    if (op.kind == UOP_FENCE && data_op != null) tb_fail($sformatf("%s completed with a data writeback of %s", op.describe(), data_op.describe()));
    if (op.at_head() && !comp.exc && (rob.size() == 0 || rob[0] != op)) tb_fail($sformatf("%s completed while it was not the oldest uncommitted op", op.describe()));
    if (!comp.exc && op.kind != UOP_FENCE && data_op != op) tb_fail($sformatf("%s completed on pipe %0d without its data writeback in that cycle", op.describe(), p));
    if (comp.exc && op.wb_valid) tb_fail($sformatf("%s completed with an exception after writing back data", op.describe()));
    record_completion(op, comp, p);
  endfunction

  function void sample_store_completion(completion_t comp);
    tnl_op op = completing_op(cfg.load_pipes, comp);
    if (op == null) return;
    if (op.kind != UOP_STORE) begin
      tb_fail($sformatf("%s completed on the store port", op.describe()));
      return;
    end
    if (!op.sta_issued) tb_fail($sformatf("%s completed before its address was issued", op.describe()));
    if (!comp.exc && !op.std_issued) tb_fail($sformatf("%s completed before its data was issued", op.describe()));
    record_completion(op, comp, cfg.load_pipes);
  endfunction

  function void sample_flush_request(flush_request_t request);
    tb_flush_request_t entry;
    int unsigned       key = rob_key(request.rob);
    tnl_op             op;
    tb_trace($sformatf("flush request rob %s", rob_str(request.rob)));
    entry.cycle  = cycle;
    entry.rob    = request.rob;
    entry.serial = -1;
    if (by_rob.exists(key)) begin
      op = by_rob[key];
      entry.serial = op.serial;
      if (op.kind != UOP_LOAD) tb_fail($sformatf("flush request names %s, which is not a load", op.describe()));
      else if (!op.wb_valid && !op.load_issued) tb_fail($sformatf("flush request names %s, which has not executed", op.describe()));
      else if (request.cause == FLUSH_ORDER && !op.wb_valid) begin
        flush_requests_no_data++;
        tb_fail_late("flush without data", $sformatf("ordering flush request names %s, which has written back no data",
                                                      op.describe()));
      end
      op.flush_requests++;
      if (!request_pending || rob_older(request.rob, request_rob)) request_rob = request.rob;
      request_pending = 1'b1;
    end else begin
      op = find_killed_rob(request.rob);
      if (op != null) begin
        entry.serial = op.serial;
        if (op.kill_cycle != cycle) tb_fail($sformatf("flush request names %s, flushed in cycle %0d", op.describe(), op.kill_cycle));
      end else if (committed_at.exists(key)) begin
        tb_fail($sformatf("flush request names ROB tag %s, a load committed in cycle %0d", rob_str(request.rob), committed_at[key]));
      end else begin
        tb_fail($sformatf("flush request names ROB tag %s, which is not in flight", rob_str(request.rob)));
      end
    end
    if (request.cause == FLUSH_ORDER) flush_requests_order++;
    else flush_requests_loadload++;
    entry.cause = request.cause;
    requests.push_back(entry);
  endfunction

endclass
