// =============================================================================
// tnl_lq_oldest.sv : oldest requesting LQ entry, from the head
// =============================================================================

module tnl_lq_oldest #(
    parameter  int unsigned ENTRIES   = 64,
    // Request i stands for LQ entry i * STRIDE + OFFSET
    parameter  int unsigned STRIDE    = 1,
    parameter  int unsigned OFFSET    = 0,
    parameter  int unsigned HEAD_BITS = $clog2(ENTRIES * STRIDE),
    localparam int unsigned PTR_BITS  = $clog2(ENTRIES)
) (
    input  logic [  ENTRIES-1:0] request_i,
    input  logic [HEAD_BITS-1:0] head_i,
    output logic                 valid_o,
    output logic [ PTR_BITS-1:0] index_o
);

  localparam int unsigned LEAVES = 1 << PTR_BITS;

  // Entries at or after the head are older than those that wrapped past zero,
  // so the search runs twice and the wrapped half is the fallback.
  logic [ENTRIES-1:0] from_head;

  always_comb begin
    for (int unsigned i = 0; i < ENTRIES; i++) begin
      from_head[i] = request_i[i] && ((i * STRIDE + OFFSET) >= 32'(head_i));
    end
  end

  // ===========================================================================
  // First-set trees
  // ===========================================================================
  logic [2*LEAVES-1:1]               upper_valid;
  logic [2*LEAVES-1:1][PTR_BITS-1:0] upper_index;
  logic [2*LEAVES-1:1]               lower_valid;
  logic [2*LEAVES-1:1][PTR_BITS-1:0] lower_index;

  always_comb begin
    for (int unsigned i = 0; i < LEAVES; i++) begin
      upper_valid[LEAVES+i] = (i < ENTRIES) ? from_head[i] : 1'b0;
      lower_valid[LEAVES+i] = (i < ENTRIES) ? request_i[i] : 1'b0;
      upper_index[LEAVES+i] = PTR_BITS'(i);
      lower_index[LEAVES+i] = PTR_BITS'(i);
    end
    for (int unsigned node = LEAVES - 1; node >= 1; node--) begin
      upper_valid[node] = upper_valid[2*node] || upper_valid[2*node+1];
      upper_index[node] = upper_valid[2*node] ? upper_index[2*node] : upper_index[2*node+1];
      lower_valid[node] = lower_valid[2*node] || lower_valid[2*node+1];
      lower_index[node] = lower_valid[2*node] ? lower_index[2*node] : lower_index[2*node+1];
    end
  end

  assign valid_o = lower_valid[1];
  assign index_o = upper_valid[1] ? upper_index[1] : lower_index[1];

endmodule
