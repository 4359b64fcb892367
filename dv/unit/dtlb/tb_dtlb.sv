// =============================================================================
// tb_dtlb.sv : DTLB, walk slots, PMP and PMA unit test
// =============================================================================

module tb_dtlb;
  import tnl_pkg::*;

  parameter int unsigned DTLB_ENTRIES = 48;
  parameter int unsigned PTW_WALKS = 4;
  parameter int unsigned PMP_ENTRIES = 16;
  parameter int unsigned PMA_REGIONS = 8;
  parameter int unsigned PORTS = 3;

  localparam int unsigned PMP_SLOTS = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES;
  localparam int unsigned MAPS = 24;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned LOOKUP_TIMEOUT = 4000;

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  flush_t                                           flush;
  rob_tag_t                                         commit_ptr;
  satp_t                                            satp;
  priv_e                                            priv;
  logic                                             mxr;
  logic                                             sum;
  pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg;
  logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr;
  pma_region_t [PMA_REGIONS-1:0]                    pma;
  logic                                             sfence_valid;
  sfence_t                                          sfence;
  logic                                             sfence_ready;
  logic                                             sb_empty;
  logic                                             sq_committed_empty;
  logic                                             sfence_wait;
  dtlb_req_t   [      PORTS-1:0]                    req;
  dtlb_rsp_t   [      PORTS-1:0]                    rsp;
  pmp_req_t    [      PORTS-1:0]                    pmp_req;
  pmp_rsp_t    [      PORTS-1:0]                    pmp_rsp;
  logic                                             walk_req_valid;
  logic                                             walk_req_ready;
  walk_req_t                                        walk_req;
  logic                                             walk_rsp_valid;
  walk_rsp_t                                        walk_rsp;
  logic                                             walk_sfence_valid;
  sfence_t                                          walk_sfence;
  walk_done_t                                       walk_done;
  logic                                             walk_slot_free;
  logic                                             nonint;

  dtlb_req_t                                        req_drive          [PORTS];
  pmp_req_t                                         pmp_drive          [PORTS];

  always_comb begin
    for (int p = 0; p < PORTS; p++) begin
      req[p]     = req_drive[p];
      pmp_req[p] = pmp_drive[p];
    end
  end

  tnl_dtlb #(
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .PTW_WALKS   (PTW_WALKS),
      .PMP_ENTRIES (PMP_ENTRIES),
      .PMA_REGIONS (PMA_REGIONS),
      .PORTS       (PORTS)
  ) u_dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .flush_now_i         (flush),
      .flush_i             ('0),
      .commit_ptr_i        (commit_ptr),
      .satp_i              (satp),
      .priv_i              (priv),
      .mxr_i               (mxr),
      .sum_i               (sum),
      .pmp_cfg_i           (pmp_cfg),
      .pmp_addr_i          (pmp_addr),
      .pma_i               (pma),
      .sfence_valid_i      (sfence_valid),
      .sfence_i            (sfence),
      .sfence_ready_o      (sfence_ready),
      .sb_empty_i          (sb_empty),
      .sq_committed_empty_i(sq_committed_empty),
      .sfence_wait_o       (sfence_wait),
      .req_i               (req),
      .rsp_o               (rsp),
      .pmp_req_i           (pmp_req),
      .pmp_rsp_o           (pmp_rsp),
      .walk_req_valid_o    (walk_req_valid),
      .walk_req_ready_i    (walk_req_ready),
      .walk_req_o          (walk_req),
      .walk_rsp_valid_i    (walk_rsp_valid),
      .walk_rsp_i          (walk_rsp),
      .walk_sfence_valid_o (walk_sfence_valid),
      .walk_sfence_o       (walk_sfence),
      .walk_done_o         (walk_done),
      .walk_slot_free_o    (walk_slot_free),
      .nonint_o            (nonint)
  );

  // ===========================================================================
  // Bookkeeping
  // ===========================================================================
  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  // One generator for every process, so +seed decides the whole run
  logic [63:0] rng_state = 64'd1;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd(int unsigned a, int unsigned b);
    int unsigned lo = (a < b) ? a : b;
    int unsigned hi = (a < b) ? b : a;
    return lo + (rnd32() % (hi - lo + 1));
  endfunction

  function automatic void fail(string msg);
    errors++;
    if (errors < 20) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED tb_dtlb: watchdog");
    $finish;
  end

  // ===========================================================================
  // Page table model
  // ===========================================================================
  typedef struct {
    bit          valid;
    int          level;
    logic [26:0] vpn;                    // aligned to the level
    logic [15:0] asid;
    bit          g;
    logic [31:0] ppn;
    bit          r,     w,  x, u, a, d;
    bit          pf,    af;
  } map_t;

  map_t maps[MAPS];

  // Every map owns its own 1 GiB index, so maps never overlap
  function automatic int find_map(logic [26:0] vpn, logic [15:0] asid);
    for (int i = 0; i < MAPS; i++) begin
      if (maps[i].valid && vpn[26:18] == maps[i].vpn[26:18]
          && (maps[i].level >= 2 || vpn[17:9] == maps[i].vpn[17:9])
          && (maps[i].level >= 1 || vpn[8:0] == maps[i].vpn[8:0])
          && (maps[i].g || maps[i].asid == asid))
        return i;
    end
    return -1;
  endfunction

  function automatic logic [31:0] compose(map_t m, logic [26:0] vpn);
    logic [31:0] ppn = m.ppn;
    if (m.level >= 1) ppn[8:0] = vpn[8:0];
    if (m.level >= 2) ppn[17:9] = vpn[17:9];
    return ppn;
  endfunction

  function automatic void random_map(int i, bit allow_fault);
    maps[i].valid = 1;
    maps[i].level = rnd(0, 2);
    maps[i].vpn   = {9'(i + 1), 18'(rnd32())};
    if (maps[i].level >= 1) maps[i].vpn[8:0] = '0;
    if (maps[i].level >= 2) maps[i].vpn[17:9] = '0;
    maps[i].asid = (rnd(0, 4) != 0) ? satp.asid : 16'(rnd(1, 3));
    maps[i].g    = (rnd(0, 5) == 0);
    maps[i].ppn  = 32'(rnd32());
    if (maps[i].level >= 1) maps[i].ppn[8:0] = '0;
    if (maps[i].level >= 2) maps[i].ppn[17:9] = '0;
    maps[i].r = rnd(0, 7) != 0;
    maps[i].w = maps[i].r && (rnd(0, 2) != 0);
    maps[i].x = rnd(0, 1);
    if (!maps[i].r && !maps[i].x) maps[i].x = 1;
    maps[i].u  = (priv == PRIV_U) ? (rnd(0, 5) != 0) : (rnd(0, 3) == 0);
    maps[i].a  = rnd(0, 1);
    maps[i].d  = maps[i].a && maps[i].w && rnd(0, 1);
    maps[i].pf = allow_fault && (rnd(0, 9) == 0);
    maps[i].af = allow_fault && !maps[i].pf && (rnd(0, 14) == 0);
  endfunction

  // ===========================================================================
  // Reference translation
  // ===========================================================================
  typedef enum int {
    REF_HIT,
    REF_PF,
    REF_AF,
    REF_WAIT_OLDEST
  } ref_kind_e;

  function automatic ref_kind_e ref_translate(logic [63:0] va, access_e access, bit oldest,
                                              output logic [31:0] ppn);
    int          i;
    bit          store;
    bit          allowed;
    logic [26:0] vpn;
    ppn   = '0;
    store = access != ACCESS_LOAD;
    if (satp.mode != 4'd8 || priv == PRIV_M) begin
      if (va[63:44] != '0) return REF_AF;
      ppn = va[43:12];
      return REF_HIT;
    end
    if (va[63:38] != '0 && va[63:38] != '1) return REF_PF;
    vpn = va[38:12];
    i   = find_map(vpn, satp.asid);
    if (i < 0) return REF_PF;
    if (maps[i].pf) return REF_PF;
    if (maps[i].af) return REF_AF;
    allowed = store ? maps[i].w : (maps[i].r || (mxr && maps[i].x));
    if (priv == PRIV_U && !maps[i].u) allowed = 0;
    if (priv == PRIV_S && maps[i].u && !sum) allowed = 0;
    if (!allowed) return REF_PF;
    ppn = compose(maps[i], vpn);
    if (store && !maps[i].d && !oldest) return REF_WAIT_OLDEST;
    return REF_HIT;
  endfunction

  // ===========================================================================
  // Walker model
  // ===========================================================================
  typedef struct {
    walk_rsp_t   rsp;
    int unsigned due;
    logic [26:0] vpn;
    logic [15:0] asid;
  } walk_t;

  walk_t       walk_queue            [$];
  int unsigned walk_latency_min = 2;
  int unsigned walk_latency_max = 30;
  int unsigned ready_percent = 70;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned store_walks;
  int unsigned responses;
  int unsigned dones;
  int unsigned done_count            [4];
  int unsigned slot_free_count;
  bit          oldest_vpn            [logic [26:0]];
  int unsigned page_walk_count       [logic [26:0]];

  // Done events by ID, as the LQ sees them
  typedef struct {
    int unsigned cycle;
    bit          page_fault;
    bit          access_fault;
  } done_event_t;

  done_event_t done_events[4][$];

  // One response replaced, as from a walker that read another root
  bit          detour_valid;
  walk_rsp_t   detour_rsp;
  int unsigned detours;

  function automatic walk_rsp_t walk_now(walk_req_t request);
    walk_rsp_t r = '0;
    int        i;
    r.id = request.id;
    i = find_map(request.vpn, request.asid);
    if (i < 0 || maps[i].pf) begin
      r.page_fault = 1;
      return r;
    end
    if (maps[i].af) begin
      r.access_fault = 1;
      return r;
    end
    maps[i].a = 1;
    if (request.access != ACCESS_LOAD && maps[i].w) maps[i].d = 1;
    r.ppn   = maps[i].ppn;
    r.level = 2'(maps[i].level);
    r.r     = maps[i].r;
    r.w     = maps[i].w;
    r.x     = maps[i].x;
    r.u     = maps[i].u;
    r.g     = maps[i].g;
    r.a     = maps[i].a;
    r.d     = maps[i].d;
    return r;
  endfunction

  always begin
    @(posedge clk);
    #1;
    walk_req_ready = (rnd(1, 100) <= ready_percent);
    walk_rsp_valid = 0;
    walk_rsp       = '0;
    for (int k = 0; k < walk_queue.size(); k++) begin
      if (walk_queue[k].due <= cycle) begin
        walk_rsp_valid = 1;
        walk_rsp       = walk_queue[k].rsp;
        if (detour_valid && detour_rsp.id == walk_rsp.id) begin
          walk_rsp     = detour_rsp;
          detour_valid = 0;
          detours++;
        end
        walk_queue.delete(k);
        break;
      end
    end
    #3;
    if (rst_n && walk_rsp_valid) begin
      responses++;
      outstanding--;
    end
    if (rst_n && walk_req_valid && walk_req_ready) begin
      walk_t w;
      foreach (walk_queue[k]) begin
        if (walk_queue[k].rsp.id == walk_req.id) fail("walk ID reused while outstanding");
        if (walk_queue[k].vpn == walk_req.vpn && walk_queue[k].asid == walk_req.asid)
          fail("two walks to one page");
      end
      if (walk_req.access == ACCESS_AMO) fail($sformatf("walk for vpn %h with the AMO type", walk_req.vpn));
      if (!page_walk_count.exists(walk_req.vpn)) page_walk_count[walk_req.vpn] = 0;
      page_walk_count[walk_req.vpn]++;
      if (walk_req.access != ACCESS_LOAD) begin
        store_walks++;
        if (!oldest_vpn.exists(walk_req.vpn))
          fail($sformatf("store walk for vpn %h without an oldest store", walk_req.vpn));
      end
      w.rsp  = walk_now(walk_req);
      w.due  = cycle + rnd(walk_latency_min, walk_latency_max);
      w.vpn  = walk_req.vpn;
      w.asid = walk_req.asid;
      walk_queue.push_back(w);
      outstanding++;
      if (outstanding > max_outstanding) max_outstanding = outstanding;
      if (outstanding > PTW_WALKS) fail("more walks outstanding than slots");
    end
    if (rst_n && walk_done.valid) begin
      dones++;
      done_count[walk_done.id]++;
      done_events[walk_done.id].push_back('{cycle, walk_done.page_fault, walk_done.access_fault});
      if (walk_done.page_fault && walk_done.access_fault) fail("done event with both faults");
    end
    if (rst_n && walk_slot_free) slot_free_count++;
  end

  // ===========================================================================
  // Store-type walk window
  // ===========================================================================
  // The window opens in the cycle before the first store-type request, for the
  // op that is then the oldest, and closes in the cycle after the commit
  // pointer passes that op or a kill or flush removes it.
  int unsigned windows_opened;
  int unsigned window_kills;
  rob_tag_t    window_rob;
  logic        nonint_before;
  logic        opened_before;
  flush_t      flush_before;
  rob_tag_t    commit_before;
  logic        req_valid_before;
  logic        req_ready_before;
  walk_req_t   req_before;

  always begin
    bit store_offer;
    bit removed;
    @(posedge clk);
    #4;
    if (rst_n) begin
      store_offer = walk_req_valid && walk_req.access != ACCESS_LOAD;
      removed     = flush_before.valid && !rob_older(window_rob, flush_before.rob);
      if (store_offer && !nonint_before)
        fail($sformatf("store-type walk for vpn %h offered without nonint_o in the cycle before", walk_req.vpn));
      if (req_valid_before && !req_ready_before && (!walk_req_valid || walk_req != req_before))
        fail("walk request changed while it waited for ready");
      if (opened_before && !removed && !(store_offer && !(req_valid_before && req_before.access != ACCESS_LOAD)))
        fail("nonint_o rose without a store-type walk request in the next cycle");
      if (opened_before && removed && store_offer)
        fail("store-type walk offered after a kill in the first cycle of its window");
      if (nonint_before && removed) begin
        if (nonint) fail("nonint_o high in the cycle after a kill of its op");
        window_kills++;
      end
      if (nonint_before && !removed && rob_older(window_rob, commit_before) && nonint)
        fail("nonint_o high in the cycle after the commit pointer passed its op");
      if (nonint_before && !removed && !rob_older(window_rob, commit_before) && !nonint)
        fail("nonint_o fell while its op was neither committed nor removed");
      opened_before = nonint && !nonint_before;
      if (opened_before) begin
        windows_opened++;
        window_rob = commit_ptr;
      end
    end
    nonint_before    = rst_n && nonint;
    flush_before     = flush;
    commit_before    = commit_ptr;
    req_valid_before = walk_req_valid;
    req_ready_before = walk_req_ready;
    req_before       = walk_req;
  end

  // ===========================================================================
  // Lookup agents
  // ===========================================================================
  int unsigned lookups_done;
  int unsigned hits_seen;
  int unsigned faults_seen;
  int unsigned done_faults_seen;
  int unsigned first_try_hits;

  task automatic drive_idle(int p);
    req_drive[p] = '0;
  endtask

  // A fault found by a walk is not kept, so an op that waited on the walk
  // takes it from the walk's own done event
  function automatic void check_fault(int p, logic [63:0] va, bit page_fault, bit access_fault,
                                      ref_kind_e kind);
    if (page_fault && kind != REF_PF)
      fail($sformatf("port %0d va %h: page fault, expected kind %0d", p, va, kind));
    if (access_fault && kind != REF_AF)
      fail($sformatf("port %0d va %h: access fault, expected kind %0d", p, va, kind));
  endfunction

  // One lookup, retried until it resolves. The store-address port holds its op
  // and looks up again every cycle. The other ports model the LQ, which waits
  // for the done event of the walk ID. The LQ writes the wait three cycles
  // after the lookup, so an event of the ID before that wakes the op without
  // its fault, and the first event from then on is the op's own.
  task automatic lookup(int p, logic [63:0] va, access_e access, bit oldest,
                        output dtlb_rsp_t result, output int tries);
    ref_kind_e kind;
    logic [31:0] ppn;
    int unsigned start = cycle;
    tries = 0;
    forever begin
      int unsigned free_before;
      int unsigned looked_up;
      @(posedge clk);
      #1;
      req_drive[p]        = '0;
      req_drive[p].valid  = 1;
      req_drive[p].vaddr  = va;
      req_drive[p].access = access;
      req_drive[p].rob    = oldest ? commit_ptr : rob_tag_t'(commit_ptr + 10'd5);
      if (oldest && access != ACCESS_LOAD) oldest_vpn[va[38:12]] = 1;
      #3;
      result      = rsp[p];
      looked_up   = cycle;
      free_before = slot_free_count;
      tries++;
      kind = ref_translate(va, access, oldest, ppn);
      checks++;
      // A cached entry may still hold D clear after another port's store walk
      // set D in memory, so a flagged store is also legal for a plain hit.
      if (result.hit && result.dirty_wait) begin
        if (kind != REF_WAIT_OLDEST && !(kind == REF_HIT && access != ACCESS_LOAD && !oldest))
          fail($sformatf("port %0d va %h: dirty wait, expected kind %0d", p, va, kind));
        else if (result.ppn != ppn)
          fail($sformatf("port %0d va %h: ppn %h, expected %h", p, va, result.ppn, ppn));
        hits_seen++;
        break;
      end
      if (result.hit) begin
        if (kind != REF_HIT) fail($sformatf("port %0d va %h: hit, expected kind %0d", p, va, kind));
        else if (result.ppn != ppn)
          fail($sformatf("port %0d va %h: ppn %h, expected %h", p, va, result.ppn, ppn));
        hits_seen++;
        break;
      end
      if (result.page_fault || result.access_fault) begin
        check_fault(p, va, result.page_fault, result.access_fault, kind);
        faults_seen++;
        break;
      end
      if (!result.miss) begin
        fail("response is neither hit, fault nor miss");
        break;
      end
      if (cycle - start > LOOKUP_TIMEOUT) begin
        fail($sformatf("port %0d va %h: lookup did not resolve", p, va));
        break;
      end
      if (p == PORTS - 1) continue;
      @(posedge clk);
      #1;
      req_drive[p] = '0;
      if (result.no_slot) begin
        while (slot_free_count == free_before) begin
          @(posedge clk);
          if (cycle - start > LOOKUP_TIMEOUT) break;
        end
      end else begin
        int          id = result.walk_id;
        done_event_t event_seen;
        bit          found = 0;
        while (!found) begin
          for (int k = done_events[id].size() - 1; k >= 0 && done_events[id][k].cycle >= looked_up; k--) begin
            event_seen = done_events[id][k];
            found      = 1;
          end
          if (!found) begin
            @(posedge clk);
            #4;
            if (cycle - start > LOOKUP_TIMEOUT) break;
          end
        end
        if (found && event_seen.cycle >= looked_up + 4 && (event_seen.page_fault || event_seen.access_fault)) begin
          check_fault(p, va, event_seen.page_fault, event_seen.access_fault, kind);
          result              = '0;
          result.page_fault   = event_seen.page_fault;
          result.access_fault = event_seen.access_fault;
          faults_seen++;
          done_faults_seen++;
          break;
        end
      end
      if (cycle - start > LOOKUP_TIMEOUT) begin
        fail($sformatf("port %0d va %h: lookup did not resolve", p, va));
        break;
      end
    end
    @(posedge clk);
    #1;
    req_drive[p] = '0;
    lookups_done++;
  endtask

  function automatic logic [63:0] random_va();
    int          i = rnd(0, MAPS);
    logic [63:0] va;
    if (i == MAPS || !maps[i].valid) begin
      va = {25'd0, 9'(rnd(MAPS + 1, 511)), 30'(rnd32())};
    end else begin
      va = {25'd0, maps[i].vpn, 12'(rnd32())};
      if (maps[i].level >= 1) va[20:12] = 9'(rnd32());
      if (maps[i].level >= 2) va[29:21] = 9'(rnd32());
    end
    if (va[38]) va[63:39] = '1;
    if (rnd(0, 40) == 0) va[63:39] = 25'(rnd32());
    return va;
  endfunction

  task automatic agent(int p, int count, bit stores_oldest, int store_percent);
    dtlb_rsp_t r;
    int        tries;
    repeat (count) begin
      access_e access = (rnd(1, 100) <= store_percent) ? (rnd(0, 2) == 0 ? ACCESS_AMO : ACCESS_STORE) :
          ACCESS_LOAD;
      bit      oldest = stores_oldest && rnd(0, 1);
      lookup(p, random_va(), access, oldest, r, tries);
      repeat (rnd(0, 3)) @(posedge clk);
    end
  endtask

  task automatic run_agents(int count, bit stores_oldest, int store_percent);
    for (int p = 0; p < PORTS; p++) begin
      automatic int port = p;
      fork
        agent(port, count, stores_oldest, store_percent);
      join_none
    end
    wait fork;
  endtask

  // ===========================================================================
  // Reference PMP and PMA
  // ===========================================================================
  function automatic bit ref_pmp_fault(logic [43:0] paddr, mem_size_e size, access_e access,
                                       priv_e mode);
    logic [63:0] first = 64'(paddr);
    logic [63:0] last = first + (64'd1 << size) - 1;
    if (last > (first | 64'd7)) last = first | 64'd7;
    for (int i = 0; i < PMP_ENTRIES; i++) begin
      logic [63:0] lo, hi;
      int          any = 0;
      int          all = 1;
      logic [63:0] a = 64'(pmp_addr[i]);
      case (pmp_cfg[i].mode)
        2'd1: begin
          lo = (i == 0) ? 0 : 64'(pmp_addr[i-1]) << 2;
          hi = a << 2;
        end
        2'd2: begin
          lo = a << 2;
          hi = lo + 4;
        end
        2'd3: begin
          int k = 0;
          while (k < 42 && a[k]) k++;
          lo = (a & ~((64'd1 << (k + 1)) - 1)) << 2;
          hi = lo + (64'd1 << (k + 3));
        end
        default: continue;
      endcase
      for (logic [63:0] b = first; b <= last; b++) begin
        if (b >= lo && b < hi) any = 1;
        else all = 0;
      end
      if (any) begin
        if (!all) return 1;
        if (mode == PRIV_M && !pmp_cfg[i].lock) return 0;
        if (access == ACCESS_LOAD) return !pmp_cfg[i].r;
        if (access == ACCESS_STORE) return !pmp_cfg[i].w;
        return !pmp_cfg[i].r || !pmp_cfg[i].w;
      end
    end
    return (PMP_ENTRIES > 0) && (mode != PRIV_M);
  endfunction

  function automatic pma_attr_e ref_pma(logic [43:0] paddr);
    for (int r = 0; r < PMA_REGIONS; r++) begin
      if (pma[r].valid && ((paddr[43:12] ^ pma[r].base) & pma[r].mask) == '0) return pma[r].attr;
    end
    return PMA_NONE;
  endfunction

  localparam logic [43:0] PMP_WINDOW = 44'h0_1000_0000;

  task automatic random_pmp_config();
    logic [41:0] base = 42'(PMP_WINDOW >> 2);
    for (int i = 0; i < PMP_SLOTS; i++) begin
      pmp_cfg[i]      = '0;
      pmp_cfg[i].mode = 2'(rnd(0, 3));
      pmp_cfg[i].lock = (rnd(0, 4) == 0);
      pmp_cfg[i].r    = rnd(0, 1);
      pmp_cfg[i].w    = rnd(0, 1);
      pmp_cfg[i].x    = rnd(0, 1);
      if (pmp_cfg[i].mode == 2'd3) begin
        int k = rnd(0, 7);
        pmp_addr[i] = base + 42'(rnd(0, 1023));
        for (int b = 0; b < k; b++) pmp_addr[i][b] = 1'b1;
        pmp_addr[i][k] = 1'b0;
      end else begin
        pmp_addr[i] = base + 42'(rnd(0, 1023));
      end
    end
    for (int r = 0; r < PMA_REGIONS; r++) begin
      pma[r].valid = rnd(0, 3) != 0;
      pma[r].base  = 32'(PMP_WINDOW >> 12) + 32'(rnd(0, 3));
      pma[r].mask  = (rnd(0, 1) != 0) ? 32'hffff_ffff : 32'hffff_fffe;
      pma[r].attr  = pma_attr_e'(rnd(0, 2));
    end
  endtask

  task automatic pmp_phase(int configs, int requests);
    pmp_req_t    sent [PORTS];
    int unsigned pmp_checks = 0;
    for (int c = 0; c < configs; c++) begin
      @(posedge clk);
      #1;
      random_pmp_config();
      priv = priv_e'((rnd(0, 2) == 2) ? 3 : rnd(0, 1));
      for (int n = 0; n <= requests; n++) begin
        @(posedge clk);
        #1;
        for (int p = 0; p < PORTS; p++) begin
          sent[p]             = pmp_drive[p];
          pmp_drive[p]        = '0;
          pmp_drive[p].valid  = (n < requests);
          pmp_drive[p].paddr  = PMP_WINDOW + 44'(rnd(0, 4300));
          pmp_drive[p].size   = mem_size_e'(rnd(0, 3));
          pmp_drive[p].access = access_e'(rnd(0, 2));
        end
        #3;
        if (n > 0) begin
          for (int p = 0; p < PORTS; p++) begin
            bit        exp_fault = ref_pmp_fault(sent[p].paddr, sent[p].size, sent[p].access, priv);
            pma_attr_e exp_attr = ref_pma(sent[p].paddr);
            pmp_checks++;
            checks++;
            if (pmp_rsp[p].fault != exp_fault || pmp_rsp[p].attr != exp_attr)
              fail($sformatf(
                   "pmp port %0d pa %h size %0d access %0d priv %0d: fault %0d attr %0d, expected %0d %0d",
                   p,
                   sent[p].paddr,
                   sent[p].size,
                   sent[p].access,
                   priv,
                   pmp_rsp[p].fault,
                   pmp_rsp[p].attr,
                   exp_fault,
                   exp_attr
                   ));
          end
        end
      end
    end
    $display("pmp: %0d checks", pmp_checks);
  endtask

  // ===========================================================================
  // sfence.vma
  // ===========================================================================
  task automatic do_sfence(bit vaddr_valid, logic [63:0] va, bit asid_valid, logic [15:0] asid);
    int unsigned wait_cycles = rnd(2, 6);
    bit          saw_wait = 0;
    bit          saw_forward = 0;
    @(posedge clk);
    #1;
    sb_empty           = 0;
    sfence_valid       = 1;
    sfence.vaddr_valid = vaddr_valid;
    sfence.vaddr       = va[38:0];
    sfence.asid_valid  = asid_valid;
    sfence.asid        = asid;
    repeat (wait_cycles) begin
      @(posedge clk);
      #3;
      if (sfence_ready) fail("sfence completed before the store buffer drained");
      if (sfence_wait) saw_wait = 1;
    end
    if (!saw_wait) fail("sfence_wait not raised while draining");
    #1;
    sb_empty = 1;
    forever begin
      @(posedge clk);
      #3;
      if (walk_sfence_valid) begin
        saw_forward = 1;
        if (walk_sfence != sfence) fail("sfence forwarded with a different payload");
      end
      if (sfence_ready) break;
    end
    #1;
    sfence_valid = 0;
    @(posedge clk);
    #3;
    if (walk_sfence_valid) begin
      saw_forward = 1;
      if (walk_sfence != sfence) fail("sfence forwarded with a different payload");
    end
    if (!saw_forward) fail("sfence not forwarded to the walker");
    if (sfence_ready) fail("sfence_ready held");
  endtask

  // Raised only for a presented sfence.vma, since the store buffer drains at
  // raised priority while it is high
  logic sfence_presented;
  always begin
    @(posedge clk);
    sfence_presented = sfence_valid;
    #3;
    if (rst_n && sfence_wait && !sfence_presented) fail("sfence_wait without a waiting sfence.vma");
  end

  // First lookup result without any retry
  task automatic probe(int p, logic [63:0] va, output dtlb_rsp_t result);
    @(posedge clk);
    #1;
    req_drive[p]        = '0;
    req_drive[p].valid  = 1;
    req_drive[p].vaddr  = va;
    req_drive[p].access = ACCESS_LOAD;
    req_drive[p].rob    = commit_ptr;
    #3;
    result = rsp[p];
    @(posedge clk);
    #1;
    req_drive[p] = '0;
  endtask

  task automatic settle();
    while (walk_queue.size() != 0 || walk_req_valid) @(posedge clk);
    repeat (10) @(posedge clk);
  endtask

  function automatic logic [63:0] map_va(int i);
    logic [63:0] va = {25'd0, maps[i].vpn, 12'h123};
    if (va[38]) va[63:39] = '1;
    return va;
  endfunction

  task automatic sfence_phase();
    dtlb_rsp_t        r;
    int               tries;
    logic      [31:0] old_ppn;
    // Three pages: own ASID, global, another ASID
    for (int i = 0; i < MAPS; i++) maps[i].valid = 0;
    for (int i = 0; i < 4; i++) begin
      random_map(i, 0);
      maps[i].level = 0;
      maps[i].r = 1;
      maps[i].a = 1;
      maps[i].u = 0;
      maps[i].g = 0;
      maps[i].asid = 1;
    end
    maps[1].g    = 1;
    maps[2].asid = 2;
    priv         = PRIV_S;
    satp.asid    = 1;
    do_sfence(0, '0, 0, '0);

    // Remap with a vaddr fence
    lookup(0, map_va(0), ACCESS_LOAD, 1, r, tries);
    probe(0, map_va(0), r);
    if (!r.hit) fail("page 0 not held after its walk");
    old_ppn = maps[0].ppn;
    maps[0].ppn = old_ppn ^ 32'h55;
    do_sfence(1, map_va(0), 1, 16'd1);
    lookup(0, map_va(0), ACCESS_LOAD, 1, r, tries);
    if (tries < 2) fail("vaddr fence left the old entry");

    // ASID fence keeps global entries
    lookup(0, map_va(1), ACCESS_LOAD, 1, r, tries);
    lookup(0, map_va(3), ACCESS_LOAD, 1, r, tries);
    satp.asid = 2;
    lookup(0, map_va(2), ACCESS_LOAD, 1, r, tries);
    satp.asid = 1;
    do_sfence(0, '0, 1, 16'd1);
    probe(0, map_va(1), r);
    if (!r.hit) fail("ASID fence removed a global entry");
    probe(0, map_va(3), r);
    if (r.hit) fail("ASID fence kept an entry of its ASID");
    satp.asid = 2;
    probe(0, map_va(2), r);
    if (!r.hit) fail("ASID fence removed an entry of another ASID");

    // Global fence removes everything
    do_sfence(0, '0, 0, '0);
    probe(0, map_va(2), r);
    if (r.hit) fail("full fence kept an entry");
    satp.asid = 1;
    probe(0, map_va(1), r);
    if (r.hit) fail("full fence kept a global entry");
    settle();

    // Walk in flight while the page is remapped and fenced: its response is stale
    walk_latency_min = 40;
    walk_latency_max = 40;
    probe(0, map_va(3), r);
    if (!r.miss) fail("expected a miss to start the stale walk");
    while (outstanding == 0) @(posedge clk);
    maps[3].ppn = maps[3].ppn ^ 32'h0f0f;
    do_sfence(0, '0, 0, '0);
    settle();
    walk_latency_min = 2;
    walk_latency_max = 30;
    lookup(0, map_va(3), ACCESS_LOAD, 1, r, tries);
    if (tries < 2) fail("stale walk response was filled");
  endtask

  // ===========================================================================
  // D rule
  // ===========================================================================
  task automatic d_rule_phase();
    dtlb_rsp_t   r;
    int          tries;
    int unsigned store_walks_before;
    for (int i = 0; i < MAPS; i++) begin
      random_map(i, 0);
      maps[i].r = 1;
      maps[i].w = 1;
      maps[i].u = 0;
      maps[i].d = 0;
      maps[i].asid = 1;
    end
    satp.asid = 1;
    priv      = PRIV_S;
    do_sfence(0, '0, 0, '0);
    oldest_vpn.delete();
    store_walks_before = store_walks;
    for (int n = 0; n < 40; n++) begin
      int i = rnd(0, MAPS - 1);
      lookup(n % PORTS, map_va(i), ACCESS_STORE, 0, r, tries);
      if (!r.hit || !r.dirty_wait) fail("speculative store to a page with D clear not flagged");
    end
    settle();
    if (store_walks != store_walks_before) fail("speculative store caused a store walk");
    for (int i = 0; i < MAPS; i++) if (maps[i].d) fail("walker set D for a speculative store");
    lookup(0, map_va(5), ACCESS_STORE, 1, r, tries);
    if (!r.hit || r.dirty_wait) fail("oldest store did not get its D bit");
    if (store_walks == store_walks_before) fail("oldest store sent no store walk");
    if (!maps[5].d) fail("walker model did not see the store walk");

    // An AMO follows the store rule and walks with the store type
    lookup(PORTS - 1, map_va(6), ACCESS_AMO, 0, r, tries);
    if (!r.hit || !r.dirty_wait) fail("speculative AMO to a page with D clear not flagged");
    if (maps[6].d) fail("walker set D for a speculative AMO");
    lookup(0, map_va(6), ACCESS_AMO, 1, r, tries);
    if (!r.hit || r.dirty_wait) fail("oldest AMO did not get its D bit");
    if (!maps[6].d) fail("walker model did not see the AMO walk");
  endtask

  // ===========================================================================
  // Faulting walks
  // ===========================================================================
  task automatic commit_advance();
    @(posedge clk);
    #1;
    commit_ptr = rob_tag_t'(commit_ptr + 10'(rnd(1, 255)));
  endtask

  // Every op that waited on a faulting walk takes the fault, loads from the
  // done event and the store-address port from its next lookup. Nothing is
  // kept, so the same page, made valid without sfence.vma, walks again.
  task automatic fault_phase();
    dtlb_rsp_t   r          [PORTS];
    dtlb_rsp_t   again;
    int          tries;
    int unsigned walks_before;
    int unsigned done_faults_before;
    for (int i = 0; i < MAPS; i++) maps[i].valid = 0;
    for (int i = 0; i < 4; i++) begin
      random_map(i, 0);
      maps[i].level = 0;
      maps[i].r = 1;
      maps[i].w = 1;
      maps[i].a = 1;
      maps[i].d = 1;
      maps[i].u = 0;
      maps[i].g = 0;
      maps[i].asid = 1;
    end
    satp.asid = 1;
    priv      = PRIV_S;
    do_sfence(0, '0, 0, '0);
    settle();
    page_walk_count.delete();
    for (int variant = 0; variant < 4; variant++) begin
      int          page = variant;
      logic [63:0] va = map_va(page);
      maps[page].pf    = (variant % 2 == 0);
      maps[page].af    = (variant % 2 == 1);
      walk_latency_min = 20;
      walk_latency_max = 20;
      done_faults_before = done_faults_seen;
      // Loads on every load port and a store on the store-address port, all
      // waiting on one walk; the last two variants stagger them
      for (int p = 0; p < PORTS; p++) begin
        automatic int      port = p;
        automatic access_e access = (p == PORTS - 1) ? ACCESS_STORE : ((p == 1) ? ACCESS_AMO : ACCESS_LOAD);
        automatic int      delay = (variant >= 2) ? p * 3 : 0;
        fork
          begin
            int port_tries;
            repeat (delay) @(posedge clk);
            lookup(port, va, access, 0, r[port], port_tries);
          end
        join_none
      end
      wait fork;
      for (int p = 0; p < PORTS; p++) begin
        if (maps[page].pf && !r[p].page_fault)
          fail($sformatf("fault variant %0d: port %0d did not take the page fault of its walk", variant, p));
        if (maps[page].af && !r[p].access_fault)
          fail($sformatf("fault variant %0d: port %0d did not take the access fault of its walk", variant, p));
      end
      if (PORTS > 1 && done_faults_seen - done_faults_before != PORTS - 1)
        fail($sformatf("fault variant %0d: %0d loads took the fault from the done event, expected %0d",
                       variant, done_faults_seen - done_faults_before, PORTS - 1));
      if (page_walk_count[maps[page].vpn] != 1)
        fail($sformatf("fault variant %0d: %0d walks for one fault, expected 1", variant,
                       page_walk_count[maps[page].vpn]));
      settle();

      // The PTE made valid without sfence.vma: a later op walks again
      maps[page].pf    = 0;
      maps[page].af    = 0;
      walk_latency_min = 2;
      walk_latency_max = 30;
      walks_before     = page_walk_count[maps[page].vpn];
      lookup(variant % PORTS, va, ACCESS_LOAD, 0, again, tries);
      if (!again.hit) fail($sformatf("fault variant %0d: no translation after the PTE was made valid", variant));
      if (page_walk_count[maps[page].vpn] != walks_before + 1)
        fail($sformatf("fault variant %0d: the fault was kept, no new walk", variant));
      settle();
    end
    $display("fault: %0d faults taken from done events", done_faults_seen);
  endtask

  // ===========================================================================
  // Store-type walk window
  // ===========================================================================
  // An oldest store to a page with D clear on the store-address port. The
  // walker holds ready low for a while, and the op is either left to commit,
  // killed in the first cycle of its window, or answered with a page fault
  // and then killed by its trap.
  task automatic window_phase();
    dtlb_rsp_t r;
    int        tries;
    for (int i = 0; i < MAPS; i++) maps[i].valid = 0;
    for (int i = 0; i < 8; i++) begin
      random_map(i, 0);
      maps[i].level = 0;
      maps[i].r = 1;
      maps[i].w = 1;
      maps[i].a = 1;
      maps[i].d = 0;
      maps[i].u = 0;
      maps[i].g = 0;
      maps[i].asid = 1;
    end
    satp.asid = 1;
    priv      = PRIV_S;
    commit_advance();
    do_sfence(0, '0, 0, '0);
    settle();
    oldest_vpn.delete();

    // Committed: the window lasts through a walker stall of 20 cycles
    for (int hold = 0; hold < 4; hold++) begin
      int unsigned stall_end;
      ready_percent = 0;
      fork
        lookup(PORTS - 1, map_va(hold), ACCESS_STORE, 1, r, tries);
        begin
          while (!(walk_req_valid && walk_req.access != ACCESS_LOAD)) @(posedge clk);
          repeat (hold) @(posedge clk);
          stall_end = cycle + 20;
          while (cycle < stall_end) begin
            @(posedge clk);
            #4;
            if (!nonint) fail("nonint_o low while the store-type walk waited for ready");
          end
          ready_percent = 100;
        end
      join
      if (!r.hit || r.dirty_wait) fail("oldest store did not get its D bit");
      if (!maps[hold].d) fail("walker did not set D for the committed store");
      repeat (3) @(posedge clk);
      #4;
      if (!nonint) fail("nonint_o low before the store committed");
      commit_advance();
      repeat (2) @(posedge clk);
      #4;
      if (nonint) fail("nonint_o high after the store committed");
    end

    // Killed in the first cycle of the window: the walk goes as a load
    for (int n = 0; n < 2; n++) begin
      int          page = 4 + n;
      int unsigned store_walks_before = store_walks;
      int unsigned walks_before = responses;
      bit          killed = 0;
      ready_percent = (n == 0) ? 100 : 0;
      while (!killed) begin
        @(posedge clk);
        #1;
        flush = '0;
        if (nonint) begin
          flush.valid = 1;
          flush.rob   = commit_ptr;
          req_drive[PORTS-1] = '0;
          killed = 1;
        end else begin
          req_drive[PORTS-1]        = '0;
          req_drive[PORTS-1].valid  = 1;
          req_drive[PORTS-1].vaddr  = map_va(page);
          req_drive[PORTS-1].access = ACCESS_STORE;
          req_drive[PORTS-1].rob    = commit_ptr;
          oldest_vpn[maps[page].vpn] = 1;
        end
      end
      @(posedge clk);
      #1;
      flush = '0;
      repeat (20) @(posedge clk);
      ready_percent = 100;
      settle();
      if (store_walks != store_walks_before) fail("store-type walk sent after a kill in the first cycle of its window");
      if (responses == walks_before) fail("the walk of a store killed in the first cycle of its window was dropped");
      if (maps[page].d) fail("walker set D for a store killed in the first cycle of its window");
      if (nonint) fail("nonint_o high after a kill of its op");
      commit_advance();
    end

    // A younger load miss takes a lower slot in the cycle the window opens.
    // Load A holds slot 0 until its walk returns, load B holds slot 1 in the
    // request register while the walker refuses it, and the oldest store
    // waits in slot 2. The walker then takes B, which opens the window, while
    // load L takes the freed slot 0. The store-type walk must still be the
    // next request.
    if (PTW_WALKS >= 3) begin
      dtlb_rsp_t r_load [3];
      int        t_load [3];
      bit        a_done;
      for (int i = 8; i < 12; i++) begin
        random_map(i, 0);
        maps[i].level = 0;
        maps[i].r = 1;
        maps[i].w = 1;
        maps[i].a = 1;
        maps[i].d = 0;
        maps[i].u = 0;
        maps[i].g = 0;
        maps[i].asid = 1;
      end
      ready_percent    = 100;
      walk_latency_min = 30;
      walk_latency_max = 30;
      a_done = 0;
      fork
        begin
          lookup(0, map_va(8), ACCESS_LOAD, 0, r_load[0], t_load[0]);
          a_done = 1;
        end
        begin
          while (walk_queue.size() == 0) @(posedge clk);
          #2;
          ready_percent = 0;
          lookup(1, map_va(9), ACCESS_LOAD, 0, r_load[1], t_load[1]);
        end
        begin
          while (!walk_req_valid || walk_req.vpn != maps[9].vpn) @(posedge clk);
          lookup(PORTS - 1, map_va(10), ACCESS_STORE, 1, r, tries);
        end
        begin
          while (!walk_req_valid || walk_req.vpn != maps[9].vpn) @(posedge clk);
          while (!a_done) @(posedge clk);
          repeat (2) @(posedge clk);
          #2;
          if (nonint) fail("window opened while the walker held the request register");
          ready_percent = 100;
          lookup(0, map_va(11), ACCESS_LOAD, 0, r_load[2], t_load[2]);
        end
      join
      walk_latency_min = 2;
      walk_latency_max = 30;
      if (!r.hit || r.dirty_wait) fail("oldest store behind a younger lower slot did not get its D bit");
      if (!maps[10].d) fail("walker did not set D for the store behind a younger lower slot");
      commit_advance();
      settle();
    end

    // A store-type walk answered with a page fault: the store takes it, and
    // its trap ends the window
    ready_percent = 70;
    maps[6].pf = 1;
    lookup(PORTS - 1, map_va(6), ACCESS_STORE, 1, r, tries);
    if (!r.page_fault) fail("store did not take the page fault of its store-type walk");
    @(posedge clk);
    #4;
    if (!nonint) fail("nonint_o low before the trap of the faulting store");
    @(posedge clk);
    #1;
    flush.valid = 1;
    flush.rob   = commit_ptr;
    @(posedge clk);
    #1;
    flush = '0;
    #3;
    if (nonint) fail("nonint_o high after the trap of the faulting store");
    commit_advance();
    settle();
    $display("window: %0d windows opened, %0d ended by a kill", windows_opened, window_kills);
  endtask

  // ===========================================================================
  // Store-type walk ahead of a younger miss
  // ===========================================================================
  // A load walk holds a slot when the oldest store misses, so the store takes
  // a higher slot. The load walk is answered close to the store's lookup, and
  // a younger load misses on port 0 a few cycles after the store. When it
  // takes a lower slot, the store-type walk must still be the next request
  // offered after nonint_o rises.
  int unsigned order_rounds;
  int unsigned order_lower;

  task automatic window_order_phase();
    localparam int ANSWERS = 6;
    localparam int YOUNGER = 7;
    if (PTW_WALKS < 2) begin
      $display("window order: not run, a lower slot needs PTW_WALKS of 2 or more");
      return;
    end
    ready_percent = 100;
    for (int answer = 0; answer < ANSWERS; answer++) begin
      for (int delay = 0; delay < YOUNGER; delay++) begin
        dtlb_rsp_t   r;
        int          tries;
        int unsigned answer_cycle;
        int unsigned store_cycle;
        int unsigned younger_cycle = 0;
        int unsigned rise_cycle = 0;
        int          store_slot = -1;
        int          younger_slot = -1;
        bit          offered = 0;

        // Load page, store page with D clear, younger load page
        for (int i = 0; i < MAPS; i++) maps[i].valid = 0;
        for (int i = 0; i < 3; i++) begin
          random_map(i, 0);
          maps[i].level = 0;
          maps[i].r     = 1;
          maps[i].w     = 1;
          maps[i].a     = 1;
          maps[i].d     = 0;
          maps[i].u     = 0;
          maps[i].g     = 0;
          maps[i].asid  = 1;
        end
        satp.asid = 1;
        priv      = PRIV_S;
        commit_advance();
        do_sfence(0, '0, 0, '0);
        settle();
        oldest_vpn.delete();

        walk_latency_min = 12;
        walk_latency_max = 12;
        probe(0, map_va(0), r);
        if (!r.miss || r.no_slot) begin
          fail($sformatf("window order %0d.%0d: the first load did not take a walk slot", answer, delay));
          continue;
        end
        while (outstanding == 0) @(posedge clk);
        #2;
        answer_cycle     = cycle + 11;
        store_cycle      = answer_cycle + answer - 3;
        walk_latency_min = 20;
        walk_latency_max = 20;

        fork
          begin
            while (cycle + 1 < store_cycle) begin
              @(posedge clk);
              #2;
            end
            lookup(PORTS - 1, map_va(1), ACCESS_STORE, 1, r, tries);
          end
          begin
            while (cycle + 1 < store_cycle + delay) begin
              @(posedge clk);
              #2;
            end
            @(posedge clk);
            #1;
            req_drive[0]        = '0;
            req_drive[0].valid  = 1;
            req_drive[0].vaddr  = map_va(2);
            req_drive[0].access = ACCESS_LOAD;
            req_drive[0].rob    = rob_tag_t'(commit_ptr + 10'd5);
            #2;
            younger_cycle = cycle;
            if (rsp[0].miss && !rsp[0].no_slot) younger_slot = rsp[0].walk_id;
            @(posedge clk);
            #1;
            req_drive[0] = '0;
          end
          begin
            bit nonint_seen = 0;
            while (!offered && cycle < answer_cycle + 200) begin
              @(posedge clk);
              #3;
              if (rise_cycle != 0 && walk_req_valid) begin
                offered = 1;
                if (walk_req.access == ACCESS_LOAD || walk_req.vpn != maps[1].vpn || walk_req.id != store_slot)
                  fail($sformatf("window order %0d.%0d: nonint_o rose in cycle %0d with the store in slot %0d, the younger miss took slot %0d in cycle %0d, and cycle %0d offered id %0d vpn %h access %0d before the store-type walk",
                                 answer, delay, rise_cycle, store_slot, younger_slot, younger_cycle, cycle, walk_req.id,
                                 walk_req.vpn, walk_req.access));
              end
              if (nonint && !nonint_seen && rise_cycle == 0) rise_cycle = cycle;
              nonint_seen = nonint;
              if (store_slot < 0 && req_drive[PORTS-1].valid && rsp[PORTS-1].miss && !rsp[PORTS-1].no_slot)
                store_slot = rsp[PORTS-1].walk_id;
            end
          end
        join
        if (rise_cycle == 0) fail($sformatf("window order %0d.%0d: nonint_o did not rise for the oldest store", answer, delay));
        else if (!offered) fail($sformatf("window order %0d.%0d: no walk request after nonint_o rose", answer, delay));
        if (!r.hit || r.dirty_wait) fail($sformatf("window order %0d.%0d: oldest store did not get its D bit", answer, delay));
        order_rounds++;
        if (younger_slot >= 0 && younger_slot < store_slot && younger_cycle + 1 == rise_cycle) order_lower++;
        $display("window order %0d.%0d: store from cycle %0d in slot %0d, load answered in cycle %0d, nonint_o rose in cycle %0d, younger miss in cycle %0d slot %0d",
                 answer, delay, store_cycle, store_slot, answer_cycle, rise_cycle, younger_cycle, younger_slot);
        settle();
        commit_advance();
        repeat (2) @(posedge clk);
      end
    end
    walk_latency_min = 2;
    walk_latency_max = 30;
    ready_percent    = 70;
    $display("window order: %0d rounds, %0d with the younger miss in a lower slot in the cycle before nonint_o rose",
             order_rounds, order_lower);
    if (order_lower == 0) fail("window order: no younger miss took a lower slot in the cycle before nonint_o rose");
  endtask

  // ===========================================================================
  // Walk slot pressure
  // ===========================================================================
  task automatic pressure_phase();
    for (int i = 0; i < MAPS; i++) begin
      random_map(i, 0);
      maps[i].r = 1;
      maps[i].u = 0;
      maps[i].asid = 1;
      maps[i].level = 0;
      maps[i].vpn[8:0] = 9'(rnd32());
    end
    satp.asid = 1;
    priv      = PRIV_S;
    do_sfence(0, '0, 0, '0);
    max_outstanding  = 0;
    walk_latency_min = 50;
    walk_latency_max = 60;
    ready_percent    = 100;
    for (int n = 0; n < MAPS / PORTS; n++) begin
      @(posedge clk);
      #1;
      for (int p = 0; p < PORTS; p++) begin
        req_drive[p]        = '0;
        req_drive[p].valid  = 1;
        req_drive[p].vaddr  = map_va(n * PORTS + p);
        req_drive[p].access = ACCESS_LOAD;
        req_drive[p].rob    = commit_ptr;
      end
      #3;
      for (int p = 0; p < PORTS; p++) begin
        if (!rsp[p].miss) fail("cold lookup did not miss");
        if (n * PORTS + p >= PTW_WALKS && !rsp[p].no_slot && rsp[p].walk_id >= PTW_WALKS)
          fail("walk ID out of range");
      end
    end
    @(posedge clk);
    #1;
    for (int p = 0; p < PORTS; p++) req_drive[p] = '0;
    settle();
    if (max_outstanding != PTW_WALKS)
      fail($sformatf("at most %0d walks outstanding, expected %0d", max_outstanding, PTW_WALKS));
    walk_latency_min = 2;
    walk_latency_max = 30;
    ready_percent    = 70;
    run_agents(20, 0, 0);
  endtask

  // ===========================================================================
  // Walks across a satp change
  // ===========================================================================
  // A walk of address space A is answered from the table of B after satp has
  // gone from A to B and back. Its response must free the walk ID and nothing
  // else, so a lookup in A gets the translation of A and no fault.
  task automatic satp_phase();
    localparam logic [43:0] ROOT_A = 44'h0_0001_0000;
    localparam logic [43:0] ROOT_B = 44'h0_0002_0000;
    dtlb_rsp_t r;
    int        tries;
    walk_req_t detour_req;
    satp_t     satp_a;
    satp_t     satp_b;

    // Page 0 in both spaces with different frames, page 2 in A alone
    for (int i = 0; i < MAPS; i++) maps[i].valid = 0;
    for (int i = 0; i < 3; i++) begin
      random_map(i, 0);
      maps[i].level = 0;
      maps[i].r     = 1;
      maps[i].a     = 1;
      maps[i].u     = 0;
      maps[i].g     = 0;
      maps[i].asid  = 1;
    end
    maps[1].vpn  = maps[0].vpn;
    maps[1].ppn  = maps[0].ppn ^ 32'h3c3c;
    maps[1].asid = 2;
    priv         = PRIV_S;
    satp_a       = '{mode: 4'd8, asid: 16'd1, ppn: ROOT_A};

    // Variants: ASID and root for several cycles with a lookup in B, ASID and
    // root for one cycle with a fault from B's table, root alone
    for (int variant = 0; variant < 3; variant++) begin
      int page = (variant == 1) ? 2 : 0;
      satp_b = '{mode: 4'd8, asid: (variant == 2) ? 16'd1 : 16'd2, ppn: ROOT_B};
      satp   = satp_a;
      do_sfence(0, '0, 0, '0);
      settle();

      walk_latency_min = 150;
      walk_latency_max = 150;
      probe(0, map_va(page), r);
      if (!r.miss) fail("expected a miss to start the walk across the satp change");
      while (outstanding == 0) @(posedge clk);
      walk_latency_min = 2;
      walk_latency_max = 10;
      detour_req       = '{vpn: maps[page].vpn, asid: 16'd2, access : ACCESS_LOAD, id: r.walk_id};
      detour_rsp       = walk_now(detour_req);
      detour_valid     = 1;

      @(posedge clk);
      #1;
      satp = satp_b;
      if (variant == 1) begin
        @(posedge clk);
        #1;
      end else begin
        repeat (4) @(posedge clk);
        if (variant == 0) lookup(1, map_va(0), ACCESS_LOAD, 1, r, tries);
        #1;
      end
      satp = satp_a;
      if (variant != 0 && !detour_valid) fail("walk across the satp change answered too early");

      lookup(0, map_va(page), ACCESS_LOAD, 1, r, tries);
      if (detour_valid) fail("walk across the satp change not answered");
      if (!r.hit) fail($sformatf("satp variant %0d: no translation after the stale walk", variant));
    end
    satp = satp_a;
    settle();
    if (detours != 3) fail($sformatf("%0d walks answered across a satp change, expected 3", detours));
    $display("satp: %0d walks answered across a satp change", detours);
  endtask

  // Walk request while the walker holds ready low
  task automatic request_phase();
    dtlb_rsp_t r;
    bit        seen = 0;
    ready_percent = 0;
    do_sfence(0, '0, 0, '0);
    probe(0, map_va(0), r);
    if (!r.miss) fail("expected a miss with the walker not ready");
    repeat (8) begin
      @(posedge clk);
      #3;
      if (walk_req_valid) seen = 1;
    end
    if (!seen) fail("walk request held back until the walker was ready");
    ready_percent = 70;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state          = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    flush              = '0;
    commit_ptr         = '0;
    satp               = '0;
    priv               = PRIV_S;
    mxr                = 0;
    sum                = 0;
    pmp_cfg            = '0;
    pmp_addr           = '0;
    pma                = '0;
    sfence_valid       = 0;
    sfence             = '0;
    sb_empty           = 1;
    sq_committed_empty = 1;
    walk_req_ready     = 0;
    walk_rsp_valid     = 0;
    walk_rsp           = '0;
    for (int p = 0; p < PORTS; p++) begin
      req_drive[p] = '0;
      pmp_drive[p] = '0;
    end
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;
    repeat (2) @(posedge clk);

    pmp_phase(60, 80);

    // Bare and M mode
    satp.mode = 4'd0;
    run_agents(30, 1, 30);
    satp.mode = 4'd8;
    priv      = PRIV_M;
    run_agents(30, 1, 30);

    // Sv39 with random privilege, MXR and SUM
    for (int round = 0; round < 8; round++) begin
      satp.mode = 4'd8;
      satp.asid = 16'(rnd(1, 3));
      priv      = rnd(0, 1) ? PRIV_S : PRIV_U;
      for (int i = 0; i < MAPS; i++) random_map(i, 1);
      mxr        = rnd(0, 1);
      sum        = rnd(0, 1);
      commit_advance();
      do_sfence(0, '0, 0, '0);
      oldest_vpn.delete();
      run_agents(60, 1, 30);
      settle();
    end

    d_rule_phase();
    settle();
    commit_advance();
    fault_phase();
    window_phase();
    window_order_phase();
    pressure_phase();
    sfence_phase();
    settle();
    satp_phase();
    settle();
    request_phase();
    settle();

    $display(
        "lookups %0d, hits %0d, faults %0d, walks %0d, store walks %0d, max outstanding %0d, checks %0d",
        lookups_done, hits_seen, faults_seen, responses, store_walks, max_outstanding, checks);
    if (dones != responses)
      fail($sformatf("%0d walk_done pulses for %0d responses", dones, responses));
    if (windows_opened == 0) fail("no store-type walk window opened");
    if (window_kills == 0) fail("no window ended by a kill");
    if (errors == 0) $display("TEST PASSED tb_dtlb");
    else $display("TEST FAILED tb_dtlb: %0d errors", errors);
    $finish;
  end

endmodule
