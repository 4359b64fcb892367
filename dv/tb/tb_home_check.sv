// =============================================================================
// tb_home_check.sv : rule checks of the L2 home model
// =============================================================================

module tb_home_check
  import tnl_pkg::*;
  import tnl_tb_pkg::*;
();

  localparam int unsigned PORTS = 2;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tnl_tb_if bus0 (.clk_i(clk));
  tnl_tb_if bus1 (.clk_i(clk));

  virtual tnl_tb_if bus[PORTS];
  tnl_tb_cfg        cfg;
  tnl_ref_model     ref_model;
  tnl_l2_home       home;
  int unsigned      cases;
  int unsigned      caught;
  string            missed[$];

  // ===========================================================================
  // Cycle loop: the home drives after the edge and samples before the next
  // ===========================================================================
  initial begin
    bus[0] = bus0;
    bus[1] = bus1;
    forever begin
      @(posedge clk);
      cycle++;
      #1;
      if (home != null) home.drive();
      #7;
      if (home != null) home.sample();
    end
  end

  // ===========================================================================
  // Block side of one port
  // ===========================================================================
  function automatic void quiet(int port);
    bus[port].l2_req_valid     = 1'b0;
    bus[port].l2_req           = '0;
    bus[port].l2_rsp_valid     = 1'b0;
    bus[port].l2_rsp           = '0;
    bus[port].l2_snp_ready     = 1'b1;
    bus[port].l2_gnt_ready     = 1'b1;
    bus[port].l2_ack_out_valid = 1'b0;
    bus[port].l2_ack_out       = '0;
    bus[port].bus_error        = '0;
  endfunction

  task automatic next_cycle();
    @(posedge clk);
    #2;
  endtask

  task automatic request(int port, l2_req_op_e op, int id, logic [PA_BITS-1:0] addr);
    bus[port].l2_req_valid = 1'b1;
    bus[port].l2_req       = '0;
    bus[port].l2_req.op    = op;
    bus[port].l2_req.id    = TXN_ID_BITS'(id);
    bus[port].l2_req.addr  = addr;
    if (op inside {REQ_READ_NOSNOOP, REQ_WRITE_NOSNOOP}) begin
      bus[port].l2_req.size = SIZE_8;
      bus[port].l2_req.mask = 8'hff;
      bus[port].l2_req.data = (op == REQ_WRITE_NOSNOOP) ? 64'h0123_4567_89ab_cdef : '0;
    end
    while (!bus[port].l2_req_ready) next_cycle();
    next_cycle();
    bus[port].l2_req_valid = 1'b0;
  endtask

  // A message on RSP, with two flits when it carries data
  task automatic respond(int port, l2_rsp_op_e op, int id, int snoop_id, logic [PA_BITS-1:0] addr,
                         bit has_data, logic [511:0] data, bit shared = 0);
    for (int flit = 0; flit < (has_data ? 2 : 1); flit++) begin
      bus[port].l2_rsp_valid    = 1'b1;
      bus[port].l2_rsp          = '0;
      bus[port].l2_rsp.op       = op;
      bus[port].l2_rsp.id       = TXN_ID_BITS'(id);
      bus[port].l2_rsp.snoop_id = SNOOP_ID_BITS'(snoop_id);
      bus[port].l2_rsp.line     = line_of(addr);
      bus[port].l2_rsp.shared   = shared;
      bus[port].l2_rsp.has_data = has_data && op == RSP_SNOOP;
      bus[port].l2_rsp.beat     = flit[0];
      bus[port].l2_rsp.last     = (flit == (has_data ? 1 : 0));
      bus[port].l2_rsp.data     = data[256*flit+:256];
      while (!bus[port].l2_rsp_ready) next_cycle();
      next_cycle();
    end
    bus[port].l2_rsp_valid = 1'b0;
  endtask

  task automatic grant_ack(int port, int id);
    bus[port].l2_ack_out_valid = 1'b1;
    bus[port].l2_ack_out.id    = TXN_ID_BITS'(id);
    next_cycle();
    bus[port].l2_ack_out_valid = 1'b0;
  endtask

  // GrantAck in a given cycle, as the home counts cycles
  task automatic grant_ack_at(int port, int id, longint unsigned when);
    while (cycle < when) next_cycle();
    if (cycle != when) missed.push_back($sformatf("GrantAck id %0d due in cycle %0d went out in cycle %0d", id, when, cycle));
    grant_ack(port, id);
  endtask

  // GrantAck in the given cycle after the one of the last beat or the Grant
  task automatic grant_ack_after(int port, int id, int cycles);
    repeat (cycles - 1) next_cycle();
    grant_ack(port, id);
  endtask

  // Wait for the last beat of a GNT message or for an ACK in message
  task automatic await_gnt(int port, output l2_gnt_t beat);
    int waited = 0;
    while (!(bus[port].l2_gnt_valid && bus[port].l2_gnt.last) && waited < 500) begin
      next_cycle();
      waited++;
    end
    beat = bus[port].l2_gnt;
    next_cycle();
    if (waited >= 500) note_missing($sformatf("no GNT message on port %0d", port));
  endtask

  task automatic await_ack(int port, output l2_ack_in_t ack);
    int waited = 0;
    while (!(bus[port].l2_ack_in_valid) && waited < 500) begin
      next_cycle();
      waited++;
    end
    ack = bus[port].l2_ack_in;
    next_cycle();
    if (waited >= 500) note_missing($sformatf("no ACK in message on port %0d", port));
  endtask

  task automatic await_snoop(int port, output l2_snp_t snoop);
    int waited = 0;
    while (!(bus[port].l2_snp_valid) && waited < 500) begin
      next_cycle();
      waited++;
    end
    snoop = bus[port].l2_snp;
    next_cycle();
    if (waited >= 500) note_missing($sformatf("no snoop on port %0d", port));
  endtask

  // ===========================================================================
  // Cases
  // ===========================================================================
  function automatic void note_missing(string what);
    missed.push_back($sformatf("home did not answer: %s", what));
  endfunction

  // A fresh home for each case, so that one breach does not leak into the next
  task automatic fresh();
    for (int port = 0; port < PORTS; port++) quiet(port);
    cfg = new();
    cfg.mshr_entries   = 16;
    cfg.l2_latency_min = 6;
    cfg.l2_latency_max = 6;
    cfg.grant_m_rate   = 1000;
    ref_model = new();
    home = new(cfg, ref_model, PORTS);
    for (int port = 0; port < PORTS; port++) begin
      home.connect(port, bus[port]);
      home.set_reset(port, 1'b0);
    end
    failed      = 1'b0;
    late_failed = 1'b0;
    error_count = 0;
    next_cycle();
  endtask

  task automatic expect_errors(string name, bit breach, bit watchdog = 1'b0);
    next_cycle();
    next_cycle();
    cases++;
    if (breach && error_count != 0) caught++;
    if (breach && error_count == 0) missed.push_back($sformatf("%s: the breach raised no error", name));
    if (!breach && error_count != 0) missed.push_back($sformatf("%s: a legal sequence raised %0d errors (%s)", name, error_count, fail_reason));
    if (breach && watchdog && (error_count != 1 || fail_reason.substr(0, 11) != "ack watchdog")) begin
      missed.push_back($sformatf("%s: expected only the ack watchdog, got %0d errors (%s)", name, error_count, fail_reason));
    end
    $display("home check %-28s %s, %0d errors", name, breach ? "breach" : "legal", error_count);
    failed      = 1'b0;
    late_failed = 1'b0;
    error_count = 0;
  endtask

  // Port 0 reads line a and acknowledges the grant
  task automatic read_line(int port, int id, logic [PA_BITS-1:0] a, l2_req_op_e op = REQ_READ_SHARED);
    l2_gnt_t beat;
    request(port, op, id, a);
    await_gnt(port, beat);
    grant_ack(port, id);
  endtask

  // Port asks for a line with ownership and the home refuses the grant
  task automatic refused_line(int port, int id, logic [PA_BITS-1:0] a);
    home.line_state(line_of(a)).error_next_ownership = 1'b1;
    read_line(port, id, a, REQ_READ_UNIQUE);
  endtask

  task automatic pulse_bus_error(int port, logic [PA_BITS-1:0] a);
    bus[port].bus_error.valid = 1'b1;
    bus[port].bus_error.addr  = a;
    next_cycle();
    bus[port].bus_error = '0;
  endtask

  logic [PA_BITS-1:0] line_a = 44'h0_8000_1000;
  logic [PA_BITS-1:0] line_b = 44'h0_8000_2040;
  logic [PA_BITS-1:0] line_c = 44'h0_8000_3000;   // set of line_a

  initial begin
    l2_gnt_t         beat;
    l2_ack_in_t      ack;
    l2_snp_t         snoop;
    longint unsigned last;
    longint unsigned beat_cycle[4];
    longint unsigned ack_cycle[4];
    string           report;
    if ($test$plusargs("trace")) trace = 1'b1;
    rng_seed(1);
    for (int port = 0; port < PORTS; port++) quiet(port);
    repeat (3) next_cycle();

    // Legal: read, snoop to the other cache, write back, uncached access
    fresh();
    read_line(0, 3, line_a);
    request(1, REQ_READ_UNIQUE, 4, line_a);
    await_snoop(0, snoop);
    if (snoop.op != SNP_INVALIDATE) missed.push_back("ReadUnique of another cache did not invalidate the owner");
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    await_gnt(1, beat);
    grant_ack(1, 4);
    respond(1, RSP_WRITEBACK, 9, 0, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    await_ack(1, ack);
    if (ack.op != ACK_WB_ACK || ack.id != 9) missed.push_back("WbAck did not return the victim ID");
    request(0, REQ_READ_NOSNOOP, 16, 44'h0_1000_0000);
    await_gnt(0, beat);
    request(0, REQ_WRITE_NOSNOOP, 16, 44'h0_1000_0008);
    await_ack(0, ack);
    if (ack.op != ACK_WRITE_ACK) missed.push_back("WriteNoSnoop was not answered with WriteAck");
    expect_errors("read, snoop, writeback, io", 1'b0);

    // Legal: a refused ReadUnique and its bus error pulse
    fresh();
    refused_line(0, 1, line_a);
    if (home.bus_errors_due(line_of(line_a)) != 1) missed.push_back("the refused ReadUnique left no bus error due");
    pulse_bus_error(0, line_a);
    if (home.final_check() != "") missed.push_back($sformatf("refused ReadUnique: %s", home.final_check()));
    expect_errors("refused grant and its pulse", 1'b0);

    fresh();
    refused_line(0, 1, line_a);
    if (home.final_check() == "") missed.push_back("a refused ReadUnique without its bus error pulse passed the final check");
    expect_errors("refused grant, no pulse", 1'b0);

    // Legal: Upgrade from S answered with Grant on ACK in
    fresh();
    home.line_state(line_of(line_b)).other_copy = 1'b1;
    read_line(0, 1, line_b);
    request(0, REQ_UPGRADE, 2, line_b);
    await_ack(0, ack);
    if (ack.op != ACK_GRANT) missed.push_back("Upgrade from S was not answered with Grant");
    grant_ack(0, 2);
    expect_errors("upgrade granted", 1'b0);

    // Legal: shared by two caches, then an Upgrade that invalidates the other
    fresh();
    read_line(0, 1, line_b, REQ_READ_UNIQUE);
    request(1, REQ_READ_SHARED, 1, line_b);
    await_snoop(0, snoop);
    if (snoop.op != SNP_SHARED) missed.push_back("ReadShared of another cache did not downgrade the owner");
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_b, 1'b1, home.memory.read_line(line_of(line_b)), 1'b1);
    await_gnt(1, beat);
    if (beat.state != MESI_S) missed.push_back("ReadShared with another sharer was not granted in S");
    grant_ack(1, 1);
    request(0, REQ_UPGRADE, 2, line_b);
    await_snoop(1, snoop);
    if (snoop.op != SNP_INVALIDATE) missed.push_back("Upgrade did not invalidate the other sharer");
    respond(1, RSP_SNOOP, 0, snoop.snoop_id, line_b, 1'b0, '0);
    await_ack(0, ack);
    if (ack.op != ACK_GRANT) missed.push_back("Upgrade of a sharer was not answered with Grant");
    grant_ack(0, 2);
    expect_errors("two sharers, upgrade", 1'b0);

    // Ack watchdog: a GrantAck exactly ack_watch cycles after the last beat
    // or the Grant passes, one a cycle later fails
    fresh();
    if (cfg.ack_watch != 3000) missed.push_back($sformatf("the ack watchdog defaults to %0d cycles, not 3000", cfg.ack_watch));
    for (int past = 0; past <= 1; past++) begin
      fresh();
      request(0, REQ_READ_SHARED, 1, line_a);
      await_gnt(0, beat);
      last = cycle - 1;
      grant_ack_at(0, 1, last + 3000 + past);
      expect_errors(past ? "GrantAck 3001 after last beat" : "GrantAck 3000 after last beat", past == 1, 1'b1);
    end

    for (int past = 0; past <= 1; past++) begin
      fresh();
      cfg.ack_watch = 25;
      home.line_state(line_of(line_b)).other_copy = 1'b1;
      read_line(0, 1, line_b);
      request(0, REQ_UPGRADE, 2, line_b);
      await_ack(0, ack);
      if (ack.op != ACK_GRANT) note_missing("Upgrade from S was not answered with Grant");
      last = cycle - 1;
      grant_ack_at(0, 2, last + 25 + past);
      expect_errors(past ? "GrantAck 26 after Grant, watch 25" : "GrantAck 25 after Grant, watch 25", past == 1, 1'b1);
    end

    // Delay figures: two fills acknowledged out of order, then a fill and the
    // Grant of its Upgrade, at 11, 5, 1 and 31 cycles after the last beat
    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    request(0, REQ_READ_SHARED, 2, line_c);
    await_gnt(0, beat);
    beat_cycle[0] = cycle - 1;
    if (beat.id != 1) note_missing("the first GrantData was not the one of line_a");
    await_gnt(0, beat);
    beat_cycle[1] = cycle - 1;
    if (beat.id != 2) note_missing("the second GrantData was not the one of line_c");
    ack_cycle[0] = beat_cycle[0] + 11;
    ack_cycle[1] = beat_cycle[1] + 5;
    if (ack_cycle[1] >= ack_cycle[0] || ack_cycle[1] <= cycle) missed.push_back("the fills of line_a and line_c came too far apart for the GrantAck order");
    grant_ack_at(0, 2, ack_cycle[1]);
    grant_ack_at(0, 1, ack_cycle[0]);
    home.line_state(line_of(line_b)).other_copy = 1'b1;
    request(0, REQ_READ_SHARED, 3, line_b);
    await_gnt(0, beat);
    beat_cycle[2] = cycle - 1;
    ack_cycle[2]  = beat_cycle[2] + 1;
    grant_ack_at(0, 3, ack_cycle[2]);
    request(0, REQ_UPGRADE, 4, line_b);
    await_ack(0, ack);
    if (ack.op != ACK_GRANT) note_missing("Upgrade from S was not answered with Grant");
    beat_cycle[3] = cycle - 1;
    ack_cycle[3]  = beat_cycle[3] + 31;
    grant_ack_at(0, 4, ack_cycle[3]);
    report = home.ack_delay_report();
    if (home.ack_delay_max != 31 || home.ack_delay_sum != 48 || home.ack_delay_count != 4 ||
        report != "home: GrantAck after last beat max 31 mean 12.0 cycles over 4 grants") begin
      missed.push_back($sformatf("delay figures: home reports max %0d, sum %0d over %0d grants (\"%s\"), expected max 31, sum 48 over 4", home.ack_delay_max,
                                 home.ack_delay_sum, home.ack_delay_count, report));
    end
    expect_errors("GrantAck delay figures", 1'b0);

    fresh();
    home.line_state(line_of(line_a)).error_next_ownership = 1'b1;
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    grant_ack_after(0, 1, 30);
    pulse_bus_error(0, line_a);
    expect_errors("refused grant, late GrantAck", 1'b0);

    // Breaches
    fresh();
    home.line_state(line_of(line_a)).error_next_ownership = 1'b1;
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    repeat (3010) next_cycle();
    expect_errors("refused grant, no GrantAck", 1'b1, 1'b1);

    fresh();
    grant_ack(0, 5);
    expect_errors("GrantAck with no grant", 1'b1);

    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    grant_ack(0, 1);
    grant_ack(0, 1);
    expect_errors("second GrantAck", 1'b1);

    fresh();
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    respond(0, RSP_WRITEBACK, 7, 0, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    expect_errors("WriteBack before GrantAck", 1'b1);

    fresh();
    read_line(0, 1, line_a, REQ_READ_UNIQUE);
    respond(0, RSP_WRITEBACK, 7, 0, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    request(0, REQ_READ_SHARED, 2, line_a);
    expect_errors("request before WbAck", 1'b1);

    fresh();
    read_line(0, 1, line_a, REQ_READ_UNIQUE);
    read_line(0, 2, line_b, REQ_READ_UNIQUE);
    respond(0, RSP_WRITEBACK, 7, 0, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    respond(0, RSP_WRITEBACK, 7, 0, line_b, 1'b1, home.memory.read_line(line_of(line_b)));
    expect_errors("victim ID reused", 1'b1);

    fresh();
    home.line_state(line_of(line_a)).other_copy = 1'b1;
    read_line(0, 1, line_a);
    request(0, REQ_READ_SHARED, 2, line_a);
    repeat (20) next_cycle();
    expect_errors("ReadShared of a line in S", 1'b1);

    fresh();
    home.line_state(line_of(line_a)).other_copy = 1'b1;
    read_line(0, 1, line_a);
    request(0, REQ_READ_UNIQUE, 2, line_a);
    repeat (20) next_cycle();
    expect_errors("ReadUnique of a line in S", 1'b1);

    fresh();
    home.line_state(line_of(line_a)).other_copy = 1'b1;
    read_line(0, 1, line_a);
    respond(0, RSP_WRITEBACK, 3, 0, line_a, 1'b1, home.memory.read_line(line_of(line_a)));
    expect_errors("WriteBack of a line in S", 1'b1);

    fresh();
    respond(0, RSP_SNOOP, 0, 0, line_a, 1'b0, '0);
    expect_errors("snoop response, no snoop", 1'b1);

    fresh();
    respond(0, l2_rsp_op_e'(3), 0, 0, line_a, 1'b0, '0);
    expect_errors("undefined RSP op", 1'b1);

    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    request(0, REQ_READ_SHARED, 1, line_b);
    expect_errors("request ID reused", 1'b1);

    fresh();
    read_line(0, 1, line_a, REQ_READ_UNIQUE);
    request(1, REQ_READ_SHARED, 2, line_a);
    await_snoop(0, snoop);
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_a, 1'b0, '0, 1'b1);
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_a, 1'b0, '0, 1'b1);
    expect_errors("snoop answered twice", 1'b1);

    fresh();
    bus[0].l2_req_valid     = 1'b1;
    bus[0].l2_req           = '0;
    bus[0].l2_req.op        = REQ_WRITE_NOSNOOP;
    bus[0].l2_req.id        = TXN_ID_BITS'(16);
    bus[0].l2_req.addr      = 44'h0_1000_0006;
    bus[0].l2_req.size      = SIZE_4;
    bus[0].l2_req.mask      = 8'hc0;
    while (!bus[0].l2_req_ready) next_cycle();
    next_cycle();
    bus[0].l2_req_valid = 1'b0;
    expect_errors("uncached access crossing", 1'b1);

    fresh();
    bus[0].l2_req_valid     = 1'b1;
    bus[0].l2_req           = '0;
    bus[0].l2_req.op        = REQ_READ_NOSNOOP;
    bus[0].l2_req.id        = TXN_ID_BITS'(16);
    bus[0].l2_req.addr      = 44'h0_1000_0004;
    bus[0].l2_req.size      = SIZE_2;
    bus[0].l2_req.mask      = 8'h0f;
    while (!bus[0].l2_req_ready) next_cycle();
    next_cycle();
    bus[0].l2_req_valid = 1'b0;
    expect_errors("uncached mask and size", 1'b1);

    fresh();
    bus[0].bus_error.valid = 1'b1;
    bus[0].bus_error.addr  = line_a;
    next_cycle();
    bus[0].bus_error = '0;
    expect_errors("bus error with no refusal", 1'b1);

    fresh();
    bus[0].l2_gnt_ready = 1'b0;
    home.line_state(line_of(line_a)).error_next_ownership = 1'b1;
    request(0, REQ_READ_UNIQUE, 1, line_a);
    repeat (12) next_cycle();
    pulse_bus_error(0, line_a);
    bus[0].l2_gnt_ready = 1'b1;
    expect_errors("bus error before its refusal", 1'b1);

    fresh();
    refused_line(0, 1, line_a);
    pulse_bus_error(0, line_b);
    expect_errors("bus error for another line", 1'b1);

    fresh();
    refused_line(0, 1, line_a);
    pulse_bus_error(0, line_a);
    pulse_bus_error(0, line_a);
    expect_errors("two bus errors, one refusal", 1'b1);

    $display("home check: %0d cases, %0d breaches caught", cases, caught);
    foreach (missed[i]) $display("home check: %s", missed[i]);
    if (missed.size() == 0) $display("TEST PASSED home_check");
    else $display("TEST FAILED home_check: %s", missed[0]);
    $finish;
  end

endmodule
