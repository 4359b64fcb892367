// =============================================================================
// fv_sq_fwd_sb_ref.sv : reference for SB forwarding of one pipe
// =============================================================================

module fv_sq_fwd_sb_ref
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input fwd_req_t                                       fwd_req_i,
    input logic     [   PPN_BITS-1:0]                     fwd_ppn_i,
    input logic     [ SB_ENTRIES-1:0]                     visible_i,
    input logic     [ SB_ENTRIES-1:0]                     drop_i,
    input logic     [SB_IDX_BITS-1:0]                     tail_i,
    input logic     [ SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_i,
    input logic     [ SB_ENTRIES-1:0][    LINE_BYTES-1:0] mask_i,
    input logic     [ SB_ENTRIES-1:0][  LINE_BYTES*8-1:0] data_i,
    input logic     [       XLEN-1:0]                     fwd_data_i,

    output logic [7:0] expect_mask_o,
    output logic [7:0] data_match_o,
    output logic       two_holders_o
);

  localparam int unsigned IDX_BITS = $clog2(SB_ENTRIES);
  localparam int unsigned DIST_BITS = IDX_BITS + 1;
  localparam int unsigned SET_LOW = PAGE_BITS - LINE_OFF_BITS;

  typedef logic [DIST_BITS-1:0] dist_t;

  // ===========================================================================
  // S1 line and byte compare
  // ===========================================================================
  // Entries are allocated at the tail in order, so the youngest is the one
  // closest behind it.
  function automatic dist_t distance(logic [IDX_BITS-1:0] entry, logic [IDX_BITS-1:0] tail);
    return (dist_t'(tail) > dist_t'(entry)) ? dist_t'(tail) - dist_t'(entry)
                                            : dist_t'(tail) + dist_t'(SB_ENTRIES) - dist_t'(entry);
  endfunction

  logic                        req_q;
  logic  [           2:0]      word_q;
  logic  [SB_ENTRIES-1:0][7:0] hold_q;
  dist_t [SB_ENTRIES-1:0]      dist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q <= 1'b0;
    end else begin
      req_q  <= fwd_req_i.valid;
      word_q <= fwd_req_i.word_off[WORD_OFF_BITS-1:0];
      for (int e = 0; e < SB_ENTRIES; e++) begin
        for (int b = 0; b < 8; b++) begin
          hold_q[e][b] <= visible_i[e] && fwd_req_i.mask[b]
                       && (line_i[e][SET_LOW-1:0] == fwd_req_i.word_off[PAGE_BITS-4:WORD_OFF_BITS])
                       && mask_i[e][8*fwd_req_i.word_off[WORD_OFF_BITS-1:0]+b];
        end
        dist_q[e] <= distance(IDX_BITS'(e), tail_i[IDX_BITS-1:0]);
      end
    end
  end

  // ===========================================================================
  // S2 page compare and youngest entry per byte
  // ===========================================================================
  // An entry dropped in this cycle holds no byte
  logic [7:0] expect_mask;
  logic [7:0] data_match;

  always_comb begin
    dist_t                best;
    logic  [IDX_BITS-1:0] source;
    expect_mask = '0;
    data_match  = '1;
    for (int b = 0; b < 8; b++) begin
      best   = '0;
      source = '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (req_q && hold_q[e][b] && !drop_i[e] && (line_i[e][LINE_ADDR_BITS-1:SET_LOW] == fwd_ppn_i)
            && (!expect_mask[b] || (dist_q[e] < best))) begin
          expect_mask[b] = 1'b1;
          best           = dist_q[e];
          source         = IDX_BITS'(e);
        end
      end
      if (expect_mask[b]) begin
        data_match[b] = fwd_data_i[8*b+:8] == data_i[source][64*word_q+8*b+:8];
      end
    end
  end

  assign expect_mask_o = expect_mask;
  assign data_match_o  = data_match;
  assign two_holders_o = req_q && hold_q[0][0] && hold_q[SB_ENTRIES-1][0];

endmodule
