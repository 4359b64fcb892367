// =============================================================================
// tnl_walker_model.svh : L2 TLB and page walker model
// =============================================================================

class tnl_walk;
  walk_req_t request;
  longint    due_cycle;
  bit        performed;
  walk_rsp_t response;
endclass

class tnl_walker_model;

  virtual tnl_tb_if vif;
  tnl_tb_cfg        cfg;
  tnl_xlate_model   xlate;
  tnl_core_model    core;

  tnl_walk          outstanding[$];
  bit               id_busy[int unsigned];
  bit               in_reset = 1'b1;
  bit               hold_answers;
  bit               hold_ready;
  bit               head_check_late;

  // Walks by VPN, all and store-type
  int unsigned      page_walks[int unsigned];
  int unsigned      store_walks[int unsigned];
  int unsigned      walks;

  // Non-interruptible windows, each judged in the cycle after its rise
  bit               nonint_before;
  bit               window_left;
  tnl_op            window_op;
  tnl_op            rise_op;
  longint           rise_cycle = -1;
  bit               rise_removed;
  tnl_op            atomic_unjudged;
  int unsigned      window_rises;
  int unsigned      window_walks;
  int unsigned      window_removed;

  function new(virtual tnl_tb_if vif, tnl_tb_cfg cfg, tnl_xlate_model xlate, tnl_core_model core);
    this.vif   = vif;
    this.cfg   = cfg;
    this.xlate = xlate;
    this.core  = core;
  endfunction

  function void reset();
    outstanding.delete();
    id_busy.delete();
    nonint_before   = 1'b0;
    window_left     = 1'b0;
    window_op       = null;
    rise_op         = null;
    rise_cycle      = -1;
    atomic_unjudged = null;
  endfunction

  function void drive();
    vif.walk_rsp_valid = 1'b0;
    vif.walk_rsp       = '0;
    if (in_reset) begin
      vif.walk_req_ready = chance(500);
      vif.walk_rsp_valid = chance(200);
      vif.walk_rsp       = {rand64()};
      return;
    end
    vif.walk_req_ready = !hold_ready && !chance(cfg.walk_stall);
    if (hold_answers) return;
    foreach (outstanding[i]) begin
      if (outstanding[i].due_cycle <= cycle) begin
        if (!outstanding[i].performed) perform(outstanding[i]);
        vif.walk_rsp_valid = 1'b1;
        vif.walk_rsp       = outstanding[i].response;
        tb_trace($sformatf("walk response id %0d vpn %h ppn %h level %0d rwxugad %b page fault %0d access fault %0d",
                           vif.walk_rsp.id, outstanding[i].request.vpn, vif.walk_rsp.ppn, vif.walk_rsp.level,
                           {vif.walk_rsp.r, vif.walk_rsp.w, vif.walk_rsp.x, vif.walk_rsp.u, vif.walk_rsp.g, vif.walk_rsp.a, vif.walk_rsp.d},
                           vif.walk_rsp.page_fault, vif.walk_rsp.access_fault));
        id_busy.delete(outstanding[i].request.id);
        outstanding.delete(i);
        break;
      end
    end
  endfunction

  // A walk reads the tables of the root in effect. It normally does so in the
  // cycle of its answer, and a test can make it earlier.
  function void perform(tnl_walk walk);
    walk.response  = answer(walk.request);
    walk.performed = 1'b1;
  endfunction

  function void perform_outstanding();
    foreach (outstanding[i]) if (!outstanding[i].performed) perform(outstanding[i]);
  endfunction

  function bit walking(logic [VPN_BITS-1:0] vpn);
    foreach (outstanding[i]) if (outstanding[i].request.vpn == vpn) return 1'b1;
    return 1'b0;
  endfunction

  // A and D are set when the walk is performed
  function walk_rsp_t answer(walk_req_t request);
    walk_rsp_t response;
    tb_pte_t   pte;
    int        level;
    bit        found;
    response    = '0;
    response.id = request.id;
    found = xlate.find_leaf(request.vpn, pte, level);
    if (xlate.walk_faults(found, pte, level)) begin
      response.page_fault = 1'b1;
      return response;
    end
    if (pte.access_fault) begin
      response.access_fault = 1'b1;
      return response;
    end
    pte.a = 1'b1;
    if (request.access != ACCESS_LOAD && pte.w) pte.d = 1'b1;
    xlate.set_leaf(level, {request.vpn, 12'b0}, pte);
    response.ppn   = pte.ppn;
    response.level = 2'(level);
    response.r     = pte.r;
    response.w     = pte.w;
    response.x     = pte.x;
    response.u     = pte.u;
    response.g     = pte.g;
    response.a     = pte.a;
    response.d     = pte.d;
    return response;
  endfunction

  function bit op_touches_page(tnl_op op, logic [VPN_BITS-1:0] vpn);
    if (op == null || !op.store_like()) return 1'b0;
    if (op.vaddr[38:12] == vpn) return 1'b1;
    return op.split && op.second_part_vaddr[38:12] == vpn;
  endfunction

  // A test that sweeps on past this breach counts it instead of stopping
  function void head_fail(string reason);
    if (head_check_late) tb_fail_late("walk not for the head", reason);
    else tb_fail(reason);
  endfunction

  function bit store_walk_offered(tnl_op op);
    return vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD && op_touches_page(op, vif.walk_req.vpn);
  endfunction

  function bit removes(tnl_op op);
    return op != null && (vif.kill || (vif.flush_valid && !rob_older(op.rob, vif.flush_rob)));
  endfunction

  function string request_str();
    if (!vif.walk_req_valid) return "no walk request";
    return $sformatf("a %s-type walk request id %0d for VPN %h", choose(vif.walk_req.access == ACCESS_LOAD, "load", "store"),
                     vif.walk_req.id, vif.walk_req.vpn);
  endfunction

  // A store-type walk is offered in the cycle after nonint_o rises, for the
  // op at the ROB head. A kill or flush of that op in the rise cycle turns
  // the walk into a load-type one. A store's rise can only be its walk
  // window, while an AMO or SC rises also when it is performed, so its rise
  // is taken as a walk window only once its store-type walk is offered later
  // in the same window. The flag can stay high from one window into the next,
  // so it also counts as rising in the cycle after the op of the window left.
  function void check_window();
    tnl_op head = core.head_now;

    if (rise_cycle >= 0 && rise_op != null && rise_op.store_like()) begin
      if (rise_removed) begin
        window_removed++;
        if (vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD) begin
          tb_fail_late("store walk after removal", $sformatf("nonint_o rose in cycle %0d for %s, which a kill or flush removed in that cycle, and cycle %0d offered %s",
                                                             rise_cycle, rise_op.describe(), cycle, request_str()));
        end
      end else if (store_walk_offered(rise_op)) begin
        window_walks++;
      end else if (rise_op.kind == UOP_STORE) begin
        tb_fail_late("store walk not first", $sformatf("nonint_o rose in cycle %0d for %s, and cycle %0d offered %s instead of its store-type walk",
                                                       rise_cycle, rise_op.describe(), cycle, request_str()));
      end else begin
        atomic_unjudged = rise_op;
      end
    end
    rise_cycle = -1;

    if (atomic_unjudged != null) begin
      if (!vif.nonint || head != atomic_unjudged) begin
        atomic_unjudged = null;
      end else if (store_walk_offered(atomic_unjudged)) begin
        tb_fail_late("store walk not first", $sformatf("%s offered its store-type walk in cycle %0d, after nonint_o rose for it without one in the next cycle",
                                                       atomic_unjudged.describe(), cycle));
        atomic_unjudged = null;
      end
    end

    if (vif.nonint && (!nonint_before || window_left)) begin
      window_rises++;
      rise_cycle   = cycle;
      rise_op      = head;
      rise_removed = removes(head);
      window_op    = head;
    end
    if (!vif.nonint) window_op = null;
    window_left   = window_op != null && (removes(window_op) || rob_older(window_op.rob, vif.commit_ptr));
    nonint_before = vif.nonint;
  endfunction

  function void sample();
    if (in_reset) return;
    check_window();
    if (vif.walk_req_valid && vif.walk_req_ready) begin
      walk_req_t request = vif.walk_req;
      tnl_walk   walk = new();
      walks++;
      if (!page_walks.exists(request.vpn)) page_walks[request.vpn] = 0;
      page_walks[request.vpn]++;
      tb_trace($sformatf("walk request id %0d vpn %h access %s", request.id, request.vpn, request.access.name()));
      if (request.id >= cfg.ptw_walks) tb_fail($sformatf("walk id %0d beyond PTW_WALKS", request.id));
      if (id_busy.exists(request.id)) tb_fail($sformatf("walk id %0d reused before its response", request.id));
      if (request.asid != xlate.satp.asid) tb_fail($sformatf("walk for VPN %h carries ASID %h, satp has %h", request.vpn, request.asid, xlate.satp.asid));
      if (xlate.satp.mode != 4'd8 || xlate.priv == PRIV_M) tb_fail($sformatf("walk for VPN %h while translation is off", request.vpn));
      if (request.access == ACCESS_AMO && !op_touches_page(core.head_now, request.vpn) && !op_touches_page(core.head_before, request.vpn)) begin
        head_fail($sformatf("AMO-type walk for VPN %h while the oldest uncommitted op is %s",
                            request.vpn, (core.head_now == null) ? string'("none") : core.head_now.describe()));
      end
      if (request.access != ACCESS_LOAD) begin
        store_walks[request.vpn]++;
        if (request.access == ACCESS_STORE && !op_touches_page(core.head_now, request.vpn) && !op_touches_page(core.head_before, request.vpn)) begin
          head_fail($sformatf("store-type walk for VPN %h while the oldest uncommitted op is %s",
                              request.vpn, (core.head_now == null) ? string'("none") : core.head_now.describe()));
        end
      end
      walk.request   = request;
      walk.due_cycle = cycle + rand_range(cfg.walk_latency_min, cfg.walk_latency_max);
      id_busy[request.id] = 1'b1;
      outstanding.push_back(walk);
    end
  endfunction

endclass
