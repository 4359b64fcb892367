// =============================================================================
// tnl_mshr_l2.sv : MSHR request, response and fill channels
// =============================================================================

module tnl_mshr_l2
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES   = DEF_MSHR_ENTRIES,
    parameter  int unsigned WBB_ENTRIES    = DEF_WBB_ENTRIES,
    parameter  int unsigned LOAD_PIPES     = DEF_LOAD_PIPES,
    parameter  int unsigned DCACHE_SETS    = DEF_DCACHE_SETS,
    parameter  int unsigned EARLY_SLOTS    = MAX_SLOTS,
    parameter  int unsigned VICTIM_ENTRIES = 2 * DEF_MSHR_ENTRIES,
    localparam int unsigned VICTIM_W       = $clog2(VICTIM_ENTRIES),
    localparam int unsigned ID_W           = $clog2(MSHR_ENTRIES),
    localparam int unsigned WBB_W          = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1,
    localparam int unsigned SLOT_W         = (EARLY_SLOTS > 1) ? $clog2(EARLY_SLOTS) : 1,
    localparam int unsigned REQUESTERS     = LOAD_PIPES + 1,
    localparam int unsigned LINE_BITS      = LINE_BYTES * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input mshr_entry_t  [MSHR_ENTRIES-1:0]                     entry_i,
    input logic         [ DCACHE_SETS-1:0]                     victim_busy_i,
    input logic                                                slot_free_i,
    input mshr_intake_e [  REQUESTERS-1:0]                     intake_kind_i,
    input logic         [  REQUESTERS-1:0][          ID_W-1:0] intake_id_i,
    input logic         [  REQUESTERS-1:0][LINE_ADDR_BITS-1:0] intake_line_i,
    input logic                                                head_take_i,
    input logic         [        ID_W-1:0]                     head_id_i,
    input queue_entry_t                                        head_entry_i,

    // REQ channel
    output logic                       l2_req_valid_o,
    input  logic                       l2_req_ready_i,
    output l2_req_t                    l2_req_o,
    output logic    [MSHR_ENTRIES-1:0] req_take_o,
    output logic                       req_direct_o,
    output logic    [        ID_W-1:0] req_direct_id_o,
    input  io_req_t                    io_i,
    input  logic    [ TXN_ID_BITS-1:0] io_id_i,
    output logic                       io_take_o,

    // RSP channel
    output logic                               l2_rsp_valid_o,
    input  logic                               l2_rsp_ready_i,
    output l2_rsp_t                            l2_rsp_o,
    output logic                               l2_ack_out_valid_o,
    output l2_ack_out_t                        l2_ack_out_o,
    input  logic                               snoop_rsp_valid_i,
    input  l2_rsp_t                            snoop_rsp_i,
    input  logic                               snoop_rsp_release_i,
    input  logic          [         WBB_W-1:0] snoop_rsp_release_index_i,
    output logic                               snoop_rsp_take_o,
    input  logic                               install_done_i,
    input  logic          [          ID_W-1:0] install_id_i,
    input  logic                               victim_now_i,
    input  victim_entry_t [VICTIM_ENTRIES-1:0] victim_i,
    input  logic          [VICTIM_ID_BITS-1:0] victim_now_id_i,
    input  logic          [LINE_ADDR_BITS-1:0] victim_now_line_i,
    input  logic                               victim_dirty_i,
    input  logic          [     BEAT_BITS-1:0] victim_data_i,
    output logic                               victim_direct_o,
    output logic          [  MSHR_ENTRIES-1:0] ack_take_o,
    output logic          [VICTIM_ENTRIES-1:0] victim_take_o,

    // Write-back buffer
    input  logic [      WBB_W-1:0] wbb_fill_index_i,
    input  logic [WBB_ENTRIES-1:0] wbb_claimed_i,
    input  logic [  LINE_BITS-1:0] wbb_read_data_i,
    output logic                   wbb_start_o,
    output logic [      WBB_W-1:0] wbb_start_index_o,
    output logic [      WBB_W-1:0] wbb_read_index_o,
    output logic                   wbb_release_o,
    output logic [      WBB_W-1:0] wbb_release_index_o,

    // Grant beats
    input  logic                        gnt_data_i,
    input  logic     [        ID_W-1:0] gnt_id_i,
    input  logic                        gnt_error_i,
    input  logic                        gnt_beat_i,
    input  logic     [   BEAT_BITS-1:0] gnt_payload_i,
    output logic                        gnt_park_o,
    output logic     [MSHR_ENTRIES-1:0] copy_take_o,
    output logic                        copy_beat_o,
    output dc_fill_t                    fill_o
);

  `include "tnl_assert.svh"

  localparam int unsigned SET_W = $clog2(DCACHE_SETS);

  // Only the set index of the line is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // REQ channel
  // ===========================================================================
  l2_req_t                      req_q;
  logic                         req_valid_q;
  logic                         req_load;
  logic    [  MSHR_ENTRIES-1:0] req_early;
  logic    [  MSHR_ENTRIES-1:0] req_want;
  logic                         req_arb_valid;
  logic    [          ID_W-1:0] req_arb_index;
  logic    [  MSHR_ENTRIES-1:0] req_arb_grant;
  logic                         req_take_any;
  logic    [LINE_ADDR_BITS-1:0] req_direct_line;
  l2_req_op_e                   req_direct_op;

  assign req_load = !req_valid_q || l2_req_ready_i;

  // An early REQ waits while another entry's victim choice is in flight in
  // its set, because that choice may be evicting this very line and the
  // request must then wait for the WbAck.
  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      req_early[i] = ((entry_i[i].phase == PHASE_VICTIM) ||
                      (entry_i[i].phase == PHASE_VICTIM_BUSY)) &&
                     !entry_i[i].sent && !entry_i[i].granted &&
                     ((entry_i[i].phase == PHASE_VICTIM_BUSY) ||
                      !victim_busy_i[set_of(entry_i[i].line)]) &&
          (entry_i[i].slot_valid || slot_free_i);
      req_want[i]  = entry_i[i].valid && !entry_i[i].blocked &&
                     ((entry_i[i].phase == PHASE_REQUEST) || req_early[i]);
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_req_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (req_want),
      .take_i (req_take_any),
      .valid_o(req_arb_valid),
      .index_o(req_arb_index),
      .grant_o(req_arb_grant)
  );

  assign io_take_o    = req_load && io_i.valid;
  assign req_take_any = req_load && req_arb_valid && !io_i.valid;
  assign req_take_o   = req_take_any ? req_arb_grant : '0;

  // An allocation of a line known to be absent sends its REQ at once when the
  // REQ register is idle: the queue head first, then load misses
  always_comb begin
    req_direct_o    = 1'b0;
    req_direct_id_o = '0;
    req_direct_line = '0;
    req_direct_op   = REQ_READ_SHARED;
    if (req_load && !req_arb_valid && !io_i.valid && slot_free_i) begin
      if (head_take_i && head_entry_i.probe == QUEUE_PROBE_ABSENT && !head_entry_i.blocked &&
          !victim_busy_i[set_of(head_entry_i.line)]) begin
        req_direct_o    = 1'b1;
        req_direct_id_o = head_id_i;
        req_direct_line = head_entry_i.line;
        req_direct_op   = (head_entry_i.owners != '0) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
      end
      for (int unsigned r = 1; r < REQUESTERS; r++) begin
        if (!req_direct_o && intake_kind_i[r] == INTAKE_ALLOC && !victim_busy_i[set_of(
                intake_line_i[r]
            )]) begin
          req_direct_o    = 1'b1;
          req_direct_id_o = intake_id_i[r];
          req_direct_line = intake_line_i[r];
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_valid_q <= 1'b0;
      req_q       <= '0;
    end else if (req_load) begin
      req_valid_q <= io_take_o || req_take_any || req_direct_o;
      req_q       <= '0;
      if (io_take_o) begin
        req_q.op   <= (io_i.op == IO_READ) ? REQ_READ_NOSNOOP : REQ_WRITE_NOSNOOP;
        req_q.id   <= io_id_i;
        req_q.addr <= io_i.addr;
        req_q.size <= io_i.size;
        req_q.mask <= io_i.mask;
        req_q.data <= io_i.data;
      end else if (req_take_any) begin
        req_q.op   <= entry_i[req_arb_index].op;
        req_q.id   <= TXN_ID_BITS'(req_arb_index);
        req_q.addr <= {entry_i[req_arb_index].line, {LINE_OFF_BITS{1'b0}}};
      end else begin
        req_q.op   <= req_direct_op;
        req_q.id   <= TXN_ID_BITS'(req_direct_id_o);
        req_q.addr <= {req_direct_line, {LINE_OFF_BITS{1'b0}}};
      end
    end
  end

  // The head's loads and owners are not part of its REQ
  logic unused_head_fields;
  assign unused_head_fields = ^{head_entry_i.valid, head_entry_i.loads, head_entry_i.oldest,
                                head_entry_i.blocker};

  assign l2_req_valid_o = req_valid_q;
  assign l2_req_o       = req_q;

  // ===========================================================================
  // ACK out
  // ===========================================================================
  // GrantAck is loaded in the cycle the cache takes the install, and those of
  // refused grants in round-robin order. The channel never waits.
  l2_ack_out_t                    ack_q;
  logic                           ack_valid_q;
  logic        [MSHR_ENTRIES-1:0] ack_want;
  logic                           ack_arb_valid;
  logic        [        ID_W-1:0] ack_arb_index;
  logic        [MSHR_ENTRIES-1:0] ack_arb_grant;
  logic                           ack_arb_take;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      ack_want[i] = entry_i[i].valid && entry_i[i].ack_pending;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_ack_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ack_want),
      .take_i (ack_arb_take),
      .valid_o(ack_arb_valid),
      .index_o(ack_arb_index),
      .grant_o(ack_arb_grant)
  );

  assign ack_arb_take = !install_done_i && ack_arb_valid;
  assign ack_take_o   = ack_arb_take ? ack_arb_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ack_valid_q <= 1'b0;
      ack_q       <= '0;
    end else begin
      ack_valid_q <= install_done_i || ack_arb_valid;
      ack_q.id    <= TXN_ID_BITS'(install_done_i ? install_id_i : ack_arb_index);
    end
  end

  assign l2_ack_out_valid_o = ack_valid_q;
  assign l2_ack_out_o       = ack_q;

  // ===========================================================================
  // RSP channel
  // ===========================================================================
  // Priority: second WriteBack flit, snoop response, a WriteBack or Evict
  // straight from its coherence response, then the other entries in
  // round-robin order. A message for a line whose GrantAck has not left yet
  // waits, because the home must see the GrantAck first.
  l2_rsp_t                            rsp_q;
  logic                               rsp_valid_q;
  logic                               rsp_release_q;
  logic          [         WBB_W-1:0] rsp_release_index_q;
  logic                               wb_second_q;
  logic          [         WBB_W-1:0] wb_index_q;
  l2_rsp_t                            wb_head_q;
  logic                               rsp_load;
  logic                               rsp_open;
  logic          [VICTIM_ENTRIES-1:0] rsp_want;
  logic                               rsp_arb_valid;
  logic          [      VICTIM_W-1:0] rsp_arb_index;
  logic          [VICTIM_ENTRIES-1:0] rsp_arb_grant;
  logic                               rsp_mshr_take;
  logic                               snoop_ack_owed;
  logic                               victim_ack_owed;
  logic                               entry_ack_owed;
  // The valid bit of the chosen victim is already in rsp_arb_valid
  /* verilator lint_off UNUSEDSIGNAL */
  victim_entry_t                      rsp_entry;
  /* verilator lint_on UNUSEDSIGNAL */

  function automatic logic ack_owed(logic [LINE_ADDR_BITS-1:0] line);
    logic owed;
    owed = 1'b0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      owed |= entry_i[i].valid && entry_i[i].ack_pending && (entry_i[i].line == line);
    end
    return owed;
  endfunction

  assign snoop_ack_owed  = ack_owed(snoop_rsp_i.line);
  assign victim_ack_owed = ack_owed(victim_now_line_i);
  assign rsp_load        = !rsp_valid_q || l2_rsp_ready_i;
  assign rsp_open        = rsp_load && !wb_second_q && !(snoop_rsp_valid_i && !snoop_ack_owed);

  always_comb begin
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      rsp_want[v] = victim_i[v].valid &&
                    ((victim_i[v].state == VICTIM_EVICT) ||
                     ((victim_i[v].state == VICTIM_WRITEBACK) &&
                      !wbb_claimed_i[victim_i[v].wbb[WBB_W-1:0]]));
    end
  end

  tnl_rr_arb #(
      .N(VICTIM_ENTRIES)
  ) u_rsp_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (rsp_want),
      .take_i (rsp_mshr_take),
      .valid_o(rsp_arb_valid),
      .index_o(rsp_arb_index),
      .grant_o(rsp_arb_grant)
  );

  assign rsp_entry = victim_i[rsp_arb_index];
  assign snoop_rsp_take_o = rsp_load && !wb_second_q && snoop_rsp_valid_i && !snoop_ack_owed;
  assign victim_direct_o = rsp_open && victim_now_i && !victim_ack_owed;
  assign entry_ack_owed = ack_owed(rsp_entry.line);
  assign rsp_mshr_take = rsp_open && !victim_direct_o && rsp_arb_valid && !entry_ack_owed;
  assign wbb_start_o         = (victim_direct_o && victim_dirty_i) ||
                               (rsp_mshr_take && (rsp_entry.state == VICTIM_WRITEBACK));
  assign wbb_start_index_o = victim_direct_o ? wbb_fill_index_i : rsp_entry.wbb[WBB_W-1:0];
  assign wbb_read_index_o = wb_second_q ? wb_index_q : rsp_entry.wbb[WBB_W-1:0];
  assign wbb_release_o = rsp_valid_q && l2_rsp_ready_i && rsp_release_q;
  assign wbb_release_index_o = rsp_release_index_q;
  assign victim_take_o = rsp_mshr_take ? rsp_arb_grant : '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q               <= '0;
      rsp_valid_q         <= 1'b0;
      rsp_release_q       <= 1'b0;
      rsp_release_index_q <= '0;
      wb_second_q         <= 1'b0;
      wb_index_q          <= '0;
      wb_head_q           <= '0;
    end else if (rsp_load) begin
      rsp_valid_q   <= 1'b0;
      rsp_release_q <= 1'b0;
      if (wb_second_q) begin
        rsp_valid_q         <= 1'b1;
        rsp_q               <= wb_head_q;
        rsp_q.beat          <= 1'b1;
        rsp_q.last          <= 1'b1;
        rsp_q.data          <= wbb_read_data_i[LINE_BITS-1:BEAT_BITS];
        rsp_release_q       <= 1'b1;
        rsp_release_index_q <= wb_index_q;
        wb_second_q         <= 1'b0;
      end else if (snoop_rsp_take_o) begin
        rsp_valid_q         <= 1'b1;
        rsp_q               <= snoop_rsp_i;
        rsp_release_q       <= snoop_rsp_release_i;
        rsp_release_index_q <= snoop_rsp_release_index_i;
      end else if (victim_direct_o) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '0;
        rsp_q.op    <= victim_dirty_i ? RSP_WRITEBACK : RSP_EVICT;
        rsp_q.id    <= TXN_ID_BITS'(victim_now_id_i);
        rsp_q.line  <= victim_now_line_i;
        rsp_q.last  <= !victim_dirty_i;
        if (victim_dirty_i) begin
          rsp_q.has_data     <= 1'b1;
          rsp_q.data         <= victim_data_i;
          wb_second_q        <= 1'b1;
          wb_index_q         <= wbb_fill_index_i;
          wb_head_q          <= '0;
          wb_head_q.op       <= RSP_WRITEBACK;
          wb_head_q.id       <= TXN_ID_BITS'(victim_now_id_i);
          wb_head_q.line     <= victim_now_line_i;
          wb_head_q.has_data <= 1'b1;
        end
      end else if (rsp_mshr_take) begin
        rsp_valid_q <= 1'b1;
        rsp_q       <= '0;
        rsp_q.id    <= TXN_ID_BITS'(rsp_arb_index);
        rsp_q.line  <= rsp_entry.line;
        rsp_q.last  <= 1'b1;
        if (rsp_entry.state == VICTIM_WRITEBACK) begin
          rsp_q.op           <= RSP_WRITEBACK;
          rsp_q.has_data     <= 1'b1;
          rsp_q.last         <= 1'b0;
          rsp_q.data         <= wbb_read_data_i[BEAT_BITS-1:0];
          wb_second_q        <= 1'b1;
          wb_index_q         <= rsp_entry.wbb[WBB_W-1:0];
          wb_head_q          <= '0;
          wb_head_q.op       <= RSP_WRITEBACK;
          wb_head_q.id       <= TXN_ID_BITS'(rsp_arb_index);
          wb_head_q.line     <= rsp_entry.line;
          wb_head_q.has_data <= 1'b1;
        end else begin
          rsp_q.op <= RSP_EVICT;
        end
      end
    end
  end

  assign l2_rsp_valid_o = rsp_valid_q;
  assign l2_rsp_o       = rsp_q;

  // ===========================================================================
  // Fill beats and early-grant slots
  // ===========================================================================
  // A REQ sent before its way is reserved holds a slot, because GNT never
  // waits. A beat whose way is reserved goes straight to fill_o, any other
  // parks in its entry's slot and is copied in a cycle with no direct beat.
  dc_fill_t                    fill_q;
  logic                        gnt_direct;
  logic     [MSHR_ENTRIES-1:0] copy_want;
  logic                        copy_valid;
  logic     [        ID_W-1:0] copy_index;
  logic     [MSHR_ENTRIES-1:0] copy_grant;
  logic     [   BEAT_BITS-1:0] slot_data_q[EARLY_SLOTS][LINE_BEATS];

  assign gnt_direct = gnt_data_i && entry_i[gnt_id_i].way_valid;
  assign gnt_park_o = gnt_data_i && !entry_i[gnt_id_i].way_valid && !gnt_error_i;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      copy_want[i] = entry_i[i].valid && entry_i[i].slot_valid && entry_i[i].way_valid &&
                     (entry_i[i].held != '0) && !entry_i[i].error;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_copy_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (copy_want),
      .take_i (!gnt_direct),
      .valid_o(copy_valid),
      .index_o(copy_index),
      .grant_o(copy_grant)
  );

  assign copy_take_o = (copy_valid && !gnt_direct) ? copy_grant : '0;
  assign copy_beat_o = !entry_i[copy_index].held[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_q <= '0;
    end else begin
      fill_q <= '0;
      if (gnt_direct) begin
        fill_q.valid <= !gnt_error_i;
        fill_q.set   <= SET_BITS'(set_of(entry_i[gnt_id_i].line));
        fill_q.way   <= entry_i[gnt_id_i].way;
        fill_q.beat  <= gnt_beat_i;
        fill_q.data  <= gnt_payload_i;
      end else if (copy_valid) begin
        fill_q.valid <= 1'b1;
        fill_q.set   <= SET_BITS'(set_of(entry_i[copy_index].line));
        fill_q.way   <= entry_i[copy_index].way;
        fill_q.beat  <= copy_beat_o;
        fill_q.data  <= slot_data_q[entry_i[copy_index].slot[SLOT_W-1:0]][copy_beat_o];
      end
    end
  end

  assign fill_o = fill_q;

  // Slot data needs no reset
  always_ff @(posedge clk_i) begin
    if (gnt_park_o) begin
      slot_data_q[entry_i[gnt_id_i].slot[SLOT_W-1:0]][gnt_beat_i] <= gnt_payload_i;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(
      a_rsp_flits_contiguous,
      (rsp_valid_q && l2_rsp_ready_i && !rsp_q.last) |=> (rsp_valid_q && rsp_q.beat && rsp_q.op == $past
      (rsp_q.op) && rsp_q.line == $past(rsp_q.line)))
  `TNL_ASSERT_HANDSHAKE(a_req_stable, l2_req_valid_o, l2_req_ready_i, l2_req_o)
  `TNL_ASSERT_HANDSHAKE(a_rsp_stable, l2_rsp_valid_o, l2_rsp_ready_i, l2_rsp_o)
  `TNL_ASSERT(a_req_direct_alone, req_direct_o |-> !req_take_any)

`ifndef SYNTHESIS
  logic req_direct_q;
  logic victim_line_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_direct_q <= 1'b0;
    end else if (req_load) begin
      req_direct_q <= req_direct_o && !io_take_o && !req_take_any;
    end
  end

  always_comb begin
    victim_line_sent = 1'b0;
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      victim_line_sent |= victim_i[v].valid && victim_i[v].state != VICTIM_NONE &&
                          {victim_i[v].line, {LINE_OFF_BITS{1'b0}}} == req_q.addr;
    end
  end

  `TNL_ASSERT(a_req_direct_op,
              (req_valid_q && req_direct_q) |-> (req_q.op == entry_i[req_q.id[ID_W-1:0]].op))
  `TNL_ASSERT(a_req_not_victim_line,
              (req_valid_q && l2_req_ready_i && req_q.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})
              |-> !victim_line_sent)
`endif
  `TNL_ASSERT(a_park_has_slot, gnt_park_o |-> entry_i[gnt_id_i].slot_valid)

endmodule
