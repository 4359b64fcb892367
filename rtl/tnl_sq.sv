// =============================================================================
// tnl_sq.sv : store queue
// =============================================================================

`include "tnl_assert.svh"

module tnl_sq
  import tnl_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = DEF_SQ_ENTRIES,
    parameter int unsigned LOAD_PIPES = DEF_LOAD_PIPES
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Allocation and pointers
    input sq_alloc_t [DISPATCH_WIDTH-1:0] sq_alloc_i,
    input sq_tag_t                        sq_head_i,
    input sq_tag_t                        sq_tail_i,
    input sq_tag_t                        sq_commit_i,

    // Store data
    input  logic       std_valid_i,
    input  issue_std_t std_i,
    output logic       std_ready_o,

    // Store address and its LQ search
    input  sta_update_t      sta_i,
    input  sta_search_done_t sta_done_i,
    output completion_t      completion_o,

    // Re-issue of a store waiting for D, once it is the oldest op, and the
    // address pass of an AMO or SC at the ROB head
    input  rob_tag_t     commit_ptr_i,
    output logic         reissue_claim_o,
    output lq_replay_t   reissue_o,
    input  amo_sta_req_t amo_sta_req_i,
    output logic         amo_sta_ready_o,
    output sq_head_t     head_o,

    // Forwarding to the load pipes
    input  fwd_req_t    [LOAD_PIPES-1:0]               fwd_req_i,
    input  logic        [LOAD_PIPES-1:0][PPN_BITS-1:0] fwd_ppn_i,
    output sq_fwd_rsp_t [LOAD_PIPES-1:0]               fwd_rsp_o,

    // Commit into the SB
    output sq_commit_t commit_o,
    input  logic       commit_ready_i,
    output logic       release_o,
    output logic       committed_empty_o
);

  localparam int unsigned IDX_BITS = (SQ_ENTRIES > 1) ? $clog2(SQ_ENTRIES) : 1;

  typedef logic [SQ_ENTRIES-1:0] vec_t;
  typedef logic [IDX_BITS-1:0] idx_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic vec_t lowest_one(vec_t vec);
    vec_t lower;
    lower = vec << 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      lower = lower | (lower << step);
    end
    return vec & ~lower;
  endfunction

  function automatic idx_t encode(vec_t onehot);
    idx_t idx;
    idx = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (onehot[e]) begin
        idx = idx | idx_t'(e);
      end
    end
    return idx;
  endfunction

  function automatic logic [2:0] first_byte(logic [7:0] mask);
    logic [2:0] offset;
    offset = 3'd0;
    for (int b = 7; b >= 0; b--) begin
      if (mask[b]) begin
        offset = 3'(b);
      end
    end
    return offset;
  endfunction

  // Register value to byte lanes: byte k of the store lands in lane (offset + k) mod 8
  function automatic logic [XLEN-1:0] to_lanes(logic [XLEN-1:0] value, logic [2:0] offset);
    return (value << (8 * offset)) | (value >> (XLEN - 8 * offset));
  endfunction

  // Entry lies before a boundary tag. Unlike sq_older, a boundary a full lap
  // ahead (a full queue) still counts, because a boundary is never an entry.
  function automatic logic ahead_of(sq_tag_t entry, sq_tag_t boundary);
    return (entry.wrap == boundary.wrap) ? (entry.idx < boundary.idx) : (entry.idx >= boundary.idx);
  endfunction

  function automatic sq_tag_t next_tag(sq_tag_t tag);
    sq_tag_t next;
    next = tag;
    if (tag.idx == SQ_IDX_BITS'(SQ_ENTRIES - 1)) begin
      next.idx  = '0;
      next.wrap = ~tag.wrap;
    end else begin
      next.idx = tag.idx + 1'b1;
    end
    return next;
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================
  vec_t                                       valid_q;
  vec_t                                       wrap_q;
  vec_t                                       atomic_q;
  vec_t                                       rl_q;
  vec_t                                       addr_valid_q;
  vec_t                                       data_valid_q;
  vec_t                                       searched_q;
  vec_t                                       completed_q;
  vec_t                                       exc_q;
  vec_t                                       dirty_q;
  vec_t                                       reissued_q;
  rob_tag_t    [    SQ_ENTRIES-1:0]           rob_q;
  logic        [    SQ_ENTRIES-1:0][XLEN-1:0] vaddr_q;
  mem_size_e   [    SQ_ENTRIES-1:0]           size_q;
  mem_part_t   [    SQ_ENTRIES-1:0]           part0_q;
  mem_part_t   [    SQ_ENTRIES-1:0]           part1_q;
  pma_attr_e   [    SQ_ENTRIES-1:0]           attr_q;
  logic        [    SQ_ENTRIES-1:0][XLEN-1:0] data_q;

  sq_tag_t                                    head_q;
  logic                                       std_ready_q;
  completion_t                                completion_q;
  exc_cause_e                                 atomic_cause_q;
  logic        [          XLEN-1:0]           atomic_tval_q;

  // ===========================================================================
  // Incoming writes
  // ===========================================================================
  logic        [DISPATCH_WIDTH-1:0]           alloc_ok;
  idx_t                                       std_idx;
  idx_t                                       sta_idx;
  logic                                       std_fire;
  logic                                       sta_same_entry;
  logic                                       std_addr_known;
  logic        [               2:0]           std_offset;
  logic        [          XLEN-1:0]           std_lanes;
  logic        [          XLEN-1:0]           sta_lanes;

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_alloc_ok
    assign alloc_ok[k] = sq_alloc_i[k].valid && !(flush_i.valid && !rob_older(
        sq_alloc_i[k].rob, flush_i.rob
    ));
  end

  assign std_idx = std_i.sq.idx[IDX_BITS-1:0];
  assign sta_idx = sta_i.sq.idx[IDX_BITS-1:0];
  assign std_fire = std_valid_i && std_ready_o;

  // Data arriving after its address is shifted on the way in. Data that came
  // first is shifted in place when the address is written. AMO and SC data
  // stays as issued, because it never forwards and the atomics unit reads it.
  assign sta_same_entry = sta_i.valid && (sta_i.sq == std_i.sq);
  assign std_addr_known = sta_same_entry || addr_valid_q[std_idx];
  assign std_offset = sta_same_entry ? first_byte(
      sta_i.part0.mask
  ) : first_byte(
      part0_q[std_idx].mask
  );
  assign std_lanes = std_addr_known ? to_lanes(std_i.data, std_offset) : std_i.data;
  assign sta_lanes = to_lanes(data_q[sta_idx], first_byte(sta_i.part0.mask));

  // ===========================================================================
  // Per-entry control
  // ===========================================================================
  vec_t entry_alloc;
  vec_t entry_kill;
  vec_t entry_release;
  vec_t entry_committed;
  vec_t entry_sta;
  vec_t entry_std;
  vec_t entry_done;
  vec_t entry_complete;
  vec_t complete_ready;
  vec_t fwd_eligible;
  vec_t reissue_ready;
  vec_t reissue_pick;

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_entry
    sq_tag_t  tag;
    logic     alloc_wrap;
    logic     alloc_atomic;
    logic     alloc_rl;
    rob_tag_t alloc_rob;

    assign tag.wrap = wrap_q[e];
    assign tag.idx  = SQ_IDX_BITS'(e);

    always_comb begin
      entry_alloc[e] = 1'b0;
      alloc_wrap     = 1'b0;
      alloc_atomic   = 1'b0;
      alloc_rl       = 1'b0;
      alloc_rob      = '0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (alloc_ok[k] && (sq_alloc_i[k].sq.idx == SQ_IDX_BITS'(e))) begin
          entry_alloc[e] = 1'b1;
          alloc_wrap     = sq_alloc_i[k].sq.wrap;
          alloc_atomic   = (sq_alloc_i[k].uop_type != UOP_STORE);
          alloc_rl       = sq_alloc_i[k].rl;
          alloc_rob      = sq_alloc_i[k].rob;
        end
      end
    end

    assign entry_committed[e] = valid_q[e] && ahead_of(tag, sq_commit_i);
    assign entry_kill[e] = valid_q[e] && flush_i.valid && !entry_committed[e] && !rob_older(
        rob_q[e], flush_i.rob
    );
    assign entry_sta[e] = valid_q[e] && sta_i.valid && (sta_i.sq == tag);
    assign entry_std[e] = valid_q[e] && std_fire && (std_i.sq == tag);
    assign entry_done[e] = valid_q[e] && sta_done_i.valid && (sta_done_i.sq == tag);

    assign complete_ready[e]  = valid_q[e] && !atomic_q[e] && !completed_q[e] && !exc_q[e]
                             && !dirty_q[e] && addr_valid_q[e] && data_valid_q[e]
                             && (searched_q[e] || entry_done[e]);
    assign fwd_eligible[e] = valid_q[e] && addr_valid_q[e] && !exc_q[e];
    assign reissue_ready[e]   = valid_q[e] && dirty_q[e] && !reissued_q[e] && !entry_sta[e]
                             && !entry_kill[e] && (rob_q[e] == commit_ptr_i);

    // Control flags
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[e]      <= 1'b0;
        wrap_q[e]       <= 1'b0;
        atomic_q[e]     <= 1'b0;
        rl_q[e]         <= 1'b0;
        addr_valid_q[e] <= 1'b0;
        data_valid_q[e] <= 1'b0;
        searched_q[e]   <= 1'b0;
        completed_q[e]  <= 1'b0;
        exc_q[e]        <= 1'b0;
        dirty_q[e]      <= 1'b0;
        reissued_q[e]   <= 1'b0;
      end else if (entry_alloc[e]) begin
        valid_q[e]      <= 1'b1;
        wrap_q[e]       <= alloc_wrap;
        atomic_q[e]     <= alloc_atomic;
        rl_q[e]         <= alloc_rl;
        addr_valid_q[e] <= 1'b0;
        data_valid_q[e] <= 1'b0;
        searched_q[e]   <= 1'b0;
        completed_q[e]  <= 1'b0;
        exc_q[e]        <= 1'b0;
        dirty_q[e]      <= 1'b0;
        reissued_q[e]   <= 1'b0;
      end else if (entry_kill[e] || entry_release[e]) begin
        valid_q[e] <= 1'b0;
      end else begin
        // A store whose page has D clear keeps its address for forwarding
        // but waits for the store-type pass, which searches the LQ again.
        if (entry_sta[e]) begin
          addr_valid_q[e] <= 1'b1;
          exc_q[e]        <= sta_i.exc;
          dirty_q[e]      <= sta_i.dirty_wait && !sta_i.exc;
          reissued_q[e]   <= 1'b0;
          searched_q[e]   <= 1'b0;
        end else if (entry_done[e]) begin
          searched_q[e] <= 1'b1;
        end
        if (reissue_pick[e]) begin
          reissued_q[e] <= 1'b1;
        end
        if (entry_std[e]) begin
          data_valid_q[e] <= 1'b1;
        end
        if (entry_complete[e]) begin
          completed_q[e] <= 1'b1;
        end
      end
    end

    // Payload
    always_ff @(posedge clk_i) begin
      if (entry_alloc[e]) begin
        rob_q[e] <= alloc_rob;
      end
      if (entry_sta[e]) begin
        part0_q[e] <= sta_i.part0;
        part1_q[e] <= sta_i.part1;
        attr_q[e]  <= sta_i.attr;
        vaddr_q[e] <= sta_i.vaddr;
        size_q[e]  <= sta_i.size;
      end
      if (entry_std[e]) begin
        data_q[e] <= atomic_q[e] ? std_i.data : std_lanes;
      end else if (entry_sta[e] && data_valid_q[e] && !addr_valid_q[e] && !atomic_q[e]) begin
        data_q[e] <= sta_lanes;
      end
    end
  end

  // ===========================================================================
  // Re-issue of a store waiting for D
  // ===========================================================================
  // Only the oldest uncommitted op qualifies, so at most one entry is ready.
  // The claim goes to the store-address pipe one cycle before the store, as a
  // replay does on a load pipe.
  // The atomics unit's request takes the claim ahead of a store re-issue.
  // Its entry has no address yet, so vaddr and size come with the request.
  logic         reissue_claim_q;
  logic         amo_claim_q;
  idx_t         reissue_idx_q;
  lq_replay_t   reissue_q;
  amo_sta_req_t amo_req_q;
  logic         amo_fire;
  logic         amo_live;

  logic         unused_amo_valid;
  assign unused_amo_valid = amo_req_q.valid;

  assign amo_sta_ready_o = std_ready_q && !reissue_claim_q;
  assign amo_fire = amo_sta_req_i.valid && amo_sta_ready_o;
  assign reissue_pick = (reissue_claim_q || amo_fire) ? '0 : reissue_ready;
  assign amo_live        = valid_q[reissue_idx_q] && !entry_kill[reissue_idx_q]
                        && (wrap_q[reissue_idx_q] == amo_req_q.sq.wrap);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissue_claim_q <= 1'b0;
      amo_claim_q     <= 1'b0;
      reissue_idx_q   <= '0;
      reissue_q       <= '0;
      amo_req_q       <= '0;
    end else begin
      reissue_claim_q <= (|reissue_pick) || amo_fire;
      amo_claim_q     <= amo_fire;
      if (amo_fire) begin
        reissue_idx_q <= amo_sta_req_i.sq.idx[IDX_BITS-1:0];
        amo_req_q     <= amo_sta_req_i;
      end else if (|reissue_pick) begin
        reissue_idx_q <= encode(reissue_pick);
      end
      reissue_q <= '0;
      if (reissue_claim_q && amo_claim_q) begin
        reissue_q.valid <= amo_live;
        reissue_q.sq    <= amo_req_q.sq;
        reissue_q.rob   <= amo_req_q.rob;
        reissue_q.vaddr <= amo_req_q.vaddr;
        reissue_q.size  <= amo_req_q.size;
      end else if (reissue_claim_q) begin
        reissue_q.valid <= valid_q[reissue_idx_q] && !entry_kill[reissue_idx_q];
        reissue_q.sq    <= '{wrap: wrap_q[reissue_idx_q], idx: SQ_IDX_BITS'(reissue_idx_q)};
        reissue_q.rob   <= rob_q[reissue_idx_q];
        reissue_q.vaddr <= vaddr_q[reissue_idx_q];
        reissue_q.size  <= size_q[reissue_idx_q];
      end
    end
  end

  assign reissue_claim_o = reissue_claim_q;
  assign reissue_o       = reissue_q;

  `TNL_ASSERT_ONEHOT0(a_reissue_single, reissue_ready)

  // ===========================================================================
  // Completion
  // ===========================================================================
  logic        sta_exc_fire;
  vec_t        from_head;
  vec_t        complete_oldest;
  logic        complete_killed;
  completion_t completion_d;

  assign sta_exc_fire = |(entry_sta & ~atomic_q & ~entry_kill) && sta_i.exc;

  assign from_head = ~((vec_t'(1) << head_q.idx) - vec_t'(1));

  // Oldest first: entries from the head to the top of the array come before
  // those that wrapped to the bottom. Only the winner is checked against a
  // flush, which keeps the flush input off the search. Ready entries are all
  // uncommitted and a flush kills the youngest of them, so a killed winner
  // means every ready entry is killed.
  assign complete_oldest = (|(complete_ready & from_head)) ? lowest_one(
      complete_ready & from_head
  ) : lowest_one(
      complete_ready
  );
  assign complete_killed = |(complete_oldest & entry_kill);
  assign entry_complete = sta_exc_fire ? (entry_sta & ~atomic_q) : complete_oldest;

  always_comb begin
    completion_d       = '0;
    completion_d.cause = EXC_STORE_ACCESS;
    if (sta_exc_fire) begin
      completion_d.valid = 1'b1;
      completion_d.rob   = sta_i.rob;
      completion_d.exc   = 1'b1;
      completion_d.cause = sta_i.cause;
      completion_d.tval  = sta_i.tval;
    end else if (|complete_oldest) begin
      completion_d.valid = !complete_killed;
      completion_d.rob   = rob_q[encode(complete_oldest)];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      completion_q       <= '0;
      completion_q.cause <= EXC_STORE_ACCESS;
    end else begin
      completion_q <= completion_d;
    end
  end

  assign completion_o = completion_q;

  // ===========================================================================
  // Commit into the SB
  // ===========================================================================
  idx_t head_idx;
  logic head_committed;
  logic head_to_sb;
  logic head_leaves;

  assign head_idx       = head_q.idx[IDX_BITS-1:0];
  assign head_committed = valid_q[head_idx] && (head_q != sq_commit_i);

  // Atomics and stores that took an exception never go to the SB. They are
  // dropped at the head so that an odd commit cannot wedge the queue.
  assign head_to_sb     = head_committed && !atomic_q[head_idx] && !exc_q[head_idx];
  assign head_leaves    = head_committed && (!head_to_sb || commit_ready_i);

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_release
    assign entry_release[e] = head_leaves && (head_idx == idx_t'(e));
  end

  always_comb begin
    commit_o.valid   = head_to_sb;
    commit_o.part0   = part0_q[head_idx];
    commit_o.part1   = part1_q[head_idx];
    commit_o.data0   = data_q[head_idx];
    commit_o.data1   = data_q[head_idx];
    commit_o.attr    = attr_q[head_idx];
    commit_o.barrier = rl_q[head_idx];
  end

  assign release_o         = head_leaves;
  assign committed_empty_o = (head_q == sq_commit_i);

  // ===========================================================================
  // Head entry for the atomics unit
  // ===========================================================================
  // Only the entry at the head can be an AMO or SC executing, so one register
  // keeps the cause and tval of a fault on its address pass.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_cause_q <= EXC_STORE_ACCESS;
      atomic_tval_q  <= '0;
    end else if (|(entry_sta & atomic_q) && sta_i.exc) begin
      atomic_cause_q <= sta_i.cause;
      atomic_tval_q  <= sta_i.tval;
    end
  end

  always_comb begin
    head_o = '0;
    head_o.valid = valid_q[head_idx] && atomic_q[head_idx];
    head_o.sq = head_q;
    head_o.addr_done  = addr_valid_q[head_idx] && !dirty_q[head_idx]
                     && (searched_q[head_idx] || exc_q[head_idx]);
    head_o.data_valid = data_valid_q[head_idx];
    head_o.data = data_q[head_idx];
    head_o.exc = exc_q[head_idx];
    head_o.cause = atomic_cause_q;
    head_o.tval = atomic_tval_q;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q      <= '0;
      std_ready_q <= 1'b0;
    end else begin
      std_ready_q <= 1'b1;
      if (head_leaves) begin
        head_q <= next_tag(head_q);
      end
    end
  end

  assign std_ready_o = std_ready_q;

  // ===========================================================================
  // Forwarding
  // ===========================================================================
  // The departing head keeps its payload until the slot is allocated again,
  // which is at least two cycles after release_o. A load whose S1 compare saw
  // the entry therefore still reads it in S2 although the SB only has the
  // store from the next cycle on.
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_fwd
    tnl_sq_fwd #(
        .SQ_ENTRIES(SQ_ENTRIES)
    ) u_fwd (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .fwd_req_i   (fwd_req_i[p]),
        .fwd_ppn_i   (fwd_ppn_i[p]),
        .fwd_rsp_o   (fwd_rsp_o[p]),
        .eligible_i  (fwd_eligible),
        .unresolved_i(valid_q & ~addr_valid_q),
        .wrap_i      (wrap_q),
        .atomic_i    (atomic_q),
        .data_valid_i(data_valid_q),
        .part0_i     (part0_q),
        .part1_i     (part1_q),
        .data_i      (data_q)
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT_HANDSHAKE(a_commit_hold, commit_o.valid, commit_ready_i, commit_o)
  `TNL_ASSERT(a_head_matches, head_q == sq_head_i)
  `TNL_ASSERT(a_commit_complete, head_to_sb |-> addr_valid_q[head_idx] && data_valid_q[head_idx])
  `TNL_ASSERT(a_alloc_free, (entry_alloc & valid_q & ~entry_kill & ~entry_release) == '0)
  `TNL_ASSERT(a_std_target, (std_fire && !flush_i.valid) |-> (|entry_std))
  `TNL_ASSERT(a_std_once, (entry_std & data_valid_q) == '0)
  `TNL_ASSERT(a_sta_target, (sta_i.valid && !flush_i.valid) |-> (|entry_sta))
  `TNL_ASSERT(a_sta_once, (entry_sta & addr_valid_q & ~dirty_q) == '0)
  `TNL_ASSERT(a_complete_once, (entry_complete & completed_q) == '0)
  `TNL_ASSERT(a_killed_oldest_ready, complete_killed |-> ((complete_ready & ~entry_kill) == '0))
  `TNL_ASSERT(
      a_amo_pass_target,
      amo_fire |-> (valid_q[amo_sta_req_i.sq.idx[IDX_BITS-1:0]] && atomic_q[amo_sta_req_i.sq.idx[IDX_BITS-1:0]]))
  `TNL_ASSERT_ONEHOT0(a_complete_onehot, entry_complete)

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_assert
    sq_tag_t tag;

    assign tag.wrap = wrap_q[e];
    assign tag.idx  = SQ_IDX_BITS'(e);

    `TNL_ASSERT(a_in_window, valid_q[e] |-> ahead_of(tag, sq_tail_i))
  end

endmodule
