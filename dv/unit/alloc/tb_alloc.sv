// =============================================================================
// tb_alloc.sv : tnl_alloc against a queue reference model
// =============================================================================

module tb_alloc;
  import tnl_pkg::*;

  parameter int unsigned LQ_ENTRIES = 16;
  parameter int unsigned SQ_ENTRIES = 12;
  parameter int unsigned CYCLES = 20000;

  localparam int unsigned ROB_SIZE = 256;
  localparam int unsigned WATCHDOG = CYCLES + 1000;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                               clk;
  logic                               rst_n;
  logic          [DISPATCH_WIDTH-1:0] dispatch_valid;
  dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop;
  lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq;
  sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq;
  logic          [   LQ_CNT_BITS-1:0] lq_free;
  logic          [   SQ_CNT_BITS-1:0] sq_free;
  rob_tag_t                           commit_ptr;
  logic                               flush_valid;
  rob_tag_t                           flush_rob;
  logic                               kill;
  logic                               sq_release;
  flush_t                             flush_now;
  flush_t                             flush;
  lq_alloc_t     [DISPATCH_WIDTH-1:0] lq_alloc;
  sq_alloc_t     [DISPATCH_WIDTH-1:0] sq_alloc;
  lq_tag_t                            lq_head;
  lq_tag_t                            lq_tail;
  sq_tag_t                            sq_head;
  sq_tag_t                            sq_tail;
  sq_tag_t                            sq_commit;
  logic                               sq_committing;

  tnl_alloc #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .dispatch_valid_i(dispatch_valid),
      .dispatch_uop_i  (dispatch_uop),
      .dispatch_lq_o   (dispatch_lq),
      .dispatch_sq_o   (dispatch_sq),
      .lq_free_o       (lq_free),
      .sq_free_o       (sq_free),
      .commit_ptr_i    (commit_ptr),
      .flush_valid_i   (flush_valid),
      .flush_rob_i     (flush_rob),
      .kill_i          (kill),
      .sq_release_i    (sq_release),
      .flush_now_o     (flush_now),
      .flush_o         (flush),
      .lq_alloc_o      (lq_alloc),
      .sq_alloc_o      (sq_alloc),
      .lq_head_o       (lq_head),
      .lq_tail_o       (lq_tail),
      .sq_head_o       (sq_head),
      .sq_tail_o       (sq_tail),
      .sq_commit_o     (sq_commit),
      .sq_committing_o (sq_committing)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Queue positions count from 0 without limit and ROB ops carry a sequence
  // number, so the model needs no wrap arithmetic of its own.
  typedef struct {
    longint seq;
    int     killed_at;  // cycle of the flush that removed it, -1 if live
    bit     committed;
  } entry_t;

  entry_t lq_model[$];
  entry_t sq_model[$];
  longint lq_head_pos;
  longint sq_head_pos;
  int sq_commit_count;  // committed entries at the front of sq_model
  longint next_seq;
  longint commit_seq;
  int cycle;
  int flush_cycle_1;  // last two flush cycles
  int flush_cycle_2;
  int reset_release;
  int errors;
  int checks;
  int dispatched_ops;
  int flushes;
  int kills;
  int partial_fill;
  int first_commits;  // stores committed while no earlier committed store is left

  lq_alloc_t [DISPATCH_WIDTH-1:0] expected_lq_alloc;
  sq_alloc_t [DISPATCH_WIDTH-1:0] expected_sq_alloc;
  flush_t                         expected_flush;

  function automatic rob_tag_t rob_of(longint seq);
    rob_tag_t tag;
    tag.idx  = ROB_IDX_BITS'(seq % ROB_SIZE);
    tag.wrap = 1'((seq / ROB_SIZE) % 2);
    return tag;
  endfunction

  function automatic lq_tag_t lq_of(longint pos);
    lq_tag_t tag;
    tag.idx  = LQ_IDX_BITS'(pos % LQ_ENTRIES);
    tag.wrap = 1'((pos / LQ_ENTRIES) % 2);
    return tag;
  endfunction

  function automatic sq_tag_t sq_of(longint pos);
    sq_tag_t tag;
    tag.idx  = SQ_IDX_BITS'(pos % SQ_ENTRIES);
    tag.wrap = 1'((pos / SQ_ENTRIES) % 2);
    return tag;
  endfunction

  function automatic bit uses_lq(uop_type_e kind);
    return kind != UOP_STORE;
  endfunction

  function automatic bit uses_sq(uop_type_e kind);
    return kind == UOP_STORE || kind == UOP_AMO || kind == UOP_SC;
  endfunction

  function automatic bit recovering();
    return cycle == flush_cycle_1 + 1 || cycle == flush_cycle_1 + 2
        || cycle == flush_cycle_2 + 1 || cycle == flush_cycle_2 + 2;
  endfunction

  function automatic int expected_lq_free();
    if (recovering() || cycle <= reset_release) return 0;
    return LQ_ENTRIES - lq_model.size();
  endfunction

  function automatic int expected_sq_free();
    if (recovering() || cycle <= reset_release) return 0;
    return SQ_ENTRIES - sq_model.size();
  endfunction

  task automatic check(bit ok, string what);
    checks++;
    if (!ok) begin
      errors++;
      if (errors < 20) $display("[%0d] MISMATCH %s", cycle, what);
    end
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic drive_idle();
    dispatch_valid = '0;
    dispatch_uop   = '0;
    flush_valid    = 1'b0;
    flush_rob      = '0;
    kill           = 1'b0;
    sq_release     = 1'b0;
  endtask

  task automatic drive_cycle();
    int lq_room;
    int sq_room;
    int lq_need;
    int sq_need;
    int gap;
    longint group_seq;
    uop_type_e kinds[6];
    kinds = '{UOP_LOAD, UOP_STORE, UOP_AMO, UOP_LR, UOP_SC, UOP_FENCE};
    drive_idle();

    // Commit
    if (($urandom % 4) != 0) begin
      commit_seq = commit_seq + ($urandom % 5);
      if (commit_seq > next_seq) commit_seq = next_seq;
    end
    commit_ptr = rob_of(commit_seq);

    // Dispatch within the free counts
    group_seq = next_seq;
    lq_room = int'(lq_free);
    sq_room = int'(sq_free);
    if (($urandom % 10) < 7 && next_seq - commit_seq < ROB_SIZE - 16) begin
      lq_need = 0;
      sq_need = 0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        if (($urandom % 5) != 0) begin
          dispatch_uop[k].uop_type = kinds[$urandom%6];
          if (($urandom % 3) == 0) dispatch_uop[k].uop_type = UOP_LOAD;
          lq_need += int'(uses_lq(dispatch_uop[k].uop_type));
          sq_need += int'(uses_sq(dispatch_uop[k].uop_type));
          if (lq_need > lq_room || sq_need > sq_room) break;
          dispatch_valid[k]          = 1'b1;
          gap                        = ($urandom % 4 == 0) ? 1 : 0;
          next_seq                   = next_seq + gap;
          dispatch_uop[k].rob        = rob_of(next_seq);
          dispatch_uop[k].rl         = 1'($urandom);
          dispatch_uop[k].aq         = 1'($urandom);
          dispatch_uop[k].pc         = 64'($urandom);
          dispatch_uop[k].amo_op     = amo_op_e'($urandom % 9);
          dispatch_uop[k].fence_pred = 4'($urandom);
          dispatch_uop[k].fence_succ = 4'($urandom);
          dispatch_uop[k].fence_tso  = 1'($urandom);
          next_seq++;
        end
      end
    end

    // Flush, kill and release
    if (($urandom % 40) == 0) begin
      longint span;
      // a flush never lands inside the group dispatched with it
      span        = group_seq - commit_seq;
      flush_valid = 1'b1;
      flush_rob   = rob_of(commit_seq + ((span > 0) ? longint'($urandom % (span + 1)) : 0));
    end
    if (($urandom % 150) == 0) kill = 1'b1;
    if (sq_commit_count > 0 && ($urandom % 3) != 0) sq_release = 1'b1;
  endtask

  // ===========================================================================
  // Model step at the clock edge
  // ===========================================================================
  task automatic model_step();
    longint flush_seq;
    bit     flushing;
    int     retired;
    int     lq_pos;
    int     sq_pos;
    int     advanced;

    flushing = flush_valid || kill;
    if (kill) begin
      flush_seq = commit_seq;
    end else begin
      // recover the sequence number of the flushed ROB tag
      flush_seq = commit_seq;
      while (rob_of(flush_seq) != flush_rob) flush_seq++;
    end

    // Tails restored for the flush of the previous cycle
    while (lq_model.size() > 0 && lq_model[$].killed_at == cycle - 1) void'(lq_model.pop_back());
    while (sq_model.size() > 0 && sq_model[$].killed_at == cycle - 1) void'(sq_model.pop_back());

    // Retire up to four committed LQ entries
    retired = 0;
    while (retired < RETIRE_WIDTH && lq_model.size() > 0 && lq_model[0].killed_at < 0
           && lq_model[0].seq < commit_seq) begin
      void'(lq_model.pop_front());
      lq_head_pos++;
      retired++;
    end

    // SQ commit pointer and release
    advanced = 0;
    while (advanced < RETIRE_WIDTH && sq_commit_count < sq_model.size()
           && sq_model[sq_commit_count].killed_at < 0
           && sq_model[sq_commit_count].seq < commit_seq) begin
      sq_model[sq_commit_count].committed = 1'b1;
      sq_commit_count++;
      advanced++;
    end
    if (sq_release) begin
      void'(sq_model.pop_front());
      sq_head_pos++;
      sq_commit_count--;
    end

    // Registered flush of the next cycle
    expected_flush       = '0;
    expected_flush.valid = flushing;
    if (flushing) expected_flush.rob = kill ? commit_ptr : flush_rob;

    // Flush marks
    if (flushing) begin
      foreach (lq_model[i]) begin
        if (lq_model[i].killed_at < 0 && lq_model[i].seq >= flush_seq)
          lq_model[i].killed_at = cycle;
      end
      foreach (sq_model[i]) begin
        if (sq_model[i].killed_at < 0 && !sq_model[i].committed && sq_model[i].seq >= flush_seq) begin
          sq_model[i].killed_at = cycle;
        end
      end
      flush_cycle_2 = flush_cycle_1;
      flush_cycle_1 = cycle;
      next_seq      = flush_seq;
      if (kill) kills++;
      else flushes++;
    end

    // Dispatch
    expected_lq_alloc = '0;
    expected_sq_alloc = '0;
    if (!flushing) begin
      lq_pos = 0;
      sq_pos = 0;
      for (int k = 0; k < DISPATCH_WIDTH; k++) begin
        longint seq;
        if (!dispatch_valid[k]) continue;
        dispatched_ops++;
        seq = commit_seq;
        while (rob_of(seq) != dispatch_uop[k].rob) seq++;
        if (uses_lq(dispatch_uop[k].uop_type)) begin
          expected_lq_alloc[k].valid = 1'b1;
          expected_lq_alloc[k].lq    = lq_of(lq_head_pos + lq_model.size());
          expected_lq_alloc[k].sq    = sq_of(sq_head_pos + sq_model.size());
          expected_lq_alloc[k].uop   = dispatch_uop[k];
          lq_model.push_back('{seq: seq, killed_at: -1, committed: 1'b0});
        end
        if (uses_sq(dispatch_uop[k].uop_type)) begin
          expected_sq_alloc[k].valid    = 1'b1;
          expected_sq_alloc[k].sq       = sq_of(sq_head_pos + sq_model.size());
          expected_sq_alloc[k].uop_type = dispatch_uop[k].uop_type;
          expected_sq_alloc[k].rl       = dispatch_uop[k].rl;
          expected_sq_alloc[k].rob      = dispatch_uop[k].rob;
          sq_model.push_back('{seq: seq, killed_at: -1, committed: 1'b0});
        end
      end
    end
    if (lq_model.size() > 0 && lq_model.size() < LQ_ENTRIES
        && sq_model.size() > 0 && sq_model.size() < SQ_ENTRIES) begin
      partial_fill++;
    end
  endtask

  // ===========================================================================
  // Output checks before the edge
  // ===========================================================================
  task automatic check_outputs();
    int lq_before;
    int sq_before;
    bit committing;
    lq_before = 0;
    sq_before = 0;
    check(lq_free == LQ_CNT_BITS'(expected_lq_free()), $sformatf(
          "lq_free %0d expected %0d", lq_free, expected_lq_free()));
    check(sq_free == SQ_CNT_BITS'(expected_sq_free()), $sformatf(
          "sq_free %0d expected %0d", sq_free, expected_sq_free()));
    check(lq_head == lq_of(lq_head_pos), "lq_head");
    check(
        lq_tail == lq_of(lq_head_pos + lq_model.size()), $sformatf(
        "lq_tail %0d/%0d expected pos %0d", lq_tail.wrap, lq_tail.idx, lq_head_pos + lq_model.size()
        ));
    check(sq_head == sq_of(sq_head_pos), "sq_head");
    check(sq_tail == sq_of(sq_head_pos + sq_model.size()), "sq_tail");
    check(sq_commit == sq_of(sq_head_pos + sq_commit_count), "sq_commit");
    committing = sq_commit_count < sq_model.size() && sq_model[sq_commit_count].killed_at < 0
              && sq_model[sq_commit_count].seq < commit_seq;
    check(sq_committing == committing, $sformatf("sq_committing %0b expected %0b", sq_committing,
                                                 committing));
    if (committing && sq_commit_count == 0) first_commits++;
    check(flush_now.valid == (flush_valid || kill), "flush valid");
    if (flush_valid || kill) check(flush_now.rob == (kill ? commit_ptr : flush_rob), "flush rob");
    check(flush.valid == expected_flush.valid, "registered flush valid");
    if (expected_flush.valid) check(flush.rob == expected_flush.rob, "registered flush rob");
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      check(
          lq_alloc[k].valid == expected_lq_alloc[k].valid
            && (!lq_alloc[k].valid || lq_alloc[k] == expected_lq_alloc[k]),
          $sformatf("lq_alloc[%0d]", k));
      check(
          sq_alloc[k].valid == expected_sq_alloc[k].valid
            && (!sq_alloc[k].valid || sq_alloc[k] == expected_sq_alloc[k]),
          $sformatf("sq_alloc[%0d]", k));
    end
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      check(dispatch_lq[k] == lq_of(lq_head_pos + lq_model.size() + lq_before), $sformatf(
            "dispatch_lq[%0d]", k));
      check(dispatch_sq[k] == sq_of(sq_head_pos + sq_model.size() + sq_before), $sformatf(
            "dispatch_sq[%0d]", k));
      if (dispatch_valid[k]) begin
        lq_before += int'(uses_lq(dispatch_uop[k].uop_type));
        sq_before += int'(uses_sq(dispatch_uop[k].uop_type));
      end
    end
  endtask

  task automatic model_reset();
    lq_model.delete();
    sq_model.delete();
    lq_head_pos       = 0;
    sq_head_pos       = 0;
    sq_commit_count   = 0;
    next_seq          = commit_seq;
    flush_cycle_1     = -10;
    flush_cycle_2     = -10;
    expected_lq_alloc = '0;
    expected_sq_alloc = '0;
    expected_flush    = '0;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int seed;
    int reset_at;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors         = 0;
    checks         = 0;
    dispatched_ops = 0;
    flushes        = 0;
    kills          = 0;
    partial_fill   = 0;
    first_commits  = 0;
    commit_seq     = 1000;
    cycle          = 0;
    reset_at       = CYCLES / 2;

    drive_idle();
    commit_ptr = rob_of(commit_seq);
    model_reset();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    @(negedge clk);
    check(lq_free == '0 && sq_free == '0, "free counts during reset");
    rst_n         = 1'b1;
    reset_release = cycle;

    while (cycle < CYCLES) begin
      if (cycle == reset_at) begin
        // reset in mid-traffic
        drive_idle();
        rst_n = 1'b0;
        #1;
        check(lq_free == '0 && sq_free == '0, "free counts in mid-test reset");
        @(posedge clk);
        @(negedge clk);
        model_reset();
        rst_n         = 1'b1;
        reset_release = cycle;
      end
      drive_cycle();
      #1;
      check_outputs();
      @(posedge clk);
      model_step();
      cycle++;
      @(negedge clk);
    end

    $display(
        "tb_alloc LQ %0d SQ %0d: %0d cycles, %0d ops, %0d flushes, %0d kills, %0d checks, %0d partly full, %0d first commits",
        LQ_ENTRIES, SQ_ENTRIES, cycle, dispatched_ops, flushes, kills, checks, partial_fill, first_commits);
    if (dispatched_ops < CYCLES / 4 || flushes < 10 || kills < 5 || partial_fill < CYCLES / 4
        || first_commits < CYCLES / 100) begin
      $display("TEST FAILED tb_alloc: too little traffic");
    end else if (errors != 0) begin
      $display("TEST FAILED tb_alloc: %0d mismatches", errors);
    end else begin
      $display("TEST PASSED tb_alloc");
    end
    $finish;
  end

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED tb_alloc: watchdog");
    $finish;
  end

endmodule
