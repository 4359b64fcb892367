// =============================================================================
// tnl_tb_cover.sv : test plan cover points of the top-level testbench
// =============================================================================

module tnl_tb_cover
  import tnl_pkg::*;
#(
  parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
  parameter int unsigned SQ_ENTRIES   = DEF_SQ_ENTRIES,
  parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
  parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
  parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
  parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS
) (
  input logic clk_i
);

  localparam int unsigned SB_W      = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;
  localparam int unsigned WAY_W     = (DCACHE_WAYS > 1) ? $clog2(DCACHE_WAYS) : 1;
  localparam int unsigned TXN_IDS   = 1 << TXN_ID_BITS;
  localparam int unsigned LINE_LSB  = LINE_OFF_BITS - WORD_OFF_BITS;
  localparam int unsigned ACK_AFTER = 8;

  typedef logic [LINE_ADDR_BITS-1:0] line_t;

  logic rst_n;

  assign rst_n = tb_top.bus.rst_ni;

  // ===========================================================================
  // Channel events
  // ===========================================================================
  logic  req_fire;
  logic  rsp_fire;
  logic  snp_fire;
  logic  gnt_fire;
  line_t req_line;
  line_t snp_line;

  assign req_fire = tb_top.bus.l2_req_valid && tb_top.bus.l2_req_ready;
  assign rsp_fire = tb_top.bus.l2_rsp_valid && tb_top.bus.l2_rsp_ready;
  assign snp_fire = tb_top.bus.l2_snp_valid && tb_top.bus.l2_snp_ready;
  assign gnt_fire = tb_top.bus.l2_gnt_valid && tb_top.bus.l2_gnt_ready;
  assign req_line = tb_top.bus.l2_req.addr[PA_BITS-1:LINE_OFF_BITS];
  assign snp_line = tb_top.bus.l2_snp.line;

  // ===========================================================================
  // Requests, Upgrades and Evicts in flight
  // ===========================================================================
  // Kept per transaction or victim ID from the channels alone
  logic  [TXN_IDS-1:0] upgrade_q;
  logic  [TXN_IDS-1:0] evict_q;
  line_t [TXN_IDS-1:0] req_line_q;
  line_t [TXN_IDS-1:0] evict_line_q;
  line_t               acked_line_q;
  logic  [        3:0] acked_age_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      upgrade_q    <= '0;
      evict_q      <= '0;
      req_line_q   <= '0;
      evict_line_q <= '0;
      acked_line_q <= '0;
      acked_age_q  <= '0;
    end else begin
      if (req_fire && tb_top.bus.l2_req.op != REQ_READ_NOSNOOP && tb_top.bus.l2_req.op != REQ_WRITE_NOSNOOP) begin
        req_line_q[tb_top.bus.l2_req.id] <= req_line;
        upgrade_q[tb_top.bus.l2_req.id]  <= tb_top.bus.l2_req.op == REQ_UPGRADE;
      end
      if (gnt_fire && tb_top.bus.l2_gnt.op == GNT_DATA) begin
        upgrade_q[tb_top.bus.l2_gnt.id] <= 1'b0;
      end
      if (tb_top.bus.l2_ack_in_valid && tb_top.bus.l2_ack_in.op == ACK_GRANT) begin
        upgrade_q[tb_top.bus.l2_ack_in.id] <= 1'b0;
      end

      if (rsp_fire && tb_top.bus.l2_rsp.op == RSP_EVICT) begin
        evict_q[tb_top.bus.l2_rsp.id]      <= 1'b1;
        evict_line_q[tb_top.bus.l2_rsp.id] <= tb_top.bus.l2_rsp.line;
      end
      if (tb_top.bus.l2_ack_in_valid && tb_top.bus.l2_ack_in.op == ACK_WB_ACK) begin
        evict_q[tb_top.bus.l2_ack_in.id] <= 1'b0;
      end

      if (tb_top.bus.l2_ack_out_valid) begin
        acked_line_q <= req_line_q[tb_top.bus.l2_ack_out.id];
        acked_age_q  <= 4'd1;
      end else if (acked_age_q != 4'd0 && acked_age_q != 4'(ACK_AFTER)) begin
        acked_age_q <= acked_age_q + 4'd1;
      end else begin
        acked_age_q <= 4'd0;
      end
    end
  end

  logic snoop_hits_evict;
  logic snoop_hits_upgrade;

  always_comb begin
    snoop_hits_evict   = 1'b0;
    snoop_hits_upgrade = 1'b0;
    for (int unsigned id = 0; id < TXN_IDS; id++) begin
      snoop_hits_evict   |= evict_q[id] && evict_line_q[id] == snp_line;
      snoop_hits_upgrade |= upgrade_q[id] && req_line_q[id] == snp_line;
    end
  end

  // ===========================================================================
  // Store buffer head
  // ===========================================================================
  logic [SB_W-1:0] head;
  logic            head_live;
  logic            head_owned;
  logic            head_unwritten;
  line_t           head_line;
  logic            head_prev_owned_q;
  logic [SB_W-1:0] head_prev_q;

  assign head           = tb_top.u_dut.u_sb.head_q;
  assign head_live      = tb_top.u_dut.u_sb.head_live;
  assign head_owned     = tb_top.u_dut.u_sb.owned_q[head];
  assign head_unwritten = tb_top.u_dut.u_sb.head_written_q == '0;
  assign head_line      = tb_top.u_dut.u_sb.line_q[head];

  // A snoop or eviction of a line whose last drained entry still holds it,
  // with a later entry of that line waiting at the head
  logic            event_mid_drain;
  assign event_mid_drain = tb_top.u_dut.line_event.valid && tb_top.u_dut.u_sb.known_q
                        && tb_top.u_dut.line_event.line == tb_top.u_dut.u_sb.known_line_q
                        && head_live && head_line == tb_top.u_dut.u_sb.known_line_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      head_prev_q       <= '0;
      head_prev_owned_q <= 1'b0;
    end else begin
      head_prev_q       <= head;
      head_prev_owned_q <= head_live && head_owned;
    end
  end

  logic coh_on_head_set;

  assign coh_on_head_set = tb_top.u_dut.coh_req.valid
                        && tb_top.u_dut.coh_req.op inside {COH_SNP_SHARED, COH_SNP_INVAL, COH_VICTIM}
                        && tb_top.u_dut.coh_req.line[SET_BITS-1:0] == head_line[SET_BITS-1:0];

  // ===========================================================================
  // Snoop retried on the store-buffer drain lock
  // ===========================================================================
  // lock_wait is registered in the coherence pipe, so it is compared with the
  // locks of the cycle before. The atomics unit's lock on the same set rules
  // the point out, since that lock would retry the snoop as well. An atomic
  // SB entry is alone in the SB and locks its line too, so the SB lock counts
  // only while no atomic entry is there. The LR entry keeps its lock for a
  // cycle after its response, which the tail of two cycles covers.
  dc_lock_t            sb_lock_q;
  dc_lock_t            amo_lock_q;
  logic                atomic_in_sb_q;
  logic [         1:0] atomic_tail_q;
  logic                atomic_near_q;
  logic                atomic_taken;
  logic [SET_BITS-1:0] wait_set;
  logic [DC_BANKS-1:0] drain_offered;
  logic [DC_BANKS-1:0] drain_granted;
  logic                sb_first_drain;
  logic                sb_split_drain;
  logic                sb_lock_retry;

  assign atomic_taken = tb_top.u_dut.u_amo.atomic_req_o.valid && tb_top.u_dut.u_amo.atomic_req_ready_i;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      sb_lock_q      <= '0;
      amo_lock_q     <= '0;
      atomic_in_sb_q <= 1'b0;
      atomic_tail_q  <= '0;
      atomic_near_q  <= 1'b0;
    end else begin
      sb_lock_q     <= tb_top.u_dut.u_sb.lock_o;
      amo_lock_q    <= tb_top.u_dut.u_amo.amo_lock_o;
      atomic_near_q <= atomic_taken || atomic_in_sb_q || atomic_tail_q != '0;
      if (atomic_taken) begin
        atomic_in_sb_q <= 1'b1;
      end else if (tb_top.u_dut.u_amo.atomic_rsp_i.valid && tb_top.u_dut.u_amo.atomic_rsp_i.done) begin
        atomic_in_sb_q <= 1'b0;
        atomic_tail_q  <= 2'd2;
      end else if (atomic_tail_q != '0) begin
        atomic_tail_q <= atomic_tail_q - 2'd1;
      end
    end
  end

  assign wait_set       = tb_top.u_dut.lock_wait.line[SET_BITS-1:0];
  assign drain_offered  = tb_top.u_dut.u_sb.drain_o.read ? '0 : tb_top.u_dut.u_sb.drain_o.valid;
  assign drain_granted  = drain_offered & tb_top.u_dut.u_sb.drain_gnt_i;
  assign sb_first_drain = head_live && head_unwritten && drain_offered != '0;
  assign sb_split_drain = sb_first_drain && drain_granted != '0 && drain_granted != drain_offered;
  assign sb_lock_retry  = tb_top.u_dut.lock_wait.valid && sb_lock_q.valid && sb_lock_q.set == wait_set
                       && !atomic_near_q && !(amo_lock_q.valid && amo_lock_q.set == wait_set);

  // ===========================================================================
  // Held LR read refused
  // ===========================================================================
  // The held flag is kept from the request that the SB took, because the
  // request is gone by the time its response arrives
  logic atomic_held_q;
  logic held_lr_error;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      atomic_held_q <= 1'b0;
    end else if (tb_top.u_dut.u_amo.atomic_req_o.valid && tb_top.u_dut.u_amo.atomic_req_ready_i) begin
      atomic_held_q <= tb_top.u_dut.u_amo.atomic_req_o.held && tb_top.u_dut.u_amo.atomic_req_o.kind == ATOMIC_READ;
    end else if (tb_top.u_dut.u_amo.atomic_rsp_i.valid) begin
      atomic_held_q <= 1'b0;
    end
  end

  assign held_lr_error = atomic_held_q && tb_top.u_dut.u_amo.atomic_rsp_i.valid && tb_top.u_dut.u_amo.atomic_rsp_i.error;

  // Events that tests must reach, read by them on the signal bundle
  assign tb_top.bus.sb_first_drain   = sb_first_drain;
  assign tb_top.bus.sb_split_drain   = sb_split_drain;
  assign tb_top.bus.sb_drain_set     = tb_top.u_dut.u_sb.drain_o.set;
  assign tb_top.bus.sb_lock_retry    = sb_lock_retry;
  assign tb_top.bus.sb_retry_set     = wait_set;
  assign tb_top.bus.held_lr_error    = held_lr_error;
  assign tb_top.bus.mdp_queue_full   = &tb_top.u_dut.u_mdp.queue_valid_q;
  assign tb_top.bus.sb_refusal_taken = tb_top.u_dut.u_cover_state.refusal_taken;
  assign tb_top.bus.sb_refusal_pair  = tb_top.u_dut.u_cover_state.refusal_pair;

  // ===========================================================================
  // MSHR intake
  // ===========================================================================
  logic held_for_wback;
  logic miss_meets_fill;

  always_comb begin
    held_for_wback  = 1'b0;
    miss_meets_fill = 1'b0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      held_for_wback |= tb_top.u_dut.u_mshr.u_intake.intake_valid[pipe+1]
                     && tb_top.u_dut.u_mshr.u_intake.victim_hit[pipe+1];
      if (tb_top.u_dut.miss_req[pipe].valid && tb_top.u_dut.miss_rsp[pipe].status == MISS_RETRY) begin
        for (int unsigned k = 0; k < tnl_mshr_pkg::HOLD_CYCLES; k++) begin
          miss_meets_fill |= tb_top.u_dut.u_mshr.hold_valid_q[k]
                          && tb_top.u_dut.u_mshr.hold_line_q[k] == tb_top.u_dut.miss_req[pipe].line;
        end
        for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
          miss_meets_fill |= tb_top.u_dut.u_mshr.entry_q[i].valid && !tb_top.u_dut.u_mshr.merge_ok[i]
                          && tb_top.u_dut.u_mshr.entry_q[i].line == tb_top.u_dut.miss_req[pipe].line;
        end
      end
    end
    held_for_wback |= tb_top.u_dut.u_mshr.u_intake.intake_valid[0] && tb_top.u_dut.u_mshr.u_intake.own_blocked_o;
  end

  // ===========================================================================
  // Victim choice with a reserved way
  // ===========================================================================
  // The natural PLRU way is the walk over the node bits with every way allowed
  logic [WAY_W-1:0] natural_way;

  always_comb begin
    int unsigned node;
    logic        right;
    node        = 0;
    natural_way = '0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      right                          = tb_top.u_dut.u_dcache.u_coh.u_plru.lookup_bits[node];
      natural_way[WAY_W-1-level]     = right;
      node                           = 2 * node + 1 + int'(right);
    end
  end

  logic victim_on_reserved;

  assign victim_on_reserved = tb_top.u_dut.u_dcache.u_coh.b_valid_q && tb_top.u_dut.u_dcache.u_coh.is_victim
                           && int'(natural_way) < DCACHE_WAYS
                           && tb_top.u_dut.u_dcache.u_coh.b_req_q.exclude[natural_way]
                           && tb_top.u_dut.u_dcache.u_coh.valid_vec[natural_way];

  // ===========================================================================
  // Loads in S2 and the LQ
  // ===========================================================================
  logic event_on_s2;
  logic issue_past_miss;

  always_comb begin
    event_on_s2     = 1'b0;
    issue_past_miss = 1'b0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      event_on_s2 |= tb_top.u_dut.line_event.valid && tb_top.u_dut.line_event.kind == LINE_EVENT_INVAL
                  && tb_top.u_dut.probe[pipe].valid && tb_top.u_dut.probe[pipe].addr.valid
                  && tb_top.u_dut.probe[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB] == tb_top.u_dut.line_event.line;
      if (tb_top.bus.issue_load_valid[pipe] && tb_top.bus.issue_load_ready[pipe]
          && tb_top.bus.issue_load[pipe].uop_type == UOP_LOAD) begin
        for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
          issue_past_miss |= tb_top.u_dut.u_lq.u_ctrl.valid_q[i] && tb_top.u_dut.u_lq.u_ctrl.reason_q[i] == WAIT_MSHR
                          && rob_older(tb_top.u_dut.u_lq.u_ctrl.rob_q[i], tb_top.bus.issue_load[pipe].rob);
        end
      end
    end
  end

  // ===========================================================================
  // Forwarding from two stores past an unresolved one
  // ===========================================================================
  logic [LOAD_PIPES-1:0] two_sources;

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_fwd
    assign two_sources[pipe] = $countones(tb_top.u_dut.u_sq.g_fwd[pipe].u_fwd.sources) >= 2
                            && (tb_top.u_dut.u_sq.g_fwd[pipe].u_fwd.below_q
                                & tb_top.u_dut.u_sq.g_fwd[pipe].u_fwd.unresolved_i) != '0
                            && tb_top.u_dut.u_sq.g_fwd[pipe].u_fwd.fwd_rsp_o.block == FWD_BLOCK_NONE;
  end

  // ===========================================================================
  // Store-address searches of atomics
  // ===========================================================================
  logic                             atomic_search_q;
  logic [$bits(sq_tag_t)-1:0]       atomic_sq_q;
  logic [                      2:0] search_age_q;

  always_ff @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      atomic_search_q <= 1'b0;
      atomic_sq_q     <= '0;
      search_age_q    <= '0;
    end else begin
      if (tb_top.u_dut.amo_sta_req.valid && tb_top.u_dut.amo_sta_ready) begin
        atomic_search_q <= 1'b1;
        atomic_sq_q     <= tb_top.u_dut.amo_sta_req.sq;
      end else if (tb_top.u_dut.sta_update.valid && tb_top.u_dut.sta_update.sq == atomic_sq_q) begin
        atomic_search_q <= 1'b0;
      end
      if (atomic_search_q && tb_top.u_dut.sta_update.valid && tb_top.u_dut.sta_update.sq == atomic_sq_q) begin
        search_age_q <= 3'd1;
      end else if (search_age_q != 3'd0 && search_age_q != 3'd4) begin
        search_age_q <= search_age_q + 3'd1;
      end else begin
        search_age_q <= 3'd0;
      end
    end
  end

  // ===========================================================================
  // Protocol model cases
  // ===========================================================================
  snoop_sent_evict: cover property (@(posedge clk_i) disable iff (!rst_n)
    snp_fire && snoop_hits_evict);

  snoop_unsent_wb: cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_top.u_dut.u_mshr.u_snoop.wbb_claim_o);

  upgrade_takes_data: cover property (@(posedge clk_i) disable iff (!rst_n)
    gnt_fire && tb_top.bus.l2_gnt.op == GNT_DATA && upgrade_q[tb_top.bus.l2_gnt.id]);

  upgrade_way_kept: cover property (@(posedge clk_i) disable iff (!rst_n)
    victim_on_reserved);

  request_after_wback: cover property (@(posedge clk_i) disable iff (!rst_n)
    held_for_wback);

  snoop_on_upgrade: cover property (@(posedge clk_i) disable iff (!rst_n)
    snp_fire && snoop_hits_upgrade);

  // The home's own queue is not visible, so a snoop of the line in the
  // cycles right after its GrantAck stands for the request that waited
  grant_ack_order: cover property (@(posedge clk_i) disable iff (!rst_n)
    snp_fire && acked_age_q != 4'd0 && snp_line == acked_line_q);

  corr_s2_invalidate: cover property (@(posedge clk_i) disable iff (!rst_n)
    event_on_s2);

  corr_marked_load: cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_top.bus.flush_request.valid && tb_top.bus.flush_request.cause == FLUSH_LOAD_LOAD);

  // A snoop of the set refuses the drain as it enters the coherence pipe, so
  // it lands between two entries of the line rather than on the lock
  drain_spin_snoop: cover property (@(posedge clk_i) disable iff (!rst_n)
    event_mid_drain);

  drain_snoop_wait: cover property (@(posedge clk_i) disable iff (!rst_n)
    event_mid_drain && !tb_top.u_dut.u_sb.urgent_q);

  first_drain_write: cover property (@(posedge clk_i) disable iff (!rst_n)
    head_live && head_unwritten && tb_top.u_dut.drain_req.valid != '0 && !tb_top.u_dut.drain_req.read
    && coh_on_head_set);

  lock_between_entries: cover property (@(posedge clk_i) disable iff (!rst_n)
    event_mid_drain && head_unwritten);

  head_rerequest: cover property (@(posedge clk_i) disable iff (!rst_n)
    head_live && head == head_prev_q && head_prev_owned_q && !head_owned && head_unwritten);

  miss_at_fill_end: cover property (@(posedge clk_i) disable iff (!rst_n)
    miss_meets_fill);

  sb_lock_snoop: cover property (@(posedge clk_i) disable iff (!rst_n)
    sb_lock_retry);

  drain_from_s: cover property (@(posedge clk_i) disable iff (!rst_n)
    req_fire && tb_top.bus.l2_req.op == REQ_UPGRADE && head_live && !head_owned && req_line == head_line);

  // ===========================================================================
  // Design review cases
  // ===========================================================================
  forwarding_proof: cover property (@(posedge clk_i) disable iff (!rst_n)
    two_sources != '0);

  mp_fence: cover property (@(posedge clk_i) disable iff (!rst_n)
    issue_past_miss);

  alloc_proof: cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_top.bus.dispatch_valid != '0 && tb_top.bus.lq_free != '0 && int'(tb_top.bus.lq_free) < LQ_ENTRIES
    && tb_top.bus.sq_free != '0 && int'(tb_top.bus.sq_free) < SQ_ENTRIES);

  mdp_training: cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_top.u_dut.u_mdp.record != '0 && tb_top.u_dut.u_mdp.train_writing);

  mdp_queue_full: cover property (@(posedge clk_i) disable iff (!rst_n)
    &tb_top.u_dut.u_mdp.queue_valid_q);

  amo_sc_search: cover property (@(posedge clk_i) disable iff (!rst_n)
    search_age_q != 3'd0 && tb_top.bus.flush_request.valid && tb_top.bus.flush_request.cause == FLUSH_ORDER);

  sfence_after_stores: cover property (@(posedge clk_i) disable iff (!rst_n)
    tb_top.bus.sfence_valid && !tb_top.bus.sfence_ready && tb_top.u_dut.sb_empty
    && !tb_top.u_dut.sq_committed_empty);

  held_lr_refused: cover property (@(posedge clk_i) disable iff (!rst_n)
    held_lr_error);

endmodule

bind tb_top tnl_tb_cover #(
  .LQ_ENTRIES   (LQ_ENTRIES),
  .SQ_ENTRIES   (SQ_ENTRIES),
  .SB_ENTRIES   (SB_ENTRIES),
  .LOAD_PIPES   (LOAD_PIPES),
  .MSHR_ENTRIES (MSHR_ENTRIES),
  .DCACHE_WAYS  (DCACHE_WAYS)
) u_cover (
  .clk_i (clk)
);
