// =============================================================================
// tnl_mshr.sv : miss status holding registers and L2 channels
// =============================================================================

module tnl_mshr
  import tnl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
    parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
    parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff as well as the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Load misses
    input  miss_req_t [LOAD_PIPES-1:0] miss_req_i,
    output miss_rsp_t [LOAD_PIPES-1:0] miss_rsp_o,

    // Store-buffer ownership
    input  own_req_t own_req_i,
    output logic     own_req_ready_o,
    output own_rsp_t own_rsp_o,

    // Wake waiting loads
    output mshr_wake_t wake_o,
    output logic       release_o,

    // Data cache coherence side
    output coh_req_t coh_req_o,
    input  logic     coh_ready_i,
    input  coh_rsp_t coh_rsp_i,
    output dc_fill_t fill_o,

    // L2 channels
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output l2_req_t l2_req_o,
    output logic    l2_rsp_valid_o,
    input  logic    l2_rsp_ready_i,
    output l2_rsp_t l2_rsp_o,
    input  logic    l2_snp_valid_i,
    output logic    l2_snp_ready_o,
    input  l2_snp_t l2_snp_i,
    input  logic    l2_gnt_valid_i,
    output logic    l2_gnt_ready_o,
    input  l2_gnt_t l2_gnt_i,

    // Imprecise errors
    output bus_error_t bus_error_o
);

  `include "tnl_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ID_W = $clog2(MSHR_ENTRIES);
  localparam int unsigned WBB_W = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1;
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned SB_W = $clog2(SB_ENTRIES);
  localparam int unsigned REQUESTERS = LOAD_PIPES + 1;  // own request first, then pipes
  localparam int unsigned SNOOP_DEPTH = 2;
  localparam int unsigned HOLD_CYCLES = 8;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned IN_PAGE_BITS = PAGE_BITS - LINE_OFF_BITS;

  // ===========================================================================
  // Entry state
  // ===========================================================================
  typedef enum logic [3:0] {
    PHASE_PROBE        = 4'd0,
    PHASE_PROBE_BUSY   = 4'd1,
    PHASE_VICTIM       = 4'd2,
    PHASE_VICTIM_BUSY  = 4'd3,
    PHASE_REQUEST      = 4'd4,
    PHASE_GRANT        = 4'd5,
    PHASE_INSTALL      = 4'd6,
    PHASE_INSTALL_BUSY = 4'd7,
    PHASE_DONE         = 4'd8
  } phase_e;

  typedef enum logic [1:0] {
    VICTIM_NONE      = 2'd0,
    VICTIM_WRITEBACK = 2'd1,
    VICTIM_EVICT     = 2'd2,
    VICTIM_SENT      = 2'd3
  } victim_e;

  typedef struct packed {
    logic                      valid;
    phase_e                    phase;
    l2_req_op_e                op;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      way_valid;     // way is reserved by this entry
    logic [WAY_BITS-1:0]       way;
    mesi_e                     state;
    logic                      error;
    logic                      no_data;       // Grant: set the state only
    logic                      ack_pending;
    logic                      wake_pending;
    logic                      follow;        // request again with op after ack and wake
    logic                      own_ready;
    logic                      own_error;
    logic [SB_ENTRIES-1:0]     owners;
    victim_e                   victim;
    logic [LINE_ADDR_BITS-1:0] victim_line;
    logic [WBB_W-1:0]          victim_wbb;
    logic                      blocked;       // line is the victim of blocker until its WbAck
    logic [ID_W-1:0]           blocker;
  } entry_t;

  typedef enum logic [1:0] {
    INTAKE_NONE  = 2'd0,
    INTAKE_ALLOC = 2'd1,
    INTAKE_MERGE = 2'd2
  } intake_e;

  entry_t [MSHR_ENTRIES-1:0] entry_q;
  entry_t [MSHR_ENTRIES-1:0] entry_d;
  logic                      active_q;

  // Only the set index of the line is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Entry views
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] entry_valid;
  logic [MSHR_ENTRIES-1:0] merge_ok;
  logic [MSHR_ENTRIES-1:0] line_locked;
  logic [MSHR_ENTRIES-1:0] free_ready;
  logic [ DCACHE_SETS-1:0] set_busy;
  logic [          ID_W:0] free_count;

  always_comb begin
    set_busy   = '0;
    free_count = '0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      entry_valid[i] = entry_q[i].valid;
      merge_ok[i]    = entry_q[i].valid && (entry_q[i].phase != PHASE_INSTALL_BUSY) &&
                       (entry_q[i].phase != PHASE_DONE);
      line_locked[i] = entry_q[i].valid &&
                       ((entry_q[i].phase == PHASE_PROBE_BUSY) ||
                        (entry_q[i].phase == PHASE_INSTALL_BUSY) ||
                        ((entry_q[i].phase == PHASE_DONE) &&
                         (entry_q[i].wake_pending || entry_q[i].own_ready)));
      free_ready[i]  = entry_q[i].valid && (entry_q[i].phase == PHASE_DONE) &&
                       !entry_q[i].ack_pending && !entry_q[i].wake_pending &&
                       !entry_q[i].follow && !entry_q[i].own_ready &&
                       (entry_q[i].victim == VICTIM_NONE);
      if (!entry_q[i].valid) begin
        free_count = free_count + 1'b1;
      end

      // A probe or victim choice in flight hides a way not yet reserved
      if (entry_q[i].valid && ((entry_q[i].phase == PHASE_PROBE_BUSY) ||
                               (entry_q[i].phase == PHASE_VICTIM_BUSY))) begin
        set_busy[set_of(entry_q[i].line)] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Post-fill hold
  // ===========================================================================
  // A filled line shifts through HOLD_CYCLES stages. Snoops to it wait, misses
  // to it replay, and its way is kept out of victim choice.
  logic [HOLD_CYCLES-1:0]                     hold_valid_q;
  logic [HOLD_CYCLES-1:0][LINE_ADDR_BITS-1:0] hold_line_q;
  logic [HOLD_CYCLES-1:0][      WAY_BITS-1:0] hold_way_q;
  logic                                       hold_push;

  function automatic logic hold_hit(logic [HOLD_CYCLES-1:0] valid,
                                    logic [HOLD_CYCLES-1:0][LINE_ADDR_BITS-1:0] lines,
                                    logic [LINE_ADDR_BITS-1:0] line);
    logic hit;
    hit = 1'b0;
    for (int unsigned i = 0; i < HOLD_CYCLES; i++) begin
      hit |= valid[i] && (lines[i] == line);
    end
    return hit;
  endfunction

  // ===========================================================================
  // Coherence responses
  // ===========================================================================
  logic                      rsp_mshr;
  logic [          ID_W-1:0] rsp_id;
  logic                      victim_now;
  logic [LINE_ADDR_BITS-1:0] victim_now_line;

  assign rsp_mshr        = coh_rsp_i.valid && (coh_rsp_i.op != COH_SNP_SHARED) &&
                           (coh_rsp_i.op != COH_SNP_INVAL);
  assign rsp_id = coh_rsp_i.id[ID_W-1:0];
  assign victim_now      = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) && !coh_rsp_i.retry &&
                           (coh_rsp_i.state != MESI_I);
  assign victim_now_line = {coh_rsp_i.tag, entry_q[rsp_id].line[IN_PAGE_BITS-1:0]};

  // ===========================================================================
  // L2 grant decode
  // ===========================================================================
  logic            gnt_ready_q;
  logic            gnt_fire;
  logic [ID_W-1:0] gnt_id;
  logic            wback_now;

  assign l2_gnt_ready_o = gnt_ready_q;
  assign gnt_fire       = l2_gnt_valid_i && gnt_ready_q;
  assign gnt_id         = l2_gnt_i.id[ID_W-1:0];
  assign wback_now      = gnt_fire && (l2_gnt_i.op == GNT_WB_ACK);

  // ===========================================================================
  // Request intake
  // ===========================================================================
  // Requester 0 is the registered ownership request, requesters 1 and up are
  // the load pipes in S3. Earlier requesters allocate first, and a later one
  // to the same line joins their outcome.
  own_req_t                                          own_q;
  logic                                              own_consume;
  logic                                              load_full;
  logic                                              load_alloc;

  logic         [REQUESTERS-1:0]                     intake_valid;
  logic         [REQUESTERS-1:0][LINE_ADDR_BITS-1:0] intake_line;
  logic         [REQUESTERS-1:0][               1:0] intake_need;
  miss_status_e [REQUESTERS-1:0]                     intake_status;
  logic         [REQUESTERS-1:0][          ID_W-1:0] intake_id;
  intake_e      [REQUESTERS-1:0]                     intake_kind;
  logic         [REQUESTERS-1:0]                     intake_victim_hit;
  logic         [      ID_W-1:0]                     own_blocker;

  // After a FULL answer a freed MSHR is left to the loads, which replay only
  // some cycles after release_o. An ownership request that has waited
  // OWN_PATIENCE cycles may take the reserved MSHR, because every MSHR
  // completes without help from the store buffer.
  localparam int unsigned OWN_PATIENCE = 32;
  localparam int unsigned WAIT_W = $clog2(OWN_PATIENCE + 1);

  logic              full_seen_q;
  logic [WAIT_W-1:0] own_wait_q;
  logic              own_urgent;
  logic [       1:0] own_need;

  assign own_urgent = own_q.head || (own_wait_q == WAIT_W'(OWN_PATIENCE));
  assign own_need   = own_urgent ? 2'd1 : (full_seen_q ? 2'd3 : 2'd2);

  always_comb begin
    intake_valid[0] = own_q.valid;
    intake_line[0]  = own_q.line;
    intake_need[0]  = own_need;
    for (int unsigned p = 0; p < LOAD_PIPES; p++) begin
      intake_valid[p+1] = miss_req_i[p].valid;
      intake_line[p+1]  = miss_req_i[p].line;
      intake_need[p+1]  = 2'd2;
    end
  end

  always_comb begin
    logic [        MSHR_ENTRIES-1:0] avail;
    logic [                  ID_W:0] free_left;
    logic [          REQUESTERS-1:0] took_set;
    logic                            hit;
    logic [                ID_W-1:0] hit_id;
    logic                            held;
    logic                            same;
    logic [$clog2(REQUESTERS+1)-1:0] same_index;
    logic                            set_taken;
    logic                            found;

    avail      = ~entry_valid;
    free_left  = free_count;
    took_set   = '0;
    hit        = 1'b0;
    hit_id     = '0;
    held       = 1'b0;
    same       = 1'b0;
    same_index = '0;
    set_taken  = 1'b0;
    found      = 1'b0;

    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      intake_status[r]     = MISS_RETRY;
      intake_id[r]         = '0;
      intake_kind[r]       = INTAKE_NONE;
      intake_victim_hit[r] = 1'b0;

      hit                  = 1'b0;
      hit_id               = '0;
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        if (entry_q[i].valid && entry_q[i].line == intake_line[r]) begin
          hit    = 1'b1;
          hit_id = ID_W'(i);
        end
        if (entry_q[i].valid && entry_q[i].victim != VICTIM_NONE &&
            entry_q[i].victim_line == intake_line[r] &&
            !(wback_now && gnt_id == ID_W'(i))) begin
          intake_victim_hit[r] = 1'b1;
        end
      end
      if (victim_now && victim_now_line == intake_line[r]) begin
        intake_victim_hit[r] = 1'b1;
      end
      held       = hold_hit(hold_valid_q, hold_line_q, intake_line[r]);

      same       = 1'b0;
      same_index = '0;
      set_taken  = 1'b0;
      for (int unsigned q = 0; q < r; q++) begin
        if (intake_valid[q] && intake_line[q] == intake_line[r] && !same) begin
          same       = 1'b1;
          same_index = ($clog2(REQUESTERS + 1))'(q);
        end
        if (took_set[q] && set_of(intake_line[q]) == set_of(intake_line[r])) begin
          set_taken = 1'b1;
        end
      end

      if (intake_valid[r]) begin
        if (same) begin
          if (intake_kind[same_index] != INTAKE_NONE) begin
            intake_status[r] = MISS_WAIT;
            intake_id[r]     = intake_id[same_index];
          end
        end else if (hit) begin
          if (merge_ok[hit_id]) begin
            intake_status[r] = MISS_WAIT;
            intake_id[r]     = hit_id;
            intake_kind[r]   = INTAKE_MERGE;
          end
        end else if (r != 0 && (intake_victim_hit[r] || held)) begin
          intake_status[r] = MISS_RETRY;
        end else if (set_taken) begin
          intake_status[r] = MISS_RETRY;
        end else if (free_left < (ID_W + 1)'(intake_need[r])) begin
          intake_status[r] = MISS_FULL;
        end else begin
          found = 1'b0;
          for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
            if (avail[i] && !found) begin
              found        = 1'b1;
              intake_id[r] = ID_W'(i);
            end
          end
          avail[intake_id[r]] = 1'b0;
          free_left           = free_left - 1'b1;
          took_set[r]         = 1'b1;
          intake_status[r]    = MISS_WAIT;
          intake_kind[r]      = INTAKE_ALLOC;
        end
      end
    end
  end

  always_comb begin
    own_blocker = '0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (entry_q[i].valid && entry_q[i].victim != VICTIM_NONE &&
          entry_q[i].victim_line == own_q.line) begin
        own_blocker = ID_W'(i);
      end
    end
    if (victim_now && victim_now_line == own_q.line) begin
      own_blocker = rsp_id;
    end
  end

  always_comb begin
    for (int unsigned p = 0; p < LOAD_PIPES; p++) begin
      miss_rsp_o[p].status = intake_status[p+1];
      miss_rsp_o[p].id     = MSHR_ID_BITS'(intake_id[p+1]);
    end
  end

  // Ownership request register
  assign own_req_ready_o = active_q && !own_q.valid;
  assign own_consume     = own_q.valid && (intake_kind[0] != INTAKE_NONE);

  always_comb begin
    load_full  = 1'b0;
    load_alloc = 1'b0;
    for (int unsigned r = 1; r < REQUESTERS; r++) begin
      load_full |= intake_valid[r] && (intake_status[r] == MISS_FULL);
      load_alloc |= intake_kind[r] == INTAKE_ALLOC;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      own_q       <= '0;
      active_q    <= 1'b0;
      full_seen_q <= 1'b0;
      own_wait_q  <= '0;
    end else begin
      active_q    <= 1'b1;
      full_seen_q <= (full_seen_q || load_full) && !load_alloc;
      if (!own_q.valid || own_consume) begin
        own_wait_q <= '0;
      end else if (own_wait_q != WAIT_W'(OWN_PATIENCE)) begin
        own_wait_q <= own_wait_q + 1'b1;
      end
      if (own_req_i.valid && own_req_ready_o) begin
        own_q <= own_req_i;
      end else if (own_consume) begin
        own_q.valid <= 1'b0;
      end
    end
  end

  // ===========================================================================
  // Snoop engine
  // ===========================================================================
  logic    [   SNOOP_DEPTH-1:0]                     snoop_queue_valid;
  logic    [   SNOOP_DEPTH-1:0][LINE_ADDR_BITS-1:0] snoop_queue_line;
  logic                                             snoop_issue_valid;
  coh_op_e                                          snoop_issue_op;
  logic    [LINE_ADDR_BITS-1:0]                     snoop_issue_line;
  logic                                             snoop_blocked;
  logic                                             snoop_take;
  logic                                             snoop_rsp_valid;
  l2_rsp_t                                          snoop_rsp;
  logic                                             snoop_rsp_release;
  logic    [         WBB_W-1:0]                     snoop_rsp_release_index;
  logic                                             snoop_rsp_take;

  logic                                             wbb_free;
  logic    [         WBB_W-1:0]                     wbb_free_index;
  logic                                             wbb_reserve;
  logic                                             wbb_fill;
  logic                                             wbb_cancel;
  logic    [         WBB_W-1:0]                     wbb_fill_index;
  logic                                             wbb_hit;
  logic    [         WBB_W-1:0]                     wbb_hit_index;
  logic                                             wbb_claim;
  logic                                             wbb_start;
  logic    [         WBB_W-1:0]                     wbb_start_index;
  logic    [         WBB_W-1:0]                     wbb_read_index;
  logic    [     LINE_BITS-1:0]                     wbb_read_data;
  logic    [     LINE_BITS-1:0]                     wbb_hit_data;
  logic                                             wbb_release;
  logic    [         WBB_W-1:0]                     wbb_release_index;
  logic    [   WBB_ENTRIES-1:0]                     wbb_claimed;
  logic    [   WBB_ENTRIES-1:0]                     wbb_release_mask;

  always_comb begin
    snoop_blocked = hold_hit(hold_valid_q, hold_line_q, snoop_issue_line);
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      snoop_blocked |= line_locked[i] && (entry_q[i].line == snoop_issue_line);
    end
  end

  tnl_mshr_snoop #(
      .QUEUE_DEPTH(SNOOP_DEPTH),
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_snoop (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snp_valid_i        (l2_snp_valid_i),
      .snp_ready_o        (l2_snp_ready_o),
      .snp_i              (l2_snp_i),
      .queue_valid_o      (snoop_queue_valid),
      .queue_line_o       (snoop_queue_line),
      .issue_valid_o      (snoop_issue_valid),
      .issue_op_o         (snoop_issue_op),
      .issue_line_o       (snoop_issue_line),
      .issue_blocked_i    (snoop_blocked),
      .issue_take_i       (snoop_take),
      .coh_rsp_i          (coh_rsp_i),
      .wbb_hit_i          (wbb_hit),
      .wbb_index_i        (wbb_hit_index),
      .wbb_data_i         (wbb_hit_data),
      .wbb_claim_o        (wbb_claim),
      .rsp_valid_o        (snoop_rsp_valid),
      .rsp_o              (snoop_rsp),
      .rsp_release_o      (snoop_rsp_release),
      .rsp_release_index_o(snoop_rsp_release_index),
      .rsp_take_i         (snoop_rsp_take)
  );

  // Installs wait until every snoop queued or offered for their line has been
  // answered, because those snoops were ordered before the grant.
  logic [MSHR_ENTRIES-1:0] snoop_pending;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      snoop_pending[i] = l2_snp_valid_i && (l2_snp_i.line == entry_q[i].line);
      for (int unsigned k = 0; k < SNOOP_DEPTH; k++) begin
        snoop_pending[i] |= snoop_queue_valid[k] && (snoop_queue_line[k] == entry_q[i].line);
      end
    end
  end

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================
  tnl_wbb #(
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_o         (wbb_free),
      .free_index_o   (wbb_free_index),
      .reserve_i      (wbb_reserve),
      .fill_i         (wbb_fill),
      .cancel_i       (wbb_cancel),
      .fill_index_i   (wbb_fill_index),
      .fill_line_i    (victim_now_line),
      .fill_data_i    (coh_rsp_i.data),
      .search_line_i  (snoop_issue_line),
      .search_hit_o   (wbb_hit),
      .search_index_o (wbb_hit_index),
      .search_data_o  (wbb_hit_data),
      .claim_i        (wbb_claim),
      .start_i        (wbb_start),
      .start_index_i  (wbb_start_index),
      .read_index_i   (wbb_read_index),
      .read_data_o    (wbb_read_data),
      .release_i      (wbb_release),
      .release_index_i(wbb_release_index),
      .claimed_o      (wbb_claimed),
      .release_mask_o (wbb_release_mask)
  );

  // Victim response: capture a dirty line, return the reservation otherwise
  assign wbb_fill_index = entry_q[rsp_id].victim_wbb;
  assign wbb_fill       = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) && !coh_rsp_i.retry &&
                          (coh_rsp_i.state == MESI_M);
  assign wbb_cancel     = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) &&
                          (coh_rsp_i.retry || coh_rsp_i.state != MESI_M);

  // ===========================================================================
  // Coherence operation port
  // ===========================================================================
  coh_req_t                    coh_q;
  logic                        coh_load;
  logic     [MSHR_ENTRIES-1:0] coh_want;
  logic                        coh_arb_valid;
  logic     [        ID_W-1:0] coh_arb_index;
  logic     [MSHR_ENTRIES-1:0] coh_arb_grant;
  logic                        coh_mshr_take;
  logic     [MSHR_ENTRIES-1:0] coh_take;
  logic     [    MAX_WAYS-1:0] coh_exclude;

  assign coh_load = !coh_q.valid || coh_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      case (entry_q[i].phase)
        PHASE_PROBE: coh_want[i] = entry_q[i].valid;
        PHASE_VICTIM:
        coh_want[i] = entry_q[i].valid && !set_busy[set_of(entry_q[i].line)] && wbb_free;
        PHASE_INSTALL: coh_want[i] = entry_q[i].valid && !snoop_pending[i];
        default: coh_want[i] = 1'b0;
      endcase
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_coh_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (coh_want),
      .take_i (coh_mshr_take),
      .valid_o(coh_arb_valid),
      .index_o(coh_arb_index),
      .grant_o(coh_arb_grant)
  );

  // Snoops go first
  assign snoop_take    = coh_load && snoop_issue_valid;
  assign coh_mshr_take = coh_load && !snoop_issue_valid && coh_arb_valid;
  assign coh_take      = coh_mshr_take ? coh_arb_grant : '0;
  assign wbb_reserve   = coh_mshr_take && (entry_q[coh_arb_index].phase == PHASE_VICTIM);

  // Victim choice skips ways reserved in the set and ways still on hold
  always_comb begin
    logic [SET_W-1:0] set;
    set         = set_of(entry_q[coh_arb_index].line);
    coh_exclude = '0;
    for (int unsigned w = DCACHE_WAYS; w < MAX_WAYS; w++) begin
      coh_exclude[w] = 1'b1;
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (entry_q[i].valid && entry_q[i].way_valid && set_of(entry_q[i].line) == set) begin
        coh_exclude[entry_q[i].way] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < HOLD_CYCLES; k++) begin
      if (hold_valid_q[k] && set_of(hold_line_q[k]) == set) begin
        coh_exclude[hold_way_q[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q <= '0;
    end else if (coh_load) begin
      coh_q <= '0;
      if (snoop_take) begin
        coh_q.valid <= 1'b1;
        coh_q.op    <= snoop_issue_op;
        coh_q.line  <= snoop_issue_line;
      end else if (coh_mshr_take) begin
        coh_q.valid <= 1'b1;
        coh_q.id    <= MSHR_ID_BITS'(coh_arb_index);
        coh_q.line  <= entry_q[coh_arb_index].line;
        coh_q.way   <= entry_q[coh_arb_index].way;
        case (entry_q[coh_arb_index].phase)
          PHASE_PROBE: begin
            coh_q.op <= COH_PROBE;
          end
          PHASE_VICTIM: begin
            coh_q.op      <= COH_VICTIM;
            coh_q.exclude <= coh_exclude;
          end
          default: begin
            coh_q.op    <= entry_q[coh_arb_index].no_data ? COH_SET_STATE : COH_INSTALL;
            coh_q.state <= entry_q[coh_arb_index].no_data ? MESI_M : entry_q[coh_arb_index].state;
          end
        endcase
      end
    end
  end

  assign coh_req_o = coh_q;

  // ===========================================================================
  // REQ channel
  // ===========================================================================
  l2_req_t                    req_q;
  logic                       req_valid_q;
  logic                       req_load;
  logic    [MSHR_ENTRIES-1:0] req_want;
  logic                       req_arb_valid;
  logic    [        ID_W-1:0] req_arb_index;
  logic    [MSHR_ENTRIES-1:0] req_arb_grant;
  logic                       req_take_any;
  logic    [MSHR_ENTRIES-1:0] req_take;

  assign req_load = !req_valid_q || l2_req_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      req_want[i] = entry_q[i].valid && (entry_q[i].phase == PHASE_REQUEST) && !entry_q[i].blocked;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_req_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_want),
      .take_i (req_take_any),
      .valid_o(req_arb_valid),
      .index_o(req_arb_index),
      .grant_o(req_arb_grant)
  );

  assign req_take_any = req_load && req_arb_valid;
  assign req_take     = req_take_any ? req_arb_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= req_take_any;
      if (req_take_any) begin
        req_q      <= '0;
        req_q.op   <= entry_q[req_arb_index].op;
        req_q.id   <= TXN_ID_BITS'(req_arb_index);
        req_q.addr <= {entry_q[req_arb_index].line, {LINE_OFF_BITS{1'b0}}};
        req_q.size <= SIZE_8;
      end
    end
  end

  assign l2_req_valid_o = req_valid_q;
  assign l2_req_o       = req_q;

  // ===========================================================================
  // RSP channel
  // ===========================================================================
  // Priority: second WriteBack flit, snoop response, then GrantAck, WriteBack
  // or Evict of one entry in round-robin order.
  l2_rsp_t                    rsp_q;
  logic                       rsp_valid_q;
  logic                       rsp_release_q;
  logic    [       WBB_W-1:0] rsp_release_index_q;
  logic                       wb_second_q;
  logic    [       WBB_W-1:0] wb_index_q;
  l2_rsp_t                    wb_head_q;
  logic                       rsp_load;
  logic    [MSHR_ENTRIES-1:0] rsp_want;
  logic                       rsp_arb_valid;
  logic    [        ID_W-1:0] rsp_arb_index;
  logic    [MSHR_ENTRIES-1:0] rsp_arb_grant;
  logic                       rsp_mshr_take;
  logic    [MSHR_ENTRIES-1:0] ack_take;
  logic    [MSHR_ENTRIES-1:0] victim_take;
  // Only the RSP fields of the chosen entry are read
  /* verilator lint_off UNUSEDSIGNAL */
  entry_t                     rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  assign rsp_load = !rsp_valid_q || l2_rsp_ready_i;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      rsp_want[i] = entry_q[i].valid &&
                    (entry_q[i].ack_pending || (entry_q[i].victim == VICTIM_EVICT) ||
                     ((entry_q[i].victim == VICTIM_WRITEBACK) &&
                      !wbb_claimed[entry_q[i].victim_wbb]));
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_rsp_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rsp_want),
      .take_i (rsp_mshr_take),
      .valid_o(rsp_arb_valid),
      .index_o(rsp_arb_index),
      .grant_o(rsp_arb_grant)
  );

  assign rsp_entry = entry_q[rsp_arb_index];
  assign snoop_rsp_take = rsp_load && !wb_second_q && snoop_rsp_valid;
  assign rsp_mshr_take = rsp_load && !wb_second_q && !snoop_rsp_valid && rsp_arb_valid;
  assign wbb_start       = rsp_mshr_take && !rsp_entry.ack_pending &&
                           (rsp_entry.victim == VICTIM_WRITEBACK);
  assign wbb_start_index = rsp_entry.victim_wbb;
  assign wbb_read_index = wb_second_q ? wb_index_q : rsp_entry.victim_wbb;
  assign wbb_release = rsp_valid_q && l2_rsp_ready_i && rsp_release_q;
  assign wbb_release_index = rsp_release_index_q;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      ack_take[i]    = rsp_mshr_take && rsp_arb_grant[i] && entry_q[i].ack_pending;
      victim_take[i] = rsp_mshr_take && rsp_arb_grant[i] && !entry_q[i].ack_pending;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q               <= '0;
      rsp_valid_q         <= 1'b0;
      rsp_release_q       <= 1'b0;
      rsp_release_index_q <= '0;
      wb_second_q         <= 1'b0;
      wb_index_q          <= '0;
      wb_head_q           <= '0;
    end else if (rsp_load) begin
      rsp_valid_q   <= 1'b0;
      rsp_release_q <= 1'b0;
      if (wb_second_q) begin
        rsp_valid_q         <= 1'b1;
        rsp_q               <= wb_head_q;
        rsp_q.beat          <= 1'b1;
        rsp_q.last          <= 1'b1;
        rsp_q.data          <= wbb_read_data[LINE_BITS-1:BEAT_BITS];
        rsp_release_q       <= 1'b1;
        rsp_release_index_q <= wb_index_q;
        wb_second_q         <= 1'b0;
      end else if (snoop_rsp_take) begin
        rsp_valid_q         <= 1'b1;
        rsp_q               <= snoop_rsp;
        rsp_release_q       <= snoop_rsp_release;
        rsp_release_index_q <= snoop_rsp_release_index;
      end else if (rsp_mshr_take) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '0;
        rsp_q.id    <= TXN_ID_BITS'(rsp_arb_index);
        rsp_q.last  <= 1'b1;
        if (rsp_entry.ack_pending) begin
          rsp_q.op   <= RSP_GRANT_ACK;
          rsp_q.line <= rsp_entry.line;
        end else if (rsp_entry.victim == VICTIM_WRITEBACK) begin
          rsp_q.op           <= RSP_WRITEBACK;
          rsp_q.line         <= rsp_entry.victim_line;
          rsp_q.has_data     <= 1'b1;
          rsp_q.last         <= 1'b0;
          rsp_q.data         <= wbb_read_data[BEAT_BITS-1:0];
          wb_second_q        <= 1'b1;
          wb_index_q         <= rsp_entry.victim_wbb;
          wb_head_q          <= '0;
          wb_head_q.op       <= RSP_WRITEBACK;
          wb_head_q.id       <= TXN_ID_BITS'(rsp_arb_index);
          wb_head_q.line     <= rsp_entry.victim_line;
          wb_head_q.has_data <= 1'b1;
        end else begin
          rsp_q.op   <= RSP_EVICT;
          rsp_q.line <= rsp_entry.victim_line;
        end
      end
    end
  end

  assign l2_rsp_valid_o = rsp_valid_q;
  assign l2_rsp_o       = rsp_q;

  // ===========================================================================
  // Wake, ownership response, release, bus error
  // ===========================================================================
  logic       [MSHR_ENTRIES-1:0] wake_want;
  logic                          wake_arb_valid;
  logic       [        ID_W-1:0] wake_arb_index;
  logic       [MSHR_ENTRIES-1:0] wake_arb_grant;
  logic       [MSHR_ENTRIES-1:0] wake_take;
  mshr_wake_t                    wake_q;

  logic       [MSHR_ENTRIES-1:0] own_want;
  logic                          own_arb_valid;
  logic       [        ID_W-1:0] own_arb_index;
  logic       [MSHR_ENTRIES-1:0] own_arb_grant;
  logic       [  SB_ENTRIES-1:0] own_bit;
  logic       [        SB_W-1:0] own_entry;
  own_rsp_t                      own_rsp_q;

  logic                          release_q;
  bus_error_t                    bus_error_q;
  logic       [MSHR_ENTRIES-1:0] free_now;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      wake_want[i] = entry_q[i].valid && entry_q[i].wake_pending;
      own_want[i]  = entry_q[i].valid && entry_q[i].own_ready;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_wake_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wake_want),
      .take_i (1'b1),
      .valid_o(wake_arb_valid),
      .index_o(wake_arb_index),
      .grant_o(wake_arb_grant)
  );

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_own_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (own_want),
      .take_i (1'b1),
      .valid_o(own_arb_valid),
      .index_o(own_arb_index),
      .grant_o(own_arb_grant)
  );

  assign wake_take = wake_arb_valid ? wake_arb_grant : '0;
  assign hold_push = wake_arb_valid && !entry_q[wake_arb_index].error;

  // Lowest waiting store-buffer entry of the chosen MSHR
  always_comb begin
    logic found;
    found     = 1'b0;
    own_bit   = '0;
    own_entry = '0;
    for (int unsigned s = 0; s < SB_ENTRIES; s++) begin
      if (entry_q[own_arb_index].owners[s] && !found) begin
        found      = 1'b1;
        own_bit[s] = 1'b1;
        own_entry  = SB_W'(s);
      end
    end
  end

  assign free_now = free_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q       <= '0;
      own_rsp_q    <= '0;
      release_q    <= 1'b0;
      bus_error_q  <= '0;
      gnt_ready_q  <= 1'b0;
      hold_valid_q <= '0;
      hold_line_q  <= '0;
      hold_way_q   <= '0;
    end else begin
      gnt_ready_q <= 1'b1;
      release_q <= |free_now;

      wake_q <= '0;
      if (wake_arb_valid) begin
        wake_q.valid <= 1'b1;
        wake_q.id    <= MSHR_ID_BITS'(wake_arb_index);
        wake_q.error <= entry_q[wake_arb_index].error;
        wake_q.line  <= entry_q[wake_arb_index].line;
        wake_q.state <= entry_q[wake_arb_index].error ? MESI_I : entry_q[wake_arb_index].state;
        wake_q.way   <= entry_q[wake_arb_index].way;
      end

      own_rsp_q <= '0;
      if (own_arb_valid) begin
        own_rsp_q.valid <= 1'b1;
        own_rsp_q.entry <= SB_IDX_BITS'(own_entry);
        own_rsp_q.line  <= entry_q[own_arb_index].line;
        own_rsp_q.owned <= !entry_q[own_arb_index].own_error;
        own_rsp_q.way   <= entry_q[own_arb_index].way;
        own_rsp_q.error <= entry_q[own_arb_index].own_error;
      end

      bus_error_q <= '0;
      if (gnt_fire && l2_gnt_i.op == GNT_DATA && l2_gnt_i.last &&
          (l2_gnt_i.error || entry_q[gnt_id].error) && entry_q[gnt_id].op != REQ_READ_SHARED) begin
        bus_error_q.valid <= 1'b1;
        bus_error_q.addr  <= {entry_q[gnt_id].line, {LINE_OFF_BITS{1'b0}}};
      end

      hold_valid_q <= {hold_valid_q[HOLD_CYCLES-2:0], hold_push};
      hold_line_q  <= {hold_line_q[HOLD_CYCLES-2:0], entry_q[wake_arb_index].line};
      hold_way_q   <= {hold_way_q[HOLD_CYCLES-2:0], entry_q[wake_arb_index].way};
    end
  end

  assign wake_o      = wake_q;
  assign own_rsp_o   = own_rsp_q;
  assign release_o   = release_q;
  assign bus_error_o = bus_error_q;

  // ===========================================================================
  // Fill beats
  // ===========================================================================
  dc_fill_t fill_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q       <= '0;
      fill_q.valid <= gnt_fire && (l2_gnt_i.op == GNT_DATA) && !l2_gnt_i.error;
      fill_q.set   <= SET_BITS'(set_of(entry_q[gnt_id].line));
      fill_q.way   <= entry_q[gnt_id].way;
      fill_q.beat  <= l2_gnt_i.beat;
      fill_q.data  <= l2_gnt_i.data;
    end
  end

  assign fill_o = fill_q;

  // ===========================================================================
  // Entry next state
  // ===========================================================================
  always_comb begin
    entry_d = entry_q;

    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin

      // Merge of an ownership request
      if (intake_kind[0] == INTAKE_MERGE && intake_id[0] == ID_W'(i)) begin
        entry_d[i].owners[own_q.entry[SB_W-1:0]] = 1'b1;
        if (entry_q[i].phase == PHASE_VICTIM || entry_q[i].phase == PHASE_VICTIM_BUSY) begin
          entry_d[i].op = REQ_READ_UNIQUE;
        end
      end

      // Coherence operation sent
      if (coh_take[i]) begin
        case (entry_q[i].phase)
          PHASE_PROBE: entry_d[i].phase = PHASE_PROBE_BUSY;
          PHASE_VICTIM: begin
            entry_d[i].phase      = PHASE_VICTIM_BUSY;
            entry_d[i].victim_wbb = wbb_free_index;
          end
          default:     entry_d[i].phase = PHASE_INSTALL_BUSY;
        endcase
      end

      // Coherence response
      if (rsp_mshr && rsp_id == ID_W'(i)) begin
        case (entry_q[i].phase)
          PHASE_PROBE_BUSY: begin
            if (coh_rsp_i.retry) begin
              entry_d[i].phase = PHASE_PROBE;
            end else if (coh_rsp_i.hit && (coh_rsp_i.state == MESI_M ||
                                          coh_rsp_i.state == MESI_E)) begin
              entry_d[i].phase        = PHASE_DONE;
              entry_d[i].way_valid    = 1'b1;
              entry_d[i].way          = coh_rsp_i.way;
              entry_d[i].state        = coh_rsp_i.state;
              entry_d[i].wake_pending = 1'b1;
              entry_d[i].own_ready    = 1'b1;
            end else if (coh_rsp_i.hit && coh_rsp_i.state == MESI_S) begin
              entry_d[i].phase     = PHASE_REQUEST;
              entry_d[i].op        = REQ_UPGRADE;
              entry_d[i].way_valid = 1'b1;
              entry_d[i].way       = coh_rsp_i.way;
            end else begin
              entry_d[i].phase = PHASE_VICTIM;
              entry_d[i].op    = REQ_READ_UNIQUE;
            end
          end
          PHASE_VICTIM_BUSY: begin
            if (coh_rsp_i.retry) begin
              entry_d[i].phase = PHASE_VICTIM;
            end else begin
              entry_d[i].phase       = PHASE_REQUEST;
              entry_d[i].way_valid   = 1'b1;
              entry_d[i].way         = coh_rsp_i.way;
              entry_d[i].victim_line = victim_now_line;
              case (coh_rsp_i.state)
                MESI_M:         entry_d[i].victim = VICTIM_WRITEBACK;
                MESI_E, MESI_S: entry_d[i].victim = VICTIM_EVICT;
                default:        entry_d[i].victim = VICTIM_NONE;
              endcase
            end
          end
          default: begin
            if (coh_rsp_i.retry) begin
              entry_d[i].phase = PHASE_INSTALL;
            end else begin
              entry_d[i].phase        = PHASE_DONE;
              entry_d[i].ack_pending  = 1'b1;
              entry_d[i].wake_pending = 1'b1;
              if (entry_q[i].owners != '0) begin
                if (entry_q[i].state == MESI_S) begin
                  entry_d[i].follow = 1'b1;
                  entry_d[i].op     = REQ_UPGRADE;
                end else begin
                  entry_d[i].own_ready = 1'b1;
                end
              end
            end
          end
        endcase
      end

      // Another entry's victim is this line: hold the request until its WbAck
      if (victim_now && rsp_id != ID_W'(i) && entry_q[i].valid &&
          entry_q[i].line == victim_now_line) begin
        entry_d[i].blocked = 1'b1;
        entry_d[i].blocker = rsp_id;
      end
      if (wback_now && entry_q[i].blocked && entry_q[i].blocker == gnt_id) begin
        entry_d[i].blocked = 1'b0;
      end

      // Request sent
      if (req_take[i]) begin
        entry_d[i].phase = PHASE_GRANT;
      end

      // Grant
      if (gnt_fire && gnt_id == ID_W'(i)) begin
        case (l2_gnt_i.op)
          GNT_DATA: begin
            entry_d[i].error = entry_q[i].error || l2_gnt_i.error;
            entry_d[i].state = l2_gnt_i.state;
            if (l2_gnt_i.last) begin
              if (entry_d[i].error) begin
                entry_d[i].phase        = PHASE_DONE;
                entry_d[i].ack_pending  = 1'b1;
                entry_d[i].wake_pending = 1'b1;
                if (entry_q[i].op == REQ_READ_SHARED) begin
                  if (entry_d[i].owners != '0) begin
                    entry_d[i].follow = 1'b1;
                    entry_d[i].op     = REQ_READ_UNIQUE;
                  end
                end else begin
                  entry_d[i].own_ready = entry_d[i].owners != '0;
                  entry_d[i].own_error = 1'b1;
                end
              end else begin
                entry_d[i].phase   = PHASE_INSTALL;
                entry_d[i].no_data = 1'b0;
              end
            end
          end
          GNT_GRANT: begin
            entry_d[i].phase   = PHASE_INSTALL;
            entry_d[i].no_data = 1'b1;
            entry_d[i].state   = MESI_M;
          end
          GNT_WB_ACK: begin
            entry_d[i].victim = VICTIM_NONE;
          end
          default: ;
        endcase
      end

      // RSP messages
      if (ack_take[i]) begin
        entry_d[i].ack_pending = 1'b0;
      end
      if (victim_take[i]) begin
        entry_d[i].victim = VICTIM_SENT;
      end

      // A snoop took the write-back data: the line leaves as an Evict
      if (entry_q[i].victim == VICTIM_WRITEBACK && wbb_release_mask[entry_q[i].victim_wbb] &&
          wbb_claimed[entry_q[i].victim_wbb]) begin
        entry_d[i].victim = VICTIM_EVICT;
      end

      // Wake and ownership response sent
      if (wake_take[i]) begin
        entry_d[i].wake_pending = 1'b0;
      end
      if (own_arb_valid && own_arb_grant[i]) begin
        entry_d[i].owners = entry_q[i].owners & ~own_bit;
        if ((entry_q[i].owners & ~own_bit) == '0) begin
          entry_d[i].own_ready = 1'b0;
          entry_d[i].own_error = 1'b0;
        end
      end

      // Further request after the grant was acknowledged
      if (entry_q[i].valid && entry_q[i].phase == PHASE_DONE && entry_q[i].follow &&
          !entry_q[i].ack_pending && !entry_q[i].wake_pending) begin
        entry_d[i].phase  = PHASE_REQUEST;
        entry_d[i].follow = 1'b0;
        entry_d[i].error  = 1'b0;
      end

      if (free_now[i]) begin
        entry_d[i] = '0;
      end

      // Allocation
      if (entry_q[i].valid == 1'b0) begin
        for (int unsigned r = 0; r < REQUESTERS; r++) begin
          if (intake_kind[r] == INTAKE_ALLOC && intake_id[r] == ID_W'(i)) begin
            entry_d[i]       = '0;
            entry_d[i].valid = 1'b1;
            entry_d[i].line  = intake_line[r];
            if (r == 0) begin
              entry_d[i].phase                         = PHASE_PROBE;
              entry_d[i].op                            = REQ_READ_UNIQUE;
              entry_d[i].owners[own_q.entry[SB_W-1:0]] = 1'b1;
              entry_d[i].blocked                       = intake_victim_hit[0];
              entry_d[i].blocker                       = own_blocker;
            end else begin
              entry_d[i].phase = PHASE_VICTIM;
              entry_d[i].op    = REQ_READ_SHARED;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [MSHR_ENTRIES-1:0] alloc_mask;
  logic [MSHR_ENTRIES-1:0] line_unique;

  always_comb begin
    alloc_mask = '0;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (intake_kind[r] == INTAKE_ALLOC) begin
        alloc_mask[intake_id[r]] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      line_unique[i] = 1'b1;
      for (int unsigned j = 0; j < MSHR_ENTRIES; j++) begin
        if (i != j && entry_q[i].valid && entry_q[j].valid &&
            entry_q[i].line == entry_q[j].line) begin
          line_unique[i] = 1'b0;
        end
      end
    end
  end

  `TNL_ASSERT(a_one_mshr_per_line, &line_unique)
  `TNL_ASSERT(a_alloc_free_entry, (alloc_mask & entry_valid) == '0)
  `TNL_ASSERT(a_free_busy_entry, (free_now & ~entry_valid) == '0)
  `TNL_ASSERT(a_gnt_ready_out_of_reset, active_q |-> l2_gnt_ready_o)
  `TNL_ASSERT(
      a_gnt_known_op,
      gnt_fire |-> (l2_gnt_i.op == GNT_DATA || l2_gnt_i.op == GNT_GRANT || l2_gnt_i.op == GNT_WB_ACK))
  `TNL_ASSERT(
      a_gnt_id_busy,
      gnt_fire |-> ({{(TXN_ID_BITS - ID_W) {1'b0}}, gnt_id} == l2_gnt_i.id && entry_q[gnt_id].valid))
  `TNL_ASSERT(a_grant_expected,
              (gnt_fire && l2_gnt_i.op != GNT_WB_ACK) |-> (entry_q[gnt_id].phase == PHASE_GRANT))
  `TNL_ASSERT(
      a_grant_upgrade_only,
      (gnt_fire && l2_gnt_i.op == GNT_GRANT) |-> (entry_q[gnt_id].op == REQ_UPGRADE && entry_q[gnt_id].way_valid))
  `TNL_ASSERT(a_wback_expected, wback_now |-> (entry_q[gnt_id].victim == VICTIM_SENT))
  `TNL_ASSERT(
      a_coh_rsp_expected,
      rsp_mshr |-> (entry_q[rsp_id].valid && (entry_q[rsp_id].phase == PHASE_PROBE_BUSY || entry_q[rsp_id].phase == PHASE_VICTIM_BUSY || entry_q[rsp_id].phase == PHASE_INSTALL_BUSY)))
  `TNL_ASSERT(
      a_rsp_flits_contiguous,
      (rsp_valid_q && l2_rsp_ready_i && !rsp_q.last) |=> (rsp_valid_q && rsp_q.beat && rsp_q.op == $past
      (rsp_q.op) && rsp_q.line == $past(rsp_q.line)))
  `TNL_ASSERT_HANDSHAKE(a_req_stable, l2_req_valid_o, l2_req_ready_i, l2_req_o)
  `TNL_ASSERT_HANDSHAKE(a_rsp_stable, l2_rsp_valid_o, l2_rsp_ready_i, l2_rsp_o)
  `TNL_ASSERT_HANDSHAKE(a_coh_stable, coh_req_o.valid, coh_ready_i, coh_req_o)
  `TNL_ASSERT(a_own_rsp_owner, own_arb_valid |-> (own_bit != '0))
  `TNL_ASSERT(a_no_fill_unreserved,
              (gnt_fire && l2_gnt_i.op == GNT_DATA) |-> entry_q[gnt_id].way_valid)
`endif

endmodule
