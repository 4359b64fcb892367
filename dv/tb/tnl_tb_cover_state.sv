// =============================================================================
// tnl_tb_cover_state.sv : state, replay, L2 message and toggle cover points
// =============================================================================

module tnl_tb_cover_state
  import tnl_pkg::*;
#(
  parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
  parameter int unsigned SQ_ENTRIES   = DEF_SQ_ENTRIES,
  parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
  parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
  parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
  parameter int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
  parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
  parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
  parameter int unsigned DTLB_ENTRIES = DEF_DTLB_ENTRIES,
  parameter int unsigned PTW_WALKS    = DEF_PTW_WALKS
) (
  input logic clk_i,
  input logic rst_ni
);

  // Sizes of the units' own arrays, as the units derive them
  localparam int unsigned VICTIMS     = (2 * MSHR_ENTRIES > 64) ? 64 : 2 * MSHR_ENTRIES;
  localparam int unsigned SB_IDX      = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;
  localparam int unsigned SB_CNT      = $clog2(SB_ENTRIES + 1);
  localparam int unsigned LQ_IDX      = (LQ_ENTRIES > 1) ? $clog2(LQ_ENTRIES) : 1;
  localparam int unsigned SNOOP_DEPTH = 2;
  localparam int unsigned TRAIN_DEPTH = 16;
  localparam int unsigned LFST        = 1 << SSID_BITS;
  localparam int unsigned LINES       = DCACHE_SETS * DCACHE_WAYS;

