// =============================================================================
// fv_mshr_snoop.sv : MSHR snoop races, 2 MSHRs and 2 sets
// =============================================================================

module fv_mshr_snoop
  import tnl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = 2,
    parameter int unsigned WBB_ENTRIES  = 2,
    parameter int unsigned DCACHE_WAYS  = 2,
    parameter int unsigned DCACHE_SETS  = 2,
    parameter int unsigned SB_ENTRIES   = 2
) (
    input logic clk_i,

    // Starting contents of the cache and the home
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                      init_valid_i,
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                      init_tag_i,
    input mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                     init_state_i,
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][LINE_BEATS-1:0][1:0] init_data_i,
    input logic [7:0][LINE_BEATS-1:0][1:0]                              init_mem_i,
    input logic [7:0][1:0]                                              init_others_i,

    // Load pipe and store buffer
    input logic                   miss_valid_i,
    input logic [            2:0] miss_line_i,
    input lq_tag_t                miss_lq_i,
    input logic                   own_valid_i,
    input logic [            2:0] own_line_i,
    input logic [SB_IDX_BITS-1:0] own_entry_i,
    input logic                   own_head_i,

    // Cache side: locks, victim way, stores
    input logic                  lock_i,
    input logic [  WAY_BITS-1:0] victim_way_i,
    input logic                  store_valid_i,
    input logic                  store_set_i,
    input logic [  WAY_BITS-1:0] store_way_i,
    input logic                  store_beat_i,
    input logic [           1:0] store_data_i,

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
    input logic                    other_unique_i,
    input logic                    other_write_i,
    input logic [             2:0] other_write_line_i,
    input logic [  LINE_BEATS-1:0][1:0] other_write_data_i
);

  localparam int unsigned LINES = 8;
  localparam int unsigned SIG = 2;  // data bits followed in each beat
  localparam int unsigned VICTIMS = 2 * MSHR_ENTRIES;
  localparam int unsigned ID_W = $clog2(MSHR_ENTRIES);

  // Eight lines, numbered by line address bits 6, 1 and 0. Bit 0 is the
  // set, bit 1 is an index bit above it and bit 6 is in the tag, so victim
  // addresses are rebuilt from both the tag and the index bits the MSHRs keep.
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

  typedef logic [LINE_BEATS-1:0][SIG-1:0] sig_t;

  function automatic logic [LINE_BYTES*8-1:0] line_data(sig_t sig);
    logic [LINE_BYTES*8-1:0] data;
    data = '0;
    for (int unsigned b = 0; b < LINE_BEATS; b++) begin
      data[b*BEAT_BITS+:SIG] = sig[b];
    end
    return data;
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
  own_drop_t         own_drop;

  tnl_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LOAD_PIPES  (1),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .SB_ENTRIES  (SB_ENTRIES),
      .LQ_ENTRIES  (4),
      .QUEUE_ENTRIES(2)
  ) u_mshr (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .miss_req_i        (miss_req),
      .miss_rsp_o        (miss_rsp),
      .miss_grant_o      (miss_grant),
      .flush_i           (1'b0),
      .lq_kill_i         ('0),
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
      .bus_error_o       (bus_error),
      .own_drop_o        (own_drop)
  );

  // ===========================================================================
  // Reference answers at the ports
  // ===========================================================================
  logic snoop_wrong;
  logic victim_wrong;
  logic owned_twice;
  logic lost_track;
  logic cover_victim_data;
  logic cover_victim_sent;
  logic cover_in_flight;
  logic cover_cache_data;
  logic cover_early_beat;

  logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                     init_lines_valid;
  logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][LINE_ADDR_BITS-1:0] init_lines;

  always_comb begin
    for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
      for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
        init_lines_valid[s][w] = init_valid_i[s][w];
        init_lines[s][w]       = line_of({init_tag_i[s][w], 1'b0, 1'(s)});
      end
    end
  end

  fv_mshr_snoop_ref #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .CHECK_BITS  (SIG)
  ) u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_n),
      .init_valid_i       (init_lines_valid),
      .init_line_i        (init_lines),
      .coh_req_o          (coh_req),
      .coh_ready_i        (coh_ready),
      .coh_rsp_i          (coh_rsp),
      .l2_req_valid_o     (l2_req_valid),
      .l2_req_ready_i     (req_ready_i),
      .l2_req_o           (l2_req),
      .l2_rsp_valid_o     (l2_rsp_valid),
      .l2_rsp_ready_i     (rsp_ready_i),
      .l2_rsp_o           (l2_rsp),
      .l2_ack_out_valid_o (l2_ack_out_valid),
      .l2_ack_out_o       (l2_ack_out),
      .l2_snp_valid_i     (l2_snp_valid),
      .l2_snp_ready_o     (l2_snp_ready),
      .l2_snp_i           (l2_snp),
      .l2_gnt_valid_i     (l2_gnt_valid),
      .l2_gnt_i           (l2_gnt),
      .l2_ack_in_valid_i  (l2_ack_in_valid),
      .l2_ack_in_i        (l2_ack_in),
      .snoop_wrong_o      (snoop_wrong),
      .victim_wrong_o     (victim_wrong),
      .owned_twice_o      (owned_twice),
      .lost_track_o       (lost_track),
      .cover_victim_data_o(cover_victim_data),
      .cover_victim_sent_o(cover_victim_sent),
      .cover_in_flight_o  (cover_in_flight),
      .cover_cache_data_o (cover_cache_data),
      .cover_early_beat_o (cover_early_beat)
  );

  // ===========================================================================
  // Cache model
  // ===========================================================================
  // Ways hold a line number, a MESI state and two bits of each beat. An
  // operation accepted in cycle h is performed in h + 1 and answered in
  // h + COH_LATENCY, as the interface of the coherence port states.
  logic     [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_valid;
  line_id_t [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_line_q;
  mesi_e    [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_state_q;
  sig_t     [DCACHE_SETS-1:0][DCACHE_WAYS-1:0] way_data_q;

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
          if (way_state_q[b_set][b_way] == MESI_M) begin
            perform.data = line_data(way_data_q[b_set][b_way]);
          end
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
          if (way_state_q[b_set][victim_way_i] == MESI_M) begin
            perform.data = line_data(way_data_q[b_set][victim_way_i]);
          end
        end
      end
      default: begin
        perform.way   = stage_b_q.way;
        perform.hit   = way_valid[b_set][stage_b_q.way] && way_line_q[b_set][stage_b_q.way] == b_line;
        perform.state = way_state_q[b_set][stage_b_q.way];
      end
    endcase
  end

  // A store writes an E or M line whose set has no coherence operation in
  // stage B, as the drain does
  assign store_ok = store_valid_i && int'(store_way_i) < DCACHE_WAYS &&
                    (way_state_q[store_set_i][store_way_i] inside {MESI_E, MESI_M}) &&
                    !(stage_b_q.valid && b_set == store_set_i);

  // ===========================================================================
  // Home model
  // ===========================================================================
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

  dir_e     [LINES-1:0]        dir_q;
  other_e   [LINES-1:0]        others_q;
  sig_t     [LINES-1:0]        mem_q;
  sig_t     [LINES-1:0]        latest_q;   // value every copy must hold
  logic     [LINES-1:0]        open_q;     // another core's transaction waits for our response
  logic     [LINES-1:0]        unique_q;   // ... and wants ownership
  request_t [MSHR_ENTRIES-1:0] request_q;
  logic     [VICTIMS-1:0]      wback_q;    // WriteBack or Evict taken, WbAck owed
  logic     [SNOOP_ID_BITS-1:0] snoop_id_q;
  logic                        snp_valid_q;
  l2_snp_t                     snp_q;
  l2_rsp_t                     rsp_first_q;
  logic     [LINES-1:0]        held_q;     // line in the cache last cycle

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

  assign beat_request = request_q[beat_id_i[ID_W-1:0]];
  assign beat_line    = beat_request.line;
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
               wback_q[wback_id_i];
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
    l2_gnt_valid     = beat_ok;
    l2_gnt           = '0;
    l2_gnt.op        = GNT_DATA;
    l2_gnt.id        = TXN_ID_BITS'(beat_id_i);
    l2_gnt.state     = beat_request.step == GRANT_BEAT ? beat_request.state : beat_state_i;
    l2_gnt.error     = beat_request.step == GRANT_BEAT ? beat_request.error : beat_error_i;
    l2_gnt.beat      = beat_request.step == GRANT_BEAT;
    l2_gnt.last      = beat_request.step == GRANT_BEAT;
    l2_gnt.data[SIG-1:0] = mem_q[beat_line][beat_request.step == GRANT_BEAT];
    l2_ack_in_valid  = grant_ok || wback_ok;
    l2_ack_in        = '0;
    l2_ack_in.op     = grant_ok ? ACK_GRANT : ACK_WB_ACK;
    l2_ack_in.id     = grant_ok ? TXN_ID_BITS'(grant_id_i) : wback_id_i;
    l2_ack_in.error  = grant_ok && grant_error_i;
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
          way_data_q[s][w]  <= init_data_i[s][w];
        end
      end
      for (int unsigned k = 0; k < LINES; k++) begin
        dir_q[k]    <= DIR_I;
        others_q[k] <= other_e'(init_others_i[k]);
        mem_q[k]    <= init_mem_i[k];
        latest_q[k] <= init_mem_i[k];
      end
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (init_valid_i[s][w] && init_state_i[s][w] != MESI_I) begin
            dir_q[{init_tag_i[s][w], 1'b0, 1'(s)}] <=
                init_state_i[s][w] == MESI_S ? DIR_S : DIR_OWNER;
            latest_q[{init_tag_i[s][w], 1'b0, 1'(s)}] <= init_data_i[s][w];
          end
        end
      end
      stage_b_q    <= '0;
      stage_c_q    <= '0;
      rsp_q        <= '0;
      open_q       <= '0;
      unique_q     <= '0;
      request_q    <= '0;
      wback_q      <= '0;
      snoop_id_q   <= '0;
      snp_valid_q  <= 1'b0;
      snp_q        <= '0;
      rsp_first_q  <= '0;
      held_q       <= '1;  // no load was in S2 during reset
      own_busy_q   <= '0;
      own_hold_q   <= 1'b0;
      own_last_q   <= '0;
    end else begin
      // ---- coherence pipe ----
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

      // ---- fill beats straight into the reserved way ----
      if (fill.valid) begin
        way_data_q[fill.set[0]][fill.way][fill.beat] <= fill.data[SIG-1:0];
      end

      // ---- stores ----
      if (store_ok) begin
        way_state_q[store_set_i][store_way_i]               <= MESI_M;
        way_data_q[store_set_i][store_way_i][store_beat_i]  <= store_data_i;
        latest_q[way_line_q[store_set_i][store_way_i]][store_beat_i] <= store_data_i;
      end

      // ---- loads see the cache one cycle late ----
      for (int unsigned k = 0; k < LINES; k++) begin
        held_q[k] <= 1'b0;
      end
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (way_valid[s][w]) held_q[way_line_q[s][w]] <= 1'b1;
        end
      end

      // ---- store-buffer requests held until taken, one per entry ----
      own_hold_q <= own_req.valid && !own_req_ready;
      own_last_q <= own_req;
      if (own_req.valid && own_req_ready) begin
        own_busy_q[own_req.entry[$clog2(SB_ENTRIES)-1:0]] <= 1'b1;
      end
      if (own_rsp.valid && int'(own_rsp.entry) < SB_ENTRIES) begin
        own_busy_q[own_rsp.entry[$clog2(SB_ENTRIES)-1:0]] <= 1'b0;
      end

      // ---- REQ ----
      if (l2_req_valid && req_ready_i && int'(l2_req.id) < MSHR_ENTRIES) begin
        request_q[l2_req.id[ID_W-1:0]].valid <= 1'b1;
        request_q[l2_req.id[ID_W-1:0]].op    <= l2_req.op;
        request_q[l2_req.id[ID_W-1:0]].line  <= id_of(l2_req.addr[PA_BITS-1:LINE_OFF_BITS]);
        request_q[l2_req.id[ID_W-1:0]].step  <= GRANT_WAIT;
      end

      // ---- grants ----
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
        wback_q[wback_id_i] <= 1'b0;
      end

      // ---- other cores ----
      if (other_ok) begin
        if (other_snoop) begin
          snp_valid_q              <= 1'b1;
          snp_q.op                 <= other_unique_i ? SNP_INVALIDATE : SNP_SHARED;
          snp_q.snoop_id           <= snoop_id_q;
          snp_q.line               <= line_of(other_line_i);
          snoop_id_q               <= snoop_id_q + 1'b1;
          open_q[other_line_i]     <= 1'b1;
          unique_q[other_line_i]   <= other_unique_i;
        end else begin
          others_q[other_line_i] <= other_unique_i ? OTHER_OWNER : OTHER_SHARED;
        end
      end
      if (snp_valid_q && l2_snp_ready) begin
        snp_valid_q <= 1'b0;
      end
      if (other_write_i && others_q[other_write_line_i] == OTHER_OWNER &&
          !open_q[other_write_line_i] &&
          !(beat_ok && beat_request.step == GRANT_WAIT && beat_line == other_write_line_i)) begin
        mem_q[other_write_line_i]    <= other_write_data_i;
        latest_q[other_write_line_i] <= other_write_data_i;
      end

      // ---- RSP, taken as whole messages ----
      if (l2_rsp_valid && rsp_ready_i) begin
        line_id_t line;
        line = id_of(l2_rsp.line);
        if (!l2_rsp.last) begin
          rsp_first_q <= l2_rsp;
        end else begin
          if (l2_rsp.has_data) begin
            mem_q[line] <= {l2_rsp.data[SIG-1:0], rsp_first_q.data[SIG-1:0]};
          end
          case (l2_rsp.op)
            RSP_SNOOP: begin
              dir_q[line]    <= l2_rsp.shared ? DIR_S : DIR_I;
              others_q[line] <= unique_q[line] ? OTHER_OWNER : OTHER_SHARED;
              open_q[line]   <= 1'b0;
            end
            default: begin
              dir_q[line] <= DIR_I;
              if (int'(l2_rsp.id) < VICTIMS) begin
                wback_q[l2_rsp.id[$clog2(VICTIMS)-1:0]] <= 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // ===========================================================================
  // Environment rules
  // ===========================================================================
  always_comb begin
    if (!rst_n) begin
      // Starting contents: one copy per line, the set of the line, and a copy
      // that is not M holds memory's value
      for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
        for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
          if (init_valid_i[s][w]) begin
            assume (init_state_i[s][w] != MESI_I);
            if (init_state_i[s][w] != MESI_M) begin
              assume (init_data_i[s][w] == init_mem_i[{init_tag_i[s][w], 1'b0, 1'(s)}]);
            end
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

`ifdef FV_PREFIX
  // ===========================================================================
  // Constrained start
  // ===========================================================================
  // A fixed run of PREFIX_STEPS cycles from reset leaves a dirty victim in the
  // WBB and an Upgrade on its way to the home, and every input is free after
  // it. Set 0 holds line 0 in M and line 4 in E, set 1 holds line 1 in S.
  // Another core reads line 4, and its snoop response waits on RSP, which is
  // held off, so that the WriteBack of line 0, evicted by a load miss to line
  // 2, stays in the WBB. A store-buffer entry asks for line 1. The checks run
  // in every cycle, the prefix included.
  localparam int unsigned PREFIX_STEPS = 16;

  logic [4:0] prefix_q;
  logic       in_prefix;

  assign in_prefix = 32'(prefix_q) < PREFIX_STEPS;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      prefix_q <= '0;
    end else if (in_prefix) begin
      prefix_q <= prefix_q + 1'b1;
    end
  end

  always_comb begin
    if (!rst_n) begin
      assume (init_valid_i == 4'b0111);
      assume (init_tag_i[0][0] == 1'b0 && init_state_i[0][0] == MESI_M);
      assume (init_tag_i[0][1] == 1'b1 && init_state_i[0][1] == MESI_E);
      assume (init_tag_i[1][0] == 1'b0 && init_state_i[1][0] == MESI_S);
      assume (init_others_i[1] == OTHER_SHARED);
    end else if (in_prefix) begin
      assume (miss_valid_i == (prefix_q == 5'd1) && miss_line_i == 3'd2 && miss_lq_i == '0);
      assume (own_valid_i == (prefix_q == 5'd0) && own_line_i == 3'd1 && own_entry_i == '0 &&
              own_head_i);
      assume (!lock_i && victim_way_i == '0 && !store_valid_i);
      assume (req_ready_i && !rsp_ready_i);
      assume (!beat_valid_i && !grant_valid_i && !wback_valid_i);
      assume (other_valid_i == (prefix_q == 5'd0) && other_line_i == 3'd4 && !other_unique_i &&
              !other_write_i);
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

  logic data_right;
  logic owned_once;
  logic copies_single;
  logic rsp_right;
  logic req_right;
  logic fill_right;

  always_comb begin
    data_right    = 1'b1;
    owned_once    = 1'b1;
    copies_single = 1'b1;
    for (int unsigned s = 0; s < DCACHE_SETS; s++) begin
      for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
        if (way_valid[s][w]) begin
          // Every copy holds the latest value of its line
          if (way_data_q[s][w] != latest_q[way_line_q[s][w]]) data_right = 1'b0;
          // E or M only while the home lists this core as owner, S while it
          // lists it at all
          if (way_state_q[s][w] != MESI_S && dir_q[way_line_q[s][w]] != DIR_OWNER) owned_once = 1'b0;
          if (dir_q[way_line_q[s][w]] == DIR_I) owned_once = 1'b0;
          for (int unsigned v = 0; v < DCACHE_WAYS; v++) begin
            if (v != w && way_valid[s][v] && way_line_q[s][v] == way_line_q[s][w]) begin
              copies_single = 1'b0;
            end
          end
        end
      end
    end

    // Data and final state seen by the home: data is the latest value, a
    // snoop for ownership leaves no copy, and once a snoop is answered the
    // home holds the latest value
    rsp_right = 1'b1;
    if (l2_rsp_valid && rsp_ready_i) begin
      if (l2_rsp.has_data && l2_rsp.data[SIG-1:0] != latest_q[id_of(l2_rsp.line)][l2_rsp.beat]) begin
        rsp_right = 1'b0;
      end
      if (l2_rsp.op == RSP_SNOOP && unique_q[id_of(l2_rsp.line)] && l2_rsp.shared) begin
        rsp_right = 1'b0;
      end
      if (l2_rsp.op == RSP_SNOOP && !open_q[id_of(l2_rsp.line)]) begin
        rsp_right = 1'b0;
      end
      if (l2_rsp.op == RSP_SNOOP && l2_rsp.last && !l2_rsp.has_data &&
          mem_q[id_of(l2_rsp.line)] != latest_q[id_of(l2_rsp.line)]) begin
        rsp_right = 1'b0;
      end
    end

    // No request for a line held in E or M, none but an Upgrade for a line in S
    req_right = 1'b1;
    if (l2_req_valid && req_ready_i) begin
      if (((l2_req.addr[PA_BITS-1:LINE_OFF_BITS] & ~LINE_MASK) != '0) ||
          int'(l2_req.id) >= MSHR_ENTRIES) begin
        req_right = 1'b0;
      end
      for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
        if (way_valid[l2_req.addr[LINE_OFF_BITS]][w] &&
            way_line_q[l2_req.addr[LINE_OFF_BITS]][w] == id_of(l2_req.addr[PA_BITS-1:LINE_OFF_BITS]) &&
            (way_state_q[l2_req.addr[LINE_OFF_BITS]][w] != MESI_S || l2_req.op != REQ_UPGRADE)) begin
          req_right = 1'b0;
        end
      end
    end

    // A grant beat never writes a way whose line is valid
    fill_right = !(fill.valid && way_valid[fill.set[0]][fill.way]);
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_snoop_answer : assert (!snoop_wrong);
      a_waiting_leaves_one : assert (waiting_room);
      a_victim_answer : assert (!victim_wrong);
      a_owned_once_ports : assert (!owned_twice);
      a_tracked : assert (!lost_track);
      a_copy_data : assert (data_right);
      a_owned_once : assert (owned_once);
      a_one_copy : assert (copies_single);
      a_home_data : assert (rsp_right);
      a_request_rules : assert (req_right);
      a_fill_free_way : assert (fill_right);
    end
  end

`ifdef FV_COVER
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_victim_sent : cover (cover_victim_sent);
      c_cache_data : cover (cover_cache_data);
      c_early_beat : cover (cover_early_beat);
      c_grant_error : cover (beat_ok && beat_error_i && beat_request.step == GRANT_WAIT);
      c_in_flight : cover (cover_in_flight);
      c_victim_refused : cover (stage_b_q.valid && stage_b_q.op == COH_VICTIM &&
                                !stage_b_q.granted && waiting_full);
      c_probe_refused : cover (stage_b_q.valid && stage_b_q.op == COH_PROBE && perform.retry);
    end
  end
`endif

  // Races that need more cycles than a proof from reset holds, reached from
  // the constrained start
`ifdef FV_COVER_PREFIX
  logic prefix_upgrade;
  logic prefix_victim;

  always_comb begin
    prefix_upgrade = 1'b0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      prefix_upgrade |= request_q[i].valid && request_q[i].op == REQ_UPGRADE &&
                        request_q[i].step == GRANT_WAIT;
    end
    prefix_victim = 1'b0;
    for (int unsigned k = 0; k < WBB_ENTRIES; k++) begin
      prefix_victim |= u_mshr.u_wbb.entry_q[k].full;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_prefix_done : cover (!in_prefix && prefix_upgrade && prefix_victim);
      c_victim_data : cover (cover_victim_data);
      c_upgrade_lost : cover (beat_ok && beat_request.op == REQ_UPGRADE);
    end
  end
`endif

endmodule
