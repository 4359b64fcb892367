// =============================================================================
// fv_free_ref.sv : shadow LQ and SQ entries
// =============================================================================

module fv_free_ref
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 4,
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic clk_i,
    input logic rst_ni,

    input logic          [DISPATCH_WIDTH-1:0] dispatch_valid_i,
    input dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop_i,
    input lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq_i,
    input sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq_i,
    input logic          [   LQ_CNT_BITS-1:0] lq_free_i,
    input logic          [   SQ_CNT_BITS-1:0] sq_free_i,
    input rob_tag_t                           commit_ptr_i,
    input logic                               flush_valid_i,
    input rob_tag_t                           flush_rob_i,
    input logic                               kill_i,
    input logic                               sq_release_i,

    output logic [SQ_ENTRIES-1:0] sq_live_o,
    output logic [SQ_ENTRIES-1:0] sq_new_o,
    output logic [SQ_ENTRIES-1:0] sq_late_o,
    output logic                  tag_in_range_o,
    output logic                  lq_alloc_free_o,
    output logic                  sq_alloc_free_o,
    output logic                  release_ok_o,
    output logic                  lq_free_ok_o,
    output logic                  sq_free_ok_o
);

  localparam int unsigned LQ_BITS = $clog2(LQ_ENTRIES);
  localparam int unsigned SQ_BITS = $clog2(SQ_ENTRIES);

  function automatic logic takes_lq(uop_type_e uop_type);
    return uop_type inside {UOP_LOAD, UOP_LR, UOP_FENCE, UOP_AMO, UOP_SC};
  endfunction

  function automatic logic takes_sq(uop_type_e uop_type);
    return uop_type inside {UOP_STORE, UOP_AMO, UOP_SC};
  endfunction

  // A group that arrives with a flush is dropped
  logic                          flush;
  rob_tag_t                      flush_rob;
  logic     [DISPATCH_WIDTH-1:0] accepted;

  assign flush     = flush_valid_i || kill_i;
  assign flush_rob = kill_i ? commit_ptr_i : flush_rob_i;
  assign accepted  = flush ? '0 : dispatch_valid_i;

  // ===========================================================================
  // Shadow entries
  // ===========================================================================
  // A bit per entry, set at dispatch and cleared by retire, kill or release.
  // SQ entries also keep their age rank among live entries, because committed
  // stores can outlive their ROB tags.
  logic        [LQ_ENTRIES-1:0]              lq_live_q;
  rob_tag_t    [LQ_ENTRIES-1:0]              lq_rob_q;
  logic        [SQ_ENTRIES-1:0]              sq_live_q;
  logic        [SQ_ENTRIES-1:0]              sq_done_q;
  rob_tag_t    [SQ_ENTRIES-1:0]              sq_rob_q;
  logic        [SQ_ENTRIES-1:0][SQ_BITS-1:0] sq_rank_q;
  logic        [SQ_ENTRIES-1:0]              sq_new_q;
  logic        [SQ_ENTRIES-1:0]              sq_late_q;
  logic                                      running_q;
  logic                                      flush_1_q;
  logic                                      flush_2_q;

  logic        [LQ_ENTRIES-1:0]              lq_take;
  logic        [SQ_ENTRIES-1:0]              sq_take;
  logic        [SQ_ENTRIES-1:0][SQ_BITS-1:0] sq_take_rank;
  logic        [SQ_ENTRIES-1:0]              sq_kill;
  logic        [LQ_ENTRIES-1:0]              lq_kill;
  logic        [LQ_ENTRIES-1:0]              lq_retire;
  logic        [SQ_ENTRIES-1:0]              sq_oldest;
  logic                                      lq_taken_twice;
  logic                                      lq_taken_live;
  logic                                      sq_taken_twice;
  logic                                      sq_taken_live;
  logic                                      tag_in_range;
  int unsigned                               sq_live_count;
  int unsigned                               lq_live_count;
  int unsigned                               sq_rank_next;

  always_comb begin
    lq_take        = '0;
    sq_take        = '0;
    sq_take_rank   = '0;
    lq_taken_twice = 1'b0;
    lq_taken_live  = 1'b0;
    sq_taken_twice = 1'b0;
    sq_taken_live  = 1'b0;
    tag_in_range   = 1'b1;
    sq_live_count  = 0;
    lq_live_count  = 0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      if (sq_live_q[e]) sq_live_count++;
    end
    for (int e = 0; e < LQ_ENTRIES; e++) begin
      if (lq_live_q[e]) lq_live_count++;
    end
    sq_rank_next = sq_live_count;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (accepted[k] && takes_lq(dispatch_uop_i[k].uop_type)) begin
        tag_in_range = tag_in_range && (32'(dispatch_lq_i[k].idx) < LQ_ENTRIES);
        lq_taken_twice = lq_taken_twice || lq_take[dispatch_lq_i[k].idx[LQ_BITS-1:0]];
        lq_taken_live = lq_taken_live || lq_live_q[dispatch_lq_i[k].idx[LQ_BITS-1:0]];
        lq_take[dispatch_lq_i[k].idx[LQ_BITS-1:0]] = 1'b1;
      end
      if (accepted[k] && takes_sq(dispatch_uop_i[k].uop_type)) begin
        tag_in_range = tag_in_range && (32'(dispatch_sq_i[k].idx) < SQ_ENTRIES);
        sq_taken_twice = sq_taken_twice || sq_take[dispatch_sq_i[k].idx[SQ_BITS-1:0]];
        sq_taken_live = sq_taken_live || sq_live_q[dispatch_sq_i[k].idx[SQ_BITS-1:0]];
        sq_take[dispatch_sq_i[k].idx[SQ_BITS-1:0]] = 1'b1;
        sq_take_rank[dispatch_sq_i[k].idx[SQ_BITS-1:0]] = SQ_BITS'(sq_rank_next);
        sq_rank_next++;
      end
    end
  end

  for (genvar e = 0; e < LQ_ENTRIES; e++) begin : g_lq_events
    assign lq_kill[e]   = flush && lq_live_q[e] && !rob_older(lq_rob_q[e], flush_rob);
    assign lq_retire[e] = rst_ni && lq_live_q[e] && rob_older(lq_rob_q[e], commit_ptr_i);
  end

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_sq_events
    assign sq_kill[e] = flush && sq_live_q[e] && !sq_done_q[e] && !rob_older(
        sq_rob_q[e], flush_rob
    );
    assign sq_oldest[e] = sq_live_q[e] && (sq_rank_q[e] == '0);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lq_live_q <= '0;
      sq_live_q <= '0;
      sq_done_q <= '0;
      sq_new_q  <= '0;
      sq_late_q <= '0;
      running_q <= 1'b0;
      flush_1_q <= 1'b0;
      flush_2_q <= 1'b0;
    end else begin
      running_q <= 1'b1;
      flush_1_q <= flush;
      flush_2_q <= flush_1_q;
      sq_new_q  <= sq_take;
      sq_late_q <= sq_kill;

      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (lq_kill[e] || lq_retire[e]) begin
          lq_live_q[e] <= 1'b0;
        end
      end

      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (sq_live_q[e] && rob_older(sq_rob_q[e], commit_ptr_i)) begin
          sq_done_q[e] <= 1'b1;
        end
        if (sq_kill[e]) begin
          sq_live_q[e] <= 1'b0;
        end
        if (sq_release_i) begin
          if (sq_oldest[e]) begin
            sq_live_q[e] <= 1'b0;
          end else begin
            sq_rank_q[e] <= sq_rank_q[e] - 1'b1;
          end
        end
      end

      for (int e = 0; e < LQ_ENTRIES; e++) begin
        if (lq_take[e]) begin
          lq_live_q[e] <= 1'b1;
        end
      end

      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (sq_take[e]) begin
          sq_live_q[e] <= 1'b1;
          sq_done_q[e] <= 1'b0;
          sq_rank_q[e] <= sq_release_i ? sq_take_rank[e] - 1'b1 : sq_take_rank[e];
        end
      end

      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (accepted[k] && takes_lq(dispatch_uop_i[k].uop_type)) begin
          lq_rob_q[dispatch_lq_i[k].idx[LQ_BITS-1:0]] <= dispatch_uop_i[k].rob;
        end
        if (accepted[k] && takes_sq(dispatch_uop_i[k].uop_type)) begin
          sq_rob_q[dispatch_sq_i[k].idx[SQ_BITS-1:0]] <= dispatch_uop_i[k].rob;
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic counts_valid;

  assign counts_valid = running_q && !flush_1_q && !flush_2_q;
  assign sq_live_o = sq_live_q;
  assign sq_new_o = sq_new_q;
  // The SQ takes the flush a cycle late, from the registered copy
  assign sq_late_o = sq_late_q;
  assign tag_in_range_o = tag_in_range;
  assign lq_alloc_free_o = !lq_taken_live && !lq_taken_twice;
  assign sq_alloc_free_o = !sq_taken_live && !sq_taken_twice;
  assign release_ok_o = !sq_release_i || (|(sq_oldest & sq_done_q));
  assign lq_free_ok_o    = counts_valid ? (32'(lq_free_i) + lq_live_count == LQ_ENTRIES) : (lq_free_i == '0);
  assign sq_free_ok_o    = counts_valid ? (32'(sq_free_i) + sq_live_count == SQ_ENTRIES) : (sq_free_i == '0);

endmodule