`define TB_COVER(name, expr) \
  name: cover property (@(posedge clk_i) disable iff (!rst_ni) (expr));

  // ===========================================================================
  // L2 messages
  // ===========================================================================
  logic req_fire;
  logic rsp_fire;
  logic snp_fire;
  logic gnt_fire;
  logic ack_in;

  assign req_fire = tnl_top.l2_req_valid_o && tnl_top.l2_req_ready_i;
  assign rsp_fire = tnl_top.l2_rsp_valid_o && tnl_top.l2_rsp_ready_i;
  assign snp_fire = tnl_top.l2_snp_valid_i && tnl_top.l2_snp_ready_o;
  assign gnt_fire = tnl_top.l2_gnt_valid_i && tnl_top.l2_gnt_ready_o;
  assign ack_in   = tnl_top.l2_ack_in_valid_i;

  `TB_COVER(l2_req_read_shared,     req_fire && tnl_top.l2_req_o.op == REQ_READ_SHARED)
  `TB_COVER(l2_req_read_unique,     req_fire && tnl_top.l2_req_o.op == REQ_READ_UNIQUE)
  `TB_COVER(l2_req_upgrade,         req_fire && tnl_top.l2_req_o.op == REQ_UPGRADE)
  `TB_COVER(l2_req_read_nosnoop,    req_fire && tnl_top.l2_req_o.op == REQ_READ_NOSNOOP)
  `TB_COVER(l2_req_write_nosnoop,   req_fire && tnl_top.l2_req_o.op == REQ_WRITE_NOSNOOP)

  `TB_COVER(l2_rsp_snoop_data,      rsp_fire && tnl_top.l2_rsp_o.op == RSP_SNOOP && tnl_top.l2_rsp_o.has_data)
  `TB_COVER(l2_rsp_snoop_dataless,  rsp_fire && tnl_top.l2_rsp_o.op == RSP_SNOOP && !tnl_top.l2_rsp_o.has_data)
  `TB_COVER(l2_rsp_writeback,       rsp_fire && tnl_top.l2_rsp_o.op == RSP_WRITEBACK)
  `TB_COVER(l2_rsp_evict,           rsp_fire && tnl_top.l2_rsp_o.op == RSP_EVICT)

  `TB_COVER(l2_snp_shared,          snp_fire && tnl_top.l2_snp_i.op == SNP_SHARED)
  `TB_COVER(l2_snp_invalidate,      snp_fire && tnl_top.l2_snp_i.op == SNP_INVALIDATE)

  `TB_COVER(l2_gnt_data,            gnt_fire && tnl_top.l2_gnt_i.op == GNT_DATA && !tnl_top.l2_gnt_i.error)
  `TB_COVER(l2_gnt_data_error,      gnt_fire && tnl_top.l2_gnt_i.op == GNT_DATA && tnl_top.l2_gnt_i.error)
  `TB_COVER(l2_gnt_read_data,       gnt_fire && tnl_top.l2_gnt_i.op == GNT_READ_DATA && !tnl_top.l2_gnt_i.error)
  `TB_COVER(l2_gnt_read_data_error, gnt_fire && tnl_top.l2_gnt_i.op == GNT_READ_DATA && tnl_top.l2_gnt_i.error)

  `TB_COVER(l2_ack_grant,           ack_in && tnl_top.l2_ack_in_i.op == ACK_GRANT && !tnl_top.l2_ack_in_i.error)
  `TB_COVER(l2_ack_grant_error,     ack_in && tnl_top.l2_ack_in_i.op == ACK_GRANT && tnl_top.l2_ack_in_i.error)
  `TB_COVER(l2_ack_wb_ack,          ack_in && tnl_top.l2_ack_in_i.op == ACK_WB_ACK && !tnl_top.l2_ack_in_i.error)
  `TB_COVER(l2_ack_wb_ack_error,    ack_in && tnl_top.l2_ack_in_i.op == ACK_WB_ACK && tnl_top.l2_ack_in_i.error)
  `TB_COVER(l2_ack_write_ack,       ack_in && tnl_top.l2_ack_in_i.op == ACK_WRITE_ACK && !tnl_top.l2_ack_in_i.error)
  `TB_COVER(l2_ack_write_ack_error, ack_in && tnl_top.l2_ack_in_i.op == ACK_WRITE_ACK && tnl_top.l2_ack_in_i.error)

  `TB_COVER(l2_grant_ack,           tnl_top.l2_ack_out_valid_o)

  // ===========================================================================
  // LQ entry states and wait reasons
  // ===========================================================================
  logic [ 3:0] lq_state_seen;
  logic [15:0] lq_reason_seen;

  always_comb begin
    lq_state_seen  = '0;
    lq_reason_seen = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (tnl_top.u_lq.u_ctrl.valid_q[i]) lq_state_seen[tnl_top.u_lq.u_ctrl.state_q[i]] = 1'b1;
    end
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (tnl_top.result[pipe].valid && !tnl_top.result[pipe].completed) begin
        lq_reason_seen[tnl_top.result[pipe].wait_reason] = 1'b1;
      end
    end
  end

  `TB_COVER(lq_entry_idle,        lq_state_seen[0])
  `TB_COVER(lq_entry_pipe,        lq_state_seen[1])
  `TB_COVER(lq_entry_wait,        lq_state_seen[2])
  `TB_COVER(lq_entry_done,        lq_state_seen[3])

  `TB_COVER(lq_wait_retry,        lq_reason_seen[WAIT_RETRY])
  `TB_COVER(lq_wait_store_data,   lq_reason_seen[WAIT_STORE_DATA])
  `TB_COVER(lq_wait_store_leave,  lq_reason_seen[WAIT_STORE_LEAVE])
  `TB_COVER(lq_wait_store_addr,   lq_reason_seen[WAIT_STORE_ADDR])
  `TB_COVER(lq_wait_walk,         lq_reason_seen[WAIT_WALK])
  `TB_COVER(lq_wait_walk_slot,    lq_reason_seen[WAIT_WALK_SLOT])
  `TB_COVER(lq_wait_mshr,         lq_reason_seen[WAIT_MSHR])
  `TB_COVER(lq_wait_mshr_full,    lq_reason_seen[WAIT_MSHR_FULL])
  `TB_COVER(lq_wait_barrier,      lq_reason_seen[WAIT_BARRIER])
  `TB_COVER(lq_wait_head,         lq_reason_seen[WAIT_HEAD])

  // ===========================================================================
  // Replay causes
  // ===========================================================================
  // The LQ turns a woken reason into WAIT_RETRY, so the reason each entry last
  // left the pipe with is kept here
  wait_reason_e [LQ_ENTRIES-1:0] cause_q;
  logic         [          15:0] replay_cause;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cause_q <= '{default: WAIT_NONE};
    end else begin
      for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (tnl_top.result[pipe].valid && !tnl_top.result[pipe].completed) begin
          cause_q[tnl_top.result[pipe].lq.idx[LQ_IDX-1:0]] <= tnl_top.result[pipe].wait_reason;
        end
      end
    end
  end

  always_comb begin
    replay_cause = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (tnl_top.replay[pipe].valid) replay_cause[cause_q[tnl_top.replay[pipe].lq.idx[LQ_IDX-1:0]]] = 1'b1;
    end
  end

  `TB_COVER(replay_retry,         replay_cause[WAIT_RETRY])
  `TB_COVER(replay_store_data,    replay_cause[WAIT_STORE_DATA])
  `TB_COVER(replay_store_leave,   replay_cause[WAIT_STORE_LEAVE])
  `TB_COVER(replay_store_addr,    replay_cause[WAIT_STORE_ADDR])
  `TB_COVER(replay_walk,          replay_cause[WAIT_WALK])
  `TB_COVER(replay_walk_slot,     replay_cause[WAIT_WALK_SLOT])
  `TB_COVER(replay_mshr,          replay_cause[WAIT_MSHR])
  `TB_COVER(replay_mshr_full,     replay_cause[WAIT_MSHR_FULL])
  `TB_COVER(replay_barrier,       replay_cause[WAIT_BARRIER])
  `TB_COVER(replay_head,          replay_cause[WAIT_HEAD])
  `TB_COVER(replay_sta_reissue,   tnl_top.sta_reissue.valid)
  `TB_COVER(flush_order,          tnl_top.flush_request_o.valid && tnl_top.flush_request_o.cause == FLUSH_ORDER)
  `TB_COVER(flush_load_load,      tnl_top.flush_request_o.valid && tnl_top.flush_request_o.cause == FLUSH_LOAD_LOAD)

  // ===========================================================================
  // State machines
  // ===========================================================================
  logic [15:0] mshr_phase_seen;
  logic [ 3:0] victim_state_seen;
  logic [ 3:0] walk_slot_seen;

  always_comb begin
    mshr_phase_seen   = '0;
    victim_state_seen = '0;
    walk_slot_seen    = '0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (tnl_top.u_mshr.entry_q[i].valid) mshr_phase_seen[tnl_top.u_mshr.entry_q[i].phase] = 1'b1;
    end
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      if (tnl_top.u_mshr.u_victim.entry_q[v].valid) victim_state_seen[tnl_top.u_mshr.u_victim.entry_q[v].state] = 1'b1;
    end
    for (int unsigned s = 0; s < PTW_WALKS; s++) begin
      walk_slot_seen[tnl_top.u_dtlb.slot_q[s].state] = 1'b1;
    end
  end

  // Atomics and fences at the ROB head
  `TB_COVER(amo_head_idle,        tnl_top.u_amo.state_q == HEAD_IDLE)
  `TB_COVER(amo_head_drain,       tnl_top.u_amo.state_q == HEAD_DRAIN)
  `TB_COVER(amo_head_address,     tnl_top.u_amo.state_q == HEAD_ADDRESS)
  `TB_COVER(amo_head_addr_wait,   tnl_top.u_amo.state_q == HEAD_ADDR_WAIT)
  `TB_COVER(amo_head_arm,         tnl_top.u_amo.state_q == HEAD_ARM)
  `TB_COVER(amo_head_send,        tnl_top.u_amo.state_q == HEAD_SEND)
  `TB_COVER(amo_head_read_wait,   tnl_top.u_amo.state_q == HEAD_READ_WAIT)
  `TB_COVER(amo_head_write,       tnl_top.u_amo.state_q == HEAD_WRITE)
  `TB_COVER(amo_head_write_wait,  tnl_top.u_amo.state_q == HEAD_WRITE_WAIT)
  `TB_COVER(amo_head_result,      tnl_top.u_amo.state_q == HEAD_RESULT)
  `TB_COVER(amo_head_commit,      tnl_top.u_amo.state_q == HEAD_COMMIT)

  // MSHR entries and victims
  `TB_COVER(mshr_probe,           mshr_phase_seen[tnl_mshr_pkg::PHASE_PROBE])
  `TB_COVER(mshr_probe_busy,      mshr_phase_seen[tnl_mshr_pkg::PHASE_PROBE_BUSY])
  `TB_COVER(mshr_victim,          mshr_phase_seen[tnl_mshr_pkg::PHASE_VICTIM])
  `TB_COVER(mshr_victim_busy,     mshr_phase_seen[tnl_mshr_pkg::PHASE_VICTIM_BUSY])
  `TB_COVER(mshr_request,         mshr_phase_seen[tnl_mshr_pkg::PHASE_REQUEST])
  `TB_COVER(mshr_grant,           mshr_phase_seen[tnl_mshr_pkg::PHASE_GRANT])
  `TB_COVER(mshr_install,         mshr_phase_seen[tnl_mshr_pkg::PHASE_INSTALL])
  `TB_COVER(mshr_install_busy,    mshr_phase_seen[tnl_mshr_pkg::PHASE_INSTALL_BUSY])
  `TB_COVER(mshr_done,            mshr_phase_seen[tnl_mshr_pkg::PHASE_DONE])
  `TB_COVER(victim_none,          victim_state_seen[tnl_mshr_pkg::VICTIM_NONE])
  `TB_COVER(victim_writeback,     victim_state_seen[tnl_mshr_pkg::VICTIM_WRITEBACK])
  `TB_COVER(victim_evict,         victim_state_seen[tnl_mshr_pkg::VICTIM_EVICT])
  `TB_COVER(victim_sent,          victim_state_seen[tnl_mshr_pkg::VICTIM_SENT])

  // Snoop queue head
  `TB_COVER(snoop_issue,          tnl_top.u_mshr.u_snoop.active_q && tnl_top.u_mshr.u_snoop.state_q == 2'd0)
  `TB_COVER(snoop_busy,           tnl_top.u_mshr.u_snoop.active_q && tnl_top.u_mshr.u_snoop.state_q == 2'd1)
  `TB_COVER(snoop_respond,        tnl_top.u_mshr.u_snoop.active_q && tnl_top.u_mshr.u_snoop.state_q == 2'd2)

  // Store buffer head word of an atomic
  `TB_COVER(sb_atomic_read,       tnl_top.u_sb.atomic_active_q && tnl_top.u_sb.phase_q == 2'd0)
  `TB_COVER(sb_atomic_read_wait,  tnl_top.u_sb.atomic_active_q && tnl_top.u_sb.phase_q == 2'd1)
  `TB_COVER(sb_atomic_data_wait,  tnl_top.u_sb.atomic_active_q && tnl_top.u_sb.phase_q == 2'd2)
  `TB_COVER(sb_atomic_write,      tnl_top.u_sb.atomic_active_q && tnl_top.u_sb.phase_q == 2'd3)

  // DTLB walk slots
  `TB_COVER(walk_slot_free,       walk_slot_seen[0])
  `TB_COVER(walk_slot_pending,    walk_slot_seen[1])
  `TB_COVER(walk_slot_busy,       walk_slot_seen[2])

  // Predictor training
  `TB_COVER(mdp_train_idle,       tnl_top.u_mdp.train_state_q == 2'd0)
  `TB_COVER(mdp_train_merge,      tnl_top.u_mdp.train_state_q == 2'd1)
  `TB_COVER(mdp_train_write,      tnl_top.u_mdp.train_state_q == 2'd2)

  // MESI state written by the coherence pipe, and M by a drained word
  logic mesi_write;

  assign mesi_write = tnl_top.u_dcache.u_coh.b_change;

  `TB_COVER(mesi_to_i,            mesi_write && tnl_top.u_dcache.u_coh.b_new == MESI_I)
  `TB_COVER(mesi_to_s,            mesi_write && tnl_top.u_dcache.u_coh.b_new == MESI_S)
  `TB_COVER(mesi_to_e,            mesi_write && tnl_top.u_dcache.u_coh.b_new == MESI_E)
  `TB_COVER(mesi_to_m,            mesi_write && tnl_top.u_dcache.u_coh.b_new == MESI_M)
  `TB_COVER(mesi_drain_to_m,      tnl_top.u_dcache.u_coh.drain_write_i
                                  && tnl_top.u_dcache.u_coh.state_q[tnl_top.u_dcache.u_coh.drain_write_set_i]
                                                                   [tnl_top.u_dcache.u_coh.drain_write_way_i] == MESI_E)

  // ===========================================================================
  // Refused store-buffer ownership
  // ===========================================================================
  // taken: an MSHR takes its refusal while the intake still holds the request
  // of an older SB entry of the line, not merged into it. pair: a pulse drops
  // the closed head and the entry behind it, with no barrier or uncached
  // store committed between their allocations.
  logic [SB_IDX-1:0]                refusal_head;
  logic [SB_IDX-1:0]                refusal_next;
  logic [       7:0]                closes_q;
  logic [SB_ENTRIES-1:0][7:0]       closes_at_q;
  logic                             refusal_closes;
  logic                             refusal_taken;
  logic                             refusal_pair;

  function automatic int unsigned refusal_age(int unsigned entry, int unsigned head);
    return (entry >= head) ? entry - head : entry + SB_ENTRIES - head;
  endfunction

  assign refusal_head   = tnl_top.u_sb.head_q;
  assign refusal_next   = (int'(refusal_head) == SB_ENTRIES - 1) ? '0 : refusal_head + 1'b1;
  assign refusal_closes = tnl_top.u_sb.accept && tnl_top.u_sb.closes;

  always_comb begin
    int unsigned older;
    refusal_taken = 1'b0;
    older         = refusal_age(int'(tnl_top.u_mshr.u_intake.own_q.entry), int'(refusal_head));
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (tnl_top.u_mshr.u_entry.entry_d[i].valid && tnl_top.u_mshr.u_entry.entry_d[i].own_error
          && !tnl_top.u_mshr.u_entry.entry_q[i].own_error && tnl_top.u_mshr.u_intake.own_q.valid
          && tnl_top.u_mshr.u_intake.own_q.line == tnl_top.u_mshr.u_entry.entry_d[i].line
          && !tnl_top.u_mshr.u_entry.entry_d[i].owners[tnl_top.u_mshr.u_intake.own_q.entry]) begin
        for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
          refusal_taken |= tnl_top.u_mshr.u_entry.entry_d[i].owners[e] && refusal_age(e, int'(refusal_head)) > older;
        end
      end
    end
  end

  assign refusal_pair = (SB_ENTRIES > 1) && tnl_top.u_sb.drop_hit[refusal_head] && tnl_top.u_sb.closed_q[refusal_head]
                     && tnl_top.u_sb.drop_hit[refusal_next] && (closes_at_q[refusal_head] == closes_at_q[refusal_next]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      closes_q    <= '0;
      closes_at_q <= '0;
    end else begin
      for (int unsigned e = 0; e < SB_ENTRIES; e++) begin
        if (tnl_top.u_sb.fresh[e]) closes_at_q[e] <= closes_q + 8'(refusal_closes);
      end
      closes_q <= closes_q + 8'(refusal_closes);
    end
  end

  `TB_COVER(sb_refusal_taken,     refusal_taken)
  `TB_COVER(sb_refusal_pair,      refusal_pair)

`undef TB_COVER

  // ===========================================================================
  // Toggles of the control state
  // ===========================================================================
  // Instance names read <unit>_<signal>, and the report takes the unit from them
  logic [LQ_ENTRIES-1:0][1:0]              lq_states;
  logic [LQ_ENTRIES-1:0][3:0]              lq_reasons;
  logic [MSHR_ENTRIES-1:0]                 mshr_valids;
  logic [MSHR_ENTRIES-1:0][3:0]            mshr_phases;
  logic [VICTIMS-1:0]                      victim_valids;
  logic [VICTIMS-1:0][1:0]                 victim_states;
  logic [WBB_ENTRIES-1:0]                  wbb_busy;
  logic [DTLB_ENTRIES-1:0]                 dtlb_valids;
  logic [PTW_WALKS-1:0][1:0]               walk_states;
  logic [LFST-1:0]                         lfst_valids;
  logic [LINES-1:0][1:0]                   line_states;
  logic [LOAD_PIPES:0][2:0]                stage_valids;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      lq_states[i]  = tnl_top.u_lq.u_ctrl.state_q[i];
      lq_reasons[i] = tnl_top.u_lq.u_ctrl.reason_q[i];
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      mshr_valids[i] = tnl_top.u_mshr.entry_q[i].valid;
      mshr_phases[i] = tnl_top.u_mshr.entry_q[i].phase;
    end
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      victim_valids[v] = tnl_top.u_mshr.u_victim.entry_q[v].valid;
      victim_states[v] = tnl_top.u_mshr.u_victim.entry_q[v].state;
    end
    for (int unsigned i = 0; i < WBB_ENTRIES; i++) begin
      wbb_busy[i] = tnl_top.u_mshr.u_wbb.entry_q[i].busy;
    end
    for (int unsigned i = 0; i < DTLB_ENTRIES; i++) begin
      dtlb_valids[i] = tnl_top.u_dtlb.entry_q[i].valid;
    end
    for (int unsigned s = 0; s < PTW_WALKS; s++) begin
      walk_states[s] = tnl_top.u_dtlb.slot_q[s].state;
    end
    for (int unsigned i = 0; i < LFST; i++) begin
      lfst_valids[i] = tnl_top.u_mdp.lfst_q[i].valid;
    end
    for (int unsigned set = 0; set < DCACHE_SETS; set++) begin
      for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
        line_states[set * DCACHE_WAYS + way] = tnl_top.u_dcache.u_coh.state_q[set][way];
      end
    end
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_stage
    assign stage_valids[pipe] = {tnl_top.g_load_pipe[pipe].u_pipe.u_result.s3_q.pass.valid,
                                 tnl_top.g_load_pipe[pipe].u_pipe.u_xlate.s2_q.valid,
                                 tnl_top.g_load_pipe[pipe].u_pipe.u_xlate.s1_q.valid};
  end
  assign stage_valids[LOAD_PIPES] = {tnl_top.u_sta_pipe.u_result.s3_q.pass.valid,
                                     tnl_top.u_sta_pipe.u_xlate.s2_q.valid,
                                     tnl_top.u_sta_pipe.u_xlate.s1_q.valid};

`define TB_TOGGLE(name, width, value) \
  tnl_tb_cover_toggle #(.WIDTH(width)) name (.clk_i(clk_i), .rst_ni(rst_ni), .value_i(value));

  // Allocation pointers, wrap bits included, and free counts
  `TB_TOGGLE(alloc_lq_head,         $bits(lq_tag_t),          tnl_top.u_alloc.lq_head_q)
  `TB_TOGGLE(alloc_lq_tail,         $bits(lq_tag_t),          tnl_top.u_alloc.lq_tail_q)
  `TB_TOGGLE(alloc_sq_head,         $bits(sq_tag_t),          tnl_top.u_alloc.sq_head_q)
  `TB_TOGGLE(alloc_sq_commit,       $bits(sq_tag_t),          tnl_top.u_alloc.sq_commit_q)
  `TB_TOGGLE(alloc_sq_tail,         $bits(sq_tag_t),          tnl_top.u_alloc.sq_tail_q)
  `TB_TOGGLE(alloc_lq_free,         LQ_CNT_BITS,              tnl_top.u_alloc.lq_free_q)
  `TB_TOGGLE(alloc_sq_free,         SQ_CNT_BITS,              tnl_top.u_alloc.sq_free_q)
  `TB_TOGGLE(alloc_restore,         1,                        tnl_top.u_alloc.restore_q)

  // Load pipes, the store-address pipe last
  `TB_TOGGLE(pipe_stage_valid,      3 * (LOAD_PIPES + 1),     stage_valids)

  // Load queue
  `TB_TOGGLE(lq_valid,              LQ_ENTRIES,               tnl_top.u_lq.u_ctrl.valid_q)
  `TB_TOGGLE(lq_state,              2 * LQ_ENTRIES,           lq_states)
  `TB_TOGGLE(lq_reason,             4 * LQ_ENTRIES,           lq_reasons)

  // Store queue
  `TB_TOGGLE(sq_valid,              SQ_ENTRIES,               tnl_top.u_sq.valid_q)
  `TB_TOGGLE(sq_addr_valid,         SQ_ENTRIES,               tnl_top.u_sq.addr_valid_q)
  `TB_TOGGLE(sq_data_valid,         SQ_ENTRIES,               tnl_top.u_sq.data_valid_q)
  `TB_TOGGLE(sq_completed,          SQ_ENTRIES,               tnl_top.u_sq.completed_q)
  `TB_TOGGLE(sq_head,               $bits(sq_tag_t),          tnl_top.u_sq.head_q)

  // Store buffer
  `TB_TOGGLE(sb_valid,              SB_ENTRIES,               tnl_top.u_sb.valid_q)
  `TB_TOGGLE(sb_owned,              SB_ENTRIES,               tnl_top.u_sb.owned_q)
  `TB_TOGGLE(sb_busy,               SB_ENTRIES,               tnl_top.u_sb.busy_q)
  `TB_TOGGLE(sb_head,               SB_IDX,                   tnl_top.u_sb.head_q)
  `TB_TOGGLE(sb_tail,               SB_IDX,                   tnl_top.u_sb.tail_q)
  `TB_TOGGLE(sb_count,              SB_CNT,                   tnl_top.u_sb.count_q)
  `TB_TOGGLE(sb_phase,              2,                        tnl_top.u_sb.phase_q)
  `TB_TOGGLE(sb_atomic_active,      1,                        tnl_top.u_sb.atomic_active_q)
  `TB_TOGGLE(sb_urgent,             1,                        tnl_top.u_sb.urgent_q)

  // Atomics and uncached accesses
  `TB_TOGGLE(amo_state,             4,                        tnl_top.u_amo.state_q)
  `TB_TOGGLE(amo_nonint,            1,                        tnl_top.u_amo.nonint_q)
  `TB_TOGGLE(amo_hold,              1,                        tnl_top.u_amo.hold_q)
  `TB_TOGGLE(amo_block,             1,                        tnl_top.u_amo.block_q)
  `TB_TOGGLE(io_busy,               1,                        tnl_top.u_io.busy_q)
  `TB_TOGGLE(io_load_live,          1,                        tnl_top.u_io.load_live_q)
  `TB_TOGGLE(io_arm,                1,                        tnl_top.u_io.arm_q)
  `TB_TOGGLE(io_store_done,         1,                        tnl_top.u_io.store_done_q)

  // Translation
  `TB_TOGGLE(dtlb_valid,            DTLB_ENTRIES,             dtlb_valids)
  `TB_TOGGLE(dtlb_walk_state,       2 * PTW_WALKS,            walk_states)
  `TB_TOGGLE(dtlb_walk_req_valid,   1,                        tnl_top.u_dtlb.req_valid_q)

  // Predictor
  `TB_TOGGLE(mdp_train_state,       2,                        tnl_top.u_mdp.train_state_q)
  `TB_TOGGLE(mdp_queue_valid,       TRAIN_DEPTH,              tnl_top.u_mdp.queue_valid_q)
  `TB_TOGGLE(mdp_queue_head,        $clog2(TRAIN_DEPTH),      tnl_top.u_mdp.queue_head_q)
  `TB_TOGGLE(mdp_queue_tail,        $clog2(TRAIN_DEPTH),      tnl_top.u_mdp.queue_tail_q)
  `TB_TOGGLE(mdp_lfst_valid,        LFST,                     lfst_valids)

  // Cache line states
  `TB_TOGGLE(dcache_line_state,     2 * LINES,                line_states)

  // MSHRs, victims, WBB and snoop queue
  `TB_TOGGLE(mshr_valid,            MSHR_ENTRIES,             mshr_valids)
  `TB_TOGGLE(mshr_phase,            4 * MSHR_ENTRIES,         mshr_phases)
  `TB_TOGGLE(mshr_victim_valid,     VICTIMS,                  victim_valids)
  `TB_TOGGLE(mshr_victim_state,     2 * VICTIMS,              victim_states)
  `TB_TOGGLE(mshr_wbb_busy,         WBB_ENTRIES,              wbb_busy)
  `TB_TOGGLE(mshr_hold_valid,       tnl_mshr_pkg::HOLD_CYCLES, tnl_top.u_mshr.hold_valid_q)
  `TB_TOGGLE(mshr_snoop_valid,      SNOOP_DEPTH,              tnl_top.u_mshr.u_snoop.valid_q)
  `TB_TOGGLE(mshr_snoop_head,       1,                        tnl_top.u_mshr.u_snoop.head_q)
  `TB_TOGGLE(mshr_snoop_tail,       1,                        tnl_top.u_mshr.u_snoop.tail_q)
  `TB_TOGGLE(mshr_snoop_state,      2,                        tnl_top.u_mshr.u_snoop.state_q)
  `TB_TOGGLE(mshr_snoop_active,     1,                        tnl_top.u_mshr.u_snoop.active_q)
  `TB_TOGGLE(mshr_io_busy,          1,                        tnl_top.u_mshr.io_busy_q)

`undef TB_TOGGLE

endmodule

bind tnl_top tnl_tb_cover_state #(
  .LQ_ENTRIES   (LQ_ENTRIES),
  .SQ_ENTRIES   (SQ_ENTRIES),
  .SB_ENTRIES   (SB_ENTRIES),
  .LOAD_PIPES   (LOAD_PIPES),
  .MSHR_ENTRIES (MSHR_ENTRIES),
  .WBB_ENTRIES  (WBB_ENTRIES),
  .DCACHE_WAYS  (DCACHE_WAYS),
  .DCACHE_SETS  (DCACHE_SETS),
  .DTLB_ENTRIES (DTLB_ENTRIES),
  .PTW_WALKS    (PTW_WALKS)
) u_cover_state (
  .clk_i  (clk_i),
  .rst_ni (rst_ni)
);
