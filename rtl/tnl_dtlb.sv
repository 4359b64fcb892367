// =============================================================================
// tnl_dtlb.sv : fully associative DTLB, walk slots, sfence.vma
// =============================================================================

`include "tnl_assert.svh"

// Assertions disable on rst_ni, which Verilator counts as a synchronous use
// of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module tnl_dtlb
  import tnl_pkg::*;
#(
    parameter  int unsigned DTLB_ENTRIES = DEF_DTLB_ENTRIES,
    parameter  int unsigned PTW_WALKS    = DEF_PTW_WALKS,
    parameter  int unsigned PMP_ENTRIES  = DEF_PMP_ENTRIES,
    parameter  int unsigned PMA_REGIONS  = DEF_PMA_REGIONS,
    parameter  int unsigned PORTS        = DEF_LOAD_PIPES + 1,
    localparam int unsigned PMP_SLOTS    = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES
) (
    input logic     clk_i,
    input logic     rst_ni,
    input flush_t   flush_now_i,
    input flush_t   flush_i,
    input rob_tag_t commit_ptr_i,

    // Translation state
    input satp_t                                            satp_i,
    input priv_e                                            priv_i,
    input logic                                             mxr_i,
    input logic                                             sum_i,
    input pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg_i,
    input logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr_i,
    input pma_region_t [PMA_REGIONS-1:0]                    pma_i,

    // sfence.vma
    input  logic    sfence_valid_i,
    input  sfence_t sfence_i,
    output logic    sfence_ready_o,
    input  logic    sb_empty_i,
    input  logic    sq_committed_empty_i,
    output logic    sfence_wait_o,

    // Lookup ports: load pipes, then the store-address pipe
    input  dtlb_req_t [PORTS-1:0] req_i,
    output dtlb_rsp_t [PORTS-1:0] rsp_o,
    input  pmp_req_t  [PORTS-1:0] pmp_req_i,
    output pmp_rsp_t  [PORTS-1:0] pmp_rsp_o,

    // Walker
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,
    input  logic      walk_rsp_valid_i,
    input  walk_rsp_t walk_rsp_i,
    output logic      walk_sfence_valid_o,
    output sfence_t   walk_sfence_o,

    // Walk completion for waiting loads
    output walk_done_t walk_done_o,
    output logic       walk_slot_free_o,

    // Store-type walk window
    output logic nonint_o
);

  localparam int unsigned ENTRY_BITS = (DTLB_ENTRIES > 1) ? $clog2(DTLB_ENTRIES) : 1;
  localparam int unsigned STA_PORT   = PORTS - 1;
  localparam logic [3:0] MODE_SV39 = 4'd8;

  // A load that looked up in the cycle its walk filled reaches the LQ three
  // cycles later, so the done pulse is held back until after that.
  localparam int unsigned DONE_DELAY = 4;

  // ===========================================================================
  // Translation input register
  // ===========================================================================
  // The core changes these inputs only with no memory op in flight, and an op
  // dispatched in the cycle of a change reaches its DTLB lookup three cycles
  // later at the earliest, so the register is invisible at the block's ports.
  satp_t                                            satp_q;
  priv_e                                            priv_q;
  logic                                             mxr_q;
  logic                                             sum_q;
  pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg_q;
  logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr_q;
  pma_region_t [PMA_REGIONS-1:0]                    pma_q;
  logic                                             satp_change;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      satp_q     <= '0;
      priv_q     <= PRIV_M;
      mxr_q      <= 1'b0;
      sum_q      <= 1'b0;
      pmp_cfg_q  <= '0;
      pmp_addr_q <= '0;
      pma_q      <= '0;
    end else begin
      satp_q     <= satp_i;
      priv_q     <= priv_i;
      mxr_q      <= mxr_i;
      sum_q      <= sum_i;
      pmp_cfg_q  <= pmp_cfg_i;
      pmp_addr_q <= pmp_addr_i;
      pma_q      <= pma_i;
    end
  end

  assign satp_change = satp_i != satp_q;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic                 valid;
    logic [VPN_BITS-1:0]  vpn;
    logic [ASID_BITS-1:0] asid;
    logic                 is_global;
    logic                 super1;        // 2 MiB or 1 GiB: VPN[0] ignored
    logic                 super2;        // 1 GiB: VPN[1] ignored
    logic [PPN_BITS-1:0]  ppn;
    logic                 r;
    logic                 w;
    logic                 x;
    logic                 u;
    logic                 a;
    logic                 d;
  } entry_t;

  typedef enum logic [1:0] {
    SLOT_FREE    = 2'd0,
    SLOT_PENDING = 2'd1,
    SLOT_BUSY    = 2'd2
  } slot_state_e;

  typedef struct packed {
    slot_state_e          state;
    logic [VPN_BITS-1:0]  vpn;
    logic [ASID_BITS-1:0] asid;
    access_e access;
    rob_tag_t             rob;
    logic                 stale;
  } slot_t;

  // Last miss of the store-address pipe, which looks up again every cycle
  typedef struct packed {
    logic                    valid;
    logic [WALK_ID_BITS-1:0] id;
    rob_tag_t                rob;
    logic [VPN_BITS-1:0]     vpn;
  } sta_wait_t;

  // A page fault, or else an access fault
  typedef struct packed {
    logic                    valid;
    logic [WALK_ID_BITS-1:0] id;
    logic                    page_fault;
  } walk_fault_t;

  function automatic logic vpn_match(logic [VPN_BITS-1:0] a, logic [VPN_BITS-1:0] b, logic super1,
                                     logic super2);
    return (a[26:18] == b[26:18]) && (super2 || a[17:9] == b[17:9]) && (super1 || a[8:0] == b[8:0]);
  endfunction

  entry_t [DTLB_ENTRIES-1:0] entry_q;
  slot_t  [PTW_WALKS-1:0]    slot_q;

  logic translate;

  assign translate = (satp_q.mode == MODE_SV39) && (priv_q != PRIV_M);

  // ===========================================================================
  // Lookup
  // ===========================================================================
  logic      [PORTS-1:0]                   need_walk;
  logic      [PORTS-1:0]                   slot_hit;
  logic      [PORTS-1:0][WALK_ID_BITS-1:0] slot_hit_id;
  logic      [PORTS-1:0][    VPN_BITS-1:0] req_vpn;
  logic      [PORTS-1:0]                   req_store;
  dtlb_rsp_t [PORTS-1:0]                   rsp_base;
  logic      [PORTS-1:0]                   held_fault;
  sta_wait_t                               sta_wait_q;
  walk_fault_t                             walk_fault_q;

  for (genvar p = 0; p < PORTS; p++) begin : g_lookup
    logic   [DTLB_ENTRIES-1:0] hit_vec;
    entry_t                    sel;
    logic                      canonical;
    logic                      bare_ok;
    logic                      permitted;
    logic                      ad_ok;
    logic                      oldest;
    logic   [    PPN_BITS-1:0] ppn;

    assign req_vpn[p] = req_i[p].vaddr[VA_BITS-1:PAGE_BITS];
    assign req_store[p] = req_i[p].access != ACCESS_LOAD;
    assign canonical    = req_i[p].vaddr[XLEN-1:VA_BITS-1] == {(XLEN - VA_BITS + 1) {req_i[p].vaddr[VA_BITS-1]}};
    assign bare_ok = req_i[p].vaddr[XLEN-1:PA_BITS] == '0;
    assign oldest = req_i[p].rob == commit_ptr_i;

    // One compare per entry, one-hot OR of the hit entry
    for (genvar e = 0; e < DTLB_ENTRIES; e++) begin : g_cam
      assign hit_vec[e] = entry_q[e].valid
          && (entry_q[e].is_global || entry_q[e].asid == satp_q.asid)
          && vpn_match(
          entry_q[e].vpn, req_vpn[p], entry_q[e].super1, entry_q[e].super2
      );
    end

    always_comb begin
      sel = '0;
      for (int e = 0; e < DTLB_ENTRIES; e++) begin
        sel = sel | (hit_vec[e] ? entry_q[e] : '0);
      end
    end

    always_comb begin
      ppn = sel.ppn;
      if (sel.super2) ppn[17:9] = req_vpn[p][17:9];
      if (sel.super1) ppn[8:0] = req_vpn[p][8:0];
    end

    // Privilege, MXR and SUM
    always_comb begin
      if (req_store[p]) permitted = sel.w;
      else permitted = sel.r || (mxr_q && sel.x);
      if (priv_q == PRIV_U && !sel.u) permitted = 1'b0;
      if (priv_q == PRIV_S && sel.u && !sum_q) permitted = 1'b0;
    end

    assign ad_ok = sel.a && (!req_store[p] || sel.d);

    // A store held in S1 on a walk that just answered with a fault takes it
    // here, because the fault is not kept in an entry.
    if (p == STA_PORT) begin : g_held
      assign held_fault[p] = sta_wait_q.valid && walk_fault_q.valid
          && sta_wait_q.id == walk_fault_q.id && sta_wait_q.rob == req_i[p].rob
          && sta_wait_q.vpn == req_vpn[p];
    end else begin : g_not_held
      assign held_fault[p] = 1'b0;
    end

    // Walk slot already fetching this page
    always_comb begin
      slot_hit[p]    = 1'b0;
      slot_hit_id[p] = '0;
      for (int s = PTW_WALKS - 1; s >= 0; s--) begin
        if (slot_q[s].state != SLOT_FREE && slot_q[s].vpn == req_vpn[p]
            && slot_q[s].asid == satp_q.asid) begin
          slot_hit[p]    = 1'b1;
          slot_hit_id[p] = WALK_ID_BITS'(s);
        end
      end
    end

    // A store that is not the oldest op and finds D clear is translated but
    // flagged. The SQ holds its completion and re-issues it once it is the
    // oldest op, and that lookup walks with the store type.
    always_comb begin
      rsp_base[p]  = '0;
      need_walk[p] = 1'b0;
      if (!translate) begin
        rsp_base[p].hit          = bare_ok;
        rsp_base[p].access_fault = !bare_ok;
        rsp_base[p].ppn          = req_i[p].vaddr[PA_BITS-1:PAGE_BITS];
      end else if (!canonical) begin
        rsp_base[p].page_fault = 1'b1;
      end else if (held_fault[p]) begin
        rsp_base[p].page_fault   = walk_fault_q.page_fault;
        rsp_base[p].access_fault = !walk_fault_q.page_fault;
      end else if (hit_vec != '0 && !permitted) begin
        rsp_base[p].page_fault = 1'b1;
      end else if (hit_vec != '0 && ad_ok) begin
        rsp_base[p].hit = 1'b1;
        rsp_base[p].ppn = ppn;
      end else if (hit_vec != '0 && sel.a && req_store[p] && !oldest) begin
        rsp_base[p].hit        = 1'b1;
        rsp_base[p].ppn        = ppn;
        rsp_base[p].dirty_wait = 1'b1;
      end else begin
        rsp_base[p].miss = 1'b1;
        need_walk[p]     = req_i[p].valid;
      end
    end

    `TNL_ASSERT_ONEHOT0(cam_onehot, hit_vec & {DTLB_ENTRIES{req_i[p].valid}})
  end

  // ===========================================================================
  // Walk slot allocation
  // ===========================================================================
  // The k-th port that needs a new walk takes the k-th free slot. Ports
  // missing on the same page in one cycle share the first one's walk.
  logic [PTW_WALKS-1:0]                   alloc_valid;
  logic [PTW_WALKS-1:0][       PORTS-1:0] alloc_port;
  logic [    PORTS-1:0][WALK_ID_BITS-1:0] port_walk_id;
  logic [    PORTS-1:0]                   port_no_slot;

  always_comb begin
    logic        [              PORTS-1:0]                          joins;
    int unsigned                                                    join_port  [PORTS];
    logic        [          PTW_WALKS-1:0][$clog2(PTW_WALKS+1)-1:0] free_rank;
    logic        [$clog2(PTW_WALKS+1)-1:0]                          free_count;
    logic        [    $clog2(PORTS+1)-1:0]                          new_count;
    logic        [              PORTS-1:0]                          granted;

    alloc_valid  = '0;
    alloc_port   = '0;
    port_walk_id = slot_hit_id;
    port_no_slot = '0;
    joins        = '0;
    for (int p = 0; p < PORTS; p++) join_port[p] = 0;
    granted    = '0;

    free_count = '0;
    for (int s = 0; s < PTW_WALKS; s++) begin
      free_rank[s] = free_count;
      if (slot_q[s].state == SLOT_FREE) free_count = free_count + 1'b1;
    end

    new_count = '0;
    for (int p = 0; p < PORTS; p++) begin
      if (need_walk[p] && !slot_hit[p]) begin
        for (int q = p - 1; q >= 0; q--) begin
          if (need_walk[q] && !slot_hit[q] && !joins[q] && req_vpn[q] == req_vpn[p]) begin
            joins[p]     = 1'b1;
            join_port[p] = q;
          end
        end
        if (joins[p]) begin
          granted[p]      = granted[join_port[p]];
          port_walk_id[p] = port_walk_id[join_port[p]];
          port_no_slot[p] = !granted[p];
        end else begin
          for (int s = 0; s < PTW_WALKS; s++) begin
            // Compared at full width, because a narrower count wraps with
            // more ports than walk slots
            if (slot_q[s].state == SLOT_FREE && 32'(free_rank[s]) == 32'(new_count)) begin
              granted[p]      = 1'b1;
              port_walk_id[p] = WALK_ID_BITS'(s);
              alloc_valid[s]  = 1'b1;
              alloc_port[s]   = PORTS'(1) << p;
            end
          end
          port_no_slot[p] = !granted[p];
          new_count       = new_count + 1'b1;
        end
      end
    end
  end


  for (genvar p = 0; p < PORTS; p++) begin : g_rsp
    always_comb begin
      rsp_o[p] = rsp_base[p];
      if (rsp_base[p].miss) begin
        rsp_o[p].walk_id = port_walk_id[p];
        rsp_o[p].no_slot = need_walk[p] ? port_no_slot[p] : 1'b1;
      end
    end
  end

  // ===========================================================================
  // Walk requests
  // ===========================================================================
  logic                         req_valid_q;
  walk_req_t                    req_q;
  logic                         req_load;
  logic      [WALK_ID_BITS-1:0] req_slot;
  logic                         rsp_valid_q;
  walk_rsp_t                    rsp_q;
  logic                         sfence_exec;
  logic      [   PTW_WALKS-1:0] slot_killed;
  logic                         req_free;
  logic                         first_pending;
  logic      [WALK_ID_BITS-1:0] first_slot;
  logic                         window_wait_q;
  logic      [WALK_ID_BITS-1:0] window_slot_q;
  logic                         window_pick;
  logic                         pick_pending;
  logic      [WALK_ID_BITS-1:0] pick_slot;
  logic                         first_store;
  logic                         first_in_window;
  logic                         window_arm;
  logic                         req_next_store;
  logic                         window_end;
  logic                         nonint_q;
  rob_tag_t                     nonint_rob_q;

  assign req_free = !req_valid_q || walk_req_ready_i;

  always_comb begin
    first_pending = 1'b0;
    first_slot    = '0;
    for (int s = PTW_WALKS - 1; s >= 0; s--) begin
      if (slot_q[s].state == SLOT_PENDING) begin
        first_pending = 1'b1;
        first_slot    = WALK_ID_BITS'(s);
      end
    end
  end

  // A store-type walk leaves only inside the window of its op. The window is
  // opened while the request register is free and nothing else loads, and the
  // slot it opened for goes first in the next cycle, before any lower slot
  // that a younger miss took in the opening cycle. So the request follows one
  // cycle after nonint_o rises, and a kill or flush in that first cycle still
  // turns it into a load-type walk.
  assign window_pick     = window_wait_q && slot_q[window_slot_q].state == SLOT_PENDING;
  assign pick_pending    = window_pick || first_pending;
  assign pick_slot       = window_pick ? window_slot_q : first_slot;
  assign first_store     = pick_pending && slot_q[pick_slot].access != ACCESS_LOAD;
  assign first_in_window = nonint_q && nonint_rob_q == slot_q[pick_slot].rob;
  assign window_arm      = req_free && first_store && !first_in_window && !nonint_q
      && !slot_killed[pick_slot];
  assign req_load        = req_free && pick_pending && (!first_store || first_in_window);
  assign req_slot        = pick_slot;
  assign req_next_store  = first_store && !slot_killed[pick_slot];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q  <= 1'b1;
      req_q.vpn    <= slot_q[req_slot].vpn;
      req_q.asid   <= slot_q[req_slot].asid;
      req_q.access <= req_next_store ? slot_q[req_slot].access : ACCESS_LOAD;
      req_q.id     <= req_slot;
    end else if (walk_req_ready_i) begin
      req_valid_q <= 1'b0;
    end
  end

  assign walk_req_valid_o = req_valid_q;
  assign walk_req_o       = req_q;

  // ===========================================================================
  // Store-type walk window
  // ===========================================================================
  // The op stays non-interruptible until it commits, because the walker may
  // set D from the cycle after the request is offered.
  assign window_end = nonint_q && (rob_older(nonint_rob_q, commit_ptr_i)
      || (flush_now_i.valid && !rob_older(nonint_rob_q, flush_now_i.rob)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      nonint_q     <= 1'b0;
      nonint_rob_q <= '0;
    end else if (window_arm) begin
      nonint_q     <= 1'b1;
      nonint_rob_q <= slot_q[pick_slot].rob;
    end else if (window_end) begin
      nonint_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_wait_q <= 1'b0;
      window_slot_q <= '0;
    end else if (window_arm) begin
      window_wait_q <= 1'b1;
      window_slot_q <= pick_slot;
    end else if (req_load || window_end) begin
      window_wait_q <= 1'b0;
    end
  end

  assign nonint_o = nonint_q;

  // ===========================================================================
  // Walk slots
  // ===========================================================================
  slot_t [PTW_WALKS-1:0] slot_d;

  // A flush or kill of the op that asked for a store-type walk turns its walk
  // that has not left yet into a load-type walk, so the walker never sets D
  // for a store that will not commit. The pipes see the registered flush, so
  // a removed store can still ask in the cycle after the flush, and no walk
  // gets the store type in that cycle either.
  always_comb begin
    for (int s = 0; s < PTW_WALKS; s++) begin
      slot_killed[s] = flush_now_i.valid && !rob_older(slot_q[s].rob, flush_now_i.rob);
    end
  end

  // A walk still outstanding when satp changes may be answered from the new
  // root with the old ASID, so it is marked stale. A walk allocated in the
  // cycle of the change takes the old ASID and is stale from the start.
  always_comb begin
    slot_d = slot_q;
    for (int s = 0; s < PTW_WALKS; s++) begin
      if ((sfence_exec || satp_change) && slot_q[s].state != SLOT_FREE) begin
        slot_d[s].stale = 1'b1;
      end
      if (slot_killed[s]) begin
        slot_d[s].access = ACCESS_LOAD;
      end
      if (req_load && req_slot == WALK_ID_BITS'(s)) begin
        slot_d[s].state = SLOT_BUSY;
      end
      if (rsp_valid_q && rsp_q.id == WALK_ID_BITS'(s)) begin
        slot_d[s].state = SLOT_FREE;
      end
      if (alloc_valid[s]) begin
        slot_d[s].state  = SLOT_PENDING;
        slot_d[s].stale  = satp_change;
        slot_d[s].access = ACCESS_LOAD;
        for (int p = 0; p < PORTS; p++) begin
          if (alloc_port[s][p]) begin
            slot_d[s].vpn  = req_vpn[p];
            slot_d[s].asid = satp_q.asid;
            slot_d[s].rob  = req_i[p].rob;
            // Only the oldest uncommitted op may walk with a store type. An AMO
            // walks as a store, because the walker sets D for both alike.
            if (req_store[p] && req_i[p].rob == commit_ptr_i && !flush_now_i.valid
                && !flush_i.valid) begin
              slot_d[s].access = ACCESS_STORE;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_q <= '0;
    end else begin
      slot_q <= slot_d;
    end
  end

  // ===========================================================================
  // Walk responses and fill
  // ===========================================================================
  entry_t                    fill_entry;
  logic                      fill_valid;
  logic   [DTLB_ENTRIES-1:0] overlap;
  logic   [  ENTRY_BITS-1:0] victim;
  logic                      victim_from_pointer;
  logic   [  ENTRY_BITS-1:0] pointer_q;
  slot_t                     rsp_slot;
  logic                      rsp_fault;
  logic                      rsp_live;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
      rsp_q       <= '0;
    end else begin
      rsp_valid_q <= walk_rsp_valid_i;
      if (walk_rsp_valid_i) begin
        rsp_q <= walk_rsp_i;
      end
    end
  end

  assign rsp_slot = slot_q[rsp_q.id];

  assign rsp_fault = rsp_q.page_fault || rsp_q.access_fault;
  assign rsp_live  = rsp_valid_q && !rsp_slot.stale && !sfence_exec;

  always_comb begin
    fill_entry           = '0;
    fill_entry.valid     = 1'b1;
    fill_entry.vpn       = rsp_slot.vpn;
    fill_entry.asid      = rsp_slot.asid;
    fill_entry.is_global = rsp_q.g;
    fill_entry.super1    = rsp_q.level != 2'd0;
    fill_entry.super2    = rsp_q.level == 2'd2;
    fill_entry.ppn       = rsp_q.ppn;
    fill_entry.r         = rsp_q.r;
    fill_entry.w         = rsp_q.w;
    fill_entry.x         = rsp_q.x;
    fill_entry.u         = rsp_q.u;
    fill_entry.a         = rsp_q.a;
    fill_entry.d         = rsp_q.d;
  end

  assign fill_valid = rsp_live && !rsp_fault;

  // ===========================================================================
  // Faulting walks
  // ===========================================================================
  // A fault is handed to the ops that waited on the walk and is not kept.
  // Loads take it from the done event, which reaches the LQ after every load
  // that joined the walk has written its wait, and before any load that
  // joined a later walk of the same ID has. The store-address pipe takes it
  // in the cycle after the response, from the miss it reported in the cycle
  // of the response.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_fault_q <= '0;
      sta_wait_q   <= '0;
    end else begin
      walk_fault_q.valid        <= rsp_live && rsp_fault;
      walk_fault_q.id           <= rsp_q.id;
      walk_fault_q.page_fault   <= rsp_q.page_fault;
      sta_wait_q.valid          <= need_walk[STA_PORT] && !port_no_slot[STA_PORT];
      sta_wait_q.id             <= port_walk_id[STA_PORT];
      sta_wait_q.rob            <= req_i[STA_PORT].rob;
      sta_wait_q.vpn            <= req_vpn[STA_PORT];
    end
  end

  // An older entry for the same page is replaced in place, so a lookup never
  // hits two entries.
  for (genvar e = 0; e < DTLB_ENTRIES; e++) begin : g_overlap
    assign overlap[e] = entry_q[e].valid
        && (entry_q[e].is_global || fill_entry.is_global || entry_q[e].asid == fill_entry.asid)
        && vpn_match(
        entry_q[e].vpn,
        fill_entry.vpn,
        entry_q[e].super1 || fill_entry.super1,
        entry_q[e].super2 || fill_entry.super2
    );
  end

  always_comb begin
    victim              = pointer_q;
    victim_from_pointer = 1'b1;
    for (int e = DTLB_ENTRIES - 1; e >= 0; e--) begin
      if (!entry_q[e].valid) begin
        victim              = ENTRY_BITS'(e);
        victim_from_pointer = 1'b0;
      end
    end
    for (int e = DTLB_ENTRIES - 1; e >= 0; e--) begin
      if (overlap[e]) begin
        victim              = ENTRY_BITS'(e);
        victim_from_pointer = 1'b0;
      end
    end
  end

  // ===========================================================================
  // sfence.vma
  // ===========================================================================
  logic                   sfence_ready_q;
  logic                   sfence_wait_q;
  logic                   walk_sfence_valid_q;
  sfence_t                walk_sfence_q;
  logic    [VPN_BITS-1:0] sfence_vpn;

  // The SQ marks a store committed one cycle after the commit pointer passes
  // it, so drained is only read from the second cycle of a request on.
  assign sfence_exec = sfence_valid_i && sfence_wait_q && sb_empty_i && sq_committed_empty_i;
  assign sfence_vpn  = sfence_i.vaddr[VA_BITS-1:PAGE_BITS];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sfence_ready_q      <= 1'b0;
      sfence_wait_q       <= 1'b0;
      walk_sfence_valid_q <= 1'b0;
      walk_sfence_q       <= '0;
    end else begin
      sfence_ready_q      <= sfence_exec;
      sfence_wait_q       <= sfence_valid_i && !sfence_ready_q && !sfence_exec;
      walk_sfence_valid_q <= sfence_exec;
      if (sfence_exec) begin
        walk_sfence_q <= sfence_i;
      end
    end
  end

  assign sfence_ready_o      = sfence_ready_q;
  assign sfence_wait_o       = sfence_wait_q;
  assign walk_sfence_valid_o = walk_sfence_valid_q;
  assign walk_sfence_o       = walk_sfence_q;

  // ===========================================================================
  // Entries
  // ===========================================================================
  entry_t [DTLB_ENTRIES-1:0] entry_d;

  always_comb begin
    entry_d = entry_q;
    for (int e = 0; e < DTLB_ENTRIES; e++) begin
      if (sfence_exec && (!sfence_i.vaddr_valid || vpn_match(
              entry_q[e].vpn, sfence_vpn, entry_q[e].super1, entry_q[e].super2
          )) && (!sfence_i.asid_valid ||
                 (entry_q[e].asid == sfence_i.asid && !entry_q[e].is_global))) begin
        entry_d[e].valid = 1'b0;
      end
      if (fill_valid && overlap[e]) begin
        entry_d[e].valid = 1'b0;
      end
      if (fill_valid && victim == ENTRY_BITS'(e)) begin
        entry_d[e] = fill_entry;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q   <= '0;
      pointer_q <= '0;
    end else begin
      entry_q <= entry_d;
      if (fill_valid && victim_from_pointer) begin
        pointer_q <= (pointer_q == ENTRY_BITS'(DTLB_ENTRIES - 1)) ? '0 : pointer_q + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Walk completion
  // ===========================================================================
  walk_done_t [DONE_DELAY-1:0] done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_q <= '0;
    end else begin
      done_q[0].valid        <= rsp_valid_q;
      done_q[0].id           <= rsp_q.id;
      done_q[0].page_fault   <= rsp_live && rsp_q.page_fault;
      done_q[0].access_fault <= rsp_live && rsp_q.access_fault && !rsp_q.page_fault;
      for (int i = 1; i < DONE_DELAY; i++) begin
        done_q[i] <= done_q[i-1];
      end
    end
  end

  assign walk_done_o      = done_q[DONE_DELAY-1];
  assign walk_slot_free_o = done_q[DONE_DELAY-1].valid;

  // ===========================================================================
  // PMP and PMA
  // ===========================================================================
  for (genvar p = 0; p < PORTS; p++) begin : g_pmp
    tnl_pmp #(
        .PMP_ENTRIES(PMP_ENTRIES),
        .PMA_REGIONS(PMA_REGIONS)
    ) u_pmp (
        .clk_i     (clk_i),
        .rst_ni    (rst_ni),
        .priv_i    (priv_q),
        .pmp_cfg_i (pmp_cfg_q),
        .pmp_addr_i(pmp_addr_q),
        .pma_i     (pma_q),
        .req_i     (pmp_req_i[p]),
        .rsp_o     (pmp_rsp_o[p])
    );
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TNL_ASSERT_HANDSHAKE(walk_req_stable, walk_req_valid_o, walk_req_ready_i, walk_req_o)
  `TNL_ASSERT(
      walk_rsp_for_busy_slot,
      walk_rsp_valid_i |-> 32'(walk_rsp_i.id) < PTW_WALKS && slot_q[walk_rsp_i.id].state == SLOT_BUSY && !(req_valid_q && req_q.id == walk_rsp_i.id))
  `TNL_ASSERT(sfence_ready_pulse, sfence_ready_o |=> !sfence_ready_o)
  `TNL_ASSERT(store_walk_in_window, req_load && req_next_store |-> nonint_q)
  `TNL_ASSERT(store_walk_offered_in_window,
              walk_req_valid_o && walk_req_o.access != ACCESS_LOAD |-> $past(nonint_q))
  `TNL_ASSERT(window_opens_free, window_arm |=> !req_valid_q)
  `TNL_ASSERT(window_slot_first, window_arm |=> req_load && req_slot == $past(pick_slot))
  `TNL_ASSERT(fault_not_kept, fill_valid |-> !rsp_fault)
  `TNL_ASSERT_KNOWN(walk_req_valid_known, walk_req_valid_o)

  logic unused_state;
  assign unused_state = ^{rsp_slot.state, rsp_slot.access, rsp_slot.rob, flush_i.rob};

endmodule
// verilator lint_on SYNCASYNCNET
