// =============================================================================
// tnl_top.sv : Tonbridge-LSU load-store unit and L1 data cache
// =============================================================================

`include "tnl_assert.svh"

// Assertions disable on rst_ni, which Verilator counts as a synchronous use
// of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module tnl_top
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
    parameter int unsigned SQ_ENTRIES   = DEF_SQ_ENTRIES,
    parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
    parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
    parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
    parameter int unsigned MISS_QUEUE_ENTRIES = DEF_MISS_QUEUE_ENTRIES,
    parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter int unsigned DTLB_ENTRIES = DEF_DTLB_ENTRIES,
    parameter int unsigned PTW_WALKS    = DEF_PTW_WALKS,
    parameter int unsigned ROB_ENTRIES  = DEF_ROB_ENTRIES,
    parameter int unsigned PMP_ENTRIES  = DEF_PMP_ENTRIES,
    parameter int unsigned PMA_REGIONS  = DEF_PMA_REGIONS,
    parameter int unsigned LRSC_WINDOW  = DEF_LRSC_WINDOW,
    // Derived
    localparam int unsigned PMP_SLOTS   = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic          [DISPATCH_WIDTH-1:0] dispatch_valid_i,
    input  dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop_i,
    output lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq_o,
    output sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq_o,
    output logic          [   LQ_CNT_BITS-1:0] lq_free_o,
    output logic          [   SQ_CNT_BITS-1:0] sq_free_o,

    // Issue
    input  logic        [LOAD_PIPES-1:0] issue_load_valid_i,
    input  issue_load_t [LOAD_PIPES-1:0] issue_load_i,
    output logic        [LOAD_PIPES-1:0] issue_load_ready_o,
    input  logic                         issue_sta_valid_i,
    input  issue_sta_t                   issue_sta_i,
    output logic                         issue_sta_ready_o,
    input  logic                         issue_std_valid_i,
    input  issue_std_t                   issue_std_i,
    output logic                         issue_std_ready_o,

    // Results
    output wakeup_t        [LOAD_PIPES-1:0] wakeup_o,
    output writeback_t     [LOAD_PIPES-1:0] writeback_o,
    output completion_t    [  LOAD_PIPES:0] completion_o,
    output flush_request_t                  flush_request_o,

    // ROB control
    input  rob_tag_t commit_ptr_i,
    input  logic     flush_valid_i,
    input  rob_tag_t flush_rob_i,
    input  logic     kill_i,
    output logic     nonint_o,

    // Translation state
    input  satp_t                                            satp_i,
    input  priv_e                                            priv_i,
    input  logic                                             mxr_i,
    input  logic                                             sum_i,
    input  pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg_i,
    input  logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr_i,
    input  pma_region_t [PMA_REGIONS-1:0]                    pma_i,
    input  logic                                             sfence_valid_i,
    input  sfence_t                                          sfence_i,
    output logic                                             sfence_ready_o,

    // Walker
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,
    input  logic      walk_rsp_valid_i,
    input  walk_rsp_t walk_rsp_i,
    output logic      walk_sfence_valid_o,
    output sfence_t   walk_sfence_o,

    // L2 channels
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output l2_req_t l2_req_o,
    output logic    l2_rsp_valid_o,
    input  logic    l2_rsp_ready_i,
    output l2_rsp_t l2_rsp_o,
    output logic l2_ack_out_valid_o,
    output l2_ack_out_t l2_ack_out_o,
    input  logic    l2_snp_valid_i,
    output logic    l2_snp_ready_o,
    input  l2_snp_t l2_snp_i,
    input  logic    l2_gnt_valid_i,
    output logic    l2_gnt_ready_o,
    input  l2_gnt_t l2_gnt_i,
    input logic l2_ack_in_valid_i,
    input l2_ack_in_t l2_ack_in_i,

    // Imprecise errors
    output bus_error_t bus_error_o
);

  localparam int unsigned TLB_PORTS = LOAD_PIPES + 1;
  localparam int unsigned STA_PORT = LOAD_PIPES;

  // ===========================================================================
  // Wires
  // ===========================================================================
  flush_t                                              flush;
  flush_t                                              flush_now;
  lq_alloc_t        [DISPATCH_WIDTH-1:0]               lq_alloc;
  sq_alloc_t        [DISPATCH_WIDTH-1:0]               sq_alloc;
  lq_tag_t                                             lq_head;
  lq_tag_t                                             lq_tail;
  sq_tag_t                                             sq_head;
  sq_tag_t                                             sq_tail;
  sq_tag_t                                             sq_commit;
  logic                                                sq_committing;
  logic                                                sq_release;

  // Load pipes and LQ
  logic             [    LOAD_PIPES-1:0]               replay_claim;
  lq_replay_t       [    LOAD_PIPES-1:0]               replay;
  lq_issue_upd_t    [    LOAD_PIPES-1:0]               issue_upd;
  lq_probe_t        [    LOAD_PIPES-1:0]               probe;
  lq_result_t       [    LOAD_PIPES-1:0]               result;
  logic             [    LOAD_PIPES-1:0]               order_cancel;

  // Results before the flush filter
  writeback_t       [    LOAD_PIPES-1:0]               writeback;
  completion_t      [      LOAD_PIPES:0]               completion;
  flush_request_t                                      flush_request;
  logic             [DISPATCH_WIDTH-1:0]               mdp_dispatch_valid;

  // Store-address pipe
  sta_update_t                                         sta_update;
  sta_search_done_t                                    sta_done;
  logic                                                sta_reissue_claim;
  lq_replay_t                                          sta_reissue;

  // Translation
  dtlb_req_t        [     TLB_PORTS-1:0]               dtlb_req;
  dtlb_rsp_t        [     TLB_PORTS-1:0]               dtlb_rsp;
  pmp_req_t         [     TLB_PORTS-1:0]               pmp_req;
  pmp_rsp_t         [     TLB_PORTS-1:0]               pmp_rsp;
  walk_done_t                                          walk_done;
  logic                                                walk_slot_free;

  // Forwarding
  fwd_req_t         [    LOAD_PIPES-1:0]               fwd_req;
  logic             [    LOAD_PIPES-1:0][PPN_BITS-1:0] fwd_ppn;
  sq_fwd_rsp_t      [    LOAD_PIPES-1:0]               sq_fwd_rsp;
  sb_fwd_rsp_t      [    LOAD_PIPES-1:0]               sb_fwd_rsp;

  // Data cache load ports
  dc_load_req_t     [    LOAD_PIPES-1:0]               dc_load_req;
  logic             [    LOAD_PIPES-1:0]               dc_load_gnt;
  logic             [    LOAD_PIPES-1:0][PPN_BITS-1:0] dc_load_ppn;
  dc_load_rsp_t     [    LOAD_PIPES-1:0]               dc_load_rsp;

  // Misses
  miss_req_t        [    LOAD_PIPES-1:0]               miss_req;
  miss_rsp_t        [    LOAD_PIPES-1:0]               miss_rsp;
  miss_grant_t                                           miss_grant;
  logic             [    LQ_ENTRIES-1:0]               lq_kill;
  mshr_wake_t                                          mshr_wake;
  logic                                                mshr_release;

  // Store buffer
  sq_commit_t                                          sq_to_sb;
  logic                                                sq_to_sb_ready;
  logic                                                sb_empty;
  logic                                                sq_committed_empty;
  own_req_t                                            own_req;
  logic                                                own_req_ready;
  own_rsp_t                                            own_rsp;
  own_drop_t                                           own_drop;
  dc_drain_req_t                                       drain_req;
  logic             [      DC_BANKS-1:0]               drain_gnt;
  dc_lock_t                                            sb_lock;
  sb_keep_t         [    SB_ENTRIES-1:0]               sb_keep;
  logic                                                sb_head_ready;
  logic                                                sfence_wait;
  logic                                                barrier_wait;

  // Coherence side
  coh_req_t                                            coh_req;
  logic                                                coh_ready;
  coh_rsp_t                                            coh_rsp;
  dc_fill_t                                            fill;
  line_event_t                                         line_event;

  // Data arriving on the STD port, for loads waiting on it
  logic                                                std_fire;

  // Ops at the ROB head
  head_op_t                                            head_op;
  head_result_t                                        amo_result;
  logic                                                amo_result_ready;
  head_result_t                                        io_result;
  logic                                                io_result_ready;
  lq_barrier_t                                         barrier;
  logic                                                drained;
  logic                                                amo_nonint;
  logic                                                io_nonint;
  logic                                                walk_nonint;
  logic                                                amo_drain_wait;
  logic                                                io_drain_wait;
  amo_sta_req_t                                        amo_sta_req;
  logic                                                amo_sta_ready;
  sq_head_t                                            sq_head_info;
  sb_atomic_req_t                                      atomic_req;
  logic                                                atomic_req_ready;
  sb_atomic_write_t                                    atomic_write;
  sb_atomic_rsp_t                                      atomic_rsp;
  dc_drain_rdata_t                                     drain_rdata;
  dc_lock_t                                            amo_lock;
  lock_wait_t                                          lock_wait;

  // Uncached path
  io_req_t                                             io_req;
  logic                                                io_req_ready;
  io_rsp_t                                             io_rsp;
  io_store_t                                           io_store;
  logic                                                io_store_done;

  // Store-set prediction
  mdp_pred_t        [DISPATCH_WIDTH-1:0]               mdp_pred;
  mdp_train_t                                          mdp_train;
  mdp_train_t                                          mdp_cancel;
  lq_tag_t          [    LOAD_PIPES-1:0]               pred_lq;
  store_pred_t      [    LOAD_PIPES-1:0]               store_pred;

  // The SQ counts a store as committed only from the cycle after the commit
  // pointer passes it, so a store passed in this cycle holds drained low too.
  assign drained      = sb_empty && sq_committed_empty && !sq_committing;
  assign barrier_wait = amo_drain_wait || io_drain_wait;
  assign nonint_o     = amo_nonint || io_nonint || walk_nonint;

  // ===========================================================================
  // Allocation
  // ===========================================================================
  tnl_alloc #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_alloc (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_uop_i  (dispatch_uop_i),
      .dispatch_lq_o   (dispatch_lq_o),
      .dispatch_sq_o   (dispatch_sq_o),
      .lq_free_o       (lq_free_o),
      .sq_free_o       (sq_free_o),
      .commit_ptr_i    (commit_ptr_i),
      .flush_valid_i   (flush_valid_i),
      .flush_rob_i     (flush_rob_i),
      .kill_i          (kill_i),
      .sq_release_i    (sq_release),
      .flush_now_o     (flush_now),
      .flush_o         (flush),
      .lq_alloc_o      (lq_alloc),
      .sq_alloc_o      (sq_alloc),
      .lq_head_o       (lq_head),
      .lq_tail_o       (lq_tail),
      .sq_head_o       (sq_head),
      .sq_tail_o       (sq_tail),
      .sq_commit_o     (sq_commit),
      .sq_committing_o (sq_committing)
  );

  // ===========================================================================
  // Load pipes
  // ===========================================================================
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_load_pipe
    tnl_pipe #(
        .PIPE_ID (pipe),
        .IS_STORE(1'b0)
    ) u_pipe (
        .clk_i         (clk_i),
        .rst_ni        (rst_ni),
        .flush_i       (flush),
        .commit_ptr_i  (commit_ptr_i),
        .issue_valid_i (issue_load_valid_i[pipe]),
        .issue_load_i  (issue_load_i[pipe]),
        .issue_sta_i   ('0),
        .issue_ready_o (issue_load_ready_o[pipe]),
        .replay_claim_i(replay_claim[pipe]),
        .replay_i      (replay[pipe]),
        .barrier_i     (barrier),
        .pred_lq_o     (pred_lq[pipe]),
        .pred_i        (store_pred[pipe]),
        .issue_upd_o   (issue_upd[pipe]),
        .probe_o       (probe[pipe]),
        .result_o      (result[pipe]),
        .order_cancel_i(order_cancel[pipe]),
        .dtlb_req_o    (dtlb_req[pipe]),
        .dtlb_rsp_i    (dtlb_rsp[pipe]),
        .pmp_req_o     (pmp_req[pipe]),
        .pmp_rsp_i     (pmp_rsp[pipe]),
        .dc_req_o      (dc_load_req[pipe]),
        .dc_gnt_i      (dc_load_gnt[pipe]),
        .dc_ppn_o      (dc_load_ppn[pipe]),
        .dc_rsp_i      (dc_load_rsp[pipe]),
        .fwd_req_o     (fwd_req[pipe]),
        .fwd_ppn_o     (fwd_ppn[pipe]),
        .sq_fwd_i      (sq_fwd_rsp[pipe]),
        .sb_fwd_i      (sb_fwd_rsp[pipe]),
        .miss_req_o    (miss_req[pipe]),
        .miss_rsp_i    (miss_rsp[pipe]),
        .sta_o         (),
        .wakeup_o      (wakeup_o[pipe]),
        .writeback_o   (writeback[pipe]),
        .completion_o  (completion[pipe])
    );
  end

  // ===========================================================================
  // Store-address pipe
  // ===========================================================================
  tnl_pipe #(
      .PIPE_ID (STA_PORT),
      .IS_STORE(1'b1)
  ) u_sta_pipe (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush),
      .commit_ptr_i  (commit_ptr_i),
      .issue_valid_i (issue_sta_valid_i),
      .issue_load_i  ('0),
      .issue_sta_i   (issue_sta_i),
      .issue_ready_o (issue_sta_ready_o),
      .replay_claim_i(sta_reissue_claim),
      .replay_i      (sta_reissue),
      .barrier_i     ('0),
      .pred_lq_o     (),
      .pred_i        ('0),
      .issue_upd_o   (),
      .probe_o       (),
      .result_o      (),
      .order_cancel_i(1'b0),
      .dtlb_req_o    (dtlb_req[STA_PORT]),
      .dtlb_rsp_i    (dtlb_rsp[STA_PORT]),
      .pmp_req_o     (pmp_req[STA_PORT]),
      .pmp_rsp_i     (pmp_rsp[STA_PORT]),
      .dc_req_o      (),
      .dc_gnt_i      (1'b0),
      .dc_ppn_o      (),
      .dc_rsp_i      ('0),
      .fwd_req_o     (),
      .fwd_ppn_o     (),
      .sq_fwd_i      ('0),
      .sb_fwd_i      ('0),
      .miss_req_o    (),
      .miss_rsp_i    ('0),
      .sta_o         (sta_update),
      .wakeup_o      (),
      .writeback_o   (),
      .completion_o  ()
  );

  // ===========================================================================
  // Translation
  // ===========================================================================
  tnl_dtlb #(
      .DTLB_ENTRIES(DTLB_ENTRIES),
      .PTW_WALKS   (PTW_WALKS),
      .PMP_ENTRIES (PMP_ENTRIES),
      .PMA_REGIONS (PMA_REGIONS),
      .PORTS       (TLB_PORTS)
  ) u_dtlb (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .flush_now_i         (flush_now),
      .flush_i             (flush),
      .commit_ptr_i        (commit_ptr_i),
      .satp_i              (satp_i),
      .priv_i              (priv_i),
      .mxr_i               (mxr_i),
      .sum_i               (sum_i),
      .pmp_cfg_i           (pmp_cfg_i),
      .pmp_addr_i          (pmp_addr_i),
      .pma_i               (pma_i),
      .sfence_valid_i      (sfence_valid_i),
      .sfence_i            (sfence_i),
      .sfence_ready_o      (sfence_ready_o),
      .sb_empty_i          (sb_empty),
      .sq_committed_empty_i(sq_committed_empty),
      .sfence_wait_o       (sfence_wait),
      .req_i               (dtlb_req),
      .rsp_o               (dtlb_rsp),
      .pmp_req_i           (pmp_req),
      .pmp_rsp_o           (pmp_rsp),
      .walk_req_valid_o    (walk_req_valid_o),
      .walk_req_ready_i    (walk_req_ready_i),
      .walk_req_o          (walk_req_o),
      .walk_rsp_valid_i    (walk_rsp_valid_i),
      .walk_rsp_i          (walk_rsp_i),
      .walk_sfence_valid_o (walk_sfence_valid_o),
      .walk_sfence_o       (walk_sfence_o),
      .walk_done_o         (walk_done),
      .walk_slot_free_o    (walk_slot_free),
      .nonint_o            (walk_nonint)
  );

  // ===========================================================================
  // Load queue
  // ===========================================================================
  assign std_fire = issue_std_valid_i && issue_std_ready_o;

  tnl_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_lq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .commit_ptr_i       (commit_ptr_i),
      .lq_alloc_i         (lq_alloc),
      .lq_head_i          (lq_head),
      .lq_tail_i          (lq_tail),
      .sq_head_i          (sq_head),
      .replay_claim_o     (replay_claim),
      .replay_o           (replay),
      .issue_upd_i        (issue_upd),
      .probe_i            (probe),
      .result_i           (result),
      .order_cancel_o     (order_cancel),
      .sta_i              (sta_update),
      .sta_done_o         (sta_done),
      .flush_request_o    (flush_request),
      .std_valid_i        (std_fire),
      .std_sq_i           (issue_std_i.sq),
      .walk_done_i        (walk_done),
      .walk_slot_free_i   (walk_slot_free),
      .mshr_wake_i        (mshr_wake),
      .mshr_release_i     (mshr_release),
      .miss_grant_i       (miss_grant),
      .kill_o             (lq_kill),
      .line_event_i       (line_event),
      .mdp_pred_i         (mdp_pred),
      .pred_lq_i          (pred_lq),
      .pred_o             (store_pred),
      .mdp_train_o        (mdp_train),
      .mdp_cancel_o       (mdp_cancel),
      .head_op_o          (head_op),
      .barrier_o          (barrier),
      .head_result_i      (amo_result),
      .head_result_ready_o(amo_result_ready),
      .io_result_i        (io_result),
      .io_result_ready_o  (io_result_ready)
  );

  // ===========================================================================
  // Store queue
  // ===========================================================================
  tnl_sq #(
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_sq (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush),
      .sq_alloc_i       (sq_alloc),
      .sq_head_i        (sq_head),
      .sq_tail_i        (sq_tail),
      .sq_commit_i      (sq_commit),
      .std_valid_i      (issue_std_valid_i),
      .std_i            (issue_std_i),
      .std_ready_o      (issue_std_ready_o),
      .sta_i            (sta_update),
      .sta_done_i       (sta_done),
      .completion_o     (completion[STA_PORT]),
      .commit_ptr_i     (commit_ptr_i),
      .reissue_claim_o  (sta_reissue_claim),
      .reissue_o        (sta_reissue),
      .amo_sta_req_i    (amo_sta_req),
      .amo_sta_ready_o  (amo_sta_ready),
      .head_o           (sq_head_info),
      .fwd_req_i        (fwd_req),
      .fwd_ppn_i        (fwd_ppn),
      .fwd_rsp_o        (sq_fwd_rsp),
      .commit_o         (sq_to_sb),
      .commit_ready_i   (sq_to_sb_ready),
      .release_o        (sq_release),
      .committed_empty_o(sq_committed_empty)
  );

  // ===========================================================================
  // Store buffer
  // ===========================================================================
  tnl_sb #(
      .SB_ENTRIES (SB_ENTRIES),
      .LOAD_PIPES (LOAD_PIPES),
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS)
  ) u_sb (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .commit_i          (sq_to_sb),
      .commit_ready_o    (sq_to_sb_ready),
      .fwd_req_i         (fwd_req),
      .fwd_ppn_i         (fwd_ppn),
      .fwd_rsp_o         (sb_fwd_rsp),
      .own_req_o         (own_req),
      .own_req_ready_i   (own_req_ready),
      .own_rsp_i         (own_rsp),
      .own_drop_i        (own_drop),
      .line_event_i      (line_event),
      .drain_o           (drain_req),
      .drain_gnt_i       (drain_gnt),
      .lock_o            (sb_lock),
      .keep_o            (sb_keep),
      .head_ready_o      (sb_head_ready),
      .atomic_req_i      (atomic_req),
      .atomic_req_ready_o(atomic_req_ready),
      .atomic_write_i    (atomic_write),
      .atomic_rsp_o      (atomic_rsp),
      .drain_rdata_i     (drain_rdata),
      .io_store_o        (io_store),
      .io_store_done_i   (io_store_done),
      .lock_wait_i       (lock_wait),
      .sfence_wait_i     (sfence_wait),
      .barrier_wait_i    (barrier_wait),
      .empty_o           (sb_empty)
  );

  // ===========================================================================
  // Atomics and barriers at the ROB head
  // ===========================================================================
  tnl_amo #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) u_amo (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .commit_ptr_i       (commit_ptr_i),
      .kill_i             (kill_i),
      .flush_i            (flush_now),
      .nonint_o           (amo_nonint),
      .head_op_i          (head_op),
      .head_result_o      (amo_result),
      .head_result_ready_i(amo_result_ready),
      .drained_i          (drained),
      .drain_wait_o       (amo_drain_wait),
      .amo_sta_req_o      (amo_sta_req),
      .amo_sta_ready_i    (amo_sta_ready),
      .sq_head_i          (sq_head_info),
      .atomic_req_o       (atomic_req),
      .atomic_req_ready_i (atomic_req_ready),
      .atomic_rsp_i       (atomic_rsp),
      .atomic_write_o     (atomic_write),
      .amo_lock_o         (amo_lock),
      .lock_wait_i        (lock_wait),
      .line_event_i       (line_event)
  );

  // ===========================================================================
  // Uncached path
  // ===========================================================================
  tnl_io u_io (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .head_op_i        (head_op),
      .commit_ptr_i     (commit_ptr_i),
      .flush_i          (flush_now),
      .drained_i        (drained),
      .nonint_o         (io_nonint),
      .drain_wait_o     (io_drain_wait),
      .io_result_o      (io_result),
      .io_result_ready_i(io_result_ready),
      .io_req_o         (io_req),
      .io_req_ready_i   (io_req_ready),
      .io_rsp_i         (io_rsp),
      .io_store_i       (io_store),
      .io_store_done_o  (io_store_done)
  );

  // ===========================================================================
  // Store-set predictor
  // ===========================================================================
  // A group offered in a flush cycle is dropped by the allocation, so the
  // predictor must not record it either.
  assign mdp_dispatch_valid = flush_now.valid ? '0 : dispatch_valid_i;

  tnl_mdp #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_mdp (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(mdp_dispatch_valid),
      .dispatch_uop_i  (dispatch_uop_i),
      .dispatch_lq_i   (dispatch_lq_o),
      .dispatch_sq_i   (dispatch_sq_o),
      .flush_i         (flush),
      .sta_done_i      (sta_done),
      .mdp_train_i     (mdp_train),
      .mdp_cancel_i    (mdp_cancel),
      .mdp_pred_o      (mdp_pred)
  );

  // ===========================================================================
  // Data cache
  // ===========================================================================
  tnl_dcache #(
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS),
      .LOAD_PIPES (LOAD_PIPES),
      .SB_ENTRIES (SB_ENTRIES)
  ) u_dcache (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .load_req_i   (dc_load_req),
      .load_gnt_o   (dc_load_gnt),
      .load_ppn_i   (dc_load_ppn),
      .load_rsp_o   (dc_load_rsp),
      .fill_i       (fill),
      .drain_i      (drain_req),
      .drain_gnt_o  (drain_gnt),
      .sb_lock_i    (sb_lock),
      .amo_lock_i   (amo_lock),
      .lock_wait_o  (lock_wait),
      .keep_i       (sb_keep),
      .sb_head_ready_i(sb_head_ready),
      .drain_rdata_o(drain_rdata),
      .coh_req_i    (coh_req),
      .coh_ready_o  (coh_ready),
      .coh_rsp_o    (coh_rsp),
      .line_event_o (line_event)
  );

  // ===========================================================================
  // Miss handling and L2 channels
  // ===========================================================================
  tnl_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LOAD_PIPES  (LOAD_PIPES),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .SB_ENTRIES  (SB_ENTRIES),
      .LQ_ENTRIES  (LQ_ENTRIES),
      .QUEUE_ENTRIES(MISS_QUEUE_ENTRIES)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .miss_req_i        (miss_req),
      .miss_rsp_o        (miss_rsp),
      .miss_grant_o      (miss_grant),
      .flush_i           (flush.valid),
      .lq_kill_i         (lq_kill),
      .own_req_i         (own_req),
      .own_req_ready_o   (own_req_ready),
      .own_rsp_o         (own_rsp),
      .wake_o            (mshr_wake),
      .release_o         (mshr_release),
      .coh_req_o         (coh_req),
      .coh_ready_i       (coh_ready),
      .coh_rsp_i         (coh_rsp),
      .fill_o            (fill),
      .l2_req_valid_o    (l2_req_valid_o),
      .l2_req_ready_i    (l2_req_ready_i),
      .l2_req_o          (l2_req_o),
      .l2_rsp_valid_o    (l2_rsp_valid_o),
      .l2_rsp_ready_i    (l2_rsp_ready_i),
      .l2_rsp_o          (l2_rsp_o),
      .l2_ack_out_valid_o(l2_ack_out_valid_o),
      .l2_ack_out_o      (l2_ack_out_o),
      .l2_snp_valid_i    (l2_snp_valid_i),
      .l2_snp_ready_o    (l2_snp_ready_o),
      .l2_snp_i          (l2_snp_i),
      .l2_gnt_valid_i    (l2_gnt_valid_i),
      .l2_gnt_ready_o    (l2_gnt_ready_o),
      .l2_gnt_i          (l2_gnt_i),
      .l2_ack_in_valid_i (l2_ack_in_valid_i),
      .l2_ack_in_i       (l2_ack_in_i),
      .io_req_i          (io_req),
      .io_req_ready_o    (io_req_ready),
      .io_rsp_o          (io_rsp),
      .bus_error_o       (bus_error_o),
      .own_drop_o        (own_drop)
  );

  // ===========================================================================
  // Result filter in the cycle after a flush
  // ===========================================================================
  // The units see the registered flush, so their result registers of that
  // cycle were loaded before they knew of it. A removed load's data becomes a
  // cancel, which still closes its wakeup, and its completion and flush
  // request are dropped.
  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      writeback_o[pipe] = writeback[pipe];
      if (pipe_killed(writeback[pipe].valid, writeback[pipe].rob, flush)) begin
        writeback_o[pipe].cancel = 1'b1;
      end
    end
    for (int unsigned port = 0; port <= LOAD_PIPES; port++) begin
      completion_o[port] = completion[port];
      if (pipe_killed(completion[port].valid, completion[port].rob, flush)) begin
        completion_o[port].valid = 1'b0;
      end
    end
    flush_request_o = flush_request;
    if (pipe_killed(flush_request.valid, flush_request.rob, flush)) begin
      flush_request_o.valid = 1'b0;
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  // An op that looks up and is not removed by a flush is in flight, so the
  // ports must still equal the DTLB's translation input register, which holds
  // their values of the cycle before. Removed ops may look up in the cycle of
  // the flush and the one after it, when the core may already change them.
`ifndef SYNTHESIS
  typedef struct packed {
    satp_t                                   satp;
    priv_e                                   priv;
    logic                                    mxr;
    logic                                    sum;
    pmp_cfg_t [PMP_SLOTS-1:0]                pmp_cfg;
    logic [PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr;
    pma_region_t [PMA_REGIONS-1:0]           pma;
  } xlate_inputs_t;

  logic          [TLB_PORTS-1:0] live_lookup;
  xlate_inputs_t                 xlate_inputs;

  always_comb begin
    for (int unsigned port = 0; port < TLB_PORTS; port++) begin
      live_lookup[port] = dtlb_req[port].valid
          && !pipe_killed(1'b1, dtlb_req[port].rob, flush_now)
          && !pipe_killed(1'b1, dtlb_req[port].rob, flush);
    end
  end

  // The single PMP entry of a build without PMP is ignored
  assign xlate_inputs = '{
      satp: satp_i,
      priv: priv_i,
      mxr: mxr_i,
      sum: sum_i,
      pmp_cfg: (PMP_ENTRIES != 0) ? pmp_cfg_i : '0,
      pmp_addr: (PMP_ENTRIES != 0) ? pmp_addr_i : '0,
      pma: pma_i
  };
`endif

  `TNL_ASSERT(xlate_stable_in_flight, live_lookup != '0 |-> $stable(xlate_inputs))

  // Drained holds no store that the SQ counts as committed a cycle later
  `TNL_ASSERT(drained_without_late_store, drained |=> sq_committed_empty)

  // ===========================================================================
  // Parameter range
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (LQ_ENTRIES >= 4 && LQ_ENTRIES <= 128)
    else $fatal(1, "LQ_ENTRIES out of range");
    assert (SQ_ENTRIES >= 4 && SQ_ENTRIES <= 96)
    else $fatal(1, "SQ_ENTRIES out of range");
    assert (SB_ENTRIES >= 2 && SB_ENTRIES <= 16)
    else $fatal(1, "SB_ENTRIES out of range");
    assert (LOAD_PIPES >= 1 && LOAD_PIPES <= MAX_PIPES)
    else $fatal(1, "LOAD_PIPES out of range");
    assert (MSHR_ENTRIES >= 2 && MSHR_ENTRIES <= 32)
    else $fatal(1, "MSHR_ENTRIES out of range");
    assert (WBB_ENTRIES >= 1 && WBB_ENTRIES <= 4)
    else $fatal(1, "WBB_ENTRIES out of range");
    assert (MISS_QUEUE_ENTRIES >= 2 && MISS_QUEUE_ENTRIES <= 16)
    else $fatal(1, "MISS_QUEUE_ENTRIES out of range");
    assert (DCACHE_WAYS >= 2 && DCACHE_WAYS <= MAX_WAYS)
    else $fatal(1, "DCACHE_WAYS out of range");
    assert (DCACHE_SETS >= 2 && DCACHE_SETS <= 64)
    else $fatal(1, "DCACHE_SETS out of range");
    assert (DTLB_ENTRIES >= 4 && DTLB_ENTRIES <= 64)
    else $fatal(1, "DTLB_ENTRIES out of range");
    assert (PTW_WALKS >= 1 && PTW_WALKS <= 4)
    else $fatal(1, "PTW_WALKS out of range");
    assert (ROB_ENTRIES >= 32 && ROB_ENTRIES <= 512)
    else $fatal(1, "ROB_ENTRIES out of range");
  end
`endif

  logic unused_params;
  assign unused_params = ^{ROB_ENTRIES};

endmodule
// verilator lint_on SYNCASYNCNET
