// =============================================================================
// tb_amo.sv : atomics unit testbench with head, SQ, SB and cache models
// =============================================================================

`timescale 1ns / 1ps

module tb_amo;
  import tnl_pkg::*;

  parameter int unsigned LRSC_WINDOW = 64;
  parameter int unsigned OPS         = 4000;

  localparam int unsigned ROB_SIZE = 512;
  localparam int unsigned WATCHDOG = OPS * 400 + 20000;
  localparam int unsigned STALL    = 2000;
  localparam int unsigned LINES    = 3;
  localparam int unsigned LOCK_TAIL = 64;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic             clk;
  logic             rst_n;
  rob_tag_t         commit_ptr;
  logic             kill;
  flush_t           flush;
  logic             nonint;
  head_op_t         head_op;
  head_result_t     head_result;
  logic             head_result_ready;
  logic             drained;
  logic             drain_wait;
  amo_sta_req_t     sta_req;
  logic             sta_ready;
  sq_head_t         sq_head;
  sb_atomic_req_t   atomic_req;
  logic             atomic_req_ready;
  sb_atomic_rsp_t   atomic_rsp;
  sb_atomic_write_t atomic_write;
  dc_lock_t         amo_lock;
  lock_wait_t       lock_wait;
  line_event_t      line_event;

  tnl_amo #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .commit_ptr_i       (commit_ptr),
      .kill_i             (kill),
      .flush_i            (flush),
      .nonint_o           (nonint),
      .head_op_i          (head_op),
      .head_result_o      (head_result),
      .head_result_ready_i(head_result_ready),
      .drained_i          (drained),
      .drain_wait_o       (drain_wait),
      .amo_sta_req_o      (sta_req),
      .amo_sta_ready_i    (sta_ready),
      .sq_head_i          (sq_head),
      .atomic_req_o       (atomic_req),
      .atomic_req_ready_i (atomic_req_ready),
      .atomic_rsp_i       (atomic_rsp),
      .atomic_write_o     (atomic_write),
      .amo_lock_o         (amo_lock),
      .lock_wait_i        (lock_wait),
      .line_event_i       (line_event)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Ops and reference arithmetic
  // ===========================================================================
  typedef enum int {
    K_AMO,
    K_LR,
    K_SC,
    K_FENCE,
    K_IO
  } kind_e;

  typedef struct {
    kind_e       kind;
    amo_op_e     amo_op;
    bit          word;
    logic [40:0] addr;
    logic [7:0]  mask;
    logic [63:0] operand;
    logic [63:0] vaddr;
    logic [3:0]  pred;
    longint      rob;
    lq_tag_t     lq;
    sq_tag_t     sq;
    logic [7:0]  dest;
  } op_t;

  // Independent of the RTL: 32-bit ops use int types, 64-bit ops longint
  function automatic logic [63:0] ref_new(amo_op_e op, bit word, logic [63:0] old, logic [63:0] operand);
    if (word) begin
      int          sa;
      int          sb;
      int unsigned ua;
      int unsigned ub;
      int          r;
      sa = old;
      sb = operand[31:0];
      ua = old[31:0];
      ub = operand[31:0];
      case (op)
        AMO_SWAP: r = sb;
        AMO_ADD:  r = sa + sb;
        AMO_XOR:  r = sa ^ sb;
        AMO_AND:  r = sa & sb;
        AMO_OR:   r = sa | sb;
        AMO_MIN:  r = (sa < sb) ? sa : sb;
        AMO_MAX:  r = (sa > sb) ? sa : sb;
        AMO_MINU: r = (ua < ub) ? ua : ub;
        AMO_MAXU: r = (ua > ub) ? ua : ub;
        default:  r = 'x;
      endcase
      return {32'h0, r};
    end else begin
      longint          sa;
      longint          sb;
      longint unsigned ua;
      longint unsigned ub;
      longint          r;
      sa = old;
      sb = operand;
      ua = old;
      ub = operand;
      case (op)
        AMO_SWAP: r = sb;
        AMO_ADD:  r = sa + sb;
        AMO_XOR:  r = sa ^ sb;
        AMO_AND:  r = sa & sb;
        AMO_OR:   r = sa | sb;
        AMO_MIN:  r = (sa < sb) ? sa : sb;
        AMO_MAX:  r = (sa > sb) ? sa : sb;
        AMO_MINU: r = (ua < ub) ? ua : ub;
        AMO_MAXU: r = (ua > ub) ? ua : ub;
        default:  r = 'x;
      endcase
      return r;
    end
  endfunction

  // Value of the op's bytes in a memory word, sign-extended for .w
  function automatic logic [63:0] loaded(op_t op, logic [63:0] mem_word);
    logic [31:0] half;
    if (!op.word) return mem_word;
    half = op.mask[4] ? mem_word[63:32] : mem_word[31:0];
    return {{32{half[31]}}, half};
  endfunction

  function automatic logic [63:0] merged(logic [63:0] mem_word, logic [7:0] mask, logic [63:0] value);
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) mem_word[8*b+:8] = value[8*b+:8];
    end
    return mem_word;
  endfunction

  // Word an AMO leaves in memory
  function automatic logic [63:0] amo_word(op_t op, logic [63:0] mem_word);
    logic [63:0] r;
    r = ref_new(op.amo_op, op.word, loaded(op, mem_word), op.operand);
    return op.word ? merged(mem_word, op.mask, {r[31:0], r[31:0]}) : r;
  endfunction

  function automatic logic [63:0] sc_data(op_t op);
    return op.word ? {op.operand[31:0], op.operand[31:0]} : op.operand;
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  int          cycle;
  int          errors;
  logic [63:0] ref_mem    [logic [40:0]];
  logic [63:0] sb_mem     [logic [40:0]];
  logic [37:0] pool       [LINES];
  logic [3:0]  line_way   [LINES];

  // Ops wait in order; the current one is at the ROB head
  op_t         pending_ops    [$];
  longint      rob_next;
  int          lq_next;
  int          sq_next;
  longint      commit_seq;

  // Head op
  bit          cur_valid;
  op_t         cur;
  int          present_at;
  bit          shown;
  bit          passed;
  bit          had_request;
  bit          req_seen;
  bit          killed;
  int          gone_at;
  bit          accepted;
  int          commit_at;
  bit          nonint_expected;
  int          nonint_from;
  int          grace_cycle;
  bit          grace_nonint;
  bit          expired;

  // SQ head model
  bit          sta_seen;
  int          addr_at;
  int          data_at;
  bit          sta_exc;
  exc_cause_e  sta_cause;
  logic [63:0] sta_tval;
  bit          checked;
  bit          sc_pass;

  // SB model
  typedef enum int {
    SB_IDLE,
    SB_OWN,
    SB_READ,
    SB_DATA,
    SB_WRITE
  } sb_state_e;
  sb_state_e   sb_state;
  sb_atomic_req_t sb_req;
  int          sb_due;
  int          sb_lock_from;
  bit          sb_error;
  bit          sb_for_killed;
  logic [63:0] sb_old;
  logic [63:0] sb_new;
  logic [63:0] sb_wdata;

  // Reference hold: cycles are those in which amo_lock_o must be valid
  bit          hold;
  int          hold_end;
  logic [37:0] hold_line;
  logic [40:0] resv_addr;
  bit          resv_word;
  logic [3:0]  hold_way;
  bit          busy;
  int          busy_end;
  bit          waited;
  bit          block;
  logic [37:0] block_line;
  bit          block_clear;
  int          block_from;
  int          serve_at   [LINES];

  // Last phase: the snoop that a dropped lock left waiting is served late,
  // and snoops of other lines are served ahead of it
  bit          retake_phase;

  // Inputs of the last cycle, for the rules that look one cycle back
  bit          drained_prev;
  bit          nonint_prev;
  bit          lock_prev;

  // Counters
  int n_ops[5];
  int n_amo_ops[9][2];
  int n_sc_pass;
  int n_sc_fail;
  int n_sc_no_lr;
  int n_lr_held;
  int n_lr_other;
  int n_blocked;
  int n_block_wait;
  int n_retake_order;
  int n_kills;
  int n_kill_arm;
  int n_kill_lr;
  int n_flushes;
  int n_head_flush;
  int n_own_errors;
  int n_held_errors;
  int n_flush_kept;
  int lock_run;
  int lock_run_max;
  int n_sta_exc;
  int n_window_fail;
  int n_fence_drain;
  int n_resets;
  int n_waits;
  int n_kill_at[6];

  function automatic void fail(string what);
    errors++;
    if (errors <= 25) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic rob_tag_t rob_tag(longint rob);
    rob_tag_t tag;
    tag.idx  = ROB_IDX_BITS'(rob % ROB_SIZE);
    tag.wrap = 1'((rob / ROB_SIZE) % 2);
    return tag;
  endfunction

  function automatic logic [37:0] line_of(logic [40:0] addr);
    return addr[40:3];
  endfunction

  function automatic int pool_index(logic [37:0] line);
    for (int i = 0; i < LINES; i++) if (pool[i] == line) return i;
    return -1;
  endfunction

  function automatic void touch(logic [40:0] addr);
    if (!ref_mem.exists(addr)) begin
      logic [63:0] v;
      v = {$urandom, $urandom};
      ref_mem[addr] = v;
      sb_mem[addr]  = v;
    end
  endfunction

  function automatic bit needs_drain(op_t op);
    return (op.kind inside {K_AMO, K_LR, K_SC}) || (op.kind == K_FENCE && (op.pred[0] || op.pred[2]));
  endfunction

  function automatic bit lock_now();
    return hold || busy;
  endfunction

  // ===========================================================================
  // Program generation
  // ===========================================================================
  function automatic op_t make_op(kind_e kind, logic [40:0] addr, bit word, bit upper);
    op_t op;
    op.kind    = kind;
    op.amo_op  = amo_op_e'($urandom_range(8));
    op.word    = word;
    op.addr    = addr;
    op.mask    = word ? (upper ? 8'hf0 : 8'h0f) : 8'hff;
    op.operand = {$urandom, $urandom};
    if ($urandom_range(3) == 0) op.operand[31] = 1'b1;
    op.vaddr   = {20'h0, $urandom, 12'h0} | {addr[8:0], (upper ? 3'd4 : 3'd0)};
    op.pred    = 4'($urandom);
    op.rob     = rob_next++;
    op.lq      = '{wrap: 1'((lq_next / 64) % 2), idx: LQ_IDX_BITS'(lq_next % 64)};
    lq_next++;
    op.sq      = '{wrap: 1'((sq_next / 48) % 2), idx: SQ_IDX_BITS'(sq_next % 48)};
    if (kind inside {K_AMO, K_SC}) sq_next++;
    op.dest    = 8'($urandom);
    return op;
  endfunction

  function automatic logic [40:0] random_addr();
    return {pool[$urandom_range(LINES - 1)], 3'($urandom_range(2))};
  endfunction

  // Mostly constrained LR/SC pairs, with AMOs, fences, I/O ops and odd pairs
  task automatic add_group();
    int          pick;
    logic [40:0] addr;
    bit          word;
    bit          upper;
    addr  = random_addr();
    word  = $urandom_range(1);
    upper = word && $urandom_range(1);
    pick  = $urandom_range(99);
    if (pick < 35) begin
      pending_ops.push_back(make_op(K_LR, addr, word, upper));
      if ($urandom_range(5) == 0) pending_ops.push_back(make_op(K_FENCE, addr, 0, 0));
      if ($urandom_range(7) == 0) pending_ops.push_back(make_op(K_LR, {addr[40:3], 3'($urandom_range(7))}, word, upper));
      if ($urandom_range(9) == 0) pending_ops.push_back(make_op(K_LR, random_addr(), word, upper));
      if ($urandom_range(9) == 0) pending_ops.push_back(make_op(K_AMO, random_addr(), $urandom_range(1), 0));
      if ($urandom_range(9) == 0) pending_ops.push_back(make_op(K_SC, addr, !word, upper));
      else if ($urandom_range(9) == 0) pending_ops.push_back(make_op(K_SC, random_addr(), word, upper));
      else pending_ops.push_back(make_op(K_SC, addr, word, upper));
    end else if (pick < 75) begin
      pending_ops.push_back(make_op(K_AMO, addr, word, upper));
    end else if (pick < 85) begin
      pending_ops.push_back(make_op(K_FENCE, addr, 0, 0));
    end else if (pick < 93) begin
      pending_ops.push_back(make_op(K_SC, addr, word, upper));
    end else begin
      pending_ops.push_back(make_op(K_IO, addr, word, upper));
    end
  endtask

  // ===========================================================================
  // Head presentation
  // ===========================================================================
  task automatic drive_head();
    head_op = '0;
    if (!cur_valid || !shown || killed) return;
    head_op.valid      = 1'b1;
    head_op.lq         = cur.lq;
    head_op.rob        = rob_tag(cur.rob);
    unique case (cur.kind)
      K_AMO:   head_op.uop_type = UOP_AMO;
      K_LR:    head_op.uop_type = UOP_LR;
      K_SC:    head_op.uop_type = UOP_SC;
      K_FENCE: head_op.uop_type = UOP_FENCE;
      default: head_op.uop_type = UOP_LOAD;
    endcase
    head_op.io         = (cur.kind == K_IO);
    head_op.amo_op     = cur.amo_op;
    head_op.aq         = $urandom_range(1);
    head_op.rl         = $urandom_range(1);
    head_op.fence_pred = cur.pred;
    head_op.fence_succ = 4'($urandom);
    head_op.vaddr      = cur.vaddr;
    head_op.word       = cur.addr;
    head_op.mask       = cur.mask;
    head_op.size       = cur.word ? SIZE_4 : SIZE_8;
    head_op.sign       = 1'b1;
    head_op.dest       = cur.dest;
    head_op.sq         = cur.sq;
  endtask

  task automatic start_op(op_t op);
    cur         = op;
    cur_valid   = 1;
    shown       = 0;
    present_at  = cycle + $urandom_range(4);
    if (op.kind == K_SC && $urandom_range(19) == 0) present_at += LRSC_WINDOW - 8 + $urandom_range(16);
    passed      = 0;
    had_request = 0;
    req_seen    = 0;
    killed      = 0;
    accepted    = 0;
    commit_at   = -1;
    nonint_expected = 0;
    nonint_from = -1;
    sta_seen    = 0;
    addr_at     = -1;
    data_at     = -1;
    sta_exc     = 0;
    sb_error    = 0;
    checked     = 0;
    sc_pass     = 0;
    n_ops[op.kind]++;
    if (op.kind == K_AMO) n_amo_ops[op.amo_op][op.word]++;
    touch(op.addr);
  endtask

  // ===========================================================================
  // Per-cycle drive
  // ===========================================================================
  int p_drained;
  int p_kill;
  int p_wait;

  task automatic drive_cycle();
    // Head op and the LQ slot
    if (cur_valid && !shown && cycle >= present_at) shown = 1;
    drive_head();
    head_result_ready = ($urandom_range(99) < 60);

    // Drain state
    if ($urandom_range(99) < 20) drained = ($urandom_range(99) < p_drained);

    // SQ head info for AMO and SC entries
    sta_ready = ($urandom_range(99) < 70);
    sq_head   = '0;
    if (cur_valid && shown && cur.kind inside {K_AMO, K_SC}) begin
      sq_head.valid      = 1'b1;
      sq_head.sq         = cur.sq;
      sq_head.data       = cur.operand;
      sq_head.data_valid = (data_at >= 0) && (cycle >= data_at);
      sq_head.addr_done  = sta_seen && (cycle >= addr_at);
      sq_head.exc        = sta_exc && sq_head.addr_done;
      sq_head.cause      = sta_cause;
      sq_head.tval       = sta_tval;
    end

    // Store buffer
    atomic_req_ready = (sb_state == SB_IDLE) && ($urandom_range(99) < 70);
    atomic_rsp = '0;
    if (sb_state == SB_OWN && cycle >= sb_due) begin
      atomic_rsp.valid = 1'b1;
      atomic_rsp.done  = 1'b1;
      atomic_rsp.error = 1'b1;
    end else if (sb_state == SB_READ && cycle >= sb_due) begin
      atomic_rsp.valid = 1'b1;
      atomic_rsp.done  = (sb_req.kind == ATOMIC_READ);
      atomic_rsp.data  = sb_mem[sb_req.word];
      atomic_rsp.set   = sb_req.word[8:3];
      atomic_rsp.way   = sb_req.held ? sb_req.way : line_way[pool_index(line_of(sb_req.word))];
    end else if (sb_state == SB_WRITE && cycle >= sb_due) begin
      atomic_rsp.valid = 1'b1;
      atomic_rsp.done  = 1'b1;
    end

    // Kills only while the flag was low a cycle ago, as the core sees it
    kill  = 1'b0;
    flush = '0;
    if (cur_valid && shown && !nonint_prev && $urandom_range(999) < p_kill) begin
      kill = 1'b1;
    end else if (cur_valid && !killed && nonint_expected && cycle == nonint_from && $urandom_range(99) < 8) begin
      kill = 1'b1;
    end else if (cur_valid && $urandom_range(99) < 4) begin
      flush.valid = 1'b1;
      flush.rob   = rob_tag(commit_seq + 1 + $urandom_range(20));
      // An LR is also flushed after its read, which keeps the hold it started
      if (shown && !nonint_prev && (cur.kind == K_LR || (!had_request && !sta_seen)) && $urandom_range(3) == 0) begin
        flush.rob = rob_tag(cur.rob);
      end
    end

    // Snoops that find the held line locked, and others
    lock_wait = '0;
    if (lock_now() && $urandom_range(99) < p_wait) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = hold_line;
    end else if (sb_state == SB_READ && sb_req.kind == ATOMIC_READ && !sb_req.held && cycle >= sb_lock_from
                 && $urandom_range(99) < p_wait) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = line_of(sb_req.word);
    end else if (retake_phase && block && $urandom_range(99) < 20) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = pool[$urandom_range(LINES - 1)];
    end else if ($urandom_range(99) < 3) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = pool[$urandom_range(LINES - 1)] ^ 38'h100;
    end

    // A waiting snoop is served once its line is free
    line_event = '0;
    for (int i = 0; i < LINES; i++) begin
      bit locked;
      locked = (lock_now() && hold_line == pool[i])
            || (sb_state != SB_IDLE && line_of(sb_req.word) == pool[i] && !sb_req.held);
      if (retake_phase && block && block_line == pool[i] && cycle < block_from + 24) locked = 1;
      if (serve_at[i] >= 0 && cycle >= serve_at[i] && !locked && !line_event.valid) begin
        line_event.valid = 1'b1;
        line_event.kind  = ($urandom_range(1) != 0) ? LINE_EVENT_INVAL : LINE_EVENT_DOWNGRADE;
        line_event.line  = pool[i];
        serve_at[i] = -1;
      end
    end
  endtask

  // ===========================================================================
  // Checks of the cycle's outputs
  // ===========================================================================
  function automatic bit cur_killed_now();
    return kill || (flush.valid && cur_valid && !rob_older(rob_tag(cur.rob), flush.rob));
  endfunction

  task automatic check_outputs();
    bit  want_wait;
    bit  want_nonint;

    // Lock, and a bound on it: the window plus the held op, which the
    // store-buffer model takes and answers in far fewer than LOCK_TAIL cycles
    if (amo_lock.valid !== lock_now()) fail($sformatf("amo_lock %0b expected %0b", amo_lock.valid, lock_now()));
    lock_run = amo_lock.valid ? lock_run + 1 : 0;
    if (lock_run > lock_run_max) lock_run_max = lock_run;
    if (lock_run > LRSC_WINDOW + LOCK_TAIL) fail($sformatf("line lock held for %0d cycles", lock_run));
    if (amo_lock.valid && lock_now()) begin
      if (amo_lock.set !== hold_line[5:0] || amo_lock.way !== hold_way) fail("amo_lock set or way");
    end

    // Drain wait: high exactly while a drain-bound head op waits for it
    want_wait = cur_valid && shown && (cycle > present_at) && needs_drain(cur) && !passed && !drained && !killed;
    if (drain_wait !== want_wait) fail($sformatf("drain_wait %0b expected %0b", drain_wait, want_wait));

    // Non-interruptible from the cycle after the check until the commit
    // shows, and a kill ends it a cycle later
    want_nonint = (cur_valid && nonint_expected && cycle >= nonint_from && !killed)
               || (cycle == grace_cycle && grace_nonint);
    if (nonint !== want_nonint) fail($sformatf("nonint %0b expected %0b", nonint, want_nonint));

    // Result
    if (head_result.valid) begin
      if (!cur_valid || !shown || killed || cur.kind == K_IO) begin
        fail("result without a live head op");
      end else if (head_result_ready) begin
        check_result();
      end
    end

    // Requests only from a live op of the right kind
    if (sta_req.valid) begin
      if (!cur_valid || !(cur.kind inside {K_AMO, K_SC})) fail("address pass for no AMO or SC");
      else if (sta_req.sq !== cur.sq || sta_req.rob !== rob_tag(cur.rob) || sta_req.vaddr !== cur.vaddr
               || sta_req.size !== (cur.word ? SIZE_4 : SIZE_8)) fail("address pass fields");
    end
    if (atomic_req.valid && sb_state == SB_IDLE) check_request();
    if (atomic_write.valid) begin
      if (sb_state != SB_DATA) fail("new word outside an AMO");
      else if (merged(sb_old, sb_req.mask, atomic_write.data) !== sb_new) begin
        fail($sformatf("AMO new word %016x expected %016x", merged(sb_old, sb_req.mask, atomic_write.data), sb_new));
      end
    end
  endtask

  task automatic check_result();
    head_result_t r;
    logic [63:0]  want;
    r = head_result;
    if (r.lq !== cur.lq || r.rob !== rob_tag(cur.rob) || r.dest !== cur.dest) fail("result tags");
    if (cur.kind == K_FENCE) begin
      if (r.wb !== 1'b0 || r.exc !== 1'b0) fail("fence result");
      if (needs_drain(cur) && !passed) fail("fence completed before the drain");
      return;
    end
    if (sta_exc && cur.kind inside {K_AMO, K_SC}) begin
      if (r.exc !== 1'b1 || r.cause !== sta_cause || r.tval !== sta_tval || r.wb !== 1'b0) fail("fault result");
      return;
    end
    if (sb_error) begin
      if (r.exc !== 1'b1 || r.wb !== 1'b0 || r.tval !== cur.vaddr
          || r.cause !== ((cur.kind == K_LR) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS)) fail("access fault result");
      return;
    end
    if (r.exc !== 1'b0 || r.wb !== 1'b1) fail("result flags");
    unique case (cur.kind)
      K_AMO: begin
        want = loaded(cur, ref_mem[cur.addr]);
        ref_mem[cur.addr] = amo_word(cur, ref_mem[cur.addr]);
      end
      K_LR: want = loaded(cur, ref_mem[cur.addr]);
      K_SC: begin
        want = sc_pass ? 64'd0 : 64'd1;
        if (sc_pass) ref_mem[cur.addr] = merged(ref_mem[cur.addr], cur.mask, sc_data(cur));
      end
      default: want = 'x;
    endcase
    if (r.data !== want) fail($sformatf("op %0d result %016x expected %016x", cur.kind, r.data, want));
  endtask

  task automatic check_request();
    sb_atomic_req_t q;
    q = atomic_req;
    if (!cur_valid) begin
      fail("store-buffer request without a head op");
      return;
    end
    // An LR, or an AMO whose request was already shown, keeps it after a kill
    if (killed && cur.kind != K_LR && !(cur.kind == K_AMO && req_seen)) fail("AMO or SC request after a kill");
    req_seen = 1;
    if (q.word !== cur.addr || q.mask !== cur.mask) fail("request word or mask");
    unique case (cur.kind)
      K_AMO: if (q.kind !== ATOMIC_RMW || q.held) fail("AMO request kind");
      K_LR: begin
        if (q.kind !== ATOMIC_READ) fail("LR request kind");
      end
      K_SC: begin
        if (q.kind !== ATOMIC_WRITE || !q.held || !sc_pass) fail("SC request");
        if (q.way !== hold_way) fail("SC held way");
        if (q.data !== sc_data(cur)) fail("SC data");
      end
      default: fail("request from a fence or I/O op");
    endcase
    if (q.held && !lock_now()) fail("held request without the lock");
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic model_edge();
    bit cur_dies;
    bit first_req;
    bit lock_before;
    bit lock_after;
    bit waited_now;

    cur_dies    = cur_valid && shown && !killed && cur_killed_now();
    lock_before = lock_now();

    // Waited snoops count while the line is locked or an LR reads it
    waited_now = waited;
    if (lock_wait.valid) begin
      if (lock_now() && lock_wait.line == hold_line) waited_now = 1;
      if (!lock_now() && cur_valid && cur.kind == K_LR && (had_request || sb_state != SB_IDLE)
          && lock_wait.line == line_of(cur.addr)) waited_now = 1;
      if (pool_index(lock_wait.line) >= 0 && serve_at[pool_index(lock_wait.line)] < 0) begin
        serve_at[pool_index(lock_wait.line)] = cycle + 1 + $urandom_range(12);
        n_waits++;
      end
    end

    // Drain gate: the op leaves its wait in a cycle with drained high
    if (cur_valid && shown && !killed && cycle > present_at && !passed && !cur_dies && drained && needs_drain(cur)) begin
      if (cur.kind != K_LR) begin
        passed = 1;
        if (cur.kind == K_FENCE) n_fence_drain++;
      end else if (hold && hold_line != line_of(cur.addr)) begin
        // Release the other line, go next cycle
        hold = 0;
        n_lr_other++;
      end else if (block && block_line == line_of(cur.addr)) begin
        n_block_wait++;
      end else begin
        passed = 1;
        if (hold) begin
          busy = 1;
          n_lr_held++;
        end
      end
    end

    // Address pass
    if (s_sta.valid && sta_ready && cur_valid) begin
      if (!passed) fail("address pass before the drain");
      if (sta_seen) fail("second address pass");
      sta_seen = 1;
      addr_at  = cycle + 1 + $urandom_range(6);
      if (data_at < 0) data_at = cycle + ($urandom_range(3) == 0 ? $urandom_range(10) : 0);
      sta_exc  = ($urandom_range(99) < 3);
      sta_cause = ($urandom_range(1) != 0) ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
      sta_tval  = {$urandom, $urandom};
      if (sta_exc) n_sta_exc++;
    end

    // SC check in the first cycle the head shows the pass done with data
    if (cur_valid && !killed && !checked && sta_seen && cycle >= addr_at && (sta_exc || cycle >= data_at)
        && !cur_dies) begin
      checked = 1;
      if (!sta_exc && cur.kind == K_SC) begin
        sc_pass = hold && (resv_addr == cur.addr) && (resv_word == cur.word);
        if (sc_pass) begin
          n_sc_pass++;
          busy = 1;
        end else begin
          n_sc_fail++;
          if (expired && resv_addr == cur.addr && resv_word == cur.word) n_window_fail++;
        end
        expired = 0;
        hold = 0;
      end
      if (!sta_exc && sc_pass) begin
        nonint_expected = 1;
        nonint_from     = cycle + 1;
      end
    end else if (cur_valid && !checked && sta_seen && cycle >= addr_at && cur_dies) begin
      checked = 1;
    end

    // Store-buffer model
    first_req = s_req.valid && atomic_req_ready && sb_state == SB_IDLE;
    if (first_req) begin
      sb_req   = s_req;
      sb_error = 0;
      sb_for_killed = killed;
      had_request = 1;
      if (s_req.kind == ATOMIC_READ && !passed) fail("LR request before the drain");
      if (s_req.kind == ATOMIC_READ && !s_req.held && block && block_line == line_of(s_req.word)) begin
        fail("LR locked a line whose waiting snoop was not served");
      end
      if (s_req.kind == ATOMIC_READ && s_req.held != busy) fail("LR held flag");
      if (s_req.kind == ATOMIC_WRITE) begin
        sb_state = SB_WRITE;
        sb_due   = cycle + 1 + $urandom_range(3);
      end else if (s_req.held && $urandom_range(99) < 5) begin
        // A held read refused with an error must still give up the lock
        sb_state = SB_OWN;
        sb_due   = cycle + 1 + $urandom_range(3);
      end else if (s_req.held) begin
        sb_state = SB_READ;
        sb_due   = cycle + 1 + $urandom_range(3);
        sb_lock_from = cycle + 1;
      end else if ($urandom_range(99) < 5) begin
        sb_state = SB_OWN;
        sb_due   = cycle + 1 + $urandom_range(12);
      end else begin
        sb_state = SB_READ;
        sb_lock_from = cycle + 1 + $urandom_range(12);
        sb_due   = sb_lock_from + 1 + $urandom_range(2);
      end
    end else if (atomic_rsp.valid) begin
      unique case (sb_state)
        SB_OWN: begin
          sb_error = 1;
          n_own_errors++;
          sb_state = SB_IDLE;
          if (sb_req.held) begin
            busy = 0;
            n_held_errors++;
          end
        end
        SB_READ: begin
          sb_old = sb_mem[sb_req.word];
          if (sb_req.kind == ATOMIC_READ) begin
            sb_state = SB_IDLE;
            if (sb_req.held) begin
              busy = 0;
            end else if (!sb_for_killed && !killed && !cur_dies) begin
              hold       = 1;
              expired    = 0;
              hold_end   = cycle + LRSC_WINDOW;
              hold_line  = line_of(sb_req.word);
              hold_way   = line_way[pool_index(line_of(sb_req.word))];
            end
            if (!sb_for_killed && !killed && !cur_dies) begin
              resv_addr = cur.addr;
              resv_word = cur.word;
            end
          end else if (!sb_for_killed && !killed && !cur_dies) begin
            // The AMO arms in the cycle after its word is back under lock
            sb_new = amo_word(cur, sb_old);
            sb_state = SB_DATA;
            nonint_expected = 1;
            nonint_from     = cycle + 1;
          end else begin
            // A killed AMO writes its old word back
            sb_new = sb_old;
            sb_state = SB_DATA;
          end
        end
        SB_WRITE: begin
          if (sb_req.kind == ATOMIC_WRITE) begin
            sb_mem[sb_req.word] = merged(sb_mem[sb_req.word], sb_req.mask, sb_req.data);
            busy = 0;
          end else begin
            sb_mem[sb_req.word] = merged(sb_mem[sb_req.word], sb_req.mask, sb_wdata);
          end
          sb_state = SB_IDLE;
        end
        default: fail("store-buffer model answered in no state");
      endcase
    end
    if (s_write.valid && sb_state == SB_DATA) begin
      sb_wdata = s_write.data;
      sb_state = SB_WRITE;
      sb_due   = cycle + 1 + $urandom_range(3);
    end

    // Result taken by the LQ slot
    if (s_result.valid && head_result_ready && cur_valid && !killed && !cur_dies) begin
      accepted  = 1;
      commit_at = cycle + 1 + $urandom_range(5);
    end

    // Kill and flush of the head op
    if (kill) n_kills++;
    if (flush.valid) n_flushes++;
    if (kill) begin
      hold = 0;
      expired = 0;
      if (cur_valid && !killed && nonint_expected && cycle == nonint_from) begin
        n_kill_arm++;
        if (cur.kind == K_SC) busy = 0;
        if (cur.kind == K_AMO) sb_new = sb_old;
      end
    end
    if (cur_dies) begin
      // Where the op was: drain wait, address pass, request in flight,
      // result offered, result taken, or none of these yet
      if (!passed) n_kill_at[0]++;
      else if (sta_seen && !checked) n_kill_at[1]++;
      else if (had_request || sb_state != SB_IDLE || s_req.valid) n_kill_at[2]++;
      else if (s_result.valid && !accepted) n_kill_at[3]++;
      else if (accepted) n_kill_at[4]++;
      else n_kill_at[5]++;
      if (nonint_expected && cycle > nonint_from) fail("kill inside the non-interruptible window");
      if (!kill) n_head_flush++;
      if (!kill && cur.kind == K_LR && had_request && sb_state == SB_IDLE && hold
          && hold_line == line_of(cur.addr)) begin
        n_flush_kept++;
      end
      if (cur.kind == K_LR && (had_request || sb_state != SB_IDLE)) n_kill_lr++;
      killed  = 1;
      gone_at = cycle;
    end

    // Hold window ends
    if (hold && cycle >= hold_end) begin
      hold    = 0;
      expired = 1;
    end

    // Lock drop: a waited snoop blocks the next LR lock of that line
    lock_after = lock_now();
    if (lock_before && !lock_after) begin
      if (waited_now) begin
        block      = 1;
        block_line = hold_line;
        block_from = cycle;
        n_blocked++;
      end
      waited = 0;
    end else if (lock_before || (cur_valid && cur.kind == K_LR && (had_request || sb_state != SB_IDLE)
                                 && !first_req)) begin
      waited = waited_now;
    end else begin
      waited = 0;
    end
    if (first_req && s_req.kind == ATOMIC_READ && !s_req.held) waited = 0;
    if (line_event.valid && block && line_event.line != block_line && cur_valid && cur.kind == K_LR
        && !passed && line_of(cur.addr) == block_line) begin
      n_retake_order++;
    end
    if (line_event.valid && block && line_event.line == block_line) block = 0;
  endtask

  // ===========================================================================
  // Op lifetime: commit, kill, next op
  // ===========================================================================
  task automatic advance();
    if (!cur_valid) begin
      if (pending_ops.size() == 0) add_group();
      start_op(pending_ops.pop_front());
      return;
    end

    // I/O loads belong to another unit: complete them here after a while
    if (cur.kind == K_IO && shown && !accepted && !killed && cycle > present_at + 6) begin
      accepted  = 1;
      commit_at = cycle + 1;
    end

    if (killed) begin
      // The op is dispatched again with the same ROB index once the store
      // buffer model is idle, so an old request cannot be taken for it
      if (sb_state == SB_IDLE && !atomic_req.valid && cycle > gone_at + 1) begin
        op_t again;
        again = cur;
        again.lq = '{wrap: 1'((lq_next / 64) % 2), idx: LQ_IDX_BITS'(lq_next % 64)};
        lq_next++;
        cur_valid = 0;
        start_op(again);
        present_at += 3;
        n_ops[again.kind]--;
      end
    end else if (accepted && cycle >= commit_at) begin
      commit_seq++;
      cur_valid    = 0;
      grace_cycle  = cycle;
      grace_nonint = nonint_expected && cycle >= nonint_from;
    end
  endtask

  bit trace;

  // DUT outputs as they were before the edge
  sb_atomic_req_t   s_req;
  sb_atomic_write_t s_write;
  amo_sta_req_t     s_sta;
  head_result_t     s_result;

  task automatic tick();
    #2;
    if (trace) begin
      $display("%0d: cur %0b kind %0d shown %0b passed %0b killed %0b drained %0b wait %0b req %0b sb %0d hold %0b busy %0b lock %0b kill %0b flush %0b",
               cycle, cur_valid, cur.kind, shown, passed, killed, drained, drain_wait, atomic_req.valid, sb_state, hold,
               busy, amo_lock.valid, kill, flush.valid);
    end
    check_outputs();
    s_req    = atomic_req;
    s_write  = atomic_write;
    s_sta    = sta_req;
    s_result = head_result;
    drained_prev = drained;
    nonint_prev  = nonint;
    lock_prev    = amo_lock.valid;
    @(posedge clk);
    #1;
    model_edge();
    cycle++;
    commit_ptr = rob_tag(commit_seq);
    advance();
    commit_ptr = rob_tag(commit_seq);
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Every model restarts. A store-buffer access in flight still finishes in
  // memory, so the reference takes the memory word as it is.
  task automatic mid_reset();
    rst_n = 1'b0;
    #1;
    if (head_result.valid !== 1'b0 || sta_req.valid !== 1'b0 || atomic_req.valid !== 1'b0
        || amo_lock.valid !== 1'b0 || nonint !== 1'b0 || atomic_write.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    if (cur_valid) ref_mem[cur.addr] = sb_mem[cur.addr];
    sb_state = SB_IDLE;
    hold = 0;
    busy = 0;
    waited = 0;
    block = 0;
    for (int i = 0; i < LINES; i++) serve_at[i] = -1;
    kill = 0;
    flush = '0;
    lock_wait = '0;
    line_event = '0;
    atomic_rsp = '0;
    head_op = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle += 2;
    nonint_prev = 0;
    grace_cycle = -1;
    if (cur_valid) begin
      op_t again;
      again = cur;
      cur_valid = 0;
      start_op(again);
      n_ops[again.kind]--;
    end
    n_resets++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    int          last_commit;
    longint      last_seq;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("trace");

    for (int i = 0; i < LINES; i++) begin
      pool[i]     = {$urandom, 6'(i * 5)};
      line_way[i] = 4'($urandom);
      serve_at[i] = -1;
    end
    cycle = 0;
    errors = 0;
    rob_next = 0;
    lq_next = 0;
    sq_next = 0;
    commit_seq = 0;
    cur_valid = 0;
    sb_state = SB_IDLE;
    hold = 0;
    hold_end = -10;
    expired = 0;
    grace_cycle = -1;
    grace_nonint = 0;
    busy = 0;
    waited = 0;
    block = 0;
    block_from = 0;
    retake_phase = 0;
    drained = 1'b1;
    drained_prev = 1;
    nonint_prev = 0;
    lock_prev = 0;
    p_drained = 75;
    p_kill = 4;
    p_wait = 8;

    commit_ptr = '0;
    kill = 1'b0;
    flush = '0;
    head_op = '0;
    head_result_ready = 1'b0;
    sta_ready = 1'b0;
    sq_head = '0;
    atomic_req_ready = 1'b0;
    atomic_rsp = '0;
    lock_wait = '0;
    line_event = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    last_commit = 0;
    last_seq = 0;
    while (commit_seq < OPS) begin
      if (commit_seq == OPS / 2 && n_resets == 0) mid_reset();
      if (commit_seq == OPS / 4) p_kill = 12;
      if (commit_seq == 3 * OPS / 4) p_wait = 30;
      if (commit_seq == 7 * OPS / 8) retake_phase = 1;
      drive_cycle();
      tick();
      if (commit_seq != last_seq) begin
        last_seq = commit_seq;
        last_commit = cycle;
      end
      if (cycle - last_commit > STALL) begin
        fail($sformatf("no commit for %0d cycles, head kind %0d", STALL, cur.kind));
        break;
      end
    end

    // Memory written by the store-buffer model equals the reference
    foreach (ref_mem[a]) begin
      if (sb_mem[a] !== ref_mem[a]) fail($sformatf("word %011x holds %016x expected %016x", a, sb_mem[a], ref_mem[a]));
    end

    $display("window %0d: AMO %0d LR %0d SC %0d FENCE %0d IO %0d", LRSC_WINDOW, n_ops[K_AMO], n_ops[K_LR],
             n_ops[K_SC], n_ops[K_FENCE], n_ops[K_IO]);
    $display("SC pass %0d fail %0d (window %0d), LR held %0d other line %0d, blocked %0d block waits %0d",
             n_sc_pass, n_sc_fail, n_window_fail, n_lr_held, n_lr_other, n_blocked, n_block_wait);
    $display("kills %0d (arm %0d, LR in flight %0d) flushes %0d (head %0d) own errors %0d faults %0d",
             n_kills, n_kill_arm, n_kill_lr, n_flushes, n_head_flush, n_own_errors, n_sta_exc);
    $display("held reads refused %0d, longest lock %0d cycles, LR flushed after its read with the hold kept %0d",
             n_held_errors, lock_run_max, n_flush_kept);
    $display("fence drains %0d snoop waits %0d resets %0d, other lines served ahead of a blocked LR %0d",
             n_fence_drain, n_waits, n_resets, n_retake_order);
    $display("kills and head flushes at drain %0d, address pass %0d, request %0d, result %0d, after result %0d, other %0d",
             n_kill_at[0], n_kill_at[1], n_kill_at[2], n_kill_at[3], n_kill_at[4], n_kill_at[5]);
    for (int k = 0; k < 5; k++) begin
      if (n_kill_at[k] == 0) fail($sformatf("no kill at point %0d", k));
    end
    for (int o = 0; o < 9; o++) begin
      if (n_amo_ops[o][0] == 0 || n_amo_ops[o][1] == 0) fail($sformatf("AMO op %0d not run at both widths", o));
    end
    if (n_sc_pass == 0 || n_sc_fail == 0 || n_window_fail == 0 || n_lr_held == 0 || n_lr_other == 0
        || n_blocked == 0 || n_block_wait == 0 || n_kill_arm == 0 || n_kill_lr == 0 || n_head_flush == 0
        || n_own_errors == 0 || n_held_errors == 0 || n_flush_kept == 0 || n_sta_exc == 0 || n_fence_drain == 0
        || n_retake_order == 0) begin
      fail("a stimulus class never occurred");
    end
    if (errors == 0) $display("TEST PASSED tb_amo");
    else $display("TEST FAILED tb_amo: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED tb_amo: watchdog");
    $finish;
  end

endmodule
