// =============================================================================
// tnl_tb_tests.svh : directed tests of atomics, I/O and the fill path
// =============================================================================

class tnl_tb_tests extends tnl_tb_env;

  localparam logic [XLEN-1:0] VA_IO_BARE = 64'h0000_0000_1000_0100;

  function new(virtual tnl_tb_if vif, tnl_tb_cfg cfg);
    super.new(vif, cfg);
  endfunction

  virtual task run_test(string name);
    case (name)
      "amo_ops":        test_amo_ops();
      "lrsc":           test_lrsc();
      "lrsc_snoop":     test_lrsc_lost(0);
      "lrsc_window":    test_lrsc_lost(1);
      "lrsc_flush":     test_lrsc_flush();
      "aq_rl":          test_aq_rl();
      "fence_sets":     test_fence_sets();
      "spinlock":       test_spinlock();
      "amo_load":       test_amo_load();
      "atomic_kill":    test_atomic_kill();
      "fr1":            test_fr1();
      "fr2":            test_fr2();
      "ack_victim":     test_ack_victim();
      "io_basic":       test_io_basic();
      "io_error":       test_io_error();
      "io_random":      test_io_random(0);
      "io_reset":       test_io_random(1);
      "storeset":       test_storeset();
      "storeset_mix":   test_storeset_mix();
      "reset_first":    test_reset_first();
      "random_atomic":  test_random_atomic();
      default:          super.run_test(name);
    endcase
  endtask

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function tnl_op store_value(logic [XLEN-1:0] vaddr, mem_size_e size, logic [XLEN-1:0] value, string label = "init");
    tnl_op op = core.new_op(1, vaddr, size, 0, 0, label);
    op.store_data = value;
    op.fresh_data = 1'b0;
    return op;
  endfunction

  // The committed copy of op, failing the test when there is none
  function tnl_op done_op(tnl_op op, string what);
    tnl_op last = core.final_op(op);
    if (last == null) tb_fail($sformatf("%s: %s never committed", what, op.describe()));
    return last;
  endfunction

  function logic [XLEN-1:0] extend(logic [XLEN-1:0] value, mem_size_e size, bit sign);
    int unsigned bits = 8 << size;
    if (bits == 64) return value;
    value = value & ((64'd1 << bits) - 1);
    if (sign && value[bits-1]) value = value | ~((64'd1 << bits) - 1);
    return value;
  endfunction

  // Older op that keeps the next ones from the ROB head until released
  function tnl_op blocker(logic [XLEN-1:0] vaddr);
    tnl_op op = core.new_op(0, vaddr, SIZE_8, 0, 0, "blocker");
    op.hold_load = 1'b1;
    return op;
  endfunction

  task setup_atomics(int unsigned latency = 20);
    setup_bare();
    cfg.l2_latency_min = latency;
    cfg.l2_latency_max = latency;
    cfg.issue_rate     = 1000;
    tick(12);
  endtask

  // ===========================================================================
  // Every AMO op at both widths, with operands across the sign boundaries
  // ===========================================================================
  task test_amo_ops();
    logic [XLEN-1:0] base = 64'h8000_9000;
    logic [63:0]     seeds[4] = '{64'h0000_0000_0000_0005, 64'h8000_0000_7fff_fff0, 64'hffff_ffff_ffff_fffe, 64'h7fff_ffff_8000_0001};
    logic [63:0]     operands[4] = '{64'h0000_0000_0000_0001, 64'h0000_0001_8000_0010, 64'h0000_0000_0000_0002, 64'h8000_0000_7fff_ffff};
    tnl_op           amos[$];
    tnl_op           checks[$];
    logic [63:0]     expect_result[$];
    logic [63:0]     expect_memory[$];
    int unsigned     index = 0;
    setup_atomics();
    for (int op = 0; op <= int'(AMO_MAXU); op++) begin
      for (int word = 0; word < 2; word++) begin
        for (int pair = 0; pair < 4; pair++) begin
          mem_size_e       size = word ? SIZE_4 : SIZE_8;
          logic [XLEN-1:0] address = base + 8 * index + ((word && index % 2 == 1) ? 4 : 0);
          logic [63:0]     seed = word ? {32'b0, seeds[pair][31:0]} : seeds[pair];
          tnl_op           amo = core.new_atomic(UOP_AMO, address, size, amo_op_e'(op), pair == 1, pair == 2);
          tnl_op           check = core.new_op(0, address, size, 1, 0, "read back");
          amo.store_data = operands[pair];
          core.push(store_value(address, size, seed));
          core.push(amo);
          core.push(check);
          amos.push_back(amo);
          checks.push_back(check);
          expect_result.push_back(extend(seed, size, 1));
          expect_memory.push_back(extend(amo_compute(amo_op_e'(op), seed, operands[pair], word), size, 1));
          index++;
        end
      end
      wait_settled(6000, "amo ops");
    end
    foreach (amos[i]) begin
      tnl_op amo = done_op(amos[i], "amo ops");
      tnl_op check = done_op(checks[i], "amo ops");
      if (amo == null || check == null) return;
      if (amo.exc || amo.wb_data != expect_result[i]) begin
        tb_fail($sformatf("amo ops: %s returned %h (exc %0d), expected %h", amo.describe(), amo.wb_data, amo.exc, expect_result[i]));
      end
      if (check.wb_data != expect_memory[i]) begin
        tb_fail($sformatf("amo ops: %s after %s read %h, expected %h", check.describe(), amo.describe(), check.wb_data, expect_memory[i]));
      end
    end
    tb_info($sformatf("amo ops: %0d AMOs checked", amos.size()));
  endtask

  // ===========================================================================
  // LR/SC success and failure
  // ===========================================================================
  task test_lrsc();
    logic [XLEN-1:0] base = 64'h8000_a000;
    setup_atomics();
    for (int word = 0; word < 2; word++) begin
      mem_size_e       size = word ? SIZE_4 : SIZE_8;
      logic [XLEN-1:0] a = base + 64'(word) * 64'h200;
      tnl_op           lr;
      tnl_op           sc;
      tnl_op           sc_again;
      tnl_op           sc_alone;
      tnl_op           sc_other;
      tnl_op           check;
      core.push(store_value(a, size, 64'h1111_2222_3333_4444));
      wait_settled(3000, "lrsc init");

      // LR and SC of one address succeed, a second SC fails
      lr       = core.new_atomic(UOP_LR, a, size, AMO_ADD, word, 0, "pair");
      sc       = core.new_atomic(UOP_SC, a, size, AMO_ADD, 0, word, "pair");
      sc_again = core.new_atomic(UOP_SC, a, size, AMO_ADD, 0, 0, "again");
      check    = core.new_op(0, a, size, 1, 0, "read back");
      core.push(lr);
      core.push(sc);
      core.push(sc_again);
      core.push(check);
      wait_settled(3000, "lrsc pair");
      lr = done_op(lr, "lrsc");
      sc = done_op(sc, "lrsc");
      sc_again = done_op(sc_again, "lrsc");
      check = done_op(check, "lrsc");
      if (failed) return;
      if (lr.wb_data != extend(64'h1111_2222_3333_4444, size, 1)) tb_fail($sformatf("lrsc: %s read %h", lr.describe(), lr.wb_data));
      if (sc.wb_data != 0) tb_fail($sformatf("lrsc: %s right after its LR failed (%h)", sc.describe(), sc.wb_data));
      if (sc_again.wb_data != 1) tb_fail($sformatf("lrsc: %s without a new LR returned %h, expected 1", sc_again.describe(), sc_again.wb_data));
      if (check.wb_data != extend(sc.store_data, size, 1)) tb_fail($sformatf("lrsc: %s read %h, expected the SC data %h", check.describe(), check.wb_data, sc.store_data));

      // SC with no LR, and SC to another line than the LR
      sc_alone = core.new_atomic(UOP_SC, a + 8, size, AMO_ADD, 0, 0, "no LR");
      lr       = core.new_atomic(UOP_LR, a, size, AMO_ADD, 0, 0, "other");
      sc_other = core.new_atomic(UOP_SC, a + 64, size, AMO_ADD, 0, 0, "other line");
      core.push(sc_alone);
      core.push(lr);
      core.push(sc_other);
      wait_settled(3000, "lrsc failures");
      sc_alone = done_op(sc_alone, "lrsc");
      sc_other = done_op(sc_other, "lrsc");
      if (failed) return;
      if (sc_alone.wb_data != 1) tb_fail($sformatf("lrsc: %s with no LR returned %h, expected 1", sc_alone.describe(), sc_alone.wb_data));
      if (sc_other.wb_data != 1) tb_fail($sformatf("lrsc: %s to another line than its LR returned %h, expected 1", sc_other.describe(), sc_other.wb_data));
    end
  endtask

  // Reservation lost to a snoop (variant 0) or to the end of the window (1)
  task test_lrsc_lost(int variant);
    logic [XLEN-1:0] a = 64'h8000_b000;
    int unsigned     window = cfg.lrsc_window;
    for (int round = 0; round < 3 && !failed; round++) begin
      tnl_op     lr;
      tnl_op     sc;
      tnl_l2_txn other;
      longint    queued;
      if (round == 0) setup_atomics();
      lr = core.new_atomic(UOP_LR, a + 64 * round, SIZE_8, AMO_ADD, 0, 0, "reserve");
      core.push(lr);
      wait_committed(lr, 2000, "lrsc lost");
      if (variant == 0) begin
        other  = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(a + 64 * round), 1);
        queued = cycle;
        for (int waited = 0; !other.done && waited < 2000; waited++) tick();
        if (!other.done) begin
          tb_fail($sformatf("lrsc snoop: other hart's write to %h not performed within 2000 cycles of the LR", a + 64 * round));
          return;
        end
        tb_info($sformatf("lrsc snoop round %0d: other hart's write performed %0d cycles after it was queued", round, cycle - queued));
      end else begin
        tick(4 * window);
      end
      sc = core.new_atomic(UOP_SC, a + 64 * round, SIZE_8, AMO_ADD, 0, 0, "late");
      core.push(sc);
      wait_settled(3000, "lrsc lost");
      sc = done_op(sc, "lrsc lost");
      if (sc == null) return;
      if (sc.wb_data != 1) begin
        tb_fail($sformatf("lrsc %s: %s returned %h, expected 1 because the reservation was lost to %s", choose(variant == 0, "snoop", "window"),
                          sc.describe(), sc.wb_data, choose(variant == 0, "another hart's write", $sformatf("%0d cycles without an SC", 4 * window))));
      end
    end
  endtask

  // A snoop and a flush inside one LR/SC window: the snoop waits and the
  // flush of younger ops keeps the reservation
  task test_lrsc_flush();
    logic [XLEN-1:0] a = 64'h8000_c000;
    setup_atomics();
    core.push(core.new_op(0, a + 64'h400, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "lrsc flush warm-up");
    for (int round = 0; round < 4 && !failed; round++) begin
      logic [XLEN-1:0] line_va = a + 64 * round;
      tnl_op           lr = core.new_atomic(UOP_LR, line_va, SIZE_8, AMO_ADD, 0, 0, "window");
      tnl_op           younger = core.new_op(0, a + 64'h400 + 8 * round, SIZE_8, 0, 0, "flushed");
      tnl_op           sc = core.new_atomic(UOP_SC, line_va, SIZE_8, AMO_ADD, 0, 0, "window");
      tnl_l2_txn       other;
      longint          queued;
      younger.hold_load = 1'b1;
      core.push(lr);
      core.push(younger);
      wait_committed(lr, 2000, "lrsc flush");
      other  = home.add_virtual(round % 2 ? TXN_VIRTUAL_READ : TXN_VIRTUAL_WRITE, va_line(line_va), 1);
      queued = cycle;
      tick(2 + round);
      core.directed_flush = younger;
      tick(2);
      younger.hold_load = 1'b0;
      core.push(sc);
      wait_settled(3000, "lrsc flush");
      if (!other.done) tb_fail($sformatf("lrsc flush round %0d: snoop of %h never answered", round, line_va));
      sc = done_op(sc, "lrsc flush");
      if (sc == null) return;
      tb_info($sformatf("lrsc flush round %0d: SC returned %0d in cycle %0d, the snoop was queued in cycle %0d", round, sc.wb_data, sc.wb_cycle, queued));
      if (sc.wb_cycle > queued + cfg.lrsc_window) begin
        tb_fail($sformatf("lrsc flush round %0d: the SC only completed %0d cycles after the LR, outside the window, so the case was not reached", round, sc.wb_cycle - queued));
      end else if (sc.wb_data != 0) begin
        tb_fail($sformatf("lrsc flush round %0d: %s failed inside the window after a flush of younger ops and a held snoop", round, sc.describe()));
      end
    end
  endtask

  // ===========================================================================
  // aq and rl
  // ===========================================================================
  task test_aq_rl();
    logic [XLEN-1:0] base = 64'h8000_d000;
    logic [XLEN-1:0] warm = 64'h8000_d800;
    setup_atomics(60);
    core.push(core.new_op(0, warm, SIZE_8, 0, 0, "warm"));
    core.push(core.new_op(0, warm + 64, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "aq warm-up");

    // aq: a younger load to a line that hits must not return data first
    for (int variant = 0; variant < 4 && !failed; variant++) begin
      uop_type_e kind = (variant % 2) ? UOP_LR : UOP_AMO;
      tnl_op     atomic = core.new_atomic(kind, base + 64 * variant, SIZE_8, AMO_OR, 1, 0, "aq");
      tnl_op     younger = core.new_op(0, warm + 8 * (variant + 1), SIZE_8, 0, 0, "after aq");
      core.push(atomic);
      core.push(younger);
      wait_settled(3000, "aq");
      atomic = done_op(atomic, "aq");
      younger = done_op(younger, "aq");
      if (failed) return;
      tb_info($sformatf("aq %0d: %s wrote back in cycle %0d, the younger load was first issued in cycle %0d and wrote back in cycle %0d",
                        variant, atomic.describe(), atomic.wb_cycle, younger.issue_cycle, younger.wb_cycle));
      if (younger.wb_cycle < atomic.wb_cycle) begin
        tb_fail($sformatf("aq: %s returned data in cycle %0d, before %s in cycle %0d", younger.describe(), younger.wb_cycle, atomic.describe(), atomic.wb_cycle));
      end
    end

    // rl: an older store to a line whose grant is held must be in the cache first
    for (int variant = 0; variant < 2 && !failed; variant++) begin
      logic [XLEN-1:0] store_va = base + 64'h400 + 64 * variant;
      tnl_l2_line      state = home.line_state(va_line(store_va));
      tnl_op           store = core.new_op(1, store_va, SIZE_8, 0, 0, "before rl");
      tnl_op           lr = core.new_atomic(UOP_LR, base + 64'h600 + 64 * variant, SIZE_8, AMO_ADD, 0, 0, "for sc");
      tnl_op           atomic = (variant == 0) ? core.new_atomic(UOP_AMO, base + 64'h500, SIZE_8, AMO_SWAP, 0, 1, "rl")
                                               : core.new_atomic(UOP_SC, base + 64'h600 + 64 * variant, SIZE_8, AMO_ADD, 0, 1, "rl");
      state.hold_grant = 1'b1;
      core.push(store);
      if (variant == 1) core.push(lr);
      core.push(atomic);
      wait_committed(store, 2000, "rl");
      tick(150);
      state.hold_grant = 1'b0;
      wait_settled(3000, "rl");
      atomic = done_op(atomic, "rl");
      if (failed) return;
      tb_info($sformatf("rl %0d: the older store's line was granted in cycle %0d, %s took effect in cycle %0d", variant,
                        state.grant_last_cycle, atomic.describe(), atomic.effect_cycle));
      if (atomic.effect_cycle >= 0 && atomic.effect_cycle <= state.grant_last_cycle) begin
        tb_fail($sformatf("rl: %s took effect in cycle %0d, before the older store's line arrived in cycle %0d",
                          atomic.describe(), atomic.effect_cycle, state.grant_last_cycle));
      end
    end
  endtask

  // ===========================================================================
  // Every FENCE set: pred W or O waits for the store buffer, succ R or I holds
  // younger loads back
  // ===========================================================================
  task test_fence_sets();
    logic [XLEN-1:0] warm = 64'h8000_e000;
    logic [XLEN-1:0] cold = 64'h8050_0000;
    int unsigned     drained_waits = 0;
    int unsigned     barriers = 0;
    setup_atomics(10);
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    for (int word = 0; word < 8; word++) core.push(core.new_op(0, warm + 8 * word, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "fence warm-up");
    for (int combo = 0; combo <= 256 && !failed; combo++) begin
      logic [3:0]      pred = (combo == 256) ? 4'b0011 : combo[7:4];
      logic [3:0]      succ = (combo == 256) ? 4'b0011 : combo[3:0];
      logic [XLEN-1:0] store_va = cold + 64 * combo;
      tnl_l2_line      state = home.line_state(va_line(store_va));
      tnl_op           store = core.new_op(1, store_va, SIZE_8, 0, 0, "before fence");
      tnl_op           fence = core.new_fence(pred, succ, combo == 256);
      tnl_op           younger = core.new_op(0, warm + 8 * (combo % 8), SIZE_8, 0, 0, "after fence");
      state.hold_grant = 1'b1;
      core.push(store);
      core.push(fence);
      core.push(younger);
      wait_committed(store, 2000, "fence");
      tick(40);
      state.hold_grant = 1'b0;
      wait_idle(3000, "fence");
      fence = done_op(fence, "fence");
      younger = done_op(younger, "fence");
      if (failed) return;
      if (pred[0] || pred[2]) begin
        drained_waits++;
        if (fence.complete_cycle <= state.grant_last_cycle) begin
          tb_fail($sformatf("fence: %s completed in cycle %0d, before the older store's line arrived in cycle %0d",
                            fence.describe(), fence.complete_cycle, state.grant_last_cycle));
        end
      end
      if (succ[1] || succ[3]) begin
        barriers++;
        if (younger.wb_cycle <= fence.complete_cycle) begin
          tb_fail($sformatf("fence: %s returned data in cycle %0d, not after %s completed in cycle %0d",
                            younger.describe(), younger.wb_cycle, fence.describe(), fence.complete_cycle));
        end
      end
    end
    wait_settled(3000, "fence");
    tb_info($sformatf("fence sets: 257 fences, %0d waited for the store buffer, %0d held younger loads", drained_waits, barriers));
  endtask

  // ===========================================================================
  // Spinlock: hart 0 spins on lr.w while hart 1 (the home) releases the lock
  // ===========================================================================
  task test_spinlock();
    logic [XLEN-1:0]           lock_va = 64'h8000_f040;
    logic [LINE_ADDR_BITS-1:0] line = va_line(lock_va);
    tnl_l2_txn                 take;
    tnl_l2_txn                 release_write;
    int unsigned               spins = 0;
    longint                    release_cycle = -1;
    bit                        acquired = 1'b0;
    setup_atomics(20);
    take = home.add_virtual(TXN_VIRTUAL_WRITE, line, 1);
    take.write_mask = 64'hf << 0;
    take.use_data   = 1'b1;
    take.write_data = '0;
    take.write_data[31:0] = 32'd1;
    for (int waited = 0; !take.done && waited < 500; waited++) tick();
    while (!acquired && !failed) begin
      tnl_op lr = core.new_atomic(UOP_LR, lock_va & ~64'h3f, SIZE_4, AMO_ADD, 1, 0, "spin");
      core.push(lr);
      wait_idle(3000, "spinlock");
      lr = done_op(lr, "spinlock");
      if (lr == null) return;
      spins++;
      if (spins == 6) begin
        release_write = home.add_virtual(TXN_VIRTUAL_WRITE, line, 1);
        release_write.write_mask = 64'hf;
        release_write.use_data   = 1'b1;
        release_write.write_data = '0;
      end
      if (release_write != null && release_write.done && release_cycle < 0) release_cycle = cycle;
      if (lr.wb_data == 0) begin
        tnl_op sc = core.new_atomic(UOP_SC, lock_va & ~64'h3f, SIZE_4, AMO_ADD, 0, 0, "acquire");
        sc.store_data = 64'd1;
        sc.fresh_data = 1'b0;
        core.push(sc);
        wait_idle(3000, "spinlock");
        sc = done_op(sc, "spinlock");
        if (sc == null) return;
        acquired = (sc.wb_data == 0);
      end
      if (spins > 400) begin
        tb_fail($sformatf("spinlock: hart 0 still spinning after %0d LRs, release_write %s", spins,
                          choose(release_write != null && release_write.done, $sformatf("performed in cycle %0d", release_cycle), "not performed")));
        return;
      end
    end
    tb_info($sformatf("spinlock: the lock was released in cycle %0d and taken after %0d LRs, in cycle %0d", release_cycle, spins, cycle));
  endtask

  // ===========================================================================
  // A = 5, amoadd.d A,+1, then ld A executing first: the load returns 6
  // ===========================================================================
  task test_amo_load();
    logic [XLEN-1:0] a = 64'h8001_0008;
    logic [XLEN-1:0] slow = 64'h8001_4000;
    setup_atomics(40);
    for (int round = 0; round < 4 && !failed; round++) begin
      logic [XLEN-1:0] address = a + 64 * round;
      tnl_op           hold = blocker(slow + 64 * round);
      tnl_op           amo = core.new_atomic(UOP_AMO, address, SIZE_8, AMO_ADD, round[0], round[1], "add one");
      tnl_op           load = core.new_op(0, address, SIZE_8, 0, 0, "ld A");
      tnl_op           first;
      core.push(store_value(address, SIZE_8, 64'd5));
      core.push(core.new_op(0, address, SIZE_8, 0, 0, "warm"));
      wait_settled(3000, "amo-load setup");
      amo.store_data = 64'd1;
      core.push(hold);
      core.push(amo);
      core.push(load);
      first = load;
      for (int waited = 0; waited < 300 && !first.wb_valid; waited++) tick();
      hold.hold_load = 1'b0;
      wait_settled(3000, "amo-load");
      amo = done_op(amo, "amo-load");
      load = done_op(load, "amo-load");
      if (failed) return;
      tb_info($sformatf("amo-load round %0d: the load first wrote back %s, the AMO took effect in cycle %0d, the committed load read %0d",
                        round, choose(first.wb_valid, $sformatf("%0d in cycle %0d", first.wb_data, first.wb_cycle), "nothing"),
                        amo.effect_cycle, load.wb_data));
      if (!first.wb_valid) tb_fail($sformatf("amo-load round %0d: the load did not execute ahead of the AMO, so the case was not reached", round));
      if (amo.wb_data != 5) tb_fail($sformatf("amo-load round %0d: %s returned %0d, expected 5", round, amo.describe(), amo.wb_data));
      if (load.wb_data != 6) tb_fail($sformatf("amo-load round %0d: ld A returned %0d after amoadd.d A,+1 on 5, expected 6", round, load.wb_data));
    end
  endtask

  // ===========================================================================
  // Interrupt kill at each point of an AMO and of an LR/SC pair
  // ===========================================================================
  task test_atomic_kill();
    logic [XLEN-1:0] a = 64'h8001_8000;
    setup_atomics(20);
    for (int offset = 0; offset < 40 && !failed; offset++) begin
      logic [XLEN-1:0] address = a + 64 * (offset % 8) + 8 * (offset / 8);
      bit              pair = (offset % 2 == 1);
      tnl_op           lr = core.new_atomic(UOP_LR, address, SIZE_8, AMO_ADD, 0, 0, "killed");
      tnl_op           atomic = pair ? core.new_atomic(UOP_SC, address, SIZE_8, AMO_ADD, 0, 0, "killed")
                                     : core.new_atomic(UOP_AMO, address, SIZE_8, AMO_ADD, 0, 0, "killed");
      tnl_op           check = core.new_op(0, address, SIZE_8, 0, 0, "read back");
      logic [63:0]     start = 64'h100 * (offset + 1);
      int unsigned     kills_before;
      if (!pair) atomic.store_data = 64'd1;
      else begin
        atomic.store_data = start + 1;
        atomic.fresh_data = 1'b0;
      end
      core.push(store_value(address, SIZE_8, start));
      wait_settled(3000, "atomic kill setup");
      kills_before = core.kills;
      if (pair) core.push(lr);
      core.push(atomic);
      core.push(check);
      for (int waited = 0; waited < 400 && atomic.dispatch_cycle < 0; waited++) tick();
      tick(offset);
      core.directed_kill = 1'b1;
      wait_settled(3000, "atomic kill");
      check = done_op(check, "atomic kill");
      atomic = done_op(atomic, "atomic kill");
      if (failed) return;
      if (core.kills == kills_before) tb_fail($sformatf("atomic kill offset %0d: the kill was never taken", offset));
      // An SC may fail after a kill cleared its reservation, and then memory keeps its value
      if (!(pair && atomic.wb_data == 1) && check.wb_data != start + 1) begin
        tb_fail($sformatf("atomic kill offset %0d: %s with a kill %0d cycles after dispatch left %h, expected %h (exactly one update)",
                          offset, atomic.describe(), offset, check.wb_data, start + 1));
      end
      if (pair && atomic.wb_data == 1 && check.wb_data != start) begin
        tb_fail($sformatf("atomic kill offset %0d: %s failed but memory changed to %h", offset, atomic.describe(), check.wb_data));
      end
    end
    tb_info($sformatf("atomic kill: %0d kills, %0d held while nonint_o was high", core.kills, core.kills_deferred));
    if (core.kills_deferred == 0) tb_fail("atomic kill: no kill ever met nonint_o, so the non-interruptible window was not reached");
  endtask

  // ===========================================================================
  // FR-1: RSP held off, WBB full, a home that grants within a few cycles
  // ===========================================================================
  task test_fr1();
    logic [XLEN-1:0] base = 64'h8070_0000;
    logic [XLEN-1:0] lines[$];
    setup_atomics(3);
    cfg.l2_latency_min = 2;
    cfg.l2_latency_max = 4;
    for (int set = 4; set < 6; set++) begin
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        lines.push_back(set_address(base, set, slot));
        core.push(core.new_op(1, set_address(base, set, slot) + 8 * slot, SIZE_8, 0, 0, "dirty"));
      end
    end
    wait_settled(6000, "fr1 warm-up");
    for (int round = 0; round < 3 && !failed; round++) begin
      cfg.rsp_stall = 1000;
      for (int set = 4; set < 6; set++) begin
        for (int slot = 0; slot < 6; slot++) begin
          logic [XLEN-1:0] address = set_address(base, set, 8 + 6 * round + slot);
          lines.push_back(address);
          core.push(core.new_op(slot % 2, address + 16, SIZE_8, 0, 0, "miss"));
        end
      end
      tick(400);
      cfg.rsp_stall = 0;
      wait_settled(6000, "fr1 round");
    end
    foreach (lines[i]) core.push(core.new_op(0, lines[i] + 8 * (i % 8), SIZE_8, 0, 0, "read back"));
    foreach (lines[i]) core.push(core.new_op(0, lines[i] + 16, SIZE_8, 0, 0, "read back"));
    wait_settled(8000, "fr1 read back");
    tb_info($sformatf("fr1: %0d writebacks, %0d fills", home.writebacks, home.fills));
  endtask

  // ===========================================================================
  // FR-2: WbAck delayed past the next fill, then a miss on the victim's line
  // ===========================================================================
  task test_fr2();
    logic [XLEN-1:0] base = 64'h8074_0000;
    int unsigned     set = 9;
    setup_atomics(20);
    for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(1, set_address(base, set, slot), SIZE_8, 0, 0, "dirty"));
    wait_settled(4000, "fr2 warm-up");
    home.wback_delay = 300;
    for (int round = 0; round < 4 && !failed; round++) begin
      int unsigned writebacks = home.writebacks;
      tnl_op       first = core.new_op(0, set_address(base, set, 8 + 2 * round), SIZE_8, 0, 0, "evicts");
      tnl_op       second = core.new_op(0, set_address(base, set, 9 + 2 * round), SIZE_8, 0, 0, "evicts");
      core.push(first);
      wait_committed(first, 2000, "fr2");
      core.push(second);
      wait_committed(second, 2000, "fr2");
      // Every line of the set again, the victims among them while their WbAck is still due
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, set_address(base, set, slot), SIZE_8, 0, 0, "victim line"));
      wait_settled(6000, "fr2 round");
      tb_info($sformatf("fr2 round %0d: %0d writebacks", round, home.writebacks - writebacks));
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(1, set_address(base, set, slot) + 8, SIZE_8, 0, 0, "dirty again"));
      wait_settled(6000, "fr2 re-dirty");
    end
    home.wback_delay = 0;
    tb_info($sformatf("fr2: %0d requests came within 8 cycles of the WbAck of their line", home.requests_after_wback));
    if (home.writebacks == 0) tb_fail("fr2: no dirty victim was written back");
    if (home.requests_after_wback == 0) tb_fail("fr2: no miss on a victim's line waited for its WbAck, so the case was not reached");
  endtask

  // ===========================================================================
  // GrantAck and a WriteBack or Evict of the same line back to back
  // ===========================================================================
  // More misses to one set than it has ways: a line installed while every
  // other way is reserved is soon a victim. The home takes each GrantAck 32
  // cycles late, so a victim message of the same line meets it in transit.
  task test_ack_victim();
    logic [XLEN-1:0] base = 64'h8078_0000;
    setup_atomics(20);
    cfg.ack_out_delay = 32;
    for (int round = 0; round < 4 && !failed; round++) begin
      int unsigned set = 12 + round;
      for (int slot = 0; slot < 2 * int'(DEF_DCACHE_WAYS); slot++) begin
        core.push(core.new_op(slot % 2, set_address(base, set, slot) + 8, SIZE_8, 0, 0, "same set"));
      end
      wait_settled(6000, "ack-victim");
    end
    tb_info($sformatf("ack-victim: fewest cycles from a GrantAck to a WriteBack or Evict of its line %0d, %0d RSP messages held behind a GrantAck",
                      home.ack_to_victim_min, home.held_rsp_messages));
    if (home.ack_to_victim_min < 0 || home.ack_to_victim_min >= 32 || home.held_rsp_messages == 0) begin
      tb_fail($sformatf("ack-victim: no WriteBack or Evict met the GrantAck of its line in transit (fewest cycles between them %0d, %0d RSP messages held)",
                        home.ack_to_victim_min, home.held_rsp_messages));
    end
  endtask

  // ===========================================================================
  // Uncached loads and stores
  // ===========================================================================
  task test_io_basic();
    int unsigned io_ops = 0;
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 30;
    cfg.issue_rate     = 1000;
    tick(12);
    for (int round = 0; round < 6; round++) begin
      for (int size = 0; size < 4; size++) begin
        logic [XLEN-1:0] address = VA_IO_BARE + 64'h40 * round + 64'(8 * size);
        core.push(core.new_op(1, address, mem_size_e'(size), 0, 0, "io"));
        core.push(core.new_op(0, address, mem_size_e'(size), round[0], 0, "io"));
        core.push(core.new_op(0, 64'h8000_4000 + 8 * size, SIZE_8, 0, 0, "cached"));
        core.push(core.new_op(0, address, mem_size_e'(size), 0, 0, "io again"));
        io_ops += 3;
      end
      // Misaligned uncached accesses fault and are never sent
      core.push(core.new_op(0, VA_IO_BARE + 64'h400 + 2, SIZE_4, 0, 0, "io misaligned"));
      core.push(core.new_op(1, VA_IO_BARE + 64'h400 + 1, SIZE_2, 0, 0, "io misaligned"));
      core.push(core.new_op(0, VA_IO_BARE + 64'h400 + 6, SIZE_4, 0, 0, "io crossing"));
      core.push(core.new_atomic(UOP_AMO, VA_IO_BARE + 64'h408, SIZE_8, AMO_ADD, 0, 0, "io amo"));
      core.push(core.new_atomic(UOP_LR, VA_IO_BARE + 64'h410, SIZE_8, AMO_ADD, 0, 0, "io lr"));
      wait_settled(6000, "io basic");
    end
    tb_info($sformatf("io basic: %0d uncached ops committed, %0d device accesses, %0d traps", core.committed_io, home.device.log.size(), core.traps));
    if (home.device.log.size() != io_ops || core.committed_io != io_ops) begin
      tb_fail($sformatf("io basic: %0d uncached ops in the program, %0d committed, %0d device accesses", io_ops, core.committed_io, home.device.log.size()));
    end
    if (core.traps != 30) tb_fail($sformatf("io basic: %0d traps, expected 30 from the misaligned and atomic uncached accesses", core.traps));
  endtask

  task test_io_error();
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    tick(12);
    home.device.refuse_next_write[0] = 1'b1;
    core.push(core.new_op(1, VA_IO_BARE + 8, SIZE_4, 0, 0, "refused"));
    core.push(core.new_op(1, VA_IO_BARE + 16, SIZE_8, 0, 0, "after refusal"));
    wait_settled(3000, "io error write");
    if (home.port[0].io_errors_expected.size() != 0) tb_fail($sformatf("io error: no bus_error_o with address %h for the refused WriteNoSnoop", VA_IO_BARE + 8));
    home.device.refuse_next_read[0] = 1'b1;
    begin
      tnl_op load = core.new_op(0, VA_IO_BARE + 24, SIZE_8, 0, 0, "refused");
      int unsigned traps = core.traps;
      core.push(load);
      core.push(core.new_op(0, VA_IO_BARE + 32, SIZE_8, 0, 0, "after refusal"));
      wait_settled(3000, "io error read");
      if (core.traps != traps + 1) tb_fail("io error: the refused ReadNoSnoop did not end in a load access fault");
    end
  endtask

  // Uncached ops in random traffic with flushes, kills and, in io_reset, resets
  task test_io_random(bit with_resets);
    setup_sv39();
    cfg.set_random_traffic();
    cfg.kill_rate  = 5;
    cfg.flush_rate = 15;
    share_lines();
    tick(12);
    random_traffic(cfg.ops, 0, with_resets ? cfg.ops / 5 + 1 : 0, 1);
    tb_info($sformatf("io random: %0d uncached ops committed, %0d device accesses, %0d kills, %0d kills held by nonint_o",
                      core.committed_io, home.device.log.size(), core.kills, core.kills_deferred));
    if (core.committed_io == 0) tb_fail("io random: no uncached op committed");
  endtask

  // ===========================================================================
  // Store sets: a violating pair stops violating
  // ===========================================================================
  task test_storeset();
    logic [XLEN-1:0] base = 64'h8002_0000;
    int unsigned     per_round[$];
    int unsigned     early = 0;
    int unsigned     late = 0;
    setup_atomics(10);
    for (int line = 0; line < 8; line++) core.push(core.new_op(0, base + 64 * line, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "store set warm-up");
    for (int round = 0; round < 40 && !failed; round++) begin
      logic [XLEN-1:0] address = base + 64 * (round % 8) + 8 * (round / 8 % 8);
      tnl_op           store = core.new_op(1, address, SIZE_8, 0, 0, "S");
      tnl_op           load = core.new_op(0, address, SIZE_8, 0, 0, "L");
      int unsigned     requests_before = core.flush_requests_order;
      store.pc        = 64'h8000_1000;
      load.pc         = 64'h8000_1004;
      store.sta_delay = 12;
      core.push(store);
      core.push(load);
      wait_settled(3000, "store set");
      per_round.push_back(core.flush_requests_order - requests_before);
      if (round < 10) early += per_round[$];
      if (round >= 30) late += per_round[$];
    end
    tb_info($sformatf("store set: ordering flush requests %0d in the first 10 rounds, %0d in the last 10", early, late));
    if (early == 0) tb_fail("store set: the pair never violated, so nothing was learnt");
    else if (late > 1) tb_fail($sformatf("store set: %0d ordering flush requests in the last 10 of 40 rounds of one load-store pair", late));
  endtask

  // Eight static ops repeated with aliasing addresses: flush requests fall
  task test_storeset_mix();
    logic [XLEN-1:0] base = 64'h8002_4000;
    int unsigned     halves[2] = '{0, 0};
    setup_atomics(10);
    cfg.issue_rate = 900;
    for (int line = 0; line < 4; line++) core.push(core.new_op(0, base + 64 * line, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "store set mix warm-up");
    for (int half = 0; half < 2 && !failed; half++) begin
      int unsigned requests_before = core.flush_requests_order;
      for (int round = 0; round < 150 && !failed; round++) begin
        for (int slot = 0; slot < 8; slot++) begin
          bit              is_store = (slot % 3 == 0);
          logic [XLEN-1:0] address = base + 8 * rand_below(chance(300) ? 4 : 32);
          tnl_op           op = core.new_op(is_store, address, SIZE_8, 0, 0, "mix");
          op.pc = 64'h8000_2000 + 4 * slot;
          if (is_store) op.sta_delay = rand_below(12);
          core.push(op);
        end
        while (core.fetch_queue.size() > 32) tick();
      end
      wait_settled(6000, "store set mix");
      halves[half] = core.flush_requests_order - requests_before;
    end
    tb_info($sformatf("store set mix: ordering flush requests %0d in the first 1,200 ops, %0d in the second", halves[0], halves[1]));
    if (halves[0] == 0) tb_fail("store set mix: no ordering violation in the first half, so nothing was learnt");
    else if (halves[1] >= halves[0]) tb_fail($sformatf("store set mix: ordering flush requests did not fall (%0d, then %0d)", halves[0], halves[1]));
  endtask

  // ===========================================================================
  // Reset in mid-traffic, and an access in the first cycle it can take one
  // ===========================================================================
  task test_reset_first();
    setup_sv39();
    cfg.set_random_traffic();
    share_lines();
    tick(12);
    for (int round = 0; round < 6 && !failed; round++) begin
      for (int i = 0; i < 200; i++) core.push(random_mixed_op());
      tick(150 + rand_below(200));
      cfg.greedy        = 1'b1;
      cfg.oldest_first  = 1'b1;
      cfg.issue_rate    = 1000;
      reset_cycles_left = rand_range(2, 12);
      tick();

      // A load heads the fetch queue, so the first group holds an op that can
      // issue two cycles after its dispatch, whatever the queue held before
      begin
        tnl_op first;
        do first = random_op(); while (first.is_store);
        first.label = "first";
        core.fetch_queue.push_front(first);
      end

      while (reset_cycles_left != 0 || in_reset) tick();
      tick(6);
      cfg.greedy       = 1'b0;
      cfg.oldest_first = 1'b0;
      cfg.issue_rate   = 600;
      tb_info($sformatf("reset %0d: out of reset in cycle %0d, first dispatch in cycle %0d, first op ready to issue in cycle %0d, first issue in cycle %0d",
                        round, core.reset_release_cycle, core.first_dispatch_cycle, core.first_issuable_cycle,
                        core.first_issue_cycle));
      if (core.first_dispatch_cycle != core.reset_release_cycle + 1) begin
        tb_fail($sformatf("reset %0d: first dispatch in cycle %0d, expected %0d, the second cycle after reset", round,
                          core.first_dispatch_cycle, core.reset_release_cycle + 1));
      end
      if (core.first_issuable_cycle != core.first_dispatch_cycle + 2) begin
        tb_fail($sformatf("reset %0d: first op ready to issue in cycle %0d, expected two cycles after the first dispatch in cycle %0d", round,
                          core.first_issuable_cycle, core.first_dispatch_cycle));
      end
      if (core.first_issue_cycle != core.first_issuable_cycle) begin
        tb_fail($sformatf("reset %0d: first issue in cycle %0d, the block refused an op offered in cycle %0d", round,
                          core.first_issue_cycle, core.first_issuable_cycle));
      end
      wait_idle(cfg.hang_cycles, "reset first");
    end
  endtask

  // ===========================================================================
  // Random traffic with atomics, fences and uncached ops
  // ===========================================================================
  function tnl_op random_mixed_op();
    int unsigned pick = rand_below(1000);
    tnl_op       op;
    if (pick < 40) begin
      logic [XLEN-1:0] vaddr = data_pages[rand_below(4)] + 64'(hot_lines[rand_below(hot_lines.size())]) * 64 + 8 * rand_below(8);
      uop_type_e kind = (pick < 20) ? UOP_AMO : (pick < 30) ? UOP_LR : UOP_SC;
      mem_size_e size = chance(500) ? SIZE_4 : SIZE_8;
      if (size == SIZE_4) vaddr += 4 * rand_below(2);
      op = core.new_atomic(kind, vaddr, size, amo_op_e'(rand_below(9)), chance(300), chance(300));
      if (kind == UOP_AMO) op.store_data = rand64();
      return op;
    end
    if (pick < 55) return core.new_fence(4'(rand_below(16)), 4'(rand_below(16)), chance(100));
    if (pick < 75) begin
      logic [XLEN-1:0] vaddr = VA_SPECIAL + 64'h5000 + 8 * rand_below(64);
      mem_size_e       size = mem_size_e'(rand_below(4));
      vaddr = vaddr & ~((64'd1 << size) - 1);
      return core.new_op(chance(500), vaddr, size, chance(500), 0, "io");
    end
    return random_op();
  endfunction

  virtual function tnl_op next_op(bit mixed);
    return mixed ? random_mixed_op() : random_op();
  endfunction

  task test_random_atomic();
    setup_sv39();
    cfg.set_random_traffic();
    share_lines();
    tick(12);
    random_traffic(cfg.ops, cfg.ops / 3 + 1, 0, 1);
  endtask

endclass
