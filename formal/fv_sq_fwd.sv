// =============================================================================
// fv_sq_fwd.sv : per-byte SQ forwarding proof
// =============================================================================

module fv_sq_fwd
  import tnl_pkg::*;
#(
    parameter int unsigned SQ_ENTRIES = 4
) (
    input logic clk_i,

    input fwd_req_t                             fwd_req_i,
    input logic      [  PPN_BITS-1:0]           fwd_ppn_i,
    input logic      [SQ_ENTRIES-1:0]           eligible_i,
    input logic      [SQ_ENTRIES-1:0]           unresolved_i,
    input logic      [SQ_ENTRIES-1:0]           wrap_i,
    input logic      [SQ_ENTRIES-1:0]           atomic_i,
    input logic      [SQ_ENTRIES-1:0]           data_valid_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part0_i,
    input mem_part_t [SQ_ENTRIES-1:0]           part1_i,
    input logic      [SQ_ENTRIES-1:0][XLEN-1:0] data_i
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
  sq_fwd_rsp_t rsp;

  tnl_sq_fwd #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_fwd (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .fwd_req_i   (fwd_req_i),
      .fwd_ppn_i   (fwd_ppn_i),
      .fwd_rsp_o   (rsp),
      .eligible_i  (eligible_i),
      .unresolved_i(unresolved_i),
      .wrap_i      (wrap_i),
      .atomic_i    (atomic_i),
      .data_valid_i(data_valid_i),
      .part0_i     (part0_i),
      .part1_i     (part1_i),
      .data_i      (data_i)
  );

  // ===========================================================================
  // Entry state as the SQ keeps it
  // ===========================================================================
  // An entry with a known address is not unresolved, a load tag lies inside
  // the queue, and a split store's second part is the next word.
  always_comb begin
    assume ((eligible_i & unresolved_i) == '0);
    assume (32'(fwd_req_i.sq.idx) < SQ_ENTRIES);
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      assume (!part1_i[e].valid || (part0_i[e].valid && (part1_i[e].word == part0_i[e].word + 1'b1)));
    end
  end

  // ===========================================================================
  // Reference
  // ===========================================================================
  logic       [     7:0] expect_mask;
  logic       [XLEN-1:0] expect_data;
  fwd_block_e            expect_block;

  fv_sq_fwd_ref #(
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_ref (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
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

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic data_ok;

  always_comb begin
    data_ok = 1'b1;
    for (int b = 0; b < 8; b++) begin
      if (expect_mask[b] && (rsp.data[8*b+:8] != expect_data[8*b+:8])) begin
        data_ok = 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_fwd_mask : assert (rsp.mask == expect_mask);
      a_fwd_data : assert (data_ok);
      a_fwd_source : assert (rsp.src_valid == (expect_mask != '0));
      a_fwd_block : assert (rsp.block == expect_block);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A load that takes bytes from two stores while an older store has no
  // address yet, the case of the first design review finding
  logic [SQ_ENTRIES-1:0] unresolved_older;
  logic [SQ_ENTRIES-1:0] unresolved_older_q;

  for (genvar e = 0; e < SQ_ENTRIES; e++) begin : g_unresolved
    assign unresolved_older[e] = unresolved_i[e] && ((wrap_i[e] == fwd_req_i.sq.wrap)
                               ? (e < 32'(fwd_req_i.sq.idx)) : (e >= 32'(fwd_req_i.sq.idx)));
  end

  always_ff @(posedge clk_i) begin
    unresolved_older_q <= unresolved_older;
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_two_sources_unresolved :
      cover ((rsp.block == FWD_BLOCK_NONE)
                                        && ((u_ref.sources & (u_ref.sources - 1'b1)) != '0)
                                        && (unresolved_older_q != '0));
    end
  end

endmodule
