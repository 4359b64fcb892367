// =============================================================================
// fv_free_mshr.sv : MSHR, victim and WBB entries freed exactly once
// =============================================================================

module fv_free_mshr
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES  = 2,
    parameter int unsigned WBB_ENTRIES   = 2,
    parameter int unsigned DCACHE_WAYS   = 2,
    parameter int unsigned DCACHE_SETS   = 2,
    parameter int unsigned SB_ENTRIES    = 2,
    parameter int unsigned LQ_ENTRIES    = 4,
    parameter int unsigned QUEUE_ENTRIES = 2
) (
    input logic clk_i,

    // Starting contents of the cache and of other cores
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] init_valid_i,
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] init_tag_i,
    input mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] init_state_i,
    input logic [7:0][1:0] init_others_i,

    // Load pipe, flushes and the store buffer
    input logic                   miss_valid_i,
    input logic [            2:0] miss_line_i,
    input lq_tag_t                miss_lq_i,
    input logic                   flush_i,
    input logic [ LQ_ENTRIES-1:0] lq_kill_i,
    input logic                   own_valid_i,
    input logic [            2:0] own_line_i,
    input logic [SB_IDX_BITS-1:0] own_entry_i,
    input logic                   own_head_i,

    // Cache side: locks, victim way, stores
    input logic                lock_i,
    input logic [WAY_BITS-1:0] victim_way_i,
    input logic                store_valid_i,
    input logic                store_set_i,
    input logic [WAY_BITS-1:0] store_way_i,

    // Home: channel readiness, grants, acknowledgments, other cores
    input logic                    req_ready_i,
    input logic                    rsp_ready_i,
    input logic                    beat_valid_i,
    input logic [MSHR_ID_BITS-1:0] beat_id_i,
    input mesi_e                   beat_state_i,
    input logic                    beat_error_i,
    input logic                    grant_valid_i,
    input logic [MSHR_ID_BITS-1:0] grant_id_i,
    input logic                    grant_error_i,
    input logic                    wback_valid_i,
    input logic [ TXN_ID_BITS-1:0] wback_id_i,
    input logic                    other_valid_i,
    input logic [             2:0] other_line_i,
    input logic                    other_unique_i
);

  localparam int unsigned LINES = 8;

  // The induction and liveness builds give LQ kills only in a flush cycle,
  // as tnl_top does, because a queue head chosen in the cycle its loads are
  // killed would otherwise name a dropped entry. The bounded proof keeps
  // them free.
`ifdef FV_INDUCT
  localparam logic KILL_WITH_FLUSH = 1'b1;
`elsif FV_LIVE
  localparam logic KILL_WITH_FLUSH = 1'b1;
