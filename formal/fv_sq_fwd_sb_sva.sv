// =============================================================================
// fv_sq_fwd_sb_sva.sv : SB forwarding properties for simulation
// =============================================================================

module fv_sq_fwd_sb_sva
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4
) (
    input logic                                              clk_i,
    input logic                                              rst_ni,
    input fwd_req_t                                          fwd_req_i,
    input logic        [   PPN_BITS-1:0]                     fwd_ppn_i,
    input sb_fwd_rsp_t                                       fwd_rsp_o,
    input logic        [ SB_ENTRIES-1:0]                     visible_i,
    input logic        [ SB_ENTRIES-1:0]                     drop_i,
    input logic        [SB_IDX_BITS-1:0]                     tail_i,
    input logic        [ SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_i,
    input logic        [ SB_ENTRIES-1:0][    LINE_BYTES-1:0] mask_i,
    input logic        [ SB_ENTRIES-1:0][  LINE_BYTES*8-1:0] data_i
);

  logic [7:0] expect_mask;
  logic [7:0] data_match;
  logic       two_holders;

  fv_sq_fwd_sb_ref #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .fwd_req_i    (fwd_req_i),
      .fwd_ppn_i    (fwd_ppn_i),
      .visible_i    (visible_i),
      .drop_i       (drop_i),
      .tail_i       (tail_i),
      .line_i       (line_i),
      .mask_i       (mask_i),
      .data_i       (data_i),
      .fwd_data_i   (fwd_rsp_o.data),
      .expect_mask_o(expect_mask),
      .data_match_o (data_match),
      .two_holders_o(two_holders)
  );

  a_sb_fwd_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_o.mask == expect_mask)
  else $error("%m: forwarded bytes %h, expected %h", fwd_rsp_o.mask, expect_mask);

  a_sb_fwd_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_match == 8'hff)
  else $error("%m: forwarded data %h differs in bytes %h", fwd_rsp_o.data, ~data_match);

endmodule

bind tnl_sb_fwd fv_sq_fwd_sb_sva #(.SB_ENTRIES(SB_ENTRIES)) u_fv_sq_fwd_sb_sva (.*);
