// =============================================================================
// tb_sq.sv : store queue testbench with byte-level model
// =============================================================================

`timescale 1ns / 1ps

module tb_sq;
  import tnl_pkg::*;

  parameter int unsigned SQ_ENTRIES = 12;
  parameter int unsigned LOAD_PIPES = 2;
  parameter int unsigned CYCLES     = 20000;

  localparam int unsigned ROB_SIZE  = 512;
  localparam int unsigned WATCHDOG  = CYCLES * 4 + 20000;
  localparam int unsigned PAGES     = 3;
  localparam int unsigned OFFSETS   = 4;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                        clk;
  logic                                        rst_n;
  flush_t                                      flush;
  sq_alloc_t   [DISPATCH_WIDTH-1:0]            sq_alloc;
  sq_tag_t                                     sq_head;
  sq_tag_t                                     sq_tail;
  sq_tag_t                                     sq_commit;
  logic                                        std_valid;
  issue_std_t                                  std_in;
  logic                                        std_ready;
  sta_update_t                                 sta;
  sta_search_done_t                            sta_done;
  completion_t                                 completion;
  fwd_req_t    [LOAD_PIPES-1:0]                fwd_req;
  logic        [LOAD_PIPES-1:0][PPN_BITS-1:0]  fwd_ppn;
  sq_fwd_rsp_t [LOAD_PIPES-1:0]                fwd_rsp;
  sq_commit_t                                  commit;
  logic                                        commit_ready;
  logic                                        release_pulse;
  logic                                        committed_empty;
  logic                                        reissue_claim;
  lq_replay_t                                  reissue;
  amo_sta_req_t                                amo_sta_req;
  logic                                        amo_sta_ready;
  sq_head_t                                    head_info;

  tnl_sq #(
    .SQ_ENTRIES (SQ_ENTRIES),
    .LOAD_PIPES (LOAD_PIPES)
  ) dut (
    .clk_i             (clk),
    .rst_ni            (rst_n),
    .flush_i           (flush),
    .sq_alloc_i        (sq_alloc),
    .sq_head_i         (sq_head),
    .sq_tail_i         (sq_tail),
    .sq_commit_i       (sq_commit),
    .std_valid_i       (std_valid),
    .std_i             (std_in),
    .std_ready_o       (std_ready),
    .sta_i             (sta),
    .sta_done_i        (sta_done),
    .completion_o      (completion),
    .commit_ptr_i      ('0),
    .reissue_claim_o   (reissue_claim),
    .reissue_o         (reissue),
    .amo_sta_req_i     (amo_sta_req),
    .amo_sta_ready_o   (amo_sta_ready),
    .head_o            (head_info),
    .fwd_req_i         (fwd_req),
    .fwd_ppn_i         (fwd_ppn),
    .fwd_rsp_o         (fwd_rsp),
    .commit_o          (commit),
    .commit_ready_i    (commit_ready),
    .release_o         (release_pulse),
    .committed_empty_o (committed_empty)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  // Every queue position is an absolute sequence number. Tags and ages are
  // derived from it, so the model never uses the wrap-bit arithmetic.
  typedef struct {
    bit              valid;
    longint          seq;
    longint          rob;
    bit              atomic;
    bit              rl;
    bit              addr_valid;
    bit              data_valid;
    bit              searched;
    bit              completed;
    bit              exc;
    bit              dirty;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
    int              nbytes;
    logic [43:0]     pa    [8];
    logic [XLEN-1:0] value;
    int              addr_cycle;
  } entry_t;

  typedef struct {
    bit          valid;
    longint      boundary;
    logic [43:0] word_pa;
    logic [7:0]  mask;
    logic [95:0] sees;
    longint      head_seq;
    bit          pred_valid;
    longint      pred_seq;
  } load_t;

  entry_t      m      [];
  longint      head_seq;
  longint      tail_seq;
  longint      commit_seq;
  longint      commit_next;
  longint      flush_rob_seq;
  longint      rob_seq;
  int          cycle;
  int          errors;
  int          alloc_block;
  logic [31:0] page   [PAGES];
  logic [8:0]  offset [OFFSETS];

  load_t       s1     [LOAD_PIPES];
  load_t       s2     [LOAD_PIPES];

  completion_t expect_completion;
  longint      expect_completion_seq;

  // Counters of interesting events
  int n_fwd_bytes;
  int n_block_data;
  int n_block_partial;
  int n_block_atomic;
  int n_full_fwd;
  int n_departed_fwd;
  int n_completions;
  int n_exc_completions;
  int n_commits;
  int n_flushes;
  int n_odd_commits;
  int n_same_cycle;
  int n_resets;
  int n_dirty_passes;
  int n_block_addr;
  int n_pred_loads;
  int n_amo_passes;
  int n_amo_dropped;
  int n_head_atomic;
  int n_head_exc;
  bit first_after_reset;

  // Address pass of an AMO or SC, and the fault cause the head shows
  amo_sta_req_t amo_fired;
  longint       amo_fired_seq;
  int           amo_fired_at;
  exc_cause_e   atomic_cause;
  logic [63:0]  atomic_tval;

  function automatic int slot(longint seq);
    return int'(seq % SQ_ENTRIES);
  endfunction

  function automatic sq_tag_t sq_tag(longint seq);
    sq_tag_t tag;
    tag.idx  = SQ_IDX_BITS'(seq % SQ_ENTRIES);
    tag.wrap = 1'((seq / SQ_ENTRIES) % 2);
    return tag;
  endfunction

  function automatic rob_tag_t rob_tag(longint rob);
    rob_tag_t tag;
    tag.idx  = ROB_IDX_BITS'(rob % ROB_SIZE);
    tag.wrap = 1'((rob / ROB_SIZE) % 2);
    return tag;
  endfunction

  function automatic void fail(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endfunction

  // ===========================================================================
  // Stimulus defaults
  // ===========================================================================
  task automatic idle_inputs();
    flush        = '0;
    sq_alloc     = '0;
    std_valid    = 1'b0;
    std_in       = '0;
    sta          = '0;
    sta.cause    = EXC_STORE_ACCESS;
    sta.attr     = PMA_MEM;
    sta_done     = '0;
    fwd_req      = '0;
    commit_ready = 1'b0;
    amo_sta_req  = '0;
  endtask

  // ===========================================================================
  // Expected outputs from the model
  // ===========================================================================
  function automatic bit head_committed();
    return (head_seq < commit_seq) && m[slot(head_seq)].valid;
  endfunction

  function automatic bit head_to_sb();
    entry_t h;
    h = m[slot(head_seq)];
    return head_committed() && !h.atomic && !h.exc;
  endfunction

  function automatic bit head_leaves();
    return head_committed() && (!head_to_sb() || commit_ready);
  endfunction

  task automatic check_commit();
    entry_t h;
    h = m[slot(head_seq)];
    if (commit.valid !== head_to_sb()) fail($sformatf("commit valid %0b expected %0b", commit.valid, head_to_sb()));
    if (release_pulse !== head_leaves()) fail($sformatf("release %0b expected %0b", release_pulse, head_leaves()));
    if (committed_empty !== (head_seq == commit_seq)) fail("committed_empty");
    if (std_ready !== !first_after_reset) fail("std_ready");
    if (commit.valid && head_to_sb()) begin
      logic [7:0] seen0;
      logic [7:0] seen1;
      seen0 = '0;
      seen1 = '0;
      if (commit.barrier !== h.rl) fail("commit barrier");
      if (commit.attr !== PMA_MEM) fail("commit attr");
      for (int k = 0; k < h.nbytes; k++) begin
        logic [40:0] word;
        int          lane;
        word = h.pa[k][43:3];
        lane = int'(h.pa[k][2:0]);
        if (commit.part0.valid && commit.part0.word == word && commit.part0.mask[lane]) begin
          seen0[lane] = 1'b1;
          if (commit.data0[8*lane+:8] !== h.value[8*k+:8]) fail($sformatf("commit data0 byte %0d", k));
        end else if (commit.part1.valid && commit.part1.word == word && commit.part1.mask[lane]) begin
          seen1[lane] = 1'b1;
          if (commit.data1[8*lane+:8] !== h.value[8*k+:8]) fail($sformatf("commit data1 byte %0d", k));
        end else begin
          fail($sformatf("commit misses byte %0d of store %0d", k, h.seq));
        end
      end
      if (!commit.part0.valid || seen0 !== commit.part0.mask) fail("commit part0 mask");
      if (commit.part1.valid && seen1 !== commit.part1.mask) fail("commit part1 mask");
      if (!commit.part1.valid && seen1 != 0) fail("commit part1 missing");
    end
  endtask

  // S1 snapshot of the entries a load may forward from
  task automatic load_s1(int p);
    s1[p].valid = fwd_req[p].valid;
    s1[p].head_seq = head_seq;
    s1[p].sees = '0;
    for (int e = 0; e < SQ_ENTRIES; e++) begin
      s1[p].sees[e] = m[e].valid && m[e].addr_valid && !m[e].exc
                   && m[e].seq >= head_seq && m[e].seq < s1[p].boundary;
    end
  endtask

  // S2: per byte the youngest older store with a known address
  task automatic check_load(int p);
    longint src    [8];
    bit     has    [8];
    logic [7:0] supplied;
    bit     any_atomic;
    bit     any_no_data;
    longint youngest_src;
    longint oldest_src;
    longint youngest_no_data;
    fwd_block_e block;
    longint block_seq;
    sq_fwd_rsp_t rsp;

    rsp = fwd_rsp[p];
    supplied = '0;
    any_atomic = 0;
    any_no_data = 0;
    youngest_src = -1;
    oldest_src = -1;
    youngest_no_data = -1;
    for (int b = 0; b < 8; b++) begin
      logic [43:0] pa;
      has[b] = 0;
      src[b] = -1;
      if (!s2[p].mask[b]) continue;
      pa = s2[p].word_pa | 44'(b);
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (!s2[p].sees[e]) continue;
        for (int k = 0; k < m[e].nbytes; k++) begin
          if (m[e].pa[k] == pa && m[e].seq > src[b]) begin
            src[b] = m[e].seq;
            has[b] = 1;
          end
        end
      end
      if (has[b]) begin
        entry_t s;
        s = m[slot(src[b])];
        supplied[b] = 1'b1;
        if (s.atomic) any_atomic = 1;
        if (!s.data_valid) begin
          any_no_data = 1;
          if (src[b] > youngest_no_data) youngest_no_data = src[b];
        end
        if (src[b] > youngest_src) youngest_src = src[b];
        if (oldest_src < 0 || src[b] < oldest_src) oldest_src = src[b];
        if (src[b] < head_seq) n_departed_fwd++;
      end
    end

    block = FWD_BLOCK_NONE;
    block_seq = -1;
    if (s2[p].pred_valid) n_pred_loads++;
    if (any_atomic) begin
      block = FWD_BLOCK_ATOMIC;
      block_seq = youngest_src;
    end else if (supplied != 0 && supplied != s2[p].mask) begin
      block = FWD_BLOCK_PARTIAL;
      block_seq = youngest_src;
    end else if (any_no_data) begin
      block = FWD_BLOCK_DATA;
      block_seq = youngest_no_data;
    end else if (s2[p].pred_valid && s2[p].pred_seq < s2[p].boundary) begin
      // The named store or any older one without an address blocks, naming the youngest such
      for (longint q = s2[p].pred_seq; q >= head_seq; q--) begin
        if (m[slot(q)].valid && m[slot(q)].seq == q && !m[slot(q)].addr_valid) begin
          block = FWD_BLOCK_ADDR;
          block_seq = q;
          break;
        end
      end
    end

    if (errors < 3 && (rsp.mask !== supplied || rsp.block !== block)) begin
      $display("load pipe %0d word %011x mask %02x boundary %0d head at S1 %0d", p, s2[p].word_pa, s2[p].mask,
               s2[p].boundary, s2[p].head_seq);
      for (int e = 0; e < SQ_ENTRIES; e++) begin
        if (s2[p].sees[e]) $display("  seq %0d atomic %0b data %0b bytes %0d pa0 %011x", m[e].seq, m[e].atomic,
                                    m[e].data_valid, m[e].nbytes, m[e].pa[0]);
      end
    end
    if (rsp.mask !== supplied) fail($sformatf("pipe %0d fwd mask %02x expected %02x", p, rsp.mask, supplied));
    if (rsp.src_valid !== (supplied != 0)) fail($sformatf("pipe %0d src_valid", p));
    if (supplied != 0 && rsp.src_oldest !== sq_tag(oldest_src)) fail($sformatf("pipe %0d src_oldest", p));
    if (rsp.block !== block) fail($sformatf("pipe %0d block %0d expected %0d", p, rsp.block, block));
    if (block != FWD_BLOCK_NONE && rsp.block_sq !== sq_tag(block_seq)) fail($sformatf("pipe %0d block_sq", p));
    for (int b = 0; b < 8; b++) begin
      if (has[b] && m[slot(src[b])].data_valid && !m[slot(src[b])].atomic) begin
        entry_t s;
        logic [7:0] want;
        s = m[slot(src[b])];
        want = 'x;
        for (int k = 0; k < s.nbytes; k++) begin
          if (s.pa[k] == (s2[p].word_pa | 44'(b))) want = s.value[8*k+:8];
        end
        if (rsp.data[8*b+:8] !== want) fail($sformatf("pipe %0d fwd byte %0d %02x expected %02x", p, b, rsp.data[8*b+:8], want));
        n_fwd_bytes++;
      end
    end
    case (block)
      FWD_BLOCK_DATA:    n_block_data++;
      FWD_BLOCK_PARTIAL: n_block_partial++;
      FWD_BLOCK_ATOMIC:  n_block_atomic++;
      FWD_BLOCK_ADDR:    n_block_addr++;
      default:           if (supplied == s2[p].mask && supplied != 0) n_full_fwd++;
    endcase
  endtask

  // Head entry as the atomics unit sees it, and the address-pass claim
  task automatic check_head();
    entry_t h;
    bit     want_valid;
    h = m[slot(head_seq)];
    want_valid = h.valid && h.seq == head_seq && head_seq < tail_seq && h.atomic;
    if (amo_sta_ready !== (!reissue_claim && !first_after_reset)) fail("amo_sta_ready");
    if (head_info.valid !== want_valid) fail($sformatf("head valid %0b expected %0b", head_info.valid, want_valid));
    if (want_valid) begin
      n_head_atomic++;
      if (head_info.sq !== sq_tag(head_seq)) fail("head tag");
      if (head_info.addr_done !== (h.addr_valid && !h.dirty && (h.searched || h.exc))) fail("head addr_done");
      if (head_info.data_valid !== h.data_valid) fail("head data_valid");
      if (h.data_valid && head_info.data !== h.value) fail("head data not as issued");
      if (head_info.exc !== (h.addr_valid && h.exc)) fail("head exc");
      if (h.addr_valid && h.exc) begin
        n_head_exc++;
        if (head_info.cause !== atomic_cause || head_info.tval !== atomic_tval) fail("head cause or tval");
      end
    end
    if (amo_fired_at >= 0 && cycle == amo_fired_at + 1 && reissue_claim !== 1'b1) fail("address pass not claimed");
    if (amo_fired_at >= 0 && cycle == amo_fired_at + 2) begin
      bit live;
      live = m[slot(amo_fired_seq)].valid && m[slot(amo_fired_seq)].seq == amo_fired_seq;
      if (reissue.valid !== live) fail($sformatf("address pass valid %0b expected %0b", reissue.valid, live));
      if (live && (reissue.sq !== amo_fired.sq || reissue.rob !== amo_fired.rob || reissue.vaddr !== amo_fired.vaddr
                   || reissue.size !== amo_fired.size)) fail("address pass fields");
      if (live) n_amo_passes++;
      else n_amo_dropped++;
    end
  endtask

  // Completion chosen in this cycle, reported in the next
  task automatic choose_completion();
    expect_completion = '0;
    expect_completion_seq = -1;
    if (sta.valid && sta.exc) begin
      entry_t s;
      s = m[sta.sq.idx];
      if (s.valid && sq_tag(s.seq) == sta.sq && !s.atomic && !killed(s)) begin
        expect_completion.valid = 1'b1;
        expect_completion.rob   = rob_tag(s.rob);
        expect_completion.exc   = 1'b1;
        expect_completion.cause = sta.cause;
        expect_completion.tval  = sta.tval;
        expect_completion_seq   = s.seq;
        return;
      end
    end
    for (longint q = head_seq; q < tail_seq; q++) begin
      entry_t s;
      bit     done_now;
      s = m[slot(q)];
      done_now = sta_done.valid && sta_done.sq == sq_tag(q);
      if (s.valid && s.seq == q && !s.atomic && !s.completed && !s.exc && !s.dirty && s.addr_valid
          && s.data_valid && (s.searched || done_now) && !killed(s)) begin
        expect_completion.valid = 1'b1;
        expect_completion.rob   = rob_tag(s.rob);
        expect_completion_seq   = q;
        return;
      end
    end
  endtask

  function automatic bit killed(entry_t s);
    return flush.valid && s.valid && s.seq >= commit_seq && s.rob >= flush_rob_seq;
  endfunction

  task automatic check_completion(completion_t want);
    if (completion.valid !== want.valid) begin
      fail($sformatf("completion valid %0b expected %0b", completion.valid, want.valid));
    end else if (want.valid) begin
      if (completion.rob !== want.rob) fail("completion rob");
      if (completion.exc !== want.exc) fail("completion exc");
      if (want.exc && (completion.cause !== want.cause || completion.tval !== want.tval)) fail("completion cause");
    end
  endtask

  // ===========================================================================
  // Model update at the clock edge
  // ===========================================================================
  task automatic model_edge();
    longint first_killed;
    bit     leaves;

    leaves = head_leaves();
    first_after_reset = 0;
    if (leaves) begin
      if (head_to_sb()) n_commits++;
      m[slot(head_seq)].valid = 0;
    end

    // Flush
    first_killed = tail_seq;
    if (flush.valid) begin
      n_flushes++;
      for (longint q = tail_seq - 1; q >= commit_seq && q >= head_seq; q--) begin
        if (m[slot(q)].valid && m[slot(q)].rob >= flush_rob_seq) begin
          m[slot(q)].valid = 0;
          first_killed = q;
        end
      end
    end

    // Writes to live entries. An address pass restarts the LQ search.
    if (sta_done.valid) begin
      entry_t s;
      s = m[sta_done.sq.idx];
      if (s.valid && sq_tag(s.seq) == sta_done.sq) m[sta_done.sq.idx].searched = 1;
    end
    if (sta.valid) begin
      entry_t s;
      s = m[sta.sq.idx];
      if (s.valid && sq_tag(s.seq) == sta.sq) begin
        if (s.dirty) n_dirty_passes++;
        if (s.atomic && sta.exc) begin
          atomic_cause = sta.cause;
          atomic_tval  = sta.tval;
        end
        m[sta.sq.idx].addr_valid = 1;
        m[sta.sq.idx].exc        = sta.exc;
        m[sta.sq.idx].dirty      = sta.dirty_wait;
        m[sta.sq.idx].searched   = 0;
        m[sta.sq.idx].addr_cycle = cycle;
        if (std_valid && std_in.sq == sta.sq) n_same_cycle++;
      end
    end
    if (std_valid) begin
      entry_t s;
      s = m[std_in.sq.idx];
      if (s.valid && sq_tag(s.seq) == std_in.sq) m[std_in.sq.idx].data_valid = 1;
    end
    if (expect_completion_seq >= 0) m[slot(expect_completion_seq)].completed = 1;

    // New entries
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (sq_alloc[k].valid) begin
        longint q;
        q = alloc_seq[k];
        if (!(flush.valid && alloc_rob[k] >= flush_rob_seq)) begin
          m[slot(q)].valid      = 1;
          m[slot(q)].seq        = q;
          m[slot(q)].rob        = alloc_rob[k];
          m[slot(q)].atomic     = (sq_alloc[k].uop_type != UOP_STORE);
          m[slot(q)].rl         = sq_alloc[k].rl;
          m[slot(q)].addr_valid = 0;
          m[slot(q)].data_valid = 0;
          m[slot(q)].searched   = 0;
          m[slot(q)].completed  = 0;
          m[slot(q)].exc        = 0;
          m[slot(q)].dirty      = 0;
          m[slot(q)].nbytes     = pending_bytes[k];
          m[slot(q)].pa         = pending_pa[k];
          m[slot(q)].value      = pending_value[k];
        end else begin
          if (q < first_killed) first_killed = q;
        end
      end
    end

    if (leaves) head_seq++;
    // The ROB reuses the indices of killed ops, which keeps every live tag
    // within one ROB lap of the others.
    if (flush.valid) begin
      tail_seq    = first_killed;
      alloc_block = 3;
      rob_seq     = flush_rob_seq - 1;
    end
    commit_seq = commit_next;
  endtask

  // Store contents chosen at allocation, written later through STA and STD
  longint      alloc_seq     [DISPATCH_WIDTH];
  longint      alloc_rob     [DISPATCH_WIDTH];
  int          pending_bytes [DISPATCH_WIDTH];
  logic [43:0] pending_pa    [DISPATCH_WIDTH][8];
  logic [XLEN-1:0] pending_value [DISPATCH_WIDTH];

  // ===========================================================================
  // One cycle
  // ===========================================================================
  // Inputs are set one time unit after the edge. Outputs are checked and the
  // model advanced on the values the DUT sees at the next edge.
  task automatic tick();
    #2;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (s2[p].valid) check_load(p);
    end
    check_commit();
    check_head();
    if (amo_sta_req.valid && amo_sta_ready) begin
      amo_fired    = amo_sta_req;
      amo_fired_at = cycle;
    end
    check_completion(expect_completion);
    choose_completion();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if (fwd_req[p].valid) load_s1(p);
      else s1[p].valid = 0;
    end
    @(posedge clk);
    #1;
    cycle++;
    model_edge();
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s2[p] = s1[p];
      s1[p].valid = 0;
    end
    if (alloc_block > 0) alloc_block--;
    idle_inputs();
    sq_head   = sq_tag(head_seq);
    sq_tail   = sq_tag(tail_seq);
    sq_commit = sq_tag(commit_seq);
    for (int p = 0; p < LOAD_PIPES; p++) begin
      fwd_ppn[p] = s2[p].word_pa[43:12];
    end
  endtask

  // ===========================================================================
  // Stimulus helpers
  // ===========================================================================
  task automatic make_store(int k, logic [31:0] ppn, logic [8:0] off, int first, int size);
    int linear;
    pending_bytes[k] = size;
    pending_value[k] = {$urandom, $urandom};
    for (int i = 0; i < 8; i++) pending_pa[k][i] = '0;
    for (int i = 0; i < size; i++) begin
      linear = int'(off) * 8 + first + i;
      if (linear >= 4096) begin
        pending_pa[k][i] = {page[(ppn == page[0]) ? 1 : 0], 12'(linear - 4096)};
      end else begin
        pending_pa[k][i] = {ppn, 12'(linear)};
      end
    end
  endtask

  task automatic random_store(int k);
    int sizes [4] = '{1, 2, 4, 8};
    make_store(k, page[$urandom_range(PAGES - 1)], offset[$urandom_range(OFFSETS - 1)],
               $urandom_range(7), sizes[$urandom_range(3)]);
  endtask

  task automatic alloc(int k, uop_type_e uop_type, bit rl);
    sq_alloc[k].valid    = 1'b1;
    sq_alloc[k].sq       = sq_tag(tail_seq);
    sq_alloc[k].uop_type = uop_type;
    sq_alloc[k].rl       = rl;
    rob_seq              = rob_seq + 1 + $urandom_range(2);
    sq_alloc[k].rob      = rob_tag(rob_seq);
    alloc_seq[k]         = tail_seq;
    alloc_rob[k]         = rob_seq;
    tail_seq++;
    sq_tail = sq_tag(tail_seq);
  endtask

  task automatic drive_sta(longint q, bit exc, bit dirty = 1'b0);
    entry_t s;
    logic [40:0] word0;
    s = m[slot(q)];
    word0 = s.pa[0][43:3];
    sta.valid = 1'b1;
    sta.sq    = sq_tag(q);
    sta.rob   = rob_tag(s.rob);
    sta.attr  = PMA_MEM;
    sta.exc   = exc;
    sta.dirty_wait = dirty && !exc;
    sta.cause = exc ? (($urandom_range(1) != 0) ? EXC_STORE_PAGE : EXC_STORE_ACCESS) : EXC_STORE_ACCESS;
    sta.tval  = exc ? {$urandom, $urandom} : '0;
    sta.part0.valid = 1'b1;
    sta.part0.word  = word0;
    sta.part0.mask  = '0;
    sta.part1       = '0;
    for (int i = 0; i < s.nbytes; i++) begin
      if (s.pa[i][43:3] == word0) begin
        sta.part0.mask[s.pa[i][2:0]] = 1'b1;
      end else begin
        sta.part1.valid = 1'b1;
        sta.part1.word  = s.pa[i][43:3];
        sta.part1.mask[s.pa[i][2:0]] = 1'b1;
      end
    end
  endtask

  task automatic drive_std(longint q);
    std_valid   = 1'b1;
    std_in.sq   = sq_tag(q);
    std_in.data = m[slot(q)].value;
  endtask

  task automatic drive_load(int p, longint boundary, logic [31:0] ppn, logic [8:0] off, logic [7:0] mask);
    fwd_req[p].valid    = 1'b1;
    fwd_req[p].sq       = sq_tag(boundary);
    fwd_req[p].word_off = off;
    fwd_req[p].mask     = mask;
    s1[p].boundary      = boundary;
    s1[p].word_pa       = {ppn, off, 3'b000};
    s1[p].mask          = mask;
    s1[p].pred_valid    = 0;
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

  // ===========================================================================
  // Random traffic
  // ===========================================================================
  int p_alloc;
  int p_sta;
  int p_std;
  int p_load;
  int p_ready;
  int p_flush;

  task automatic random_cycle(bit traffic);
    longint live [$];
    int     n;

    // Allocation of up to four
    if (traffic && alloc_block == 0) begin
      n = $urandom_range(4);
      for (int k = 0; k < n; k++) begin
        if (tail_seq - head_seq < SQ_ENTRIES && $urandom_range(99) < p_alloc) begin
          random_store(k);
          alloc(k, ($urandom_range(19) == 0) ? (($urandom_range(1) != 0) ? UOP_AMO : UOP_SC) : UOP_STORE,
                $urandom_range(7) == 0);
        end
      end
    end

    // STA, STD and search done on live entries
    live = {};
    for (longint q = head_seq; q < tail_seq; q++) begin
      if (m[slot(q)].valid && m[slot(q)].seq == q) live.push_back(q);
    end
    if (live.size() > 0) begin
      longint q;
      q = live[$urandom_range(live.size() - 1)];
      if (!m[slot(q)].addr_valid && $urandom_range(99) < p_sta) begin
        drive_sta(q, $urandom_range(39) == 0, $urandom_range(9) == 0);
      end else if (m[slot(q)].dirty && $urandom_range(99) < p_sta / 2) begin
        drive_sta(q, $urandom_range(9) == 0);
      end
      if ($urandom_range(3) != 0) q = live[$urandom_range(live.size() - 1)];
      if (!m[slot(q)].data_valid && $urandom_range(99) < p_std) drive_std(q);
      q = live[$urandom_range(live.size() - 1)];
      if (m[slot(q)].addr_valid && !m[slot(q)].searched && m[slot(q)].addr_cycle + 1 < cycle
          && !(sta.valid && sta.sq == sq_tag(q))
          && $urandom_range(1) != 0) begin
        sta_done.valid = 1'b1;
        sta_done.sq    = sq_tag(q);
      end
    end

    // Loads with random boundaries, some with a predicted store
    for (int p = 0; p < LOAD_PIPES; p++) begin
      if ($urandom_range(99) < p_load) begin
        drive_load(p, head_seq + $urandom_range(int'(tail_seq - head_seq)),
                   page[$urandom_range(PAGES - 1)], offset[$urandom_range(OFFSETS - 1)], random_mask());
        s1[p].pred_valid = 0;
        if ($urandom_range(2) == 0) begin
          longint pred;
          pred = head_seq - 2 + $urandom_range(int'(tail_seq - head_seq) + 3);
          if (pred < 0) pred = 0;
          fwd_req[p].pred_valid = 1'b1;
          fwd_req[p].pred_sq    = sq_tag(pred);
          s1[p].pred_valid      = 1;
          s1[p].pred_seq        = pred;
        end
      end
    end

    // Address pass of an AMO or SC without an address
    if (live.size() > 0 && $urandom_range(99) < 15) begin
      longint q;
      q = live[$urandom_range(live.size() - 1)];
      if (m[slot(q)].atomic && !m[slot(q)].addr_valid) begin
        amo_sta_req.valid = 1'b1;
        amo_sta_req.sq    = sq_tag(q);
        amo_sta_req.rob   = rob_tag(m[slot(q)].rob);
        amo_sta_req.vaddr = {$urandom, $urandom};
        amo_sta_req.size  = mem_size_e'($urandom_range(2, 3));
        amo_fired_seq     = q;
      end
    end

    commit_ready = ($urandom_range(99) < p_ready);

    // Commit pointer: completed stores and atomics after a while; an exception traps
    for (int k = 0; k < RETIRE_WIDTH && commit_next < tail_seq; k++) begin
      entry_t s;
      s = m[slot(commit_next)];
      if (!s.valid) break;
      if (s.exc && s.completed) begin
        if ($urandom_range(4) == 0) begin
          n_odd_commits++;
          commit_next++;
          continue;
        end
        flush.valid   = 1'b1;
        flush.rob     = rob_tag(s.rob);
        flush_rob_seq = s.rob;
        break;
      end
      if ((s.atomic && s.addr_valid && s.data_valid && $urandom_range(3) == 0) ||
          (!s.atomic && s.completed && $urandom_range(3) != 0)) begin
        commit_next++;
      end else begin
        break;
      end
    end

    // Random partial flush or kill
    if (!flush.valid && traffic && $urandom_range(999) < p_flush) begin
      longint victims [$];
      victims = {};
      for (longint q = commit_next; q < tail_seq; q++) begin
        if (m[slot(q)].valid) victims.push_back(q);
      end
      flush.valid = 1'b1;
      if (victims.size() == 0) begin
        flush_rob_seq = rob_seq + 1;
      end else begin
        longint v;
        v = victims[$urandom_range(victims.size() - 1)];
        flush_rob_seq = m[slot(v)].rob - ((v > commit_next) ? $urandom_range(1) : 0);
      end
      flush.rob = rob_tag(flush_rob_seq);
    end
  endtask

  // ===========================================================================
  // Directed: two older partial stores, one with an unresolved address
  // ===========================================================================
  task automatic run_corner_case();
    longint sa;
    longint sb;
    longint sc;
    logic [31:0] ppn;
    logic [8:0]  off;

    ppn = page[0];
    off = offset[1];

    // Sa to bytes 4..7, Sb unknown, Sc to bytes 0..3
    make_store(0, ppn, off, 4, 4);
    alloc(0, UOP_STORE, 1'b0);
    make_store(1, ppn, off, 4, 4);
    alloc(1, UOP_STORE, 1'b0);
    make_store(2, ppn, off, 0, 4);
    alloc(2, UOP_STORE, 1'b0);
    sa = alloc_seq[0];
    sb = alloc_seq[1];
    sc = alloc_seq[2];
    tick();
    tick();
    drive_sta(sa, 1'b0);
    drive_std(sa);
    tick();
    drive_sta(sc, 1'b0);
    drive_std(sc);
    tick();
    tick();

    // The load takes bytes 4..7 from Sa and 0..3 from Sc
    drive_load(0, tail_seq, ppn, off, 8'hff);
    tick();
    tick();

    // Only Sa below the load: partial, wait on Sa
    drive_load(0, sb, ppn, off, 8'hff);
    tick();
    tick();

    // Sb resolves without data: the load now waits on its data
    drive_sta(sb, 1'b0);
    tick();
    drive_load(0, tail_seq, ppn, off, 8'hff);
    tick();
    tick();
    drive_std(sb);
    tick();
    drive_load(0, tail_seq, ppn, off, 8'hf0);
    tick();
    tick();

    // Retire all three
    for (int i = 0; i < 40; i++) begin
      sta_done.valid = 1'b1;
      sta_done.sq    = sq_tag(sa + (i % 3));
      commit_ready   = 1'b1;
      while (commit_next < tail_seq && m[slot(commit_next)].completed) commit_next++;
      tick();
    end
    if (head_seq != tail_seq) fail("corner case stores did not leave");
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // Called one time unit after an edge. Every entry is lost, and the first
  // cycle after the reset ends carries traffic again.
  task automatic mid_reset();
    idle_inputs();
    rst_n = 1'b0;
    #1;
    if (std_ready !== 1'b0 || commit.valid !== 1'b0 || release_pulse !== 1'b0 || completion.valid !== 1'b0
        || amo_sta_ready !== 1'b0 || head_info.valid !== 1'b0) begin
      fail("outputs active in reset");
    end
    repeat (2) @(posedge clk);
    #1;
    rst_n = 1'b1;
    cycle += 2;
    for (int e = 0; e < SQ_ENTRIES; e++) m[e].valid = 0;
    head_seq = 0;
    tail_seq = 0;
    commit_seq = 0;
    commit_next = 0;
    alloc_block = 0;
    expect_completion = '0;
    expect_completion_seq = -1;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s1[p].valid = 0;
      s2[p].valid = 0;
    end
    sq_head = '0;
    sq_tail = '0;
    sq_commit = '0;
    first_after_reset = 1;
    amo_fired_at = -1;
    n_resets++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  initial begin : main
    int unsigned seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));

    m = new[SQ_ENTRIES];
    for (int e = 0; e < SQ_ENTRIES; e++) m[e].valid = 0;
    for (int i = 0; i < PAGES; i++) page[i] = $urandom;
    offset = '{9'h000, 9'h010, 9'h011, 9'h1ff};
    head_seq = 0;
    tail_seq = 0;
    commit_seq = 0;
    commit_next = 0;
    rob_seq = 0;
    cycle = 0;
    errors = 0;
    alloc_block = 0;
    first_after_reset = 0;
    flush_rob_seq = 0;
    expect_completion = '0;
    expect_completion_seq = -1;
    amo_fired_at = -1;
    atomic_cause = EXC_STORE_ACCESS;
    atomic_tval = '0;
    for (int p = 0; p < LOAD_PIPES; p++) begin
      s1[p].valid = 0;
      s2[p].valid = 0;
      s1[p].pred_valid = 0;
    end
    idle_inputs();
    sq_head = '0;
    sq_tail = '0;
    sq_commit = '0;
    fwd_ppn = '0;

    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;
    @(posedge clk);
    #1;

    run_corner_case();

    // Random phases with different pressure
    for (int phase = 0; phase < 4; phase++) begin
      p_alloc = (phase == 1) ? 90 : 60;
      p_sta   = (phase == 2) ? 20 : 60;
      p_std   = (phase == 2) ? 20 : 50;
      p_load  = 80;
      p_ready = (phase == 3) ? 30 : 80;
      p_flush = (phase == 0) ? 5 : 15;
      if (phase >= 2) mid_reset();
      for (int i = 0; i < CYCLES / 4; i++) begin
        random_cycle(1'b1);
        tick();
      end
    end

    // Drain: everything left completes and commits
    p_sta = 100;
    p_std = 100;
    p_ready = 100;
    p_load = 50;
    for (int i = 0; i < 40 * SQ_ENTRIES && head_seq != tail_seq; i++) begin
      random_cycle(1'b0);
      tick();
    end
    if (head_seq != tail_seq) fail("queue did not drain");

    $display("sq %0d pipes %0d: commits %0d completions %0d (exc %0d) flushes %0d odd commits %0d resets %0d",
             SQ_ENTRIES, LOAD_PIPES, n_commits, n_completions, n_exc_completions, n_flushes, n_odd_commits,
             n_resets);
    $display("fwd bytes %0d full %0d block data %0d partial %0d atomic %0d departed %0d same-cycle sta/std %0d",
             n_fwd_bytes, n_full_fwd, n_block_data, n_block_partial, n_block_atomic, n_departed_fwd, n_same_cycle);
    $display("stores passed again after waiting for D %0d", n_dirty_passes);
    $display("predicted loads %0d blocked on the address %0d, AMO passes %0d (dropped %0d), head atomics %0d (exc %0d)",
             n_pred_loads, n_block_addr, n_amo_passes, n_amo_dropped, n_head_atomic, n_head_exc);
    if (n_block_data == 0 || n_block_partial == 0 || n_block_atomic == 0 || n_full_fwd == 0
        || n_commits == 0 || n_flushes == 0 || n_exc_completions == 0 || n_departed_fwd == 0
        || n_dirty_passes == 0 || n_block_addr == 0 || n_amo_passes == 0 || n_head_atomic == 0
        || n_head_exc == 0) begin
      fail("a stimulus class never occurred");
    end
    if (errors == 0) $display("TEST PASSED tb_sq");
    else $display("TEST FAILED tb_sq: %0d errors", errors);
    $finish;
  end

  // Completion counters
  always @(posedge clk) begin
    if (rst_n && completion.valid) begin
      n_completions++;
      if (completion.exc) n_exc_completions++;
    end
  end

  initial begin : watchdog
    repeat (WATCHDOG) @(posedge clk);
    $display("TEST FAILED tb_sq: watchdog");
    $finish;
  end

endmodule
