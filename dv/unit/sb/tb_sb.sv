// =============================================================================
// tb_sb.sv : store buffer testbench with line and memory model
// =============================================================================

`timescale 1ns / 1ps

module tb_sb;
  import tnl_pkg::*;

  parameter int unsigned SB_ENTRIES  = 16;
  parameter int unsigned LOAD_PIPES  = 2;
  parameter int unsigned DCACHE_WAYS = 8;
  parameter int unsigned DCACHE_SETS = 64;
  parameter int unsigned CYCLES      = 20000;

  localparam int unsigned WATCHDOG  = CYCLES * 4 + 40000;
  localparam int unsigned STALL     = 3000;
  localparam int unsigned SET_W     = $clog2(DCACHE_SETS);
  localparam int unsigned SET_LINES = 2 * DCACHE_WAYS + 2;
  // Older entries of its set with which an entry behind the head may ask
  localparam int unsigned ASK_AHEAD = DCACHE_WAYS - 2;
  // A head wait well beyond an L2 round trip
  localparam int unsigned LONG_WAIT = 511;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                        clk;
  logic                                        rst_n;
  sq_commit_t                                  commit;
  logic                                        commit_ready;
  fwd_req_t    [LOAD_PIPES-1:0]                fwd_req;
  logic        [LOAD_PIPES-1:0][PPN_BITS-1:0]  fwd_ppn;
  sb_fwd_rsp_t [LOAD_PIPES-1:0]                fwd_rsp;
  own_req_t                                    own_req;
  logic                                        own_req_ready;
  own_rsp_t                                    own_rsp;
  own_drop_t                                   own_drop;
  line_event_t                                 line_event;
  dc_drain_req_t                               drain;
  logic        [DC_BANKS-1:0]                  drain_gnt;
  dc_lock_t                                    lock;
  logic                                        sfence_wait;
  logic                                        barrier_wait;
  logic                                        empty;
  sb_atomic_req_t                              atomic_req;
  logic                                        atomic_req_ready;
  sb_atomic_write_t                            atomic_write;
  sb_atomic_rsp_t                              atomic_rsp;
  dc_drain_rdata_t                             drain_rdata;
  io_store_t                                   io_store;
  logic                                        io_store_done;
  lock_wait_t                                  lock_wait;
  sb_keep_t    [SB_ENTRIES-1:0]                keep;
  logic                                        head_ready;

  tnl_sb #(
    .SB_ENTRIES (SB_ENTRIES),
    .LOAD_PIPES (LOAD_PIPES),
    .DCACHE_WAYS(DCACHE_WAYS),
    .DCACHE_SETS(DCACHE_SETS)
  ) dut (
    .clk_i           (clk),
    .rst_ni          (rst_n),
    .commit_i        (commit),
    .commit_ready_o  (commit_ready),
    .fwd_req_i       (fwd_req),
    .fwd_ppn_i       (fwd_ppn),
    .fwd_rsp_o       (fwd_rsp),
    .own_req_o       (own_req),
    .own_req_ready_i (own_req_ready),
    .own_rsp_i       (own_rsp),
    .own_drop_i      (own_drop),
    .line_event_i    (line_event),
    .drain_o         (drain),
    .drain_gnt_i     (drain_gnt),
    .lock_o          (lock),
    .keep_o          (keep),
    .head_ready_o    (head_ready),
    .atomic_req_i       (atomic_req),
    .atomic_req_ready_o (atomic_req_ready),
    .atomic_write_i     (atomic_write),
    .atomic_rsp_o       (atomic_rsp),
    .drain_rdata_i      (drain_rdata),
    .io_store_o         (io_store),
    .io_store_done_i    (io_store_done),
    .lock_wait_i        (lock_wait),
    .sfence_wait_i   (sfence_wait),
    .barrier_wait_i  (barrier_wait),
    .empty_o         (empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Line entries are kept by a unique id in allocation order. Retired entries
  // stay in the table, so a load that sampled one still finds its bytes.
  typedef struct {
    logic [37:0]  line;
    int           slot;
    bit           closed;
    bit           dropped;
    bit           owned;
    bit           asked;
    bit           again;
    bit           outstanding;
    bit           denied;
    bit           open_at_drop;
    logic [3:0]   way;
    logic [63:0]  has;
    logic [7:0]   value [64];
    logic [7:0]   written;
    bit           retired;
    bit           io;
    bit           atomic;
    int           stores [$];
  } entry_t;

  typedef struct {
    int          nbytes;
    logic [43:0] pa    [8];
    logic [7:0]  value [8];
    bit          dropped [8];
  } store_t;

  typedef struct {
    bit          valid;
    logic [43:0] word_pa;
    logic [7:0]  mask;
    int          ids  [$];
    logic [7:0]  has  [$];
  } load_t;

  typedef struct {
    int          slot;
    logic [37:0] line;
    int          due;
    bit          refuse;
  } pending_t;

  typedef struct {
    logic [37:0] line;
    int          due;
  } pulse_t;

  entry_t      ent      [$];
  store_t      st       [$];
  int          active   [$];
  int          linger_id;
  int          tail_slot;
  int          cycle;
  int          errors;
  logic [7:0]  mem      [logic [43:0]];

  // Timing state that the interface exposes
  int          refused;
  bit          started;
  bit          exp_urgent;
  dc_lock_t    exp_lock;
  load_t       s1       [LOAD_PIPES];
  load_t       s2       [LOAD_PIPES];
  pending_t    pend     [$];
  pulse_t      pulses   [$];
  int          last_progress;
  int          head_wait;

  // Set room of every slot and the load of the request register, sampled
  // before the edge, so a request is checked against the state it came from
  bit          room_seen [SB_ENTRIES];
  bit          ask_load_seen;

  // Address pools
  logic [37:0] store_lines [5];
  logic [37:0] load_lines  [8];
  logic [37:0] io_line;
  logic [37:0] set_lines   [SET_LINES];
  bit          one_set;

  // Atomic entry (the atomics unit is played by the testbench)
  typedef enum int {
    PH_READ,
    PH_READ_WAIT,
    PH_DATA_WAIT,
    PH_WRITE
  } phase_e;
  bit             atomic_active;
  int             atomic_id;
  atomic_kind_e   atomic_kind;
  bit             atomic_held;
  phase_e         phase;
  int             rdata_due;
  int             write_due;
  bit             atomic_hold;
  int             held_line_idx;
  logic [3:0]     held_way;

  // Uncached stores in commit order, and the one at the head
  io_store_t      io_expect [$];
  int             io_done_due;

  // Lock bound
  bit             waited;
  bit             yield;
  logic [37:0]    yield_line;
  int             serve_due [logic [37:0]];

  // Line of the last drained entry, still held, and the way of each held line
  bit             known;
  logic [37:0]    known_line;
  logic [3:0]     known_way;
  logic [3:0]     line_way  [logic [37:0]];

  // Outputs sampled before the edge
  logic        seen_commit_ready;
  logic        seen_atomic_ready;
  bit          atomic_take_now;
  own_req_t    seen_own_req;

  // Stimulus state
  bit          commit_hold;
  int          p_commit;
  int          p_gnt;
  int          p_event;
  int          p_error;
  int          hot_bank;
  int          p_io;
  int          p_atomic;
  int          p_lock_wait;
  int          hot_line;
  int          p_slow;

  // Counters
  int n_stores;
  int n_merges;
  int n_words;
  int n_fwd_bytes;
  int n_linger_fwd;
  int n_events;
  int n_rerequests;
  int n_lost_again;
  int n_again_requests;
  int n_errors;
  int n_drops;
  int n_multi_drops;
  int n_drops_in_flight;
  int n_urgent;
  int n_splits;
  int n_barriers;
  int n_resets;
  int n_io;
  int n_atomic [3];
  int n_atomic_errors;
  int n_held;
  int n_yields;
  int n_yield_holds;
  int n_lock_waits;
  int n_inherited;
  int n_kept;
  int n_keep_long;
  int n_long_head;
  int n_no_room;
  int n_keep_withheld;
  int n_asks_behind;
  int n_asks_at_limit;
  bit first_after_reset;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic logic [37:0] next_line(logic [37:0] line);
    if (line == store_lines[3]) return store_lines[4];
    return line + 1'b1;
  endfunction

  function automatic int set_of(logic [37:0] line);
    return int'(line[SET_W-1:0]);
  endfunction

  // Valid entries of the set ahead of this one, the lingering one and
  // uncached stores excepted
  function automatic int older_in_set(int id);
    int count;
    count = 0;
    foreach (active[i]) begin
      if (active[i] == id) break;
      if (!ent[active[i]].io && set_of(ent[active[i]].line) == set_of(ent[id].line)) count++;
    end
    return count;
  endfunction

  function automatic bit set_room(int id);
    return older_in_set(id) <= int'(ASK_AHEAD);
  endfunction

  function automatic logic [37:0] pool_line();
    return one_set ? set_lines[$urandom_range(SET_LINES - 1)] : store_lines[$urandom_range(4)];
  endfunction

  function automatic int head_id();
    return (active.size() > 0) ? active[0] : -1;
  endfunction

  // A store with bytes in two lines needs room for two entries
  function automatic bit two_lines();
    return commit.part1.valid && (commit.part1.word[40:3] != commit.part0.word[40:3]);
  endfunction

  function automatic int occupancy();
    return active.size() + ((linger_id >= 0) ? 1 : 0);
  endfunction

  function automatic logic [7:0] pending_words(int id);
    logic [7:0] need;
    for (int w = 0; w < 8; w++) need[w] = |ent[id].has[8*w+:8];
    return need & ~ent[id].written;
  endfunction

  function automatic bit head_yields(int h);
    return yield && ent[h].line == yield_line && !(ent[h].atomic && atomic_held);
  endfunction

  function automatic bit pulse_due(logic [37:0] line);
    foreach (pulses[i]) if (pulses[i].line == line) return 1;
    return 0;
  endfunction

  // No entry holds the line in M or E and it is not the last drained line
  function automatic bit refusable(logic [37:0] line);
    if (known && known_line == line) return 0;
    foreach (active[i]) if (ent[active[i]].line == line && ent[active[i]].owned) return 0;
    return 1;
  endfunction

  function automatic bit read_offer();
    int h;
    h = head_id();
    return h >= 0 && ent[h].atomic && ent[h].owned && !head_yields(h) && phase == PH_READ
        && atomic_kind != ATOMIC_WRITE;
  endfunction

  function automatic logic [7:0] expected_drain();
    int h;
    h = head_id();
    if (h < 0 || !ent[h].owned || ent[h].io || head_yields(h)) return '0;
    if (ent[h].atomic) begin
      if (read_offer()) begin
        logic [7:0] words;
        for (int w = 0; w < 8; w++) words[w] = |ent[h].has[8*w+:8];
        return words;
      end
      if (phase != PH_WRITE) return '0;
    end
    return pending_words(h);
  endfunction

  function automatic logic [63:0] memory_word(logic [37:0] line, int w);
    logic [63:0] v;
    for (int b = 0; b < 8; b++) begin
      logic [43:0] a;
      a = {line, 3'(w), 3'(b)};
      v[8*b+:8] = mem.exists(a) ? mem[a] : (a[7:0] ^ 8'h5a);
    end
    return v;
  endfunction

  function automatic int atomic_word_index(int h);
    for (int w = 0; w < 8; w++) if (|ent[h].has[8*w+:8]) return w;
    return 0;
  endfunction

  // ===========================================================================
  // Checks of the cycle's outputs
  // ===========================================================================
  task automatic check_outputs();
    int h;
    logic [7:0] want;
    h = head_id();
    want = expected_drain();

    if (commit_ready !== (!first_after_reset && !atomic_active
                          && (SB_ENTRIES - occupancy() >= (two_lines() ? 2 : 1)))) begin
      fail("commit_ready");
    end
    if (atomic_req_ready !== (!first_after_reset && occupancy() == 0 && !atomic_active && !commit.valid)) begin
      fail("atomic_req_ready");
    end
    if (drain.read !== read_offer()) fail("drain read flag");
    check_atomic_rsp();
    check_io(h);
    if (empty !== (occupancy() == 0)) fail("empty");
    if (drain.valid !== want) fail($sformatf("drain valid %02x expected %02x", drain.valid, want));
    if (drain.urgent !== (exp_urgent || atomic_active)) begin
      fail($sformatf("urgent %0b expected %0b", drain.urgent, exp_urgent || atomic_active));
    end
    if (lock.valid !== exp_lock.valid) fail($sformatf("lock %0b expected %0b", lock.valid, exp_lock.valid));
    if (exp_lock.valid && (lock.set !== exp_lock.set || lock.way !== exp_lock.way)) fail("lock line");
    if (want != 0) begin
      if (drain.set !== ent[h].line[5:0]) fail("drain set");
      if (drain.way !== ent[h].way) fail("drain way");
      for (int w = 0; w < 8; w++) begin
        if (!want[w] || read_offer()) continue;
        if (drain.mask[w] !== ent[h].has[8*w+:8]) fail($sformatf("drain mask word %0d", w));
        for (int b = 0; b < 8; b++) begin
          if (ent[h].has[8*w+b] && drain.data[w][8*b+:8] !== ent[h].value[8*w+b]) begin
            fail($sformatf("drain data word %0d byte %0d", w, b));
          end
        end
      end
    end
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (s2[p].valid) check_load(p);
    end
    check_keep(h);
    check_head_ready(h);
    check_ask();
  endtask

  // An entry that holds its line keeps its way while it has room in its set.
  // No more than DCACHE_WAYS - 1 entries of one set keep their ways or wait
  // for a line.
  // The head holds its line: a flop, so judged against the cycle before
  bit head_known;
  bit head_want_q;

  task automatic check_head_ready(int h);
    if (head_known && !first_after_reset && head_ready !== head_want_q) begin
      fail($sformatf("head ready %0b expected %0b", head_ready, head_want_q));
    end
    head_want_q = (h >= 0) && !ent[h].io && ent[h].owned;
    head_known  = 1'b1;
  endtask

  task automatic check_keep(int h);
    logic [SB_ENTRIES-1:0] want = '0;
    logic [3:0]            way  [SB_ENTRIES];
    logic [5:0]            set  [SB_ENTRIES];
    int                    users [int];
    foreach (active[i]) begin
      int id = active[i];
      if (ent[id].owned && !ent[id].io) begin
        if (set_room(id)) begin
          want[ent[id].slot] = 1'b1;
          way[ent[id].slot]  = ent[id].way;
          set[ent[id].slot]  = ent[id].line[5:0];
        end else begin
          n_keep_withheld++;
        end
      end
    end
    for (int e = 0; e < int'(SB_ENTRIES); e++) begin
      if (keep[e].valid !== want[e]) begin
        fail($sformatf("keep of slot %0d is %0b, expected %0b", e, keep[e].valid, want[e]));
      end else if (want[e] && (keep[e].set !== set[e] || keep[e].way !== way[e])) begin
        fail($sformatf("keep of slot %0d names set %0d way %0d, expected set %0d way %0d", e, keep[e].set,
                       keep[e].way, set[e], way[e]));
      end
    end
    foreach (active[i]) begin
      int id = active[i];
      int s  = set_of(ent[id].line);
      if (ent[id].io) continue;
      if (keep[ent[id].slot].valid === 1'b1 || ent[id].outstanding
          || (own_req.valid && int'(own_req.entry) == ent[id].slot)) begin
        users[s] = users.exists(s) ? users[s] + 1 : 1;
      end
    end
    foreach (users[s]) begin
      if (users[s] > int'(DCACHE_WAYS) - 1) begin
        fail($sformatf("%0d entries of set %0d keep their ways or wait for a line", users[s], s));
      end
    end
    if (want != '0) n_kept++;
    if (head_wait >= int'(LONG_WAIT)) n_long_head++;
    if (head_wait >= int'(LONG_WAIT) && (want & ~(h >= 0 ? (1 << ent[h].slot) : 0)) != '0) n_keep_long++;
  endtask

  // A request loaded at the last edge for an entry behind the head came from
  // an entry with room in its set
  task automatic check_ask();
    if (!ask_load_seen || !own_req.valid || own_req.head) return;
    if (!room_seen[own_req.entry]) begin
      fail($sformatf("slot %0d asked for its line with %0d or more older entries of its set", own_req.entry,
                     ASK_AHEAD + 1));
    end
  endtask

  // Set room of each slot in this cycle, and entries that wait for it
  task automatic sample_room();
    int h;
    h = head_id();
    foreach (room_seen[e]) room_seen[e] = 0;
    foreach (active[i]) begin
      int id = active[i];
      room_seen[ent[id].slot] = set_room(id);
      if (id != h && !ent[id].io && !ent[id].owned && !ent[id].asked && !ent[id].outstanding && ent[id].has != 0
          && !ent[id].denied && !set_room(id)) begin
        n_no_room++;
      end
    end
    ask_load_seen = !own_req.valid || own_req_ready;
  endtask

  function automatic bit atomic_error_now();
    int h;
    h = head_id();
    return atomic_active && h == atomic_id && own_rsp.valid && own_rsp.error && int'(own_rsp.entry) == ent[h].slot;
  endfunction

  function automatic bit read_back_now();
    return atomic_active && phase == PH_READ_WAIT && drain_rdata.valid;
  endfunction

  function automatic bit atomic_done_now(logic [7:0] granted);
    int h;
    h = head_id();
    if (!atomic_active || h != atomic_id) return 0;
    if (atomic_error_now()) return 1;
    if (read_back_now() && atomic_kind == ATOMIC_READ) return 1;
    return phase == PH_WRITE && ((pending_words(h) & ~granted) == 0);
  endfunction

  task automatic check_atomic_rsp();
    bit want;
    bit done;
    int h;
    h = head_id();
    done = atomic_done_now(expected_drain() & drain_gnt);
    want = read_back_now() || done;
    if (atomic_rsp.valid !== want) fail($sformatf("atomic rsp %0b expected %0b", atomic_rsp.valid, want));
    if (want) begin
      if (atomic_rsp.done !== done) fail("atomic rsp done");
      if (atomic_rsp.error !== atomic_error_now()) fail("atomic rsp error");
      if (read_back_now() && atomic_rsp.data !== drain_rdata.data) fail("atomic rsp data");
      if (!atomic_error_now() && (atomic_rsp.set !== ent[h].line[5:0] || atomic_rsp.way !== ent[h].way)) begin
        fail("atomic rsp set or way");
      end
    end
  endtask

  task automatic check_io(int h);
    bit want;
    want = h >= 0 && ent[h].io;
    if (io_store.valid !== want) fail($sformatf("io store valid %0b expected %0b", io_store.valid, want));
    if (want) begin
      if (io_expect.size() == 0) begin
        fail("io store with none committed");
      end else if (io_store.word !== io_expect[0].word || io_store.mask !== io_expect[0].mask) begin
        fail("io store word or mask");
      end else begin
        for (int b = 0; b < 8; b++) begin
          if (io_expect[0].mask[b] && io_store.data[8*b+:8] !== io_expect[0].data[8*b+:8]) fail("io store data");
        end
      end
    end
  endtask

  // Per byte the youngest entry that held it at S1, its value now
  task automatic check_load(int p);
    logic [7:0] mask;
    logic [7:0] value [8];
    mask = '0;
    for (int b = 0; b < 8; b++) begin
      int best;
      int idx;
      value[b] = 'x;
      best = -1;
      if (!s2[p].mask[b]) continue;
      idx = int'(s2[p].word_pa[5:0]) + b;
      foreach (s2[p].ids[i]) begin
        int id;
        id = s2[p].ids[i];
        if (ent[id].line == s2[p].word_pa[43:6] && s2[p].has[i][b] && id > best && !dropping_now(id)) best = id;
      end
      if (best >= 0) begin
        mask[b]  = 1'b1;
        value[b] = ent[best].value[idx];
        if (ent[best].retired) n_linger_fwd++;
      end
    end
    if (fwd_rsp[p].mask !== mask) fail($sformatf("pipe %0d fwd mask %02x expected %02x", p, fwd_rsp[p].mask, mask));
    for (int b = 0; b < 8; b++) begin
      if (mask[b]) begin
        n_fwd_bytes++;
        if (fwd_rsp[p].data[8*b+:8] !== value[b]) fail($sformatf("pipe %0d fwd byte %0d", p, b));
      end
    end
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic model_edge();
    int         h;
    logic [7:0] offered;
    logic [7:0] granted;
    bit         head_done;
    bit         accept;
    bit         read_back;
    bit         waited_d;
    bit         atomic_take;

    h = head_id();
    offered = expected_drain();
    first_after_reset = 0;
    granted = offered & drain_gnt;
    accept = commit.valid && seen_commit_ready;

    // Drain writes go to memory in allocation order
    head_done = 0;
    read_back = read_back_now();
    if (h >= 0) begin
      bit reading;
      reading = read_offer();
      if (granted != 0 && !ent[h].owned) fail("write to a line not owned");
      if (ent[h].atomic) begin
        head_done = atomic_done_now(granted);
      end else if (ent[h].io) begin
        head_done = io_store_done;
      end
      for (int w = 0; w < 8; w++) begin
        if (!granted[w] || reading) continue;
        n_words++;
        for (int b = 0; b < 8; b++) begin
          if (ent[h].has[8*w+b]) mem[{ent[h].line, 3'(w), 3'(b)}] = ent[h].value[8*w+b];
        end
      end
      if (!reading) ent[h].written |= granted;
      // A dropped entry leaves once its request has been answered
      if (!ent[h].atomic && !ent[h].io) begin
        head_done = (pending_words(h) == 0) && (offered != 0 || !request_open(h));
      end
      if (ent[h].owned) ent[h].closed = 1;
      if (ent[h].io && io_store_done) begin
        n_io++;
        void'(io_expect.pop_front());
        io_done_due = -1;
      end

      // Atomic phases
      if (ent[h].atomic && !head_done) begin
        if (reading && granted != 0) begin
          phase = PH_READ_WAIT;
          rdata_due = cycle + 1 + $urandom_range(2);
        end else if (read_back) begin
          phase = PH_DATA_WAIT;
          write_due = cycle + 1 + $urandom_range(3);
        end else if (phase == PH_DATA_WAIT && atomic_write.valid) begin
          phase = PH_WRITE;
          model_atomic_write(h, atomic_write.data);
        end
      end
      if (ent[h].atomic && head_done) begin
        if (atomic_error_now()) n_atomic_errors++;
        if (atomic_held) n_held++;
        if (!atomic_error_now()) n_atomic[atomic_kind]++;
        atomic_active = 0;
      end
    end

    // The head's wait for its own line
    if (h < 0 || ent[h].io || ent[h].owned || head_done) head_wait = 0;
    else head_wait++;

    // Snoops waiting on the head line
    waited_d = (h >= 0) && ((waited && !(line_event.valid && line_event.line == ent[h].line))
                            || (lock_wait.valid && lock_wait.line == ent[h].line));
    if (lock_wait.valid) begin
      n_lock_waits++;
      if (!serve_due.exists(lock_wait.line)) serve_due[lock_wait.line] = cycle + 1 + $urandom_range(10);
    end
    waited = waited_d && !head_done;
    if (head_done && waited_d && !(line_event.valid && line_event.line == ent[h].line)) begin
      yield = 1;
      yield_line = ent[h].line;
      n_yields++;
    end else if (line_event.valid && line_event.line == yield_line) begin
      yield = 0;
    end
    if (yield && active.size() > 1 && ent[active[1]].line == yield_line && head_done) n_yield_holds++;

    // Urgency and lock
    if (head_done) begin
      refused = 0;
    end else if ((offered & ~drain_gnt) != 0 && refused < 8) begin
      refused++;
    end
    exp_urgent = (refused == 8) || sfence_wait || barrier_wait || waited_d;
    exp_lock.valid = (granted != 0) || (started && !head_done) || (read_back && head_done);
    if (granted != 0) begin
      exp_lock.set = ent[h].line[5:0];
      exp_lock.way = ent[h].way;
    end
    started = !head_done && (started || granted != 0);

    // Ownership request accepted
    if (seen_own_req.valid && own_req_ready) begin
      int id;
      id = -1;
      foreach (active[i]) if (ent[active[i]].slot == int'(seen_own_req.entry)) id = active[i];
      if (id < 0) begin
        fail("ownership request for no entry");
      end else begin
        if (ent[id].line !== seen_own_req.line) fail("ownership request line");
        if (ent[id].io) fail("ownership request for an uncached store");
        if (ent[id].outstanding) fail("second outstanding ownership request");
        if (ent[id].owned) fail("ownership request for an entry that holds its line");
        if (ent[id].denied) fail("ownership request from a refused entry before its pulse");
        if (ent[id].dropped && !ent[id].open_at_drop) fail("ownership request from a dropped entry");
        if (seen_own_req.head && id != h) fail("head request not for the head");
        if (!seen_own_req.head && ent[id].asked) fail("second early request");
        if (!seen_own_req.head) begin
          n_asks_behind++;
          if (older_in_set(id) == int'(ASK_AHEAD)) n_asks_at_limit++;
        end
        if (ent[id].asked) n_rerequests++;
        if (!seen_own_req.head && ent[id].again) n_again_requests++;
        ent[id].asked = 1;
        ent[id].outstanding = 1;
        pend.push_back('{slot: int'(seen_own_req.entry), line: seen_own_req.line,
                         due: cycle + 1 + $urandom_range(25)
                              + ((p_slow != 0 && $urandom_range(99) < p_slow) ? 700 : 0), refuse: 0});
      end
    end

    // Committed store: merge into an open entry of its line or allocate
    if (accept) begin
      model_commit(h);
    end

    // Atomic request into the empty buffer
    atomic_take = atomic_req.valid && seen_atomic_ready;
    if (atomic_take) model_atomic(atomic_req);

    // A refused line drops every store of it in the cycle of the pulse,
    // together with a store handed over in that cycle, which committed before
    if (own_drop.valid) begin
      int hits;
      bit in_flight;
      hits = 0;
      in_flight = 0;
      n_drops++;
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (!dropping_now(id)) continue;
        if (ent[id].owned) fail("pulse for a line the buffer holds");
        hits++;
        if (request_open(id)) in_flight = 1;
        ent[id].open_at_drop = request_open(id);
        ent[id].dropped = 1;
        ent[id].closed  = 1;
        ent[id].denied  = 0;
        ent[id].has     = '0;
        foreach (ent[id].stores[k]) begin
          int sid;
          sid = ent[id].stores[k];
          for (int j = 0; j < st[sid].nbytes; j++) begin
            if (st[sid].pa[j][43:6] == ent[id].line) st[sid].dropped[j] = 1;
          end
        end
      end
      if (hits >= 2) n_multi_drops++;
      if (in_flight) n_drops_in_flight++;
    end

    // A plain entry that leaves holding its line passes it to later entries
    if (h >= 0 && head_done && ent[h].owned && !ent[h].io && !ent[h].atomic
        && !(line_event.valid && line_event.line == ent[h].line)) begin
      known = 1;
      known_line = ent[h].line;
      known_way = ent[h].way;
    end else if (line_event.valid && line_event.line == known_line) begin
      known = 0;
    end

    // Retire: the head lingers for one cycle
    linger_id = -1;
    if (head_done) begin
      linger_id = active.pop_front();
      ent[linger_id].retired = 1;
      last_progress = cycle;
    end

    // Ownership response and line event (never for the same line in one
    // cycle). A refused entry keeps its stores until the pulse of its line.
    if (own_rsp.valid) begin
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (ent[id].slot == int'(own_rsp.entry)) begin
          ent[id].outstanding = 0;
          if (own_rsp.error) begin
            ent[id].denied = !ent[id].dropped && !ent[id].atomic && ent[id].has != 0;
          end else begin
            ent[id].owned = 1;
            ent[id].way   = own_rsp.way;
          end
        end
      end
    end
    // A line lost after its grant may be asked for early once more
    if (line_event.valid) begin
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (ent[id].line == line_event.line) begin
          if (ent[id].owned && !ent[id].again) begin
            ent[id].asked = 0;
            ent[id].again = 1;
            n_lost_again++;
          end
          ent[id].owned = 0;
        end
      end
    end

  endtask

  // The head that may drain in this cycle takes no merge
  function automatic bit is_open(int id, int head);
    return !ent[id].closed && !ent[id].dropped && !(id == head && ent[id].owned);
  endfunction

  // A request loaded or taken and not yet answered
  function automatic bit request_open(int id);
    return ent[id].outstanding || (seen_own_req.valid && int'(seen_own_req.entry) == ent[id].slot);
  endfunction

  // Held by the buffer and of the line pulsed in this cycle
  function automatic bit dropping_now(int id);
    return own_drop.valid && !ent[id].retired && !ent[id].io && !ent[id].atomic && ent[id].line == own_drop.line;
  endfunction

  task automatic place(int sid, logic [37:0] line, logic [63:0] bytes, logic [7:0] value [64], bit barrier,
                       int head);
    int target;
    target = -1;
    if (!barrier) begin
      foreach (active[i]) begin
        if (ent[active[i]].line == line && is_open(active[i], head)) target = active[i];
      end
    end
    if (target < 0) begin
      entry_t e;
      e.line = line;
      e.slot = tail_slot;
      e.closed = 0;
      e.dropped = 0;
      e.owned = known && known_line == line;
      e.asked = 0;
      e.again = 0;
      e.outstanding = 0;
      e.denied = 0;
      e.open_at_drop = 0;
      e.way = e.owned ? known_way : '0;
      foreach (active[i]) begin
        int id;
        id = active[i];
        if (!ent[id].io && !ent[id].atomic && ent[id].owned && ent[id].line == line) begin
          e.owned = 1;
          e.way = ent[id].way;
        end
      end
      if (line_event.valid && line_event.line == line) e.owned = 0;
      if (e.owned) n_inherited++;
      e.has = '0;
      e.written = '0;
      e.retired = 0;
      e.io = 0;
      e.atomic = 0;
      for (int b = 0; b < 64; b++) e.value[b] = 'x;
      ent.push_back(e);
      target = ent.size() - 1;
      active.push_back(target);
      tail_slot = (tail_slot + 1) % SB_ENTRIES;
    end else begin
      n_merges++;
    end
    ent[target].stores.push_back(sid);
    for (int b = 0; b < 64; b++) begin
      if (bytes[b]) begin
        ent[target].has[b]   = 1'b1;
        ent[target].value[b] = value[b];
      end
    end
  endtask

  task automatic model_commit(int head);
    int          sid;
    logic [37:0] line0;
    logic [37:0] line1;
    logic [63:0] bytes0;
    logic [63:0] bytes1;
    logic [7:0]  value0 [64];
    logic [7:0]  value1 [64];

    sid = st.size() - 1;
    n_stores++;
    if (commit.attr == PMA_IO) begin
      entry_t e;
      foreach (active[i]) ent[active[i]].closed = 1;
      e.line = commit.part0.word[40:3];
      e.slot = tail_slot;
      e.closed = 1;
      e.dropped = 0;
      e.owned = 0;
      e.asked = 0;
      e.again = 0;
      e.outstanding = 0;
      e.denied = 0;
      e.open_at_drop = 0;
      e.way = '0;
      e.has = 64'(commit.part0.mask) << (8 * commit.part0.word[2:0]);
      e.written = '0;
      e.retired = 0;
      e.io = 1;
      e.atomic = 0;
      for (int b = 0; b < 64; b++) e.value[b] = 'x;
      ent.push_back(e);
      active.push_back(ent.size() - 1);
      tail_slot = (tail_slot + 1) % SB_ENTRIES;
      io_expect.push_back('{valid: 1'b1, word: commit.part0.word, mask: commit.part0.mask, data: commit.data0});
      return;
    end
    if (commit.barrier) begin
      n_barriers++;
      foreach (active[i]) ent[active[i]].closed = 1;
    end
    line0 = commit.part0.word[40:3];
    line1 = commit.part1.word[40:3];
    bytes0 = '0;
    bytes1 = '0;
    for (int k = 0; k < st[sid].nbytes; k++) begin
      logic [43:0] pa;
      pa = st[sid].pa[k];
      if (pa[43:6] == line0) begin
        bytes0[pa[5:0]] = 1'b1;
        value0[pa[5:0]] = st[sid].value[k];
      end else begin
        bytes1[pa[5:0]] = 1'b1;
        value1[pa[5:0]] = st[sid].value[k];
      end
    end
    if (bytes1 != 0 && line1 == line0) fail("model: parts in one line counted twice");
    place(sid, line0, bytes0, value0, commit.barrier, head);
    if (bytes1 != 0) begin
      n_splits++;
      place(sid, line1, bytes1, value1, 1'b0, head);
    end
  endtask

  // Atomic entry taken into the empty buffer
  task automatic model_atomic(sb_atomic_req_t req);
    entry_t e;
    int     w;
    w = int'(req.word[2:0]);
    e.line = req.word[40:3];
    e.slot = tail_slot;
    e.closed = 1;
    e.dropped = 0;
    e.owned = req.held;
    e.asked = 0;
    e.again = 0;
    e.outstanding = 0;
    e.denied = 0;
    e.open_at_drop = 0;
    e.way = req.held ? req.way : '0;
    e.has = 64'(req.mask) << (8 * w);
    e.written = '0;
    e.retired = 0;
    e.io = 0;
    e.atomic = 1;
    for (int b = 0; b < 64; b++) e.value[b] = 'x;
    ent.push_back(e);
    active.push_back(ent.size() - 1);
    tail_slot = (tail_slot + 1) % SB_ENTRIES;
    atomic_active = 1;
    atomic_id = ent.size() - 1;
    atomic_kind = req.kind;
    atomic_held = req.held;
    phase = (req.kind == ATOMIC_WRITE) ? PH_WRITE : PH_READ;
    if (req.kind == ATOMIC_WRITE) model_atomic_write(atomic_id, req.data);
  endtask

  // The word an atomic writes, kept as a store so the memory check covers it
  task automatic model_atomic_write(int id, logic [63:0] data);
    store_t s;
    int     w;
    w = atomic_word_index(id);
    s.nbytes = 0;
    for (int k = 0; k < 8; k++) begin
      s.pa[k] = '0;
      s.value[k] = '0;
      s.dropped[k] = 0;
    end
    for (int b = 0; b < 8; b++) begin
      if (!ent[id].has[8*w+b]) continue;
      s.pa[s.nbytes]    = {ent[id].line, 3'(w), 3'(b)};
      s.value[s.nbytes] = data[8*b+:8];
      s.nbytes++;
      ent[id].value[8*w+b] = data[8*b+:8];
    end
    st.push_back(s);
    ent[id].stores.push_back(st.size() - 1);
  endtask

  // ===========================================================================
  // Stimulus
  // ===========================================================================
  task automatic new_store();
    store_t      s;
    logic [37:0] line;
    int          first;
    int          size;
    int          sizes [4] = '{1, 2, 4, 8};
    logic [40:0] word0;

    line  = (hot_line >= 0) ? store_lines[hot_line] : pool_line();
    first = $urandom_range(63);
    size  = sizes[$urandom_range(3)];
    s.nbytes = size;
    for (int k = 0; k < 8; k++) begin
      s.pa[k] = '0;
      s.value[k] = '0;
      s.dropped[k] = 0;
    end
    for (int k = 0; k < size; k++) begin
      int at;
      at = first + k;
      s.pa[k]    = (at >= 64) ? {next_line(line), 6'(at - 64)} : {line, 6'(at)};
      s.value[k] = 8'($urandom);
    end
    st.push_back(s);

    commit = '0;
    commit.valid   = 1'b1;
    commit.attr    = PMA_MEM;
    commit.barrier = ($urandom_range(11) == 0);
    commit.data0   = {$urandom, $urandom};
    commit.data1   = {$urandom, $urandom};
    word0 = s.pa[0][43:3];
    commit.part0.valid = 1'b1;
    commit.part0.word  = word0;
    for (int k = 0; k < size; k++) begin
      if (s.pa[k][43:3] == word0) begin
        commit.part0.mask[s.pa[k][2:0]] = 1'b1;
        commit.data0[8*s.pa[k][2:0]+:8] = s.value[k];
      end else begin
        commit.part1.valid = 1'b1;
        commit.part1.word  = s.pa[k][43:3];
        commit.part1.mask[s.pa[k][2:0]] = 1'b1;
        commit.data1[8*s.pa[k][2:0]+:8] = s.value[k];
      end
    end
  endtask

  task automatic new_io_store();
    store_t s;
    int     size;
    int     sizes [4] = '{1, 2, 4, 8};
    logic [2:0] at;
    size = sizes[$urandom_range(3)];
    at = 3'($urandom_range(7)) & ~3'(size - 1);
    s.nbytes = 0;
    for (int k = 0; k < 8; k++) begin
      s.pa[k] = '0;
      s.value[k] = '0;
      s.dropped[k] = 0;
    end
    st.push_back(s);
    commit = '0;
    commit.valid = 1'b1;
    commit.attr  = PMA_IO;
    commit.data0 = {$urandom, $urandom};
    commit.data1 = {$urandom, $urandom};
    commit.part0.valid = 1'b1;
    commit.part0.word  = {io_line, 3'($urandom_range(7))};
    commit.part0.mask  = 8'((1 << size) - 1) << at;
  endtask

  function automatic logic [7:0] random_mask();
    int first;
    int last;
    first = $urandom_range(7);
    last  = $urandom_range(7);
    if (last < first) begin
      int t;
      t = first;
      first = last;
      last = t;
    end
    return 8'(((1 << (last + 1)) - 1) & ~((1 << first) - 1));
  endfunction

  task automatic drive_cycle(bit traffic);
    int h;
    h = head_id();

    // Committed stores, held until taken, none around an atomic
    if (!commit_hold) begin
      commit = '0;
      if (traffic && !atomic_active && !atomic_req.valid && (cycle % 400 >= 200) && $urandom_range(99) < p_commit) begin
        if ($urandom_range(99) < p_io) new_io_store();
        else new_store();
        commit_hold = 1;
      end
    end

    // Atomic requests into an empty buffer
    if (!atomic_req.valid && traffic && !atomic_active && !commit_hold && occupancy() == 0
        && $urandom_range(99) < p_atomic) begin
      int pick;
      int w;
      pick = $urandom_range(99);
      w = $urandom_range(7);
      atomic_req = '0;
      atomic_req.valid = 1'b1;
      atomic_req.word  = {store_lines[$urandom_range(4)], 3'(w)};
      atomic_req.mask  = ($urandom_range(2) == 0) ? 8'hff : (($urandom_range(1) != 0) ? 8'hf0 : 8'h0f);
      atomic_req.data  = {$urandom, $urandom};
      atomic_req.way   = 4'($urandom);
      if (pick < 40) begin
        atomic_req.kind = ATOMIC_RMW;
      end else if (pick < 65) begin
        atomic_req.kind = ATOMIC_READ;
      end else if (pick < 85) begin
        atomic_req.kind = ATOMIC_WRITE;
        atomic_req.held = 1'b1;
      end else begin
        atomic_req.kind = ATOMIC_READ;
        atomic_req.held = 1'b1;
      end
    end

    // Word returned by a read, new word of an AMO, uncached store done
    drain_rdata = '0;
    if (atomic_active && phase == PH_READ_WAIT && cycle >= rdata_due) begin
      drain_rdata.valid = 1'b1;
      drain_rdata.data  = memory_word(ent[atomic_id].line, atomic_word_index(atomic_id));
    end
    atomic_write = '0;
    if (atomic_active && phase == PH_DATA_WAIT && cycle >= write_due) begin
      atomic_write.valid = 1'b1;
      atomic_write.data  = {$urandom, $urandom};
    end
    io_store_done = 1'b0;
    if (h >= 0 && ent[h].io) begin
      if (io_done_due < 0) io_done_due = cycle + 1 + $urandom_range(8);
      io_store_done = (cycle >= io_done_due);
    end

    // Snoops that find a line locked
    lock_wait = '0;
    if (h >= 0 && !ent[h].io && $urandom_range(99) < p_lock_wait) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = ent[h].line;
    end else if ($urandom_range(99) < 2) begin
      lock_wait.valid = 1'b1;
      lock_wait.line  = store_lines[$urandom_range(4)];
    end

    // Drain grants: a busy bank refuses unless the drain is urgent
    for (int w = 0; w < 8; w++) begin
      drain_gnt[w] = ($urandom_range(99) < p_gnt);
      if (w == hot_bank && !drain.urgent) drain_gnt[w] = 1'b0;
    end

    // Ownership answers after their delay, oldest first. Requests of one line
    // in flight together share an MSHR, so a refusal answers all of them, and
    // the line is not granted before the refusal's pulse. A line that the
    // buffer holds is never refused. The pulse comes with the first answer,
    // up to two cycles after it or up to two cycles before it.
    own_rsp = '0;
    if (pend.size() > 0 && pend[0].due <= cycle) begin
      bit refuse;
      bit fresh_refusal;
      int order;
      refuse = pend[0].refuse || pulse_due(pend[0].line);
      fresh_refusal = 0;
      if (!refuse && refusable(pend[0].line)) begin
        fresh_refusal = ($urandom_range(999) < p_error)
                     || (atomic_active && pend[0].slot == ent[atomic_id].slot && $urandom_range(99) < 8);
      end
      order = $urandom_range(3);
      if (fresh_refusal) begin
        for (int k = 1; k < pend.size(); k++) if (pend[k].line == pend[0].line) pend[k].refuse = 1;
        pulses.push_back('{line: pend[0].line, due: (order == 3) ? cycle : cycle + order});
        refuse = 1;
      end
      if (fresh_refusal && order == 3) begin
        pend[0].refuse = 1;
        pend[0].due    = cycle + 1 + $urandom_range(1);
      end else begin
        own_rsp.valid = 1'b1;
        own_rsp.entry = SB_IDX_BITS'(pend[0].slot);
        own_rsp.line  = pend[0].line;
        own_rsp.error = refuse;
        own_rsp.owned = !own_rsp.error;
        if (!line_way.exists(pend[0].line)) line_way[pend[0].line] = 4'($urandom_range(DCACHE_WAYS - 1));
        own_rsp.way   = line_way[pend[0].line];
        if (own_rsp.error) n_errors++;
        void'(pend.pop_front());
      end
    end

    // Pulses of refused grants, one per cycle
    own_drop = '0;
    if (pulses.size() > 0 && pulses[0].due <= cycle) begin
      own_drop.valid = 1'b1;
      own_drop.line  = pulses[0].line;
      void'(pulses.pop_front());
    end
    own_req_ready = ($urandom_range(3) != 0);

    // Line events, never while the head line is being written
    line_event = '0;
    if ($urandom_range(999) < p_event) begin
      logic [37:0] line;
      bit          writing;
      line = pool_line();
      writing = (h >= 0) && (ent[h].line == line) && (started || (drain.valid & drain_gnt) != 0);
      if (atomic_active && atomic_held && ent[atomic_id].line == line) writing = 1;
      if (atomic_req.valid && atomic_req.held && atomic_req.word[40:3] == line) writing = 1;
      if (!writing && !(own_rsp.valid && own_rsp.line == line)) begin
        line_event.valid = 1'b1;
        line_event.kind  = ($urandom_range(1) != 0) ? LINE_EVENT_INVAL : LINE_EVENT_DOWNGRADE;
        line_event.line  = line;
        line_way.delete(line);
        n_events++;
      end
    end

    // A snoop that waited is served once the line is free
    if (!line_event.valid) begin
      foreach (serve_due[line]) begin
        bit writing;
        writing = (h >= 0) && (ent[h].line == line) && (started || (drain.valid & drain_gnt) != 0);
        if (atomic_active && atomic_held && ent[atomic_id].line == line) writing = 1;
        if (atomic_req.valid && atomic_req.held && atomic_req.word[40:3] == line) writing = 1;
        if (cycle >= serve_due[line] && !writing && !(own_rsp.valid && own_rsp.line == line)) begin
          line_event.valid = 1'b1;
          line_event.kind  = LINE_EVENT_INVAL;
          line_event.line  = line;
          line_way.delete(line);
          serve_due.delete(line);
          n_events++;
          break;
        end
      end
    end

    sfence_wait  = ($urandom_range(199) == 0);
    barrier_wait = ($urandom_range(199) == 0);

    // Loads
    for (int p = 0; p < LOAD_PIPES; p++) begin
      fwd_req[p] = '0;
      if ($urandom_range(99) < 80) begin
        logic [37:0] line;
        logic [2:0]  word;
        line = load_lines[$urandom_range(7)];
        word = 3'($urandom);
        fwd_req[p].valid    = 1'b1;
        fwd_req[p].sq       = sq_tag_t'(8'($urandom));
        fwd_req[p].word_off = {line[5:0], word};
        fwd_req[p].mask     = random_mask();
        s1[p].word_pa       = {line, word, 3'b000};
        s1[p].mask          = fwd_req[p].mask;
      end
    end
  endtask

  bit trace;

  task automatic tick();
    #2;
    if (trace) begin
      int h;
      h = head_id();
      $display("%0d: line %h bar %0b attr %0d dutcount %0d closed %b valid %b occ %0d head %0d atomic %0b ph %0d io %0b owned %0b drain %02x read %0b gnt %02x rdata %0b wr %0b rsp %0b/%0b commit %0b/%0b areq %0b/%0b own %0b/%0b lock %0b",
               cycle, commit.part0.word[40:3], commit.barrier, commit.attr, dut.count_q, dut.closed_q, dut.valid_q, occupancy(), h, atomic_active, phase, (h >= 0) ? ent[h].io : 0, (h >= 0) ? ent[h].owned : 0,
               drain.valid, drain.read, drain_gnt, drain_rdata.valid, atomic_write.valid, atomic_rsp.valid,
               atomic_rsp.done, commit.valid, commit_ready, atomic_req.valid, atomic_req_ready, own_rsp.valid,
               own_rsp.error, lock.valid);
    end
    check_outputs();
    sample_room();
    seen_commit_ready = commit_ready;
    seen_atomic_ready = atomic_req_ready;
    seen_own_req      = own_req;
    if (drain.urgent && drain.valid != 0) n_urgent++;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s1[p].valid = fwd_req[p].valid;
      s1[p].ids   = {};
      s1[p].has   = {};
      if (fwd_req[p].valid) begin
        foreach (active[i]) begin
          if (!ent[active[i]].io && !ent[active[i]].atomic && !dropping_now(active[i])) s1[p].ids.push_back(active[i]);
        end
        if (linger_id >= 0 && !ent[linger_id].io && !ent[linger_id].atomic) s1[p].ids.push_back(linger_id);
        foreach (s1[p].ids[i]) s1[p].has.push_back(ent[s1[p].ids[i]].has[8*s1[p].word_pa[5:3]+:8]);
      end
    end
    @(posedge clk);
    #1;
    cycle++;
    if (commit.valid && seen_commit_ready) commit_hold = 0;
    if (atomic_req.valid && seen_atomic_ready) atomic_take_now = 1;
    model_edge();
    if (atomic_take_now) atomic_req = '0;
    atomic_take_now = 0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s2[p] = s1[p];
      fwd_ppn[p] = s2[p].word_pa[43:12];
    end
    if (cycle - last_progress > STALL && active.size() > 0) begin
      fail("drain made no progress");
      last_progress = cycle;
    end
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Called one time unit after an edge. Bytes of words not yet written are
  // lost with the buffer, and so is a store still waiting to be taken.
  task automatic mid_reset();
    rst_n = 1'b0;
    #1;
    if (commit_ready !== 1'b0 || own_req.valid !== 1'b0 || drain.valid !== '0 || lock.valid !== 1'b0
        || atomic_req_ready !== 1'b0 || atomic_rsp.valid !== 1'b0 || io_store.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    foreach (active[i]) begin
      int id;
      id = active[i];
      foreach (ent[id].stores[k]) begin
        int sid;
        sid = ent[id].stores[k];
        for (int j = 0; j < st[sid].nbytes; j++) begin
          if (st[sid].pa[j][43:6] == ent[id].line && !ent[id].written[st[sid].pa[j][5:3]]) begin
            st[sid].dropped[j] = 1;
          end
        end
      end
      ent[id].retired = 1;
    end
    if (commit_hold) begin
      for (int j = 0; j < 8; j++) st[st.size() - 1].dropped[j] = 1;
      commit_hold = 0;
    end
    active = {};
    linger_id = -1;
    tail_slot = 0;
    pend = {};
    pulses = {};
    atomic_active = 0;
    atomic_req = '0;
    atomic_write = '0;
    drain_rdata = '0;
    io_store_done = 1'b0;
    io_done_due = -1;
    io_expect = {};
    lock_wait = '0;
    waited = 0;
    yield = 0;
    known = 0;
    serve_due.delete();
    refused = 0;
    started = 0;
    exp_urgent = 0;
    exp_lock = '0;
    head_wait = 0;
    ask_load_seen = 0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s1[p].valid = 0;
      s2[p].valid = 0;
    end
    commit = '0;
    fwd_req = '0;
    own_rsp = '0;
    own_drop = '0;
    line_event = '0;
    drain_gnt = '0;
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle += 2;
    last_progress = cycle;
    first_after_reset = 1;
    n_resets++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    logic [31:0] ppn_a;
    logic [31:0] ppn_b;
    logic [31:0] ppn_c;

    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    trace = $test$plusargs("trace");

    ppn_a = $urandom;
    ppn_b = $urandom;
    ppn_c = $urandom;
    store_lines = '{{ppn_a, 6'd5}, {ppn_a, 6'd6}, {ppn_b, 6'd5}, {ppn_b, 6'd63}, {ppn_c, 6'd0}};
    load_lines  = '{{ppn_a, 6'd5}, {ppn_a, 6'd6}, {ppn_a, 6'd7}, {ppn_b, 6'd5},
                    {ppn_b, 6'd6}, {ppn_b, 6'd63}, {ppn_c, 6'd0}, {ppn_c, 6'd1}};

    linger_id = -1;
    tail_slot = 0;
    io_line = {$urandom, 6'd9};
    foreach (set_lines[i]) set_lines[i] = {$urandom, 6'd12};
    one_set = 0;
    atomic_active = 0;
    atomic_take_now = 0;
    io_done_due = -1;
    waited = 0;
    yield = 0;
    known = 0;
    hot_line = -1;
    p_io = 8;
    p_atomic = 25;
    p_lock_wait = 4;
    cycle = 0;
    errors = 0;
    refused = 0;
    started = 0;
    exp_urgent = 0;
    exp_lock = '0;
    head_wait = 0;
    ask_load_seen = 0;
    last_progress = 0;
    commit_hold = 0;
    first_after_reset = 0;
    hot_bank = -1;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s1[p].valid = 0;
      s2[p].valid = 0;
    end

    commit = '0;
    fwd_req = '0;
    fwd_ppn = '0;
    own_req_ready = 1'b0;
    own_rsp = '0;
    own_drop = '0;
    line_event = '0;
    drain_gnt = '0;
    sfence_wait = 1'b0;
    barrier_wait = 1'b0;
    atomic_req = '0;
    atomic_write = '0;
    drain_rdata = '0;
    io_store_done = 1'b0;
    lock_wait = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    for (int phase = 0; phase < 4; phase++) begin
      p_commit = (phase == 1) ? 95 : 60;
      p_gnt    = (phase == 2) ? 25 : 70;
      p_event  = (phase == 3) ? 60 : 15;
      p_error  = 15;
      hot_bank = (phase == 2) ? 3 : -1;
      if (phase >= 2) mid_reset();
      for (int i = 0; i < CYCLES / 4; i++) begin
        drive_cycle(1'b1);
        tick();
      end
    end

    // One line stored to in almost every cycle with every word granted, so
    // later entries take ownership from older ones, and snoops of that line
    // wait on the lock of one entry while the next one is ready
    begin
      int holds_before;
      int inherited_before;
      holds_before     = n_yield_holds;
      inherited_before = n_inherited;
      hot_line    = 0;
      p_commit    = 95;
      p_gnt       = 100;
      p_event     = 5;
      p_io        = 0;
      p_atomic    = 0;
      p_lock_wait = 15;
      for (int i = 0; i < CYCLES / 4; i++) begin
        drive_cycle(1'b1);
        tick();
      end
      $display("one line: %0d entries took ownership at allocation, %0d held back after a snoop waited",
               n_inherited - inherited_before, n_yield_holds - holds_before);
      if (n_inherited == inherited_before || n_yield_holds == holds_before) begin
        fail("one-line phase: no entry took ownership at allocation or none was held back");
      end
      hot_line    = -1;
      p_io        = 8;
      p_atomic    = 25;
      p_lock_wait = 4;
    end

    // Grants now and then held back far beyond an L2 round trip, so that a
    // head whose line was taken waits long while younger entries hold theirs,
    // which must still keep their ways. Below 8 entries this is too rare to
    // require.
    begin
      int long_before;
      int waits_before;
      long_before  = n_keep_long;
      waits_before = n_long_head;
      p_commit = 60;
      p_gnt    = 70;
      p_event  = 25;
      p_slow   = 3;
      p_atomic = 0;
      for (int i = 0; i < CYCLES / 4; i++) begin
        drive_cycle(1'b1);
        tick();
      end
      p_slow   = 0;
      p_atomic = 25;
      $display("slow grants: %0d cycles with a head that waited %0d cycles, %0d of them with a younger entry keeping its way",
               n_long_head - waits_before, LONG_WAIT, n_keep_long - long_before);
      if (SB_ENTRIES >= 8 && n_keep_long == long_before) begin
        fail("slow-grant phase: no younger entry kept its way while the head waited long");
      end
    end

    // Stores to many lines of one set, so that entries wait for room in the
    // set before they ask, and entries that took their line at allocation
    // keep no way until they have room
    begin
      int no_room_before;
      int withheld_before;
      int behind_before;
      int at_limit_before;
      no_room_before  = n_no_room;
      withheld_before = n_keep_withheld;
      behind_before   = n_asks_behind;
      at_limit_before = n_asks_at_limit;
      one_set  = 1;
      p_commit = 90;
      p_gnt    = 50;
      p_event  = 20;
      p_atomic = 0;
      p_io     = 3;
      for (int i = 0; i < CYCLES / 4; i++) begin
        drive_cycle(1'b1);
        tick();
      end
      one_set  = 0;
      p_atomic = 25;
      p_io     = 8;
      $display("one set: %0d entry cycles waiting for room, %0d entry cycles holding a line without a keep",
               n_no_room - no_room_before, n_keep_withheld - withheld_before);
      $display("one set: %0d requests behind the head, %0d of them with %0d older entries of the set",
               n_asks_behind - behind_before, n_asks_at_limit - at_limit_before, ASK_AHEAD);
      if (SB_ENTRIES >= DCACHE_WAYS
          && (n_no_room == no_room_before || n_asks_at_limit == at_limit_before)) begin
        fail("one-set phase: the ask limit of a set was never reached");
      end
    end

    // Drain what is left
    hot_bank = -1;
    p_gnt = 70;
    p_event = 5;
    p_atomic = 0;
    p_lock_wait = 0;
    for (int i = 0; i < 4000 && (occupancy() > 0 || commit_hold || atomic_req.valid || serve_due.num() > 0); i++) begin
      drive_cycle(1'b0);
      tick();
    end
    if (occupancy() > 0 || !empty) fail("store buffer did not drain");
    if (io_expect.size() != 0) fail("uncached stores left undone");

    // Every byte holds the youngest store to it that was not dropped
    begin
      logic [7:0] want [logic [43:0]];
      foreach (st[i]) begin
        for (int k = 0; k < st[i].nbytes; k++) begin
          if (!st[i].dropped[k]) want[st[i].pa[k]] = st[i].value[k];
        end
      end
      foreach (want[a]) begin
        if (!mem.exists(a)) fail($sformatf("byte %011x never written", a));
        else if (mem[a] !== want[a]) fail($sformatf("byte %011x holds %02x expected %02x", a, mem[a], want[a]));
      end
      if (mem.num() != want.num()) fail("memory has bytes no store wrote");
    end

    $display("sb %0d pipes %0d: stores %0d merges %0d splits %0d barriers %0d words %0d",
             SB_ENTRIES, LOAD_PIPES, n_stores, n_merges, n_splits, n_barriers, n_words);
    $display("fwd bytes %0d lingering %0d events %0d re-requests %0d errors %0d urgent %0d resets %0d",
             n_fwd_bytes, n_linger_fwd, n_events, n_rerequests, n_errors, n_urgent, n_resets);
    $display("lines lost after the grant %0d, asked again early %0d, pulses %0d, of which %0d dropped two entries or more and %0d an entry with its request in flight",
             n_lost_again, n_again_requests, n_drops, n_multi_drops, n_drops_in_flight);
    $display("io %0d, atomics rmw %0d read %0d write %0d held %0d refused %0d, lock waits %0d yields %0d held back %0d",
             n_io, n_atomic[ATOMIC_RMW], n_atomic[ATOMIC_READ], n_atomic[ATOMIC_WRITE], n_held, n_atomic_errors,
             n_lock_waits, n_yields, n_yield_holds);
    if (n_io == 0 || n_atomic[ATOMIC_RMW] == 0 || n_atomic[ATOMIC_READ] == 0 || n_atomic[ATOMIC_WRITE] == 0
        || n_held == 0 || n_atomic_errors == 0 || n_yields == 0 || n_yield_holds == 0) begin
      fail("an atomic, uncached or lock-bound case never occurred");
    end
    if (n_drops == 0 || n_multi_drops == 0 || n_drops_in_flight == 0) begin
      fail("no pulse dropped two entries at once or an entry with its request in flight");
    end
    $display("cycles with a kept way %0d, entry cycles waiting for room %0d, holding a line without a keep %0d",
             n_kept, n_no_room, n_keep_withheld);
    $display("requests behind the head %0d, of which %0d with %0d older entries of the set", n_asks_behind,
             n_asks_at_limit, ASK_AHEAD);
    if (n_kept == 0) fail("no entry ever kept its way");
    if (n_merges == 0 || n_splits == 0 || n_events == 0 || n_rerequests == 0 || n_again_requests == 0 || n_errors == 0
        || n_urgent == 0 || n_linger_fwd == 0 || n_fwd_bytes == 0 || n_inherited == 0) begin
      fail("a stimulus class never occurred");
    end
    if (errors == 0) $display("TEST PASSED tb_sb");
    else $display("TEST FAILED tb_sb: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED tb_sb: watchdog");
    $finish;
  end

endmodule
