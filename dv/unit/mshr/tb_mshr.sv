// =============================================================================
// tb_mshr.sv : MSHR unit test with L2 home and cache models
// =============================================================================

module tb_mshr;
  import tnl_pkg::*;

  parameter int unsigned MSHR_ENTRIES = 16;
  parameter int unsigned WBB_ENTRIES = 4;
  parameter int unsigned LOAD_PIPES = 2;
  parameter int unsigned DCACHE_WAYS = 4;
  parameter int unsigned LATENCY = 40;  // L2 latency, the maximum in random mode
  parameter int unsigned STREAM = 0;  // 1: streaming fill-rate measurement
  parameter int unsigned CYCLES = 30000;
  parameter int unsigned DCACHE_SETS = 64;  // below 64 only for the proof configuration
  parameter int unsigned QUEUE_ENTRIES = DEF_MISS_QUEUE_ENTRIES;

  localparam int unsigned SB_ENTRIES = 16;
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  localparam int unsigned USED_SETS = 4;
  localparam int unsigned USED_TAGS = 6;
  localparam int unsigned WATCHDOG = 4000;
  localparam int unsigned DRAIN = 6000;
  localparam int unsigned HOME_I = 0;
  localparam int unsigned HOME_S = 1;
  localparam int unsigned HOME_OWNER = 2;
  localparam int unsigned TB_LQ = 64;  // LQ entries of the load model
  localparam int unsigned EARLY_SLOTS = (MSHR_ENTRIES < 5) ? MSHR_ENTRIES : 5;
  localparam int unsigned ACK_BOUND = 200;  // last beat to GrantAck, waiting_bound case

  typedef logic [LINE_ADDR_BITS-1:0] line_t;
  typedef logic [LINE_BITS-1:0] data_t;

  function automatic int unsigned set_of(logic [LINE_ADDR_BITS-1:0] line);
    return int'(line) % DCACHE_SETS;
  endfunction

  // ===========================================================================
  // Clock, reset, DUT
  // ===========================================================================
  logic                         clk;
  logic                         rst_n;

  miss_req_t   [LOAD_PIPES-1:0] miss_req;
  miss_rsp_t   [LOAD_PIPES-1:0] miss_rsp;
  miss_grant_t                  grant;
  logic                         flush;
  logic        [     TB_LQ-1:0] lq_kill;
  own_req_t                     own_req;
  logic                         own_req_ready;
  own_rsp_t                     own_rsp;
  logic                         sb_head_ready;
  mshr_wake_t                   wake;
  logic                         release_pulse;
  coh_req_t                     coh_req;
  logic                         coh_ready;
  coh_rsp_t                     coh_rsp;
  dc_fill_t                     fill;
  logic                         req_valid;
  logic                         req_ready;
  l2_req_t                      req;
  logic                         rsp_valid;
  logic                         rsp_ready;
  l2_rsp_t                      rsp;
  logic                         snp_valid;
  logic                         snp_ready;
  l2_snp_t                      snp;
  logic                         gnt_valid;
  logic                         gnt_ready;
  l2_gnt_t                      gnt;
  logic                         ack_out_valid;
  l2_ack_out_t                  ack_out;
  logic                         ack_in_valid;
  l2_ack_in_t                   ack_in;
  bus_error_t                   bus_error;
  own_drop_t                    own_drop;
  io_req_t                      io_req;
  logic                         io_req_ready;
  io_rsp_t                      io_rsp;

  tnl_mshr #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .WBB_ENTRIES (WBB_ENTRIES),
      .LOAD_PIPES  (LOAD_PIPES),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .SB_ENTRIES  (SB_ENTRIES),
      .LQ_ENTRIES  (TB_LQ),
      .QUEUE_ENTRIES(QUEUE_ENTRIES)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .miss_req_i        (miss_req),
      .miss_rsp_o        (miss_rsp),
      .miss_grant_o      (grant),
      .flush_i           (flush),
      .lq_kill_i         (lq_kill),
      .own_req_i         (own_req),
      .own_req_ready_o   (own_req_ready),
      .own_rsp_o         (own_rsp),
      .wake_o            (wake),
      .release_o         (release_pulse),
      .coh_req_o         (coh_req),
      .coh_ready_i       (coh_ready),
      .coh_rsp_i         (coh_rsp),
      .fill_o            (fill),
      .l2_req_valid_o    (req_valid),
      .l2_req_ready_i    (req_ready),
      .l2_req_o          (req),
      .l2_rsp_valid_o    (rsp_valid),
      .l2_rsp_ready_i    (rsp_ready),
      .l2_rsp_o          (rsp),
      .l2_ack_out_valid_o(ack_out_valid),
      .l2_ack_out_o      (ack_out),
      .l2_snp_valid_i    (snp_valid),
      .l2_snp_ready_o    (snp_ready),
      .l2_snp_i          (snp),
      .l2_gnt_valid_i    (gnt_valid),
      .l2_gnt_ready_o    (gnt_ready),
      .l2_gnt_i          (gnt),
      .l2_ack_in_valid_i (ack_in_valid),
      .l2_ack_in_i       (ack_in),
      .io_req_i          (io_req),
      .io_req_ready_o    (io_req_ready),
      .io_rsp_o          (io_rsp),
      .bus_error_o       (bus_error),
      .own_drop_o        (own_drop)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Test state
  // ===========================================================================
  int unsigned cycle;
  int unsigned errors;
  int unsigned seed;
  logic        stimulus_on;

  function automatic void fail(string message);
    errors++;
    if (errors <= 10) begin
      $display("[%0d] ERROR: %s", cycle, message);
    end
  endfunction

  function automatic data_t random_line_data();
    data_t value;
    for (int unsigned k = 0; k < LINE_BITS / 32; k++) begin
      value[k*32+:32] = $urandom;
    end
    return value;
  endfunction

  function automatic int unsigned chance(int unsigned percent);
    return int'(($urandom % 100) < percent);
  endfunction

  function automatic line_t pool_line();
    line_t line;
    line      = '0;
    line[5:0] = 6'($urandom % USED_SETS);
    line[8:6] = 3'($urandom % USED_TAGS);
    line[20]  = 1'b1;
    return line;
  endfunction

  // ===========================================================================
  // Reference memory and L2 home
  // ===========================================================================
  data_t       reference[line_t];
  data_t       memory   [line_t];
  int unsigned home_us  [line_t];  // HOME_I, HOME_S or HOME_OWNER
  int unsigned others   [line_t];  // 0 none, 1 shared, 2 owned
  int unsigned line_busy[line_t];  // 0 free, 1 grant not acknowledged, 2 snooping us

  function automatic data_t ref_of(line_t line);
    if (!reference.exists(line)) begin
      reference[line] = {16{32'h0}} | {line, 26'h0};
      memory[line]    = reference[line];
      home_us[line]   = HOME_I;
      others[line]    = 0;
      line_busy[line] = 0;
    end
    return reference[line];
  endfunction

  typedef struct {
    l2_req_op_e  op;
    int unsigned id;
    line_t       line;
    int unsigned due;
  } home_req_t;

  typedef struct {l2_gnt_t msg;} gnt_msg_t;

  typedef struct {
    int unsigned id;
    int unsigned due;
  } wback_t;

  typedef struct {
    logic       write;
    line_t      line;
    logic [7:0] snoop_id;
    logic       open;
  } other_txn_t;

  home_req_t home_reqs[$];
  l2_gnt_t gnt_queue[$];
  l2_ack_in_t ack_queue[$];
  wback_t wbacks[$];
  l2_snp_t snp_queue[$];
  other_txn_t other_txn[256];
  logic [7:0] next_snoop_id;
  int unsigned grant_pending_id[line_t];
  line_t granted_line[int unsigned];
  logic grant_error[int unsigned];
  logic refused_upgrade[int unsigned];  // Grant with error, the S copy stays
  int unsigned bus_errors_expected[line_t];
  logic withheld[line_t];  // REQs the home leaves unanswered
  int unsigned last_beat_of[line_t];

  // Interface rules on IDs and lines, tracked from the messages
  logic guarded[line_t];  // victim line until its WbAck
  line_t victim_of_id[int unsigned];  // victim ID of a WriteBack or Evict until its WbAck
  logic ack_owed[int unsigned];  // grant given, GrantAck not seen

  // Uncached accesses: the one in flight and what the home answered
  typedef struct {
    io_req_t     req;
    int unsigned due;
    logic        sent;
    logic        answered;
    logic        error;
    logic [63:0] data;
  } io_txn_t;

  io_txn_t io_txn;
  logic io_open;
  logic [PA_BITS-1:0] io_errors_expected[$];
  int unsigned io_reads;
  int unsigned io_writes;
  int unsigned io_errors;

  // RSP message assembly
  l2_rsp_t rsp_first;
  logic rsp_have_first;

  // ===========================================================================
  // Cache model (coherence side)
  // ===========================================================================
  line_t cache_line[DCACHE_SETS][DCACHE_WAYS];
  mesi_e cache_st[DCACHE_SETS][DCACHE_WAYS];
  data_t cache_data[DCACHE_SETS][DCACHE_WAYS];
  int unsigned cache_lock[DCACHE_SETS][DCACHE_WAYS];
  coh_rsp_t coh_pipe[2];
  int unsigned coh_pipe_set[2];
  logic coh_pipe_lookup[2];
  coh_rsp_t coh_response;
  int unsigned coh_response_set;
  logic coh_response_lookup;
  int unsigned rsp_set_q;  // set and kind of the response on coh_rsp
  logic rsp_lookup_q;

  // Store-buffer view: kept ways per set and a ready head
  logic [DCACHE_WAYS-1:0] keep_mask[DCACHE_SETS];
  logic sb_directed;  // a directed case drives the head and keeps
  logic head_held;
  int unsigned head_phase_end;

  // Ways reserved by each MSHR ID and its answer, from the coherence
  // responses, REQ, GNT, ACK in and GrantAck alone
  typedef struct {
    logic        reserved;
    int unsigned set;
    int unsigned way;
    logic        answered;
    logic        early;     // REQ sent before the way was reserved
  } resv_t;

  resv_t resv[MSHR_ENTRIES];
  resv_t resv_snap[MSHR_ENTRIES];  // as the MSHR saw it when loading coh_req
  logic coh_load_seen;
  int unsigned early_max;

  // Probes and victim choices of MSHRs in flight per set, and the cycle the
  // last answer was driven
  int unsigned set_inflight[DCACHE_SETS];
  int          set_answered_at[DCACHE_SETS];

  int unsigned cover_victim_full;
  int unsigned cover_probe_full;
  int unsigned cover_cornered;
  int unsigned cover_head_refused;
  int unsigned cover_granted_choice;

  // Coherence tag port accesses per fill, by MSHR ID
  int unsigned port_uses[int unsigned];
  int unsigned port_extra[int unsigned];  // probes and retried operations
  line_t port_line[int unsigned];
  int unsigned port_fills;
  longint unsigned port_total;
  int unsigned port_max;

  // Tags of a set as the coherence copy holds them now
  function automatic logic [MAX_WAYS-1:0][TAG_BITS-1:0] set_row(int unsigned set);
    logic [MAX_WAYS-1:0][TAG_BITS-1:0] row;
    row = '0;
    for (int w = 0; w < DCACHE_WAYS; w++) row[w] = cache_line[set][w][LINE_ADDR_BITS-1:SET_BITS];
    return row;
  endfunction
  line_t last_victim;

  // Ways of a set reserved by requests with no answer, the requester's own
  // left out (requester -1 leaves none out)
  function automatic logic [MAX_WAYS-1:0] model_waiting(int unsigned set, int requester,
                                                        logic from_snap);
    logic [MAX_WAYS-1:0] mask;
    resv_t               entry;
    mask = '0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      entry = from_snap ? resv_snap[i] : resv[i];
      if (i != requester && entry.reserved && !entry.answered && entry.set == set) begin
        mask[entry.way] = 1'b1;
      end
    end
    return mask;
  endfunction

  function automatic logic [DCACHE_WAYS-1:0] waiting_ways(int unsigned set, int requester);
    logic [MAX_WAYS-1:0] mask;
    mask = model_waiting(set, requester, 1'b0);
    return mask[DCACHE_WAYS-1:0];
  endfunction

  function automatic int unsigned early_count();
    int unsigned count;
    count = 0;
    for (int i = 0; i < MSHR_ENTRIES; i++) if (resv[i].early) count++;
    return count;
  endfunction

  function automatic int find_way(line_t line);
    int unsigned set;
    set = set_of(line);
    for (int w = 0; w < DCACHE_WAYS; w++) begin
      if (cache_st[set][w] != MESI_I && cache_line[set][w] == line) begin
        return w;
      end
    end
    return -1;
  endfunction

  function automatic coh_rsp_t coh_execute(coh_req_t op, logic lookup);
    coh_rsp_t               result;
    int unsigned            set;
    int                     way;
    int unsigned            candidates[$];
    logic [DCACHE_WAYS-1:0] waiting;
    logic [DCACHE_WAYS-1:0] allowed;
    logic [DCACHE_WAYS-1:0] valid;
    logic [DCACHE_WAYS-1:0] pick;
    logic                   granted;
    logic                   cornered;
    set          = set_of(op.line);
    result       = '0;
    result.valid = 1'b1;
    result.op    = op.op;
    result.id    = op.id;
    way          = find_way(op.line);
    waiting      = '0;
    granted      = 1'b0;
    if (!lookup && int'(op.id) < MSHR_ENTRIES) begin
      waiting = waiting_ways(set, int'(op.id));
      granted = resv[int'(op.id)].answered;
    end
    case (op.op)
      // A line in S would be reserved for its Upgrade
      COH_PROBE: begin
        result.hit   = (way >= 0);
        result.way   = (way >= 0) ? WAY_BITS'(way) : '0;
        result.state = (way >= 0) ? cache_st[set][way] : MESI_I;
        if (!lookup && way >= 0 && cache_st[set][way] == MESI_S &&
            $countones(waiting) >= DCACHE_WAYS - 1) begin
          result.retry = 1'b1;
          cover_probe_full++;
        end
      end
      COH_SNP_SHARED, COH_SNP_INVAL: begin
        if (way >= 0 && cache_lock[set][way] != 0) begin
          result.retry = 1'b1;
        end else if (way >= 0) begin
          result.hit   = 1'b1;
          result.way   = WAY_BITS'(way);
          result.state = cache_st[set][way];
          if (cache_st[set][way] == MESI_M) begin
            result.data = cache_data[set][way];
          end
          cache_st[set][way] = (op.op == COH_SNP_SHARED) ? MESI_S : MESI_I;
        end
      end
      // Invalid ways first, then ways no store-buffer entry keeps. A granted
      // request whose set is all kept or waiting takes a kept way, unless the
      // head holds its line and drains without help.
      COH_VICTIM: begin
        if (way >= 0) begin
          fail($sformatf("victim choice for line %h that is present", op.line));
        end
        for (int w = DCACHE_WAYS; w < MAX_WAYS; w++) begin
          if (!op.exclude[w]) begin
            fail("victim exclude leaves a way that does not exist");
          end
        end
        if (granted) cover_granted_choice++;
        for (int w = 0; w < DCACHE_WAYS; w++) begin
          allowed[w] = !op.exclude[w] && cache_lock[set][w] == 0;
          valid[w]   = cache_st[set][w] != MESI_I;
        end
        cornered = granted && ((keep_mask[set] | waiting) == '1);
        if (!granted && $countones(waiting) >= DCACHE_WAYS - 1) begin
          pick = '0;
          cover_victim_full++;
        end else if ((allowed & ~keep_mask[set] & ~valid) != '0) begin
          pick = allowed & ~keep_mask[set] & ~valid;
        end else if ((allowed & ~keep_mask[set]) != '0) begin
          pick = allowed & ~keep_mask[set];
        end else if (cornered && !sb_head_ready) begin
          pick = allowed;
        end else begin
          pick = '0;
          if (cornered) cover_head_refused++;
        end
        for (int w = 0; w < DCACHE_WAYS; w++) begin
          if (pick[w]) candidates.push_back(w);
        end
        if (candidates.size() == 0) begin
          result.retry = 1'b1;
        end else begin
          way          = int'(candidates[$urandom%candidates.size()]);
          result.hit   = 1'b0;
          result.way   = WAY_BITS'(way);
          result.state = cache_st[set][way];
          result.tag   = cache_line[set][way][LINE_ADDR_BITS-1:6];
          if (keep_mask[set][way]) begin
            keep_mask[set][way] = 1'b0;
            cover_cornered++;
          end
          if (cache_st[set][way] == MESI_M) begin
            result.data = cache_data[set][way];
            last_victim = cache_line[set][way];
          end
          if (cache_st[set][way] != MESI_I) begin
            line_t victim;
            victim = cache_line[set][way];
            if (guarded.exists(victim)) begin
              fail($sformatf("line %h evicted again before its WbAck", victim));
            end
            guarded[victim] = 1'b1;
          end
          cache_st[set][way] = MESI_I;
        end
      end
      COH_INSTALL: begin
        for (int w = 0; w < DCACHE_WAYS; w++) begin
          if (w != int'(op.way) && op.row[w] != cache_line[set][w][LINE_ADDR_BITS-1:SET_BITS]) begin
            fail($sformatf("install of %h carries a stale tag for way %0d", op.line, w));
          end
        end
        if (cache_st[set][op.way] != MESI_I) begin
          fail($sformatf("install of %h into a valid way %0d", op.line, op.way));
        end
        if (way >= 0) begin
          fail($sformatf("install of %h that is already present", op.line));
        end
        cache_line[set][op.way] = op.line;
        cache_st[set][op.way]   = op.state;
        if (cache_data[set][op.way] != ref_of(op.line)) begin
          fail($sformatf("installed data of %h differs from the reference", op.line));
        end
      end
      COH_SET_STATE: begin
        if (way != int'(op.way) || cache_st[set][op.way] != MESI_S) begin
          fail($sformatf("set state of %h not held in S in way %0d", op.line, op.way));
        end else begin
          cache_st[set][op.way] = op.state;
        end
      end
      default: fail("unknown coherence operation");
    endcase
    return result;
  endfunction

  // ===========================================================================
  // Load and store-buffer models
  // ===========================================================================
  // A load waits on an MSHR ID, or on a miss queue entry until the entry
  // is announced with its MSHR
  typedef struct {
    line_t       line;
    int unsigned id;
    int unsigned since;
    lq_tag_t     lq;
    logic        queued;
    logic        dying;    // flushed in this cycle
    logic        was_queued;
  } waiter_t;

  waiter_t     waiters          [         $];
  line_t       pipe_line        [LOAD_PIPES];
  logic        pipe_pending     [LOAD_PIPES];
  logic        pipe_full        [LOAD_PIPES];
  int unsigned pipe_since       [LOAD_PIPES];
  int unsigned pipe_ready       [LOAD_PIPES];
  line_t       stream_next;
  lq_tag_t     pipe_lq          [LOAD_PIPES];

  // Loads take LQ entries in program order and free them out of order
  logic        lq_live          [TB_LQ];
  lq_tag_t     lq_tail;
  int unsigned flushes;
  logic        flush_asked;  // directed flush from flush_from on, next cycle
  lq_tag_t     flush_from;
  int unsigned loads_flushed;
  int unsigned grants_seen;
  int unsigned queued_loads;

  function automatic logic lq_take(output lq_tag_t tag);
    if (lq_live[lq_tail.idx[5:0]]) return 1'b0;
    tag                       = lq_tail;
    lq_live[lq_tail.idx[5:0]] = 1'b1;
    if (lq_tail.idx == LQ_IDX_BITS'(TB_LQ - 1)) begin
      lq_tail.idx  = '0;
      lq_tail.wrap = !lq_tail.wrap;
    end else begin
      lq_tail.idx = lq_tail.idx + 1'b1;
    end
    return 1'b1;
  endfunction

  function automatic void lq_free(lq_tag_t tag);
    if (!lq_live[tag.idx[5:0]]) fail($sformatf("LQ entry %0d freed twice", tag.idx));
    lq_live[tag.idx[5:0]] = 1'b0;
  endfunction

  logic        sb_busy          [SB_ENTRIES];
  line_t       sb_line          [SB_ENTRIES];
  int unsigned sb_since         [SB_ENTRIES];
  int unsigned sb_taken         [SB_ENTRIES];  // cycle the request was taken

  int unsigned loads_sent;
  int unsigned loads_woken;
  int unsigned stores_done;
  int unsigned own_errors;
  int unsigned snoops_sent;
  int unsigned snoop_data;
  int unsigned fills;
  int unsigned fills_window;
  int unsigned writebacks;
  int unsigned evicts;
  int unsigned error_grants;
  int unsigned refused_upgrades;
  int unsigned upgrades;
  int unsigned grants_nodata;

  function automatic logic sb_any_busy();
    for (int s = 0; s < SB_ENTRIES; s++) begin
      if (sb_busy[s]) return 1'b1;
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Victim IDs and test knobs
  // ===========================================================================
  int unsigned wbacks_done;
  int unsigned ack_then_rsp;
  int unsigned ack_cycle[line_t];
  int unsigned rsp_ready_pct;  // RSP accepted in this share of cycles
  int unsigned grant_latency;  // the home answers a REQ within this many cycles
  int unsigned wback_extra;  // WbAck held this much longer than LATENCY
  logic        fixed_latency;  // every grant LATENCY cycles after its REQ
  line_t       req_log[$];  // lines of cacheable REQs in the order taken

  // MSHR reuse, per ID: REQ, first and last GrantData beat, GrantAck, next REQ
  int unsigned req_at[int unsigned];
  int unsigned first_beat_at[int unsigned];
  int unsigned last_beat_at[int unsigned];
  int unsigned ack_at[int unsigned];
  longint unsigned reuse_sum[4];
  int unsigned reuse_count[4];
  int unsigned free_max;

  function automatic void reuse_add(int unsigned part, int unsigned cycles);
    if (cycle >= 2000 && cycle < 12000) begin
      reuse_sum[part] += cycles;
      reuse_count[part]++;
    end
  endfunction

  function automatic void victim_sent(l2_rsp_t message);
    if (victim_of_id.exists(int'(message.id))) begin
      fail($sformatf("victim ID %0d reused by %h before its WbAck", message.id, message.line));
    end
    if (!guarded.exists(message.line)) begin
      fail($sformatf("%s of %h, which was not evicted", message.op.name(), message.line));
    end
    victim_of_id[int'(message.id)] = message.line;
    if (ack_cycle.exists(message.line) && cycle <= ack_cycle[message.line] + 16) ack_then_rsp++;
  endfunction

  function automatic int unsigned wback_due();
    if (STREAM != 0) return cycle + LATENCY;
    return cycle + wback_extra + ($urandom % LATENCY);
  endfunction

  // A probe or victim choice as the MSHRs loaded it, one cycle before it is
  // seen here, from the reservations and inputs of that cycle
  function automatic void check_loaded(coh_req_t op);
    int unsigned         id;
    logic [MAX_WAYS-1:0] expected;
    id = int'(op.id);
    if (id >= MSHR_ENTRIES) begin
      fail($sformatf("%s of %h from id %0d", op.op.name(), op.line, id));
      return;
    end
    expected = model_waiting(set_of(op.line), int'(id), 1'b1);
    if (op.waiting != expected) begin
      fail($sformatf("%s of %h (id %0d) marks ways %h waiting, the reservations without an answer are %h",
                     op.op.name(), op.line, id, op.waiting, expected));
    end
    if (op.op != COH_VICTIM) return;
    if (op.granted != resv_snap[id].answered) begin
      fail($sformatf("victim choice of %h (id %0d) marked granted %0d, answered %0d", op.line, id,
                     op.granted, resv_snap[id].answered));
    end
  endfunction

  // ===========================================================================
  // Cycle model
  // ===========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      cycle <= cycle + 1;

      // ---- probes and victim choices as the MSHRs loaded them ----
      if (coh_load_seen && coh_req.valid && !dut.u_coh.pre_q &&
          coh_req.op inside {COH_PROBE, COH_VICTIM}) begin
        check_loaded(coh_req);
      end
      coh_load_seen = !coh_req.valid || coh_ready;
      resv_snap     = resv;

      // ---- reservations made by the response the MSHRs took ----
      if (coh_rsp.valid && !rsp_lookup_q && !coh_rsp.retry && int'(coh_rsp.id) < MSHR_ENTRIES &&
          (coh_rsp.op == COH_VICTIM ||
           (coh_rsp.op == COH_PROBE && coh_rsp.hit && coh_rsp.state == MESI_S))) begin
        int unsigned id;
        id = int'(coh_rsp.id);
        resv[id].reserved = 1'b1;
        resv[id].set      = rsp_set_q;
        resv[id].way      = int'(coh_rsp.way);
        resv[id].early    = 1'b0;
        if (coh_rsp.op == COH_PROBE) resv[id].answered = 1'b0;
      end

      // ---- coherence port: response pipe and fills ----
      // accepted at h, answered during h + COH_LATENCY
      coh_response = coh_pipe[1];
      coh_response_lookup = coh_pipe_lookup[1];
      // Probes count as extra when they are sent, retried or not
      if (coh_response.valid && coh_response.retry && !coh_response_lookup &&
          !(coh_response.op inside {COH_SNP_SHARED, COH_SNP_INVAL, COH_PROBE})) begin
        port_extra[int'(coh_response.id)]++;
      end
      coh_response_set = coh_pipe_set[1];
      if (coh_response.valid && !coh_response_lookup &&
          coh_response.op inside {COH_PROBE, COH_VICTIM}) begin
        set_inflight[coh_response_set]--;
        set_answered_at[coh_response_set] = int'(cycle);
      end
      coh_pipe[1] = coh_pipe[0];
      coh_pipe_set[1] = coh_pipe_set[0];
      coh_pipe_lookup[1] = coh_pipe_lookup[0];
      coh_pipe[0] = '0;
      coh_pipe_lookup[0] = 1'b0;
      if (coh_req.valid && coh_ready && !dut.u_coh.pre_q &&
          !(coh_req.op inside {COH_SNP_SHARED, COH_SNP_INVAL})) begin
        int unsigned id;
        id = int'(coh_req.id);
        // a new line under this ID is a new allocation, even when the last one
        // ended without an install
        if (!port_uses.exists(id) || port_line[id] != coh_req.line) begin
          port_uses[id]  = 0;
          port_extra[id] = 0;
        end
        port_line[id] = coh_req.line;
        port_uses[id]++;
        if (coh_req.op == COH_PROBE) port_extra[id]++;
        if (coh_req.op inside {COH_INSTALL, COH_SET_STATE}) begin
          port_fills++;
          port_total += port_uses[id];
          if (port_uses[id] > port_max) port_max = port_uses[id];
          if (port_uses[id] - port_extra[id] > 2) begin
            fail($sformatf(
                 "fill of %h took %0d coherence tag port accesses",
                 coh_req.line,
                 port_uses[id] - port_extra[id]
                 ));
          end
          port_uses[id]  = 0;
          port_extra[id] = 0;
        end
      end
      coh_pipe_set[0] = set_of(coh_req.line);

      // One probe or victim choice of a set in flight, and the next taken
      // no sooner than the MSHRs can have seen the answer
      if (coh_req.valid && coh_ready) begin
        logic lookup;
        lookup = dut.u_coh.pre_q;
        if (!lookup && coh_req.op inside {COH_PROBE, COH_VICTIM}) begin
          int unsigned set;
          set = set_of(coh_req.line);
          if (set_inflight[set] != 0 || int'(cycle) < set_answered_at[set] + 3) begin
            fail($sformatf("%s of %h while another probe or victim choice of set %0d is in flight",
                           coh_req.op.name(), coh_req.line, set));
          end
          set_inflight[set]++;
        end
        coh_pipe[0] = coh_execute(coh_req, lookup);
        coh_pipe_lookup[0] = lookup;
      end
      // A probe or victim row carries every install taken up to this edge,
      // the one taken now included, as the cache forwards its tag writes
      if (coh_response.valid && coh_response.op inside {COH_PROBE, COH_VICTIM}) begin
        coh_response.row = set_row(coh_response_set);
      end
      coh_rsp      <= coh_response;
      coh_ready    <= STREAM ? 1'b1 : logic'(chance(85));
      rsp_set_q    = coh_response_set;
      rsp_lookup_q = coh_response_lookup;

      if (fill.valid) begin
        if (cache_st[fill.set][fill.way] != MESI_I) begin
          fail($sformatf("fill beat into valid way set %0d way %0d", fill.set, fill.way));
        end
        if (fill.beat) begin
          cache_data[fill.set][fill.way][LINE_BITS-1:BEAT_BITS] = fill.data;
        end else begin
          cache_data[fill.set][fill.way][BEAT_BITS-1:0] = fill.data;
        end
      end

      for (int s = 0; s < DCACHE_SETS; s++) begin
        for (int w = 0; w < DCACHE_WAYS; w++) begin
          if (cache_lock[s][w] != 0) cache_lock[s][w]--;
        end
      end

      // ---- store-buffer drain locks on owned lines ----
      if (STREAM == 0 && chance(5) != 0) begin
        int unsigned set;
        int unsigned way;
        set = ($urandom % USED_SETS) % DCACHE_SETS;
        way = $urandom % DCACHE_WAYS;
        if (cache_st[set][way] inside {MESI_E, MESI_M}) begin
          cache_lock[set][way] = 1 + $urandom % 6;
        end
      end

      // ---- wake ----
      if (wake.valid) begin
        for (int k = waiters.size() - 1; k >= 0; k--) begin
          if (!waiters[k].queued && waiters[k].id == int'(wake.id)) begin
            if (waiters[k].line != wake.line) begin
              fail($sformatf(
                   "wake id %0d for line %h, load waits on %h", wake.id, wake.line, waiters[k].line
                   ));
            end
            if (cycle < waiters[k].since + 2) begin
              fail($sformatf("wake id %0d less than 2 cycles after WAIT", wake.id));
            end
            lq_free(waiters[k].lq);
            waiters.delete(k);
            loads_woken++;
          end
        end
        if (refused_upgrade.exists(int'(wake.id)) && refused_upgrade[int'(wake.id)]) begin
          if (wake.error) fail($sformatf("error wake for id %0d after a refused Upgrade", wake.id));
        end else if (!wake.error) begin
          if (find_way(wake.line) != int'(wake.way)) begin
            fail($sformatf("wake of %h but the line is not in way %0d", wake.line, wake.way));
          end else if (cache_data[set_of(wake.line)][wake.way] != ref_of(wake.line)) begin
            fail($sformatf("woken line %h holds stale data", wake.line));
          end
          fills++;
          if (cycle >= 2000 && cycle < 12000) fills_window++;
        end else if (!grant_error.exists(int'(wake.id)) || !grant_error[int'(wake.id)]) begin
          fail($sformatf("error wake for id %0d without an error grant", wake.id));
        end

        // An error wake ends the allocation without a fill, and the ID may
        // come back at once for the same line
        if (wake.error) begin
          port_uses.delete(int'(wake.id));
          port_extra.delete(int'(wake.id));
        end
      end

      // ---- miss queue entries announced with their MSHR ----
      if (grant.valid) begin
        int unsigned moved;
        moved = 0;
        grants_seen++;
        for (int k = 0; k < waiters.size(); k++) begin
          if (waiters[k].queued && waiters[k].id == int'(grant.entry)) begin
            waiters[k].queued = 1'b0;
            waiters[k].id     = int'(grant.id);
            if (!waiters[k].dying) moved++;
          end
        end
        if (moved == 0 && !flush) begin
          fail($sformatf("queue entry %0d announced with MSHR %0d but no live load waits on it",
                         grant.entry, grant.id));
        end
      end

      // ---- loads flushed in this cycle leave ----
      for (int k = waiters.size() - 1; k >= 0; k--) begin
        if (waiters[k].dying) begin
          lq_free(waiters[k].lq);
          waiters.delete(k);
        end
      end
      flush   <= 1'b0;
      lq_kill <= '0;

      // ---- load pipes: responses, then next requests ----
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (miss_req[p].valid) begin
          case (miss_rsp[p].status)
            MISS_WAIT: begin
              waiters.push_back('{line: miss_req[p].line,
                                  id: int'(miss_rsp[p].id[MSHR_ID_BITS-1:0]),
                                  since: cycle, lq: pipe_lq[p],
                                  queued: miss_rsp[p].id[MSHR_ID_BITS], dying: 1'b0,
                                  was_queued: miss_rsp[p].id[MSHR_ID_BITS]});
              if (miss_rsp[p].id[MSHR_ID_BITS]) queued_loads++;
              pipe_pending[p] = 1'b0;
              loads_sent++;
            end
            MISS_FULL: pipe_full[p] = 1'b1;
            default:   ;
          endcase
        end
        // the LQ claims a slot at once and the replay reaches S3 three cycles later
        if (release_pulse && pipe_full[p]) begin
          pipe_full[p]  = 1'b0;
          pipe_ready[p] = cycle + 3;
        end
      end

      for (int p = 0; p < LOAD_PIPES; p++) begin
        miss_req[p] <= '0;
        if (!pipe_pending[p] && stimulus_on) begin
          if (STREAM != 0) begin
            if (lq_take(pipe_lq[p])) begin
              pipe_line[p]    = stream_next;
              stream_next     = stream_next + 1;
              pipe_pending[p] = 1'b1;
              pipe_since[p]   = cycle;
            end
          end else if (chance(30) != 0) begin
            pipe_line[p] = pool_line();
            // a load misses only when the line is absent one cycle before S3
            if (find_way(pipe_line[p]) < 0 && lq_take(pipe_lq[p])) begin
              pipe_pending[p] = 1'b1;
              pipe_since[p]   = cycle;
            end
          end
        end
        // a replayed load that now finds its line hits and leaves
        if (pipe_pending[p] && find_way(pipe_line[p]) >= 0) begin
          pipe_pending[p] = 1'b0;
          lq_free(pipe_lq[p]);
        end
        if (pipe_pending[p] && !pipe_full[p] && cycle >= pipe_ready[p]) begin
          miss_req[p].valid <= 1'b1;
          miss_req[p].line  <= pipe_line[p];
          miss_req[p].lq    <= pipe_lq[p];
        end
        if (pipe_pending[p] && cycle > pipe_since[p] + WATCHDOG) begin
          fail($sformatf("load to %h never accepted", pipe_line[p]));
          pipe_pending[p] = 1'b0;
        end
      end

      // ---- flush: every load from a random live one on, next cycle ----
      if ((STREAM == 0 && stimulus_on && chance(1) != 0) || flush_asked) begin
        lq_tag_t          from;
        logic             have;
        logic [TB_LQ-1:0] kill;
        have = 1'b0;
        from = '0;
        kill = '0;
        if (flush_asked) begin
          from        = flush_from;
          have        = 1'b1;
          flush_asked = 1'b0;
        end else begin
          foreach (waiters[k]) begin
            if (!have || chance(30) != 0) begin
              from = waiters[k].lq;
              have = 1'b1;
            end
          end
        end
        if (have) begin
          flushes++;
          foreach (waiters[k]) begin
            if (!lq_older(waiters[k].lq, from)) begin
              waiters[k].dying = 1'b1;
              kill[waiters[k].lq.idx[5:0]] = 1'b1;
              loads_flushed++;
            end
          end
          for (int p = 0; p < LOAD_PIPES; p++) begin
            if (pipe_pending[p] && !lq_older(pipe_lq[p], from)) begin
              pipe_pending[p] = 1'b0;
              pipe_full[p]    = 1'b0;
              miss_req[p]    <= '0;
              kill[pipe_lq[p].idx[5:0]] = 1'b1;
              lq_free(pipe_lq[p]);
              loads_flushed++;
            end
          end
          flush   <= 1'b1;
          lq_kill <= kill;
        end
      end

      // ---- store buffer: ownership responses and requests ----
      if (own_rsp.valid) begin
        if (!sb_busy[own_rsp.entry] || sb_line[own_rsp.entry] != own_rsp.line) begin
          fail($sformatf(
               "own_rsp for SB entry %0d line %h not requested", own_rsp.entry, own_rsp.line));
        end else if (own_rsp.error) begin
          own_errors++;
          if (!bus_errors_expected.exists(own_rsp.line)) begin
            fail($sformatf("own_rsp error for %h without an error grant", own_rsp.line));
          end
        end else begin
          int way;
          int unsigned set;
          way = find_way(own_rsp.line);
          set = set_of(own_rsp.line);
          if (way != int'(own_rsp.way) || !(cache_st[set][way] inside {MESI_E, MESI_M})) begin
            fail($sformatf(
                 "own_rsp owned for %h but the line is not M or E in way %0d",
                 own_rsp.line,
                 own_rsp.way
                 ));
          end else if (others[own_rsp.line] != 0) begin
            fail($sformatf("line %h owned here while another hart holds it", own_rsp.line));
          end else begin
            data_t value;
            int unsigned word;
            value = cache_data[set][way];
            word = $urandom % LINE_WORDS;
            value[word*64+:64] = {$urandom, $urandom};
            cache_data[set][way] = value;
            cache_st[set][way] = MESI_M;
            reference[own_rsp.line] = value;
            cache_lock[set][way] = $urandom % 8;
            stores_done++;
          end
        end
        sb_busy[own_rsp.entry] = 1'b0;
      end

      if (own_req.valid && own_req_ready) begin
        own_req <= '0;
        sb_taken[own_req.entry] = cycle;
      end else if (!own_req.valid && stimulus_on && STREAM == 0 && chance(8) != 0) begin
        int unsigned entry;
        entry = $urandom % SB_ENTRIES;
        if (!sb_busy[entry]) begin
          line_t line;
          line = pool_line();
          void'(ref_of(line));
          own_req.valid <= 1'b1;
          own_req.entry <= SB_IDX_BITS'(entry);
          own_req.line  <= line;
          own_req.head  <= !sb_any_busy();
          sb_busy[entry]  = 1'b1;
          sb_line[entry]  = line;
          sb_since[entry] = cycle;
          sb_taken[entry] = cycle + WATCHDOG;
        end
      end
      for (int s = 0; s < SB_ENTRIES; s++) begin
        if (sb_busy[s] && cycle > sb_since[s] + WATCHDOG) begin
          fail($sformatf("ownership request of SB entry %0d never answered", s));
          sb_busy[s] = 1'b0;
        end
      end

      // ---- uncached accesses ----
      if (io_rsp.valid) begin
        if (!io_open || !io_txn.answered) begin
          fail("uncached response without an access");
        end else begin
          if (io_rsp.op != io_txn.req.op || io_rsp.error != io_txn.error ||
              (io_rsp.op == IO_READ && io_rsp.data != io_txn.data)) begin
            fail($sformatf(
                 "uncached %s response at %h differs from the home's",
                 io_rsp.op.name(),
                 io_txn.req.addr
                 ));
          end
          if (io_rsp.op == IO_READ) io_reads++;
          else io_writes++;
          if (io_rsp.error) io_errors++;
          io_open = 1'b0;
        end
      end
      if (io_req.valid && io_req_ready) begin
        io_req <= '0;
      end else if (!io_open && stimulus_on && STREAM == 0 && chance(2) != 0) begin
        io_req_t request;
        request = '0;
        request.valid = 1'b1;
        request.op = io_op_e'($urandom % 2);
        request.size = mem_size_e'($urandom % 4);
        request.addr  = {4'h8, 37'($urandom), 3'h0} | PA_BITS'($urandom % 8 & ~((1 << request.size) - 1));
        request.mask = 8'(size_mask(request.size, request.addr[2:0]));
        request.data = {$urandom, $urandom};
        io_req <= request;
        io_txn  = '{req: request, due: 0, sent: 1'b0, answered: 1'b0, error: 1'b0, data: '0};
        io_open = 1'b1;
      end
      if (io_open && !io_txn.answered && cycle > io_txn.due + WATCHDOG && io_txn.sent) begin
        fail("uncached access never answered");
        io_open = 1'b0;
      end

      // ---- bus error ----
      // The store buffer's drop goes with each refused ownership pulse only
      if (bus_error.valid && io_errors_expected.size() != 0 &&
          bus_error.addr == io_errors_expected[0]) begin
        void'(io_errors_expected.pop_front());
        if (own_drop.valid) fail("store-buffer drop with an uncached write error");
      end else if (bus_error.valid) begin
        line_t line;
        line = bus_error.addr[PA_BITS-1:LINE_OFF_BITS];
        if (!own_drop.valid || own_drop.line != line) fail("refused ownership pulse without its drop");
        if (bus_error.addr[LINE_OFF_BITS-1:0] != 0 || !bus_errors_expected.exists(
                line
            ) || bus_errors_expected[line] == 0) begin
          fail($sformatf("unexpected bus error at %h", bus_error.addr));
        end else begin
          bus_errors_expected[line]--;
        end
      end
      if (own_drop.valid && !bus_error.valid) fail("store-buffer drop without a bus error");

      // ---- L2 home: REQ ----
      if (req_valid && req_ready && req.op inside {REQ_READ_NOSNOOP, REQ_WRITE_NOSNOOP}) begin
        if (int'(req.id) < MSHR_ENTRIES) fail($sformatf("uncached REQ uses MSHR id %0d", req.id));
        if (!io_open || io_txn.sent) begin
          fail("uncached REQ that was not requested");
        end else if (req.addr != io_txn.req.addr || req.size != io_txn.req.size ||
                     req.mask != io_txn.req.mask ||
                     (req.op == REQ_WRITE_NOSNOOP) != (io_txn.req.op == IO_WRITE) ||
                     (req.op == REQ_WRITE_NOSNOOP && req.data != io_txn.req.data)) begin
          fail($sformatf("uncached REQ %s at %h differs from the request", req.op.name(), req.addr
               ));
        end
        io_txn.sent = 1'b1;
        io_txn.due = cycle + 1 + ($urandom % LATENCY);
        io_txn.error = logic'(chance(10));
        io_txn.data = {$urandom, $urandom};
        io_txn.req.valid = 1'b0;
      end else if (req_valid && req_ready) begin
        line_t line;
        line = req.addr[PA_BITS-1:LINE_OFF_BITS];
        void'(ref_of(line));
        if (req.addr[LINE_OFF_BITS-1:0] != 0) fail("REQ address is not a line address");
        if (guarded.exists(line)) begin
          fail($sformatf("REQ for %h before the WbAck of its eviction", line));
        end
        if (ack_owed.exists(int'(req.id)) && ack_owed[int'(req.id)]) begin
          fail($sformatf("REQ reuses id %0d before its GrantAck", req.id));
        end
        if (ack_at.exists(int'(req.id))) reuse_add(3, cycle - ack_at[int'(req.id)]);
        req_at[int'(req.id)] = cycle;
        if (int'(req.id) < MSHR_ENTRIES && !resv[int'(req.id)].reserved) begin
          resv[int'(req.id)].early = 1'b1;
        end

        home_reqs.push_back(
            '{op: req.op, id: int'(req.id), line: req.addr[PA_BITS-1:LINE_OFF_BITS],
            due: cycle + ((STREAM != 0 || fixed_latency) ? LATENCY - 1 : ($urandom % grant_latency))});
        req_log.push_back(req.addr[PA_BITS-1:LINE_OFF_BITS]);
      end
      req_ready <= (STREAM != 0) ? 1'b1 : logic'(chance(75));

      for (int k = 0; k < home_reqs.size(); k++) begin
        if (home_reqs[k].due <= cycle && line_busy[home_reqs[k].line] == 0 &&
            !withheld.exists(home_reqs[k].line)) begin
          home_req_t hr;
          l2_gnt_t   msg;
          logic      error;
          hr    = home_reqs[k];
          // Upgrades are fewer than fills, so they are refused more often
          error = (STREAM == 0) && (chance((hr.op == REQ_UPGRADE) ? 12 : 4) != 0);
          home_reqs.delete(k);
          line_busy[hr.line]        = 1;
          grant_pending_id[hr.line] = hr.id;
          granted_line[hr.id]       = hr.line;
          grant_error[hr.id]        = error;
          refused_upgrade[hr.id]    = 1'b0;
          msg                       = '0;
          msg.id                    = TXN_ID_BITS'(hr.id);
          if (error && hr.op == REQ_UPGRADE && home_us[hr.line] == HOME_S) begin
            error_grants++;
            refused_upgrades++;
            refused_upgrade[hr.id] = 1'b1;
            if (!bus_errors_expected.exists(hr.line)) bus_errors_expected[hr.line] = 0;
            bus_errors_expected[hr.line]++;
            ack_queue.push_back('{op: ACK_GRANT, id: TXN_ID_BITS'(hr.id), error: 1'b1});
            break;
          end else if (error) begin
            error_grants++;
            msg.op    = GNT_DATA;
            msg.state = MESI_E;
            msg.error = 1'b1;
            if (hr.op != REQ_READ_SHARED) begin
              if (!bus_errors_expected.exists(hr.line)) bus_errors_expected[hr.line] = 0;
              bus_errors_expected[hr.line]++;
            end
          end else if (hr.op == REQ_UPGRADE && home_us[hr.line] == HOME_S) begin
            grants_nodata++;
            home_us[hr.line] = HOME_OWNER;
            others[hr.line]  = 0;
            ack_queue.push_back('{op: ACK_GRANT, id: TXN_ID_BITS'(hr.id), error: 1'b0});
            break;
          end else begin
            msg.op = GNT_DATA;
            if (hr.op == REQ_UPGRADE) upgrades++;
            if (home_us[hr.line] != HOME_I) begin
              fail($sformatf("REQ for %h while the home sees a copy here", hr.line));
            end
            if (hr.op == REQ_READ_SHARED) begin
              if (others[hr.line] == 0 && chance(75) != 0) begin
                msg.state        = (chance(10) != 0) ? MESI_M : MESI_E;
                home_us[hr.line] = HOME_OWNER;
              end else begin
                msg.state        = MESI_S;
                home_us[hr.line] = HOME_S;
                if (others[hr.line] == 2) others[hr.line] = 1;
              end
            end else begin
              msg.state        = (hr.op == REQ_UPGRADE || chance(50) != 0) ? MESI_M : MESI_E;
              home_us[hr.line] = HOME_OWNER;
              others[hr.line]  = 0;
            end
          end
          if (msg.op == GNT_DATA) begin
            data_t value;
            value    = error ? random_line_data() : memory[hr.line];
            msg.beat = 1'b0;
            msg.last = 1'b0;
            msg.data = value[BEAT_BITS-1:0];
            gnt_queue.push_back(msg);
            msg.beat = 1'b1;
            msg.last = 1'b1;
            msg.data = value[LINE_BITS-1:BEAT_BITS];
          end
          gnt_queue.push_back(msg);
          break;
        end
      end

      for (int k = 0; k < wbacks.size(); k++) begin
        if (wbacks[k].due <= cycle) begin
          ack_queue.push_back('{op: ACK_WB_ACK, id: TXN_ID_BITS'(wbacks[k].id), error: 1'b0});
          wbacks.delete(k);
          break;
        end
      end

      if (io_open && io_txn.sent && !io_txn.answered && io_txn.due <= cycle) begin
        io_txn.answered = 1'b1;
        if (io_txn.req.op == IO_READ) begin
          l2_gnt_t msg;
          msg       = '0;
          msg.op    = GNT_READ_DATA;
          msg.id    = '1;
          msg.error = io_txn.error;
          msg.last  = 1'b1;
          msg.data  = BEAT_BITS'(io_txn.data);
          gnt_queue.push_back(msg);
        end else begin
          ack_queue.push_back('{op: ACK_WRITE_ACK, id: '1, error: io_txn.error});
          if (io_txn.error) io_errors_expected.push_back(io_txn.req.addr);
        end
      end

      // ---- L2 home: GNT (never waits) and ACK in ----
      if (gnt_valid && !gnt_ready) fail("GNT not ready out of reset");
      if (gnt_valid && gnt_ready) begin
        if (gnt.op == GNT_DATA && int'(gnt.id) < MSHR_ENTRIES) resv[int'(gnt.id)].answered = 1'b1;
        if (gnt.op == GNT_DATA && gnt.last) last_beat_of[granted_line[int'(gnt.id)]] = cycle;
        if (gnt.op == GNT_DATA && !gnt.beat) begin
          first_beat_at[int'(gnt.id)] = cycle;
          if (req_at.exists(int'(gnt.id))) reuse_add(0, cycle - req_at[int'(gnt.id)]);
        end
        if (gnt.op == GNT_DATA && gnt.last) begin
          ack_owed[int'(gnt.id)] = 1'b1;
          last_beat_at[int'(gnt.id)] = cycle;
          reuse_add(1, cycle - first_beat_at[int'(gnt.id)]);
        end
      end
      if (gnt_queue.size() != 0) begin
        gnt_valid <= 1'b1;
        gnt       <= gnt_queue.pop_front();
      end else begin
        gnt_valid <= 1'b0;
        gnt       <= '0;
      end

      if (ack_in_valid) begin
        if (ack_in.op == ACK_WB_ACK) begin
          if (!victim_of_id.exists(int'(ack_in.id))) begin
            fail($sformatf("WbAck for id %0d without a victim", ack_in.id));
          end else begin
            guarded.delete(victim_of_id[int'(ack_in.id)]);
            victim_of_id.delete(int'(ack_in.id));
            wbacks_done++;
          end
        end else if (ack_in.op == ACK_GRANT) begin
          ack_owed[int'(ack_in.id)] = 1'b1;
          if (int'(ack_in.id) < MSHR_ENTRIES) resv[int'(ack_in.id)].answered = 1'b1;
        end
      end
      if (ack_queue.size() != 0) begin
        ack_in_valid <= 1'b1;
        ack_in       <= ack_queue.pop_front();
      end else begin
        ack_in_valid <= 1'b0;
        ack_in       <= '0;
      end

      // ---- L2 home: ACK out, taken ahead of RSP ----
      if (ack_out_valid) begin
        int unsigned id;
        line_t       line;
        id = int'(ack_out.id);
        if (id < MSHR_ENTRIES) resv[id] = '{reserved: 1'b0, set: 0, way: 0, answered: 1'b0, early: 1'b0};
        if (!ack_owed.exists(id) || !ack_owed[id]) begin
          fail($sformatf("GrantAck for id %0d without a grant", id));
        end else begin
          ack_owed[id] = 1'b0;
          line = granted_line[id];
          if (line_busy[line] != 1 || grant_pending_id[line] != id) begin
            fail($sformatf("GrantAck for id %0d matches no granted line", id));
          end
          if (refused_upgrade.exists(id) && refused_upgrade[id]) begin
            int way;
            way = find_way(line);
            if (way < 0 || cache_st[set_of(line)][way] != MESI_S) begin
              fail($sformatf("line %h is not in S at the GrantAck of its refused Upgrade", line));
            end
          end
          // A refused grant installs nothing, so the tag port accesses of its
          // allocation are not a fill's. An early grant can come before the
          // victim read, so they are dropped only at the GrantAck.
          if (grant_error.exists(id) && grant_error[id]) begin
            port_uses[id]  = 0;
            port_extra[id] = 0;
          end
          line_busy[line] = 0;
          ack_cycle[line] = cycle;
          ack_at[id]      = cycle;
          if (last_beat_at.exists(id) && !grant_error[id]) begin
            reuse_add(2, cycle - last_beat_at[id]);
            if (cycle - last_beat_at[id] > free_max) free_max = cycle - last_beat_at[id];
            last_beat_at.delete(id);
          end
        end
      end

      // ---- L2 home: other harts ----
      if (stimulus_on && STREAM == 0 && chance(4) != 0) begin
        line_t line;
        logic  write;
        // half of the other-hart traffic chases the latest dirty victim
        line  = (chance(50) != 0) ? last_victim : pool_line();
        write = logic'(chance(50));
        void'(ref_of(line));
        if (line_busy[line] == 0 && !other_txn[next_snoop_id].open) begin
          logic need;
          need = write ? (home_us[line] != HOME_I) : (home_us[line] == HOME_OWNER);
          if (need) begin
            line_busy[line] = 2;
            other_txn[next_snoop_id] = '{
                write: write,
                line: line,
                snoop_id: next_snoop_id,
                open: 1'b1
            };
            snp_queue.push_back('{op: write ? SNP_INVALIDATE : SNP_SHARED,
                                snoop_id: next_snoop_id, line: line});
            next_snoop_id++;
            snoops_sent++;
          end else if (write) begin
            memory[line]    = random_line_data();
            reference[line] = memory[line];
            others[line]    = 2;
          end else if (others[line] == 0) begin
            others[line] = 1;
          end
        end
      end

      if (snp_valid && snp_ready) begin
        void'(snp_queue.pop_front());
      end
      snp_valid <= (snp_queue.size() != 0);
      if (snp_queue.size() != 0) begin
        snp <= snp_queue[0];
      end

      // ---- L2 home: RSP ----
      if (rsp_valid && rsp_ready) begin
        if (rsp.beat && !rsp_have_first) fail("RSP second flit without a first");
        if (!rsp.beat && line_busy.exists(rsp.line) && line_busy[rsp.line] == 1) begin
          fail($sformatf("RSP %s for %h before the GrantAck of its grant", rsp.op.name(), rsp.line
               ));
        end
        if (!rsp.last) begin
          if (rsp_have_first || rsp.beat) fail("RSP flit order");
          rsp_first      = rsp;
          rsp_have_first = 1'b1;
        end else begin
          data_t value;
          value = '0;
          if (rsp.has_data) begin
            if (!rsp_have_first || !rsp.beat || rsp_first.op != rsp.op ||
                rsp_first.line != rsp.line) begin
              fail("RSP data flits not contiguous");
            end
            value = {rsp.data, rsp_first.data};
          end
          rsp_have_first = 1'b0;
          void'(ref_of(rsp.line));
          case (rsp.op)
            RSP_SNOOP: begin
              other_txn_t txn;
              txn = other_txn[rsp.snoop_id];
              if (!txn.open || txn.line != rsp.line) begin
                fail($sformatf("snoop response %0d not expected", rsp.snoop_id));
              end else begin
                if (rsp.has_data) begin
                  snoop_data++;
                  if (value != reference[rsp.line]) begin
                    fail($sformatf("snoop data of %h differs from the reference", rsp.line));
                  end
                  memory[rsp.line] = value;
                end
                if (txn.write && rsp.shared) fail("SnpInvalidate answered with S");
                home_us[rsp.line] = rsp.shared ? HOME_S : HOME_I;
                if (memory[rsp.line] != reference[rsp.line] && find_way(rsp.line) < 0) begin
                  fail($sformatf("snoop of %h lost dirty data", rsp.line));
                end
                if (txn.write) begin
                  if (find_way(rsp.line) >= 0) begin
                    fail($sformatf("line %h still cached after SnpInvalidate", rsp.line));
                  end
                  memory[rsp.line]    = random_line_data();
                  reference[rsp.line] = memory[rsp.line];
                  others[rsp.line]    = 2;
                end else begin
                  int way;
                  way = find_way(rsp.line);
                  if (way >= 0 && cache_st[set_of(rsp.line)][way] != MESI_S) begin
                    fail($sformatf("line %h still owned after SnpShared", rsp.line));
                  end
                  others[rsp.line] = 1;
                end
                line_busy[rsp.line]          = 0;
                other_txn[rsp.snoop_id].open = 1'b0;
              end
            end
            RSP_WRITEBACK: begin
              writebacks++;
              victim_sent(rsp);
              if (home_us[rsp.line] != HOME_OWNER) begin
                fail($sformatf("WriteBack of %h not owned here", rsp.line));
              end
              if (value != reference[rsp.line]) begin
                fail($sformatf("WriteBack data of %h differs from the reference", rsp.line));
              end
              memory[rsp.line]  = value;
              home_us[rsp.line] = HOME_I;
              wbacks.push_back('{id: int'(rsp.id), due: wback_due()});
            end
            default: begin
              evicts++;
              victim_sent(rsp);
              if (memory[rsp.line] != reference[rsp.line]) begin
                fail($sformatf("Evict of %h loses dirty data", rsp.line));
              end
              home_us[rsp.line] = HOME_I;
              wbacks.push_back('{id: int'(rsp.id), due: wback_due()});
            end
          endcase
        end
      end
      rsp_ready <= (STREAM != 0) ? 1'b1 : logic'(chance(rsp_ready_pct));

      // ---- early-grant slots: a REQ out before its way is reserved ----
      if (early_count() > EARLY_SLOTS) begin
        fail($sformatf("%0d requests sent ahead of their way, %0d early-grant slots", early_count(),
                       EARLY_SLOTS));
      end
      if (early_count() > early_max) early_max = early_count();

      // ---- store buffer: head and kept ways ----
      // In some stretches the head stays ready throughout. Kept ways change
      // now and then, at most DCACHE_WAYS - 1 of a set, and drain away
      // faster while the head is held ready.
      if (STREAM == 0 && !sb_directed) begin
        int unsigned set;
        int unsigned way;
        if (cycle >= head_phase_end) begin
          head_held      = logic'(chance(40));
          head_phase_end = cycle + 200 + $urandom % 1200;
        end
        sb_head_ready <= head_held || logic'(chance(30));
        if (chance(3) != 0) begin
          set = ($urandom % USED_SETS) % DCACHE_SETS;
          way = $urandom % DCACHE_WAYS;
          if (keep_mask[set][way]) begin
            keep_mask[set][way] = 1'b0;
          end else if ($countones(keep_mask[set]) < DCACHE_WAYS - 1 &&
                       (!head_held || chance(30) != 0)) begin
            keep_mask[set][way] = 1'b1;
          end
        end
      end

      // ---- watchdog on waiting loads ----
      if (waiters.size() != 0 && cycle > waiters[0].since + WATCHDOG) begin
        fail($sformatf("load to %h waits on id %0d forever", waiters[0].line, waiters[0].id));
        void'(waiters.pop_front());
      end
    end
  end

  // ===========================================================================
  // Event trace (+trace)
  // ===========================================================================
  logic        trace_on;
  int unsigned cover_wbb_claim;
  int unsigned cover_wbb_full;
  int unsigned cover_victims_full;
  int unsigned cover_snoop_on_mshr;
  int unsigned cover_snoop_retry;
  int unsigned cover_blocked;
  int unsigned cover_full;

  // Race coverage, read from the design for reporting only
  always @(posedge clk) begin
    if (rst_n) begin
      if (dut.wbb_claim) cover_wbb_claim++;
      if (!dut.wbb_free) cover_wbb_full++;
      if (!dut.victim_free) cover_victims_full++;
      if (coh_rsp.valid && coh_rsp.retry && coh_rsp.op inside {COH_SNP_SHARED, COH_SNP_INVAL}) begin
        cover_snoop_retry++;
      end
      if (snp_valid && snp_ready) begin
        for (int i = 0; i < MSHR_ENTRIES; i++) begin
          if (dut.entry_q[i].valid && dut.entry_q[i].line == snp.line) cover_snoop_on_mshr++;
        end
      end
      for (int i = 0; i < MSHR_ENTRIES; i++) begin
        if (dut.entry_q[i].valid && dut.entry_q[i].blocked) cover_blocked++;
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (miss_req[p].valid && miss_rsp[p].status == MISS_FULL) cover_full++;
      end
    end
  end

  always @(posedge clk) begin
    if (rst_n && trace_on) begin
      if (coh_req.valid && coh_ready) begin
        $display("[%0d] COH %s id %0d line %h way %0d st %s excl %h", cycle, coh_req.op.name(),
                 coh_req.id, coh_req.line, coh_req.way, coh_req.state.name(), coh_req.exclude);
      end
      if (coh_rsp.valid) begin
        $display("[%0d] COHRSP %s id %0d retry %0d hit %0d way %0d st %s tag %h", cycle,
                 coh_rsp.op.name(), coh_rsp.id, coh_rsp.retry, coh_rsp.hit, coh_rsp.way,
                 coh_rsp.state.name(), coh_rsp.tag);
      end
      if (req_valid && req_ready) begin
        $display("[%0d] REQ %s id %0d line %h", cycle, req.op.name(), req.id,
                 req.addr[PA_BITS-1:6]);
      end
      if (gnt_valid) begin
        $display("[%0d] GNT %s id %0d st %s err %0d beat %0d", cycle, gnt.op.name(), gnt.id,
                 gnt.state.name(), gnt.error, gnt.beat);
      end
      if (ack_in_valid) begin
        $display("[%0d] ACKIN %s id %0d", cycle, ack_in.op.name(), ack_in.id);
      end
      if (ack_out_valid) begin
        $display("[%0d] ACKOUT id %0d", cycle, ack_out.id);
      end
      if (rsp_valid && rsp_ready) begin
        $display("[%0d] RSP %s id %0d snp %0d line %h sh %0d data %0d beat %0d", cycle,
                 rsp.op.name(), rsp.id, rsp.snoop_id, rsp.line, rsp.shared, rsp.has_data, rsp.beat);
      end
      if (snp_valid && snp_ready) begin
        $display("[%0d] SNP %s snp %0d line %h", cycle, snp.op.name(), snp.snoop_id, snp.line);
      end
      if (wake.valid) begin
        $display("[%0d] WAKE id %0d line %h way %0d st %s err %0d", cycle, wake.id, wake.line,
                 wake.way, wake.state.name(), wake.error);
      end
      if (own_rsp.valid) begin
        $display("[%0d] OWNRSP entry %0d line %h way %0d owned %0d err %0d", cycle, own_rsp.entry,
                 own_rsp.line, own_rsp.way, own_rsp.owned, own_rsp.error);
      end
      if (own_req.valid && own_req_ready) begin
        $display("[%0d] OWNREQ entry %0d line %h head %0d", cycle, own_req.entry, own_req.line,
                 own_req.head);
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (miss_req[p].valid) begin
          $display("[%0d] MISS p%0d line %h -> %s %0d", cycle, p, miss_req[p].line,
                   miss_rsp[p].status.name(), miss_rsp[p].id);
        end
      end
    end
  end

  // ===========================================================================
  // Directed cases of the miss queue (+case=name)
  // ===========================================================================
  string       case_name;
  int unsigned fresh_next;

  // A line that is in no cache model and no pool, in the given set
  function automatic line_t fresh_line(int unsigned set);
    line_t line;
    line        = '0;
    line[5:0]   = 6'(set % DCACHE_SETS);
    line[17:6]  = 12'(fresh_next);
    line[24]    = 1'b1;
    fresh_next++;
    void'(ref_of(line));
    return line;
  endfunction

  // A line of the starting cache contents: way 0 is in M, way 3 in S
  function automatic line_t initial_line(int unsigned set, int unsigned way);
    line_t line;
    line      = '0;
    line[5:0] = 6'(set);
    line[9:6] = 4'(way);
    line[30]  = 1'b1;
    return line;
  endfunction

  task automatic load_at(int unsigned p, line_t line);
    @(negedge clk);
    while (pipe_pending[p]) @(negedge clk);
    while (!lq_take(pipe_lq[p])) @(negedge clk);
    pipe_line[p]    = line;
    pipe_pending[p] = 1'b1;
    pipe_full[p]    = 1'b0;
    pipe_since[p]   = cycle;
    pipe_ready[p]   = cycle;
  endtask

  task automatic own_at(int unsigned entry, line_t line);
    @(negedge clk);
    while (own_req.valid || sb_busy[entry]) @(negedge clk);
    void'(ref_of(line));
    own_req.valid   = 1'b1;
    own_req.entry   = SB_IDX_BITS'(entry);
    own_req.line    = line;
    own_req.head    = !sb_any_busy();
    sb_busy[entry]  = 1'b1;
    sb_line[entry]  = line;
    sb_since[entry] = cycle;
    sb_taken[entry] = cycle + WATCHDOG;
  endtask

  task automatic wait_own(int unsigned entry, int unsigned bound, string what);
    int unsigned start;
    start = cycle;
    while (sb_busy[entry] && cycle < start + bound) @(negedge clk);
    if (sb_busy[entry]) fail($sformatf("%s: SB entry %0d not answered within %0d cycles", what, entry, bound));
  endtask

  // Another hart's request that snoops the line here, whatever the home holds
  task automatic home_snoop(line_t line, logic write);
    @(negedge clk);
    while (line_busy[line] != 0 || other_txn[next_snoop_id].open) @(negedge clk);
    line_busy[line] = 2;
    other_txn[next_snoop_id] = '{write: write, line: line, snoop_id: next_snoop_id, open: 1'b1};
    snp_queue.push_back('{op: write ? SNP_INVALIDATE : SNP_SHARED, snoop_id: next_snoop_id,
                          line: line});
    next_snoop_id++;
    snoops_sent++;
  endtask

  // Loads to absent lines until the MSHRs open to loads are busy and some wait
  // in the queue
  task automatic fill_with_loads(int unsigned extra, ref line_t lines[$]);
    for (int unsigned k = 0; k < MSHR_ENTRIES - 1 + extra; k++) begin
      line_t line;
      line = fresh_line(k);
      lines.push_back(line);
      load_at(k % LOAD_PIPES, line);
    end
    repeat (4) @(negedge clk);
  endtask

  function automatic int req_position(line_t line);
    foreach (req_log[k]) if (req_log[k] == line) return k;
    return -1;
  endfunction

  function automatic int queued_count();
    int n;
    n = 0;
    foreach (waiters[k]) if (waiters[k].queued) n++;
    return n;
  endfunction

  // DCACHE_WAYS - 1 ways of the set reserved and the other early-grant slots
  // held by requests whose grants the home withholds. Then one more request
  // of the set is granted (WAIT_FREE, WAIT_KEPT), or a store asks for the
  // line in S in the last way (WAIT_PROBE). Sets from USED_SETS on see no
  // random locks.
  typedef enum {
    WAIT_FREE,
    WAIT_KEPT,
    WAIT_PROBE
  } wait_case_e;

  task automatic waiting_bound(int unsigned set, wait_case_e kind);
    line_t       lines[$];
    line_t       last;
    int unsigned start;
    int unsigned refused;
    int unsigned cornered;
    int unsigned probes;
    logic        ready;
    refused  = cover_victim_full;
    cornered = cover_cornered;
    probes   = cover_probe_full;

    // The S line of way 3 is kept out of victim choice until the set is full
    if (kind == WAIT_PROBE) keep_mask[set][3] = 1'b1;
    for (int unsigned k = 0; k < DCACHE_WAYS + EARLY_SLOTS - 2; k++) begin
      lines.push_back(fresh_line(set));
      withheld[lines[k]] = 1'b1;
      load_at(k % LOAD_PIPES, lines[k]);
    end

    start = cycle;
    ready = 1'b0;
    while (!ready && cycle < start + 20 * LATENCY) begin
      @(negedge clk);
      ready = $countones(waiting_ways(set, -1)) == DCACHE_WAYS - 1 &&
              early_count() == EARLY_SLOTS - 1;
    end
    if (!ready) begin
      fail($sformatf("set %0d: %0d ways waiting and %0d requests sent early, not %0d and %0d", set,
                     $countones(waiting_ways(set, -1)), early_count(), DCACHE_WAYS - 1,
                     EARLY_SLOTS - 1));
    end else if (kind == WAIT_PROBE) begin
      keep_mask[set] = '0;
      last = initial_line(set, 3);
      if (find_way(last) != 3 || cache_st[set][3] != MESI_S) begin
        fail($sformatf("set %0d: line %h is not in S in way 3", set, last));
      end
      own_at(1, last);
      start = cycle;
      while (cover_probe_full == probes && cycle < start + 10 * LATENCY) @(negedge clk);
      if (cover_probe_full == probes) begin
        fail($sformatf("set %0d: no probe of %h in S was refused", set, last));
      end
      repeat (4 * LATENCY) @(negedge clk);
      if (!sb_busy[1]) fail($sformatf("set %0d: store to %h answered with every way waiting", set, last));
      $display("set %0d, line in S: %0d probes refused with %0d ways waiting", set,
               cover_probe_full - probes, $countones(waiting_ways(set, -1)));
    end else begin
      if (kind == WAIT_KEPT) keep_mask[set] = ~waiting_ways(set, -1);
      last = fresh_line(set);
      load_at(0, last);
      start = cycle;
      while (!last_beat_of.exists(last) && cycle < start + 10 * LATENCY) @(negedge clk);
      if (!last_beat_of.exists(last)) begin
        fail($sformatf("request of %h behind %0d waiting ways was never granted", last,
                       DCACHE_WAYS - 1));
      end else begin
        while (!ack_cycle.exists(last) && cycle < last_beat_of[last] + ACK_BOUND) @(negedge clk);
        if (!ack_cycle.exists(last)) begin
          fail($sformatf("no GrantAck for %h within %0d cycles of its grant, %0d ways of set %0d waiting",
                         last, ACK_BOUND, DCACHE_WAYS - 1, set));
        end else begin
          $display("set %0d, last way %s: GrantAck of %h %0d cycles after its grant, %0d ways waiting",
                   set, (kind == WAIT_KEPT) ? "kept" : "free", last,
                   ack_cycle[last] - last_beat_of[last], $countones(waiting_ways(set, -1)));
        end
      end
      if (cover_victim_full == refused) fail($sformatf("set %0d: no victim choice was refused", set));
      if (kind == WAIT_KEPT && cover_cornered == cornered) begin
        fail($sformatf("set %0d: the granted request did not take the kept way", set));
      end
    end

    foreach (lines[k]) withheld.delete(lines[k]);
    keep_mask[set] = '0;
    start = cycle;
    while ((waiters.size() != 0 || sb_any_busy()) && cycle < start + 40 * LATENCY) @(negedge clk);
    if (waiters.size() != 0 || sb_any_busy()) begin
      fail($sformatf("set %0d: requests not answered once the grants were given", set));
    end
  endtask

  task automatic run_case();
    line_t lines[$];
    line_t line;
    int    start;
    case (case_name)
      // MQ-1: an SB request with every MSHR idle goes through the queue and
      // its lookup, and must still be answered
      "queue_idle_sb": begin
        own_at(0, fresh_line(1));
        wait_own(0, 3 * LATENCY, "SB request into an idle MSHR file (absent line)");
        own_at(1, initial_line(1, 3));
        wait_own(1, 3 * LATENCY, "SB request into an idle MSHR file (line in S)");
        own_at(2, initial_line(2, 0));
        wait_own(2, 3 * LATENCY, "SB request into an idle MSHR file (line in M)");
        if (stores_done + own_errors != 3) fail("not every SB request of the idle case was answered");
      end

      // A queued SB request takes the reserved MSHR ahead of queued loads
      "queue_reserved_sb": begin
        fill_with_loads(3, lines);
        if (queued_count() == 0) fail("no load waits in the queue");
        start = cycle;
        line  = fresh_line(7);
        own_at(0, line);
        while (req_position(line) < 0 && cycle < start + 3 * LATENCY) @(negedge clk);
        if (req_position(line) < 0) begin
          fail("queued SB request never sent its REQ");
        end else begin
          for (int unsigned k = MSHR_ENTRIES - 1; k < lines.size(); k++) begin
            if (req_position(lines[k]) >= 0 && req_position(lines[k]) < req_position(line)) begin
              fail($sformatf("queued load of %h took an MSHR ahead of the SB request", lines[k]));
            end
          end
        end
        wait_own(0, 4 * LATENCY, "SB request with only the reserved MSHR free");
      end

      // MQ-1: a flush in the cycle after a free skips that allocation, and
      // the queue still allocates later. Then a flush in the wake cycle of a
      // load that waited in the queue.
      "queue_flush_free": begin
        fill_with_loads(3, lines);
        if (queued_count() == 0) fail("no load waits in the queue");
        start = cycle;
        while (!(dut.free_now != '0 && queued_count() != 0) && cycle < start + 4 * LATENCY) begin
          @(negedge clk);
        end
        if (dut.free_now == '0) begin
          fail("no MSHR freed while loads were queued");
        end else begin
          foreach (waiters[k]) begin
            if (waiters[k].queued && (!flush_asked || lq_older(waiters[k].lq, flush_from))) begin
              flush_from  = waiters[k].lq;
              flush_asked = 1'b1;
            end
          end
        end
        repeat (2) @(negedge clk);
        if (queued_count() != 0) fail("flushed loads still wait in the queue");
        load_at(0, fresh_line(9));

        lines.delete();
        fill_with_loads(3, lines);
        start = cycle;
        while (cycle < start + 6 * LATENCY) begin
          logic done;
          done = 1'b0;
          if (dut.install_done) begin
            foreach (waiters[k]) begin
              if (!done && waiters[k].was_queued && !waiters[k].queued &&
                  waiters[k].id == int'(dut.install_id)) begin
                flush_from  = waiters[k].lq;
                flush_asked = 1'b1;
                done        = 1'b1;
              end
            end
          end
          if (done) break;
          @(negedge clk);
        end
        repeat (2) @(negedge clk);
        if (flushes < 2) fail("no wake of a formerly queued load to flush at");
      end

      // Snoops to a queued load line and to the S line of a queued SB request
      "queue_snoop": begin
        fill_with_loads(0, lines);
        own_at(0, fresh_line(11));
        repeat (4) @(negedge clk);
        line = fresh_line(12);
        load_at(0, line);
        own_at(1, initial_line(3, 3));
        repeat (8) @(negedge clk);
        if (queued_count() == 0) fail("the load did not wait in the queue");
        home_snoop(initial_line(3, 3), 1'b1);
        home_snoop(line, 1'b0);
        wait_own(1, 6 * LATENCY, "SB request whose S line was snooped while queued");
      end

      // With every other way of its set waiting on withheld grants, a granted
      // request takes the last way, free or kept by the store buffer, and
      // sends its GrantAck in bounded time. A probe of a line in S is refused.
      "waiting_bound": begin
        if (MSHR_ENTRIES < DCACHE_WAYS + EARLY_SLOTS + 1 || DCACHE_SETS < USED_SETS + 3) begin
          fail($sformatf("case waiting_bound needs %0d MSHRs and %0d sets",
                         DCACHE_WAYS + EARLY_SLOTS + 1, USED_SETS + 3));
        end else begin
          waiting_bound(USED_SETS, WAIT_FREE);
          waiting_bound(USED_SETS + 1, WAIT_KEPT);
          waiting_bound(USED_SETS + 2, WAIT_PROBE);
          if (early_max != EARLY_SLOTS) begin
            fail($sformatf("at most %0d requests were sent ahead of their way, %0d early-grant slots",
                           early_max, EARLY_SLOTS));
          end
        end
      end

      default: fail($sformatf("unknown case %s", case_name));
    endcase
  endtask

  // ===========================================================================
  // Sequence and final checks
  // ===========================================================================
  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    trace_on = $test$plusargs("trace");
    if (!$value$plusargs("rsp_ready=%d", rsp_ready_pct)) rsp_ready_pct = 70;
    if (!$value$plusargs("grant_latency=%d", grant_latency)) grant_latency = LATENCY;
    if (!$value$plusargs("wback_extra=%d", wback_extra)) wback_extra = 0;
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    fixed_latency = $test$plusargs("fixed_latency");
    fresh_next    = 1;
    flush_asked   = 1'b0;
    flush_from    = '0;
    wbacks_done         = 0;
    ack_then_rsp        = 0;
    cover_wbb_claim     = 0;
    cover_wbb_full      = 0;
    cover_victims_full  = 0;
    cover_snoop_on_mshr = 0;
    cover_snoop_retry   = 0;
    cover_blocked       = 0;
    cover_full          = 0;
    void'($urandom(seed));
    rst_n          = 1'b0;
    cycle          = 0;
    errors         = 0;
    stimulus_on    = 1'b0;
    miss_req       = '0;
    flush          = 1'b0;
    lq_kill        = '0;
    lq_tail        = '0;
    flushes        = 0;
    loads_flushed  = 0;
    grants_seen    = 0;
    queued_loads   = 0;
    for (int k = 0; k < TB_LQ; k++) lq_live[k] = 1'b0;
    own_req        = '0;
    coh_ready      = 1'b0;
    coh_rsp        = '0;
    req_ready      = 1'b0;
    rsp_ready      = 1'b0;
    snp_valid      = 1'b0;
    snp            = '0;
    gnt_valid      = 1'b0;
    gnt            = '0;
    ack_in_valid   = 1'b0;
    io_req         = '0;
    io_open        = 1'b0;
    io_reads       = 0;
    io_writes      = 0;
    io_errors      = 0;
    ack_in         = '0;
    next_snoop_id  = '0;
    rsp_have_first = 1'b0;
    rsp_first      = '0;
    stream_next    = {1'b1, 25'h0, 6'h0};
    last_victim    = pool_line();
    for (int k = 0; k < 2; k++) begin
      coh_pipe[k]        = '0;
      coh_pipe_lookup[k] = 1'b0;
    end
    coh_response_lookup  = 1'b0;
    rsp_set_q            = 0;
    rsp_lookup_q         = 1'b0;
    coh_load_seen        = 1'b1;
    early_max            = 0;
    cover_victim_full    = 0;
    cover_probe_full     = 0;
    cover_cornered       = 0;
    cover_head_refused   = 0;
    cover_granted_choice = 0;
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      resv[i] = '{reserved: 1'b0, set: 0, way: 0, answered: 1'b0, early: 1'b0};
    end
    resv_snap = resv;
    for (int s = 0; s < DCACHE_SETS; s++) begin
      keep_mask[s]       = '0;
      set_inflight[s]    = 0;
      set_answered_at[s] = -8;
    end

    // The directed cases start with a quiet store buffer
    sb_directed    = (case_name != "");
    sb_head_ready  = 1'b0;
    head_held      = 1'b0;
    head_phase_end = 0;
    for (int k = 0; k < 256; k++)
    other_txn[k] = '{write: 1'b0, line: '0, snoop_id: '0, open: 1'b0};
    for (int p = 0; p < LOAD_PIPES; p++) begin
      pipe_pending[p] = 1'b0;
      pipe_full[p]    = 1'b0;
      pipe_ready[p]   = 0;
      pipe_line[p]    = '0;
      pipe_since[p]   = 0;
    end
    for (int s = 0; s < SB_ENTRIES; s++) begin
      sb_busy[s]  = 1'b0;
      sb_line[s]  = '0;
      sb_since[s] = 0;
      sb_taken[s] = 0;
    end

    // Start with every way valid: M lines in the streaming run, a mix otherwise
    for (int s = 0; s < DCACHE_SETS; s++) begin
      for (int w = 0; w < DCACHE_WAYS; w++) begin
        line_t line;
        line             = '0;
        line[5:0]        = 6'(s);
        line[9:6]        = 4'(w);
        line[30]         = 1'b1;
        cache_lock[s][w] = 0;
        cache_line[s][w] = line;
        void'(ref_of(line));
        reference[line] = random_line_data();
        home_us[line]   = HOME_OWNER;
        if (STREAM != 0 || (w % 2) == 0) begin
          cache_st[s][w] = MESI_M;
        end else begin
          cache_st[s][w] = (w % 4 == 1) ? MESI_E : MESI_S;
          memory[line]   = reference[line];
          if (cache_st[s][w] == MESI_S) home_us[line] = HOME_S;
        end
        cache_data[s][w] = reference[line];
      end
    end

    repeat (5) @(posedge clk);
    rst_n = 1'b1;
    if (case_name == "") begin
      stimulus_on = 1'b1;
      wait (cycle >= CYCLES);
      stimulus_on = 1'b0;
      wait (cycle >= CYCLES + DRAIN);
    end else begin
      run_case();
      repeat (DRAIN) @(negedge clk);
    end

    // Everything answered and freed
    if (waiters.size() != 0) fail($sformatf("%0d loads never woken", waiters.size()));
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (pipe_pending[p]) fail($sformatf("pipe %0d request never accepted", p));
    end
    if (sb_any_busy()) fail("ownership request never answered");
    if (io_open) fail("uncached access never completed");
    if (io_errors_expected.size() != 0) fail("refused uncached write without a bus error");
    foreach (bus_errors_expected[line]) begin
      if (bus_errors_expected[line] != 0)
        fail($sformatf("refused grant of %h without a bus error", line));
    end
    if (home_reqs.size() != 0 || gnt_queue.size() != 0 || wbacks.size() != 0 ||
        ack_queue.size() != 0 ||
        snp_queue.size() != 0) begin
      fail("L2 home still has work after the drain");
    end
    foreach (line_busy[line]) begin
      if (line_busy[line] != 0) fail($sformatf("line %h still busy at the home", line));
    end
    for (int i = 0; i < MSHR_ENTRIES; i++) begin
      if (dut.entry_q[i].valid) fail($sformatf("MSHR %0d still busy after the drain", i));
    end
    if (dut.u_wbb.entry_q != '0) fail("WBB entry still busy after the drain");

    // Memory image: cache copies and home memory agree with the reference
    foreach (reference[line]) begin
      int way;
      way = find_way(line);
      if (way >= 0) begin
        if (cache_data[set_of(line)][way] != reference[line]) begin
          fail($sformatf("cached line %h differs from the reference", line));
        end
        if (cache_st[set_of(line)][way] != MESI_M && memory[line] != reference[line]) begin
          fail($sformatf("clean line %h differs from home memory", line));
        end
      end else if (memory[line] != reference[line]) begin
        fail($sformatf("home memory of %h differs from the reference", line));
      end
    end

    $display("loads %0d woken %0d stores %0d own errors %0d snoops %0d (data %0d)", loads_sent,
             loads_woken, stores_done, own_errors, snoops_sent, snoop_data);
    $display("miss queue: %0d loads queued, %0d entries announced, %0d flushes of %0d loads",
             queued_loads, grants_seen, flushes, loads_flushed);
    $display(
        "fills %0d writebacks %0d evicts %0d error grants %0d (refused Upgrades %0d) upgrades-with-data %0d grants %0d",
        fills, writebacks, evicts, error_grants, refused_upgrades, upgrades, grants_nodata);
    $display(
        "cover: snoop took WBB data %0d, snoop to MSHR line %0d, snoop retry %0d, blocked %0d, FULL %0d",
        cover_wbb_claim, cover_snoop_on_mshr, cover_snoop_retry, cover_blocked, cover_full);
    $display("cover: WBB full %0d cycles, victim entries full %0d cycles", cover_wbb_full,
             cover_victims_full);
    $display(
        "WbAcks %0d (held %0d cycles longer), GrantAck then RSP of the line within 16 cycles %0d",
        wbacks_done, wback_extra, ack_then_rsp);
    if (victim_of_id.size() != 0 || guarded.size() != 0) fail("victim never acknowledged");
    $display(
        "coherence tag port: %0d fills, %0.2f accesses per fill, at most %0d with probes and retries",
        port_fills, (port_fills != 0) ? real'(port_total) / real'(port_fills) : 0.0, port_max);
    $display("uncached reads %0d writes %0d errors %0d", io_reads, io_writes, io_errors);
    $display(
        "waiting ways: victim choices refused %0d, probes in S refused %0d, granted choices %0d, kept ways taken %0d, refused with the head ready %0d",
        cover_victim_full, cover_probe_full, cover_granted_choice, cover_cornered, cover_head_refused);
    $display(
        "early-grant slots: at most %0d of %0d in use", early_max, EARLY_SLOTS);
    if (STREAM == 0 && case_name == "" && io_reads + io_writes == 0) fail("no uncached access completed");
    if (STREAM == 0 && case_name == "" && refused_upgrades == 0) fail("no Upgrade was refused");
    if (STREAM != 0) begin
      real part[4];
      for (int k = 0; k < 4; k++) begin
        part[k] = (reuse_count[k] != 0) ? real'(reuse_sum[k]) / real'(reuse_count[k]) : 0.0;
      end
      $display(
          "MSHR reuse %0.1f cycles: REQ to first beat %0.1f, beats %0.1f, last beat to GrantAck %0.1f (at most %0d), GrantAck to next REQ %0.1f",
          part[0] + part[1] + part[2] + part[3], part[0], part[1], part[2], free_max, part[3]);
      if (free_max > 4)
        fail($sformatf("an MSHR took %0d cycles from its last beat to GrantAck", free_max));
      $display("fill rate %0.3f line fills per cycle (cycles 2000 to 12000, L2 latency %0d)",
               real'(fills_window) / 10000.0, LATENCY);
    end
    if (errors == 0 && case_name == "" && loads_woken == 0) fail("no load completed");
    if (errors == 0) begin
      $display("TEST PASSED tb_mshr");
    end else begin
      $display("TEST FAILED tb_mshr: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    #((CYCLES + DRAIN + 2000) * 10 * 2);
    $display("TEST FAILED tb_mshr: cycle watchdog");
    $finish;
  end

endmodule
