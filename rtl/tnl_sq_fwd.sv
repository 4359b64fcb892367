// =============================================================================
// tnl_sq_fwd.sv : store-to-load forwarding select for one pipe
// =============================================================================

`include "tnl_assert.svh"

module tnl_sq_fwd
  import tnl_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = DEF_SQ_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipe
    input  fwd_req_t                   fwd_req_i,
    input  logic        [PPN_BITS-1:0] fwd_ppn_i,
    output sq_fwd_rsp_t                fwd_rsp_o,

    // Entry state
    input logic      [SQ_ENTRIES-1:0]           eligible_i,
    input logic      [SQ_ENTRIES-1:0]           unresolved_i,
    input logic      [SQ_ENTRIES-1:0]           wrap_i,
    input logic      [SQ_ENTRIES-1:0]           atomic_i,
    input logic      [SQ_ENTRIES-1:0]           data_valid_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part0_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part1_i,
    input logic      [SQ_ENTRIES-1:0][XLEN-1:0] data_i
);

  localparam int unsigned OFF_BITS = PAGE_BITS - WORD_OFF_BITS;

  typedef logic [SQ_ENTRIES-1:0] vec_t;

  // ===========================================================================
  // Age helpers
  // ===========================================================================
  function automatic vec_t lowest_one(vec_t vec);
    vec_t lower;
    lower = vec << 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      lower = lower | (lower << step);
    end
    return vec & ~lower;
  endfunction

  function automatic vec_t highest_one(vec_t vec);
    vec_t upper;
    upper = vec >> 1;
    for (int step = 1; step < SQ_ENTRIES; step = step * 2) begin
      upper = upper | (upper >> step);
    end
    return vec & ~upper;
  endfunction

  // Entries below the load's own index are the younger half when the window wraps
  function automatic vec_t youngest(vec_t vec, vec_t below);
    return (|(vec & below)) ? highest_one(vec & below) : highest_one(vec);
  endfunction

  function automatic vec_t oldest(vec_t vec, vec_t below);
    return (|(vec & ~below)) ? lowest_one(vec & ~below) : lowest_one(vec);
  endfunction

  // Entry lies before a boundary tag. Unlike sq_older, a boundary a full lap
  // ahead (a full queue) still counts, because a boundary is never an entry.
  function automatic logic ahead_of(sq_tag_t entry, sq_tag_t boundary);
    return (entry.wrap == boundary.wrap) ? (entry.idx < boundary.idx) : (entry.idx >= boundary.idx);
  endfunction

  function automatic sq_tag_t tag_of(vec_t onehot, vec_t wrap);
    sq_tag_t tag;
    tag = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (onehot[e]) begin
        tag.idx  = tag.idx | SQ_IDX_BITS'(e);
        tag.wrap = tag.wrap | wrap[e];
      end
    end
    return tag;
  endfunction

  // ===========================================================================
  // S1: page-offset and byte compare
  // ===========================================================================
  logic [SQ_ENTRIES-1:0][7:0] overlap_d;
  logic [SQ_ENTRIES-1:0][7:0] overlap_q;
  vec_t                       second_d;
  vec_t                       second_q;
  vec_t                       below_d;
  vec_t                       below_q;
  logic [           7:0]      req_mask_q;

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_s1
    sq_tag_t entry_tag;
    logic    older;
    logic    hit0;
    logic    hit1;

    assign entry_tag.wrap = wrap_i[e];
    assign entry_tag.idx = SQ_IDX_BITS'(e);
    assign older = ahead_of(entry_tag, fwd_req_i.sq);

    assign hit0 = part0_i[e].valid && (part0_i[e].word[OFF_BITS-1:0] == fwd_req_i.word_off);
    assign hit1 = part1_i[e].valid && (part1_i[e].word[OFF_BITS-1:0] == fwd_req_i.word_off);

    assign overlap_d[e] = (fwd_req_i.valid && eligible_i[e] && older)
                        ? (({8{hit0}} & part0_i[e].mask) | ({8{hit1}} & part1_i[e].mask))
                          & fwd_req_i.mask
                        : 8'h00;
    assign second_d[e] = hit1;
  end

  assign below_d = (vec_t'(1) << fwd_req_i.sq.idx) - vec_t'(1);

  // Predicted store: still in the queue under the same tag and older than the load
  logic    pred_d;
  logic    pred_q;
  sq_tag_t pred_sq_q;

  assign pred_d = fwd_req_i.valid && fwd_req_i.pred_valid
               && (32'(fwd_req_i.pred_sq.idx) < SQ_ENTRIES)
               && ahead_of(
      fwd_req_i.pred_sq, fwd_req_i.sq
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_q  <= '0;
      second_q   <= '0;
      below_q    <= '0;
      req_mask_q <= '0;
      pred_q     <= 1'b0;
      pred_sq_q  <= '0;
    end else begin
      overlap_q  <= overlap_d;
      second_q   <= second_d;
      below_q    <= below_d;
      req_mask_q <= fwd_req_i.valid ? fwd_req_i.mask : 8'h00;
      pred_q     <= pred_d;
      pred_sq_q  <= fwd_req_i.pred_sq;
    end
  end

  // ===========================================================================
  // S2: PPN confirm
  // ===========================================================================
  logic [7:0][SQ_ENTRIES-1:0] covering;

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_s2
    logic [PPN_BITS-1:0] entry_ppn;
    logic                ppn_match;

    assign entry_ppn = second_q[e] ? part1_i[e].word[WORD_ADDR_BITS-1:OFF_BITS]
                                   : part0_i[e].word[WORD_ADDR_BITS-1:OFF_BITS];
    assign ppn_match = (entry_ppn == fwd_ppn_i);

    for (genvar b = 0; b < 8; b++) begin : g_byte
      assign covering[b][e] = overlap_q[e][b] && ppn_match;
    end
  end

  // ===========================================================================
  // S2: youngest older store per byte
  // ===========================================================================
  logic [     7:0][SQ_ENTRIES-1:0] pick;
  logic [     7:0]                 supplied;
  logic [XLEN-1:0]                 fwd_data;
  vec_t                            sources;

  for (genvar b = 0; b < 8; b++) begin : g_pick
    assign pick[b]     = youngest(covering[b], below_q);
    assign supplied[b] = |covering[b];

    always_comb begin
      fwd_data[8*b+:8] = 8'h00;
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        fwd_data[8*b+:8] = fwd_data[8*b+:8] | ({8{pick[b][e]}} & data_i[e][8*b+:8]);
      end
    end
  end

  always_comb begin
    sources = '0;
    for (int b = 0; b < 8; b++) begin
      sources = sources | pick[b];
    end
  end

  // ===========================================================================
  // S2: block decision
  // ===========================================================================
  vec_t youngest_source;
  vec_t oldest_source;
  vec_t youngest_no_data;
  logic blocked_atomic;
  logic blocked_partial;
  logic blocked_data;
  logic blocked_addr;

  assign youngest_source = youngest(sources, below_q);
  assign oldest_source = oldest(sources, below_q);
  assign youngest_no_data = youngest(sources & ~data_valid_i, below_q);

  assign blocked_atomic = |(sources & atomic_i);
  assign blocked_partial = (|supplied) && (supplied != req_mask_q);
  assign blocked_data = |(sources & ~data_valid_i);

  // Checked in S2 against the present address state, so a store whose
  // address was written while the load was in S1 no longer blocks it. Stores
  // of one set write their addresses in any order, so the load waits for the
  // named store and for every store older than it.
  vec_t pred_span;
  vec_t pred_waiting;
  vec_t youngest_waiting;
  logic pred_present;

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_span
    sq_tag_t entry_tag;

    assign entry_tag.wrap = wrap_i[e];
    assign entry_tag.idx  = SQ_IDX_BITS'(e);
    assign pred_span[e]   = (entry_tag == pred_sq_q) || ahead_of(entry_tag, pred_sq_q);
  end

  assign pred_present = pred_q && (wrap_i[pred_sq_q.idx[$clog2(SQ_ENTRIES)-1:0]] == pred_sq_q.wrap);
  assign pred_waiting = pred_span & unresolved_i;
  assign youngest_waiting = youngest(pred_waiting, below_q);
  assign blocked_addr = pred_present && |pred_waiting;

  // Partial and atomic cases wait until the youngest overlapping store has
  // left, which also covers every older overlapping store.
  always_comb begin
    fwd_rsp_o.mask       = supplied;
    fwd_rsp_o.data       = fwd_data;
    fwd_rsp_o.src_valid  = |supplied;
    fwd_rsp_o.src_oldest = tag_of(oldest_source, wrap_i);
    fwd_rsp_o.block      = FWD_BLOCK_NONE;
    fwd_rsp_o.block_sq   = tag_of(youngest_source, wrap_i);
    if (blocked_atomic) begin
      fwd_rsp_o.block = FWD_BLOCK_ATOMIC;
    end else if (blocked_partial) begin
      fwd_rsp_o.block = FWD_BLOCK_PARTIAL;
    end else if (blocked_data) begin
      fwd_rsp_o.block    = FWD_BLOCK_DATA;
      fwd_rsp_o.block_sq = tag_of(youngest_no_data, wrap_i);
    end else if (blocked_addr) begin
      fwd_rsp_o.block    = FWD_BLOCK_ADDR;
      fwd_rsp_o.block_sq = tag_of(youngest_waiting, wrap_i);
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar b = 0; b < 8; b++) begin : g_assert
    `TNL_ASSERT_ONEHOT0(a_pick_onehot, pick[b])
  end

  `TNL_ASSERT(a_supplied_requested, (supplied & ~req_mask_q) == 8'h00)

endmodule
