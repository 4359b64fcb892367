// =============================================================================
// tnl_mshr_wake.sv : MSHR wake, ownership response and bus error
// =============================================================================

module tnl_mshr_wake
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter  int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
    localparam int unsigned ID_W         = $clog2(MSHR_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input  mshr_entry_t [MSHR_ENTRIES-1:0] entry_i,
    input  logic        [MSHR_ENTRIES-1:0] free_i,
    input  logic        [MSHR_ENTRIES-1:0] install_next_i,
    input  logic                           queue_leave_i,
    input  logic                           install_done_i,
    input  logic        [        ID_W-1:0] install_id_i,
    output logic        [MSHR_ENTRIES-1:0] wake_take_o,
    output logic        [MSHR_ENTRIES-1:0] own_take_o,
    output logic        [  SB_ENTRIES-1:0] own_bit_o,
    output logic        [MSHR_ENTRIES-1:0] bus_take_o,

    // Uncached write errors
    input logic               io_error_i,
    input logic [PA_BITS-1:0] io_addr_i,

    // Lines held after a fill
    output logic [HOLD_CYCLES-1:0]                     hold_valid_o,
    output logic [HOLD_CYCLES-1:0][LINE_ADDR_BITS-1:0] hold_line_o,
    output logic [HOLD_CYCLES-1:0][      WAY_BITS-1:0] hold_way_o,

    output mshr_wake_t wake_o,
    output own_rsp_t   own_rsp_o,
    output logic       release_o,
    output bus_error_t bus_error_o,
    output own_drop_t  own_drop_o
);

  `include "tnl_assert.svh"

  localparam int unsigned SB_W = $clog2(SB_ENTRIES);

  // ===========================================================================
  // Arbiters
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] wake_want;
  logic                    wake_arb_valid;
  logic [        ID_W-1:0] wake_arb_index;
  logic [MSHR_ENTRIES-1:0] wake_arb_grant;
  logic [        ID_W-1:0] wake_index;
  logic                    hold_push;

  logic [MSHR_ENTRIES-1:0] own_want;
  logic                    own_arb_valid;
  logic [        ID_W-1:0] own_arb_index;
  logic [MSHR_ENTRIES-1:0] own_arb_grant;
  logic [        SB_W-1:0] own_entry;

  logic [MSHR_ENTRIES-1:0] bus_want;
  logic                    bus_arb_valid;
  logic [        ID_W-1:0] bus_arb_index;
  logic [MSHR_ENTRIES-1:0] bus_arb_grant;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      wake_want[i] = entry_i[i].valid && entry_i[i].wake_pending;
      own_want[i]  = entry_i[i].valid && entry_i[i].own_ready;
      bus_want[i]  = entry_i[i].valid && entry_i[i].bus_due;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_wake_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wake_want),
      .take_i (!install_done_i),
      .valid_o(wake_arb_valid),
      .index_o(wake_arb_index),
      .grant_o(wake_arb_grant)
  );

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_own_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (own_want),
      .take_i (1'b1),
      .valid_o(own_arb_valid),
      .index_o(own_arb_index),
      .grant_o(own_arb_grant)
  );

  // A refused uncached write is reported in its own cycle, so a refused store
  // grant waits in its entry while one is shown
  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_bus_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (bus_want),
      .take_i (!io_error_i),
      .valid_o(bus_arb_valid),
      .index_o(bus_arb_index),
      .grant_o(bus_arb_grant)
  );

  assign bus_take_o  = (bus_arb_valid && !io_error_i) ? bus_arb_grant : '0;

  // An install wakes its own loads, and other wakes wait for a free cycle.
  // Only an install starts the post-fill hold. The other wakes are a probe
  // that found the line in E or M and a refused grant, neither of which
  // filled anything, and a hold there would keep snoops off a store line
  // for HOLD_CYCLES before its first drain.
  assign wake_take_o = (wake_arb_valid && !install_done_i) ? wake_arb_grant : '0;
  assign wake_index  = install_done_i ? install_id_i : wake_arb_index;
  assign hold_push   = install_done_i;
  assign own_take_o  = own_arb_valid ? own_arb_grant : '0;

  // Lowest waiting store-buffer entry of the chosen MSHR
  always_comb begin
    logic found;
    found     = 1'b0;
    own_bit_o = '0;
    own_entry = '0;
    for (int unsigned s = 0; s < SB_ENTRIES; s++) begin
      if (entry_i[own_arb_index].owners[s] && !found) begin
        found        = 1'b1;
        own_bit_o[s] = 1'b1;
        own_entry    = SB_W'(s);
      end
    end
  end

  // ===========================================================================
  // Output registers
  // ===========================================================================
  mshr_wake_t wake_q;
  own_rsp_t   own_rsp_q;
  logic       release_q;
  bus_error_t bus_error_q;
  own_drop_t  own_drop_q;
  logic       wake_fault;

  // Loads waiting on a refused Upgrade replay and hit the S copy
  assign wake_fault = entry_i[wake_index].error && !entry_i[wake_index].no_data;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q       <= '0;
      own_rsp_q    <= '0;
      release_q    <= 1'b0;
      bus_error_q  <= '0;
      own_drop_q   <= '0;
      hold_valid_o <= '0;
      hold_line_o  <= '0;
      hold_way_o   <= '0;
    end else begin
      // Release is announced when a fill takes its last beat, about three
      // cycles before the MSHR frees, so that a replayed miss reaches S3 as it
      // frees. The free pulses again for a miss that came too early, and so
      // does a miss queue entry that leaves.
      release_q <= |free_i || |install_next_i || queue_leave_i;

      wake_q <= '0;
      if (install_done_i || wake_arb_valid) begin
        wake_q.valid <= 1'b1;
        wake_q.id    <= MSHR_ID_BITS'(wake_index);
        wake_q.error <= wake_fault;
        wake_q.line  <= entry_i[wake_index].line;
        wake_q.state <= wake_fault ? MESI_I : entry_i[wake_index].state;
        wake_q.way   <= entry_i[wake_index].way;
      end

      own_rsp_q <= '0;
      if (own_arb_valid) begin
        own_rsp_q.valid <= 1'b1;
        own_rsp_q.entry <= SB_IDX_BITS'(own_entry);
        own_rsp_q.line  <= entry_i[own_arb_index].line;
        own_rsp_q.owned <= !entry_i[own_arb_index].own_error;
        own_rsp_q.way   <= entry_i[own_arb_index].way;
        own_rsp_q.error <= entry_i[own_arb_index].own_error;
      end

      // The store buffer drops the refused line with the pulse
      bus_error_q <= '0;
      own_drop_q  <= '0;
      if (io_error_i) begin
        bus_error_q.valid <= 1'b1;
        bus_error_q.addr  <= io_addr_i;
      end else if (bus_arb_valid) begin
        bus_error_q.valid <= 1'b1;
        bus_error_q.addr  <= {entry_i[bus_arb_index].line, {LINE_OFF_BITS{1'b0}}};
        own_drop_q.valid  <= 1'b1;
        own_drop_q.line   <= entry_i[bus_arb_index].line;
      end

      hold_valid_o <= {hold_valid_o[HOLD_CYCLES-2:0], hold_push};
      hold_line_o  <= {hold_line_o[HOLD_CYCLES-2:0], entry_i[wake_index].line};
      hold_way_o   <= {hold_way_o[HOLD_CYCLES-2:0], entry_i[wake_index].way};
    end
  end

  assign wake_o      = wake_q;
  assign own_rsp_o   = own_rsp_q;
  assign release_o   = release_q;
  assign bus_error_o = bus_error_q;
  assign own_drop_o  = own_drop_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_own_rsp_owner, own_arb_valid |-> (own_bit_o != '0))
  `TNL_ASSERT(a_bus_due_store, bus_arb_valid |-> (entry_i[bus_arb_index].op != REQ_READ_SHARED))

endmodule
