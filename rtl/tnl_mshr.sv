// =============================================================================
// tnl_mshr.sv : miss status holding registers and L2 channels
// =============================================================================

module tnl_mshr
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
    parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
    parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
    parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
    parameter int unsigned QUEUE_ENTRIES = DEF_MISS_QUEUE_ENTRIES
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff as well as the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Load misses, and queued loads that took an MSHR or were flushed
    input  miss_req_t   [LOAD_PIPES-1:0] miss_req_i,
    output miss_rsp_t   [LOAD_PIPES-1:0] miss_rsp_o,
    output miss_grant_t                  miss_grant_o,
    input  logic                         flush_i,
    input  logic        [LQ_ENTRIES-1:0] lq_kill_i,

    // Store-buffer ownership
    input  own_req_t own_req_i,
    output logic     own_req_ready_o,
    output own_rsp_t own_rsp_o,

    // Wake waiting loads
    output mshr_wake_t wake_o,
    output logic       release_o,

    // Data cache coherence side
    output coh_req_t coh_req_o,
    input  logic     coh_ready_i,
    input  coh_rsp_t coh_rsp_i,
    output dc_fill_t fill_o,

    // L2 channels
    output logic        l2_req_valid_o,
    input  logic        l2_req_ready_i,
    output l2_req_t     l2_req_o,
    output logic        l2_rsp_valid_o,
    input  logic        l2_rsp_ready_i,
    output l2_rsp_t     l2_rsp_o,
    output logic        l2_ack_out_valid_o,
    output l2_ack_out_t l2_ack_out_o,
    input  logic        l2_snp_valid_i,
    output logic        l2_snp_ready_o,
    input  l2_snp_t     l2_snp_i,
    input  logic        l2_gnt_valid_i,
    output logic        l2_gnt_ready_o,
    input  l2_gnt_t     l2_gnt_i,
    input  logic        l2_ack_in_valid_i,
    input  l2_ack_in_t  l2_ack_in_i,

    // Uncached accesses
    input  io_req_t io_req_i,
    output logic    io_req_ready_o,
    output io_rsp_t io_rsp_o,

    // Imprecise errors
    output bus_error_t bus_error_o,
    output own_drop_t  own_drop_o
);

  `include "tnl_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ID_W = $clog2(MSHR_ENTRIES);
  localparam int unsigned QUEUE_W = $clog2(QUEUE_ENTRIES);
  localparam int unsigned WBB_W = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1;
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned REQUESTERS = LOAD_PIPES + 1;
  localparam int unsigned FREE_MAX = REQUESTERS + 3;
  localparam int unsigned SNOOP_DEPTH = 2;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned EARLY_SLOTS = (MSHR_ENTRIES < MAX_SLOTS) ? MSHR_ENTRIES : MAX_SLOTS;
  localparam logic [TXN_ID_BITS-1:0] IO_ID = '1;

  // A victim is held until its WbAck, about one L2 round trip after its
  // eviction, while its MSHR is reused at once
  localparam int unsigned VICTIM_ENTRIES = (2 * MSHR_ENTRIES > 64) ? 64 : 2 * MSHR_ENTRIES;
  localparam int unsigned VICTIM_W = $clog2(VICTIM_ENTRIES);

  // Only the set index of the line is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // ===========================================================================
  // Entry table
  // ===========================================================================
  mshr_entry_t   [  MSHR_ENTRIES-1:0]                     entry_q;
  logic          [  MSHR_ENTRIES-1:0]                     merge_ok;
  logic          [  MSHR_ENTRIES-1:0]                     line_locked;
  logic          [   DCACHE_SETS-1:0]                     set_busy;
  logic          [   DCACHE_SETS-1:0]                     victim_busy;
  logic          [          FREE_MAX:0]                   free_at_least;
  logic                                                   slot_free;
  logic          [  MSHR_ENTRIES-1:0]                     free_now;
  logic          [  MSHR_ENTRIES-1:0]                     install_next;

  mshr_intake_e  [    REQUESTERS-1:0]                     intake_kind;
  logic          [    REQUESTERS-1:0][          ID_W-1:0] intake_id;
  logic          [    REQUESTERS-1:0][LINE_ADDR_BITS-1:0] intake_line;
  logic          [   SB_IDX_BITS-1:0]                     own_req_entry;
  logic                                                   own_blocked;
  logic          [VICTIM_ID_BITS-1:0]                     own_blocker;

  // ===========================================================================
  // Post-fill hold
  // ===========================================================================
  // A filled line shifts through HOLD_CYCLES stages. Snoops to it wait, misses
  // to it replay, and its way is kept out of victim choice.
  logic          [   HOLD_CYCLES-1:0]                     hold_valid_q;
  logic          [   HOLD_CYCLES-1:0][LINE_ADDR_BITS-1:0] hold_line_q;
  logic          [   HOLD_CYCLES-1:0][      WAY_BITS-1:0] hold_way_q;

  // ===========================================================================
  // Coherence responses
  // ===========================================================================
  logic                                                   rsp_mshr;
  logic          [          ID_W-1:0]                     rsp_id;
  logic                                                   victim_now;
  logic          [VICTIM_ID_BITS-1:0]                     victim_now_id;
  logic          [LINE_ADDR_BITS-1:0]                     victim_now_line;
  logic                                                   install_done;
  logic          [          ID_W-1:0]                     install_id;
  victim_entry_t [VICTIM_ENTRIES-1:0]                     victim_table;

  // Installs and Upgrade state changes never retry, so their responses are
  // not waited for. Lookups of queued requests answer the queue.
  logic pre_rsp;

  assign rsp_mshr = coh_rsp_i.valid && (coh_rsp_i.op == COH_PROBE || coh_rsp_i.op == COH_VICTIM) &&
                    !pre_rsp;
  assign rsp_id = coh_rsp_i.id[ID_W-1:0];
  assign victim_now      = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) && !coh_rsp_i.retry &&
                           (coh_rsp_i.state != MESI_I);

  // ===========================================================================
  // L2 grant and acknowledgment decode
  // ===========================================================================
  logic                      gnt_ready_q;
  logic                      gnt_fire;
  logic                      gnt_data;
  logic                      gnt_read_data;
  logic [          ID_W-1:0] gnt_id;
  logic                      grant_now;
  logic                      wback_now;
  logic                      write_ack_now;
  logic [          ID_W-1:0] ack_in_id;
  logic [VICTIM_ID_BITS-1:0] wback_id;

  assign l2_gnt_ready_o = gnt_ready_q;
  assign gnt_fire       = l2_gnt_valid_i && gnt_ready_q;
  assign gnt_data       = gnt_fire && (l2_gnt_i.op == GNT_DATA);
  assign gnt_read_data  = gnt_fire && (l2_gnt_i.op == GNT_READ_DATA);
  assign gnt_id         = l2_gnt_i.id[ID_W-1:0];
  assign ack_in_id      = l2_ack_in_i.id[ID_W-1:0];
  assign wback_id       = VICTIM_ID_BITS'(l2_ack_in_i.id);
  assign grant_now      = l2_ack_in_valid_i && (l2_ack_in_i.op == ACK_GRANT);
  assign wback_now      = l2_ack_in_valid_i && (l2_ack_in_i.op == ACK_WB_ACK);
  assign write_ack_now  = l2_ack_in_valid_i && (l2_ack_in_i.op == ACK_WRITE_ACK);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gnt_ready_q <= 1'b0;
    end else begin
      gnt_ready_q <= 1'b1;
    end
  end

  // ===========================================================================
  // Uncached accesses
  // ===========================================================================
  // One access at a time, under an ID above every MSHR ID. It waits in io_q
  // for the REQ channel, where it goes ahead of the MSHRs.
  io_req_t io_q;
  logic    io_busy_q;
  logic    io_take;
  io_rsp_t io_rsp_q;
  logic    io_error_now;

  assign io_req_ready_o = gnt_ready_q && !io_q.valid && !io_busy_q;
  assign io_error_now   = write_ack_now && l2_ack_in_i.error;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      io_q      <= '0;
      io_busy_q <= 1'b0;
      io_rsp_q  <= '0;
    end else begin
      if (io_req_i.valid && io_req_ready_o) begin
        io_q <= io_req_i;
      end else if (io_take) begin
        io_q.valid <= 1'b0;
      end
      if (io_take) begin
        io_busy_q <= 1'b1;
      end else if (gnt_read_data || write_ack_now) begin
        io_busy_q <= 1'b0;
      end

      io_rsp_q <= '0;
      if (gnt_read_data) begin
        io_rsp_q.valid <= 1'b1;
        io_rsp_q.op    <= IO_READ;
        io_rsp_q.error <= l2_gnt_i.error;
        io_rsp_q.data  <= l2_gnt_i.data[XLEN-1:0];
      end else if (write_ack_now) begin
        io_rsp_q.valid <= 1'b1;
        io_rsp_q.op    <= IO_WRITE;
        io_rsp_q.error <= l2_ack_in_i.error;
      end
    end
  end

  assign io_rsp_o = io_rsp_q;

  // ===========================================================================
  // Miss queue
  // ===========================================================================
  queue_entry_t [QUEUE_ENTRIES-1:0]                     queue;
  logic                                                 head_valid;
  logic         [      QUEUE_W-1:0]                     head_index;
  logic         [LINE_ADDR_BITS-1:0]                    head_line;
  logic                                                 head_choice;
  logic                                                 head_take;
  logic         [         ID_W-1:0]                     head_id;
  queue_entry_t                                         head_entry;
  logic         [   REQUESTERS-1:0]                     queue_write;
  logic         [   REQUESTERS-1:0]                     queue_new;
  logic         [   REQUESTERS-1:0][       QUEUE_W-1:0] queue_index;
  lq_tag_t      [   REQUESTERS-1:0]                     queue_lq;
  logic                                                 queue_leave;
  logic                                                 pre_want;
  logic         [      QUEUE_W-1:0]                     pre_index;
  logic         [LINE_ADDR_BITS-1:0]                    pre_line;
  logic                                                 pre_take;
  logic         [      QUEUE_W-1:0]                     pre_rsp_index;

  // The head takes the victim state of this cycle with it, as the queue entry
  // would have
  always_comb begin
    head_entry = queue[head_index];
    if (wback_now && head_entry.blocked && head_entry.blocker == wback_id) begin
      head_entry.blocked = 1'b0;
    end
    if (victim_now && victim_now_line == head_entry.line) begin
      head_entry.blocked = 1'b1;
      head_entry.blocker = victim_now_id;
    end
  end

  always_comb begin
    queue_lq[0] = '0;
    for (int unsigned p = 0; p < LOAD_PIPES; p++) begin
      queue_lq[p+1] = miss_req_i[p].lq;
    end
  end

  tnl_mshr_queue #(
      .QUEUE_ENTRIES(QUEUE_ENTRIES),
      .MSHR_ENTRIES (MSHR_ENTRIES),
      .LQ_ENTRIES   (LQ_ENTRIES),
      .LOAD_PIPES   (LOAD_PIPES),
      .SB_ENTRIES   (SB_ENTRIES)
  ) u_queue (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .entry_o          (queue),
      .write_i          (queue_write),
      .write_new_i      (queue_new),
      .write_index_i    (queue_index),
      .write_line_i     (intake_line),
      .write_lq_i       (queue_lq),
      .own_entry_i      (own_req_entry),
      .own_blocked_i    (own_blocked),
      .own_blocker_i    (own_blocker),
      .flush_i          (flush_i),
      .free_at_least_i  (free_at_least[3:1]),
      .head_valid_o     (head_valid),
      .head_index_o     (head_index),
      .head_line_o      (head_line),
      .choice_o         (head_choice),
      .head_take_i      (head_take),
      .head_id_i        (head_id),
      .grant_o          (miss_grant_o),
      .leave_o          (queue_leave),
      .lq_kill_i        (lq_kill_i),
      .probe_want_o     (pre_want),
      .probe_index_o    (pre_index),
      .probe_line_o     (pre_line),
      .probe_take_i     (pre_take),
      .probe_rsp_i      (pre_rsp),
      .probe_rsp_index_i(pre_rsp_index),
      .probe_retry_i    (coh_rsp_i.retry),
      .probe_hit_i      (coh_rsp_i.hit),
      .victim_now_i     (victim_now),
      .victim_now_line_i(victim_now_line),
      .victim_now_id_i  (victim_now_id),
      .wback_i          (wback_now),
      .wback_id_i       (wback_id)
  );

  // ===========================================================================
  // Request intake
  // ===========================================================================
  tnl_mshr_intake #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES),
      .DCACHE_SETS(DCACHE_SETS),
      .VICTIM_ENTRIES(VICTIM_ENTRIES),
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) u_intake (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .miss_req_i       (miss_req_i),
      .miss_rsp_o       (miss_rsp_o),
      .own_req_i        (own_req_i),
      .own_req_ready_o  (own_req_ready_o),
      .own_entry_o      (own_req_entry),
      .entry_i          (entry_q),
      .merge_ok_i       (merge_ok),
      .free_at_least_i  (free_at_least),
      .queue_i          (queue),
      .flush_i          (flush_i),
      .head_valid_i     (head_valid),
      .head_index_i     (head_index),
      .head_line_i      (head_line),
      .choice_i         (head_choice),
      .head_take_o      (head_take),
      .head_id_o        (head_id),
      .queue_write_o    (queue_write),
      .queue_new_o      (queue_new),
      .queue_index_o    (queue_index),
      .hold_valid_i     (hold_valid_q),
      .hold_line_i      (hold_line_q),
      .victim_now_i     (victim_now),
      .victim_now_mshr_i(rsp_id),
      .victim_now_id_i  (victim_now_id),
      .victim_now_line_i(victim_now_line),
      .wback_now_i      (wback_now),
      .victim_i         (victim_table),
      .wback_id_i       (wback_id),
      .kind_o           (intake_kind),
      .id_o             (intake_id),
      .line_o           (intake_line),
      .own_blocked_o    (own_blocked),
      .own_blocker_o    (own_blocker)
  );

  // ===========================================================================
  // Snoop engine
  // ===========================================================================
  logic    [   SNOOP_DEPTH-1:0]                     snoop_queue_valid;
  logic    [   SNOOP_DEPTH-1:0][LINE_ADDR_BITS-1:0] snoop_queue_line;
  logic                                             snoop_issue_valid;
  coh_op_e                                          snoop_issue_op;
  logic    [LINE_ADDR_BITS-1:0]                     snoop_issue_line;
  logic                                             snoop_blocked;
  logic                                             snoop_take;
  logic                                             snoop_rsp_valid;
  l2_rsp_t                                          snoop_rsp;
  logic                                             snoop_rsp_release;
  logic    [         WBB_W-1:0]                     snoop_rsp_release_index;
  logic                                             snoop_rsp_take;

  logic                                             wbb_free;
  logic    [         WBB_W-1:0]                     wbb_free_index;
  logic                                             wbb_reserve;
  logic                                             wbb_fill;
  logic                                             wbb_cancel;
  logic    [         WBB_W-1:0]                     wbb_fill_index;
  logic                                             wbb_hit;
  logic    [         WBB_W-1:0]                     wbb_hit_index;
  logic                                             wbb_claim;
  logic                                             wbb_start;
  logic    [         WBB_W-1:0]                     wbb_start_index;
  logic    [         WBB_W-1:0]                     wbb_read_index;
  logic    [     LINE_BITS-1:0]                     wbb_read_data;
  logic    [     LINE_BITS-1:0]                     wbb_hit_data;
  logic                                             wbb_release;
  logic    [         WBB_W-1:0]                     wbb_release_index;
  logic    [   WBB_ENTRIES-1:0]                     wbb_claimed;
  logic    [   WBB_ENTRIES-1:0]                     wbb_release_mask;

  always_comb begin
    snoop_blocked = 1'b0;
    for (int unsigned k = 0; k < HOLD_CYCLES; k++) begin
      snoop_blocked |= hold_valid_q[k] && (hold_line_q[k] == snoop_issue_line);
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      snoop_blocked |= line_locked[i] && (entry_q[i].line == snoop_issue_line);
    end
  end

  tnl_mshr_snoop #(
      .QUEUE_DEPTH(SNOOP_DEPTH),
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_snoop (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .snp_valid_i        (l2_snp_valid_i),
      .snp_ready_o        (l2_snp_ready_o),
      .snp_i              (l2_snp_i),
      .queue_valid_o      (snoop_queue_valid),
      .queue_line_o       (snoop_queue_line),
      .issue_valid_o      (snoop_issue_valid),
      .issue_op_o         (snoop_issue_op),
      .issue_line_o       (snoop_issue_line),
      .issue_blocked_i    (snoop_blocked),
      .issue_take_i       (snoop_take),
      .coh_rsp_i          (coh_rsp_i),
      .wbb_hit_i          (wbb_hit),
      .wbb_index_i        (wbb_hit_index),
      .wbb_data_i         (wbb_hit_data),
      .wbb_claim_o        (wbb_claim),
      .rsp_valid_o        (snoop_rsp_valid),
      .rsp_o              (snoop_rsp),
      .rsp_release_o      (snoop_rsp_release),
      .rsp_release_index_o(snoop_rsp_release_index),
      .rsp_take_i         (snoop_rsp_take)
  );

  // ===========================================================================
  // Write-back buffer
  // ===========================================================================
  tnl_wbb #(
      .WBB_ENTRIES(WBB_ENTRIES)
  ) u_wbb (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .free_o         (wbb_free),
      .free_index_o   (wbb_free_index),
      .reserve_i      (wbb_reserve),
      .fill_i         (wbb_fill),
      .cancel_i       (wbb_cancel),
      .fill_index_i   (wbb_fill_index),
      .fill_line_i    (victim_now_line),
      .fill_data_i    (coh_rsp_i.data),
      .search_line_i  (snoop_issue_line),
      .search_hit_o   (wbb_hit),
      .search_index_o (wbb_hit_index),
      .search_data_o  (wbb_hit_data),
      .claim_i        (wbb_claim),
      .start_i        (wbb_start),
      .start_index_i  (wbb_start_index),
      .read_index_i   (wbb_read_index),
      .read_data_o    (wbb_read_data),
      .release_i      (wbb_release),
      .release_index_i(wbb_release_index),
      .claimed_o      (wbb_claimed),
      .release_mask_o (wbb_release_mask)
  );

  // Victim response: capture a dirty line, return the reservation otherwise
  assign wbb_fill_index = entry_q[rsp_id].victim_wbb[WBB_W-1:0];
  assign wbb_fill       = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) && !coh_rsp_i.retry &&
                          (coh_rsp_i.state == MESI_M);
  assign wbb_cancel     = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) &&
                          (coh_rsp_i.retry || coh_rsp_i.state != MESI_M);

  // ===========================================================================
  // Victim table
  // ===========================================================================
  logic                      victim_free;
  logic [      VICTIM_W-1:0] victim_free_index;
  logic                      victim_reserve;
  logic                      victim_cancel;
  logic [      VICTIM_W-1:0] victim_fill_index;
  logic [VICTIM_ENTRIES-1:0] victim_take;
  logic                      victim_direct;

  assign victim_fill_index = entry_q[rsp_id].victim_id[VICTIM_W-1:0];
  assign victim_now_id = VICTIM_ID_BITS'(victim_fill_index);
  assign victim_cancel     = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) &&
                             (coh_rsp_i.retry || coh_rsp_i.state == MESI_I);

  tnl_mshr_victim #(
      .VICTIM_ENTRIES(VICTIM_ENTRIES),
      .WBB_ENTRIES   (WBB_ENTRIES)
  ) u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .free_o            (victim_free),
      .free_index_o      (victim_free_index),
      .reserve_i         (victim_reserve),
      .fill_i            (victim_now),
      .cancel_i          (victim_cancel),
      .fill_index_i      (victim_fill_index),
      .fill_line_i       (victim_now_line),
      .fill_dirty_i      (coh_rsp_i.state == MESI_M),
      .fill_wbb_i        (wbb_fill_index),
      .fill_sent_i       (victim_direct),
      .take_i            (victim_take),
      .wbb_claimed_i     (wbb_claimed),
      .wbb_release_mask_i(wbb_release_mask),
      .wback_i           (wback_now),
      .wback_id_i        (wback_id[VICTIM_W-1:0]),
      .entry_o           (victim_table)
  );

  // ===========================================================================
  // Coherence operation port
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] coh_take;

  tnl_mshr_coh #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .SNOOP_DEPTH (SNOOP_DEPTH),
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) u_coh (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .entry_i         (entry_q),
      .set_busy_i      (set_busy),
      .wbb_free_i      (wbb_free),
      .victim_free_i   (victim_free),
      .take_o          (coh_take),
      .victim_reserve_o(wbb_reserve),
      .pre_want_i      (pre_want),
      .pre_index_i     (pre_index),
      .pre_line_i      (pre_line),
      .pre_take_o      (pre_take),
      .pre_rsp_o       (pre_rsp),
      .pre_rsp_index_o (pre_rsp_index),
      .hold_valid_i    (hold_valid_q),
      .hold_line_i     (hold_line_q),
      .hold_way_i      (hold_way_q),
      .snp_valid_i     (l2_snp_valid_i),
      .snp_line_i      (l2_snp_i.line),
      .queue_valid_i   (snoop_queue_valid),
      .queue_line_i    (snoop_queue_line),
      .snoop_valid_i   (snoop_issue_valid),
      .snoop_op_i      (snoop_issue_op),
      .snoop_line_i    (snoop_issue_line),
      .snoop_take_o    (snoop_take),
      .coh_req_o       (coh_req_o),
      .coh_ready_i     (coh_ready_i),
      .rsp_retry_i     (coh_rsp_i.retry),
      .rsp_way_i       (coh_rsp_i.way),
      .rsp_tag_i       (coh_rsp_i.tag),
      .rsp_row_i       (coh_rsp_i.row),
      .rsp_mshr_i      (rsp_mshr),
      .rsp_id_i        (rsp_id),
      .victim_line_o   (victim_now_line),
      .install_done_o  (install_done),
      .install_id_o    (install_id)
  );

  assign victim_reserve = wbb_reserve;

  // ===========================================================================
  // L2 channels
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] req_take;
  logic                    req_direct;
  logic [        ID_W-1:0] req_direct_id;
  logic [MSHR_ENTRIES-1:0] ack_take;
  logic                    gnt_park;
  logic [MSHR_ENTRIES-1:0] copy_take;
  logic                    copy_beat;

  tnl_mshr_l2 #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES(WBB_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES),
      .DCACHE_SETS(DCACHE_SETS),
      .EARLY_SLOTS(EARLY_SLOTS),
      .VICTIM_ENTRIES(VICTIM_ENTRIES)
  ) u_l2 (
      .clk_i                    (clk_i),
      .rst_ni                   (rst_ni),
      .entry_i                  (entry_q),
      .victim_busy_i            (victim_busy),
      .slot_free_i              (slot_free),
      .intake_kind_i            (intake_kind),
      .intake_id_i              (intake_id),
      .intake_line_i            (intake_line),
      .head_take_i              (head_take),
      .head_id_i                (head_id),
      .head_entry_i             (head_entry),
      .l2_req_valid_o           (l2_req_valid_o),
      .l2_req_ready_i           (l2_req_ready_i),
      .l2_req_o                 (l2_req_o),
      .req_take_o               (req_take),
      .req_direct_o             (req_direct),
      .req_direct_id_o          (req_direct_id),
      .io_i                     (io_q),
      .io_id_i                  (IO_ID),
      .io_take_o                (io_take),
      .l2_rsp_valid_o           (l2_rsp_valid_o),
      .l2_rsp_ready_i           (l2_rsp_ready_i),
      .l2_rsp_o                 (l2_rsp_o),
      .l2_ack_out_valid_o       (l2_ack_out_valid_o),
      .l2_ack_out_o             (l2_ack_out_o),
      .snoop_rsp_valid_i        (snoop_rsp_valid),
      .snoop_rsp_i              (snoop_rsp),
      .snoop_rsp_release_i      (snoop_rsp_release),
      .snoop_rsp_release_index_i(snoop_rsp_release_index),
      .snoop_rsp_take_o         (snoop_rsp_take),
      .install_done_i           (install_done),
      .install_id_i             (install_id),
      .victim_now_i             (victim_now),
      .victim_i                 (victim_table),
      .victim_now_id_i          (victim_now_id),
      .victim_now_line_i        (victim_now_line),
      .victim_dirty_i           (coh_rsp_i.state == MESI_M),
      .victim_data_i            (coh_rsp_i.data[BEAT_BITS-1:0]),
      .victim_direct_o          (victim_direct),
      .ack_take_o               (ack_take),
      .victim_take_o            (victim_take),
      .wbb_fill_index_i         (wbb_fill_index),
      .wbb_claimed_i            (wbb_claimed),
      .wbb_read_data_i          (wbb_read_data),
      .wbb_start_o              (wbb_start),
      .wbb_start_index_o        (wbb_start_index),
      .wbb_read_index_o         (wbb_read_index),
      .wbb_release_o            (wbb_release),
      .wbb_release_index_o      (wbb_release_index),
      .gnt_data_i               (gnt_data),
      .gnt_id_i                 (gnt_id),
      .gnt_error_i              (l2_gnt_i.error),
      .gnt_beat_i               (l2_gnt_i.beat),
      .gnt_payload_i            (l2_gnt_i.data),
      .gnt_park_o               (gnt_park),
      .copy_take_o              (copy_take),
      .copy_beat_o              (copy_beat),
      .fill_o                   (fill_o)
  );

  // ===========================================================================
  // Wake, ownership response, release, bus error
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] wake_take;
  logic [MSHR_ENTRIES-1:0] own_take;
  logic [  SB_ENTRIES-1:0] own_bit;
  logic [MSHR_ENTRIES-1:0] bus_take;

  tnl_mshr_wake #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .SB_ENTRIES  (SB_ENTRIES)
  ) u_wake (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .entry_i       (entry_q),
      .free_i        (free_now),
      .install_next_i(install_next),
      .queue_leave_i (queue_leave),
      .install_done_i(install_done),
      .install_id_i  (install_id),
      .wake_take_o   (wake_take),
      .own_take_o    (own_take),
      .own_bit_o     (own_bit),
      .bus_take_o    (bus_take),
      .io_error_i    (io_error_now),
      .io_addr_i     (io_q.addr),
      .hold_valid_o  (hold_valid_q),
      .hold_line_o   (hold_line_q),
      .hold_way_o    (hold_way_q),
      .wake_o        (wake_o),
      .own_rsp_o     (own_rsp_o),
      .release_o     (release_o),
      .bus_error_o   (bus_error_o),
      .own_drop_o    (own_drop_o)
  );

  // ===========================================================================
  // Entry table
  // ===========================================================================
  tnl_mshr_entry #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LOAD_PIPES  (LOAD_PIPES),
      .DCACHE_SETS (DCACHE_SETS),
      .SB_ENTRIES  (SB_ENTRIES),
      .EARLY_SLOTS (EARLY_SLOTS)
  ) u_entry (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .entry_o            (entry_q),
      .merge_ok_o         (merge_ok),
      .line_locked_o      (line_locked),
      .set_busy_o         (set_busy),
      .victim_busy_o      (victim_busy),
      .free_at_least_o    (free_at_least),
      .slot_free_o        (slot_free),
      .free_o             (free_now),
      .install_next_o     (install_next),
      .intake_kind_i      (intake_kind),
      .intake_id_i        (intake_id),
      .intake_line_i      (intake_line),
      .own_entry_i        (own_req_entry),
      .own_blocked_i      (own_blocked),
      .own_blocker_i      (own_blocker),
      .head_take_i        (head_take),
      .head_id_i          (head_id),
      .head_entry_i       (head_entry),
      .coh_take_i         (coh_take),
      .wbb_free_index_i   (wbb_free_index),
      .victim_free_index_i(VICTIM_ID_BITS'(victim_free_index)),
      .rsp_mshr_i         (rsp_mshr),
      .rsp_id_i           (rsp_id),
      .rsp_retry_i        (coh_rsp_i.retry),
      .rsp_hit_i          (coh_rsp_i.hit),
      .rsp_way_i          (coh_rsp_i.way),
      .rsp_state_i        (coh_rsp_i.state),
      .victim_now_i       (victim_now),
      .victim_now_line_i  (victim_now_line),
      .victim_now_id_i    (victim_now_id),
      .req_take_i         (req_take),
      .req_direct_i       (req_direct),
      .req_direct_id_i    (req_direct_id),
      .gnt_data_i         (gnt_data),
      .gnt_id_i           (gnt_id),
      .gnt_error_i        (l2_gnt_i.error),
      .gnt_state_i        (l2_gnt_i.state),
      .gnt_beat_i         (l2_gnt_i.beat),
      .gnt_last_i         (l2_gnt_i.last),
      .grant_i            (grant_now),
      .grant_error_i      (l2_ack_in_i.error),
      .wback_i            (wback_now),
      .ack_in_id_i        (ack_in_id),
      .wback_id_i         (wback_id),
      .gnt_park_i         (gnt_park),
      .copy_take_i        (copy_take),
      .copy_beat_i        (copy_beat),
      .install_done_i     (install_done),
      .install_id_i       (install_id),
      .ack_take_i         (ack_take),
      .wake_take_i        (wake_take),
      .own_take_i         (own_take),
      .own_bit_i          (own_bit),
      .bus_take_i         (bus_take)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_gnt_ready_out_of_reset, $past(rst_ni) |-> l2_gnt_ready_o)
  `TNL_ASSERT(a_ack_in_op_known,
              l2_ack_in_valid_i |-> (l2_ack_in_i.op inside {ACK_GRANT, ACK_WB_ACK, ACK_WRITE_ACK}))
  `TNL_ASSERT(a_grant_id_range,
              grant_now |-> ({{(TXN_ID_BITS - ID_W) {1'b0}}, ack_in_id} == l2_ack_in_i.id))
  `TNL_ASSERT(a_wback_id_range, wback_now |-> (int'(l2_ack_in_i.id) < VICTIM_ENTRIES))
  `TNL_ASSERT(a_read_data_expected,
              gnt_read_data |-> (io_busy_q && io_q.op == IO_READ && l2_gnt_i.id == IO_ID))
  `TNL_ASSERT(a_write_ack_expected,
              write_ack_now |-> (io_busy_q && io_q.op == IO_WRITE && l2_ack_in_i.id == IO_ID))
  `TNL_ASSERT(a_io_id_unused, MSHR_ENTRIES <= int'(IO_ID))
  `TNL_ASSERT_HANDSHAKE(a_io_req_stable, io_req_i.valid, io_req_ready_o, io_req_i)
  `TNL_ASSERT(a_gnt_id_range, gnt_data |-> ({{(TXN_ID_BITS - ID_W) {1'b0}}, gnt_id} == l2_gnt_i.id))
  `TNL_ASSERT(a_pre_rsp_probe, pre_rsp |-> (coh_rsp_i.valid && coh_rsp_i.op == COH_PROBE))
  `TNL_ASSERT(a_queue_size, QUEUE_ENTRIES >= 2 && QUEUE_ENTRIES <= (1 << MSHR_ID_BITS))

endmodule