`else
  localparam logic KILL_WITH_FLUSH = 1'b0;
`endif
  localparam int unsigned VICTIMS = 2 * MSHR_ENTRIES;
  localparam int unsigned ID_W = $clog2(MSHR_ENTRIES);
  localparam int unsigned VICTIM_W = $clog2(VICTIMS);

  // Eight lines, numbered by line address bits 6, 1 and 0. Bit 0 is the set,
  // bit 1 an index bit above it and bit 6 a tag bit.
  typedef logic [2:0] line_id_t;
  localparam logic [LINE_ADDR_BITS-1:0] LINE_MASK = LINE_ADDR_BITS'('b1000011);

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(line_id_t id);
    logic [LINE_ADDR_BITS-1:0] line;
    line    = '0;
    line[0] = id[0];
    line[1] = id[1];
    line[6] = id[2];
    return line;
  endfunction

  function automatic line_id_t id_of(logic [LINE_ADDR_BITS-1:0] line);
    return {line[6], line[1], line[0]};
  endfunction

  // Directory view of this core
  typedef enum logic [1:0] {
    DIR_I     = 2'd0,
    DIR_S     = 2'd1,
    DIR_OWNER = 2'd2
  } dir_e;

  // Other cores
  typedef enum logic [1:0] {
    OTHER_NONE   = 2'd0,
    OTHER_SHARED = 2'd1,
    OTHER_OWNER  = 2'd2
  } other_e;

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic first_q = 1'b1;
  logic rst_n;

  assign rst_n = !first_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  miss_req_t   [0:0] miss_req;
  miss_rsp_t   [0:0] miss_rsp;
  miss_grant_t       miss_grant;
  own_req_t          own_req;
  logic              own_req_ready;
  own_rsp_t          own_rsp;
  mshr_wake_t        wake;
  logic              release_pulse;
  coh_req_t          coh_req;
  logic              coh_ready;
  coh_rsp_t          coh_rsp;
  dc_fill_t          fill;
  logic              l2_req_valid;
  l2_req_t           l2_req;
  logic              l2_rsp_valid;
  l2_rsp_t           l2_rsp;
  logic              l2_ack_out_valid;
  l2_ack_out_t       l2_ack_out;
  logic              l2_snp_valid;
  logic              l2_snp_ready;
  l2_snp_t           l2_snp;
  logic              l2_gnt_valid;
  logic              l2_gnt_ready;
  l2_gnt_t           l2_gnt;
  logic              l2_ack_in_valid;
  l2_ack_in_t        l2_ack_in;
  logic              io_req_ready;
  io_rsp_t           io_rsp;
  bus_error_t        bus_error;

  tnl_mshr #(
      .MSHR_ENTRIES (MSHR_ENTRIES),
      .WBB_ENTRIES  (WBB_ENTRIES),
      .LOAD_PIPES   (1),
      .DCACHE_WAYS  (DCACHE_WAYS),
      .DCACHE_SETS  (DCACHE_SETS),
      .SB_ENTRIES   (SB_ENTRIES),
      .LQ_ENTRIES   (LQ_ENTRIES),
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .miss_req_i        (miss_req),
      .miss_rsp_o        (miss_rsp),
      .miss_grant_o      (miss_grant),
      .flush_i           (rst_n && flush_i),
      .lq_kill_i         (rst_n && (flush_i || !KILL_WITH_FLUSH) ? lq_kill_i : '0),
      .own_req_i         (own_req),
      .own_req_ready_o   (own_req_ready),
      .own_rsp_o         (own_rsp),
      .wake_o            (wake),
      .release_o         (release_pulse),
      .coh_req_o         (coh_req),
      .coh_ready_i       (coh_ready),
      .coh_rsp_i         (coh_rsp),
      .fill_o            (fill),
      .l2_req_valid_o    (l2_req_valid),
      .l2_req_ready_i    (req_ready_i),
      .l2_req_o          (l2_req),
      .l2_rsp_valid_o    (l2_rsp_valid),
      .l2_rsp_ready_i    (rsp_ready_i),
      .l2_rsp_o          (l2_rsp),
      .l2_ack_out_valid_o(l2_ack_out_valid),
      .l2_ack_out_o      (l2_ack_out),
      .l2_snp_valid_i    (l2_snp_valid),
      .l2_snp_ready_o    (l2_snp_ready),
      .l2_snp_i          (l2_snp),
      .l2_gnt_valid_i    (l2_gnt_valid),
      .l2_gnt_ready_o    (l2_gnt_ready),
      .l2_gnt_i          (l2_gnt),
      .l2_ack_in_valid_i (l2_ack_in_valid),
      .l2_ack_in_i       (l2_ack_in),
      .io_req_i          ('0),
      .io_req_ready_o    (io_req_ready),
      .io_rsp_o          (io_rsp),
      .bus_error_o       (bus_error)
  );

  // ===========================================================================
  // Shadow entries
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0] mshr_valid;
  logic [     VICTIMS-1:0] victim_valid;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      mshr_valid[i] = u_mshr.entry_q[i].valid;
    end
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      victim_valid[v] = u_mshr.victim_table[v].valid;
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
      .LOAD_PIPES  (1)
  ) u_ref (
      .clk_i                (clk_i),
      .rst_ni               (rst_n),
      .intake_kind_i        (u_mshr.intake_kind),
      .intake_id_i          (u_mshr.intake_id),
      .head_take_i          (u_mshr.head_take),
      .head_id_i            (u_mshr.head_id),
      .free_i               (u_mshr.free_now),
      .valid_i              (mshr_valid),
      .victim_reserve_i     (u_mshr.victim_reserve),
      .victim_free_i        (u_mshr.victim_free),
      .victim_free_index_i  (u_mshr.victim_free_index),
      .victim_fill_i        (u_mshr.victim_now),
      .victim_cancel_i      (u_mshr.victim_cancel),
      .victim_fill_index_i  (u_mshr.victim_fill_index),
      .victim_valid_i       (victim_valid),
      .wbb_reserve_i        (u_mshr.wbb_reserve),
      .wbb_free_i           (u_mshr.wbb_free),
      .wbb_free_index_i     (u_mshr.wbb_free_index),
      .wbb_fill_i           (u_mshr.wbb_fill),
      .wbb_cancel_i         (u_mshr.wbb_cancel),
      .wbb_fill_index_i     (u_mshr.wbb_fill_index),
      .wbb_release_i        (u_mshr.wbb_release),
      .wbb_release_index_i  (u_mshr.wbb_release_index),
      .l2_req_valid_i       (l2_req_valid),
      .l2_req_ready_i       (req_ready_i),
      .l2_req_i             (l2_req),
      .l2_rsp_valid_i       (l2_rsp_valid),
      .l2_rsp_ready_i       (rsp_ready_i),
      .l2_rsp_i             (l2_rsp),
      .l2_ack_out_valid_i   (l2_ack_out_valid),
      .l2_ack_out_i         (l2_ack_out),
      .l2_gnt_valid_i       (l2_gnt_valid),
      .l2_gnt_ready_i       (l2_gnt_ready),
      .l2_gnt_i             (l2_gnt),
      .l2_ack_in_valid_i    (l2_ack_in_valid),
      .l2_ack_in_i          (l2_ack_in),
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
  // Cache model
  // ===========================================================================
  // Ways hold a line number and a MESI state, and no data, because freeing
  // does not depend on it. An operation accepted in cycle h is performed in
  // h + 1 and answered in h + COH_LATENCY.
  logic     [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_valid;
  line_id_t [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_line_q;
  mesi_e    [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_state_q;

  coh_req_t                                    stage_b_q;
  coh_rsp_t                                    stage_c_q;
  coh_rsp_t                                    rsp_q;
  coh_rsp_t                                    perform;
  logic                                        b_set;
  line_id_t                                    b_line;
  logic                                        b_hit;
  logic     [WAY_BITS-1:0]                     b_way;
  logic                                        victim_ok;
  logic                                        waiting_full;
  logic     [LINE_ADDR_BITS-1:0]               victim_line;
  logic                                        store_ok;

  always_comb begin
    for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
      for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
        way_valid[s][w] = way_state_q[s][w] != MESI_I;
      end
    end
  end

  assign coh_ready = rst_n;
  assign coh_rsp   = rsp_q;
  assign b_set     = stage_b_q.line[0];
  assign b_line    = id_of(stage_b_q.line);

  always_comb begin
    b_hit = 1'b0;
    b_way = '0;
    for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
      if (way_valid[b_set][w] && way_line_q[b_set][w] == b_line) begin
        b_hit = 1'b1;
        b_way = WAY_BITS'(w);
      end
    end
    victim_line = line_of(way_line_q[b_set][victim_way_i]);
    victim_ok = int'(victim_way_i) < DCACHE_WAYS && !stage_b_q.exclude[victim_way_i] &&
                !(way_valid[b_set][victim_way_i] && way_line_q[b_set][victim_way_i] == b_line);
  end

  // DCACHE_WAYS - 1 ways of the set are reserved by requests with no answer
  always_comb begin
    int unsigned count;
    count = 0;
    for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
      if (stage_b_q.waiting[w]) count++;
    end
    waiting_full = count >= DCACHE_WAYS - 1;
  end

  // Outcome of the operation in stage B. A probe that finds its line in S and
  // the victim choice of a request with no answer are refused while the set
  // has no room for another waiting way.
  always_comb begin
    perform       = '0;
    perform.valid = stage_b_q.valid;
    perform.op    = stage_b_q.op;
    perform.id    = stage_b_q.id;
    case (stage_b_q.op)
      COH_PROBE: begin
        perform.hit   = b_hit;
        perform.way   = b_way;
        perform.state = b_hit ? way_state_q[b_set][b_way] : MESI_I;
        perform.retry = b_hit && way_state_q[b_set][b_way] == MESI_S && waiting_full;
      end
      COH_SNP_SHARED, COH_SNP_INVAL: begin
        perform.hit = b_hit;
        perform.way = b_way;
        if (b_hit && lock_i) begin
          perform.retry = 1'b1;
        end else if (b_hit) begin
          perform.state = way_state_q[b_set][b_way];
        end
      end
      COH_VICTIM: begin
        if (!victim_ok || lock_i || (!stage_b_q.granted && waiting_full)) begin
          perform.retry = 1'b1;
        end else begin
          perform.way   = victim_way_i;
          perform.hit   = way_valid[b_set][victim_way_i];
          perform.state = way_state_q[b_set][victim_way_i];
          perform.tag   = victim_line[LINE_ADDR_BITS-1:SET_BITS];
        end
      end
      default: begin
        perform.way   = stage_b_q.way;
        perform.hit   = way_valid[b_set][stage_b_q.way] && way_line_q[b_set][stage_b_q.way] == b_line;
        perform.state = way_state_q[b_set][stage_b_q.way];
      end
    endcase
  end

  // A store turns an E or M line whose set has no coherence operation in
  // stage B into M, as the drain does
  assign store_ok = store_valid_i && int'(store_way_i) < DCACHE_WAYS &&
                    (way_state_q[store_set_i][store_way_i] inside {MESI_E, MESI_M}) &&
                    !(stage_b_q.valid && b_set == store_set_i);

  // ===========================================================================
  // Home model
  // ===========================================================================
  // A home that keeps the rules of the L2 channels: requests and victim
  // messages as they arrive, grants in any order with any state the rules
  // allow, refusals, REQ and RSP held off, and other cores' requests that
  // snoop this core or not.
  typedef enum logic [1:0] {
    GRANT_WAIT = 2'd0,  // request taken, no grant yet
    GRANT_BEAT = 2'd1,  // first GrantData beat sent
    GRANT_ACK  = 2'd2   // grant complete, GrantAck outstanding
  } grant_e;

  typedef struct packed {
    logic       valid;
    l2_req_op_e op;
    line_id_t   line;
    grant_e     step;
    mesi_e      state;
    logic       error;
  } request_t;

  dir_e     [LINES-1:0]         dir_q;
  other_e   [LINES-1:0]         others_q;
  logic     [LINES-1:0]         open_q;     // another core's transaction waits for our response
  logic     [LINES-1:0]         unique_q;   // ... and wants ownership
  request_t [MSHR_ENTRIES-1:0]  request_q;
  logic     [VICTIMS-1:0]       wback_q;    // WriteBack or Evict taken, WbAck owed
  logic     [SNOOP_ID_BITS-1:0] snoop_id_q;
  logic                         snp_valid_q;
  l2_snp_t                      snp_q;
  logic     [LINES-1:0]         held_q;     // line in the cache last cycle

  assign l2_snp_valid = snp_valid_q;
  assign l2_snp       = snp_q;

  // Grants the home can give now
  request_t beat_request;
  line_id_t beat_line;
  logic     beat_ok;
  request_t grant_request;
  line_id_t grant_line;
  logic     grant_ok;
  logic     wback_ok;
  logic     other_ok;
  logic     other_snoop;

  assign beat_request  = request_q[beat_id_i[ID_W-1:0]];
  assign beat_line     = beat_request.line;
  assign grant_request = request_q[grant_id_i[ID_W-1:0]];
  assign grant_line    = grant_request.line;

  always_comb begin
    beat_ok = 1'b0;
    if (rst_n && l2_gnt_ready && beat_valid_i && int'(beat_id_i) < MSHR_ENTRIES &&
        beat_request.valid) begin
      if (beat_request.step == GRANT_BEAT) begin
        beat_ok = 1'b1;
      end else if (beat_request.step == GRANT_WAIT && !open_q[beat_line] &&
                   !(beat_request.op == REQ_UPGRADE && dir_q[beat_line] == DIR_S)) begin
        // ReadShared gets S while another core keeps a copy, E or M otherwise;
        // ReadUnique and an Upgrade whose copy is gone get E or M
        if (beat_request.op == REQ_READ_SHARED && others_q[beat_line] != OTHER_NONE) begin
          beat_ok = beat_state_i == MESI_S;
        end else if (beat_request.op == REQ_READ_SHARED) begin
          beat_ok = beat_state_i inside {MESI_S, MESI_E, MESI_M};
        end else begin
          beat_ok = beat_state_i inside {MESI_E, MESI_M};
        end
      end
    end
    grant_ok = rst_n && grant_valid_i && int'(grant_id_i) < MSHR_ENTRIES && grant_request.valid &&
               grant_request.step == GRANT_WAIT && grant_request.op == REQ_UPGRADE &&
               dir_q[grant_line] == DIR_S && !open_q[grant_line];
    wback_ok = rst_n && !grant_ok && wback_valid_i && int'(wback_id_i) < VICTIMS &&
               wback_q[wback_id_i[VICTIM_W-1:0]];
    // Another core's request: never while our grant of the line is not yet
    // acknowledged, and one transaction per line
    other_ok = rst_n && other_valid_i && !open_q[other_line_i];
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (request_q[i].valid && request_q[i].step != GRANT_WAIT && request_q[i].line == other_line_i) begin
        other_ok = 1'b0;
      end
    end
    if ((beat_ok && beat_request.step == GRANT_WAIT && beat_line == other_line_i) ||
        (grant_ok && grant_line == other_line_i)) begin
      other_ok = 1'b0;
    end
    other_snoop = other_unique_i ? dir_q[other_line_i] != DIR_I : dir_q[other_line_i] == DIR_OWNER;
    if (other_snoop && snp_valid_q) begin
      other_ok = 1'b0;
    end
  end

  always_comb begin
    l2_gnt_valid    = beat_ok;
    l2_gnt          = '0;
    l2_gnt.op       = GNT_DATA;
    l2_gnt.id       = TXN_ID_BITS'(beat_id_i);
    l2_gnt.state    = beat_request.step == GRANT_BEAT ? beat_request.state : beat_state_i;
    l2_gnt.error    = beat_request.step == GRANT_BEAT ? beat_request.error : beat_error_i;
    l2_gnt.beat     = beat_request.step == GRANT_BEAT;
    l2_gnt.last     = beat_request.step == GRANT_BEAT;
    l2_ack_in_valid = grant_ok || wback_ok;
    l2_ack_in       = '0;
    l2_ack_in.op    = grant_ok ? ACK_GRANT : ACK_WB_ACK;
    l2_ack_in.id    = grant_ok ? TXN_ID_BITS'(grant_id_i) : wback_id_i;
    l2_ack_in.error = grant_ok && grant_error_i;
  end

  // ===========================================================================
  // Requests from the load pipe and the store buffer
  // ===========================================================================
  logic [SB_ENTRIES-1:0] own_busy_q;
  logic                  own_hold_q;
  own_req_t              own_last_q;

  always_comb begin
    miss_req          = '0;
    miss_req[0].valid = rst_n && miss_valid_i && !held_q[miss_line_i];
    miss_req[0].line  = line_of(miss_line_i);
    miss_req[0].lq    = miss_lq_i;
    if (own_hold_q) begin
      own_req = own_last_q;
    end else begin
      own_req       = '0;
      own_req.valid = rst_n && own_valid_i && int'(own_entry_i) < SB_ENTRIES &&
                      !own_busy_q[own_entry_i[$clog2(SB_ENTRIES)-1:0]];
      own_req.entry = own_entry_i;
      own_req.line  = line_of(own_line_i);
      own_req.head  = own_head_i;
    end
  end

  // ===========================================================================
  // Model state
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      // Any cache contents that a run could leave, with the index bit above
      // the set at 0 because the MSHRs learn it from installs
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          way_line_q[s][w]  <= {init_tag_i[s][w], 1'b0, 1'(s)};
          way_state_q[s][w] <= init_valid_i[s][w] ? init_state_i[s][w] : MESI_I;
        end
      end
      for (int unsigned k = 0; k < LINES; k++) begin
        dir_q[k]    <= DIR_I;
        others_q[k] <= other_e'(init_others_i[k]);
      end
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (init_valid_i[s][w] && init_state_i[s][w] != MESI_I) begin
            dir_q[{init_tag_i[s][w], 1'b0, 1'(s)}] <=
                init_state_i[s][w] == MESI_S ? DIR_S : DIR_OWNER;
          end
        end
      end
      stage_b_q   <= '0;
      stage_c_q   <= '0;
      rsp_q       <= '0;
      open_q      <= '0;
      unique_q    <= '0;
      request_q   <= '0;
      wback_q     <= '0;
      snoop_id_q  <= '0;
      snp_valid_q <= 1'b0;
      snp_q       <= '0;
      held_q      <= '1;  // no load was in S2 during reset
      own_busy_q  <= '0;
      own_hold_q  <= 1'b0;
      own_last_q  <= '0;
    end else begin
      // Coherence pipe
      stage_b_q <= coh_req.valid ? coh_req : '0;
      stage_c_q <= perform;
      rsp_q     <= stage_c_q;
      if (stage_b_q.valid && !perform.retry) begin
        case (stage_b_q.op)
          COH_SNP_SHARED: if (b_hit) way_state_q[b_set][b_way] <= MESI_S;
          COH_SNP_INVAL:  if (b_hit) way_state_q[b_set][b_way] <= MESI_I;
          COH_VICTIM:     way_state_q[b_set][victim_way_i] <= MESI_I;
          COH_INSTALL: begin
            way_state_q[b_set][stage_b_q.way] <= stage_b_q.state;
            way_line_q[b_set][stage_b_q.way]  <= b_line;
          end
          COH_SET_STATE: begin
            if (perform.hit) way_state_q[b_set][stage_b_q.way] <= stage_b_q.state;
          end
          default: ;
        endcase
      end

      // Stores
      if (store_ok) begin
        way_state_q[store_set_i][store_way_i] <= MESI_M;
      end

      // Loads see the cache one cycle late
      for (int unsigned k = 0; k < LINES; k++) begin
        held_q[k] <= 1'b0;
      end
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (way_valid[s][w]) held_q[way_line_q[s][w]] <= 1'b1;
        end
      end

      // Store-buffer requests held until taken, one per entry
      own_hold_q <= own_req.valid && !own_req_ready;
      own_last_q <= own_req;
      if (own_req.valid && own_req_ready) begin
        own_busy_q[own_req.entry[$clog2(SB_ENTRIES)-1:0]] <= 1'b1;
      end
      if (own_rsp.valid && int'(own_rsp.entry) < SB_ENTRIES) begin
        own_busy_q[own_rsp.entry[$clog2(SB_ENTRIES)-1:0]] <= 1'b0;
      end

      // REQ
      if (l2_req_valid && req_ready_i && int'(l2_req.id) < MSHR_ENTRIES) begin
        request_q[l2_req.id[ID_W-1:0]].valid <= 1'b1;
        request_q[l2_req.id[ID_W-1:0]].op    <= l2_req.op;
        request_q[l2_req.id[ID_W-1:0]].line  <= id_of(l2_req.addr[PA_BITS-1:LINE_OFF_BITS]);
        request_q[l2_req.id[ID_W-1:0]].step  <= GRANT_WAIT;
      end

      // Grants
      if (beat_ok) begin
        if (beat_request.step == GRANT_WAIT) begin
          request_q[beat_id_i[ID_W-1:0]].step  <= GRANT_BEAT;
          request_q[beat_id_i[ID_W-1:0]].state <= beat_state_i;
          request_q[beat_id_i[ID_W-1:0]].error <= beat_error_i;
          if (!beat_error_i) begin
            dir_q[beat_line] <= beat_state_i == MESI_S ? DIR_S : DIR_OWNER;
            if (beat_state_i != MESI_S) begin
              others_q[beat_line] <= OTHER_NONE;
            end else if (others_q[beat_line] == OTHER_OWNER) begin
              others_q[beat_line] <= OTHER_SHARED;
            end
          end
        end else begin
          request_q[beat_id_i[ID_W-1:0]].step <= GRANT_ACK;
        end
      end
      if (grant_ok) begin
        request_q[grant_id_i[ID_W-1:0]].step <= GRANT_ACK;
        if (!grant_error_i) begin
          dir_q[grant_line]    <= DIR_OWNER;
          others_q[grant_line] <= OTHER_NONE;
        end
      end
      if (l2_ack_out_valid && int'(l2_ack_out.id) < MSHR_ENTRIES) begin
        request_q[l2_ack_out.id[ID_W-1:0]].valid <= 1'b0;
      end
      if (wback_ok) begin
        wback_q[wback_id_i[VICTIM_W-1:0]] <= 1'b0;
      end

      // Other cores
      if (other_ok) begin
        if (other_snoop) begin
          snp_valid_q            <= 1'b1;
          snp_q.op               <= other_unique_i ? SNP_INVALIDATE : SNP_SHARED;
          snp_q.snoop_id         <= snoop_id_q;
          snp_q.line             <= line_of(other_line_i);
          snoop_id_q             <= snoop_id_q + 1'b1;
          open_q[other_line_i]   <= 1'b1;
          unique_q[other_line_i] <= other_unique_i;
        end else begin
          others_q[other_line_i] <= other_unique_i ? OTHER_OWNER : OTHER_SHARED;
        end
      end
      if (snp_valid_q && l2_snp_ready) begin
        snp_valid_q <= 1'b0;
      end

      // RSP, taken as whole messages
      if (l2_rsp_valid && rsp_ready_i && l2_rsp.last) begin
        case (l2_rsp.op)
          RSP_SNOOP: begin
            dir_q[id_of(l2_rsp.line)]    <= l2_rsp.shared ? DIR_S : DIR_I;
            others_q[id_of(l2_rsp.line)] <= unique_q[id_of(l2_rsp.line)] ? OTHER_OWNER : OTHER_SHARED;
            open_q[id_of(l2_rsp.line)]   <= 1'b0;
          end
          default: begin
            dir_q[id_of(l2_rsp.line)] <= DIR_I;
            if (int'(l2_rsp.id) < VICTIMS) begin
              wback_q[l2_rsp.id[VICTIM_W-1:0]] <= 1'b1;
            end
          end
        endcase
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================
  always_comb begin
    if (!rst_n) begin
      // Starting contents: one copy per line in the set of the line, and
      // other cores' copies that agree with its state
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (init_valid_i[s][w]) begin
            assume (init_state_i[s][w] != MESI_I);
            if (init_state_i[s][w] != MESI_S) begin
              assume (init_others_i[{init_tag_i[s][w], 1'b0, 1'(s)}] == OTHER_NONE);
            end else begin
              assume (init_others_i[{init_tag_i[s][w], 1'b0, 1'(s)}] != OTHER_OWNER);
            end
            for (int unsigned v = 0; v < DCACHE_WAYS; v++) begin
              if (v != w && init_valid_i[s][v]) begin
                assume (init_tag_i[s][w] != init_tag_i[s][v]);
              end
            end
          end
        end
      end
      for (int unsigned k = 0; k < LINES; k++) begin
        assume (init_others_i[k] inside {OTHER_NONE, OTHER_SHARED, OTHER_OWNER});
      end
    end
  end

`ifdef FV_INDUCT
  // ===========================================================================
  // Invariants
  // ===========================================================================
  // Candidates for the k-induction run in formal/long, checked like the
  // properties. They tie the entry tables, the channel registers and the
  // coherence pipe to the home, the cache model and the shadow entries.
  function automatic logic line_ok(logic [LINE_ADDR_BITS-1:0] line);
    return (line & ~LINE_MASK) == '0;
  endfunction

  mshr_entry_t   [MSHR_ENTRIES-1:0] entry;
  victim_entry_t [     VICTIMS-1:0] victim;
  logic          [     VICTIMS-1:0] first_due;   // first flit of its message in the RSP register
  logic          [     VICTIMS-1:0] second_due;  // second WriteBack flit still to go
  logic          [MSHR_ENTRIES-1:0] req_due;     // REQ register holds its request
  logic          [MSHR_ENTRIES-1:0] ack_due;     // ACK out holds its GrantAck
  logic          [MSHR_ENTRIES-1:0] may_send;    // about to send a request
  logic          [MSHR_ENTRIES-1:0] busy_ops;    // probes and victim choices in flight

  assign entry  = u_mshr.entry_q;
  assign victim = u_mshr.victim_table;

  always_comb begin
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      first_due[v] = u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op != RSP_SNOOP &&
                     !u_mshr.u_l2.rsp_q.beat && u_mshr.u_l2.rsp_q.id == TXN_ID_BITS'(v);
      second_due[v] = (u_mshr.u_l2.wb_second_q && u_mshr.u_l2.wb_head_q.id == TXN_ID_BITS'(v)) ||
                      (u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK &&
                       u_mshr.u_l2.rsp_q.beat && u_mshr.u_l2.rsp_q.id == TXN_ID_BITS'(v));
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      req_due[i]  = u_mshr.u_l2.req_valid_q && u_mshr.u_l2.req_q.id == TXN_ID_BITS'(i);
      ack_due[i]  = u_mshr.u_l2.ack_valid_q && u_mshr.u_l2.ack_q.id == TXN_ID_BITS'(i);
      may_send[i] = entry[i].valid && !entry[i].sent && !entry[i].granted &&
                    entry[i].phase inside {PHASE_REQUEST, PHASE_VICTIM, PHASE_VICTIM_BUSY};
    end
  end

  // Cache model ways and the index bits the MSHRs keep for them. An install
  // writes those bits as it leaves for the cache, one cycle before the model
  // writes the way.
  for (genvar gs = 0; gs < DCACHE_SETS; gs++) begin : g_inv_set
    for (genvar gw = 0; gw < DCACHE_WAYS; gw++) begin : g_inv_way
      logic [LINE_ADDR_BITS-1:0] way_line;
      logic                      installing;

      assign installing = stage_b_q.valid && stage_b_q.op == COH_INSTALL && b_set == 1'(gs) &&
                          stage_b_q.way == WAY_BITS'(gw);
      assign way_line   = installing ? stage_b_q.line : line_of(way_line_q[gs][gw]);

      always_ff @(posedge clk_i) begin
        if (rst_n) begin
          a_inv_way_set : assert (way_line_q[gs][gw][0] == 1'(gs));
          a_inv_way_high : assert (u_mshr.u_coh.g_high.high_q[gs][gw] == way_line[SET_BITS-1:1]);
        end
      end
    end
  end

  // Victims, WBB lines and their messages
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_inv_mshr_lines : assert (!(entry[0].valid && entry[1].valid) ||
                                 entry[0].line != entry[1].line);
      a_inv_rsp_second : assert (u_mshr.u_l2.wb_second_q ==
                                 (u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK &&
                                  !u_mshr.u_l2.rsp_q.beat));
      a_inv_rsp_head : assert (!u_mshr.u_l2.wb_second_q ||
                               (u_mshr.u_l2.wb_head_q.id == u_mshr.u_l2.rsp_q.id &&
                                u_mshr.u_l2.wb_head_q.line == u_mshr.u_l2.rsp_q.line &&
                                u_mshr.u_l2.wb_head_q.op == RSP_WRITEBACK));
      a_inv_rsp_evict : assert (!(u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_EVICT) ||
                                (!u_mshr.u_l2.rsp_q.beat && u_mshr.u_l2.rsp_q.last));
      a_inv_rsp_writeback : assert (!(u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK) ||
                                    (u_mshr.u_l2.rsp_q.beat == u_mshr.u_l2.rsp_q.last));
      a_inv_rsp_op : assert (!u_mshr.u_l2.rsp_valid_q || u_mshr.u_l2.rsp_q.op != 2'd3);
      a_inv_rsp_victim : assert (!(u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op != RSP_SNOOP) ||
                                 (32'(u_mshr.u_l2.rsp_q.id) < VICTIMS &&
                                  victim[u_mshr.u_l2.rsp_q.id[VICTIM_W-1:0]].line ==
                                  u_mshr.u_l2.rsp_q.line));
    end
  end

  for (genvar g = 0; g < VICTIMS; g++) begin : g_inv_victim
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_victim_line : assert (!(victim[g].valid && victim[g].state != VICTIM_NONE) ||
                                    (line_ok(victim[g].line) && 32'(victim[g].wbb) < WBB_ENTRIES));
        a_inv_victim_full : assert (u_ref.victim_full_q[g] ==
                                    (victim[g].valid && victim[g].state != VICTIM_NONE));
        a_inv_victim_sent : assert (u_ref.victim_sent_q[g] ==
                                    (victim[g].valid && victim[g].state == VICTIM_SENT &&
                                     !first_due[g]));
        a_inv_victim_wback : assert (wback_q[g] == (u_ref.victim_sent_q[g] && !second_due[g]));
        a_inv_victim_due : assert (!(first_due[g] || second_due[g]) ||
                                   (victim[g].valid && victim[g].state == VICTIM_SENT));
      end
    end
  end

  for (genvar g = 0; g < WBB_ENTRIES; g++) begin : g_inv_wbb
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_wbb_line : assert (!u_mshr.u_wbb.entry_q[g].full || line_ok(u_mshr.u_wbb.entry_q[g].line));
        a_inv_wbb_live : assert (u_ref.wbb_live_q[g] == u_mshr.u_wbb.entry_q[g].busy &&
                                 u_ref.wbb_full_q[g] == u_mshr.u_wbb.entry_q[g].full);
      end
    end
  end

  // MSHRs, their requests at the home and their GrantAcks
  for (genvar g = 0; g < MSHR_ENTRIES; g++) begin : g_inv_mshr
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_mshr_line : assert (!entry[g].valid || line_ok(entry[g].line));
        a_inv_mshr_phase : assert (!entry[g].valid ||
                                   (32'(entry[g].phase) <= 32'(PHASE_DONE) &&
                                    entry[g].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}));
        a_inv_request_op : assert (!request_q[g].valid ||
                                   (request_q[g].op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE} &&
                                    request_q[g].step != 2'd3));
        a_inv_mshr_sent : assert (!(entry[g].valid && (entry[g].sent || entry[g].granted)) ||
                                  (!(entry[g].sent && entry[g].granted) &&
                                   entry[g].phase inside {PHASE_VICTIM, PHASE_VICTIM_BUSY, PHASE_GRANT}));
        a_inv_mshr_grant : assert (!(entry[g].valid && entry[g].phase == PHASE_GRANT) ||
                                   entry[g].sent || entry[g].granted);
        a_inv_mshr_early : assert (!(entry[g].valid && (entry[g].sent || entry[g].granted) &&
                                     entry[g].phase inside {PHASE_VICTIM, PHASE_VICTIM_BUSY}) ||
                                   entry[g].slot_valid);
        a_inv_mshr_way : assert (!entry[g].valid ||
                                 (entry[g].way_valid ==
                                  (entry[g].phase inside {PHASE_REQUEST, PHASE_GRANT, PHASE_INSTALL,
                                                          PHASE_INSTALL_BUSY, PHASE_DONE})));
        a_inv_mshr_slot : assert (!(entry[g].valid && entry[g].slot_valid) ||
                                  (32'(entry[g].slot) < MSHR_ENTRIES &&
                                   (!entry[g].way_valid || (entry[g].held != '0 && !entry[g].error)) &&
                                   entry[g].phase inside {PHASE_VICTIM, PHASE_VICTIM_BUSY, PHASE_GRANT}));
        a_inv_mshr_held : assert (!(entry[g].valid && entry[g].held != '0) || entry[g].slot_valid);
        a_inv_mshr_slot_use : assert (!(entry[g].valid && entry[g].slot_valid) ||
                                      entry[g].sent || entry[g].granted);
        a_inv_mshr_beats : assert (!(entry[g].valid && entry[g].held != '0) ||
                                   entry[g].granted ||
                                   (request_q[g].valid && request_q[g].step == GRANT_BEAT &&
                                    !entry[g].held[1]));
        a_inv_mshr_done : assert (!(entry[g].valid &&
                                    (entry[g].follow || entry[g].ack_pending || entry[g].wake_pending ||
                                     entry[g].own_ready || entry[g].own_error || entry[g].bus_due)) ||
                                  entry[g].phase == PHASE_DONE);
        a_inv_mshr_done_clear : assert (!(entry[g].valid && entry[g].phase == PHASE_DONE) ||
                                        (!entry[g].sent && !entry[g].granted && !entry[g].slot_valid));
        a_inv_mshr_probe : assert (!(entry[g].valid &&
                                     entry[g].phase inside {PHASE_PROBE, PHASE_PROBE_BUSY}) ||
                                   (!entry[g].sent && !entry[g].granted && !entry[g].slot_valid));
        a_inv_mshr_blocker : assert (!(entry[g].valid && entry[g].blocked) ||
                                     32'(entry[g].blocker) < VICTIMS);
        a_inv_txn_open : assert (u_ref.txn_open_q[g] == request_q[g].valid);
        a_inv_txn_done : assert (!request_q[g].valid ||
                                 (u_ref.txn_done_q[g] == (request_q[g].step == GRANT_ACK)));
        a_inv_txn_op : assert (!request_q[g].valid || u_ref.req_op_q[g] == request_q[g].op);
        a_inv_txn_line : assert (!(request_q[g].valid && entry[g].valid) ||
                                 line_of(request_q[g].line) == entry[g].line);
        a_inv_txn_gen : assert (!(request_q[g].valid && entry[g].valid) ||
                                u_ref.txn_gen_q[g] == u_ref.mshr_gen_q[g]);
        a_inv_req_due : assert (!req_due[g] ||
                                (entry[g].valid && entry[g].sent && !entry[g].granted &&
                                 !request_q[g].valid && u_mshr.u_l2.req_q.op == entry[g].op &&
                                 u_mshr.u_l2.req_q.addr[PA_BITS-1:LINE_OFF_BITS] == entry[g].line));
        a_inv_sent : assert (!(entry[g].valid && entry[g].sent) ||
                             req_due[g] || (request_q[g].valid && request_q[g].step != GRANT_ACK));
        a_inv_wait : assert (!(request_q[g].valid && request_q[g].step != GRANT_ACK) ||
                             (entry[g].valid && entry[g].sent && !entry[g].granted &&
                              request_q[g].op == entry[g].op &&
                              line_of(request_q[g].line) == entry[g].line));
        a_inv_granted : assert (!(entry[g].valid &&
                                  (entry[g].granted || entry[g].ack_pending ||
                                   entry[g].phase inside {PHASE_INSTALL, PHASE_INSTALL_BUSY})) ||
                                (request_q[g].valid && request_q[g].step == GRANT_ACK));
        a_inv_ack_due : assert (!ack_due[g] ||
                                (request_q[g].valid && request_q[g].step == GRANT_ACK &&
                                 !(entry[g].valid && (entry[g].granted || entry[g].ack_pending ||
                                   entry[g].phase inside {PHASE_INSTALL, PHASE_INSTALL_BUSY}))));
        a_inv_acked : assert (!(request_q[g].valid && request_q[g].step == GRANT_ACK) ||
                              ack_due[g] ||
                              (entry[g].valid && !entry[g].sent &&
                               (entry[g].granted || entry[g].ack_pending ||
                                entry[g].phase inside {PHASE_INSTALL, PHASE_INSTALL_BUSY})));
        a_inv_ack_owed : assert (!(request_q[g].valid && !entry[g].valid) ||
                                 (ack_due[g] && u_ref.ack_owed_q[g]));
        a_inv_count : assert (u_ref.req_count_q[g] <= 2'd2);
        a_inv_count_zero : assert (!(entry[g].valid && u_ref.req_count_q[g] == '0) ||
                                   (!entry[g].granted && !entry[g].ack_pending &&
                                    !request_q[g].valid && (!entry[g].sent || req_due[g]) &&
                                    !(entry[g].phase inside {PHASE_INSTALL, PHASE_INSTALL_BUSY})));
        a_inv_count_start : assert (!(entry[g].valid &&
                                      entry[g].phase inside {PHASE_PROBE, PHASE_PROBE_BUSY,
                                                             PHASE_VICTIM, PHASE_VICTIM_BUSY}) ||
                                    u_ref.req_count_q[g] == (request_q[g].valid ? 2'd1 : 2'd0));
        a_inv_count_two : assert (!(entry[g].valid && u_ref.req_count_q[g] == 2'd2) ||
                                  (!entry[g].follow &&
                                   u_ref.req_op_q[g] inside {REQ_UPGRADE, REQ_READ_UNIQUE}));
        a_inv_follow : assert (!(entry[g].valid && entry[g].follow) ||
                               (u_ref.req_count_q[g] == 2'd1 &&
                                u_ref.req_op_q[g] == REQ_READ_SHARED &&
                                entry[g].op inside {REQ_UPGRADE, REQ_READ_UNIQUE}));
        a_inv_send : assert (!(may_send[g] || req_due[g]) || !request_q[g].valid);
        a_inv_send_count : assert (!(may_send[g] || (req_due[g] && !request_q[g].valid)) ||
                                   (entry[g].valid &&
                                    (u_ref.req_count_q[g] == '0 ||
                                     (u_ref.req_count_q[g] == 2'd1 &&
                                      u_ref.req_op_q[g] == REQ_READ_SHARED &&
                                      entry[g].op inside {REQ_UPGRADE, REQ_READ_UNIQUE}))));
      end
    end
  end

  // Coherence operations in flight, from the request register to the
  // response. Lookups of queued requests travel the same stages.
  localparam int unsigned STAGES = 4;
  localparam int unsigned SNOOP_DEPTH_FV = 2;

  coh_req_t [STAGES-1:0]                  stage;
  logic     [STAGES-1:0]                  stage_pre;
  logic     [STAGES-1:0][MSHR_ENTRIES-1:0] stage_busy;
  logic     [STAGES-1:0][QUEUE_ENTRIES-1:0] stage_lookup;
  logic     [MSHR_ENTRIES-1:0][STAGES-1:0] busy_stages;

  always_comb begin
    stage[0]            = u_mshr.u_coh.coh_q;
    stage[1]            = stage_b_q;
    stage[2]            = '0;
    stage[2].valid      = stage_c_q.valid;
    stage[2].op         = stage_c_q.op;
    stage[2].id         = stage_c_q.id;
    stage[3]            = '0;
    stage[3].valid      = rsp_q.valid;
    stage[3].op         = rsp_q.op;
    stage[3].id         = rsp_q.id;
    stage_pre[0]        = u_mshr.u_coh.pre_q;
    stage_pre[1]        = u_mshr.u_coh.pre_pipe_valid_q[0];
    stage_pre[2]        = u_mshr.u_coh.pre_pipe_valid_q[1];
    stage_pre[3]        = u_mshr.u_coh.pre_pipe_valid_q[2];
    stage_lookup        = '0;
    for (int unsigned q = 0; q < QUEUE_ENTRIES; q++) begin
      stage_lookup[0][q] = u_mshr.u_coh.pre_q && u_mshr.u_coh.pre_index_q == 1'(q);
      for (int unsigned k = 1; k < STAGES; k++) begin
        stage_lookup[k][q] = u_mshr.u_coh.pre_pipe_valid_q[k-1] &&
                             u_mshr.u_coh.pre_pipe_index_q[k-1] == 1'(q);
      end
    end
    for (int unsigned k = 0; k < STAGES; k++) begin
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        stage_busy[k][i] = stage[k].valid && !stage_pre[k] && stage[k].id == MSHR_ID_BITS'(i) &&
                           stage[k].op inside {COH_PROBE, COH_VICTIM};
        busy_stages[i][k] = stage_busy[k][i];
      end
    end
  end

  for (genvar gk = 0; gk < STAGES; gk++) begin : g_inv_stage
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_stage_pre : assert (!stage_pre[gk] || (stage[gk].valid && stage[gk].op == COH_PROBE));
        a_inv_stage_id : assert (!(stage[gk].valid && !stage_pre[gk] &&
                                   stage[gk].op inside {COH_PROBE, COH_VICTIM}) ||
                                 (32'(stage[gk].id) < MSHR_ENTRIES &&
                                  entry[stage[gk].id[ID_W-1:0]].valid &&
                                  entry[stage[gk].id[ID_W-1:0]].phase ==
                                  (stage[gk].op == COH_PROBE ? PHASE_PROBE_BUSY : PHASE_VICTIM_BUSY)));
      end
    end
  end

  // The snoop at the head of the snoop queue is the only snoop in flight
  logic [STAGES-1:0] snoop_stages;

  always_comb begin
    for (int unsigned k = 0; k < STAGES; k++) begin
      snoop_stages[k] = stage[k].valid && stage[k].op inside {COH_SNP_SHARED, COH_SNP_INVAL};
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_inv_snoop_busy : assert ((u_mshr.u_snoop.state_q == 2'd1) == (snoop_stages != '0) &&
                                 (snoop_stages & (snoop_stages - 1'b1)) == '0);
      a_inv_snoop_state : assert (u_mshr.u_snoop.state_q != 2'd3 &&
                                  (u_mshr.u_snoop.state_q == 2'd0 ||
                                   u_mshr.u_snoop.valid_q[u_mshr.u_snoop.head_q]));
      a_inv_snoop_line : assert (!(stage[0].valid && stage[0].op inside {COH_SNP_SHARED, COH_SNP_INVAL}) ||
                                 stage[0].line == u_mshr.u_snoop.queue_q[u_mshr.u_snoop.head_q].line);
      a_inv_snoop_line_b : assert (!(stage_b_q.valid && stage_b_q.op inside {COH_SNP_SHARED, COH_SNP_INVAL}) ||
                                   stage_b_q.line == u_mshr.u_snoop.queue_q[u_mshr.u_snoop.head_q].line);
    end
  end

  // Another core's transaction stays open at the home from its snoop until
  // the last flit of the response, and no grant of the line moves meanwhile
  for (genvar g = 0; g < LINES; g++) begin : g_inv_open
    logic [SNOOP_DEPTH_FV+1:0] holders;
    logic [MSHR_ENTRIES-1:0]   granting;

    always_comb begin
      holders[0] = snp_valid_q && id_of(snp_q.line) == 3'(g);
      holders[1] = u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_SNOOP &&
                   u_mshr.u_l2.rsp_q.last && id_of(u_mshr.u_l2.rsp_q.line) == 3'(g);
      for (int unsigned k = 0; k < SNOOP_DEPTH_FV; k++) begin
        holders[k+2] = u_mshr.u_snoop.valid_q[k] && id_of(u_mshr.u_snoop.queue_q[k].line) == 3'(g);
      end
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        granting[i] = request_q[i].valid && request_q[i].line == 3'(g) &&
                      request_q[i].step != GRANT_WAIT;
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_open : assert (open_q[g] == (holders != '0) && (holders & (holders - 1'b1)) == '0);
        a_inv_open_grant : assert (!open_q[g] || granting == '0);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_inv_snp_line : assert (!snp_valid_q || line_ok(snp_q.line));
    end
  end

  for (genvar g = 0; g < SNOOP_DEPTH_FV; g++) begin : g_inv_snoop_queue
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_snoop_queue_line : assert (!u_mshr.u_snoop.valid_q[g] ||
                                         line_ok(u_mshr.u_snoop.queue_q[g].line));
      end
    end
  end

  for (genvar g = 0; g < MSHR_ENTRIES; g++) begin : g_inv_busy
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_busy_once : assert (
            (entry[g].valid && entry[g].phase inside {PHASE_PROBE_BUSY, PHASE_VICTIM_BUSY}) ==
            (busy_stages[g] != '0) &&
            (busy_stages[g] & (busy_stages[g] - 1'b1)) == '0);
        a_inv_install_busy : assert (
            (entry[g].valid && entry[g].phase == PHASE_INSTALL_BUSY) ==
            (stage[0].valid && stage[0].id == MSHR_ID_BITS'(g) &&
             stage[0].op inside {COH_INSTALL, COH_SET_STATE}));
        a_inv_reserved : assert (!(entry[g].valid && entry[g].phase == PHASE_VICTIM_BUSY) ||
                                 (32'(entry[g].victim_id) < VICTIMS &&
                                  32'(entry[g].victim_wbb) < WBB_ENTRIES &&
                                  victim[entry[g].victim_id[VICTIM_W-1:0]].valid &&
                                  victim[entry[g].victim_id[VICTIM_W-1:0]].state == VICTIM_NONE &&
                                  u_mshr.u_wbb.entry_q[entry[g].victim_wbb[0]].busy &&
                                  !u_mshr.u_wbb.entry_q[entry[g].victim_wbb[0]].full));
      end
    end
  end

  // Reservations of victim IDs and WBB lines belong to one victim choice each
  for (genvar g = 0; g < VICTIMS; g++) begin : g_inv_reserve
    logic [MSHR_ENTRIES-1:0] owner;

    always_comb begin
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        owner[i] = entry[i].valid && entry[i].phase == PHASE_VICTIM_BUSY &&
                   entry[i].victim_id == VICTIM_ID_BITS'(g);
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_victim_owner : assert ((victim[g].valid && victim[g].state == VICTIM_NONE) ==
                                     (owner != '0) && (owner & (owner - 1'b1)) == '0);
      end
    end
  end

  // WBB lines: reserved by a victim choice, filled, claimed by a snoop, or
  // on their way out as a WriteBack
  for (genvar g = 0; g < WBB_ENTRIES; g++) begin : g_inv_wbb_use
    logic [MSHR_ENTRIES-1:0] owner;
    logic [     VICTIMS-1:0] holder;
    logic [     VICTIMS-1:0] sender;
    logic                    snoop_claim;
    logic                    release_due;

    always_comb begin
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        owner[i] = entry[i].valid && entry[i].phase == PHASE_VICTIM_BUSY &&
                   entry[i].victim_wbb == WBB_ID_BITS'(g);
      end
      for (int unsigned v = 0; v < VICTIMS; v++) begin
        holder[v] = victim[v].valid && victim[v].state == VICTIM_WRITEBACK &&
                    victim[v].wbb == WBB_ID_BITS'(g);
        sender[v] = victim[v].valid && victim[v].state == VICTIM_SENT &&
                    victim[v].wbb == WBB_ID_BITS'(g) &&
                    ((first_due[v] && u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK) || second_due[v]);
      end
      snoop_claim = u_mshr.u_snoop.state_q == 2'd2 && u_mshr.u_snoop.claimed_q &&
                    u_mshr.u_snoop.claim_index_q == 1'(g);
      release_due = u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_release_q &&
                    u_mshr.u_l2.rsp_release_index_q == 1'(g);
    end

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_wbb_reserved : assert ((u_mshr.u_wbb.entry_q[g].busy && !u_mshr.u_wbb.entry_q[g].full) ==
                                     (owner != '0) && (owner & (owner - 1'b1)) == '0);
        a_inv_wbb_full : assert (u_mshr.u_wbb.entry_q[g].full ==
                                 ((holder | sender) != '0 || u_mshr.u_wbb.entry_q[g].claimed));
        a_inv_wbb_busy : assert (!u_mshr.u_wbb.entry_q[g].full || u_mshr.u_wbb.entry_q[g].busy);
        a_inv_wbb_holder : assert (((holder | sender) & ((holder | sender) - 1'b1)) == '0);
        a_inv_wbb_started : assert (u_mshr.u_wbb.entry_q[g].started == (sender != '0));
        a_inv_wbb_claimed : assert (u_mshr.u_wbb.entry_q[g].claimed ==
                                    (snoop_claim || (release_due && u_mshr.u_l2.rsp_q.op == RSP_SNOOP)));
        a_inv_wbb_one_use : assert (!(u_mshr.u_wbb.entry_q[g].started && u_mshr.u_wbb.entry_q[g].claimed));
        a_inv_wbb_claim_once : assert (!(snoop_claim && release_due &&
                                         u_mshr.u_l2.rsp_q.op == RSP_SNOOP));
        a_inv_wbb_release : assert (!release_due ||
                                    (u_mshr.u_wbb.entry_q[g].full && u_mshr.u_l2.rsp_q.last));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_inv_rsp_release : assert (!(u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK &&
                                    u_mshr.u_l2.rsp_q.beat) ||
                                  (u_mshr.u_l2.rsp_release_q &&
                                   u_mshr.u_l2.rsp_release_index_q ==
                                   victim[u_mshr.u_l2.rsp_q.id[VICTIM_W-1:0]].wbb[0]));
      a_inv_rsp_release_op : assert (!(u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_release_q) ||
                                     (u_mshr.u_l2.rsp_q.op == RSP_WRITEBACK && u_mshr.u_l2.rsp_q.beat) ||
                                     u_mshr.u_l2.rsp_q.op == RSP_SNOOP);
      a_inv_snoop_flit : assert (!(u_mshr.u_snoop.state_q == 2'd2 && u_mshr.u_snoop.flit_q) ||
                                 (u_mshr.u_l2.rsp_valid_q && u_mshr.u_l2.rsp_q.op == RSP_SNOOP &&
                                  !u_mshr.u_l2.rsp_q.last && u_mshr.u_snoop.has_data_q &&
                                  u_mshr.u_l2.rsp_q.line ==
                                  u_mshr.u_snoop.queue_q[u_mshr.u_snoop.head_q].line));
      a_inv_wb_index : assert (!u_mshr.u_l2.wb_second_q ||
                               u_mshr.u_l2.wb_index_q ==
                               victim[u_mshr.u_l2.wb_head_q.id[VICTIM_W-1:0]].wbb[0]);
    end
  end

  // Requests waiting for an MSHR
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_inv_req_reg : assert (!u_mshr.u_l2.req_valid_q || 32'(u_mshr.u_l2.req_q.id) < MSHR_ENTRIES);
      a_inv_ack_reg : assert (!u_mshr.u_l2.ack_valid_q || 32'(u_mshr.u_l2.ack_q.id) < MSHR_ENTRIES);
      a_inv_own_hold : assert (!own_hold_q ||
                               (own_last_q.valid && line_ok(own_last_q.line) &&
                                32'(own_last_q.entry) < SB_ENTRIES));
      a_inv_own_line : assert (!u_mshr.u_intake.own_q.valid ||
                               (line_ok(u_mshr.u_intake.own_q.line) &&
                                32'(u_mshr.u_intake.own_q.entry) < SB_ENTRIES));
      a_inv_head_live : assert (!u_mshr.u_queue.head_q.valid ||
                                (u_mshr.queue[u_mshr.u_queue.head_q.index].valid &&
                                 u_mshr.queue[u_mshr.u_queue.head_q.index].line ==
                                 u_mshr.u_queue.head_q.line));
    end
  end

  for (genvar g = 0; g < QUEUE_ENTRIES; g++) begin : g_inv_queue
    logic [STAGES-1:0] lookups;

    always_comb begin
      for (int unsigned k = 0; k < STAGES; k++) begin
        lookups[k] = stage_lookup[k][g];
      end
    end

    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_inv_queue_line : assert (!u_mshr.queue[g].valid || line_ok(u_mshr.queue[g].line));
        a_inv_queue_lookup : assert ((u_mshr.queue[g].valid &&
                                      u_mshr.queue[g].probe == QUEUE_PROBE_BUSY) ==
                                     (lookups != '0) && (lookups & (lookups - 1'b1)) == '0);
        a_inv_queue_owner : assert (!(u_mshr.queue[g].valid &&
                                      u_mshr.queue[g].probe inside {QUEUE_PROBE_NONE, QUEUE_PROBE_BUSY}) ||
                                    u_mshr.queue[g].owners != '0);
        a_inv_queue_blocker : assert (!(u_mshr.queue[g].valid && u_mshr.queue[g].blocked) ||
                                      32'(u_mshr.queue[g].blocker) < VICTIMS);
      end
    end
  end
`endif

`ifdef FV_LIVE
  // ===========================================================================
  // Fair environment
  // ===========================================================================
  // REQ and RSP are held off at most READY_LIMIT cycles in a row. A request
  // is due once it has waited GRANT_LIMIT cycles in which the home may answer
  // it (cycles in which another core's transaction on the line waits for this
  // core's snoop response do not count), and its second beat is due at once.
  // Every cycle with a due request gives one of them a beat or a Grant. A
  // WriteBack or Evict is due WBACK_LIMIT cycles after its last flit, and
  // every cycle with one due carries a WbAck of a due victim or a Grant.
  localparam int unsigned READY_LIMIT = 2;
  localparam int unsigned GRANT_LIMIT = 4;
  localparam int unsigned WBACK_LIMIT = 4;
  localparam int unsigned WAIT_W     = 3;

  logic [WAIT_W-1:0]                    req_stall_q;
  logic [WAIT_W-1:0]                    rsp_stall_q;
  logic [MSHR_ENTRIES-1:0][WAIT_W-1:0]  grant_wait_q;
  logic [     VICTIMS-1:0][WAIT_W-1:0]  wback_wait_q;
  logic [MSHR_ENTRIES-1:0]              grant_due;
  logic [     VICTIMS-1:0]              wback_due;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      grant_due[i] = request_q[i].valid &&
                     (request_q[i].step == GRANT_BEAT ||
                      (request_q[i].step == GRANT_WAIT && !open_q[request_q[i].line] &&
                       32'(grant_wait_q[i]) >= GRANT_LIMIT));
    end
    for (int unsigned v = 0; v < VICTIMS; v++) begin
      wback_due[v] = wback_q[v] && 32'(wback_wait_q[v]) >= WBACK_LIMIT;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      req_stall_q  <= '0;
      rsp_stall_q  <= '0;
      grant_wait_q <= '0;
      wback_wait_q <= '0;
    end else begin
      req_stall_q <= (l2_req_valid && !req_ready_i) ? req_stall_q + 1'b1 : '0;
      rsp_stall_q <= (l2_rsp_valid && !rsp_ready_i) ? rsp_stall_q + 1'b1 : '0;

      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        if (request_q[i].valid && request_q[i].step == GRANT_WAIT && !open_q[request_q[i].line] &&
            32'(grant_wait_q[i]) < GRANT_LIMIT) begin
          grant_wait_q[i] <= grant_wait_q[i] + 1'b1;
        end
      end
      if (l2_req_valid && req_ready_i && int'(l2_req.id) < MSHR_ENTRIES) begin
        grant_wait_q[l2_req.id[ID_W-1:0]] <= '0;
      end

      for (int unsigned v = 0; v < VICTIMS; v++) begin
        if (wback_q[v] && 32'(wback_wait_q[v]) < WBACK_LIMIT) begin
          wback_wait_q[v] <= wback_wait_q[v] + 1'b1;
        end
      end
      if (l2_rsp_valid && rsp_ready_i && l2_rsp.last && l2_rsp.op != RSP_SNOOP &&
          int'(l2_rsp.id) < VICTIMS) begin
        wback_wait_q[l2_rsp.id[VICTIM_W-1:0]] <= '0;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!(l2_req_valid && 32'(req_stall_q) >= READY_LIMIT) || req_ready_i);
      assume (!(l2_rsp_valid && 32'(rsp_stall_q) >= READY_LIMIT) || rsp_ready_i);
      if (grant_due != '0) begin
        assume ((beat_ok && int'(beat_id_i) < MSHR_ENTRIES && grant_due[beat_id_i[ID_W-1:0]]) ||
                (grant_ok && grant_due[grant_id_i[ID_W-1:0]]));
      end
      if (wback_due != '0) begin
        assume ((wback_ok && wback_due[wback_id_i[VICTIM_W-1:0]]) || grant_ok);
      end
    end
  end

  // ===========================================================================
  // Fair cache
  // ===========================================================================
  // The victim choice takes a way outside the exclude mask whenever the set
  // has one, as the cache's own choice does. A line lock retries a victim
  // choice or a snoop at most once in a row, because the cache holds a lock
  // for a bounded time and the retried operation comes back later.
  logic [MSHR_ENTRIES-1:0] victim_retried_q;
  logic                    snoop_retried_q;
  logic                    victim_way_exists;

  always_comb begin
    victim_way_exists = 1'b0;
    for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
      if (!stage_b_q.exclude[w] && !(way_valid[b_set][w] && way_line_q[b_set][w] == b_line)) begin
        victim_way_exists = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      victim_retried_q <= '0;
      snoop_retried_q  <= 1'b0;
    end else if (rsp_q.valid) begin
      if (rsp_q.op == COH_VICTIM) begin
        victim_retried_q[rsp_q.id[ID_W-1:0]] <= rsp_q.retry;
      end
      if (rsp_q.op inside {COH_SNP_SHARED, COH_SNP_INVAL}) begin
        snoop_retried_q <= rsp_q.retry;
      end
    end
  end

  always_comb begin
    if (rst_n && stage_b_q.valid) begin
      if (stage_b_q.op == COH_VICTIM) begin
        assume (!victim_way_exists || victim_ok);
        assume (!victim_retried_q[stage_b_q.id[ID_W-1:0]] || !lock_i);
      end
      if (stage_b_q.op inside {COH_SNP_SHARED, COH_SNP_INVAL}) begin
        assume (!snoop_retried_q || !lock_i);
      end
    end
  end

  // ===========================================================================
  // Busy time
  // ===========================================================================
  localparam int unsigned BUSY_W       = 10;
  localparam int unsigned MSHR_LIMIT   = 512;
  localparam int unsigned VICTIM_LIMIT = 64;
  localparam int unsigned WBB_LIMIT    = 64;

  logic [MSHR_ENTRIES-1:0][BUSY_W-1:0] mshr_busy_q;
  logic [     VICTIMS-1:0][BUSY_W-1:0] victim_busy_q;
  logic [ WBB_ENTRIES-1:0][BUSY_W-1:0] wbb_busy_q;
  logic [ WBB_ENTRIES-1:0]             wbb_busy;

  always_comb begin
    for (int unsigned b = 0; b < WBB_ENTRIES; b++) begin
      wbb_busy[b] = u_mshr.u_wbb.entry_q[b].busy;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      mshr_busy_q   <= '0;
      victim_busy_q <= '0;
      wbb_busy_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        mshr_busy_q[i] <= !mshr_valid[i] ? '0 : mshr_busy_q[i] + (mshr_busy_q[i] != '1);
      end
      for (int unsigned v = 0; v < VICTIMS; v++) begin
        victim_busy_q[v] <= !victim_valid[v] ? '0 : victim_busy_q[v] + (victim_busy_q[v] != '1);
      end
      for (int unsigned b = 0; b < WBB_ENTRIES; b++) begin
        wbb_busy_q[b] <= !wbb_busy[b] ? '0 : wbb_busy_q[b] + (wbb_busy_q[b] != '1);
      end
    end
  end
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================
  // The check of tnl_mshr_coh that the SYNTHESIS define leaves out: at most
  // DCACHE_WAYS - 1 ways of a set are reserved by requests with no answer
  logic waiting_room;

  always_comb begin
    int unsigned count;
    waiting_room = 1'b1;
    for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
      count = 0;
      for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
        if (u_mshr.entry_q[i].valid && u_mshr.entry_q[i].way_valid &&
            32'(u_mshr.entry_q[i].line[0]) == s &&
            (u_mshr.entry_q[i].phase == tnl_mshr_pkg::PHASE_REQUEST ||
             (u_mshr.entry_q[i].phase == tnl_mshr_pkg::PHASE_GRANT && !u_mshr.entry_q[i].answered))) begin
          count++;
        end
      end
      if (count >= DCACHE_WAYS) waiting_room = 1'b0;
    end
  end

`ifdef FV_LIVE
  for (genvar g = 0; g < MSHR_ENTRIES; g++) begin : g_mshr_busy
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_mshr_busy : assert (32'(mshr_busy_q[g]) < MSHR_LIMIT);
      end
    end
  end
  for (genvar g = 0; g < VICTIMS; g++) begin : g_victim_busy
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_victim_busy : assert (32'(victim_busy_q[g]) < VICTIM_LIMIT);
      end
    end
  end
  for (genvar g = 0; g < WBB_ENTRIES; g++) begin : g_wbb_busy
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_wbb_busy : assert (32'(wbb_busy_q[g]) < WBB_LIMIT);
      end
    end
  end
`else
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_mshr_alloc_free : assert (mshr_alloc_ok);
      a_waiting_leaves_one : assert (waiting_room);
      a_mshr_free_once : assert (mshr_free_ok);
      a_mshr_state : assert (mshr_state_ok);
      a_mshr_req_once : assert (mshr_req_ok);
      a_mshr_ack_once : assert (mshr_ack_ok);
      a_victim_alloc_free : assert (victim_alloc_ok);
      a_victim_fill_once : assert (victim_fill_ok);
      a_victim_send_once : assert (victim_send_ok);
      a_victim_free_once : assert (victim_free_ok);
      a_victim_state : assert (victim_state_ok);
      a_wbb_alloc_free : assert (wbb_alloc_ok);
      a_wbb_fill_once : assert (wbb_fill_ok);
      a_wbb_free_once : assert (wbb_free_ok);
      a_wbb_state : assert (wbb_state_ok);
    end
  end
`endif

`ifdef FV_LIVE_COVER
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_live_reuse : cover (cover_mshr_reuse);
      c_live_wback : cover (cover_victim_wback);
      c_live_wbb : cover (cover_wbb_release);
      c_live_busy : cover (32'(mshr_busy_q[0]) == 10);
    end
  end
`endif

`ifdef FV_COVER
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_mshr_reuse : cover (cover_mshr_reuse);
      c_mshr_follow : cover (cover_mshr_follow);
      c_victim_wback : cover (cover_victim_wback);
      c_victim_cancel : cover (cover_victim_cancel);
      c_victim_reuse : cover (cover_victim_reuse);
      c_wbb_release : cover (cover_wbb_release);
      c_wbb_cancel : cover (cover_wbb_cancel);
      c_wbb_reuse : cover (cover_wbb_reuse);
      c_queue_take : cover (u_mshr.head_take);
      c_victim_refused : cover (stage_b_q.valid && stage_b_q.op == COH_VICTIM &&
                                !stage_b_q.granted && waiting_full);
      c_probe_refused : cover (stage_b_q.valid && stage_b_q.op == COH_PROBE && perform.retry);
    end
  end
`endif

endmodule
