// =============================================================================
// tb_amo_pair.sv : two harts in LR/SC loops on one line
// =============================================================================

`timescale 1ns / 1ps

module tb_amo_pair;
  import tnl_pkg::*;

  parameter int unsigned LRSC_WINDOW = 32;
  parameter int unsigned LOOPS       = 400;

  localparam int unsigned HARTS    = 2;
  localparam int unsigned ROB_SIZE = 512;
  localparam int unsigned LINES    = 2;
  localparam int unsigned STALL    = 4000;

  // ===========================================================================
  // Two harts: atomics unit and store buffer each
  // ===========================================================================
  logic clk;
  logic rst_n;

  rob_tag_t            commit_ptr        [HARTS];
  head_op_t            head_op           [HARTS];
  head_result_t        head_result       [HARTS];
  logic                head_result_ready [HARTS];
  logic                drain_wait        [HARTS];
  amo_sta_req_t        sta_req           [HARTS];
  sq_head_t            sq_head           [HARTS];
  sb_atomic_req_t      atomic_req        [HARTS];
  logic                atomic_req_ready  [HARTS];
  sb_atomic_rsp_t      atomic_rsp        [HARTS];
  sb_atomic_write_t    atomic_write      [HARTS];
  dc_lock_t            amo_lock          [HARTS];
  lock_wait_t          lock_wait         [HARTS];
  line_event_t         line_event        [HARTS];
  own_req_t            own_req           [HARTS];
  own_rsp_t            own_rsp           [HARTS];
  dc_drain_req_t       drain             [HARTS];
  logic [DC_BANKS-1:0] drain_gnt         [HARTS];
  dc_drain_rdata_t     drain_rdata       [HARTS];
  dc_lock_t            sb_lock           [HARTS];
  logic                sb_empty          [HARTS];

  for (genvar h = 0; h < HARTS; h++) begin : g_hart
    tnl_amo #(
        .LRSC_WINDOW(LRSC_WINDOW)
    ) u_amo (
        .clk_i              (clk),
        .rst_ni             (rst_n),
        .commit_ptr_i       (commit_ptr[h]),
        .kill_i             (1'b0),
        .flush_i            ('0),
        .nonint_o           (),
        .head_op_i          (head_op[h]),
        .head_result_o      (head_result[h]),
        .head_result_ready_i(head_result_ready[h]),
        .drained_i          (sb_empty[h]),
        .drain_wait_o       (drain_wait[h]),
        .amo_sta_req_o      (sta_req[h]),
        .amo_sta_ready_i    (1'b1),
        .sq_head_i          (sq_head[h]),
        .atomic_req_o       (atomic_req[h]),
        .atomic_req_ready_i (atomic_req_ready[h]),
        .atomic_rsp_i       (atomic_rsp[h]),
        .atomic_write_o     (atomic_write[h]),
        .amo_lock_o         (amo_lock[h]),
        .lock_wait_i        (lock_wait[h]),
        .line_event_i       (line_event[h])
    );

    tnl_sb #(
        .SB_ENTRIES(4),
        .LOAD_PIPES(1)
    ) u_sb (
        .clk_i             (clk),
        .rst_ni            (rst_n),
        .commit_i          ('0),
        .commit_ready_o    (),
        .fwd_req_i         ('0),
        .fwd_ppn_i         ('0),
        .fwd_rsp_o         (),
        .own_req_o         (own_req[h]),
        .own_req_ready_i   (1'b1),
        .own_rsp_i         (own_rsp[h]),
        .own_drop_i        ('0),
        .line_event_i      (line_event[h]),
        .drain_o           (drain[h]),
        .drain_gnt_i       (drain_gnt[h]),
        .lock_o            (sb_lock[h]),
        .keep_o            (),
        .atomic_req_i      (atomic_req[h]),
        .atomic_req_ready_o(atomic_req_ready[h]),
        .atomic_write_i    (atomic_write[h]),
        .atomic_rsp_o      (atomic_rsp[h]),
        .drain_rdata_i     (drain_rdata[h]),
        .io_store_o        (),
        .io_store_done_i   (1'b0),
        .lock_wait_i       (lock_wait[h]),
        .sfence_wait_i     (1'b0),
        .barrier_wait_i    (drain_wait[h]),
        .empty_o           (sb_empty[h])
    );
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Coherent memory model
  // ===========================================================================
  // One owner per line. A request for a line the other hart owns snoops it:
  // while that hart has the line locked the snoop reports it on lock_wait and
  // is retried 4 to 16 cycles later, otherwise the line moves with a line
  // event and the grant follows a few cycles later. Drains are checked
  // against the owner.
  logic [37:0] pool     [LINES];
  int          owner    [LINES];
  logic [63:0] mem      [logic [40:0]];
  int          cycle;
  int          errors;
  bit          wanting  [HARTS];
  own_req_t    want     [HARTS];
  int          grant_at [HARTS];
  bit          read_pending [HARTS];
  logic [40:0] read_addr    [HARTS];
  int          fill_hold [LINES];
  bit          transit   [HARTS];
  int          retry_at  [HARTS];
  int          n_snoop_waits;
  int          n_moves;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic int line_index(logic [37:0] line);
    for (int i = 0; i < LINES; i++) if (pool[i] == line) return i;
    return -1;
  endfunction

  function automatic int set_index(logic [SET_BITS-1:0] set);
    for (int i = 0; i < LINES; i++) if (pool[i][5:0] == set) return i;
    return -1;
  endfunction

  function automatic bit locked(int h, int i);
    return (amo_lock[h].valid && amo_lock[h].set == pool[i][5:0])
        || (sb_lock[h].valid && sb_lock[h].set == pool[i][5:0]);
  endfunction

  // Combinational answers of the cycle, decided at the start of the cycle
  own_rsp_t    rsp_d   [HARTS];
  line_event_t event_d [HARTS];
  lock_wait_t  wait_d  [HARTS];
  bit          move_d  [HARTS];

  // A line moved to a hart is not snooped away before that hart has its
  // grant, as the home waits for GrantAck, and one line moves at most once
  // per cycle.
  always_comb begin
    bit moving [LINES];
    for (int i = 0; i < LINES; i++) moving[i] = 0;
    for (int h = 0; h < HARTS; h++) begin
      rsp_d[h]   = '0;
      event_d[h] = '0;
      wait_d[h]  = '0;
      move_d[h]  = 0;
    end
    for (int h = 0; h < HARTS; h++) begin
      int i;
      int o;
      o = 1 - h;
      if (!wanting[h] || cycle < retry_at[h]) continue;
      i = line_index(want[h].line);
      if (moving[i] || (owner[i] == o && transit[o]) || cycle < fill_hold[i]) begin
        continue;
      end else if (owner[i] == h) begin
        if (cycle >= grant_at[h]) begin
          rsp_d[h].valid = 1'b1;
          rsp_d[h].entry = want[h].entry;
          rsp_d[h].line  = want[h].line;
          rsp_d[h].owned = 1'b1;
          rsp_d[h].way   = WAY_BITS'(i);
        end
      end else if (owner[i] == o && locked(o, i)) begin
        wait_d[o].valid = 1'b1;
        wait_d[o].line  = pool[i];
      end else begin
        move_d[h] = 1;
        moving[i] = 1;
        if (owner[i] == o) begin
          event_d[o].valid = 1'b1;
          event_d[o].kind  = LINE_EVENT_INVAL;
          event_d[o].line  = pool[i];
        end
      end
    end
  end

  always_comb begin
    for (int h = 0; h < HARTS; h++) begin
      own_rsp[h]    = rsp_d[h];
      line_event[h] = event_d[h];
      lock_wait[h]  = wait_d[h];

      // The snooped hart's drain to the line being moved is refused
      drain_gnt[h] = drain[h].valid;
      if (event_d[h].valid && drain[h].set == event_d[h].line[5:0]) drain_gnt[h] = '0;
      drain_rdata[h]       = '0;
      drain_rdata[h].valid = read_pending[h];
      drain_rdata[h].data  = read_pending[h] ? mem[read_addr[h]] : '0;
    end
  end

  always @(posedge clk) begin
    if (rst_n) begin
      for (int h = 0; h < HARTS; h++) begin
        int i;
        // Requests and grants
        if (own_req[h].valid && !wanting[h]) begin
          wanting[h] <= 1;
          want[h]    <= own_req[h];
          grant_at[h] <= cycle + 2;
        end
        // Like the post-fill hold, a granted line stays a few cycles so the
        // store buffer can take its lock
        if (rsp_d[h].valid) begin
          wanting[h] <= 0;
          transit[h] <= 0;
          fill_hold[line_index(rsp_d[h].line)] <= cycle + 4;
        end
        // A snoop that found the line locked is retried some cycles later
        if (lock_wait[h].valid) begin
          n_snoop_waits++;
          retry_at[1-h] <= cycle + 4 + $urandom_range(12);
        end
        if (move_d[h]) begin
          i = line_index(want[h].line);
          owner[i]    = h;
          transit[h]  <= 1;
          grant_at[h] <= cycle + 3 + $urandom_range(3);
          n_moves++;
        end

        // Drain reads and writes, only by the owner
        read_pending[h] <= 0;
        for (int w = 0; w < DC_BANKS; w++) begin
          if (drain[h].valid[w] && drain_gnt[h][w]) begin
            logic [40:0] a;
            i = set_index(drain[h].set);
            a = {pool[i], 3'(w)};
            if (owner[i] != h) fail($sformatf("hart %0d drains line %0d it does not own", h, i));
            if (drain[h].read) begin
              read_pending[h] <= 1;
              read_addr[h]    <= a;
            end else begin
              for (int b = 0; b < 8; b++) begin
                if (drain[h].mask[w][b]) mem[a][8*b+:8] = drain[h].data[w][8*b+:8];
              end
            end
          end
        end
      end
    end
  end

  // ===========================================================================
  // Cores: constrained LR/SC increment loops
  // ===========================================================================
  longint rob_next     [HARTS];
  int     max_attempts [HARTS];
  int     max_cycles   [HARTS];
  int     retries      [HARTS];
  int     done_loops   [HARTS];

  task automatic head(int h, uop_type_e uop, logic [40:0] addr, logic [63:0] operand, output logic [63:0] data);
    int start;
    bit sta_seen;
    int addr_at;
    longint rob;
    rob = rob_next[h]++;
    head_op[h] = '0;
    head_op[h].valid    = 1'b1;
    head_op[h].rob      = '{wrap: 1'((rob / ROB_SIZE) % 2), idx: ROB_IDX_BITS'(rob % ROB_SIZE)};
    head_op[h].lq       = '{wrap: 1'b0, idx: LQ_IDX_BITS'(rob % 64)};
    head_op[h].sq       = '{wrap: 1'b0, idx: SQ_IDX_BITS'(rob % 48)};
    head_op[h].uop_type = uop;
    head_op[h].amo_op   = AMO_ADD;
    head_op[h].word     = addr;
    head_op[h].mask     = 8'hff;
    head_op[h].size     = SIZE_8;
    head_op[h].vaddr    = {23'h0, addr};
    start = cycle;
    sta_seen = 0;
    addr_at = 0;
    forever begin
      sq_head[h] = '0;
      if (uop != UOP_LR) begin
        sq_head[h].valid      = 1'b1;
        sq_head[h].sq         = head_op[h].sq;
        sq_head[h].data       = operand;
        sq_head[h].data_valid = 1'b1;
        sq_head[h].addr_done  = sta_seen && cycle >= addr_at;
      end
      head_result_ready[h] = 1'b1;
      #2;
      if (sta_req[h].valid && !sta_seen) begin
        sta_seen = 1;
        addr_at  = cycle + 7;
      end
      if (head_result[h].valid) begin
        data = head_result[h].data;
        @(posedge clk);
        #1;
        break;
      end
      @(posedge clk);
      #1;
      if (cycle - start > STALL) begin
        fail($sformatf("hart %0d op never completed", h));
        break;
      end
    end
    head_op[h] = '0;
    head_result_ready[h] = 1'b0;
    sq_head[h] = '0;
    repeat (2) @(posedge clk);
    #1;
    commit_ptr[h] = '{wrap: 1'(((rob + 1) / ROB_SIZE) % 2), idx: ROB_IDX_BITS'((rob + 1) % ROB_SIZE)};
    @(posedge clk);
    #1;
  endtask

  task automatic core(int h);
    logic [40:0] counter;
    logic [63:0] value;
    logic [63:0] status;
    counter = {pool[0], 3'd2};
    for (int n = 0; n < LOOPS; n++) begin
      int attempts;
      int start;
      attempts = 0;
      start = cycle;
      do begin
        attempts++;
        head(h, UOP_LR, counter, '0, value);
        head(h, UOP_SC, counter, value + 1, status);
        if (status != 0) retries[h]++;
      end while (status != 0 && errors == 0 && attempts < 50);
      if (attempts > max_attempts[h]) max_attempts[h] = attempts;
      if (cycle - start > max_cycles[h]) max_cycles[h] = cycle - start;
      done_loops[h]++;
      // Unrelated AMO on the other line now and then
      if ($urandom_range(3) == 0) head(h, UOP_AMO, {pool[1], 3'($urandom_range(7))}, 64'd1, value);
      if ($urandom_range(3) == 0) begin
        repeat ($urandom_range(6)) @(posedge clk);
        #1;
      end
    end
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  bit trace;
  always @(negedge clk) begin
    if (trace) begin
      $display("%0d: h0 st %0d lock %0b blk %0b/%0h want %0b wait %0b ev %0b sbph %0d act %0b yield %0b | h1 st %0d lock %0b blk %0b/%0h want %0b wait %0b ev %0b sbph %0d act %0b yield %0b | owner %0d",
               cycle, g_hart[0].u_amo.state_q, amo_lock[0].valid, g_hart[0].u_amo.block_q, g_hart[0].u_amo.block_line_q[3:0],
               wanting[0], lock_wait[0].valid, line_event[0].valid, g_hart[0].u_sb.phase_q, g_hart[0].u_sb.atomic_active_q,
               g_hart[0].u_sb.yield_q,
               g_hart[1].u_amo.state_q, amo_lock[1].valid, g_hart[1].u_amo.block_q, g_hart[1].u_amo.block_line_q[3:0],
               wanting[1], lock_wait[1].valid, line_event[1].valid, g_hart[1].u_sb.phase_q, g_hart[1].u_sb.atomic_active_q,
               g_hart[1].u_sb.yield_q, owner[0]);
    end
  end

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("trace");
    for (int i = 0; i < LINES; i++) begin
      pool[i]  = {$urandom, 6'(i * 11 + 3)};
      owner[i] = -1;
      fill_hold[i] = 0;
      for (int w = 0; w < 8; w++) mem[{pool[i], 3'(w)}] = '0;
    end
    cycle = 0;
    errors = 0;
    for (int h = 0; h < HARTS; h++) begin
      rob_next[h] = 0;
      commit_ptr[h] = '0;
      head_op[h] = '0;
      head_result_ready[h] = 1'b0;
      sq_head[h] = '0;
      wanting[h] = 0;
      transit[h] = 0;
      retry_at[h] = 0;
      read_pending[h] = 0;
      max_attempts[h] = 0;
      max_cycles[h] = 0;
      retries[h] = 0;
      done_loops[h] = 0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    fork
      core(0);
      core(1);
    join

    // Atomicity: every successful SC added one
    if (mem[{pool[0], 3'd2}] !== 64'(HARTS * LOOPS)) begin
      fail($sformatf("counter %0d expected %0d", mem[{pool[0], 3'd2}], HARTS * LOOPS));
    end
    for (int h = 0; h < HARTS; h++) begin
      $display("hart %0d: loops %0d retries %0d, most attempts %0d, longest loop %0d cycles", h, done_loops[h],
               retries[h], max_attempts[h], max_cycles[h]);
    end
    $display("window %0d: snoop waits %0d, line moves %0d", LRSC_WINDOW, n_snoop_waits, n_moves);
    if (n_snoop_waits == 0 || n_moves < LOOPS) fail("no contention");

    // Progress: a loop waits for at most one hold of the other hart (the
    // window and 4), one snoop retry (16) and one line move with its grant and
    // post-grant hold (10), and its own LR and SC take about 30 cycles here
    for (int h = 0; h < HARTS; h++) begin
      if (max_attempts[h] > 1) fail($sformatf("hart %0d needed %0d attempts", h, max_attempts[h]));
      if (max_cycles[h] > LRSC_WINDOW + 60) fail($sformatf("hart %0d loop took %0d cycles", h, max_cycles[h]));
    end
    if (errors == 0) $display("TEST PASSED tb_amo_pair");
    else $display("TEST FAILED tb_amo_pair: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (LOOPS * 2000 + 10000) @(posedge clk);
    $display("TEST FAILED tb_amo_pair: watchdog");
    $finish;
  end

endmodule
