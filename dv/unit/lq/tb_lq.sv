// =============================================================================
// tb_lq.sv : tnl_lq replay, ordering and head-op testbench
// =============================================================================

module tb_lq;
  import tnl_pkg::*;

  parameter int unsigned LQ_ENTRIES = 16;
  parameter int unsigned SQ_ENTRIES = 12;
  parameter int unsigned LOAD_PIPES = 2;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned ROB_SIZE = 256;
  localparam int unsigned RING = 16;
  localparam int unsigned HISTORY = 4096;
  localparam int unsigned DRAIN = 4000;
  localparam int unsigned WAKE_BOUND = 200 + 12 * LQ_ENTRIES;
  localparam int unsigned WATCHDOG = CYCLES + DRAIN + 2000;
  localparam logic [63:0] BASE = 64'h0000_0040_1234_5000;

  typedef enum int {
    S_IDLE,
    S_PIPE,
    S_WAIT,
    S_DONE
  } model_state_e;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                  clk;
  logic                                  rst_n;
  flush_t                                flush;
  rob_tag_t                              commit_ptr;
  lq_alloc_t        [DISPATCH_WIDTH-1:0] lq_alloc;
  lq_tag_t                               lq_head;
  lq_tag_t                               lq_tail;
  sq_tag_t                               sq_head;
  logic             [    LOAD_PIPES-1:0] replay_claim;
  lq_replay_t       [    LOAD_PIPES-1:0] replay;
  lq_issue_upd_t    [    LOAD_PIPES-1:0] issue_upd;
  lq_probe_t        [    LOAD_PIPES-1:0] probe;
  lq_result_t       [    LOAD_PIPES-1:0] result;
  logic             [    LOAD_PIPES-1:0] order_cancel;
  sta_update_t                           sta;
  sta_search_done_t                      sta_done;
  flush_request_t                        flush_request;
  logic                                  std_valid;
  sq_tag_t                               std_sq;
  walk_done_t                            walk_done;
  logic                                  walk_slot_free;
  mshr_wake_t                            mshr_wake;
  logic                                  mshr_release;
  line_event_t                           line_event;
  mdp_pred_t        [DISPATCH_WIDTH-1:0] mdp_pred;
  lq_tag_t          [    LOAD_PIPES-1:0] pred_lq;
  store_pred_t      [    LOAD_PIPES-1:0] pred;
  mdp_train_t                            mdp_train;
  mdp_train_t                            mdp_cancel;
  head_op_t                              head_op;
  lq_barrier_t                           barrier;
  head_result_t                          head_result;
  logic                                  head_result_ready;
  head_result_t                          io_result;
  logic                                  io_result_ready;

  tnl_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .flush_i         (flush),
      .commit_ptr_i    (commit_ptr),
      .lq_alloc_i      (lq_alloc),
      .lq_head_i       (lq_head),
      .lq_tail_i       (lq_tail),
      .sq_head_i       (sq_head),
      .replay_claim_o  (replay_claim),
      .replay_o        (replay),
      .issue_upd_i     (issue_upd),
      .probe_i         (probe),
      .result_i        (result),
      .order_cancel_o  (order_cancel),
      .sta_i           (sta),
      .sta_done_o      (sta_done),
      .flush_request_o (flush_request),
      .std_valid_i     (std_valid),
      .std_sq_i        (std_sq),
      .walk_done_i     (walk_done),
      .walk_slot_free_i(walk_slot_free),
      .mshr_wake_i     (mshr_wake),
      .mshr_release_i  (mshr_release),
      .miss_grant_i    ('0),
      .kill_o          (),
      .line_event_i    (line_event),
      .mdp_pred_i         (mdp_pred),
      .pred_lq_i          (pred_lq),
      .pred_o             (pred),
      .mdp_train_o        (mdp_train),
      .mdp_cancel_o       (mdp_cancel),
      .head_op_o          (head_op),
      .barrier_o          (barrier),
      .head_result_i      (head_result),
      .head_result_ready_o(head_result_ready),
      .io_result_i        (io_result),
      .io_result_ready_o  (io_result_ready)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference state
  // ===========================================================================
  typedef struct {
    bit                        valid;
    bit                        is_load;
    longint                    uid;            // unique per allocation, tags pipe events
    longint                    seq;
    longint                    pos;
    longint                    sq_bound;       // SQ position after the youngest older store
    model_state_e              state;
    wait_reason_e              reason;
    int                        id;
    bit                        woken;
    int                        woken_at;
    bit                        error;
    bit                        wait_part;
    bit                        reported;
    bit                        issued;
    bit                        part_valid[2];
    logic [WORD_ADDR_BITS-1:0] part_word[2];
    logic [7:0]                part_mask[2];
    bit                        fwd_valid;
    longint                    fwd_oldest;
    bit                        read_memory;
    bit                        done_exc;
    logic [63:0]               vaddr;
    mem_size_e                 size;
    logic [PREG_BITS-1:0]      dest;
    bit                        sign;
    bit                        fp;
    int                        born;
    uop_type_e                 uop;
    amo_op_e                   amo_op;
    bit                        aq;
    bit                        rl;
    logic [3:0]                fence_pred;
    logic [3:0]                fence_succ;
    bit                        io;
    bit                        barrier;
    bit                        mark;
    bit                        pred_valid;
    longint                    pred_pos;
  } entry_t;

  typedef struct {
    longint seq;
    bit     is_store;
    longint pos;
    int     born;
  } rob_op_t;

  typedef struct {
    longint seq;
    bit     resolved;
    int     resolved_at;
  } store_t;

  // Pipe events scheduled by cycle
  typedef struct {
    bit            valid;
    longint        seq;
    lq_issue_upd_t upd;
  } upd_slot_t;

  typedef struct {
    bit        valid;
    longint    seq;
    lq_probe_t probe;
  } probe_slot_t;

  typedef struct {
    bit         valid;
    longint     seq;
    longint     fwd_pos;
    lq_result_t result;
  } result_slot_t;

  // Store-address search waiting for its answer
  typedef struct {
    bit        valid;
    bit        searches;
    longint    store_pos;
    longint    store_seq;
    mem_part_t part0;
    mem_part_t part1;
    longint    oldest;     // smallest violating sequence number, -1 if none
    longint    oldest_pos;
  } search_t;

  entry_t       ent             [LQ_ENTRIES];
  rob_op_t      rob_ops         [         $];
  store_t       stores          [longint];
  upd_slot_t    upd_ring        [      RING] [LOAD_PIPES];
  probe_slot_t  probe_ring      [      RING] [LOAD_PIPES];
  result_slot_t result_ring     [      RING] [LOAD_PIPES];
  bit           busy_ring       [      RING] [LOAD_PIPES];
  search_t      expect_ring     [      RING];
  bit           cancel_ring     [      RING] [LOAD_PIPES];
  sq_tag_t      cancel_sq_ring  [      RING] [LOAD_PIPES];
  bit           held_ring       [      RING] [LOAD_PIPES];
  sq_tag_t      held_sq_ring    [      RING] [LOAD_PIPES];
  mdp_train_t   cancel_train_ring [    RING];
  search_t      pending_search;
  longint       result_fwd_pos  [LOAD_PIPES];
  bit           claim_prev      [LOAD_PIPES];

  // event history by cycle, for the wake windows
  bit           hist_std        [   HISTORY] [SQ_ENTRIES];
  bit           hist_sta        [   HISTORY] [SQ_ENTRIES];
  bit           hist_walk       [   HISTORY] [         4];
  bit           hist_slot       [   HISTORY];
  bit           hist_mshr       [   HISTORY] [         8];
  bit           hist_mshr_error [   HISTORY] [         8];
  // A refused fill faults a load recorded in its window only for its own line
  logic [LINE_ADDR_BITS-1:0] hist_mshr_line [HISTORY] [8];
  logic [LINE_ADDR_BITS-1:0] recent_miss_line;
  bit           hist_release    [   HISTORY];

  longint       lq_head_pos;
  longint       lq_tail_pos;
  longint       sq_head_pos;
  longint       sq_tail_pos;
  longint       next_seq;
  longint       next_uid;
  longint       commit_seq;
  int           cycle;
  int           errors;
  int           replays;
  int           wakes_checked;
  int           violations_seen;
  int           searches_done;
  int           flushes;
  int           no_alloc_until;
  bit           draining;

  typedef struct {
    bit     valid;
    longint pos;
  } barrier_ref_t;

  typedef struct {
    bit           valid;
    flush_cause_e cause;
    longint       seq;
  } flush_ref_t;

  typedef struct {
    bit        valid;
    int        index;
    longint    uid;
    longint    sq_pos;
  } pred_slot_t;

  // Head op agent standing in for tnl_amo and tnl_io
  typedef struct {
    bit           busy;
    bit           presenting;
    int           delay;
    int           waited;
    int           index;
    longint       uid;
    longint       seq;
    bit           io;
    head_result_t result;
  } agent_t;

  barrier_ref_t barrier_now;
  barrier_ref_t barrier_next;
  agent_t       agent;
  bit           accepted_now;
  int           accepted_index;
  longint       accepted_uid;
  head_result_t accepted_result;
  bit           done_due;
  int           done_due_index;
  longint       done_due_uid;
  head_result_t done_due_result;
  bit           head_read_next;
  int           head_read_index;
  longint       head_read_uid;
  bit           head_read_now;
  int           head_read_now_index;
  longint       head_read_now_uid;
  longint       ll_hits          [$];
  flush_ref_t   ll_ring          [RING];
  flush_ref_t   pending_flush;
  pred_slot_t   pred_ring        [RING] [DISPATCH_WIDTH];
  bit           lookup_valid     [LOAD_PIPES];

  int           count_head       [8];
  int           count_io_head;
  int           count_done;
  int           count_barrier_kind [string];
  int           barrier_stops;
  int           barrier_wakes;
  int           marks_lq;
  int           marks_s2;
  int           marks_s3;
  int           ll_flushes;
  int           ll_head_hits;
  int           choice_both;
  int           choice_pending;
  int           preds_set;
  int           preds_answered;
  int           preds_bypassed;
  int           preds_resolved;
  int           preds_left;
  int           hits_dropped;
  int           cancels;
  int           cancel_trains;
  int           cancel_trains_dropped;
  int           trains;
  int           full_replays;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic entry_t empty_entry();
    entry_t e;
    e.valid       = 1'b0;
    e.is_load     = 1'b0;
    e.uid         = 0;
    e.seq         = 0;
    e.pos         = 0;
    e.sq_bound    = 0;
    e.state       = S_IDLE;
    e.reason      = WAIT_NONE;
    e.id          = 0;
    e.woken       = 1'b0;
    e.woken_at    = 0;
    e.error       = 1'b0;
    e.wait_part   = 1'b0;
    e.reported    = 1'b0;
    e.issued      = 1'b0;
    e.part_valid  = '{0, 0};
    e.part_word   = '{0, 0};
    e.part_mask   = '{0, 0};
    e.fwd_valid   = 1'b0;
    e.fwd_oldest  = 0;
    e.read_memory = 1'b0;
    e.done_exc    = 1'b0;
    e.vaddr       = '0;
    e.size        = SIZE_1;
    e.dest        = '0;
    e.sign        = 1'b0;
    e.fp          = 1'b0;
    e.born        = 0;
    e.uop         = UOP_LOAD;
    e.amo_op      = AMO_SWAP;
    e.aq          = 1'b0;
    e.rl          = 1'b0;
    e.fence_pred  = '0;
    e.fence_succ  = '0;
    e.io          = 1'b0;
    e.barrier     = 1'b0;
    e.mark        = 1'b0;
    e.pred_valid  = 1'b0;
    e.pred_pos    = 0;
    return e;
  endfunction

  function automatic rob_tag_t rob_of(longint seq);
    return '{wrap: 1'((seq / ROB_SIZE) % 2), idx: ROB_IDX_BITS'(seq % ROB_SIZE)};
  endfunction

  function automatic lq_tag_t lq_of(longint pos);
    return '{wrap: 1'((pos / LQ_ENTRIES) % 2), idx: LQ_IDX_BITS'(pos % LQ_ENTRIES)};
  endfunction

  function automatic sq_tag_t sq_of(longint pos);
    return '{wrap: 1'((pos / SQ_ENTRIES) % 2), idx: SQ_IDX_BITS'(pos % SQ_ENTRIES)};
  endfunction

  function automatic int bytes_of(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic bit split_of(logic [63:0] vaddr, mem_size_e size);
    return int'(vaddr[2:0]) + bytes_of(size) > 8;
  endfunction

  function automatic logic [15:0] mask_of(logic [63:0] vaddr, mem_size_e size);
    return 16'((1 << bytes_of(size)) - 1) << vaddr[2:0];
  endfunction

  function automatic bit overlap(mem_part_t a, bit b_valid, logic [WORD_ADDR_BITS-1:0] b_word,
                                 logic [7:0] b_mask);
    return a.valid && b_valid && a.word == b_word && (a.mask & b_mask) != 0;
  endfunction

  task automatic fail(string what);
    errors++;
    if (errors < 30) $display("[%0d] ERROR %s", cycle, what);
  endtask

  function automatic int ring(int at);
    return at % RING;
  endfunction

  function automatic int hist(int at);
    return at % HISTORY;
  endfunction

  // A store index still between the SQ head and the load's boundary
  function automatic bit store_gone(int index, longint bound);
    for (longint pos = sq_head_pos; pos < bound; pos++) begin
      if (int'(pos % SQ_ENTRIES) == index) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Events of cycle `at` that wake a wait of this reason and ID
  function automatic bit pulse_at(int at, wait_reason_e reason, int id, output bit error);
    error = 1'b0;
    if (at < 0) return 1'b0;
    case (reason)
      WAIT_STORE_DATA: return hist_std[hist(at)][id%SQ_ENTRIES];
      WAIT_STORE_ADDR: return hist_sta[hist(at)][id%SQ_ENTRIES];
      WAIT_WALK:       return hist_walk[hist(at)][id%4];
      WAIT_WALK_SLOT:  return hist_slot[hist(at)];
      WAIT_MSHR: begin
        error = hist_mshr_error[hist(at)][id%8];
        return hist_mshr[hist(at)][id%8];
      end
      WAIT_MSHR_FULL:  return hist_release[hist(at)];
      default:         return 1'b0;
    endcase
  endfunction

  // ===========================================================================
  // Input defaults
  // ===========================================================================
  task automatic drive_idle();
    flush          = '0;
    lq_alloc       = '0;
    issue_upd      = '0;
    probe          = '0;
    result         = '0;
    sta            = '0;
    std_valid      = 1'b0;
    std_sq         = '0;
    walk_done      = '0;
    walk_slot_free = 1'b0;
    mshr_wake      = '0;
    mshr_release   = 1'b0;
    line_event     = '0;
    mdp_pred       = '0;
    pred_lq        = '0;
    head_result    = '0;
    io_result      = '0;
  endtask

  task automatic model_clear();
    foreach (ent[i]) ent[i] = empty_entry();
    rob_ops.delete();
    stores.delete();
    foreach (upd_ring[r, p]) begin
      upd_ring[r][p]    = '{default: '0};
      probe_ring[r][p]  = '{default: '0};
      result_ring[r][p] = '{default: '0};
      busy_ring[r][p]   = 1'b0;
    end
    foreach (expect_ring[r]) expect_ring[r] = '{default: '0};
    foreach (cancel_ring[r, p]) begin
      cancel_ring[r][p]    = 1'b0;
      cancel_sq_ring[r][p] = '0;
      held_ring[r][p]      = 1'b0;
      held_sq_ring[r][p]   = '0;
    end
    foreach (cancel_train_ring[r]) cancel_train_ring[r] = '0;
    pending_search = '{default: '0};
    foreach (hist_slot[h]) begin
      hist_slot[h]    = 1'b0;
      hist_release[h] = 1'b0;
      foreach (hist_std[h][s]) begin
        hist_std[h][s] = 1'b0;
        hist_sta[h][s] = 1'b0;
      end
      foreach (hist_walk[h][w]) hist_walk[h][w] = 1'b0;
      foreach (hist_mshr[h][m]) begin
        hist_mshr[h][m]       = 1'b0;
        hist_mshr_error[h][m] = 1'b0;
        hist_mshr_line[h][m]  = '0;
      end
    end
    foreach (claim_prev[p]) claim_prev[p] = 1'b0;
    foreach (ll_ring[r]) ll_ring[r] = '{valid: 1'b0, cause: FLUSH_ORDER, seq: 0};
    foreach (pred_ring[r, k]) pred_ring[r][k] = '{default: '0};
    ll_hits.delete();
    barrier_now    = '{default: '0};
    barrier_next   = '{default: '0};
    agent          = '{default: '0};
    accepted_now   = 1'b0;
    done_due       = 1'b0;
    head_read_next = 1'b0;
    head_read_now  = 1'b0;
    pending_flush  = '{valid: 1'b0, cause: FLUSH_ORDER, seq: 0};
    flush_loser    = '{valid: 1'b0, cause: FLUSH_ORDER, seq: 0};
    lq_head_pos    = 0;
    recent_miss_line = '0;
    lq_tail_pos    = 0;
    sq_head_pos    = 0;
    sq_tail_pos    = 0;
    next_seq       = 100;
    commit_seq     = 100;
    no_alloc_until = 0;
  endtask

  task automatic drive_pointers();
    lq_head    = lq_of(lq_head_pos);
    lq_tail    = lq_of(lq_tail_pos);
    sq_head    = sq_of(sq_head_pos);
    commit_ptr = rob_of(commit_seq);
  endtask

  // ===========================================================================
  // Pipe model: schedule the events of one access starting in S0 at `start`
  // ===========================================================================
  task automatic schedule_access(int pipe, int index, int start, bit fault);
    bit           split;
    bit           finish;
    bit           first_waits;
    int           passes;
    wait_reason_e reasons     [10];
    bit           head_type;
    bit           blocked;
    bit           head_exc;
    reasons = '{
        WAIT_RETRY,
        WAIT_STORE_DATA,
        WAIT_STORE_LEAVE,
        WAIT_STORE_ADDR,
        WAIT_WALK,
        WAIT_WALK_SLOT,
        WAIT_MSHR,
        WAIT_MSHR_FULL,
        WAIT_HEAD,
        WAIT_BARRIER
    };
    head_type = ent[index].uop inside {UOP_AMO, UOP_LR, UOP_SC};
    blocked = ent[index].uop == UOP_LOAD && barrier_blocks(index, barrier_now);
    head_exc = head_type && ($urandom % 10 == 0);
    split = split_of(ent[index].vaddr, ent[index].size) && !fault;
    passes = split ? 2 : 1;
    if (blocked) barrier_stops++;

    upd_ring[ring(start+1)][pipe].valid = 1'b1;
    upd_ring[ring(start+1)][pipe].seq = ent[index].uid;
    upd_ring[ring(start+1)][pipe].upd = '0;
    upd_ring[ring(start+1)][pipe].upd.valid = 1'b1;
    upd_ring[ring(start+1)][pipe].upd.lq = lq_of(ent[index].pos);
    upd_ring[ring(start+1)][pipe].upd.dest = ent[index].dest;
    upd_ring[ring(start+1)][pipe].upd.vaddr = ent[index].vaddr;
    upd_ring[ring(start+1)][pipe].upd.size = ent[index].size;
    upd_ring[ring(start+1)][pipe].upd.sign = ent[index].sign;
    upd_ring[ring(start+1)][pipe].upd.fp = ent[index].fp;
    if (split) busy_ring[ring(start+1)][pipe] = 1'b1;

    finish = draining || fault || ($urandom % 3 == 0);
    first_waits = 1'b0;
    for (int part = 0; part < passes; part++) begin
      lq_result_t outcome;
      mem_part_t addr;
      logic [15:0] mask;
      mask       = mask_of(ent[index].vaddr, ent[index].size);
      addr.valid = 1'b1;
      addr.word  = WORD_ADDR_BITS'(ent[index].vaddr[43:3]) + WORD_ADDR_BITS'(part);
      addr.mask  = (part == 0) ? mask[7:0] : mask[15:8];
      if (!fault) begin
        probe_ring[ring(start+2+part)][pipe].valid       = 1'b1;
        probe_ring[ring(start+2+part)][pipe].seq         = ent[index].uid;
        probe_ring[ring(start+2+part)][pipe].probe.valid = 1'b1;
        probe_ring[ring(start+2+part)][pipe].probe.lq    = lq_of(ent[index].pos);
        probe_ring[ring(start+2+part)][pipe].probe.rob   = rob_of(ent[index].seq);
        probe_ring[ring(start+2+part)][pipe].probe.part  = 1'(part);
        probe_ring[ring(start+2+part)][pipe].probe.addr  = addr;
      end

      outcome       = '0;
      outcome.valid = 1'b1;
      outcome.lq    = lq_of(ent[index].pos);
      outcome.part  = 1'(part);
      outcome.addr  = fault ? '0 : addr;
      if (fault) begin
        outcome.completed = 1'b1;
        outcome.exc       = 1'b1;
        outcome.cause     = EXC_LOAD_ACCESS;
      end else if (part == passes - 1 && finish && !first_waits) begin
        outcome.completed = 1'b1;
        if ($urandom % 40 == 0) begin
          outcome.exc   = 1'b1;
          outcome.cause = EXC_LOAD_PAGE;
        end
      end else if (part == 0 && split && ($urandom % 2 == 0 || finish)) begin
        outcome.wait_reason = WAIT_NONE;
      end else if (part == 1 && first_waits && (finish || $urandom % 3 == 0)) begin
        // the first pass already named what the load waits for
        outcome.wait_reason = WAIT_NONE;
      end else begin
        outcome.wait_reason = reasons[$urandom%10];
        case (outcome.wait_reason)
          WAIT_STORE_DATA, WAIT_STORE_LEAVE, WAIT_STORE_ADDR: begin
            longint span;
            span = ent[index].sq_bound - sq_head_pos;
            outcome.wait_id = (span > 0)
                ? 7'((sq_head_pos + longint'($urandom % span)) % SQ_ENTRIES)
                : 7'($urandom % SQ_ENTRIES);
          end
          WAIT_WALK: outcome.wait_id = 7'($urandom % 4);
          WAIT_MSHR: outcome.wait_id = 7'($urandom % 8);
          default:   outcome.wait_id = 7'($urandom % 128);
        endcase
        if (part == 0) first_waits = 1'b1;
      end
      // a WAIT_HEAD load is an aligned I/O load
      if (outcome.wait_reason == WAIT_HEAD && split) outcome.wait_reason = WAIT_RETRY;
      outcome.io = outcome.wait_reason == WAIT_HEAD;

      // AMO, LR and SC resolve their address and wait for the head
      if (!fault && head_type) begin
        outcome.completed   = head_exc;
        outcome.exc         = head_exc;
        outcome.cause       = head_exc ? EXC_STORE_MISALIGNED : EXC_LOAD_ACCESS;
        outcome.wait_reason = head_exc ? WAIT_NONE : WAIT_HEAD;
        outcome.wait_id     = '0;
        outcome.io          = 1'b0;
      end else if (!fault && blocked && part == passes - 1) begin
        outcome.completed   = 1'b0;
        outcome.exc         = 1'b0;
        outcome.wait_reason = WAIT_BARRIER;
        outcome.wait_id     = '0;
        outcome.io          = 1'b0;
      end else if (!fault && blocked && outcome.completed) begin
        outcome.completed = 1'b0;
        outcome.exc       = 1'b0;
      end

      if (!fault && !head_type) begin
        longint span;
        span = ent[index].sq_bound - sq_head_pos;
        outcome.read_memory = 1'($urandom % 2);
        if (span > 0 && $urandom % 2 == 0) begin
          result_ring[ring(start+4+part)][pipe].fwd_pos = sq_head_pos + longint'($urandom % span);
          outcome.fwd_valid = 1'b1;
          outcome.fwd_oldest = sq_of(result_ring[ring(start+4+part)][pipe].fwd_pos);
        end
      end
      result_ring[ring(start + 4 + part)][pipe].valid  = 1'b1;
      result_ring[ring(start + 4 + part)][pipe].seq    = ent[index].uid;
      result_ring[ring(start + 4 + part)][pipe].result = outcome;
    end
  endtask

  // ===========================================================================
  // Checks on the outputs at the start of a cycle
  // ===========================================================================
  task automatic check_replays();
    check_done_replay();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (replay[p].valid && replay[p].done) begin
        if (p != 0) fail($sformatf("head result on pipe %0d", p));
        if (!claim_prev[p]) fail("head result without a claim");
        if (busy_ring[ring(cycle)][p]) fail("head result meets a second pass");
      end else if (replay[p].valid) begin
        int i;
        i = int'(replay[p].lq.idx);
        replays++;
        if (ent[i].reason == WAIT_MSHR_FULL) full_replays++;
        if (!claim_prev[p]) fail($sformatf("replay on pipe %0d without a claim", p));
        if (busy_ring[ring(cycle)][p]) fail($sformatf("replay on pipe %0d meets a second pass", p));
        if (i >= LQ_ENTRIES || !ent[i].valid) begin
          fail($sformatf("replay of free entry %0d", i));
          continue;
        end
        if (i % LOAD_PIPES != p) fail($sformatf("entry %0d replayed on pipe %0d", i, p));
        if (!ent[i].is_load) fail($sformatf("entry %0d is not a load", i));
        if (ent[i].state != S_WAIT || !ent[i].woken) begin
          fail($sformatf(
               "entry %0d replayed in state %0d woken %0d reason %0d",
               i,
               ent[i].state,
               ent[i].woken,
               ent[i].reason
               ));
        end
        if (replay[p].lq != lq_of(
                ent[i].pos
            ) || replay[p].rob != rob_of(
                ent[i].seq
            ) || replay[p].sq != sq_of(
                ent[i].sq_bound
            ) || replay[p].vaddr != ent[i].vaddr || replay[p].size != ent[i].size ||
                replay[p].dest != ent[i].dest) begin
          fail($sformatf("replay payload of entry %0d", i));
        end
        if (replay[p].exc != ent[i].error) fail($sformatf("replay exc of entry %0d", i));
        if (ent[i].error) begin
          logic [63:0] tval;
          tval = ent[i].wait_part ? ((ent[i].vaddr & ~64'h7) + 64'd8) : ent[i].vaddr;
          if (replay[p].cause != EXC_LOAD_ACCESS || replay[p].tval != tval) begin
            fail($sformatf("replay fault of entry %0d", i));
          end
        end
        wakes_checked++;
        ent[i].state       = S_PIPE;
        ent[i].woken       = 1'b0;
        ent[i].reported    = 1'b0;
        ent[i].part_valid  = '{0, 0};
        ent[i].fwd_valid   = 1'b0;
        ent[i].read_memory = 1'b0;
        ent[i].mark        = 1'b0;
        schedule_access(p, i, cycle, ent[i].error);
        ent[i].error = 1'b0;
      end
    end
  endtask

  flush_ref_t flush_loser;
  int         pending_hits[$];

  task automatic check_search();
    search_t expect_now;
    expect_now = expect_ring[ring(cycle)];
    expect_ring[ring(cycle)] = '{default: '0};
    if (sta_done.valid != expect_now.valid) begin
      fail($sformatf("sta_done valid %0d expected %0d", sta_done.valid, expect_now.valid));
    end else if (sta_done.valid && sta_done.sq != sq_of(expect_now.store_pos)) begin
      fail("sta_done tag");
    end
    if (expect_now.valid && expect_now.oldest >= 0) violations_seen++;
    check_train(expect_now);
    check_flush_choice(expect_now, flush_loser);
    if (expect_now.valid) searches_done++;
  endtask

  task automatic check_forgotten();
    foreach (ent[i]) begin
      if (ent[i].valid && ent[i].state == S_WAIT && ent[i].woken && !ent[i].reported
          && cycle - ent[i].woken_at > int'(WAKE_BOUND)) begin
        fail($sformatf("entry %0d woken at %0d never replayed", i, ent[i].woken_at));
        ent[i].reported = 1'b1;
      end
    end
  endtask

  // ===========================================================================
  // Search expectation, from the state at the start of the cycle
  // ===========================================================================
  function automatic bit stale(bit read_memory, bit fwd_valid, longint fwd_pos, longint store_pos);
    return read_memory || (fwd_valid && fwd_pos < store_pos);
  endfunction

  function automatic bit store_hits(search_t s, lq_probe_t q);
    return overlap(
        s.part0, 1'b1, q.addr.word, q.addr.mask
    ) || overlap(
        s.part1, 1'b1, q.addr.word, q.addr.mask
    );
  endfunction

  // Every younger overlapping load that is in the pipe or has finished is hit.
  // A load in S2 now, or of the same entry as a hit, is cancelled in S3 next.
  task automatic search_first(longint flush_seq, bit flushing);
    search_t s;
    s = '{default: '0};
    pending_search = s;
    if (!sta.valid) return;
    s.store_pos = sta_pos_of(sta.sq);
    s.store_seq = stores[s.store_pos].seq;
    if (flushing && s.store_seq >= flush_seq) return;
    s.valid    = 1'b1;
    s.searches = !sta.exc;
    s.part0    = sta.part0;
    s.part1    = sta.part1;
    s.oldest   = -1;
    pending_hits.delete();
    if (s.searches) begin
      foreach (ent[i]) begin
        if (!ent[i].valid || (flushing && ent[i].seq >= flush_seq)) continue;
        if (ent[i].seq <= s.store_seq) continue;
        if (ent[i].state != S_PIPE && ent[i].state != S_DONE) continue;
        for (int k = 0; k < 2; k++) begin
          if (overlap(
                  s.part0, ent[i].part_valid[k], ent[i].part_word[k], ent[i].part_mask[k]
              ) || overlap(
                  s.part1, ent[i].part_valid[k], ent[i].part_word[k], ent[i].part_mask[k]
              )) begin
            pending_hits.push_back(i);
            break;
          end
        end
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        longint seq;
        if (!probe[p].valid) continue;
        seq = ent[probe[p].lq.idx].seq;
        if (flushing && seq >= flush_seq) continue;
        if (seq <= s.store_seq) continue;
        if (store_hits(s, probe[p])) pending_hits.push_back(int'(probe[p].lq.idx));
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (!probe[p].valid) continue;
        foreach (pending_hits[n]) begin
          if (pending_hits[n] == int'(probe[p].lq.idx)) begin
            cancel_ring[ring(cycle+1)][p]    = 1'b1;
            cancel_sq_ring[ring(cycle+1)][p] = sq_of(s.store_pos);
          end
        end
      end
    end
    pending_search = s;
  endtask

  // Hits of the search cycle, kept if the load finished with stale data
  // before this cycle or its pass completes with stale data now
  task automatic select_hits(inout search_t s, input longint flush_seq, input bit flushing);
    foreach (pending_hits[n]) begin
      int i;
      bit keep;
      i = pending_hits[n];
      if (!ent[i].valid || (flushing && ent[i].seq >= flush_seq)) continue;
      keep = ent[i].state == S_DONE && !ent[i].done_exc
          && stale(ent[i].read_memory, ent[i].fwd_valid, ent[i].fwd_oldest, s.store_pos);
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (result[p].valid && int'(result[p].lq.idx) == i && result[p].completed
            && !result[p].exc
            && stale(result[p].read_memory, result[p].fwd_valid, result_fwd_pos[p], s.store_pos)) begin
          keep = 1'b1;
        end
      end
      if (!keep) begin
        hits_dropped++;
        continue;
      end
      if (s.oldest < 0 || ent[i].seq < s.oldest) begin
        s.oldest     = ent[i].seq;
        s.oldest_pos = ent[i].pos;
      end
    end
  endtask

  // A load now in S2 compared the SQ before the address was written, so it is
  // cancelled in S3 whatever the flush does
  task automatic search_second(longint flush_seq, bit flushing);
    search_t s;
    s = pending_search;
    if (!s.valid) return;
    if (s.searches) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (probe[p].valid && ent[probe[p].lq.idx].seq > s.store_seq && store_hits(s, probe[p])) begin
          cancel_ring[ring(cycle+1)][p]    = 1'b1;
          cancel_sq_ring[ring(cycle+1)][p] = sq_of(s.store_pos);
        end
      end
    end
    if (flushing && s.store_seq >= flush_seq) return;
    if (s.searches) select_hits(s, flush_seq, flushing);
    expect_ring[ring(cycle+1)] = s;
  endtask

  // The cancel of this cycle, checked and applied to the S3 pass of its pipe.
  // Its store is held for the result of the pass in the next cycle.
  task automatic check_cancel();
    mdp_train_t want_train;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      bit want;
      want = cancel_ring[ring(cycle)][p];
      cancel_ring[ring(cycle)][p] = 1'b0;
      if (order_cancel[p] != want) begin
        fail($sformatf("order_cancel on pipe %0d is %0d, expected %0d", p, order_cancel[p], want));
      end
      held_ring[ring(cycle+1)][p]    = want;
      held_sq_ring[ring(cycle+1)][p] = cancel_sq_ring[ring(cycle)][p];
      if (want) cancel_pass(p);
    end
    want_train = cancel_train_ring[ring(cycle)];
    cancel_train_ring[ring(cycle)] = '0;
    if (mdp_cancel.valid != want_train.valid) begin
      fail($sformatf("mdp_cancel valid %0d expected %0d", mdp_cancel.valid, want_train.valid));
    end else if (want_train.valid && (mdp_cancel.lq != want_train.lq || mdp_cancel.sq != want_train.sq)) begin
      fail($sformatf("mdp_cancel names lq %0d sq %0d, expected lq %0d sq %0d", mdp_cancel.lq.idx,
                     mdp_cancel.sq.idx, want_train.lq.idx, want_train.sq.idx));
    end
    if (mdp_cancel.valid) cancel_trains++;
  endtask

  // A pass cancelled in the previous cycle that shows WAIT_RETRY now trains
  // the predictor in the next cycle, from the lowest such pipe only
  task automatic cancel_train_expect(longint flush_seq, bit flushing);
    mdp_train_t pick;
    pick = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int i;
      bit held;
      held = held_ring[ring(cycle)][p];
      held_ring[ring(cycle)][p] = 1'b0;
      if (!held || !result[p].valid || result[p].wait_reason != WAIT_RETRY) continue;
      i = int'(result[p].lq.idx);
      if (!ent[i].valid || killed_now(ent[i].seq, flush_seq, flushing)) continue;
      if (pick.valid) begin
        cancel_trains_dropped++;
        continue;
      end
      pick = '{valid: 1'b1, lq: result[p].lq, sq: held_sq_ring[ring(cycle)][p]};
    end
    cancel_train_ring[ring(cycle+1)] = pick;
  endtask

  // The pipe turns a pass that would return data, or the open first pass of
  // a split load, into WAIT_RETRY. The second pass then reports nothing.
  task automatic cancel_pass(int p);
    result_slot_t r;
    r = result_ring[ring(cycle+1)][p];
    if (!r.valid || r.result.exc || r.result.wait_reason != WAIT_NONE) return;
    if (r.result.part && !r.result.completed) return;
    if (ent[r.result.lq.idx].uop != UOP_LOAD) return;
    cancels++;
    if (!r.result.part && !r.result.completed) begin
      result_slot_t second;
      second = result_ring[ring(cycle+2)][p];
      if (second.valid && second.seq == r.seq && second.result.part) begin
        second.result.completed   = 1'b0;
        second.result.exc         = 1'b0;
        second.result.wait_reason = WAIT_NONE;
        second.result.wait_id     = '0;
        second.result.io          = 1'b0;
        result_ring[ring(cycle+2)][p] = second;
      end
    end
    r.result.completed   = 1'b0;
    r.result.wait_reason = WAIT_RETRY;
    r.result.wait_id     = '0;
    result_ring[ring(cycle+1)][p] = r;
  endtask

  // ===========================================================================
  // Random stimulus for one cycle
  // ===========================================================================

  task automatic random_cycle(output longint flush_seq, output bit flushing);
    flushing  = 1'b0;
    flush_seq = 0;

    // Flush
    if (!draining && $urandom % 60 == 0 && next_seq > commit_seq) begin
      flushing    = 1'b1;
      flush_seq   = commit_seq + longint'($urandom % (next_seq - commit_seq + 1));
      flush.valid = 1'b1;
      flush.rob   = rob_of(flush_seq);
      flushes++;
    end

    // Wake events
    if ($urandom % 4 == 0) begin
      std_valid = 1'b1;
      std_sq    = sq_of(sq_head_pos + longint'($urandom % SQ_ENTRIES));
    end
    if ($urandom % 8 == 0) begin
      walk_done.valid = 1'b1;
      walk_done.id    = WALK_ID_BITS'($urandom % 4);
    end
    walk_slot_free = ($urandom % 10 == 0);
    if ($urandom % 5 == 0) begin
      mshr_wake.valid = 1'b1;
      mshr_wake.id    = MSHR_ID_BITS'($urandom % 8);
      mshr_wake.error = ($urandom % 8 == 0);
      mshr_wake.line  = ($urandom % 2 == 0) ? recent_miss_line : LINE_ADDR_BITS'({$urandom, $urandom});
    end
    mshr_release = ($urandom % 9 == 0);
    if ($urandom % 5 == 0) begin
      line_event.valid = 1'b1;
      line_event.kind  = ($urandom % 4 == 0) ? LINE_EVENT_DOWNGRADE : LINE_EVENT_INVAL;
      line_event.line  = LINE_ADDR_BITS'(BASE[43:6]) + LINE_ADDR_BITS'($urandom % 3);
    end

    // Store address
    if ($urandom % 3 == 0) random_store_address();
  endtask

  // A store still uncommitted resolves to an address near the loads
  task automatic random_store_address();
    longint pos;
    longint span;
    logic [63:0] addr;
    mem_size_e size;
    logic [15:0] mask;
    span = sq_tail_pos - sq_head_pos;
    if (span <= 0) return;
    pos = sq_head_pos + longint'($urandom % span);
    if (stores[pos].resolved) return;
    size = mem_size_e'($urandom % 4);
    addr = BASE + 64'($urandom % 128);

    // Half the stores land on a younger load that finished or is in the
    // pipe, because only loads that returned data are named and loads in S2
    // are cancelled
    if ($urandom % 2 == 0) begin
      logic [WORD_ADDR_BITS-1:0] words[$];
      foreach (ent[i]) begin
        if (ent[i].valid && ent[i].seq > stores[pos].seq && ent[i].state inside {S_DONE, S_PIPE}
            && ent[i].part_valid[0]) begin
          words.push_back(ent[i].part_word[0]);
        end
      end
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (probe[p].valid && ent[probe[p].lq.idx].seq > stores[pos].seq) begin
          words.push_back(probe[p].addr.word);
          words.push_back(probe[p].addr.word);
        end
      end
      if (words.size() > 0) addr = (64'(words[$urandom%words.size()]) << 3) + 64'($urandom % 8);
    end
    mask = mask_of(addr, size);
    sta.valid = 1'b1;
    sta.sq = sq_of(pos);
    sta.rob = rob_of(stores[pos].seq);
    sta.part0 = '{valid: 1'b1, word: WORD_ADDR_BITS'(addr[43:3]), mask: mask[7:0]};
    sta.part1 = '{
        valid: mask[15:8] != 0,
        word: WORD_ADDR_BITS'(addr[43:3]) + 1'b1,
        mask: mask[15:8]
    };
    sta.attr = PMA_MEM;
    sta.exc = ($urandom % 30 == 0);
    stores[pos].resolved = 1'b1;
    stores[pos].resolved_at = cycle;
  endtask

  // Core issue into a free slot, allocation, commit and SQ traffic
  task automatic random_core(longint flush_seq, bit flushing);
    // Issue a not yet issued load on a free pipe
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int pick;
      if (claim_prev[p] || busy_ring[ring(cycle)][p]) continue;
      if ($urandom % 3 != 0) continue;
      pick = -1;
      for (int n = 0; n < LQ_ENTRIES; n++) begin
        int i;
        i = int'((lq_head_pos + n) % LQ_ENTRIES);
        if (lq_head_pos + n >= lq_tail_pos) break;
        if (ent[i].valid && ent[i].uop != UOP_FENCE && ent[i].state == S_IDLE && !ent[i].issued
            && ent[i].born < cycle
            && !(flushing && ent[i].seq >= flush_seq) && $urandom % 2 == 0) begin
          pick = i;
          break;
        end
      end
      if (pick < 0) continue;
      // a two-pass access needs the next slot too, which a head result may claim
      if (split_of(ent[pick].vaddr, ent[pick].size)
          && (replay_claim[p] || (p == 0 && (head_result.valid || io_result.valid)))) continue;
      ent[pick].issued = 1'b1;
      schedule_access(p, pick, cycle, 1'b0);
    end

    // Allocation
    if (!draining && cycle >= no_alloc_until) begin
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if ($urandom % 3 == 0) begin
          // a store first, taking an SQ position and a ROB slot
          if (sq_tail_pos - sq_head_pos < SQ_ENTRIES && next_seq - commit_seq < ROB_SIZE / 2) begin
            stores[sq_tail_pos] = '{seq: next_seq, resolved: 1'b0, resolved_at: 0};
            rob_ops.push_back('{seq: next_seq, is_store: 1'b1, pos: sq_tail_pos, born: cycle});
            sq_tail_pos++;
            next_seq++;
          end
        end
        if ($urandom % 2 == 0 && lq_tail_pos - lq_head_pos < LQ_ENTRIES
            && next_seq - commit_seq < ROB_SIZE / 2) begin
          int          i;
          logic [63:0] vaddr;
          i                        = int'(lq_tail_pos % LQ_ENTRIES);
          lq_alloc[k].valid        = 1'b1;
          lq_alloc[k].lq           = lq_of(lq_tail_pos);
          lq_alloc[k].sq           = sq_of(sq_tail_pos);
          lq_alloc[k].uop.rob      = rob_of(next_seq);
          lq_alloc[k].uop.uop_type = random_uop();
          lq_alloc[k].uop.amo_op   = amo_op_e'($urandom % 9);
          lq_alloc[k].uop.aq       = ($urandom % 3 == 0);
          lq_alloc[k].uop.rl       = ($urandom % 3 == 0);
          lq_alloc[k].uop.fence_pred = 4'($urandom);
          lq_alloc[k].uop.fence_succ = 4'($urandom);
          lq_alloc[k].uop.fence_tso  = ($urandom % 6 == 0);
          vaddr                    = BASE + 64'($urandom % 128);
          ent[i]                   = empty_entry();
          ent[i].valid             = 1'b1;
          ent[i].is_load           = lq_alloc[k].uop.uop_type == UOP_LOAD;
          ent[i].uop               = lq_alloc[k].uop.uop_type;
          ent[i].amo_op            = lq_alloc[k].uop.amo_op;
          ent[i].aq                = lq_alloc[k].uop.aq;
          ent[i].rl                = lq_alloc[k].uop.rl;
          ent[i].fence_pred        = lq_alloc[k].uop.fence_tso ? 4'b0011 : lq_alloc[k].uop.fence_pred;
          ent[i].fence_succ        = lq_alloc[k].uop.fence_tso ? 4'b0011 : lq_alloc[k].uop.fence_succ;
          ent[i].born              = cycle;
          ent[i].sign              = 1'($urandom);
          ent[i].fp                = 1'($urandom);
          // successor bits {I, O, R, W}: R or I holds younger loads back
          case (ent[i].uop)
            UOP_FENCE: ent[i].barrier = (ent[i].fence_succ & 4'b1010) != 0;
            UOP_AMO, UOP_LR, UOP_SC: ent[i].barrier = ent[i].aq;
            default: ent[i].barrier = 1'b0;
          endcase
          if (ent[i].barrier) count_barrier(ent[i]);
          ent[i].seq               = next_seq;
          ent[i].uid               = next_uid++;
          ent[i].pos               = lq_tail_pos;
          ent[i].sq_bound          = sq_tail_pos;
          ent[i].state             = S_IDLE;
          ent[i].vaddr             = vaddr;
          ent[i].size              = mem_size_e'($urandom % 4);
          ent[i].dest              = PREG_BITS'($urandom);
          if (ent[i].uop inside {UOP_AMO, UOP_LR, UOP_SC}) begin
            ent[i].size  = ($urandom % 2 == 0) ? SIZE_4 : SIZE_8;
            ent[i].vaddr = vaddr & ~64'((1 << int'(ent[i].size)) - 1);
          end
          if (ent[i].uop == UOP_LOAD && $urandom % 3 == 0) schedule_pred(i, cycle);
          rob_ops.push_back('{seq: next_seq, is_store: 1'b0, pos: lq_tail_pos, born: cycle});
          lq_tail_pos++;
          next_seq++;
        end
      end
    end

    // SQ head leaves over committed stores
    if (sq_head_pos < sq_tail_pos && stores[sq_head_pos].seq < commit_seq && $urandom % 2 == 0) begin
      stores.delete(sq_head_pos);
      sq_head_pos++;
    end
  endtask

  // Commit up to four ops in order: a load once completed, other ops at once
  task automatic commit_ops(longint flush_seq, bit flushing);
    int count;
    count = 0;
    while (count < RETIRE_WIDTH && rob_ops.size() > 0 && $urandom % 4 != 0) begin
      rob_op_t op;
      op = rob_ops[0];
      if (flushing && op.seq >= flush_seq) break;
      if (op.born >= cycle) break;
      // a store completes only after its search has answered
      if (op.is_store && !(stores[op.pos].resolved && stores[op.pos].resolved_at + 2 < cycle))
        break;
      if (!op.is_store) begin
        int i;
        i = int'(op.pos % LQ_ENTRIES);
        if (ent[i].state != S_DONE) break;
        ent[i].valid = 1'b0;
        lq_head_pos++;
      end
      void'(rob_ops.pop_front());
      count++;
    end
    commit_seq = (rob_ops.size() > 0) ? rob_ops[0].seq : next_seq;
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic model_edge(longint flush_seq, bit flushing);
    int h;
    h = hist(cycle);

    // record this cycle's events
    foreach (hist_std[h][s]) begin
      hist_std[h][s] = std_valid && int'(std_sq.idx) == s;
      hist_sta[h][s] = sta.valid && int'(sta.sq.idx) == s;
    end
    foreach (hist_walk[h][w]) hist_walk[h][w] = walk_done.valid && int'(walk_done.id) == w;
    hist_slot[h]    = walk_slot_free || walk_done.valid;
    hist_release[h] = mshr_release;
    foreach (hist_mshr[h][m]) begin
      hist_mshr[h][m]       = mshr_wake.valid && int'(mshr_wake.id) == m;
      hist_mshr_error[h][m] = mshr_wake.valid && int'(mshr_wake.id) == m && mshr_wake.error;
      hist_mshr_line[h][m]  = mshr_wake.line;
    end

    apply_marks();
    pred_edge(flush_seq, flushing);

    // head result taken into pipe 0
    if (accepted_now && ent[accepted_index].valid && ent[accepted_index].uid == accepted_uid
        && !killed_now(ent[accepted_index].seq, flush_seq, flushing)) begin
      ent[accepted_index].state = S_PIPE;
      done_due                  = 1'b1;
      done_due_index         = accepted_index;
      done_due_uid           = accepted_uid;
      done_due_result        = accepted_result;
      if (ent[accepted_index].uop inside {UOP_AMO, UOP_LR} && !accepted_result.exc) begin
        head_read_next  = 1'b1;
        head_read_index = accepted_index;
        head_read_uid   = accepted_uid;
      end
    end

    // wake stored waiters
    foreach (ent[i]) begin
      bit error;
      bit hit;
      if (!ent[i].valid || ent[i].state != S_WAIT || ent[i].woken) continue;
      hit = pulse_at(cycle, ent[i].reason, ent[i].id, error);
      case (ent[i].reason)
        WAIT_STORE_DATA, WAIT_STORE_ADDR, WAIT_STORE_LEAVE:
        hit |= store_gone(ent[i].id % SQ_ENTRIES, ent[i].sq_bound);
        WAIT_BARRIER: begin
          hit = !barrier_blocks(i, barrier_now);
          if (hit) barrier_wakes++;
        end
        WAIT_RETRY: hit = 1'b1;
        default: ;
      endcase
      if (hit) begin
        ent[i].woken    = 1'b1;
        ent[i].woken_at = cycle;
        ent[i].error |= error;
      end
    end

    // issue updates, probes, results
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (issue_upd[p].valid) begin
        int i;
        i = int'(issue_upd[p].lq.idx);
        ent[i].state = S_PIPE;
      end
      if (probe[p].valid) begin
        int i;
        int k;
        i = int'(probe[p].lq.idx);
        k = int'(probe[p].part);
        ent[i].part_valid[k] = 1'b1;
        ent[i].part_word[k] = probe[p].addr.word;
        ent[i].part_mask[k] = probe[p].addr.mask;
      end
      if (result[p].valid) begin
        int         i;
        lq_result_t r;
        r = result[p];
        i = int'(r.lq.idx);
        if (r.addr.valid) begin
          ent[i].part_valid[r.part] = 1'b1;
          ent[i].part_word[r.part]  = r.addr.word;
          ent[i].part_mask[r.part]  = r.addr.mask;
        end
        if (r.fwd_valid) begin
          if (!ent[i].fwd_valid || result_fwd_pos[p] < ent[i].fwd_oldest) begin
            ent[i].fwd_oldest = result_fwd_pos[p];
          end
          ent[i].fwd_valid = 1'b1;
        end
        ent[i].read_memory |= r.read_memory;
        if (r.completed) begin
          ent[i].state    = S_DONE;
          ent[i].barrier  = 1'b0;
          ent[i].done_exc = r.exc;
        end else if (r.wait_reason != WAIT_NONE) begin
          bit error;
          bit hit;
          bit any_error;
          int window;
          ent[i].state     = S_WAIT;
          ent[i].reason    = r.wait_reason;
          ent[i].id        = int'(r.wait_id);
          ent[i].wait_part = r.part;
          ent[i].io        = r.wait_reason == WAIT_HEAD && r.io;
          ent[i].woken     = 1'b0;
          ent[i].reported  = 1'b0;
          window           = (r.wait_reason inside {WAIT_MSHR, WAIT_MSHR_FULL}) ? 1 : 3;
          hit              = (r.wait_reason == WAIT_RETRY);
          any_error        = 1'b0;
          if (r.wait_reason == WAIT_MSHR) begin
            recent_miss_line = r.addr.word[WORD_ADDR_BITS-1:LINE_OFF_BITS-WORD_OFF_BITS];
          end
          for (int age = 0; age <= window; age++) begin
            if (pulse_at(cycle - age, r.wait_reason, int'(r.wait_id), error)) begin
              hit = 1'b1;
              if (cycle - age >= 0 && r.wait_reason == WAIT_MSHR
                  && hist_mshr_line[hist(cycle - age)][int'(r.wait_id) % 8]
                     != r.addr.word[WORD_ADDR_BITS-1:LINE_OFF_BITS-WORD_OFF_BITS]) begin
                error = 1'b0;
              end
              any_error |= error;
            end
          end
          if (hit) begin
            ent[i].woken    = 1'b1;
            ent[i].woken_at = cycle;
            ent[i].error |= any_error;
          end
        end
      end
    end

    // flush
    if (flushing) begin
      foreach (ent[i]) begin
        if (ent[i].valid && ent[i].seq >= flush_seq) ent[i].valid = 1'b0;
      end
      while (rob_ops.size() > 0 && rob_ops[$].seq >= flush_seq) begin
        rob_op_t op;
        op = rob_ops.pop_back();
        if (op.is_store) begin
          stores.delete(op.pos);
          sq_tail_pos = op.pos;
        end else begin
          lq_tail_pos = op.pos;
        end
      end
      next_seq       = flush_seq;
      no_alloc_until = cycle + 3;
    end

    barrier_now         = barrier_next;
    head_read_now       = head_read_next;
    head_read_now_index = head_read_index;
    head_read_now_uid   = head_read_uid;
    head_read_next      = 1'b0;
    pending_flush       = flush_loser;
    if (killed_now(pending_flush.seq, flush_seq, flushing)) pending_flush.valid = 1'b0;
    flush_loser = '{valid: 1'b0, cause: FLUSH_ORDER, seq: 0};
  endtask

  function automatic longint sta_pos_of(sq_tag_t tag);
    longint pos;
    pos = sq_head_pos;
    while (sq_of(pos) != tag) pos++;
    return pos;
  endfunction

  // ===========================================================================
  // Drive the scheduled pipe events of this cycle
  // ===========================================================================
  int trace_index = -1;

  task automatic drive_pipes();
    if (trace_index >= 0) begin
      for (int p = 0; p < LOAD_PIPES; p++) begin
        if (replay[p].valid && int'(replay[p].lq.idx) == trace_index)
          $display("[%0d] trace replay p%0d", cycle, p);
        if (upd_ring[ring(
                cycle
            )][p].valid && int'(upd_ring[ring(
                cycle
            )][p].upd.lq.idx) == trace_index)
          $display(
              "[%0d] trace upd p%0d uid %0d ent uid %0d valid %0d",
              cycle,
              p,
              upd_ring[ring(
                  cycle
              )][p].seq,
              ent[trace_index].uid,
              ent[trace_index].valid
          );
        if (result_ring[ring(
                cycle
            )][p].valid && int'(result_ring[ring(
                cycle
            )][p].result.lq.idx) == trace_index)
          $display(
              "[%0d] trace result p%0d uid %0d completed %0d wait %0d",
              cycle,
              p,
              result_ring[ring(
                  cycle
              )][p].seq,
              result_ring[ring(
                  cycle
              )][p].result.completed,
              result_ring[ring(
                  cycle
              )][p].result.wait_reason
          );
      end
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      upd_slot_t    u;
      probe_slot_t  q;
      result_slot_t r;
      u = upd_ring[ring(cycle)][p];
      q = probe_ring[ring(cycle)][p];
      r = result_ring[ring(cycle)][p];
      upd_ring[ring(cycle)][p]    = '{default: '0};
      probe_ring[ring(cycle)][p]  = '{default: '0};
      result_ring[ring(cycle)][p] = '{default: '0};
      // accesses of killed loads vanish with them
      if (u.valid && ent[u.upd.lq.idx].valid && ent[u.upd.lq.idx].uid == u.seq)
        issue_upd[p] = u.upd;
      if (q.valid && ent[q.probe.lq.idx].valid && ent[q.probe.lq.idx].uid == q.seq)
        probe[p] = q.probe;
      if (r.valid && ent[r.result.lq.idx].valid && ent[r.result.lq.idx].uid == r.seq) begin
        result[p]         = r.result;
        result_fwd_pos[p] = r.fwd_pos;
      end
    end
  endtask

  // ===========================================================================
  // Ops at the ROB head, barriers, load-load order and prediction
  // ===========================================================================
  function automatic uop_type_e random_uop();
    int r;
    r = $urandom % 30;
    if (r < 2) return UOP_FENCE;
    if (r == 2) return UOP_AMO;
    if (r == 3) return UOP_LR;
    if (r == 4) return UOP_SC;
    return UOP_LOAD;
  endfunction

  task automatic count_barrier(entry_t e);
    string kind;
    case (e.uop)
      UOP_AMO: kind = "amo aq";
      UOP_LR:  kind = "lr aq";
      UOP_SC:  kind = "sc aq";
      default: kind = (e.fence_succ == 4'b0011 && e.fence_pred == 4'b0011) ? "fence tso or rw,rw"
                    : e.fence_succ[1] ? "fence succ r" : "fence succ i";
    endcase
    if (!count_barrier_kind.exists(kind)) count_barrier_kind[kind] = 0;
    count_barrier_kind[kind]++;
  endtask

  // A load behind the oldest barrier that is not done
  function automatic bit barrier_blocks(int index, barrier_ref_t b);
    return b.valid && b.pos < ent[index].pos;
  endfunction

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(logic [WORD_ADDR_BITS-1:0] word);
    return word[WORD_ADDR_BITS-1:3];
  endfunction

  function automatic bit entry_in_line(int i, logic [LINE_ADDR_BITS-1:0] line);
    for (int k = 0; k < 2; k++) begin
      if (ent[i].part_valid[k] && line_of(ent[i].part_word[k]) == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit killed_now(longint seq, longint flush_seq, bit flushing);
    return flushing && seq >= flush_seq;
  endfunction

  // Oldest live barrier at the start of this cycle, after this cycle's kill
  task automatic barrier_expect(longint flush_seq, bit flushing);
    barrier_next = '{valid: 1'b0, pos: 0};
    foreach (ent[i]) begin
      if (!ent[i].valid || !ent[i].barrier || ent[i].born >= cycle) continue;
      if (killed_now(ent[i].seq, flush_seq, flushing)) continue;
      if (!barrier_next.valid || ent[i].pos < barrier_next.pos) begin
        barrier_next = '{valid: 1'b1, pos: ent[i].pos};
      end
    end
  endtask

  task automatic check_barrier();
    if (barrier.valid != barrier_now.valid) begin
      fail($sformatf("barrier valid %0d expected %0d", barrier.valid, barrier_now.valid));
    end else if (barrier.valid && barrier.lq != lq_of(barrier_now.pos)) begin
      fail($sformatf("barrier names %0d expected pos %0d", barrier.lq.idx, barrier_now.pos));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Head op
  // ---------------------------------------------------------------------------
  task automatic check_head_op(longint flush_seq, bit flushing);
    int     h;
    bit     want;
    entry_t e;
    h = int'(lq_head_pos % LQ_ENTRIES);
    e = ent[h];
    want = lq_head_pos < lq_tail_pos && e.valid && e.born < cycle && e.seq == commit_seq
          && !killed_now(e.seq, flush_seq, flushing)
          && ((e.uop == UOP_FENCE && e.state == S_IDLE)
              || (e.state == S_WAIT && e.reason == WAIT_HEAD));
    if (head_op.valid != want) begin
      fail($sformatf("head_op valid %0d expected %0d (pos %0d seq %0d commit %0d)", head_op.valid,
                     want, lq_head_pos, e.seq, commit_seq));
      return;
    end
    if (!want) return;
    if (head_op.lq != lq_of(e.pos) || head_op.rob != rob_of(e.seq) || head_op.uop_type != e.uop
        || head_op.fence_pred != e.fence_pred || head_op.fence_succ != e.fence_succ
        || head_op.aq != e.aq || head_op.rl != e.rl || head_op.amo_op != e.amo_op
        || head_op.sq != sq_of(e.sq_bound)) begin
      fail($sformatf("head_op fields of pos %0d", e.pos));
    end
    if (e.uop != UOP_FENCE && (head_op.io != e.io || head_op.vaddr != e.vaddr
        || head_op.size != e.size || head_op.sign != e.sign || head_op.fp != e.fp
        || head_op.dest != e.dest || head_op.word != e.part_word[0]
        || head_op.mask != e.part_mask[0])) begin
      fail($sformatf("head_op payload of pos %0d", e.pos));
    end
  endtask

  // Present the result of the captured op until it is taken
  task automatic agent_drive(longint flush_seq, bit flushing);
    if (!agent.busy) return;
    if (killed_now(agent.seq, flush_seq, flushing) || !ent[agent.index].valid
        || ent[agent.index].uid != agent.uid) begin
      agent.busy = 1'b0;
      return;
    end
    if (!agent.presenting) begin
      if (agent.delay > 0) begin
        agent.delay--;
        return;
      end
      agent.presenting = 1'b1;
      agent.waited     = 0;
    end
    if (agent.io) io_result = agent.result;
    else head_result = agent.result;
  endtask

  // After the inputs settle: the slot answer, then a new op to capture
  task automatic agent_sample(longint flush_seq, bit flushing);
    bit taken;
    accepted_now = 1'b0;
    taken        = 1'b0;
    if (agent.busy && agent.presenting) begin
      if ((agent.io ? head_result_ready : io_result_ready)) fail("ready of the idle result port");
      taken = agent.io ? io_result_ready : head_result_ready;
      if (taken) begin
        accepted_now    = 1'b1;
        accepted_index  = agent.index;
        accepted_uid    = agent.uid;
        accepted_result = agent.result;
        agent.busy      = 1'b0;
        count_done++;
      end else if (++agent.waited > 2) begin
        fail($sformatf("head result for pos %0d waited %0d cycles", ent[agent.index].pos,
                       agent.waited));
      end
    end else if (head_result_ready || io_result_ready) begin
      fail("result ready without a result");
    end
    if (!agent.busy && !taken && head_op.valid) begin
      int     i;
      entry_t e;
      i = int'(head_op.lq.idx);
      e = ent[i];
      agent.busy          = 1'b1;
      agent.presenting    = 1'b0;
      agent.delay         = $urandom % 4;
      agent.index         = i;
      agent.uid           = e.uid;
      agent.seq           = e.seq;
      agent.io            = e.uop == UOP_LOAD;
      agent.result        = '0;
      agent.result.valid  = 1'b1;
      agent.result.lq     = head_op.lq;
      agent.result.rob    = head_op.rob;
      agent.result.dest   = e.dest;
      agent.result.wb     = e.uop != UOP_FENCE;
      agent.result.data   = {$urandom, $urandom};
      if (e.uop != UOP_FENCE && $urandom % 12 == 0) begin
        agent.result.exc   = 1'b1;
        agent.result.wb    = 1'b0;
        agent.result.cause = (e.uop == UOP_LOAD) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
        agent.result.tval  = e.vaddr;
      end
      count_head[int'(e.uop)]++;
      if (agent.io) count_io_head++;
    end
  endtask

  // The result leaves through pipe 0 and completes at S3
  task automatic schedule_done(int index, int start, head_result_t r);
    result_ring[ring(start+4)][0].valid  = 1'b1;
    result_ring[ring(start+4)][0].seq    = ent[index].uid;
    result_ring[ring(start+4)][0].fwd_pos = 0;
    result_ring[ring(start+4)][0].result = '0;
    result_ring[ring(start+4)][0].result.valid = 1'b1;
    result_ring[ring(start+4)][0].result.lq = lq_of(ent[index].pos);
    result_ring[ring(start+4)][0].result.completed = 1'b1;
    result_ring[ring(start+4)][0].result.exc = r.exc;
    result_ring[ring(start+4)][0].result.cause = r.cause;
    result_ring[ring(start+4)][0].result.tval = r.tval;
  endtask

  task automatic check_done_replay();
    bit want;
    want = done_due;
    done_due = 1'b0;
    if (replay[0].valid && replay[0].done) begin
      int i;
      i = int'(replay[0].lq.idx);
      if (!want || i != done_due_index) begin
        fail("head result replay without an accepted result");
        return;
      end
      if (replay[0].rob != done_due_result.rob || replay[0].dest != done_due_result.dest
          || replay[0].wb != done_due_result.wb || replay[0].data != done_due_result.data
          || replay[0].exc != done_due_result.exc
          || (replay[0].exc && (replay[0].cause != done_due_result.cause
                                || replay[0].tval != done_due_result.tval))) begin
        fail($sformatf("head result replay payload of pos %0d", ent[i].pos));
      end
      schedule_done(i, cycle, done_due_result);
    end else if (want && ent[done_due_index].valid && ent[done_due_index].uid == done_due_uid) begin
      fail($sformatf("accepted head result of pos %0d not replayed", ent[done_due_index].pos));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Load-load search
  // ---------------------------------------------------------------------------
  // Hits of this cycle's ports against the state at its start
  task automatic ll_search(longint flush_seq, bit flushing);
    longint hits[$];
    int     port_count;
    longint port_pos [LOAD_PIPES+1];
    logic [LINE_ADDR_BITS-1:0] port_line[LOAD_PIPES+1];
    port_count = 0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int i;
      if (!probe[p].valid) continue;
      i = int'(probe[p].lq.idx);
      if (killed_now(ent[i].seq, flush_seq, flushing)) continue;
      port_pos[port_count]  = ent[i].pos;
      port_line[port_count] = line_of(probe[p].addr.word);
      port_count++;
    end
    if (head_read_now && ent[head_read_now_index].valid
        && ent[head_read_now_index].uid == head_read_now_uid
        && !killed_now(ent[head_read_now_index].seq, flush_seq, flushing)) begin
      port_pos[port_count]  = ent[head_read_now_index].pos;
      port_line[port_count] = line_of(ent[head_read_now_index].part_word[0]);
      port_count++;
    end
    foreach (ent[i]) begin
      if (!ent[i].valid || ent[i].state != S_DONE || !ent[i].mark) continue;
      if (killed_now(ent[i].seq, flush_seq, flushing)) continue;
      for (int q = 0; q < port_count; q++) begin
        if (ent[i].pos > port_pos[q] && entry_in_line(i, port_line[q])) begin
          hits.push_back(ent[i].uid);
          if (q == port_count - 1 && head_read_now) ll_head_hits++;
          break;
        end
      end
    end
    ll_hits = hits;
  endtask

  // Oldest hit of last cycle that is still alive
  task automatic ll_select(longint flush_seq, bit flushing, longint hits[$]);
    flush_ref_t pick;
    pick = '{valid: 1'b0, cause: FLUSH_LOAD_LOAD, seq: 0};
    foreach (ent[i]) begin
      bit listed;
      listed = 1'b0;
      foreach (hits[n]) listed |= hits[n] == ent[i].uid;
      if (!ent[i].valid || !listed) continue;
      if (killed_now(ent[i].seq, flush_seq, flushing)) continue;
      if (!pick.valid || ent[i].seq < pick.seq) pick = '{valid: 1'b1, cause: FLUSH_LOAD_LOAD, seq: ent[i].seq};
    end
    ll_ring[ring(cycle+1)] = pick;
  endtask

  function automatic flush_ref_t older_ref(flush_ref_t a, flush_ref_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return (b.seq < a.seq) ? b : a;
  endfunction

  // Older ROB index first; on a tie the kept one, then the ordering flush
  task automatic check_flush_choice(search_t order_now, output flush_ref_t loser);
    flush_ref_t order;
    flush_ref_t load_load;
    flush_ref_t winner;
    order     = '{valid: order_now.valid && order_now.oldest >= 0, cause: FLUSH_ORDER,
                  seq: order_now.oldest};
    load_load = ll_ring[ring(cycle)];
    ll_ring[ring(cycle)] = '{valid: 1'b0, cause: FLUSH_ORDER, seq: 0};
    if (order.valid && load_load.valid) choice_both++;
    if (pending_flush.valid && !(order.valid && order.seq < pending_flush.seq)
        && !(load_load.valid && load_load.seq < pending_flush.seq)) begin
      winner = pending_flush;
      loser  = older_ref(order, load_load);
      choice_pending++;
    end else if (order.valid && !(load_load.valid && load_load.seq < order.seq)) begin
      winner = order;
      loser  = older_ref(load_load, pending_flush);
    end else begin
      winner = load_load;
      loser  = older_ref(order, pending_flush);
    end
    if (flush_request.valid != winner.valid) begin
      fail($sformatf("flush_request valid %0d expected %0d (order %0d ll %0d kept %0d)",
                     flush_request.valid, winner.valid, order.valid, load_load.valid,
                     pending_flush.valid));
    end else if (winner.valid && (flush_request.rob != rob_of(winner.seq)
                                  || flush_request.cause != winner.cause)) begin
      fail($sformatf("flush_request rob %0d cause %0d expected seq %0d cause %0d",
                     flush_request.rob.idx, flush_request.cause, winner.seq, winner.cause));
    end
    if (flush_request.valid && flush_request.cause == FLUSH_LOAD_LOAD) ll_flushes++;
  endtask

  // Marks of this cycle's line event, before the pipe events update the entries
  task automatic apply_marks();
    logic [LINE_ADDR_BITS-1:0] line;
    if (!line_event.valid || line_event.kind != LINE_EVENT_INVAL) return;
    line = line_event.line;
    foreach (ent[i]) begin
      if (ent[i].valid && entry_in_line(i, line)) begin
        if (!ent[i].mark && ent[i].state == S_DONE) marks_lq++;
        ent[i].mark = 1'b1;
      end
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (probe[p].valid && line_of(probe[p].addr.word) == line) begin
        ent[probe[p].lq.idx].mark = 1'b1;
        marks_s2++;
      end
      if (result[p].valid && result[p].addr.valid && line_of(result[p].addr.word) == line) begin
        ent[result[p].lq.idx].mark = 1'b1;
        marks_s3++;
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Store-set prediction
  // ---------------------------------------------------------------------------
  task automatic schedule_pred(int index, int at);
    int     delay;
    longint pos;
    longint span;
    delay = 1 + int'($urandom % 2);
    span  = ent[index].sq_bound - sq_head_pos;
    if (span > 0 && $urandom % 4 != 0) begin
      pos = sq_head_pos + longint'($urandom % span);
    end else if (ent[index].sq_bound + 3 - sq_head_pos <= longint'(SQ_ENTRIES)) begin
      pos = ent[index].sq_bound + longint'($urandom % 3);
    end else begin
      return;
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (!pred_ring[ring(at+delay)][k].valid) begin
        pred_ring[ring(at+delay)][k] = '{valid: 1'b1, index: index, uid: ent[index].uid, sq_pos: pos};
        return;
      end
    end
  endtask

  function automatic bit store_live(longint pos, longint bound);
    return pos >= sq_head_pos && pos < bound;
  endfunction

  // Predictions of this cycle and the lookups of two random entries
  task automatic drive_preds();
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      pred_slot_t slot;
      slot = pred_ring[ring(cycle)][k];
      pred_ring[ring(cycle)][k] = '{default: '0};
      if (!slot.valid) continue;
      mdp_pred[k].valid = 1'b1;
      mdp_pred[k].lq    = lq_of(ent[slot.index].uid == slot.uid ? ent[slot.index].pos
                                                                : ent[slot.index].pos + LQ_ENTRIES);
      mdp_pred[k].sq    = sq_of(slot.sq_pos);
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      lookup_valid[p] = 1'b0;
      for (int n = 0; n < 4; n++) begin
        int i;
        i = int'($urandom % LQ_ENTRIES);
        if (ent[i].valid && ent[i].born < cycle) begin
          pred_lq[p]      = lq_of(ent[i].pos);
          lookup_valid[p] = 1'b1;
          break;
        end
      end
    end
  endtask

  task automatic check_preds();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      int     i;
      bit     want;
      longint pos;
      if (!lookup_valid[p]) continue;
      i      = int'(pred_lq[p].idx);
      want = ent[i].pred_valid && store_live(ent[i].pred_pos, ent[i].sq_bound);
      pos    = ent[i].pred_pos;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (mdp_pred[k].valid && mdp_pred[k].lq == pred_lq[p]) begin
          want = 1'b1;
          pos    = sta_pos_near(mdp_pred[k].sq, ent[i].sq_bound);
          preds_bypassed++;
        end
      end
      if (pred[p].valid != want) begin
        fail($sformatf("pred for pos %0d valid %0d expected %0d (set %0d store %0d bound %0d head %0d)",
                       ent[i].pos, pred[p].valid, want, ent[i].pred_valid, ent[i].pred_pos,
                       ent[i].sq_bound, sq_head_pos));
      end else if (want && pred[p].sq != sq_of(pos)) begin
        fail($sformatf("pred for pos %0d names the wrong store", ent[i].pos));
      end
      if (want) preds_answered++;
    end
  endtask

  // Position of an SQ tag near a load's boundary
  function automatic longint sta_pos_near(sq_tag_t tag, longint bound);
    for (longint pos = bound - longint'(SQ_ENTRIES); pos < bound + longint'(SQ_ENTRIES); pos++) begin
      if (pos >= 0 && sq_of(pos) == tag) return pos;
    end
    return -1;
  endfunction

  // Clear when the store left, then write
  task automatic pred_edge(longint flush_seq, bit flushing);
    foreach (ent[i]) begin
      if (!ent[i].valid || !ent[i].pred_valid) continue;
      // A written address keeps the prediction, because older stores may still block
      if (sta_done.valid && sta_done.sq == sq_of(ent[i].pred_pos)
          && store_live(ent[i].pred_pos, ent[i].sq_bound)) begin
        preds_resolved++;
      end else if (!store_live(ent[i].pred_pos, ent[i].sq_bound)) begin
        ent[i].pred_valid = 1'b0;
        preds_left++;
      end
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      int i;
      if (!mdp_pred[k].valid) continue;
      i = int'(mdp_pred[k].lq.idx);
      if (!ent[i].valid || ent[i].born >= cycle || lq_of(ent[i].pos) != mdp_pred[k].lq) continue;
      if (killed_now(ent[i].seq, flush_seq, flushing)) continue;
      ent[i].pred_valid = 1'b1;
      ent[i].pred_pos   = sta_pos_near(mdp_pred[k].sq, ent[i].sq_bound);
      preds_set++;
    end
  endtask

  task automatic check_train(search_t order_now);
    bit want;
    want = order_now.valid && order_now.oldest >= 0;
    if (mdp_train.valid != want) begin
      fail($sformatf("mdp_train valid %0d expected %0d", mdp_train.valid, want));
    end else if (want && (mdp_train.lq != lq_of(order_now.oldest_pos)
                            || mdp_train.sq != sq_of(order_now.store_pos))) begin
      fail("mdp_train names the wrong load or store");
    end
    if (mdp_train.valid) trains++;
  endtask

  // ===========================================================================
  // Main loop
  // ===========================================================================
  task automatic run_random(int cycles);
    int stop;
    stop = cycle + cycles;
    while (cycle < stop + int'(DRAIN)) begin
      longint flush_seq;
      bit     flushing;
      if (cycle >= stop) draining = 1'b1;
      if (draining && lq_head_pos == lq_tail_pos && cycle > stop + 50) break;

      // Reset in mid-traffic, with traffic again in the first cycle after it
      if (cycle == stop - cycles / 2) begin
        $display("tb_lq: reset at cycle %0d with %0d entries in flight", cycle,
                 lq_tail_pos - lq_head_pos);
        reset_dut();
      end

      drive_idle();
      check_barrier();
      check_replays();
      check_search();
      check_cancel();
      check_forgotten();
      random_cycle(flush_seq, flushing);
      barrier_expect(flush_seq, flushing);
      agent_drive(flush_seq, flushing);
      drive_preds();
      drive_pipes();
      cancel_train_expect(flush_seq, flushing);
      random_core(flush_seq, flushing);
      commit_ops(flush_seq, flushing);
      drive_pointers();
      #1;
      check_head_op(flush_seq, flushing);
      agent_sample(flush_seq, flushing);
      check_preds();
      begin
        longint previous_hits[$];
        previous_hits = ll_hits;
        ll_select(flush_seq, flushing, previous_hits);
        ll_search(flush_seq, flushing);
      end
      search_second(flush_seq, flushing);
      search_first(flush_seq, flushing);
      foreach (claim_prev[p]) begin
        claim_prev[p]             = replay_claim[p];
        busy_ring[ring(cycle)][p] = 1'b0;
      end
      @(posedge clk);
      model_edge(flush_seq, flushing);
      cycle++;
      @(negedge clk);
    end
    if (lq_head_pos != lq_tail_pos) begin
      fail($sformatf("%0d entries never retired", lq_tail_pos - lq_head_pos));
      foreach (ent[i]) begin
        if (ent[i].valid) begin
          $display(
              "  entry %0d seq %0d load %0d state %0d reason %0d id %0d woken %0d issued %0d dut state %0d",
              i, ent[i].seq, ent[i].is_load, ent[i].state, ent[i].reason, ent[i].id, ent[i].woken,
              ent[i].issued, u_dut.u_ctrl.state_q[i]);
        end
      end
    end
  endtask

  task automatic reset_dut();
    drive_idle();
    model_clear();
    drive_pointers();
    rst_n = 1'b0;
    repeat (2) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($value$plusargs("trace=%d", trace_index));
    void'($urandom(seed));
    errors          = 0;
    foreach (count_head[k]) count_head[k] = 0;
    count_io_head   = 0;
    count_done      = 0;
    barrier_stops   = 0;
    barrier_wakes   = 0;
    marks_lq        = 0;
    marks_s2        = 0;
    marks_s3        = 0;
    ll_flushes      = 0;
    ll_head_hits    = 0;
    choice_both     = 0;
    choice_pending  = 0;
    preds_set       = 0;
    preds_answered  = 0;
    preds_bypassed  = 0;
    preds_resolved  = 0;
    preds_left      = 0;
    hits_dropped    = 0;
    cancels         = 0;
    cancel_trains   = 0;
    cancel_trains_dropped = 0;
    trains          = 0;
    full_replays    = 0;
    next_uid        = 1;
    replays         = 0;
    wakes_checked   = 0;
    violations_seen = 0;
    searches_done   = 0;
    flushes         = 0;
    cycle           = 0;
    draining        = 1'b0;

    reset_dut();
    if (LQ_ENTRIES >= 5) begin
      run_directed();
      reset_dut();
    end else begin
      $display("tb_lq: the directed store-address cases need five LQ entries, random only");
    end
    run_random(CYCLES);

    $display(
        "tb_lq LQ %0d SQ %0d pipes %0d: %0d cycles, %0d replays, %0d searches, %0d violations, %0d flushes",
        LQ_ENTRIES, SQ_ENTRIES, LOAD_PIPES, cycle, replays, searches_done, violations_seen,
        flushes);
    $display("  head ops: fence %0d amo %0d lr %0d sc %0d io %0d, results through pipe 0 %0d",
             count_head[int'(UOP_FENCE)], count_head[int'(UOP_AMO)], count_head[int'(UOP_LR)],
             count_head[int'(UOP_SC)], count_io_head, count_done);
    foreach (count_barrier_kind[kind]) $display("  barrier %s: %0d", kind, count_barrier_kind[kind]);
    $display("  barrier stops %0d wakes %0d", barrier_stops, barrier_wakes);
    $display("  marks: entry %0d, S2 %0d, S3 %0d; load-load flushes %0d (head port hits %0d)",
             marks_lq, marks_s2, marks_s3, ll_flushes, ll_head_hits);
    // Both causes in one cycle are rare at one pipe, so the directed case covers them
    $display("  flush choice: both causes %0d, kept request sent %0d", choice_both, choice_pending);
    $display("  predictions: set %0d answered %0d bypassed %0d resolved %0d left %0d, trains %0d",
             preds_set, preds_answered, preds_bypassed, preds_resolved, preds_left, trains);
    $display("  replays after a full MSHR file %0d", full_replays);
    $display("  search hits dropped because the load returned no data %0d, S3 cancels %0d",
             hits_dropped, cancels);
    $display("  predictor trainings on cancels %0d, %0d more in the same cycle dropped", cancel_trains,
             cancel_trains_dropped);
    if (replays < 200 || violations_seen < 20 || flushes < 20 || count_head[int'(UOP_FENCE)] < 5
        || count_head[int'(UOP_AMO)] < 5 || count_head[int'(UOP_LR)] < 5
        || count_head[int'(UOP_SC)] < 5 || count_io_head < 5 || count_barrier_kind.size() < 5
        || barrier_stops < 5 || marks_lq < 5 || marks_s2 < 5 || marks_s3 < 5 || ll_flushes < 5
        || preds_answered < 20 || preds_resolved < 5 || preds_left < 5
        || preds_bypassed < 1 || trains < 20 || full_replays < 5 || hits_dropped < 5
        || cancels < 5 || cancel_trains < 5) begin
      $display("TEST FAILED tb_lq: too little traffic");
    end else if (errors != 0) begin
      $display("TEST FAILED tb_lq: %0d errors", errors);
    end else begin
      $display("TEST PASSED tb_lq");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED tb_lq: watchdog");
    $finish;
  end

  // ===========================================================================
  // Directed store-address cases
  // ===========================================================================
  int     directed_cycle;
  longint expect_flush   [int];
  longint expect_done    [int];
  flush_cause_e expect_cause [int];
  longint expect_train   [int];
  int     expect_cancel  [int];
  longint expect_cancel_load  [int];
  longint expect_cancel_store [int];

  // Close the cycle and check the search outputs of the next one
  task automatic directed_tick();
    @(posedge clk);
    @(negedge clk);
    directed_cycle++;
    cycle++;
    if (flush_request.valid != expect_flush.exists(directed_cycle)) begin
      fail($sformatf("directed: flush_request %0d at %0d", flush_request.valid, directed_cycle));
    end else if (flush_request.valid && (flush_request.rob != rob_of(
            expect_flush[directed_cycle]
        ) || flush_request.cause != (expect_cause.exists(
            directed_cycle
        ) ? expect_cause[directed_cycle] : FLUSH_ORDER))) begin
      fail($sformatf("directed: flush_request rob or cause at %0d", directed_cycle));
    end
    if (expect_train.exists(directed_cycle) != mdp_train.valid) begin
      fail($sformatf("directed: mdp_train %0d at %0d", mdp_train.valid, directed_cycle));
    end else if (mdp_train.valid && mdp_train.lq != lq_of(expect_train[directed_cycle])) begin
      fail($sformatf("directed: mdp_train load at %0d", directed_cycle));
    end
    if (sta_done.valid != expect_done.exists(directed_cycle)) begin
      fail($sformatf("directed: sta_done %0d at %0d", sta_done.valid, directed_cycle));
    end else if (sta_done.valid && sta_done.sq != sq_of(expect_done[directed_cycle])) begin
      fail($sformatf("directed: sta_done tag at %0d", directed_cycle));
    end
    if (order_cancel != (expect_cancel.exists(directed_cycle) ? LOAD_PIPES'(expect_cancel[directed_cycle]) : '0)) begin
      fail($sformatf("directed: order_cancel %b at %0d", order_cancel, directed_cycle));
    end
    if (mdp_cancel.valid != expect_cancel_load.exists(directed_cycle)) begin
      fail($sformatf("directed: mdp_cancel %0d at %0d", mdp_cancel.valid, directed_cycle));
    end else if (mdp_cancel.valid && (mdp_cancel.lq != lq_of(expect_cancel_load[directed_cycle])
                                      || mdp_cancel.sq != sq_of(expect_cancel_store[directed_cycle]))) begin
      fail($sformatf("directed: mdp_cancel load or store at %0d", directed_cycle));
    end
    if (flush_request.valid) violations_seen++;
    drive_idle();
    drive_pointers();
  endtask

  task automatic directed_wait(int last);
    while (directed_cycle < last) directed_tick();
  endtask

  task automatic directed_alloc(int slot, int index, longint seq, longint bound);
    lq_alloc[slot].valid        = 1'b1;
    lq_alloc[slot].lq           = lq_of(index);
    lq_alloc[slot].sq           = sq_of(bound);
    lq_alloc[slot].uop.rob      = rob_of(seq);
    lq_alloc[slot].uop.uop_type = UOP_LOAD;
  endtask

  task automatic directed_update(int index, logic [63:0] vaddr);
    issue_upd[0].valid = 1'b1;
    issue_upd[0].lq    = lq_of(index);
    issue_upd[0].vaddr = vaddr;
    issue_upd[0].size  = SIZE_8;
  endtask

  task automatic directed_probe(int index, longint seq, logic [63:0] vaddr);
    probe[0].valid = 1'b1;
    probe[0].lq    = lq_of(index);
    probe[0].rob   = rob_of(seq);
    probe[0].addr  = '{valid: 1'b1, word: WORD_ADDR_BITS'(vaddr[43:3]), mask: 8'hff};
  endtask

  task automatic directed_result(int index, logic [63:0] vaddr, bit fwd_valid, longint fwd_pos,
                                 bit read_memory);
    result[0]             = '0;
    result[0].valid       = 1'b1;
    result[0].lq          = lq_of(index);
    result[0].addr        = '{valid: 1'b1, word: WORD_ADDR_BITS'(vaddr[43:3]), mask: 8'hff};
    result[0].completed   = 1'b1;
    result[0].fwd_valid   = fwd_valid;
    result[0].fwd_oldest  = sq_of(fwd_pos);
    result[0].read_memory = read_memory;
  endtask

  task automatic directed_store(longint pos, longint seq, logic [63:0] addr, logic [7:0] mask);
    sta.valid = 1'b1;
    sta.sq    = sq_of(pos);
    sta.rob   = rob_of(seq);
    sta.part0 = '{valid: 1'b1, word: WORD_ADDR_BITS'(addr[43:3]), mask: mask};
    sta.part1 = '0;
    sta.attr  = PMA_MEM;
  endtask

  // Stores Sa, Sb, Sc hold SQ positions 0 to 2 (ROB 10 to 12). Loads L, L2,
  // L3, L5 and L4 follow them (ROB 13 to 17), each on its own word.
  task automatic run_directed();
    logic [63:0] word_l;
    logic [63:0] word_l2;
    logic [63:0] word_l3;
    logic [63:0] word_l5;
    logic [63:0] word_l4;
    word_l         = BASE;
    word_l2        = BASE + 64'h40;
    word_l3        = BASE + 64'h80;
    word_l5        = BASE + 64'hc0;
    word_l4        = BASE + 64'h100;
    directed_cycle = 0;
    commit_seq     = 10;
    next_seq       = 18;
    drive_idle();
    drive_pointers();

    // allocation
    directed_alloc(0, 0, 13, 3);
    directed_alloc(1, 1, 14, 3);
    directed_alloc(2, 2, 15, 3);
    directed_alloc(3, 3, 16, 3);
    lq_tail_pos = 4;
    drive_pointers();
    directed_tick();
    directed_alloc(0, 4, 17, 3);
    lq_tail_pos = 5;
    drive_pointers();

    // L: bytes 0-3 from Sc, 4-7 from Sa (oldest source Sa), no memory
    directed_wait(3);
    directed_update(0, word_l);
    directed_tick();
    directed_probe(0, 13, word_l);
    directed_tick();
    directed_update(1, word_l2);
    directed_tick();
    directed_result(0, word_l, 1'b1, 0, 1'b0);
    directed_probe(1, 14, word_l2);
    directed_tick();
    directed_update(2, word_l3);
    directed_tick();
    // L2 read the cache; L3 forwarded everything, oldest source Sb
    directed_result(1, word_l2, 1'b0, 0, 1'b1);
    directed_probe(2, 15, word_l3);
    directed_wait(10);
    directed_result(2, word_l3, 1'b1, 1, 1'b0);

    // DR-1: Sb resolves to A+4 and L must be flushed
    directed_wait(12);
    directed_store(1, 11, word_l + 4, 8'hf0);
    expect_flush[14] = 13;
    expect_train[14] = 0;
    expect_done[14]  = 1;

    // an older store over a load that read the cache
    directed_wait(16);
    directed_store(0, 10, word_l2, 8'h0f);
    expect_flush[18] = 14;
    expect_train[18] = 1;
    expect_done[18]  = 0;

    // a store older than every source of a load that read no memory
    directed_wait(20);
    directed_store(0, 10, word_l3, 8'hff);
    expect_done[22] = 0;

    // a load in S2 one cycle after the store's S3 is cancelled in its S3
    // and ends in WAIT_RETRY, so nothing is flushed
    directed_wait(25);
    directed_update(3, word_l5);
    directed_store(2, 12, word_l5, 8'hff);
    directed_tick();
    directed_probe(3, 16, word_l5);
    expect_done[27]   = 2;
    expect_cancel[27] = 1;
    expect_cancel_load[29]  = 3;
    expect_cancel_store[29] = 2;
    directed_wait(28);
    directed_result(3, word_l5, 1'b0, 0, 1'b1);
    result[0].completed   = 1'b0;
    result[0].wait_reason = WAIT_RETRY;

    // a flush between search and select removes the violating load
    directed_wait(30);
    directed_update(4, word_l4);
    directed_tick();
    directed_probe(4, 17, word_l4);
    directed_wait(33);
    directed_result(4, word_l4, 1'b0, 0, 1'b1);
    directed_wait(36);
    directed_store(2, 12, word_l4, 8'hff);
    directed_tick();
    flush.valid = 1'b1;
    flush.rob = rob_of(17);
    lq_tail_pos = 4;
    expect_done[38] = 2;

    // a flush that takes the store itself: no answer at all
    directed_wait(40);
    directed_store(2, 12, word_l, 8'hff);
    directed_tick();
    flush.valid = 1'b1;
    flush.rob   = rob_of(12);
    lq_tail_pos = 0;
    directed_wait(46);
    run_message_passing();
    run_release_replay();
    run_both_causes();
  endtask

  // Replay of a load seen in this cycle on any pipe
  function automatic bit replayed(int index);
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (replay[p].valid && !replay[p].done && int'(replay[p].lq.idx) == index) return 1'b1;
    end
    return 1'b0;
  endfunction

  // One pass of entry `index` on pipe `p` that finishes, from S1 in this cycle
  task automatic directed_pass(int p, int index, longint seq, logic [63:0] vaddr,
                               wait_reason_e reason, int id);
    issue_upd[p].valid = 1'b1;
    issue_upd[p].lq    = lq_of(index);
    issue_upd[p].vaddr = vaddr;
    issue_upd[p].size  = SIZE_8;
    directed_tick();
    probe[p].valid = 1'b1;
    probe[p].lq    = lq_of(index);
    probe[p].rob   = rob_of(seq);
    probe[p].addr  = '{valid: 1'b1, word: WORD_ADDR_BITS'(vaddr[43:3]), mask: 8'hff};
    directed_tick();
    directed_tick();
    result[p]             = '0;
    result[p].valid       = 1'b1;
    result[p].lq          = lq_of(index);
    result[p].addr        = '{valid: 1'b1, word: WORD_ADDR_BITS'(vaddr[43:3]), mask: 8'hff};
    result[p].completed   = reason == WAIT_NONE;
    result[p].read_memory = 1'b1;
    result[p].wait_reason = reason;
    result[p].wait_id     = 7'(id);
  endtask

  // ld y misses, then fence r,r, then ld x. ld x must not replay before the
  // FENCE result has completed through pipe 0.
  task automatic run_message_passing();
    int     pipe_y;
    int     pipe_x;
    int     fence_done;
    int     waited;
    bit     taken;
    pipe_y     = 0;
    pipe_x     = 2 % LOAD_PIPES;
    fence_done = -1;
    commit_seq = 20;
    drive_idle();
    drive_pointers();

    directed_alloc(0, 0, 20, 2);
    directed_alloc(1, 1, 21, 2);
    lq_alloc[1].uop.uop_type   = UOP_FENCE;
    lq_alloc[1].uop.fence_pred = 4'b0010;
    lq_alloc[1].uop.fence_succ = 4'b0010;
    directed_alloc(2, 2, 22, 2);
    lq_tail_pos = 3;
    drive_pointers();
    directed_tick();
    directed_tick();
    if (!barrier.valid || barrier.lq != lq_of(1)) fail("message passing: fence is not the barrier");

    // ld y misses on MSHR 3, ld x stops at the barrier
    directed_pass(pipe_y, 0, 20, BASE + 64'h200, WAIT_MSHR, 3);
    directed_tick();
    directed_pass(pipe_x, 2, 22, BASE + 64'h240, WAIT_BARRIER, 0);
    directed_tick();
    repeat (6) begin
      if (replayed(2)) fail("message passing: ld x replayed behind the fence");
      directed_tick();
    end

    // the fill wakes ld y, which then completes
    mshr_wake.valid = 1'b1;
    mshr_wake.id    = 3;
    mshr_wake.line  = LINE_ADDR_BITS'((BASE + 64'h200) >> 6);
    waited          = 0;
    do begin
      directed_tick();
      if (replayed(2)) fail("message passing: ld x replayed before ld y");
      waited++;
    end while (!replayed(0) && waited < 20);
    if (!replayed(0)) fail("message passing: ld y not replayed after its fill");
    directed_tick();
    directed_pass(pipe_y, 0, 20, BASE + 64'h200, WAIT_NONE, 0);
    directed_tick();

    // ld y commits and the fence is shown at the head
    lq_head_pos = 1;
    commit_seq  = 21;
    drive_pointers();
    #1;
    if (!head_op.valid || head_op.uop_type != UOP_FENCE || head_op.lq != lq_of(1)
        || head_op.rob != rob_of(21) || head_op.fence_pred != 4'b0010
        || head_op.fence_succ != 4'b0010) begin
      fail("message passing: fence not shown at the head");
    end
    directed_tick();

    // its result takes pipe 0 and completes four cycles later
    taken  = 1'b0;
    waited = 0;
    while (!taken && waited < 4) begin
      head_result       = '0;
      head_result.valid = 1'b1;
      head_result.lq    = lq_of(1);
      head_result.rob   = rob_of(21);
      #1;
      taken = head_result_ready;
      if (replayed(2)) fail("message passing: ld x replayed before the fence result");
      directed_tick();
      waited++;
    end
    if (!taken) fail("message passing: fence result not taken");
    if (!(replay[0].valid && replay[0].done && replay[0].lq == lq_of(1))) begin
      fail("message passing: fence result not replayed on pipe 0");
    end
    repeat (4) begin
      if (replayed(2)) fail("message passing: ld x replayed before the fence completed");
      directed_tick();
    end
    result[0]           = '0;
    result[0].valid     = 1'b1;
    result[0].lq        = lq_of(1);
    result[0].completed = 1'b1;
    fence_done          = directed_cycle;
    if (replayed(2)) fail("message passing: ld x replayed with the fence completion");
    directed_tick();
    if (!barrier.valid) fail("message passing: barrier dropped before the fence completed");

    // now ld x may go
    waited = 0;
    while (!replayed(2) && waited < 20) begin
      directed_tick();
      waited++;
    end
    if (!replayed(2)) fail("message passing: ld x never replayed after the fence");
    else $display("tb_lq message passing: fence completed at %0d, ld x replayed at %0d", fence_done,
                  directed_cycle);
    directed_tick();
    directed_pass(pipe_x, 2, 22, BASE + 64'h240, WAIT_NONE, 0);
    directed_tick();
    lq_head_pos = 3;
    commit_seq  = 23;
    drive_pointers();
    directed_tick();
  endtask

  // An ordering violation and a load-load hit in one cycle. Loads O, Y and L
  // take LQ positions 4 to 6. Y read line X and is marked, O probes line X,
  // and in the same cycle store 1 resolves over the word L read.
  task automatic run_both_causes();
    logic [63:0] line_x;
    logic [63:0] word_l;
    int          probe_at;
    line_x = BASE + 64'h400;
    word_l = BASE + 64'h480;
    directed_alloc(0, 4, 30, 2);
    directed_alloc(1, 5, 31, 2);
    directed_alloc(2, 6, 32, 2);
    lq_tail_pos = 7;
    drive_pointers();
    directed_tick();
    directed_tick();
    directed_pass(5 % LOAD_PIPES, 5, 31, line_x + 8, WAIT_NONE, 0);
    directed_tick();
    directed_pass(6 % LOAD_PIPES, 6, 32, word_l, WAIT_NONE, 0);
    directed_tick();
    line_event.valid = 1'b1;
    line_event.kind  = LINE_EVENT_INVAL;
    line_event.line  = LINE_ADDR_BITS'(line_x >> 6);
    directed_tick();
    directed_tick();

    // O in S1, then S2 with the store in its S3
    issue_upd[0].valid = 1'b1;
    issue_upd[0].lq    = lq_of(4);
    issue_upd[0].vaddr = line_x;
    issue_upd[0].size  = SIZE_8;
    directed_tick();
    probe[0].valid = 1'b1;
    probe[0].lq    = lq_of(4);
    probe[0].rob   = rob_of(30);
    probe[0].addr  = '{valid: 1'b1, word: WORD_ADDR_BITS'(line_x[43:3]), mask: 8'hff};
    directed_store(1, 11, word_l, 8'h0f);
    probe_at                 = directed_cycle;
    expect_flush[probe_at+2] = 31;
    expect_cause[probe_at+2] = FLUSH_LOAD_LOAD;
    expect_train[probe_at+2] = 6;
    expect_done[probe_at+2]  = 1;
    expect_flush[probe_at+3] = 32;
    directed_tick();
    directed_tick();
    directed_tick();
    result[0]             = '0;
    result[0].valid       = 1'b1;
    result[0].lq          = lq_of(4);
    result[0].addr        = '{valid: 1'b1, word: WORD_ADDR_BITS'(line_x[43:3]), mask: 8'hff};
    result[0].completed   = 1'b1;
    result[0].read_memory = 1'b1;
    directed_tick();
    directed_tick();
    flush.valid = 1'b1;
    flush.rob   = rob_of(31);
    lq_tail_pos = 5;
    directed_tick();
    directed_tick();
    lq_head_pos = 5;
    commit_seq  = 31;
    drive_pointers();
    directed_tick();
    directed_tick();
  endtask

  // A load refused for a full MSHR file replays two cycles after the release
  task automatic run_release_replay();
    int pipe;
    int release_at;
    pipe = 3 % LOAD_PIPES;
    directed_alloc(0, 3, 23, 2);
    lq_tail_pos = 4;
    drive_pointers();
    directed_tick();
    directed_tick();
    directed_pass(pipe, 3, 23, BASE + 64'h280, WAIT_MSHR_FULL, 0);
    repeat (4) begin
      directed_tick();
      if (replayed(3)) fail("release: replay without a release");
    end
    mshr_release = 1'b1;
    release_at   = directed_cycle;
    directed_tick();
    if (replayed(3)) fail("release: replay one cycle after the release");
    directed_tick();
    if (!(replay[pipe].valid && int'(replay[pipe].lq.idx) == 3)) begin
      fail("release: no replay two cycles after the release");
    end else begin
      $display("tb_lq release: MSHR release at %0d, replay in S0 at %0d, S3 at %0d", release_at,
               directed_cycle, directed_cycle + 3);
    end
    directed_tick();
    directed_pass(pipe, 3, 23, BASE + 64'h280, WAIT_NONE, 0);
    directed_tick();
    lq_head_pos = 4;
    commit_seq  = 24;
    drive_pointers();
    directed_tick();
  endtask

endmodule
