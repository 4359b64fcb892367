// =============================================================================
// tnl_wbb.sv : write-back buffer for dirty victim lines
// =============================================================================

module tnl_wbb
  import tnl_pkg::*;
#(
    parameter  int unsigned WBB_ENTRIES = DEF_WBB_ENTRIES,
    localparam int unsigned WBB_W       = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1,
    localparam int unsigned LINE_BITS   = LINE_BYTES * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation for a victim operation
    output logic             free_o,
    output logic [WBB_W-1:0] free_index_o,
    input  logic             reserve_i,

    // Victim response
    input logic                      fill_i,
    input logic                      cancel_i,
    input logic [         WBB_W-1:0] fill_index_i,
    input logic [LINE_ADDR_BITS-1:0] fill_line_i,
    input logic [     LINE_BITS-1:0] fill_data_i,

    // Snoop search
    input  logic [LINE_ADDR_BITS-1:0] search_line_i,
    output logic                      search_hit_o,
    output logic [         WBB_W-1:0] search_index_o,
    output logic [     LINE_BITS-1:0] search_data_o,
    input  logic                      claim_i,

    // WriteBack flits
    input  logic                 start_i,
    input  logic [    WBB_W-1:0] start_index_i,
    input  logic [    WBB_W-1:0] read_index_i,
    output logic [LINE_BITS-1:0] read_data_o,
    input  logic                 release_i,
    input  logic [    WBB_W-1:0] release_index_i,

    output logic [WBB_ENTRIES-1:0] claimed_o,
    output logic [WBB_ENTRIES-1:0] release_mask_o
);

  `include "tnl_assert.svh"

  // ===========================================================================
  // Entry state
  // ===========================================================================
  typedef struct packed {
    logic                      busy;     // reserved or holding a line
    logic                      full;
    logic                      started;  // WriteBack flit 0 is on RSP
    logic                      claimed;  // a snoop took the data
    logic [LINE_ADDR_BITS-1:0] line;
  } wbb_entry_t;

  wbb_entry_t [WBB_ENTRIES-1:0] entry_q;
  wbb_entry_t [WBB_ENTRIES-1:0] entry_d;
  logic       [  LINE_BITS-1:0] data_q  [WBB_ENTRIES];

  // ===========================================================================
  // Free entry and snoop search
  // ===========================================================================
  always_comb begin
    free_o       = 1'b0;
    free_index_o = '0;
    for (int unsigned i = 0; i < WBB_ENTRIES; i++) begin
      if (!entry_q[i].busy && !free_o) begin
        free_o       = 1'b1;
        free_index_o = WBB_W'(i);
      end
    end
  end

  always_comb begin
    search_hit_o   = 1'b0;
    search_index_o = '0;
    for (int unsigned i = 0; i < WBB_ENTRIES; i++) begin
      if (entry_q[i].full && !entry_q[i].claimed && !entry_q[i].started &&
          !(start_i && start_index_i == WBB_W'(i)) && entry_q[i].line == search_line_i) begin
        search_hit_o   = 1'b1;
        search_index_o = WBB_W'(i);
      end
    end
  end

  assign read_data_o   = data_q[read_index_i];
  assign search_data_o = data_q[search_index_o];

  always_comb begin
    for (int unsigned i = 0; i < WBB_ENTRIES; i++) begin
      claimed_o[i]      = entry_q[i].claimed;
      release_mask_o[i] = release_i && (release_index_i == WBB_W'(i));
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    entry_d = entry_q;

    if (reserve_i) begin
      entry_d[free_index_o].busy = 1'b1;
    end

    if (fill_i) begin
      entry_d[fill_index_i].full = 1'b1;
      entry_d[fill_index_i].line = fill_line_i;
    end

    if (cancel_i) begin
      entry_d[fill_index_i] = '0;
    end

    if (claim_i) begin
      entry_d[search_index_o].claimed = 1'b1;
    end

    if (start_i) begin
      entry_d[start_index_i].started = 1'b1;
    end

    if (release_i) begin
      entry_d[release_index_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // Line data needs no reset
  always_ff @(posedge clk_i) begin
    if (fill_i) begin
      data_q[fill_index_i] <= fill_data_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_reserve_free, reserve_i |-> free_o)
  `TNL_ASSERT(a_fill_reserved,
              (fill_i || cancel_i) |-> (entry_q[fill_index_i].busy && !entry_q[fill_index_i].full))
  `TNL_ASSERT(a_release_once, release_i |-> entry_q[release_index_i].full)
  `TNL_ASSERT(a_claim_hit, claim_i |-> search_hit_o)
  `TNL_ASSERT(
      a_start_unclaimed,
      start_i |-> ((entry_q[start_index_i].full || (fill_i && fill_index_i == start_index_i)) && !entry_q[start_index_i].claimed && !entry_q[start_index_i].started))

endmodule
