// =============================================================================
// tnl_rvwmo_selftest.svh : known executions fed to the RVWMO checker
// =============================================================================

class tnl_rvwmo_selftest;

  tnl_rvwmo_checker rvwmo;
  logic [511:0]     image[longint unsigned];
  longint           now;
  int unsigned      passed;
  int unsigned      failed_cases;

  localparam logic [PA_BITS-1:0] X         = 44'h0_8000_1000;
  localparam logic [PA_BITS-1:0] Y         = 44'h0_8000_2000;
  localparam logic [PA_BITS-1:0] PA_DEVICE = 44'h0_1000_0040;

  // ===========================================================================
  // Builders
  // ===========================================================================
  function void start();
    rvwmo = new(MP_HARTS);
    image.delete();
    now = 10;
  endfunction

  function logic [7:0] initial_value(logic [PA_BITS-1:0] addr);
    return init_byte(addr);
  endfunction

  // Store values stay clear of the initial byte
  function logic [7:0] value(logic [PA_BITS-1:0] addr, int unsigned number);
    return initial_value(addr) + 8'(number);
  endfunction

  function tnl_mp_event access(int unsigned hart, uop_type_e kind, logic [PA_BITS-1:0] addr, logic [7:0] read_value,
                               logic [7:0] write_value, bit aq = 0, bit rl = 0);
    tnl_mp_event ev = new();
    ev.hart           = hart;
    ev.kind           = kind;
    ev.addr           = addr;
    ev.bytes          = 1;
    ev.aq             = aq;
    ev.rl             = rl;
    ev.reads          = kind inside {UOP_LOAD, UOP_AMO, UOP_LR};
    ev.writes         = kind inside {UOP_STORE, UOP_AMO, UOP_SC};
    ev.rdata[0]       = read_value;
    ev.wdata[0]       = write_value;
    ev.dispatch_cycle = 0;
    ev.commit_cycle   = 0;
    ev.read_cycle     = 100000;
    rvwmo.add_event(ev);
    return ev;
  endfunction

  function tnl_mp_event load(int unsigned hart, logic [PA_BITS-1:0] addr, logic [7:0] read_value, bit aq = 0);
    return access(hart, aq ? UOP_LR : UOP_LOAD, addr, read_value, 8'h00, aq);
  endfunction

  function tnl_mp_event store(int unsigned hart, logic [PA_BITS-1:0] addr, logic [7:0] write_value, bit rl = 0);
    if (rl) return access(hart, UOP_AMO, addr, initial_value(addr), write_value, 1'b0, 1'b1);
    return access(hart, UOP_STORE, addr, 8'h00, write_value);
  endfunction

  function void fence(int unsigned hart, logic [3:0] pred, logic [3:0] succ);
    tnl_mp_event ev = new();
    ev.hart = hart;
    ev.kind = UOP_FENCE;
    ev.pred = pred;
    ev.succ = succ;
    rvwmo.add_event(ev);
  endfunction

  // The line of a write leaves its hart with the write in it: this fixes the
  // coherence order in the order of the calls
  function void publish(tnl_mp_event ev);
    longint unsigned line = longint'(line_of(ev.addr));
    if (!image.exists(line)) for (int b = 0; b < 64; b++) image[line][8*b+:8] = init_byte({line[LINE_ADDR_BITS-1:0], 6'(b)});
    image[line][8*ev.addr[5:0]+:8] = ev.wdata[0];
    rvwmo.line_out(ev.hart, line[LINE_ADDR_BITS-1:0], image[line], "image");
    rvwmo.snapshots[$].cycle = now++;
  endfunction

  // A line image from one hart with some bytes changed, for writes of more
  // than one byte
  function void show(int unsigned hart, logic [PA_BITS-1:0] addr, logic [7:0] data[2]);
    longint unsigned line = longint'(line_of(addr));
    if (!image.exists(line)) for (int b = 0; b < 64; b++) image[line][8*b+:8] = init_byte({line[LINE_ADDR_BITS-1:0], 6'(b)});
    foreach (data[i]) image[line][8*(addr[5:0]+i)+:8] = data[i];
    rvwmo.line_out(hart, line[LINE_ADDR_BITS-1:0], image[line], "image");
    rvwmo.snapshots[$].cycle = now++;
  endfunction

  function void expect_rule(string name, string rule);
    int unsigned found;
    rvwmo.reported = 12;
    found = rvwmo.check();
    if (rule == "") begin
      if (found == 0) passed++;
      else begin
        failed_cases++;
        tb_fail($sformatf("checker self-test %s: an allowed execution was flagged: %s", name, rvwmo.first_violation));
      end
      $display("rvwmo self-test %-18s allowed, %0d violations", name, found);
      return;
    end
    if (found != 0 && rvwmo.rule_count.exists(rule)) passed++;
    else begin
      failed_cases++;
      tb_fail($sformatf("checker self-test %s: expected a violation of '%s', got %0d violations (%s)", name, rule, found,
                        rvwmo.first_violation));
    end
    $display("rvwmo self-test %-18s expected '%s', %0d violations, first %s", name, rule, found, rvwmo.first_violation);
  endfunction

  // ===========================================================================
  // Cases
  // ===========================================================================
  function void run();
    string cycle_rule = "global memory order (co, rfe, fr, ppo cycle)";
    tnl_mp_event w;
    tnl_mp_event v;

    // MP, relaxed outcome without fences is allowed
    start();
    w = store(0, X, value(X, 1));
    v = store(0, Y, value(Y, 1));
    void'(load(1, Y, value(Y, 1)));
    void'(load(1, X, initial_value(X)));
    publish(w);
    publish(v);
    expect_rule("mp", "");

    // MP with fence w,w and fence r,r
    start();
    w = store(0, X, value(X, 1));
    fence(0, SET_W, SET_W);
    v = store(0, Y, value(Y, 1));
    void'(load(1, Y, value(Y, 1)));
    fence(1, SET_R, SET_R);
    void'(load(1, X, initial_value(X)));
    publish(w);
    publish(v);
    expect_rule("mp_fence", cycle_rule);

    // MP with release store and acquire load
    start();
    w = store(0, X, value(X, 1));
    v = store(0, Y, value(Y, 1), 1'b1);
    void'(load(1, Y, value(Y, 1), 1'b1));
    void'(load(1, X, initial_value(X)));
    publish(w);
    publish(v);
    expect_rule("mp_rlaq", cycle_rule);

    // SB with full fences
    start();
    w = store(0, X, value(X, 1));
    fence(0, SET_RW, SET_RW);
    void'(load(0, Y, initial_value(Y)));
    v = store(1, Y, value(Y, 1));
    fence(1, SET_RW, SET_RW);
    void'(load(1, X, initial_value(X)));
    publish(w);
    publish(v);
    expect_rule("sb_fence", cycle_rule);

    // IRIW with fence r,r on both readers
    start();
    w = store(0, X, value(X, 1));
    v = store(1, Y, value(Y, 1));
    void'(load(2, X, value(X, 1)));
    fence(2, SET_R, SET_R);
    void'(load(2, Y, initial_value(Y)));
    void'(load(3, Y, value(Y, 1)));
    fence(3, SET_R, SET_R);
    void'(load(3, X, initial_value(X)));
    publish(w);
    publish(v);
    expect_rule("iriw_fence", cycle_rule);

    // 2+2W with fence w,w: x ends 1 and y ends 1
    start();
    begin
      tnl_mp_event x0 = store(0, X, value(X, 1));
      tnl_mp_event y0;
      tnl_mp_event y1;
      tnl_mp_event x1;
      fence(0, SET_W, SET_W);
      y0 = store(0, Y, value(Y, 2));
      y1 = store(1, Y, value(Y, 1));
      fence(1, SET_W, SET_W);
      x1 = store(1, X, value(X, 2));
      publish(x1);
      publish(x0);
      publish(y0);
      publish(y1);
    end
    expect_rule("2+2w_fence", cycle_rule);

    // 2+2W without fences is legal RVWMO
    start();
    begin
      tnl_mp_event x0 = store(0, X, value(X, 1));
      tnl_mp_event y0 = store(0, Y, value(Y, 2));
      tnl_mp_event y1 = store(1, Y, value(Y, 1));
      tnl_mp_event x1 = store(1, X, value(X, 2));
      publish(x1);
      publish(x0);
      publish(y0);
      publish(y1);
    end
    expect_rule("2+2w", "");

    // CoRR: new value, then the old one
    start();
    w = store(0, X, value(X, 1));
    void'(load(1, X, value(X, 1)));
    void'(load(1, X, initial_value(X)));
    publish(w);
    expect_rule("corr", "coherence (read after access)");

    // A store of another hart between the read and the write of an AMO
    start();
    w = access(0, UOP_AMO, X, initial_value(X), value(X, 1));
    v = store(1, X, value(X, 2));
    publish(v);
    publish(w);
    expect_rule("amo_atomicity", "AMO atomicity");

    // A store of another hart between LR and a successful SC
    start();
    begin
      tnl_mp_event lr = load(0, X, initial_value(X), 1'b0);
      tnl_mp_event sc;
      lr.kind = UOP_LR;
      v  = store(1, X, value(X, 2));
      sc = access(0, UOP_SC, X, 8'h00, value(X, 1));
      sc.pair = lr.id;
      lr.pair = sc.id;
      publish(v);
      publish(sc);
    end
    expect_rule("lrsc_atomicity", "LR/SC atomicity");

    // An SC that starts after another hart's store to its word left that
    // hart, and whose own write is never seen
    start();
    begin
      tnl_mp_event lr = access(0, UOP_LR, X, initial_value(X), 8'h00);
      tnl_mp_event sc;
      lr.commit_cycle = 20;
      v  = store(1, X, value(X, 2));
      sc = access(0, UOP_SC, X, 8'h00, value(X, 1));
      sc.pair = lr.id;
      lr.pair = sc.id;
      publish(v);
    end
    expect_rule("sc_overtaken", "LR/SC atomicity");

    // The same store ahead of the LR's read, so the pair may succeed
    start();
    begin
      tnl_mp_event lr;
      tnl_mp_event sc;
      v  = store(1, X, value(X, 2));
      lr = access(0, UOP_LR, X, value(X, 2), 8'h00);
      lr.commit_cycle = 20;
      sc = access(0, UOP_SC, X, 8'h00, value(X, 1));
      sc.pair = lr.id;
      lr.pair = sc.id;
      publish(v);
      publish(sc);
    end
    expect_rule("lrsc_after_store", "");

    // An SC that passes after a kill
    start();
    begin
      tnl_mp_event lr = access(0, UOP_LR, X, initial_value(X), 8'h00);
      tnl_mp_event sc = access(0, UOP_SC, X, 8'h00, value(X, 1));
      sc.pair            = lr.id;
      sc.killed_since_lr = 1'b1;
      publish(sc);
    end
    expect_rule("sc_after_kill", "SC reservation");

    // A value nobody wrote, and a committed store that never left its hart
    start();
    void'(load(1, X, value(X, 9)));
    expect_rule("load_value", "load value");
    start();
    void'(store(0, X, value(X, 1)));
    expect_rule("lost_store", "lost store");

    // Same-address loads of one hart that read two stores out of coherence order
    start();
    w = store(0, X, value(X, 1));
    v = store(2, X, value(X, 2));
    void'(load(1, X, value(X, 2)));
    void'(load(1, X, value(X, 1)));
    publish(w);
    publish(v);
    expect_rule("corr_two_writers", "coherence (read after access)");

    // An I/O load whose data came back before the op ahead of it committed,
    // and the same load one cycle after that commit. The store commits before
    // its line image is taken in cycle 10.
    for (int late = 0; late < 2; late++) begin
      start();
      w = store(0, X, value(X, 1));
      w.commit_cycle = 5;
      v = load(0, PA_DEVICE, 8'h00);
      v.io         = 1'b1;
      v.read_cycle = late ? 6 : 5;
      publish(w);
      expect_rule(late ? "io_load_late" : "io_load_early", late ? "" : "I/O load at the ROB head");
    end

    $display("MEASURE rvwmo self-test: %0d of %0d known executions judged as expected", passed, passed + failed_cases);
  endfunction

  // ===========================================================================
  // AMO result equal to a later fresh value
  // ===========================================================================
  function void run_alias();
    // An AMO leaves byte X+1 equal to the fresh value of a later halfword
    // store of hart 2. Hart 2's line leaves with the AMO's bytes while the
    // store is still in its SB, and a load of hart 0 then reads both AMO
    // bytes. The store drains afterwards, so the execution is allowed.
    start();
    begin
      tnl_mp_event amo = access(1, UOP_AMO, X, initial_value(X), value(X, 7));
      tnl_mp_event sh = access(2, UOP_STORE, X, 8'h00, value(X, 1));
      tnl_mp_event lh = load(0, X, value(X, 7));
      amo.bytes    = 2;
      amo.rdata[1] = initial_value(X + 1);
      amo.wdata[1] = value(X + 1, 1);
      sh.bytes     = 2;
      sh.wdata[1]  = value(X + 1, 1);
      lh.bytes     = 2;
      lh.rdata[1]  = value(X + 1, 1);
      show(1, X, '{value(X, 7), value(X + 1, 1)});
      show(2, X, '{value(X, 7), value(X + 1, 1)});
      lh.read_cycle = now;
      show(2, X, '{value(X, 1), value(X + 1, 1)});
    end
    expect_rule("amo_alias", "");
    $display("MEASURE rvwmo self-test alias: %0d of %0d known executions judged as expected", passed, passed + failed_cases);
  endfunction

endclass
