// =============================================================================
// tnl_core_model.svh : bus-functional out-of-order core
// =============================================================================

typedef struct {
  longint   cycle;
  rob_tag_t rob;
  int       serial;
} tb_flush_request_t;

class tnl_core_model;

  virtual tnl_tb_if vif;
  tnl_tb_cfg        cfg;
  tnl_ref_model     ref_model;
  tnl_xlate_model   xlate;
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
  bit          directed_kill;
  tnl_op       head_now;
  tnl_op       head_before;
  bit          in_reset = 1'b1;

  // ===========================================================================
  // Controls and results visible to tests
  // ===========================================================================
  bit          hold_commit;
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
    directed_kill   = 1'b0;
    head_now        = null;
    head_before     = null;
    sfence_active   = 1'b0;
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
  function tnl_op new_op(bit is_store, logic [XLEN-1:0] vaddr, mem_size_e size,
                         bit sign = 0, bit fp = 0, string label = "");
    tnl_op op = new();
    op.hart          = hart;
    op.serial        = next_serial++;
    op.program_index = next_program_index++;
    op.is_store      = is_store;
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
      if (!op.completed) break;
      if (request_pending && !rob_older(op.rob, request_rob)) break;
      if (directed_flush != null && directed_flush == op) break;
      if (op.exc) begin
        check_exception(op);
        return 1'b1;
      end
      if (op.exp_exc) begin
        tb_fail($sformatf("%s completed without an exception, expected cause %0d tval %h",
                          op.describe(), op.exp_cause, op.exp_tval));
      end else if (!op.is_store) begin
        string error;
        if (!op.wb_valid) tb_fail($sformatf("%s completed without data", op.describe()));
        else begin
          error = ref_model.check_load(op);
          if (error != "") tb_fail(error);
        end
        committed_loads++;
      end else begin
        ref_model.commit_store(op);
        committed_stores++;
      end
      op.committed    = 1'b1;
      op.commit_cycle = cycle;
      tb_trace($sformatf("commit %s", op.describe()));
      committed_at[rob_key(op.rob)] = cycle;
      retire(op);
      void'(rob.pop_front());
      last_progress = cycle;
      budget--;
    end
    return 1'b0;
  endfunction

  function void check_exception(tnl_op op);
    bit allowed;
    allowed = op.exp_exc && op.cause == op.exp_cause && op.tval == op.exp_tval;
    // A load waiting on a refused fill completes with an access fault
    if (!allowed && !op.is_store && op.cause == EXC_LOAD_ACCESS && ref_model.grant_error_between(op) &&
        (op.tval == op.vaddr || (op.split && op.tval == op.second_part_vaddr))) begin
      allowed = 1'b1;
    end
    if (!allowed) begin
      if (op.exp_exc) begin
        tb_fail($sformatf("%s raised cause %0d tval %h, expected cause %0d tval %h",
                          op.describe(), op.cause, op.tval, op.exp_cause, op.exp_tval));
      end else begin
        tb_fail($sformatf("%s raised cause %0d tval %h, expected no exception (no grant for its lines was refused between its dispatch and completion)",
                          op.describe(), op.cause, op.tval));
      end
    end
    traps++;
    trapped.push_back(op);
  endfunction

  function void retire(tnl_op op);
    by_rob.delete(rob_key(op.rob));
    if (!op.is_store) begin
      by_dest.delete(op.dest);
      dest_free.push_back(op.dest);
      lq_owner.delete({op.lq.wrap, op.lq.idx});
    end else begin
      sq_owner.delete({op.sq.wrap, op.sq.idx});
    end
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
          vif.issue_load[p].uop_type = UOP_LOAD;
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
    if (trap) begin
      remove_from(0, 1'b1, 1'b1);
      return 1'b1;
    end
    if (directed_kill || (rob.size() != 0 && cfg.kill_rate != 0 && chance(cfg.kill_rate))) begin
      directed_kill   = 1'b0;
      request_pending = 1'b0;
      directed_flush  = null;
      remove_from(0, 1'b1, 1'b0);
      kills++;
      return 1'b1;
    end
    for (int i = 0; i < rob.size(); i++) begin
      if (request_pending && rob[i].rob == request_rob) begin
        target = i;
        break;
      end
      if (directed_flush != null && rob[i] == directed_flush) begin
        target = i;
        break;
      end
    end
    if (target < 0 && rob.size() != 0 && cfg.flush_rate != 0 && chance(cfg.flush_rate)) begin
      target = rand_below(rob.size());
    end
    request_pending = 1'b0;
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
      op.killed     = 1'b1;
      op.kill_cycle = cycle;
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
      if (!op.is_store && (lq_left == 0 || dest_free.size() == 0)) break;
      if (op.is_store && sq_left == 0) break;
      if (rob_distance(commit_pointer(), next_tag, cfg.rob_entries) + 2 >= cfg.rob_entries) break;
      void'(fetch_queue.pop_front());
      if (cfg.rob_gap_rate != 0 && chance(cfg.rob_gap_rate)) next_tag = rob_next(next_tag, cfg.rob_entries);
      xlate.translate_op(op);
      if (op.is_store && op.fresh_data && !op.data_assigned && !op.exp_exc) begin
        for (int i = 0; i < int'(op.bytes); i++) op.store_data[8*i+:8] = ref_model.fresh_value(op.byte_paddr[i]);
        op.data_assigned = 1'b1;
      end
      op.rob            = next_tag;
      next_tag          = rob_next(next_tag, cfg.rob_entries);
      op.dispatch_cycle = cycle;
      op.dispatch_seq   = ref_model.seq;
      if (!op.is_store) begin
        op.dest = dest_free.pop_front();
        by_dest[op.dest] = op;
        lq_left--;
        waiting_load.push_back(op);
      end else begin
        sq_left--;
        waiting_sta.push_back(op);
        waiting_std.push_back(op);
      end
      by_rob[rob_key(op.rob)] = op;
      rob.push_back(op);
      dispatch_group[slot] = op;
      vif.dispatch_valid[slot]          = 1'b1;
      vif.dispatch_uop[slot]            = '0;
      vif.dispatch_uop[slot].uop_type   = op.is_store ? UOP_STORE : UOP_LOAD;
      vif.dispatch_uop[slot].rob        = op.rob;
      vif.dispatch_uop[slot].pc         = 64'h8000_0000 + 4 * longint'(op.program_index);
      dispatched++;
      taken++;
      tb_trace($sformatf("dispatch slot %0d %s", slot, op.describe()));
    end
  endfunction

  // ===========================================================================
  // Sample, at the end of each cycle
  // ===========================================================================
  function void sample();
    tnl_op data_op[MAX_PIPES];
    bit    sfence_done;
    if (in_reset) return;
    sample_dispatch();
    sample_issue();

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
  endfunction

  function void sample_dispatch();
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      tnl_op op = dispatch_group[slot];
      if (op == null) continue;
      op.lq = vif.dispatch_lq[slot];
      op.sq = vif.dispatch_sq[slot];
      op.tags_known = 1'b1;
      if (!op.is_store) begin
        int unsigned key = {op.lq.wrap, op.lq.idx};
        if (op.lq.idx >= cfg.lq_entries) tb_fail($sformatf("%s got LQ index %0d beyond LQ_ENTRIES", op.describe(), op.lq.idx));
        if (lq_owner.exists(key)) tb_fail($sformatf("%s got LQ tag %0d/%0d, still held by %s", op.describe(), op.lq.idx, op.lq.wrap, lq_owner[key].describe()));
        lq_owner[key] = op;
      end else begin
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
        if (older.is_store && !sq_older(older.sq, op.sq)) begin
          tb_fail($sformatf("%s got SQ tag %0d/%0d, not younger than older %s with %0d/%0d",
                            op.describe(), op.sq.idx, op.sq.wrap, older.describe(), older.sq.idx, older.sq.wrap));
        end
        if (!older.is_store && !op.is_store && !lq_older(older.lq, op.lq)) begin
          tb_fail($sformatf("%s got LQ tag %0d/%0d, not younger than older %s with %0d/%0d",
                            op.describe(), op.lq.idx, op.lq.wrap, older.describe(), older.lq.idx, older.lq.wrap));
        end
        if (!older.is_store && op.is_store && sq_older(op.sq, older.sq)) begin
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
        op.issue_pipe  = p;
        tb_trace($sformatf("issue pipe %0d %s lq %0d sq %0d dest %0d", p, op.describe(), op.lq.idx, op.sq.idx, op.dest));
        foreach (waiting_load[i]) if (waiting_load[i] == op) begin waiting_load.delete(i); break; end
      end
    end
    if (sta_pick != null && vif.issue_sta_ready) begin
      sta_pick.sta_issued = 1'b1;
      sta_pick.sta_cycle  = cycle;
      tb_trace($sformatf("issue sta %s sq %0d", sta_pick.describe(), sta_pick.sq.idx));
      foreach (waiting_sta[i]) if (waiting_sta[i] == sta_pick) begin waiting_sta.delete(i); break; end
    end
    if (std_pick != null && vif.issue_std_ready) begin
      std_pick.std_issued = 1'b1;
      std_pick.std_cycle  = cycle;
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
      if (!recent_killed[i].is_store && recent_killed[i].dest == dest) return recent_killed[i];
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
    if (!comp.exc && comp.tval != 0) tb_fail($sformatf("%s completed without exception but tval %h", op.describe(), comp.tval));
    op.completed      = 1'b1;
    op.complete_cycle = cycle;
    op.exc            = comp.exc;
    op.cause          = comp.cause;
    op.tval           = comp.tval;
  endfunction

  function void sample_load_completion(int p, completion_t comp, tnl_op data_op);
    tnl_op op = completing_op(p, comp);
    if (op == null) return;
    if (op.is_store) begin
      tb_fail($sformatf("%s completed on load port %0d", op.describe(), p));
      return;
    end
    if (!op.load_issued) tb_fail($sformatf("%s completed before it was issued", op.describe()));
    if (!comp.exc && data_op != op) tb_fail($sformatf("%s completed on pipe %0d without its data writeback in that cycle", op.describe(), p));
    if (comp.exc && op.wb_valid) tb_fail($sformatf("%s completed with an exception after writing back data", op.describe()));
    record_completion(op, comp, p);
  endfunction

  function void sample_store_completion(completion_t comp);
    tnl_op op = completing_op(cfg.load_pipes, comp);
    if (op == null) return;
    if (!op.is_store) begin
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
      if (op.is_store) tb_fail($sformatf("flush request names %s, a store", op.describe()));
      else if (!op.wb_valid && !op.load_issued) tb_fail($sformatf("flush request names %s, which has not executed", op.describe()));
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
    if (request.cause != FLUSH_ORDER) tb_fail($sformatf("flush request with cause %0d, only ordering violations are built", request.cause));
    requests.push_back(entry);
  endfunction

endclass
