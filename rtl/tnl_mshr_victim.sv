// =============================================================================
// tnl_mshr_victim.sv : evicted lines held until their WbAck
// =============================================================================

module tnl_mshr_victim
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned VICTIM_ENTRIES = 2 * DEF_MSHR_ENTRIES,
    parameter  int unsigned WBB_ENTRIES    = DEF_WBB_ENTRIES,
    localparam int unsigned VICTIM_W       = $clog2(VICTIM_ENTRIES),
    localparam int unsigned WBB_W          = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Reservation for a victim operation
    output logic                free_o,
    output logic [VICTIM_W-1:0] free_index_o,
    input  logic                reserve_i,

    // Victim response: a line left the cache, or the reservation returns
    input logic                      fill_i,
    input logic                      cancel_i,
    input logic [      VICTIM_W-1:0] fill_index_i,
    input logic [LINE_ADDR_BITS-1:0] fill_line_i,
    input logic                      fill_dirty_i,
    input logic [         WBB_W-1:0] fill_wbb_i,
    input logic                      fill_sent_i,

    // RSP messages taken, WriteBack data claimed by a snoop
    input logic [VICTIM_ENTRIES-1:0] take_i,
    input logic [   WBB_ENTRIES-1:0] wbb_claimed_i,
    input logic [   WBB_ENTRIES-1:0] wbb_release_mask_i,

    // WbAck
    input logic                wback_i,
    input logic [VICTIM_W-1:0] wback_id_i,

    output victim_entry_t [VICTIM_ENTRIES-1:0] entry_o
);

  `include "tnl_assert.svh"

  victim_entry_t [VICTIM_ENTRIES-1:0] entry_q;
  victim_entry_t [VICTIM_ENTRIES-1:0] entry_d;

  assign entry_o = entry_q;

  // ===========================================================================
  // Free entry
  // ===========================================================================
  always_comb begin
    free_o       = 1'b0;
    free_index_o = '0;
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      if (!entry_q[v].valid && !free_o) begin
        free_o       = 1'b1;
        free_index_o = VICTIM_W'(v);
      end
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    entry_d = entry_q;

    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      if (take_i[v]) begin
        entry_d[v].state = VICTIM_SENT;
      end

      // A snoop took the WriteBack data: the line leaves as an Evict
      if (entry_q[v].valid && entry_q[v].state == VICTIM_WRITEBACK &&
          wbb_release_mask_i[entry_q[v].wbb[WBB_W-1:0]] &&
          wbb_claimed_i[entry_q[v].wbb[WBB_W-1:0]]) begin
        entry_d[v].state = VICTIM_EVICT;
      end

      if (wback_i && wback_id_i == VICTIM_W'(v)) begin
        entry_d[v] = '0;
      end
    end

    if (reserve_i) begin
      entry_d[free_index_o].valid = 1'b1;
      entry_d[free_index_o].state = VICTIM_NONE;
    end

    if (fill_i) begin
      entry_d[fill_index_i].line = fill_line_i;
      entry_d[fill_index_i].wbb = WBB_ID_BITS'(fill_wbb_i);
      entry_d[fill_index_i].state = fill_sent_i ? VICTIM_SENT :
                                    fill_dirty_i ? VICTIM_WRITEBACK : VICTIM_EVICT;
    end

    if (cancel_i) begin
      entry_d[fill_index_i] = '0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_reserve_free, reserve_i |-> free_o)
  `TNL_ASSERT(
      a_fill_reserved,
      (fill_i || cancel_i) |-> (entry_q[fill_index_i].valid && entry_q[fill_index_i].state == VICTIM_NONE))
  `TNL_ASSERT(a_wback_sent,
              wback_i |-> (entry_q[wback_id_i].valid && entry_q[wback_id_i].state == VICTIM_SENT))
  `TNL_ASSERT(a_wback_id_range, wback_i |-> (int'(wback_id_i) < VICTIM_ENTRIES))
  `TNL_ASSERT(a_fill_one_way, !(fill_i && cancel_i))

`ifndef SYNTHESIS
  logic [VICTIM_ENTRIES-1:0] line_unique;

  always_comb begin
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      line_unique[v] = 1'b1;
      for (int unsigned u = 0; u < VICTIM_ENTRIES; u++) begin
        if (u != v && entry_q[u].valid && entry_q[v].valid && entry_q[u].state != VICTIM_NONE &&
            entry_q[v].state != VICTIM_NONE && entry_q[u].line == entry_q[v].line) begin
          line_unique[v] = 1'b0;
        end
      end
    end
  end

  `TNL_ASSERT(a_one_victim_per_line, &line_unique)
`endif

endmodule
