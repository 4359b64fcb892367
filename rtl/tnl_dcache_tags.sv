// =============================================================================
// tnl_dcache_tags.sv : tag array copies, one write for all
// =============================================================================

module tnl_dcache_tags
  import tnl_pkg::*;
#(
    parameter  int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS,
    parameter  int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
    parameter  int unsigned COPIES      = DEF_LOAD_PIPES + 1,
    localparam int unsigned SET_W       = $clog2(DCACHE_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Reads, one port per copy
    input  logic [COPIES-1:0]                                read_i,
    input  logic [COPIES-1:0][      SET_W-1:0]               read_set_i,
    output logic [COPIES-1:0][DCACHE_WAYS-1:0][TAG_BITS-1:0] read_tags_o,

    // Whole-row write into every copy
    input logic                                 write_i,
    input logic [      SET_W-1:0]               write_set_i,
    input logic [DCACHE_WAYS-1:0][TAG_BITS-1:0] write_tags_i
);

  localparam int unsigned ROW_BITS = DCACHE_WAYS * TAG_BITS;

  for (genvar copy = 0; copy < COPIES; copy++) begin : g_copy
    tnl_ram_1rw #(
        .DEPTH(DCACHE_SETS),
        .WIDTH(ROW_BITS)
    ) u_ram (
        .clk_i   (clk_i),
        .enable_i(read_i[copy] || write_i),
        .write_i (write_i),
        .addr_i  (write_i ? write_set_i : read_set_i[copy]),
        .wdata_i (write_tags_i),
        .rdata_o (read_tags_o[copy])
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "tnl_assert.svh"

  `TNL_ASSERT(read_during_write, write_i |-> (read_i == '0))

endmodule
