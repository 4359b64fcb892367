// =============================================================================
// tnl_lq.sv : load queue, entry control and address halves
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = DEF_LQ_ENTRIES,
    parameter int unsigned SQ_ENTRIES = DEF_SQ_ENTRIES,
    parameter int unsigned LOAD_PIPES = DEF_LOAD_PIPES
) (
    input logic     clk_i,
    input logic     rst_ni,
    input flush_t   flush_i,
    input rob_tag_t commit_ptr_i,

    // Allocation
    input lq_alloc_t [DISPATCH_WIDTH-1:0] lq_alloc_i,
    input lq_tag_t                        lq_head_i,
    input lq_tag_t                        lq_tail_i,
    input sq_tag_t                        sq_head_i,

    // Load pipes
    output logic          [LOAD_PIPES-1:0] replay_claim_o,
    output lq_replay_t    [LOAD_PIPES-1:0] replay_o,
    input  lq_issue_upd_t [LOAD_PIPES-1:0] issue_upd_i,
    input  lq_probe_t     [LOAD_PIPES-1:0] probe_i,
    input  lq_result_t    [LOAD_PIPES-1:0] result_i,
    output logic          [LOAD_PIPES-1:0] order_cancel_o,

    // Store-address search
    input  sta_update_t      sta_i,
    output sta_search_done_t sta_done_o,
    output flush_request_t   flush_request_o,

    // Wake events
    input logic        std_valid_i,
    input sq_tag_t     std_sq_i,
    input walk_done_t  walk_done_i,
    input logic        walk_slot_free_i,
    input mshr_wake_t  mshr_wake_i,
    input logic        mshr_release_i,
    input miss_grant_t miss_grant_i,
    output logic [LQ_ENTRIES-1:0] kill_o,
    input line_event_t line_event_i,

    // Store-set prediction
    input  mdp_pred_t   [DISPATCH_WIDTH-1:0] mdp_pred_i,
    input  lq_tag_t     [    LOAD_PIPES-1:0] pred_lq_i,
    output store_pred_t [    LOAD_PIPES-1:0] pred_o,
    output mdp_train_t                       mdp_train_o,
    output mdp_train_t                       mdp_cancel_o,

    // Ops at the ROB head
    output head_op_t     head_op_o,
    output lq_barrier_t  barrier_o,
    input  head_result_t head_result_i,
    output logic         head_result_ready_o,
    input  head_result_t io_result_i,
    output logic         io_result_ready_o
);

  localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES);

  // The entry control and the recorded addresses are laid out as two units,
  // so only the per-entry state that the searches read crosses between them.
  logic      [ LQ_ENTRIES-1:0] valid;
  logic      [ LQ_ENTRIES-1:0] wrap;
  rob_tag_t  [ LQ_ENTRIES-1:0] rob;
  logic      [ LQ_ENTRIES-1:0] in_pipe;
  logic      [ LQ_ENTRIES-1:0] done;
  logic      [ LQ_ENTRIES-1:0] fwd_valid;
  sq_tag_t   [ LQ_ENTRIES-1:0] fwd_oldest;
  logic      [ LQ_ENTRIES-1:0] read_memory;
  logic      [ LQ_ENTRIES-1:0] exc;
  logic      [ LQ_ENTRIES-1:0] selected;
  logic      [ LQ_ENTRIES-1:0] allocate;
  mem_part_t                   head_part;
  logic                        head_read;
  logic      [LQ_PTR_BITS-1:0] head_read_index;
  logic      [LQ_PTR_BITS-1:0] flush_index;

  // ===========================================================================
  // Entry state, replay, wake-up and head ops
  // ===========================================================================
  tnl_lq_ctrl #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_ctrl (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush_i),
      .commit_ptr_i       (commit_ptr_i),
      .lq_alloc_i         (lq_alloc_i),
      .lq_head_i          (lq_head_i),
      .lq_tail_i          (lq_tail_i),
      .sq_head_i          (sq_head_i),
      .replay_claim_o     (replay_claim_o),
      .replay_o           (replay_o),
      .issue_upd_i        (issue_upd_i),
      .result_i           (result_i),
      .sta_valid_i        (sta_i.valid),
      .sta_sq_i           (sta_i.sq),
      .sta_done_i         (sta_done_o),
      .std_valid_i        (std_valid_i),
      .std_sq_i           (std_sq_i),
      .walk_done_i        (walk_done_i),
      .walk_slot_free_i   (walk_slot_free_i),
      .mshr_wake_i        (mshr_wake_i),
      .mshr_release_i     (mshr_release_i),
      .miss_grant_i       (miss_grant_i),
      .kill_o             (kill_o),
      .mdp_pred_i         (mdp_pred_i),
      .pred_lq_i          (pred_lq_i),
      .pred_o             (pred_o),
      .head_op_o          (head_op_o),
      .barrier_o          (barrier_o),
      .head_result_i      (head_result_i),
      .head_result_ready_o(head_result_ready_o),
      .io_result_i        (io_result_i),
      .io_result_ready_o  (io_result_ready_o),
      .valid_o            (valid),
      .wrap_o             (wrap),
      .rob_o              (rob),
      .in_pipe_o          (in_pipe),
      .done_o             (done),
      .fwd_valid_o        (fwd_valid),
      .fwd_oldest_o       (fwd_oldest),
      .read_memory_o      (read_memory),
      .exc_o              (exc),
      .selected_o         (selected),
      .allocate_o         (allocate),
      .head_part_i        (head_part),
      .head_read_o        (head_read),
      .head_read_index_o  (head_read_index)
  );

  // ===========================================================================
  // Recorded addresses, store-address and load-load searches
  // ===========================================================================
  tnl_lq_addr #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_addr (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .head_i           (lq_head_i.idx[LQ_PTR_BITS-1:0]),
      .valid_i          (valid),
      .kill_i           (kill_o),
      .wrap_i           (wrap),
      .rob_i            (rob),
      .in_pipe_i        (in_pipe),
      .done_i           (done),
      .fwd_valid_i      (fwd_valid),
      .fwd_oldest_i     (fwd_oldest),
      .read_memory_i    (read_memory),
      .exc_i            (exc),
      .selected_i       (selected),
      .allocate_i       (allocate),
      .probe_i          (probe_i),
      .result_i         (result_i),
      .order_cancel_o   (order_cancel_o),
      .head_part_o      (head_part),
      .head_read_i      (head_read),
      .head_read_index_i(head_read_index),
      .sta_i            (sta_i),
      .sta_done_o       (sta_done_o),
      .mdp_train_o      (mdp_train_o),
      .mdp_cancel_o     (mdp_cancel_o),
      .line_event_i     (line_event_i),
      .flush_request_o  (flush_request_o),
      .flush_index_o    (flush_index)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  `TNL_ASSERT(a_flush_request_load,
              flush_request_o.valid |-> (valid[flush_index] && rob[flush_index] == flush_request_o.rob
                                         && (in_pipe[flush_index] || done[flush_index]
                                             || u_ctrl.waiting[flush_index])))
`endif

endmodule
