// =============================================================================
// fv_free_sb.sv : store-buffer entries freed within a bound
// =============================================================================

module fv_free_sb
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 2
) (
    input logic clk_i,

    // Next store from the SQ head and next atomic request
    input sq_commit_t     next_commit_i,
    input sb_atomic_req_t next_atomic_i,

    // Ownership
    input logic                   own_req_ready_i,
    input logic                   own_rsp_valid_i,
    input logic [SB_IDX_BITS-1:0] own_rsp_entry_i,
    input logic                   own_rsp_error_i,
    input logic [   WAY_BITS-1:0] own_rsp_way_i,
    input own_drop_t              own_drop_raw_i,
    input line_event_t            line_event_raw_i,

    // Cache, atomics and I/O
    input logic             [DC_BANKS-1:0] drain_gnt_i,
    input logic                            atomic_write_valid_i,
    input logic                            io_store_done_i,
    input lock_wait_t                      lock_wait_raw_i,
    input logic                            sfence_wait_i,
    input logic                            barrier_wait_i
);

  localparam int unsigned IDX_BITS = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;

  // ===========================================================================
  // Environment bounds
  // ===========================================================================
  // READY_WAIT and RSP_WAIT bound the MSHR side, REFUSE_RUN the refusals of
  // one bank in a row, SNOOP_WAIT the cycles a snoop that waited on the lock
  // may still take once the line is free, IO_WAIT the WriteAck of an I/O
  // store and AMO_WAIT the new word of an AMO. LOSS_MAX line events other
  // than that snoop may take the line of a head entry before its first write.
  // A refused entry sees the pulse of its line within DROP_WAIT cycles of its
  // answer, and pulses of any line may come at any other time.
  localparam int unsigned READY_WAIT   = 1;
  localparam int unsigned RSP_WAIT     = 2;
  localparam int unsigned REFUSE_RUN   = 2;
  localparam int unsigned SNOOP_WAIT   = 2;
  localparam int unsigned IO_WAIT      = 2;
  localparam int unsigned AMO_WAIT     = 2;
  localparam int unsigned LOSS_MAX     = 1;
  localparam int unsigned READ_LATENCY = 2;
  localparam int unsigned DROP_WAIT    = 2;

  // ===========================================================================
  // Bounds under test
  // ===========================================================================
  // One ownership round: a request of another entry still waiting for ready,
  // the head request loaded and accepted, and its answer. One drain attempt:
  // the refusal run of every bank and the cycle of the last grant. A head
  // first waits for the snoop that waited on the lock of the entry before it,
  // which takes its line once, and loses it at most LOSS_MAX more times. An
  // atomic entry adds its read, the array latency and the new word, and is
  // alone in the buffer. An I/O entry waits for its WriteAck only. An entry
  // waits for every older entry, each of which leaves the cycle after its
  // last grant.
  localparam int unsigned ASK_WAIT      = 2 * (READY_WAIT + 1) + 1 + RSP_WAIT + 1;
  localparam int unsigned DRAIN_WAIT    = REFUSE_RUN + 2;
  localparam int unsigned YIELD_WAIT    = SNOOP_WAIT + 3;
  localparam int unsigned ATOMIC_WAIT   = DRAIN_WAIT + READ_LATENCY + AMO_WAIT + DRAIN_WAIT;
  localparam int unsigned STORE_TENURE  = YIELD_WAIT + (LOSS_MAX + 1) * (ASK_WAIT + DRAIN_WAIT);
  localparam int unsigned ATOMIC_TENURE = STORE_TENURE + ATOMIC_WAIT;
  localparam int unsigned IO_TENURE     = IO_WAIT + 1;
  localparam int unsigned QUEUE_WAIT    = (SB_ENTRIES - 1) * (STORE_TENURE + 1);
  localparam int unsigned AGE_BITS      = $clog2(((ATOMIC_TENURE > QUEUE_WAIT) ? ATOMIC_TENURE : QUEUE_WAIT) + 2);

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic first_q = 1'b1;
  logic rst_n;

  assign rst_n = !first_q;

  always_ff @(posedge clk_i) begin
    first_q <= 1'b0;
  end

  // ===========================================================================
  // Stimulus shape
  // ===========================================================================
  // Eight lines, differing in bits 7, 6 and 0. Bit 7 selects an I/O page,
  // because the PMA is fixed per page, and bits 6 and 0 give two lines in
  // each of two sets, so that a lock or a refusal can fall on the set of
  // another line. Every store writes one byte of each word it covers and
  // carries no data. Freeing depends only on the lines and words of an
  // entry, and a narrow shape keeps the state small.
  localparam int unsigned TAG_BIT = 6;
  localparam int unsigned IO_BIT  = 7;

  function automatic logic [LINE_ADDR_BITS-1:0] shape_line(logic [LINE_ADDR_BITS-1:0] line);
    logic [LINE_ADDR_BITS-1:0] shaped;
    shaped          = '0;
    shaped[0]       = line[0];
    shaped[TAG_BIT] = line[TAG_BIT];
    shaped[IO_BIT]  = line[IO_BIT];
    return shaped;
  endfunction

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(logic [WORD_ADDR_BITS-1:0] word);
    return word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  endfunction

  function automatic logic [WORD_ADDR_BITS-1:0] shape_word(logic [WORD_ADDR_BITS-1:0] word);
    return {shape_line(line_of(word)), word[WORD_OFF_BITS-1:0]};
  endfunction

  // Part 1 is the next word, and a store that would leave the eight lines
  // has one part, as does an I/O store
  function automatic sq_commit_t shape_commit(sq_commit_t raw);
    sq_commit_t shaped;
    logic       crosses;
    shaped             = '0;
    shaped.valid       = raw.valid;
    shaped.barrier     = raw.barrier;
    shaped.part0.valid = 1'b1;
    shaped.part0.word  = shape_word(raw.part0.word);
    shaped.part0.mask  = 8'h01;
    shaped.attr        = shaped.part0.word[WORD_OFF_BITS+IO_BIT] ? PMA_IO : PMA_MEM;
    crosses            = (shaped.part0.word[WORD_OFF_BITS-1:0] == '1) && shaped.part0.word[WORD_OFF_BITS];
    shaped.part1.valid = raw.part1.valid && (shaped.attr == PMA_MEM) && !crosses;
    shaped.part1.word  = shaped.part0.word + 1'b1;
    shaped.part1.mask  = 8'h01;
    return shaped;
  endfunction

  function automatic sb_atomic_req_t shape_atomic(sb_atomic_req_t raw);
    sb_atomic_req_t shaped;
    shaped       = '0;
    shaped.valid = raw.valid;
    shaped.kind  = raw.kind;
    shaped.word  = shape_word(raw.word);
    shaped.word[WORD_OFF_BITS+IO_BIT] = 1'b0;
    shaped.mask  = 8'h01;
    shaped.held  = raw.held || (raw.kind == ATOMIC_WRITE);
    shaped.way   = raw.way;
    return shaped;
  endfunction

  line_event_t line_event_i;
  lock_wait_t  lock_wait_i;
  own_drop_t   own_drop_i;

  always_comb begin
    own_drop_i         = own_drop_raw_i;
    own_drop_i.valid   = rst_n && own_drop_raw_i.valid;
    own_drop_i.line    = shape_line(own_drop_raw_i.line);
    line_event_i       = line_event_raw_i;
    line_event_i.valid = rst_n && line_event_raw_i.valid;
    line_event_i.line  = shape_line(line_event_raw_i.line);
    lock_wait_i        = lock_wait_raw_i;
    lock_wait_i.valid  = rst_n && lock_wait_raw_i.valid;
    lock_wait_i.line   = shape_line(lock_wait_raw_i.line);
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  sq_commit_t       commit;
  logic             commit_ready;
  own_req_t         own_req;
  own_rsp_t         own_rsp;
  dc_drain_req_t    drain;
  dc_lock_t         lock;
  io_store_t        io_store;
  sb_atomic_req_t   atomic_req;
  logic             atomic_req_ready;
  sb_atomic_write_t atomic_write;
  sb_atomic_rsp_t   atomic_rsp;
  dc_drain_rdata_t  drain_rdata;
  sb_fwd_rsp_t      fwd_rsp;
  logic             empty;

  tnl_sb #(
      .SB_ENTRIES(SB_ENTRIES),
      .LOAD_PIPES(1)
  ) u_sb (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .commit_i          (commit),
      .commit_ready_o    (commit_ready),
      .fwd_req_i         ('0),
      .fwd_ppn_i         ('0),
      .fwd_rsp_o         (fwd_rsp),
      .own_req_o         (own_req),
      .own_req_ready_i   (own_req_ready_i),
      .own_rsp_i         (own_rsp),
      .own_drop_i        (own_drop_i),
      .line_event_i      (line_event_i),
      .drain_o           (drain),
      .drain_gnt_i       (drain_gnt_i),
      .lock_o            (lock),
      .keep_o            (),
      .atomic_req_i      (atomic_req),
      .atomic_req_ready_o(atomic_req_ready),
      .atomic_write_i    (atomic_write),
      .atomic_rsp_o      (atomic_rsp),
      .drain_rdata_i     (drain_rdata),
      .io_store_o        (io_store),
      .io_store_done_i   (io_store_done_i),
      .lock_wait_i       (lock_wait_i),
      .sfence_wait_i     (sfence_wait_i),
      .barrier_wait_i    (barrier_wait_i),
      .empty_o           (empty)
  );

  // ===========================================================================
  // SQ head and atomics unit
  // ===========================================================================
  // Offers are registered and held until taken. An atomic op is at the ROB
  // head, so no store commits from its request until its entry has left, and
  // a new atomic request waits for the last one to finish.
  sq_commit_t     offer_q;
  sb_atomic_req_t atomic_offer_q;
  logic           atomic_busy_q;
  logic           commit_take;
  logic           atomic_take;

  assign commit_take = commit.valid && commit_ready;
  assign atomic_take = atomic_req.valid && atomic_req_ready;

  always_comb begin
    commit           = offer_q;
    commit.valid     = rst_n && offer_q.valid;
    atomic_req       = atomic_offer_q;
    atomic_req.valid = rst_n && atomic_offer_q.valid;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      offer_q.valid        <= 1'b0;
      atomic_offer_q.valid <= 1'b0;
      atomic_busy_q        <= 1'b0;
    end else begin
      if (offer_q.valid ? commit_take : (!atomic_offer_q.valid && !atomic_busy_q)) begin
        offer_q <= shape_commit(next_commit_i);
      end
      if (atomic_offer_q.valid ? atomic_take : (!offer_q.valid && !atomic_busy_q)) begin
        atomic_offer_q <= shape_atomic(next_atomic_i);
      end
      if (atomic_take) begin
        atomic_busy_q <= 1'b1;
      end else if (atomic_rsp.valid && atomic_rsp.done) begin
        atomic_busy_q <= 1'b0;
      end
    end
  end

  // Stores as the SQ hands them over, atomics as tnl_amo sends them. An SC
  // arrives with its held line, and atomics never go to an I/O page.
  always_comb begin
    if (next_commit_i.valid) begin
      assume (!next_atomic_i.valid);
    end
    if (next_atomic_i.valid) begin
      assume (next_atomic_i.kind inside {ATOMIC_RMW, ATOMIC_READ, ATOMIC_WRITE});
    end
  end

  // ===========================================================================
  // Ownership model
  // ===========================================================================
  // One request per entry is outstanding. It is taken within READY_WAIT
  // cycles and answered within RSP_WAIT cycles, with the line in M or E or
  // with a refusal, for the line it named.
  logic [    SB_ENTRIES-1:0]                     asked_q;
  logic [    SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] asked_line_q;
  logic [    SB_ENTRIES-1:0][               2:0] asked_wait_q;
  logic [               2:0]                     ready_wait_q;
  logic [      IDX_BITS-1:0]                     rsp_entry;
  logic [      IDX_BITS-1:0]                     req_entry;
  logic                                          req_take;

  assign rsp_entry = own_rsp_entry_i[IDX_BITS-1:0];
  assign req_entry = own_req.entry[IDX_BITS-1:0];
  assign req_take  = own_req.valid && own_req_ready_i;

  always_comb begin
    own_rsp       = '0;
    own_rsp.valid = rst_n && own_rsp_valid_i;
    own_rsp.entry = own_rsp_entry_i;
    own_rsp.line  = asked_line_q[rsp_entry];
    own_rsp.owned = !own_rsp_error_i;
    own_rsp.error = own_rsp_error_i;
    own_rsp.way   = own_rsp_way_i;
  end

  always_comb begin
    assume (own_rsp_entry_i < SB_IDX_BITS'(SB_ENTRIES));
    if (own_rsp_valid_i) begin
      assume (asked_q[rsp_entry]);
    end
    if (rst_n && own_req.valid && (32'(ready_wait_q) == READY_WAIT)) begin
      assume (own_req_ready_i);
    end
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (asked_q[e] && (32'(asked_wait_q[e]) == RSP_WAIT)) begin
        assume (own_rsp_valid_i && (rsp_entry == IDX_BITS'(e)));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      asked_q      <= '0;
      ready_wait_q <= '0;
    end else begin
      ready_wait_q <= (own_req.valid && !own_req_ready_i) ? ready_wait_q + 1'b1 : '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (asked_q[e]) begin
          asked_wait_q[e] <= asked_wait_q[e] + 1'b1;
        end
      end
      if (own_rsp.valid) begin
        asked_q[rsp_entry] <= 1'b0;
      end
      if (req_take) begin
        asked_q[req_entry]      <= 1'b1;
        asked_line_q[req_entry] <= own_req.line;
        asked_wait_q[req_entry] <= 3'd1;
      end
    end
  end

  // A refused entry that has waited DROP_WAIT cycles is dropped now. Of two
  // such entries of different lines one waits a cycle more.
  logic [SB_ENTRIES-1:0][1:0] drop_wait_q;
  logic [SB_ENTRIES-1:0]      drop_due;
  logic [SB_ENTRIES-1:0]      drop_match;

  always_comb begin
    for (int e = 0; e < SB_ENTRIES; e++) begin
      drop_due[e]   = u_sb.denied_q[e] && (32'(drop_wait_q[e]) >= DROP_WAIT);
      drop_match[e] = own_drop_i.valid && (own_drop_i.line == u_sb.line_q[e]);
    end
    if (rst_n && (drop_due != '0)) begin
      assume ((drop_due & drop_match) != '0);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (!rst_n || !u_sb.denied_q[e]) begin
        drop_wait_q[e] <= '0;
      end else if (drop_wait_q[e] != '1) begin
        drop_wait_q[e] <= drop_wait_q[e] + 1'b1;
      end
    end
  end

  // ===========================================================================
  // Drain grants
  // ===========================================================================
  // Each bank refuses an offered word at most REFUSE_RUN cycles in a row
  logic [DC_BANKS-1:0][1:0] refused_q;
  logic [DC_BANKS-1:0]      forced;
  logic                     any_grant;

  assign any_grant = (drain.valid & drain_gnt_i) != '0;

  always_comb begin
    for (int b = 0; b < DC_BANKS; b++) begin
      forced[b] = drain.valid[b] && (32'(refused_q[b]) == REFUSE_RUN);
    end
    assume ((forced & ~drain_gnt_i) == '0);
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      refused_q <= '0;
    end else begin
      for (int b = 0; b < DC_BANKS; b++) begin
        refused_q[b] <= (drain.valid[b] && !drain_gnt_i[b]) ? refused_q[b] + 1'b1 : '0;
      end
    end
  end

  // ===========================================================================
  // Atomics unit and I/O
  // ===========================================================================
  // The array returns a read word READ_LATENCY cycles after its grant, the
  // new word of an AMO follows within AMO_WAIT cycles, and the WriteAck of an
  // I/O store within IO_WAIT cycles.
  logic [  READ_LATENCY-1:0] read_q;
  logic                      atomic_rmw_q;
  logic                      atomic_held_q;
  logic [LINE_ADDR_BITS-1:0] atomic_line_q;
  logic                      write_due_q;
  logic [               1:0] write_wait_q;
  logic [               2:0] io_wait_q;

  always_comb begin
    drain_rdata.valid  = read_q[READ_LATENCY-1];
    drain_rdata.data   = '0;
    atomic_write.valid = rst_n && atomic_write_valid_i;
    atomic_write.data  = '0;
  end

  always_comb begin
    if (atomic_write_valid_i) begin
      assume (write_due_q);
    end
    if (write_due_q && (32'(write_wait_q) == AMO_WAIT)) begin
      assume (atomic_write_valid_i);
    end
    if (io_store_done_i) begin
      assume (io_store.valid);
    end
    if (io_store.valid && (32'(io_wait_q) == IO_WAIT)) begin
      assume (io_store_done_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      read_q        <= '0;
      atomic_held_q <= 1'b0;
      write_due_q   <= 1'b0;
      write_wait_q  <= '0;
      io_wait_q     <= '0;
    end else begin
      read_q <= {read_q[READ_LATENCY-2:0], drain.read && any_grant};
      if (atomic_take) begin
        atomic_rmw_q  <= (atomic_req.kind == ATOMIC_RMW);
        atomic_held_q <= atomic_req.held;
        atomic_line_q <= line_of(atomic_req.word);
      end else if (atomic_rsp.valid && atomic_rsp.done) begin
        atomic_held_q <= 1'b0;
      end
      if (drain_rdata.valid && atomic_rmw_q) begin
        write_due_q  <= 1'b1;
        write_wait_q <= 2'd1;
      end else if (atomic_write.valid) begin
        write_due_q <= 1'b0;
      end else if (write_due_q) begin
        write_wait_q <= write_wait_q + 1'b1;
      end
      io_wait_q <= (io_store.valid && !io_store_done_i) ? io_wait_q + 1'b1 : '0;
    end
  end

  // ===========================================================================
  // Snoops and evictions
  // ===========================================================================
  // A line event never meets a locked set, the set of a grant in the same
  // cycle or the line of a held atomic entry, because the cache holds the
  // snoop or skips the way. The check is by set, which is stricter than by
  // line.
  logic [LINE_ADDR_BITS-1:0] event_line;
  logic [      SET_BITS-1:0] event_set;

  assign event_line = line_event_i.line;
  assign event_set  = event_line[SET_BITS-1:0];

  always_comb begin
    if (line_event_i.valid) begin
      assume (!(lock.valid && (lock.set == event_set)));
      assume (!(any_grant && (drain.set == event_set)));
      assume (!(atomic_held_q && (atomic_line_q == event_line)));
    end
  end

  // A snoop that found the lock of the SB names the locked line, and is retried
  // until it is performed. It is performed within SNOOP_WAIT cycles in which
  // nothing holds it: no lock or forced grant on its set and no held atomic
  // entry. One snoop waits at a time.
  logic                      owed_q;
  logic [LINE_ADDR_BITS-1:0] owed_line_q;
  logic [LINE_ADDR_BITS-1:0] locked_line_q;
  logic [               2:0] owed_wait_q;
  logic                      owed_free;
  logic                      owed_event;

  assign owed_free = owed_q && !(lock.valid && (lock.set == owed_line_q[SET_BITS-1:0]))
                  && !((forced != '0) && (drain.set == owed_line_q[SET_BITS-1:0]))
                  && !(atomic_held_q && (atomic_line_q == owed_line_q));
  assign owed_event = owed_q && line_event_i.valid && (event_line == owed_line_q);

  always_comb begin
    if (lock_wait_i.valid) begin
      assume (lock.valid && (lock_wait_i.line == locked_line_q));
      assume (!owed_q || (lock_wait_i.line == owed_line_q));
    end
    if (owed_free && (32'(owed_wait_q) == SNOOP_WAIT)) begin
      assume (line_event_i.valid && (event_line == owed_line_q));
    end
  end

  always_ff @(posedge clk_i) begin
    if (any_grant) begin
      locked_line_q <= u_sb.line_q[u_sb.head_q];
    end
    if (!rst_n) begin
      owed_q <= 1'b0;
    end else begin
      if (owed_event) begin
        owed_q <= 1'b0;
      end else if (lock_wait_i.valid && !owed_q) begin
        owed_q      <= 1'b1;
        owed_line_q <= lock_wait_i.line;
        owed_wait_q <= '0;
      end else if (owed_free) begin
        owed_wait_q <= owed_wait_q + 1'b1;
      end
    end
  end

  // Any other line event takes the line of the head entry before its first
  // write at most LOSS_MAX times
  logic [IDX_BITS-1:0]       head;
  logic                      head_open;
  logic [LINE_ADDR_BITS-1:0] head_line;
  logic [IDX_BITS-1:0]       loss_head_q;
  logic [1:0]                losses_q;
  logic [1:0]                losses;
  logic                      head_owned;
  logic                      head_loss;

  assign head      = u_sb.head_q;
  assign head_line = u_sb.line_q[head];
  assign head_open = u_sb.valid_q[head] && !u_sb.linger_q[head] && !u_sb.started_q;
  assign losses    = (loss_head_q == head) ? losses_q : '0;
  assign head_owned = u_sb.owned_q[head] || (own_rsp.valid && own_rsp.owned && (rsp_entry == head));
  assign head_loss  = rst_n && line_event_i.valid && !owed_event && head_open && head_owned
                   && (event_line == head_line);

  always_comb begin
    if (head_loss) begin
      assume (32'(losses) < LOSS_MAX);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      loss_head_q <= '0;
      losses_q    <= '0;
    end else begin
      loss_head_q <= head;
      losses_q    <= losses + 2'(head_loss);
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // An entry is freed when its valid bit clears. Each entry waits at most
  // QUEUE_WAIT cycles behind older entries, stays the head at most its
  // tenure, and is freed in the cycle after it has left. The wait counter is
  // cleared only by the free, so an entry that the head passes without
  // freeing it keeps counting.
  logic [SB_ENTRIES-1:0][AGE_BITS-1:0] wait_q;
  logic [SB_ENTRIES-1:0][         1:0] left_q;
  logic [  AGE_BITS-1:0]               head_age_q;
  logic [  IDX_BITS-1:0]               head_last_q;
  logic                                head_live;
  int unsigned                         tenure;

  assign head_live = u_sb.valid_q[head] && !u_sb.linger_q[head];

  always_comb begin
    tenure = STORE_TENURE;
    if (u_sb.atomic_q[head]) begin
      tenure = ATOMIC_TENURE;
    end else if (u_sb.io_q[head]) begin
      tenure = IO_TENURE;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      wait_q     <= '0;
      left_q     <= '0;
      head_age_q <= '0;
    end else begin
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (!u_sb.valid_q[e]) begin
          wait_q[e] <= '0;
          left_q[e] <= '0;
        end else begin
          if ((head != IDX_BITS'(e)) && (32'(wait_q[e]) <= QUEUE_WAIT)) begin
            wait_q[e] <= wait_q[e] + 1'b1;
          end
          if (u_sb.head_done && (head == IDX_BITS'(e))) begin
            left_q[e] <= 2'd1;
          end else if ((left_q[e] != '0) && (left_q[e] != '1)) begin
            left_q[e] <= left_q[e] + 1'b1;
          end
        end
      end
      if (!head_live || (head != head_last_q)) begin
        head_age_q <= '0;
      end else if (32'(head_age_q) <= ATOMIC_TENURE) begin
        head_age_q <= head_age_q + 1'b1;
      end
    end
    head_last_q <= head;
  end

  always_comb begin
    if (rst_n) begin
      a_head_leaves : assert (!(head_live && (head == head_last_q)) || (32'(head_age_q) <= tenure));
    end
  end

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
    always_comb begin
      if (rst_n) begin
        a_reaches_head : assert (32'(wait_q[e]) <= QUEUE_WAIT);
        a_freed_after_leaving : assert (!u_sb.valid_q[e] || (left_q[e] <= 2'd1));
      end
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_full : cover (u_sb.valid_q == '1);
      c_loss : cover (head_loss);
      c_yield : cover (head_live && u_sb.head_yields);
      c_atomic_rmw : cover (atomic_write.valid);
      c_io_done : cover (io_store_done_i);
      c_error : cover (own_rsp.valid && own_rsp.error);
      c_drop : cover (u_sb.drop_hit != '0);
    end
  end

endmodule
