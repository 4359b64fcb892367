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
    bus[port].mshr_victim      = '0;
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

  task automatic victim_choice(int port, int id);
    bus[port].mshr_victim     = '0;
    bus[port].mshr_victim[id] = 1'b1;
    next_cycle();
    bus[port].mshr_victim = '0;
  endtask

  // GrantAck in a given cycle, as the home counts cycles
  task automatic grant_ack_at(int port, int id, longint unsigned when);
    while (cycle < when) next_cycle();
    grant_ack(port, id);
  endtask

  // GrantAck in the given cycle after the one of the last beat or the Grant
  task automatic grant_ack_after(int port, int id, int cycles);
    repeat (cycles - 1) next_cycle();
    grant_ack(port, id);
  endtask

  // Parked grant of id 1 on line_a with line_b held by the home. Line_b is
  // asked for just after line_a (OTHER_NONE), or before it and released
  // after the last beat of line_a, to come as two GrantData beats or as the
  // Grant of an Upgrade. The bound follows the rule from the cycles seen at
  // the port, and the GrantAck goes out the given number of cycles past it.
  typedef enum int {OTHER_NONE, OTHER_DATA, OTHER_GRANT} other_kind_e;

  task automatic parked_with_other(other_kind_e kind, int past);
    l2_gnt_t         beat;
    l2_ack_in_t      ack;
    longint unsigned sent;
    longint unsigned other_sent;
    longint unsigned last;
    longint unsigned other_last;
    longint unsigned start;
    longint unsigned bound;
    int              requests = 0;
    int              installs = 0;
    fresh();
    if (kind == OTHER_GRANT) begin
      home.line_state(line_of(line_b)).other_copy = 1'b1;
      read_line(0, 3, line_b);
    end
    cfg.l2_latency_min = 3;
    cfg.l2_latency_max = 3;
    home.line_state(line_of(line_b)).hold_grant = 1'b1;
    if (kind != OTHER_NONE) begin
      request(0, (kind == OTHER_GRANT) ? REQ_UPGRADE : REQ_READ_SHARED, 2, line_b);
      other_sent = cycle - 1;
    end
    request(0, REQ_READ_SHARED, 1, line_a);
    sent = cycle - 1;
    if (kind == OTHER_NONE) begin
      request(0, REQ_READ_SHARED, 2, line_b);
      other_sent = cycle - 1;
    end
    await_gnt(0, beat);
    last = cycle - 1;
    if (beat.id != 1) note_missing("the first GrantData was not the one of line_a");
    if (other_sent > sent && other_sent < last) requests++;
    start = sent + 6 + 2 * requests;
    if (start <= last) note_missing("the grant of line_a was not parked");
    if (start < last) start = last;
    bound = start + 4;
    if (kind != OTHER_NONE) begin
      home.line_state(line_of(line_b)).hold_grant = 1'b0;
      if (kind == OTHER_GRANT) begin
        await_ack(0, ack);
        if (ack.op != ACK_GRANT || ack.id != 2) note_missing("the Upgrade of line_b was not answered with Grant");
        installs = 1;
      end else begin
        await_gnt(0, beat);
        if (beat.id != 2) note_missing("the second GrantData was not the one of line_b");
        installs = 2;
      end
      other_last = cycle - 1;
      if (other_last >= bound) note_missing("line_b was granted too late to extend the bound");
      grant_ack(0, 2);
    end
    grant_ack_at(0, 1, bound + installs + past);
    if (kind == OTHER_NONE) begin
      home.line_state(line_of(line_b)).hold_grant = 1'b0;
      await_gnt(0, beat);
      grant_ack(0, 2);
    end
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
    cfg.ack_bound = 1'b1;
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

  task automatic expect_errors(string name, bit breach);
    next_cycle();
    next_cycle();
    cases++;
    if (breach && error_count != 0) caught++;
    if (breach && error_count == 0) missed.push_back($sformatf("%s: the breach raised no error", name));
    if (!breach && error_count != 0) missed.push_back($sformatf("%s: a legal sequence raised %0d errors (%s)", name, error_count, fail_reason));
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
    longint unsigned sent;
    longint unsigned acked;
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

    // GrantAck bound: 4 cycles after the last beat, or after the REQ of a
    // parked grant plus 6 and 5 per other request of its set, leaving out
    // cycles in which a snoop waits
    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    grant_ack_after(0, 1, 4);
    expect_errors("GrantAck 4 after last beat", 1'b0);

    fresh();
    cfg.l2_latency_min = 1;
    cfg.l2_latency_max = 1;
    request(0, REQ_READ_SHARED, 1, line_a);
    sent = cycle - 1;
    await_gnt(0, beat);
    grant_ack_at(0, 1, sent + 10);
    expect_errors("parked, GrantAck REQ + 10", 1'b0);

    fresh();
    cfg.l2_latency_min = 1;
    cfg.l2_latency_max = 1;
    request(0, REQ_READ_SHARED, 1, line_a);
    request(0, REQ_READ_SHARED, 2, line_c);
    sent = cycle - 1;
    await_gnt(0, beat);
    grant_ack(0, 1);
    grant_ack_at(0, 2, sent + 15);
    expect_errors("parked second, REQ + 15", 1'b0);

    // A REQ of another line before the last beat delays the victim choice
    // by 2, and each GrantData beat or Grant of another grant before the
    // GrantAck delays a parked beat by 1
    parked_with_other(OTHER_NONE, 0);
    expect_errors("parked, REQ after it, at bound", 1'b0);
    parked_with_other(OTHER_DATA, 0);
    expect_errors("parked, 2 beats after, at bound", 1'b0);
    parked_with_other(OTHER_GRANT, 0);
    expect_errors("parked, Grant after, at bound", 1'b0);

    fresh();
    victim_choice(0, 1);
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    grant_ack_after(0, 1, 4);
    expect_errors("victim before the grant", 1'b0);

    fresh();
    home.line_state(line_of(line_b)).other_copy = 1'b1;
    read_line(0, 1, line_b);
    request(0, REQ_UPGRADE, 2, line_b);
    await_ack(0, ack);
    grant_ack_after(0, 2, 4);
    expect_errors("GrantAck 4 after Grant", 1'b0);

    // A snoop offered for 4 cycles and answered in the next leaves out 5
    fresh();
    bus[0].l2_snp_ready = 1'b0;
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    home.stray_snoop(line_of(line_b), SNP_SHARED, 0);
    repeat (4) next_cycle();
    bus[0].l2_snp_ready = 1'b1;
    await_snoop(0, snoop);
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_b, 1'b0, '0);
    grant_ack_after(0, 1, 3);
    expect_errors("GrantAck 9 after, 5 snoop", 1'b0);

    fresh();
    home.line_state(line_of(line_a)).error_next_ownership = 1'b1;
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    grant_ack_after(0, 1, 30);
    pulse_bus_error(0, line_a);
    expect_errors("refused grant, late GrantAck", 1'b0);

    // Breaches
    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    grant_ack_after(0, 1, 5);
    expect_errors("GrantAck 5 after last beat", 1'b1);

    // The sampled victim choice no longer extends the bound
    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    repeat (6) next_cycle();
    victim_choice(0, 1);
    grant_ack_after(0, 1, 4);
    expect_errors("GrantAck 4 after victim", 1'b1);

    fresh();
    cfg.l2_latency_min = 1;
    cfg.l2_latency_max = 1;
    request(0, REQ_READ_SHARED, 1, line_a);
    sent = cycle - 1;
    await_gnt(0, beat);
    grant_ack_at(0, 1, sent + 11);
    expect_errors("parked, GrantAck REQ + 11", 1'b1);

    fresh();
    cfg.l2_latency_min = 1;
    cfg.l2_latency_max = 1;
    request(0, REQ_READ_SHARED, 1, line_a);
    request(0, REQ_READ_SHARED, 2, line_c);
    sent = cycle - 1;
    await_gnt(0, beat);
    grant_ack(0, 1);
    grant_ack_at(0, 2, sent + 16);
    expect_errors("parked second, REQ + 16", 1'b1);

    parked_with_other(OTHER_NONE, 1);
    expect_errors("parked, REQ after it, bound + 1", 1'b1);
    parked_with_other(OTHER_DATA, 1);
    expect_errors("parked, 2 beats after, bound + 1", 1'b1);
    parked_with_other(OTHER_GRANT, 1);
    expect_errors("parked, Grant after, bound + 1", 1'b1);

    // Each beat of another grant adds one cycle to the bound of one not parked
    fresh();
    cfg.l2_latency_min = 20;
    cfg.l2_latency_max = 20;
    home.line_state(line_of(line_b)).hold_grant = 1'b1;
    request(0, REQ_READ_SHARED, 2, line_b);
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    acked = cycle - 1;
    home.line_state(line_of(line_b)).hold_grant = 1'b0;
    await_gnt(0, beat);
    if (cycle - 1 >= acked + 5) note_missing("the beats of line_b did not come before the GrantAck");
    grant_ack_at(0, 1, acked + 7);
    grant_ack(0, 2);
    expect_errors("2 beats after, not parked, bound + 1", 1'b1);

    // A GrantAck of the set does not extend the bound
    fresh();
    request(0, REQ_READ_SHARED, 1, line_a);
    request(0, REQ_READ_SHARED, 2, line_c);
    await_gnt(0, beat);
    await_gnt(0, beat);
    acked = cycle;
    grant_ack(0, 1);
    grant_ack_at(0, 2, acked + 17);
    expect_errors("GrantAck 17 after set's", 1'b1);

    // A grant waiting for a way of its set that another request reserves is
    // acknowledged at most 8 cycles after that request's GrantAck
    for (int past = 0; past <= 1; past++) begin
      fresh();
      request(0, REQ_READ_SHARED, 1, line_a);
      request(0, REQ_READ_SHARED, 2, line_c);
      await_gnt(0, beat);
      await_gnt(0, beat);
      acked = cycle + 3;
      grant_ack_at(0, 1, acked);
      grant_ack_at(0, 2, acked + 8 + past);
      expect_errors(past ? "GrantAck 9 after set's" : "GrantAck 8 after set's", past == 1);
    end

    fresh();
    home.line_state(line_of(line_b)).other_copy = 1'b1;
    read_line(0, 1, line_b);
    request(0, REQ_UPGRADE, 2, line_b);
    await_ack(0, ack);
    grant_ack_after(0, 2, 5);
    expect_errors("GrantAck 5 after Grant", 1'b1);

    fresh();
    bus[0].l2_snp_ready = 1'b0;
    request(0, REQ_READ_SHARED, 1, line_a);
    await_gnt(0, beat);
    home.stray_snoop(line_of(line_b), SNP_SHARED, 0);
    repeat (4) next_cycle();
    bus[0].l2_snp_ready = 1'b1;
    await_snoop(0, snoop);
    respond(0, RSP_SNOOP, 0, snoop.snoop_id, line_b, 1'b0, '0);
    grant_ack_after(0, 1, 4);
    expect_errors("GrantAck 10 after, 5 snoop", 1'b1);

    fresh();
    home.line_state(line_of(line_a)).error_next_ownership = 1'b1;
    request(0, REQ_READ_UNIQUE, 1, line_a);
    await_gnt(0, beat);
    repeat (4010) next_cycle();
    expect_errors("refused grant, no GrantAck", 1'b1);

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
