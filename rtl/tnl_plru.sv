// =============================================================================
// tnl_plru.sv : tree pseudo-LRU bits and victim choice
// =============================================================================

module tnl_plru #(
    parameter  int unsigned WAYS    = 8,
    parameter  int unsigned SETS    = 64,
    parameter  int unsigned TOUCHES = 1,
    localparam int unsigned WAY_W   = (WAYS > 1) ? $clog2(WAYS) : 1,
    localparam int unsigned SET_W   = (SETS > 1) ? $clog2(SETS) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Accesses, applied in index order
    input logic [TOUCHES-1:0]            touch_i,
    input logic [TOUCHES-1:0][SET_W-1:0] touch_set_i,
    input logic [TOUCHES-1:0][WAY_W-1:0] touch_way_i,

    // Victim choice among allowed ways
    input  logic [SET_W-1:0] lookup_set_i,
    input  logic [ WAYS-1:0] lookup_allowed_i,
    output logic             lookup_found_o,
    output logic [WAY_W-1:0] lookup_way_o
);

  // ===========================================================================
  // Tree shape
  // ===========================================================================
  // The tree has a power-of-two number of leaves. Leaves past WAYS are never
  // allowed, and the walk turns away from a subtree with no allowed leaf, so
  // any way count works.
  localparam int unsigned LEVELS = WAY_W;
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned NODES = LEAVES - 1;
  localparam int unsigned HEAP = 2 * LEAVES - 1;

  typedef logic [NODES-1:0] tree_t;

  // Node bit 0 points the victim walk left, 1 right. A touch points every
  // node on the path away from the touched way.
  function automatic tree_t touch(tree_t bits, logic [WAY_W-1:0] way);
    tree_t result;
    result = bits;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      for (int unsigned index = 0; index < (1 << level); index++) begin
        if ((LEVELS'(way) >> (LEVELS - level)) == LEVELS'(index)) begin
          result[(1<<level)-1+index] = ~way[LEVELS-1-level];
        end
      end
    end
    return result;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  tree_t [SETS-1:0] bits_q;
  tree_t [SETS-1:0] bits_d;

  always_comb begin
    bits_d = bits_q;
    for (int unsigned port = 0; port < TOUCHES; port++) begin
      if (touch_i[port]) begin
        bits_d[touch_set_i[port]] = touch(bits_d[touch_set_i[port]], touch_way_i[port]);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bits_q <= '0;
    end else begin
      bits_q <= bits_d;
    end
  end

  // ===========================================================================
  // Victim walk
  // ===========================================================================
  logic  [HEAP-1:0] has_allowed;
  tree_t            lookup_bits;

  assign lookup_bits = bits_q[lookup_set_i];

  always_comb begin
    has_allowed = '0;
    for (int unsigned leaf = 0; leaf < LEAVES; leaf++) begin
      if (leaf < WAYS) begin
        has_allowed[NODES+leaf] = lookup_allowed_i[leaf];
      end
    end
    for (int node = int'(NODES) - 1; node >= 0; node--) begin
      has_allowed[node] = has_allowed[2*node+1] | has_allowed[2*node+2];
    end
  end

  always_comb begin
    int unsigned node;
    logic        right;
    node         = 0;
    lookup_way_o = '0;
    for (int unsigned level = 0; level < LEVELS; level++) begin
      right = lookup_bits[node];
      if (right && !has_allowed[2*node+2]) begin
        right = 1'b0;
      end else if (!right && !has_allowed[2*node+1]) begin
        right = 1'b1;
      end
      lookup_way_o[LEVELS-1-level] = right;
      node = 2 * node + 1 + int'(right);
    end
  end

  assign lookup_found_o = has_allowed[0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "tnl_assert.svh"

  for (genvar port = 0; port < TOUCHES; port++) begin : g_touch_check
    `TNL_ASSERT(touch_way_in_range, touch_i[port] |-> (int'(touch_way_i[port]) < WAYS))
    `TNL_ASSERT(touch_set_in_range, touch_i[port] |-> (int'(touch_set_i[port]) < SETS))
  end

  `TNL_ASSERT(lookup_way_allowed, lookup_found_o |-> lookup_allowed_i[lookup_way_o])

endmodule
