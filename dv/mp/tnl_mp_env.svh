// =============================================================================
// tnl_mp_env.svh : four-hart environment, random runs and litmus runs
// =============================================================================

// One hart's part of a round of crossed held grants
class tnl_cross_plan;
  int unsigned        hart;
  int unsigned        partner;
  string              role;
  string              names[4];
  logic [PA_BITS-1:0] head;
  logic [PA_BITS-1:0] kept[$];
  logic [PA_BITS-1:0] own_load;
  logic [PA_BITS-1:0] cross_loads[$];
  tnl_mp_op           loads[$];

  // Steps
  longint             round_start;
  longint             start;
  int unsigned        jitter;
  int unsigned        stage;
  longint             wake;
  longint             deadline;

  // Both harts of the pair granted lines that the other's requests wait for
  longint             crossed_cycles;
  longint             first_crossed = -1;
endclass

class tnl_mp_env;

  virtual tnl_tb_if vif[MP_HARTS];
  tnl_tb_cfg        cfg;
  tnl_xlate_model   xlate;
  tnl_mp_ref_model  ref_model;
  tnl_l2_home       home;
  tnl_rvwmo_checker rvwmo;
  tnl_mp_hart       hart[MP_HARTS];

  int unsigned      reset_cycles_left = 6;
  bit               in_reset = 1'b1;
  longint           start_cycle[MP_HARTS];

  // Line images leaving each hart
  bit               rsp_middle[MP_HARTS];
  l2_rsp_t          rsp_first[MP_HARTS];
  int unsigned      images_seen;
  int unsigned      atomic_writes_inferred;

  // Refused grants of the random runs, in per mille of the grants
  int unsigned      refusal_rate = 5;
  bit               every_refusal;
  int unsigned      bus_error_pulses;
  int unsigned      atomic_pulses;

  // Stores that start a burst to one line, in per mille of the stores
  int unsigned      burst_rate;
  int unsigned      bursts;

  // Refused uncached writes, in per mille of the WriteNoSnoops
  int unsigned      io_refusal_rate;
  int unsigned      io_pulses;

  // Address pools
  logic [PA_BITS-1:0] hot_lines[$];
  logic [PA_BITS-1:0] conflict_lines[$];
  logic [PA_BITS-1:0] private_lines[MP_HARTS][$];
  bit                 used_lines[longint unsigned];

  localparam logic [PA_BITS-1:0] PA_RANDOM  = 44'h0_8000_0000;
  localparam logic [PA_BITS-1:0] PA_LITMUS  = 44'h0_8400_0000;
  localparam logic [PA_BITS-1:0] PA_PRIVATE = 44'h0_8800_0000;
  localparam logic [PA_BITS-1:0] PA_IO      = 44'h0_1000_0000;

  bit               io_ops;
  bit               checked;

  // Litmus file and instances run side by side
  localparam string LITMUS_DIR = "dv/tests/cases/litmus";
  string            litmus_path;
  int unsigned      litmus_instances = 4;

  // Litmus placement choices
  string              warm_choice   = "mixed";
  string              start_choice  = "mixed";
  int unsigned        hold_rate     = 400;
  int unsigned        prestore_rate = 300;
  longint             hold_until[MP_HARTS];
  int unsigned        warm_hart[$];
  int unsigned        warm_group[$];
  logic [PA_BITS-1:0] warm_address[$];
  bit                 warm_store[$];

  // Two more lines than the ways of the default build
  localparam int unsigned EVICT_LINES = 10;

  // Crossed held grants
  localparam logic [PA_BITS-1:0] PA_CROSS = 44'h0_8c00_0000;
  localparam int unsigned        CROSS_STEP_LIMIT  = 2000;
  localparam int unsigned        CROSS_ROUND_LIMIT = 12000;
  bit                            cross_order  = 1'b1;
  int unsigned                   cross_spread = 8;
  int unsigned                   cross_jitter = 8;

  function new(virtual tnl_tb_if vif[MP_HARTS], tnl_tb_cfg cfg);
    this.vif  = vif;
    this.cfg  = cfg;
    xlate     = new(cfg.pmp_entries, cfg.pma_regions);
    ref_model = new();
    rvwmo   = new(MP_HARTS);
    home      = new(cfg, ref_model, MP_HARTS);
    for (int h = 0; h < MP_HARTS; h++) begin
      home.connect(h, vif[h]);
      hart[h] = new(vif[h], h, cfg, rvwmo);
      hart[h].ref_model  = ref_model;
      ref_model.hart[h] = hart[h];
    end
    xlate.default_map();
    xlate.set_bare_machine();
  endfunction

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  task main_loop();
    forever begin
      @(posedge vif[0].clk_i);
      cycle++;
      #1;
      reset_control();
      for (int h = 0; h < MP_HARTS; h++) begin
        if (hart[h].hold_dispatch && start_cycle[h] >= 0 && cycle >= start_cycle[h]) begin
          hart[h].hold_dispatch = 1'b0;
          start_cycle[h]        = -1;
        end
        home.port[h].hold_requests = (cycle < hold_until[h]);
        hart[h].drive();
      end

      home.drive();
      #7;
      observe_lines();

      // The SQ backlog of this cycle decides which stores a bus error drops
      for (int h = 0; h < MP_HARTS; h++) if (!hart[h].in_reset) hart[h].note_store_backlog();
      sample_bus_errors();
      home.sample();
      report_drops();
      for (int h = 0; h < MP_HARTS; h++) begin
        hart[h].sample();
        register_writes(hart[h]);
        if (!in_reset && vif[h].walk_req_valid) tb_fail($sformatf("hart %0d asked for a walk in Bare mode", h));
      end
      watchdog();
      if (failed) finish();
    end
  endtask

  function void reset_control();
    if (reset_cycles_left != 0) begin
      for (int h = 0; h < MP_HARTS; h++) begin
        vif[h].rst_ni       = 1'b0;
        hart[h].in_reset    = 1'b1;
        home.set_reset(h, 1'b1);
      end
      reset_cycles_left--;
    end else if (in_reset) begin
      in_reset = 1'b0;
      for (int h = 0; h < MP_HARTS; h++) begin
        vif[h].rst_ni    = 1'b1;
        hart[h].in_reset = 1'b0;
        home.set_reset(h, 1'b0);
        hart[h].reset();
        vif[h].satp = xlate.satp;
        vif[h].priv = xlate.priv;
        vif[h].mxr  = 1'b0;
        vif[h].sum  = 1'b0;
        for (int i = 0; i < 64; i++) begin
          vif[h].pmp_cfg[i]  = xlate.pmp_cfg[i];
          vif[h].pmp_addr[i] = xlate.pmp_addr[i];
        end
        for (int i = 0; i < 16; i++) vif[h].pma[i] = xlate.pma[i];
      end
    end
  endfunction

  function void watchdog();
    if (cycle > cfg.max_cycles) tb_fail($sformatf("watchdog: %0d cycles", cycle));
    for (int h = 0; h < MP_HARTS; h++) begin
      if (!in_reset && !hart[h].idle() && cycle - hart[h].last_progress > cfg.hang_cycles) begin
        if (hart[h].rob.size() != 0) begin
          tb_fail($sformatf("hang: hart %0d committed nothing for %0d cycles, head %s (issued %0d, completed %0d)",
                            h, cfg.hang_cycles, hart[h].rob[0].describe(), hart[h].rob[0].load_issued, hart[h].rob[0].completed));
        end else begin
          tb_fail($sformatf("hang: hart %0d dispatched nothing for %0d cycles, next %s, LQ free %0d, SQ free %0d",
                            h, cfg.hang_cycles, hart[h].fetch_queue[0].describe(), vif[h].lq_free, vif[h].sq_free));
        end
        break;
      end
    end
  endfunction

  // ===========================================================================
  // Refused grants
  // ===========================================================================
  // Every refused ownership grant pulses bus_error_o once with its line
  // address, and every refused WriteNoSnoop once with its own address, which
  // the home counts and matches. The reference model decides which stores a
  // pulse drops, here or later when a store in doubt is settled, and each
  // leaves the coherence order of the checker.
  function void sample_bus_errors();
    for (int h = 0; h < MP_HARTS; h++) begin
      bit uncached = 1'b0;
      if (in_reset || !vif[h].bus_error.valid) continue;
      foreach (home.port[h].io_errors_expected[i]) if (home.port[h].io_errors_expected[i] == vif[h].bus_error.addr) uncached = 1'b1;
      bus_error_pulses++;
      if (uncached) io_pulses++;
      else if (vif[h].bus_error.addr[5:0] == 0 && ref_model.atomic_pulse_due(line_of(vif[h].bus_error.addr), h)) atomic_pulses++;
    end
  endfunction

  function void report_drops();
    for (int h = 0; h < MP_HARTS; h++) begin
      while (ref_model.drop_report[h].size() != 0) begin
        tnl_store_piece gone = ref_model.drop_report[h].pop_front();
        if (!hart[h].store_events.exists(gone.serial)) begin
          tb_fail($sformatf("hart %0d: a bus error drops a store #%0d that committed no event", h, gone.serial));
          return;
        end
        rvwmo.drop_store(hart[h].store_events[gone.serial], gone.drop_cycle);
      end
    end
  endfunction

  function void report_refusals();
    int unsigned ownership = ref_model.random_refusals + ref_model.atomic_refusals;
    int unsigned load_faults = 0;
    int unsigned atomic_faults[int];
    string       causes = "";
    foreach (hart[h]) begin
      load_faults += hart[h].load_faults;
      foreach (hart[h].atomic_faults[cause]) begin
        if (!atomic_faults.exists(cause)) atomic_faults[cause] = 0;
        atomic_faults[cause] += hart[h].atomic_faults[cause];
      end
    end
    foreach (atomic_faults[cause]) causes = {causes, $sformatf(", %0d with cause %0d", atomic_faults[cause], cause)};
    $display("MEASURE grant errors: %0d refused grants at %0d per mille (%0d ReadShared, %0d store-buffer ownership, %0d AMO or LR ownership), %0d stores dropped, %0d load bytes read from dropped stores, %0d bus error pulses (%0d for atomics), %0d load access faults, atomic faults%s",
             home.grant_errors, refusal_rate, home.grant_errors - ownership, ref_model.random_refusals, ref_model.atomic_refusals,
             rvwmo.dropped_stores, rvwmo.dropped_reads, bus_error_pulses, atomic_pulses, load_faults,
             (causes == "") ? " none" : causes.substr(1, causes.len() - 1));
    $display("MEASURE refusal doubts: %0d pulses left stores in doubt, %0d doubts settled, %0d store bursts", ref_model.doubts_made,
             ref_model.doubts_settled, bursts);
    if (io_refusal_rate != 0) begin
      $display("MEASURE uncached write errors: %0d of %0d WriteNoSnoops refused at %0d per mille, %0d bus error pulses for them",
               home.device.writes_refused, home.device.writes, io_refusal_rate, io_pulses);
      if (home.device.writes_refused == 0) tb_fail($sformatf("uncached write errors: no WriteNoSnoop was refused at %0d per mille", io_refusal_rate));
    end
    if (refusal_rate != 0 && home.grant_errors == 0) tb_fail($sformatf("grant errors: no grant was refused at %0d per mille", refusal_rate));
    if (every_refusal && (home.grant_errors == ownership || ref_model.random_refusals == 0 || ref_model.atomic_refusals == 0 ||
                          rvwmo.dropped_stores == 0)) begin
      tb_fail("grant errors: a kind of refusal was not reached (ReadShared, store-buffer ownership with a dropped store, AMO or LR ownership)");
    end
  endfunction

  // ===========================================================================
  // Line images and the shared reference model of the home
  // ===========================================================================
  // Data leaving a hart goes to the checker. The home's own check wants every
  // write in its pending list first, but an AMO or SC writes memory some
  // cycles before it completes, so its bytes are taken from the image.
  function void observe_lines();
    for (int h = 0; h < MP_HARTS; h++) begin
      l2_rsp_t flit = vif[h].l2_rsp;
      if (in_reset || !vif[h].l2_rsp_valid || !vif[h].l2_rsp_ready) continue;
      if (!rsp_middle[h]) begin
        if (flit.op == RSP_WRITEBACK || (flit.op == RSP_SNOOP && flit.has_data)) begin
          rsp_middle[h] = 1'b1;
          rsp_first[h]  = flit;
        end
        continue;
      end
      rsp_middle[h] = 1'b0;
      line_image(h, rsp_first[h].line, {flit.data, rsp_first[h].data}, rsp_first[h].op == RSP_WRITEBACK ? "WriteBack" : "snoop data");
    end
  endfunction

  function void line_image(int unsigned h, logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, string source);
    string error;
    images_seen++;
    rvwmo.line_out(h, line, data, source);
    error = ref_model.resolve_line(line, data, source, h);
    if (error == "") return;
    foreach (hart[h].rob[i]) begin
      tnl_mp_op op = hart[h].rob[i];
      tnl_op    write;
      if (!(op.kind inside {UOP_AMO, UOP_SC}) || op.write_registered || line_of(op.addr[PA_BITS-1:0]) != line) continue;
      write = new();
      write.hart   = h;
      write.kind   = op.kind;
      write.serial = op.serial;
      write.bytes  = op.bytes();
      for (int b = 0; b < int'(op.bytes()); b++) begin
        write.byte_paddr[b]       = op.addr[PA_BITS-1:0] + PA_BITS'(b);
        write.store_data[8*b+:8]  = data[8*(op.addr[5:0]+b)+:8];
        op.inferred_data[8*b+:8]  = data[8*(op.addr[5:0]+b)+:8];
      end
      ref_model.commit_store(write);
      op.write_registered = 1'b1;
      op.write_inferred   = 1'b1;
      atomic_writes_inferred++;
      void'(ref_model.resolve_line(line, data, source, h));
      return;
    end
  endfunction

  function void register_writes(tnl_mp_hart source);
    while (source.new_writes.size() != 0) begin
      tnl_mp_op    op = source.new_writes.pop_front();
      logic [63:0] value = op.data;
      tnl_op       write;
      if (op.io) continue;
      if (op.kind == UOP_AMO) value = amo_apply(op.amo_op, op.bytes(), op.wb_data, op.data);
      if (op.write_inferred) begin
        for (int b = 0; b < int'(op.bytes()); b++) begin
          if (op.inferred_data[8*b+:8] != value[8*b+:8]) begin
            tb_fail($sformatf("hart %0d: %s left byte %0d as %h in memory, expected %h from old value %h and operand %h",
                              source.hart, op.describe(), b, op.inferred_data[8*b+:8], value[8*b+:8], op.wb_data, op.data));
            break;
          end
        end
        continue;
      end
      write = new();
      write.hart   = source.hart;
      write.kind   = op.kind;
      write.serial = op.serial;
      write.bytes  = op.bytes();
      for (int b = 0; b < int'(op.bytes()); b++) write.byte_paddr[b] = op.addr[PA_BITS-1:0] + PA_BITS'(b);
      write.store_data = value;
      ref_model.commit_store(write);
      op.write_registered = 1'b1;
    end
  endfunction

  // ===========================================================================
  // Waiting and the end of a run
  // ===========================================================================
  task tick(int unsigned cycles = 1);
    repeat (cycles) @(posedge vif[0].clk_i);
  endtask

  function bit all_idle();
    for (int h = 0; h < MP_HARTS; h++) if (!hart[h].idle()) return 1'b0;
    return 1'b1;
  endfunction

  task wait_idle(string what);
    longint started = cycle;
    while (!all_idle() && !failed) begin
      tick();
      if (cycle - started > 4 * cfg.hang_cycles) begin
        tb_fail($sformatf("%s: harts not idle after %0d cycles", what, cycle - started));
        return;
      end
    end
  endtask

  task drain_all();
    int rounds = 0;
    wait_idle("end of run");
    tick(200);
    forever begin
      void'(home.sweep());
      for (int waited = 0; !home.quiet() && waited < 4000; waited++) tick();
      tick(20);
      if (!home.core_holds_any() && home.quiet() && !ref_model.any_pending()) break;
      if (++rounds == 20) break;
    end
    if (!home.quiet()) tb_fail("L2 traffic still outstanding after the final sweep");
  endtask

  // Every committed I/O access reaches the device once, in program order, and
  // no other access of that hart does
  function void check_io();
    foreach (hart[h]) begin
      tnl_io_access seen[$];
      int unsigned  k = 0;
      foreach (home.device.log[i]) if (home.device.log[i].port == h) seen.push_back(home.device.log[i]);
      foreach (rvwmo.hart_events[h][e]) begin
        tnl_mp_event ev = rvwmo.hart_events[h][e];
        logic [63:0] value = '0;
        if (!ev.io) continue;
        if (k >= seen.size()) begin
          tb_fail($sformatf("I/O: %s committed, the device saw no access for it", ev.describe()));
          return;
        end
        for (int b = 0; b < int'(ev.bytes); b++) value[8*(ev.addr[2:0]+b)+:8] = ev.writes ? ev.wdata[b] : ev.rdata[b];
        if (seen[k].write != ev.writes || seen[k].addr != ev.addr || (1 << seen[k].size) != ev.bytes) begin
          tb_fail($sformatf("I/O: %s committed, the device saw %s in its place", ev.describe(), seen[k].describe()));
          return;
        end
        for (int b = 0; b < int'(ev.bytes); b++) begin
          if (seen[k].data[8*(ev.addr[2:0]+b)+:8] != value[8*(ev.addr[2:0]+b)+:8]) begin
            tb_fail($sformatf("I/O: %s differs in byte %0d from the device access %s", ev.describe(), b, seen[k].describe()));
            return;
          end
        end
        k++;
      end
      if (k != seen.size()) tb_fail($sformatf("I/O: hart %0d committed %0d I/O accesses, the device saw %0d, first extra %s", h, k, seen.size(), seen[k].describe()));
    end
  endfunction

  function void final_checks();
    logic [7:0] final_byte[longint unsigned];
    string      error;
    checked = 1'b1;
    error = ref_model.settle_final_doubts();
    if (error != "") tb_fail(error);
    report_drops();
    check_io();
    void'(rvwmo.check());
    foreach (rvwmo.co_list[key]) final_byte[key] = home.memory.read_byte(key[PA_BITS-1:0]);
    rvwmo.check_final(final_byte);
    if (rvwmo.violations != 0) tb_fail($sformatf("RVWMO checker: %s", rvwmo.first_violation));
    error = ref_model.compare_memory(home.memory);
    if (error != "") tb_fail(error);
    error = home.final_check();
    if (error != "") tb_fail(error);
  endfunction

  // A run stopped by an error is still given to the checker, which may name
  // the axiom behind it
  function void finish();
    if (failed && !checked && !(test_name inside {"rvwmo_selftest", "rvwmo_selftest_alias"}) && rvwmo.events.size() != 0) begin
      checked        = 1'b1;
      rvwmo.partial  = 1'b1;
      rvwmo.reported = 0;
      $display("rvwmo: run stopped in cycle %0d, checking the %0d events committed so far without the lost-store and final-memory rules",
               cycle, rvwmo.events.size());
      void'(rvwmo.check());
    end
    for (int h = 0; h < MP_HARTS; h++) begin
      $display("summary: hart %0d dispatched %0d, committed %0d, %0d flushes, %0d kills, %0d traps, %0d ordering and %0d load-load flush requests, SC %0d passed %0d failed",
               h, hart[h].dispatched, hart[h].committed_ops, hart[h].flushes, hart[h].kills, hart[h].traps, hart[h].order_requests,
               hart[h].load_load_requests, hart[h].sc_passed, hart[h].sc_failed);
    end
    $display("summary: cycles %0d, L2 %0d requests, %0d fills, %0d snoops, %0d writebacks, %0d evicts, %0d line images, %0d atomic writes seen before completion",
             cycle, home.requests, home.fills, home.snoops, home.writebacks, home.evicts, images_seen, atomic_writes_inferred);
    $display("%s", home.ack_delay_report());
    foreach (late_count[kind]) $display("summary: %0d cases of '%s'", late_count[kind], kind);
    if (failed) $display("TEST FAILED %s: %s", test_name, fail_reason);
    else if (late_failed) $display("TEST FAILED %s: %s", test_name, late_reason);
    else $display("TEST PASSED %s", test_name);
    $finish;
  endfunction

  // ===========================================================================
  // Stimulus settings
  // ===========================================================================
  function void set_traffic();
    cfg.dispatch_rate    = 700;
    cfg.issue_rate       = 600;
    cfg.commit_rate      = 700;
    cfg.flush_rate       = 6;
    cfg.kill_rate        = 1;
    cfg.l2_latency_min   = 3;
    cfg.l2_latency_max   = 60;
    cfg.req_stall        = 200;
    cfg.rsp_stall        = 200;
    cfg.gnt_gap          = 50;
    cfg.gnt_interleave   = 200;
    cfg.grant_error      = 0;
    cfg.ownership_error  = 0;
    cfg.virtual_rate     = 0;
    cfg.spurious_snoop   = 0;
  endfunction

  function logic [PA_BITS-1:0] new_line(logic [PA_BITS-1:0] base);
    logic [PA_BITS-1:0] line;
    do line = base + 44'(rand_below(4096)) * 44'h1000 + 44'(rand_below(64)) * 64;
    while (used_lines.exists(longint'(line)));
    used_lines[longint'(line)] = 1'b1;
    return line;
  endfunction

  // ===========================================================================
  // Random traffic on a few shared lines
  // ===========================================================================
  // Hot lines in random sets, more lines in one set than the largest build has
  // ways so that they are evicted, and a few private lines per hart.
  function void build_pools();
    logic [PA_BITS-1:0] conflict_set = new_line(PA_RANDOM);
    for (int i = 0; i < 6; i++) hot_lines.push_back(new_line(PA_RANDOM));
    conflict_lines.push_back(conflict_set);
    for (int i = 1; i < 20; i++) begin
      logic [PA_BITS-1:0] line = conflict_set + 44'(i) * 44'h4_1000;
      line[11:6] = conflict_set[11:6];
      conflict_lines.push_back(line);
    end
    for (int h = 0; h < MP_HARTS; h++) for (int i = 0; i < 4; i++) private_lines[h].push_back(new_line(PA_PRIVATE));
  endfunction

  function logic [PA_BITS-1:0] random_address(int unsigned h, mem_size_e size);
    logic [PA_BITS-1:0] line;
    int unsigned        pick = rand_below(100);
    if (pick < 60) line = hot_lines[rand_below(hot_lines.size())];
    else if (pick < 90) line = conflict_lines[rand_below(conflict_lines.size())];
    else line = private_lines[h][rand_below(private_lines[h].size())];
    return line + 44'(rand_below(64) & ~((1 << size) - 1));
  endfunction

  // A byte takes at most 250 stores, so that its values stay unique
  function bit room_for(logic [PA_BITS-1:0] addr, mem_size_e size);
    for (int b = 0; b < (1 << size); b++) if (rvwmo.fresh_writes(addr + PA_BITS'(b)) >= 250) return 1'b0;
    return 1'b1;
  endfunction

  function void random_ops(tnl_mp_hart target, bit atomics);
    int unsigned        pick = rand_below(100);
    mem_size_e          size = mem_size_e'(rand_below(4));
    logic [PA_BITS-1:0] addr;
    tnl_mp_op           op;
    if (!atomics) pick = pick % 84;
    if (io_ops && chance(50)) begin
      addr = PA_IO + 44'(rand_below(256) & ~((1 << size) - 1));
      op   = target.new_op(chance(500) ? UOP_LOAD : UOP_STORE, 64'(addr), size);
      op.data = rand64();
      target.push(op);
      return;
    end
    if (pick >= 84) size = chance(500) ? SIZE_4 : SIZE_8;
    addr = random_address(target.hart, size);
    if (pick < 46 || (pick < 84 && !room_for(addr, size))) begin
      target.push(target.new_op(UOP_LOAD, 64'(addr), size));
    end else if (pick < 84 && burst_rate != 0 && chance(burst_rate)) begin
      store_burst(target, addr);
    end else if (pick < 84) begin
      op = target.new_op(UOP_STORE, 64'(addr), size);
      target.fresh_data(op);
      target.push(op);
    end else if (pick < 91) begin
      if (!room_for(addr, size)) return;
      op = target.new_op(UOP_AMO, 64'(addr), size);
      op.amo_op = amo_op_e'(rand_below(9));
      op.aq     = chance(300);
      op.rl     = chance(300);
      target.fresh_data(op);
      if (op.amo_op != AMO_SWAP) op.data = rand64();
      target.push(op);
    end else if (pick < 95) begin
      if (!room_for(addr, size)) return;
      op = target.new_op(UOP_LR, 64'(addr), size);
      op.aq = chance(300);
      target.push(op);
      if (chance(500)) target.push(target.new_op(UOP_LOAD, 64'(random_address(target.hart, SIZE_8)), SIZE_8));
      op = target.new_op(UOP_SC, 64'(addr), size);
      op.rl = chance(300);
      target.fresh_data(op);
      target.push(op);
    end else begin
      logic [3:0] pred = 4'(rand_range(1, 3));
      logic [3:0] succ = 4'(rand_range(1, 3));
      target.push(target.new_fence(pred, succ, chance(100)));
    end
  endfunction

  // Stores to one line, split now and then by a FENCE whose predecessor set
  // holds no W, so that the line has several store-buffer entries at once
  function void store_burst(tnl_mp_hart target, logic [PA_BITS-1:0] addr);
    int unsigned count = rand_range(3, 8);
    bursts++;
    for (int i = 0; i < int'(count); i++) begin
      mem_size_e          size = mem_size_e'(rand_below(4));
      logic [PA_BITS-1:0] at = {addr[PA_BITS-1:6], 6'(rand_below(64) & ~((1 << size) - 1))};
      tnl_mp_op           op;
      if (i != 0 && chance(300)) target.push(target.new_fence(4'b0010, 4'(rand_range(1, 3)), 1'b0));
      if (!room_for(at, size)) continue;
      op = target.new_op(UOP_STORE, 64'(at), size);
      target.fresh_data(op);
      target.push(op);
    end
  endfunction

  task test_random(bit atomics);
    int unsigned generated[MP_HARTS];
    set_traffic();
    cfg.grant_error     = refusal_rate;
    cfg.ownership_error = refusal_rate;
    if (io_ops) home.device.write_error_rate = io_refusal_rate;
    build_pools();
    $display("mp: random run, %0d ops per hart, atomics %0d, grants refused at %0d per mille, uncached writes refused at %0d per mille, store bursts at %0d per mille",
             cfg.ops, atomics, refusal_rate, io_ops ? io_refusal_rate : 0, burst_rate);
    tick(10);
    forever begin
      bit more = 1'b0;
      for (int h = 0; h < MP_HARTS; h++) begin
        while (hart[h].fetch_queue.size() < 32 && generated[h] < cfg.ops) begin
          random_ops(hart[h], atomics);
          generated[h]++;
        end
        if (generated[h] < cfg.ops) more = 1'b1;
      end
      if (!more || failed) break;
      tick();
    end
  endtask

  // ===========================================================================
  // Litmus runs
  // ===========================================================================
  function logic [PA_BITS-1:0] new_line_in_set(logic [PA_BITS-1:0] base, logic [PA_BITS-1:0] neighbour);
    logic [PA_BITS-1:0] line;
    do line = base + 44'(rand_below(1024)) * 44'h1_0000 + {28'b0, neighbour[15:6], 6'b0};
    while (used_lines.exists(longint'(line)));
    used_lines[longint'(line)] = 1'b1;
    return line;
  endfunction

  // Each location is one word at the bottom of its own 8-byte slot, so the
  // upper half of the slot is free for warm-up stores
  function tnl_litmus_run place_litmus(tnl_litmus_test test);
    tnl_litmus_run run = new();
    foreach (test.location_name[l]) begin
      int unsigned        pick = rand_below(100);
      logic [PA_BITS-1:0] address;
      if (l != 0 && pick < 20) begin
        logic [PA_BITS-1:0] line = run.location[rand_below(l)] & ~44'h3f;
        bit                 taken;
        do begin
          address = line + 44'(8 * rand_below(8));
          taken   = 1'b0;
          foreach (run.location[k]) if (run.location[k] == address) taken = 1'b1;
        end while (taken);
      end else if (l != 0 && pick < 35) begin
        address = new_line_in_set(PA_LITMUS, run.location[rand_below(l)]) + 44'(8 * rand_below(8));
      end else begin
        address = new_line(PA_LITMUS) + 44'(8 * rand_below(8));
      end
      run.location.push_back(address);
    end
    warm_up(test, run);
    return run;
  endfunction

  function string warm_mode();
    int unsigned pick = rand_below(100);
    if (warm_choice != "mixed") return warm_choice;
    if (pick < 45) return "random";
    if (pick < 65) return "shared";
    if (pick < 80) return "owned";
    if (pick < 90) return "untouched";
    return "evicted";
  endfunction

  // In an ordered instance a hart holds the lines of the loads after its
  // first read in S, so that the first read misses and the later loads can
  // pass it. The order of a hart's warm-up groups is drawn before the ops are
  // made, because an op takes its program index when it is made.
  function void warm_up(tnl_litmus_test test, tnl_litmus_run run);
    int unsigned groups[MP_HARTS];
    bit          ordered = (warm_choice == "ordered") || (warm_choice == "mixed" && chance(250));
    bit          later_load[MP_HARTS][int unsigned];
    warm_hart.delete();
    warm_group.delete();
    warm_address.delete();
    warm_store.delete();

    // Locations that a hart loads after its first read of the test
    for (int h = 0; h < MP_HARTS; h++) begin
      bit first = 1'b1;
      foreach (test.steps[i]) begin
        if (test.steps[i].hart != h || !(test.steps[i].kind inside {UOP_LOAD, UOP_LR, UOP_AMO})) continue;
        if (!first && test.steps[i].kind == UOP_LOAD) later_load[h][test.steps[i].location] = 1'b1;
        first = 1'b0;
      end
    end

    foreach (run.location[l]) begin
      string       mode = ordered ? "ordered" : warm_mode();
      bit          writes[MP_HARTS];
      int unsigned writers[$];
      int unsigned owner;
      foreach (test.steps[i]) begin
        tnl_litmus_op step = test.steps[i];
        if (step.location == l && step.kind inside {UOP_STORE, UOP_AMO, UOP_SC} && !writes[step.hart]) begin
          writes[step.hart] = 1'b1;
          writers.push_back(step.hart);
        end
      end
      owner = (writers.size() != 0) ? writers[rand_below(writers.size())] : rand_below(MP_HARTS);
      run.setup = {run.setup, $sformatf(" %s:%s", test.location_name[l], mode)};
      if (mode inside {"owned", "evicted"}) run.setup = {run.setup, $sformatf("@%0d", owner)};

      for (int h = 0; h < MP_HARTS; h++) begin
        case (mode)
          "random": begin
            if (chance(500)) warm_op(h, groups[h]++, run.location[l], 1'b0);
            if (chance(150)) warm_op(h, groups[h]++, run.location[l] + 4, 1'b1);
            if (chance(100)) begin
              repeat (rand_range(1, 10)) warm_op(h, groups[h], new_line_in_set(PA_LITMUS, run.location[l]), 1'b0);
              groups[h]++;
            end
          end
          "shared": warm_op(h, groups[h]++, run.location[l], 1'b0);
          "ordered": if (later_load[h].exists(l)) warm_op(h, groups[h]++, run.location[l], 1'b0);
          "owned": if (h == int'(owner)) warm_op(h, groups[h]++, run.location[l] + 4, 1'b1);
          "evicted": begin
            if (h == int'(owner)) begin
              warm_op(h, groups[h], run.location[l] + 4, 1'b1);
              repeat (EVICT_LINES) warm_op(h, groups[h], new_line_in_set(PA_LITMUS, run.location[l]), 1'b0);
              groups[h]++;
            end
          end
          default: ;
        endcase
      end
    end

    for (int h = 0; h < MP_HARTS; h++) begin
      int unsigned order[$];
      for (int g = 0; g < int'(groups[h]); g++) order.insert(rand_below(order.size() + 1), g);
      foreach (order[i]) begin
        foreach (warm_address[j]) begin
          tnl_mp_op op;
          if (warm_hart[j] != h || warm_group[j] != order[i]) continue;
          op = hart[h].new_op(warm_store[j] ? UOP_STORE : UOP_LOAD, 64'(warm_address[j]), SIZE_4);
          if (warm_store[j]) hart[h].fresh_data(op);
          hart[h].push(op);
        end
      end
    end
  endfunction

  function void warm_op(int unsigned h, int unsigned group, logic [PA_BITS-1:0] address, bit store);
    warm_hart.push_back(h);
    warm_group.push_back(group);
    warm_address.push_back(address);
    warm_store.push_back(store);
  endfunction

  function logic [31:0] final_word(logic [PA_BITS-1:0] addr);
    logic [31:0] value;
    for (int b = 0; b < 4; b++) begin
      longint unsigned key = longint'(addr + PA_BITS'(b));
      value[8*b+:8] = rvwmo.value_at(key, rvwmo.co_size(key));
    end
    return value;
  endfunction

  function string litmus_value(tnl_litmus_run run, int unsigned location, logic [31:0] value);
    logic [31:0] initial_value;
    string       names[$];
    for (int b = 0; b < 4; b++) initial_value[8*b+:8] = init_byte(run.location[location] + PA_BITS'(b));
    if (value == initial_value) names.push_back("0");
    if (run.written.exists(location)) begin
      foreach (run.written[location][v]) if (run.written[location][v] == value) names.push_back($sformatf("%0d", v));
    end
    if (names.size() == 0) return $sformatf("?%h", value);
    if (names.size() == 1) return names[0];
    begin
      string text = "{";
      foreach (names[i]) text = {text, (i == 0) ? "" : ",", names[i]};
      return {text, "}"};
    end
  endfunction

  // Registers are read once the instance has committed, and the value each
  // write left is known only then, as an AMO writes a function of what it read
  function void collect_litmus(tnl_litmus_test test, tnl_litmus_run run, int unsigned position);
    logic [31:0] raw[int unsigned];
    foreach (test.steps[i]) begin
      tnl_litmus_op step = test.steps[i];
      int unsigned  slot = position * test.slots + step.slot;
      if (step.slot < 0) continue;
      if (!hart[step.hart].results.exists(slot)) begin
        tb_fail($sformatf("litmus %s: the op of line %0d left no result", test.name, step.source_line));
        return;
      end
      raw[i] = hart[step.hart].results[slot][31:0];
    end
    foreach (test.steps[i]) begin
      tnl_litmus_op step = test.steps[i];
      case (step.kind)
        UOP_STORE: run.written[step.location][step.value] = run.operand[i];
        UOP_AMO:   run.written[step.location][step.value] = amo_apply(step.amo_op, 4, 64'(raw[i]), 64'(run.operand[i]))[31:0];
        UOP_SC:    if (raw[i] == 0) run.written[step.location][step.value] = run.operand[i];
        default:   ;
      endcase
    end
    foreach (test.register_step[name]) begin
      int unsigned  i    = test.register_step[name];
      tnl_litmus_op step = test.steps[i];
      if (!(name inside {test.observed})) continue;
      if (step.kind == UOP_SC) run.value[name] = (raw[i] == 0) ? "0" : "1";
      else run.value[name] = litmus_value(run, step.location, raw[i]);
    end
  endfunction

  task test_litmus(string path, int unsigned iterations, int unsigned instances);
    tnl_litmus_test test = new(path);
    tnl_litmus_run  runs[$];
    int unsigned    done = 0;
    if (!test.load(MP_HARTS)) begin
      tb_fail(test.error);
      return;
    end
    test_name = {"litmus_", test.name};
    if (instances == 0) instances = 1;
    if (!(warm_choice inside {"mixed", "random", "shared", "owned", "untouched", "evicted", "ordered"}) ||
        !(start_choice inside {"mixed", "tight", "wide"})) begin
      tb_fail($sformatf("litmus: unknown placement +warm=%s +start=%s", warm_choice, start_choice));
      return;
    end
    set_traffic();
    cfg.flush_rate = 3;
    $display("mp: litmus %s from %s, %0d iterations, up to %0d instances at once, warm-up %s, start %s, hold %0d, prestore %0d",
             test.name, path, iterations, instances, warm_choice, start_choice, hold_rate, prestore_rate);
    tick(10);
    while (done < iterations && !failed) begin
      tnl_litmus_run batch[$];
      int unsigned   count   = (iterations - done < instances) ? iterations - done : instances;
      int unsigned   latency = rand_range(3, 60);
      bit            tight;
      longint        base;
      string         setup;
      cfg.l2_latency_min = latency;
      cfg.l2_latency_max = latency + rand_below(20);
      cfg.req_stall      = chance(500) ? 0 : 200;

      for (int k = 0; k < int'(count); k++) batch.push_back(place_litmus(test));
      wait_idle("litmus warm-up");

      // Each hart runs its part of every instance, interleaved at random, after
      // its own delay. Wide delays spread with the latency so that loads do not
      // always run ahead of the ownership requests of the stores, and tight
      // ones start every hart within four cycles. A held hart sends no request
      // for a while after its start, so its misses are served after the
      // requests of the others.
      tight = (start_choice == "tight") || (start_choice == "mixed" && chance(500));
      base  = cycle + 1 + rand_below(20);
      setup = $sformatf("latency %0d, %s start", latency, tight ? "tight" : "wide");
      for (int h = 0; h < MP_HARTS; h++) begin
        int unsigned next[$];
        int unsigned own[$];
        hart[h].hold_dispatch = 1'b1;
        start_cycle[h]        = tight ? base + rand_below(4) : cycle + 1 + rand_below(40 + 3 * latency);
        hold_until[h]         = chance(hold_rate) ? start_cycle[h] + rand_range(latency, 4 * latency + 20) : 0;
        if (hold_until[h] != 0) setup = {setup, $sformatf(", hart %0d held %0d", h, hold_until[h] - start_cycle[h])};
        hart[h].results.delete();
        foreach (test.steps[i]) if (test.steps[i].hart == h) own.push_back(i);
        for (int k = 0; k < int'(count); k++) next.push_back(0);

        // Stores to the free half of locations that the hart writes after its
        // first store, so that a later store of the test can merge into their
        // entries past an older store to another line
        if (chance(prestore_rate)) begin
          bit first = 1'b1;
          setup = {setup, $sformatf(", hart %0d prestores", h)};
          foreach (own[j]) begin
            tnl_litmus_op step = test.steps[own[j]];
            if (step.kind != UOP_STORE) continue;
            if (first) begin
              first = 1'b0;
              continue;
            end
            for (int k = 0; k < int'(count); k++) begin
              if (chance(500)) begin
                tnl_mp_op op = hart[h].new_op(UOP_STORE, 64'(batch[k].location[step.location] + 4), SIZE_4);
                hart[h].fresh_data(op);
                hart[h].push(op);
              end
            end
          end
        end
        repeat (own.size() * count) begin
          int unsigned  k;
          tnl_litmus_op step;
          tnl_mp_op     op;
          do k = rand_below(count);
          while (next[k] == own.size());
          step = test.steps[own[next[k]]];
          if (step.kind == UOP_FENCE) op = hart[h].new_fence(step.pred, step.succ, step.tso);
          else op = hart[h].new_op(step.kind, 64'(batch[k].location[step.location]), SIZE_4, $sformatf("it%0d", done + k));
          op.amo_op      = step.amo_op;
          op.aq          = step.aq;
          op.rl          = step.rl;
          op.result_slot = (step.slot < 0) ? -1 : int'(k * test.slots) + step.slot;
          if (step.kind inside {UOP_STORE, UOP_AMO, UOP_SC}) begin
            hart[h].fresh_data(op);
            batch[k].operand[own[next[k]]] = op.data[31:0];
          end
          hart[h].push(op);
          next[k]++;
        end
      end
      wait_idle("litmus iteration");
      if (failed) break;

      foreach (batch[k]) begin
        batch[k].setup = {setup, ";", batch[k].setup};
        collect_litmus(test, batch[k], k);
        runs.push_back(batch[k]);
      end
      done += count;
    end
    if (failed) return;

    // A hart can still be draining dozens of committed stores one line at a
    // time, which outlasts the sweep rounds of drain_all. Wait until the home
    // has seen no request for 400 cycles first.
    begin
      longint      started     = cycle;
      longint      last_change = cycle;
      int unsigned last_count  = home.requests;
      while (cycle - last_change < 400 && !failed) begin
        tick();
        if (home.requests != last_count) begin
          last_count  = home.requests;
          last_change = cycle;
        end
        if (cycle - started > cfg.hang_cycles) tb_fail($sformatf("litmus %s: L2 requests still arriving %0d cycles after the last instance", test.name, cfg.hang_cycles));
      end
    end
    if (failed) return;

    // Final values come from the coherence order once everything has drained
    drain_all();
    if (failed) return;
    final_checks();
    foreach (runs[i]) begin
      tnl_litmus_run run = runs[i];
      string         kind;
      bit            first;
      foreach (test.observed[o]) begin
        int unsigned l;
        if (!test.location_index.exists(test.observed[o])) continue;
        l = test.location_index[test.observed[o]];
        run.value[test.observed[o]] = litmus_value(run, l, final_word(run.location[l]));
      end
      kind = test.classify(run);
      first = !test.counts.exists(test.outcome_of(run));
      void'(test.record(run));
      if (first && kind != "allowed") begin
        string where = "";
        foreach (run.location[l]) where = {where, $sformatf(" %s=%h", test.location_name[l], run.location[l])};
        $display("mp: litmus %s %s outcome %s first in iteration %0d,%s (%s)", test.name, kind, run.outcome, i, where, run.setup);
      end
    end
    if (test.report() != 0) tb_fail($sformatf("litmus %s: a forbidden or unclassified outcome was observed", test.name));
  endtask

  // ===========================================================================
  // Shared counter: LR/SC retry loops or AMO adds from every hart
  // ===========================================================================
  // Each LR/SC increment waits for its LR to commit and then sends the SC with
  // the value read plus one, so flushes and kills are off in this run.
  task test_counter(bit use_lrsc, int unsigned increments);
    logic [PA_BITS-1:0] addr = new_line(PA_LITMUS);
    tnl_mp_op           lr[MP_HARTS];
    tnl_mp_op           sc[MP_HARTS];
    int unsigned        done[MP_HARTS];
    int unsigned        attempts[MP_HARTS];
    int unsigned        most_attempts = 0;
    int unsigned        sc_failures = 0;
    logic [63:0]        start_value;
    logic [63:0]        final_value;
    bit                 busy = 1'b1;
    set_traffic();
    cfg.flush_rate = 0;
    cfg.kill_rate  = 0;
    for (int b = 0; b < 8; b++) start_value[8*b+:8] = init_byte(addr + PA_BITS'(b));
    $display("mp: counter at %h, %0d increments per hart by %s", addr, increments, use_lrsc ? "LR/SC" : "amoadd.d");
    tick(10);
    if (!use_lrsc) begin
      for (int h = 0; h < MP_HARTS; h++) begin
        for (int k = 0; k < int'(increments); k++) begin
          tnl_mp_op op = hart[h].new_op(UOP_AMO, 64'(addr), SIZE_8);
          op.amo_op = AMO_ADD;
          op.data   = 64'd1;
          op.aq     = chance(300);
          op.rl     = chance(300);
          hart[h].push(op);
          if (chance(300)) hart[h].push(hart[h].new_op(UOP_LOAD, 64'(addr), SIZE_8));
        end
      end
      wait_idle("AMO counter");
    end else begin
      while (busy && !failed) begin
        busy = 1'b0;
        for (int h = 0; h < MP_HARTS; h++) begin
          if (done[h] == increments) continue;
          busy = 1'b1;
          if (lr[h] == null) begin
            lr[h] = hart[h].new_op(UOP_LR, 64'(addr), SIZE_8);
            hart[h].push(lr[h]);
          end else if (lr[h].committed && sc[h] == null) begin
            sc[h] = hart[h].new_op(UOP_SC, 64'(addr), SIZE_8);
            sc[h].data = lr[h].wb_data + 64'd1;
            hart[h].push(sc[h]);
          end else if (sc[h] != null && sc[h].committed) begin
            attempts[h]++;
            if (attempts[h] > most_attempts) most_attempts = attempts[h];
            if (sc[h].wb_data == 0) begin
              done[h]++;
              attempts[h] = 0;
            end else sc_failures++;
            if (attempts[h] > 100) tb_fail($sformatf("hart %0d: LR/SC increment failed 100 times in a row", h));
            lr[h] = null;
            sc[h] = null;
          end
        end
        tick();
      end
    end
    if (failed) return;
    drain_all();
    if (failed) return;
    final_checks();
    for (int b = 0; b < 8; b++) final_value[8*b+:8] = home.memory.read_byte(addr + PA_BITS'(b));
    $display("MEASURE counter %s: %0d increments by %0d harts, final %0d, %0d SC failures, at most %0d attempts for one increment",
             use_lrsc ? "lrsc" : "amo", increments * MP_HARTS, MP_HARTS, final_value - start_value, sc_failures, most_attempts);
    if (final_value != start_value + 64'(increments * MP_HARTS)) begin
      tb_fail($sformatf("counter ended at %h, expected %h plus %0d", final_value, start_value, increments * MP_HARTS));
    end
  endtask

  // ===========================================================================
  // AMO on a line held in M, snooped between its read and its write
  // ===========================================================================
  // Hart 0 owns the line long past its fill, so no post-fill hold covers the
  // AMO. Hart 1 stores to the same word, and the home keeps its SnpInvalidate
  // for hart 0 queued until a delay after the AMO issues. A first AMO with no
  // snoop gives the cycles from issue to nonint_o, and the delays step from 8
  // cycles before that point to 7 after it, so some snoop meets the line lock.
  task test_amo_owned_snoop(int unsigned iterations);
    logic [PA_BITS-1:0] addr = new_line(PA_LITMUS);
    int unsigned        covered = 0;
    int                 perform_delay;
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    cfg.issue_rate     = 1000;
    cfg.commit_rate    = 1000;
    $display("mp: AMO on an owned line at %h, %0d snoop delays", addr, iterations);
    tick(10);

    // Issue to nonint_o of an AMO on an owned line with no snoop
    begin
      tnl_mp_op own = hart[0].new_op(UOP_STORE, 64'(addr), SIZE_8, "own");
      tnl_mp_op amo = hart[0].new_op(UOP_AMO, 64'(addr), SIZE_8, "alone");
      hart[0].fresh_data(own);
      hart[0].push(own);
      wait_idle("amo_owned_snoop own");
      tick(60);
      amo.amo_op = AMO_ADD;
      amo.data   = 64'd1;
      hart[0].push(amo);
      wait_idle("amo_owned_snoop alone");
      if (amo.perform_cycle < 0 || amo.issue_cycle < 0) begin
        tb_fail("amo_owned_snoop: the AMO on the owned line never raised nonint_o");
        return;
      end
      perform_delay = int'(amo.perform_cycle - amo.issue_cycle);
      tb_info($sformatf("amo_owned_snoop: nonint_o rose %0d cycles after the AMO issued", perform_delay));
    end
    for (int i = 0; i < int'(iterations) && !failed; i++) begin
      tnl_mp_op own = hart[0].new_op(UOP_STORE, 64'(addr), SIZE_8, "own");
      tnl_mp_op other = hart[1].new_op(UOP_STORE, 64'(addr), SIZE_8, "other");
      tnl_mp_op amo = hart[0].new_op(UOP_AMO, 64'(addr), SIZE_8, "owned");
      longint   snooped = -1;
      longint   released;
      int       waited = 0;

      // Hart 0 takes the line in M and the fill hold runs out
      hart[0].fresh_data(own);
      hart[0].push(own);
      wait_idle("amo_owned_snoop own");
      tick(60);

      // Hart 1's ReadUnique reaches the home, its snoop of hart 0 is held
      home.port[0].hold_snoops = 1'b1;
      hart[1].fresh_data(other);
      hart[1].push(other);
      while (home.port[0].snoop_queue.size() == 0 && !failed) begin
        tick();
        if (++waited > 2000) tb_fail("amo_owned_snoop: no snoop of hart 0 queued for hart 1's store within 2000 cycles");
      end
      amo.amo_op = AMO_ADD;
      amo.data   = 64'd1;
      hart[0].push(amo);
      waited = 0;
      while (amo.issue_cycle < 0 && !failed) begin
        tick();
        if (++waited > 2000) tb_fail("amo_owned_snoop: the AMO did not issue within 2000 cycles");
      end
      while (cycle < amo.issue_cycle + perform_delay - 8 + (i % 16)) tick();
      home.port[0].hold_snoops = 1'b0;
      released = cycle;
      waited   = 0;
      while (snooped < 0 && !failed) begin
        tick();
        if (home.port[0].snoop_presented == null && home.port[0].snoop_queue.size() == 0) snooped = cycle;
        if (++waited > 2000) tb_fail("amo_owned_snoop: the held snoop was not taken by hart 0 within 2000 cycles");
      end
      wait_idle("amo_owned_snoop");
      tb_info($sformatf("amo_owned_snoop %0d: AMO issued in cycle %0d, performed in %0d, snoop released in %0d and taken in %0d",
                        i, amo.issue_cycle, amo.perform_cycle, released, snooped));
      if (amo.perform_cycle >= 0 && snooped >= amo.perform_cycle - 2 && snooped <= amo.perform_cycle + 3) covered++;
    end
    tb_info($sformatf("amo_owned_snoop: %0d of %0d snoops were taken within two cycles of the AMO's read", covered, iterations));
    if (!failed && covered == 0) tb_fail("amo_owned_snoop: no snoop was taken around the AMO's read, so the case was not reached");
  endtask

  // ===========================================================================
  // Crossed held grants
  // ===========================================================================
  // In a pair of harts A and B, each commits a store that heads its store
  // buffer and stores to DCACHE_WAYS - 2 lines P of one set, loads one more
  // line of the set once the P lines are installed, and then loads the two
  // lines that the other hart has asked for. A heads with H and loads L1, then
  // Y and X. B heads with Y and loads X, then H and L1. The home starts H and
  // L1 for B first and Y and X for A first, so each hart is granted two lines
  // while its set is kept or reserved by requests that wait for the other's
  // GrantAcks. Harts 0 to 3 form two pairs in two sets, and the pairs, the
  // roles and the timing change from round to round.
  function logic [PA_BITS-1:0] cross_line(int unsigned set);
    logic [PA_BITS-1:0] line;
    do line = PA_CROSS + 44'(rand_below(4096)) * 44'(cfg.dcache_sets * 64) + 44'(set * 64);
    while (used_lines.exists(longint'(line)));
    used_lines[longint'(line)] = 1'b1;
    return line;
  endfunction

  // Hart 0 pairs with hart 1, 2 or 3 in turn, and A and B swap every third round
  function void cross_pair(int unsigned round, int unsigned pair, output int unsigned a, output int unsigned b);
    int unsigned mate = round % 3 + 1;
    int unsigned rest[$];
    for (int h = 1; h < MP_HARTS; h++) if (h != int'(mate)) rest.push_back(h);
    a = (pair == 0) ? 0 : rest[0];
    b = (pair == 0) ? mate : rest[1];
    if ((round / 3) % 2 == 1) begin
      int unsigned swap = a;
      a = b;
      b = swap;
    end
  endfunction

  function tnl_cross_plan new_plan(int unsigned h, int unsigned partner, string role, int unsigned set, longint base,
                                   logic [PA_BITS-1:0] head, logic [PA_BITS-1:0] own_load, logic [PA_BITS-1:0] cross_loads[$]);
    tnl_cross_plan plan = new();
    plan.hart        = h;
    plan.partner     = partner;
    plan.role        = role;
    plan.head        = head;
    plan.own_load    = own_load;
    plan.cross_loads = cross_loads;
    if (role == "A") begin
      plan.names[0] = "H";
      plan.names[1] = "L1";
      plan.names[2] = "Y";
      plan.names[3] = "X";
    end else begin
      plan.names[0] = "Y";
      plan.names[1] = "X";
      plan.names[2] = "H";
      plan.names[3] = "L1";
    end
    for (int k = 0; k < int'(cfg.dcache_ways) - 2; k++) plan.kept.push_back(cross_line(set));
    plan.round_start = cycle;
    plan.start       = base + rand_below(cross_spread + 1);
    plan.jitter      = rand_below(cross_jitter + 1);
    plan.deadline    = plan.start + CROSS_STEP_LIMIT;
    return plan;
  endfunction

  function void plan_pair(int unsigned a, int unsigned b, int unsigned set, longint base, ref tnl_cross_plan plans[$]);
    logic [PA_BITS-1:0] line[4];
    logic [PA_BITS-1:0] for_a[$];
    logic [PA_BITS-1:0] for_b[$];
    int unsigned        b_first[$];
    int unsigned        a_first[$];
    foreach (line[i]) line[i] = cross_line(set);
    for_a.push_back(line[2]);
    for_a.push_back(line[3]);
    for_b.push_back(line[0]);
    for_b.push_back(line[1]);
    plans.push_back(new_plan(a, b, "A", set, base, line[0], line[1], for_a));
    plans.push_back(new_plan(b, a, "B", set, base, line[2], line[3], for_b));
    if (!cross_order) return;
    b_first.push_back(b);
    b_first.push_back(a);
    a_first.push_back(a);
    a_first.push_back(b);
    home.set_service_order(line_of(line[0]), b_first);
    home.set_service_order(line_of(line[1]), b_first);
    home.set_service_order(line_of(line[2]), a_first);
    home.set_service_order(line_of(line[3]), a_first);
  endfunction

  function tnl_mp_op cross_op(tnl_cross_plan plan, uop_type_e kind, logic [PA_BITS-1:0] addr, string label);
    tnl_mp_op op = hart[plan.hart].new_op(kind, 64'(addr), SIZE_8, label);
    if (kind == UOP_STORE) hart[plan.hart].fresh_data(op);
    else plan.loads.push_back(op);
    hart[plan.hart].push(op);
    return op;
  endfunction

  function void next_step(tnl_cross_plan plan, int unsigned delay);
    plan.stage++;
    plan.wake     = cycle + delay;
    plan.deadline = cycle + delay + CROSS_STEP_LIMIT;
  endfunction

  function string cross_step_name(int unsigned stage);
    case (stage)
      0:       return "start";
      1:       return "stores committed";
      2:       return "P lines installed";
      3:       return "own load";
      4:       return "REQ of the own load";
      default: return "loads of the other hart's lines";
    endcase
  endfunction

  function void cross_step(tnl_cross_plan plan);
    tnl_l2_port bus = home.port[plan.hart];
    if (plan.stage == 6) return;
    if (cycle > plan.deadline) begin
      tb_fail($sformatf("cross_held: hart %0d (%s) waited %0d cycles for step '%s'", plan.hart, plan.role, CROSS_STEP_LIMIT,
                        cross_step_name(plan.stage)));
      return;
    end
    case (plan.stage)
      0: if (cycle >= plan.start) begin
        void'(cross_op(plan, UOP_STORE, plan.head, plan.names[0]));
        foreach (plan.kept[k]) void'(cross_op(plan, UOP_STORE, plan.kept[k] + 44'(8 * (k % 8)), $sformatf("P%0d", k + 1)));
        next_step(plan, 0);
      end
      1: if (hart[plan.hart].idle()) next_step(plan, 0);
      2: begin
        bit installed = 1'b1;
        foreach (plan.kept[k]) if (home.line_state(line_of(plan.kept[k])).grant_ack_cycle < plan.round_start) installed = 1'b0;
        if (installed) next_step(plan, 10);
      end
      3: if (cycle >= plan.wake) begin
        void'(cross_op(plan, UOP_LOAD, plan.own_load + 8, plan.names[1]));
        next_step(plan, 0);
      end
      // Victim choices of one set are about 5 cycles apart
      4: begin
        longint unsigned key = longint'(line_of(plan.own_load));
        if (bus.last_request.exists(key) && bus.last_request[key] >= plan.round_start) next_step(plan, 5 * cfg.dcache_ways + 20 + plan.jitter);
      end
      5: if (cycle >= plan.wake) begin
        int unsigned first = rand_below(2);
        void'(cross_op(plan, UOP_LOAD, plan.cross_loads[first], plan.names[2 + first]));
        void'(cross_op(plan, UOP_LOAD, plan.cross_loads[1 - first], plan.names[3 - first]));
        next_step(plan, 0);
      end
      default: ;
    endcase
  endfunction

  function string cross_status(tnl_cross_plan plan);
    logic [PA_BITS-1:0] line[4];
    string              text = $sformatf("hart %0d (%s, step '%s'):", plan.hart, plan.role, cross_step_name(plan.stage));
    line[0] = plan.head;
    line[1] = plan.own_load;
    line[2] = plan.cross_loads[0];
    line[3] = plan.cross_loads[1];
    foreach (line[i]) begin
      longint unsigned key   = longint'(line_of(line[i]));
      tnl_l2_line      state = home.line_state(line_of(line[i]));
      string           asked = home.port[plan.hart].last_request.exists(key) ? $sformatf("%0d", home.port[plan.hart].last_request[key]) : "none";
      text = {text, $sformatf(" %s %h REQ %s, last grant beat %0d, last GrantAck %0d;", plan.names[i], line[i] & ~44'h3f, asked,
                              state.grant_last_cycle, state.grant_ack_cycle)};
    end
    return text;
  endfunction

  task test_cross_held(int unsigned rounds, output int unsigned pairs, output int unsigned crossed, output longint longest,
                       output int unsigned loads);
    int unsigned ways = cfg.dcache_ways;
    set_traffic();
    cfg.dispatch_rate  = 1000;
    cfg.issue_rate     = 1000;
    cfg.commit_rate    = 1000;
    cfg.flush_rate     = 0;
    cfg.kill_rate      = 0;
    cfg.sparse_slots   = 0;
    cfg.rob_gap_rate   = 0;
    cfg.req_stall      = 0;
    cfg.rsp_stall      = 0;
    cfg.gnt_gap        = 0;
    pairs   = 0;
    crossed = 0;
    longest = 0;
    loads   = 0;
    $display("mp: crossed held grants, %0d rounds, %0d P lines per hart, %s, start spread %0d, jitter %0d", rounds, ways - 2,
             choose(cross_order, "H and L1 served to B first, Y and X to A", "lines served in arrival order"), cross_spread, cross_jitter);
    tick(10);

    for (int r = 0; r < int'(rounds) && !failed; r++) begin
      tnl_cross_plan plans[$];
      longint        round_start = cycle;
      longint        base = cycle + 2;
      cfg.l2_latency_min = rand_range(10, 50);
      cfg.l2_latency_max = cfg.l2_latency_min + rand_below(11);
      for (int p = 0; p < 2; p++) begin
        int unsigned a;
        int unsigned b;
        cross_pair(r, p, a, b);
        plan_pair(a, b, (2 * r + p + 1) % cfg.dcache_sets, base, plans);
        tb_info($sformatf("cross_held round %0d: harts %0d (A) and %0d (B), H %h, L1 %h, Y %h, X %h", r, a, b, plans[$].cross_loads[0],
                          plans[$].cross_loads[1], plans[$].head, plans[$].own_load));
      end

      // Steps, and the cycles in which both harts of a pair hold grants
      forever begin
        bit busy = 1'b0;
        foreach (plans[i]) begin
          cross_step(plans[i]);
          if (plans[i].stage != 6) busy = 1'b1;
        end
        for (int i = 0; i < plans.size(); i += 2) begin
          if (home.waits_on[plans[i].hart][plans[i].partner] && home.waits_on[plans[i].partner][plans[i].hart]) begin
            if (plans[i].first_crossed < 0) begin
              plans[i].first_crossed = cycle;
              tb_info($sformatf("cross_held: harts %0d and %0d each hold grants that the other's requests wait for", plans[i].hart,
                                plans[i].partner));
            end
            plans[i].crossed_cycles++;
          end
        end
        if (failed || (!busy && all_idle())) break;
        if (cycle - round_start > CROSS_ROUND_LIMIT) begin
          tb_fail($sformatf("cross_held round %0d: harts not idle after %0d cycles", r, CROSS_ROUND_LIMIT));
          break;
        end
        tick();
      end

      // Store drains of the round end before the next round starts
      for (int waited = 0; !failed && !home.quiet(); waited++) begin
        if (waited == 4000) tb_fail($sformatf("cross_held round %0d: L2 traffic still outstanding 4000 cycles after the loads", r));
        tick();
      end

      // Each hart reads the other's head store back
      if (!failed) begin
        foreach (plans[i]) void'(cross_op(plans[i], UOP_LOAD, plans[i].cross_loads[0], {plans[i].names[2], " again"}));
        wait_idle($sformatf("cross_held round %0d read-back", r));
      end

      for (int i = 0; i < plans.size(); i += 2) begin
        string orders = "";
        pairs++;
        if (plans[i].crossed_cycles != 0) crossed++;
        if (plans[i].crossed_cycles > longest) longest = plans[i].crossed_cycles;
        for (int k = 0; k < 4; k++) begin
          logic [PA_BITS-1:0] line = (k < 2) ? ((k == 0) ? plans[i].head : plans[i].own_load) : plans[i].cross_loads[k - 2];
          if (home.order_pending(line_of(line))) orders = {orders, " ", plans[i].names[k]};
        end
        tb_info($sformatf("cross_held round %0d: harts %0d and %0d, latency %0d to %0d, starts %0d and %0d, jitter %0d and %0d, crossed for %0d cycles%s%s",
                          r, plans[i].hart, plans[i + 1].hart, cfg.l2_latency_min, cfg.l2_latency_max, plans[i].start - round_start,
                          plans[i + 1].start - round_start, plans[i].jitter, plans[i + 1].jitter, plans[i].crossed_cycles,
                          (plans[i].first_crossed < 0) ? "" : $sformatf(" from cycle %0d", plans[i].first_crossed),
                          (orders == "") ? "" : {", service order not reached for", orders}));
        if (failed || trace) begin
          tb_info({"  ", cross_status(plans[i])});
          tb_info({"  ", cross_status(plans[i + 1])});
        end
      end
      foreach (plans[i]) begin
        foreach (plans[i].loads[k]) begin
          if (plans[i].loads[k].committed) loads++;
          else if (!failed) tb_fail($sformatf("cross_held: hart %0d never committed %s", plans[i].hart, plans[i].loads[k].describe()));
        end
      end
    end
  endtask

  // ===========================================================================
  // Test selection
  // ===========================================================================
  task run(string name, int unsigned iterations);
    test_name = name;
    fork
      main_loop();
    join_none
    tick(reset_cycles_left + 2);
    if (name == "rvwmo_selftest") begin
      tnl_rvwmo_selftest selftest = new();
      selftest.run();
      finish();
      return;
    end
    if (name == "rvwmo_selftest_alias") begin
      tnl_rvwmo_selftest selftest = new();
      selftest.run_alias();
      finish();
      return;
    end
    if (name == "litmus" || (name.len() > 7 && name.substr(0, 6) == "litmus_")) begin
      string path = litmus_path;
      if (name != "litmus") path = {LITMUS_DIR, "/", name.substr(7, name.len() - 1), ".litmus"};
      test_litmus(path, iterations, litmus_instances);
      finish();
      return;
    end
    if (name == "amo_owned_snoop") begin
      test_amo_owned_snoop(iterations);
      if (!failed) drain_all();
      if (!failed) final_checks();
      finish();
      return;
    end
    if (name == "cross_held") begin
      int unsigned pairs;
      int unsigned crossed;
      longint      longest;
      int unsigned loads;
      test_cross_held(iterations, pairs, crossed, longest, loads);
      if (!failed) drain_all();
      if (!failed) final_checks();
      $display("MEASURE cross_held: %0d rounds, %0d of %0d pairs crossed, longest crossing %0d cycles, longest wait behind another hart's GrantAck %0d cycles (%s), %0d loads committed for the checker, service orders %0d kept and %0d lapsed",
               pairs / 2, crossed, pairs, longest, home.cross_wait_max, home.cross_wait_where, loads, home.orders_kept, home.orders_lapsed);
      if (!failed && crossed == 0) tb_fail("cross_held: no pair reached the crossed state");
      if (!failed && home.orders_lapsed != 0) tb_fail($sformatf("cross_held: %0d service orders of the home lapsed", home.orders_lapsed));
      finish();
      return;
    end
    if (name inside {"counter_lrsc", "counter_amo"}) begin
      test_counter(name == "counter_lrsc", iterations);
      finish();
      return;
    end
    io_ops = (name == "random_io");
    if (name inside {"random", "random_io"}) test_random(1'b1);
    else if (name == "random_plain") test_random(1'b0);
    else tb_fail($sformatf("unknown test '%s'", name));
    if (!failed) drain_all();
    if (!failed) final_checks();
    report_refusals();
    finish();
  endtask

endclass
