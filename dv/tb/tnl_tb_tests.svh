// =============================================================================
// tnl_tb_tests.svh : directed tests of atomics, I/O, fill and protocol cases
// =============================================================================

// =============================================================================
// L2 channel log of the protocol tests
// =============================================================================
typedef enum int {
  CHAN_REQ,
  CHAN_RSP,
  CHAN_SNP,
  CHAN_GNT,
  CHAN_ACK_OUT,
  CHAN_ACK_IN,
  CHAN_SFENCE
} tb_channel_e;

// One transfer. Cycles count as in the core and home models. A message with
// two flits or beats is one event, from its first cycle to its last.
class tnl_l2_event;
  tb_channel_e               channel;
  longint                    cycle;
  longint                    last_cycle;
  int unsigned               op;
  int unsigned               id;
  logic [LINE_ADDR_BITS-1:0] line;
  bit                        line_known;
  bit                        shared;
  bit                        has_data;
  bit                        error;
  mesi_e                     state;
  logic [511:0]              data;

  function string describe();
    string name;
    case (channel)
      CHAN_REQ:     name = $sformatf("REQ %s", l2_req_op_e'(op));
      CHAN_RSP:     name = $sformatf("RSP %s", l2_rsp_op_e'(op));
      CHAN_SNP:     name = $sformatf("SNP %s", l2_snp_op_e'(op));
      CHAN_GNT:     name = $sformatf("GNT %s", l2_gnt_op_e'(op));
      CHAN_ACK_OUT: name = "ACK out GrantAck";
      CHAN_ACK_IN:  name = $sformatf("ACK in %s", ack_name(l2_ack_op_e'(op)));
      default:      name = "sfence.vma done";
    endcase
    return $sformatf("%s id %0d line %h cycle %0d", name, id, {line, 6'b0}, cycle);
  endfunction
endclass

class tnl_l2_watch;
  virtual tnl_tb_if          vif;
  tnl_l2_event               events[$];
  logic [LINE_ADDR_BITS-1:0] request_line[int unsigned];
  logic [LINE_ADDR_BITS-1:0] victim_line[int unsigned];
  tnl_l2_event               rsp_open;
  tnl_l2_event               gnt_open[int unsigned];

  // RSP gate, applied after the home has driven its ready
  bit                        hold_all_rsp;
  longint                    sfence_offered = -1;
  bit                        sfence_open;
  bit                        hold_one;
  l2_rsp_op_e                hold_op;
  logic [LINE_ADDR_BITS-1:0] hold_line;

  function new(virtual tnl_tb_if vif);
    this.vif = vif;
  endfunction

  function void hold_message(l2_rsp_op_e op, logic [LINE_ADDR_BITS-1:0] line);
    hold_one  = 1'b1;
    hold_op   = op;
    hold_line = line;
  endfunction

  function bit held_offered();
    return vif.rst_ni && hold_one && vif.l2_rsp_valid && vif.l2_rsp.op == hold_op && vif.l2_rsp.line == hold_line;
  endfunction

  function void gate();
    if (!vif.rst_ni) return;
    if (hold_all_rsp) vif.l2_rsp_ready = 1'b0;
    else if (held_offered() && !vif.l2_rsp.beat) vif.l2_rsp_ready = 1'b0;
  endfunction

  function tnl_l2_event add(tb_channel_e channel, int unsigned op, int unsigned id);
    tnl_l2_event entry = new();
    entry.channel    = channel;
    entry.cycle      = cycle;
    entry.last_cycle = cycle;
    entry.op         = op;
    entry.id         = id;
    events.push_back(entry);
    return entry;
  endfunction

  function void set_line(tnl_l2_event entry, logic [LINE_ADDR_BITS-1:0] line);
    entry.line       = line;
    entry.line_known = 1'b1;
  endfunction

  // ===========================================================================
  // Sample, in the same slot as the home
  // ===========================================================================
  function void sample();
    tnl_l2_event entry;
    if (!vif.rst_ni) return;

    // REQ
    if (vif.l2_req_valid && vif.l2_req_ready) begin
      entry = add(CHAN_REQ, vif.l2_req.op, vif.l2_req.id);
      set_line(entry, line_of(vif.l2_req.addr));
      if (vif.l2_req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) request_line[vif.l2_req.id] = entry.line;
    end

    // RSP, one event per message
    if (vif.l2_rsp_valid && vif.l2_rsp_ready) begin
      l2_rsp_t flit = vif.l2_rsp;
      if (!flit.beat) begin
        rsp_open = add(CHAN_RSP, flit.op, (flit.op == RSP_SNOOP) ? flit.snoop_id : flit.id);
        set_line(rsp_open, flit.line);
        rsp_open.shared   = flit.shared;
        rsp_open.has_data = flit.has_data;
        rsp_open.data     = '0;
        rsp_open.data[255:0] = flit.data;
        if (flit.op != RSP_SNOOP) victim_line[flit.id] = flit.line;
      end else if (rsp_open != null) begin
        rsp_open.data[511:256] = flit.data;
      end
      if (flit.last && rsp_open != null) rsp_open.last_cycle = cycle;
    end

    // SNP
    if (vif.l2_snp_valid && vif.l2_snp_ready) begin
      entry = add(CHAN_SNP, vif.l2_snp.op, vif.l2_snp.snoop_id);
      set_line(entry, vif.l2_snp.line);
    end

    // GNT, one event per message
    if (vif.l2_gnt_valid && vif.l2_gnt_ready) begin
      l2_gnt_t beat = vif.l2_gnt;
      if (!beat.beat) begin
        entry = add(CHAN_GNT, beat.op, beat.id);
        entry.state = beat.state;
        entry.error = beat.error;
        entry.data  = '0;
        entry.data[255:0] = beat.data;
        if (beat.op == GNT_DATA && request_line.exists(beat.id)) set_line(entry, request_line[beat.id]);
        gnt_open[{beat.op, beat.id}] = entry;
      end else if (gnt_open.exists({beat.op, beat.id})) begin
        gnt_open[{beat.op, beat.id}].data[511:256] = beat.data;
      end
      if (beat.last && gnt_open.exists({beat.op, beat.id})) gnt_open[{beat.op, beat.id}].last_cycle = cycle;
    end

    // ACK out and ACK in
    if (vif.l2_ack_out_valid) begin
      entry = add(CHAN_ACK_OUT, 0, vif.l2_ack_out.id);
      if (request_line.exists(vif.l2_ack_out.id)) set_line(entry, request_line[vif.l2_ack_out.id]);
    end
    if (vif.l2_ack_in_valid) begin
      entry = add(CHAN_ACK_IN, vif.l2_ack_in.op, vif.l2_ack_in.id);
      entry.error = vif.l2_ack_in.error;
      if (vif.l2_ack_in.op == ACK_GRANT && request_line.exists(vif.l2_ack_in.id)) set_line(entry, request_line[vif.l2_ack_in.id]);
      if (vif.l2_ack_in.op == ACK_WB_ACK && victim_line.exists(vif.l2_ack_in.id)) set_line(entry, victim_line[vif.l2_ack_in.id]);
    end

    if (vif.sfence_valid && !sfence_open) sfence_offered = cycle;
    sfence_open = vif.sfence_valid && !vif.sfence_ready;
    if (vif.sfence_valid && vif.sfence_ready) void'(add(CHAN_SFENCE, 0, 0));
  endfunction

  // ===========================================================================
  // Queries
  // ===========================================================================
  // First event of a channel after a cycle for a line, any op when op < 0
  function tnl_l2_event first(tb_channel_e channel, int op, logic [LINE_ADDR_BITS-1:0] line, longint after = -1);
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.channel != channel || entry.cycle <= after) continue;
      if (op >= 0 && entry.op != op) continue;
      if (!entry.line_known || entry.line != line) continue;
      return entry;
    end
    return null;
  endfunction

  function int unsigned count(tb_channel_e channel, int op, logic [LINE_ADDR_BITS-1:0] line, longint after = -1,
                              longint up_to = 64'h7fff_ffff_ffff_ffff);
    int unsigned total = 0;
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.channel != channel || entry.cycle <= after || entry.cycle >= up_to) continue;
      if (op >= 0 && entry.op != op) continue;
      if (!entry.line_known || entry.line != line) continue;
      total++;
    end
    return total;
  endfunction

  // The response to a snoop: the first snoop response with its ID after it
  function tnl_l2_event response_to(tnl_l2_event snoop);
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.channel == CHAN_RSP && entry.op == RSP_SNOOP && entry.id == snoop.id && entry.cycle >= snoop.cycle) return entry;
    end
    return null;
  endfunction

  // The grant that answers a request: GrantData or Grant with its ID
  function tnl_l2_event grant_of(tnl_l2_event request);
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.cycle <= request.cycle || entry.id != request.id) continue;
      if (entry.channel == CHAN_GNT && entry.op == GNT_DATA) return entry;
      if (entry.channel == CHAN_ACK_IN && entry.op == ACK_GRANT) return entry;
    end
    return null;
  endfunction

  function tnl_l2_event grant_ack_of(tnl_l2_event grant);
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.channel == CHAN_ACK_OUT && entry.id == grant.id && entry.cycle >= grant.last_cycle) return entry;
    end
    return null;
  endfunction

  // The WbAck of a WriteBack or Evict
  function tnl_l2_event wback_of(tnl_l2_event victim);
    foreach (events[i]) begin
      tnl_l2_event entry = events[i];
      if (entry.channel == CHAN_ACK_IN && entry.op == ACK_WB_ACK && entry.id == victim.id && entry.cycle > victim.cycle) return entry;
    end
    return null;
  endfunction

  // Every GrantData and Grant answered by exactly one GrantAck before its ID
  // carries the next request
  function string grant_ack_errors();
    foreach (events[i]) begin
      tnl_l2_event grant = events[i];
      int unsigned acks = 0;
      bit          grant_kind;
      grant_kind = (grant.channel == CHAN_GNT && grant.op == GNT_DATA) || (grant.channel == CHAN_ACK_IN && grant.op == ACK_GRANT);
      if (!grant_kind) continue;
      for (int k = i + 1; k < events.size(); k++) begin
        tnl_l2_event later = events[k];
        if (later.channel == CHAN_REQ && later.id == grant.id && later.op != REQ_READ_NOSNOOP && later.op != REQ_WRITE_NOSNOOP) break;
        if (later.channel == CHAN_ACK_OUT && later.id == grant.id) acks++;
      end
      if (acks != 1) return $sformatf("%s answered by %0d GrantAcks", grant.describe(), acks);
    end
    return "";
  endfunction

  function string history(logic [LINE_ADDR_BITS-1:0] line, longint after = -1);
    string text = "";
    foreach (events[i]) begin
      if (events[i].cycle <= after || !events[i].line_known || events[i].line != line) continue;
      text = {text, "\n    ", events[i].describe()};
      if (events[i].channel == CHAN_RSP) text = {text, $sformatf(" shared %0d data %0d", events[i].shared, events[i].has_data)};
      if (events[i].channel == CHAN_GNT) text = {text, $sformatf(" state %s error %0d", events[i].state.name(), events[i].error)};
    end
    return text;
  endfunction
endclass

class tnl_tb_tests extends tnl_tb_env;

  localparam logic [XLEN-1:0] VA_IO_BARE = 64'h0000_0000_1000_0100;

  tnl_l2_watch                watch;
  bit                         spin_on;
  logic [XLEN-1:0]            spin_address;

  // Cover point events, counted by start_event_monitor
  bit                         monitor_on;
  int unsigned                held_lr_errors;
  logic [SET_BITS-1:0]        drain_set;
  longint                     drain_start = -1;
  longint                     split_at = -1;
  longint                     retry_at = -1;
  int unsigned                set_retries;
  int unsigned                all_retries;
  int unsigned                taken_hits;
  int unsigned                pair_hits;
  int unsigned                pulses_by_line[longint unsigned];

  // Store bursts of the refusal run
  bit                         refusal_mix;
  logic [XLEN-1:0]            burst_va;
  int unsigned                burst_left;

  // Sets of the held-grant traffic
  bit                         held_mix;
  int unsigned                held_sets[$];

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
      "storeset_burst": test_storeset_burst();
      "reset_first":    test_reset_first();
      "random_atomic":  test_random_atomic();
      "random_refusal": test_random_refusal();
      "random_held":    test_random_held();

      // Protocol model counterexamples
      "snoop_sent_evict":     test_snoop_sent_evict();
      "snoop_unsent_wb":      test_snoop_unsent_wb();
      "upgrade_takes_data":   test_upgrade_lost(1);
      "upgrade_way_kept":     test_upgrade_way_kept();
      "request_after_wback":  test_request_after_wback();
      "snoop_on_upgrade":     test_upgrade_lost(0);
      "grant_ack_order":      test_grant_ack_order();
      "corr_s2_invalidate":   test_corr(0);
      "corr_marked_load":     test_corr(1);
      "drain_spin_snoop":     test_drain_snoop(0);
      "drain_snoop_wait":     test_drain_snoop(1);
      "first_drain_write":    test_first_drain_write();
      "lock_between_entries": test_lock_between_entries();
      "head_rerequest":       test_head_rerequest();
      "miss_at_fill_end":     test_miss_at_fill_end();
      "drain_from_s":         test_drain_from_s(0);
      "drain_from_s_refused": test_drain_from_s(1);
      "sb_lock_snoop":        test_sb_lock_snoop();

      // Design review cases
      "mp_fence":             test_mp_fence();
      "amo_sc_search":        test_amo_sc_search();
      "sfence_after_stores":  test_sfence_after_stores();
      "draining_line_loads":  test_draining_line_loads();
      "sb_parallel":          test_sb_parallel();
      "lr_error":             test_lr_error();
      "amo_error":            test_amo_error();
      "lr_head_flush":        test_lr_head_flush();
      "lr_read_end":          test_lr_read_end();
      "refusal_commit":       test_refusal_commit(0);
      "refusal_io":           test_refusal_commit(1);
      "refusal_taken":        test_refusal_taken();
      "refusal_pair":         test_refusal_pair();
      "satp_walk":            test_satp_walk();

      // Interface rules
      "io_window":            test_io_window();
      "fault_not_kept":       test_fault_not_kept();
      "sb_one_set":           test_sb_one_set();
      "sb_set_loads":         test_sb_set_loads(0);
      "sb_set_loads_sv39":    test_sb_set_loads(1);
      "store_walk_kill":      test_store_walk_kill();
      "store_walk_younger":   test_store_walk_younger();
      "refusal_load":         test_refusal_load();
      "walk_atomic_snoop":    test_walk_atomic_snoop();
      "held_grants":          test_held_grants(0);
      "held_grants_loads":    test_held_grants(1);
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
  // Interrupt kill at each cycle up to the non-interruptible window
  // ===========================================================================
  // Each kind first runs unkilled to find the cycles, counted from the
  // atomic's dispatch, in which nonint_o is high. The kill then moves from
  // the cycle after dispatch to one past the window, so the sweep follows the
  // window when the design's timing moves.
  task test_atomic_kill();
    logic [XLEN-1:0] a = 64'h8001_8000;
    setup_atomics(20);
    cfg.set_full_speed();
    atomic_kill_sweep(1'b0, a);
    if (!failed) atomic_kill_sweep(1'b1, a + 64'h1000);
  endtask

  task atomic_kill_sweep(bit pair, logic [XLEN-1:0] address);
    string       kind = pair ? "LR/SC" : "AMO";
    int          window[$];
    int          high[$];
    bit          held;
    bit          met_at[int];
    int unsigned met = 0;
    int unsigned missed = 0;
    int unsigned round = 0;
    int          first;
    int          last;

    // Unkilled run
    atomic_kill_run(pair, address, -1, round++, window, held);
    if (failed) return;
    if (window.size() == 0) begin
      tb_fail($sformatf("atomic kill %s: nonint_o never rose in the unkilled run, so there is no window to sweep", kind));
      return;
    end
    first = window[0];
    last  = window[window.size()-1];
    tb_info($sformatf("atomic kill %s: unkilled, nonint_o high in %0d cycles from +%0d to +%0d after dispatch",
                      kind, window.size(), first, last));

    // Sweep
    for (int offset = 1; offset <= last + 1 && !failed; offset++) begin
      atomic_kill_run(pair, address, offset, round++, high, held);
      if (held) begin
        met++;
        met_at[offset] = 1'b1;
      end else begin
        missed++;
      end
    end
    if (failed) return;
    tb_info($sformatf("atomic kill %s: %0d kills from +1 to +%0d, %0d met nonint_o and %0d did not",
                      kind, met + missed, last + 1, met, missed));
    foreach (window[i]) begin
      if (!met_at.exists(window[i])) begin
        tb_fail($sformatf("atomic kill %s: the kill at +%0d did not meet nonint_o, which was high in that cycle of the unkilled run",
                          kind, window[i]));
      end
    end
  endtask

  // Drive ahead: the state of the cycle after the model has driven it
  task next_cycle();
    @(posedge vif.clk_i);
    #2;
  endtask

  // One AMO, or LR/SC pair, with an interrupt wanted in cycle dispatch + offset
  // (none when offset is negative). Returns the cycles, from the atomic's
  // dispatch, in which nonint_o was high, and whether the kill was held.
  task atomic_kill_run(bit pair, logic [XLEN-1:0] address, int offset, int unsigned round, output int high[$], output bit held);
    string       label = (offset < 0) ? "unkilled" : $sformatf("kill at +%0d", offset);
    tnl_op       lr = core.new_atomic(UOP_LR, address, SIZE_8, AMO_ADD, 0, 0, label);
    tnl_op       atomic;
    tnl_op       check = core.new_op(0, address, SIZE_8, 0, 0, "read back");
    logic [63:0] start = 64'h100 * (round + 1);
    logic [63:0] expect_memory;
    int unsigned kills_before;
    int unsigned held_before;
    longint      dispatch;
    bit          asked;
    high.delete();
    held = 1'b0;

    // Setup
    if (pair) begin
      atomic = core.new_atomic(UOP_SC, address, SIZE_8, AMO_ADD, 0, 0, label);
      atomic.store_data = start + 1;
      atomic.fresh_data = 1'b0;
      expect_memory     = start + 1;
    end else begin
      atomic = core.new_atomic(UOP_AMO, address, SIZE_8, AMO_ADD, 0, 0, label);
      atomic.store_data = 64'd1;
      expect_memory     = amo_compute(AMO_ADD, start, 64'd1, 1'b0);
    end
    core.push(store_value(address, SIZE_8, start));
    wait_settled(3000, "atomic kill setup");
    kills_before = core.kills;
    held_before  = core.kills_deferred;

    // Kill and watch, from a point after the drive of a cycle, so that the
    // dispatch cycle is seen in that cycle
    next_cycle();
    if (pair) core.push(lr);
    core.push(atomic);
    core.push(check);
    for (int waited = 0; waited < 400 && atomic.dispatch_cycle < 0; waited++) next_cycle();
    if (atomic.dispatch_cycle < 0) begin
      tb_fail($sformatf("atomic kill, %s: %s not dispatched within 400 cycles", label, atomic.describe()));
      return;
    end
    dispatch = atomic.dispatch_cycle;
    asked    = (offset < 0);
    for (int waited = 0; waited < 2000; waited++) begin
      if (vif.nonint) high.push_back(int'(longint'(cycle) - dispatch));
      if (!asked && longint'(cycle) + 1 >= dispatch + offset) begin
        if (longint'(cycle) + 1 != dispatch + offset) begin
          tb_fail($sformatf("atomic kill, %s: the kill could not be placed, the dispatch in cycle %0d was first seen in cycle %0d", label,
                            dispatch, cycle));
          return;
        end
        core.directed_kill = 1'b1;
        asked              = 1'b1;
      end
      if (asked && core.idle() && !vif.nonint && !core.directed_kill) break;
      next_cycle();
    end
    wait_settled(3000, "atomic kill");
    held = (core.kills_deferred != held_before);

    // Exactly one update, or none for an SC that failed
    check  = done_op(check, "atomic kill");
    atomic = done_op(atomic, "atomic kill");
    if (failed) return;
    tb_info($sformatf("atomic kill %s %s: nonint_o high %0d cycles from dispatch, kill %s, %s returned %h, memory %h",
                      choose(pair, "LR/SC", "AMO"), label, high.size(),
                      choose(offset < 0, "none", choose(held, "held by nonint_o", "taken at once")),
                      atomic.describe(), atomic.wb_data, check.wb_data));
    if (offset >= 0 && core.kills == kills_before) tb_fail($sformatf("atomic kill, %s: the kill was never taken", label));
    if (pair && atomic.wb_data == 1) begin
      if (check.wb_data != start) tb_fail($sformatf("atomic kill, %s: %s failed but memory changed from %h to %h", label, atomic.describe(), start, check.wb_data));
    end else if (check.wb_data != expect_memory) begin
      tb_fail($sformatf("atomic kill, %s: %s left %h, expected %h (exactly one update of %h)", label, atomic.describe(), check.wb_data,
                        expect_memory, start));
    end
  endtask

  // ===========================================================================
  // A walk outstanding across satp changes is not installed in the DTLB
  // ===========================================================================
  // Address spaces A (ASID 1) and B (ASID 2) have their own roots and map the
  // same page X to different frames. An access to X under A misses, its walk is
  // held and the access is flushed. satp moves to B, the walker reads B's
  // tables, and satp returns to A with no sfence.vma. The walk is answered
  // before the return (round 0 and 2) or after it (round 1 and 3). An access
  // to X under A must then walk again and reach A's frame. Rounds 0 and 1
  // load X again, rounds 2 and 3 store to X and read both frames back through
  // other pages of A.
  localparam logic [PPN_BITS-1:0] ROOT_A = 44'h8_1000;
  localparam logic [PPN_BITS-1:0] ROOT_B = 44'h8_2000;

  task test_satp_walk();
    satp_t       space_a;
    satp_t       space_b;
    bit          stale;
    int unsigned stale_rounds = 0;
    setup_bare();
    cfg.l2_latency_min   = 20;
    cfg.l2_latency_max   = 20;
    cfg.issue_rate       = 1000;
    tick(12);

    // Frames written in M mode, so with their physical addresses
    for (int round = 0; round < 4; round++) begin
      core.push(store_value(satp_word(round, 0), SIZE_8, 64'haaaa_0000_0000_0000 + 64'(round)));
      core.push(store_value(satp_word(round, 1), SIZE_8, 64'hbbbb_0000_0000_0000 + 64'(round)));
    end
    wait_settled(4000, "satp walk setup");

    // Page tables: A maps X to frame A and has aliases of both frames, B maps X to frame B
    space_a      = '0;
    space_a.mode = 4'd8;
    space_a.asid = 16'd1;
    space_a.ppn  = ROOT_A;
    space_b      = space_a;
    space_b.asid = 16'd2;
    space_b.ppn  = ROOT_B;
    xlate.set_satp(space_a);
    for (int round = 0; round < 4; round++) begin
      xlate.map_page(0, satp_page(round, 0), satp_frame(round, 0));
      xlate.map_page(0, satp_page(round, 1), satp_frame(round, 0));
      xlate.map_page(0, satp_page(round, 2), satp_frame(round, 1));
    end
    xlate.set_satp(space_b);
    for (int round = 0; round < 4; round++) xlate.map_page(0, satp_page(round, 0), satp_frame(round, 1));
    xlate.set_satp(space_a);
    xlate.priv  = PRIV_S;
    xlate_dirty = 1'b1;
    tick(4);

    for (int round = 0; round < 4 && !failed; round++) begin
      satp_walk_round(round, space_a, space_b, stale);
      if (stale) stale_rounds++;
    end

    // Fail here, so that the end-of-test compare does not report a stale store again
    if (!failed && stale_rounds != 0) tb_fail($sformatf("satp walk: %0d of 4 rounds used the walk made across the satp change", stale_rounds));
  endtask

  // Page 0 is X, page 1 an alias of frame A under A, page 2 an alias of frame B
  // under A. Pages and frames keep VA[14:12] equal to PA[14:12].
  function logic [XLEN-1:0] satp_page(int round, int page);
    return 64'h0000_0000_4000_0000 + 64'(round) * 64'h2_0000 + 64'(page) * 64'h8000;
  endfunction

  function logic [PA_BITS-1:0] satp_frame(int round, bit space_b);
    return 44'h0_8020_0000 + 44'(round) * 44'h2_0000 + (space_b ? 44'h8000 : 44'h0);
  endfunction

  // The word every round accesses, at offset 0x140 of its page
  function logic [PA_BITS-1:0] satp_word(int round, bit space_b);
    return satp_frame(round, space_b) + 44'h140;
  endfunction

  // Value of 8 bytes as the reference model has them for this hart
  function logic [63:0] model_word(logic [PA_BITS-1:0] paddr);
    logic [63:0] value;
    for (int i = 0; i < 8; i++) value[8*i+:8] = ref_model.current_byte(paddr + 44'(i), 0);
    return value;
  endfunction

  task satp_walk_round(int round, satp_t space_a, satp_t space_b, output bit stale);
    bit                  store = (round >= 2);
    bit                  late = round[0];
    string               what = $sformatf("satp walk round %0d (%s, walk answered %s the return to A)", round,
                                          choose(store, "store", "load"), choose(late, "after", "before"));
    logic [XLEN-1:0]     page_x = satp_page(round, 0);
    logic [VPN_BITS-1:0] vpn = page_x[38:12];
    logic [XLEN-1:0]     address = page_x + 64'h140;
    tnl_op               first = core.new_op(store, address, SIZE_8, 0, 0, "X under A, flushed");
    int unsigned         walks_before;
    int unsigned         walks_again;
    bit                  wrong;
    stale            = 1'b0;
    first.no_refetch = 1'b1;

    // Walk held, access flushed
    walker.hold_answers = 1'b1;
    core.push(first);
    for (int waited = 0; waited < 500 && !walker.walking(vpn); waited++) tick();
    if (!walker.walking(vpn)) begin
      tb_fail($sformatf("%s: %s made no walk within 500 cycles", what, first.describe()));
      return;
    end
    core.directed_flush = first;
    for (int waited = 0; waited < 50 && !first.killed; waited++) tick();
    if (!first.killed || first.completed) begin
      tb_fail($sformatf("%s: %s was not flushed ahead of its walk (killed %0d, completed %0d)", what, first.describe(), first.killed,
                        first.completed));
      return;
    end
    wait_idle(1000, what);
    tick(4);

    // satp to B, walk performed with B's root
    xlate.set_satp(space_b);
    xlate_dirty = 1'b1;
    tick(4);
    walker.perform_outstanding();
    if (!late) satp_walk_answer(what);
    xlate.set_satp(space_a);
    xlate_dirty = 1'b1;
    tick(4);
    if (late) satp_walk_answer(what);
    if (failed) return;

    // X under A again
    walks_before = walker.page_walks[vpn];
    if (!store) begin
      satp_walk_load(address, model_word(satp_word(round, 0)), model_word(satp_word(round, 1)), what, "X", stale);
    end else begin
      tnl_op again = core.new_op(1, address, SIZE_8, 0, 0, "X under A again");
      core.push(again);
      wait_settled(3000, what);
      satp_walk_load(satp_page(round, 1) + 64'h140, model_word(satp_word(round, 0)), model_word(satp_word(round, 1)), what,
                     "frame A through its alias", stale);
      satp_walk_load(satp_page(round, 2) + 64'h140, model_word(satp_word(round, 1)), model_word(satp_word(round, 0)), what,
                     "frame B through its alias", wrong);
      stale |= wrong;
    end
    walks_again = walker.page_walks[vpn] - walks_before;
    tb_info($sformatf("%s: %0d walks of X after the return to A", what, walks_again));
    if (walks_again == 0) begin
      stale = 1'b1;
      tb_fail_late($sformatf("satp walk round %0d walks", round),
                   $sformatf("%s: the access to X under A made no walk, so the DTLB kept the answer of the walk made across the satp change",
                             what));
    end
  endtask

  task satp_walk_answer(string what);
    walker.hold_answers = 1'b0;
    for (int waited = 0; waited < 50 && walker.outstanding.size() != 0; waited++) tick();
    if (walker.outstanding.size() != 0) tb_fail($sformatf("%s: walk still outstanding 50 cycles after its answer was due", what));
    tick(4);
  endtask

  // A load of address under A, held at commit until its data is seen. Data
  // that differs from expected is reported, and the load is then flushed so
  // the later rounds still run.
  task satp_walk_load(logic [XLEN-1:0] address, logic [63:0] expected, logic [63:0] other, string what, string name, output bit wrong);
    tnl_op load = core.new_op(0, address, SIZE_8, 0, 0, name);
    wrong            = 1'b0;
    load.hold_commit = 1'b1;
    core.push(load);
    wait_op(load, 2000, what, 1'b1);
    if (failed) return;
    tb_info($sformatf("%s: %s read %h, expected %h from the reference model under A", what, name, load.wb_data, expected));
    if (load.wb_data == expected) begin
      load.hold_commit = 1'b0;
    end else begin
      wrong = 1'b1;
      tb_fail_late($sformatf("%s %s", what, name),
                   $sformatf("%s: %s read %h, expected %h from A's tables%s", what, load.describe(), load.wb_data, expected,
                             choose(load.wb_data == other, $sformatf(" (%h is the data of the other frame)", other), "")));
      load.no_refetch     = 1'b1;
      core.directed_flush = load;
    end
    wait_idle(2000, what);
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

  function real per_thousand(int unsigned count, int unsigned loads);
    return (loads == 0) ? 0.0 : 1000.0 * count / loads;
  endfunction

  // Eight static ops repeated with aliasing addresses: flush requests fall
  task test_storeset_mix();
    logic [XLEN-1:0] base = 64'h8002_4000;
    int unsigned     halves[2] = '{0, 0};
    int unsigned     cancels[2] = '{0, 0};
    int unsigned     loads[2] = '{0, 0};
    int unsigned     wakeups_cancelled;
    setup_atomics(10);
    cfg.issue_rate = 900;
    for (int line = 0; line < 4; line++) core.push(core.new_op(0, base + 64 * line, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "store set mix warm-up");
    wakeups_cancelled = core.load_cancels;
    for (int half = 0; half < 2 && !failed; half++) begin
      int unsigned requests_before = core.flush_requests_order;
      int unsigned cancels_before = core.order_cancels;
      int unsigned loads_before = core.committed_loads;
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
      halves[half]  = core.flush_requests_order - requests_before;
      cancels[half] = core.order_cancels - cancels_before;
      loads[half]   = core.committed_loads - loads_before;
    end
    tb_info($sformatf("store set mix: ordering flush requests %0d in the first 1,200 ops, %0d in the second", halves[0], halves[1]));
    for (int half = 0; half < 2; half++) begin
      $display("MEASURE storeset_mix half %0d: %0.1f ordering flush requests and %0.1f ordering cancels per 1,000 committed loads (%0d requests, %0d cancels, %0d loads)",
               half + 1, per_thousand(halves[half], loads[half]), per_thousand(cancels[half], loads[half]), halves[half], cancels[half],
               loads[half]);
    end
    $display("MEASURE storeset_mix ordering flush requests %0.1f per 1,000 committed loads (%0d requests, %0d loads, %0d named a load with no data)",
             per_thousand(halves[0] + halves[1], loads[0] + loads[1]), halves[0] + halves[1], loads[0] + loads[1],
             core.flush_requests_no_data);
    $display("MEASURE storeset_mix cancelled wakeups %0d in all, %0d of them ordering cancels", core.load_cancels - wakeups_cancelled,
             cancels[0] + cancels[1]);
    if (loads[0] == 0 || loads[1] == 0) tb_fail("store set mix: no load committed in a half");
    if (halves[0] == 0) tb_fail("store set mix: no ordering violation in the first half, so nothing was learnt");
    else if (halves[1] >= halves[0]) tb_fail($sformatf("store set mix: ordering flush requests did not fall (%0d, then %0d)", halves[0], halves[1]));
  endtask

  // Stores with their addresses held, then as many loads, each on the word of
  // one store. Once the loads have read the cache, the store addresses issue
  // one per cycle while the core holds its flush, so every store finds its
  // load and the pairs arrive faster than the engine takes them. Every op has
  // a PC hash of its own across the whole test, so no pair is a duplicate and
  // no load is predicted to wait. A pair that meets a full queue that does not
  // move is lost and fails an assertion in tnl_mdp, so the burst grows by one
  // pair per round and stops at the first round that fills the queue.
  task test_storeset_burst();
    logic [XLEN-1:0] base = 64'h8002_8000;
    int unsigned     hash = 128;   // PC[10:1], with PC[30:11] zero, is the SSIT index
    int unsigned     full_cycles = 0;
    int unsigned     requests_before;
    int unsigned     pairs;
    setup_atomics(10);
    cfg.set_full_speed();
    for (int line = 0; line < 8; line++) core.push(core.new_op(0, base + 64 * line, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "store set burst warm-up");
    requests_before = core.flush_requests_order;
    for (pairs = 14; pairs <= 32 && full_cycles == 0 && !failed; pairs++) begin
      tnl_op stores[$];
      tnl_op loads[$];
      int unsigned waited = 0;
      for (int k = 0; k < int'(pairs); k++) begin
        tnl_op store = core.new_op(1, base + 8 * k, SIZE_8, 0, 0, "burst S");
        store.pc       = 64'h8000_0000 + 64'(2 * hash);
        store.hold_sta = 1'b1;
        hash++;
        stores.push_back(store);
        core.push(store);
      end
      for (int k = 0; k < int'(pairs); k++) begin
        tnl_op load = core.new_op(0, base + 8 * k, SIZE_8, 0, 0, "burst L");
        load.pc = 64'h8000_0000 + 64'(2 * hash);
        hash++;
        loads.push_back(load);
        core.push(load);
      end
      foreach (loads[k]) wait_op(loads[k], 2000, "store set burst", 1);
      if (failed) return;
      core.hold_flush = 1'b1;
      foreach (stores[k]) stores[k].hold_sta = 1'b0;
      while (waited < 200 && !failed) begin
        tick();
        waited++;
        if (vif.mdp_queue_full) full_cycles++;
      end
      core.hold_flush = 1'b0;
      wait_settled(6000, "store set burst");
    end
    tb_info($sformatf("store set burst: %0d ordering flush requests, training queue full in %0d cycles of the burst of %0d pairs",
                      core.flush_requests_order - requests_before, full_cycles, pairs - 1));
    if (core.flush_requests_order == requests_before) tb_fail("store set burst: no ordering violation, so nothing was trained");
    else if (full_cycles == 0) tb_fail("store set burst: bursts of up to 32 pairs never filled the training queue");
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

  // Bursts of stores to one hot line, split by FENCE R and I/O stores, so
  // that the line has several store-buffer entries when a grant is refused
  function tnl_op random_refusal_op();
    mem_size_e size = mem_size_e'(rand_below(4));
    if (burst_left == 0 && chance(150)) begin
      burst_va   = data_pages[rand_below(4)] + 64'(hot_lines[rand_below(hot_lines.size())]) * 64;
      burst_left = rand_range(3, 8);
    end
    if (burst_left == 0) return random_mixed_op();
    burst_left--;
    if (chance(150)) return core.new_fence(4'b0010, 4'(rand_range(1, 3)));
    if (chance(50)) return core.new_op(1, VA_SPECIAL + 64'h5000 + 8 * rand_below(64), SIZE_8, 0, 0, "io");
    return core.new_op(1, burst_va + 64'(rand_below(64) & ~((1 << size) - 1)), size, 0, 0, "burst");
  endfunction

  virtual function tnl_op next_op(bit mixed);
    if (refusal_mix) return random_refusal_op();
    if (held_mix) return random_held_op();
    return mixed ? random_mixed_op() : random_op();
  endfunction

  task test_random_refusal();
    setup_sv39();
    cfg.set_random_traffic();
    cfg.ownership_error = 80;
    cfg.virtual_rate    = 60;
    refusal_mix         = 1'b1;
    share_lines();
    tick(12);
    random_traffic(cfg.ops, cfg.ops / 3 + 1, 0, 1);
  endtask

  // ===========================================================================
  // Random traffic with grants withheld behind other lines' GrantAcks
  // ===========================================================================
  // Nine ops in ten go to a few sets over all 40 data pages, directly or
  // through the gigapage, so that each set fills with kept store lines, load
  // lines and requests whose grants the home withholds.
  function tnl_op random_held_op();
    int unsigned     set;
    mem_size_e       size;
    int unsigned     offset;
    logic [XLEN-1:0] vaddr;
    if (chance(100)) return random_op();
    set    = held_sets[rand_below(held_sets.size())];
    size   = mem_size_e'(rand_below(4));
    offset = rand_below(64) & ~((1 << size) - 1);
    if (chance(800)) vaddr = data_pages[rand_below(DATA_PAGES)] + 64'(set) * 64 + 64'(offset);
    else vaddr = VA_GIGA + (data_paddr(rand_below(DATA_PAGES), set) - 44'h0_8000_0000) + 64'(offset);
    return core.new_op(chance(500), vaddr, size, chance(500), size != SIZE_1 && chance(100));
  endfunction

  task test_random_held();
    int unsigned sets = 2;
    int unsigned hot[$];
    int unsigned other[$];
    int unsigned waited = 0;
    setup_sv39();
    cfg.set_random_traffic();
    cfg.held_grant_rate = 100;
    void'($value$plusargs("held_rate=%d", cfg.held_grant_rate));
    void'($value$plusargs("held_sets=%d", sets));
    if (sets == 0 || sets > cfg.dcache_sets) begin
      tb_fail($sformatf("random held: +held_sets=%0d, 1 to %0d sets", sets, cfg.dcache_sets));
      return;
    end

    // Hot sets first, two of which also carry other-hart traffic
    hot = hot_lines;
    for (int set = 0; set < int'(cfg.dcache_sets); set++) begin
      bit is_hot = 1'b0;
      foreach (hot_lines[k]) if (hot_lines[k] == set) is_hot = 1'b1;
      if (!is_hot) other.push_back(set);
    end
    while (held_sets.size() < sets) begin
      int unsigned pick;
      if (hot.size() != 0) begin
        pick = rand_below(hot.size());
        held_sets.push_back(hot[pick]);
        hot.delete(pick);
      end else begin
        pick = rand_below(other.size());
        held_sets.push_back(other[pick]);
        other.delete(pick);
      end
    end
    tb_info($sformatf("random held: grants withheld at %0d per mille, sets %p", cfg.held_grant_rate, held_sets));

    held_mix = 1'b1;
    share_lines();
    tick(12);
    random_traffic(cfg.ops, cfg.ops / 3 + 1, 0);
    wait_idle(cfg.hang_cycles, "random held");
    while (!failed && home.drawn_open() != 0) begin
      tick();
      if (++waited > cfg.hang_cycles) tb_fail($sformatf("random held: %0d withheld grants still open %0d cycles after the last op", home.drawn_open(), waited));
    end
    if (failed) return;
    $display("MEASURE random_held: %s", home.drawn_report());
    if (cfg.held_grant_rate != 0 && home.drawn_holds == 0) tb_fail("random held: no grant was withheld");
  endtask

  task test_random_atomic();
    setup_sv39();
    cfg.set_random_traffic();
    share_lines();
    tick(12);
    random_traffic(cfg.ops, cfg.ops / 3 + 1, 0, 1);
  endtask

  // ===========================================================================
  // Protocol model and review cases: common steps
  // ===========================================================================
  task start_watch();
    watch = new(vif);
    fork
      forever begin
        @(posedge vif.clk_i);
        #2 watch.gate();
        #6 watch.sample();
      end
    join_none
  endtask

  task setup_protocol(int unsigned latency);
    setup_bare();
    cfg.l2_latency_min = latency;
    cfg.l2_latency_max = latency;
    cfg.issue_rate     = 1000;
    start_watch();
    tick(12);
  endtask

  function tnl_l2_line home_line(logic [XLEN-1:0] vaddr);
    return home.line_state(va_line(vaddr));
  endfunction

  // Ops done and no L2 traffic open, without the margins of wait_settled
  task settle_quick(int unsigned limit, string what);
    int unsigned waited = 0;
    wait_idle(limit, what);
    while (!home.quiet()) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: L2 traffic still open after %0d cycles", what, limit));
        return;
      end
    end
    tick(4);
  endtask

  // A load that settles alone, so that installs happen in program order
  task load_settled(logic [XLEN-1:0] vaddr, string label);
    core.push(core.new_op(0, vaddr, SIZE_8, 0, 0, label));
    settle_quick(3000, label);
  endtask

  // Wait until the home has accepted a request for a line, counting from a base
  task wait_request(logic [XLEN-1:0] vaddr, int unsigned base, int unsigned limit, string what);
    int unsigned waited = 0;
    while (home_line(vaddr).request_count <= base) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: no request for line %h within %0d cycles", what, vaddr & ~64'h3f, limit));
        return;
      end
    end
  endtask

  // Queue a transaction of another hart built by the test
  function void queue_other(tnl_l2_txn txn);
    tnl_l2_line state = home.line_state(txn.line);
    state.waiting.push_back(txn);
    home.mark_busy(txn.line);
  endfunction

  task wait_txn(tnl_l2_txn txn, int unsigned limit, string what);
    int unsigned waited = 0;
    while (!txn.done) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: access of the other hart to line %h not performed within %0d cycles", what, {txn.line, 6'b0}, limit));
        return;
      end
    end
  endtask

  // Take a line back from the cache so that home memory holds its final value
  task take_back(logic [XLEN-1:0] vaddr, string what);
    tnl_l2_txn txn = home.add_virtual(TXN_INVALIDATE, va_line(vaddr), home.ports);
    wait_txn(txn, 2000, what);
  endtask

  function logic [63:0] memory_word(logic [XLEN-1:0] vaddr);
    logic [511:0] data = home.memory.read_line(va_line(vaddr));
    return data[64*vaddr[5:3]+:64];
  endfunction

  function logic [63:0] line_word(logic [511:0] data, int unsigned word);
    return data[64*word+:64];
  endfunction

  // Bring a line into the cache in E (or M), retrying over the slots of a set
  task own_clean(logic [XLEN-1:0] base, int unsigned set, output logic [XLEN-1:0] vaddr, output int unsigned slot);
    vaddr = '0;
    for (slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
      logic [XLEN-1:0] candidate = set_address(base, set, slot);
      load_settled(candidate, "own");
      if (home_line(candidate).dir[0] == DIR_OWNED) begin
        vaddr = candidate;
        return;
      end
    end
    tb_fail($sformatf("no line of set %0d was granted in E after %0d loads", set, DEF_DCACHE_WAYS));
  endtask

  // Bring a line into the cache in S
  task share_line(logic [XLEN-1:0] vaddr, string what);
    home_line(vaddr).other_copy = 1'b1;
    load_settled(vaddr, what);
    if (home_line(vaddr).dir[0] != DIR_S) tb_fail($sformatf("%s: line %h is %s after a shared grant", what, vaddr & ~64'h3f, home_line(vaddr).dir[0].name()));
  endtask

  // Snoop response to the first snoop of a line after a cycle, failing when none
  function tnl_l2_event snoop_answer(logic [XLEN-1:0] vaddr, longint after, string what, output tnl_l2_event snoop);
    tnl_l2_event answer = null;
    snoop = watch.first(CHAN_SNP, -1, va_line(vaddr), after);
    if (snoop == null) begin
      tb_fail($sformatf("%s: no snoop of line %h was sent%s", what, vaddr & ~64'h3f, watch.history(va_line(vaddr), after)));
      return null;
    end
    answer = watch.response_to(snoop);
    if (answer == null) tb_fail($sformatf("%s: %s has no response", what, snoop.describe()));
    return answer;
  endfunction

  task check_grant_acks(string what);
    string error = watch.grant_ack_errors();
    if (error != "") tb_fail($sformatf("%s: %s", what, error));
  endtask

  // ===========================================================================
  // snoop_sent_evict: snoop of a line whose Evict left and has no WbAck yet
  // ===========================================================================
  // The Evict is held on RSP until the other hart's ReadShared starts at the
  // home. Offset is the start of that transaction minus the first cycle the
  // Evict can leave, so at 0 the snoop meets an Evict sent in the same cycle.
  task test_snoop_sent_evict();
    logic [XLEN-1:0] base = 64'h8090_0000;
    int unsigned     covered = 0;
    setup_protocol(20);
    cfg.grant_m_rate = 0;
    home.wback_delay = 60;
    for (int offset = -3; offset <= 2 && !failed; offset++) begin
      int unsigned     set = 4 + 3 * (offset + 3);
      logic [XLEN-1:0] line_va = '0;
      int unsigned     slot = 0;
      tnl_l2_txn       other = null;
      tnl_l2_event     evict = null;
      tnl_l2_event     snoop = null;
      tnl_l2_event     answer = null;
      longint          start = -1;
      bit              offered = 1'b0;
      own_clean(base, set, line_va, slot);
      if (failed) return;
      start = cycle;
      watch.hold_message(RSP_EVICT, va_line(line_va));
      for (int miss = 0; miss < 3 * int'(DEF_DCACHE_WAYS) && !offered; miss++) begin
        core.push(core.new_op(0, set_address(base, set, 16 + miss), SIZE_8, 0, 0, "evicts"));
        for (int waited = 0; waited < 300 && !offered; waited++) begin
          tick();
          offered = watch.held_offered();
        end
      end
      if (!offered) begin
        tb_fail($sformatf("snoop_sent_evict offset %0d: line %h was never evicted", offset, line_va));
        return;
      end
      if (offset <= 0) begin
        other = home.add_virtual(TXN_VIRTUAL_READ, va_line(line_va), 1);
        tick(-offset);
        watch.hold_one = 1'b0;
      end else begin
        watch.hold_one = 1'b0;
        tick(offset);
        other = home.add_virtual(TXN_VIRTUAL_READ, va_line(line_va), 1);
      end
      wait_txn(other, 2000, "snoop_sent_evict");
      wait_settled(3000, "snoop_sent_evict");
      evict = watch.first(CHAN_RSP, RSP_EVICT, va_line(line_va), start);
      snoop = watch.first(CHAN_SNP, -1, va_line(line_va), start);
      if (evict == null) begin
        tb_fail($sformatf("snoop_sent_evict offset %0d: no Evict of %h%s", offset, line_va, watch.history(va_line(line_va), start)));
        return;
      end
      if (snoop != null) begin
        answer = watch.response_to(snoop);
        if (answer == null) begin
          tb_fail($sformatf("snoop_sent_evict offset %0d: %s has no response", offset, snoop.describe()));
          return;
        end
        if (answer.shared || answer.has_data) begin
          tb_fail($sformatf("snoop_sent_evict offset %0d: snoop of an evicted clean line answered shared %0d data %0d, expected I without data",
                            offset, answer.shared, answer.has_data));
        end
        if (answer.cycle <= evict.cycle) tb_fail($sformatf("snoop_sent_evict offset %0d: snoop response in cycle %0d ahead of the Evict in cycle %0d on RSP",
                                                          offset, answer.cycle, evict.cycle));
        if (snoop.cycle >= evict.cycle && watch.wback_of(evict) != null && snoop.cycle < watch.wback_of(evict).cycle) covered++;
      end
      if (watch.wback_of(evict) == null) tb_fail($sformatf("snoop_sent_evict offset %0d: no WbAck for the Evict of %h", offset, line_va));
      tb_info($sformatf("snoop_sent_evict offset %0d: Evict sent cycle %0d, snoop %s, WbAck cycle %0d", offset, evict.cycle,
                        snoop == null ? "not sent" : $sformatf("taken cycle %0d", snoop.cycle),
                        watch.wback_of(evict) == null ? -1 : watch.wback_of(evict).cycle));
      // The other hart read the line, and this hart reads it again
      load_settled(line_va + 8, "reload");
    end
    tb_info($sformatf("snoop_sent_evict: %0d of 6 offsets snooped the line after its Evict was sent and before its WbAck", covered));
    if (covered == 0) tb_fail("snoop_sent_evict: no snoop reached a line whose Evict was sent and not yet acknowledged");
  endtask

  // ===========================================================================
  // snoop_unsent_wb: snoop takes a dirty victim from the WBB
  // ===========================================================================
  // RSP is refused while misses evict a set of dirty lines, so the first
  // victim waits on RSP and the next ones wait in the WBB unsent. The block
  // takes few snoops while RSP is refused, so each round snoops one line of
  // the set, a different one in each fresh set with the same history.
  task test_snoop_unsent_wb();
    logic [XLEN-1:0] base = 64'h80a0_0000;
    int unsigned     covered = 0;
    setup_protocol(10);
    for (int round = 0; round < int'(DEF_DCACHE_WAYS) && !failed; round++) begin
      int unsigned               set = 10 + 5 * round;
      logic [XLEN-1:0]           target = set_address(base, set, round);
      logic [LINE_ADDR_BITS-1:0] line = va_line(target);
      tnl_l2_txn                 other = null;
      tnl_l2_event               snoop = null;
      tnl_l2_event               answer = null;
      tnl_l2_event               writeback = null;
      tnl_l2_event               evict = null;
      longint                    start = -1;
      int unsigned               requests_base = 0;
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) begin
        core.push(core.new_op(1, set_address(base, set, slot) + 8 * slot, SIZE_8, 0, 0, "dirty"));
        wait_settled(4000, "snoop_unsent_wb warm-up");
      end
      start = cycle;
      requests_base = home.requests;
      watch.hold_all_rsp = 1'b1;
      for (int slot = 0; slot < 6; slot++) core.push(core.new_op(0, set_address(base, set, 8 + slot), SIZE_8, 0, 0, "miss"));
      for (int waited = 0; waited < 400 && home.requests < requests_base + 3; waited++) tick();
      tick(20);
      other = home.add_virtual(TXN_VIRTUAL_READ, line, 1);
      tick(40);
      watch.hold_all_rsp = 1'b0;
      wait_txn(other, 3000, "snoop_unsent_wb");
      wait_settled(4000, "snoop_unsent_wb");
      answer    = snoop_answer(target, start, "snoop_unsent_wb", snoop);
      writeback = watch.first(CHAN_RSP, RSP_WRITEBACK, line, start);
      evict     = watch.first(CHAN_RSP, RSP_EVICT, line, start);
      if (answer == null) return;
      if (answer.has_data && !answer.shared) begin
        // Taken from the WBB: an Evict follows the data, never a WriteBack
        covered++;
        if (writeback != null) tb_fail($sformatf("snoop_unsent_wb: line %h answered I with data and still written back%s", target, watch.history(line, start)));
        if (evict == null || evict.cycle <= answer.cycle) begin
          tb_fail($sformatf("snoop_unsent_wb: line %h answered I with data but no Evict followed the response%s", target, watch.history(line, start)));
        end else if (watch.wback_of(evict) == null) begin
          tb_fail($sformatf("snoop_unsent_wb: no WbAck for the Evict of %h", target));
        end
      end else if (writeback != null) begin
        if (answer.has_data || answer.shared || answer.cycle <= writeback.cycle) begin
          tb_fail($sformatf("snoop_unsent_wb: line %h written back, then answered shared %0d data %0d%s", target, answer.shared,
                            answer.has_data, watch.history(line, start)));
        end
      end else if (!(answer.has_data && answer.shared)) begin
        tb_fail($sformatf("snoop_unsent_wb: dirty line %h answered shared %0d data %0d without a WriteBack%s", target, answer.shared,
                          answer.has_data, watch.history(line, start)));
      end
      tb_info($sformatf("snoop_unsent_wb round %0d: line %h snooped in cycle %0d, %s", round, target, snoop.cycle,
                        (answer.has_data && !answer.shared) ? "answered I with its data from the WBB, then Evict" :
                        (writeback != null) ? "written back first, then answered I" : "still in the cache, answered S with data"));

      // The other hart read the line, and this hart reads the set again
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) core.push(core.new_op(0, set_address(base, set, slot) + 8 * slot, SIZE_8, 0, 0, "read back"));
      wait_settled(4000, "snoop_unsent_wb read back");
    end
    tb_info($sformatf("snoop_unsent_wb: %0d dirty victims answered from the WBB, home counted %0d snooped victims", covered, home.snooped_victims));
    if (covered == 0) tb_fail("snoop_unsent_wb: no snoop took a dirty victim from the WBB before its WriteBack was sent");
  endtask

  // ===========================================================================
  // upgrade_takes_data, snoop_on_upgrade: an S copy lost under its Upgrade
  // ===========================================================================
  // held_req: REQ is held off, so the Upgrade waits offered on REQ while the
  // other hart's ReadUnique is served. Otherwise the Upgrade is accepted and
  // the other hart's request is put ahead of it at the home.
  task upgrade_lost(bit held_req, int variant, logic [XLEN-1:0] line_va, output bit covered);
    tnl_l2_line      state = home_line(line_va);
    int unsigned     word = variant % 7;
    tnl_op           store = null;
    tnl_l2_txn       other = null;
    tnl_l2_event     upgrade = null;
    tnl_l2_event     grant = null;
    tnl_l2_event     snoop = null;
    tnl_l2_event     answer = null;
    longint          start = -1;
    int unsigned     requests = 0;
    string           what = held_req ? "upgrade_takes_data" : "snoop_on_upgrade";
    covered = 1'b0;
    share_line(line_va, what);
    if (failed) return;
    start    = cycle;
    requests = state.request_count;
    store = core.new_op(1, line_va + 8 * word, SIZE_8, 0, 0, "upgrading");
    other = new();
    other.kind       = (variant % 2 == 0) ? TXN_VIRTUAL_WRITE : TXN_INVALIDATE;
    other.hart       = 1;
    other.line       = va_line(line_va);
    other.write_mask = 64'hff << (8 * (word + 1));
    if (held_req) begin
      bit offered = 1'b0;
      home.hold_requests = 1'b1;
      core.push(store);
      for (int waited = 0; waited < 400 && !offered; waited++) begin
        tick();
        offered = vif.l2_req_valid && vif.l2_req.op == REQ_UPGRADE && line_of(vif.l2_req.addr) == va_line(line_va);
      end
      if (!offered) begin
        home.hold_requests = 1'b0;
        tb_fail($sformatf("%s %0d: no Upgrade for %h offered on REQ", what, variant, line_va));
        return;
      end
      tick(5 * variant);
      state.waiting.push_back(other);
      home.mark_busy(other.line);
      wait_txn(other, 1000, what);
      tick(3);
      home.hold_requests = 1'b0;
    end else begin
      core.push(store);
      wait_request(line_va, requests, 400, what);
      if (failed) return;
      // The Upgrade is queued at the home and starts in the next cycle, so
      // the other hart's request is put ahead of it now
      state.waiting.push_front(other);
      home.mark_busy(other.line);
      wait_txn(other, 1000, what);
    end
    wait_settled(3000, what);

    upgrade = watch.first(CHAN_REQ, REQ_UPGRADE, va_line(line_va), start);
    answer  = snoop_answer(line_va, start, what, snoop);
    if (upgrade == null || answer == null) begin
      tb_fail($sformatf("%s %0d: Upgrade or snoop of %h missing%s", what, variant, line_va, watch.history(va_line(line_va), start)));
      return;
    end
    grant = watch.grant_of(upgrade);
    if (answer.shared || answer.has_data) tb_fail($sformatf("%s %0d: SnpInvalidate of the S copy answered shared %0d data %0d", what, variant, answer.shared, answer.has_data));
    if (grant == null || grant.channel != CHAN_GNT || grant.error) begin
      tb_fail($sformatf("%s %0d: the Upgrade of %h was not answered with GrantData%s", what, variant, line_va, watch.history(va_line(line_va), start)));
      return;
    end
    covered = 1'b1;
    if (!(grant.state inside {MESI_E, MESI_M})) tb_fail($sformatf("%s %0d: GrantData for the Upgrade in %s", what, variant, grant.state.name()));
    if (watch.grant_ack_of(grant) == null) tb_fail($sformatf("%s %0d: no GrantAck for the GrantData of the Upgrade", what, variant));
    if (watch.count(CHAN_REQ, -1, va_line(line_va), start) != 1) begin
      tb_fail($sformatf("%s %0d: the Upgrade of %h was followed by another request%s", what, variant, line_va, watch.history(va_line(line_va), start)));
    end
    if (!held_req && !(snoop.cycle > upgrade.cycle && snoop.cycle < grant.cycle)) begin
      tb_fail($sformatf("%s %0d: the snoop in cycle %0d did not arrive between the Upgrade in cycle %0d and its grant in cycle %0d",
                        what, variant, snoop.cycle, upgrade.cycle, grant.cycle));
    end
    tb_info($sformatf("%s %0d: Upgrade cycle %0d, snoop taken cycle %0d answered cycle %0d, GrantData %s cycle %0d",
                      what, variant, upgrade.cycle, snoop.cycle, answer.cycle, grant.state.name(), grant.cycle));

    // The line is M with both writes: loads hit, and another store needs no request
    start = cycle;
    core.push(core.new_op(0, line_va + 8 * word, SIZE_8, 0, 0, "own store"));
    core.push(core.new_op(0, line_va + 8 * (word + 1), SIZE_8, 0, 0, "other write"));
    core.push(core.new_op(1, line_va + 56, SIZE_8, 0, 0, "line is M"));
    wait_settled(3000, what);
    if (watch.count(CHAN_REQ, -1, va_line(line_va), start) != 0 || state.dir[0] != DIR_OWNED) begin
      tb_fail($sformatf("%s %0d: line %h is %s after the grant, or needed a request%s", what, variant, line_va, state.dir[0].name(),
                        watch.history(va_line(line_va), start)));
    end
  endtask

  task test_upgrade_lost(bit held_req);
    logic [XLEN-1:0] base = held_req ? 64'h80b0_0000 : 64'h80b4_0000;
    int unsigned     covered = 0;
    setup_protocol(30);
    for (int variant = 0; variant < 4 && !failed; variant++) begin
      bit reached = '0;
      upgrade_lost(held_req, variant, base + 64'(variant) * 64'h1040, reached);
      covered += reached;
    end
    check_grant_acks(held_req ? "upgrade_takes_data" : "snoop_on_upgrade");
    tb_info($sformatf("%s: %0d of 4 Upgrades answered with GrantData after a snoop took the S copy",
                      held_req ? "upgrade_takes_data" : "snoop_on_upgrade", covered));
    if (covered != 4 && !failed) tb_fail("upgrade lost: not every variant reached an Upgrade answered with GrantData");
  endtask

  // ===========================================================================
  // upgrade_way_kept: allocation in a set whose PLRU points at an S way with
  // an Upgrade pending
  // ===========================================================================
  // The design's PLRU is not visible, so each touch order is first played on
  // two fresh sets: without a store, and with the store completed. When both
  // evict the same line j, the order leaves PLRU on j, and a third fresh set
  // plays it with the Upgrade of j held at the home during the miss.
  task fill_pattern(logic [XLEN-1:0] base, int unsigned set, int unsigned order[$]);
    for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) share_line(set_address(base, set, slot), "upgrade_way_kept install");
    foreach (order[i]) load_settled(set_address(base, set, order[i]) + 16, "upgrade_way_kept touch");
  endtask

  // Miss on a new line of the set and return the slot of the line it evicts
  task evicted_slot(logic [XLEN-1:0] base, int unsigned set, output int slot);
    longint start = cycle;
    slot = -1;
    core.push(core.new_op(0, set_address(base, set, DEF_DCACHE_WAYS), SIZE_8, 0, 0, "upgrade_way_kept miss"));
    wait_settled(3000, "upgrade_way_kept miss");
    for (int k = 0; k < int'(DEF_DCACHE_WAYS); k++) begin
      logic [LINE_ADDR_BITS-1:0] line = va_line(set_address(base, set, k));
      if (watch.first(CHAN_RSP, RSP_EVICT, line, start) != null || watch.first(CHAN_RSP, RSP_WRITEBACK, line, start) != null) slot = k;
    end
  endtask

  task test_upgrade_way_kept();
    logic [XLEN-1:0] base = 64'h80c0_0000;
    int unsigned     covered = 0;
    int unsigned     orders[4][8] = '{'{0, 1, 2, 3, 4, 5, 6, 7}, '{7, 6, 5, 4, 3, 2, 1, 0}, '{0, 2, 4, 6, 1, 3, 5, 7}, '{3, 6, 1, 4, 7, 2, 5, 0}};
    setup_protocol(20);
    for (int pattern = 0; pattern < 4 && !failed; pattern++) begin
      int unsigned     order[$] = {};
      int              plain_slot = 0;
      int              stored_slot = 0;
      int unsigned     set = 20 + 4 * pattern;
      logic [XLEN-1:0] target = '0;
      tnl_l2_line      state = null;
      tnl_l2_event     upgrade = null;
      tnl_l2_event     grant = null;
      tnl_l2_event     miss = null;
      longint          start = -1;
      for (int i = 1; i < 8; i++) order.push_back(orders[pattern][i] % DEF_DCACHE_WAYS);

      // Calibration without the store
      fill_pattern(base, set, order);
      evicted_slot(base, set, plain_slot);
      if (plain_slot < 0) begin
        tb_fail($sformatf("upgrade_way_kept pattern %0d: the miss in set %0d evicted no line of the set", pattern, set));
        return;
      end

      // Calibration with the store done before the miss
      fill_pattern(base, set + 1, order);
      core.push(core.new_op(1, set_address(base, set + 1, plain_slot) + 24, SIZE_8, 0, 0, "upgrade_way_kept store"));
      wait_settled(3000, "upgrade_way_kept store");
      evicted_slot(base, set + 1, stored_slot);

      // The case: the miss allocates while the Upgrade of that line waits
      fill_pattern(base, set + 2, order);
      target = set_address(base, set + 2, plain_slot);
      state  = home_line(target);
      state.hold_grant = 1'b1;
      start = cycle;
      core.push(core.new_op(1, target + 24, SIZE_8, 0, 0, "upgrading"));
      wait_request(target, state.request_count, 400, "upgrade_way_kept");
      core.push(core.new_op(0, set_address(base, set + 2, DEF_DCACHE_WAYS), SIZE_8, 0, 0, "allocates"));
      for (int waited = 0; waited < 300 && watch.first(CHAN_ACK_OUT, -1, va_line(set_address(base, set + 2, DEF_DCACHE_WAYS)), start) == null; waited++) tick();
      tick(20);
      if (watch.first(CHAN_RSP, -1, va_line(target), start) != null) begin
        tb_fail($sformatf("upgrade_way_kept pattern %0d: line %h with its Upgrade pending left the cache%s", pattern, target, watch.history(va_line(target), start)));
      end
      miss = watch.first(CHAN_REQ, -1, va_line(set_address(base, set + 2, DEF_DCACHE_WAYS)), start);
      state.hold_grant = 1'b0;
      wait_settled(3000, "upgrade_way_kept");
      upgrade = watch.first(CHAN_REQ, REQ_UPGRADE, va_line(target), start);
      grant = (upgrade != null) ? watch.grant_of(upgrade) : null;
      if (upgrade == null || grant == null || grant.channel != CHAN_ACK_IN) begin
        tb_fail($sformatf("upgrade_way_kept pattern %0d: the Upgrade of %h was not answered with Grant%s", pattern, target, watch.history(va_line(target), start)));
        return;
      end
      if (miss == null || miss.cycle < upgrade.cycle || miss.cycle > grant.cycle) begin
        tb_fail($sformatf("upgrade_way_kept pattern %0d: the miss did not allocate while the Upgrade waited (miss %0d, Upgrade %0d, Grant %0d)",
                          pattern, miss == null ? -1 : miss.cycle, upgrade.cycle, grant.cycle));
      end
      if (state.dir[0] != DIR_OWNED) tb_fail($sformatf("upgrade_way_kept pattern %0d: line %h is %s after its Grant", pattern, target, state.dir[0].name()));
      start = cycle;
      core.push(core.new_op(0, target + 24, SIZE_8, 0, 0, "read back"));
      core.push(core.new_op(1, target + 32, SIZE_8, 0, 0, "line is M"));
      wait_settled(3000, "upgrade_way_kept read back");
      if (watch.count(CHAN_REQ, -1, va_line(target), start) != 0) tb_fail($sformatf("upgrade_way_kept pattern %0d: line %h was requested again after its Grant", pattern, target));
      tb_info($sformatf("upgrade_way_kept pattern %0d: PLRU victim slot %0d without the store, %0d with it, Upgrade kept its way", pattern, plain_slot, stored_slot));
      if (stored_slot == plain_slot) covered++;
    end
    tb_info($sformatf("upgrade_way_kept: %0d of 4 touch orders left PLRU on the S way in both calibrations", covered));
    if (covered == 0) tb_fail("upgrade_way_kept: no allocation met PLRU pointing at the way of the pending Upgrade");
  endtask

  // ===========================================================================
  // request_after_wback: miss on an S line right after its Evict
  // ===========================================================================
  task test_request_after_wback();
    logic [XLEN-1:0] base = 64'h80d0_0000;
    int unsigned     covered = 0;
    setup_protocol(20);
    home.wback_delay = 60;
    for (int round = 0; round < 4 && !failed; round++) begin
      int unsigned     set = 8 + 5 * round;
      logic [XLEN-1:0] target = set_address(base, set, round % DEF_DCACHE_WAYS);
      tnl_l2_event     evict = null;
      tnl_l2_event     wback = null;
      tnl_l2_event     request = null;
      tnl_l2_event     grant = null;
      tnl_op           reload = null;
      longint          start = -1;
      for (int slot = 0; slot < int'(DEF_DCACHE_WAYS); slot++) share_line(set_address(base, set, slot), "request_after_wback");
      start = cycle;
      evict = null;
      for (int miss = 0; miss < 3 * int'(DEF_DCACHE_WAYS) && evict == null; miss++) begin
        core.push(core.new_op(0, set_address(base, set, 16 + miss), SIZE_8, 0, 0, "evicts"));
        for (int waited = 0; waited < 300 && evict == null; waited++) begin
          tick();
          evict = watch.first(CHAN_RSP, RSP_EVICT, va_line(target), start);
        end
      end
      if (evict == null) begin
        tb_fail($sformatf("request_after_wback round %0d: line %h was never evicted", round, target));
        return;
      end
      reload = core.new_op(0, target + 8, SIZE_8, 0, 0, "at once");
      core.push(reload);
      wait_settled(3000, "request_after_wback");
      wback   = watch.wback_of(evict);
      request = watch.first(CHAN_REQ, -1, va_line(target), evict.cycle);
      if (wback == null || request == null) begin
        tb_fail($sformatf("request_after_wback round %0d: WbAck or new request of %h missing%s", round, target, watch.history(va_line(target), start)));
        return;
      end
      grant = watch.grant_of(request);
      if (request.cycle <= wback.cycle) tb_fail($sformatf("request_after_wback round %0d: %s before the WbAck in cycle %0d", round, request.describe(), wback.cycle));
      if (request.op != REQ_READ_SHARED) tb_fail($sformatf("request_after_wback round %0d: the miss sent %s", round, request.describe()));
      if (grant == null || grant.channel != CHAN_GNT || grant.error) tb_fail($sformatf("request_after_wback round %0d: %s had no normal grant", round, request.describe()));
      tb_info($sformatf("request_after_wback round %0d: Evict cycle %0d, load issued cycle %0d, WbAck cycle %0d, ReadShared cycle %0d",
                        round, evict.cycle, reload.issue_cycle, wback.cycle, request.cycle));
      if (reload.issue_cycle >= 0 && reload.issue_cycle < wback.cycle) covered++;
    end
    tb_info($sformatf("request_after_wback: %0d of 4 misses waited for the WbAck of their line", covered));
    if (covered == 0) tb_fail("request_after_wback: no miss was issued before the WbAck of its evicted line");
  endtask

  // ===========================================================================
  // grant_ack_order: another hart's request waits at the home for GrantAck
  // ===========================================================================
  task test_grant_ack_order();
    logic [XLEN-1:0] base = 64'h80e0_0000;
    int unsigned     covered = 0;
    setup_protocol(20);
    cfg.ack_out_delay = 24;
    for (int variant = 0; variant < 6 && !failed; variant++) begin
      logic [XLEN-1:0] line_va = base + 64'(variant) * 64'h1040;
      tnl_l2_line      state = home_line(line_va);
      bit              upgrade = (variant < 4);
      tnl_l2_txn       other = null;
      tnl_l2_event     request = null;
      tnl_l2_event     grant = null;
      tnl_l2_event     ack = null;
      tnl_l2_event     snoop = null;
      longint          start = -1;
      if (upgrade) share_line(line_va, "grant_ack_order");
      if (failed) return;
      start = cycle;
      core.push(core.new_op(!upgrade ? variant[0] : 1'b1, line_va + 8 * variant, SIZE_8, 0, 0, "granted"));
      wait_request(line_va, state.request_count, 400, "grant_ack_order");
      other = home.add_virtual(variant % 2 ? TXN_VIRTUAL_READ : TXN_VIRTUAL_WRITE, va_line(line_va), 1);
      wait_txn(other, 2000, "grant_ack_order");
      wait_settled(3000, "grant_ack_order");
      request = watch.first(CHAN_REQ, -1, va_line(line_va), start);
      grant   = (request != null) ? watch.grant_of(request) : null;
      ack     = (grant != null) ? watch.grant_ack_of(grant) : null;
      snoop   = watch.first(CHAN_SNP, -1, va_line(line_va), start);
      if (request == null || grant == null || ack == null) begin
        tb_fail($sformatf("grant_ack_order %0d: request, grant or GrantAck of %h missing%s", variant, line_va, watch.history(va_line(line_va), start)));
        return;
      end
      if (upgrade && (request.op != REQ_UPGRADE || grant.channel != CHAN_ACK_IN)) tb_fail($sformatf("grant_ack_order %0d: expected an Upgrade answered with Grant%s", variant, watch.history(va_line(line_va), start)));
      if (snoop != null && snoop.cycle <= ack.cycle) tb_fail($sformatf("grant_ack_order %0d: %s before the GrantAck in cycle %0d", variant, snoop.describe(), ack.cycle));
      if (snoop != null && ack.cycle > grant.last_cycle) covered++;
      tb_info($sformatf("grant_ack_order %0d: %s, grant cycle %0d, GrantAck cycle %0d, other hart's snoop %s", variant, request.describe(), grant.last_cycle,
                        ack.cycle, snoop == null ? "none" : $sformatf("cycle %0d", snoop.cycle)));
      core.push(core.new_op(0, line_va + 8 * variant, SIZE_8, 0, 0, "read back"));
      wait_settled(3000, "grant_ack_order");
    end
    check_grant_acks("grant_ack_order");
    tb_info($sformatf("grant_ack_order: %0d of 6 requests of the other hart were held at the home until the GrantAck", covered));
    if (covered == 0) tb_fail("grant_ack_order: no request of another hart waited at the home for a GrantAck");
  endtask

  // ===========================================================================
  // corr_s2_invalidate, corr_marked_load: an invalidation between two loads
  // of one line that executed out of order
  // ===========================================================================
  // Offset is the cycle the other hart's write starts at the home minus the
  // release of the younger load L1. Across the in-pipe sweep, the first offset
  // at which L1 still reads the old value, next to one at which it misses,
  // puts the invalidation in the cycle of L1's S2.
  task test_corr(bit marked);
    logic [XLEN-1:0] base = marked ? 64'h80f8_0000 : 64'h80f0_0000;
    string           what = marked ? "corr_marked_load" : "corr_s2_invalidate";
    int              offsets[$] = {};
    int              outcome[int];
    int unsigned     covered = 0;
    int unsigned     flushes = 0;
    setup_protocol(20);
    if (marked) offsets = '{8, 10, 12, 16, 24, 40};
    else for (int offset = -6; offset <= 6; offset++) offsets.push_back(offset);
    foreach (offsets[k]) begin
      int              offset = offsets[k];
      logic [XLEN-1:0] address = base + 64'(k) * 64'h1040;
      tnl_op           warm = core.new_op(0, address, SIZE_8, 0, 0, "warm");
      tnl_op           older = core.new_op(0, address, SIZE_8, 0, 0, "L0");
      tnl_op           younger = core.new_op(0, address, SIZE_8, 0, 0, "L1");
      tnl_op           older_done = null;
      tnl_op           younger_done = null;
      tnl_l2_txn       write = new();
      tnl_l2_event     snoop = null;
      logic [63:0]     old_value = '0;
      logic [63:0]     new_value = '0;
      longint          start = -1;
      longint          request_cycle = -1;
      if (failed) return;
      core.push(warm);
      wait_settled(3000, what);
      warm = done_op(warm, what);
      if (warm == null) return;
      old_value = warm.wb_data;
      new_value = ~old_value;
      write.kind       = TXN_VIRTUAL_WRITE;
      write.hart       = 1;
      write.line       = va_line(address);
      write.write_mask = 64'hff << (8 * address[5:3]);
      write.use_data   = 1'b1;
      write.write_data = '0;
      write.write_data[64*address[5:3]+:64] = new_value;

      start = cycle;
      older.hold_load   = 1'b1;
      younger.hold_load = 1'b1;
      core.push(older);
      core.push(younger);
      for (int waited = 0; waited < 200 && !younger.tags_known; waited++) tick();
      tick(3);
      if (marked) begin
        younger.hold_load = 1'b0;
        wait_op(younger, 200, what, 1);
        tick(offset);
        queue_other(write);
      end else if (offset >= 0) begin
        younger.hold_load = 1'b0;
        tick(offset);
        queue_other(write);
      end else begin
        queue_other(write);
        tick(-offset);
        younger.hold_load = 1'b0;
      end
      wait_txn(write, 2000, what);
      tick(5);
      older.hold_load = 1'b0;
      wait_settled(3000, what);

      older_done   = done_op(older, what);
      younger_done = done_op(younger, what);
      snoop        = watch.first(CHAN_SNP, SNP_INVALIDATE, va_line(address), start);
      if (older_done == null || younger_done == null || snoop == null) begin
        tb_fail($sformatf("%s offset %0d: a load did not commit or no snoop was sent", what, offset));
        return;
      end
      foreach (core.requests[i]) begin
        if (core.requests[i].serial == int'(younger.serial) && core.requests[i].cause == FLUSH_LOAD_LOAD && request_cycle < 0) request_cycle = core.requests[i].cycle;
      end
      outcome[offset] = (younger.wb_valid && younger.wb_data == old_value) ? 1 : 0;
      tb_info($sformatf("%s offset %0d: L1 issued cycle %0d, snoop taken cycle %0d, L1 first read %s, L0 read %s in cycle %0d, load-load flush request %s",
                        what, offset, younger.issue_cycle, snoop.cycle,
                        !younger.wb_valid ? "nothing" : (outcome[offset] ? "the old value" : "the new value"),
                        older_done.wb_data == new_value ? "the new value" : "the old value", older_done.complete_cycle,
                        request_cycle < 0 ? "none" : $sformatf("cycle %0d", request_cycle)));
      if (older_done.wb_data != new_value) tb_fail($sformatf("%s offset %0d: L0 executed after the other hart's write and read %h, expected %h", what, offset, older_done.wb_data, new_value));
      if (younger_done.wb_data != new_value) tb_fail($sformatf("%s offset %0d: L1 committed with %h after L0 read the new value %h", what, offset, younger_done.wb_data, new_value));
      if (outcome[offset] == 1) begin
        if (request_cycle < 0) begin
          tb_fail($sformatf("%s offset %0d: L1 read the old value and L0 the new one, and no load-load flush request named L1", what, offset));
        end else begin
          flushes++;
          if (request_cycle != older.issue_cycle + 4 && request_cycle != older_done.complete_cycle) begin
            tb_fail($sformatf("%s offset %0d: load-load flush request in cycle %0d, expected two cycles after an S2 pass of L0 (issued cycle %0d, completed cycle %0d)",
                              what, offset, request_cycle, older.issue_cycle, older_done.complete_cycle));
          end
        end
        if (marked && younger.wb_cycle < snoop.cycle && request_cycle >= 0) covered++;
      end
    end
    if (!marked) begin
      for (int offset = -5; offset <= 6; offset++) begin
        if (outcome.exists(offset - 1) && outcome.exists(offset) && outcome[offset - 1] == 0 && outcome[offset] == 1) covered++;
      end
    end
    tb_info($sformatf("%s: %0d load-load flush requests named L1, %0d covering offsets", what, flushes, covered));
    if (covered == 0) begin
      tb_fail(marked ? "corr_marked_load: no executed younger load was marked and flushed"
                     : "corr_s2_invalidate: the sweep never moved from a missing L1 to one reading the old value in adjacent cycles");
    end
    if (!marked && !failed) corr_evict_sweep();
  endtask

  // The same case with Y evicted by a miss to its set. Y is installed first
  // and the other ways are touched after it, so PLRU points at Y. Offset is
  // the issue of the evicting miss minus the release of L1.
  task corr_evict_sweep();
    logic [XLEN-1:0] base = 64'h80f4_0000;
    int              outcome[int];
    int unsigned     covered = 0;
    for (int offset = -8; offset <= 0 && !failed; offset++) begin
      int unsigned     set = 20 + (offset + 10);
      logic [XLEN-1:0] address = set_address(base, set, 0) + 8;
      tnl_op           warm = core.new_op(0, address, SIZE_8, 0, 0, "Y first");
      tnl_op           older = core.new_op(0, address, SIZE_8, 0, 0, "L0");
      tnl_op           younger = core.new_op(0, address, SIZE_8, 0, 0, "L1");
      tnl_op           miss = core.new_op(0, set_address(base, set, DEF_DCACHE_WAYS), SIZE_8, 0, 0, "evicts Y");
      tnl_op           older_done = null;
      tnl_op           younger_done = null;
      tnl_l2_txn       write = new();
      tnl_l2_event     evict = null;
      logic [63:0]     old_value = '0;
      logic [63:0]     new_value = '0;
      longint          start = -1;
      longint          request_cycle = -1;
      core.push(warm);
      wait_settled(3000, "corr_s2_invalidate eviction");
      for (int slot = 1; slot < int'(DEF_DCACHE_WAYS); slot++) load_settled(set_address(base, set, slot), "fills the set");
      for (int slot = 1; slot < int'(DEF_DCACHE_WAYS); slot++) load_settled(set_address(base, set, slot) + 16, "touch");
      warm = done_op(warm, "corr_s2_invalidate eviction");
      if (warm == null) return;
      old_value = warm.wb_data;
      new_value = ~old_value;

      start = cycle;
      older.hold_load   = 1'b1;
      younger.hold_load = 1'b1;
      miss.hold_load    = 1'b1;
      core.push(older);
      core.push(younger);
      core.push(miss);
      for (int waited = 0; waited < 200 && !miss.tags_known; waited++) tick();
      tick(3);
      if (offset >= 0) begin
        younger.hold_load = 1'b0;
        tick(offset);
        miss.hold_load = 1'b0;
      end else begin
        miss.hold_load = 1'b0;
        tick(-offset);
        younger.hold_load = 1'b0;
      end
      for (int waited = 0; waited < 400 && evict == null; waited++) begin
        tick();
        evict = watch.first(CHAN_RSP, -1, va_line(address), start);
      end
      // L1 hit first and made Y the most recent way, so another line left
      if (evict == null) begin
        tb_info($sformatf("corr_s2_invalidate eviction offset %0d: L1 issued cycle %0d, miss issued cycle %0d, Y not evicted", offset, younger.issue_cycle, miss.issue_cycle));
        older.hold_load = 1'b0;
        wait_settled(3000, "corr_s2_invalidate eviction");
        continue;
      end
      write.kind       = TXN_VIRTUAL_WRITE;
      write.hart       = 1;
      write.line       = va_line(address);
      write.write_mask = 64'hff << (8 * address[5:3]);
      write.use_data   = 1'b1;
      write.write_data = '0;
      write.write_data[64*address[5:3]+:64] = new_value;
      queue_other(write);
      wait_txn(write, 2000, "corr_s2_invalidate eviction");
      tick(5);
      older.hold_load = 1'b0;
      wait_settled(3000, "corr_s2_invalidate eviction");
      older_done   = done_op(older, "corr_s2_invalidate eviction");
      younger_done = done_op(younger, "corr_s2_invalidate eviction");
      if (older_done == null || younger_done == null) return;
      foreach (core.requests[i]) begin
        if (core.requests[i].serial == int'(younger.serial) && core.requests[i].cause == FLUSH_LOAD_LOAD && request_cycle < 0) request_cycle = core.requests[i].cycle;
      end
      outcome[offset] = (younger.wb_valid && younger.wb_data == old_value) ? 1 : 0;
      tb_info($sformatf("corr_s2_invalidate eviction offset %0d: L1 issued cycle %0d, miss issued cycle %0d, %s cycle %0d, L1 first read %s, L0 read %s, load-load flush request %s",
                        offset, younger.issue_cycle, miss.issue_cycle, l2_rsp_op_e'(evict.op), evict.cycle,
                        !younger.wb_valid ? "nothing" : (outcome[offset] ? "the old value" : "the new value"),
                        older_done.wb_data == new_value ? "the new value" : "the old value",
                        request_cycle < 0 ? "none" : $sformatf("cycle %0d", request_cycle)));
      if (older_done.wb_data != new_value) tb_fail($sformatf("corr_s2_invalidate eviction offset %0d: L0 read %h after Y was evicted and written, expected %h", offset, older_done.wb_data, new_value));
      if (younger_done.wb_data != new_value) tb_fail($sformatf("corr_s2_invalidate eviction offset %0d: L1 committed with %h after L0 read the new value %h", offset, younger_done.wb_data, new_value));
      if (outcome[offset] == 1 && request_cycle < 0) tb_fail($sformatf("corr_s2_invalidate eviction offset %0d: L1 read the old value and L0 the new one, and no load-load flush request named L1", offset));
    end
    for (int offset = -7; offset <= 0; offset++) begin
      if (outcome.exists(offset - 1) && outcome.exists(offset) && outcome[offset - 1] != outcome[offset]) covered++;
    end
    tb_info($sformatf("corr_s2_invalidate eviction: %0d adjacent offsets changed between L1 reading the old value and missing", covered));
    if (covered == 0) tb_fail("corr_s2_invalidate: the eviction sweep never bracketed the eviction of Y against the S2 cycle of L1");
  endtask

  // ===========================================================================
  // drain_spin_snoop, drain_snoop_wait: snoop against the drain lock
  // ===========================================================================
  // The snoop latency of an owned line with no store traffic is the baseline.
  // A snoop in the sweep that takes longer waited on the line lock. The sweep
  // must put at least one snoop inside the drain of the round, which shows
  // as snoop data holding some but not all of its stores.
  task start_spinner();
    fork
      forever begin
        @(posedge vif.clk_i);
        if (spin_on) while (core.fetch_queue.size() < 8) core.push(core.new_op(0, spin_address, SIZE_8, 0, 0, "spin"));
      end
    join_none
  endtask

  // The other hart writes the last word of the line, cycles from the SNP
  // transfer to the first flit of the response
  task snoop_write(logic [XLEN-1:0] line_va, string what, output int latency, output tnl_l2_event answer);
    longint      start = cycle;
    tnl_l2_txn   other = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(line_va), 1);
    tnl_l2_event snoop = null;
    other.write_mask = 64'hff << 56;
    latency = -1;
    wait_txn(other, 2000, what);
    answer = snoop_answer(line_va, start, what, snoop);
    if (answer != null) latency = int'(answer.cycle - snoop.cycle);
  endtask

  // Store to the line and let it settle, so it is M and its post-fill hold is over
  task own_dirty(logic [XLEN-1:0] line_va, string what);
    core.push(core.new_op(1, line_va, SIZE_8, 0, 0, what));
    wait_settled(3000, what);
    tick(60);
  endtask

  task snoop_baseline(logic [XLEN-1:0] line_va, string what, output int baseline);
    int          samples[$] = {};
    tnl_l2_event answer = null;
    baseline = 0;
    for (int i = 0; i < 3 && !failed; i++) begin
      int latency = 0;
      own_dirty(line_va, what);
      snoop_write(line_va, what, latency, answer);
      samples.push_back(latency);
      if (latency > baseline) baseline = latency;
    end
    own_dirty(line_va, what);
    tb_info($sformatf("%s: snoop latency of an owned line with no stores %0d, %0d and %0d cycles", what, samples[0], samples[1], samples[2]));
  endtask

  task test_drain_snoop(bit one_cycle);
    logic [XLEN-1:0] line_va = 64'h8100_0040;
    string           what = one_cycle ? "drain_snoop_wait" : "drain_spin_snoop";
    int              baseline = 0;
    int unsigned     waited_rounds = 0;
    int unsigned     mid_drain = 0;
    int unsigned     over_limit = 0;
    int              longest = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    spin_address = 64'h8101_0810;
    start_spinner();
    load_settled(spin_address, "spin warm-up");
    snoop_baseline(line_va, what, baseline);
    for (int phase = 0; phase < (one_cycle ? 1 : 2) && !failed; phase++) begin
      for (int offset = 0; offset < 12 && !failed; offset += phase + 1) begin
        tnl_op       stores[$] = {};
        int          latency = 0;
        int          extra = 0;
        int unsigned in_data = 0;
        tnl_l2_event answer = null;
        for (int word = 0; word < 8; word++) begin
          mem_size_e size = (word % 3 == 1) ? SIZE_4 : SIZE_8;
          stores.push_back(core.new_op(1, line_va + 8 * ((word + offset) % 8), size, 0, 0, "drained"));
        end
        // Fill beats of other lines land on the banks during the drain
        if (phase == 1) begin
          cfg.l2_latency_min = 2;
          cfg.l2_latency_max = 6;
          for (int miss = 0; miss < 6; miss++) core.push(core.new_op(0, 64'h8102_0000 + 64'(offset) * 64'h2000 + 64'(miss) * 64'h40 + 8 * miss, SIZE_8, 0, 0, "fill"));
        end
        foreach (stores[i]) core.push(stores[i]);
        spin_on = 1'b1;
        for (int waited = 0; waited < 500 && !stores[0].committed; waited++) tick();
        if (!stores[0].committed) begin
          spin_on = 1'b0;
          tb_fail($sformatf("%s offset %0d: the first store did not commit within 500 cycles", what, offset));
          return;
        end
        tick(offset);
        snoop_write(line_va, what, latency, answer);
        spin_on = 1'b0;
        wait_settled(3000, what);
        cfg.l2_latency_min = 20;
        cfg.l2_latency_max = 20;
        if (answer == null) return;
        extra = latency - baseline;
        if (extra > 0) waited_rounds++;
        if (extra > longest) longest = extra;
        // Stores of the round whose bytes the snoop data holds
        in_data = 0;
        foreach (stores[i]) begin
          int unsigned first = stores[i].vaddr[5:0];
          bit          all = 1'b1;
          for (int b = 0; b < int'(stores[i].size_bytes()); b++) if (answer.data[8*(first+b)+:8] != stores[i].store_data[8*b+:8]) all = 1'b0;
          if (all && i != int'(in_data)) begin
            tb_fail($sformatf("%s offset %0d: snoop data holds store %0d of the round but only the %0d before it, stores drain in program order",
                              what, offset, i, in_data));
          end
          in_data += all;
        end
        if (in_data > 0 && in_data < stores.size()) mid_drain++;
        tb_info($sformatf("%s %s offset %0d: snoop answered in %0d cycles, %0d over the baseline, %0d of the 8 stores in its data",
                          what, phase ? "with fills" : "no fills", offset, latency, extra, in_data));
        if (phase == 0 && extra > (one_cycle ? 1 : 9)) begin
          over_limit++;
          tb_info($sformatf("%s offset %0d: with no fill beat the snoop waited %0d cycles on the drain, the limit is %0d",
                            what, offset, extra, one_cycle ? 1 : 9));
        end
        if (!answer.has_data) tb_fail($sformatf("%s offset %0d: snoop of the line held in M answered without data", what, offset));
        own_dirty(line_va, what);
      end
    end
    tb_info($sformatf("%s: %0d snoops met the drain part way through, %0d waited on it, longest %0d cycles over the baseline, longest snoop wait seen by the home %0d",
                      what, mid_drain, waited_rounds, longest, home.snoop_wait_max));
    if (over_limit != 0) tb_fail($sformatf("%s: %0d of 12 snoops with no fill beat waited longer on the drain than the limit of %0d cycles, up to %0d",
                                           what, over_limit, one_cycle ? 1 : 9, longest));
    if (mid_drain == 0) tb_fail($sformatf("%s: no snoop met the drain part way through, every snoop data held none or all of its round", what));
  endtask

  // ===========================================================================
  // first_drain_write: snoop of X in the cycle of its first drain write
  // ===========================================================================
  // X is owned early while the head waits on a held grant for W. The snoop
  // is swept past the release of W, so one offset next to another with the
  // other outcome puts it in the cycle of the first write of X.
  task test_first_drain_write();
    int outcome[int];
    int unsigned covered = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    spin_address = 64'h8111_0800;
    start_spinner();
    load_settled(spin_address, "spin warm-up");
    for (int offset = 0; offset <= 24 && !failed; offset++) begin
      logic [XLEN-1:0] head_va = 64'h8118_0000 + 64'(offset) * 64'h1040;
      logic [XLEN-1:0] line_va = 64'h8120_0000 + 64'(offset) * 64'h1040;
      tnl_l2_line      head_state = home_line(head_va);
      tnl_l2_line      state = home_line(line_va);
      tnl_op           first = core.new_op(1, line_va, SIZE_8, 0, 0, "X word 0");
      tnl_op           second = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "X word 1");
      tnl_l2_txn       other = null;
      tnl_l2_event     snoop = null;
      tnl_l2_event     answer = null;
      longint          start = cycle;
      head_state.hold_grant = 1'b1;
      core.push(core.new_op(1, head_va, SIZE_8, 0, 0, "head"));
      core.push(first);
      core.push(second);
      wait_committed(second, 2000, "first_drain_write");
      for (int waited = 0; waited < 2000 && watch.first(CHAN_ACK_OUT, -1, va_line(line_va), start) == null; waited++) tick();
      tick(30);
      if (state.dir[0] != DIR_OWNED) begin
        head_state.hold_grant = 1'b0;
        tb_fail($sformatf("first_drain_write offset %0d: X %h not owned by its early ReadUnique%s", offset, line_va, watch.history(va_line(line_va), start)));
        return;
      end
      spin_on = 1'b1;
      tick(4);
      head_state.hold_grant = 1'b0;
      tick(offset);
      other = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(line_va), 1);
      other.write_mask = 64'hff << 56;
      wait_txn(other, 2000, "first_drain_write");
      spin_on = 1'b0;
      wait_settled(3000, "first_drain_write");
      answer = snoop_answer(line_va, start, "first_drain_write", snoop);
      if (answer == null) return;
      outcome[offset] = (watch.count(CHAN_REQ, REQ_READ_UNIQUE, va_line(line_va), snoop.cycle) != 0) ? 1 : 0;
      tb_info($sformatf("first_drain_write offset %0d: snoop taken cycle %0d, response data %s, %s", offset, snoop.cycle,
                        (line_word(answer.data, 0) == first.store_data && line_word(answer.data, 1) == second.store_data) ? "with the stores" : "without the stores",
                        outcome[offset] ? "X requested again" : "no second request"));
      if (outcome[offset] == 0 && (line_word(answer.data, 0) != first.store_data || line_word(answer.data, 1) != second.store_data)) begin
        tb_fail($sformatf("first_drain_write offset %0d: snoop took X without the committed stores and X was not requested again%s", offset,
                          watch.history(va_line(line_va), start)));
      end
      take_back(line_va, "first_drain_write");
      if (memory_word(line_va) != first.store_data || memory_word(line_va + 8) != second.store_data) begin
        tb_fail($sformatf("first_drain_write offset %0d: home memory holds %h %h, expected the stores %h %h", offset, memory_word(line_va),
                          memory_word(line_va + 8), first.store_data, second.store_data));
      end
    end
    for (int offset = 1; offset <= 24; offset++) begin
      if (outcome.exists(offset - 1) && outcome.exists(offset) && outcome[offset - 1] != outcome[offset]) covered++;
    end
    tb_info($sformatf("first_drain_write: %0d adjacent offsets changed from one outcome to the other", covered));
    if (covered == 0) tb_fail("first_drain_write: the sweep never bracketed the first drain write of X within one cycle");
  endtask

  // ===========================================================================
  // lock_between_entries: snoop between two SB entries of one line
  // ===========================================================================
  // Stores A and B to X commit in one burst, B a few cycles after A, so that
  // B may find A draining and open a second entry. The snoop is swept across
  // the drain of A.
  task test_lock_between_entries();
    logic [XLEN-1:0] line_va = 64'h8130_0080;
    int              baseline = 0;
    int unsigned     waited = 0;
    int unsigned     between = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    snoop_baseline(line_va, "lock_between_entries", baseline);
    for (int gap = 0; gap < 16 && !failed; gap += 3) begin
      for (int offset = 0; offset < 20 && !failed; offset += 2) begin
        tnl_op       store_a = core.new_op(1, line_va, SIZE_8, 0, 0, "A");
        tnl_op       store_b = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "B");
        tnl_l2_txn   other = null;
        tnl_l2_event snoop = null;
        tnl_l2_event answer = null;
        longint      start = cycle;
        bit          has_a = '0;
        bit          has_b = '0;
        bit          again = '0;
        int          extra = 0;
        core.hold_commit = 1'b1;
        core.push(store_a);
        for (int filler = 0; filler < 4 * gap - 1; filler++) core.push(core.new_op(0, line_va + 16, SIZE_8, 0, 0, "filler"));
        core.push(store_b);
        wait_op(store_b, 500, "lock_between_entries", 0);
        tick(6);
        core.hold_commit = 1'b0;
        tick(offset);
        other = home.add_virtual(TXN_INVALIDATE, va_line(line_va), 1);
        wait_txn(other, 2000, "lock_between_entries");
        wait_settled(3000, "lock_between_entries");
        answer = snoop_answer(line_va, start, "lock_between_entries", snoop);
        if (answer == null) return;
        has_a = answer.has_data && line_word(answer.data, 0) == store_a.store_data;
        has_b = answer.has_data && line_word(answer.data, 1) == store_b.store_data;
        again = watch.count(CHAN_REQ, REQ_READ_UNIQUE, va_line(line_va), snoop.cycle) != 0;
        extra = int'(answer.cycle - snoop.cycle) - baseline;
        tb_info($sformatf("lock_between_entries gap %0d offset %0d: A committed cycle %0d, B cycle %0d, snoop taken cycle %0d, %0d over the baseline, response has A %0d B %0d, X requested again %0d",
                          gap, offset, store_a.commit_cycle, store_b.commit_cycle, snoop.cycle, extra, has_a, has_b, again));
        if (has_b && !has_a) tb_fail($sformatf("lock_between_entries gap %0d offset %0d: snoop data holds B without the older A", gap, offset));
        if (has_a && !has_b) begin
          between++;
          if (!again) tb_fail($sformatf("lock_between_entries gap %0d offset %0d: snoop came between A and B but B never requested X again%s", gap, offset,
                                        watch.history(va_line(line_va), start)));
          if (extra > 0) waited++;
        end
        take_back(line_va, "lock_between_entries");
        if (memory_word(line_va) != store_a.store_data || memory_word(line_va + 8) != store_b.store_data) begin
          tb_fail($sformatf("lock_between_entries gap %0d offset %0d: home memory holds %h %h, expected A %h and B %h", gap, offset,
                            memory_word(line_va), memory_word(line_va + 8), store_a.store_data, store_b.store_data));
        end
        own_dirty(line_va, "lock_between_entries");
      end
    end
    tb_info($sformatf("lock_between_entries: %0d snoops between the two entries, %0d of them after waiting on the lock", between, waited));
    if (between == 0) tb_fail("lock_between_entries: no snoop came between the drains of A and B, every snoop data held neither or both");
  endtask

  // ===========================================================================
  // head_rerequest: SB entry loses its line before its first write
  // ===========================================================================
  task test_head_rerequest();
    int unsigned covered = 0;
    setup_protocol(30);
    for (int variant = 0; variant < 4 && !failed; variant++) begin
      logic [XLEN-1:0] head_va = 64'h8140_0000 + 64'(variant) * 64'h2000;
      logic [XLEN-1:0] line_va = 64'h8140_1040 + 64'(variant) * 64'h2000;
      tnl_l2_line      head_state = home_line(head_va);
      tnl_l2_line      state = home_line(line_va);
      tnl_op           last = core.new_op(1, line_va + 20, SIZE_4, 0, 0, "X");
      logic [XLEN-1:0] held[$] = {};
      tnl_l2_event     taken = null;
      tnl_l2_event     second = null;
      longint          start = cycle;
      int unsigned     waited = 0;
      head_state.hold_grant = 1'b1;
      core.push(core.new_op(1, head_va + 8, SIZE_8, 0, 0, "head"));
      core.push(core.new_op(1, line_va, SIZE_8, 0, 0, "X"));
      core.push(last);
      wait_committed(last, 2000, "head_rerequest");
      while (!(state.request_count != 0 && !line_busy(va_line(line_va))) && waited++ < 2000) tick();
      if (state.dir[0] != DIR_OWNED || ref_model.pending_count(va_line(line_va)) == 0) begin
        head_state.hold_grant = 1'b0;
        tb_fail($sformatf("head_rerequest %0d: X %h is %s with %0d stores pending after its early ReadUnique", variant, line_va,
                          state.dir[0].name(), ref_model.pending_count(va_line(line_va))));
        return;
      end

      // Variant 3: loads take every MSHR they may while X is asked for again
      if (variant == 3) begin
        for (int miss = 0; miss < int'(cfg.mshr_entries); miss++) begin
          logic [XLEN-1:0] address = 64'h8150_0000 + 64'(miss) * 64'h1080;
          home_line(address).hold_grant = 1'b1;
          held.push_back(address);
          core.push(core.new_op(0, address, SIZE_8, 0, 0, "holds an MSHR"));
        end
        tick(60);
      end

      case (variant)
        0: wait_txn(home.add_virtual(TXN_INVALIDATE, va_line(line_va), 1), 1000, "head_rerequest");
        // Variant 2: load misses to the set of X must not take its kept way
        2: begin
          tnl_op misses[$];
          for (int miss = 0; miss < 3 * int'(DEF_DCACHE_WAYS); miss++) begin
            misses.push_back(core.new_op(0, line_va - 64'h1040 + 64'(16 + miss) * 64'h1000 + 64'h40, SIZE_8, 0, 0, "same set"));
            core.push(misses[$]);
          end
          wait_committed(misses[$], 4000, "head_rerequest");
          taken = watch.first(CHAN_RSP, -1, va_line(line_va), start);
          head_state.hold_grant = 1'b0;
          wait_settled(4000, "head_rerequest");
          if (taken != null) begin
            tb_fail($sformatf("head_rerequest 2: X %h left the cache while its SB entry held it%s", line_va,
                              watch.history(va_line(line_va), start)));
            return;
          end
          if (watch.count(CHAN_REQ, -1, va_line(line_va), start) != 1) begin
            tb_fail($sformatf("head_rerequest 2: X asked for again while it was kept%s", watch.history(va_line(line_va), start)));
            return;
          end
          tb_info($sformatf("head_rerequest 2: %0d load misses to the set of X completed with X kept", misses.size()));
          covered++;
          continue;
        end
        default: wait_txn(home.add_virtual(TXN_VIRTUAL_WRITE, va_line(line_va), 1), 1000, "head_rerequest");
      endcase
      taken = watch.first(CHAN_RSP, -1, va_line(line_va), start);
      head_state.hold_grant = 1'b0;
      for (waited = 0; waited < 1000 && second == null; waited++) begin
        tick();
        if (taken != null) second = watch.first(CHAN_REQ, REQ_READ_UNIQUE, va_line(line_va), taken.cycle);
      end
      if (variant == 3) begin
        int unsigned open_requests = 0;
        foreach (held[i]) if (home_line(held[i]).request_count != 0 && home_line(held[i]).grant_last_cycle < 0) open_requests++;
        tb_info($sformatf("head_rerequest %0d: %0d load misses held at the home when X was asked for again", variant, open_requests));
        foreach (held[i]) home_line(held[i]).hold_grant = 1'b0;
      end
      wait_settled(4000, "head_rerequest");
      if (taken == null || second == null) begin
        tb_fail($sformatf("head_rerequest %0d: X %h was not %s and requested again%s", variant, line_va, "snooped",
                          watch.history(va_line(line_va), start)));
        return;
      end
      covered++;
      if (watch.count(CHAN_REQ, -1, va_line(line_va), start) != 2) tb_fail($sformatf("head_rerequest %0d: expected two ReadUniques for X%s", variant, watch.history(va_line(line_va), start)));
      if (ref_model.pending_count(va_line(line_va)) != 0) begin
        void'(home.sweep());
        tick(300);
        if (ref_model.pending_count(va_line(line_va)) != 0) tb_fail($sformatf("head_rerequest %0d: the stores to X never reached the line", variant));
      end
      tb_info($sformatf("head_rerequest %0d: X taken by %s in cycle %0d, asked for again in cycle %0d with id %0d", variant,
                        l2_rsp_op_e'(taken.op), taken.cycle, second.cycle, second.id));
    end
    tb_info($sformatf("head_rerequest: %0d of 4 variants passed, 3 losing X to another agent before the first write", covered));
  endtask

  // ===========================================================================
  // miss_at_fill_end: a load misses in the cycle the fill of its line ends
  // ===========================================================================
  task test_miss_at_fill_end();
    int unsigned covered = 0;
    setup_protocol(20);
    for (int offset = -2; offset <= 10 && !failed; offset++) begin
      logic [XLEN-1:0] line_va = 64'h8160_0000 + 64'(offset + 2) * 64'h1040;
      tnl_l2_line      state = home_line(line_va);
      tnl_op           first = core.new_op(0, line_va, SIZE_8, 0, 0, "L0");
      tnl_op           late = core.new_op(0, line_va + 24, SIZE_8, 0, 0, "L1");
      tnl_l2_event     grant = null;
      tnl_l2_event     ack = null;
      longint          start = cycle;
      longint          s2;
      bit              missed = '0;
      state.hold_grant = 1'b1;
      late.hold_load   = 1'b1;
      core.push(first);
      core.push(late);
      wait_request(line_va, 0, 400, "miss_at_fill_end");
      tick(40);
      if (offset >= 0) begin
        state.hold_grant = 1'b0;
        tick(offset);
        late.hold_load = 1'b0;
      end else begin
        late.hold_load = 1'b0;
        tick(-offset);
        state.hold_grant = 1'b0;
      end
      wait_settled(3000, "miss_at_fill_end");
      late  = done_op(late, "miss_at_fill_end");
      grant = watch.first(CHAN_GNT, GNT_DATA, va_line(line_va), start);
      ack   = (grant != null) ? watch.grant_ack_of(grant) : null;
      if (late == null || grant == null || ack == null) begin
        tb_fail($sformatf("miss_at_fill_end offset %0d: L1, the grant or its GrantAck missing%s", offset, watch.history(va_line(line_va), start)));
        return;
      end
      s2     = late.issue_cycle + 2;
      missed = late.wb_cycle > late.issue_cycle + 4;
      tb_info($sformatf("miss_at_fill_end offset %0d: last beat cycle %0d, GrantAck cycle %0d, L1 in S2 cycle %0d, data cycle %0d (%s)", offset,
                        grant.last_cycle, ack.cycle, s2, late.wb_cycle, missed ? "missed" : "hit"));
      if (state.request_count != 1) tb_fail($sformatf("miss_at_fill_end offset %0d: line %h requested %0d times", offset, line_va, state.request_count));
      if (late.wb_cycle > ack.cycle + 40) tb_fail($sformatf("miss_at_fill_end offset %0d: L1 returned data %0d cycles after the GrantAck", offset, late.wb_cycle - ack.cycle));
      if (missed && s2 >= ack.cycle - 2 && s2 <= ack.cycle) covered++;
    end
    tb_info($sformatf("miss_at_fill_end: %0d offsets had L1 miss in S2 within two cycles before the GrantAck", covered));
    if (covered == 0) tb_fail("miss_at_fill_end: no load missed in S2 in the last cycles of the fill of its line");
  endtask

  // ===========================================================================
  // drain_from_s: the SB head waits for the Grant of its Upgrade
  // ===========================================================================
  // With a Grant that carries an error the store is dropped, so a drain write
  // made before the Grant would show in the loads that follow.
  task test_drain_from_s(bit refused);
    string       what = refused ? "drain_from_s_refused" : "drain_from_s";
    int unsigned covered = 0;
    setup_protocol(20);
    for (int variant = 0; variant < 4 && !failed; variant++) begin
      logic [XLEN-1:0] line_va = 64'h8170_0000 + 64'(variant) * 64'h1040;
      tnl_l2_line      state = home_line(line_va);
      tnl_op           store = core.new_op(1, line_va + 16, SIZE_8, 0, 0, "from S");
      tnl_op           reads[$] = {};
      tnl_l2_event     upgrade = null;
      tnl_l2_event     grant = null;
      longint          start = -1;
      share_line(line_va, "drain_from_s");
      if (failed) return;
      start = cycle;
      state.hold_grant = 1'b1;
      state.error_next_ownership = refused;
      core.push(store);
      wait_committed(store, 2000, "drain_from_s");
      wait_request(line_va, 1, 400, "drain_from_s");
      for (int i = 0; i < 4; i++) core.push(core.new_op(0, line_va + 16, SIZE_8, 0, 0, "forwarded"));
      tick(80);
      upgrade = watch.first(CHAN_REQ, REQ_UPGRADE, va_line(line_va), start);
      if (upgrade != null && watch.grant_of(upgrade) == null && store.committed) covered++;
      state.hold_grant = 1'b0;
      wait_settled(3000, "drain_from_s");
      grant = (upgrade != null) ? watch.grant_of(upgrade) : null;
      if (grant == null || grant.channel != CHAN_ACK_IN || grant.error != refused) begin
        tb_fail($sformatf("drain_from_s %0d: expected the Upgrade answered with Grant%s%s", variant, refused ? " with error" : "", watch.history(va_line(line_va), start)));
        return;
      end
      if (watch.grant_ack_of(grant) == null) tb_fail($sformatf("drain_from_s %0d: no GrantAck for the Grant", variant));
      start = cycle;
      for (int word = 0; word < 8; word++) reads.push_back(core.new_op(0, line_va + 8 * word, SIZE_8, 0, 0, "after Grant"));
      foreach (reads[i]) core.push(reads[i]);
      core.push(core.new_op(1, line_va + 40, SIZE_8, 0, 0, "second store"));
      wait_settled(3000, "drain_from_s");
      reads[2] = done_op(reads[2], "drain_from_s");
      if (reads[2] == null) return;
      if (!refused && reads[2].wb_data != store.store_data) tb_fail($sformatf("drain_from_s %0d: after the Grant the word holds %h, expected the store %h", variant, reads[2].wb_data, store.store_data));
      if (refused && reads[2].wb_data == store.store_data) tb_fail($sformatf("drain_from_s %0d: the store refused by the Grant error is in the S copy, so it was written before the Grant", variant));
      if (!refused && (state.dir[0] != DIR_OWNED || watch.count(CHAN_REQ, -1, va_line(line_va), start) != 0)) begin
        tb_fail($sformatf("drain_from_s %0d: line %h is not M after the Grant%s", variant, line_va, watch.history(va_line(line_va), start)));
      end
      tb_info($sformatf("drain_from_s %0d: Upgrade cycle %0d, Grant%s cycle %0d, word after it %h", variant, upgrade.cycle, refused ? " with error" : "",
                        grant.cycle, reads[2].wb_data));
    end
    check_grant_acks("drain_from_s");
    tb_info($sformatf("%s: %0d of 4 heads waited 80 cycles on the Grant of their Upgrade", what, covered));
    if (covered != 4) tb_fail($sformatf("%s: not every store waited in the SB on an Upgrade", what));
  endtask

  // ===========================================================================
  // amo_sc_search: the address pass of an AMO or SC flags a younger load
  // ===========================================================================
  task test_amo_sc_search();
    logic [XLEN-1:0] base = 64'h8180_0000;
    logic [XLEN-1:0] slow = 64'h8184_0000;
    int unsigned     covered_amo = 0;
    int unsigned     covered_sc = 0;
    setup_atomics(20);
    start_watch();
    for (int round = 0; round < 8 && !failed; round++) begin
      logic [XLEN-1:0] address = base + 64'(round) * 64'h40;
      bit              pair = round[0];
      bit              narrow = round[1];
      tnl_op           hold = blocker(slow + 64'(round) * 64'h40);
      tnl_op           lr = core.new_atomic(UOP_LR, address, SIZE_8, AMO_ADD, 0, 0, "reserve");
      tnl_op           atomic = null;
      tnl_op           load = core.new_op(0, narrow ? address + 4 : address, narrow ? SIZE_4 : SIZE_8, 1, 0, "younger");
      tnl_op           load_done = null;
      longint          request_cycle = -1;
      flush_cause_e    request_cause = FLUSH_ORDER;
      logic [63:0]     expected = '0;
      core.push(store_value(address, SIZE_8, 64'h0123_4567_89ab_cdef + 64'(round)));
      core.push(core.new_op(0, address, SIZE_8, 0, 0, "warm"));
      core.push(core.new_op(0, slow + 64'(round) * 64'h40 + 8, SIZE_8, 0, 0, "warm"));
      wait_settled(3000, "amo_sc_search setup");
      if (pair) begin
        atomic = core.new_atomic(UOP_SC, address, SIZE_8, AMO_ADD, 0, 0, "flags");
      end else begin
        atomic = core.new_atomic(UOP_AMO, address, SIZE_8, amo_op_e'(round % 9), 0, 0, "flags");
        atomic.store_data = 64'h1111_0000_0000_0101 * (round + 1);
      end
      core.push(hold);
      if (pair) core.push(lr);
      core.push(atomic);
      core.push(load);
      for (int waited = 0; waited < 300 && !load.wb_valid; waited++) tick();
      hold.hold_load = 1'b0;
      wait_settled(3000, "amo_sc_search");
      atomic    = done_op(atomic, "amo_sc_search");
      load_done = done_op(load, "amo_sc_search");
      if (atomic == null || load_done == null) return;
      foreach (core.requests[i]) begin
        if (core.requests[i].serial == int'(load.serial) && request_cycle < 0) begin
          request_cycle = core.requests[i].cycle;
          request_cause = core.requests[i].cause;
        end
      end
      take_back(address, "amo_sc_search");
      expected = memory_word(address);
      tb_info($sformatf("amo_sc_search round %0d: %s result %h completed cycle %0d, younger load first read %s, flush request %s",
                        round, atomic.describe(), atomic.wb_data, atomic.complete_cycle,
                        load.wb_valid ? $sformatf("%h in cycle %0d", load.wb_data, load.wb_cycle) : "nothing",
                        request_cycle < 0 ? "none" : $sformatf("cycle %0d", request_cycle)));
      if (!load.wb_valid || load.wb_cycle > atomic.complete_cycle) begin
        tb_fail($sformatf("amo_sc_search round %0d: the younger load did not execute before the %s", round, atomic.describe()));
      end else if (pair && atomic.wb_data != 0) begin
        tb_fail($sformatf("amo_sc_search round %0d: %s after its LR failed, so no store was searched", round, atomic.describe()));
      end else if (request_cycle < 0) begin
        tb_fail($sformatf("amo_sc_search round %0d: %s overlapped %s, which read before its address pass, and no flush request named the load",
                          round, atomic.describe(), load.describe()));
      end else begin
        if (request_cause != FLUSH_ORDER) tb_fail($sformatf("amo_sc_search round %0d: the flush request has cause %0d, expected the ordering cause", round, request_cause));
        if (request_cycle > atomic.complete_cycle) tb_fail($sformatf("amo_sc_search round %0d: flush request in cycle %0d after %s completed in cycle %0d",
                                                                     round, request_cycle, atomic.describe(), atomic.complete_cycle));
        if (pair) covered_sc++;
        else covered_amo++;
      end
      if (load_done.wb_data != extend(narrow ? expected >> 32 : expected, load.size, 1)) begin
        tb_fail($sformatf("amo_sc_search round %0d: the load committed %h, memory after %s holds %h", round, load_done.wb_data, atomic.describe(), expected));
      end
    end
    tb_info($sformatf("amo_sc_search: %0d AMO and %0d SC address passes flagged a younger load", covered_amo, covered_sc));
    if (covered_amo == 0 || covered_sc == 0) tb_fail("amo_sc_search: an AMO and an SC search that flags a load were not both reached");
  endtask

  // ===========================================================================
  // sfence_after_stores: sfence.vma right after stores commit
  // ===========================================================================
  // The sfence.vma is presented in the cycle the last store commits, or a few
  // cycles later, so that store is still in the SQ. Grants held on the store
  // lines keep the stores in the SB or SQ until they are released.
  task sfence_at_commit(logic [XLEN-1:0] addresses[$], bit hold_lines, int unsigned delay, string what,
                        output bit presented_at_commit, output bit early);
    tnl_op  stores[$] = {};
    longint start = cycle;
    longint last_grant = -1;
    longint ready_cycle = -1;
    presented_at_commit = 1'b0;
    early = 1'b0;
    core.hold_commit = 1'b1;
    foreach (addresses[i]) begin
      stores.push_back(core.new_op(1, addresses[i], SIZE_8, 0, 0, what));
      if (hold_lines) home_line(addresses[i]).hold_grant = 1'b1;
    end
    foreach (stores[i]) core.push(stores[i]);
    foreach (stores[i]) wait_op(stores[i], 1000, what, 0);
    tick(4);
    core.sfence_payload.vaddr_valid = 1'b0;
    core.sfence_payload.vaddr       = '0;
    core.sfence_payload.asid_valid  = 1'b0;
    core.sfence_payload.asid        = xlate.satp.asid;

    // Four stores commit a cycle, and the sfence.vma joins the last group
    core.hold_commit = 1'b0;
    tick((stores.size() + 3) / 4 - 1 + delay);
    core.sfence_active = 1'b1;
    tick(3);
    presented_at_commit = stores[$].committed && watch.sfence_offered == stores[$].commit_cycle;
    if (hold_lines) begin
      tick(60);
      foreach (addresses[i]) begin
        tick(8);
        home_line(addresses[i]).hold_grant = 1'b0;
      end
    end
    for (int waited = 0; waited < 3000 && core.sfence_active; waited++) tick();
    if (core.sfence_active) begin
      tb_fail($sformatf("%s: sfence.vma not done within 3000 cycles", what));
      return;
    end
    wait_settled(4000, what);
    foreach (watch.events[i]) if (watch.events[i].channel == CHAN_SFENCE && watch.events[i].cycle > start && ready_cycle < 0) ready_cycle = watch.events[i].cycle;
    foreach (addresses[i]) begin
      tnl_l2_event request = watch.first(CHAN_REQ, -1, va_line(addresses[i]), start);
      tnl_l2_event grant = (request != null) ? watch.grant_of(request) : null;
      if (hold_lines && grant == null) tb_fail($sformatf("%s: no grant for the line of the store to %h%s", what, addresses[i], watch.history(va_line(addresses[i]), start)));
      if (grant != null && grant.last_cycle > last_grant) last_grant = grant.last_cycle;
    end
    tb_info($sformatf("%s: %0d stores, last committed cycle %0d, sfence.vma offered cycle %0d and done cycle %0d, last ownership grant cycle %0d",
                      what, stores.size(), stores[$].commit_cycle, watch.sfence_offered, ready_cycle, last_grant));
    if (ready_cycle <= stores[$].commit_cycle) begin
      early = 1'b1;
      tb_info($sformatf("%s: sfence_ready_o in cycle %0d while the store committed in cycle %0d was still in the SQ", what, ready_cycle, stores[$].commit_cycle));
    end
    if (hold_lines && ready_cycle <= last_grant) begin
      early = 1'b1;
      tb_info($sformatf("%s: sfence_ready_o in cycle %0d before the last store's line was granted in cycle %0d", what, ready_cycle, last_grant));
    end
    foreach (addresses[i]) core.push(core.new_op(0, addresses[i], SIZE_8, 0, 0, "after sfence"));
    wait_settled(4000, what);
  endtask

  task test_sfence_after_stores();
    int unsigned counts[8] = '{1, 1, 1, 1, 4, 4, DEF_SB_ENTRIES + 4, DEF_SB_ENTRIES + 4};
    bit          holds[8]  = '{1, 0, 1, 1, 1, 0, 1, 1};
    int unsigned delays[8] = '{0, 0, 1, 3, 0, 0, 0, 3};
    int unsigned covered = 0;
    int unsigned early_rounds = 0;
    setup_protocol(20);
    cfg.greedy = 1'b1;
    for (int round = 0; round < 8 && !failed; round++) begin
      logic [XLEN-1:0] addresses[$] = {};
      bit              at_commit = 1'b0;
      bit              early = 1'b0;
      for (int i = 0; i < int'(counts[round]); i++) addresses.push_back(64'h8190_0000 + 64'(round) * 64'h8000 + 64'(i) * 64'h40 + 8 * (i % 8));
      // Stores to lines already owned need no grant to drain
      if (!holds[round]) begin
        foreach (addresses[i]) core.push(core.new_op(1, addresses[i], SIZE_8, 0, 0, "own"));
        wait_settled(4000, "sfence_after_stores");
      end
      sfence_at_commit(addresses, holds[round], delays[round],
                       $sformatf("sfence_after_stores round %0d (%0d stores, %s, sfence.vma %0d cycles after the commit)", round, counts[round],
                                 holds[round] ? "grants held" : "lines owned", delays[round]), at_commit, early);
      if (at_commit) covered++;
      if (early) early_rounds++;
    end
    tb_info($sformatf("sfence_after_stores: %0d of 8 sfence.vma presented in the cycle the last store committed, %0d rounds with sfence_ready_o before the stores drained",
                      covered, early_rounds));
    if (early_rounds != 0) tb_fail($sformatf("sfence_after_stores: in %0d of 8 rounds sfence_ready_o rose before every committed store had left the SQ and SB", early_rounds));
    if (covered == 0) tb_fail("sfence_after_stores: no sfence.vma waited with committed stores still in the SQ");
  endtask

  // ===========================================================================
  // draining_line_loads: loads of the words a drain is writing
  // ===========================================================================
  // Partial stores leave bytes of each word to the cache, so the loads read
  // the row and take the stored bytes from the SB. The loads start once the
  // stores have committed and cover every cycle of the window after it.
  task test_draining_line_loads();
    logic [XLEN-1:0] line_va = 64'h81a0_0100;
    int unsigned     covered = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    for (int round = 0; round < 10 && !failed; round++) begin
      int unsigned     words[2] = '{round % 8, (round + 3) % 8};
      tnl_op           stores[$] = {};
      tnl_op           loads[$] = {};
      longint          window_start = -1;
      int unsigned     busy = 0;
      own_dirty(line_va, "draining_line_loads");
      core.hold_commit = 1'b1;
      foreach (words[w]) begin
        stores.push_back(core.new_op(1, line_va + 8 * words[w] + 1, SIZE_2, 0, 0, "partial"));
        stores.push_back(core.new_op(1, line_va + 8 * words[w] + 4, SIZE_4, 0, 0, "partial"));
      end
      foreach (stores[i]) core.push(stores[i]);
      foreach (stores[i]) wait_op(stores[i], 500, "draining_line_loads", 0);
      core.hold_commit = 1'b0;
      tick(round % 4);
      // Two loads a cycle, one per word, dispatched from here on
      for (int step = 0; step < 24; step++) begin
        foreach (words[w]) begin
          tnl_op load = core.new_op(0, line_va + 8 * words[w], SIZE_8, 0, 0, "reads the drain");
          load.force_pipe = w % int'(cfg.load_pipes);
          loads.push_back(load);
          core.push(load);
        end
        tick();
      end
      wait_settled(3000, "draining_line_loads");
      window_start = stores[$].commit_cycle + 4;
      for (longint at = window_start; at < window_start + 12; at++) begin
        bit seen = 1'b0;
        foreach (loads[i]) if (loads[i].issue_cycle == at) seen = 1'b1;
        busy += seen;
      end
      tb_info($sformatf("draining_line_loads round %0d: last store committed cycle %0d, loads issued in %0d of the 12 cycles from %0d",
                        round, stores[$].commit_cycle, busy, window_start));
      if (busy == 12) covered++;
    end
    tb_info($sformatf("draining_line_loads: %0d of 10 rounds issued loads of the drained words in every cycle of the window", covered));
    if (covered == 0) tb_fail("draining_line_loads: no round kept loads of the drained words issuing through the drain");
  endtask

  // ===========================================================================
  // mp_fence: message passing, the home writes x then y, this hart reads
  // y; fence r,r; x
  // ===========================================================================
  task test_mp_fence();
    logic [XLEN-1:0] x_va = 64'h81b0_0040;
    logic [XLEN-1:0] y_va = 64'h81b8_0080;
    int unsigned     outcomes[4] = '{0, 0, 0, 0};
    int unsigned     covered = 0;
    setup_protocol(20);
    cfg.l2_latency_min = 3;
    cfg.l2_latency_max = 60;
    for (int iteration = 0; iteration < 60 && !failed; iteration++) begin
      tnl_op       read_y = core.new_op(0, y_va, SIZE_8, 0, 0, "ld y");
      tnl_op       fence = core.new_fence(4'b0010, 4'b0010, 0, "r,r");
      tnl_op       read_x = core.new_op(0, x_va, SIZE_8, 0, 0, "ld x");
      tnl_op       first_y = null;
      tnl_op       first_x = null;
      tnl_l2_txn   write_x = new();
      tnl_l2_txn   write_y = new();
      logic [63:0] x_value = 64'h1000 + 64'(iteration);
      logic [63:0] y_value = 64'h2000 + 64'(iteration);
      int unsigned delay = rand_below(50);
      bit          y_new = '0;
      bit          x_new = '0;
      // x is cached and y is not, so ld x can run ahead of a missing ld y
      load_settled(x_va, "mp_fence x");
      take_back(y_va, "mp_fence y");
      write_x.kind = TXN_VIRTUAL_WRITE;
      write_x.hart = 1;
      write_x.line = va_line(x_va);
      write_x.write_mask = 64'hff << (8 * x_va[5:3]);
      write_x.use_data = 1'b1;
      write_x.write_data = '0;
      write_x.write_data[64*x_va[5:3]+:64] = x_value;
      write_y.kind = TXN_VIRTUAL_WRITE;
      write_y.hart = 1;
      write_y.line = va_line(y_va);
      write_y.write_mask = 64'hff << (8 * y_va[5:3]);
      write_y.use_data = 1'b1;
      write_y.write_data = '0;
      write_y.write_data[64*y_va[5:3]+:64] = y_value;
      first_y = read_y;
      first_x = read_x;
      core.push(read_y);
      core.push(fence);
      core.push(read_x);
      tick(delay);
      queue_other(write_x);
      wait_txn(write_x, 2000, "mp_fence");
      tick(rand_below(8));
      queue_other(write_y);
      wait_txn(write_y, 2000, "mp_fence");
      wait_settled(3000, "mp_fence");
      read_y = done_op(read_y, "mp_fence");
      read_x = done_op(read_x, "mp_fence");
      if (read_y == null || read_x == null) return;
      y_new = (read_y.wb_data == y_value);
      x_new = (read_x.wb_data == x_value);
      outcomes[{y_new, x_new}]++;
      if (y_new && !x_new) tb_fail($sformatf("mp_fence iteration %0d: ld y read the new y but ld x after fence r,r read the old x %h", iteration, read_x.wb_data));
      if (first_x.issue_cycle >= 0 && first_y.wb_valid && first_x.issue_cycle < first_y.wb_cycle && first_y.wb_cycle > first_y.issue_cycle + 4) covered++;
    end
    tb_info($sformatf("mp_fence: outcomes (y, x) old-old %0d, old-new %0d, new-old %0d, new-new %0d; ld x issued while ld y missed in %0d of 60",
                      outcomes[0], outcomes[1], outcomes[2], outcomes[3], covered));
    if (covered == 0) tb_fail("mp_fence: ld x was never issued while the older ld y was still missing");
  endtask

  // ===========================================================================
  // sb_parallel: ownership requests of committed stores overlap
  // ===========================================================================
  // Stores to lines that miss commit back to back, one line and set each.
  // Every MSHR may take an SB ownership request, and every entry whose line
  // is not in M or E asks for it, so the requests must be outstanding
  // together up to the MSHR and SB counts. A FENCE w,rw behind the stores
  // completes once the block is drained, which marks the end of the drain.
  // The variants start from an idle block, from MSHRs that load misses hold
  // when the stores commit, and from lines that another hart takes from the
  // entries behind a head whose grant is held. The drain bound is one L2
  // latency per round of requests, plus a fixed part and a number of cycles
  // per line. The load misses of the second variant add one latency.
  task test_sb_parallel();
    int unsigned lines = 12;
    int unsigned per_line = 2;
    int unsigned fixed = 40;
    int unsigned open_mshrs = cfg.mshr_entries;
    int unsigned latency = 40;
    void'($value$plusargs("sb_lines=%d", lines));
    void'($value$plusargs("sb_cycles_per_line=%d", per_line));
    void'($value$plusargs("sb_fixed_cycles=%d", fixed));
    void'($value$plusargs("sb_open_mshrs=%d", open_mshrs));
    setup_protocol(latency);
    cfg.set_full_speed();
    for (int variant = 0; variant < 3 && !failed; variant++) sb_parallel_variant(variant, lines, per_line, fixed, open_mshrs, latency);
  endtask

  task sb_parallel_variant(int variant, int unsigned lines, int unsigned per_line, int unsigned fixed, int unsigned open_mshrs,
                           int unsigned latency);
    string           name = (variant == 0) ? "idle" : (variant == 1) ? "MSHRs held by loads" : "lines taken";
    logic [XLEN-1:0] base = 64'h81c0_0000 + 64'(variant) * 64'h10_0000;
    int unsigned     expected;
    int unsigned     outstanding;
    int unsigned     rounds;
    int unsigned     bound;
    int unsigned     peak = 0;
    int unsigned     measured = 0;
    longint          start;
    longint          requests_after;
    tnl_op           stores[$];
    tnl_op           loads[$];
    tnl_op           fence;
    longint          request_at[$];
    longint          grant_at[$];

    // The head's line (variant 2) and the first store's early request
    // (variant 1) do not count towards the overlap
    outstanding = (open_mshrs < cfg.sb_entries) ? open_mshrs : cfg.sb_entries;
    expected    = (variant == 0) ? lines : lines - 1;
    if (outstanding < expected) expected = outstanding;
    rounds = (lines + outstanding - 1) / outstanding + (variant == 1);
    bound  = rounds * latency + lines * per_line + fixed;

    for (int i = 0; i < int'(lines); i++) begin
      logic [XLEN-1:0] address = base + 64'(i) * 64'h1000 + 64'(i % 64) * 64 + 8 * (i % 8);
      stores.push_back(core.new_op(1, address, SIZE_8, 0, 0, "sb_parallel"));
    end
    fence = core.new_fence(4'b0001, 4'b0011, 0, "w,rw");

    case (variant)
      0: begin
        foreach (stores[i]) core.push(stores[i]);
        core.push(fence);
        wait_committed(stores[lines-1], 2000, "sb_parallel");
        start          = stores[0].commit_cycle;
        requests_after = start - 1;
      end
      1: begin
        // Load misses take every MSHR open to loads just ahead of the stores
        for (int i = 0; i + 1 < int'(cfg.mshr_entries); i++) begin
          tnl_op load = core.new_op(0, base + 64'h8_0000 + 64'(i) * 64'h1000 + 64'((i + 32) % 64) * 64, SIZE_8, 0, 0, "holds an MSHR");
          loads.push_back(load);
          core.push(load);
        end
        foreach (stores[i]) core.push(stores[i]);
        core.push(fence);
        wait_committed(stores[lines-1], 2000, "sb_parallel");
        start          = stores[0].commit_cycle;
        requests_after = start - 1;
      end
      default: begin
        tnl_l2_line head_line = home_line(stores[0].vaddr);
        tnl_l2_txn  takes[$];
        int         waited = 0;
        head_line.hold_grant = 1'b1;
        foreach (stores[i]) core.push(stores[i]);
        wait_committed(stores[lines-1], 2000, "sb_parallel");
        for (int i = 1; i < int'(lines) && !failed; i++) begin
          while (home_line(stores[i].vaddr).dir[0] != DIR_OWNED && !failed) begin
            tick();
            if (++waited > 2000) tb_fail($sformatf("sb_parallel %s: the early ReadUnique of line %h was not granted within 2000 cycles", name, stores[i].vaddr & ~64'h3f));
          end
        end
        tick(20);

        // An entry asks again as soon as its line is taken, so its request
        // can leave before the last take completes
        requests_after = cycle;
        for (int i = 1; i < int'(lines); i++) takes.push_back(home.add_virtual(TXN_VIRTUAL_WRITE, va_line(stores[i].vaddr), 1));
        foreach (takes[i]) wait_txn(takes[i], 2000, "sb_parallel");

        // The MSHRs take one store-buffer request every 2 cycles, so every
        // lost line has been asked for again well before this
        tick(2 * lines + 20);
        head_line.hold_grant = 1'b0;
        start = cycle;
        core.push(fence);
      end
    endcase
    wait_op(fence, 20 * (latency + lines * 8), "sb_parallel", 0);
    wait_settled(4000, "sb_parallel");
    if (failed) return;

    // Ownership requests and their grants after the start of the measurement
    foreach (stores[i]) begin
      logic [LINE_ADDR_BITS-1:0] line = va_line(stores[i].vaddr);
      tnl_l2_event               request = watch.first(CHAN_REQ, REQ_READ_UNIQUE, line, requests_after);
      tnl_l2_event               grant;
      if (variant == 2 && i == 0) continue;
      if (request == null) request = watch.first(CHAN_REQ, REQ_UPGRADE, line, requests_after);
      grant = (request != null) ? watch.grant_of(request) : null;
      if (request == null || grant == null) begin
        tb_fail($sformatf("sb_parallel %s: no ownership request and grant for the store line %h%s", name, stores[i].vaddr & ~64'h3f,
                          watch.history(line, requests_after)));
        return;
      end
      request_at.push_back(request.cycle);
      grant_at.push_back(grant.cycle);
    end
    foreach (request_at[i]) begin
      int unsigned open = 0;
      foreach (request_at[k]) if (request_at[k] <= request_at[i] && grant_at[k] > request_at[i]) open++;
      if (open > peak) peak = open;
    end
    measured = int'(fence.complete_cycle - start);
    $display("MEASURE sb_parallel %s: %0d store lines, L2 at %0d, at most %0d ownership requests outstanding together (expected %0d), drained in %0d cycles (bound %0d: %0d x %0d + %0d x %0d + %0d)",
             name, lines, latency, peak, expected, measured, bound, rounds, latency, lines, per_line, fixed);
    // The takes reach the lines one after another, so the lost lines are
    // asked for again as each is taken. Each must be asked for while the
    // head still waits, not once it reaches the head.
    if (variant == 2) begin
      foreach (request_at[i]) begin
        if (request_at[i] >= start) begin
          tb_fail($sformatf("sb_parallel %s: a lost line was asked for again only in cycle %0d, after the head's grant in cycle %0d",
                            name, request_at[i], start));
          break;
        end
      end
    end else if (peak < expected) begin
      tb_fail($sformatf("sb_parallel %s: at most %0d of the %0d ownership requests were outstanding together, expected %0d (MSHRs open to the SB %0d, SB entries %0d)",
                        name, peak, request_at.size(), expected, open_mshrs, cfg.sb_entries));
    end
    if (measured > int'(bound)) begin
      tb_fail($sformatf("sb_parallel %s: the drain took %0d cycles, over the bound of %0d (%0d rounds of L2 latency %0d, %0d per line, %0d fixed)",
                        name, measured, bound, rounds, latency, per_line, fixed));
    end
  endtask

  // ===========================================================================
  // lr_error: an LR whose ReadUnique is refused while another hart spins
  // ===========================================================================
  // The other hart reads or writes the line in a loop, and every one of its
  // accesses snoops this cache, so a lock left on the line holds the snoop.
  // The LR must end in a load access fault, as a load whose fill is refused.
  // In the last two rounds the line is held in S, so the LR sends an Upgrade
  // and the refusal is a Grant with error that leaves the S copy in place.
  // The other hart then only writes, and starts once the Upgrade is sent.
  // Each refused grant must pulse bus_error_o exactly once with its line
  // address.
  task test_lr_error();
    logic [XLEN-1:0] base = 64'h81d0_0000;
    int unsigned     spins;
    int unsigned     longest;
    int              spinning = -1;
    int unsigned     under_hold = 0;
    int unsigned     refused = 0;
    int              held_from = int'(cfg.lrsc_window) - 22;
    setup_protocol(20);
    cfg.spurious_snoop = 1000;
    for (int round = 0; round < 6 && !failed; round++) begin
      logic [XLEN-1:0]           lock_va = base + 64'(round) * 64'h1040 + 8 * round;
      logic [LINE_ADDR_BITS-1:0] line = va_line(lock_va);
      mem_size_e                 size = (round % 2) ? SIZE_4 : SIZE_8;
      tnl_op                     lr = core.new_atomic(UOP_LR, lock_va, size, AMO_ADD, round >= 2, 0, "refused");
      tnl_op                     pair_lr = core.new_atomic(UOP_LR, lock_va, size, AMO_ADD, 0, 0, "after the error");
      tnl_op                     pair_sc = core.new_atomic(UOP_SC, lock_va, size, AMO_ADD, 0, 0, "after the error");
      tnl_l2_txn                 write_after;
      tnl_l2_event               request;
      tnl_l2_event               grant;
      longint                    start;
      longint                    completed_at;
      int unsigned               spins_at_fault;
      bit                        shared = (round >= 4);

      // The other hart spins from before the LR (rounds 0 and 2) or from its REQ
      if (shared) share_line(lock_va, "lr_error");
      if (failed) return;
      spins    = 0;
      longest  = 0;
      spinning = round;
      fork
        begin
          tnl_l2_txn   spin = null;
          longint      queued = 0;
          int          mine = round;
          int unsigned requests = home_line(lock_va).request_count;
          if (mine % 2 || mine >= 4) while (home_line(lock_va).request_count == requests && spinning == mine) tick();
          while (spinning == mine) begin
            if (spin == null || spin.done) begin
              if (spin != null) begin
                spins++;
                if (cycle - queued > longest) longest = int'(cycle - queued);
              end
              spin   = home.add_virtual((spins % 4 == 3 || shared) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ, line, 1);
              queued = cycle;
            end
            tick();
          end
        end
      join_none
      home_line(lock_va).error_next_ownership = 1'b1;
      start = cycle;
      core.push(lr);
      wait_op(lr, 2000, "lr_error", 0);
      if (failed) return;
      completed_at   = lr.complete_cycle;
      spins_at_fault = spins;
      if (!lr.exc || lr.cause != EXC_LOAD_ACCESS || lr.tval != lr.vaddr) begin
        tb_fail($sformatf("lr_error round %0d: %s completed with exc %0d cause %0d tval %h, expected a load access fault at %h after its refused ReadUnique",
                          round, lr.describe(), lr.exc, lr.cause, lr.tval, lr.vaddr));
        return;
      end
      request = watch.first(CHAN_REQ, shared ? REQ_UPGRADE : REQ_READ_UNIQUE, line, start);
      grant   = (request != null) ? watch.grant_of(request) : null;
      if (grant == null || !grant.error) begin
        tb_fail($sformatf("lr_error round %0d: the LR's %s was not answered with a refused grant%s", round, shared ? "Upgrade" : "ReadUnique",
                          watch.history(line, start)));
        return;
      end

      // The other hart keeps going, and its write is performed within the snoop bound
      tick(200);
      write_after = home.add_virtual(TXN_VIRTUAL_WRITE, line, 2);
      wait_txn(write_after, 128 + 2 * cfg.l2_latency_max + 64, "lr_error");
      spinning = -1;
      tick(4);
      tb_info($sformatf("lr_error round %0d: LR faulted in cycle %0d, %0d spins before it and %0d after, longest spin %0d cycles",
                        round, completed_at, spins_at_fault, spins - spins_at_fault, longest));
      if (spins - spins_at_fault < 4) begin
        tb_fail($sformatf("lr_error round %0d: the other hart finished only %0d accesses to line %h in the %0d cycles after the LR's fault",
                          round, spins - spins_at_fault, lock_va & ~64'h3f, cycle - completed_at));
        return;
      end
      wait_settled(3000, "lr_error");
      if (home.bus_errors_due(line) != 0) begin
        tb_fail($sformatf("lr_error round %0d: no bus_error_o pulse for line %h after the refused grant of the LR", round, lock_va & ~64'h3f));
        return;
      end

      // No reservation or lock is left: a fresh LR/SC pair on the line passes
      core.push(pair_lr);
      core.push(pair_sc);
      wait_settled(3000, "lr_error pair");
      pair_sc = done_op(pair_sc, "lr_error");
      if (pair_sc == null) return;
      if (pair_sc.wb_data != 0) tb_fail($sformatf("lr_error round %0d: %s after the refused LR failed", round, pair_sc.describe()));
    end

    // A second LR of the held line, with its line's ownership refused
    start_event_monitor();
    void'($value$plusargs("lr_held_from=%d", held_from));
    for (int step = 0; step < 12 && !failed; step++) lr_error_held(base + 64'h8_0000, step, held_from + step, under_hold, refused);
    $display("MEASURE lr_error: %0d held LR reads refused with an error (cover point held_lr_refused), %0d second LRs read under the hold, %0d refused after it ended",
             held_lr_errors, under_hold, refused);
  endtask

  // The second LR is sent in 12 steps of one cycle from 22 cycles before the
  // end of the first LR's window, while the next ownership request of the line is
  // refused and the other hart snoops the line in a loop. Under the hold the
  // LR reads the word. Once the hold has ended, the waiting snoop takes the
  // line, and the LR asks for it again and faults on the refusal. Every
  // snoop must be answered and the other hart must go on.
  task lr_error_held(logic [XLEN-1:0] base, int unsigned step, int delay, ref int unsigned under_hold, ref int unsigned refused);
    logic [XLEN-1:0]           held_va = base + 64'(step) * 64'h1040;
    logic [LINE_ADDR_BITS-1:0] line = va_line(held_va);
    tnl_op                     first = core.new_atomic(UOP_LR, held_va, SIZE_8, AMO_ADD, 0, 0, "holds");
    tnl_op                     second = core.new_atomic(UOP_LR, held_va + 8, SIZE_8, AMO_ADD, 0, 0, "held line, refused");
    tnl_l2_txn                 spin = null;
    tnl_l2_txn                 write_after;
    int unsigned               spins = 0;
    int unsigned               spins_at_end;
    int unsigned               errors_before = held_lr_errors;
    longint                    sent;
    string                     what = $sformatf("lr_error held step %0d", step);

    own_dirty(held_va, what);
    core.push(first);
    wait_op(first, 2000, what, 1);
    if (failed) return;
    home_line(held_va).error_next_ownership = 1'b1;
    while (cycle < first.wb_cycle + delay) begin
      if (spin == null || spin.done) begin
        if (spin != null) spins++;
        spin = home.add_virtual((spins % 2) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ, line, 1);
      end
      tick();
    end
    sent = cycle;
    core.push(second);
    for (int waited = 0; !second.completed && !failed; waited++) begin
      if (spin == null || spin.done) begin
        if (spin != null) spins++;
        spin = home.add_virtual((spins % 2) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ, line, 1);
      end
      tick();
      if (waited > 2000) tb_fail($sformatf("%s: %s did not complete within 2000 cycles", what, second.describe()));
    end
    if (failed) return;
    spins_at_end = spins;
    for (int waited = 0; waited < 200 && !failed; waited++) begin
      if (spin.done) begin
        spins++;
        spin = home.add_virtual((spins % 2) ? TXN_VIRTUAL_WRITE : TXN_VIRTUAL_READ, line, 1);
      end
      tick();
    end
    if (!failed) wait_txn(spin, 2000, what);
    write_after = home.add_virtual(TXN_VIRTUAL_WRITE, line, 2);
    wait_txn(write_after, 128 + 2 * cfg.l2_latency_max + 64, what);
    if (failed) return;
    tb_info($sformatf("%s: second LR sent %0d cycles after the first LR's result, %s in cycle %0d, %0d other-hart accesses before it and %0d after, %0d held reads refused",
                      what, sent - first.wb_cycle, second.exc ? "faulted" : "read", second.complete_cycle, spins_at_end, spins - spins_at_end,
                      held_lr_errors - errors_before));
    if (spins - spins_at_end < 4) begin
      tb_fail($sformatf("%s: the other hart finished only %0d accesses to line %h in the 200 cycles after the second LR", what,
                        spins - spins_at_end, held_va & ~64'h3f));
    end
    if (second.exc && second.cause != EXC_LOAD_ACCESS) begin
      tb_fail($sformatf("%s: %s completed with cause %0d, expected a read or a load access fault", what, second.describe(), second.cause));
    end
    if (second.exc) refused++;
    else under_hold++;
    wait_settled(3000, what);
    home_line(held_va).error_next_ownership = 1'b0;
    if (home.bus_errors_due(line) != 0) tb_fail($sformatf("%s: no bus_error_o pulse for line %h after the refused grant of the second LR", what, held_va & ~64'h3f));
  endtask

  // ===========================================================================
  // amo_error: an AMO whose ownership request is refused
  // ===========================================================================
  // Four AMOs of both widths find their line missing (ReadUnique) or held in
  // S (Upgrade), and the home refuses the grant. Each must complete with a
  // store access fault at its own address, write nothing and pulse
  // bus_error_o once with its line address. A load of the word and an AMO
  // that is not refused follow, and the reference model checks both values.
  task test_amo_error();
    logic [XLEN-1:0] base = 64'h8230_0000;
    amo_op_e         ops[4] = '{AMO_ADD, AMO_SWAP, AMO_OR, AMO_MAXU};
    setup_protocol(20);
    for (int round = 0; round < 4 && !failed; round++) begin
      logic [XLEN-1:0]           amo_va = base + 64'(round) * 64'h1040 + 64'(8 * round) + ((round % 2) ? 64'd4 : 64'd0);
      logic [LINE_ADDR_BITS-1:0] line = va_line(amo_va);
      mem_size_e                 size = (round % 2) ? SIZE_4 : SIZE_8;
      bit                        shared = (round >= 2);
      tnl_op                     amo = core.new_atomic(UOP_AMO, amo_va, size, ops[round], 0, 0, "refused");
      tnl_op                     after = core.new_atomic(UOP_AMO, amo_va, size, AMO_ADD, 0, 0, "after the error");
      tnl_l2_event               request;
      tnl_l2_event               grant;
      longint                    start;

      if (shared) share_line(amo_va, "amo_error");
      if (failed) return;
      start = cycle;
      home_line(amo_va).error_next_ownership = 1'b1;
      core.push(amo);
      wait_op(amo, 2000, "amo_error", 0);
      if (failed) return;
      if (!amo.exc || amo.cause != EXC_STORE_ACCESS || amo.tval != amo.vaddr) begin
        tb_fail($sformatf("amo_error round %0d: %s completed with exc %0d cause %0d tval %h, expected a store access fault at %h after its refused %s",
                          round, amo.describe(), amo.exc, amo.cause, amo.tval, amo.vaddr, shared ? "Upgrade" : "ReadUnique"));
        return;
      end
      request = watch.first(CHAN_REQ, shared ? REQ_UPGRADE : REQ_READ_UNIQUE, line, start);
      grant   = (request != null) ? watch.grant_of(request) : null;
      if (grant == null || !grant.error) begin
        tb_fail($sformatf("amo_error round %0d: the AMO's %s was not answered with a refused grant%s", round, shared ? "Upgrade" : "ReadUnique",
                          watch.history(line, start)));
        return;
      end
      wait_settled(3000, "amo_error");
      if (home.bus_errors_due(line) != 0) begin
        tb_fail($sformatf("amo_error round %0d: no bus_error_o pulse for line %h after the refused grant of the AMO", round, amo_va & ~64'h3f));
        return;
      end

      // The word still holds its old value
      core.push(core.new_op(0, amo_va, size, 1, 0, "after the error"));
      core.push(after);
      wait_settled(3000, "amo_error");
      after = done_op(after, "amo_error");
      if (after == null) return;
      if (after.exc) tb_fail($sformatf("amo_error round %0d: %s raised cause %0d with no refusal", round, after.describe(), after.cause));
      tb_info($sformatf("amo_error round %0d: %s faulted in cycle %0d, grant refused in cycle %0d, bus_error_o in cycle %0d",
                        round, amo.describe(), amo.complete_cycle, grant.cycle, home_line(amo_va).bus_error_cycle));
    end
  endtask

  // ===========================================================================
  // sb_lock_snoop: snoop retried on the store-buffer drain lock
  // ===========================================================================
  // The entry for X holds words in both halves of the line and waits behind
  // an entry for W, whose grant is held. Once W is granted, the GrantData of
  // load misses to Y is released so that a beat of Y lands on the first drain
  // cycle of X, and another hart writes X a few cycles later. A calibration
  // round with no fill and no snoop gives the first drain cycle of X after the
  // release of W, and one with a fill gives the first beat of Y after its
  // release. Each phase sweeps the beat from three cycles before that drain
  // cycle to one after, and the other hart's write from four cycles before it
  // to fifteen after, with one fill, with three fills whose beats interleave at
  // random, and with three fills whose first beats come back to back while
  // their last beats are held for 12 cycles, which keeps one half of X
  // refused for three cycles.
  task start_event_monitor();
    if (monitor_on) return;
    monitor_on = 1'b1;
    fork
      forever begin
        @(posedge vif.clk_i);
        #8;
        if (vif.rst_ni) begin
          if (vif.held_lr_error) held_lr_errors++;
          if (vif.sb_refusal_taken) taken_hits++;
          if (vif.sb_refusal_pair) pair_hits++;
          if (vif.bus_error.valid) begin
            longint unsigned key = longint'(line_of(vif.bus_error.addr));
            if (!pulses_by_line.exists(key)) pulses_by_line[key] = 0;
            pulses_by_line[key]++;
          end
          if (vif.sb_first_drain && vif.sb_drain_set == drain_set && drain_start < 0) drain_start = cycle;
          if (vif.sb_split_drain && vif.sb_drain_set == drain_set && split_at < 0) split_at = cycle;
          if (vif.sb_lock_retry) begin
            all_retries++;
            if (vif.sb_retry_set == drain_set) begin
              set_retries++;
              if (retry_at < 0) retry_at = cycle;
            end
          end
        end
      end
    join_none
  endtask

  function logic [XLEN-1:0] fill_address(int unsigned round, int unsigned k);
    return 64'h8172_0000 + 64'(round) * 64'h1000 + 64'(20 + 4 * k) * 64 + 8 * k;
  endfunction

  // X in M with its post-fill hold over
  task own_line(logic [XLEN-1:0] line_va, string what);
    int unsigned waited = 0;
    core.push(core.new_op(1, line_va + 24, SIZE_8, 0, 0, what));
    wait_idle(2000, what);
    while (!home.quiet() || home_line(line_va).dir[0] != DIR_OWNED) begin
      tick();
      if (++waited > 2000) begin
        tb_fail($sformatf("%s: line %h not owned within 2000 cycles of its store", what, line_va & ~64'h3f));
        return;
      end
    end
    tick(16);
  endtask

  // One round. Offsets count from the release of the grant of W, and a
  // negative snoop offset sends no snoop.
  task sb_lock_round(logic [XLEN-1:0] line_va, int unsigned round, int unsigned pattern, int unsigned fills, bit hold_last,
                     int fill_offset, int snoop_offset, output longint released, output tnl_l2_event snoop);
    logic [XLEN-1:0] w_va = 64'h8171_0000 + 64'(round / 8) * 64'h1000 + 64'(8 + round % 8) * 64;
    logic [XLEN-1:0] fill_va[$] = {};
    tnl_l2_line      w_state = home_line(w_va);
    tnl_op           stores[$] = {};
    int unsigned     words[$];
    tnl_l2_txn       other = null;
    tnl_l2_event     answer = null;
    longint          start;
    int unsigned     in_data = 0;
    int unsigned     waited = 0;
    string           what = $sformatf("sb_lock_snoop round %0d", round);

    snoop = null;
    own_line(line_va, what);
    start       = cycle;
    drain_start = -1;
    split_at    = -1;
    retry_at    = -1;
    set_retries = 0;

    // W heads the SB, X collects its stores behind it. Word 3 is left for
    // the other hart.
    w_state.hold_grant = 1'b1;
    core.push(core.new_op(1, w_va, SIZE_8, 0, 0, "W"));
    case (pattern)
      0:       words = '{0, 7};
      1:       words = '{6, 1};
      default: words = '{0, 1, 2, 4, 5, 6, 7};
    endcase
    foreach (words[i]) stores.push_back(core.new_op(1, line_va + 8 * words[i], SIZE_8, 0, 0, "X"));
    foreach (stores[i]) core.push(stores[i]);

    // Load misses to Y, younger than the stores and held at the home
    for (int k = 0; k < int'(fills); k++) begin
      logic [XLEN-1:0] y_va = fill_address(round, k);
      home_line(y_va).hold_grant     = 1'b1;
      home_line(y_va).hold_last_beat = hold_last;
      fill_va.push_back(y_va);
      core.push(core.new_op(0, y_va, SIZE_8, 0, 0, "fill"));
    end
    wait_committed(stores[stores.size() - 1], 2000, what);
    wait_request(w_va, 0, 500, what);
    foreach (fill_va[k]) wait_request(fill_va[k], 0, 500, what);
    if (failed) return;
    tick(20);

    // Release W, then Y, then the other hart's write, in cycle order
    released = cycle;
    w_state.hold_grant = 1'b0;
    for (int offset = 0; offset <= fill_offset + 12 || offset <= snoop_offset; offset++) begin
      if (offset == fill_offset) foreach (fill_va[k]) home_line(fill_va[k]).hold_grant = 1'b0;
      if (offset == fill_offset + 12) foreach (fill_va[k]) home_line(fill_va[k]).hold_last_beat = 1'b0;
      if (offset == snoop_offset) begin
        other = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(line_va), 1);
        other.write_mask = 64'hff << 24;
      end
      tick();
    end
    if (other != null) wait_txn(other, 2000, what);
    wait_idle(2000, what);
    tick(30);
    while (!home.quiet() && !failed) begin
      tick();
      if (++waited > 2000) tb_fail($sformatf("%s: L2 traffic still open after 2000 cycles", what));
    end
    if (failed || other == null) return;

    // Snoop data: none or all of the entry, and the line asked for again
    // when the stores missed it
    answer = snoop_answer(line_va, start, what, snoop);
    if (answer == null) return;
    foreach (stores[i]) begin
      logic [63:0] word = line_word(answer.data, stores[i].vaddr[5:3]);
      in_data += answer.has_data && word == stores[i].store_data;
    end
    if (in_data != 0 && in_data != stores.size()) begin
      tb_fail($sformatf("%s: snoop data holds %0d of the %0d stores of the head entry, a snoop after the first granted word must wait for the last%s",
                        what, in_data, stores.size(), watch.history(va_line(line_va), start)));
    end
    if (set_retries != 0 && in_data != stores.size()) begin
      tb_fail($sformatf("%s: snoop retried on the drain lock answered without the head's stores%s", what, watch.history(va_line(line_va), start)));
    end
    if (in_data == 0 && watch.count(CHAN_REQ, REQ_READ_UNIQUE, va_line(line_va), snoop.cycle) == 0) begin
      tb_fail($sformatf("%s: snoop took X before the head's stores and X was not asked for again%s", what,
                        watch.history(va_line(line_va), start)));
    end

    // Read back through the reference model
    for (int word = 0; word < 8; word++) core.push(core.new_op(0, line_va + 8 * word, SIZE_8, 0, 0, "read back"));
    settle_quick(3000, what);
  endtask

  task test_sb_lock_snoop();
    logic [XLEN-1:0] line_va = 64'h8170_0040;
    int              drain_after = 0;
    int              beat_after = 0;
    int unsigned     round = 0;
    int unsigned     split_rounds = 0;
    int unsigned     retried_rounds = 0;
    int unsigned     near_rounds = 0;
    int unsigned     retries = 0;
    int              beat_from = -3;
    int              beat_to = 1;
    int              snoop_from = -4;
    int              snoop_to = 15;
    longint          released;
    tnl_l2_event     snoop;
    tnl_l2_event     beat;
    string           outcomes = "";
    setup_protocol(20);
    cfg.set_full_speed();
    drain_set = line_va[LINE_OFF_BITS+:SET_BITS];
    start_event_monitor();
    void'($value$plusargs("sb_beat_from=%d", beat_from));
    void'($value$plusargs("sb_beat_to=%d", beat_to));
    void'($value$plusargs("sb_snoop_from=%d", snoop_from));
    void'($value$plusargs("sb_snoop_to=%d", snoop_to));

    // Calibration
    sb_lock_round(line_va, round++, 2, 0, 0, -1, -1, released, snoop);
    if (failed) return;
    if (drain_start < 0) begin
      tb_fail("sb_lock_snoop: the head entry of X never drained in the calibration round");
      return;
    end
    drain_after = int'(drain_start - released);
    sb_lock_round(line_va, round, 2, 1, 0, 12, -1, released, snoop);
    beat = watch.first(CHAN_GNT, GNT_DATA, va_line(fill_address(round, 0)), released);
    round++;
    if (failed) return;
    if (beat == null) begin
      tb_fail("sb_lock_snoop: no GrantData of Y in the calibration round");
      return;
    end
    beat_after = int'(beat.cycle - released) - 12;
    tb_info($sformatf("sb_lock_snoop: X first drains %0d cycles after the release of W, the first beat of Y comes %0d cycles after its release",
                      drain_after, beat_after));

    for (int phase = 0; phase < 4 && !failed; phase++) begin
      int unsigned fills = (phase >= 2) ? 3 : 1;
      cfg.gnt_interleave = (phase == 2) ? 1000 : 0;
      for (int beat_offset = beat_from; beat_offset <= beat_to && !failed; beat_offset++) begin
        for (int snoop_offset = snoop_from; snoop_offset <= snoop_to && !failed; snoop_offset++) begin
          int fill_offset = drain_after + beat_offset - beat_after;
          if (fill_offset < 0 || drain_after + snoop_offset < 0) continue;
          sb_lock_round(line_va, round++, (phase == 1) ? 2 : phase % 2, fills, phase == 3, fill_offset, drain_after + snoop_offset,
                        released, snoop);
          if (failed) return;
          if (split_at >= 0) split_rounds++;
          if (set_retries != 0) retried_rounds++;
          retries += set_retries;
          if (split_at >= 0 && snoop != null) begin
            if (snoop.cycle - split_at >= -2 && snoop.cycle - split_at <= 3) near_rounds++;
            outcomes = {outcomes, $sformatf(" %0d/%0d:%0d%s", beat_offset, snoop_offset, snoop.cycle - split_at, set_retries != 0 ? "R" : "")};
          end
          tb_info($sformatf("sb_lock_snoop phase %0d beat %0d snoop %0d: first drain at +%0d, split at %0s, SNP at %0s, retries on the set %0d%s",
                            phase, beat_offset, snoop_offset, drain_start - released,
                            split_at >= 0 ? $sformatf("+%0d", split_at - released) : "none",
                            snoop != null ? $sformatf("+%0d", snoop.cycle - released) : "none", set_retries,
                            retry_at >= 0 ? $sformatf(", the first at +%0d", retry_at - released) : ""));
        end
      end
    end
    cfg.gnt_interleave = 0;
    tb_info($sformatf("sb_lock_snoop: beat offset/snoop offset:SNP cycle minus split cycle, R for a retry:%s", outcomes));
    $display("MEASURE sb_lock_snoop: %0d snoop retries on the store-buffer drain lock of X (%0d cycles of the cover point on any set) in %0d of %0d rounds; the head of X was split in its first drain cycle in %0d rounds, %0d of them with the SNP transfer from 2 cycles before the split to 3 after",
             retries, all_retries, retried_rounds, round, split_rounds, near_rounds);
    if (retried_rounds == 0) tb_fail("sb_lock_snoop: no snoop was retried on the store-buffer drain lock");
  endtask

  // ===========================================================================
  // lr_head_flush: flushes of the head op inside an LR/SC window
  // ===========================================================================
  // What a flushed head op has done to the reservation stays done, and it is
  // otherwise unchanged. An AMO of a missing line flushed once its ReadUnique
  // is sent, and a FENCE r,r, leave the reservation, so the SC passes. An LR
  // of another line ends the running hold in the cycle after it drains, and
  // only a drained LR asks for its line. A flushed op starts nothing, so a
  // ReadUnique of the LR's line shows that the LR drained before its flush,
  // even when it leaves after the flush, because ownership requests wait in
  // the miss queue. The SC must then fail. With no ReadUnique the LR may still
  // have drained just before its flush, so either result is taken there.
  // No flushed op is fetched again, so the SC follows the flush directly.
  // The flushed AMO's read still completes before the SC can run, so its
  // rounds use an L2 latency of 3 to keep the SC inside the window.
  task test_lr_head_flush();
    logic [XLEN-1:0] base = 64'h81e0_0000;
    int unsigned     window = cfg.lrsc_window;
    int unsigned     kept = 0;
    int unsigned     ended = 0;
    setup_atomics(12);
    start_watch();
    for (int round = 0; round < 16 && !failed; round++) begin
      logic [XLEN-1:0] held_va = base + 64'(round) * 64'h2000;
      logic [XLEN-1:0] other_va = held_va + 64'h1040;
      int              kind = (round < 2) ? 0 : (round < 4) ? 1 : 2;
      tnl_op           lr = core.new_atomic(UOP_LR, held_va, SIZE_8, AMO_ADD, 0, 0, "holds");
      tnl_op           sc = core.new_atomic(UOP_SC, held_va, SIZE_8, AMO_ADD, 0, 0, "after the flush");
      tnl_op           head;
      tnl_l2_event     request;
      longint          start;
      int unsigned     delay = (kind == 2) ? round - 4 : 0;
      int              waited = 0;
      bit              requested;
      longint          at_head;

      case (kind)
        0:       head = core.new_atomic(UOP_AMO, other_va, SIZE_8, AMO_ADD, 0, 0, "flushed at the head");
        1:       head = core.new_fence(4'b0010, 4'b0010, 0, "flushed at the head");
        default: head = core.new_atomic(UOP_LR, other_va, SIZE_8, AMO_ADD, 0, 0, "flushed at the head");
      endcase
      cfg.l2_latency_min = (kind == 0) ? 3 : 12;
      cfg.l2_latency_max = cfg.l2_latency_min;
      load_settled(held_va, "lr_head_flush warm");
      start = cycle;
      head.no_refetch = 1'b1;
      core.push(lr);
      core.push(head);
      wait_committed(lr, 2000, "lr_head_flush");
      while (!(core.rob.size() != 0 && core.rob[0] == head) && !failed) begin
        tick();
        if (++waited > 500) tb_fail("lr_head_flush: the flushed op never reached the ROB head");
      end
      at_head = cycle;

      // The AMO is flushed once its read is on REQ, the others after a delay
      if (kind == 0) wait_request(other_va, 0, 500, "lr_head_flush");
      else tick(delay);
      if (kind != 1 && head.completed) begin
        tb_info($sformatf("lr_head_flush round %0d: %s completed before its flush, round skipped", round, head.describe()));
        wait_settled(3000, "lr_head_flush");
        continue;
      end
      core.directed_flush = head;
      wait_op_removed(head, 50, "lr_head_flush");
      core.push(sc);
      wait_settled(3000, "lr_head_flush");
      sc = done_op(sc, "lr_head_flush");
      if (sc == null) return;

      request   = watch.first(CHAN_REQ, -1, va_line(other_va), start);
      requested = (request != null);
      tb_info($sformatf("lr_head_flush round %0d: %s at the ROB head from cycle %0d, flushed in cycle %0d, its request %s, SC result %0d in cycle %0d, LR result in cycle %0d",
                        round, head.describe(), at_head, head.kill_cycle,
                        request != null ? $sformatf("in cycle %0d (%0d after the flush)", request.cycle, request.cycle - head.kill_cycle) : "never sent",
                        sc.wb_data, sc.wb_cycle, lr.wb_cycle));
      if (kind == 0 && !(requested && request.cycle < head.kill_cycle)) begin
        tb_fail($sformatf("lr_head_flush round %0d: the AMO's ReadUnique was not seen before its flush", round));
      end else if (kind < 2 && sc.wb_cycle - lr.wb_cycle >= window) begin
        tb_fail($sformatf("lr_head_flush round %0d: the SC took %0d cycles after the LR, past the window of %0d, so the case was not reached",
                          round, sc.wb_cycle - lr.wb_cycle, window));
      end else if (kind < 2 && sc.wb_data != 0) begin
        tb_fail($sformatf("lr_head_flush round %0d: %s failed after the head op %s was flushed, which leaves the reservation",
                          round, sc.describe(), head.describe()));
      end else if (kind == 2 && requested && sc.wb_data != 1) begin
        tb_fail($sformatf("lr_head_flush round %0d: %s passed although %s sent its ReadUnique, so it had drained before its flush, which ends the hold",
                          round, sc.describe(), head.describe()));
      end
      if (kind == 2 && requested) ended++;
      if (kind == 2 && sc.wb_data == 0) kept++;
    end
    tb_info($sformatf("lr_head_flush: the LR of another line had drained before its flush in %0d rounds, and the SC passed in %0d", ended, kept));
    if (!failed && ended == 0) tb_fail("lr_head_flush: no LR of another line drained before its flush");
  endtask

  task wait_op_removed(tnl_op op, int unsigned limit, string what);
    int unsigned waited = 0;
    while (!op.killed) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: %s not flushed within %0d cycles", what, op.describe(), limit));
        return;
      end
    end
  endtask

  // ===========================================================================
  // lr_read_end: an LR of the held line reads as the window ends
  // ===========================================================================
  // A second LR of the held line reads under the running hold without
  // restarting it. A snoop queued behind the hold is answered by the end of
  // the window plus the allowance that the specification gives for an LR
  // read still in flight, plus the snoop latency of an owned line. The hold
  // starts before the first LR's writeback, so that cycle bounds its start.
  task test_lr_read_end();
    logic [XLEN-1:0] base = 64'h81f0_0000;
    int unsigned     window = cfg.lrsc_window;
    int unsigned     allowance = 5;
    int unsigned     covered = 0;
    int              baseline;
    void'($value$plusargs("lr_read_allowance=%d", allowance));
    setup_atomics(12);
    start_watch();
    snoop_baseline(base + 64'h8_0000, "lr_read_end", baseline);
    for (int round = 0; round < 16 && !failed; round++) begin
      logic [XLEN-1:0] held_va = base + 64'(round) * 64'h1040;
      tnl_op           first = core.new_atomic(UOP_LR, held_va, SIZE_8, AMO_ADD, 0, 0, "holds");
      tnl_op           second = core.new_atomic(UOP_LR, held_va + 8, SIZE_8, AMO_ADD, 0, 0, "near the end");
      tnl_l2_txn       other;
      tnl_l2_event     snoop;
      tnl_l2_event     answer;
      tnl_l2_event     request;
      longint          hold_end;
      int unsigned     delay = window - 24 + 2 * round;

      own_dirty(held_va, "lr_read_end");
      core.push(first);
      wait_op(first, 2000, "lr_read_end", 1);
      if (failed) return;
      other = home.add_virtual(TXN_VIRTUAL_WRITE, va_line(held_va), 1);
      while (cycle < first.wb_cycle + delay) tick();
      core.push(second);
      wait_txn(other, 2000, "lr_read_end");
      wait_settled(3000, "lr_read_end");
      second = done_op(second, "lr_read_end");
      if (second == null) return;
      answer = snoop_answer(held_va, first.wb_cycle, "lr_read_end", snoop);
      if (answer == null) return;
      hold_end = first.wb_cycle + window;
      request  = watch.first(CHAN_REQ, -1, va_line(held_va), first.wb_cycle);
      tb_info($sformatf("lr_read_end round %0d: first LR result in cycle %0d, second LR dispatched at +%0d and its result at +%0d%s, snoop taken at +%0d and answered at +%0d",
                        round, first.wb_cycle, second.dispatch_cycle - first.wb_cycle, second.wb_cycle - first.wb_cycle,
                        (request != null && request.cycle < second.wb_cycle) ? " after a new request" : " under the hold",
                        snoop.cycle - first.wb_cycle, answer.cycle - first.wb_cycle));
      if ((request == null || request.cycle > second.wb_cycle) && second.wb_cycle + 8 >= hold_end) covered++;
      if (answer.cycle > hold_end + allowance + baseline) begin
        tb_fail($sformatf("lr_read_end round %0d: the snoop was answered %0d cycles after the first LR's result, over the window %0d plus %0d for an LR read in flight plus the owned-line snoop latency %0d",
                          round, answer.cycle - first.wb_cycle, window, allowance, baseline));
      end
    end
    tb_info($sformatf("lr_read_end: %0d rounds had the second LR read under the hold in its last 8 cycles", covered));
    if (!failed && covered == 0) tb_fail("lr_read_end: no second LR read under the hold near the end of the window");
  endtask

  // ===========================================================================
  // refusal_commit: stores committed around a refused ownership grant
  // ===========================================================================
  // Two stores of a line wait in the SB on their ownership request, and the
  // home refuses its grant. A third store commits at an offset from the first
  // cycle of the refused grant at the block, and a fourth in the cycle after
  // bus_error_o pulses. The first two must be dropped and the fourth written.
  // The third commits alone with no other committed store in the SQ, so it
  // must be dropped when it commits before the pulse cycle and written when
  // it commits in that cycle or later. In the barrier variant an I/O store
  // and a fifth store of the line follow the first two, so the third and
  // fifth sit in an entry of their own, which asked for no line and must be
  // written.
  task test_refusal_commit(bit barrier);
    string       what = barrier ? "refusal_io" : "refusal_commit";
    int          offsets[$];
    int unsigned index = 0;
    int unsigned third_dropped = 0;
    int unsigned third_kept = 0;
    int unsigned before_pulse = 0;
    if (barrier) offsets = '{-2, 0, 2};
    else offsets = '{-3, -2, -1, 0, 1, 2, 3, 4, 5};
    setup_protocol(20);
    cfg.set_full_speed();
    for (int kind = 0; kind < 2 && !failed; kind++) begin
      foreach (offsets[i]) begin
        if (failed) break;
        refusal_round(index++, kind == 1, offsets[i], barrier, third_dropped, third_kept, before_pulse);
      end
    end
    if (failed) return;
    if (core.traps != 0) tb_fail($sformatf("%s: %0d ops trapped, but a refused store raises no exception", what, core.traps));
    tb_info($sformatf("%s: %0d rounds, the third store dropped in %0d and written in %0d, committed between the refused grant and the pulse in %0d, %0d doubts settled by the reference model",
                      what, index, third_dropped, third_kept, before_pulse, ref_model.doubts_settled));
    if (!barrier && before_pulse == 0) tb_fail("refusal_commit: no third store committed between the refused grant and its pulse, so the commit offsets did not reach the refused entry");
  endtask

  function bit store_dropped(tnl_op op);
    tnl_line_state state = ref_model.line_state(line_of(op.byte_paddr[0]));
    foreach (state.dropped[0][k]) if (state.dropped[0][k].serial == op.serial) return 1'b1;
    return 1'b0;
  endfunction

  task refusal_round(int unsigned index, bit upgrade, int offset, bit barrier, ref int unsigned third_dropped,
                     ref int unsigned third_kept, ref int unsigned before_pulse);
    string                     what = $sformatf("%s round %0d (%s, offset %0d)", barrier ? "refusal_io" : "refusal_commit",
                                                index, upgrade ? "Grant" : "GrantData", offset);
    logic [XLEN-1:0]           line_va = 64'h81e0_0000 + 64'(index) * 64'h1040;
    logic [LINE_ADDR_BITS-1:0] line = va_line(line_va);
    tnl_l2_line                state = home_line(line_va);
    tnl_op                     first = core.new_op(1, line_va, SIZE_8, 0, 0, "in the SB");
    tnl_op                     second = core.new_op(1, line_va + 12, SIZE_4, 0, 0, "in the SB");
    tnl_op                     third = core.new_op(1, line_va + 16, SIZE_8, 0, 0, "around the refusal");
    tnl_op                     fourth = core.new_op(1, line_va + 24, SIZE_8, 0, 0, "after the pulse");
    tnl_op                     fifth = null;
    tnl_op                     loads[$];
    tnl_l2_event               grant;
    longint                    start;
    int unsigned               base;
    int unsigned               waited = 0;
    int                        grant_at = 4;
    bit                        gone;

    if (upgrade) share_line(line_va, what);
    if (failed) return;
    start = cycle;
    base  = state.request_count;
    state.hold_grant           = 1'b1;
    state.error_next_ownership = 1'b1;
    core.push(first);
    core.push(second);
    if (barrier) begin
      fifth = core.new_op(1, line_va + 40, SIZE_8, 0, 0, "behind an I/O store");
      core.push(core.new_op(1, VA_IO_BARE + 64'h40 * index, SIZE_8, 0, 0, "barrier"));
      core.push(fifth);
    end
    wait_committed(barrier ? fifth : second, 2000, what);
    wait_request(line_va, base, 400, what);
    tick(20);

    // The third store waits completed at the head, then commits in one cycle
    // chosen against the release of the grant
    core.hold_commit   = 1'b1;
    fourth.hold_commit = 1'b1;
    core.push(third);
    core.push(fourth);
    wait_op(fourth, 400, what, 0);
    for (int t = 0; t <= grant_at + offset || t <= grant_at; t++) begin
      state.hold_grant = (t < grant_at);
      core.hold_commit = (t != grant_at + offset);
      tick();
    end
    core.hold_commit = 1'b0;

    // The fourth store commits in the cycle after the pulse
    while (home.bus_errors_due(line) != 0 && !failed) begin
      tick();
      if (++waited > 2000) tb_fail($sformatf("%s: no bus_error_o for line %h within 2000 cycles of the refused grant", what, line_va));
    end
    fourth.hold_commit = 1'b0;
    wait_committed(fourth, 400, what);
    if (failed) return;

    grant = upgrade ? watch.first(CHAN_ACK_IN, ACK_GRANT, line, start) : watch.first(CHAN_GNT, GNT_DATA, line, start);
    if (grant == null || !grant.error) begin
      tb_fail($sformatf("%s: expected the ownership request answered with %s with error%s", what, upgrade ? "Grant" : "GrantData",
                        watch.history(line, start)));
      return;
    end
    third = done_op(third, what);
    if (third.commit_cycle - grant.cycle != offset) begin
      tb_fail($sformatf("%s: the third store committed %0d cycles after the first cycle of the refused grant, not %0d",
                        what, third.commit_cycle - grant.cycle, offset));
      return;
    end
    if (state.bus_error_cycle < grant.cycle) tb_fail($sformatf("%s: bus_error_o pulsed in cycle %0d, before the refused grant in cycle %0d",
                                                           what, state.bus_error_cycle, grant.cycle));

    // Every word of the line from the SB or cache, then from the L2
    for (int pass = 0; pass < 2 && !failed; pass++) begin
      loads.delete();
      for (int word = 0; word < 8; word++) begin
        loads.push_back(core.new_op(0, line_va + 8 * word, SIZE_8, 0, 0, pass == 0 ? "after the pulse" : "from the L2"));
        core.push(loads[word]);
      end
      wait_settled(3000, what);
      if (pass == 0 && ref_model.in_doubt(line, 0)) tb_fail($sformatf("%s: the loads of every word left the dropped stores in doubt (%s)",
                                                                    what, ref_model.doubt_text(line, 0)));
      if (pass == 0) take_back(line_va, what);
    end
    if (failed) return;

    if (!store_dropped(done_op(first, what)) || !store_dropped(done_op(second, what))) tb_fail($sformatf("%s: a store that waited in the refused entry was written", what));
    if (store_dropped(done_op(fourth, what))) tb_fail($sformatf("%s: the store committed after the pulse was dropped", what));
    if (barrier && !store_dropped(done_op(fifth, what))) tb_fail($sformatf("%s: a store of the line behind the I/O store, in another entry, was written", what));
    gone = store_dropped(third);
    if (gone) third_dropped++;
    else third_kept++;
    if (gone == (third.commit_cycle >= state.bus_error_cycle)) begin
      tb_fail($sformatf("%s: the third store committed %0d cycles after the pulse and was %s", what,
                        third.commit_cycle - state.bus_error_cycle, gone ? "dropped" : "written"));
    end
    if (third.commit_cycle >= grant.cycle && third.commit_cycle < state.bus_error_cycle) before_pulse++;
    tb_info($sformatf("%s: refused grant in cycle %0d, third store committed at %0d and %s, bus_error_o at %0d, fourth store committed at %0d",
                      what, grant.cycle, offset, gone ? "dropped" : "written", state.bus_error_cycle - grant.cycle,
                      done_op(fourth, what).commit_cycle - grant.cycle));
  endtask

  // ===========================================================================
  // Refusal windows of the store buffer
  // ===========================================================================
  function int unsigned pulses_of(logic [XLEN-1:0] vaddr);
    longint unsigned key = longint'(va_line(vaddr));
    return pulses_by_line.exists(key) ? pulses_by_line[key] : 0;
  endfunction

  task wait_owned(logic [XLEN-1:0] vaddr, int unsigned limit, string what);
    int unsigned waited = 0;
    while (home_line(vaddr).dir[0] != DIR_OWNED || line_busy(va_line(vaddr))) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: line %h not owned within %0d cycles", what, vaddr & ~64'h3f, limit));
        return;
      end
    end
  endtask

  // The pulse of a refused grant released in cycle since
  task wait_pulse(logic [XLEN-1:0] vaddr, longint since, int unsigned limit, string what);
    int unsigned waited = 0;
    while (home_line(vaddr).bus_error_cycle < since || home.bus_errors_due(va_line(vaddr)) != 0) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: no bus_error_o for line %h within %0d cycles of its refused grant", what, vaddr & ~64'h3f, limit));
        return;
      end
    end
  endtask

  // Every word of the line after the pulse, then from the L2 after a
  // snoop takes the line back
  task read_line_twice(logic [XLEN-1:0] line_va, string what, output tnl_op after[8]);
    for (int pass = 0; pass < 2 && !failed; pass++) begin
      tnl_op loads[8];
      for (int word = 0; word < 8; word++) begin
        loads[word] = core.new_op(0, line_va + 8 * word, SIZE_8, 0, 0, pass == 0 ? "after the pulse" : "from the L2");
        core.push(loads[word]);
      end
      wait_settled(3000, what);
      if (pass == 0) begin
        after = loads;
        take_back(line_va, what);
      end
    end
  endtask

  // Store outcome against the rule: dropped when it sat in the SB in the
  // pulse cycle, written otherwise
  task check_store(tnl_op op, bit expect_dropped, tnl_op after[8], string what);
    tnl_op last = done_op(op, what);
    tnl_op load;
    if (last == null) return;
    load = done_op(after[op.vaddr[5:3]], what);
    if (store_dropped(last) != expect_dropped) begin
      tb_fail($sformatf("%s: store %s committed in cycle %0d was %s by the reference model, expected %s", what, op.label,
                        last.commit_cycle, expect_dropped ? "written" : "dropped", expect_dropped ? "dropped" : "written"));
    end
    if (load == null) return;
    if (expect_dropped && load.wb_data == op.store_data) begin
      tb_fail($sformatf("%s: the load after the pulse returned the dropped store %s (%h)", what, op.label, op.store_data));
    end
    if (!expect_dropped && load.wb_data != op.store_data) begin
      tb_fail($sformatf("%s: the load after the pulse returned %h, expected the store %s (%h)", what, load.wb_data, op.label,
                        op.store_data));
    end
    if (!expect_dropped && memory_word(op.vaddr) != op.store_data) begin
      tb_fail($sformatf("%s: home memory holds %h for store %s, expected %h", what, memory_word(op.vaddr), op.label, op.store_data));
    end
    if (expect_dropped && memory_word(op.vaddr) == op.store_data) begin
      tb_fail($sformatf("%s: home memory holds the dropped store %s", what, op.label));
    end
  endtask

  // ---------------------------------------------------------------------------
  // refusal_taken
  // ---------------------------------------------------------------------------
  // The younger entry's request is refused by GrantData, by Grant for its
  // Upgrade, or by GrantData that waits in an early-grant slot of a full set
  task test_refusal_taken();
    int unsigned rounds = 0;
    int unsigned hit_rounds[3];
    setup_protocol(20);
    cfg.set_full_speed();
    start_event_monitor();
    for (int kind = 0; kind < 3 && !failed; kind++) begin
      hit_rounds[kind] = 0;
      for (int offset = (kind == 2) ? 0 : 4; offset <= ((kind == 2) ? 24 : 12) && !failed; offset++) begin
        int unsigned hits_before = taken_hits;
        taken_round(rounds, kind, offset);
        if (taken_hits != hits_before) hit_rounds[kind]++;
        rounds++;
      end
    end
    if (failed) return;
    tb_info($sformatf("refusal_taken: %0d rounds, window reached in %0d rounds with GrantData, %0d with Grant and %0d from a slot",
                      rounds, hit_rounds[0], hit_rounds[1], hit_rounds[2]));
    if (hit_rounds[0] + hit_rounds[1] + hit_rounds[2] == 0) tb_fail("refusal_taken: no round refused a younger entry's MSHR while the intake held an older entry's request of the line");
  endtask

  // The older entry loses X twice, so it asks again only as the head. The
  // younger entry, behind an I/O store, asks for X at allocation. Its grant is
  // released offset cycles after the head's grant of W, or in the slot case
  // it waits refused in a slot and the other lines of the set are released
  // offset cycles before W.
  task taken_round(int unsigned round, int kind, int offset);
    string           what = $sformatf("refusal_taken case %0d offset %0d", kind, offset);
    bit              upgrade = (kind == 1);
    logic [XLEN-1:0] head_va = 64'h8240_0000 + 64'(round) * 64'h1000 + 64'h80;
    logic [XLEN-1:0] line_va = 64'h8240_0000 + 64'(round) * 64'h1000 + 64'h140;
    tnl_l2_line      head_state = home_line(head_va);
    tnl_l2_line      state = home_line(line_va);
    tnl_op           head = core.new_op(1, head_va + 8, SIZE_8, 0, 0, "head");
    tnl_op           older = core.new_op(1, line_va, SIZE_8, 0, 0, "older");
    tnl_op           younger = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "younger");
    tnl_op           later = core.new_op(1, line_va + 16, SIZE_8, 0, 0, "after the pulse");
    tnl_op           after[8];
    tb_txn_kind_e    snoop_kind = upgrade ? TXN_VIRTUAL_READ : TXN_INVALIDATE;
    int unsigned     pulses = pulses_of(line_va);
    int unsigned     base;
    int unsigned     waited = 0;
    longint          released;
    logic [XLEN-1:0] crowd[$];

    if (upgrade) share_line(line_va, what);
    if (failed) return;
    head_state.hold_grant = 1'b1;
    core.push(head);
    core.push(older);
    wait_committed(older, 2000, what);
    wait_owned(line_va, 2000, what);

    // Two losses of X, the first asked for again at once
    for (int loss = 0; loss < 2 && !failed; loss++) begin
      base = state.request_count;
      wait_txn(home.add_virtual(snoop_kind, va_line(line_va), 1), 1000, what);
      if (loss == 0) begin
        wait_request(line_va, base, 400, what);
        wait_owned(line_va, 2000, what);
      end
    end
    tick(20);
    if (failed) return;

    // Ten held lines of the set take its ways, so X is sent from a slot
    if (kind == 2) begin
      for (int k = 1; k <= 10; k++) begin
        crowd.push_back(64'h8800_0140 + 64'(round) * 64'h10_0000 + 64'(k) * 64'h1000);
        home_line(crowd[$]).hold_grant = 1'b1;
        core.push(core.new_op(1, crowd[$], SIZE_8, 0, 0, "same set"));
      end
    end
    base = state.request_count;
    state.hold_grant           = 1'b1;
    state.error_next_ownership = 1'b1;
    core.push(core.new_op(1, VA_IO_BARE + 64'h40 * round, SIZE_8, 0, 0, "separator"));
    core.push(younger);
    wait_committed(younger, 2000, what);
    wait_request(line_va, base, 400, what);
    tick(30);

    if (kind == 2) begin
      state.hold_grant = 1'b0;
      while (home.bus_errors_due(va_line(line_va)) == 0 && !failed) begin
        tick();
        if (++waited > 400) tb_fail($sformatf("%s: the refused grant of line %h was not sent within 400 cycles", what, line_va));
      end
      tick(20);
      released = cycle;
      foreach (crowd[k]) home_line(crowd[k]).hold_grant = 1'b0;
      tick(offset);
      head_state.hold_grant = 1'b0;
    end else begin
      released = cycle;
      head_state.hold_grant = 1'b0;
      tick(offset);
      state.hold_grant = 1'b0;
    end
    wait_pulse(line_va, released, 2000, what);
    if (failed) return;

    core.push(later);
    read_line_twice(line_va, what, after);
    if (failed) return;
    if (pulses_of(line_va) - pulses != 1) tb_fail($sformatf("%s: %0d bus_error_o pulses for line %h, expected one", what, pulses_of(line_va) - pulses, line_va));
    check_store(older, 1'b1, after, what);
    check_store(younger, 1'b1, after, what);
    check_store(later, 1'b0, after, what);
    if (ref_model.pending_count(va_line(line_va)) != 0) tb_fail($sformatf("%s: stores of line %h still pending after the drain", what, line_va));
    tb_info($sformatf("%s: pulse in cycle %0d, %0d cycles in the window so far", what, state.bus_error_cycle, taken_hits));
  endtask

  // ---------------------------------------------------------------------------
  // refusal_pair
  // ---------------------------------------------------------------------------
  task test_refusal_pair();
    logic [XLEN-1:0] line_va = 64'h8250_0080;
    int unsigned     rounds = 0;
    int unsigned     refused = 0;
    int unsigned     hit_rounds = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    start_event_monitor();
    for (int gap = 0; gap < 16 && !failed; gap += 3) begin
      for (int offset = 0; offset < 20 && !failed; offset += 2) begin
        int unsigned hits_before = pair_hits;
        bit          was_refused;
        pair_round(line_va, gap, offset, was_refused);
        refused += was_refused;
        if (pair_hits != hits_before) hit_rounds++;
        rounds++;
      end
    end
    if (failed) return;
    tb_info($sformatf("refusal_pair: %0d rounds, %0d refused, %0d dropped the closed head with the entry behind it", rounds, refused, hit_rounds));
    if (hit_rounds == 0) tb_fail("refusal_pair: no pulse dropped the closed head together with the entry behind it");
  endtask

  task pair_round(logic [XLEN-1:0] line_va, int gap, int offset, output bit was_refused);
    string       what = $sformatf("refusal_pair gap %0d offset %0d", gap, offset);
    tnl_l2_line  state = home_line(line_va);
    tnl_op       first = core.new_op(1, line_va, SIZE_8, 0, 0, "first");
    tnl_op       second = core.new_op(1, line_va + 8, SIZE_8, 0, 0, "second");
    tnl_op       third = core.new_op(1, line_va + 16, SIZE_8, 0, 0, "third");
    tnl_op       later = core.new_op(1, line_va + 24, SIZE_8, 0, 0, "after the pulse");
    tnl_op       after[8];
    tnl_l2_event snoop = null;
    tnl_l2_event answer = null;
    longint      start;
    longint      released;
    int unsigned pulses;
    int unsigned base;
    int unsigned waited = 0;
    bit          has_first;
    bit          has_second;
    string       outcome;

    was_refused = 1'b0;
    own_dirty(line_va, what);
    if (failed) return;
    start  = cycle;
    pulses = pulses_of(line_va);
    core.hold_commit = 1'b1;
    core.push(first);
    for (int filler = 0; filler < 4 * gap - 1; filler++) core.push(core.new_op(0, line_va + 48, SIZE_8, 0, 0, "filler"));
    core.push(second);
    wait_op(second, 500, what, 0);
    tick(6);
    core.hold_commit = 1'b0;
    tick(offset);
    base = state.request_count;
    state.hold_grant = 1'b1;
    state.error_next_ownership = 1'b1;
    wait_txn(home.add_virtual(TXN_INVALIDATE, va_line(line_va), 1), 2000, what);
    while (state.request_count == base && waited++ < 200) tick();
    if (state.request_count != base) begin
      was_refused = 1'b1;
      core.push(third);
      wait_committed(third, 400, what);
      tick(6);
      released = cycle;
      state.hold_grant = 1'b0;
      wait_pulse(line_va, released, 2000, what);
    end else begin
      state.hold_grant = 1'b0;
      state.error_next_ownership = 1'b0;
    end
    if (failed) return;

    core.push(later);
    read_line_twice(line_va, what, after);
    if (failed) return;
    answer = snoop_answer(line_va, start, what, snoop);
    if (answer == null) return;
    has_first  = answer.has_data && line_word(answer.data, 0) == first.store_data;
    has_second = answer.has_data && line_word(answer.data, 1) == second.store_data;
    if (has_second && !has_first) tb_fail($sformatf("%s: snoop data holds the second store without the older first", what));
    if (pulses_of(line_va) - pulses != int'(was_refused)) begin
      tb_fail($sformatf("%s: %0d bus_error_o pulses for line %h, expected %0d", what, pulses_of(line_va) - pulses, line_va, was_refused));
    end
    check_store(first, was_refused && !has_first, after, what);
    check_store(second, was_refused && !has_second, after, what);
    if (was_refused) check_store(third, 1'b1, after, what);
    check_store(later, 1'b0, after, what);
    if (ref_model.pending_count(va_line(line_va)) != 0) tb_fail($sformatf("%s: stores of line %h still pending after the drain", what, line_va));
    if (was_refused) outcome = "refused";
    else outcome = "no request after the snoop";
    tb_info($sformatf("%s: snoop data has first %0d second %0d, %s, pair cycles so far %0d", what, has_first, has_second,
                      outcome, pair_hits));
  endtask

  // ===========================================================================
  // I/O load window behind cacheable stores
  // ===========================================================================
  // One to four stores to lines held in M and an I/O load are dispatched
  // together, and the core commits each op as soon as it completes, so the
  // commit pointer reaches the load right after the last store. nonint_o must
  // rise once for the load, at least three cycles ahead of its ReadNoSnoop,
  // and stay high until the load has committed.
  task test_io_window();
    logic [XLEN-1:0] base = 64'h8038_0000;
    int unsigned     rounds = 0;
    int unsigned     clean_rounds = 0;
    int              lead_min = -1;
    int              lead_max = -1;
    setup_bare();
    cfg.set_full_speed();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    tick(12);
    for (int line = 0; line < 4; line++) core.push(core.new_op(1, base + 64 * line, SIZE_8, 0, 0, "warm"));
    wait_settled(3000, "io window warm-up");

    for (int round = 0; round < 4 && !failed; round++) begin
      for (int stores = 1; stores <= 4 && !failed; stores++) begin
        int lead;
        bit clean;
        io_window_round(base, stores, rounds, lead, clean);
        rounds++;
        if (clean) clean_rounds++;
        if (lead >= 0 && (lead_min < 0 || lead < lead_min)) lead_min = lead;
        if (lead > lead_max) lead_max = lead;
      end
    end
    $display("MEASURE io_window %0d rounds of 1 to 4 stores and an I/O load: nonint_o rose once and held to the commit in %0d, ReadNoSnoop offered %0d to %0d cycles after the first rise (at least 3)",
             rounds, clean_rounds, lead_min, lead_max);
  endtask

  task io_window_round(logic [XLEN-1:0] base, int unsigned stores, int unsigned index, output int lead, output bit clean);
    string       what = $sformatf("io window round %0d (%0d stores)", index, stores);
    tnl_op       load = core.new_op(0, VA_IO_BARE + 64'h200 + 64'(8 * index), SIZE_8, 0, 0, "io");
    tnl_op       group[$];
    int unsigned rises = 0;
    longint      rise = -1;
    longint      offer = -1;
    longint      early_fall = -1;
    bit          was_high;
    bit          late_high = 1'b0;
    lead  = -1;
    clean = 1'b0;
    for (int k = 0; k < int'(stores); k++) begin
      group.push_back(core.new_op(1, base + 64 * k + 8 * ((index + k) % 8), SIZE_8, 0, 0, "cached"));
    end
    group.push_back(load);

    next_cycle();
    was_high = vif.nonint;
    if (was_high) tb_fail_late("io window high at start", $sformatf("%s: nonint_o high in cycle %0d with no op in flight", what, cycle));
    foreach (group[k]) core.push(group[k]);
    for (int waited = 0; waited < 3000 && !load.killed; waited++) begin
      next_cycle();
      if (vif.nonint && !was_high) begin
        rises++;
        if (rise < 0) rise = cycle;
      end
      if (!vif.nonint && rise >= 0 && early_fall < 0 && (!load.committed || cycle == load.commit_cycle)) early_fall = cycle;
      if (offer < 0 && vif.l2_req_valid && vif.l2_req.op == REQ_READ_NOSNOOP) offer = cycle;
      was_high = vif.nonint;
      if (load.committed && cycle >= load.commit_cycle + 2) begin
        late_high = vif.nonint;
        break;
      end
    end
    wait_settled(3000, what);
    if (failed) return;

    if (load.killed || !load.committed) begin
      tb_fail($sformatf("%s: %s did not commit (killed %0d)", what, load.describe(), load.killed));
      return;
    end
    if (load.exc || !load.wb_valid) tb_fail($sformatf("%s: %s committed without its device data (exc %0d cause %0d)", what, load.describe(), load.exc, load.cause));
    if (offer < 0) begin
      tb_fail($sformatf("%s: no ReadNoSnoop was offered for %s", what, load.describe()));
      return;
    end
    lead = (rise >= 0) ? int'(offer - rise) : -1;
    tb_info($sformatf("%s: last store committed in cycle %0d, nonint_o rose %0d times (first in cycle %0d), fell early in cycle %0d, ReadNoSnoop offered in cycle %0d, load committed in cycle %0d",
                      what, group[stores-1].commit_cycle, rises, rise, early_fall, offer, load.commit_cycle));

    if (rises != 1) begin
      tb_fail_late("io window rises", $sformatf("%s: nonint_o rose %0d times for %s, expected once", what, rises, load.describe()));
    end
    if (early_fall >= 0) begin
      tb_fail_late("io window early fall", $sformatf("%s: nonint_o rose in cycle %0d and fell in cycle %0d, before %s committed in cycle %0d",
                                                       what, rise, early_fall, load.describe(), load.commit_cycle));
    end
    if (rise < 0 || lead < 3) begin
      tb_fail_late("io window lead", $sformatf("%s: ReadNoSnoop offered in cycle %0d, %0d cycles after nonint_o first rose in cycle %0d, expected at least 3",
                                                 what, offer, lead, rise));
    end
    if (late_high) begin
      tb_fail_late("io window late fall", $sformatf("%s: nonint_o still high in cycle %0d, two cycles after %s committed", what,
                                                      load.commit_cycle + 2, load.describe()));
    end
    clean = (rises == 1 && early_fall < 0 && lead >= 3 && !late_high);
  endtask

  // ===========================================================================
  // Fault responses are not kept in the DTLB
  // ===========================================================================
  // Each page starts with an invalid leaf PTE. The access faults, the PTE is
  // then made valid with no sfence.vma, and the same access must walk again
  // and succeed. In the third case a load and a store wait on one faulting
  // walk, and each must take the page fault of its own access type.
  localparam logic [XLEN-1:0] VA_FAULT = 64'h0000_0000_4015_0000;

  task test_fault_not_kept();
    setup_sv39();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    cfg.issue_rate     = 1000;
    for (int page = 0; page < 3; page++) begin
      tb_pte_t pte;
      pte     = '0;
      pte.ppn = new_frame() >> PAGE_BITS;
      xlate.set_leaf(0, VA_FAULT + 64'(page) * 64'h1000, pte);
    end
    tick(12);
    fault_not_kept_case(VA_FAULT, 1'b1, 1'b0);
    if (!failed) fault_not_kept_case(VA_FAULT + 64'h1000, 1'b0, 1'b1);
    if (!failed) fault_not_kept_case(VA_FAULT + 64'h2000, 1'b1, 1'b1);
  endtask

  function int unsigned walks_of(logic [VPN_BITS-1:0] vpn);
    return walker.page_walks.exists(vpn) ? walker.page_walks[vpn] : 0;
  endfunction

  // The ops are held at commit until every one has completed, so each
  // completion is seen before a trap removes the younger op
  task fault_ops(logic [XLEN-1:0] page, bit with_load, bit with_store, string label, output tnl_op ops[$]);
    ops.delete();
    if (with_load) ops.push_back(core.new_op(0, page + 64'h100, SIZE_8, 0, 0, label));
    if (with_store) ops.push_back(core.new_op(1, page + 64'h180, SIZE_8, 0, 0, label));
    foreach (ops[i]) begin
      ops[i].hold_commit = 1'b1;
      ops[i].no_refetch  = 1'b1;
    end
  endtask

  task wait_ops_completed(tnl_op ops[$], string what);
    foreach (ops[i]) wait_op(ops[i], 2000, what, 1'b0);
  endtask

  task release_ops(tnl_op ops[$], bit flush, string what);
    if (flush) core.directed_flush = ops[0];
    foreach (ops[i]) ops[i].hold_commit = 1'b0;
    wait_settled(3000, what);
  endtask

  task fault_not_kept_case(logic [XLEN-1:0] page, bit with_load, bit with_store);
    string               what = $sformatf("fault not kept, %s", choose(with_load && with_store, "load and store on one walk",
                                                                          choose(with_load, "load", "store")));
    logic [VPN_BITS-1:0] vpn = page[38:12];
    tnl_op               ops[$];
    int unsigned         walks_before;
    int unsigned         walks_made;
    bit                  wrong = 1'b0;

    // Faulting walk
    fault_ops(page, with_load, with_store, "invalid PTE", ops);
    walks_before = walks_of(vpn);
    walker.hold_answers = with_load && with_store;
    foreach (ops[i]) core.push(ops[i]);
    if (walker.hold_answers) begin
      int unsigned waited = 0;
      while (!(walker.walking(vpn) && ops[0].load_issued && ops[1].sta_issued) && waited++ < 500) tick();
      tick(20);
      walks_made = walks_of(vpn) - walks_before;
      walker.hold_answers = 1'b0;
      if (walks_made != 1) begin
        tb_fail_late("fault pair walks", $sformatf("%s: the load and store missing on VPN %h made %0d walks while one was in flight, expected 1",
                                                   what, vpn, walks_made));
      end
    end
    wait_ops_completed(ops, what);
    if (failed) return;
    foreach (ops[i]) begin
      exc_cause_e expected = ops[i].is_store ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
      if (!ops[i].exc || ops[i].cause != expected || ops[i].tval != ops[i].vaddr) begin
        tb_fail_late("fault own type", $sformatf("%s: %s completed with exc %0d cause %0d tval %h, expected cause %0d tval %h for an invalid PTE",
                                                 what, ops[i].describe(), ops[i].exc, ops[i].cause, ops[i].tval, expected, ops[i].vaddr));
      end
    end
    release_ops(ops, 1'b0, what);
    if (failed) return;

    // PTE made valid, no sfence.vma
    xlate.map_page(0, page, new_frame(), 1, 1, 0, 1, 1);
    fault_ops(page, with_load, with_store, "PTE now valid", ops);
    walks_before = walks_of(vpn);
    foreach (ops[i]) core.push(ops[i]);
    wait_ops_completed(ops, what);
    if (failed) return;
    walks_made = walks_of(vpn) - walks_before;
    tb_info($sformatf("%s: %0d walks of VPN %h after the PTE was made valid", what, walks_made, vpn));
    if (walks_made == 0) begin
      wrong = 1'b1;
      tb_fail_late("fault kept", $sformatf("%s: no walk of VPN %h after its PTE was made valid, so the DTLB kept the fault response", what, vpn));
    end
    foreach (ops[i]) begin
      if (ops[i].exc) begin
        wrong = 1'b1;
        tb_fail_late("fault repeated", $sformatf("%s: %s completed with cause %0d after its PTE was made valid, expected no exception",
                                                 what, ops[i].describe(), ops[i].cause));
      end
    end

    // A wrong result is flushed, so the models stay consistent for the next case
    release_ops(ops, wrong, what);
  endtask

  // ===========================================================================
  // Store-buffer drain with every line in one set
  // ===========================================================================
  // N committed stores to N lines 4 KiB apart, none in the cache, then FENCE
  // w,rw, from an idle block. The home answers each request after 40 to 80
  // cycles, so grants come out of order, and each WbAck 40 cycles after its
  // victim. The fifth round of each N runs at a fixed latency of 40, and the
  // last two store to new lines of a set that the round before has filled
  // with dirty lines. L is the longest REQ to first GrantData beat of the
  // round. Up to DCACHE_WAYS + 4 lines the drain must end within one round
  // trip, L + 5 x N + 40 cycles, and above it within 2 x L + 5 x N + 40. No
  // line may be asked for twice.
  localparam int unsigned SB_ONE_SET_EXTRA = 4;

  task test_sb_one_set();
    int unsigned counts[$];
    int unsigned lines;
    int unsigned most = (cfg.sb_entries < cfg.mshr_entries) ? cfg.sb_entries : cfg.mshr_entries;
    int unsigned one_trip = cfg.dcache_ways + SB_ONE_SET_EXTRA;
    int unsigned set = 7;
    int unsigned fixed = 40;
    int unsigned in_bound = 0;
    int unsigned rounds = 0;
    int unsigned twice;
    int unsigned twice_owned;
    string       twice_text;
    string       owned_text;
    bit          no_lines[longint unsigned];
    tnl_op       unchecked[$];
    if ($value$plusargs("sb_lines=%d", lines)) counts.push_back(lines);
    else counts = '{4, 7, 8, 12, 16};
    void'($value$plusargs("sb_fixed_cycles=%d", fixed));
    setup_protocol(40);
    cfg.set_full_speed();
    home.wback_latency     = 40;
    home.wback_latency_max = 40;
    tb_info($sformatf("sb_one_set: DCACHE_WAYS %0d, bound L + 5 x N + %0d up to N = %0d, A x L + 5 x N + %0d above with A = ceil(N / %0d)",
                      cfg.dcache_ways, fixed, one_trip, fixed, cfg.dcache_ways - 1));
    foreach (counts[i]) begin
      if (counts[i] > most) begin
        tb_fail($sformatf("sb one set: %0d lines, more than the %0d ownership requests the SB and MSHRs can hold", counts[i], most));
        return;
      end

      // Five rounds in empty sets, the last at a fixed latency, then two in
      // the set of the round before, whose dirty lines are then the victims
      for (int round = 0; round < 7 && !failed; round++) begin
        bit met;
        if (round < 5) set++;
        sb_one_set_round(counts[i], set, (round < 5) ? 0 : 16 * (round - 4), round == 4, fixed, one_trip, unchecked, met);
        rounds++;
        if (met) in_bound++;

        // Rounds 5 and 6 evict the dirty lines of the round before, so the
        // stores of rounds 4 to 6 are checked together after round 6
        if (round != 4 && round != 5 && !failed) sb_one_set_memory(unchecked, $sformatf("sb one set, %0d lines in set %0d", counts[i], set));
      end
    end

    twice = lines_asked_twice(no_lines, twice_owned, twice_text, owned_text);
    $display("MEASURE sb_one_set %0d of %0d drains within their bounds (DCACHE_WAYS %0d, one round trip up to N = %0d), %0d lines requested twice",
             in_bound, rounds, cfg.dcache_ways, one_trip, twice);
    if (twice != 0) tb_fail_late("line requested twice", $sformatf("sb one set: %0d lines requested more than once with no snoop%s", twice, twice_text));
  endtask

  task sb_one_set_round(int unsigned lines, int unsigned set, int unsigned first_slot, bit fixed_latency, int unsigned fixed,
                        int unsigned one_trip, ref tnl_op unchecked[$], output bit met);
    string           what = $sformatf("sb one set, %0d lines in set %0d%s", lines, set, choose(first_slot != 0, " already full", ""));
    logic [XLEN-1:0] base = 64'h8240_0000 + 64'(set) * 64 + 64'(first_slot) * 64'h1000;
    longint          round_start = cycle;
    tnl_op           stores[$];
    tnl_op           fence;
    int              latency = -1;
    int              trips = (lines <= one_trip) ? 1 : (int'(lines) + int'(cfg.dcache_ways) - 2) / (int'(cfg.dcache_ways) - 1);
    int              drain;
    int              bound;
    met = 1'b0;
    cfg.l2_latency_min = 40;
    cfg.l2_latency_max = fixed_latency ? 40 : 80;
    for (int i = 0; i < int'(lines); i++) stores.push_back(core.new_op(1, base + 64'(i) * 64'h1000 + 64'(8 * (i % 8)), SIZE_8, 0, 0, "one set"));
    fence = core.new_fence(4'b0001, 4'b0011, 0, "w,rw");
    foreach (stores[i]) core.push(stores[i]);
    core.push(fence);
    foreach (stores[i]) unchecked.push_back(stores[i]);
    wait_op(fence, 10000, what, 1'b0);
    wait_settled(4000, what);
    if (failed) return;

    // Longest REQ to first GrantData beat among the requests of the round
    foreach (stores[i]) begin
      logic [LINE_ADDR_BITS-1:0] line = va_line(stores[i].vaddr);
      if (watch.first(CHAN_REQ, -1, line, round_start) == null) begin
        tb_fail($sformatf("%s: no request for the store line %h", what, stores[i].vaddr & ~64'h3f));
        return;
      end
    end
    foreach (watch.events[k]) begin
      tnl_l2_event request = watch.events[k];
      tnl_l2_event grant;
      if (request.channel != CHAN_REQ || request.cycle <= round_start || request.line[SET_BITS-1:0] != SET_BITS'(set)) continue;
      grant = watch.grant_of(request);
      if (grant == null) begin
        tb_fail($sformatf("%s: %s has no grant", what, request.describe()));
        return;
      end
      if (int'(grant.cycle - request.cycle) > latency) latency = int'(grant.cycle - request.cycle);
    end

    drain = int'(fence.complete_cycle - stores[0].commit_cycle);
    bound = trips * latency + 5 * int'(lines) + int'(fixed);
    met   = (drain <= bound);
    $display("MEASURE sb_one_set N %0d, %s set, L2 %0d to %0d cycles: L %0d, drain %0d, bound %0d (%0d x L + 5 x %0d + %0d), %s",
             lines, choose(first_slot != 0, "full", "empty"), cfg.l2_latency_min, cfg.l2_latency_max, latency, drain, bound, trips,
             lines, fixed, choose(met, "PASS", "MISS"));
    if (!met) begin
      tb_fail_late("sb one set bound", $sformatf("%s: drained in %0d cycles from the first commit in cycle %0d to the FENCE completion in cycle %0d, over the bound of %0d (%0d x L, L %0d)",
                                                 what, drain, stores[0].commit_cycle, fence.complete_cycle, bound, trips, latency));
    end
  endtask

  // Take every line back from the core, then compare each store's bytes in
  // the home's memory with its data. Each line of the test is stored once.
  task sb_one_set_memory(ref tnl_op stores[$], input string what);
    int unsigned waited = 0;
    int unsigned differ = 0;
    void'(home.sweep());
    while (!home.quiet() || home.core_holds_any()) begin
      tick();
      if (++waited > 4000) begin
        tb_fail($sformatf("%s: lines still held 4000 cycles after the sweep", what));
        return;
      end
    end
    tick(4);
    foreach (stores[i]) begin
      tnl_op                     op = stores[i];
      logic [LINE_ADDR_BITS-1:0] line = va_line(op.vaddr);
      if (op.bytes != 8 || !op.committed) begin
        tb_fail($sformatf("%s: %s was not committed as an 8-byte store", what, op.describe()));
        return;
      end
      if (ref_model.pending_count(line) != 0) begin
        tb_fail($sformatf("%s: %0d committed stores of line %h never reached the L2", what, ref_model.pending_count(line), {line, 6'b0}));
        return;
      end
      for (int b = 0; b < 8; b++) begin
        logic [7:0] value = home.memory.read_byte(op.byte_paddr[b]);
        if (value != op.store_data[8*b+:8]) begin
          if (differ == 0) tb_fail($sformatf("%s: PA %h is %h in the L2, expected %h from %s", what, op.byte_paddr[b], value,
                                             op.store_data[8*b+:8], op.describe()));
          differ++;
        end
      end
    end
    tb_info($sformatf("%s: %0d stores checked in the L2 after the sweep, %0d bytes differ", what, stores.size(), differ));
    stores.delete();
  endtask

  // ===========================================================================
  // Loads to a set whose ways the store buffer holds
  // ===========================================================================
  // Each of six rounds commits 24 stores to fresh lines of one set, 4 KiB
  // apart, then loads 16 other fresh lines of the same set, and ends with a
  // FENCE w,rw. Without snoops no line may be asked for twice, and the grants
  // of the loads and of younger store-buffer entries must not wait for the
  // head to drain. The Sv39 variant spreads the lines over two sets, through
  // pages at a fixed offset, with a slow home.
  localparam int unsigned        SET_LOAD_ROUNDS = 6;
  localparam int unsigned        SET_LOAD_STORES = 24;
  localparam int unsigned        SET_LOAD_LOADS  = 16;
  localparam logic [XLEN-1:0]    VA_SET_LOADS    = 64'h0000_0000_6000_0000;
  localparam logic [PA_BITS-1:0] PA_SET_LOADS    = 44'h0_8300_0000;

  task test_sb_set_loads(bit sv39);
    string           name = sv39 ? "sb_set_loads_sv39" : "sb_set_loads";
    int unsigned     sets[$];
    int unsigned     lines_per_round = SET_LOAD_STORES + SET_LOAD_LOADS;
    int unsigned     slots_per_round;
    int unsigned     loads_done = 0;
    longint          total = 0;
    bit              store_line[longint unsigned];

    sets = sv39 ? '{21, 42} : '{21};
    slots_per_round = lines_per_round / sets.size();
    if (sv39) begin
      xlate.default_map();
      xlate.set_sv39(16'h0007, PRIV_S);
      for (int slot = 0; slot < int'(SET_LOAD_ROUNDS * slots_per_round); slot++) begin
        xlate.map_page(0, VA_SET_LOADS + 64'(slot) * 64'h1000, PA_SET_LOADS + 44'(slot) * 44'h1000);
      end
      xlate_dirty = 1'b1;
      cfg.l2_latency_min     = 100;
      cfg.l2_latency_max     = 200;
      home.wback_latency     = 150;
      home.wback_latency_max = 300;
    end else begin
      setup_bare();
      cfg.l2_latency_min     = 20;
      cfg.l2_latency_max     = 80;
      home.wback_latency     = 2;
      home.wback_latency_max = 20;
    end
    void'($value$plusargs("l2_latency_min=%d", cfg.l2_latency_min));
    void'($value$plusargs("l2_latency_max=%d", cfg.l2_latency_max));
    cfg.set_full_speed();
    cfg.oldest_first = 1'b0;
    start_watch();
    tick(12);

    for (int round = 0; round < int'(SET_LOAD_ROUNDS) && !failed; round++) begin
      tnl_op  stores[$];
      tnl_op  round_loads[$];
      tnl_op  fence;
      longint loads_cycles;
      longint drain_cycles;

      // Line k of the round, in set k mod the set count
      for (int k = 0; k < int'(lines_per_round); k++) begin
        int unsigned     slot = round * slots_per_round + k / sets.size();
        logic [XLEN-1:0]    offset = 64'(slot) * 64'h1000 + 64'(sets[k % sets.size()]) * 64 + 64'(8 * (k % 8));
        logic [XLEN-1:0]    address = (sv39 ? VA_SET_LOADS : 64'(PA_SET_LOADS)) + offset;
        logic [PA_BITS-1:0] physical = PA_SET_LOADS + PA_BITS'(offset);
        if (k < int'(SET_LOAD_STORES)) begin
          stores.push_back(core.new_op(1, address, SIZE_8, 0, 0, "set store"));
          store_line[longint'(line_of(physical))] = 1'b1;
        end else begin
          round_loads.push_back(core.new_op(0, address, SIZE_8, 0, 0, "set load"));
        end
      end
      fence = core.new_fence(4'b0001, 4'b0011, 0, "w,rw");
      foreach (stores[i]) core.push(stores[i]);
      foreach (round_loads[i]) core.push(round_loads[i]);
      core.push(fence);
      wait_op(fence, 40000, $sformatf("%s round %0d", name, round), 1'b0);
      wait_settled(4000, $sformatf("%s round %0d", name, round));
      if (failed) return;

      loads_cycles = 0;
      foreach (round_loads[i]) begin
        tnl_op done = core.final_op(round_loads[i]);
        if (done == null || !done.wb_valid) begin
          tb_fail($sformatf("%s round %0d: %s committed without data", name, round, round_loads[i].describe()));
          return;
        end
        if (done.commit_cycle - stores[0].dispatch_cycle > loads_cycles) loads_cycles = done.commit_cycle - stores[0].dispatch_cycle;
        loads_done++;
      end
      drain_cycles = fence.complete_cycle - stores[0].dispatch_cycle;
      total += drain_cycles;
      $display("MEASURE %s round %0d: loads committed %0d cycles and the FENCE completed %0d cycles after the first store's dispatch",
               name, round, loads_cycles, drain_cycles);
    end
    set_loads_checks(name, total, loads_done, store_line);
  endtask

  // A store's line requested twice fails the run, and with +all_lines so does
  // any line.
  function void set_loads_checks(string name, longint total, int unsigned loads_done, bit store_line[longint unsigned]);
    string       twice_text;
    string       store_text;
    int unsigned twice_stores;
    int unsigned twice = lines_asked_twice(store_line, twice_stores, twice_text, store_text);
    bit          all_lines = $test$plusargs("all_lines");
    int unsigned grants = 0;
    longint      worst = -1;
    string       worst_text = "none";
    string       error = watch.grant_ack_errors();

    // GrantAck after the last beat of each GrantData, or after a Grant
    foreach (watch.events[i]) begin
      tnl_l2_event grant = watch.events[i];
      tnl_l2_event ack;
      longint      delay;
      if (!((grant.channel == CHAN_GNT && grant.op == GNT_DATA) || (grant.channel == CHAN_ACK_IN && grant.op == ACK_GRANT))) continue;
      grants++;
      ack = watch.grant_ack_of(grant);
      if (ack == null) begin
        tb_fail_late("GrantAck missing", $sformatf("%s: %s has no GrantAck", name, grant.describe()));
        continue;
      end
      delay = ack.cycle - grant.last_cycle;
      if (delay > worst) begin
        worst      = delay;
        worst_text = $sformatf("%s, last beat in cycle %0d, GrantAck in cycle %0d", grant.describe(), grant.last_cycle, ack.cycle);
      end
    end

    $display("MEASURE %s: %0d rounds in %0d cycles, %0d loads checked, %0d grants, worst GrantAck %0d cycles after the last beat (%s), %0d lines requested twice (%0d of stores, %0d of loads)",
             name, SET_LOAD_ROUNDS, total, loads_done, grants, worst, worst_text, twice, twice_stores, twice - twice_stores);
    if (error != "") tb_fail_late("GrantAck count", $sformatf("%s: %s", name, error));
    if (twice_stores != 0) begin
      tb_fail_late("store line requested twice", $sformatf("%s: %0d lines of stores requested more than once with no snoop%s", name, twice_stores, store_text));
    end
    if (all_lines && twice != 0) tb_fail_late("line requested twice", $sformatf("%s: %0d lines requested more than once with no snoop%s", name, twice, twice_text));
    if (loads_done != SET_LOAD_ROUNDS * SET_LOAD_LOADS) tb_fail($sformatf("%s: %0d loads checked, expected %0d", name, loads_done, SET_LOAD_ROUNDS * SET_LOAD_LOADS));
  endfunction

  // Lines with more than one cacheable request in the log, those of them that
  // stores write, and the history of the first few of each
  function int unsigned lines_asked_twice(bit store_line[longint unsigned], output int unsigned stores, output string text,
                                          output string store_text);
    int unsigned requests[longint unsigned];
    int unsigned twice = 0;
    stores     = 0;
    text       = "";
    store_text = "";
    foreach (watch.events[i]) begin
      tnl_l2_event     entry = watch.events[i];
      longint unsigned key = longint'(entry.line);
      if (entry.channel != CHAN_REQ || !(entry.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE})) continue;
      if (!requests.exists(key)) requests[key] = 0;
      requests[key]++;
    end
    foreach (requests[key]) begin
      string entry;
      if (requests[key] < 2) continue;
      twice++;
      entry = {$sformatf("\n  line %h, %0d requests:", {key[LINE_ADDR_BITS-1:0], 6'b0}, requests[key]), watch.history(key[LINE_ADDR_BITS-1:0])};
      if (twice <= 4) text = {text, entry};
      if (store_line.exists(key)) begin
        stores++;
        if (stores <= 4) store_text = {store_text, entry};
      end
    end
    return twice;
  endfunction

  // ===========================================================================
  // Grants held for GrantAcks of another hart
  // ===========================================================================
  // Another hart holds some lines unacknowledged while it waits for others,
  // so the home withholds the grants of the first lines until the block has
  // acknowledged grants of the second ones. Every line is in one set, 4 KiB
  // apart, with the home at 10 to 50 cycles. The store variant commits stores
  // to H and the DCACHE_WAYS - 2 lines P1 and on, loads L1 once the P lines
  // are installed, then Y and X, and holds H and L1 for Y and X. The load
  // variant loads A1 to A<DCACHE_WAYS>, then Y and X, and holds the A lines.
  localparam logic [XLEN-1:0] VA_HELD_GRANTS  = 64'h0000_0000_8380_0000;
  localparam int unsigned     HELD_GRANTS_SET = 45;


  task test_held_grants(bit loads_only);
    string                     name = loads_only ? "held_grants_loads" : "held_grants";
    int unsigned               ways = cfg.dcache_ways;
    logic [XLEN-1:0]           address[$];
    string                     label[$];
    logic [LINE_ADDR_BITS-1:0] held[$];
    logic [LINE_ADDR_BITS-1:0] awaited[$];
    tnl_op                     stores[$];
    tnl_op                     loads[$];
    tnl_op                     fence;
    tnl_l2_hold                hold;
    int unsigned               checked_before;
    int unsigned               waited;

    // Lines and roles
    for (int k = 0; k < int'(ways) + 2; k++) begin
      address.push_back(VA_HELD_GRANTS + 64'(HELD_GRANTS_SET) * 64 + 64'(k) * 64'h1000 + 64'(8 * (k % 8)));
      if (k >= int'(ways)) label.push_back(choose(k == int'(ways), "Y", "X"));
      else if (loads_only) label.push_back($sformatf("A%0d", k + 1));
      else if (k == 0) label.push_back("H");
      else if (k == int'(ways) - 1) label.push_back("L1");
      else label.push_back($sformatf("P%0d", k));
    end
    if (loads_only) for (int k = 0; k < int'(ways); k++) held.push_back(va_line(address[k]));
    else held = '{va_line(address[0]), va_line(address[ways-1])};
    awaited = '{va_line(address[ways]), va_line(address[ways+1])};

    setup_bare();
    cfg.l2_latency_min = 10;
    cfg.l2_latency_max = 50;
    cfg.set_full_speed();
    start_watch();
    tick(12);
    checked_before = ref_model.loads_checked;
    hold = home.hold_grants(held, awaited);

    // Stores to H and the P lines, which stay kept behind H
    if (!loads_only) begin
      for (int k = 0; k < int'(ways) - 1; k++) stores.push_back(core.new_op(1, address[k], SIZE_8, 0, 0, label[k]));
      foreach (stores[i]) core.push(stores[i]);
      wait_committed(stores[$], 2000, name);
      for (int k = 1; k < int'(ways) - 1 && !failed; k++) wait_grant_ack(address[k], 2000, name);
      if (failed) return;
      tick(20);
    end

    // Held load lines, each reserving a way
    for (int k = stores.size(); k < int'(ways); k++) begin
      loads.push_back(core.new_op(0, address[k], SIZE_8, 0, 0, label[k]));
      core.push(loads[$]);
    end
    for (int k = stores.size(); k < int'(ways) && !failed; k++) wait_request(address[k], 0, 2000, name);
    if (failed) return;

    // Victim choices of one set are about 5 cycles apart (section 9)
    tick(5 * ways + 20);

    // Y and X, granted after 10 to 50 cycles
    for (int k = ways; k < int'(ways) + 2; k++) begin
      loads.push_back(core.new_op(0, address[k], SIZE_8, 0, 0, label[k]));
      core.push(loads[$]);
    end
    for (waited = 0; waited < 1000 && !(line_granted(va_line(address[ways])) && line_granted(va_line(address[ways+1]))); waited++) tick();
    foreach (address[k]) tb_info($sformatf("%s %s", name, line_events(label[k], va_line(address[k]))));
    report_held_pattern(name, loads_only, address, label);

    // The home fails the run when the held grants wait past its limit
    wait_idle(cfg.hang_cycles, name);
    if (failed) return;
    fence = core.new_fence(4'b0001, 4'b0011, 0, "w,rw");
    core.push(fence);
    wait_op(fence, 4000, name, 1'b0);
    if (failed) return;

    foreach (address[k]) tb_info($sformatf("%s %s", name, line_events(label[k], va_line(address[k]))));
    if (hold.released_cycle < 0) begin
      tb_fail($sformatf("%s: loads done with the held grants never released", name));
      return;
    end
    foreach (held[k]) begin
      tnl_l2_event request = watch.first(CHAN_REQ, -1, held[k]);
      tnl_l2_event grant = (request != null) ? watch.grant_of(request) : null;
      if (grant != null && grant.cycle <= hold.released_cycle) begin
        tb_fail($sformatf("%s: %s came before the GrantAcks that release it in cycle %0d", name, grant.describe(), hold.released_cycle));
      end
    end
    foreach (loads[i]) begin
      tnl_op done = done_op(loads[i], name);
      if (done != null && !done.wb_valid) tb_fail($sformatf("%s: %s committed without data", name, done.describe()));
    end
    if (ref_model.loads_checked - checked_before != loads.size()) begin
      tb_fail($sformatf("%s: %0d loads checked by the reference model, expected %0d", name, ref_model.loads_checked - checked_before,
                        loads.size()));
    end
    $display("MEASURE %s: held grants released in cycle %0d, %0d cycles after the hold began, %0d loads checked, FENCE done in cycle %0d",
             name, hold.released_cycle, hold.released_cycle - hold.armed_cycle, loads.size(), fence.complete_cycle);
  endtask

  task wait_grant_ack(logic [XLEN-1:0] vaddr, int unsigned limit, string what);
    int unsigned waited = 0;
    while (watch.first(CHAN_ACK_OUT, -1, va_line(vaddr)) == null) begin
      tick();
      if (++waited > limit) begin
        tb_fail($sformatf("%s: no GrantAck of line %h within %0d cycles%s", what, vaddr & ~64'h3f, limit, watch.history(va_line(vaddr))));
        return;
      end
    end
  endtask

  function bit line_granted(logic [LINE_ADDR_BITS-1:0] line);
    tnl_l2_event request = watch.first(CHAN_REQ, -1, line);
    tnl_l2_event grant = (request != null) ? watch.grant_of(request) : null;
    return grant != null && grant.last_cycle > grant.cycle;
  endfunction

  function string cycle_text(longint value);
    return (value < 0) ? "none" : $sformatf("%0d", value);
  endfunction

  function string line_events(string role, logic [LINE_ADDR_BITS-1:0] line);
    tnl_l2_event request = watch.first(CHAN_REQ, -1, line);
    tnl_l2_event grant;
    tnl_l2_event ack;
    if (request == null) return $sformatf("%s line %h: no request", role, {line, 6'b0});
    grant = watch.grant_of(request);
    ack   = (grant != null) ? watch.grant_ack_of(grant) : null;
    return $sformatf("%s line %h: %s id %0d in cycle %0d, grant beats in cycles %s to %s, GrantAck in cycle %s",
                     role, {line, 6'b0}, choose(request.op == REQ_READ_SHARED, "ReadShared", choose(request.op == REQ_READ_UNIQUE, "ReadUnique", "Upgrade")),
                     request.id, request.cycle, cycle_text((grant != null) ? grant.cycle : -1),
                     cycle_text((grant != null) ? grant.last_cycle : -1), cycle_text((ack != null) ? ack.cycle : -1));
  endfunction

  // Whether the run reached the pattern: every way of the set kept or reserved
  // by a held request when the grants of Y and X arrive
  function void report_held_pattern(string name, bit loads_only, logic [XLEN-1:0] address[$], string label[$]);
    int unsigned ways = cfg.dcache_ways;
    longint      late_request = -1;
    longint      late_grant = -1;
    int unsigned reserved = 0;
    int unsigned kept = 0;
    string       missing = "";
    for (int k = ways; k < int'(ways) + 2; k++) begin
      tnl_l2_event request = watch.first(CHAN_REQ, -1, va_line(address[k]));
      tnl_l2_event grant = (request != null) ? watch.grant_of(request) : null;
      if (request != null && (late_request < 0 || request.cycle < late_request)) late_request = request.cycle;
      if (grant != null && grant.last_cycle > late_grant) late_grant = grant.last_cycle;
    end
    for (int k = 0; k < int'(ways); k++) begin
      logic [LINE_ADDR_BITS-1:0] line = va_line(address[k]);
      tnl_l2_event request = watch.first(CHAN_REQ, -1, line);
      tnl_l2_event grant = (request != null) ? watch.grant_of(request) : null;
      tnl_l2_event ack = (grant != null) ? watch.grant_ack_of(grant) : null;
      bit          is_kept = !loads_only && k != 0 && k != int'(ways) - 1;
      if (is_kept && ack != null && late_request >= 0 && ack.cycle < late_request) kept++;
      else if (!is_kept && (grant == null || (late_grant >= 0 && grant.cycle > late_grant))) reserved++;
      else missing = {missing, " ", label[k]};
    end
    tb_info($sformatf("%s pattern: Y and X asked for from cycle %s, their last grant beat in cycle %s, %0d ways held by installed store lines before that, %0d requested with their grants held%s",
                      name, cycle_text(late_request), cycle_text(late_grant), kept, reserved,
                      choose(missing == "", ", every way of the set", {", not reached for", missing})));
  endfunction

  // ===========================================================================
  // Exact D bit: a store-type walk is non-interruptible
  // ===========================================================================
  // A load fills the DTLB with a page whose A is set and D clear, then a store
  // to it (or an AMO) at the ROB head walks with its own access type. The
  // walker refuses the request for 20 cycles, and a few cycles into that hold
  // the core wants an interrupt kill, or a flush from the op, which is not
  // fetched again. The core holds either while nonint_o is high. D may be set
  // only for an op that is performed, and a store-type request must be
  // offered only inside the window.
  localparam logic [XLEN-1:0] VA_DWALK = 64'h0000_0000_4016_0000;

  bit          walk_monitor_on;
  int unsigned walk_outside_window;
  int unsigned dirty_removed;
  int unsigned walk_access_changed;

  task test_store_walk_kill();
    int unsigned page = 0;
    int unsigned performed = 0;
    int unsigned removed = 0;
    int unsigned kills_held;
    int unsigned flushes_held;
    setup_sv39();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    cfg.issue_rate     = 1000;
    for (int k = 0; k < 16; k++) xlate.map_page(0, VA_DWALK + 64'(k) * 64'h1000, new_frame(), 1, 1, 0, 1, 0);
    tick(12);
    walker.head_check_late = 1'b1;
    start_walk_monitor();
    kills_held   = core.kills_deferred;
    flushes_held = core.flushes_deferred;
    for (int delay = 0; delay < 6 && !failed; delay++) begin
      for (int flush = 0; flush < 2 && !failed; flush++) begin
        store_walk_case(VA_DWALK + 64'(page++) * 64'h1000, UOP_STORE, flush, delay, performed, removed);
      end
    end
    for (int flush = 0; flush < 2 && !failed; flush++) store_walk_case(VA_DWALK + 64'(page++) * 64'h1000, UOP_AMO, flush, 0, performed, removed);
    $display("MEASURE store_walk_kill %0d cases: %0d ops performed, %0d removed (%0d of them with D set), %0d store- or AMO-type requests offered outside the window, %0d cycles of kills and %0d of flushes held by nonint_o",
             page, performed, removed, dirty_removed, walk_outside_window, core.kills_deferred - kills_held, core.flushes_deferred - flushes_held);
  endtask

  // A store- or AMO-type request needs nonint_o in the previous cycle, and its
  // access type holds while it waits
  task start_walk_monitor();
    if (walk_monitor_on) return;
    walk_monitor_on = 1'b1;
    fork
      begin
        bit      nonint_before = 1'b0;
        bit      waiting = 1'b0;
        access_e access_before = ACCESS_LOAD;
        forever begin
          next_cycle();
          if (!vif.rst_ni) begin
            nonint_before = 1'b0;
            waiting       = 1'b0;
            continue;
          end
          if (vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD && !nonint_before) begin
            if (!waiting) walk_outside_window++;
            tb_fail_late("walk outside window", $sformatf("%s-type walk request for VPN %h offered in cycle %0d with nonint_o low in cycle %0d",
                                                          choose(vif.walk_req.access == ACCESS_AMO, "AMO", "store"), vif.walk_req.vpn, cycle, cycle - 1));
          end
          if (waiting && (!vif.walk_req_valid || vif.walk_req.access != access_before)) begin
            walk_access_changed++;
            tb_fail_late("walk access changed", $sformatf("walk request for VPN %h refused in cycle %0d with access %0d, then valid %0d with access %0d",
                                                          vif.walk_req.vpn, cycle - 1, access_before, vif.walk_req_valid, vif.walk_req.access));
          end
          nonint_before = vif.nonint;
          waiting       = vif.walk_req_valid && !vif.walk_req_ready;
          access_before = vif.walk_req.access;
        end
      end
    join_none
  endtask

  task store_walk_case(logic [XLEN-1:0] page, uop_type_e kind, bit flush, int unsigned delay, ref int unsigned performed,
                       ref int unsigned removed);
    string               what = $sformatf("store walk, %s with a %s %0d cycles into the hold", choose(kind == UOP_AMO, "AMO", "store"),
                                          choose(flush, "flush", "kill"), delay);
    logic [VPN_BITS-1:0] vpn = page[38:12];
    tnl_op               op;
    tb_pte_t             pte;
    int                  level;
    longint              offered = -1;
    bit                  asked = 1'b0;
    bit                  window_fall = 1'b0;

    // DTLB entry with A set and D clear
    core.push(core.new_op(0, page + 64'h40, SIZE_8, 0, 0, "DTLB fill"));
    wait_settled(3000, what);
    if (failed) return;
    void'(xlate.find_leaf(vpn, pte, level));
    if (pte.d) begin
      tb_fail($sformatf("%s: D already set for VPN %h after a load", what, vpn));
      return;
    end

    if (kind == UOP_AMO) op = core.new_atomic(UOP_AMO, page + 64'h80, SIZE_8, AMO_ADD, 0, 0, "D clear");
    else op = core.new_op(1, page + 64'h80, SIZE_8, 0, 0, "D clear");
    op.no_refetch      = 1'b1;
    walker.hold_ready  = 1'b1;
    next_cycle();
    core.push(op);
    for (int waited = 0; waited < 3000; waited++) begin
      next_cycle();
      if (offered < 0 && vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD && vif.walk_req.vpn == vpn) offered = cycle;
      if (offered < 0 && (op.completed || op.killed || waited > 500)) break;

      // The window holds until the op has committed
      if (offered >= 0 && !op.killed && (!op.committed || cycle == op.commit_cycle) && !vif.nonint && !window_fall) begin
        window_fall = 1'b1;
        tb_fail_late("store walk window", $sformatf("%s: nonint_o low in cycle %0d, after the %s-type request was offered in cycle %0d and before %s committed",
                                                    what, cycle, choose(kind == UOP_AMO, "AMO", "store"), offered, op.describe()));
      end

      // The kill or flush lands in the cycle after it is asked for
      if (offered >= 0 && !asked && cycle >= offered + longint'(delay)) begin
        asked = 1'b1;
        if (flush) core.wanted_flush = op;
        else core.directed_kill = 1'b1;
      end
      if (offered >= 0 && cycle >= offered + 20) walker.hold_ready = 1'b0;
      if (asked && !walker.hold_ready && (op.committed || op.killed) && walker.outstanding.size() == 0 && !vif.walk_req_valid &&
          !vif.nonint && !core.directed_kill && core.wanted_flush == null) break;
    end
    walker.hold_ready = 1'b0;
    if (offered < 0) begin
      tb_fail($sformatf("%s: %s offered no %s-type walk for VPN %h (completed %0d, killed %0d)", what, op.describe(),
                        choose(kind == UOP_AMO, "AMO", "store"), vpn, op.completed, op.killed));
      return;
    end
    wait_settled(3000, what);
    if (failed) return;

    // D only for a performed op
    void'(xlate.find_leaf(vpn, pte, level));
    if (op.committed) performed++;
    else removed++;
    tb_info($sformatf("%s: request offered in cycle %0d, %s in cycle %0d, D %0d", what, offered,
                      choose(op.committed, "committed", "removed"), op.committed ? op.commit_cycle : op.kill_cycle, pte.d));
    if (pte.d && !op.committed) begin
      dirty_removed++;
      tb_fail_late("D without store", $sformatf("%s: D set for VPN %h, but %s was removed in cycle %0d and never performed", what, vpn,
                                                op.describe(), op.kill_cycle));
    end
    if (!pte.d && op.committed) tb_fail_late("store without D", $sformatf("%s: %s committed with D still clear for VPN %h", what, op.describe(), vpn));
  endtask

  // ===========================================================================
  // Store-type walks among younger misses
  // ===========================================================================
  // Two to four stores to pages with D clear, each with a DTLB entry that
  // holds D clear or with none, reach the ROB head one after another, while
  // younger loads to other pages miss the DTLB and take walk slots as
  // earlier walks are answered. The walker answers after a few to a few tens
  // of cycles and holds ready low at random. The walker model checks in
  // every run that the store-type walk is offered in the cycle after
  // nonint_o rises. This test counts the windows in which a younger miss
  // took a walk slot in the cycle before the rise, and a lower slot than the
  // store's, and fails when no window had the lower slot.
  localparam logic [XLEN-1:0] VA_YSTORE      = 64'h0000_0000_4018_0000;
  localparam logic [XLEN-1:0] VA_YLOAD       = 64'h0000_0000_4030_0000;
  localparam int unsigned     YOUNGER_ROUNDS = 96;
  localparam int unsigned     YOUNGER_STORES = 4;
  localparam int unsigned     YOUNGER_PAGES  = 32;

  bit          younger_monitor_on;
  int unsigned younger_windows;
  int unsigned younger_before_rise;
  int unsigned younger_lower;
  int unsigned younger_at_rise;
  int unsigned steered;
  tnl_op       probe_loads[$];
  tnl_op       probe_stores[$];
  tnl_op       probe_due;
  longint      probe_cycle;

  task test_store_walk_younger();
    logic [XLEN-1:0] load_pages[$];
    int unsigned     stores_done = 0;
    setup_sv39();
    cfg.walk_latency_min = 3;
    cfg.walk_latency_max = 40;
    cfg.walk_stall       = 300;
    cfg.issue_rate       = 1000;
    cfg.commit_rate      = 1000;
    cfg.l2_latency_min   = 20;
    cfg.l2_latency_max   = 60;
    for (int k = 0; k < YOUNGER_ROUNDS * YOUNGER_STORES; k++) begin
      xlate.map_page(0, VA_YSTORE + 64'(k) * 64'h1000, new_frame(), 1, 1, 0, 1, 0);
    end
    for (int k = 0; k < YOUNGER_PAGES; k++) begin
      load_pages.push_back(VA_YLOAD + 64'(k) * 64'h1000);
      xlate.map_page(0, load_pages[k], new_frame());
    end
    tick(12);
    start_younger_monitor();

    for (int round = 0; round < YOUNGER_ROUNDS && !failed; round++) begin
      int unsigned     stores = 2 + rand_below(YOUNGER_STORES - 1);
      int unsigned     loads = 4 + rand_below((cfg.lq_entries < 24) ? 7 : 16);
      int unsigned     hold = rand_below(40);
      int unsigned     next_page = 0;
      logic [XLEN-1:0] pages[$];
      string           what = $sformatf("store walk younger %0d", round);

      // Load pages in random order
      for (int i = YOUNGER_PAGES - 1; i > 0; i--) begin
        int              j = rand_below(i + 1);
        logic [XLEN-1:0] swap = load_pages[i];
        load_pages[i] = load_pages[j];
        load_pages[j] = swap;
      end

      // Every store's line is brought into the cache and its page into the
      // DTLB with D clear, and about half the entries are fenced again
      sfence(1'b0, '0, 1'b0);
      for (int k = 0; k < stores; k++) begin
        pages.push_back(VA_YSTORE + 64'(round * YOUNGER_STORES + k) * 64'h1000);
        core.push(core.new_op(0, pages[k] + 64'h40, SIZE_8, 0, 0, "DTLB fill"));
      end
      wait_settled(3000, what);
      if (failed) return;
      foreach (pages[k]) if (chance(500)) sfence(1'b1, pages[k], 1'b0);

      // Commit is held behind an older load that hits while the loads come
      // a few cycles apart, so that the first store reaches the head among
      // their walks
      core.hold_commit = 1'b1;
      core.push(core.new_op(0, pages[0] + 64'h40 + 64'(8 * rand_below(8)), SIZE_8, 0, 0, "older"));
      foreach (pages[k]) begin
        tnl_op store = core.new_op(1, pages[k] + 64'(8 * rand_below(512)), SIZE_8, 0, 0, "D clear");
        probe_stores.push_back(store);
        core.push(store);
      end
      foreach (pages[k]) begin
        tnl_op probe = core.new_op(0, load_pages[next_page++] + 64'(8 * rand_below(512)), SIZE_8, 0, 0, "probe");
        probe.hold_load = 1'b1;
        probe_loads.push_back(probe);
        core.push(probe);
      end
      for (int i = 0; i < loads; i++) begin
        core.push(core.new_op(0, load_pages[next_page++] + 64'(8 * rand_below(512)), SIZE_8, 0, 0, "younger"));
        tick(rand_below(8));
      end
      tick(hold);
      core.hold_commit = 1'b0;
      wait_settled(5000, what);
      if (failed) return;

      foreach (pages[k]) begin
        tb_pte_t pte;
        int      level;
        void'(xlate.find_leaf(pages[k][38:12], pte, level));
        stores_done++;
        if (!pte.d || !walker.store_walks.exists(pages[k][38:12])) begin
          tb_fail_late("store without D", $sformatf("%s: the store to page %h committed with D %0d and %0d store-type walks", what, pages[k], pte.d,
                                                    walker.store_walks.exists(pages[k][38:12]) ? walker.store_walks[pages[k][38:12]] : 0));
        end
      end
    end
    $display("MEASURE store_walk_younger %0d rounds, %0d stores: %0d store windows (%0d reached with two or more walks out), %0d with a younger miss given a walk slot in the cycle before nonint_o rose (%0d of them a lower slot than the store's), %0d with one in the rise cycle",
             YOUNGER_ROUNDS, stores_done, younger_windows, steered, younger_before_rise, younger_lower, younger_at_rise);
    if (younger_lower == 0) tb_fail("store_walk_younger: no younger miss took a lower walk slot than the store in the cycle before nonint_o rose");
  endtask

  // Each store has a probe load, younger than every store of the round, that
  // is held back from issue. When a store becomes the oldest op, the walks
  // out are answered one a cycle from the highest ID down, starting 1 to 10
  // cycles later, so that a lower slot frees in each cycle around the
  // store's lookup at the head. Its probe is let go at a random cycle of
  // that run of answers.
  function void steer_answers(tnl_op store);
    tnl_walk order[$];
    longint  first = cycle + 1 + rand_below(10);
    foreach (walker.outstanding[i]) order.push_back(walker.outstanding[i]);
    order.rsort(walk) with (walk.request.id);
    foreach (order[i]) order[i].due_cycle = first + i;
    if (order.size() >= 2) steered++;
    foreach (probe_stores[i]) begin
      if (probe_stores[i] == store) begin
        probe_due   = probe_loads[i];
        probe_cycle = first + rand_below(order.size() + 3);
      end
    end
  endfunction

  // Probes go at their steered cycle, or once their store is no longer the
  // oldest op
  function void release_probes();
    if (probe_due != null && cycle >= probe_cycle) begin
      probe_due.hold_load = 1'b0;
      probe_due = null;
    end
    while (probe_stores.size() != 0 && (probe_stores[0].committed || probe_stores[0].killed)) begin
      probe_loads[0].hold_load = 1'b0;
      void'(probe_loads.pop_front());
      void'(probe_stores.pop_front());
    end
  endfunction

  // A lookup that misses is given a walk slot. It is a new walk unless the
  // slot was last given to the same page and has not been answered since.
  // The slots given to ops younger than the store in the cycle before the
  // rise and in the rise cycle are set against the slot of the store-type
  // walk once it is offered.
  typedef struct {
    int       slot;
    rob_tag_t rob;
  } younger_slot_t;

  task start_younger_monitor();
    if (younger_monitor_on) return;
    younger_monitor_on = 1'b1;
    fork
      begin
        logic [VPN_BITS-1:0] slot_vpn[int];
        bit                  slot_open[int];
        younger_slot_t       given_before[$];
        younger_slot_t       given_now[$];
        int                  window_before[$];
        int                  window_now[$];
        tnl_op               window_store;
        tnl_op               head_before;
        bit                  nonint_before = 1'b0;
        forever begin
          next_cycle();
          if (!vif.rst_ni) begin
            slot_vpn.delete();
            slot_open.delete();
            given_before.delete();
            window_store  = null;
            nonint_before = 1'b0;
            continue;
          end

          // Slots given in this cycle
          given_now.delete();
          for (int p = 0; p <= MAX_PIPES; p++) begin
            dtlb_req_t           request = vif.dtlb_req[p];
            dtlb_rsp_t           response = vif.dtlb_rsp[p];
            int                  slot = response.walk_id;
            logic [VPN_BITS-1:0] vpn = request.vaddr[38:12];
            if (!request.valid || !response.miss || response.no_slot) continue;
            if (slot_open.exists(slot) && slot_open[slot] && slot_vpn[slot] == vpn) continue;
            slot_vpn[slot]  = vpn;
            slot_open[slot] = 1'b1;
            given_now.push_back('{slot: slot, rob: request.rob});
          end
          if (vif.walk_rsp_valid) slot_open[int'(vif.walk_rsp.id)] = 1'b0;

          // The store's slot shows when its store-type walk is offered
          if (window_store != null && vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD &&
              vif.walk_req.vpn == window_store.vaddr[38:12]) begin
            int store_slot = vif.walk_req.id;
            if (window_before.size() != 0) younger_before_rise++;
            if (window_now.size() != 0) younger_at_rise++;
            foreach (window_before[i]) begin
              if (window_before[i] < store_slot) begin
                younger_lower++;
                break;
              end
            end
            tb_trace($sformatf("store walk younger: slot %0d for %s, younger slots %p before the rise and %p in it",
                               store_slot, window_store.describe(), window_before, window_now));
            window_store = null;
          end

          if (vif.nonint && !nonint_before && core.head_now != null && core.head_now.kind == UOP_STORE) begin
            younger_windows++;
            window_store = core.head_now;
            window_before.delete();
            window_now.delete();
            foreach (given_before[i]) if (rob_older(window_store.rob, given_before[i].rob)) window_before.push_back(given_before[i].slot);
            foreach (given_now[i]) if (rob_older(window_store.rob, given_now[i].rob)) window_now.push_back(given_now[i].slot);
          end
          // Steering of the walker and the probes
          if (core.head_now != head_before && core.head_now != null && core.head_now.kind == UOP_STORE) steer_answers(core.head_now);
          release_probes();
          head_before = core.head_now;
          nonint_before = vif.nonint;
          given_before  = given_now;
        end
      end
    join_none
  endtask

  // ===========================================================================
  // Loads dispatched around a bus error pulse
  // ===========================================================================
  // Two stores of a line, the second over the upper half of the first, wait
  // in the SB on an ownership request whose grant the home refuses. A load of
  // their word is held at dispatch and released at an offset from the release
  // of the grant, so that it is dispatched before, in or after the pulse
  // cycle. The reference model judges every value it returns.
  task test_refusal_load();
    int unsigned index = 0;
    int unsigned ahead = 0;
    int unsigned in_pulse = 0;
    int unsigned after = 0;
    int unsigned forwarded = 0;
    setup_protocol(20);
    cfg.set_full_speed();
    for (int kind = 0; kind < 2 && !failed; kind++) begin
      for (int offset = -2; offset <= 12 && !failed; offset++) begin
        refusal_load_round(index++, kind == 1, offset, ahead, in_pulse, after, forwarded);
      end
    end
    if (failed) return;
    $display("MEASURE refusal_load %0d rounds: load dispatched before the pulse cycle in %0d (%0d of them read the dropped stores), in it in %0d, after it in %0d",
             index, ahead, forwarded, in_pulse, after);
    if (in_pulse == 0 || ahead == 0 || after == 0) begin
      tb_fail($sformatf("refusal_load: the dispatch offsets did not reach a load before, in and after the pulse cycle (%0d, %0d, %0d)",
                        ahead, in_pulse, after));
    end
  endtask

  task refusal_load_round(int unsigned index, bit upgrade, int offset, ref int unsigned ahead, ref int unsigned in_pulse,
                          ref int unsigned after, ref int unsigned forwarded);
    string                     what = $sformatf("refusal_load round %0d (%s, offset %0d)", index, upgrade ? "Grant" : "GrantData", offset);
    logic [XLEN-1:0]           line_va = 64'h81f0_0000 + 64'(index) * 64'h1040;
    logic [LINE_ADDR_BITS-1:0] line = va_line(line_va);
    tnl_l2_line                state = home_line(line_va);
    tnl_op                     first = core.new_op(1, line_va, SIZE_8, 0, 0, "in the SB");
    tnl_op                     second = core.new_op(1, line_va + 4, SIZE_4, 0, 0, "in the SB");
    tnl_op                     load = core.new_op(0, line_va, SIZE_8, 0, 0, "around the pulse");
    tnl_l2_event               grant;
    logic [63:0]               dropped_word;
    longint                    start;
    int unsigned               base;
    int unsigned               waited = 0;
    int                        grant_at = 4;
    int                        lead;

    if (upgrade) share_line(line_va, what);
    if (failed) return;
    start = cycle;
    base  = state.request_count;
    state.hold_grant           = 1'b1;
    state.error_next_ownership = 1'b1;
    core.push(first);
    core.push(second);
    wait_committed(second, 2000, what);
    wait_request(line_va, base, 400, what);
    tick(20);

    // Release the grant and the load's dispatch against each other
    core.hold_dispatch = 1'b1;
    core.push(load);
    for (int t = 0; t <= grant_at + offset || t <= grant_at; t++) begin
      state.hold_grant   = (t < grant_at);
      core.hold_dispatch = (t != grant_at + offset);
      tick();
    end
    core.hold_dispatch = 1'b0;
    while (home.bus_errors_due(line) != 0 && !failed) begin
      tick();
      if (++waited > 2000) tb_fail($sformatf("%s: no bus_error_o for line %h within 2000 cycles of the refused grant", what, line_va));
    end
    wait_settled(3000, what);
    if (failed) return;

    grant = upgrade ? watch.first(CHAN_ACK_IN, ACK_GRANT, line, start) : watch.first(CHAN_GNT, GNT_DATA, line, start);
    if (grant == null || !grant.error) begin
      tb_fail($sformatf("%s: expected the ownership request answered with %s with error%s", what, upgrade ? "Grant" : "GrantData",
                        watch.history(line, start)));
      return;
    end
    if (!store_dropped(done_op(first, what)) || !store_dropped(done_op(second, what))) begin
      tb_fail($sformatf("%s: a store that waited in the refused entry was written", what));
      return;
    end

    // The committed copy counts, since a load that met the refused fill traps and is fetched again
    load = done_op(load, what);
    if (failed) return;
    dropped_word = {done_op(second, what).store_data[31:0], done_op(first, what).store_data[31:0]};
    lead = int'(load.dispatch_cycle - state.bus_error_cycle);
    if (lead < 0) begin
      ahead++;
      if (load.wb_data == dropped_word) forwarded++;
    end else if (lead == 0) in_pulse++;
    else after++;
    tb_info($sformatf("%s: refused grant in cycle %0d, bus_error_o %0d cycles later, load dispatched %0d cycles from the pulse, read %h (dropped stores %h)",
                      what, grant.cycle, state.bus_error_cycle - grant.cycle, lead, load.wb_data, dropped_word));
    take_back(line_va, what);
  endtask

  // ===========================================================================
  // Another agent writes the line of a walk-window AMO or SC
  // ===========================================================================
  // Each op is the only one of its page, which has A set and D clear, so at
  // the ROB head it walks with the store type and nonint_o is already high
  // when it is performed. An AMO follows a load of its word, and an SC its
  // LR. A first op of each kind runs alone and gives the cycles from the
  // answer of its walk to its result. Another agent then writes the op's
  // word through the home, the request queued from 20 cycles before that
  // time to 4 after it, and the op's commit is held until the write is done.
  // The snoop that takes the line is performed before the op's read or after
  // its write, and the offsets must reach the second case for each kind.
  localparam logic [XLEN-1:0] VA_WALK_ATOMIC = 64'h0000_0000_4017_0000;

  task test_walk_atomic_snoop();
    int unsigned page = 0;
    int unsigned written[2] = '{0, 0};
    int unsigned ahead[2] = '{0, 0};
    int unsigned later[2] = '{0, 0};
    int          span[2] = '{0, 0};
    setup_sv39();
    start_watch();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    cfg.issue_rate     = 1000;
    for (int k = 0; k < 64; k++) xlate.map_page(0, VA_WALK_ATOMIC + 64'(k) * 64'h1000, new_frame(), 1, 1, 0, 1, 0);
    tick(12);
    for (int kind = 0; kind < 2 && !failed; kind++) begin
      uop_type_e op_kind = (kind == 0) ? UOP_AMO : UOP_SC;
      walk_atomic_case(VA_WALK_ATOMIC + 64'(page++) * 64'h1000, op_kind, -1, span[kind], written[kind], ahead[kind], later[kind]);
      for (int delay = span[kind] - 20; delay <= span[kind] + 4 && !failed; delay++) begin
        int unused;
        walk_atomic_case(VA_WALK_ATOMIC + 64'(page++) * 64'h1000, op_kind, (delay < 0) ? 0 : delay, unused, written[kind],
                         ahead[kind], later[kind]);
      end
    end
    if (failed) return;
    $display("MEASURE walk_atomic_snoop %0d cases, walk answer to result %0d cycles for the AMO and %0d for the SC alone: the other agent's snoop taken after the op's write for %0d AMOs and %0d SCs (answered before the result for %0d and %0d), and before the op's access for %0d AMOs and %0d SCs",
             page, span[0], span[1], written[0], written[1], ahead[0], ahead[1], later[0], later[1]);
    if (written[0] == 0 || written[1] == 0) begin
      tb_fail($sformatf("walk_atomic_snoop: no snoop took the line after the write of an AMO (%0d) or an SC (%0d)", written[0], written[1]));
    end
  endtask

  // A negative delay runs the op alone and returns the cycles from the
  // answer of its walk to its result
  task walk_atomic_case(logic [XLEN-1:0] page, uop_type_e kind, int delay, output int span, ref int unsigned written,
                        ref int unsigned ahead, ref int unsigned later);
    string                     what = $sformatf("walk_atomic_snoop, %s, %s", choose(kind == UOP_AMO, "AMO", "SC"),
                                                (delay < 0) ? "alone" : $sformatf("write %0d cycles after the walk", delay));
    logic [XLEN-1:0]           vaddr = page + 64'h80 + 64'(8 * ((delay + 8) % 8));
    logic [LINE_ADDR_BITS-1:0] line;
    logic [VPN_BITS-1:0]       vpn = page[38:12];
    tnl_op                     op;
    tnl_l2_txn                 txn = null;
    tnl_l2_event               snoop;
    tnl_l2_event               answer;
    longint                    offered = -1;
    longint                    answered = -1;
    tb_pte_t                   pte;
    int                        level;
    span = 0;

    // DTLB entry with D clear, and the line in the cache
    if (kind == UOP_AMO) begin
      core.push(core.new_op(0, vaddr, SIZE_8, 0, 0, "DTLB fill"));
      wait_settled(3000, what);
      if (failed) return;
      op = core.new_atomic(UOP_AMO, vaddr, SIZE_8, AMO_ADD, 0, 0, "D clear");
    end else begin
      core.push(core.new_atomic(UOP_LR, vaddr, SIZE_8, AMO_ADD, 0, 0, "D clear"));
      op = core.new_atomic(UOP_SC, vaddr, SIZE_8, AMO_ADD, 0, 0, "D clear");
    end
    op.hold_commit = (delay >= 0);
    core.push(op);

    // The write is queued at the offset from the walk's answer
    for (int waited = 0; waited < 3000 && !failed; waited++) begin
      next_cycle();
      if (offered < 0 && vif.walk_req_valid && vif.walk_req.access != ACCESS_LOAD && vif.walk_req.vpn == vpn) offered = cycle;
      if (offered >= 0 && answered < 0 && vif.walk_rsp_valid) answered = cycle;
      if (delay >= 0 && answered >= 0 && txn == null && cycle >= answered + longint'(delay)) begin
        line = line_of(op.byte_paddr[0]);
        txn  = home.add_virtual(TXN_VIRTUAL_WRITE, line, home.ports);
        txn.write_mask = 64'hff << (8 * vaddr[5:3]);
      end
      if (op.hold_commit && (txn != null && txn.done || waited > 400)) op.hold_commit = 1'b0;
      if (op.committed || op.killed || (offered < 0 && waited > 500)) break;
    end
    op.hold_commit = 1'b0;
    if (failed) return;
    if (offered < 0 || (delay >= 0 && txn == null)) begin
      tb_fail($sformatf("%s: %s made no store-type walk for VPN %h (committed %0d)", what, op.describe(), vpn, op.committed));
      return;
    end
    if (txn != null) wait_txn(txn, 2000, what);
    wait_settled(3000, what);
    if (failed) return;
    op = done_op(op, what);
    if (failed) return;
    line = line_of(op.byte_paddr[0]);
    void'(xlate.find_leaf(vpn, pte, level));
    if (!pte.d) tb_fail($sformatf("%s: %s committed with D still clear for VPN %h", what, op.describe(), vpn));
    if (delay < 0) begin
      span = int'(op.wb_cycle - answered);
      tb_info($sformatf("%s: walk answered in cycle %0d, %s result %h in cycle %0d", what, answered, op.describe(), op.wb_data, op.wb_cycle));
      wait_txn(home.add_virtual(TXN_INVALIDATE, line, home.ports), 2000, what);
      return;
    end

    // Where the snoop of the other agent met the op
    snoop = watch.first(CHAN_SNP, -1, line, answered);
    if (snoop == null) begin
      tb_fail($sformatf("%s: no snoop of line %h was sent%s", what, {line, 6'b0}, watch.history(line, answered)));
      return;
    end
    answer = watch.response_to(snoop);
    if (answer == null) begin
      tb_fail($sformatf("%s: %s has no response", what, snoop.describe()));
      return;
    end
    if (watch.count(CHAN_REQ, -1, line, answer.cycle, op.wb_cycle) != 0) later++;
    else if (answer.last_cycle < op.commit_cycle && (kind == UOP_AMO || op.wb_data == 0)) begin
      written++;
      if (answer.last_cycle <= op.wb_cycle) ahead++;
    end
    tb_info($sformatf("%s: walk answered in cycle %0d, snoop answered in cycle %0d (data %0d), %s result %h in cycle %0d, committed in cycle %0d",
                      what, answered, answer.last_cycle, answer.has_data, op.describe(), op.wb_data, op.wb_cycle, op.commit_cycle));
    wait_txn(home.add_virtual(TXN_INVALIDATE, line, home.ports), 2000, what);
  endtask

endclass
