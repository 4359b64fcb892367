// =============================================================================
// fv_sq_fwd_sb.sv : per-byte store buffer forwarding proof
// =============================================================================

module fv_sq_fwd_sb
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4
) (
    input logic clk_i,

    input fwd_req_t                                       fwd_req_i,
    input logic     [   PPN_BITS-1:0]                     fwd_ppn_i,
    input logic     [ SB_ENTRIES-1:0]                     visible_i,
    input logic     [ SB_ENTRIES-1:0]                     drop_i,
    input logic     [SB_IDX_BITS-1:0]                     tail_i,
    input logic     [ SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_i,
    input logic     [ SB_ENTRIES-1:0][    LINE_BYTES-1:0] mask_i,
    input logic     [ SB_ENTRIES-1:0][  LINE_BYTES*8-1:0] data_i
);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic first_q = 1'b1;
  logic rst_n;

  assign rst_n = !first_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  sb_fwd_rsp_t rsp;

  tnl_sb_fwd #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_fwd (
      .clk_i    (clk_i),
      .rst_ni   (rst_n),
      .fwd_req_i(fwd_req_i),
      .fwd_ppn_i(fwd_ppn_i),
      .fwd_rsp_o(rsp),
      .visible_i(visible_i),
      .drop_i   (drop_i),
      .tail_i   (tail_i),
      .line_i   (line_i),
      .mask_i   (mask_i),
      .data_i   (data_i)
  );

  always_comb begin
    assume (32'(tail_i) < SB_ENTRIES);
  end

  // ===========================================================================
  // Reference
  // ===========================================================================
  logic [7:0] expect_mask;
  logic [7:0] data_match;
  logic       two_holders;

  fv_sq_fwd_sb_ref #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_ref (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .fwd_req_i    (fwd_req_i),
      .fwd_ppn_i    (fwd_ppn_i),
      .visible_i    (visible_i),
      .drop_i       (drop_i),
      .tail_i       (tail_i),
      .line_i       (line_i),
      .mask_i       (mask_i),
      .data_i       (data_i),
      .fwd_data_i   (rsp.data),
      .expect_mask_o(expect_mask),
      .data_match_o (data_match),
      .two_holders_o(two_holders)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_sb_fwd_mask : assert (rsp.mask == expect_mask);
      a_sb_fwd_data : assert (data_match == 8'hff);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Two entries of the line hold the byte, one of them behind the tail wrap
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_two_holders : cover (two_holders && rsp.mask[0]);
    end
  end

endmodule
