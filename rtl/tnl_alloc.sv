// =============================================================================
// tnl_alloc.sv : LQ and SQ allocation, commit and flush recovery
// =============================================================================

`include "tnl_assert.svh"

module tnl_alloc
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = DEF_LQ_ENTRIES,
    parameter int unsigned SQ_ENTRIES = DEF_SQ_ENTRIES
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

    // ROB control
    input rob_tag_t commit_ptr_i,
    input logic     flush_valid_i,
    input rob_tag_t flush_rob_i,
    input logic     kill_i,

    // SQ head entry left the queue
    input logic sq_release_i,

    // To the queues
    output flush_t                         flush_now_o,
    output flush_t                         flush_o,
    output lq_alloc_t [DISPATCH_WIDTH-1:0] lq_alloc_o,
    output sq_alloc_t [DISPATCH_WIDTH-1:0] sq_alloc_o,
    output lq_tag_t                        lq_head_o,
    output lq_tag_t                        lq_tail_o,
    output sq_tag_t                        sq_head_o,
    output sq_tag_t                        sq_tail_o,
    output sq_tag_t                        sq_commit_o,
    output logic                           sq_committing_o
);

  localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES);
  localparam int unsigned SQ_PTR_BITS = $clog2(SQ_ENTRIES);
  localparam int unsigned SLOT_BITS = $clog2(DISPATCH_WIDTH + 1);

  typedef logic [SLOT_BITS-1:0] slot_count_t;

  // ===========================================================================
  // Tag arithmetic
  // ===========================================================================
  function automatic lq_tag_t lq_advance(lq_tag_t tag, logic [LQ_CNT_BITS-1:0] count);
    logic    [LQ_CNT_BITS:0] sum;
    lq_tag_t                 next;
    sum  = (LQ_CNT_BITS + 1)'(tag.idx) + (LQ_CNT_BITS + 1)'(count);
    next = tag;
    if (sum >= (LQ_CNT_BITS + 1)'(LQ_ENTRIES)) begin
      next.idx  = LQ_IDX_BITS'(sum - (LQ_CNT_BITS + 1)'(LQ_ENTRIES));
      next.wrap = ~tag.wrap;
    end else begin
      next.idx = LQ_IDX_BITS'(sum);
    end
    return next;
  endfunction

  function automatic lq_tag_t lq_retreat(lq_tag_t tag, logic [LQ_CNT_BITS-1:0] count);
    logic    [LQ_CNT_BITS:0] base;
    lq_tag_t                 next;
    base = (LQ_CNT_BITS + 1)'(tag.idx);
    next = tag;
    if (base >= (LQ_CNT_BITS + 1)'(count)) begin
      next.idx = LQ_IDX_BITS'(base - (LQ_CNT_BITS + 1)'(count));
    end else begin
      next.idx  = LQ_IDX_BITS'(base + (LQ_CNT_BITS + 1)'(LQ_ENTRIES) - (LQ_CNT_BITS + 1)'(count));
      next.wrap = ~tag.wrap;
    end
    return next;
  endfunction

  function automatic sq_tag_t sq_advance(sq_tag_t tag, logic [SQ_CNT_BITS-1:0] count);
    logic    [SQ_CNT_BITS:0] sum;
    sq_tag_t                 next;
    sum  = (SQ_CNT_BITS + 1)'(tag.idx) + (SQ_CNT_BITS + 1)'(count);
    next = tag;
    if (sum >= (SQ_CNT_BITS + 1)'(SQ_ENTRIES)) begin
      next.idx  = SQ_IDX_BITS'(sum - (SQ_CNT_BITS + 1)'(SQ_ENTRIES));
      next.wrap = ~tag.wrap;
    end else begin
      next.idx = SQ_IDX_BITS'(sum);
    end
    return next;
  endfunction

  function automatic sq_tag_t sq_retreat(sq_tag_t tag, logic [SQ_CNT_BITS-1:0] count);
    logic    [SQ_CNT_BITS:0] base;
    sq_tag_t                 next;
    base = (SQ_CNT_BITS + 1)'(tag.idx);
    next = tag;
    if (base >= (SQ_CNT_BITS + 1)'(count)) begin
      next.idx = SQ_IDX_BITS'(base - (SQ_CNT_BITS + 1)'(count));
    end else begin
      next.idx  = SQ_IDX_BITS'(base + (SQ_CNT_BITS + 1)'(SQ_ENTRIES) - (SQ_CNT_BITS + 1)'(count));
      next.wrap = ~tag.wrap;
    end
    return next;
  endfunction

  function automatic logic [LQ_PTR_BITS-1:0] lq_slot(logic [LQ_IDX_BITS-1:0] base,
                                                     slot_count_t offset);
    logic [LQ_CNT_BITS:0] sum;
    sum = (LQ_CNT_BITS + 1)'(base) + (LQ_CNT_BITS + 1)'(offset);
    if (sum >= (LQ_CNT_BITS + 1)'(LQ_ENTRIES)) begin
      sum = sum - (LQ_CNT_BITS + 1)'(LQ_ENTRIES);
    end
    return LQ_PTR_BITS'(sum);
  endfunction

  function automatic logic [SQ_PTR_BITS-1:0] sq_slot(logic [SQ_IDX_BITS-1:0] base,
                                                     slot_count_t offset);
    logic [SQ_CNT_BITS:0] sum;
    sum = (SQ_CNT_BITS + 1)'(base) + (SQ_CNT_BITS + 1)'(offset);
    if (sum >= (SQ_CNT_BITS + 1)'(SQ_ENTRIES)) begin
      sum = sum - (SQ_CNT_BITS + 1)'(SQ_ENTRIES);
    end
    return SQ_PTR_BITS'(sum);
  endfunction

  function automatic logic [LQ_CNT_BITS-1:0] lq_popcount(logic [LQ_ENTRIES-1:0] bits);
    logic [LQ_CNT_BITS-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      total = total + LQ_CNT_BITS'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic [SQ_CNT_BITS-1:0] sq_popcount(logic [SQ_ENTRIES-1:0] bits);
    logic [SQ_CNT_BITS-1:0] total;
    total = '0;
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      total = total + SQ_CNT_BITS'(bits[i]);
    end
    return total;
  endfunction

  function automatic logic takes_lq(uop_type_e uop_type);
    return uop_type inside {UOP_LOAD, UOP_LR, UOP_FENCE, UOP_AMO, UOP_SC};
  endfunction

  function automatic logic takes_sq(uop_type_e uop_type);
    return uop_type inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  lq_tag_t lq_head_q, lq_head_d;
  lq_tag_t lq_tail_q, lq_tail_d;
  logic [LQ_CNT_BITS-1:0] lq_count_q, lq_count_d;
  logic [LQ_CNT_BITS-1:0] lq_free_q, lq_free_d;
  logic [LQ_ENTRIES-1:0] lq_valid_q, lq_valid_d;
  logic     [LQ_ENTRIES-1:0] lq_kill_q;
  rob_tag_t                  lq_rob_q  [LQ_ENTRIES];

  sq_tag_t sq_head_q, sq_head_d;
  sq_tag_t sq_commit_q, sq_commit_d;
  sq_tag_t sq_tail_q, sq_tail_d;
  logic [SQ_CNT_BITS-1:0] sq_count_q, sq_count_d;
  logic [SQ_CNT_BITS-1:0] sq_pending_q, sq_pending_d;
  logic [SQ_CNT_BITS-1:0] sq_free_q, sq_free_d;
  logic [SQ_ENTRIES-1:0] sq_pending_vec_q, sq_pending_vec_d;
  logic     [SQ_ENTRIES-1:0] sq_kill_q;
  rob_tag_t                  sq_rob_q   [SQ_ENTRIES];

  flush_t                    flush_now;
  flush_t                    flush_q;
  logic                      restore_q;
  logic                      restored_q;

  lq_alloc_t [DISPATCH_WIDTH-1:0] lq_alloc_q, lq_alloc_d;
  sq_alloc_t [DISPATCH_WIDTH-1:0] sq_alloc_q, sq_alloc_d;

  // ===========================================================================
  // Merged flush
  // ===========================================================================
  // The queues, pipes and predictor take the registered copy, so the flush
  // inputs never reach their searches. Dispatch, the kill vectors and the
  // free counts here use the inputs in the flush cycle itself.
  assign flush_now.valid = flush_valid_i || kill_i;
  assign flush_now.rob   = kill_i ? commit_ptr_i : flush_rob_i;

  // ===========================================================================
  // Dispatch
  // ===========================================================================
  // A group arriving with a flush is younger than the flushed op, so it is
  // dropped rather than allocated and killed again.
  logic                             dispatch_accept;
  logic        [DISPATCH_WIDTH-1:0] slot_lq;
  logic        [DISPATCH_WIDTH-1:0] slot_sq;
  slot_count_t [DISPATCH_WIDTH-1:0] lq_before;
  slot_count_t [DISPATCH_WIDTH-1:0] sq_before;
  slot_count_t                      lq_taken;
  slot_count_t                      sq_taken;
  lq_tag_t     [  DISPATCH_WIDTH:0] lq_tail_plus;
  sq_tag_t     [  DISPATCH_WIDTH:0] sq_tail_plus;

  assign dispatch_accept = !flush_now.valid;

  always_comb begin
    lq_taken = '0;
    sq_taken = '0;
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      slot_lq[k]   = dispatch_valid_i[k] && takes_lq(dispatch_uop_i[k].uop_type);
      slot_sq[k]   = dispatch_valid_i[k] && takes_sq(dispatch_uop_i[k].uop_type);
      lq_before[k] = lq_taken;
      sq_before[k] = sq_taken;
      lq_taken     = lq_taken + slot_count_t'(slot_lq[k]);
      sq_taken     = sq_taken + slot_count_t'(slot_sq[k]);
    end
  end

  for (genvar k = 0; k <= DISPATCH_WIDTH; k++) begin : g_tail_plus
    assign lq_tail_plus[k] = lq_advance(lq_tail_q, LQ_CNT_BITS'(k));
    assign sq_tail_plus[k] = sq_advance(sq_tail_q, SQ_CNT_BITS'(k));
  end

  always_comb begin
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      dispatch_lq_o[k]       = lq_tail_plus[lq_before[k]];
      dispatch_sq_o[k]       = sq_tail_plus[sq_before[k]];

      lq_alloc_d[k].valid    = slot_lq[k] && dispatch_accept;
      lq_alloc_d[k].lq       = dispatch_lq_o[k];
      lq_alloc_d[k].sq       = dispatch_sq_o[k];
      lq_alloc_d[k].uop      = dispatch_uop_i[k];

      sq_alloc_d[k].valid    = slot_sq[k] && dispatch_accept;
      sq_alloc_d[k].sq       = dispatch_sq_o[k];
      sq_alloc_d[k].uop_type = dispatch_uop_i[k].uop_type;
      sq_alloc_d[k].rl       = dispatch_uop_i[k].rl;
      sq_alloc_d[k].rob      = dispatch_uop_i[k].rob;
    end
  end

  // ===========================================================================
  // Retire and commit
  // ===========================================================================
  logic [LQ_CNT_BITS-1:0] lq_retire;
  logic [SQ_CNT_BITS-1:0] sq_advance_count;

  always_comb begin
    logic [LQ_PTR_BITS-1:0] slot;
    logic                   lq_run;
    lq_retire = '0;
    lq_run    = 1'b1;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      slot = lq_slot(lq_head_q.idx, slot_count_t'(k));
      lq_run = lq_run && (LQ_CNT_BITS'(k) < lq_count_q) && lq_valid_q[slot] &&
          rob_older(lq_rob_q[slot], commit_ptr_i);
      lq_retire = lq_retire + LQ_CNT_BITS'(lq_run);
    end
  end

  always_comb begin
    logic [SQ_PTR_BITS-1:0] slot;
    logic                   sq_run;
    sq_advance_count = '0;
    sq_run           = 1'b1;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      slot = sq_slot(sq_commit_q.idx, slot_count_t'(k));
      sq_run = sq_run && (SQ_CNT_BITS'(k) < sq_pending_q) && sq_pending_vec_q[slot] &&
          rob_older(sq_rob_q[slot], commit_ptr_i);
      sq_advance_count = sq_advance_count + SQ_CNT_BITS'(sq_run);
    end
  end

  // A store passed by the commit pointer in this cycle. Only the oldest
  // pending store is compared, which keeps commit_ptr_i one compare away from
  // the drained condition.
  logic sq_committing;

  assign sq_committing = (sq_pending_q != '0) && sq_pending_vec_q[sq_slot(sq_commit_q.idx, '0)]
                      && rob_older(sq_rob_q[sq_slot(sq_commit_q.idx, '0)], commit_ptr_i);

  // ===========================================================================
  // Flush kill vectors
  // ===========================================================================
  // Only uncommitted stores are compared: a committed store can sit in the SQ
  // long enough for the ROB tags to wrap past it.
  logic [ LQ_ENTRIES-1:0] lq_kill_now;
  logic [ SQ_ENTRIES-1:0] sq_kill_now;
  logic [LQ_CNT_BITS-1:0] lq_killed;
  logic [SQ_CNT_BITS-1:0] sq_killed;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      lq_kill_now[i] = flush_now.valid && lq_valid_q[i] && !rob_older(lq_rob_q[i], flush_now.rob);
    end
    for (int unsigned i = 0; i < SQ_ENTRIES; i++) begin
      sq_kill_now[i] = flush_now.valid && sq_pending_vec_q[i]
                       && !rob_older(sq_rob_q[i], flush_now.rob);
    end
  end

  assign lq_killed = restore_q ? lq_popcount(lq_kill_q) : '0;
  assign sq_killed = restore_q ? sq_popcount(sq_kill_q) : '0;

  // ===========================================================================
  // Next pointers and counts
  // ===========================================================================
  logic [LQ_CNT_BITS-1:0] lq_added;
  logic [SQ_CNT_BITS-1:0] sq_added;

  assign lq_added = dispatch_accept ? LQ_CNT_BITS'(lq_taken) : '0;
  assign sq_added = dispatch_accept ? SQ_CNT_BITS'(sq_taken) : '0;

  always_comb begin
    lq_head_d    = lq_advance(lq_head_q, lq_retire);
    lq_tail_d    = lq_retreat(lq_advance(lq_tail_q, lq_added), lq_killed);
    lq_count_d   = lq_count_q + lq_added - lq_retire - lq_killed;

    sq_head_d    = sq_release_i ? sq_advance(sq_head_q, SQ_CNT_BITS'(1)) : sq_head_q;
    sq_commit_d  = sq_advance(sq_commit_q, sq_advance_count);
    sq_tail_d    = sq_retreat(sq_advance(sq_tail_q, sq_added), sq_killed);
    sq_count_d   = sq_count_q + sq_added - SQ_CNT_BITS'(sq_release_i) - sq_killed;
    sq_pending_d = sq_pending_q + sq_added - sq_advance_count - sq_killed;

    if (flush_now.valid || restore_q) begin
      lq_free_d = '0;
      sq_free_d = '0;
    end else begin
      lq_free_d = LQ_CNT_BITS'(LQ_ENTRIES) - lq_count_d;
      sq_free_d = SQ_CNT_BITS'(SQ_ENTRIES) - sq_count_d;
    end
  end

  // ===========================================================================
  // Entry bookkeeping
  // ===========================================================================
  always_comb begin
    lq_valid_d = lq_valid_q & ~lq_kill_now;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      if (LQ_CNT_BITS'(k) < lq_retire) begin
        lq_valid_d[lq_slot(lq_head_q.idx, slot_count_t'(k))] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      if (lq_alloc_d[k].valid) begin
        lq_valid_d[lq_alloc_d[k].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end

    sq_pending_vec_d = sq_pending_vec_q & ~sq_kill_now;
    for (int unsigned k = 0; k < RETIRE_WIDTH; k++) begin
      if (SQ_CNT_BITS'(k) < sq_advance_count) begin
        sq_pending_vec_d[sq_slot(sq_commit_q.idx, slot_count_t'(k))] = 1'b0;
      end
    end
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      if (sq_alloc_d[k].valid) begin
        sq_pending_vec_d[sq_alloc_d[k].sq.idx[SQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      if (lq_alloc_d[k].valid) begin
        lq_rob_q[lq_alloc_d[k].lq.idx[LQ_PTR_BITS-1:0]] <= dispatch_uop_i[k].rob;
      end
      if (sq_alloc_d[k].valid) begin
        sq_rob_q[sq_alloc_d[k].sq.idx[SQ_PTR_BITS-1:0]] <= dispatch_uop_i[k].rob;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_head_q        <= '0;
      lq_tail_q        <= '0;
      lq_count_q       <= '0;
      lq_free_q        <= '0;
      lq_valid_q       <= '0;
      lq_kill_q        <= '0;
      sq_head_q        <= '0;
      sq_commit_q      <= '0;
      sq_tail_q        <= '0;
      sq_count_q       <= '0;
      sq_pending_q     <= '0;
      sq_free_q        <= '0;
      sq_pending_vec_q <= '0;
      sq_kill_q        <= '0;
      flush_q          <= '0;
      restore_q        <= 1'b0;
      restored_q       <= 1'b0;
      lq_alloc_q       <= '0;
      sq_alloc_q       <= '0;
    end else begin
      lq_head_q        <= lq_head_d;
      lq_tail_q        <= lq_tail_d;
      lq_count_q       <= lq_count_d;
      lq_free_q        <= lq_free_d;
      lq_valid_q       <= lq_valid_d;
      lq_kill_q        <= lq_kill_now;
      sq_head_q        <= sq_head_d;
      sq_commit_q      <= sq_commit_d;
      sq_tail_q        <= sq_tail_d;
      sq_count_q       <= sq_count_d;
      sq_pending_q     <= sq_pending_d;
      sq_free_q        <= sq_free_d;
      sq_pending_vec_q <= sq_pending_vec_d;
      sq_kill_q        <= sq_kill_now;
      flush_q          <= flush_now;
      restore_q        <= flush_now.valid;
      restored_q       <= restore_q;
      lq_alloc_q       <= lq_alloc_d;
      sq_alloc_q       <= sq_alloc_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign flush_now_o     = flush_now;
  assign flush_o         = flush_q;
  assign lq_free_o       = lq_free_q;
  assign sq_free_o       = sq_free_q;
  assign lq_alloc_o      = lq_alloc_q;
  assign sq_alloc_o      = sq_alloc_q;
  assign lq_head_o       = lq_head_q;
  assign lq_tail_o       = lq_tail_q;
  assign sq_head_o       = sq_head_q;
  assign sq_tail_o       = sq_tail_q;
  assign sq_commit_o     = sq_commit_q;
  assign sq_committing_o = sq_committing;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSUME(m_lq_dispatch_fits, LQ_CNT_BITS'(lq_taken) <= lq_free_o)
  `TNL_ASSUME(m_sq_dispatch_fits, SQ_CNT_BITS'(sq_taken) <= sq_free_o)
  `TNL_ASSUME(m_no_dispatch_in_recovery, (restore_q || restored_q) |-> !(|dispatch_valid_i))
  `TNL_ASSUME(m_flush_uncommitted, flush_valid_i |-> !rob_older(flush_rob_i, commit_ptr_i))
  `TNL_ASSUME(m_release_committed, sq_release_i |-> (sq_count_q > sq_pending_q))

  `TNL_ASSERT(a_lq_free_range, lq_free_o <= LQ_CNT_BITS'(LQ_ENTRIES))
  `TNL_ASSERT(a_sq_free_range, sq_free_o <= SQ_CNT_BITS'(SQ_ENTRIES))
  `TNL_ASSERT(a_lq_count_range, lq_count_q <= LQ_CNT_BITS'(LQ_ENTRIES))
  `TNL_ASSERT(a_sq_count_range, sq_count_q <= SQ_CNT_BITS'(SQ_ENTRIES))
  `TNL_ASSERT(a_sq_pending_range, sq_pending_q <= sq_count_q)
  `TNL_ASSERT(a_lq_head_behind_tail, lq_retire <= lq_count_q)
  `TNL_ASSERT(a_lq_ring, lq_advance(lq_head_q, lq_count_q) == lq_tail_q)
  `TNL_ASSERT(a_sq_ring, sq_advance(sq_head_q, sq_count_q) == sq_tail_q)
  `TNL_ASSERT(a_sq_commit_ring, sq_advance(sq_commit_q, sq_pending_q) == sq_tail_q)
  `TNL_ASSERT(a_sq_committing_count, sq_committing == (sq_advance_count != '0))
  `TNL_ASSERT(a_lq_valid_count, lq_popcount(lq_valid_q) == lq_count_q || restore_q)
  `TNL_ASSERT(a_sq_pending_count, sq_popcount(sq_pending_vec_q) == sq_pending_q || restore_q)

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_dispatch_checks
    `TNL_ASSUME(
        m_flush_kills_new_group,
        (dispatch_valid_i[k] && flush_now.valid) |-> !rob_older(dispatch_uop_i[k].rob, flush_now.rob))
  end

endmodule
