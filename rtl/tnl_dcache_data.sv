// =============================================================================
// tnl_dcache_data.sv : data array, eight word banks of ways
// =============================================================================

module tnl_dcache_data
  import tnl_pkg::*;
#(
    parameter  int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS,
    parameter  int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
    localparam int unsigned WAY_W       = $clog2(DCACHE_WAYS),
    localparam int unsigned SET_W       = $clog2(DCACHE_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Read ports: one row of every way per bank
    input  logic [DC_BANKS-1:0]                            read_i,
    input  logic [DC_BANKS-1:0][      SET_W-1:0]           read_row_i,
    output logic [DC_BANKS-1:0][DCACHE_WAYS-1:0][XLEN-1:0] read_data_o,

    // Write ports: one way per bank
    input logic [DC_BANKS-1:0]            write_i,
    input logic [DC_BANKS-1:0][SET_W-1:0] write_row_i,
    input logic [DC_BANKS-1:0][WAY_W-1:0] write_way_i,
    input logic [DC_BANKS-1:0][ XLEN-1:0] write_mask_i,
    input logic [DC_BANKS-1:0][ XLEN-1:0] write_data_i
);

  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    for (genvar way = 0; way < DCACHE_WAYS; way++) begin : g_way
      logic            way_write;
      logic [XLEN-1:0] way_mask;

      // Gate the mask per way, so that each mask gate drives one macro.
      // Synthesis does not see the macro pin load, and one shared mask byte
      // of a bank drove 64 pins.
      assign way_write = write_i[bank] && (write_way_i[bank] == WAY_W'(way));
      assign way_mask  = way_write ? write_mask_i[bank] : '0;

      tnl_ram_1r1w #(
          .DEPTH(DCACHE_SETS),
          .WIDTH(XLEN)
      ) u_ram (
          .clk_i  (clk_i),
          .read_i (read_i[bank]),
          .raddr_i(read_row_i[bank]),
          .rdata_o(read_data_o[bank][way]),
          .write_i(way_write),
          .waddr_i(write_row_i[bank]),
          .wmask_i(way_mask),
          .wdata_i(write_data_i[bank])
      );
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "tnl_assert.svh"

  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_check
    `TNL_ASSERT(write_way_in_range, write_i[bank] |-> (int'(write_way_i[bank]) < DCACHE_WAYS))
    `TNL_ASSERT_KNOWN(read_row_known, read_i[bank] ? read_row_i[bank] : '0)
  end

endmodule
