// =============================================================================
// tnl_rr_arb.sv : round-robin arbiter
// =============================================================================

module tnl_rr_arb #(
    parameter  int unsigned N       = 4,
    localparam int unsigned INDEX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic               clk_i,
    input  logic               rst_ni,
    input  logic [      N-1:0] req_i,
    input  logic               take_i,
    output logic               valid_o,
    output logic [INDEX_W-1:0] index_o,
    output logic [      N-1:0] grant_o
);

  logic [INDEX_W-1:0] pointer_q;
  logic [INDEX_W-1:0] pointer_d;
  logic               found_upper;
  logic               found_any;
  logic [INDEX_W-1:0] index_upper;
  logic [INDEX_W-1:0] index_any;

  // First request at or above the pointer, else the first overall
  always_comb begin
    found_upper = 1'b0;
    found_any   = 1'b0;
    index_upper = '0;
    index_any   = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (req_i[i] && !found_any) begin
        found_any = 1'b1;
        index_any = INDEX_W'(i);
      end
      if (req_i[i] && !found_upper && INDEX_W'(i) >= pointer_q) begin
        found_upper = 1'b1;
        index_upper = INDEX_W'(i);
      end
    end
  end

  assign valid_o = found_any;
  assign index_o = found_upper ? index_upper : index_any;

  always_comb begin
    grant_o = '0;
    if (valid_o) begin
      grant_o[index_o] = 1'b1;
    end
  end

  // Pointer moves past the winner
  always_comb begin
    pointer_d = pointer_q;
    if (take_i && valid_o) begin
      pointer_d = (index_o == INDEX_W'(N - 1)) ? '0 : index_o + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pointer_q <= '0;
    end else begin
      pointer_q <= pointer_d;
    end
  end

endmodule
