// =============================================================================
// fv_free_sva.sv : entry free properties for simulation
// =============================================================================

module fv_free_sva
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 4,
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic                               clk_i,
    input logic                               rst_ni,
    input logic          [DISPATCH_WIDTH-1:0] dispatch_valid_i,
    input dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop_i,
    input lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq_o,
    input sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq_o,
    input logic          [   LQ_CNT_BITS-1:0] lq_free_o,
    input logic          [   SQ_CNT_BITS-1:0] sq_free_o,
    input rob_tag_t                           commit_ptr_i,
    input logic                               flush_valid_i,
    input rob_tag_t                           flush_rob_i,
    input logic                               kill_i,
    input logic                               sq_release_i
);

  logic [SQ_ENTRIES-1:0] sq_live;
  logic [SQ_ENTRIES-1:0] sq_new;
  logic                  tag_in_range;
  logic                  lq_alloc_free;
  logic                  sq_alloc_free;
  logic                  release_ok;
  logic                  lq_free_ok;
  logic                  sq_free_ok;

  fv_free_ref #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_ref (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .dispatch_valid_i(dispatch_valid_i),
      .dispatch_uop_i  (dispatch_uop_i),
      .dispatch_lq_i   (dispatch_lq_o),
      .dispatch_sq_i   (dispatch_sq_o),
      .lq_free_i       (lq_free_o),
      .sq_free_i       (sq_free_o),
      .commit_ptr_i    (commit_ptr_i),
      .flush_valid_i   (flush_valid_i),
      .flush_rob_i     (flush_rob_i),
      .kill_i          (kill_i),
      .sq_release_i    (sq_release_i),
      .sq_live_o       (sq_live),
      .sq_new_o        (sq_new),
      .tag_in_range_o  (tag_in_range),
      .lq_alloc_free_o (lq_alloc_free),
      .sq_alloc_free_o (sq_alloc_free),
      .release_ok_o    (release_ok),
      .lq_free_ok_o    (lq_free_ok),
      .sq_free_ok_o    (sq_free_ok)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_tag_in_range :
  assert property (@(posedge clk_i) disable iff (!rst_ni) tag_in_range)
  else $error("%m: dispatch tag outside the queue");

  a_lq_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_alloc_free)
  else $error("%m: LQ entry allocated while in use");

  a_sq_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_alloc_free)
  else $error("%m: SQ entry allocated while in use");

  a_release_oldest :
  assert property (@(posedge clk_i) disable iff (!rst_ni) release_ok)
  else $error("%m: SQ release without a committed oldest entry");

  a_lq_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) lq_free_ok)
  else $error("%m: LQ free count %0d", lq_free_o);

  a_sq_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) sq_free_ok)
  else $error("%m: SQ free count %0d", sq_free_o);

endmodule

bind tnl_alloc fv_free_sva #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .SQ_ENTRIES(SQ_ENTRIES)
) u_fv_free_sva (.*);
