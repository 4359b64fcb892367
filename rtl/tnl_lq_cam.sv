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

    // Loads in S2
    input lq_probe_t [LOAD_PIPES-1:0] probe_i,

    // Store address and search result
    input  sta_update_t                        sta_i,
    output sta_search_done_t                   sta_done_o,
    output flush_request_t                     flush_request_o,
    output logic             [LQ_PTR_BITS-1:0] flush_index_o,
    output mdp_train_t                         train_o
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

  // ===========================================================================
  // Search stage: the store in its S3 cycle against recorded loads
  // ===========================================================================
  // A load with an address but no result yet is still in S3 or WB and may
  // have read memory before the store was written, so it counts as exposed.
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
    logic exposed;
    logic overlap;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      exposed = in_pipe_i[i] || (done_i[i] && (read_memory_i[i] || (fwd_valid_i[i] && sq_older(
                                                                    fwd_oldest_i[i], sta_i.sq))));
      overlap = store_overlap(sta_i.part0, sta_i.part1, part_i[i][0]) ||
          store_overlap(sta_i.part0, sta_i.part1, part_i[i][1]);
      hit_entry[i] = search && valid_i[i] && !kill_i[i] && exposed && overlap &&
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
  // Select stage: oldest hit, plus loads now in S2
  // ===========================================================================
  // Loads in S2 one cycle after the store's S3 compared their SQ entries before
  // the address was written, so they are checked here against the held store.
  logic                               store_alive;
  logic             [ LQ_ENTRIES-1:0] candidates;
  logic                               entry_found;
  logic             [LQ_PTR_BITS-1:0] entry_index;
  logic                               pick_valid;
  rob_tag_t                           pick_rob;
  logic             [LQ_PTR_BITS-1:0] pick_index;
  logic                               pick_wrap;
  logic                               pick_killed;
  logic             [ LOAD_PIPES-1:0] probe_killed;
  flush_request_t                     flush_request_q;
  mdp_train_t                         train_q;
  logic             [LQ_PTR_BITS-1:0] flush_index_q;
  sta_search_done_t                   sta_done_q;

  // A load that was in WB during the search and has since gone back to wait
  // gave no data, because its pass was blocked or replayed. Its next pass
  // starts over and sees the new address, so it is dropped here.
  logic             [ LQ_ENTRIES-1:0] passed_back;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      passed_back[i] = !in_pipe_i[i] && !done_i[i];
    end
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      probe_killed[pipe] = killed(flush_i, probe_i[pipe].rob);
    end
  end

  // The flush is left out of the search and applied to its winner. A flush
  // kills every op from its ROB index on, so when the oldest candidate dies
  // every other one dies too, and the late flush input skips the search.
  assign store_alive = store_valid_q && !killed(flush_i, store_rob_q);
  assign candidates  = hit_q & valid_i & ~passed_back;

  tnl_lq_oldest #(
      .ENTRIES(LQ_ENTRIES)
  ) u_oldest (
      .request_i(candidates),
      .head_i   (head_i),
      .valid_o  (entry_found),
      .index_o  (entry_index)
  );

  always_comb begin
    pick_valid  = entry_found;
    pick_rob    = rob_i[entry_index];
    pick_index  = entry_index;
    pick_wrap   = wrap_i[entry_index];
    pick_killed = kill_i[entry_index];
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (store_search_q && probe_i[pipe].valid && store_overlap(
              store_part0_q, store_part1_q, probe_i[pipe].addr
          ) && rob_older(
              store_rob_q, probe_i[pipe].rob
          ) && (!pick_valid || rob_older(
              probe_i[pipe].rob, pick_rob
          ))) begin
        pick_valid  = 1'b1;
        pick_rob    = probe_i[pipe].rob;
        pick_index  = probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        pick_wrap   = probe_i[pipe].lq.wrap;
        pick_killed = probe_killed[pipe];
      end
    end
    pick_valid = pick_valid && !pick_killed && store_alive;
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hit_q           <= '0;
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
      store_valid_q         <= sta_i.valid && !killed(flush_i, sta_i.rob);
      store_search_q        <= search;
      store_sq_q            <= sta_i.sq;
      store_rob_q           <= sta_i.rob;
      store_part0_q         <= sta_i.part0;
      store_part1_q         <= sta_i.part1;
      flush_request_q.valid <= pick_valid;
      flush_request_q.cause <= FLUSH_ORDER;
      flush_request_q.rob   <= pick_rob;
      flush_index_q         <= pick_index;
      sta_done_q.valid      <= store_alive;
      sta_done_q.sq         <= store_sq_q;
      train_q.valid         <= pick_valid;
      train_q.lq            <= '{wrap: pick_wrap, idx: LQ_IDX_BITS'(pick_index)};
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

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_hit_needs_store, |hit_q |-> store_search_q)
  `TNL_ASSERT(a_killed_oldest_hit,
              (entry_found && kill_i[entry_index]) |-> ((candidates & ~kill_i) == '0))

endmodule
