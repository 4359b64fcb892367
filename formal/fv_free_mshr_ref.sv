// =============================================================================
// fv_free_mshr_ref.sv : shadow MSHR, victim and WBB entries
// =============================================================================

module fv_free_mshr_ref
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES   = DEF_MSHR_ENTRIES,
    parameter  int unsigned WBB_ENTRIES    = DEF_WBB_ENTRIES,
    parameter  int unsigned LOAD_PIPES     = DEF_LOAD_PIPES,
    localparam int unsigned REQUESTERS     = LOAD_PIPES + 1,
    localparam int unsigned ID_W           = $clog2(MSHR_ENTRIES),
    localparam int unsigned WBB_W          = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1,
    localparam int unsigned VICTIM_ENTRIES = (2 * MSHR_ENTRIES > 64) ? 64 : 2 * MSHR_ENTRIES,
    localparam int unsigned VICTIM_W       = $clog2(VICTIM_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // MSHR allocation and free
    input mshr_intake_e [REQUESTERS-1:0]           intake_kind_i,
    input logic         [REQUESTERS-1:0][ID_W-1:0] intake_id_i,
    input logic                                    head_take_i,
    input logic         [      ID_W-1:0]           head_id_i,
    input logic         [MSHR_ENTRIES-1:0]         free_i,
    input logic         [MSHR_ENTRIES-1:0]         valid_i,

    // Victim table
    input logic                          victim_reserve_i,
    input logic                          victim_free_i,
    input logic [VICTIM_W-1:0]           victim_free_index_i,
    input logic                          victim_fill_i,
    input logic                          victim_cancel_i,
    input logic [VICTIM_W-1:0]           victim_fill_index_i,
    input logic [VICTIM_ENTRIES-1:0]     victim_valid_i,

    // Write-back buffer
    input logic             wbb_reserve_i,
    input logic             wbb_free_i,
    input logic [WBB_W-1:0] wbb_free_index_i,
    input logic             wbb_fill_i,
    input logic             wbb_cancel_i,
    input logic [WBB_W-1:0] wbb_fill_index_i,
    input logic             wbb_release_i,
    input logic [WBB_W-1:0] wbb_release_index_i,

    // L2 channels
    input logic        l2_req_valid_i,
    input logic        l2_req_ready_i,
    input l2_req_t     l2_req_i,
    input logic        l2_rsp_valid_i,
    input logic        l2_rsp_ready_i,
    input l2_rsp_t     l2_rsp_i,
    input logic        l2_ack_out_valid_i,
    input l2_ack_out_t l2_ack_out_i,
    input logic        l2_gnt_valid_i,
    input logic        l2_gnt_ready_i,
    input l2_gnt_t     l2_gnt_i,
    input logic        l2_ack_in_valid_i,
    input l2_ack_in_t  l2_ack_in_i,

    // Checks, 1 when kept
    output logic mshr_alloc_ok_o,
    output logic mshr_free_ok_o,
    output logic mshr_state_ok_o,
    output logic mshr_req_ok_o,
    output logic mshr_ack_ok_o,
    output logic victim_alloc_ok_o,
    output logic victim_fill_ok_o,
    output logic victim_send_ok_o,
    output logic victim_free_ok_o,
    output logic victim_state_ok_o,
    output logic wbb_alloc_ok_o,
    output logic wbb_fill_ok_o,
    output logic wbb_free_ok_o,
    output logic wbb_state_ok_o,

    // Reachability
    output logic cover_mshr_reuse_o,    // an MSHR allocated again after its free
    output logic cover_mshr_follow_o,   // a second request under one allocation
    output logic cover_victim_wback_o,  // a victim freed by its WbAck
    output logic cover_victim_cancel_o, // a victim reservation returned
    output logic cover_victim_reuse_o,  // a victim ID taken again after its WbAck
    output logic cover_wbb_release_o,   // a WBB line released after its data left
    output logic cover_wbb_cancel_o,    // a WBB reservation returned
    output logic cover_wbb_reuse_o      // a WBB entry taken again after a release
);

  localparam int unsigned GEN_W = 2;
  localparam logic [TXN_ID_BITS-1:0] IO_ID = '1;

  // ===========================================================================
  // Events
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0]   mshr_alloc;
  logic                      mshr_alloc_twice;
  logic                      mshr_alloc_range;
  logic                      req_fire;
  logic [ID_W-1:0]           req_id;
  logic [MSHR_ENTRIES-1:0]   grant_done;
  logic                      ack_fire;
  logic [ID_W-1:0]           ack_id;
  logic [VICTIM_ENTRIES-1:0] victim_alloc;
  logic [VICTIM_ENTRIES-1:0] victim_fill;
  logic [VICTIM_ENTRIES-1:0] victim_cancel;
  logic [VICTIM_ENTRIES-1:0] victim_wback;
  logic                      victim_send;
  logic [VICTIM_W-1:0]       victim_send_id;
  logic [WBB_ENTRIES-1:0]    wbb_alloc;
  logic [WBB_ENTRIES-1:0]    wbb_fill;
  logic [WBB_ENTRIES-1:0]    wbb_cancel;
  logic [WBB_ENTRIES-1:0]    wbb_release;

  always_comb begin
    mshr_alloc       = '0;
    mshr_alloc_twice = 1'b0;
    mshr_alloc_range = 1'b1;
    for (int unsigned r = 0; r < REQUESTERS; r++) begin
      if (intake_kind_i[r] == INTAKE_ALLOC) begin
        mshr_alloc_range &= int'(intake_id_i[r]) < MSHR_ENTRIES;
        mshr_alloc_twice |= mshr_alloc[intake_id_i[r]];
        mshr_alloc[intake_id_i[r]] = 1'b1;
      end
    end
    if (head_take_i) begin
      mshr_alloc_range &= int'(head_id_i) < MSHR_ENTRIES;
      mshr_alloc_twice |= mshr_alloc[head_id_i];
      mshr_alloc[head_id_i] = 1'b1;
    end
  end

  assign req_fire   = l2_req_valid_i && l2_req_ready_i &&
                      (l2_req_i.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE});
  assign req_id     = l2_req_i.id[ID_W-1:0];
  // The last GrantData beat of one MSHR and the Grant of another can meet
  always_comb begin
    grant_done = '0;
    if (l2_gnt_valid_i && l2_gnt_ready_i && l2_gnt_i.op == GNT_DATA && l2_gnt_i.last) begin
      grant_done[l2_gnt_i.id[ID_W-1:0]] = 1'b1;
    end
    if (l2_ack_in_valid_i && l2_ack_in_i.op == ACK_GRANT) begin
      grant_done[l2_ack_in_i.id[ID_W-1:0]] = 1'b1;
    end
  end

  assign ack_fire   = l2_ack_out_valid_i;
  assign ack_id     = l2_ack_out_i.id[ID_W-1:0];

  // A victim message is counted at its first flit
  assign victim_send    = l2_rsp_valid_i && l2_rsp_ready_i && l2_rsp_i.op != RSP_SNOOP && !l2_rsp_i.beat;
  assign victim_send_id = l2_rsp_i.id[VICTIM_W-1:0];

  always_comb begin
    victim_alloc  = '0;
    victim_fill   = '0;
    victim_cancel = '0;
    victim_wback  = '0;
    wbb_alloc     = '0;
    wbb_fill      = '0;
    wbb_cancel    = '0;
    wbb_release   = '0;
    if (victim_reserve_i) victim_alloc[victim_free_index_i] = 1'b1;
    if (victim_fill_i) victim_fill[victim_fill_index_i] = 1'b1;
    if (victim_cancel_i) victim_cancel[victim_fill_index_i] = 1'b1;
    if (l2_ack_in_valid_i && l2_ack_in_i.op == ACK_WB_ACK && int'(l2_ack_in_i.id) < VICTIM_ENTRIES) begin
      victim_wback[l2_ack_in_i.id[VICTIM_W-1:0]] = 1'b1;
    end
    if (wbb_reserve_i) wbb_alloc[wbb_free_index_i] = 1'b1;
    if (wbb_fill_i) wbb_fill[wbb_fill_index_i] = 1'b1;
    if (wbb_cancel_i) wbb_cancel[wbb_fill_index_i] = 1'b1;
    if (wbb_release_i) wbb_release[wbb_release_index_i] = 1'b1;
  end

  // ===========================================================================
  // Shadow entries
  // ===========================================================================
  // Each MSHR keeps an allocation count, and its open L2 transaction the count
  // at its REQ, so that a GrantAck is charged to the allocation that sent the
  // request.
  logic [MSHR_ENTRIES-1:0]              mshr_live_q;
  logic [MSHR_ENTRIES-1:0][GEN_W-1:0]   mshr_gen_q;
  logic [MSHR_ENTRIES-1:0]              mshr_used_q;
  logic [MSHR_ENTRIES-1:0]              ack_owed_q;
  logic [MSHR_ENTRIES-1:0]              txn_open_q;
  logic [MSHR_ENTRIES-1:0]              txn_done_q;
  logic [MSHR_ENTRIES-1:0][GEN_W-1:0]   txn_gen_q;
  logic [MSHR_ENTRIES-1:0][1:0]         req_count_q;
  l2_req_op_e [MSHR_ENTRIES-1:0]        req_op_q;
  logic [VICTIM_ENTRIES-1:0]            victim_live_q;
  logic [VICTIM_ENTRIES-1:0]            victim_full_q;
  logic [VICTIM_ENTRIES-1:0]            victim_sent_q;
  logic [VICTIM_ENTRIES-1:0]            victim_used_q;
  logic [WBB_ENTRIES-1:0]               wbb_live_q;
  logic [WBB_ENTRIES-1:0]               wbb_full_q;
  logic [WBB_ENTRIES-1:0]               wbb_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_live_q   <= '0;
      mshr_gen_q    <= '0;
      mshr_used_q   <= '0;
      ack_owed_q    <= '0;
      txn_open_q    <= '0;
      txn_done_q    <= '0;
      txn_gen_q     <= '0;
      req_count_q   <= '0;
      req_op_q      <= '0;
      victim_live_q <= '0;
      victim_full_q <= '0;
      victim_sent_q <= '0;
      victim_used_q <= '0;
      wbb_live_q    <= '0;
      wbb_full_q    <= '0;
      wbb_used_q    <= '0;
    end else begin
      // MSHRs
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        ack_owed_q[i] <= free_i[i] && txn_open_q[i] && !(ack_fire && ack_id == ID_W'(i));
        if (free_i[i]) begin
          mshr_live_q[i] <= 1'b0;
          mshr_used_q[i] <= 1'b1;
        end
        if (mshr_alloc[i]) begin
          mshr_live_q[i] <= 1'b1;
          mshr_gen_q[i]  <= mshr_gen_q[i] + 1'b1;
          req_count_q[i] <= '0;
        end
      end
      if (ack_fire) begin
        txn_open_q[ack_id] <= 1'b0;
      end
      txn_done_q <= txn_done_q | grant_done;
      if (req_fire) begin
        txn_open_q[req_id]  <= 1'b1;
        txn_done_q[req_id]  <= 1'b0;
        txn_gen_q[req_id]   <= mshr_alloc[req_id] ? mshr_gen_q[req_id] + 1'b1 : mshr_gen_q[req_id];
        req_count_q[req_id] <= mshr_alloc[req_id] ? 2'd1 : req_count_q[req_id] + 1'b1;
        req_op_q[req_id]    <= l2_req_i.op;
      end

      // Victims
      for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
        if (victim_fill[v]) victim_full_q[v] <= 1'b1;
        if (victim_cancel[v] || victim_wback[v]) begin
          victim_live_q[v] <= 1'b0;
          victim_full_q[v] <= 1'b0;
          victim_sent_q[v] <= 1'b0;
        end
        if (victim_wback[v]) victim_used_q[v] <= 1'b1;
        if (victim_alloc[v]) begin
          victim_live_q[v] <= 1'b1;
          victim_full_q[v] <= 1'b0;
          victim_sent_q[v] <= 1'b0;
        end
      end
      if (victim_send) begin
        victim_sent_q[victim_send_id] <= 1'b1;
      end

      // WBB lines
      for (int unsigned k = 0; k < WBB_ENTRIES; k++) begin
        if (wbb_fill[k]) wbb_full_q[k] <= 1'b1;
        if (wbb_cancel[k] || wbb_release[k]) begin
          wbb_live_q[k] <= 1'b0;
          wbb_full_q[k] <= 1'b0;
        end
        if (wbb_release[k]) wbb_used_q[k] <= 1'b1;
        if (wbb_alloc[k]) begin
          wbb_live_q[k] <= 1'b1;
          wbb_full_q[k] <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic ack_now;

  always_comb begin
    // An MSHR is allocated only while free and once per cycle. It is freed
    // only while allocated, with its grant complete, and its GrantAck on ACK
    // out in the cycle of the free or the next, because ACK out is a register.
    mshr_alloc_ok_o = mshr_alloc_range && !mshr_alloc_twice && ((mshr_alloc & mshr_live_q) == '0);
    mshr_free_ok_o  = 1'b1;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      ack_now   = ack_fire && ack_id == ID_W'(i);
      if (free_i[i] && (!mshr_live_q[i] || (txn_open_q[i] && !txn_done_q[i] && !grant_done[i]))) begin
        mshr_free_ok_o = 1'b0;
      end
      if (ack_owed_q[i] && !ack_now) begin
        mshr_free_ok_o = 1'b0;
      end
    end
    mshr_state_ok_o = valid_i == mshr_live_q;

    // A request goes out under an allocated ID with no transaction open, once
    // per allocation, or twice when a ReadShared is followed by an Upgrade or
    // a ReadUnique after its GrantAck
    mshr_req_ok_o = 1'b1;
    if (req_fire) begin
      if (int'(l2_req_i.id) >= MSHR_ENTRIES || l2_req_i.id == IO_ID) begin
        mshr_req_ok_o = 1'b0;
      end else if (!(mshr_live_q[req_id] || mshr_alloc[req_id]) || txn_open_q[req_id]) begin
        mshr_req_ok_o = 1'b0;
      end else if (!mshr_alloc[req_id] && req_count_q[req_id] != '0 &&
                   !(req_count_q[req_id] == 2'd1 && req_op_q[req_id] == REQ_READ_SHARED &&
                     l2_req_i.op inside {REQ_UPGRADE, REQ_READ_UNIQUE})) begin
        mshr_req_ok_o = 1'b0;
      end
    end

    // One GrantAck per completed grant, from the allocation that asked
    mshr_ack_ok_o = 1'b1;
    if (ack_fire) begin
      if (int'(l2_ack_out_i.id) >= MSHR_ENTRIES || !txn_open_q[ack_id] || !txn_done_q[ack_id] ||
          !(mshr_live_q[ack_id] || ack_owed_q[ack_id]) || txn_gen_q[ack_id] != mshr_gen_q[ack_id]) begin
        mshr_ack_ok_o = 1'b0;
      end
    end

    // Victim IDs: reserved while free, filled or returned once, sent once, and
    // freed by the WbAck of a sent message or by a return before any fill
    victim_alloc_ok_o = !victim_reserve_i || !victim_live_q[victim_free_index_i];
    victim_fill_ok_o  = 1'b1;
    victim_free_ok_o  = 1'b1;
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      if (victim_fill[v] && (!victim_live_q[v] || victim_full_q[v])) victim_fill_ok_o = 1'b0;
      if (victim_fill[v] && victim_cancel[v]) victim_fill_ok_o = 1'b0;
      if (victim_cancel[v] && (!victim_live_q[v] || victim_full_q[v] || victim_wback[v])) begin
        victim_free_ok_o = 1'b0;
      end
      if (victim_wback[v] && (!victim_live_q[v] || !victim_sent_q[v])) victim_free_ok_o = 1'b0;
    end
    victim_send_ok_o = 1'b1;
    if (victim_send) begin
      if (int'(l2_rsp_i.id) >= VICTIM_ENTRIES || !victim_live_q[victim_send_id] ||
          victim_sent_q[victim_send_id] ||
          !(victim_full_q[victim_send_id] || victim_fill[victim_send_id])) begin
        victim_send_ok_o = 1'b0;
      end
    end
    victim_state_ok_o = victim_valid_i == victim_live_q &&
                        (victim_free_i ? !victim_live_q[victim_free_index_i] : (&victim_live_q));

    // WBB lines: reserved while free, filled or returned once, released once
    // after a fill
    wbb_alloc_ok_o = !wbb_reserve_i || !wbb_live_q[wbb_free_index_i];
    wbb_fill_ok_o  = 1'b1;
    wbb_free_ok_o  = 1'b1;
    for (int unsigned k = 0; k < WBB_ENTRIES; k++) begin
      if (wbb_fill[k] && (!wbb_live_q[k] || wbb_full_q[k] || wbb_cancel[k])) wbb_fill_ok_o = 1'b0;
      if (wbb_cancel[k] && (!wbb_live_q[k] || wbb_full_q[k] || wbb_release[k])) wbb_free_ok_o = 1'b0;
      if (wbb_release[k] && (!wbb_live_q[k] || !wbb_full_q[k])) wbb_free_ok_o = 1'b0;
    end
    wbb_state_ok_o = wbb_free_i ? !wbb_live_q[wbb_free_index_i] : (&wbb_live_q);
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  assign cover_mshr_reuse_o    = (mshr_alloc & mshr_used_q) != '0;
  assign cover_mshr_follow_o   = req_fire && !mshr_alloc[req_id] && req_count_q[req_id] == 2'd1;
  assign cover_victim_wback_o  = victim_wback != '0;
  assign cover_victim_cancel_o = victim_cancel != '0;
  assign cover_victim_reuse_o  = (victim_alloc & victim_used_q) != '0;
  assign cover_wbb_release_o   = wbb_release != '0;
  assign cover_wbb_cancel_o    = wbb_cancel != '0;
  assign cover_wbb_reuse_o     = (wbb_alloc & wbb_used_q) != '0;

endmodule
