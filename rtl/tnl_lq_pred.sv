// =============================================================================
// tnl_lq_pred.sv : predicted store of each LQ entry
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_pred
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned SQ_ENTRIES  = DEF_SQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input logic    [LQ_ENTRIES-1:0] valid_i,
    input logic    [LQ_ENTRIES-1:0] kill_i,
    input logic    [LQ_ENTRIES-1:0] alloc_i,
    input logic    [LQ_ENTRIES-1:0] wrap_i,
    input sq_tag_t [LQ_ENTRIES-1:0] sq_i,
    input sq_tag_t                  sq_head_i,

    // Predictor and store events
    input mdp_pred_t        [DISPATCH_WIDTH-1:0] mdp_pred_i,
    input sta_search_done_t                      sta_done_i,

    // Lookup by the load in S0
    input  lq_tag_t     [LOAD_PIPES-1:0] pred_lq_i,
    output store_pred_t [LOAD_PIPES-1:0] pred_o
);

  localparam int unsigned SQ_PTR_BITS = $clog2(SQ_ENTRIES);

  function automatic logic sq_between(logic [SQ_PTR_BITS-1:0] index, sq_tag_t from, sq_tag_t to);
    logic above_from;
    logic below_to;
    above_from = index >= from.idx[SQ_PTR_BITS-1:0];
    below_to   = index < to.idx[SQ_PTR_BITS-1:0];
    return (from.wrap == to.wrap) ? (above_from && below_to) : (above_from || below_to);
  endfunction

  logic    [LQ_ENTRIES-1:0] pred_valid_q;
  logic    [LQ_ENTRIES-1:0] pred_valid_d;
  sq_tag_t [LQ_ENTRIES-1:0] pred_sq_q;
  sq_tag_t [LQ_ENTRIES-1:0] pred_sq_d;
  logic    [LQ_ENTRIES-1:0] store_gone;

  // ===========================================================================
  // Clear, write, allocate
  // ===========================================================================
  // A named store that is not older than the load also counts as gone, so a
  // stale or wrong prediction never blocks. The prediction outlives the
  // address of its store, because the load still waits for older stores.
  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      store_gone[i] = !sq_between(pred_sq_q[i].idx[SQ_PTR_BITS-1:0], sq_head_i, sq_i[i]);
    end
  end

  always_comb begin
    logic [LQ_PTR_BITS-1:0] index;
    pred_valid_d = pred_valid_q & valid_i & ~kill_i & ~store_gone & ~alloc_i;
    pred_sq_d    = pred_sq_q;

    // A prediction can arrive in the cycle its entry is written, whose wrap
    // bit is not updated yet
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      index = mdp_pred_i[slot].lq.idx[LQ_PTR_BITS-1:0];
      if (mdp_pred_i[slot].valid && !kill_i[index]
          && (alloc_i[index] || (valid_i[index] && wrap_i[index] == mdp_pred_i[slot].lq.wrap))) begin
        pred_valid_d[index] = 1'b1;
        pred_sq_d[index]    = mdp_pred_i[slot].sq;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pred_valid_q <= '0;
    end else begin
      pred_valid_q <= pred_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    pred_sq_q <= pred_sq_d;
  end

  // ===========================================================================
  // Lookup, with bypass of this cycle's predictions
  // ===========================================================================
  always_comb begin
    logic [LQ_PTR_BITS-1:0] index;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      index              = pred_lq_i[pipe].idx[LQ_PTR_BITS-1:0];
      pred_o[pipe].valid = pred_valid_q[index] && !store_gone[index];
      pred_o[pipe].sq    = pred_sq_q[index];
      for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (mdp_pred_i[slot].valid && mdp_pred_i[slot].lq == pred_lq_i[pipe]) begin
          pred_o[pipe].valid = 1'b1;
          pred_o[pipe].sq    = mdp_pred_i[slot].sq;
        end
      end
    end
  end

  // The named store keeps blocking loads through the span of older stores
  // after its own address is written, so the search result is not used.
  logic unused_sta_done;
  assign unused_sta_done = ^sta_done_i;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar slot = 0; slot < DISPATCH_WIDTH; slot++) begin : g_checks
    `TNL_ASSERT(a_pred_in_range,
                mdp_pred_i[slot].valid |-> (int'(mdp_pred_i[slot].lq.idx) < LQ_ENTRIES))
  end

endmodule
