// =============================================================================
// tb_io.sv : uncached path testbench with core, SB and L2 models
// =============================================================================

`timescale 1ns / 1ps

module tb_io;
  import tnl_pkg::*;

  parameter int unsigned CYCLES = 30000;

  localparam int unsigned ROB_SIZE = 256;
  localparam int unsigned LQ_SIZE = 16;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic         clk;
  logic         rst_n;
  head_op_t     head_op;
  rob_tag_t     commit_ptr;
  flush_t       flush;
  logic         drained;
  logic         nonint;
  logic         drain_wait;
  head_result_t result;
  logic         result_ready;
  io_req_t      req;
  logic         req_ready;
  io_rsp_t      rsp;
  io_store_t    io_store;
  logic         store_done;

  tnl_io dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .head_op_i         (head_op),
    .commit_ptr_i      (commit_ptr),
    .flush_i           (flush),
    .drained_i         (drained),
    .nonint_o          (nonint),
    .drain_wait_o      (drain_wait),
    .io_result_o       (result),
    .io_result_ready_i (result_ready),
    .io_req_o          (req),
    .io_req_ready_i    (req_ready),
    .io_rsp_i          (rsp),
    .io_store_i        (io_store),
    .io_store_done_o   (store_done)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Core model of the ops between dispatch and commit
  // ===========================================================================
  typedef enum int {
    OP_MEM,        // cacheable op, completes on its own
    OP_IO_LOAD,
    OP_IO_STORE,
    OP_MEM_STORE,
    OP_HEAD        // AMO, LR, SC or FENCE, served by another unit
  } kind_e;

  typedef struct {
    kind_e           kind;
    int              id;
    rob_tag_t        rob;
    lq_tag_t         lq;
    logic [63:0]     vaddr;
    logic [43:0]     paddr;
    mem_size_e       size;
    bit              sign;
    bit              fp;
    logic [7:0]      dest;
    logic [63:0]     data;
    int              ready_cycle;
    bit              complete;
    int              sends;
  } op_t;

  typedef struct {
    int kind;        // 0 cacheable, 1 I/O
    int id;
    int leave_cycle;
    bit sent;
  } sb_entry_t;

  typedef struct {
    bit          valid;
    io_op_e      op;
    int          id;
    int          due;
    bit          error;
    logic [63:0] data;
  } pending_t;

  op_t       rob     [$];
  op_t       stores  [int];       // committed stores by id
  sb_entry_t moving  [$];         // committed, not yet in the SB
  sb_entry_t sb      [$];
  pending_t  l2;
  rob_tag_t  rob_tail;
  lq_tag_t   lq_tail;
  int        next_id;
  int        cycle;
  int        errors;
  int        last_bus_id;
  int        stale_id;            // head op still shown for a cycle after its result
  int        trap_at;             // cycle of a kill for a faulting I/O load
  int        flush_at;            // cycle of a scripted flush
  int        flush_pos;           // ROB position it removes from
  bit        release_reset;
  int        last_req_cycle;

  // Script of ops and L2 answers for the directed cases
  op_t       script  [$];
  bit        scripted;
  bit        script_error [$];
  logic [63:0] script_data [$];
  int        hold_drained;        // keep a cacheable SB entry draining for this many cycles
  bit        hold_result;         // the LQ does not take the result

  // Counters
  int n_loads;
  int n_stores;
  int n_read_errors;
  int n_write_errors;
  int n_kill_before_send;
  int n_arm_kills;
  int n_trap_kills;
  int n_late_kills;
  int n_stale;
  int n_head_ops;
  int n_resets;
  int n_flushes;
  int n_store_then_load;
  int n_vectors;
  int n_withdrawn;
  int n_store_done;
  int n_store_lost;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic rob_tag_t rob_next(rob_tag_t t);
    if (int'(t.idx) == ROB_SIZE - 1) return '{wrap: ~t.wrap, idx: '0};
    return '{wrap: t.wrap, idx: t.idx + 1'b1};
  endfunction

  function automatic lq_tag_t lq_next(lq_tag_t t);
    if (int'(t.idx) == LQ_SIZE - 1) return '{wrap: ~t.wrap, idx: '0};
    return '{wrap: t.wrap, idx: t.idx + 1'b1};
  endfunction

  function automatic bit killed_by(flush_t f, rob_tag_t r);
    return f.valid && !rob_older(r, f.rob);
  endfunction

  function automatic int bytes_of(mem_size_e size);
    return 1 << int'(size);
  endfunction

  function automatic logic [7:0] mask_of(mem_size_e size, logic [2:0] offset);
    logic [7:0] m;
    m = '0;
    for (int b = 0; b < bytes_of(size); b++) m[int'(offset)+b] = 1'b1;
    return m;
  endfunction

  // Load result built byte by byte, accessed bytes first and fill bytes above
  function automatic logic [63:0] expected_value(logic [63:0] word, logic [2:0] offset, mem_size_e size,
                                                 bit sign, bit fp);
    logic [7:0] b [8];
    logic [7:0] fill;
    int n;
    n = bytes_of(size);
    for (int i = 0; i < n; i++) b[i] = word[8*(int'(offset)+i)+:8];
    fill = 8'h00;
    if (fp) fill = 8'hff;
    else if (sign && b[n-1][7]) fill = 8'hff;
    for (int i = n; i < 8; i++) b[i] = fill;
    return {b[7], b[6], b[5], b[4], b[3], b[2], b[1], b[0]};
  endfunction

  // ===========================================================================
  // Expected outputs of the unit, from the interface rules
  // ===========================================================================
  bit           e_busy;
  io_op_e       e_busy_op;
  int           e_busy_id;
  bit           e_req_valid;
  io_req_t      e_req;
  bit           e_armed;
  bit           e_live;
  rob_tag_t     e_live_rob;
  int           e_live_id;
  head_result_t e_result;
  int           e_result_id;
  bit           e_done;
  bit           e_drain_wait;

  function automatic void reset_expect();
    e_busy       = 0;
    e_busy_op    = IO_READ;
    e_busy_id    = -1;
    e_req_valid  = 0;
    e_req        = '0;
    e_armed      = 0;
    e_live       = 0;
    e_live_id    = -1;
    e_result     = '0;
    e_result_id  = -1;
    e_done       = 0;
    e_drain_wait = 0;
  endfunction

  task automatic check_outputs();
    if (req.valid !== e_req_valid) begin
      fail($sformatf("io_req valid %0b expected %0b", req.valid, e_req_valid));
    end else if (e_req_valid && (req.op !== e_req.op || req.addr !== e_req.addr || req.size !== e_req.size
                                 || req.mask !== e_req.mask
                                 || (e_req.op == IO_WRITE && req.data !== e_req.data))) begin
      fail($sformatf("io_req payload op %0d addr %h size %0d mask %h, expected op %0d addr %h size %0d mask %h",
                     req.op, req.addr, req.size, req.mask, e_req.op, e_req.addr, e_req.size, e_req.mask));
    end
    if (result.valid !== e_result.valid) begin
      fail($sformatf("io_result valid %0b expected %0b", result.valid, e_result.valid));
    end else if (e_result.valid) begin
      if (result.lq !== e_result.lq || result.rob !== e_result.rob || result.dest !== e_result.dest
          || result.wb !== e_result.wb || result.exc !== e_result.exc) begin
        fail("io_result tags or flags");
      end
      if (e_result.wb && result.data !== e_result.data) begin
        fail($sformatf("io_result data %h expected %h", result.data, e_result.data));
      end
      if (e_result.exc && (result.cause !== EXC_LOAD_ACCESS || result.tval !== e_result.tval)) begin
        fail("io_result exception cause or tval");
      end
    end
    if (store_done !== e_done) fail($sformatf("io_store_done %0b expected %0b", store_done, e_done));
    if (nonint !== (e_armed || e_live)) fail($sformatf("nonint %0b expected %0b", nonint, e_armed || e_live));
    if (drain_wait !== e_drain_wait) fail($sformatf("drain_wait %0b expected %0b", drain_wait, e_drain_wait));
  endtask

  // Head op as the LQ shows it this cycle
  function automatic int head_index();
    if (rob.size() == 0) return -1;
    if (rob[0].kind != OP_IO_LOAD && rob[0].kind != OP_HEAD) return -1;
    if (rob[0].complete || cycle < rob[0].ready_cycle) return -1;
    return 0;
  endfunction

  task automatic expect_edge();
    bit head_io;
    bit head_alive;
    bit start_store;
    bit sendable;
    bit start_load;
    bit response;

    if (e_req_valid && req_ready) e_req_valid = 0;

    head_io = head_op.valid && head_op.io && head_op.uop_type == UOP_LOAD && head_op.rob == commit_ptr;
    head_alive = head_io && !killed_by(flush, head_op.rob) && !e_live;
    start_store = io_store.valid && !e_busy && !e_done;
    sendable = head_alive && drained && !e_busy && !start_store;
    response = rsp.valid;

    // Window opens a cycle ahead of the send
    if (e_armed && head_io && killed_by(flush, head_op.rob)) n_arm_kills++;
    start_load = e_armed && sendable;
    e_armed = sendable && !e_armed;

    if (start_store) begin
      e_req_valid = 1;
      e_req = '{valid: 1, op: IO_WRITE, addr: stores[sb[0].id].paddr, size: stores[sb[0].id].size,
                mask: mask_of(stores[sb[0].id].size, stores[sb[0].id].paddr[2:0]), data: stores[sb[0].id].data};
      e_busy = 1;
      e_busy_op = IO_WRITE;
      e_busy_id = sb[0].id;
    end
    if (start_load) begin
      e_req_valid = 1;
      e_req = '{valid: 1, op: IO_READ, addr: rob[0].paddr, size: rob[0].size,
                mask: mask_of(rob[0].size, rob[0].paddr[2:0]), data: '0};
      e_busy = 1;
      e_busy_op = IO_READ;
      e_busy_id = rob[0].id;
      e_live = 1;
      e_live_rob = rob[0].rob;
      e_live_id = rob[0].id;
    end

    if (e_result.valid && (result_ready || killed_by(flush, e_result.rob))) e_result.valid = 0;
    if (response && rsp.op == IO_READ && e_live && e_live_id == l2.id && !killed_by(flush, e_live_rob)) begin
      op_t o;
      o = rob[0];
      if (o.id != l2.id) fail("ReadData for a load that is not the oldest op");
      e_result = '{valid: 1, lq: o.lq, rob: o.rob, dest: o.dest, wb: !rsp.error,
                   data: expected_value(rsp.data, o.vaddr[2:0], o.size, o.sign, o.fp), exc: rsp.error,
                   cause: EXC_LOAD_ACCESS, tval: o.vaddr};
      e_result_id = o.id;
    end

    if (e_live && (rob_older(e_live_rob, commit_ptr) || killed_by(flush, e_live_rob))) e_live = 0;
    if (response) e_busy = 0;
    e_done = response && rsp.op == IO_WRITE;
    e_drain_wait = head_alive && !drained;
  endtask

  // ===========================================================================
  // Requests taken and their answers
  // ===========================================================================
  task automatic bus_edge();
    if (!(req.valid && req_ready)) return;
    last_req_cycle = cycle;
    if (l2.valid) fail("second uncached request while one is outstanding");
    if (req.op == IO_READ) begin
      int idx;
      idx = -1;
      foreach (rob[i]) if (rob[i].kind == OP_IO_LOAD && rob[i].paddr == req.addr && rob[i].id == e_busy_id) idx = i;
      if (idx != 0) begin
        fail("ReadNoSnoop that is not the oldest uncommitted op");
        return;
      end
      rob[0].sends++;
      if (rob[0].sends > 1) fail($sformatf("I/O load %0d sent %0d times", rob[0].id, rob[0].sends));
      if (rob[0].id <= last_bus_id) fail("I/O accesses out of program order");
      last_bus_id = rob[0].id;
      l2.valid = 1;
      l2.op = IO_READ;
      l2.id = rob[0].id;
      n_loads++;
    end else begin
      if (sb.size() == 0 || sb[0].kind != 1) begin
        fail("WriteNoSnoop without an I/O store at the SB head");
        return;
      end
      if (sb[0].sent) fail($sformatf("I/O store %0d sent twice", sb[0].id));
      if (sb[0].id <= last_bus_id) fail("I/O accesses out of program order");
      if (req.addr !== stores[sb[0].id].paddr) fail("WriteNoSnoop address");
      last_bus_id = sb[0].id;
      sb[0].sent = 1;
      l2.valid = 1;
      l2.op = IO_WRITE;
      l2.id = sb[0].id;
      n_stores++;
    end
    l2.due = cycle + 1 + (($urandom_range(3) == 0) ? $urandom_range(30) : $urandom_range(4));
    if (scripted && script_error.size() > 0) begin
      l2.error = script_error.pop_front();
      l2.data = script_data.pop_front();
    end else begin
      l2.error = ($urandom_range(19) == 0);
      l2.data = {$urandom, $urandom};
    end
  endtask

  // ===========================================================================
  // Core, LQ and SB models at the edge
  // ===========================================================================
  task automatic core_edge();
    int commits;

    // Result taken by the LQ
    if (result.valid && result_ready && !killed_by(flush, result.rob)) begin
      if (rob.size() == 0 || rob[0].id != e_result_id) begin
        fail("result for an op that is not the oldest");
      end else if (result.exc) begin
        rob[0].complete = 1;
        trap_at = cycle + 1 + $urandom_range(2);
        n_read_errors++;
      end else begin
        rob[0].complete = 1;
        rob[0].ready_cycle = cycle + 3;
        if (!scripted && $urandom_range(3) == 0) begin
          stale_id = rob[0].id;
          n_stale++;
        end
      end
    end

    // WriteAck frees the SB head
    if (store_done) begin
      if (sb.size() == 0 || sb[0].kind != 1 || !sb[0].sent) fail("io_store_done without a sent I/O store");
      else begin
        void'(sb.pop_front());
        n_store_done++;
      end
    end

    // Flush or kill
    if (flush.valid) begin
      for (int i = rob.size() - 1; i >= 0; i--) begin
        if (!killed_by(flush, rob[i].rob)) continue;
        if (rob[i].kind == OP_IO_LOAD && rob[i].sends == 0 && i == 0 && cycle >= rob[i].ready_cycle) begin
          n_kill_before_send++;
        end
        if (rob[i].kind == OP_IO_LOAD && rob[i].sends > 0 && !rob[i].complete) n_late_kills++;
        if (rob[i].kind == OP_IO_LOAD && rob[i].sends > 0 && rob[i].complete) n_trap_kills++;
        rob.delete(i);
      end
      rob_tail = flush.rob;
      n_flushes++;
    end

    // Commit in order
    commits = 0;
    while (rob.size() > 0 && commits < 4) begin
      op_t o;
      o = rob[0];
      if (o.kind == OP_IO_LOAD && !o.complete) break;
      if (o.kind == OP_IO_LOAD && (trap_at >= 0 || cycle < o.ready_cycle)) break;
      if (o.kind == OP_IO_LOAD && o.sends != 1) fail($sformatf("I/O load %0d commits after %0d sends", o.id, o.sends));
      if (o.kind != OP_IO_LOAD && cycle < o.ready_cycle + 2) break;
      if (o.kind == OP_IO_STORE || o.kind == OP_MEM_STORE) begin
        stores[o.id] = o;
        moving.push_back('{kind: (o.kind == OP_IO_STORE), id: o.id, leave_cycle: cycle + 1 + $urandom_range(2),
                           sent: 0});
      end
      void'(rob.pop_front());
      commits++;
    end

    // Committed stores enter the SB in order, cacheable ones drain after a while
    if (moving.size() > 0 && cycle >= moving[0].leave_cycle) begin
      sb_entry_t e;
      e = moving.pop_front();
      e.leave_cycle = cycle + 1 + $urandom_range(6) + hold_drained;
      sb.push_back(e);
    end
    if (sb.size() > 0 && sb[0].kind == 0 && cycle >= sb[0].leave_cycle) void'(sb.pop_front());

    // Front end
    while (rob.size() < 12) begin
      op_t o;
      if (scripted) begin
        if (script.size() == 0) break;
        o = script.pop_front();
      end else begin
        o = random_op();
      end
      o.id = next_id++;
      o.rob = rob_tail;
      rob_tail = rob_next(rob_tail);
      o.lq = lq_tail;
      lq_tail = lq_next(lq_tail);
      o.ready_cycle += cycle;
      o.complete = 0;
      o.sends = 0;
      rob.push_back(o);
    end
  endtask

  function automatic op_t random_op();
    op_t o;
    int r;
    logic [2:0] offset;
    r = $urandom_range(99);
    o.kind = (r < 35) ? OP_MEM : (r < 60) ? OP_IO_LOAD : (r < 75) ? OP_IO_STORE : (r < 90) ? OP_MEM_STORE : OP_HEAD;
    o.size = mem_size_e'($urandom_range(3));
    offset = 3'($urandom_range(7)) & ~3'(bytes_of(o.size) - 1);
    o.vaddr = {25'h0, 27'($urandom), 9'($urandom), offset};
    o.paddr = {32'($urandom) | 32'h1, o.vaddr[11:0]};
    o.sign = $urandom_range(1);
    o.fp = ($urandom_range(3) == 0);
    o.dest = 8'($urandom);
    o.data = {$urandom, $urandom};
    o.ready_cycle = $urandom_range(6);
    return o;
  endfunction

  // ===========================================================================
  // Inputs for the next cycle
  // ===========================================================================
  task automatic drive_inputs();
    int h;

    // ROB
    commit_ptr = (rob.size() > 0) ? rob[0].rob : rob_tail;
    flush = '0;
    if (trap_at >= 0 && cycle >= trap_at) begin
      flush.valid = 1'b1;
      flush.rob = commit_ptr;
      trap_at = -1;
    end else if (flush_at == cycle && rob.size() > flush_pos) begin
      flush.valid = 1'b1;
      flush.rob = rob[flush_pos].rob;
      flush_at = -1;
    end else if (!scripted && e_armed && $urandom_range(7) == 0) begin
      flush.valid = 1'b1;
      flush.rob = commit_ptr;
    end else if (!scripted && rob.size() > 1 && $urandom_range(59) == 0) begin
      int pos;
      pos = $urandom_range(rob.size() - 1);
      // The core never kills a sent I/O load, except for its own exception
      if (pos == 0 && (e_live || (rob[0].kind == OP_IO_LOAD && rob[0].sends > 0))) pos = 1;
      flush.valid = 1'b1;
      flush.rob = rob[pos].rob;
    end

    // Head op from the LQ
    head_op = '0;
    h = head_index();
    if (h >= 0 || (stale_id >= 0 && rob.size() > 0 && rob[0].id == stale_id)) begin
      op_t o;
      o = rob[0];
      head_op.valid    = 1'b1;
      head_op.lq       = o.lq;
      head_op.rob      = o.rob;
      head_op.uop_type = (o.kind == OP_IO_LOAD) ? UOP_LOAD : UOP_AMO;
      head_op.io       = (o.kind == OP_IO_LOAD);
      head_op.vaddr    = o.vaddr;
      head_op.word     = o.paddr[43:3];
      head_op.mask     = mask_of(o.size, o.paddr[2:0]);
      head_op.size     = o.size;
      head_op.sign     = o.sign;
      head_op.fp       = o.fp;
      head_op.dest     = o.dest;
      head_op.sq       = '{wrap: 1'b0, idx: 7'($urandom)};
      if (o.kind == OP_HEAD) n_head_ops++;
    end
    stale_id = -1;

    // SB and drained
    drained = (moving.size() == 0) && (sb.size() == 0);
    io_store = '0;
    if (sb.size() > 0 && sb[0].kind == 1) begin
      io_store.valid = 1'b1;
      io_store.word  = stores[sb[0].id].paddr[43:3];
      io_store.mask  = mask_of(stores[sb[0].id].size, stores[sb[0].id].paddr[2:0]);
      io_store.data  = stores[sb[0].id].data;
    end

    // L2 answer and backpressure
    rsp = '0;
    if (l2.valid && cycle >= l2.due) begin
      rsp.valid = 1'b1;
      rsp.op    = l2.op;
      rsp.error = l2.error;
      rsp.data  = l2.data;
      if (l2.error && l2.op == IO_WRITE) n_write_errors++;
      l2.valid  = 0;
    end
    req_ready    = scripted ? 1'b1 : ($urandom_range(2) != 0);
    result_ready = scripted ? !hold_result : ($urandom_range(4) < 3);
  endtask

  task automatic step();
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    drive_inputs();
    @(posedge clk);
    check_outputs();
    bus_edge();
    expect_edge();
    core_edge();
    cycle++;
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  function automatic void reset_state();
    rob.delete();
    moving.delete();
    sb.delete();
    script.delete();
    script_error.delete();
    script_data.delete();
    l2 = '{valid: 0, op: IO_READ, id: -1, due: 0, error: 0, data: '0};
    rob_tail = '0;
    lq_tail = '0;
    stale_id = -1;
    trap_at = -1;
    flush_at = -1;
    hold_drained = 0;
    hold_result = 0;
    reset_expect();
  endfunction

  // Reset in the middle of traffic. The L2 model is reset with the block, so
  // an access in flight is never answered.
  task automatic reset_in_traffic();
    @(negedge clk);
    // A sent store that has not freed its SB entry is lost, answered or not
    if (sb.size() > 0 && sb[0].kind == 1 && sb[0].sent) n_store_lost++;
    rst_n = 1'b0;
    repeat (3) begin
      @(posedge clk);
      if (req.valid !== 1'b0 || result.valid !== 1'b0 || store_done !== 1'b0 || nonint !== 1'b0
          || drain_wait !== 1'b0) begin
        fail("output active during reset");
      end
      @(negedge clk);
    end
    reset_state();
    last_bus_id = next_id - 1;
    release_reset = 1;
    n_resets++;
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  function automatic op_t io_load(mem_size_e size, logic [2:0] offset, bit sign, bit fp);
    op_t o;
    o = random_op();
    o.kind = OP_IO_LOAD;
    o.size = size;
    o.vaddr[2:0] = offset;
    o.paddr[2:0] = offset;
    o.sign = sign;
    o.fp = fp;
    o.ready_cycle = 0;
    return o;
  endfunction

  function automatic op_t plain(kind_e kind);
    op_t o;
    o = random_op();
    o.kind = kind;
    o.size = SIZE_8;
    o.vaddr[2:0] = '0;
    o.paddr[2:0] = '0;
    o.ready_cycle = 0;
    return o;
  endfunction

  // Extension vectors worked by hand
  typedef struct {
    mem_size_e   size;
    logic [2:0]  offset;
    bit          sign;
    bit          fp;
    logic [63:0] word;
    logic [63:0] value;
  } vector_t;

  vector_t vectors [12] = '{
    '{SIZE_1, 3'd1, 1, 0, 64'h8899_aabb_ccdd_eeff, 64'hffff_ffff_ffff_ffee},
    '{SIZE_1, 3'd1, 0, 0, 64'h8899_aabb_ccdd_eeff, 64'h0000_0000_0000_00ee},
    '{SIZE_1, 3'd7, 0, 1, 64'h1899_aabb_ccdd_eeff, 64'hffff_ffff_ffff_ff18},
    '{SIZE_1, 3'd0, 1, 0, 64'h0011_2233_4455_6677, 64'h0000_0000_0000_0077},
    '{SIZE_2, 3'd2, 1, 0, 64'h8899_aabb_ccdd_eeff, 64'hffff_ffff_ffff_ccdd},
    '{SIZE_2, 3'd2, 0, 0, 64'h8899_aabb_ccdd_eeff, 64'h0000_0000_0000_ccdd},
    '{SIZE_2, 3'd0, 0, 1, 64'h0011_2233_4455_6677, 64'hffff_ffff_ffff_6677},
    '{SIZE_4, 3'd4, 1, 0, 64'h8899_aabb_ccdd_eeff, 64'hffff_ffff_8899_aabb},
    '{SIZE_4, 3'd4, 0, 0, 64'h8899_aabb_ccdd_eeff, 64'h0000_0000_8899_aabb},
    '{SIZE_4, 3'd0, 0, 1, 64'h0011_2233_4455_6677, 64'hffff_ffff_4455_6677},
    '{SIZE_4, 3'd0, 1, 0, 64'h0011_2233_7455_6677, 64'h0000_0000_7455_6677},
    '{SIZE_8, 3'd0, 1, 1, 64'h8899_aabb_ccdd_eeff, 64'h8899_aabb_ccdd_eeff}
  };

  task automatic run_script(int limit);
    int stop;
    scripted = 1;
    stop = cycle + limit;
    while ((script.size() > 0 || rob.size() > 0 || sb.size() > 0 || moving.size() > 0 || l2.valid)
           && cycle < stop) begin
      step();
    end
    if (cycle >= stop) fail("directed case did not finish");
    scripted = 0;
  endtask

  task automatic directed();
    // Extension per size, with ReadData given by the vectors
    foreach (vectors[i]) begin
      script.push_back(io_load(vectors[i].size, vectors[i].offset, vectors[i].sign, vectors[i].fp));
      script_error.push_back(0);
      script_data.push_back(vectors[i].word);
    end
    fork
      run_script(2000);
      begin
        int seen;
        seen = 0;
        while (seen < 12) begin
          @(posedge clk);
          if (result.valid && result_ready) begin
            if (result.data !== vectors[seen].value) begin
              fail($sformatf("vector %0d: result %h expected %h", seen, result.data, vectors[seen].value));
            end
            seen++;
            n_vectors++;
          end
        end
      end
    join

    // I/O store ahead of an I/O load
    script.push_back(plain(OP_IO_STORE));
    script.push_back(io_load(SIZE_4, 3'd4, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h0);
    script_error.push_back(0);
    script_data.push_back(64'h1234_5678_0000_0000);
    fork
      run_script(500);
      begin
        int done_at;
        done_at = -1;
        while (done_at < 0 || !(req.valid && req.op == IO_READ)) begin
          @(posedge clk);
          if (store_done) done_at = cycle;
          if (req.valid && req.op == IO_READ && done_at < 0) fail("I/O load sent before the WriteAck");
        end
        n_store_then_load++;
      end
    join

    // A head load killed while the SB drains is never sent
    hold_drained = 40;
    script.push_back(plain(OP_MEM_STORE));
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script.push_back(plain(OP_MEM));
    flush_at = cycle + 20;
    flush_pos = 0;
    run_script(500);
    hold_drained = 0;

    // Errors on both paths
    script.push_back(plain(OP_IO_STORE));
    script.push_back(io_load(SIZE_2, 3'd6, 1, 0));
    script_error.push_back(1);
    script_data.push_back(64'h0);
    script_error.push_back(1);
    script_data.push_back(64'hffff_0000_0000_0000);
    run_script(500);
  endtask

  // A kill in the first cycle of the window sends nothing, and the load
  // fetched again opens a window of its own
  task automatic arm_kill();
    int loads_before;
    int kills_before;
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    scripted = 1;
    while (!e_armed) step();
    loads_before = n_loads;
    kills_before = n_arm_kills;
    flush_at = cycle;
    flush_pos = 0;
    step();
    if (n_arm_kills != kills_before + 1) fail("no kill in the first cycle of the window");
    repeat (4) step();
    if (n_loads != loads_before || l2.valid) fail("I/O load killed in the first cycle of its window was sent");
    if (nonint !== 1'b0) fail("nonint still high after the load was killed in the first cycle of its window");
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h6666_7777_8888_9999);
    run_script(500);
  endtask

  // A kill after the send does not cancel the read. Its data is dropped, and
  // the load fetched again is sent once the first answer is in.
  task automatic late_kill();
    int first_id;
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h5555_aaaa_5555_aaaa);
    scripted = 1;
    while (!(l2.valid)) step();
    first_id = l2.id;
    l2.due = cycle + 10;
    flush_at = cycle + 2;
    flush_pos = 0;
    repeat (4) step();
    if (nonint !== 1'b0) fail("nonint still high after the load was killed");
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h1111_2222_3333_4444);
    run_script(500);

    // Kill in the cycle of the ReadData
    script.push_back(io_load(SIZE_2, 3'd2, 0, 1));
    script_error.push_back(0);
    script_data.push_back(64'h0000_0000_abcd_0000);
    scripted = 1;
    while (!(l2.valid)) step();
    l2.due = cycle + 5;
    flush_at = cycle + 5;
    flush_pos = 0;
    repeat (8) step();
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h2222_3333_4444_5555);
    run_script(500);

    // Kill while the result waits for the LQ
    script.push_back(io_load(SIZE_4, 3'd4, 1, 0));
    script_error.push_back(0);
    script_data.push_back(64'h8765_4321_0000_0000);
    scripted = 1;
    hold_result = 1;
    while (!result.valid) step();
    repeat (3) step();
    flush_at = cycle;
    flush_pos = 0;
    step();
    n_withdrawn++;
    repeat (2) step();
    hold_result = 0;
    script.push_back(io_load(SIZE_4, 3'd4, 1, 0));
    script_error.push_back(0);
    script_data.push_back(64'h0000_0001_0000_0000);
    run_script(500);
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int quarter;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors = 0;
    cycle = 0;
    next_id = 0;
    last_bus_id = -1;
    scripted = 0;
    rst_n = 1'b0;
    head_op = '0;
    commit_ptr = '0;
    flush = '0;
    drained = 1'b1;
    result_ready = 1'b0;
    req_ready = 1'b0;
    rsp = '0;
    io_store = '0;
    reset_state();
    repeat (4) @(posedge clk);

    // I/O load at the head in the first cycle after reset
    release_reset = 1;
    script.push_back(io_load(SIZE_8, 3'd0, 0, 0));
    script_error.push_back(0);
    script_data.push_back(64'h0123_4567_89ab_cdef);
    scripted = 1;
    core_edge();
    repeat (3) step();
    if (last_req_cycle != 2) fail("I/O load shown in the first cycle after reset not sent in the third cycle");
    run_script(200);

    directed();
    arm_kill();
    late_kill();

    quarter = CYCLES / 4;
    for (int part = 0; part < 4; part++) begin
      int stop;
      stop = cycle + quarter;
      while (cycle < stop) step();
      if (part < 3) begin
        reset_in_traffic();
        script.push_back(io_load(SIZE_4, 3'd0, 1, 0));
        scripted = 1;
        core_edge();
        repeat (3) step();
        if (last_req_cycle != cycle - 1) fail("I/O load not sent in the third cycle after reset");
        scripted = 0;
      end
    end

    // Let every committed store leave, then each one sent must have been answered
    run_script(3000);
    if (n_store_done + n_store_lost != n_stores) begin
      fail($sformatf("%0d I/O stores sent, %0d answered, %0d lost in a reset", n_stores, n_store_done,
                     n_store_lost));
    end

    $display("tb_io: %0d loads and %0d stores sent, %0d read and %0d write errors, %0d stale head ops,",
             n_loads, n_stores, n_read_errors, n_write_errors, n_stale);
    $display("  %0d kills before send, %0d trap kills, %0d late kills, %0d other head ops, %0d flushes,",
             n_kill_before_send, n_trap_kills, n_late_kills, n_head_ops, n_flushes);
    $display("  %0d kills in the first cycle of the window, %0d resets, %0d extension vectors, %0d withdrawn results",
             n_arm_kills, n_resets, n_vectors, n_withdrawn);
    if (n_loads < 200 || n_stores < 100 || n_read_errors < 5 || n_write_errors < 5 || n_stale < 10
        || n_kill_before_send < 5 || n_arm_kills < 20 || n_trap_kills < 5 || n_late_kills != 3 || n_withdrawn != 1 || n_head_ops < 50 || n_resets != 3
        || n_vectors != 12 || n_store_then_load != 1) begin
      fail("a stimulus class never occurred");
    end
    if (errors == 0) $display("TEST PASSED tb_io");
    else $display("TEST FAILED tb_io: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (CYCLES * 3 + 20000) @(posedge clk);
    $display("TEST FAILED tb_io: watchdog");
    $finish;
  end

endmodule
