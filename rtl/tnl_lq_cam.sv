// =============================================================================
// tnl_lq_cam.sv : store-address search for ordering violations
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_cam
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input flush_t                   flush_i,
    input logic   [LQ_PTR_BITS-1:0] head_i,

    // Entries
    input logic      [LQ_ENTRIES-1:0]      valid_i,
    input logic      [LQ_ENTRIES-1:0]      kill_i,
    input rob_tag_t  [LQ_ENTRIES-1:0]      rob_i,
    input logic      [LQ_ENTRIES-1:0]      wrap_i,
    input mem_part_t [LQ_ENTRIES-1:0][1:0] part_i,
    input logic      [LQ_ENTRIES-1:0]      in_pipe_i,
    input logic      [LQ_ENTRIES-1:0]      done_i,
    input logic      [LQ_ENTRIES-1:0]      fwd_valid_i,
    input sq_tag_t   [LQ_ENTRIES-1:0]      fwd_oldest_i,
    input logic      [LQ_ENTRIES-1:0]      read_memory_i,
    input logic      [LQ_ENTRIES-1:0]      exc_i,

    // Loads in S2, the end of their passes, and the S3 cancel
    input  lq_probe_t  [LOAD_PIPES-1:0] probe_i,
    input  lq_result_t [LOAD_PIPES-1:0] result_i,
    output logic       [LOAD_PIPES-1:0] cancel_o,

    // Store address and search result
    input  sta_update_t                        sta_i,
    output sta_search_done_t                   sta_done_o,
    output flush_request_t                     flush_request_o,
    output logic             [LQ_PTR_BITS-1:0] flush_index_o,
    output mdp_train_t                         train_o,
    output mdp_train_t                         cancel_train_o
);

  function automatic logic part_overlap(mem_part_t a, mem_part_t b);
    return a.valid && b.valid && (a.word == b.word) && |(a.mask & b.mask);
  endfunction

  function automatic logic store_overlap(mem_part_t store0, mem_part_t store1, mem_part_t load);
    return part_overlap(store0, load) || part_overlap(store1, load);
  endfunction

  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  // Data older than the store: memory, or a store older than this one
  function automatic logic stale(logic read_memory, logic fwd_valid, sq_tag_t fwd_oldest,
                                 sq_tag_t store);
    return read_memory || (fwd_valid && sq_older(fwd_oldest, store));
  endfunction

  // ===========================================================================
  // Search stage: the store in its S3 cycle against recorded loads
  // ===========================================================================
  // Every younger overlapping load that has finished or is in the pipe is
  // hit here. Whether it returned stale data is judged in the select stage,
  // when the pass of a load in S3 or WB has ended.
  logic                       search;
  logic      [LQ_ENTRIES-1:0] hit_entry;
  logic      [LQ_ENTRIES-1:0] hit_d;
  logic      [LQ_ENTRIES-1:0] hit_q;
  logic                       store_valid_q;
  logic                       store_search_q;
  sq_tag_t                    store_sq_q;
  rob_tag_t                   store_rob_q;
  mem_part_t                  store_part0_q;
  mem_part_t                  store_part1_q;

  assign search = sta_i.valid && !sta_i.exc && !killed(flush_i, sta_i.rob);

  always_comb begin
    logic overlap;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      overlap = store_overlap(sta_i.part0, sta_i.part1, part_i[i][0]) ||
          store_overlap(sta_i.part0, sta_i.part1, part_i[i][1]);
      hit_entry[i] = search && valid_i[i] && !kill_i[i] && (in_pipe_i[i] || done_i[i]) && overlap &&
          rob_older(sta_i.rob, rob_i[i]);
    end
  end

  always_comb begin
    hit_d = hit_entry;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (search && probe_i[pipe].valid && store_overlap(
              sta_i.part0, sta_i.part1, probe_i[pipe].addr
          ) && rob_older(
              sta_i.rob, probe_i[pipe].rob
          ) && !killed(
              flush_i, probe_i[pipe].rob
          )) begin
        hit_d[probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // S3 cancel
  // ===========================================================================
  // A load in S2 during the search, or one cycle after it, compared its SQ
  // entries before the store address was written. Its S3 is cancelled so
  // that it ends in WAIT_RETRY and returns no data. The second pass of a
  // split load is cancelled as well when its first part was hit.
  logic    [LOAD_PIPES-1:0]                  s3_valid_q;
  logic    [LOAD_PIPES-1:0][LQ_PTR_BITS-1:0] s3_index_q;
  logic    [LOAD_PIPES-1:0]                  late_d;
  logic    [LOAD_PIPES-1:0]                  late_q;
  sq_tag_t                                   late_sq_q;

  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      late_d[pipe] = store_search_q && probe_i[pipe].valid && store_overlap(
          store_part0_q, store_part1_q, probe_i[pipe].addr
      ) && rob_older(
          store_rob_q, probe_i[pipe].rob
      );
      cancel_o[pipe] = (s3_valid_q[pipe] && hit_q[s3_index_q[pipe]]) || late_q[pipe];
    end
  end

  // ===========================================================================
  // Training on cancels
  // ===========================================================================
  // The store of each cancel is held for one cycle, until the pass shows its
  // WAIT_RETRY result. A pass that stopped for another reason keeps its own
  // wait and trains nothing. Of several cancelled passes the lowest pipe is
  // reported and the others are dropped, because a pair that keeps colliding
  // is cancelled again.
  logic       [LOAD_PIPES-1:0] cancel_held_q;
  sq_tag_t    [LOAD_PIPES-1:0] cancel_sq_q;
  logic       [LOAD_PIPES-1:0] cancel_seen;
  mdp_train_t                  cancel_train_d;
  mdp_train_t                  cancel_train_q;

  always_comb begin
    cancel_train_d = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      cancel_seen[pipe] = cancel_held_q[pipe] && result_i[pipe].valid &&
          (result_i[pipe].wait_reason == WAIT_RETRY) &&
          valid_i[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] &&
          !kill_i[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]];
    end
    for (int pipe = LOAD_PIPES - 1; pipe >= 0; pipe--) begin
      if (cancel_seen[pipe]) begin
        cancel_train_d.valid = 1'b1;
        cancel_train_d.lq    = result_i[pipe].lq;
        cancel_train_d.sq    = cancel_sq_q[pipe];
      end
    end
  end

  // ===========================================================================
  // Select stage: oldest load that returned stale data
  // ===========================================================================
  // A hit counts once its load has returned data older than the store's: it
  // finished before this cycle, or its last pass ends with a completion now.
  // Hits whose pass ended in a wait, or was cancelled, are dropped, because
  // the replay reads the new address.
  logic                               store_alive;
  logic             [ LQ_ENTRIES-1:0] settled;
  logic             [ LQ_ENTRIES-1:0] returned;
  logic             [ LQ_ENTRIES-1:0] candidates;
  logic                               entry_found;
  logic             [LQ_PTR_BITS-1:0] entry_index;
  logic                               pick_valid;
  logic             [LQ_PTR_BITS-1:0] pick_index;
  flush_request_t                     flush_request_q;
  mdp_train_t                         train_q;
  logic             [LQ_PTR_BITS-1:0] flush_index_q;
  sta_search_done_t                   sta_done_q;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      settled[i] = done_i[i] && !exc_i[i] &&
          stale(read_memory_i[i], fwd_valid_i[i], fwd_oldest_i[i], store_sq_q);
    end
    returned = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (result_i[pipe].valid && result_i[pipe].completed && !result_i[pipe].exc && stale(
              result_i[pipe].read_memory,
              result_i[pipe].fwd_valid,
              result_i[pipe].fwd_oldest,
              store_sq_q
          )) begin
        returned[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
  end

  // The flush is left out of the search and applied to its winner. A flush
  // kills every op from its ROB index on, so when the oldest candidate dies
  // every other one dies too, and the late flush input skips the search.
  assign store_alive = store_valid_q && !killed(flush_i, store_rob_q);
  assign candidates  = hit_q & valid_i & (settled | returned);

  tnl_lq_oldest #(
      .ENTRIES(LQ_ENTRIES)
  ) u_oldest (
      .request_i(candidates),
      .head_i   (head_i),
      .valid_o  (entry_found),
      .index_o  (entry_index)
  );

  assign pick_valid = entry_found && !kill_i[entry_index] && store_alive;
  assign pick_index = entry_index;

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q           <= '0;
      s3_valid_q      <= '0;
      s3_index_q      <= '0;
      late_q          <= '0;
      late_sq_q       <= '0;
      cancel_held_q   <= '0;
      cancel_sq_q     <= '0;
      cancel_train_q  <= '0;
      store_valid_q   <= 1'b0;
      store_search_q  <= 1'b0;
      store_sq_q      <= '0;
      store_rob_q     <= '0;
      store_part0_q   <= '0;
      store_part1_q   <= '0;
      flush_request_q <= '0;
      flush_index_q   <= '0;
      sta_done_q      <= '0;
      train_q         <= '0;
    end else begin
      hit_q                 <= hit_d;
      late_q                <= late_d;
      late_sq_q             <= store_sq_q;
      for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        s3_valid_q[pipe]    <= probe_i[pipe].valid;
        s3_index_q[pipe]    <= probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        cancel_held_q[pipe] <= cancel_o[pipe];
        cancel_sq_q[pipe]   <= (s3_valid_q[pipe] && hit_q[s3_index_q[pipe]]) ? store_sq_q : late_sq_q;
      end
      cancel_train_q        <= cancel_train_d;
      store_valid_q         <= sta_i.valid && !killed(flush_i, sta_i.rob);
      store_search_q        <= search;
      store_sq_q            <= sta_i.sq;
      store_rob_q           <= sta_i.rob;
      store_part0_q         <= sta_i.part0;
      store_part1_q         <= sta_i.part1;
      flush_request_q.valid <= pick_valid;
      flush_request_q.cause <= FLUSH_ORDER;
      flush_request_q.rob   <= rob_i[pick_index];
      flush_index_q         <= pick_index;
      sta_done_q.valid      <= store_alive;
      sta_done_q.sq         <= store_sq_q;
      train_q.valid         <= pick_valid;
      train_q.lq            <= '{wrap: wrap_i[pick_index], idx: LQ_IDX_BITS'(pick_index)};
      train_q.sq            <= store_sq_q;
    end
  end

  // A faulting store searches nothing, whatever its cause. The PMA attribute
  // does not change the ordering rule, and a store still waiting to set D
  // already has its address, so it searches now.
  logic unused_sta_detail;
  assign unused_sta_detail = ^{sta_i.attr, sta_i.cause, sta_i.tval, sta_i.dirty_wait, sta_i.vaddr,
                               sta_i.size};

  assign flush_request_o = flush_request_q;
  assign flush_index_o = flush_index_q;
  assign sta_done_o = sta_done_q;
  assign train_o = train_q;
  assign cancel_train_o = cancel_train_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_hit_needs_store, |hit_q |-> store_search_q)
  `TNL_ASSERT(a_killed_oldest_hit,
              (entry_found && kill_i[entry_index]) |-> ((candidates & ~kill_i) == '0))
  `TNL_ASSERT(a_named_load_finished, pick_valid |-> (done_i[pick_index] || returned[pick_index]))
  `TNL_COVER(c_cancel_train, cancel_train_q.valid)
  `TNL_COVER(c_cancel_with_flush_train, cancel_train_q.valid && train_q.valid)

endmodule
