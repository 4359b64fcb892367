// =============================================================================
// tnl_sb_fwd.sv : store-buffer forwarding select for one pipe
// =============================================================================

`include "tnl_assert.svh"

module tnl_sb_fwd
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = DEF_SB_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Load pipe
    input  fwd_req_t                   fwd_req_i,
    input  logic        [PPN_BITS-1:0] fwd_ppn_i,
    output sb_fwd_rsp_t                fwd_rsp_o,

    // Entry state
    input logic [ SB_ENTRIES-1:0]                     visible_i,
    input logic [ SB_ENTRIES-1:0]                     drop_i,
    input logic [SB_IDX_BITS-1:0]                     tail_i,
    input logic [ SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_i,
    input logic [ SB_ENTRIES-1:0][    LINE_BYTES-1:0] mask_i,
    input logic [ SB_ENTRIES-1:0][  LINE_BYTES*8-1:0] data_i
);

  localparam int unsigned SET_LOW = PAGE_BITS - LINE_OFF_BITS;

  typedef logic [SB_ENTRIES-1:0] vec_t;

  // ===========================================================================
  // Age helpers
  // ===========================================================================
  function automatic vec_t highest_one(vec_t vec);
    vec_t upper;
    upper = vec >> 1;
    for (int step = 1; step < SB_ENTRIES; step = step * 2) begin
      upper = upper | (upper >> step);
    end
    return vec & ~upper;
  endfunction

  // Entries below the tail are the younger half when the queue wraps
  function automatic vec_t youngest(vec_t vec, vec_t below);
    return (|(vec & below)) ? highest_one(vec & below) : highest_one(vec);
  endfunction

  // ===========================================================================
  // S1: page-offset and byte compare
  // ===========================================================================
  logic [SB_ENTRIES-1:0][7:0] overlap_d;
  logic [SB_ENTRIES-1:0][7:0] overlap_q;
  vec_t                       below_d;
  vec_t                       below_q;
  logic [           2:0]      word;
  logic [LINE_WORDS-1:0]      word_sel;
  logic [LINE_WORDS-1:0]      word_sel_q;

  assign word     = fwd_req_i.word_off[WORD_OFF_BITS-1:0];
  assign word_sel = LINE_WORDS'(1) << word;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_s1
    logic       hit;
    logic [7:0] word_mask;

    assign hit = fwd_req_i.valid && visible_i[e]
              && (line_i[e][SET_LOW-1:0] == fwd_req_i.word_off[PAGE_BITS-4:WORD_OFF_BITS]);

    always_comb begin
      word_mask = 8'h00;
      for (int w = 0; w < LINE_WORDS; w++) begin
        word_mask = word_mask | ({8{word_sel[w]}} & mask_i[e][8*w+:8]);
      end
    end

    assign overlap_d[e] = hit ? (word_mask & fwd_req_i.mask) : 8'h00;
  end

  assign below_d = (vec_t'(1) << tail_i) - vec_t'(1);

  // The SB holds committed stores only, so the load's SQ boundary is not needed
  logic unused_sq;
  assign unused_sq = ^{fwd_req_i.sq, fwd_req_i.pred_valid, fwd_req_i.pred_sq};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      overlap_q  <= '0;
      below_q    <= '0;
      word_sel_q <= '0;
    end else begin
      overlap_q  <= overlap_d;
      below_q    <= below_d;
      word_sel_q <= word_sel;
    end
  end

  // ===========================================================================
  // S2: PPN confirm and youngest entry per byte
  // ===========================================================================
  // An entry dropped in this cycle by a refused grant no longer forwards,
  // also to a load that found it in S1.
  logic [7:0][SB_ENTRIES-1:0] covering;
  logic [7:0][SB_ENTRIES-1:0] pick;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_s2
    logic ppn_match;

    assign ppn_match = (line_i[e][LINE_ADDR_BITS-1:SET_LOW] == fwd_ppn_i);

    for (genvar b = 0; b < 8; b++) begin : g_byte
      assign covering[b][e] = overlap_q[e][b] && ppn_match && !drop_i[e];
    end
  end

  for (genvar b = 0; b < 8; b++) begin : g_pick
    assign pick[b]           = youngest(covering[b], below_q);
    assign fwd_rsp_o.mask[b] = |covering[b];

    // One AND-OR over every entry and word, without a word mux per entry
    always_comb begin
      fwd_rsp_o.data[8*b+:8] = 8'h00;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        for (int w = 0; w < LINE_WORDS; w++) begin
          fwd_rsp_o.data[8*b+:8] = fwd_rsp_o.data[8*b+:8]
                                 | ({8{pick[b][e] && word_sel_q[w]}} & data_i[e][64*w+8*b+:8]);
        end
      end
    end

    `TNL_ASSERT_ONEHOT0(a_pick_onehot, pick[b])
  end

endmodule
