// =============================================================================
// tb_core_check.sv : result checks of the core and reference models
// =============================================================================

module tb_core_check
  import tnl_pkg::*;
  import tnl_tb_pkg::*;
();

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tnl_tb_if bus (.clk_i(clk));

  tnl_tb_cfg      cfg;
  tnl_ref_model   ref_model;
  tnl_xlate_model xlate;
  tnl_io_device   device;
  tnl_core_model  core;
  int unsigned    cases;
  int unsigned    caught;
  string          missed[$];

  // ===========================================================================
  // Scripted block: tags at dispatch, results a fixed time after issue, ops at
  // the head answered from the reference model unless a case corrupts them
  // ===========================================================================
  typedef struct {
    longint due;
    tnl_op  op;
    bit     wake;
  } result_t;

  result_t         results[$];
  tnl_op           held_loads[$];
  lq_tag_t         lq_tail;
  sq_tag_t         sq_tail;
  tnl_op           head_busy;
  longint          head_start;
  tnl_op           store_done[$];
  bit              store_queued[int unsigned];

  // Knobs of the current case
  bit              corrupt_value;
  bit              skip_nonint;
  bit              skip_device;
  bit              early_atomic;
  bit              read_twice;
  logic [XLEN-1:0] forced_result;
  bit              force_result;
  uop_type_e       force_kind;

  // A bus error pulse a number of cycles after the dispatch of a load, and
  // the stores whose bytes the block returns for it
  tnl_op           pulse_load;
  int              pulse_offset;
  tnl_op           pulse_source;

  // A head AMO or SC that walks with the store type under nonint_o, whose
  // line leaves with its write and whose word another agent then writes
  bit              window_walk;
  bit              window_snoop;
  bit              window_late;
  logic [63:0]     window_new;
  logic [XLEN-1:0] window_result;

  function automatic logic [XLEN-1:0] model_value(tnl_op op);
    logic [XLEN-1:0] value = '0;
    for (int i = 0; i < int'(op.bytes); i++) value[8*i+:8] = ref_model.current_byte(op.byte_paddr[i], 0);
    return op.sign || op.kind != UOP_LOAD ? extend(value, op.size) : value;
  endfunction

  function automatic logic [XLEN-1:0] extend(logic [XLEN-1:0] value, mem_size_e size);
    int unsigned bits = 8 << size;
    if (bits == 64) return value;
    value = value & ((64'd1 << bits) - 1);
    if (value[bits-1]) value = value | ~((64'd1 << bits) - 1);
    return value;
  endfunction

  function automatic void drive_block();
    bus.lq_free = 16;
    bus.sq_free = 16;
    bus.issue_load_ready = '1;
    bus.issue_sta_ready  = 1'b1;
    bus.issue_std_ready  = 1'b1;
    bus.wakeup           = '0;
    bus.writeback        = '0;
    bus.completion       = '0;
    bus.flush_request    = '0;
    bus.l2_snp_ready     = 1'b1;
    bus.l2_gnt_ready     = 1'b1;
    bus.walk_req_valid   = 1'b0;
    bus.walk_req_ready   = 1'b1;
    bus.walk_rsp_valid   = 1'b0;
    bus.walk_sfence_valid = 1'b0;
    bus.sfence_ready     = 1'b0;

    // Head ops: the flag rises two cycles after the op reaches the head
    if (head_busy != null && (head_busy.committed || head_busy.killed)) head_busy = null;
    if (head_busy == null && core.rob.size() != 0) begin
      tnl_op head = core.rob[0];
      if (head.at_head() && (head.load_issued || head.kind == UOP_FENCE) && !head.completed) begin
        head_busy  = head;
        head_start = cycle;
      end
    end
    bus.nonint = 1'b0;
    if (head_busy != null && cycle >= head_start + 2 && !skip_nonint &&
        (head_busy.kind == UOP_AMO || (head_busy.kind == UOP_SC && core.reservation_valid) || head_busy.io)) begin
      bus.nonint = 1'b1;
    end
    if (head_busy != null && cycle == head_start + 2 && head_busy.io && !skip_device) begin
      l2_req_t request = '0;
      request.op   = REQ_READ_NOSNOOP;
      request.addr = head_busy.byte_paddr[0];
      request.size = head_busy.size;
      request.mask = size_mask(head_busy.size, head_busy.byte_paddr[0][2:0]);
      void'(device.access(0, request));
    end
    if (head_busy != null && cycle == head_start + 3 && head_busy.io && read_twice) begin
      l2_req_t request = '0;
      request.op   = REQ_READ_NOSNOOP;
      request.addr = head_busy.byte_paddr[0];
      request.size = head_busy.size;
      request.mask = size_mask(head_busy.size, head_busy.byte_paddr[0][2:0]);
      void'(device.access(0, request));
    end
    if (head_busy != null && window_walk && head_busy.kind inside {UOP_AMO, UOP_SC}) drive_window(head_busy);
    if (head_busy != null && cycle == head_start + head_delay()) begin
      result_t entry;
      entry.due  = cycle + 1;
      entry.op   = head_busy;
      entry.wake = head_busy.writes_rd();
      results.push_back(entry);
      if (entry.wake) begin
        bus.wakeup[0].valid = 1'b1;
        bus.wakeup[0].dest  = head_busy.dest;
      end
    end

    // Results due this cycle
    foreach (results[i]) begin
      if (results[i].due == cycle) begin
        tnl_op           op = results[i].op;
        logic [XLEN-1:0] data;
        if (window_walk && op.kind inside {UOP_AMO, UOP_SC}) data = window_result;
        else if (op.kind == UOP_AMO) data = op.effect_known ? op.expected_result : model_value(op);
        else if (op.kind == UOP_SC) data = core.reservation_valid ? 64'd0 : 64'd1;
        else if (op.io) data = (device.log.size() != 0) ? device.log[$].data >> (8 * op.byte_paddr[0][2:0]) : '0;
        else data = model_value(op);
        if (op.io) data = op.sign ? extend(data, op.size) : data & ((op.size == SIZE_8) ? '1 : ((64'd1 << (8 << op.size)) - 1));
        if (corrupt_value) data = data ^ 64'h10;
        if (force_result && op.kind == force_kind) data = forced_result;
        if (results[i].wake) begin
          bus.writeback[0].valid = 1'b1;
          bus.writeback[0].dest  = op.dest;
          bus.writeback[0].rob   = op.rob;
          bus.writeback[0].data  = data;
        end
        bus.completion[0].valid = 1'b1;
        bus.completion[0].rob   = op.rob;
        results.delete(i);
        break;
      end
    end

    // Stores complete once address and data have both been issued
    if (store_done.size() != 0) begin
      bus.completion[1].valid = 1'b1;
      bus.completion[1].rob   = store_done.pop_front().rob;
    end
  endfunction

  function automatic int head_delay();
    return window_walk ? 10 : 4;
  endfunction

  // Window of a store-type walk: the request in the cycle after the rise,
  // its answer two cycles later, the access, then the line data and the
  // other agent's write
  function automatic void drive_window(tnl_op op);
    logic [LINE_ADDR_BITS-1:0] line = line_of(op.byte_paddr[0]);
    if (cycle == head_start + 3) begin
      bus.walk_req_valid  = 1'b1;
      bus.walk_req        = '0;
      bus.walk_req.vpn    = op.vaddr[38:12];
      bus.walk_req.access = ACCESS_STORE;
    end
    if (cycle == head_start + 5) begin
      bus.walk_rsp_valid = 1'b1;
      bus.walk_rsp       = '0;
      bus.walk_rsp.a     = 1'b1;
      bus.walk_rsp.d     = 1'b1;
    end
    if (cycle == head_start + 6) begin
      logic [63:0] old_value = '0;
      for (int i = 0; i < int'(op.bytes); i++) old_value[8*i+:8] = ref_model.current_byte(op.byte_paddr[i], 0);
      window_new    = (op.kind == UOP_AMO) ? amo_compute(op.amo_op, old_value, op.store_data, op.size == SIZE_4) : op.store_data;
      window_result = (op.kind == UOP_AMO) ? ref_model.amo_result(op, old_value) : (core.reservation_valid ? 64'd0 : 64'd1);
    end
    if (cycle == head_start + 7 && window_snoop) begin
      logic [511:0] data;
      string        error;
      for (int b = 0; b < 64; b++) data[8*b+:8] = ref_model.current_byte({line, 6'(b)}, 0);
      if (op.kind == UOP_AMO || window_result == 0) begin
        for (int i = 0; i < int'(op.bytes); i++) data[8*op.byte_paddr[i][5:0]+:8] = window_new[8*i+:8];
      end
      error = ref_model.resolve_line(line, data, "snoop data", 0);
      if (error != "") tb_fail(error);
    end
    if (cycle == head_start + 8 && window_snoop) begin
      logic [63:0]  mask = '0;
      logic [511:0] data = '0;
      logic [63:0]  now = '0;
      for (int i = 0; i < int'(op.bytes); i++) begin
        mask[op.byte_paddr[i][5:0]]      = 1'b1;
        data[8*op.byte_paddr[i][5:0]+:8] = ref_model.fresh_value(op.byte_paddr[i]);
        now[8*i+:8]                      = data[8*op.byte_paddr[i][5:0]+:8];
      end
      ref_model.external_write(1, line, mask, data);
      if (window_late && op.kind == UOP_AMO) window_result = ref_model.amo_result(op, now);
    end
  endfunction

  // Dispatch tags follow the dispatch slots in the same cycle
  function automatic void dispatch_tags();
    lq_tag_t lq = lq_tail;
    sq_tag_t sq = sq_tail;
    for (int slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      bus.dispatch_lq[slot] = lq;
      bus.dispatch_sq[slot] = sq;
      if (bus.dispatch_valid[slot] && bus.dispatch_uop[slot].uop_type != UOP_STORE) begin
        if (lq.idx == 15) lq = '{wrap: ~lq.wrap, idx: '0};
        else lq.idx = lq.idx + 1;
      end
      if (bus.dispatch_valid[slot] && bus.dispatch_uop[slot].uop_type inside {UOP_STORE, UOP_AMO, UOP_SC}) begin
        if (sq.idx == 15) sq = '{wrap: ~sq.wrap, idx: '0};
        else sq.idx = sq.idx + 1;
      end
    end
    if (bus.dispatch_valid != 0) begin
      lq_tail = lq;
      sq_tail = sq;
    end
  endfunction

  function automatic void sample_block();
    if (pulse_load != null && pulse_load.dispatch_cycle >= 0 && cycle == pulse_load.dispatch_cycle + pulse_offset) begin
      void'(ref_model.drop_pending(line_of(pulse_load.byte_paddr[0]), 0));
      force_result  = 1'b1;
      force_kind    = UOP_LOAD;
      forced_result = pulse_source.store_data;
      pulse_load    = null;
    end
    if (bus.issue_load_valid[0] && core.load_pick[0] != null) begin
      tnl_op op = core.load_pick[0];
      // A load waits for an older AMO or SC of its word, as the block's does,
      // so its value is read after the atomic is entered in the reference model
      if (op.kind == UOP_LOAD && !op.io && atomic_ahead(op)) begin
        held_loads.push_back(op);
      end else if (op.kind == UOP_LOAD && !op.io) begin
        result_t entry;
        entry.due  = cycle + 4;
        entry.op   = op;
        entry.wake = 1'b1;
        results.push_back(entry);
      end
      if (early_atomic && op.kind inside {UOP_AMO, UOP_LR, UOP_SC}) begin
        result_t entry;
        entry.due  = cycle + 4;
        entry.op   = op;
        entry.wake = 1'b1;
        results.push_back(entry);
      end
    end
    for (int i = 0; i < held_loads.size(); i++) begin
      if (held_loads[i].killed) begin
        held_loads.delete(i);
        i--;
      end else if (!atomic_ahead(held_loads[i])) begin
        result_t entry;
        entry.due  = free_slot(cycle + 4);
        entry.op   = held_loads[i];
        entry.wake = 1'b1;
        results.push_back(entry);
        held_loads.delete(i);
        i--;
      end
    end
    foreach (core.rob[i]) begin
      tnl_op op = core.rob[i];
      if (op.kind == UOP_STORE && op.sta_issued && op.std_issued && !op.completed && !store_queued.exists(op.serial)) begin
        store_queued[op.serial] = 1'b1;
        store_done.push_back(op);
      end
    end
  endfunction

  // First result cycle from the given one that no other result or head op takes
  function automatic longint free_slot(longint from);
    longint due = from;
    bit     taken;
    do begin
      taken = head_busy != null && due <= head_start + head_delay() + 1;
      foreach (results[i]) taken |= results[i].due == due;
      if (taken) due++;
    end while (taken);
    return due;
  endfunction

  // An older AMO or SC of the load's word that is not yet entered in the
  // reference model
  function automatic bit atomic_ahead(tnl_op load);
    foreach (core.rob[i]) begin
      if (core.rob[i] == load) return 1'b0;
      if (core.rob[i].kind inside {UOP_AMO, UOP_SC} && !core.rob[i].effect_known && !core.rob[i].completed &&
          !core.rob[i].killed && core.rob[i].vaddr[XLEN-1:3] == load.vaddr[XLEN-1:3]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Wakeups of the next cycle are driven from the results queue
  function automatic void drive_wakeups();
    foreach (results[i]) begin
      if (results[i].due == cycle + 1 && results[i].wake && !bus.wakeup[0].valid) begin
        bus.wakeup[0].valid = 1'b1;
        bus.wakeup[0].dest  = results[i].op.dest;
      end
    end
  endfunction

  initial begin
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      if (core != null) begin
        drive_block();
        drive_wakeups();
        core.drive();
      end
      #1;
      if (core != null) dispatch_tags();
      #6;
      if (core != null) begin
        core.sample();
        sample_block();
      end
    end
  end

  // ===========================================================================
  // Cases
  // ===========================================================================
  task automatic fresh();
    cfg = new();
    cfg.lq_entries   = 16;
    cfg.sq_entries   = 16;
    cfg.load_pipes   = 1;
    cfg.mshr_entries = 4;
    cfg.rob_entries  = 64;
    cfg.set_full_speed();
    ref_model = new();
    xlate     = new(0, 2);
    xlate.default_map();
    xlate.set_bare_machine();
    device    = new();
    core      = new(bus, cfg, ref_model, xlate);
    core.device   = device;
    core.in_reset = 1'b0;
    bus.rst_ni    = 1'b1;
    results.delete();
    held_loads.delete();
    store_done.delete();
    store_queued.delete();
    head_busy     = null;
    lq_tail       = '0;
    sq_tail       = '0;
    corrupt_value = 1'b0;
    skip_nonint   = 1'b0;
    skip_device   = 1'b0;
    early_atomic  = 1'b0;
    read_twice    = 1'b0;
    force_result  = 1'b0;
    pulse_load    = null;
    window_walk   = 1'b0;
    window_snoop  = 1'b0;
    window_late   = 1'b0;
    failed        = 1'b0;
    late_failed   = 1'b0;
    error_count   = 0;
    @(posedge clk);
  endtask

  task automatic finish_case(string name, bit breach);
    for (int waited = 0; waited < 300 && !core.idle(); waited++) @(posedge clk);
    repeat (4) @(posedge clk);
    cases++;
    if (!core.idle()) missed.push_back($sformatf("%s: the ops did not finish", name));
    if (breach && error_count != 0) caught++;
    if (breach && error_count == 0) missed.push_back($sformatf("%s: the breach raised no error", name));
    if (!breach && error_count != 0) missed.push_back($sformatf("%s: a legal sequence raised %0d errors (%s)", name, error_count, fail_reason));
    $display("core check %-30s %s, %0d errors", name, breach ? "breach" : "legal", error_count);
  endtask

  logic [XLEN-1:0] data_a = 64'h8000_3000;
  logic [XLEN-1:0] io_a   = 64'h1000_0040;

  // Two stores of one word commit, then a load of it is dispatched and the
  // pulse comes offset cycles later. The block answers with the younger or
  // the older store's bytes.
  task automatic pulse_case(string name, int offset, bit youngest, bit breach);
    tnl_op older;
    tnl_op younger;
    fresh();
    older   = core.new_op(1, data_a + 16, SIZE_8);
    younger = core.new_op(1, data_a + 16, SIZE_8);
    core.push(older);
    core.push(younger);
    for (int waited = 0; waited < 100 && !younger.committed; waited++) @(posedge clk);
    repeat (2) @(posedge clk);
    pulse_load   = core.new_op(0, data_a + 16, SIZE_8);
    pulse_offset = offset;
    pulse_source = youngest ? younger : older;
    core.push(pulse_load);
    finish_case(name, breach);
  endtask

  // An AMO after a store of its word, or an SC after its LR. With a snoop the
  // line leaves with the op's write and another agent writes the word before
  // the result. A late value answers the AMO with the word after that write
  // (the SC with failure), a wrong one with the right result corrupted.
  task automatic window_case(string name, uop_type_e kind, amo_op_e amo, bit snoop, bit late, bit breach);
    tnl_op op;
    fresh();
    window_walk  = 1'b1;
    window_snoop = snoop;
    if (kind == UOP_AMO) begin
      core.push(core.new_op(1, data_a + 24, SIZE_8));
      op = core.new_atomic(UOP_AMO, data_a + 24, SIZE_8, amo);
      if (amo == AMO_OR) op.store_data = '0;
      window_late = late;
      if (breach && !late) corrupt_value = 1'b1;
    end else begin
      core.push(core.new_atomic(UOP_LR, data_a + 24, SIZE_8));
      op = core.new_atomic(UOP_SC, data_a + 24, SIZE_8);
      if (late) begin
        force_result  = 1'b1;
        force_kind    = UOP_SC;
        forced_result = 64'd1;
      end
    end
    core.push(op);
    finish_case(name, breach);
  endtask

  initial begin
    tnl_op op;
    if ($test$plusargs("trace")) trace = 1'b1;
    rng_seed(1);
    bus.rst_ni = 1'b0;
    repeat (2) @(posedge clk);

    fresh();
    core.push(core.new_op(1, data_a, SIZE_8));
    core.push(core.new_op(0, data_a, SIZE_8));
    core.push(core.new_atomic(UOP_AMO, data_a, SIZE_8, AMO_ADD));
    core.push(core.new_atomic(UOP_LR, data_a + 8, SIZE_4));
    core.push(core.new_atomic(UOP_SC, data_a + 8, SIZE_4));
    core.push(core.new_fence(4'b0011, 4'b0011));
    core.push(core.new_op(0, io_a, SIZE_4, 1));
    core.push(core.new_op(0, data_a, SIZE_8));
    finish_case("load, store, atomics, io", 1'b0);
    if (core.committed_atomics != 4 || core.sc_passed != 1 || core.committed_io != 1 || core.committed_loads != 3) begin
      missed.push_back($sformatf("legal case committed %0d atomics and fences, %0d passing SCs, %0d uncached ops, %0d loads, expected 4, 1, 1, 3",
                                 core.committed_atomics, core.sc_passed, core.committed_io, core.committed_loads));
    end

    fresh();
    core.push(core.new_op(0, data_a, SIZE_8));
    corrupt_value = 1'b1;
    finish_case("load value wrong", 1'b1);

    fresh();
    core.push(core.new_atomic(UOP_AMO, data_a, SIZE_8, AMO_MAXU));
    corrupt_value = 1'b1;
    finish_case("AMO result wrong", 1'b1);

    fresh();
    core.push(core.new_atomic(UOP_AMO, data_a, SIZE_4, AMO_SWAP));
    skip_nonint = 1'b1;
    finish_case("AMO without nonint_o", 1'b1);

    fresh();
    core.push(core.new_atomic(UOP_SC, data_a, SIZE_8));
    force_result  = 1'b1;
    force_kind    = UOP_SC;
    forced_result = 64'd0;
    finish_case("SC passing with no LR", 1'b1);

    fresh();
    core.push(core.new_atomic(UOP_LR, data_a, SIZE_8));
    core.push(core.new_atomic(UOP_SC, data_a, SIZE_8));
    force_result  = 1'b1;
    force_kind    = UOP_SC;
    forced_result = 64'd2;
    finish_case("SC result 2", 1'b1);

    fresh();
    op = core.new_op(0, data_a + 64, SIZE_8);
    op.load_delay = 20;
    core.push(op);
    core.push(core.new_atomic(UOP_AMO, data_a, SIZE_8, AMO_ADD));
    early_atomic = 1'b1;
    finish_case("AMO completing early", 1'b1);

    fresh();
    core.push(core.new_op(0, io_a, SIZE_8));
    skip_device = 1'b1;
    finish_case("I/O load with no device read", 1'b1);

    fresh();
    core.push(core.new_op(0, io_a, SIZE_2));
    read_twice = 1'b1;
    finish_case("uncached load read twice", 1'b1);

    // Interrupts aimed at an AMO wait while nonint_o is high
    fresh();
    cfg.kill_rate = 300;
    for (int i = 0; i < 4; i++) core.push(core.new_atomic(UOP_AMO, data_a + 8 * i, SIZE_8, AMO_XOR));
    for (int waited = 0; waited < 200 && core.kills_deferred == 0; waited++) @(posedge clk);
    cfg.kill_rate = 0;
    finish_case("kills held by nonint_o", 1'b0);
    if (core.kills_deferred == 0) missed.push_back("no kill was held while nonint_o was high");

    fresh();
    begin
      l2_req_t request = '0;
      request.op   = REQ_READ_NOSNOOP;
      request.addr = io_a[PA_BITS-1:0] + 8;
      request.size = SIZE_8;
      request.mask = 8'hff;
      void'(device.access(0, request));
      repeat (2) @(posedge clk);
    end
    finish_case("device read with no I/O op", 1'b1);

    // Loads around a bus error pulse that drops two stores of their word
    pulse_case("load in the pulse cycle reads a dropped store", 0, 1'b1, 1'b1);
    pulse_case("load before the pulse reads the youngest dropped store", 1, 1'b1, 1'b0);
    pulse_case("load before the pulse reads an older dropped store", 1, 1'b0, 1'b1);

    // Atomics under the window of their own store-type walk
    window_case("window AMO, no line data before its result", UOP_AMO, AMO_ADD, 1'b0, 1'b0, 1'b0);
    window_case("window AMO, another agent writes after its write", UOP_AMO, AMO_ADD, 1'b1, 1'b0, 1'b0);
    window_case("window AMO reads the other agent's write", UOP_AMO, AMO_ADD, 1'b1, 1'b1, 1'b1);
    window_case("window AMO result wrong", UOP_AMO, AMO_ADD, 1'b1, 1'b0, 1'b1);
    window_case("window AMO that changes nothing", UOP_AMO, AMO_OR, 1'b1, 1'b0, 1'b0);
    window_case("window SC, another agent writes after its write", UOP_SC, AMO_ADD, 1'b1, 1'b0, 1'b0);
    window_case("window SC fails after its write left", UOP_SC, AMO_ADD, 1'b1, 1'b1, 1'b1);

    $display("core check: %0d cases, %0d breaches caught", cases, caught);
    foreach (missed[i]) $display("core check: %s", missed[i]);
    if (missed.size() == 0) $display("TEST PASSED core_check");
    else $display("TEST FAILED core_check: %s", missed[0]);
    $finish;
  end

endmodule
