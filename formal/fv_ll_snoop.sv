// =============================================================================
// fv_ll_snoop.sv : same-line load order across a snoop on tnl_lq
// =============================================================================

module fv_ll_snoop
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = 4,
    parameter  int unsigned SQ_ENTRIES  = 4,
    parameter  int unsigned LOAD_PIPES  = 1,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic                             clk_i,
    input logic                             alloc_i,
    input logic        [WORD_ADDR_BITS-1:0] alloc_word_i,
    input logic                             issue_i,
    input logic        [   LQ_PTR_BITS-1:0] issue_index_i,
    input logic                             translated_i,
    input logic                             complete_i,
    input logic                             retire_i,
    input logic                             flush_i,
    input logic        [   LQ_PTR_BITS-1:0] flush_index_i,
    input line_event_t                      line_event_i
);

  localparam int unsigned ROB_SPAN = 2 * LQ_ENTRIES;

  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic rob_tag_t rob_next(rob_tag_t rob);
    return (32'(rob.idx) == ROB_SPAN - 1) ?
    '{wrap: !rob.wrap, idx: '0}
    :
    '{wrap: rob.wrap, idx: rob.idx + 1'b1}
    ;
  endfunction

  function automatic lq_tag_t lq_next(lq_tag_t tag);
    return (32'(tag.idx) == LQ_ENTRIES - 1) ?
    '{wrap: !tag.wrap, idx: '0}
    :
    '{wrap: tag.wrap, idx: tag.idx + 1'b1}
    ;
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // ===========================================================================
  // Core: allocation, retirement and flushes
  // ===========================================================================
  // Loads only, one per cycle, ROB tags in LQ order. A flush at an entry
  // removes it and every younger one, and dispatch stops for 2 cycles.
  lq_tag_t                                       head_q;
  lq_tag_t                                       tail_q;
  rob_tag_t                                      rob_q;
  logic     [LQ_ENTRIES-1:0]                     valid_q;
  logic     [LQ_ENTRIES-1:0]                     issued_q;
  logic     [LQ_ENTRIES-1:0]                     done_q;
  rob_tag_t [LQ_ENTRIES-1:0]                     entry_rob_q;
  lq_tag_t  [LQ_ENTRIES-1:0]                     entry_lq_q;
  logic     [LQ_ENTRIES-1:0][WORD_ADDR_BITS-1:0] entry_word_q;
  logic     [           1:0]                     recover_q;
  logic     [ LQ_PTR_BITS:0]                     count;
  flush_t                                        flush;
  logic                                          alloc;
  logic                                          retire;

  always_comb begin
    count = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      count += (LQ_PTR_BITS + 1)'(valid_q[i]);
    end
  end

  assign flush.valid = flush_i && valid_q[flush_index_i];
  assign flush.rob = entry_rob_q[flush_index_i];
  assign alloc = alloc_i && !flush.valid && recover_q == '0 && 32'(count) < LQ_ENTRIES;
  assign retire      = retire_i && !flush.valid && valid_q[head_q.idx[LQ_PTR_BITS-1:0]]
                    && done_q[head_q.idx[LQ_PTR_BITS-1:0]];

  lq_alloc_t [DISPATCH_WIDTH-1:0] lq_alloc;

  always_comb begin
    lq_alloc                 = '0;
    lq_alloc[0].valid        = alloc;
    lq_alloc[0].lq           = tail_q;
    lq_alloc[0].uop.uop_type = UOP_LOAD;
    lq_alloc[0].uop.rob      = rob_q;
  end

  // ===========================================================================
  // Load pipe: S0 replay or issue, S1 update, S2 probe, WB result
  // ===========================================================================
  typedef struct packed {
    logic     valid;
    logic     first;
    lq_tag_t  lq;
    rob_tag_t rob;
  } stage_t;

  logic          [    LOAD_PIPES-1:0] replay_claim;
  lq_replay_t    [    LOAD_PIPES-1:0] replay;
  logic                               claim_q;
  stage_t                             s0;
  stage_t                             s1_q;
  stage_t                             s2_q;
  stage_t                             s3_q;
  logic                               translated_q;
  logic          [WORD_ADDR_BITS-1:0] s3_word_q;
  logic                               issue;
  lq_issue_upd_t [    LOAD_PIPES-1:0] issue_upd;
  lq_probe_t     [    LOAD_PIPES-1:0] probe;

  assign issue = issue_i && !claim_q && valid_q[issue_index_i] && !issued_q[issue_index_i];

  always_comb begin
    s0 = '0;
    if (claim_q) begin
      s0.valid = replay[0].valid && !replay[0].done;
      s0.lq    = replay[0].lq;
      s0.rob   = replay[0].rob;
    end else if (issue) begin
      s0.valid = 1'b1;
      s0.first = 1'b1;
      s0.lq    = entry_lq_q[issue_index_i];
      s0.rob   = entry_rob_q[issue_index_i];
    end
    s0.valid = s0.valid && !killed(flush, s0.rob);
  end

  always_comb begin
    issue_upd           = '0;
    issue_upd[0].valid  = s1_q.valid && s1_q.first;
    issue_upd[0].lq     = s1_q.lq;
    issue_upd[0].size   = SIZE_8;

    probe               = '0;
    probe[0].valid      = s2_q.valid && translated_i;
    probe[0].lq         = s2_q.lq;
    probe[0].rob        = s2_q.rob;
    probe[0].addr.valid = 1'b1;
    probe[0].addr.word  = entry_word_q[s2_q.lq.idx[LQ_PTR_BITS-1:0]];
    probe[0].addr.mask  = 8'hff;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      claim_q      <= 1'b0;
      s1_q         <= '0;
      s2_q         <= '0;
      s3_q         <= '0;
      translated_q <= 1'b0;
      s3_word_q    <= '0;
    end else begin
      claim_q      <= replay_claim[0];
      s1_q         <= s0;
      s1_q.valid   <= s0.valid;
      s2_q         <= s1_q;
      s2_q.valid   <= s1_q.valid && !killed(flush, s1_q.rob);
      s3_q         <= s2_q;
      s3_q.valid   <= s2_q.valid && !killed(flush, s2_q.rob);
      translated_q <= translated_i;
      s3_word_q    <= probe[0].addr.word;
    end
  end

  // The result register is written at the end of S3, so the outcome reaches
  // the LQ two cycles after the probe.
  stage_t wb_q;
  logic wb_translated_q;
  logic [WORD_ADDR_BITS-1:0] wb_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wb_q            <= '0;
      wb_translated_q <= 1'b0;
      wb_word_q       <= '0;
    end else begin
      wb_q            <= s3_q;
      wb_q.valid      <= s3_q.valid && !killed(flush, s3_q.rob);
      wb_translated_q <= translated_q;
      wb_word_q       <= s3_word_q;
    end
  end

  lq_result_t [LOAD_PIPES-1:0] wb_result;

  always_comb begin
    wb_result                = '0;
    wb_result[0].valid       = wb_q.valid;
    wb_result[0].lq          = wb_q.lq;
    wb_result[0].addr.valid  = wb_translated_q;
    wb_result[0].addr.word   = wb_word_q;
    wb_result[0].addr.mask   = 8'hff;
    wb_result[0].completed   = wb_translated_q && complete_i;
    wb_result[0].wait_reason = (wb_translated_q && complete_i) ? WAIT_NONE : WAIT_RETRY;
    wb_result[0].read_memory = wb_translated_q && complete_i;
  end

  // ===========================================================================
  // Core state
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q       <= '0;
      tail_q       <= '0;
      rob_q        <= '0;
      valid_q      <= '0;
      issued_q     <= '0;
      done_q       <= '0;
      entry_rob_q  <= '0;
      entry_lq_q   <= '0;
      entry_word_q <= '0;
      recover_q    <= '0;
    end else begin
      recover_q <= flush.valid ? 2'd2 : (recover_q == '0 ? '0 : recover_q - 2'd1);

      if (wb_result[0].valid && wb_result[0].completed) begin
        done_q[wb_q.lq.idx[LQ_PTR_BITS-1:0]] <= 1'b1;
      end

      if (retire) begin
        valid_q[head_q.idx[LQ_PTR_BITS-1:0]] <= 1'b0;
        head_q <= lq_next(head_q);
      end

      if (alloc) begin
        valid_q[tail_q.idx[LQ_PTR_BITS-1:0]]      <= 1'b1;
        issued_q[tail_q.idx[LQ_PTR_BITS-1:0]]     <= 1'b0;
        done_q[tail_q.idx[LQ_PTR_BITS-1:0]]       <= 1'b0;
        entry_rob_q[tail_q.idx[LQ_PTR_BITS-1:0]]  <= rob_q;
        entry_lq_q[tail_q.idx[LQ_PTR_BITS-1:0]]   <= tail_q;
        entry_word_q[tail_q.idx[LQ_PTR_BITS-1:0]] <= alloc_word_i;
        tail_q                                    <= lq_next(tail_q);
        rob_q                                     <= rob_next(rob_q);
      end

      if (issue) begin
        issued_q[issue_index_i] <= 1'b1;
      end

      if (flush.valid) begin
        for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
          if (valid_q[i] && killed(flush, entry_rob_q[i])) begin
            valid_q[i] <= 1'b0;
          end
        end
        tail_q <= entry_lq_q[flush_index_i];
        rob_q  <= entry_rob_q[flush_index_i];
      end
    end
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  store_pred_t      [LOAD_PIPES-1:0] pred;
  sta_search_done_t                  sta_done;
  flush_request_t                    flush_request;
  mdp_train_t                        mdp_train;
  mdp_train_t                        mdp_cancel;
  head_op_t                          head_op;
  lq_barrier_t                       barrier;
  logic                              head_result_ready;
  logic                              io_result_ready;
  rob_tag_t                          commit_ptr;
  logic             [LOAD_PIPES-1:0] order_cancel;

  assign commit_ptr = entry_rob_q[head_q.idx[LQ_PTR_BITS-1:0]];

  tnl_lq #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_lq (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .flush_i            (flush),
      .commit_ptr_i       (commit_ptr),
      .lq_alloc_i         (lq_alloc),
      .lq_head_i          (head_q),
      .lq_tail_i          (tail_q),
      .sq_head_i          ('0),
      .replay_claim_o     (replay_claim),
      .replay_o           (replay),
      .issue_upd_i        (issue_upd),
      .probe_i            (probe),
      .result_i           (wb_result),
      .order_cancel_o     (order_cancel),
      .sta_i              ('0),
      .sta_done_o         (sta_done),
      .flush_request_o    (flush_request),
      .std_valid_i        (1'b0),
      .std_sq_i           ('0),
      .walk_done_i        ('0),
      .walk_slot_free_i   (1'b0),
      .mshr_wake_i        ('0),
      .mshr_release_i     (1'b0),
      .miss_grant_i       ('0),
      .kill_o             (),
      .line_event_i       (line_event_i),
      .mdp_pred_i         ('0),
      .pred_lq_i          ('0),
      .pred_o             (pred),
      .mdp_train_o        (mdp_train),
      .mdp_cancel_o       (mdp_cancel),
      .head_op_o          (head_op),
      .barrier_o          (barrier),
      .head_result_i      ('0),
      .head_result_ready_o(head_result_ready),
      .io_result_i        ('0),
      .io_result_ready_o  (io_result_ready)
  );

  logic unused_outputs;
  assign unused_outputs = ^{pred, sta_done, mdp_train, mdp_cancel, head_op, barrier, head_result_ready,
                            io_result_ready, order_cancel};

  // ===========================================================================
  // Property
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] exposed;
  logic [LQ_ENTRIES-1:0] due;
  logic                  missed;

  // Same rule as fv_ll_snoop_model, kept on the entry copies of the core
  // model so that the proof carries one copy of each tag and line.
  localparam int unsigned LINE_LSB = LINE_OFF_BITS - WORD_OFF_BITS;

  logic [ LQ_ENTRIES-1:0] inval_q;
  logic [ LQ_ENTRIES-1:0] due_1_q;
  logic [ LQ_ENTRIES-1:0] due_2_q;
  logic [ LQ_ENTRIES-1:0] due_now;
  logic [ LQ_ENTRIES-1:0] live;
  logic [            1:0] recent_valid_q;
  logic [            1:0] recent_line_q;
  logic                   invalidate;
  logic [LQ_PTR_BITS-1:0] result_index;
  logic                   result_inval;

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(logic [WORD_ADDR_BITS-1:0] word);
    return word[WORD_ADDR_BITS-1:LINE_LSB];
  endfunction

  // Only line bit 0 is free, so the recent lines keep that bit
  assign invalidate = line_event_i.valid && line_event_i.kind == LINE_EVENT_INVAL;
  assign result_index = wb_q.lq.idx[LQ_PTR_BITS-1:0];
  assign result_inval = (invalidate && line_event_i.line == line_of(
      wb_word_q
  )) || (recent_valid_q[0] && recent_line_q[0] == wb_word_q[LINE_LSB]) ||
      (recent_valid_q[1] && recent_line_q[1] == wb_word_q[LINE_LSB]);
  assign exposed = valid_q & done_q & inval_q;

  always_comb begin
    due_now = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      live[i] = !killed(flush, entry_rob_q[i]);
      if (probe[0].valid && !killed(
              flush, probe[0].rob
          ) && exposed[i] && rob_older(
              probe[0].rob, entry_rob_q[i]
          ) && line_of(
              entry_word_q[i]
          ) == line_of(
              probe[0].addr.word
          )) begin
        due_now[i] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      inval_q        <= '0;
      recent_valid_q <= '0;
      recent_line_q  <= '0;
      due_1_q        <= '0;
      due_2_q        <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[0], invalidate};
      recent_line_q  <= {recent_line_q[0], line_event_i.line[0]};
      for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
        if (invalidate && line_event_i.line == line_of(entry_word_q[i])) begin
          inval_q[i] <= 1'b1;
        end
        if (wb_result[0].valid && wb_translated_q && result_index == LQ_PTR_BITS'(i)) begin
          inval_q[i] <= result_inval;
        end
        if (alloc && tail_q.idx[LQ_PTR_BITS-1:0] == LQ_PTR_BITS'(i)) begin
          inval_q[i] <= 1'b0;
        end
      end
      due_1_q <= due_now & live;
      due_2_q <= due_1_q & live;
    end
  end

  assign due = due_2_q;

  always_comb begin
    missed = 1'b0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (due_2_q[i] && !(flush_request.valid && !rob_older(
              entry_rob_q[i], flush_request.rob
          ))) begin
        missed = 1'b1;
      end
    end
  end

  // The LQ compares lines and words only for equality, so two lines of two
  // words each stand for any address pattern.
  always_comb begin
    assume (alloc_word_i[WORD_ADDR_BITS-1:4] == '0 && alloc_word_i[2:1] == '0);
    assume (line_event_i.line[LINE_ADDR_BITS-1:1] == '0);
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (!missed);
    end
  end

  // ===========================================================================
  // Invariants
  // ===========================================================================
  // They hold in every reachable state and make the induction close. They
  // tie the core model, the pipe and the load queue's own entry state to one
  // another, so the proof starts from any state a run can reach, over every
  // lap of the LQ ring and of the ROB tags.
  localparam int unsigned LQ_NUM_BITS = LQ_PTR_BITS + 1;
  localparam int unsigned ROB_NUM_BITS = $clog2(ROB_SPAN) + 1;

  typedef logic [LQ_NUM_BITS-1:0] lq_num_t;
  typedef logic [ROB_NUM_BITS-1:0] rob_num_t;

  function automatic lq_num_t lq_num(lq_tag_t tag);
    return {tag.wrap, tag.idx[LQ_PTR_BITS-1:0]};
  endfunction

  function automatic rob_num_t rob_num(rob_tag_t rob);
    return {rob.wrap, rob.idx[ROB_NUM_BITS-2:0]};
  endfunction

  // Pass of each entry in flight: claimed, in the replay register, S1 to WB
  typedef enum logic [2:0] {
    FLIGHT_CLAIM  = 3'd0,
    FLIGHT_REPLAY = 3'd1,
    FLIGHT_S1     = 3'd2,
    FLIGHT_S2     = 3'd3,
    FLIGHT_S3     = 3'd4,
    FLIGHT_WB     = 3'd5
  } flight_e;

  localparam int unsigned FLIGHTS = 6;

  logic     [    FLIGHTS-1:0]                  flight_valid;
  lq_tag_t  [    FLIGHTS-1:0]                  flight_lq;
  rob_tag_t [    FLIGHTS-1:0]                  flight_rob;
  logic     [    FLIGHTS-1:0][LQ_ENTRIES-1:0]  flight_at;
  logic     [ LQ_ENTRIES-1:0]                  in_flight;
  logic     [ LQ_ENTRIES-1:0][   FLIGHTS-1:0]  flight_entry;
  logic     [ LQ_ENTRIES-1:0]                  lagging;
  logic     [ LQ_ENTRIES-1:0][LQ_PTR_BITS-1:0] distance;
  rob_num_t                                    head_rob;
  lq_tag_t                                     head_seen;

  assign head_seen = u_lq.u_ctrl.head_seen_q;
  assign head_rob  = rob_num(rob_q) - rob_num_t'(count);

  always_comb begin
    flight_valid                = '0;
    flight_lq                   = '0;
    flight_rob                  = '0;
    flight_valid[FLIGHT_CLAIM]  = u_lq.u_ctrl.u_sched.claim_q[0];
    flight_lq[FLIGHT_CLAIM].idx = LQ_IDX_BITS'(u_lq.u_ctrl.u_sched.claim_row_q[0]);
    flight_lq[FLIGHT_CLAIM].wrap =
        entry_lq_q[u_lq.u_ctrl.u_sched.claim_row_q[0][LQ_PTR_BITS-1:0]].wrap;
    flight_rob[FLIGHT_CLAIM] = entry_rob_q[u_lq.u_ctrl.u_sched.claim_row_q[0][LQ_PTR_BITS-1:0]];
    flight_valid[FLIGHT_REPLAY] = replay[0].valid;
    flight_lq[FLIGHT_REPLAY]    = replay[0].lq;
    flight_rob[FLIGHT_REPLAY]   = replay[0].rob;
    flight_valid[FLIGHT_S1]     = s1_q.valid;
    flight_lq[FLIGHT_S1]        = s1_q.lq;
    flight_rob[FLIGHT_S1]       = s1_q.rob;
    flight_valid[FLIGHT_S2]     = s2_q.valid;
    flight_lq[FLIGHT_S2]        = s2_q.lq;
    flight_rob[FLIGHT_S2]       = s2_q.rob;
    flight_valid[FLIGHT_S3]     = s3_q.valid;
    flight_lq[FLIGHT_S3]        = s3_q.lq;
    flight_rob[FLIGHT_S3]       = s3_q.rob;
    flight_valid[FLIGHT_WB]     = wb_q.valid;
    flight_lq[FLIGHT_WB]        = wb_q.lq;
    flight_rob[FLIGHT_WB]       = wb_q.rob;

    flight_at = '0;
    in_flight = '0;
    for (int unsigned f = 0; f < FLIGHTS; f++) begin
      for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
        flight_at[f][i] = flight_valid[f] && flight_lq[f].idx == LQ_IDX_BITS'(i);
        flight_entry[i][f] = flight_at[f][i];
        in_flight[i] |= flight_at[f][i];
      end
    end

    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      distance[i] = LQ_PTR_BITS'(i) - head_q.idx[LQ_PTR_BITS-1:0];
      lagging[i]  = head_seen != head_q && head_seen.idx == LQ_IDX_BITS'(i);
    end
  end

  // A flush request waiting in the order unit names a load at most three
  // retirements behind the head and never past the tail
  function automatic logic near_head(rob_tag_t rob);
    return 32'(rob.idx) < ROB_SPAN &&
           rob_num(rob) - head_rob + rob_num_t'(3) <= rob_num_t'(LQ_ENTRIES + 2);
  endfunction

  // Core model and pipe
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      a_inv_replay_claim : assert (!replay[0].valid || (claim_q && !replay[0].done));
      a_inv_s3_word : assert (!s3_q.valid ||
                              s3_word_q == entry_word_q[s3_q.lq.idx[LQ_PTR_BITS-1:0]]);
      a_inv_wb_word : assert (!wb_q.valid ||
                              wb_word_q == entry_word_q[wb_q.lq.idx[LQ_PTR_BITS-1:0]]);
      a_inv_s3_part : assert (!(s3_q.valid && translated_q) ||
                              u_lq.u_addr.part_valid_q[s3_q.lq.idx[LQ_PTR_BITS-1:0]][0]);
      a_inv_s3_mark : assert (!(s3_q.valid && translated_q && recent_valid_q[0] &&
                                recent_line_q[0] == s3_word_q[LINE_LSB]) ||
                              u_lq.u_addr.u_order.mark_q[s3_q.lq.idx[LQ_PTR_BITS-1:0]]);
      a_inv_wb_part : assert (!(wb_q.valid && wb_translated_q) ||
                              u_lq.u_addr.part_valid_q[wb_q.lq.idx[LQ_PTR_BITS-1:0]][0]);
      a_inv_wb_mark : assert (!(wb_q.valid && wb_translated_q &&
                                ((recent_valid_q[0] && recent_line_q[0] == wb_word_q[LINE_LSB]) ||
                                 (recent_valid_q[1] && recent_line_q[1] == wb_word_q[LINE_LSB]))) ||
                              u_lq.u_addr.u_order.mark_q[wb_q.lq.idx[LQ_PTR_BITS-1:0]]);
      a_inv_pending : assert (!u_lq.u_addr.u_order.pending_q.valid ||
                              near_head(u_lq.u_addr.u_order.pending_q.rob));
      a_inv_load_load : assert (!u_lq.u_addr.u_order.load_load_q.valid ||
                                near_head(u_lq.u_addr.u_order.load_load_q.rob));
      a_inv_seen : assert (32'(head_seen.idx) < LQ_ENTRIES && (head_seen == head_q || lq_next(head_seen) == head_q));
      a_inv_head_range : assert (32'(head_q.idx) < LQ_ENTRIES && 32'(tail_q.idx) < LQ_ENTRIES);
      a_inv_rob_range : assert (32'(rob_q.idx) < ROB_SPAN);
      a_inv_count : assert (lq_num(tail_q) - lq_num(head_q) == lq_num_t'(count));
      a_inv_recover : assert (recover_q != 2'd3);
    end
  end

  for (genvar g = 0; g < LQ_ENTRIES; g++) begin : g_inv_entry
    always_ff @(posedge clk_i) begin
      if (rst_ni) begin
        a_inv_ring : assert (valid_q[g] == (32'(distance[g]) < 32'(count)));
        a_inv_word : assert (entry_word_q[g][WORD_ADDR_BITS-1:4] == '0 && entry_word_q[g][2:1] == '0);
        a_inv_rob_idx : assert (32'(entry_rob_q[g].idx) < ROB_SPAN);
        a_inv_tag : assert (!valid_q[g] ||
                            (entry_lq_q[g].idx == LQ_IDX_BITS'(g) &&
                             lq_num(entry_lq_q[g]) == lq_num(head_q) + lq_num_t'(distance[g])));
        a_inv_rob : assert (!valid_q[g] ||
                            rob_num(entry_rob_q[g]) == head_rob + rob_num_t'(distance[g]));
        a_inv_issued : assert (!valid_q[g] || !done_q[g] || issued_q[g]);

        // Load queue entry state
        a_inv_lq_valid : assert (u_lq.u_ctrl.valid_q[g] == (valid_q[g] || lagging[g]));
        a_inv_lq_tag : assert (!u_lq.u_ctrl.valid_q[g] ||
                               (u_lq.u_ctrl.wrap_q[g] == entry_lq_q[g].wrap &&
                                u_lq.u_ctrl.rob_q[g] == entry_rob_q[g] &&
                                u_lq.u_ctrl.uop_type_q[g] == UOP_LOAD));
        a_inv_lq_lag_tag : assert (!lagging[g] ||
                                   (entry_lq_q[g] == head_seen &&
                                    rob_num(entry_rob_q[g]) == head_rob - rob_num_t'(1)));
        a_inv_lq_lag_done : assert (!lagging[g] || u_lq.u_ctrl.state_q[g] == 2'd3);
        a_inv_lq_done : assert (!valid_q[g] || ((u_lq.u_ctrl.state_q[g] == 2'd3) == done_q[g]));
        a_inv_lq_idle : assert (!valid_q[g] ||
                                ((u_lq.u_ctrl.state_q[g] == 2'd0) ==
                                 (!issued_q[g] || (flight_at[FLIGHT_S1][g] && s1_q.first))));
        a_inv_lq_pipe : assert (!valid_q[g] ||
                                ((u_lq.u_ctrl.state_q[g] == 2'd1) ==
                                 (in_flight[g] && !(flight_at[FLIGHT_S1][g] && s1_q.first))));
        a_inv_lq_ready : assert (!u_lq.u_ctrl.u_sched.ready_q[g] || !u_lq.u_ctrl.valid_q[g] ||
                                 u_lq.u_ctrl.u_sched.selected_q[g] ||
                                 u_lq.u_ctrl.state_q[g] == 2'd2);
        a_inv_lq_selected : assert (u_lq.u_ctrl.u_sched.selected_q[g] == flight_at[FLIGHT_CLAIM][g]);
        a_inv_part_split : assert (!u_lq.u_addr.part_valid_q[g][1]);
        a_inv_part_word : assert (!u_lq.u_ctrl.valid_q[g] || !u_lq.u_addr.part_valid_q[g][0] ||
                                  u_lq.u_addr.part_word_q[g][0] == entry_word_q[g]);
        a_inv_part_done : assert (!valid_q[g] || !done_q[g] || u_lq.u_addr.part_valid_q[g][0]);
        a_inv_mark : assert (!exposed[g] || u_lq.u_addr.u_order.mark_q[g]);
        a_inv_flight_once : assert ((flight_entry[g] & (flight_entry[g] - 1'b1)) == '0);
      end
    end
  end

  // Passes in flight
  for (genvar f = 0; f < FLIGHTS; f++) begin : g_inv_flight
    logic [LQ_PTR_BITS-1:0] index;

    assign index = flight_lq[f].idx[LQ_PTR_BITS-1:0];

    always_ff @(posedge clk_i) begin
      if (rst_ni && flight_valid[f]) begin
        a_inv_flight : assert (32'(flight_lq[f].idx) < LQ_ENTRIES && valid_q[index] &&
                               entry_lq_q[index] == flight_lq[f] &&
                               entry_rob_q[index] == flight_rob[f] && !done_q[index] &&
                               issued_q[index]);
      end
    end
  end

`ifdef FV_COVER
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      c_due : cover (due != '0);
      c_head_wrap : cover (head_q.wrap);
      c_rob_wrap : cover (rob_q.wrap);
    end
  end
`endif

endmodule
