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
    home      = new(vif, cfg, ref_model);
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
      home.in_reset    = 1'b1;
      walker.in_reset  = 1'b1;
      reset_cycles_left--;
    end else if (in_reset) begin
      // First cycle out of reset: a snoop is offered at once
      in_reset        = 1'b0;
      vif.rst_ni      = 1'b1;
      core.in_reset   = 1'b0;
      home.in_reset   = 1'b0;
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
    $display("summary: L2 %0d requests, %0d fills, %0d grant errors, %0d snoops, %0d writebacks, %0d evicts, %0d other-hart writes, %0d walks, %0d loads checked",
             home.requests, home.fills, home.grant_errors, home.snoops, home.writebacks, home.evicts,
             home.virtual_writes, walker.walks, ref_model.loads_checked);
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
        bit pending = 0;
        foreach (ref_model.lines[key]) if (ref_model.lines[key].pending.size() != 0) pending = 1;
        if (!pending) break;
      end
      if (++rounds == 20) break;
    end
    if (!home.quiet()) tb_fail("L2 traffic still outstanding after the final sweep");
    error = ref_model.compare_memory(home.memory);
    if (error != "") tb_fail(error);
    error = home.final_check();
    if (error != "") tb_fail(error);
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

  task random_traffic(int unsigned ops, int unsigned remap_every, int unsigned reset_every);
    int unsigned generated = 0;
    while (generated < ops && !failed) begin
      while (core.fetch_queue.size() < 48 && generated < ops) begin
        core.push(random_op());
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
      "tput_miss":      test_tput_miss();
      default:          tb_fail($sformatf("unknown test '%s'", name));
    endcase
    if (!failed) finish_test();
    finish();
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
      if (state.core_state == DIR_I) tb_fail($sformatf("fill/flush offset %0d: line %h not held after its fill", offset, address));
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
      if (home.grant_errors != 0 && home.bus_errors_expected[longint'(line)] == 0) break;
      tick();
    end
    if (home.grant_errors == 0) tb_fail("store error: no ownership request was made for the committed store within 2000 cycles");
    else if (home.bus_errors_expected[longint'(line)] != 0) tb_fail($sformatf("store error: no bus_error_o for line %h within 2000 cycles of the refused grant", address));
    core.push(core.new_op(0, address, SIZE_8, 0, 0, "after error"));
    core.push(core.new_op(1, address + 8, SIZE_8));
    core.push(core.new_op(0, address, SIZE_8));
    core.push(core.new_op(0, address + 8, SIZE_8));
    wait_idle(3000, "store error, later accesses");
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

  task test_tput_miss();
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
      tb_fail("streaming miss kernel: the kernel did not run to its measurement window");
      return;
    end
    fill_rate = real'(fills) / real'(end_cycle - start_cycle);
    $display("MEASURE tput_miss line fills %0.3f per cycle over %0d cycles (target 0.30)", fill_rate, end_cycle - start_cycle);
    if (fill_rate < 0.3) $display("TARGET MISSED tput_miss line fills %0.3f per cycle, target 0.30", fill_rate);
  endtask

endclass
