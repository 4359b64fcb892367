// =============================================================================
// fv_sq_fwd_ref.sv : reference for SQ forwarding of one pipe
// =============================================================================

module fv_sq_fwd_ref
  import tnl_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input fwd_req_t                             fwd_req_i,
    input logic      [  PPN_BITS-1:0]           fwd_ppn_i,
    input logic      [SQ_ENTRIES-1:0]           eligible_i,
    input logic      [SQ_ENTRIES-1:0]           unresolved_i,
    input logic      [SQ_ENTRIES-1:0]           wrap_i,
    input logic      [SQ_ENTRIES-1:0]           atomic_i,
    input logic      [SQ_ENTRIES-1:0]           data_valid_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part0_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part1_i,
    input logic      [SQ_ENTRIES-1:0][XLEN-1:0] data_i,

    output logic       [     7:0] expect_mask_o,
    output logic       [XLEN-1:0] expect_data_o,
    output fwd_block_e            expect_block_o
);

  localparam int unsigned IDX_BITS = $clog2(SQ_ENTRIES);
  localparam int unsigned OFF_BITS = PAGE_BITS - WORD_OFF_BITS;
  localparam int unsigned DIST_BITS = IDX_BITS + 1;

  typedef logic [DIST_BITS-1:0] dist_t;

  logic       [     7:0] expect_mask;
  logic       [XLEN-1:0] expect_data;
  fwd_block_e            expect_block;

  // ===========================================================================
  // S1 offset and mask compare
  // ===========================================================================
  // Age is the distance from the load back to the entry, 1 for the store just
  // before it and SQ_ENTRIES for the one a full lap back.
  function automatic dist_t distance(logic [IDX_BITS-1:0] entry, sq_tag_t load);
    dist_t load_idx;
    load_idx = dist_t'(load.idx);
    return (load_idx > dist_t'(entry)) ? load_idx - dist_t'(entry)
                                       : load_idx + dist_t'(SQ_ENTRIES) - dist_t'(entry);
  endfunction

  // Entry tag lies before the load tag, a full lap back at most
  function automatic logic lies_before(logic wrap, logic [IDX_BITS-1:0] entry, sq_tag_t load);
    return (wrap == load.wrap) ? (dist_t'(entry) < dist_t'(load.idx))
                               : (dist_t'(entry) >= dist_t'(load.idx));
  endfunction

  logic                          req_q;
  logic    [           7:0]      mask_q;
  logic                          pred_q;
  sq_tag_t                       pred_sq_q;
  logic    [SQ_ENTRIES-1:0]      older_q;
  logic    [SQ_ENTRIES-1:0]      match0_q;
  logic    [SQ_ENTRIES-1:0]      match1_q;
  logic    [SQ_ENTRIES-1:0][7:0] mask0_q;
  logic    [SQ_ENTRIES-1:0][7:0] mask1_q;
  dist_t   [SQ_ENTRIES-1:0]      dist_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q  <= 1'b0;
      pred_q <= 1'b0;
    end else begin
      req_q <= fwd_req_i.valid;
      mask_q <= fwd_req_i.mask;
      pred_q    <= fwd_req_i.valid && fwd_req_i.pred_valid
              && (32'(fwd_req_i.pred_sq.idx) < SQ_ENTRIES)
              && lies_before(
          fwd_req_i.pred_sq.wrap, fwd_req_i.pred_sq.idx[IDX_BITS-1:0], fwd_req_i.sq
      );
      pred_sq_q <= fwd_req_i.pred_sq;
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        older_q[e]  <= eligible_i[e] && lies_before(wrap_i[e], IDX_BITS'(e), fwd_req_i.sq);
        match0_q[e] <= part0_i[e].valid && (part0_i[e].word[OFF_BITS-1:0] == fwd_req_i.word_off);
        match1_q[e] <= part1_i[e].valid && (part1_i[e].word[OFF_BITS-1:0] == fwd_req_i.word_off);
        mask0_q[e]  <= part0_i[e].mask;
        mask1_q[e]  <= part1_i[e].mask;
        dist_q[e]   <= distance(IDX_BITS'(e), fwd_req_i.sq);
      end
    end
  end

  // ===========================================================================
  // S2 youngest older store per byte
  // ===========================================================================
  logic [           7:0][IDX_BITS-1:0] source;
  logic [SQ_ENTRIES-1:0]               sources;
  logic                                expect_atomic;
  logic                                expect_data_wait;
  logic                                expect_addr_wait;

  always_comb begin
    dist_t best;
    expect_mask = '0;
    expect_data = '0;
    source      = '0;
    sources     = '0;
    for (int b = 0; b < 8; b++) begin
      best = '0;
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        logic covers;
        covers = req_q && older_q[e] && mask_q[b]
              && ((match0_q[e] && mask0_q[e][b] && (part0_i[e].word[WORD_ADDR_BITS-1:OFF_BITS] == fwd_ppn_i))
               || (match1_q[e] && mask1_q[e][b] && (part1_i[e].word[WORD_ADDR_BITS-1:OFF_BITS] == fwd_ppn_i)));
        if (covers && (!expect_mask[b] || (dist_q[e] < best))) begin
          expect_mask[b] = 1'b1;
          best           = dist_q[e];
          source[b]      = IDX_BITS'(e);
        end
      end
      if (expect_mask[b]) begin
        expect_data[8*b+:8] = data_i[source[b]][8*b+:8];
        sources[source[b]]  = 1'b1;
      end
    end
  end

  // A predicted store blocks while it or any store before it lacks an address
  always_comb begin
    logic pred_here;
    expect_atomic    = (sources & atomic_i) != '0;
    expect_data_wait = (sources & ~data_valid_i) != '0;
    pred_here        = pred_q && (wrap_i[pred_sq_q.idx[IDX_BITS-1:0]] == pred_sq_q.wrap);
    expect_addr_wait = 1'b0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      logic in_span;
      in_span = ((wrap_i[e] == pred_sq_q.wrap) && (IDX_BITS'(e) == pred_sq_q.idx[IDX_BITS-1:0]))
             || lies_before(wrap_i[e], IDX_BITS'(e), pred_sq_q);
      expect_addr_wait = expect_addr_wait || (pred_here && in_span && unresolved_i[e]);
    end

    if (expect_atomic) begin
      expect_block = FWD_BLOCK_ATOMIC;
    end else if ((expect_mask != '0) && (expect_mask != (req_q ? mask_q : 8'h00))) begin
      expect_block = FWD_BLOCK_PARTIAL;
    end else if (expect_data_wait) begin
      expect_block = FWD_BLOCK_DATA;
    end else if (expect_addr_wait) begin
      expect_block = FWD_BLOCK_ADDR;
    end else begin
      expect_block = FWD_BLOCK_NONE;
    end
  end

  assign expect_mask_o  = expect_mask;
  assign expect_data_o  = expect_data;
  assign expect_block_o = expect_block;

endmodule
