// =============================================================================
// fv_sq_fwd_sva.sv : SQ forwarding properties for simulation
// =============================================================================

module fv_sq_fwd_sva
  import tnl_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic                                   clk_i,
    input logic                                   rst_ni,
    input fwd_req_t                               fwd_req_i,
    input logic        [  PPN_BITS-1:0]           fwd_ppn_i,
    input sq_fwd_rsp_t                            fwd_rsp_o,
    input logic        [SQ_ENTRIES-1:0]           eligible_i,
    input logic        [SQ_ENTRIES-1:0]           unresolved_i,
    input logic        [SQ_ENTRIES-1:0]           wrap_i,
    input logic        [SQ_ENTRIES-1:0]           atomic_i,
    input logic        [SQ_ENTRIES-1:0]           data_valid_i,
    input mem_part_t   [SQ_ENTRIES-1:0]           part0_i,
    input mem_part_t   [SQ_ENTRIES-1:0]           part1_i,
    input logic        [SQ_ENTRIES-1:0][XLEN-1:0] data_i
);

  logic       [     7:0] expect_mask;
  logic       [XLEN-1:0] expect_data;
  fwd_block_e            expect_block;
  logic       [     7:0] data_match;

  fv_sq_fwd_ref #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .fwd_req_i     (fwd_req_i),
      .fwd_ppn_i     (fwd_ppn_i),
      .eligible_i    (eligible_i),
      .unresolved_i  (unresolved_i),
      .wrap_i        (wrap_i),
      .atomic_i      (atomic_i),
      .data_valid_i  (data_valid_i),
      .part0_i       (part0_i),
      .part1_i       (part1_i),
      .data_i        (data_i),
      .expect_mask_o (expect_mask),
      .expect_data_o (expect_data),
      .expect_block_o(expect_block)
  );

  for (genvar b = 0; b < 8; b++) begin : g_byte
    assign data_match[b] = !expect_mask[b] || (fwd_rsp_o.data[8*b+:8] == expect_data[8*b+:8]);
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_fwd_mask :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_o.mask == expect_mask)
  else $error("%m: forwarded bytes %h, expected %h", fwd_rsp_o.mask, expect_mask);

  a_fwd_data :
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_match == 8'hff)
  else $error("%m: forwarded data %h, expected %h", fwd_rsp_o.data, expect_data);

  a_fwd_source :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_o.src_valid == (expect_mask != '0))
  else $error("%m: source flag");

  a_fwd_block :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fwd_rsp_o.block == expect_block)
  else $error("%m: block %0d, expected %0d", fwd_rsp_o.block, expect_block);

endmodule

bind tnl_sq_fwd fv_sq_fwd_sva #(.SQ_ENTRIES(SQ_ENTRIES)) u_fv_sq_fwd_sva (.*);
