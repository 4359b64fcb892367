// =============================================================================
// tb_amo_snoop.sv : AMO atomicity against another hart's writes
// =============================================================================

`timescale 1ns / 1ps

module tb_amo_snoop;
  import tnl_pkg::*;

  parameter int unsigned SB_ENTRIES = 4;
  parameter int unsigned OPS        = 1500;

  localparam int unsigned ROB_SIZE   = 512;
  localparam int unsigned LINES      = 2;
  localparam int unsigned STALL      = 2000;
  localparam int unsigned SNOOP_RATE = 4;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                clk;
  logic                rst_n;
  rob_tag_t            commit_ptr;
  logic                kill;
  logic                nonint;
  head_op_t            head_op;
  head_result_t        head_result;
  logic                head_result_ready;
  logic                drain_wait;
  amo_sta_req_t        sta_req;
  logic                sta_ready;
  sq_head_t            sq_head;
  sb_atomic_req_t      atomic_req;
  logic                atomic_req_ready;
  sb_atomic_rsp_t      atomic_rsp;
  sb_atomic_write_t    atomic_write;
  dc_lock_t            amo_lock;
  own_req_t            own_req;
  own_rsp_t            own_rsp;
  line_event_t         line_event;
  lock_wait_t          lock_wait;
  dc_drain_req_t       drain;
  logic [DC_BANKS-1:0] drain_gnt;
  dc_drain_rdata_t     drain_rdata;
  dc_lock_t            sb_lock;
  logic                sb_empty;
  io_store_t           io_store;

  tnl_amo u_amo (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .commit_ptr_i       (commit_ptr),
      .kill_i             (kill),
      .flush_i            ('0),
      .nonint_o           (nonint),
      .head_op_i          (head_op),
      .head_result_o      (head_result),
      .head_result_ready_i(head_result_ready),
      .drained_i          (sb_empty),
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

  tnl_sb #(
      .SB_ENTRIES(SB_ENTRIES),
      .LOAD_PIPES(1)
  ) u_sb (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .commit_i          ('0),
      .commit_ready_o    (),
      .fwd_req_i         ('0),
      .fwd_ppn_i         ('0),
      .fwd_rsp_o         (),
      .own_req_o         (own_req),
      .own_req_ready_i   (1'b1),
      .own_rsp_i         (own_rsp),
      .own_drop_i        ('0),
      .line_event_i      (line_event),
      .drain_o           (drain),
      .drain_gnt_i       (drain_gnt),
      .lock_o            (sb_lock),
      .keep_o            (),
      .atomic_req_i      (atomic_req),
      .atomic_req_ready_o(atomic_req_ready),
      .atomic_write_i    (atomic_write),
      .atomic_rsp_o      (atomic_rsp),
      .drain_rdata_i     (drain_rdata),
      .io_store_o        (io_store),
      .io_store_done_i   (1'b0),
      .lock_wait_i       (lock_wait),
      .sfence_wait_i     (1'b0),
      .barrier_wait_i    (drain_wait),
      .empty_o           (sb_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Coherent memory with a second writer
  // ===========================================================================
  // The other hart picks a line and a word about once in SNOOP_RATE cycles.
  // If this hart owns the line and has it locked, the snoop is refused with
  // lock_wait. Otherwise the line is taken with a line event and the word is
  // written at once. A line granted to this hart is left alone for 4 cycles,
  // as the post-fill hold of the MSHR does.
  logic [37:0] pool      [LINES];
  bit          owned     [LINES];
  int          fill_hold [LINES];
  logic [63:0] mem       [logic [40:0]];
  int          cycle;
  int          errors;
  bit          wanting;
  own_req_t    want;
  int          grant_at;
  bit          read_pending;
  logic [40:0] read_addr;
  bit          snoop_try;
  int          snoop_line;
  logic [2:0]  snoop_word;
  logic [63:0] snoop_value;
  int          n_snoops;
  int          n_snoop_waits;
  int          n_other_writes;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic rob_tag_t rob_tag(longint rob);
    return '{wrap: 1'((rob / ROB_SIZE) % 2), idx: ROB_IDX_BITS'(rob % ROB_SIZE)};
  endfunction

  function automatic int line_index(logic [37:0] line);
    for (int i = 0; i < LINES; i++) if (pool[i] == line) return i;
    return -1;
  endfunction

  function automatic int set_index(logic [SET_BITS-1:0] set);
    for (int i = 0; i < LINES; i++) if (pool[i][5:0] == set) return i;
    return -1;
  endfunction

  function automatic bit locked(int i);
    return (amo_lock.valid && amo_lock.set == pool[i][5:0])
        || (sb_lock.valid && sb_lock.set == pool[i][5:0]);
  endfunction

  // Answers of the cycle
  own_rsp_t    rsp_d;
  line_event_t event_d;
  lock_wait_t  wait_d;
  bit          write_d;

  always_comb begin
    int i;
    rsp_d   = '0;
    event_d = '0;
    wait_d  = '0;
    write_d = 0;
    i       = wanting ? line_index(want.line) : -1;
    if (wanting && cycle >= grant_at) begin
      rsp_d.valid = 1'b1;
      rsp_d.entry = want.entry;
      rsp_d.line  = want.line;
      rsp_d.owned = 1'b1;
      rsp_d.way   = WAY_BITS'(i);
    end
    if (snoop_try && (snoop_line != i || !rsp_d.valid) && cycle >= fill_hold[snoop_line]) begin
      if (owned[snoop_line] && locked(snoop_line)) begin
        wait_d.valid = 1'b1;
        wait_d.line  = pool[snoop_line];
      end else begin
        write_d = 1;
        if (owned[snoop_line]) begin
          event_d.valid = 1'b1;
          event_d.kind  = LINE_EVENT_INVAL;
          event_d.line  = pool[snoop_line];
        end
      end
    end
  end

  always_comb begin
    own_rsp    = rsp_d;
    line_event = event_d;
    lock_wait  = wait_d;
    drain_gnt  = drain.valid;
    if (event_d.valid && drain.set == event_d.line[5:0]) drain_gnt = '0;
    drain_rdata       = '0;
    drain_rdata.valid = read_pending;
    drain_rdata.data  = read_pending ? mem[read_addr] : '0;
  end

  // ===========================================================================
  // Op under test
  // ===========================================================================
  // The core performs an AMO in its own model in the cycle nonint_o rises,
  // so its result and its write must both follow from the word as it was
  // in that cycle. A kill before the rise, or in the cycle of the rise,
  // must leave memory unchanged.
  bit          op_live;
  bit          op_killed;
  bit          op_armed;
  bit          op_written;
  amo_op_e     op_kind;
  logic [40:0] op_addr;
  bit          op_word;
  bit          op_upper;
  logic [63:0] op_operand;
  logic [63:0] op_snapshot;
  logic [63:0] op_new;
  bit          nonint_before;
  int          n_amo;
  int          n_killed;
  int          n_killed_armed;

  function automatic logic [63:0] loaded(bit word, bit upper, logic [63:0] value);
    logic [31:0] half;
    if (!word) return value;
    half = upper ? value[63:32] : value[31:0];
    return {{32{half[31]}}, half};
  endfunction

  function automatic logic [63:0] apply(amo_op_e op, bit word, bit upper, logic [63:0] old, logic [63:0] b);
    logic [63:0] a;
    logic [63:0] r;
    logic [63:0] bx;
    a  = loaded(word, upper, old);
    bx = word ? {{32{b[31]}}, b[31:0]} : b;
    case (op)
      AMO_SWAP: r = bx;
      AMO_ADD:  r = a + bx;
      AMO_XOR:  r = a ^ bx;
      AMO_AND:  r = a & bx;
      AMO_OR:   r = a | bx;
      AMO_MIN:  r = ($signed(a) < $signed(bx)) ? a : bx;
      AMO_MAX:  r = ($signed(a) > $signed(bx)) ? a : bx;
      AMO_MINU: r = (a < bx) ? a : bx;
      default:  r = (a > bx) ? a : bx;
    endcase
    if (!word) return r;
    return upper ? {r[31:0], old[31:0]} : {old[63:32], r[31:0]};
  endfunction

  // ===========================================================================
  // Model and checks at the clock
  // ===========================================================================
  always @(posedge clk) begin
    if (!rst_n) begin
      wanting       <= 0;
      read_pending  <= 0;
      snoop_try     <= 0;
      nonint_before <= 0;
    end else begin
      int i;

      // Rise of the flag fixes the AMO's old word
      if (nonint && !nonint_before) begin
        if (!op_live || op_armed) begin
          fail("nonint_o rose with no AMO waiting at the head");
        end else begin
          op_armed    = 1;
          op_snapshot = mem[op_addr];
          op_new      = apply(op_kind, op_word, op_upper, op_snapshot, op_operand);
        end
      end
      nonint_before <= nonint;

      // Ownership requests
      if (own_req.valid && !wanting) begin
        wanting  <= 1;
        want     <= own_req;
        grant_at <= cycle + 2 + $urandom_range(4);
      end
      if (rsp_d.valid) begin
        i = line_index(rsp_d.line);
        wanting      <= 0;
        owned[i]     = 1;
        fill_hold[i] = cycle + 4;
      end

      // Drain reads and writes, only to an owned line
      read_pending <= 0;
      for (int w = 0; w < DC_BANKS; w++) begin
        if (drain.valid[w] && drain_gnt[w]) begin
          logic [40:0] a;
          i = set_index(drain.set);
          a = {pool[i], 3'(w)};
          if (!owned[i]) fail($sformatf("drain to line %0d, which this hart does not own", i));
          if (drain.read) begin
            read_pending <= 1;
            read_addr    <= a;
          end else begin
            logic [63:0] want_word;
            if (!op_live || a != op_addr) begin
              fail($sformatf("write to %011x with no AMO to that word", a));
            end else if (op_written) begin
              fail("second write by one AMO");
            end else begin
              want_word = op_killed ? mem[a] : op_new;
              if (!op_killed && !op_armed) fail("AMO wrote before nonint_o rose");
              for (int b = 0; b < 8; b++) begin
                if (drain.mask[w][b] && drain.data[w][8*b+:8] !== want_word[8*b+:8]) begin
                  fail($sformatf("AMO %s%s wrote %02x to byte %0d of %011x, expected %02x", op_kind.name(),
                                 op_killed ? " (killed)" : "", drain.data[w][8*b+:8], b, a,
                                 want_word[8*b+:8]));
                end
              end
            end
            op_written = 1;
            for (int b = 0; b < 8; b++) begin
              if (drain.mask[w][b]) mem[a][8*b+:8] = drain.data[w][8*b+:8];
            end
          end
        end
      end

      // The other hart
      if (wait_d.valid) n_snoop_waits++;
      if (event_d.valid) begin
        owned[snoop_line] = 0;
        n_snoops++;
      end
      if (write_d) begin
        logic [40:0] a;
        a = {pool[snoop_line], snoop_word};
        if (op_live && op_armed && !op_written && !op_killed && pool[snoop_line] == op_addr[40:3]) begin
          fail("the other hart wrote the AMO's line between nonint_o and the AMO's write");
        end
        mem[a] = snoop_value;
        n_other_writes++;
      end
      snoop_try   <= ($urandom_range(SNOOP_RATE - 1) == 0);
      snoop_line  <= $urandom_range(LINES - 1);
      snoop_word  <= 3'($urandom_range(7));
      snoop_value <= {$urandom, $urandom};
    end
  end

  // ===========================================================================
  // Ops at the head
  // ===========================================================================
  // One AMO through the head. A kill is sent at kill_after cycles from the
  // start if the flag is low then or has just risen, otherwise the op runs on.
  task automatic run_amo(longint rob, int kill_after);
    int  start;
    int  addr_at;
    bit  sta_done;
    bit  done;
    head_op = '0;
    head_op.valid    = 1'b1;
    head_op.rob      = rob_tag(rob);
    head_op.lq       = '{wrap: 1'b0, idx: LQ_IDX_BITS'(rob % 64)};
    head_op.sq       = '{wrap: 1'b0, idx: SQ_IDX_BITS'(rob % 48)};
    head_op.uop_type = UOP_AMO;
    head_op.amo_op   = op_kind;
    head_op.word     = op_addr;
    head_op.mask     = op_word ? (op_upper ? 8'hf0 : 8'h0f) : 8'hff;
    head_op.size     = op_word ? SIZE_4 : SIZE_8;
    head_op.vaddr    = {23'h0, op_addr};
    head_op.dest     = 8'(rob);
    start    = cycle;
    sta_done = 0;
    addr_at  = -1;
    done     = 0;
    while (!done) begin
      sta_ready          = 1'b1;
      sq_head            = '0;
      sq_head.valid      = 1'b1;
      sq_head.sq         = head_op.sq;
      sq_head.data       = op_operand;
      sq_head.data_valid = 1'b1;
      sq_head.addr_done  = sta_done && cycle >= addr_at;
      head_result_ready  = 1'b1;
      kill               = 1'b0;
      #2;
      if (sta_req.valid && !sta_done) begin
        sta_done = 1;
        addr_at  = cycle + 3 + $urandom_range(4);
      end
      if (head_result.valid) begin
        if (op_killed) fail("result after a kill");
        if (head_result.exc) fail("exception without an error");
        if (!op_armed) begin
          fail("AMO result without nonint_o");
        end else if (head_result.data !== loaded(op_word, op_upper, op_snapshot)) begin
          fail($sformatf("AMO %s at %011x returned %016x, expected %016x (the word when nonint_o rose)",
                         op_kind.name(), op_addr, head_result.data, loaded(op_word, op_upper, op_snapshot)));
        end
        done = 1;
      end else if (kill_after >= 0 && cycle - start == kill_after && (!nonint || !nonint_before)) begin
        kill      = 1'b1;
        op_killed = 1;
        n_killed++;
        if (nonint) n_killed_armed++;
        done = 1;
      end
      @(posedge clk);
      #1;
      cycle++;
      if (cycle - start > STALL) begin
        fail("AMO never completed");
        break;
      end
    end
    kill              = 1'b0;
    head_op           = '0;
    head_result_ready = 1'b0;
    sq_head           = '0;

    // A killed AMO still finishes its memory side before the unit is idle
    while (!(u_amo.state_q inside {HEAD_IDLE, HEAD_COMMIT}) || !sb_empty) begin
      @(posedge clk);
      #1;
      cycle++;
      if (cycle - start > STALL) begin
        fail("killed AMO never left");
        break;
      end
    end
    if (!op_killed) begin
      repeat (2) begin
        @(posedge clk);
        #1;
        cycle++;
      end
    end
    commit_ptr = rob_tag(rob + 1);
    @(posedge clk);
    #1;
    cycle++;
    if (!op_written && !op_killed) fail("AMO completed without a write");
    op_live = 0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    longint      rob;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int i = 0; i < LINES; i++) begin
      pool[i]      = {$urandom, 6'(i * 9 + 1)};
      owned[i]     = 0;
      fill_hold[i] = 0;
      for (int w = 0; w < 8; w++) mem[{pool[i], 3'(w)}] = {$urandom, $urandom};
    end
    cycle = 0;
    errors = 0;
    rob = 0;
    commit_ptr = '0;
    kill = 1'b0;
    head_op = '0;
    head_result_ready = 1'b0;
    sta_ready = 1'b0;
    sq_head = '0;
    op_live = 0;
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int n = 0; n < OPS; n++) begin
      op_addr    = {pool[$urandom_range(LINES - 1)], 3'($urandom_range(7))};
      op_word    = $urandom_range(1);
      op_upper   = op_word && $urandom_range(1);
      op_operand = {$urandom, $urandom};
      op_kind    = amo_op_e'($urandom_range(8));
      op_killed  = 0;
      op_armed   = 0;
      op_written = 0;
      op_live    = 1;
      n_amo++;
      run_amo(rob++, ($urandom_range(3) == 0) ? int'($urandom_range(30)) : -1);
    end

    $display("AMO %0d, killed %0d (%0d in the cycle nonint_o rose), snoops %0d, refused %0d, other writes %0d",
             n_amo, n_killed, n_killed_armed, n_snoops, n_snoop_waits, n_other_writes);
    if (n_snoop_waits == 0) fail("no snoop ever met a locked line");
    if (n_killed_armed == 0) fail("no kill met the cycle in which nonint_o rose");
    if (errors == 0) $display("TEST PASSED tb_amo_snoop");
    else $display("TEST FAILED tb_amo_snoop: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (OPS * 400 + 10000) @(posedge clk);
    $display("TEST FAILED tb_amo_snoop: watchdog");
    $finish;
  end

endmodule
