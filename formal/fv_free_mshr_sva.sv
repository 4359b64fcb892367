// =============================================================================
// fv_free_mshr_sva.sv : MSHR entry free assertions bound into tnl_mshr
// =============================================================================

module fv_free_mshr_sva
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

    // Inside tnl_mshr
    input mshr_intake_e  [    REQUESTERS-1:0]           intake_kind,
    input logic          [    REQUESTERS-1:0][ID_W-1:0] intake_id,
    input logic                                         head_take,
    input logic          [          ID_W-1:0]           head_id,
    input logic          [  MSHR_ENTRIES-1:0]           free_now,
    input mshr_entry_t   [  MSHR_ENTRIES-1:0]           entry_q,
    input logic                                         victim_reserve,
    input logic                                         victim_free,
    input logic          [      VICTIM_W-1:0]           victim_free_index,
    input logic                                         victim_now,
    input logic                                         victim_cancel,
    input logic          [      VICTIM_W-1:0]           victim_fill_index,
    input victim_entry_t [VICTIM_ENTRIES-1:0]           victim_table,
    input logic                                         wbb_reserve,
    input logic                                         wbb_free,
    input logic          [         WBB_W-1:0]           wbb_free_index,
    input logic                                         wbb_fill,
    input logic                                         wbb_cancel,
    input logic          [         WBB_W-1:0]           wbb_fill_index,
    input logic                                         wbb_release,
    input logic          [         WBB_W-1:0]           wbb_release_index,

    // L2 channels
    input logic        l2_req_valid_o,
    input logic        l2_req_ready_i,
    input l2_req_t     l2_req_o,
    input logic        l2_rsp_valid_o,
    input logic        l2_rsp_ready_i,
    input l2_rsp_t     l2_rsp_o,
    input logic        l2_ack_out_valid_o,
    input l2_ack_out_t l2_ack_out_o,
    input logic        l2_gnt_valid_i,
    input logic        l2_gnt_ready_o,
    input l2_gnt_t     l2_gnt_i,
    input logic        l2_ack_in_valid_i,
    input l2_ack_in_t  l2_ack_in_i
);

  logic [  MSHR_ENTRIES-1:0] mshr_valid;
  logic [VICTIM_ENTRIES-1:0] victim_valid;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      mshr_valid[i] = entry_q[i].valid;
    end
    for (int unsigned v = 0; v < VICTIM_ENTRIES; v++) begin
      victim_valid[v] = victim_table[v].valid;
    end
  end

  logic mshr_alloc_ok;
  logic mshr_free_ok;
  logic mshr_state_ok;
  logic mshr_req_ok;
  logic mshr_ack_ok;
  logic victim_alloc_ok;
  logic victim_fill_ok;
  logic victim_send_ok;
  logic victim_free_ok;
  logic victim_state_ok;
  logic wbb_alloc_ok;
  logic wbb_fill_ok;
  logic wbb_free_ok;
  logic wbb_state_ok;
  logic cover_mshr_reuse;
  logic cover_mshr_follow;
  logic cover_victim_wback;
  logic cover_victim_cancel;
  logic cover_victim_reuse;
  logic cover_wbb_release;
  logic cover_wbb_cancel;
  logic cover_wbb_reuse;

  fv_free_mshr_ref #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LOAD_PIPES  (LOAD_PIPES)
  ) u_ref (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .intake_kind_i        (intake_kind),
      .intake_id_i          (intake_id),
      .head_take_i          (head_take),
      .head_id_i            (head_id),
      .free_i               (free_now),
      .valid_i              (mshr_valid),
      .victim_reserve_i     (victim_reserve),
      .victim_free_i        (victim_free),
      .victim_free_index_i  (victim_free_index),
      .victim_fill_i        (victim_now),
      .victim_cancel_i      (victim_cancel),
      .victim_fill_index_i  (victim_fill_index),
      .victim_valid_i       (victim_valid),
      .wbb_reserve_i        (wbb_reserve),
      .wbb_free_i           (wbb_free),
      .wbb_free_index_i     (wbb_free_index),
      .wbb_fill_i           (wbb_fill),
      .wbb_cancel_i         (wbb_cancel),
      .wbb_fill_index_i     (wbb_fill_index),
      .wbb_release_i        (wbb_release),
      .wbb_release_index_i  (wbb_release_index),
      .l2_req_valid_i       (l2_req_valid_o),
      .l2_req_ready_i       (l2_req_ready_i),
      .l2_req_i             (l2_req_o),
      .l2_rsp_valid_i       (l2_rsp_valid_o),
      .l2_rsp_ready_i       (l2_rsp_ready_i),
      .l2_rsp_i             (l2_rsp_o),
      .l2_ack_out_valid_i   (l2_ack_out_valid_o),
      .l2_ack_out_i         (l2_ack_out_o),
      .l2_gnt_valid_i       (l2_gnt_valid_i),
      .l2_gnt_ready_i       (l2_gnt_ready_o),
      .l2_gnt_i             (l2_gnt_i),
      .l2_ack_in_valid_i    (l2_ack_in_valid_i),
      .l2_ack_in_i          (l2_ack_in_i),
      .mshr_alloc_ok_o      (mshr_alloc_ok),
      .mshr_free_ok_o       (mshr_free_ok),
      .mshr_state_ok_o      (mshr_state_ok),
      .mshr_req_ok_o        (mshr_req_ok),
      .mshr_ack_ok_o        (mshr_ack_ok),
      .victim_alloc_ok_o    (victim_alloc_ok),
      .victim_fill_ok_o     (victim_fill_ok),
      .victim_send_ok_o     (victim_send_ok),
      .victim_free_ok_o     (victim_free_ok),
      .victim_state_ok_o    (victim_state_ok),
      .wbb_alloc_ok_o       (wbb_alloc_ok),
      .wbb_fill_ok_o        (wbb_fill_ok),
      .wbb_free_ok_o        (wbb_free_ok),
      .wbb_state_ok_o       (wbb_state_ok),
      .cover_mshr_reuse_o   (cover_mshr_reuse),
      .cover_mshr_follow_o  (cover_mshr_follow),
      .cover_victim_wback_o (cover_victim_wback),
      .cover_victim_cancel_o(cover_victim_cancel),
      .cover_victim_reuse_o (cover_victim_reuse),
      .cover_wbb_release_o  (cover_wbb_release),
      .cover_wbb_cancel_o   (cover_wbb_cancel),
      .cover_wbb_reuse_o    (cover_wbb_reuse)
  );

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_mshr_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_alloc_ok)
  else $error("%m: MSHR allocated while in use or twice in one cycle");
  a_mshr_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_free_ok)
  else $error("%m: MSHR freed while free or before its GrantAck");
  a_mshr_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_state_ok)
  else $error("%m: MSHR valid bits differ from the allocations");
  a_mshr_req_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_req_ok)
  else $error("%m: request under a free MSHR, an open ID or once too often");
  a_mshr_ack_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) mshr_ack_ok)
  else $error("%m: GrantAck without a grant of this allocation");
  a_victim_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_alloc_ok)
  else $error("%m: victim ID reserved while in use");
  a_victim_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_fill_ok)
  else $error("%m: victim ID filled while free or twice");
  a_victim_send_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_send_ok)
  else $error("%m: WriteBack or Evict under a free victim ID or sent twice");
  a_victim_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_free_ok)
  else $error("%m: victim ID freed while free, or returned after its fill");
  a_victim_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) victim_state_ok)
  else $error("%m: victim table differs from the reservations");
  a_wbb_alloc_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_alloc_ok)
  else $error("%m: WBB entry reserved while in use");
  a_wbb_fill_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_fill_ok)
  else $error("%m: WBB entry filled while free or twice");
  a_wbb_free_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_free_ok)
  else $error("%m: WBB entry freed while free, or released without data");
  a_wbb_state :
  assert property (@(posedge clk_i) disable iff (!rst_ni) wbb_state_ok)
  else $error("%m: WBB free entry differs from the reservations");

  c_mshr_reuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_mshr_reuse);
  c_victim_reuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_victim_reuse);
  c_wbb_reuse :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_wbb_reuse);

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned mshr_reuse_count = 0;
  int unsigned follow_count = 0;
  int unsigned victim_wback_count = 0;
  int unsigned victim_cancel_count = 0;
  int unsigned wbb_release_count = 0;
  int unsigned wbb_cancel_count = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (cover_mshr_reuse) mshr_reuse_count <= mshr_reuse_count + 1;
      if (cover_mshr_follow) follow_count <= follow_count + 1;
      if (cover_victim_wback) victim_wback_count <= victim_wback_count + 1;
      if (cover_victim_cancel) victim_cancel_count <= victim_cancel_count + 1;
      if (cover_wbb_release) wbb_release_count <= wbb_release_count + 1;
      if (cover_wbb_cancel) wbb_cancel_count <= wbb_cancel_count + 1;
    end
  end

  final begin
    $display("%m: MSHRs reused %0d, second requests %0d, victims freed by WbAck %0d, returned %0d, WBB lines released %0d, returned %0d",
             mshr_reuse_count, follow_count, victim_wback_count, victim_cancel_count,
             wbb_release_count, wbb_cancel_count);
  end

endmodule

bind tnl_mshr fv_free_mshr_sva #(
    .MSHR_ENTRIES(MSHR_ENTRIES),
    .WBB_ENTRIES (WBB_ENTRIES),
    .LOAD_PIPES  (LOAD_PIPES)
) u_fv_free_mshr_sva (.*);
