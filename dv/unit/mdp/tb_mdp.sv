// =============================================================================
// tb_mdp.sv : store-set predictor testbench with table model
// =============================================================================

`timescale 1ns / 1ps

module tb_mdp;
  import tnl_pkg::*;

  parameter int unsigned LQ_ENTRIES     = 64;
  parameter int unsigned SQ_ENTRIES     = 48;
  parameter int unsigned CLEAR_INTERVAL = 4000;
  parameter int unsigned TRAIN_DEPTH    = 16;
  parameter int unsigned CYCLES         = 30000;

  localparam int unsigned ROB_SIZE = 256;
  localparam int unsigned SLOTS = DISPATCH_WIDTH;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                  clk;
  logic                                  rst_n;
  logic             [SLOTS-1:0]          dispatch_valid;
  dispatch_uop_t    [SLOTS-1:0]          dispatch_uop;
  lq_tag_t          [SLOTS-1:0]          dispatch_lq;
  sq_tag_t          [SLOTS-1:0]          dispatch_sq;
  flush_t                                flush;
  sta_search_done_t                      sta_done;
  mdp_train_t                            train;
  mdp_train_t                            cancel;
  mdp_pred_t        [SLOTS-1:0]          pred;

  tnl_mdp #(
    .LQ_ENTRIES     (LQ_ENTRIES),
    .SQ_ENTRIES     (SQ_ENTRIES),
    .CLEAR_INTERVAL (CLEAR_INTERVAL),
    .TRAIN_DEPTH    (TRAIN_DEPTH)
  ) dut (
    .clk_i            (clk),
    .rst_ni           (rst_n),
    .dispatch_valid_i (dispatch_valid),
    .dispatch_uop_i   (dispatch_uop),
    .dispatch_lq_i    (dispatch_lq),
    .dispatch_sq_i    (dispatch_sq),
    .flush_i          (flush),
    .sta_done_i       (sta_done),
    .mdp_train_i      (train),
    .mdp_cancel_i     (cancel),
    .mdp_pred_o       (pred)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Ops in flight
  // ===========================================================================
  typedef struct {
    uop_type_e   uop;
    logic [63:0] pc;
    bit          takes_lq;
    bit          takes_sq;
    lq_tag_t     lq;
    sq_tag_t     sq;
    rob_tag_t    rob;
    bit          killed;
    bit          committed;
    bit          sta;
    int          sta_cycle;
    int          cycle;
  } op_t;

  op_t       ops    [int];
  int        live   [$];
  int        next_seq;
  lq_tag_t   lq_tail;
  sq_tag_t   sq_tail;
  rob_tag_t  rob_tail;
  int        lq_used;
  int        sq_used;
  int        cycle;
  int        errors;
  int        recovery;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // The SSIT is one table here, because the four replicas always hold the
  // same rows. RAM contents and valid bits are kept apart, as in the design,
  // because a training writes the second row one cycle after the valid bits.
  typedef struct {
    bit       lookup;
    bit       is_load;
    bit       is_store;
    bit       known;
    int       id;
    lq_tag_t  lq;
    sq_tag_t  sq;
    rob_tag_t rob;
    int       seq;
  } stage_t;

  typedef struct {
    bit       valid;
    lq_tag_t  lq;
    sq_tag_t  sq;
    rob_tag_t rob;
  } exp_pred_t;

  typedef struct {
    bit       valid;
    sq_tag_t  sq;
    rob_tag_t rob;
  } lfst_t;

  typedef struct {
    int lh;
    int sh;
  } train_t;

  bit        m_valid  [1024];
  int        m_id     [1024];
  lfst_t     m_lfst   [64];
  train_t    m_queue  [$];
  bit        m_intake_valid;
  bit        m_intake_cancel;
  train_t    m_intake;
  bit        m_held_valid;
  train_t    m_held;
  int        m_state;           // 0 idle, 1 merge, 2 second row write
  train_t    m_train;
  int        m_load_id;
  int        m_store_id;
  int        m_pending_id;
  int        m_next_id;
  int        m_clear_count;
  stage_t    m_stage  [SLOTS];

  // Directed expectations
  typedef struct {
    int cycle;
    int slot;
    bit valid;
    int store_seq;
  } expect_t;
  expect_t   expects  [$];

  // Counters
  int n_preds;
  int n_group_preds;
  int n_trains;
  int n_train_drops;
  int n_train_repeats;
  int n_skips;
  int n_queue_peak;
  int n_blocked;
  int n_clears;
  int n_flushes;
  int n_sta;
  int n_expects;
  int n_expects_set;
  int n_same_row;
  int n_two_rows;
  int n_merges;
  int n_cancels;
  int n_cancels_beaten;
  int n_cancels_lost;
  int n_cancels_trained;

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  function automatic int pc_hash(logic [63:0] pc);
    return int'(pc[10:1] ^ pc[20:11] ^ pc[30:21]);
  endfunction

  function automatic bit killed_by(flush_t f, rob_tag_t rob);
    return f.valid && !rob_older(rob, f.rob);
  endfunction

  function automatic lq_tag_t lq_next(lq_tag_t t);
    if (int'(t.idx) == LQ_ENTRIES - 1) return '{wrap: ~t.wrap, idx: '0};
    return '{wrap: t.wrap, idx: t.idx + 1'b1};
  endfunction

  function automatic sq_tag_t sq_next(sq_tag_t t);
    if (int'(t.idx) == SQ_ENTRIES - 1) return '{wrap: ~t.wrap, idx: '0};
    return '{wrap: t.wrap, idx: t.idx + 1'b1};
  endfunction

  function automatic rob_tag_t rob_next(rob_tag_t t);
    if (int'(t.idx) == ROB_SIZE - 1) return '{wrap: ~t.wrap, idx: '0};
    return '{wrap: t.wrap, idx: t.idx + 1'b1};
  endfunction

  function automatic bit is_store_type(uop_type_e u);
    return u == UOP_STORE || u == UOP_AMO || u == UOP_SC;
  endfunction

  function automatic int find_lq(lq_tag_t t);
    foreach (live[i]) if (ops[live[i]].takes_lq && ops[live[i]].lq == t) return live[i];
    return -1;
  endfunction

  function automatic int find_sq(sq_tag_t t);
    foreach (live[i]) if (ops[live[i]].takes_sq && ops[live[i]].sq == t) return live[i];
    return -1;
  endfunction

  // ===========================================================================
  // Output checks
  // ===========================================================================
  // Prediction of the group looked up in the previous cycle
  function automatic void predict(output exp_pred_t p [SLOTS], output bit in_set [SLOTS], input bit count);
    for (int k = 0; k < SLOTS; k++) begin
      in_set[k] = m_stage[k].lookup && m_stage[k].known && !killed_by(flush, m_stage[k].rob);
    end
    for (int k = 0; k < SLOTS; k++) begin
      p[k] = '{valid: 0, lq: m_stage[k].lq, sq: '0, rob: m_stage[k].rob};
      if (!(in_set[k] && m_stage[k].is_load)) continue;
      if (m_lfst[m_stage[k].id].valid) begin
        p[k].valid = 1;
        p[k].sq = m_lfst[m_stage[k].id].sq;
      end
      for (int j = k - 1; j >= 0; j--) begin
        if (in_set[j] && m_stage[j].is_store && m_stage[j].id == m_stage[k].id) begin
          p[k].valid = 1;
          p[k].sq = m_stage[j].sq;
          if (count) n_group_preds++;
          break;
        end
      end
    end
  endfunction

  task automatic check_outputs();
    exp_pred_t m_pred [SLOTS];
    bit        in_set [SLOTS];
    predict(m_pred, in_set, 1);
    for (int k = 0; k < SLOTS; k++) begin
      bit want;
      want = m_pred[k].valid;
      if (pred[k].valid !== want) begin
        fail($sformatf("slot %0d prediction valid %0b expected %0b", k, pred[k].valid, want));
      end else if (want && (pred[k].lq !== m_pred[k].lq || pred[k].sq !== m_pred[k].sq)) begin
        fail($sformatf("slot %0d prediction lq %0d sq %0d expected lq %0d sq %0d", k, pred[k].lq.idx,
                       pred[k].sq.idx, m_pred[k].lq.idx, m_pred[k].sq.idx));
      end
      if (pred[k].valid === 1'b1) begin
        n_preds++;
        check_sane(k);
      end
    end

    // Directed cases, worked out by hand when they were set up
    for (int i = expects.size() - 1; i >= 0; i--) begin
      if (expects[i].cycle != cycle) continue;
      n_expects++;
      if (pred[expects[i].slot].valid !== expects[i].valid) begin
        fail($sformatf("directed: slot %0d valid %0b expected %0b", expects[i].slot,
                       pred[expects[i].slot].valid, expects[i].valid));
      end else if (expects[i].valid && pred[expects[i].slot].sq !== ops[expects[i].store_seq].sq) begin
        fail($sformatf("directed: slot %0d names sq %0d expected %0d", expects[i].slot,
                       pred[expects[i].slot].sq.idx, ops[expects[i].store_seq].sq.idx));
      end
      expects.delete(i);
    end
  endtask

  // A prediction must name a store dispatched before the load that was not
  // killed and whose address was still unknown when the load looked it up
  task automatic check_sane(int k);
    int load_seq;
    int store_seq;
    load_seq = -1;
    store_seq = -1;
    foreach (live[i]) begin
      if (ops[live[i]].uop == UOP_LOAD && ops[live[i]].lq == pred[k].lq) load_seq = live[i];
    end
    if (load_seq < 0) begin
      fail($sformatf("slot %0d prediction for lq %0d, which holds no live load", k, pred[k].lq.idx));
      return;
    end
    for (int s = load_seq - 1; s >= 0 && s > load_seq - 400; s--) begin
      if (ops.exists(s) && ops[s].takes_sq && ops[s].sq == pred[k].sq) begin
        store_seq = s;
        break;
      end
    end
    if (store_seq < 0) begin
      fail($sformatf("slot %0d names sq %0d, no older store", k, pred[k].sq.idx));
    end else if (ops[store_seq].killed) begin
      fail($sformatf("slot %0d names a killed store", k));
    end else if (ops[store_seq].sta && ops[store_seq].sta_cycle < ops[load_seq].cycle + 1) begin
      fail($sformatf("slot %0d names a store whose address was known at lookup", k));
    end
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic model_edge();
    bit        read_now;
    bit        writing;
    bit        clear_now;
    bit        in_set    [SLOTS];
    exp_pred_t preds     [SLOTS];
    lfst_t     next_lfst [64];
    train_t    popped;
    int        merge_lh;
    int        merge_sh;
    bit        repeat_pair;
    bit        queue_full;
    bit        skip_now;
    bit        take_held;
    bit        held_busy;

    read_now  = (m_state == 0) && (m_queue.size() > 0 || m_held_valid);
    take_held = read_now && (m_queue.size() == 0);

    // The pair taken in last cycle is dropped when it is already queued, held
    // or in the engine. A violation is lost when it meets a full queue that
    // does not move, and a cancel when it meets a held pair that stays.
    repeat_pair = 0;
    if (m_intake_valid) begin
      foreach (m_queue[i]) begin
        if (m_queue[i].lh == m_intake.lh && m_queue[i].sh == m_intake.sh) repeat_pair = 1;
      end
      if (m_state != 0 && m_train.lh == m_intake.lh && m_train.sh == m_intake.sh) repeat_pair = 1;
      if (m_held_valid && m_held.lh == m_intake.lh && m_held.sh == m_intake.sh) repeat_pair = 1;
    end
    held_busy = m_held_valid && !take_held;
    queue_full = (m_queue.size() == TRAIN_DEPTH);

    // A merge that finds the pair in one set already writes nothing
    skip_now  = (m_state == 1) && m_valid[m_train.lh] && m_valid[m_train.sh] && (m_load_id == m_store_id);
    writing   = (m_state != 0) && !skip_now;
    clear_now = (m_clear_count == CLEAR_INTERVAL - 1);

    // Sets of the group looked up in the previous cycle
    predict(preds, in_set, 0);

    // LFST release and write
    for (int e = 0; e < 64; e++) begin
      next_lfst[e] = m_lfst[e];
      if (clear_now || killed_by(flush, m_lfst[e].rob) || (sta_done.valid && sta_done.sq == m_lfst[e].sq)) begin
        next_lfst[e].valid = 0;
      end
    end
    for (int k = 0; k < SLOTS; k++) begin
      if (in_set[k] && m_stage[k].is_store) begin
        next_lfst[m_stage[k].id] = '{valid: 1, sq: m_stage[k].sq, rob: m_stage[k].rob};
      end
    end

    // New lookups see the tables as they stand before this edge
    for (int k = 0; k < SLOTS; k++) begin
      bit granted;
      bit counts;
      int h;
      h = pc_hash(dispatch_uop[k].pc);
      counts = dispatch_valid[k] && !flush.valid && (dispatch_uop[k].uop_type == UOP_LOAD
                                                     || is_store_type(dispatch_uop[k].uop_type));
      granted = !writing && !(read_now && k < 2);
      if (counts && !granted) n_blocked++;
      m_stage[k] = '{lookup: counts && granted, is_load: dispatch_uop[k].uop_type == UOP_LOAD,
                     is_store: is_store_type(dispatch_uop[k].uop_type), known: m_valid[h], id: m_id[h],
                     lq: dispatch_lq[k], sq: dispatch_sq[k], rob: dispatch_uop[k].rob, seq: -1};
    end

    // Training engine
    merge_lh = -1;
    merge_sh = -1;
    if (read_now) begin
      if (take_held) begin
        popped = m_held;
        m_held_valid = 0;
        n_cancels_trained++;
      end else begin
        popped = m_queue.pop_front();
      end
      m_load_id  = m_id[popped.lh];
      m_store_id = m_id[popped.sh];
    end
    if (skip_now) begin
      m_state = 0;
      n_skips++;
    end else if (m_state == 1) begin
      bit lk;
      bit sk;
      int new_id;
      lk = m_valid[m_train.lh];
      sk = m_valid[m_train.sh];
      if (lk && sk) begin
        new_id = (m_load_id < m_store_id) ? m_load_id : m_store_id;
        if (m_load_id != m_store_id) n_merges++;
      end else if (lk) begin
        new_id = m_load_id;
      end else if (sk) begin
        new_id = m_store_id;
      end else begin
        new_id = m_next_id;
        m_next_id = (m_next_id + 1) % 64;
      end
      merge_lh = m_train.lh;
      merge_sh = m_train.sh;
      m_id[m_train.lh] = new_id;
      if ((m_train.lh >> 2) == (m_train.sh >> 2)) begin
        m_id[m_train.sh] = new_id;
        m_state = 0;
        n_same_row++;
      end else begin
        m_pending_id = new_id;
        m_state = 2;
        n_two_rows++;
      end
    end else if (m_state == 2) begin
      m_id[m_train.sh] = m_pending_id;
      m_state = 0;
    end
    if (read_now) begin
      m_train = popped;
      m_state = 1;
    end

    // Periodic clear, then the valid bits of a merge
    if (clear_now) begin
      foreach (m_valid[i]) m_valid[i] = 0;
      n_clears++;
    end
    if (merge_lh >= 0) begin
      m_valid[merge_lh] = 1;
      m_valid[merge_sh] = 1;
    end
    m_clear_count = clear_now ? 0 : m_clear_count + 1;

    // Queue entry or held pair from the intake
    if (m_intake_valid && repeat_pair) begin
      n_train_repeats++;
    end else if (m_intake_valid && m_intake_cancel && held_busy) begin
      n_cancels_lost++;
    end else if (m_intake_valid && m_intake_cancel) begin
      m_held       = m_intake;
      m_held_valid = 1;
    end else if (m_intake_valid && queue_full && !read_now) begin
      n_train_drops++;
      fail($sformatf("training of hashes %0d and %0d lost to a full queue", m_intake.lh, m_intake.sh));
    end else if (m_intake_valid) begin
      m_queue.push_back(m_intake);
    end
    if (m_queue.size() > n_queue_peak) n_queue_peak = m_queue.size();

    // Training arrives, and a cancel only in a cycle without a violation
    m_intake_valid  = train.valid || cancel.valid;
    m_intake_cancel = !train.valid;
    if (cancel.valid) n_cancels++;
    if (train.valid && cancel.valid) n_cancels_beaten++;
    if (train.valid || cancel.valid) begin
      int ls;
      int ss;
      if (train.valid) n_trains++;
      ls = find_lq(train.valid ? train.lq : cancel.lq);
      ss = find_sq(train.valid ? train.sq : cancel.sq);
      m_intake = '{lh: pc_hash(ops[ls].pc), sh: pc_hash(ops[ss].pc)};
    end

    m_lfst = next_lfst;
  endtask


  // ===========================================================================
  // Stimulus for the next cycle
  // ===========================================================================
  bit          g_valid [SLOTS];
  uop_type_e   g_type  [SLOTS];
  logic [63:0] g_pc    [SLOTS];
  int          g_seq   [SLOTS];
  int          g_flush_seq;
  int          g_sta_seq;
  int          g_train_load;
  int          g_train_store;
  int          g_cancel_load;
  int          g_cancel_store;
  bit          drain_mode;
  bit          release_reset;

  // Address pools of the random phase, with some PCs sharing an SSIT row
  logic [63:0] load_pcs  [8] = '{64'h8000_1000, 64'h8000_1004, 64'h8000_1008, 64'h8000_1102,
                                 64'h8000_1200, 64'h8000_2010, 64'h8000_1806, 64'h8000_3000};
  logic [63:0] store_pcs [6] = '{64'h8000_1002, 64'h8000_100c, 64'h8000_1100, 64'h8000_1300,
                                 64'h8000_2014, 64'h8000_4000};

  function automatic void clear_stimulus();
    foreach (g_valid[k]) g_valid[k] = 0;
    g_flush_seq   = -1;
    g_sta_seq     = -1;
    g_train_load  = -1;
    g_train_store = -1;
    g_cancel_load  = -1;
    g_cancel_store = -1;
  endfunction

  function automatic bit takes_lq(uop_type_e u);
    return u == UOP_LOAD || u == UOP_LR || u == UOP_FENCE || u == UOP_AMO || u == UOP_SC;
  endfunction

  function automatic bit takes_sq(uop_type_e u);
    return u == UOP_STORE || u == UOP_AMO || u == UOP_SC;
  endfunction

  // Drive the DUT inputs and record the new ops
  task automatic apply_stimulus();
    dispatch_valid = '0;
    dispatch_uop   = '0;
    dispatch_lq    = '0;
    dispatch_sq    = '0;
    flush          = '0;
    sta_done       = '0;
    train          = '0;
    cancel         = '0;

    if (g_flush_seq >= 0) begin
      int first_lq;
      int first_sq;
      flush.valid = 1'b1;
      flush.rob   = ops[g_flush_seq].rob;
      first_lq = -1;
      first_sq = -1;
      for (int i = live.size() - 1; i >= 0; i--) begin
        int s;
        s = live[i];
        if (s < g_flush_seq) continue;
        ops[s].killed = 1;
        if (ops[s].takes_lq) begin
          first_lq = s;
          lq_used--;
        end
        if (ops[s].takes_sq) begin
          first_sq = s;
          sq_used--;
        end
        live.delete(i);
      end
      if (first_lq >= 0) lq_tail = ops[first_lq].lq;
      if (first_sq >= 0) sq_tail = ops[first_sq].sq;
      rob_tail = ops[g_flush_seq].rob;
      recovery = 3;
      n_flushes++;
    end

    if (g_sta_seq >= 0) begin
      sta_done.valid = 1'b1;
      sta_done.sq    = ops[g_sta_seq].sq;
      ops[g_sta_seq].sta = 1;
      ops[g_sta_seq].sta_cycle = cycle;
      n_sta++;
    end

    if (g_train_load >= 0) begin
      train.valid = 1'b1;
      train.lq    = ops[g_train_load].lq;
      train.sq    = ops[g_train_store].sq;
    end

    if (g_cancel_load >= 0) begin
      cancel.valid = 1'b1;
      cancel.lq    = ops[g_cancel_load].lq;
      cancel.sq    = ops[g_cancel_store].sq;
    end

    for (int k = 0; k < SLOTS; k++) begin
      g_seq[k] = -1;
      if (!g_valid[k]) begin
        dispatch_lq[k] = lq_tail;
        dispatch_sq[k] = sq_tail;
        continue;
      end
      ops[next_seq] = '{uop: g_type[k], pc: g_pc[k], takes_lq: takes_lq(g_type[k]),
                        takes_sq: takes_sq(g_type[k]), lq: lq_tail, sq: sq_tail, rob: rob_tail,
                        killed: 0, committed: 0, sta: 0, sta_cycle: 0, cycle: cycle};
      dispatch_valid[k]          = 1'b1;
      dispatch_uop[k].uop_type   = g_type[k];
      dispatch_uop[k].pc         = g_pc[k];
      dispatch_uop[k].rob        = rob_tail;
      dispatch_uop[k].fence_pred = 4'($urandom);
      dispatch_uop[k].amo_op     = AMO_ADD;
      dispatch_lq[k]             = lq_tail;
      dispatch_sq[k]             = sq_tail;
      if (ops[next_seq].takes_lq) begin
        lq_tail = lq_next(lq_tail);
        lq_used++;
      end
      if (ops[next_seq].takes_sq) begin
        sq_tail = sq_next(sq_tail);
        sq_used++;
      end
      rob_tail = rob_next(rob_tail);
      live.push_back(next_seq);
      g_seq[k] = next_seq;
      next_seq++;
    end
  endtask

  // Oldest ops leave in order once executed long enough, stores after their address
  task automatic commit_ops();
    int n;
    n = 0;
    while (live.size() > 0 && n < 4) begin
      int s;
      s = live[0];
      if (cycle - ops[s].cycle < 6) break;
      if (ops[s].takes_sq && !ops[s].sta) break;
      if (!drain_mode && $urandom_range(9) < 3) break;
      ops[s].committed = 1;
      if (ops.exists(s - 1000)) ops.delete(s - 1000);
      if (ops[s].takes_lq) lq_used--;
      if (ops[s].takes_sq) sq_used--;
      void'(live.pop_front());
      n++;
    end
  endtask

  // Drive after the falling edge, check and update at the rising edge
  task automatic step();
    @(negedge clk);
    if (release_reset) begin
      rst_n = 1'b1;
      release_reset = 0;
    end
    apply_stimulus();
    @(posedge clk);
    check_outputs();
    model_edge();
    if (recovery > 0) recovery--;
    commit_ops();
    cycle++;
    clear_stimulus();
  endtask

  task automatic idle(int n);
    repeat (n) step();
  endtask

  function automatic void expect_pred(int at, int slot, bit valid, int store_seq);
    n_expects_set++;
    expects.push_back('{cycle: at, slot: slot, valid: valid, store_seq: store_seq});
  endfunction

  // Resolve and commit everything in flight
  task automatic drain_all();
    drain_mode = 1;
    while (live.size() > 0) begin
      foreach (live[i]) begin
        if (ops[live[i]].takes_sq && !ops[live[i]].sta) begin
          g_sta_seq = live[i];
          break;
        end
      end
      step();
    end
    drain_mode = 0;
    idle(2);
  endtask

  // ===========================================================================
  // Directed cases
  // ===========================================================================
  localparam logic [63:0] PC_STORE  = 64'h8000_0100;
  localparam logic [63:0] PC_LOAD   = 64'h8000_0200;
  localparam logic [63:0] PC_STORE2 = 64'h8000_0300;  // same SSIT row as PC_LOAD2
  localparam logic [63:0] PC_LOAD2  = 64'h8000_0302;
  localparam logic [63:0] PC_LOADX  = 64'h8000_0500;
  localparam logic [63:0] PC_STOREY = 64'h8000_0600;
  localparam logic [63:0] PC_OTHER  = 64'h8000_0900;
  localparam logic [63:0] PC_LOADA  = 64'h8000_0304;  // also the row of PC_LOAD2
  localparam logic [63:0] PC_STOREB = 64'h8000_0306;
  localparam logic [63:0] PC_LOADX2  = 64'h8000_5000;
  localparam logic [63:0] PC_STOREY2 = 64'h8000_5100;  // other row than PC_LOADX2

  // Pairs trained through the cancel input, each on rows of its own
  localparam logic [63:0] PC_CANCEL_S = 64'h8000_0a40;
  localparam logic [63:0] PC_CANCEL_L = 64'h8000_0b40;
  localparam logic [63:0] PC_BEATEN_S = 64'h8000_0c00;
  localparam logic [63:0] PC_BEATEN_L = 64'h8000_0c40;
  localparam logic [63:0] PC_HELD_S   = 64'h8000_0d40;
  localparam logic [63:0] PC_HELD_L   = 64'h8000_0e40;
  localparam logic [63:0] PC_LOST_S   = 64'h8000_0f40;
  localparam logic [63:0] PC_LOST_L   = 64'h8000_0b80;
  localparam logic [63:0] PC_VIOL_S   = 64'h8000_0d80;
  localparam logic [63:0] PC_VIOL_L   = 64'h8000_0f80;

  task automatic one(int slot, uop_type_e t, logic [63:0] pc);
    g_valid[slot] = 1;
    g_type[slot]  = t;
    g_pc[slot]    = pc;
  endtask

  task automatic train_pair(int load_seq, int store_seq);
    g_train_load  = load_seq;
    g_train_store = store_seq;
  endtask

  task automatic cancel_pair(int load_seq, int store_seq);
    g_cancel_load  = load_seq;
    g_cancel_store = store_seq;
  endtask

  task automatic directed();
    int s_first;
    int l_first;
    int s_second;
    int group [SLOTS];
    int x_load;
    int y_store;
    int s_keep;
    int at;

    // Untrained pair
    one(0, UOP_STORE, PC_STORE);
    step();
    s_first = g_seq[0];
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 0, -1);
    step();
    l_first = g_seq[0];
    idle(3);

    // Training puts both in one set, and the next pair is predicted
    train_pair(l_first, s_first);
    step();
    idle(6);
    one(0, UOP_STORE, PC_STORE);
    step();
    s_second = g_seq[0];
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 1, s_second);
    step();

    // Same-row pair, then four slots in one group with forwarding inside it
    one(0, UOP_STORE, PC_STORE2);
    one(1, UOP_LOAD, PC_LOAD2);
    step();
    idle(3);
    train_pair(next_seq - 1, next_seq - 2);
    step();
    idle(6);
    drain_all();
    one(0, UOP_STORE, PC_STORE2);
    one(1, UOP_LOAD, PC_LOAD2);
    one(2, UOP_STORE, PC_STORE2);
    one(3, UOP_LOAD, PC_LOAD2);
    expect_pred(cycle + 1, 1, 1, next_seq);
    expect_pred(cycle + 1, 3, 1, next_seq + 2);
    step();
    foreach (group[k]) group[k] = g_seq[k];

    // The previous group's store is seen through the LFST
    one(0, UOP_LOAD, PC_LOAD2);
    one(1, UOP_STORE, PC_STORE);
    one(2, UOP_LOAD, PC_LOAD);
    one(3, UOP_LOAD, PC_OTHER);
    expect_pred(cycle + 1, 0, 1, group[2]);
    expect_pred(cycle + 1, 2, 1, next_seq + 1);
    expect_pred(cycle + 1, 3, 0, -1);
    step();
    s_keep = g_seq[1];

    // A written store address releases its LFST entry
    idle(2);
    g_sta_seq = s_keep;
    step();
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 0, -1);
    step();

    // A flush releases the entry of a killed store
    one(0, UOP_STORE, PC_STORE);
    one(1, UOP_LOAD, PC_OTHER);
    step();
    idle(1);
    g_flush_seq = next_seq - 2;
    step();
    idle(2);
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 0, -1);
    step();

    // Lookups that meet a training read or write
    drain_all();
    one(0, UOP_STORE, PC_STORE);
    one(1, UOP_STORE, PC_STOREY);
    one(2, UOP_LOAD, PC_LOADX);
    step();
    s_keep  = g_seq[0];
    y_store = g_seq[1];
    x_load  = g_seq[2];
    idle(3);
    train_pair(x_load, y_store);
    step();
    step();
    for (int k = 0; k < SLOTS; k++) one(k, UOP_LOAD, PC_LOAD);
    at = cycle + 1;
    expect_pred(at, 0, 0, -1);
    expect_pred(at, 1, 0, -1);
    expect_pred(at, 2, 1, s_keep);
    expect_pred(at, 3, 1, s_keep);
    step();
    for (int k = 0; k < SLOTS; k++) one(k, UOP_LOAD, PC_LOAD);
    for (int k = 0; k < SLOTS; k++) expect_pred(cycle + 1, k, 0, -1);
    step();
    for (int k = 0; k < SLOTS; k++) one(k, UOP_LOAD, PC_LOAD);
    for (int k = 0; k < SLOTS; k++) expect_pred(cycle + 1, k, 0, -1);
    step();
    one(0, UOP_LOAD, PC_LOAD);
    one(3, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 1, s_keep);
    expect_pred(cycle + 1, 3, 1, s_keep);
    step();
    idle(2);

    // The freshly trained pair now predicts
    drain_all();
    one(0, UOP_STORE, PC_STOREY);
    step();
    one(2, UOP_LOAD, PC_LOADX);
    expect_pred(cycle + 1, 2, 1, next_seq - 1);
    step();
    drain_all();

    // A cancel trains its pair as a violation does
    one(0, UOP_STORE, PC_CANCEL_S);
    one(1, UOP_LOAD, PC_CANCEL_L);
    step();
    s_keep = g_seq[0];
    x_load = g_seq[1];
    idle(3);
    cancel_pair(x_load, s_keep);
    step();
    idle(6);
    drain_all();
    one(0, UOP_STORE, PC_CANCEL_S);
    step();
    one(0, UOP_LOAD, PC_CANCEL_L);
    expect_pred(cycle + 1, 0, 1, next_seq - 1);
    step();
    drain_all();

    // A cancel beside a violation is dropped. The next cancel is held while
    // the engine takes the violation, and the one after it meets the held
    // pair and is dropped.
    one(0, UOP_STORE, PC_BEATEN_S);
    one(1, UOP_LOAD, PC_BEATEN_L);
    one(2, UOP_STORE, PC_HELD_S);
    one(3, UOP_LOAD, PC_HELD_L);
    step();
    foreach (group[k]) group[k] = g_seq[k];
    one(0, UOP_STORE, PC_LOST_S);
    one(1, UOP_LOAD, PC_LOST_L);
    one(2, UOP_STORE, PC_VIOL_S);
    one(3, UOP_LOAD, PC_VIOL_L);
    step();
    idle(3);
    train_pair(next_seq - 1, next_seq - 2);
    cancel_pair(group[1], group[0]);
    step();
    cancel_pair(group[3], group[2]);
    step();
    cancel_pair(next_seq - 3, next_seq - 4);
    step();
    idle(10);
    drain_all();
    one(0, UOP_STORE, PC_VIOL_S);
    one(1, UOP_STORE, PC_HELD_S);
    one(2, UOP_STORE, PC_BEATEN_S);
    one(3, UOP_STORE, PC_LOST_S);
    step();
    foreach (group[k]) group[k] = g_seq[k];
    one(0, UOP_LOAD, PC_VIOL_L);
    one(1, UOP_LOAD, PC_HELD_L);
    one(2, UOP_LOAD, PC_BEATEN_L);
    one(3, UOP_LOAD, PC_LOST_L);
    expect_pred(cycle + 1, 0, 1, group[0]);
    expect_pred(cycle + 1, 1, 1, group[1]);
    expect_pred(cycle + 1, 2, 0, -1);
    expect_pred(cycle + 1, 3, 0, -1);
    step();
    drain_all();

    // Periodic clear
    while ((cycle % CLEAR_INTERVAL) != CLEAR_INTERVAL - 40) step();
    one(0, UOP_STORE, PC_STORE);
    step();
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 1, next_seq - 1);
    step();
    one(0, UOP_STORE, PC_STORE2);
    step();
    one(0, UOP_LOAD, PC_LOAD2);
    expect_pred(cycle + 1, 0, 1, next_seq - 1);
    step();

    // A training whose merge meets the clear writes the row of PC_LOAD2 and
    // PC_STORE2, and those two entries must not survive it
    one(0, UOP_STORE, PC_STOREB);
    one(1, UOP_LOAD, PC_LOADA);
    step();
    s_keep = g_seq[0];
    x_load = g_seq[1];
    while ((cycle % CLEAR_INTERVAL) != CLEAR_INTERVAL - 4) step();
    train_pair(x_load, s_keep);
    step();
    while ((cycle % CLEAR_INTERVAL) != 1) step();
    one(0, UOP_STORE, PC_STORE);
    step();
    one(0, UOP_LOAD, PC_LOAD);
    expect_pred(cycle + 1, 0, 0, -1);
    step();
    one(0, UOP_STORE, PC_STORE2);
    step();
    one(0, UOP_LOAD, PC_LOAD2);
    expect_pred(cycle + 1, 0, 0, -1);
    step();
    one(0, UOP_STORE, PC_STOREB);
    step();
    one(0, UOP_LOAD, PC_LOADA);
    expect_pred(cycle + 1, 0, 1, next_seq - 1);
    step();
    drain_all();

    // A second row write that meets the clear leaves the store entry invalid.
    // A stale entry would only show once its ID is handed out again, so 64
    // fresh sets are trained and the last one, which takes that ID, must not
    // see the old store.
    one(0, UOP_STORE, PC_STOREY2);
    one(1, UOP_LOAD, PC_LOADX2);
    step();
    s_keep = g_seq[0];
    x_load = g_seq[1];
    while ((cycle % CLEAR_INTERVAL) != CLEAR_INTERVAL - 5) step();
    train_pair(x_load, s_keep);
    step();
    drain_all();
    for (int i = 0; i < 64; i++) begin
      one(0, UOP_STORE, 64'h8000_7800 + 64'(8 * i));
      one(1, UOP_LOAD, 64'h8000_6000 + 64'(8 * i));
      step();
      s_second = g_seq[0];
      l_first = g_seq[1];
      idle(2);
      train_pair(l_first, s_second);
      step();
      drain_all();
    end
    one(0, UOP_STORE, PC_STOREY2);
    step();
    one(0, UOP_LOAD, 64'h8000_6000 + 64'(8 * 63));
    expect_pred(cycle + 1, 0, 0, -1);
    step();
    drain_all();
  endtask

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  int burst;
  int cancel_burst;

  // A load and an older store, both dispatched at least three cycles ago
  function automatic bit random_pair(output int load_seq, output int store_seq);
    int loads [$];
    int stores [$];
    load_seq  = -1;
    store_seq = -1;
    foreach (live[i]) begin
      if (ops[live[i]].uop == UOP_LOAD && cycle - ops[live[i]].cycle >= 3) loads.push_back(live[i]);
    end
    if (loads.size() == 0) return 0;
    load_seq = loads[$urandom_range(loads.size() - 1)];
    foreach (live[i]) begin
      if (live[i] < load_seq && ops[live[i]].takes_sq && cycle - ops[live[i]].cycle >= 3) stores.push_back(live[i]);
    end
    if (stores.size() == 0) begin
      load_seq = -1;
      return 0;
    end
    store_seq = stores[$urandom_range(stores.size() - 1)];
    return 1;
  endfunction

  task automatic random_stimulus();
    int lq_room;
    int sq_room;

    // Flush or kill of uncommitted ops
    if (live.size() > 0 && recovery == 0 && $urandom_range(149) == 0) begin
      g_flush_seq = ($urandom_range(3) == 0) ? live[0] : live[$urandom_range(live.size() - 1)];
      return;
    end

    // Store address written
    if ($urandom_range(9) < 4) begin
      int pick [$];
      foreach (live[i]) begin
        if (ops[live[i]].takes_sq && !ops[live[i]].sta && cycle - ops[live[i]].cycle >= 4) pick.push_back(live[i]);
      end
      if (pick.size() > 0) g_sta_seq = pick[$urandom_range(pick.size() - 1)];
    end

    // Violation between a load and an older store
    if (burst == 0 && $urandom_range(399) == 0) burst = $urandom_range(20, 6);
    if (burst > 0 || $urandom_range(29) == 0) begin
      if (burst > 0) burst--;
      void'(random_pair(g_train_load, g_train_store));
    end

    // Cancels, in bursts of their own and beside violations
    if (cancel_burst == 0 && $urandom_range(299) == 0) cancel_burst = $urandom_range(16, 4);
    if (cancel_burst > 0 || $urandom_range(19) == 0) begin
      if (cancel_burst > 0) cancel_burst--;
      void'(random_pair(g_cancel_load, g_cancel_store));
    end

    // Dispatch group that fits the free entries
    if (recovery > 0 || live.size() > 180 || $urandom_range(9) < 4) return;
    lq_room = LQ_ENTRIES - lq_used;
    sq_room = SQ_ENTRIES - sq_used;
    for (int k = 0; k < SLOTS; k++) begin
      int r;
      uop_type_e t;
      if ($urandom_range(9) < 3) continue;
      r = $urandom_range(99);
      if (r < 50) t = UOP_LOAD;
      else if (r < 85) t = UOP_STORE;
      else if (r < 90) t = UOP_AMO;
      else if (r < 93) t = UOP_SC;
      else if (r < 97) t = UOP_LR;
      else t = UOP_FENCE;
      if (takes_lq(t) && lq_room == 0) continue;
      if (takes_sq(t) && sq_room == 0) continue;
      if (takes_lq(t)) lq_room--;
      if (takes_sq(t)) sq_room--;
      g_valid[k] = 1;
      g_type[k]  = t;
      g_pc[k]    = (t == UOP_LOAD || t == UOP_LR || t == UOP_FENCE) ? load_pcs[$urandom_range(7)]
                                                                    : store_pcs[$urandom_range(5)];
    end
  endtask

  // ===========================================================================
  // Reset
  // ===========================================================================
  task automatic reset_state();
    ops.delete();
    live.delete();
    expects.delete();
    m_queue.delete();
    m_intake_valid = 0;
    m_intake_cancel = 0;
    m_held_valid = 0;
    lq_tail  = '0;
    sq_tail  = '0;
    rob_tail = '0;
    lq_used  = 0;
    sq_used  = 0;
    recovery = 0;
    burst    = 0;
    cancel_burst = 0;
    foreach (m_valid[i]) m_valid[i] = 0;
    foreach (m_lfst[e]) m_lfst[e] = '{valid: 0, sq: '0, rob: '0};
    foreach (m_stage[k]) m_stage[k] = '{lookup: 0, is_load: 0, is_store: 0, known: 0, id: 0, lq: '0,
                                        sq: '0, rob: '0, seq: -1};
    m_state       = 0;
    m_next_id     = 0;
    m_clear_count = 0;
    clear_stimulus();
  endtask

  // Reset in the middle of traffic, with a group in the first cycle after it
  task automatic reset_in_traffic();
    @(negedge clk);
    rst_n          = 1'b0;
    dispatch_valid = '0;
    flush          = '0;
    sta_done       = '0;
    train          = '0;
    cancel         = '0;
    repeat (3) begin
      @(posedge clk);
      foreach (pred[k]) if (pred[k].valid !== 1'b0) fail("prediction during reset");
      @(negedge clk);
    end
    reset_state();
    cycle = 0;
    release_reset = 1;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin
    int target;
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    errors   = 0;
    cycle    = 0;
    next_seq = 0;
    drain_mode = 0;
    foreach (m_id[i]) m_id[i] = 0;
    rst_n          = 1'b0;
    dispatch_valid = '0;
    dispatch_uop   = '0;
    dispatch_lq    = '0;
    dispatch_sq    = '0;
    flush          = '0;
    sta_done       = '0;
    train          = '0;
    cancel         = '0;
    reset_state();
    repeat (4) @(posedge clk);
    release_reset = 1;

    // RAM contents are not reset, so the model learns them only through training writes
    directed();

    target = cycle + CYCLES / 2;
    while (cycle < target) begin
      random_stimulus();
      step();
    end

    reset_in_traffic();
    one(0, UOP_STORE, PC_STORE);
    one(1, UOP_LOAD, PC_LOAD);
    expect_pred(1, 1, 0, -1);
    step();
    target = cycle + CYCLES / 2;
    while (cycle < target) begin
      random_stimulus();
      step();
    end

    $display("tb_mdp LQ %0d SQ %0d: %0d predictions (%0d inside a group), %0d trainings (%0d repeats, %0d lost),",
             LQ_ENTRIES, SQ_ENTRIES, n_preds, n_group_preds, n_trains, n_train_repeats, n_train_drops);
    $display("  training queue peak %0d of %0d, %0d trainings of a pair already in one set,", n_queue_peak,
             TRAIN_DEPTH, n_skips);
    $display("  %0d same-row and %0d two-row writes, %0d set merges, %0d blocked lookups,", n_same_row,
             n_two_rows, n_merges, n_blocked);
    $display("  %0d clears, %0d flushes, %0d store addresses, %0d directed checks", n_clears, n_flushes,
             n_sta, n_expects);
    $display("  %0d cancels (%0d beside a violation, %0d meeting a held pair), %0d held pairs trained",
             n_cancels, n_cancels_beaten, n_cancels_lost, n_cancels_trained);
    if (n_preds < 100 || n_group_preds == 0 || n_train_repeats == 0 || n_skips == 0 || n_queue_peak <= 4 || n_same_row == 0 || n_two_rows == 0
        || n_merges == 0 || n_blocked == 0 || n_clears < 2 || n_flushes < 10 || n_expects == 0
        || n_cancels_beaten == 0 || n_cancels_lost == 0 || n_cancels_trained < 10) begin
      fail("a stimulus class never occurred");
    end
    if (expects.size() != 0 || n_expects != n_expects_set) fail("directed checks left unchecked");
    if (errors == 0) $display("TEST PASSED tb_mdp");
    else $display("TEST FAILED tb_mdp: %0d errors", errors);
    $finish;
  end

  initial begin : watchdog
    repeat (CYCLES * 3 + 20 * CLEAR_INTERVAL) @(posedge clk);
    $display("TEST FAILED tb_mdp: watchdog");
    $finish;
  end

endmodule
