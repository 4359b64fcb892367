// =============================================================================
// tb_pipe.sv : load and store-address pipe unit test
// =============================================================================

module tb_pipe;
  import tnl_pkg::*;

  // Queue sizes only set the range of the tags the pipe compares
  parameter int unsigned LQ_ENTRIES = 64;
  parameter int unsigned SQ_ENTRIES = 48;

  localparam int unsigned WATCHDOG = 200000;
  localparam int unsigned LOAD_OPS = 20000;
  localparam logic [26:0] FAULT_VPN = 27'd6;

  // ===========================================================================
  // Clock, reset, random source
  // ===========================================================================
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  logic [63:0] rng_state = 64'd1;

  function automatic int unsigned rnd32();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state[47:16];
  endfunction

  function automatic int unsigned rnd(int unsigned lo, int unsigned hi);
    return lo + (rnd32() % (hi - lo + 1));
  endfunction

  function automatic logic [63:0] rnd64();
    return {rnd32(), rnd32()};
  endfunction

  int unsigned cycle;
  int unsigned errors;
  int unsigned checks;

  always @(posedge clk) cycle <= cycle + 1;

  function automatic void fail(string msg);
    errors++;
    if (errors < 30) $display("ERROR cycle %0d: %s", cycle, msg);
  endfunction

  initial begin
    #(WATCHDOG * 10);
    $display("TEST FAILED tb_pipe: watchdog");
    $finish;
  end

  // ===========================================================================
  // Load pipe
  // ===========================================================================
  flush_t                       flush;
  logic                         issue_valid;
  issue_load_t                  issue_load;
  logic                         issue_ready;
  logic                         replay_claim;
  lq_replay_t                   replay;
  uop_type_e                    replay_uop;
  lq_replay_t                   replay_to_dut;

  always_comb begin
    replay_to_dut          = replay;
    replay_to_dut.uop_type = replay_uop;
  end
  lq_barrier_t                  barrier;
  lq_tag_t                      pred_lq;
  store_pred_t                  pred;
  lq_issue_upd_t                issue_upd;
  lq_probe_t                    probe;
  lq_result_t                   result;
  dtlb_req_t                    dtlb_req;
  dtlb_rsp_t                    dtlb_rsp;
  pmp_req_t                     pmp_req;
  pmp_rsp_t                     pmp_rsp;
  dc_load_req_t                 dc_req;
  logic                         dc_gnt;
  logic          [PPN_BITS-1:0] dc_ppn;
  dc_load_rsp_t                 dc_rsp;
  fwd_req_t                     fwd_req;
  logic          [PPN_BITS-1:0] fwd_ppn;
  sq_fwd_rsp_t                  sq_fwd;
  sb_fwd_rsp_t                  sb_fwd;
  miss_req_t                    miss_req;
  miss_rsp_t                    miss_rsp;
  sta_update_t                  load_sta;
  wakeup_t                      wakeup;
  writeback_t                   writeback;
  completion_t                  completion;

  tnl_pipe #(
      .PIPE_ID (0),
      .IS_STORE(1'b0)
  ) u_load (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       (flush),
      .commit_ptr_i  ('0),
      .issue_valid_i (issue_valid),
      .issue_load_i  (issue_load),
      .issue_sta_i   ('0),
      .issue_ready_o (issue_ready),
      .replay_claim_i(replay_claim),
      .replay_i      (replay_to_dut),
      .barrier_i     (barrier),
      .pred_lq_o     (pred_lq),
      .pred_i        (pred),
      .issue_upd_o   (issue_upd),
      .probe_o       (probe),
      .result_o      (result),
      .order_cancel_i(1'b0),
      .dtlb_req_o    (dtlb_req),
      .dtlb_rsp_i    (dtlb_rsp),
      .pmp_req_o     (pmp_req),
      .pmp_rsp_i     (pmp_rsp),
      .dc_req_o      (dc_req),
      .dc_gnt_i      (dc_gnt),
      .dc_ppn_o      (dc_ppn),
      .dc_rsp_i      (dc_rsp),
      .fwd_req_o     (fwd_req),
      .fwd_ppn_o     (fwd_ppn),
      .sq_fwd_i      (sq_fwd),
      .sb_fwd_i      (sb_fwd),
      .miss_req_o    (miss_req),
      .miss_rsp_i    (miss_rsp),
      .sta_o         (load_sta),
      .wakeup_o      (wakeup),
      .writeback_o   (writeback),
      .completion_o  (completion)
  );

  // ===========================================================================
  // Reference pipeline
  // ===========================================================================
  typedef struct packed {
    bit           valid;
    uop_type_e    uop;
    lq_tag_t      lq;
    sq_tag_t      sq;
    rob_tag_t     rob;
    logic [7:0]   dest;
    logic [63:0]  va;
    logic [2:0]   offset;
    mem_size_e    size;
    bit           sign;
    bit           fp;
    bit           split;
    bit           part;
    bit           bounce;
    bit           exc_in;
    exc_cause_e   cause_in;
    logic [63:0]  tval_in;
    bit           done;
    bit           wb;
    logic [63:0]  data;
    store_pred_t  pred;
    lq_barrier_t  bar;
    bit           bar_block;
    dtlb_rsp_t    tlb;
    bit           gnt;
    dc_load_rsp_t dc;
    sq_fwd_rsp_t  sqf;
    sb_fwd_rsp_t  sbf;
    pmp_rsp_t     pmp;
    miss_rsp_t    mr;
    bit           woken;
  } rec_t;

  typedef struct packed {
    bit           ok;
    bit           exc;
    exc_cause_e   cause;
    logic [63:0]  tval;
    wait_reason_e reason;
    logic [6:0]   id;
    bit           miss;
    bit           io;
    logic [63:0]  word;
    bit           fwd_valid;
    sq_tag_t      fwd_oldest;
    bit           read_memory;
    bit           translated;
  } outcome_t;

  rec_t s0, s1, s2, s3;
  outcome_t    hold;
  bit          exp_ready;

  // Expected WB outputs
  writeback_t  exp_wb;
  completion_t exp_cmp;
  lq_result_t  exp_res;

  function automatic logic [7:0] rec_mask(rec_t r);
    logic [15:0] m = 16'(((17'd1 << (17'd1 << r.size)) - 17'd1) << r.offset);
    return r.part ? m[15:8] : m[7:0];
  endfunction

  function automatic bit crosses(logic [2:0] offset, mem_size_e size);
    return int'(offset) + (1 << size) > 8;
  endfunction

  function automatic bit misaligned(logic [2:0] offset, mem_size_e size);
    return (int'(offset) % (1 << size)) != 0;
  endfunction

  function automatic logic [31:0] page_ppn(logic [26:0] vpn);
    return {5'h15, vpn} ^ 32'h0003_0c00;
  endfunction

  function automatic logic killed(rec_t r, flush_t f);
    if (!r.valid || !f.valid) return 0;
    if (r.rob.wrap == f.rob.wrap) return r.rob.idx >= f.rob.idx;
    return r.rob.idx < f.rob.idx;
  endfunction

  // Op classes: a plain load, an AMO, LR or SC, and a head result
  function automatic bit plain(rec_t r);
    return !r.done && r.uop == UOP_LOAD;
  endfunction

  function automatic bit head(rec_t r);
    return !r.done && (r.uop == UOP_AMO || r.uop == UOP_LR || r.uop == UOP_SC);
  endfunction

  function automatic bit store_kind(rec_t r);
    return r.uop == UOP_AMO || r.uop == UOP_SC;
  endfunction

  function automatic access_e rec_access(rec_t r);
    return store_kind(r) ? ACCESS_AMO : ACCESS_LOAD;
  endfunction

  function automatic bit head_misaligned(rec_t r);
    return head(r) && !r.exc_in && misaligned(r.offset, r.size);
  endfunction

  function automatic bit looks_up(rec_t r);
    return r.valid && !r.done && !r.exc_in && !r.bounce && !head_misaligned(r);
  endfunction

  function automatic bit translated(rec_t r);
    return looks_up(r) && !r.bar_block && r.tlb.hit;
  endfunction

  // Outcome of one pass at the end of S3, written from the port contract
  function automatic outcome_t outcome(rec_t r);
    outcome_t o;
    logic [7:0] need = rec_mask(r);
    logic [7:0] from_sq, from_sb, from_dc;
    exc_cause_e page = store_kind(r) ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
    exc_cause_e access = store_kind(r) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
    o = '0;
    o.translated = translated(r);
    from_sq = plain(r) ? r.sqf.mask & need : 8'd0;
    from_sb = plain(r) ? r.sbf.mask & need & ~from_sq : 8'd0;
    from_dc = need & ~from_sq & ~from_sb;
    for (int b = 0; b < 8; b++) begin
      o.word[b*8+:8] = from_sq[b] ? r.sqf.data[b*8+:8] : from_sb[b] ? r.sbf.data[b*8+:8] : r.dc.data[b*8+:8];
    end
    o.fwd_valid   = r.sqf.src_valid && from_sq != 0;
    o.fwd_oldest  = r.sqf.src_oldest;
    o.read_memory = plain(r) && (from_sb | from_dc) != 0;
    if (r.exc_in) begin
      o.exc   = 1;
      o.cause = r.cause_in;
      o.tval  = r.tval_in;
    end else if (r.done) begin
      o.ok = 1;
    end else if (r.bounce) begin
      o.reason = WAIT_RETRY;
    end else if (head_misaligned(r)) begin
      o.exc   = 1;
      o.cause = r.uop == UOP_LR ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
      o.tval  = r.va;
    end else if (r.bar_block) begin
      o.reason = WAIT_BARRIER;
    end else if (r.tlb.page_fault) begin
      o.exc   = 1;
      o.cause = page;
      o.tval  = r.va;
    end else if (r.tlb.access_fault) begin
      o.exc   = 1;
      o.cause = access;
      o.tval  = r.va;
    end else if (!r.tlb.hit) begin
      o.reason = r.tlb.no_slot ? WAIT_WALK_SLOT : WAIT_WALK;
      o.id = 7'(r.tlb.walk_id);
    end else if (r.pmp.fault || r.pmp.attr == PMA_NONE
                 || (r.pmp.attr == PMA_IO && (head(r) || misaligned(r.offset, r.size)))) begin
      o.exc   = 1;
      o.cause = access;
      o.tval  = r.va;
    end else if (head(r)) begin
      o.reason = WAIT_HEAD;
    end else if (!r.gnt) begin
      o.reason = WAIT_RETRY;
    end else if (r.sqf.block != FWD_BLOCK_NONE) begin
      o.reason = (r.sqf.block == FWD_BLOCK_DATA) ? WAIT_STORE_DATA :
                 (r.sqf.block == FWD_BLOCK_ADDR) ? WAIT_STORE_ADDR : WAIT_STORE_LEAVE;
      o.id = r.sqf.block_sq.idx;
    end else if (r.pmp.attr == PMA_IO) begin
      o.reason = WAIT_HEAD;
      o.io     = 1;
    end else if (from_dc != 0 && !r.dc.hit) begin
      o.miss = 1;
      o.id = 7'(r.mr.id);
      o.reason = (r.mr.status == MISS_WAIT) ? WAIT_MSHR : (r.mr.status == MISS_FULL) ? WAIT_MSHR_FULL : WAIT_RETRY;
    end else begin
      o.ok = 1;
    end
    return o;
  endfunction

  // Known good at the end of S2, before the PMP result
  function automatic bit good_at_s2(rec_t r);
    logic [7:0] need = rec_mask(r);
    logic [7:0] from_dc = need & ~r.sqf.mask & ~r.sbf.mask;
    return plain(r) && translated(r) && r.gnt && r.sqf.block == FWD_BLOCK_NONE && (from_dc == 0 || r.dc.hit);
  endfunction

  function automatic logic [63:0] ref_format(logic [127:0] raw, logic [2:0] offset, mem_size_e size,
                                             bit sign, bit fp);
    int          n = 1 << size;
    logic [63:0] v = 64'(raw >> (8 * offset));
    logic        fill = fp ? 1'b1 : (sign ? v[8*n-1] : 1'b0);
    for (int b = n; b < 8; b++) v[b*8+:8] = {8{fill}};
    return v;
  endfunction

  // ===========================================================================
  // Tags inside the configured queues
  // ===========================================================================
  function automatic lq_tag_t lq_from_seq(int unsigned seq);
    lq_tag_t t;
    seq    = seq % (2 * LQ_ENTRIES);
    t.wrap = seq >= LQ_ENTRIES;
    t.idx  = LQ_IDX_BITS'(seq % LQ_ENTRIES);
    return t;
  endfunction

  function automatic int unsigned lq_seq(lq_tag_t t);
    return (t.wrap ? LQ_ENTRIES : 0) + int'(t.idx);
  endfunction

  function automatic lq_tag_t random_lq();
    return lq_from_seq(rnd(0, 2 * LQ_ENTRIES - 1));
  endfunction

  function automatic sq_tag_t random_sq();
    sq_tag_t t;
    t.wrap = rnd(0, 1);
    t.idx  = SQ_IDX_BITS'(rnd(0, SQ_ENTRIES - 1));
    return t;
  endfunction

  function automatic store_pred_t random_pred();
    store_pred_t p;
    p.valid = rnd(0, 3) == 0;
    p.sq    = random_sq();
    return p;
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  rob_tag_t    next_rob;
  bit          claim_prev;
  int unsigned issued;
  int unsigned replays;
  int unsigned wakeups;
  int unsigned writebacks;
  int unsigned cancels;
  int unsigned splits;
  int unsigned split_page_faults;
  int unsigned flushes;
  int unsigned bounces;
  int unsigned merges;
  int unsigned aligned_hits;
  int unsigned head_waits;
  int unsigned head_misaligned_faults;
  int unsigned head_io_faults;
  int unsigned io_waits;
  int unsigned io_misaligned_faults;
  int unsigned barrier_waits;
  int unsigned store_addr_waits;
  int unsigned done_writebacks;
  int unsigned done_exceptions;
  int unsigned done_killed[4];
  int unsigned head_misaligned_by[3][2];  // AMO, LR, SC by word and doubleword
  int unsigned head_waits_by[3][2];
  int unsigned resets;
  int unsigned reset_dropped;  // wakeups whose writeback the reset removed
  int          flush_percent = 3;

  function automatic rob_tag_t bump(rob_tag_t t);
    rob_tag_t n = t;
    if (t.idx == 9'd511) begin
      n.idx  = 0;
      n.wrap = !t.wrap;
    end else begin
      n.idx = t.idx + 1;
    end
    return n;
  endfunction

  function automatic logic [63:0] random_load_va();
    logic [26:0] vpn = 27'(rnd(0, 7));
    logic [11:0] off = rnd(0, 1) ? 12'(rnd32()) : 12'(12'hff8 + rnd(0, 7));
    return {25'd0, vpn, off};
  endfunction

  function automatic uop_type_e random_uop();
    int unsigned pick = rnd(0, 19);
    if (pick == 0) return UOP_AMO;
    if (pick == 1) return UOP_LR;
    if (pick == 2) return UOP_SC;
    return UOP_LOAD;
  endfunction

  // AMO, LR and SC are word or doubleword accesses
  function automatic mem_size_e random_size(uop_type_e uop);
    if (uop == UOP_LOAD) return mem_size_e'(rnd(0, 3));
    return rnd(0, 1) ? SIZE_8 : SIZE_4;
  endfunction

  function automatic exc_cause_e random_cause();
    exc_cause_e causes[6] = '{
        EXC_LOAD_MISALIGNED,
        EXC_LOAD_ACCESS,
        EXC_STORE_MISALIGNED,
        EXC_STORE_ACCESS,
        EXC_LOAD_PAGE,
        EXC_STORE_PAGE
    };
    return causes[rnd(0, 5)];
  endfunction

  // Barrier seen in S1: up to a full queue older or younger than the load
  task automatic fill_barrier(ref rec_t r);
    int d = int'(rnd(0, 2 * LQ_ENTRIES - 2)) - int'(LQ_ENTRIES - 1);
    r.bar       = '0;
    r.bar_block = 0;
    if (rnd(0, 3) == 0) begin
      r.bar.valid = 1;
      r.bar.lq    = lq_from_seq(lq_seq(r.lq) + 2 * LQ_ENTRIES - d);
      r.bar_block = plain(r) && d > 0;
    end
  endtask

  task automatic fill_s1_responses(ref rec_t r);
    r.tlb = '0;
    r.gnt = rnd(0, 9) != 0;
    fill_barrier(r);
    if (r.va[38:12] == FAULT_VPN) r.tlb.page_fault = 1;
    else if (rnd(0, 29) == 0) r.tlb.access_fault = 1;
    else if (rnd(0, 14) == 0) begin
      r.tlb.miss    = 1;
      r.tlb.no_slot = rnd(0, 3) == 0;
      r.tlb.walk_id = 2'(rnd(0, 3));
    end else begin
      r.tlb.hit = 1;
      r.tlb.ppn = page_ppn(r.va[38:12]);
    end
  endtask

  task automatic fill_s2_responses(ref rec_t r);
    logic [7:0] need = rec_mask(r);
    r.dc      = '0;
    r.dc.hit  = rnd(0, 7) != 0;
    r.dc.data = rnd64();
    r.sqf     = '0;
    r.sbf     = '0;
    if (rnd(0, 2) == 0) begin
      r.sqf.mask       = 8'(rnd32()) & (rnd(0, 1) ? need : 8'hff);
      r.sqf.data       = rnd64();
      r.sqf.src_valid  = r.sqf.mask != 0;
      r.sqf.src_oldest = random_sq();
    end
    if (rnd(0, 14) == 0) begin
      r.sqf.block    = fwd_block_e'(rnd(1, 4));
      r.sqf.block_sq = random_sq();
    end
    if (rnd(0, 2) == 0) begin
      r.sbf.mask = 8'(rnd32());
      r.sbf.data = rnd64();
    end
  endtask

  task automatic fill_s3_responses(ref rec_t r);
    int unsigned pick = rnd(0, 39);
    r.pmp       = '0;
    r.pmp.fault = rnd(0, 39) == 0;
    r.pmp.attr  = (pick < 5) ? PMA_IO : (pick == 5) ? PMA_NONE : PMA_MEM;
    r.mr        = '0;
    r.mr.status = miss_status_e'(rnd(0, 2));
    r.mr.id     = 5'(rnd32());
  endtask

  // ===========================================================================
  // Cycle loop
  // ===========================================================================
  task automatic drive_and_check();
    rec_t     n0;
    flush_t   f;
    outcome_t o3;
    bit       final3;
    bit       ok3;
    bit       exc3;

    @(posedge clk);
    #1;

    // Responders for the records in S1, S2, S3
    if (s1.valid) fill_s1_responses(s1);
    if (s2.valid) fill_s2_responses(s2);
    if (s3.valid) fill_s3_responses(s3);
    dtlb_rsp    = s1.valid ? s1.tlb : '0;
    dc_gnt      = s1.valid ? s1.gnt : 1'b0;
    barrier     = s1.valid ? s1.bar : '0;
    dc_rsp      = s2.valid ? s2.dc : '0;
    sq_fwd      = s2.valid ? s2.sqf : '0;
    sb_fwd      = s2.valid ? s2.sbf : '0;
    pmp_rsp     = s3.valid ? s3.pmp : '0;
    miss_rsp    = s3.valid ? s3.mr : '0;

    // S0: replay, issue or nothing
    n0          = '0;
    issue_valid = 0;
    issue_load  = '0;
    replay      = '0;
    replay_uop  = UOP_LOAD;
    if (claim_prev) begin
      replay.valid = 1;
      replay.lq    = random_lq();
      replay.sq    = random_sq();
      replay.rob   = next_rob;
      replay.dest  = 8'(rnd32());
      replay.vaddr = random_load_va();
      replay_uop   = random_uop();
      replay.size  = random_size(replay_uop);
      replay.sign  = rnd(0, 1);
      replay.fp    = rnd(0, 3) == 0;
      if (rnd(0, 3) == 0) begin
        replay.done = 1;
        replay.data = rnd64();
        replay.wb   = rnd(0, 3) != 0;
      end
      if (rnd(0, 9) == 0) begin
        replay.exc   = 1;
        replay.cause = replay.done ? random_cause() : EXC_LOAD_ACCESS;
        replay.tval  = rnd64();
        replay.wb    = 0;
      end
      next_rob    = bump(next_rob);
      n0.valid    = 1;
      n0.uop      = replay_uop;
      n0.lq       = replay.lq;
      n0.sq       = replay.sq;
      n0.rob      = replay.rob;
      n0.dest     = replay.dest;
      n0.va       = replay.vaddr;
      n0.size     = replay.size;
      n0.sign     = replay.sign;
      n0.fp       = replay.fp;
      n0.exc_in   = replay.exc;
      n0.cause_in = replay.cause;
      n0.tval_in  = replay.tval;
      n0.done     = replay.done;
      n0.wb       = replay.wb;
      n0.data     = replay.data;
      replays++;
    end else if (issue_ready && issued < LOAD_OPS && rnd(0, 9) < 8) begin
      logic [63:0] va = random_load_va();
      logic [11:0] imm = 12'(rnd(0, 1) ? rnd32() : 0);
      issue_valid         = 1;
      issue_load.uop_type = random_uop();
      issue_load.lq       = random_lq();
      issue_load.sq       = random_sq();
      issue_load.rob      = next_rob;
      issue_load.dest     = 8'(rnd32());
      issue_load.offset   = imm;
      issue_load.base     = va - {{52{imm[11]}}, imm};
      issue_load.size     = random_size(issue_load.uop_type);
      issue_load.sign     = rnd(0, 1);
      issue_load.fp       = rnd(0, 3) == 0;
      next_rob            = bump(next_rob);
      n0.valid            = 1;
      n0.uop              = issue_load.uop_type;
      n0.lq               = issue_load.lq;
      n0.sq               = issue_load.sq;
      n0.rob              = issue_load.rob;
      n0.dest             = issue_load.dest;
      n0.va               = va;
      n0.size             = issue_load.size;
      n0.sign             = issue_load.sign;
      n0.fp               = issue_load.fp;
      issued++;
    end else if (s1.valid && s1.split && !s1.part && !s1.bounce) begin
      n0      = s1;
      n0.part = 1;
      n0.va   = {s1.va[63:3] + 61'd1, 3'd0};
    end
    if (n0.valid && !n0.part) begin
      n0.offset = n0.va[2:0];
      n0.split  = plain(n0) && !n0.exc_in && crosses(n0.va[2:0], n0.size);
    end
    n0.pred = random_pred();
    pred    = n0.pred;

    replay_claim = issued < LOAD_OPS && !(n0.valid && n0.split && !n0.part && rnd(0, 1) == 0) &&
        rnd(0, 9) == 0;
    if (n0.valid && n0.split && !n0.part && replay_claim) begin
      n0.bounce = 1;
      bounces++;
    end

    // Flush an op in flight now and then
    f = '0;
    if (rnd(0, 99) < flush_percent) begin
      rec_t pick[$];
      if (n0.valid) pick.push_back(n0);
      if (s1.valid) pick.push_back(s1);
      if (s2.valid) pick.push_back(s2);
      if (s3.valid) pick.push_back(s3);
      if (pick.size() != 0) begin
        f.valid = 1;
        f.rob   = pick[rnd(0, pick.size()-1)].rob;
        flushes++;
      end
    end
    flush = f;
    if (n0.done && killed(n0, f)) done_killed[0]++;
    if (s1.done && killed(s1, f)) done_killed[1]++;
    if (s2.done && killed(s2, f)) done_killed[2]++;
    if (s3.done && killed(s3, f)) done_killed[3]++;

    #3;

    // ---------------------------------------------------------------- checks
    checks++;
    if (issue_ready !== exp_ready)
      fail($sformatf("issue_ready %0d, expected %0d", issue_ready, exp_ready));
    if (n0.valid && pred_lq != n0.lq) fail("pred_lq is not the S0 load");

    // S1 requests
    if (dtlb_req.valid != looks_up(s1)) fail("dtlb_req valid");
    if (looks_up(s1)) begin
      if (dtlb_req.vaddr != s1.va)
        fail($sformatf("dtlb vaddr %h, expected %h", dtlb_req.vaddr, s1.va));
      if (dtlb_req.access != rec_access(s1) || dtlb_req.rob != s1.rob) fail("dtlb access or rob");
    end
    if (dc_req.valid != (looks_up(s1) && plain(s1))) fail("dc_req valid");
    if (fwd_req.valid != (looks_up(s1) && plain(s1))) fail("fwd_req valid");
    if (fwd_req.pred_valid && !fwd_req.valid) fail("prediction without a forwarding request");
    if (looks_up(s1) && plain(s1)) begin
      if (dc_req.set != s1.va[11:6] || dc_req.bank != s1.va[5:3] || dc_req.lq != s1.lq)
        fail("dc_req");
      if (fwd_req.sq != s1.sq || fwd_req.word_off != s1.va[11:3] || fwd_req.mask != rec_mask(s1))
        fail("fwd_req");
      if (fwd_req.pred_valid != s1.pred.valid || (s1.pred.valid && fwd_req.pred_sq != s1.pred.sq))
        fail("fwd_req prediction");
    end
    if (issue_upd.valid != (s1.valid && !s1.part && !s1.exc_in && !s1.done)) fail("issue_upd valid");
    if (issue_upd.valid && (issue_upd.lq != s1.lq || issue_upd.vaddr != s1.va || issue_upd.size != s1.size
                            || issue_upd.dest != s1.dest))
      fail("issue_upd payload");

    // S2 requests
    if (s2.valid && translated(s2)) begin
      logic [43:0] pa = {s2.tlb.ppn, s2.va[11:0]};
      if (dc_ppn != s2.tlb.ppn || fwd_ppn != s2.tlb.ppn) fail("S2 ppn");
      if (!pmp_req.valid || pmp_req.paddr != pa || pmp_req.access != rec_access(s2))
        fail($sformatf("pmp_req paddr %h, expected %h", pmp_req.paddr, pa));
      if (probe.valid != plain(s2)) fail("probe valid");
      if (probe.valid && (probe.lq != s2.lq || probe.part != s2.part
          || probe.addr.word != pa[43:3] || probe.addr.mask != rec_mask(s2)))
        fail("probe");
      if (s2.part && pmp_req.size != (rec_mask(s2) [4] ? SIZE_8 : SIZE_4))
        fail("pmp_req size of second part");
      if (!s2.part && pmp_req.size != s2.size) fail("pmp_req size");
    end else begin
      if (pmp_req.valid) fail("pmp_req without translation");
      if (probe.valid) fail("probe without translation");
    end

    // S3: wakeup and miss request, a flush in S3 dropping both wakeup and writeback
    if (wakeup.valid != (s3.woken && !killed(s3, f)))
      fail($sformatf("wakeup %0d, expected %0d", wakeup.valid, s3.woken && !killed(s3, f)));
    if (wakeup.valid && wakeup.dest != s3.dest) fail("wakeup dest");
    if (wakeup.valid) wakeups++;
    o3 = outcome(s3);
    if (miss_req.valid != (s3.valid && o3.miss && !killed(s3, f)))
      fail($sformatf(
           "miss_req %0d, expected %0d", miss_req.valid, s3.valid && o3.miss && !killed(s3, f)));
    if (miss_req.valid && miss_req.line != {s3.tlb.ppn, s3.va[11:6]}) fail("miss line");

    // WB outputs from last cycle's expectation
    if (writeback.valid != exp_wb.valid)
      fail($sformatf("writeback valid %0d, expected %0d", writeback.valid, exp_wb.valid));
    if (exp_wb.valid) begin
      writebacks++;
      if (writeback.cancel != exp_wb.cancel)
        fail($sformatf("cancel %0d, expected %0d", writeback.cancel, exp_wb.cancel));
      if (exp_wb.cancel) cancels++;
      if (writeback.dest != exp_wb.dest) fail("writeback dest");
      if (!exp_wb.cancel && writeback.data != exp_wb.data)
        fail($sformatf("writeback data %h, expected %h", writeback.data, exp_wb.data));
    end
    if (completion.valid != exp_cmp.valid)
      fail($sformatf("completion %0d, expected %0d", completion.valid, exp_cmp.valid));
    if (exp_cmp.valid && (completion.rob != exp_cmp.rob || completion.exc != exp_cmp.exc))
      fail("completion rob or exc");
    if (exp_cmp.valid && exp_cmp.exc && (completion.cause != exp_cmp.cause || completion.tval != exp_cmp.tval))
      fail($sformatf(
           "exception cause %0d tval %h, expected %0d %h",
           completion.cause,
           completion.tval,
           exp_cmp.cause,
           exp_cmp.tval
           ));
    if (result.valid != exp_res.valid)
      fail($sformatf("result valid %0d, expected %0d", result.valid, exp_res.valid));
    if (exp_res.valid) begin
      if (result.lq != exp_res.lq || result.part != exp_res.part || result.wait_reason != exp_res.wait_reason
          || result.completed != exp_res.completed || result.exc != exp_res.exc || result.io != exp_res.io)
        fail($sformatf(
             "result part %0d wait %0d completed %0d exc %0d io %0d, expected %0d %0d %0d %0d %0d",
             result.part,
             result.wait_reason,
             result.completed,
             result.exc,
             result.io,
             exp_res.part,
             exp_res.wait_reason,
             exp_res.completed,
             exp_res.exc,
             exp_res.io
             ));
      if (exp_res.wait_reason != WAIT_NONE && exp_res.wait_reason != WAIT_RETRY && result.wait_id != exp_res.wait_id)
        fail("result wait id");
      if (result.addr.valid != exp_res.addr.valid
          || (exp_res.addr.valid && (result.addr.word != exp_res.addr.word || result.addr.mask != exp_res.addr.mask)))
        fail("result address");
      if (exp_res.completed && !exp_res.exc
          && (result.fwd_valid != exp_res.fwd_valid || result.read_memory != exp_res.read_memory
              || (exp_res.fwd_valid && result.fwd_oldest != exp_res.fwd_oldest)))
        fail("result forwarding record");
    end

    // -------------------------------------------------------- advance model
    exp_wb  = '0;
    exp_cmp = '0;
    exp_res = '0;
    if (s3.valid) begin
      bit k3 = killed(s3, f);
      bit first = s3.split && !s3.part;
      bit second = s3.split && s3.part;
      logic [127:0] raw;
      ok3    = 0;
      exc3   = 0;
      final3 = !first || !o3.ok;
      if (second) begin
        ok3  = hold.ok && o3.ok;
        exc3 = hold.ok && o3.exc;
        raw  = {o3.word, hold.word};
      end else begin
        if (final3) begin
          ok3  = o3.ok;
          exc3 = o3.exc;
        end
        raw = {64'd0, o3.word};
      end
      if (k3) begin
        ok3  = 0;
        exc3 = 0;
      end
      exp_wb.valid  = s3.woken && !k3;
      exp_wb.cancel = !ok3;
      exp_wb.dest   = s3.dest;
      exp_wb.data   = s3.done ? s3.data : ref_format(raw, s3.offset, s3.size, s3.sign, s3.fp);
      exp_cmp.valid = ok3 || exc3;
      exp_cmp.rob   = s3.rob;
      exp_cmp.exc   = exc3;
      exp_cmp.cause = o3.cause;
      exp_cmp.tval  = o3.tval;
      if (exc3 && s3.part && o3.tval[11:0] == 12'd0 && s3.va[38:12] == FAULT_VPN)
        split_page_faults++;
      if (ok3 && !s3.split && s3.woken && plain(s3)) aligned_hits++;
      if (ok3 && o3.fwd_valid && o3.read_memory) merges++;
      if (!k3) begin
        if (o3.reason == WAIT_HEAD && head(s3)) head_waits++;
        if (o3.reason == WAIT_HEAD && o3.io) io_waits++;
        if (o3.reason == WAIT_BARRIER) barrier_waits++;
        if (o3.reason == WAIT_STORE_ADDR) store_addr_waits++;
        if (exc3 && head_misaligned(s3)) begin
          head_misaligned_faults++;
          head_misaligned_by[int'(s3.uop)-int'(UOP_AMO)][s3.size == SIZE_8]++;
        end
        if (o3.reason == WAIT_HEAD && head(s3)) head_waits_by[int'(s3.uop)-int'(UOP_AMO)][s3.size == SIZE_8]++;
        if (exc3 && head(s3) && o3.translated && s3.pmp.attr == PMA_IO && !s3.pmp.fault) head_io_faults++;
        if (exc3 && plain(s3) && o3.translated && s3.pmp.attr == PMA_IO && !s3.pmp.fault)
          io_misaligned_faults++;
        if (s3.done && ok3 && s3.woken) done_writebacks++;
        if (s3.done && exc3) done_exceptions++;
      end
      // The second pass of a load whose first pass completed with an
      // exception reports nothing
      if (!k3 && !(second && hold.exc)) begin
        exp_res.valid       = 1;
        exp_res.lq          = s3.lq;
        exp_res.part        = s3.part;
        exp_res.addr.valid  = o3.translated;
        exp_res.addr.word   = {s3.tlb.ppn, s3.va[11:3]};
        exp_res.addr.mask   = rec_mask(s3);
        exp_res.completed   = ok3 || exc3;
        exp_res.exc         = exc3;
        exp_res.fwd_valid   = o3.fwd_valid;
        exp_res.fwd_oldest  = o3.fwd_oldest;
        exp_res.read_memory = o3.read_memory;
        if (second) begin
          if (hold.ok) begin
            exp_res.wait_reason = o3.reason;
            exp_res.wait_id     = o3.id;
            exp_res.io          = o3.io;
          end
          exp_res.fwd_valid   = o3.fwd_valid || hold.fwd_valid;
          exp_res.read_memory = o3.read_memory || hold.read_memory;
          if (!o3.fwd_valid || (hold.fwd_valid && sq_older(hold.fwd_oldest, o3.fwd_oldest)))
            exp_res.fwd_oldest = hold.fwd_oldest;
        end else if (final3) begin
          exp_res.wait_reason = o3.reason;
          exp_res.wait_id     = o3.id;
          exp_res.io          = o3.io;
        end
      end
      if (first) begin
        hold    = o3;
        hold.ok = o3.ok && !k3;
      end
    end

    // Wakeup for the record moving into S3
    if (s2.valid && !killed(s2, f)) begin
      if (s2.done) s2.woken = s2.wb && !s2.exc_in;
      else if (!s2.split) s2.woken = good_at_s2(s2);
      else if (s2.part)
        s2.woken = good_at_s2(s2) && s3.valid && s3.split && !s3.part && o3.ok && !killed(s3, f);
      else s2.woken = 0;
      if (s2.split && !s2.part) splits++;
    end

    exp_ready = !(n0.valid && !killed(n0, f) && n0.split && !n0.part && !n0.bounce) &&
        !replay_claim;
    s3 = (s2.valid && !killed(s2, f)) ? s2 : '0;
    s2 = (s1.valid && !killed(s1, f)) ? s1 : '0;
    s1 = (n0.valid && !killed(n0, f)) ? n0 : '0;
    claim_prev = replay_claim;
  endtask

  // ===========================================================================
  // Store-address pipe
  // ===========================================================================
  logic        sta_issue_valid;
  issue_sta_t  sta_issue;
  logic        sta_ready;
  dtlb_req_t   sta_dtlb_req;
  dtlb_rsp_t   sta_dtlb_rsp;
  pmp_req_t    sta_pmp_req;
  pmp_rsp_t    sta_pmp_rsp;
  sta_update_t sta;

  tnl_pipe #(
      .PIPE_ID (1),
      .IS_STORE(1'b1)
  ) u_store (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .flush_i       ('0),
      .commit_ptr_i  ('0),
      .issue_valid_i (sta_issue_valid),
      .issue_load_i  ('0),
      .issue_sta_i   (sta_issue),
      .issue_ready_o (sta_ready),
      .replay_claim_i(1'b0),
      .replay_i      ('0),
      .barrier_i     ('0),
      .pred_lq_o     (),
      .pred_i        ('0),
      .issue_upd_o   (),
      .probe_o       (),
      .result_o      (),
      .order_cancel_i(1'b0),
      .dtlb_req_o    (sta_dtlb_req),
      .dtlb_rsp_i    (sta_dtlb_rsp),
      .pmp_req_o     (sta_pmp_req),
      .pmp_rsp_i     (sta_pmp_rsp),
      .dc_req_o      (),
      .dc_gnt_i      (1'b0),
      .dc_ppn_o      (),
      .dc_rsp_i      ('0),
      .fwd_req_o     (),
      .fwd_ppn_o     (),
      .sq_fwd_i      ('0),
      .sb_fwd_i      ('0),
      .miss_req_o    (),
      .miss_rsp_i    ('0),
      .sta_o         (sta),
      .wakeup_o      (),
      .writeback_o   (),
      .completion_o  ()
  );

  // Translation answers straight from the request; the miss case holds the
  // store in S1 for a few lookups.
  int unsigned sta_miss_left;

  always_comb begin
    sta_dtlb_rsp = '0;
    if (sta_dtlb_req.valid) begin
      if (sta_dtlb_req.vaddr[38:12] == FAULT_VPN) sta_dtlb_rsp.page_fault = 1;
      else if (sta_miss_left != 0) sta_dtlb_rsp.miss = 1;
      else begin
        sta_dtlb_rsp.hit = 1;
        sta_dtlb_rsp.ppn = page_ppn(sta_dtlb_req.vaddr[38:12]);
      end
    end
  end

  logic [43:0] sta_pmp_fault_pa;
  logic [31:0] sta_io_ppn;
  pmp_req_t    sta_pmp_last;

  always @(posedge clk) begin
    if (sta_dtlb_req.valid && sta_miss_left != 0) sta_miss_left <= sta_miss_left - 1;
    sta_pmp_last <= sta_pmp_req;
  end

  always_comb begin
    sta_pmp_rsp       = '0;
    sta_pmp_rsp.attr  = (sta_pmp_last.valid && sta_pmp_last.paddr[43:12] == sta_io_ppn) ? PMA_IO : PMA_MEM;
    sta_pmp_rsp.fault = sta_pmp_last.valid && sta_pmp_last.paddr[43:3] == sta_pmp_fault_pa[43:3];
  end

  task automatic store_case(logic [63:0] va, mem_size_e size, int miss_lookups,
                            logic [43:0] fault_pa, int expect_cycle, bit expect_exc,
                            exc_cause_e cause, logic [63:0] tval, logic [26:0] io_vpn = '1,
                            pma_attr_e expect_attr = PMA_MEM);
    logic        [15:0] m = 16'(((17'd1 << (17'd1 << size)) - 17'd1) << va[2:0]);
    bit                 split = m[15:8] != 0;
    int unsigned        start;
    int unsigned        seen = 0;
    while (!sta_ready) @(posedge clk);
    #1;
    sta_miss_left    = miss_lookups;
    sta_pmp_fault_pa = fault_pa;
    sta_io_ppn       = page_ppn(io_vpn);
    sta_issue_valid  = 1;
    sta_issue.sq     = sq_tag_t'(rnd32());
    sta_issue.rob    = rob_tag_t'(rnd32());
    sta_issue.base   = va - 64'd16;
    sta_issue.offset = 12'd16;
    sta_issue.size   = size;
    start            = cycle;
    @(posedge clk);
    #1;
    sta_issue_valid = 0;
    for (int c = 1; c < 20; c++) begin
      #3;
      if (split && c == 1 && sta_ready) fail("store ready during its second pass");
      if (sta.valid) begin
        seen++;
        checks++;
        if (c != expect_cycle) fail($sformatf("sta at t+%0d, expected t+%0d", c, expect_cycle));
        if (sta.sq != sta_issue.sq || sta.rob != sta_issue.rob) fail("sta tags");
        if (sta.exc != expect_exc)
          fail($sformatf("sta exc %0d, expected %0d", sta.exc, expect_exc));
        if (expect_exc && (sta.cause != cause || sta.tval != tval))
          fail($sformatf("sta cause %0d tval %h, expected %0d %h", sta.cause, sta.tval, cause, tval
               ));
        if (!expect_exc) begin
          logic [43:0] pa0 = {page_ppn(va[38:12]), va[11:0]};
          logic [63:0] va1 = {va[63:3] + 61'd1, 3'd0};
          logic [43:0] pa1 = {page_ppn(va1[38:12]), va1[11:0]};
          if (!sta.part0.valid || sta.part0.word != pa0[43:3] || sta.part0.mask != m[7:0])
            fail("sta part0");
          if (sta.part1.valid != split) fail("sta part1 valid");
          if (split && (sta.part1.word != pa1[43:3] || sta.part1.mask != m[15:8]))
            fail("sta part1");
          if (sta.attr != expect_attr) fail($sformatf("sta attr %0d, expected %0d", sta.attr, expect_attr));
        end
      end
      @(posedge clk);
      #1;
    end
    if (seen != 1) fail($sformatf("%0d sta updates for one store", seen));
  endtask

  task automatic store_tests();
    // Aligned, split in a page, split into a faulting page, PMP fault, DTLB miss
    store_case(64'h0000_1008, SIZE_8, 0, '1, 3, 0, EXC_STORE_PAGE, 0);
    store_case(64'h0000_1ffd, SIZE_4, 0, '1, 4, 0, EXC_STORE_PAGE, 0);
    store_case(64'h0000_1ff3, SIZE_8, 0, '1, 4, 0, EXC_STORE_PAGE, 0);
    store_case(64'h0000_5ffe, SIZE_4, 0, '1, 4, 1, EXC_STORE_PAGE, 64'h0000_6000);
    store_case(64'h0000_6002, SIZE_2, 0, '1, 3, 1, EXC_STORE_PAGE, 64'h0000_6002);
    store_case(64'h0000_2010, SIZE_4, 0, {page_ppn(27'd2), 12'h010}, 3, 1, EXC_STORE_ACCESS,
               64'h0000_2010);
    store_case(64'h0000_3ffa, SIZE_8, 0, {page_ppn(27'd4), 12'h000}, 4, 1, EXC_STORE_ACCESS,
               64'h0000_4000);
    store_case(64'h0000_3040, SIZE_8, 3, '1, 6, 0, EXC_STORE_PAGE, 0);
    store_case(64'h0000_3ffe, SIZE_4, 2, '1, 6, 0, EXC_STORE_PAGE, 0);

    // I/O: aligned stores keep the attribute, misaligned ones fault
    store_case(64'h0000_7010, SIZE_8, 0, '1, 3, 0, EXC_STORE_PAGE, 0, 27'd7, PMA_IO);
    store_case(64'h0000_7016, SIZE_2, 0, '1, 3, 0, EXC_STORE_PAGE, 0, 27'd7, PMA_IO);
    store_case(64'h0000_7012, SIZE_4, 0, '1, 3, 1, EXC_STORE_ACCESS, 64'h0000_7012, 27'd7);
    store_case(64'h0000_7021, SIZE_2, 0, '1, 3, 1, EXC_STORE_ACCESS, 64'h0000_7021, 27'd7);
    store_case(64'h0000_701c, SIZE_8, 0, '1, 4, 1, EXC_STORE_ACCESS, 64'h0000_701c, 27'd7);
    store_case(64'h0000_7ffc, SIZE_8, 0, '1, 4, 1, EXC_STORE_ACCESS, 64'h0000_8000, 27'd8);
    store_case(64'h0000_7ffe, SIZE_4, 0, '1, 4, 1, EXC_STORE_ACCESS, 64'h0000_7ffe, 27'd7);
  endtask

  // ===========================================================================
  // Reset in mid-traffic
  // ===========================================================================
  // The pipe drops every op in flight, and the first issue is taken in the
  // first cycle that ready allows after reset ends.
  task automatic mid_reset();
    @(posedge clk);
    #1;
    rst_n        = 0;
    issue_valid  = 0;
    replay_claim = 0;
    replay       = '0;
    flush        = '0;
    for (int c = 0; c < 3; c++) begin
      #3;
      checks++;
      if (issue_ready || sta_ready || wakeup.valid || writeback.valid || completion.valid || result.valid
          || miss_req.valid || dtlb_req.valid || dc_req.valid || fwd_req.valid || probe.valid
          || pmp_req.valid || issue_upd.valid || sta.valid)
        fail("output active during reset");
      @(posedge clk);
      #1;
    end
    reset_dropped += exp_wb.valid;
    s1         = '0;
    s2         = '0;
    s3         = '0;
    hold       = '0;
    exp_wb     = '0;
    exp_cmp    = '0;
    exp_res    = '0;
    claim_prev = 0;
    rst_n      = 1;
    @(posedge clk);
    exp_ready = 1;
    resets++;
  endtask

  // ===========================================================================
  // Main
  // ===========================================================================
  int unsigned seed;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state        = 64'(seed) * 64'h9e37_79b9_7f4a_7c15 + 64'd1;
    flush            = '0;
    issue_valid      = 0;
    issue_load       = '0;
    replay_claim     = 0;
    replay           = '0;
    dtlb_rsp         = '0;
    dc_gnt           = 0;
    dc_rsp           = '0;
    sq_fwd           = '0;
    sb_fwd           = '0;
    pmp_rsp          = '0;
    miss_rsp         = '0;
    sta_issue_valid  = 0;
    sta_issue        = '0;
    sta_miss_left    = 0;
    sta_pmp_fault_pa = '1;
    sta_io_ppn       = '1;
    replay_uop       = UOP_LOAD;
    barrier          = '0;
    pred             = '0;
    s0               = '0;
    s1               = '0;
    s2               = '0;
    s3               = '0;
    hold             = '0;
    exp_wb           = '0;
    exp_cmp          = '0;
    exp_res          = '0;
    next_rob         = '0;
    repeat (4) @(posedge clk);
    #1;
    if (issue_ready || sta_ready) fail("ready during reset");
    rst_n = 1;
    @(posedge clk);
    exp_ready = 1;

    fork
      store_tests();
    join_none

    // Loads: random mix with a reset in the middle, then a quiet tail so
    // every load drains
    while (issued < LOAD_OPS / 2) drive_and_check();
    wait fork;
    mid_reset();
    while (issued < LOAD_OPS) drive_and_check();
    flush_percent = 0;
    repeat (20) drive_and_check();
    wait fork;

    $display("loads %0d, replays %0d, splits %0d, second-page faults %0d, bounces %0d, flushes %0d",
             issued, replays, splits, split_page_faults, bounces, flushes);
    $display("wakeups %0d, writebacks %0d, cancels %0d, aligned hits %0d, merged %0d, checks %0d",
             wakeups, writebacks, cancels, aligned_hits, merges, checks);
    if (split_page_faults == 0) fail("no split load faulted on its second page");
    $display("head waits %0d, head misaligned %0d, head I/O faults %0d, I/O waits %0d, I/O misaligned %0d",
             head_waits, head_misaligned_faults, head_io_faults, io_waits, io_misaligned_faults);
    $display("barrier waits %0d, store-address waits %0d, head results written %0d, excepted %0d",
             barrier_waits, store_addr_waits, done_writebacks, done_exceptions);
    $display("head results flushed in S0 %0d, S1 %0d, S2 %0d, S3 %0d", done_killed[0], done_killed[1],
             done_killed[2], done_killed[3]);
    if (aligned_hits == 0 || merges == 0 || bounces == 0 || resets == 0)
      fail("coverage: a case was never hit");
    if (head_waits == 0 || head_misaligned_faults == 0 || head_io_faults == 0 || io_waits == 0
        || io_misaligned_faults == 0 || barrier_waits == 0 || store_addr_waits == 0
        || done_writebacks == 0 || done_exceptions == 0)
      fail("coverage: a head-op case was never hit");
    foreach (head_misaligned_by[u, w]) begin
      if (head_misaligned_by[u][w] == 0 || head_waits_by[u][w] == 0)
        fail($sformatf("coverage: head op %0d of %0d bytes never misaligned or never waited", u, 4 << w));
    end
    foreach (done_killed[k]) if (done_killed[k] == 0) fail($sformatf("coverage: no head result flushed in S%0d", k));
    if (wakeups != writebacks + reset_dropped) fail("wakeups and writebacks differ");
    if (errors == 0) $display("TEST PASSED tb_pipe");
    else $display("TEST FAILED tb_pipe: %0d errors", errors);
    $finish;
  end

endmodule
