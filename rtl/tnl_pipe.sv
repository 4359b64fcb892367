// =============================================================================
// tnl_pipe.sv : load or store-address pipeline
// =============================================================================

`include "tnl_assert.svh"

module tnl_pipe
  import tnl_pkg::*;
#(
    parameter int unsigned PIPE_ID  = 0,
    parameter bit          IS_STORE = 1'b0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input flush_t   flush_i,
    input rob_tag_t commit_ptr_i,

    // Issue
    input  logic        issue_valid_i,
    input  issue_load_t issue_load_i,
    input  issue_sta_t  issue_sta_i,
    output logic        issue_ready_o,

    // LQ
    input  logic          replay_claim_i,
    input  lq_replay_t    replay_i,
    input  lq_barrier_t   barrier_i,
    output lq_tag_t       pred_lq_o,
    input  store_pred_t   pred_i,
    output lq_issue_upd_t issue_upd_o,
    output lq_probe_t     probe_o,
    output lq_result_t    result_o,
    input  logic          order_cancel_i,

    // Translation
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,
    output pmp_req_t  pmp_req_o,
    input  pmp_rsp_t  pmp_rsp_i,

    // Data cache
    output dc_load_req_t                dc_req_o,
    input  logic                        dc_gnt_i,
    output logic         [PPN_BITS-1:0] dc_ppn_o,
    input  dc_load_rsp_t                dc_rsp_i,

    // Forwarding
    output fwd_req_t                   fwd_req_o,
    output logic        [PPN_BITS-1:0] fwd_ppn_o,
    input  sq_fwd_rsp_t                sq_fwd_i,
    input  sb_fwd_rsp_t                sb_fwd_i,

    // Misses
    output miss_req_t miss_req_o,
    input  miss_rsp_t miss_rsp_i,

    // Store address to the SQ and the LQ search
    output sta_update_t sta_o,

    // Results
    output wakeup_t     wakeup_o,
    output writeback_t  writeback_o,
    output completion_t completion_o
);

  pipe_pass_t   pass;
  logic         stall;
  pipe_lookup_t lookup;
  logic         first_ok;

  // ===========================================================================
  // S0
  // ===========================================================================
  tnl_pipe_agu #(
      .IS_STORE(IS_STORE)
  ) u_agu (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .flush_i       (flush_i),
      .issue_valid_i (issue_valid_i),
      .issue_load_i  (issue_load_i),
      .issue_sta_i   (issue_sta_i),
      .issue_ready_o (issue_ready_o),
      .replay_claim_i(replay_claim_i),
      .replay_i      (replay_i),
      .stall_i       (stall),
      .pass_o        (pass),
      .pred_lq_o     (pred_lq_o)
  );

  // ===========================================================================
  // S1 and S2
  // ===========================================================================
  tnl_pipe_xlate #(
      .IS_STORE(IS_STORE)
  ) u_xlate (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .flush_i    (flush_i),
      .pass_i     (pass),
      .stall_o    (stall),
      .barrier_i  (barrier_i),
      .pred_i     (pred_i),
      .issue_upd_o(issue_upd_o),
      .probe_o    (probe_o),
      .dtlb_req_o (dtlb_req_o),
      .dtlb_rsp_i (dtlb_rsp_i),
      .pmp_req_o  (pmp_req_o),
      .dc_req_o   (dc_req_o),
      .dc_gnt_i   (dc_gnt_i),
      .dc_ppn_o   (dc_ppn_o),
      .dc_rsp_i   (dc_rsp_i),
      .fwd_req_o  (fwd_req_o),
      .fwd_ppn_o  (fwd_ppn_o),
      .sq_fwd_i   (sq_fwd_i),
      .sb_fwd_i   (sb_fwd_i),
      .first_ok_i (first_ok),
      .lookup_o   (lookup)
  );

  // ===========================================================================
  // S3 and writeback
  // ===========================================================================
  tnl_pipe_result #(
      .IS_STORE(IS_STORE)
  ) u_result (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .flush_i     (flush_i),
      .lookup_i    (lookup),
      .first_ok_o  (first_ok),
      .pmp_rsp_i   (pmp_rsp_i),
      .miss_req_o  (miss_req_o),
      .miss_rsp_i  (miss_rsp_i),
      .cancel_i    (order_cancel_i),
      .result_o    (result_o),
      .sta_o       (sta_o),
      .wakeup_o    (wakeup_o),
      .writeback_o (writeback_o),
      .completion_o(completion_o)
  );

  // ===========================================================================
  // Checks
  // ===========================================================================
  if (!IS_STORE) begin : g_load_checks
    `TNL_ASSERT(load_pipe_never_stalls, !stall)
  end

  `TNL_ASSERT(waiting_pass_not_completed,
              result_o.valid && result_o.wait_reason != WAIT_NONE |-> !result_o.completed)
  `TNL_ASSERT(completion_with_result, completion_o.valid == (result_o.valid && result_o.completed))

  // The DTLB compares the commit pointer itself
  logic unused_pipe;
  assign unused_pipe = ^{PIPE_ID, commit_ptr_i};

endmodule
