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
    parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES
) (
    input logic clk_i,
    // Assertions sample rst_ni in disable iff as well as the flops
    /* verilator lint_off SYNCASYNCNET */
    input logic rst_ni,
    /* verilator lint_on SYNCASYNCNET */

    // Load misses
    input  miss_req_t [LOAD_PIPES-1:0] miss_req_i,
    output miss_rsp_t [LOAD_PIPES-1:0] miss_rsp_o,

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
    output bus_error_t bus_error_o
);

  `include "tnl_assert.svh"

  // ===========================================================================
  // Sizes
  // ===========================================================================
  localparam int unsigned ID_W = $clog2(MSHR_ENTRIES);
  localparam int unsigned WBB_W = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1;
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned SB_W = $clog2(SB_ENTRIES);
  localparam int unsigned REQUESTERS = LOAD_PIPES + 1;
  localparam int unsigned SNOOP_DEPTH = 2;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned HIGH_BITS = SET_BITS - SET_W;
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
  logic          [            ID_W:0]                     free_count;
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
  logic                                                   hold_push;

  // ===========================================================================
  // Coherence responses
  // ===========================================================================
  logic                                                   rsp_mshr;
  logic          [          ID_W-1:0]                     rsp_id;
  logic                                                   victim_now;
  logic          [VICTIM_ID_BITS-1:0]                     victim_now_id;
  logic          [LINE_ADDR_BITS-1:0]                     victim_now_line;
  logic          [      SET_BITS-1:0]                     victim_index;
  logic                                                   install_done;
  logic          [          ID_W-1:0]                     install_id;
  coh_req_t                                               coh_q;
  victim_entry_t [VICTIM_ENTRIES-1:0]                     victim_table;

  // Installs and Upgrade state changes never retry, so their responses are
  // not waited for
  assign rsp_mshr = coh_rsp_i.valid && (coh_rsp_i.op == COH_PROBE || coh_rsp_i.op == COH_VICTIM);
  assign rsp_id = coh_rsp_i.id[ID_W-1:0];
  assign victim_now      = rsp_mshr && (coh_rsp_i.op == COH_VICTIM) && !coh_rsp_i.retry &&
                           (coh_rsp_i.state != MESI_I);
  assign victim_now_line = {coh_rsp_i.tag, victim_index};


  // ===========================================================================
  // Victim line address
  // ===========================================================================
  // A victim response names the tag PA[43:12] and nothing of the index above
  // the set. With fewer than 64 sets those bits are kept here per way, written
  // by every install as the dcache writes its own copy, because the victim
  // need not share them with the line that chose it.
  if (HIGH_BITS > 0) begin : g_high
    logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][HIGH_BITS-1:0] high_q;
    logic [      SET_W-1:0]                                 rsp_set;
    logic                                                   install_line;

    assign rsp_set      = set_of(entry_q[rsp_id].line);
    assign install_line = install_done && (coh_req_o.op == COH_INSTALL);
    assign victim_index = {high_q[rsp_set][coh_rsp_i.way], rsp_set};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else if (install_line) begin
        high_q[set_of(coh_req_o.line)][coh_req_o.way] <= coh_req_o.line[SET_BITS-1:SET_W];
      end
    end
  end else begin : g_no_high
    assign victim_index = entry_q[rsp_id].line[SET_BITS-1:0];
  end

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
  logic    io_error_held_q;

  assign io_req_ready_o = gnt_ready_q && !io_q.valid && !io_busy_q && !io_error_held_q;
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
  // Request intake
  // ===========================================================================
  tnl_mshr_intake #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES),
      .DCACHE_SETS(DCACHE_SETS),
      .VICTIM_ENTRIES(VICTIM_ENTRIES)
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
      .free_count_i     (free_count),
      .hold_valid_i     (hold_valid_q),
      .hold_line_i      (hold_line_q),
      .victim_now_i     (victim_now),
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

  // Installs wait until every snoop queued or offered for their line has been
  // answered, because those snoops were ordered before the grant.
  logic [MSHR_ENTRIES-1:0] snoop_pending;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      snoop_pending[i] = l2_snp_valid_i && (l2_snp_i.line == entry_q[i].line);
      for (int unsigned k = 0; k < SNOOP_DEPTH; k++) begin
        snoop_pending[i] |= snoop_queue_valid[k] && (snoop_queue_line[k] == entry_q[i].line);
      end
    end
  end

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
  // Tag rows
  // ===========================================================================
  // Each MSHR keeps the tag row of its set from its probe or victim read, and
  // every install taken since is merged into it, so its own install needs no
  // second read of the coherence tag copy.
  typedef logic [MAX_WAYS-1:0][TAG_BITS-1:0] tag_row_t;

  tag_row_t [MSHR_ENTRIES-1:0] row_q;
  logic                        install_write;

  assign install_write = install_done && (coh_q.op == COH_INSTALL);

  function automatic tag_row_t forward_row(tag_row_t row, logic [SET_W-1:0] set);
    tag_row_t merged;
    merged = row;
    if (install_write && (set_of(coh_q.line) == set)) begin
      merged[coh_q.way] = coh_q.line[LINE_ADDR_BITS-1:SET_BITS];
    end
    return merged;
  endfunction

  // Rows are data, valid only while their MSHR holds a way
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (rsp_mshr && !coh_rsp_i.retry && rsp_id == ID_W'(i)) begin
        row_q[i] <= forward_row(coh_rsp_i.row, set_of(entry_q[i].line));
      end else begin
        row_q[i] <= forward_row(row_q[i], set_of(entry_q[i].line));
      end
    end
  end

  // ===========================================================================
  // Coherence operation port
  // ===========================================================================
  logic                    coh_load;
  logic [MSHR_ENTRIES-1:0] coh_want;
  logic                    coh_arb_valid;
  logic [        ID_W-1:0] coh_arb_index;
  logic [MSHR_ENTRIES-1:0] coh_arb_grant;
  logic                    coh_mshr_take;
  logic [MSHR_ENTRIES-1:0] coh_take;
  logic [    MAX_WAYS-1:0] coh_exclude;

  assign coh_load = !coh_q.valid || coh_ready_i;

  // Installs go ahead of probes and victim choices, because each one frees
  // an MSHR
  logic [MSHR_ENTRIES-1:0] install_want;
  logic [MSHR_ENTRIES-1:0] coh_arb_want;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      install_want[i] = entry_q[i].valid && (entry_q[i].phase == PHASE_INSTALL) && !snoop_pending[i];
      case (entry_q[i].phase)
        PHASE_PROBE: coh_want[i] = entry_q[i].valid;
        PHASE_VICTIM:
        coh_want[i] = entry_q[i].valid && !set_busy[set_of(entry_q[i].line)] && wbb_free &&
            victim_free;
        PHASE_INSTALL: coh_want[i] = entry_q[i].valid && !snoop_pending[i];
        default: coh_want[i] = 1'b0;
      endcase
    end
    coh_arb_want = (install_want != '0) ? install_want : coh_want;
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_coh_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (coh_arb_want),
      .take_i (coh_mshr_take),
      .valid_o(coh_arb_valid),
      .index_o(coh_arb_index),
      .grant_o(coh_arb_grant)
  );

  // Snoops go first
  assign snoop_take     = coh_load && snoop_issue_valid;
  assign coh_mshr_take  = coh_load && !snoop_issue_valid && coh_arb_valid;
  assign coh_take       = coh_mshr_take ? coh_arb_grant : '0;
  assign wbb_reserve    = coh_mshr_take && (entry_q[coh_arb_index].phase == PHASE_VICTIM);
  assign victim_reserve = wbb_reserve;

  // Victim choice skips ways reserved in the set and ways still on hold
  always_comb begin
    logic [SET_W-1:0] set;
    set         = set_of(entry_q[coh_arb_index].line);
    coh_exclude = '0;
    for (int unsigned w = DCACHE_WAYS; w < MAX_WAYS; w++) begin
      coh_exclude[w] = 1'b1;
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (entry_q[i].valid && entry_q[i].way_valid && set_of(entry_q[i].line) == set) begin
        coh_exclude[entry_q[i].way] = 1'b1;
      end
    end
    for (int unsigned k = 0; k < HOLD_CYCLES; k++) begin
      if (hold_valid_q[k] && set_of(hold_line_q[k]) == set) begin
        coh_exclude[hold_way_q[k]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q <= '0;
    end else if (coh_load) begin
      coh_q <= '0;
      if (snoop_take) begin
        coh_q.valid <= 1'b1;
        coh_q.op    <= snoop_issue_op;
        coh_q.line  <= snoop_issue_line;
      end else if (coh_mshr_take) begin
        coh_q.valid <= 1'b1;
        coh_q.id    <= MSHR_ID_BITS'(coh_arb_index);
        coh_q.line  <= entry_q[coh_arb_index].line;
        coh_q.way   <= entry_q[coh_arb_index].way;
        case (entry_q[coh_arb_index].phase)
          PHASE_PROBE: begin
            coh_q.op <= COH_PROBE;
          end
          PHASE_VICTIM: begin
            coh_q.op      <= COH_VICTIM;
            coh_q.exclude <= coh_exclude;
          end
          default: begin
            coh_q.op    <= entry_q[coh_arb_index].no_data ? COH_SET_STATE : COH_INSTALL;
            coh_q.state <= entry_q[coh_arb_index].no_data ? MESI_M : entry_q[coh_arb_index].state;
            coh_q.row   <= forward_row(row_q[coh_arb_index], set_of(entry_q[coh_arb_index].line));
          end
        endcase
      end
    end
  end

  assign coh_req_o = coh_q;

  // An install is complete once the dcache takes it: its loads are woken and
  // GrantAck leaves from the same cycle, and the MSHR is free the next. Every
  // later snoop or load sees the line, because the coherence pipe is in order
  // and the tag and state are written before a woken load can reach S2.
  assign install_done = coh_q.valid && coh_ready_i &&
                        (coh_q.op == COH_INSTALL || coh_q.op == COH_SET_STATE);
  assign install_id = coh_q.id[ID_W-1:0];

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
  logic       [MSHR_ENTRIES-1:0] wake_want;
  logic                          wake_arb_valid;
  logic       [        ID_W-1:0] wake_arb_index;
  logic       [MSHR_ENTRIES-1:0] wake_arb_grant;
  logic       [MSHR_ENTRIES-1:0] wake_take;
  mshr_wake_t                    wake_q;

  logic       [MSHR_ENTRIES-1:0] own_want;
  logic                          own_arb_valid;
  logic       [        ID_W-1:0] own_arb_index;
  logic       [MSHR_ENTRIES-1:0] own_arb_grant;
  logic       [  SB_ENTRIES-1:0] own_bit;
  logic       [        SB_W-1:0] own_entry;
  own_rsp_t                      own_rsp_q;

  logic                          release_q;
  bus_error_t                    bus_error_q;
  logic                          store_error;

  assign store_error = gnt_data && l2_gnt_i.last && (l2_gnt_i.error || entry_q[gnt_id].error) &&
                       (entry_q[gnt_id].op != REQ_READ_SHARED);

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      wake_want[i] = entry_q[i].valid && entry_q[i].wake_pending;
      own_want[i]  = entry_q[i].valid && entry_q[i].own_ready;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_wake_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (wake_want),
      .take_i (!install_done),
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

  logic [ID_W-1:0] wake_index;

  assign wake_take  = (wake_arb_valid && !install_done) ? wake_arb_grant : '0;
  assign wake_index = install_done ? install_id : wake_arb_index;
  assign hold_push  = install_done || (wake_arb_valid && !entry_q[wake_arb_index].error);

  // Lowest waiting store-buffer entry of the chosen MSHR
  always_comb begin
    logic found;
    found     = 1'b0;
    own_bit   = '0;
    own_entry = '0;
    for (int unsigned s = 0; s < SB_ENTRIES; s++) begin
      if (entry_q[own_arb_index].owners[s] && !found) begin
        found      = 1'b1;
        own_bit[s] = 1'b1;
        own_entry  = SB_W'(s);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wake_q          <= '0;
      own_rsp_q       <= '0;
      release_q       <= 1'b0;
      bus_error_q     <= '0;
      io_error_held_q <= 1'b0;
      gnt_ready_q     <= 1'b0;
      hold_valid_q    <= '0;
      hold_line_q     <= '0;
      hold_way_q      <= '0;
    end else begin
      gnt_ready_q <= 1'b1;
      // Release is announced when a fill takes its last beat, about three
      // cycles before the MSHR frees, so that a replayed miss reaches S3 as it
      // frees. The free pulses again for a miss that came too early.
      release_q <= |free_now || |install_next;

      wake_q <= '0;
      if (install_done || wake_arb_valid) begin
        wake_q.valid <= 1'b1;
        wake_q.id    <= MSHR_ID_BITS'(wake_index);
        wake_q.error <= entry_q[wake_index].error;
        wake_q.line  <= entry_q[wake_index].line;
        wake_q.state <= entry_q[wake_index].error ? MESI_I : entry_q[wake_index].state;
        wake_q.way   <= entry_q[wake_index].way;
      end

      own_rsp_q <= '0;
      if (own_arb_valid) begin
        own_rsp_q.valid <= 1'b1;
        own_rsp_q.entry <= SB_IDX_BITS'(own_entry);
        own_rsp_q.line  <= entry_q[own_arb_index].line;
        own_rsp_q.owned <= !entry_q[own_arb_index].own_error;
        own_rsp_q.way   <= entry_q[own_arb_index].way;
        own_rsp_q.error <= entry_q[own_arb_index].own_error;
      end

      // A refused uncached write that meets a refused store grant waits a cycle
      bus_error_q     <= '0;
      io_error_held_q <= 1'b0;
      if (store_error) begin
        bus_error_q.valid <= 1'b1;
        bus_error_q.addr  <= {entry_q[gnt_id].line, {LINE_OFF_BITS{1'b0}}};
        io_error_held_q   <= io_error_now || io_error_held_q;
      end else if (io_error_now || io_error_held_q) begin
        bus_error_q.valid <= 1'b1;
        bus_error_q.addr  <= io_q.addr;
      end

      hold_valid_q <= {hold_valid_q[HOLD_CYCLES-2:0], hold_push};
      hold_line_q  <= {hold_line_q[HOLD_CYCLES-2:0], entry_q[wake_index].line};
      hold_way_q   <= {hold_way_q[HOLD_CYCLES-2:0], entry_q[wake_index].way};
    end
  end

  assign wake_o      = wake_q;
  assign own_rsp_o   = own_rsp_q;
  assign release_o   = release_q;
  assign bus_error_o = bus_error_q;

  // ===========================================================================
  // Entry table
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] own_take;

  assign own_take = own_arb_valid ? own_arb_grant : '0;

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
      .free_count_o       (free_count),
      .slot_free_o        (slot_free),
      .free_o             (free_now),
      .install_next_o     (install_next),
      .intake_kind_i      (intake_kind),
      .intake_id_i        (intake_id),
      .intake_line_i      (intake_line),
      .own_entry_i        (own_req_entry),
      .own_blocked_i      (own_blocked),
      .own_blocker_i      (own_blocker),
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
      .own_bit_i          (own_bit)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_gnt_ready_out_of_reset, $past(rst_ni) |-> l2_gnt_ready_o)
  `TNL_ASSERT(a_ack_in_error_write_only,
              (l2_ack_in_valid_i && l2_ack_in_i.error) |-> (l2_ack_in_i.op == ACK_WRITE_ACK))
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
  `TNL_ASSERT_HANDSHAKE(a_coh_stable, coh_req_o.valid, coh_ready_i, coh_req_o)
  `TNL_ASSERT(a_own_rsp_owner, own_arb_valid |-> (own_bit != '0))

endmodule
