// =============================================================================
// tnl_tb_env.svh : environment, address map and tests
// =============================================================================

class tnl_tb_env;

  virtual tnl_tb_if vif;
  tnl_tb_cfg        cfg;
  tnl_xlate_model   xlate;
  tnl_ref_model     ref_model;
  tnl_core_model    core;
  tnl_l2_home       home;
  tnl_walker_model  walker;

  int unsigned      reset_cycles_left;
  bit               in_reset = 1'b1;
  int unsigned      resets_done;
  bit               xlate_dirty = 1'b1;

  // Address pools of the Sv39 map
  logic [XLEN-1:0]  data_pages[$];
  logic [PA_BITS-1:0] frame_of[longint unsigned];
  logic [XLEN-1:0]  special_addresses[$];
  int unsigned      hot_lines[$];
  int unsigned      next_frame;

  // ===========================================================================
  // Fixed addresses
  // ===========================================================================
  localparam logic [XLEN-1:0] VA_DATA     = 64'h0000_0000_4000_0000;
  localparam logic [XLEN-1:0] VA_SPECIAL  = 64'h0000_0000_4012_0000;
  localparam logic [XLEN-1:0] VA_MEGA     = 64'h0000_0000_4040_0000;
  localparam logic [XLEN-1:0] VA_BAD_MEGA = 64'h0000_0000_4060_0000;
  localparam logic [XLEN-1:0] VA_GIGA     = 64'h0000_0000_8000_0000;
  localparam logic [PA_BITS-1:0] PA_MEGA  = 44'h0_8060_0000;
  localparam logic [PA_BITS-1:0] PA_DENY  = 44'h0_8f00_0000;
  localparam logic [PA_BITS-1:0] PA_IO    = 44'h0_1000_0000;
  localparam logic [PA_BITS-1:0] PA_NONE  = 44'h0_2000_0000;
  localparam int unsigned DATA_PAGES      = 40;

  function new(virtual tnl_tb_if vif, tnl_tb_cfg cfg);
    this.vif  = vif;
    this.cfg  = cfg;
    xlate     = new(cfg.pmp_entries, cfg.pma_regions);
    ref_model = new();
    core      = new(vif, cfg, ref_model, xlate);
    home      = new(cfg, ref_model);
    home.connect(0, vif);
    core.device = home.device;
    walker    = new(vif, cfg, xlate, core);
  endfunction

  // ===========================================================================
  // Cycle loop: drive after the edge, sample before the next one
  // ===========================================================================
  task main_loop();
    forever begin
      @(posedge vif.clk_i);
      cycle++;
      #1;
      reset_control();
      drive_translation();
      core.drive();
      home.drive();
      walker.drive();
      #7;

      // The SQ backlog of this cycle decides which stores a bus error drops
      if (!core.in_reset) core.note_store_backlog();
      home.sample();
      walker.sample();
      core.sample();
      watchdog();
      if (failed) finish();
    end
  endtask

  function void reset_control();
    if (reset_cycles_left != 0) begin
      if (!in_reset) begin
        in_reset = 1'b1;
        core.reset();
        home.reset();
        walker.reset();
        ref_model.reset_to_memory(home.memory);
      end
      vif.rst_ni       = 1'b0;
      core.in_reset    = 1'b1;
      home.set_reset(0, 1'b1);
      walker.in_reset  = 1'b1;
      reset_cycles_left--;
    end else if (in_reset) begin
      // First cycle out of reset: a snoop is offered at once
      in_reset        = 1'b0;
      vif.rst_ni      = 1'b1;
      core.in_reset   = 1'b0;
      home.set_reset(0, 1'b0);
      walker.in_reset = 1'b0;
      core.reset();
      resets_done++;
      home.stray_snoop(line_of(44'h0_8000_0000 + 64 * rand_below(1 << 16)), chance(500) ? SNP_SHARED : SNP_INVALIDATE);
    end
  endfunction

  function void drive_translation();
    if (!xlate_dirty) return;
    xlate_dirty = 1'b0;
    vif.satp = xlate.satp;
    vif.priv = xlate.priv;
    vif.mxr  = xlate.mxr;
    vif.sum  = xlate.sum;
    for (int i = 0; i < 64; i++) begin
      vif.pmp_cfg[i]  = xlate.pmp_cfg[i];
      vif.pmp_addr[i] = xlate.pmp_addr[i];
    end
    for (int i = 0; i < 16; i++) vif.pma[i] = xlate.pma[i];
  endfunction

  function void watchdog();
    if (cycle % 20000 == 0) begin
      tb_info($sformatf("progress: %0d ops dispatched, %0d loads and %0d stores committed, %0d traps, %0d flushes",
                        core.dispatched, core.committed_loads, core.committed_stores, core.traps, core.flushes));
    end
    if (cycle > cfg.max_cycles) tb_fail($sformatf("watchdog: %0d cycles, %0d ops in the ROB, %0d waiting", cycle, core.rob.size(), core.fetch_queue.size()));
    if (!in_reset && core.rob.size() != 0 && cycle - core.last_progress > cfg.hang_cycles) begin
      tnl_op head = core.rob[0];
      tb_fail($sformatf("hang: nothing committed for %0d cycles, head %s dispatched in cycle %0d, issued in cycle %0d (address %0d, data %0d), completed %0d, data written back %0d",
                        cfg.hang_cycles, head.describe(), head.dispatch_cycle, head.issue_cycle, head.sta_cycle,
                        head.std_cycle, head.completed, head.wb_valid));
    end
  endfunction

  function void finish();
    $display("summary: cycles %0d, dispatched %0d, committed %0d loads %0d stores, %0d traps, %0d flushes, %0d kills, %0d flush requests, %0d sfences, %0d resets",
             cycle, core.dispatched, core.committed_loads, core.committed_stores, core.traps, core.flushes,
             core.kills, core.requests.size(), core.sfences_done, resets_done);
    $display("summary: L2 %0d requests, %0d fills, %0d grant errors (%0d ownership refusals at random), %0d snoops, %0d writebacks, %0d evicts, %0d other-hart writes, %0d walks, %0d loads checked",
             home.requests, home.fills, home.grant_errors, ref_model.random_refusals, home.snoops, home.writebacks, home.evicts,
             home.virtual_writes, walker.walks, ref_model.loads_checked);
    $display("summary: %0d stores dropped by bus errors, %0d pulses left stores in doubt, %0d doubts settled",
             ref_model.stores_dropped, ref_model.doubts_made, ref_model.doubts_settled);
    $display("summary: %0d walk-window atomics entered at line data before their result, %0d AMOs whose write left such data unchanged",
             ref_model.window_placed, ref_model.window_unchanged);
    $display("%s", home.ack_delay_report());
    $display("summary: %0d atomics and fences committed, SC %0d passed %0d failed, %0d uncached ops committed, %0d device accesses, %0d kills held by nonint_o, flush requests %0d ordering %0d load-load, %0d RSP messages held",
             core.committed_atomics, core.sc_passed, core.sc_failed, core.committed_io, home.device.log.size(), core.kills_deferred,
             core.flush_requests_order, core.flush_requests_loadload, home.held_rsp_messages);
    $display("summary: nonint_o rose %0d times, %0d with the store-type walk of the head in the next cycle, %0d with the head removed in the rise cycle",
             walker.window_rises, walker.window_walks, walker.window_removed);
    foreach (late_count[kind]) $display("summary: %0d cases of '%s'", late_count[kind], kind);
    if (failed) $display("TEST FAILED %s: %s", test_name, fail_reason);
    else if (late_failed) $display("TEST FAILED %s: %s", test_name, late_reason);
    else $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  // ===========================================================================
  // Waiting helpers
  // ===========================================================================
  task tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge vif.clk_i);
  endtask

  task request_reset(int unsigned cycles);
    reset_cycles_left = cycles;
    tick(cycles + 2);
  endtask

  task wait_idle(int unsigned limit, string what);
    int unsigned waited = 0;
    while (!core.idle()) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: ops not done after %0d cycles (%0d in the ROB, head %s)", what, limit,
                          core.rob.size(), core.rob.size() != 0 ? core.rob[0].describe() : "none"));
        return;
      end
    end
  endtask

  task wait_op(tnl_op op, int unsigned limit, string what, bit need_data);
    int unsigned waited = 0;
    while (need_data ? !op.wb_valid : !op.completed) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: %s did not %s within %0d cycles", what, op.describe(), choose(need_data, "write back", "complete"), limit));
        return;
      end
    end
  endtask

  task sfence(bit vaddr_valid, logic [XLEN-1:0] vaddr, bit asid_valid);
    int unsigned waited = 0;
    core.sfence_payload.vaddr_valid = vaddr_valid;
    core.sfence_payload.vaddr       = vaddr[VA_BITS-1:0];
    core.sfence_payload.asid_valid  = asid_valid;
    core.sfence_payload.asid        = xlate.satp.asid;
    core.sfence_active              = 1'b1;
    tb_trace($sformatf("sfence.vma vaddr %0d:%h asid %0d:%h", vaddr_valid, vaddr, asid_valid, xlate.satp.asid));
    while (core.sfence_active) begin
      tick();
      if (++waited > 5000) begin
        tb_fail("sfence.vma not completed within 5000 cycles");
        return;
      end
    end
  endtask

  // ===========================================================================
  // End of test: drain, take every line back, compare memory
  // ===========================================================================
  task finish_test();
    string error;
    int    rounds = 0;
    wait_idle(cfg.hang_cycles, "end of test");
    core.hold_commit = 1'b0;
    sfence(1'b0, '0, 1'b0);
    forever begin
      void'(home.sweep());
      for (int waited = 0; !home.quiet() && waited < 4000; waited++) tick();
      tick(20);
      if (!home.core_holds_any() && home.quiet()) begin
        if (!ref_model.any_pending()) break;
      end
      if (++rounds == 20) break;
    end
    if (!home.quiet()) tb_fail("L2 traffic still outstanding after the final sweep");
    error = ref_model.compare_memory(home.memory);
    if (error != "") tb_fail(error);
    error = home.final_check();
    if (error != "") tb_fail(error);
    if (core.io_stores_unsent() != 0) tb_fail($sformatf("%0d committed uncached stores never reached the device", core.io_stores_unsent()));
    if (vif.lq_free != cfg.lq_entries || vif.sq_free != cfg.sq_entries) begin
      tb_fail($sformatf("idle free counts are LQ %0d of %0d, SQ %0d of %0d", vif.lq_free, cfg.lq_entries, vif.sq_free, cfg.sq_entries));
    end
  endtask

  // ===========================================================================
  // Address maps
  // ===========================================================================
  function void setup_bare();
    xlate.default_map();
    xlate.set_bare_machine();
    xlate_dirty = 1'b1;
  endfunction

  function logic [PA_BITS-1:0] new_frame();
    logic [PA_BITS-1:0] frame;
    frame = 44'h0_8010_0000 + 44'(next_frame) * 44'h1000 * 3;
    next_frame++;
    return frame;
  endfunction

  function void setup_sv39();
    xlate.set_pma(0, 44'h0_8000_0000, 28, PMA_MEM);
    xlate.set_pma(1, PA_IO, 28, PMA_IO);
    if (cfg.pmp_entries > 1) begin
      xlate.set_pmp_napot(0, PA_DENY, 12, 1'b0, 1'b0);
      xlate.set_pmp_all(1, 1'b1, 1'b1);
    end else if (cfg.pmp_entries == 1) begin
      xlate.set_pmp_all(0, 1'b1, 1'b1);
    end
    xlate.set_sv39(16'h0005, PRIV_S);
    next_frame = rand_below(16);
    for (int i = 0; i < DATA_PAGES; i++) begin
      logic [XLEN-1:0]    vaddr = VA_DATA + 64'(i) * 64'h1000;
      logic [PA_BITS-1:0] frame = new_frame();
      xlate.map_page(0, vaddr, frame, 1, 1, 0, chance(800), chance(800), chance(200));
      data_pages.push_back(vaddr);
      frame_of[longint'(vaddr)] = frame;
    end
    // Split access pairs: ok/hole, hole/ok, ok/io, ok/read-only
    xlate.map_page(0, VA_SPECIAL + 64'h0000, new_frame());
    xlate.map_page(0, VA_SPECIAL + 64'h3000, new_frame());
    xlate.map_page(0, VA_SPECIAL + 64'h4000, new_frame());
    xlate.map_page(0, VA_SPECIAL + 64'h5000, PA_IO);
    xlate.map_page(0, VA_SPECIAL + 64'h6000, new_frame());
    xlate.map_page(0, VA_SPECIAL + 64'h7000, new_frame(), 1, 0);
    // D clear, user, denied, no memory, invalid, walker access fault
    xlate.map_page(0, VA_SPECIAL + 64'h8000, new_frame(), 1, 1, 0, 1, 0);
    xlate.map_page(0, VA_SPECIAL + 64'h9000, new_frame(), 1, 1, 1);
    xlate.map_page(0, VA_SPECIAL + 64'ha000, PA_DENY);
    xlate.map_page(0, VA_SPECIAL + 64'hb000, PA_NONE);
    begin
      tb_pte_t pte;
      pte = '0;
      pte.ppn = new_frame() >> 12;
      xlate.set_leaf(0, VA_SPECIAL + 64'hc000, pte);
      pte.v = 1'b1;
      pte.r = 1'b1;
      pte.access_fault = 1'b1;
      xlate.set_leaf(0, VA_SPECIAL + 64'hd000, pte);
    end
    xlate.map_page(1, VA_MEGA, PA_MEGA, 1, 1, 0, 1, 1, 1);
    xlate.map_page(1, VA_BAD_MEGA, PA_MEGA + 44'h1000);
    xlate.map_page(2, VA_GIGA, 44'h0_8000_0000, 1, 1, 0, 1, 1, 1);
    for (int page = 0; page < 14; page++) begin
      if (page == 1 || page == 2) continue;
      special_addresses.push_back(VA_SPECIAL + 64'(page) * 64'h1000);
    end
    special_addresses.push_back(VA_BAD_MEGA);
    special_addresses.push_back(64'hffff_ff00_4000_0000);
    special_addresses.push_back(64'h0000_4000_0000_0000);
    special_addresses.push_back(VA_GIGA + 64'h1000_0000);
    hot_lines = '{0, 17, 33, 63};
    xlate_dirty = 1'b1;
  endfunction

  function logic [PA_BITS-1:0] data_paddr(int page, int unsigned line);
    return frame_of[longint'(data_pages[page])] + 44'(line) * 64;
  endfunction

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  function tnl_op random_op();
    tnl_op           op;
    logic [XLEN-1:0] vaddr;
    mem_size_e       size;
    int unsigned     region = rand_below(1000);
    int unsigned     line = chance(800) ? hot_lines[rand_below(hot_lines.size())] : rand_below(64);
    int unsigned     offset;
    size   = mem_size_e'(rand_below(4));
    offset = chance(700) ? (rand_below(64) & ~((1 << size) - 1)) : rand_below(64);
    if (region < 650) vaddr = data_pages[rand_below(DATA_PAGES)] + 64'(line) * 64 + 64'(offset);
    else if (region < 730) vaddr = VA_MEGA + 64'(rand_below(512)) * 64'h1000 + 64'(line) * 64 + 64'(offset);
    else if (region < 830) vaddr = VA_GIGA + (data_paddr(rand_below(DATA_PAGES), line) - 44'h0_8000_0000) + 64'(offset);
    else if (region < 850) vaddr = special_addresses[rand_below(special_addresses.size())] + 64'(rand_below(4096));
    else if (region < 870) vaddr = data_pages[rand_below(DATA_PAGES)] + 64'h1000 - 64'(rand_range(1, 7));
    else vaddr = data_pages[rand_below(4)] + 64'(chance(500) ? 17 : 63) * 64 + 64'(offset);
    op = core.new_op(chance(450), vaddr, size, chance(500), size != SIZE_1 && chance(100));
    return op;
  endfunction

  virtual function tnl_op next_op(bit mixed);
    return random_op();
  endfunction

  task random_traffic(int unsigned ops, int unsigned remap_every, int unsigned reset_every, bit mixed = 0);
    int unsigned generated = 0;
    while (generated < ops && !failed) begin
      while (core.fetch_queue.size() < 48 && generated < ops) begin
        core.push(next_op(mixed));
        generated++;
        if (remap_every != 0 && generated % remap_every == 0) begin
          wait_idle(cfg.hang_cycles, "before remap");
          remap_page();
        end
        if (reset_every != 0 && generated % reset_every == 0) request_reset(rand_range(2, 12));
      end
      tick();
    end
  endtask

  task remap_page();
    int              page = rand_below(DATA_PAGES);
    logic [XLEN-1:0] vaddr = data_pages[page];
    logic [PA_BITS-1:0] frame = new_frame();
    tb_pte_t         old_pte;
    int              level;
    void'(xlate.find_leaf(vaddr[38:12], old_pte, level));
    xlate.map_page(0, vaddr, frame, 1, 1, 0, chance(700), chance(700), chance(200));
    frame_of[longint'(vaddr)] = frame;
    xlate_dirty = 1'b1;
    tick(2);
    // An ASID-specific fence keeps global entries, so a global page needs a fence without ASID
    sfence(chance(700), vaddr, !old_pte.g && chance(500));
  endtask

  function void share_lines();
    for (int page = 0; page < 4; page++) begin
      home.shared_lines.push_back(line_of(data_paddr(page, 17)));
      home.shared_lines.push_back(line_of(data_paddr(page, 63)));
    end
  endfunction

  // ===========================================================================
  // Tests
  // ===========================================================================
  task run(string name);
    test_name = name;
    fork
      main_loop();
    join_none
    reset_cycles_left = 6;
    run_test(name);
    if (!failed) finish_test();
    finish();
  endtask

  virtual task run_test(string name);
    case (name)
      "smoke":          test_smoke();
      "latency":        test_latency();
      "random":         test_random(0);
      "reset":          test_random(1);
      "dr1":            test_dr1();
      "split_fault":    test_split_fault();
      "snoop_loadload": test_snoop_loadload();
      "fill_flush":     test_fill_flush();
      "sta_violation":  test_sta_violation();
      "dbit":           test_dbit();
      "store_error":    test_store_error();
      "tput_hit":       test_tput_hit();
      "tput_miss":      test_tput_miss("tput_miss", 1'b1);
      "tput_miss_fixed": test_tput_miss("tput_miss_fixed", 1'b0);
      "tput_dense":     test_tput_dense();
      "dr2":            test_dr2();
      "dr4":            test_dr4();
      "dr5":            test_dr5();
      "dr7":            test_dr7();
      "dr10":           test_dr10();
      "dreissue":       test_dreissue();
      default:          tb_fail($sformatf("unknown test '%s'", name));
    endcase
  endtask

  task test_smoke();
    logic [XLEN-1:0] base = 64'h8000_4000;
    setup_bare();
    cfg.l2_latency_min = 5;
    cfg.l2_latency_max = 40;
    tick(12);
    core.push(core.new_op(1, base + 0, SIZE_8));
    core.push(core.new_op(1, base + 8, SIZE_4));
    core.push(core.new_op(1, base + 12, SIZE_2));
    core.push(core.new_op(1, base + 14, SIZE_1));
    core.push(core.new_op(1, base + 20, SIZE_8));
    core.push(core.new_op(0, base + 0, SIZE_8));
    core.push(core.new_op(0, base + 8, SIZE_4, 1));
    core.push(core.new_op(0, base + 12, SIZE_2, 0, 1));
    core.push(core.new_op(0, base + 14, SIZE_1, 1));
    core.push(core.new_op(0, base + 20, SIZE_8));
    core.push(core.new_op(0, base + 18, SIZE_4, 1));
    wait_idle(5000, "smoke stores and loads");
    for (int round = 0; round < 2; round++) begin
      for (int word = 0; word < 8; word++) core.push(core.new_op(0, base + 8 * word, SIZE_8));
      for (int word = 0; word < 8; word++) core.push(core.new_op(0, base + 8 * word + 3, SIZE_4, 1));
      wait_idle(5000, "smoke hits");
    end
  endtask

  task test_random(bit with_resets);
    setup_sv39();
    cfg.set_random_traffic();
    share_lines();
    tick(12);
    random_traffic(cfg.ops, cfg.ops / 3 + 1, with_resets ? cfg.ops / 4 + 1 : 0);
  endtask

  // Load-to-use of an aligned hit, plain and forwarded from the SQ
  task test_latency();
    tnl_op           op;
    tnl_op           store;
    logic [XLEN-1:0] line_va;
    int              plain[$];
    int              forwarded[$];
    setup_sv39();
    cfg.set_full_speed();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    tick(12);
    line_va = data_pages[0] + 64'h100;
    core.push(core.new_op(0, line_va, SIZE_8));
    wait_idle(3000, "latency warm-up");
    for (int p = 0; p < int'(cfg.load_pipes); p++) begin
      op = core.new_op(0, line_va + 8 * (p + 1), SIZE_8, 0, 0, "timed");
      op.force_pipe = p;
      core.push(op);
      wait_idle(3000, "latency hit");
      plain.push_back(check_latency(op, "DTLB and L1 hit"));
    end
    core.hold_commit = 1'b1;
    store = core.new_op(1, line_va + 32, SIZE_8, 0, 0, "forward source");
    core.push(store);
    wait_op(store, 2000, "latency store", 0);
    op = core.new_op(0, line_va + 32, SIZE_8, 0, 0, "timed");
    op.force_pipe = 0;
    core.push(op);
    wait_op(op, 2000, "latency forward", 0);
    forwarded.push_back(check_latency(op, "SQ forward"));
    op = core.new_op(0, line_va + 36, SIZE_4, 1, 0, "timed");
    core.push(op);
    wait_op(op, 2000, "latency forward", 0);
    forwarded.push_back(check_latency(op, "SQ forward, 4 bytes"));
    core.hold_commit = 1'b0;
    wait_idle(3000, "latency drain");
    begin
      string text = "";
      foreach (plain[i]) text = {text, $sformatf(" %0d", plain[i])};
      text = {text, " forwarded"};
      foreach (forwarded[i]) text = {text, $sformatf(" %0d", forwarded[i])};
      $display("MEASURE latency load-to-use hit%s cycles (target 4)", text);
    end
  endtask

  function int check_latency(tnl_op op, string what);
    int latency = int'(op.wb_cycle - op.issue_cycle);
    int wake    = int'(op.first_wakeup_cycle - op.issue_cycle);
    if (!op.wb_valid || op.issue_cycle < 0) begin
      tb_fail($sformatf("latency %s: %s has no data writeback", what, op.describe()));
      return -1;
    end
    tb_info($sformatf("latency %s: issued cycle %0d pipe %0d, wakeup +%0d, writeback +%0d", what, op.issue_cycle, op.issue_pipe, wake, latency));
    if (latency != 4 || wake != 3) begin
      tb_fail($sformatf("latency %s: %s woke at issue+%0d and wrote back at issue+%0d, expected +3 and +4", what, op.describe(), wake, latency));
    end
    return latency;
  endfunction

  // Review case DR-1: two older partial stores, one address unresolved
  task test_dr1();
    logic [XLEN-1:0] base = 64'h8000_5000;
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    cfg.issue_rate     = 1000;
    tick(12);
    core.push(core.new_op(0, base, SIZE_8));
    wait_idle(2000, "dr1 warm-up");
    for (int variant = 0; variant < 3; variant++) begin
      tnl_op store_a = core.new_op(1, base + 4, SIZE_4, 0, 0, "Sa");
      tnl_op store_b = core.new_op(1, variant == 2 ? base + 8 : base + 4, SIZE_4, 0, 0, "Sb");
      tnl_op store_c = core.new_op(1, base, SIZE_4, 0, 0, "Sc");
      tnl_op load    = core.new_op(0, base, SIZE_8, 0, 0, "L");
      store_b.hold_sta = 1'b1;
      load.hold_load   = 1'b1;
      core.push(store_a);
      core.push(store_b);
      core.push(store_c);
      core.push(load);
      wait_op(store_a, 1000, "dr1", 0);
      wait_op(store_c, 1000, "dr1", 0);
      load.hold_load = 1'b0;
      for (int waited = 0; waited < 200 && !load.wb_valid; waited++) tick();
      tb_info($sformatf("dr1 variant %0d: load %s before Sb resolved%s", variant,
                        choose(load.wb_valid, "wrote back", "waited"),
                        choose(load.wb_valid, $sformatf(" (%h)", load.wb_data), "")));
      store_b.hold_sta = 1'b0;
      wait_idle(3000, "dr1");
      tb_info($sformatf("dr1 variant %0d: %0d flush requests named the load", variant, load.flush_requests));
      base += 64;
    end
  endtask

  // Split accesses whose second (or first) page faults
  task test_split_fault();
    int unsigned expected = 0;
    setup_sv39();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 30;
    tick(12);
    core.push(core.new_op(0, VA_SPECIAL + 64'h0ffc, SIZE_8));
    core.push(core.new_op(0, VA_SPECIAL + 64'h0ffe, SIZE_4, 1));
    core.push(core.new_op(1, VA_SPECIAL + 64'h0ffa, SIZE_8));
    core.push(core.new_op(1, VA_SPECIAL + 64'h0fff, SIZE_2));
    core.push(core.new_op(0, VA_SPECIAL + 64'h2ffc, SIZE_8));
    core.push(core.new_op(0, VA_SPECIAL + 64'h4ffd, SIZE_8));
    core.push(core.new_op(1, VA_SPECIAL + 64'h6ffe, SIZE_8));
    core.push(core.new_op(0, VA_SPECIAL + 64'h6ffe, SIZE_8));
    core.push(core.new_op(0, VA_SPECIAL + 64'h6ff9, SIZE_8, 1));
    core.push(core.new_op(1, VA_SPECIAL + 64'h0ffc, SIZE_4));
    core.push(core.new_op(0, VA_SPECIAL + 64'h0ff8, SIZE_8));
    foreach (core.fetch_queue[i]) begin
      xlate.translate_op(core.fetch_queue[i]);
      if (core.fetch_queue[i].exp_exc) expected++;
    end
    wait_idle(8000, "split faults");
    if (core.traps != expected) tb_fail($sformatf("split faults: %0d ops trapped, %0d expected", core.traps, expected));
    foreach (core.trapped[i]) tb_info($sformatf("trap: %s cause %0d tval %h", core.trapped[i].describe(), core.trapped[i].cause, core.trapped[i].tval));
  endtask

  // A snoop invalidation between two same-address loads run out of order
  task test_snoop_loadload();
    logic [XLEN-1:0] address = 64'h8000_6000;
    tnl_op           older;
    tnl_op           younger;
    tnl_l2_txn       write;
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    cfg.issue_rate     = 1000;
    tick(12);
    core.push(core.new_op(0, address, SIZE_8));
    wait_idle(2000, "load-load warm-up");
    older   = core.new_op(0, address, SIZE_8, 0, 0, "older");
    younger = core.new_op(0, address, SIZE_8, 0, 0, "younger");
    older.hold_load = 1'b1;
    core.push(older);
    core.push(younger);
    wait_op(younger, 500, "load-load setup", 1);
    write = home.add_virtual(TXN_VIRTUAL_WRITE, line_of(address[PA_BITS-1:0]), 1);
    write.write_mask = 64'hff;
    for (int waited = 0; !write.done && waited < 2000; waited++) tick();
    if (!write.done) tb_fail("load-load: the other hart's write was not performed within 2000 cycles");
    older.hold_load = 1'b0;
    wait_idle(3000, "load-load");
  endtask

  // A fill lands around the flush of its only waiter
  task test_fill_flush();
    setup_bare();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    cfg.issue_rate     = 1000;
    tick(12);
    for (int offset = -2; offset <= 6; offset++) begin
      logic [XLEN-1:0]           address = 64'h8002_0000 + 64'(offset + 2) * 64'h1040;
      logic [LINE_ADDR_BITS-1:0] line = line_of(address[PA_BITS-1:0]);
      tnl_l2_line                state = home.line_state(line);
      tnl_op                     load = core.new_op(0, address, SIZE_8, 0, 0, "waiter");
      longint                    release_cycle;
      tnl_op                     waiter;
      state.hold_grant = 1'b1;
      core.push(load);
      for (int waited = 0; state.request_cycle < 0 && waited < 1000; waited++) tick();
      if (state.request_cycle < 0) begin
        tb_fail($sformatf("fill/flush: no request for line %h", address));
        return;
      end
      tick(25);
      // The grant goes out in the release cycle, the flush lands at release + offset
      release_cycle = cycle + 4;
      while (cycle <= release_cycle + 8) begin
        if (cycle == release_cycle) state.hold_grant = 1'b0;
        if (cycle == release_cycle + offset) begin
          waiter = (core.rob.size() != 0) ? core.rob[core.rob.size()-1] : null;
          core.directed_flush = waiter;
        end
        tick();
      end
      state.hold_grant = 1'b0;
      wait_idle(3000, "fill/flush");
      tb_info($sformatf("fill/flush offset %0d: grant last beat cycle %0d, %0d requests for the line", offset, state.grant_last_cycle, state.request_count));
      if (state.request_count != 1) tb_fail($sformatf("fill/flush offset %0d: line %h requested %0d times, the fill should have installed it", offset, address, state.request_count));
      if (state.dir[0] == DIR_I) tb_fail($sformatf("fill/flush offset %0d: line %h not held after its fill", offset, address));
    end
  endtask

  // Store address resolved after a younger overlapping load read stale data
  task test_sta_violation();
    logic [XLEN-1:0] base = 64'h8000_7000;
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    cfg.issue_rate     = 1000;
    tick(12);
    for (int line = 0; line < 4; line++) core.push(core.new_op(0, base + 64 * line, SIZE_8));
    wait_idle(2000, "violation warm-up");
    for (int variant = 0; variant < 4; variant++) begin
      logic [XLEN-1:0] line_va = base + 64 * variant;
      tnl_op           store;
      tnl_op           load;
      bit              expect_request;
      bit              named = 1'b0;
      longint          request_cycle = -1;
      case (variant)
        0: begin store = core.new_op(1, line_va, SIZE_8, 0, 0, "S"); load = core.new_op(0, line_va, SIZE_8, 0, 0, "L"); expect_request = 1; end
        1: begin store = core.new_op(1, line_va, SIZE_8, 0, 0, "S"); load = core.new_op(0, line_va + 4, SIZE_4, 0, 0, "L"); expect_request = 1; end
        2: begin store = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "S"); load = core.new_op(0, line_va + 6, SIZE_4, 0, 0, "L"); expect_request = 1; end
        default: begin store = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "S"); load = core.new_op(0, line_va, SIZE_8, 0, 0, "L"); expect_request = 0; end
      endcase
      store.hold_sta = 1'b1;
      core.push(store);
      core.push(load);
      wait_op(load, 500, "violation setup: the load must execute before the store address", 1);
      store.hold_sta = 1'b0;
      wait_idle(3000, "violation");
      foreach (core.requests[i]) begin
        if (core.requests[i].serial == int'(load.serial) && !named) begin
          named = 1'b1;
          request_cycle = core.requests[i].cycle;
        end
      end
      tb_info($sformatf("violation variant %0d: store completed cycle %0d, flush request %s", variant, store.complete_cycle,
                        choose(named, $sformatf("cycle %0d", request_cycle), "none")));
      if (expect_request && !named) tb_fail($sformatf("violation variant %0d: no flush request for %s after %s resolved (store completed cycle %0d)",
                                                      variant, load.describe(), store.describe(), store.complete_cycle));
      if (expect_request && named && request_cycle > store.complete_cycle) begin
        tb_fail($sformatf("violation variant %0d: flush request for %s in cycle %0d, after the store completed in cycle %0d",
                          variant, load.describe(), request_cycle, store.complete_cycle));
      end
      if (!expect_request && named) tb_fail($sformatf("violation variant %0d: flush request for %s, which does not overlap %s",
                                                      variant, load.describe(), store.describe()));
    end
  endtask

  // A speculative store to a page with D clear must not set D
  task test_dbit();
    logic [XLEN-1:0] page = VA_SPECIAL + 64'h8000;
    tnl_op           older;
    tnl_op           store;
    tb_pte_t         pte;
    int              level;
    setup_sv39();
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = 40;
    cfg.issue_rate     = 1000;
    tick(12);
    older = core.new_op(0, data_pages[1] + 64'h240, SIZE_8, 0, 0, "older");
    store = core.new_op(1, page + 64'h80, SIZE_8, 0, 0, "speculative");
    older.hold_load  = 1'b1;
    store.no_refetch = 1'b1;
    core.push(older);
    core.push(store);
    tick(120);
    if (store.completed) tb_fail($sformatf("%s completed while its page has D clear and it is not the oldest op", store.describe()));
    core.directed_flush = store;
    tick(4);
    older.hold_load = 1'b0;
    wait_idle(3000, "D bit");
    void'(xlate.find_leaf(page[38:12], pte, level));
    if (pte.d || walker.store_walks.exists(page[38:12])) tb_fail($sformatf("D bit set (%0d) or store-type walk (%0d) for a flushed speculative store",
                                                                           pte.d, walker.store_walks.exists(page[38:12])));
    store = core.new_op(1, page + 64'h88, SIZE_8, 0, 0, "oldest");
    core.push(store);
    wait_idle(3000, "D bit, oldest store");
    void'(xlate.find_leaf(page[38:12], pte, level));
    if (!pte.d || !walker.store_walks.exists(page[38:12])) tb_fail($sformatf("store to a D-clear page committed, D is %0d and %0d store-type walks were made",
                                                                             pte.d, walker.store_walks.exists(page[38:12]) ? walker.store_walks[page[38:12]] : 0));
  endtask

  // An ownership grant refused by the L2 drops the store and pulses bus_error_o
  task test_store_error();
    logic [XLEN-1:0]           address = 64'h8000_8000;
    logic [LINE_ADDR_BITS-1:0] line = line_of(address[PA_BITS-1:0]);
    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    tick(12);
    home.line_state(line).error_next_ownership = 1'b1;
    core.push(core.new_op(1, address, SIZE_8, 0, 0, "refused"));
    wait_idle(2000, "store error");
    for (int waited = 0; waited < 2000; waited++) begin
      if (home.grant_errors != 0 && home.bus_errors_due(line) == 0) break;
      tick();
    end
    if (home.grant_errors == 0) tb_fail("store error: no ownership request was made for the committed store within 2000 cycles");
    else if (home.bus_errors_due(line) != 0) tb_fail($sformatf("store error: no bus_error_o for line %h within 2000 cycles of the refused grant", address));
    core.push(core.new_op(0, address, SIZE_8, 0, 0, "after error"));
    core.push(core.new_op(1, address + 8, SIZE_8));
    core.push(core.new_op(0, address, SIZE_8));
    core.push(core.new_op(0, address + 8, SIZE_8));
    wait_idle(3000, "store error, later accesses");
  endtask

  // ===========================================================================
  // Design review cases
  // ===========================================================================
  function logic [XLEN-1:0] set_address(logic [XLEN-1:0] base, int unsigned set, int unsigned way_slot);
    return base + 64'(way_slot) * 64'h1000 + 64'(set) * 64;
  endfunction

  function logic [LINE_ADDR_BITS-1:0] va_line(logic [XLEN-1:0] vaddr);
    return line_of(vaddr[PA_BITS-1:0]);
  endfunction

  task wait_committed(tnl_op op, int unsigned limit, string what);
    int unsigned waited = 0;
    while (!op.committed) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: %s not committed within %0d cycles", what, op.describe(), limit));
        return;
      end
    end
  endtask

  // The SB may still be asking for lines after the ROB empties
  task wait_settled(int unsigned limit, string what);
    int unsigned waited = 0;
    wait_idle(limit, what);
    tick(40);
    while (!home.quiet()) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: L2 traffic still open after %0d cycles", what, limit));
        return;
      end
    end
    tick(40);
  endtask

  // Invalidate every line the core holds, then load each listed line again.
  // A line left in a second way hits here without a new request. More than
  // one request is legal, as a fill can be evicted before its load replays.
  task snoop_back_and_reload(logic [XLEN-1:0] addresses[$], string what);
    int unsigned request_base[$];
    int unsigned waited = 0;
    wait_settled(4000, what);
    void'(home.sweep());
    while (!home.quiet() || home.core_holds_any()) begin
      tick();
      if (++waited > 4000) begin
        tb_fail($sformatf("%s: lines still held 4000 cycles after the sweep", what));
        return;
      end
    end
    foreach (addresses[i]) begin
      request_base.push_back(home.line_state(va_line(addresses[i])).request_count);
      core.push(core.new_op(0, addresses[i], SIZE_8, 0, 0, "reload"));
    end
    wait_settled(4000, what);
    foreach (addresses[i]) begin
      tnl_l2_line state = home.line_state(va_line(addresses[i]));
      if (state.request_count == request_base[i]) begin
        tb_fail($sformatf("%s: line %h hit when reloaded after every line was snooped away, so a copy survived the snoop",
                          what, addresses[i] & ~64'h3f));
      end
    end
  endtask

  // One fetch of the line, and an Upgrade only after a grant in S
  function void check_one_fetch(logic [XLEN-1:0] vaddr, string what);
    tnl_l2_line state = home.line_state(va_line(vaddr));
    bit         fine;
    fine = (state.request_ops.size() == 1) ||
           (state.request_ops.size() == 2 && state.request_ops[0] == REQ_READ_SHARED && state.request_ops[1] == REQ_UPGRADE);
    if (!fine) tb_fail($sformatf("%s: line %h requested%s", what, vaddr & ~64'h3f, op_list(state)));
  endfunction

  function bit line_busy(logic [LINE_ADDR_BITS-1:0] line);
    foreach (home.busy_lines[i]) if (home.busy_lines[i] == longint'(line)) return 1'b1;
    return 1'b0;
  endfunction

  function string op_list(tnl_l2_line state);
    string text = "";
    foreach (state.request_ops[i]) text = {text, " ", state.request_ops[i].name()};
    return text;
  endfunction

  // ---------------------------------------------------------------------------
  // DR-2: one MSHR per line and one allocation per set
  // ---------------------------------------------------------------------------
  task test_dr2();
    logic [XLEN-1:0] touched[$];
    setup_bare();
    cfg.l2_latency_min = 60;
    cfg.l2_latency_max = 60;
    cfg.issue_rate     = 1000;
    tick(12);
    dr2_load_then_store(touched);
    dr2_same_line_pipes(touched);
    dr2_same_set_pipes(touched);
    if (!failed) snoop_back_and_reload(touched, "dr2 reload");
  endtask

  // The store is older but its address is held, so the younger load misses
  // first and the store reaches the SB while the ReadShared is in flight
  task dr2_load_then_store(ref logic [XLEN-1:0] touched[$]);
    int unsigned covered = 0;
    for (int variant = 0; variant < 4 && !failed; variant++) begin
      logic [XLEN-1:0] line_va = 64'h8030_0000 + 64'(variant) * 64'h40;
      tnl_l2_line      state = home.line_state(va_line(line_va));
      bit              shared_grant = (variant < 2);
      tnl_op           store = core.new_op(1, line_va + 8 * variant, SIZE_8, 0, 0, "S");
      tnl_op           load = core.new_op(0, line_va + 32, SIZE_8, 0, 0, "L");
      int unsigned     waited = 0;
      bit              before_grant;
      state.other_copy = shared_grant;
      store.hold_sta   = 1'b1;
      core.push(store);
      core.push(load);
      while (state.request_count == 0 && waited++ < 500) tick();
      if (state.request_count == 0) begin
        tb_fail($sformatf("dr2 load/store variant %0d: no request for %h within 500 cycles", variant, line_va));
        return;
      end
      store.hold_sta = 1'b0;
      wait_committed(store, 2000, "dr2 load/store");
      before_grant = (state.grant_last_cycle < 0);
      if (before_grant) covered++;
      wait_settled(3000, "dr2 load/store");
      touched.push_back(line_va);
      tb_info($sformatf("dr2 load/store variant %0d: store committed cycle %0d, %s, requests%s", variant, store.commit_cycle,
                        choose(before_grant, "before the ReadShared grant", "after the ReadShared grant"), op_list(state)));
      if (state.request_ops.size() == 0 || state.request_ops[0] != REQ_READ_SHARED) begin
        tb_fail($sformatf("dr2 load/store variant %0d: first request for %h is not the ReadShared of the load (%s)", variant, line_va, op_list(state)));
      end else if (shared_grant && (state.request_ops.size() != 2 || state.request_ops[1] != REQ_UPGRADE)) begin
        tb_fail($sformatf("dr2 load/store variant %0d: grant in S, expected ReadShared then Upgrade for %h, seen%s", variant, line_va, op_list(state)));
      end else if (state.request_ops.size() > 2 || (state.request_ops.size() == 2 && state.request_ops[1] != REQ_UPGRADE)) begin
        tb_fail($sformatf("dr2 load/store variant %0d: requests for %h were%s", variant, line_va, op_list(state)));
      end
    end
    if (covered == 0) tb_fail("dr2 load/store: no store reached the SB before the ReadShared of its line was granted");
  endtask

  task dr2_same_line_pipes(ref logic [XLEN-1:0] touched[$]);
    int unsigned same_cycle = 0;
    for (int round = 0; round < 6 && !failed; round++) begin
      logic [XLEN-1:0] line_va = 64'h8031_0000 + 64'(round) * 64'h1040;
      tnl_op           first = core.new_op(0, line_va + 8, SIZE_8, 0, 0, "pipe 0");
      tnl_op           second = core.new_op(0, line_va + 48, SIZE_4, 1, 0, "pipe 1");
      first.force_pipe  = 0;
      second.force_pipe = 1;
      first.hold_load   = 1'b1;
      second.hold_load  = 1'b1;
      core.push(first);
      core.push(second);
      for (int waited = 0; waited < 200 && !(first.tags_known && second.tags_known); waited++) tick();
      tick(3);
      first.hold_load  = 1'b0;
      second.hold_load = 1'b0;
      wait_settled(3000, "dr2 same line");
      touched.push_back(line_va);
      if (first.issue_cycle == second.issue_cycle) same_cycle++;
      if (home.line_state(va_line(line_va)).request_count != 1) begin
        tb_fail($sformatf("dr2 same line round %0d: %0d requests for %h from loads issued in cycles %0d and %0d, expected 1",
                          round, home.line_state(va_line(line_va)).request_count, line_va, first.issue_cycle, second.issue_cycle));
      end
    end
    tb_info($sformatf("dr2 same line: %0d of 6 pairs issued in one cycle", same_cycle));
    if (same_cycle == 0) tb_fail("dr2 same line: the two loads never issued in the same cycle");
  endtask

  // Fill set 21 with dirty lines, then miss on two new lines of it per cycle
  task dr2_same_set_pipes(ref logic [XLEN-1:0] touched[$]);
    logic [XLEN-1:0] base = 64'h8040_0000;
    int unsigned     set = 21;
    int unsigned     same_cycle = 0;
    for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
      core.push(core.new_op(1, set_address(base, set, slot), SIZE_8));
      touched.push_back(set_address(base, set, slot));
    end
    wait_settled(4000, "dr2 same set warm-up");
    for (int pair = 0; pair < 8 && !failed; pair++) begin
      logic [XLEN-1:0] first_va = set_address(base, set, 16 + 2 * pair);
      logic [XLEN-1:0] second_va = set_address(base, set, 17 + 2 * pair);
      tnl_op           first = core.new_op(0, first_va + 16, SIZE_8, 0, 0, "set pipe 0");
      tnl_op           second = core.new_op(0, second_va + 24, SIZE_8, 0, 0, "set pipe 1");
      first.force_pipe  = 0;
      second.force_pipe = 1;
      first.hold_load   = 1'b1;
      second.hold_load  = 1'b1;
      core.push(first);
      core.push(second);
      for (int waited = 0; waited < 200 && !(first.tags_known && second.tags_known); waited++) tick();
      tick(3);
      first.hold_load  = 1'b0;
      second.hold_load = 1'b0;
      wait_idle(3000, "dr2 same set");
      if (first.issue_cycle == second.issue_cycle) same_cycle++;
      // Both new lines were just installed, so stores to them and reads back hit
      core.push(core.new_op(1, first_va + 40, SIZE_8));
      core.push(core.new_op(1, second_va + 40, SIZE_8));
      core.push(core.new_op(0, first_va + 40, SIZE_8));
      core.push(core.new_op(0, second_va + 40, SIZE_8));
      wait_settled(3000, "dr2 same set");
      touched.push_back(first_va);
      touched.push_back(second_va);
      check_one_fetch(first_va, $sformatf("dr2 same set pair %0d", pair));
      check_one_fetch(second_va, $sformatf("dr2 same set pair %0d", pair));
    end
    // Read every line of the set back through the reference model
    for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, set_address(base, set, slot), SIZE_8));
    for (int slot = 16; slot < 32; slot++) core.push(core.new_op(0, set_address(base, set, slot) + 40, SIZE_8));
    wait_settled(4000, "dr2 same set read back");
    tb_info($sformatf("dr2 same set: %0d of 8 pairs issued in one cycle", same_cycle));
    if (same_cycle == 0) tb_fail("dr2 same set: the two loads never issued in the same cycle");
  endtask

  // ---------------------------------------------------------------------------
  // DR-4: drain of the SB head against a spinning load and a snoop
  // ---------------------------------------------------------------------------
  task test_dr4();
    logic [XLEN-1:0] line_va = 64'h8032_0000;
    logic [XLEN-1:0] spin_va = 64'h8033_0a18;
    int unsigned     covered = 0;
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    tick(12);
    for (int word = 0; word < 8; word++) core.push(core.new_op(1, line_va + 8 * word, SIZE_8));
    core.push(core.new_op(0, spin_va, SIZE_8));
    wait_settled(3000, "dr4 warm-up");
    for (int round = 0; round < 12 && !failed; round++) begin
      tnl_op       stores[$];
      tnl_l2_txn   snoop_txn;
      int unsigned delay = (round < 8) ? round : rand_below(16);
      longint      snoop_cycle;
      longint      spin_until;
      bit          pending;
      for (int word = 0; word < 8; word++) begin
        tnl_op store = core.new_op(1, line_va + 8 * ((word + round) % 8), mem_size_e'(3 - round % 2), 0, 0, "drained");
        stores.push_back(store);
      end
      for (int load = 0; load < 8; load++) core.push(core.new_op(0, spin_va, SIZE_8, 0, 0, "spin"));
      foreach (stores[i]) core.push(stores[i]);
      spin_until = cycle + 400;
      snoop_cycle = -1;
      snoop_txn = null;
      while (cycle < spin_until && !failed) begin
        while (core.fetch_queue.size() < 16) core.push(core.new_op(0, spin_va, SIZE_8, 0, 0, "spin"));
        if (snoop_txn == null && stores[0].committed && cycle >= stores[0].commit_cycle + delay) begin
          // SQ to SB moves one store a cycle, so the round's stores are still queued here
          pending = stores[$].committed && cycle <= stores[$].commit_cycle + 8;
          if (pending) covered++;
          snoop_txn = home.add_virtual(round % 3 == 2 ? TXN_VIRTUAL_READ : TXN_VIRTUAL_WRITE, va_line(line_va), 1);
          snoop_cycle = cycle;
          tb_info($sformatf("dr4 round %0d: snoop queued %0d cycles after the first store committed, %0d committed stores not yet at the L2",
                            round, cycle - stores[0].commit_cycle, ref_model.pending_count(va_line(line_va))));
        end
        if (snoop_txn != null && !snoop_txn.done && cycle - snoop_cycle > 300) begin
          tb_fail($sformatf("dr4 round %0d: other hart's access to %h not performed within 300 cycles while loads spin on %h",
                            round, line_va, spin_va));
        end
        tick();
      end
      if (snoop_txn == null) tb_fail($sformatf("dr4 round %0d: first store of the line did not commit within 400 cycles", round));
      else if (!snoop_txn.done) tb_fail($sformatf("dr4 round %0d: snoop of %h still open after the spin", round, line_va));
      wait_settled(3000, "dr4 round");
    end
    tb_info($sformatf("dr4: %0d of 12 snoops queued within 8 cycles of the last store commit, longest snoop wait %0d cycles with RSP ready",
                      covered, home.snoop_wait_max));
    if (home.snoop_wait_max > 128) tb_fail($sformatf("dr4: a snoop waited %0d cycles with RSP ready, the bound is 128", home.snoop_wait_max));
    if (covered == 0) tb_fail("dr4: no snoop was queued while the stores of its line were still on their way to the cache");
  endtask

  // ---------------------------------------------------------------------------
  // DR-5: SB ownership lost before the drain, and a snooped Upgrade
  // ---------------------------------------------------------------------------
  task test_dr5();
    setup_bare();
    cfg.l2_latency_min = 30;
    cfg.l2_latency_max = 30;
    cfg.issue_rate     = 1000;
    tick(12);
    for (int variant = 0; variant < 2 && !failed; variant++) dr5_head_rerequest(variant);
    for (int variant = 0; variant < 2 && !failed; variant++) dr5_upgrade_data(variant);
  endtask

  // The head waits on a held grant for W, so the entry for X gets M and cannot drain
  task dr5_head_rerequest(int variant);
    logic [XLEN-1:0] head_va = 64'h8034_0000 + 64'(variant) * 64'h2000;
    logic [XLEN-1:0] line_va = 64'h8034_1040 + 64'(variant) * 64'h2000;
    tnl_l2_line      head_state = home.line_state(va_line(head_va));
    tnl_l2_line      state = home.line_state(va_line(line_va));
    tnl_op           last;
    tnl_l2_txn       other;
    int unsigned     waited = 0;
    head_state.hold_grant = 1'b1;
    core.push(core.new_op(1, head_va + 8, SIZE_8, 0, 0, "head"));
    core.push(core.new_op(1, line_va, SIZE_8, 0, 0, "second"));
    last = core.new_op(1, line_va + 20, SIZE_4, 0, 0, "second");
    core.push(last);
    wait_committed(last, 2000, "dr5 re-request");
    while (!(state.request_count != 0 && !line_busy(va_line(line_va))) && waited++ < 2000) tick();
    if (state.dir[0] != DIR_OWNED) begin
      tb_fail($sformatf("dr5 re-request %0d: the early ReadUnique for %h did not complete (requests%s, directory %s)",
                        variant, line_va, op_list(state), state.dir[0].name()));
      head_state.hold_grant = 1'b0;
      return;
    end
    if (ref_model.pending_count(va_line(line_va)) == 0) tb_fail($sformatf("dr5 re-request %0d: stores to %h left the SB behind a held head", variant, line_va));
    other = home.add_virtual(variant == 0 ? TXN_INVALIDATE : TXN_VIRTUAL_WRITE, va_line(line_va), 1);
    waited = 0;
    while (!other.done && waited++ < 500) tick();
    if (!other.done) tb_fail($sformatf("dr5 re-request %0d: snoop of %h not performed within 500 cycles", variant, line_va));
    head_state.hold_grant = 1'b0;
    wait_settled(3000, "dr5 re-request");
    tb_info($sformatf("dr5 re-request %0d: requests for the second line%s", variant, op_list(state)));
    if (state.request_ops.size() != 2 || state.request_ops[0] != REQ_READ_UNIQUE || state.request_ops[1] != REQ_READ_UNIQUE) begin
      tb_fail($sformatf("dr5 re-request %0d: expected ReadUnique, snoop, ReadUnique for %h, seen%s", variant, line_va, op_list(state)));
    end
    if (ref_model.pending_count(va_line(line_va)) != 0) begin
      void'(home.sweep());
      tick(200);
      if (ref_model.pending_count(va_line(line_va)) != 0) tb_fail($sformatf("dr5 re-request %0d: stores to %h never reached the line", variant, line_va));
    end
  endtask

  // REQ is held so that the other hart's write is ordered ahead of the Upgrade
  task dr5_upgrade_data(int variant);
    logic [XLEN-1:0] line_va = 64'h8036_0000 + 64'(variant) * 64'h40;
    tnl_l2_line      state = home.line_state(va_line(line_va));
    tnl_op           store;
    tnl_l2_txn       other;
    bit              upgrade_seen = 1'b0;
    int unsigned     waited = 0;
    state.other_copy = 1'b1;
    core.push(core.new_op(0, line_va, SIZE_8, 0, 0, "share"));
    wait_settled(3000, "dr5 upgrade");
    if (state.dir[0] != DIR_S) begin
      tb_fail($sformatf("dr5 upgrade %0d: %h is %s after a shared grant", variant, line_va, state.dir[0].name()));
      return;
    end
    home.hold_requests = 1'b1;
    store = core.new_op(1, line_va + 8 * (variant + 1), SIZE_8, 0, 0, "upgrading");
    core.push(store);
    wait_committed(store, 2000, "dr5 upgrade");
    while (!upgrade_seen && waited++ < 300) begin
      if (vif.l2_req_valid && vif.l2_req.op == REQ_UPGRADE && line_of(vif.l2_req.addr) == va_line(line_va)) upgrade_seen = 1'b1;
      tick();
    end
    if (!upgrade_seen) begin
      home.hold_requests = 1'b0;
      tb_fail($sformatf("dr5 upgrade %0d: no Upgrade for %h offered on REQ within 300 cycles of the store commit", variant, line_va));
      return;
    end
    // Misses to the same set allocate while the S way is reserved
    if (variant == 1) begin
      for (int slot = 1; slot <= int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, line_va + 64'(slot) * 64'h1000, SIZE_8, 0, 0, "same set"));
      tick(30);
    end
    other = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(line_va), 1);
    waited = 0;
    while (!other.done && waited++ < 500) tick();
    if (!other.done) tb_fail($sformatf("dr5 upgrade %0d: SnpInvalidate of %h not answered within 500 cycles while the Upgrade waits", variant, line_va));
    home.hold_requests = 1'b0;
    core.push(core.new_op(0, line_va + 8 * (variant + 1), SIZE_8, 0, 0, "after upgrade"));
    core.push(core.new_op(0, line_va + 56, SIZE_8, 0, 0, "after upgrade"));
    wait_settled(3000, "dr5 upgrade");
    tb_info($sformatf("dr5 upgrade %0d: requests%s, grants %0d", variant, op_list(state), state.grant_ops.size()));
    if (state.request_ops.size() != 2 || state.request_ops[1] != REQ_UPGRADE || state.grant_ops.size() != 2 || state.grant_ops[1] != GRANT_DATA) begin
      tb_fail($sformatf("dr5 upgrade %0d: expected ReadShared and Upgrade answered with GrantData for %h, seen requests%s and %0d grants (last %s)",
                        variant, line_va, op_list(state), state.grant_ops.size(),
                        state.grant_ops.size() != 0 ? state.grant_ops[$].name() : "none"));
    end
  endtask

  // ---------------------------------------------------------------------------
  // DR-7: dirty victims with the WBB full and a snoop to a victim line
  // ---------------------------------------------------------------------------
  task test_dr7();
    logic [XLEN-1:0] base = 64'h8050_0000;
    logic [XLEN-1:0] dirty[$];
    logic [XLEN-1:0] fresh[$];
    int unsigned     data_answers;
    int unsigned     taken_victims;
    setup_bare();
    cfg.issue_rate     = 1000;
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 10;
    tick(12);
    for (int set = 8; set < 12; set++) begin
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        dirty.push_back(set_address(base, set, slot));
        core.push(core.new_op(1, set_address(base, set, slot) + 8 * (slot % 8), SIZE_8, 0, 0, "dirty"));
      end
    end
    wait_settled(6000, "dr7 warm-up");
    data_answers  = home.snoop_data_answers;
    taken_victims = home.snooped_victims;
    for (int round = 0; round < 3 && !failed; round++) begin
      // RSP mostly refused and WbAck late, so WriteBacks pile up in the WBB
      cfg.rsp_stall      = 900;
      cfg.l2_latency_min = 150;
      cfg.l2_latency_max = 150;
      for (int set = 8; set < 12; set++) begin
        for (int slot = 0; slot < 2; slot++) begin
          logic [XLEN-1:0] address = set_address(base, set, 8 + 2 * round + slot);
          fresh.push_back(address);
          core.push(core.new_op(0, address + 16, SIZE_8, 0, 0, "miss"));
        end
      end
      tick(20 + 10 * round);
      foreach (dirty[i]) begin
        void'(home.add_virtual(i % 2 == 0 ? TXN_VIRTUAL_READ : TXN_VIRTUAL_WRITE, va_line(dirty[i]), 2));
      end
      tick(600);
      cfg.rsp_stall      = 0;
      cfg.l2_latency_min = 10;
      cfg.l2_latency_max = 10;
      wait_settled(6000, "dr7 round");
      // Make the set lines dirty again for the next round
      foreach (dirty[i]) core.push(core.new_op(1, dirty[i] + 8 * ((i + round + 1) % 8), SIZE_8, 0, 0, "dirty"));
      wait_settled(6000, "dr7 re-dirty");
    end
    foreach (dirty[i]) core.push(core.new_op(0, dirty[i] + 8 * (i % 8), SIZE_8));
    foreach (fresh[i]) core.push(core.new_op(0, fresh[i] + 16, SIZE_8));
    wait_settled(6000, "dr7 read back");
    tb_info($sformatf("dr7: %0d snoops answered with data, %0d victims taken by a snoop before their WriteBack, %0d writebacks",
                      home.snoop_data_answers - data_answers, home.snooped_victims - taken_victims, home.writebacks));
    if (home.snoop_data_answers == data_answers) tb_fail("dr7: no snoop of a dirty line was answered with data");
    if (home.snooped_victims == taken_victims) tb_fail("dr7: no snoop found a dirty victim before its WriteBack was sent");
  endtask

  // ---------------------------------------------------------------------------
  // DR-10: back-to-back installs into one set keep the other tags
  // ---------------------------------------------------------------------------
  task test_dr10();
    logic [XLEN-1:0] base = 64'h8060_0000;
    logic [XLEN-1:0] all_lines[$];
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 12;
    cfg.l2_latency_max = 12;
    tick(12);
    foreach (install_sets[k]) begin
      int unsigned set = install_sets[k];
      int unsigned request_base[$];
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        all_lines.push_back(set_address(base, set, slot));
        core.push(core.new_op(0, set_address(base, set, slot) + 8 * (slot % 8), SIZE_8, 0, 0, "install"));
      end
      wait_settled(3000, "dr10 installs");
      // Every way now holds one of these lines, so reading them all hits
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) request_base.push_back(home.line_state(va_line(set_address(base, set, slot))).request_count);
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        core.push(core.new_op(1, set_address(base, set, slot) + 32, SIZE_4, 0, 0, "hit"));
        core.push(core.new_op(0, set_address(base, set, slot) + 56, SIZE_8, 0, 0, "hit"));
      end
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, set_address(base, set, slot) + 32, SIZE_8, 0, 0, "hit"));
      wait_settled(3000, "dr10 read back");
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        tnl_l2_line state = home.line_state(va_line(set_address(base, set, slot)));
        bit         upgrade_only = (state.request_count == request_base[slot] + 1 && state.request_ops[$] == REQ_UPGRADE);
        if (state.request_count != request_base[slot] && !upgrade_only) begin
          tb_fail($sformatf("dr10 set %0d: line %h was fetched again after back-to-back installs (requests%s), its tag was lost",
                            set, set_address(base, set, slot), op_list(state)));
        end
      end
      // Replace the whole set twice with installs back to back, then read everything
      for (int slot = int'(DEF_DCACHE_WAYS); slot < 3 * int'(DEF_DCACHE_WAYS); slot++) begin
        all_lines.push_back(set_address(base, set, slot));
        core.push(core.new_op(slot % 3 == 0, set_address(base, set, slot) + 8, SIZE_8, 0, 0, "install"));
      end
      wait_settled(4000, "dr10 replace");
      for (int slot = 0; slot < 3 * int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, set_address(base, set, slot) + 8, SIZE_8, 0, 0, "read"));
      wait_settled(4000, "dr10 read all");
    end
    if (!failed) snoop_back_and_reload(all_lines, "dr10 reload");
  endtask

  int unsigned install_sets[$] = '{0, 37, 63};

  // ---------------------------------------------------------------------------
  // Store to a D-clear page behind older uncommitted ops, never flushed
  // ---------------------------------------------------------------------------
  task test_dreissue();
    logic [XLEN-1:0] warm_page = 64'h0000_0000_4013_0000;
    setup_sv39();
    xlate.map_page(0, warm_page, new_frame(), 1, 1, 0, 1, 0);
    xlate_dirty = 1'b1;
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = 40;
    cfg.issue_rate     = 1000;
    tick(12);
    core.push(core.new_op(0, warm_page + 64'h200, SIZE_8, 0, 0, "DTLB warm-up"));
    wait_settled(3000, "dreissue warm-up");
    for (int variant = 0; variant < 2 && !failed; variant++) begin
      logic [XLEN-1:0]    page = (variant == 0) ? VA_SPECIAL + 64'h8000 : warm_page;
      logic [VPN_BITS-1:0] vpn = page[38:12];
      tnl_op              older_load = core.new_op(0, data_pages[1] + 64'h240 + 64'(variant) * 64'h40, SIZE_8, 0, 0, "older");
      tnl_op              older_store = core.new_op(1, data_pages[2] + 64'h100, SIZE_8, 0, 0, "older");
      tnl_op              store = core.new_op(1, page + 64'h80 + 64'(variant) * 8, SIZE_8, 0, 0, "D clear");
      tnl_op              check = core.new_op(0, page + 64'h80 + 64'(variant) * 8, SIZE_8, 0, 0, "read back");
      tb_pte_t            pte;
      int                 level;
      older_load.hold_load = 1'b1;
      check.load_delay     = 12;
      core.push(older_load);
      core.push(older_store);
      core.push(store);
      core.push(check);
      tick(150);
      if (!store.sta_issued) tb_fail($sformatf("dreissue %0d: %s address not issued within 150 cycles", variant, store.describe()));
      if (store.completed) tb_fail($sformatf("dreissue %0d: %s completed while %s was older and uncommitted", variant, store.describe(), older_load.describe()));
      if (walker.store_walks.exists(vpn)) tb_fail($sformatf("dreissue %0d: store-type walk for VPN %h before the store was the oldest", variant, vpn));
      void'(xlate.find_leaf(vpn, pte, level));
      if (pte.d) tb_fail($sformatf("dreissue %0d: D set for VPN %h while the store was speculative", variant, vpn));
      older_load.hold_load = 1'b0;
      wait_op(store, 3000, "dreissue", 0);
      wait_settled(3000, "dreissue");
      void'(xlate.find_leaf(vpn, pte, level));
      tb_info($sformatf("dreissue %0d: older load committed cycle %0d, store completed cycle %0d exc %0d, D %0d, %0d store-type walks",
                        variant, older_load.commit_cycle, store.complete_cycle, store.exc, pte.d,
                        walker.store_walks.exists(vpn) ? walker.store_walks[vpn] : 0));
      if (store.exc) tb_fail($sformatf("dreissue %0d: %s completed with cause %0d", variant, store.describe(), store.cause));
      if (!store.committed) tb_fail($sformatf("dreissue %0d: %s did not commit", variant, store.describe()));
      if (store.complete_cycle <= older_load.commit_cycle) begin
        tb_fail($sformatf("dreissue %0d: %s completed in cycle %0d, before the older load committed in cycle %0d",
                          variant, store.describe(), store.complete_cycle, older_load.commit_cycle));
      end
      if (!pte.d || !walker.store_walks.exists(vpn)) tb_fail($sformatf("dreissue %0d: after the store committed D is %0d with %0d store-type walks",
                                                                      variant, pte.d, walker.store_walks.exists(vpn) ? walker.store_walks[vpn] : 0));
      if (!check.committed) tb_fail($sformatf("dreissue %0d: %s did not commit", variant, check.describe()));
    end
  endtask

  // ===========================================================================
  // Throughput kernels
  // ===========================================================================
  task stream_kernel(logic [XLEN-1:0] a, logic [XLEN-1:0] b, logic [XLEN-1:0] c, int unsigned words,
                     int unsigned iterations, output longint start_cycle, output longint end_cycle,
                     output int unsigned loads, output int unsigned stores, output int unsigned fills);
    int unsigned pushed = 0;
    int unsigned total = 3 * iterations;
    int unsigned first_mark = total / 4;
    int unsigned last_mark = 3 * total / 4;
    int unsigned loads_at_start;
    int unsigned stores_at_start;
    int unsigned fills_at_start;
    int unsigned committed_base = core.committed_loads + core.committed_stores;
    start_cycle = -1;
    end_cycle   = -1;
    while (end_cycle < 0 && !failed) begin
      while (core.fetch_queue.size() < 64 && pushed < iterations) begin
        int unsigned word = pushed % words;
        core.push(core.new_op(0, a + 8 * word, SIZE_8));
        core.push(core.new_op(0, b + 8 * word, SIZE_8));
        core.push(core.new_op(1, c + 8 * word, SIZE_8));
        pushed++;
      end
      tick();
      if (start_cycle < 0 && core.committed_loads + core.committed_stores - committed_base >= first_mark) begin
        start_cycle     = cycle;
        loads_at_start  = core.committed_loads;
        stores_at_start = core.committed_stores;
        fills_at_start  = home.fills;
      end
      if (core.committed_loads + core.committed_stores - committed_base >= last_mark) begin
        end_cycle = cycle;
        loads     = core.committed_loads - loads_at_start;
        stores    = core.committed_stores - stores_at_start;
        fills     = home.fills - fills_at_start;
      end
      if (cycle > cfg.max_cycles) break;
    end
    wait_idle(cfg.hang_cycles, "stream kernel");
  endtask

  task test_tput_hit();
    logic [XLEN-1:0] a = 64'h8010_0000;
    logic [XLEN-1:0] b = 64'h8011_0000;
    logic [XLEN-1:0] c = 64'h8012_0000;
    longint          start_cycle;
    longint          end_cycle;
    int unsigned     loads;
    int unsigned     stores;
    int unsigned     fills;
    real             load_rate;
    real             store_rate;
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = 40;
    tick(12);
    for (int word = 0; word < 512; word += 8) begin
      core.push(core.new_op(0, a + 8 * word, SIZE_8));
      core.push(core.new_op(0, b + 8 * word, SIZE_8));
      core.push(core.new_op(1, c + 8 * word, SIZE_8));
    end
    wait_idle(cfg.hang_cycles, "warm-up");
    tick(200);
    stream_kernel(a, b, c, 512, 3000, start_cycle, end_cycle, loads, stores, fills);
    if (end_cycle <= start_cycle) begin
      tb_fail("L1-resident stream: the kernel did not run to its measurement window");
      return;
    end
    load_rate  = real'(loads) / real'(end_cycle - start_cycle);
    store_rate = real'(stores) / real'(end_cycle - start_cycle);
    $display("MEASURE tput_hit loads %0.3f + stores %0.3f per cycle over %0d cycles (target 1.90 + 0.95)",
             load_rate, store_rate, end_cycle - start_cycle);
    if (load_rate < 1.9 || store_rate < 0.95) $display("TARGET MISSED tput_hit loads %0.3f + stores %0.3f per cycle, target 1.90 + 0.95", load_rate, store_rate);
  endtask

  // Dense kernel: 8-byte accesses to every word, no target of its own. Its
  // bound is set by LQ and SQ occupancy over the L2 latency.
  task test_tput_dense();
    logic [XLEN-1:0] a = 64'h8100_0000;
    logic [XLEN-1:0] b = 64'h8200_0000;
    logic [XLEN-1:0] c = 64'h8300_0000;
    longint          start_cycle;
    longint          end_cycle;
    int unsigned     loads;
    int unsigned     stores;
    int unsigned     fills;
    real             fill_rate;
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = 40;
    tick(12);
    stream_kernel(a, b, c, 4096, 4096, start_cycle, end_cycle, loads, stores, fills);
    if (end_cycle <= start_cycle) begin
      tb_fail("dense kernel: the kernel did not run to its measurement window");
      return;
    end
    fill_rate = real'(fills) / real'(end_cycle - start_cycle);
    $display("MEASURE tput_dense line fills %0.3f per cycle over %0d cycles (no target; 8-byte accesses to every word)",
             fill_rate, end_cycle - start_cycle);
  endtask

  // Streaming miss kernel: two load streams and one store stream in program
  // order, the three bases in one set, and the k-th access of each stream on
  // line k of its base. The spread kernel moves each access to the next word
  // of its line, and the fixed kernel keeps every access at word 0, so every
  // load reads the same bank half.
  task test_tput_miss(string label, bit spread);
    localparam int unsigned WARMUP_CYCLES = 4000;
    localparam int unsigned WINDOW        = 20000;
    logic [XLEN-1:0] a = 64'h8100_0000;
    logic [XLEN-1:0] b = 64'h8200_0000;
    logic [XLEN-1:0] c = 64'h8300_0000;
    int unsigned     pushed = 0;
    longint          start_cycle;
    bit              measuring = 1'b0;
    int unsigned     fills_at_start;
    int unsigned     writebacks_at_start;
    int unsigned     fills;
    real             fill_rate;
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = 40;
    tick(12);
    start_cycle = cycle + WARMUP_CYCLES;
    while (!failed && cycle < start_cycle + WINDOW) begin
      while (core.fetch_queue.size() < 64) begin
        logic [XLEN-1:0] offset = 64 * pushed + (spread ? 8 * (pushed % 8) : 0);
        core.push(core.new_op(0, a + offset, SIZE_8));
        core.push(core.new_op(0, b + offset, SIZE_8));
        core.push(core.new_op(1, c + offset, SIZE_8));
        pushed++;
      end
      tick();
      if (!measuring && cycle >= start_cycle) begin
        measuring           = 1'b1;
        fills_at_start      = home.fills;
        writebacks_at_start = home.writebacks;
        home.clear_reuse_stats();
      end
      if (cycle > cfg.max_cycles) break;
    end
    fills = home.fills - fills_at_start;
    core.fetch_queue.delete();
    wait_idle(cfg.hang_cycles, "streaming miss kernel");
    if (!measuring || cycle < start_cycle + WINDOW) begin
      tb_fail($sformatf("%s: the kernel did not run to the end of its measurement window", label));
      return;
    end
    fill_rate = real'(fills) / real'(WINDOW);
    $display("MEASURE %s line fills %0.3f per cycle over %0d cycles after %0d cycles of warm-up, %0d dirty victims (target 0.30)",
             label, fill_rate, WINDOW, WARMUP_CYCLES, home.writebacks - writebacks_at_start);
    $display("MEASURE %s MSHR reuse: %s", label, home.reuse_stats());
    $display("MEASURE %s MSHR reuse split: %s", label, home.reuse_split());
    if (fill_rate < 0.3) tb_fail($sformatf("%s: %0.3f line fills per cycle, below the target of 0.30", label, fill_rate));
  endtask

endclass
