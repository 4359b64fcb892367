// =============================================================================
// fv_sb_keeps.sv : store-buffer ways kept or asked for per set
// =============================================================================

module fv_sb_keeps
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES  = 4,
    parameter int unsigned DCACHE_WAYS = 3,
    parameter int unsigned DCACHE_SETS = 2
) (
    input logic clk_i,

    // Next store from the SQ head
    input sq_commit_t next_commit_i,

    // Cache and coherence side
    input logic                          own_req_ready_i,
    input logic                          own_rsp_valid_i,
    input logic        [SB_IDX_BITS-1:0] own_rsp_entry_i,
    input logic                          own_rsp_owned_i,
    input logic                          own_rsp_error_i,
    input logic        [   WAY_BITS-1:0] own_rsp_way_i,
    input line_event_t                   line_event_i,
    input logic        [   DC_BANKS-1:0] drain_gnt_i,
    input lock_wait_t                    lock_wait_i,
    input logic                          io_store_done_i,
    input logic                          sfence_wait_i,
    input logic                          barrier_wait_i
);

  localparam int unsigned IDX_BITS = $clog2(SB_ENTRIES);
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned USE_BITS = $clog2(SB_ENTRIES + 1);

  // Lines differ only in bits 0 to 2, so two sets hold four lines each
  localparam logic [LINE_ADDR_BITS-1:0] LINE_FREE = LINE_ADDR_BITS'('h7);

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
  // Unit
  // ===========================================================================
  sq_commit_t                       commit;
  logic                             commit_ready;
  own_req_t                         own_req;
  own_rsp_t                         own_rsp;
  dc_drain_req_t                    drain;
  dc_lock_t                         lock;
  io_store_t                        io_store;
  sb_atomic_rsp_t                   atomic_rsp;
  sb_fwd_rsp_t                      fwd_rsp;
  sb_keep_t       [SB_ENTRIES-1:0]  keep;
  logic                             head_ready;
  logic                             atomic_req_ready;
  logic                             empty;

  tnl_sb #(
      .SB_ENTRIES (SB_ENTRIES),
      .LOAD_PIPES (1),
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS)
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
      .own_drop_i        ('0),
      .line_event_i      (line_event_i),
      .drain_o           (drain),
      .drain_gnt_i       (drain_gnt_i),
      .lock_o            (lock),
      .keep_o            (keep),
      .head_ready_o      (head_ready),
      .atomic_req_i      ('0),
      .atomic_req_ready_o(atomic_req_ready),
      .atomic_write_i    ('0),
      .atomic_rsp_o      (atomic_rsp),
      .drain_rdata_i     ('0),
      .io_store_o        (io_store),
      .io_store_done_i   (io_store_done_i),
      .lock_wait_i       (lock_wait_i),
      .sfence_wait_i     (sfence_wait_i),
      .barrier_wait_i    (barrier_wait_i),
      .empty_o           (empty)
  );

  // ===========================================================================
  // SQ head model
  // ===========================================================================
  // The offered store is registered and held until taken
  sq_commit_t offer_q;

  always_comb begin
    commit       = offer_q;
    commit.valid = offer_q.valid && rst_n;
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      offer_q.valid <= 1'b0;
    end else if (!offer_q.valid || commit_ready) begin
      offer_q <= next_commit_i;
    end
  end

  always_comb begin
    if (next_commit_i.valid) begin
      assume (next_commit_i.part0.valid && (next_commit_i.part0.mask != '0));
      assume (!next_commit_i.part1.valid
              || ((next_commit_i.part1.word == next_commit_i.part0.word + 1'b1)
                  && (next_commit_i.part1.mask != '0)));
      assume (next_commit_i.attr inside {PMA_MEM, PMA_IO});
      assume ((next_commit_i.attr != PMA_IO) || !next_commit_i.part1.valid);
      assume ((next_commit_i.part0.word[WORD_ADDR_BITS-1:WORD_OFF_BITS] & ~LINE_FREE) == '0);
      assume ((next_commit_i.part1.word[WORD_ADDR_BITS-1:WORD_OFF_BITS] & ~LINE_FREE) == '0);
    end
  end

  // ===========================================================================
  // Ownership model
  // ===========================================================================
  // One request per entry is outstanding, answered a cycle or more later in
  // a way of the cache
  logic [SB_ENTRIES-1:0]                     asked_q;
  logic [SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] asked_line_q;
  logic [  IDX_BITS-1:0]                     rsp_entry;

  assign rsp_entry = own_rsp_entry_i[IDX_BITS-1:0];

  always_comb begin
    own_rsp       = '0;
    own_rsp.valid = own_rsp_valid_i && rst_n;
    own_rsp.entry = own_rsp_entry_i;
    own_rsp.line  = asked_line_q[rsp_entry];
    own_rsp.error = own_rsp_error_i;
    own_rsp.owned = own_rsp_owned_i && !own_rsp_error_i;
    own_rsp.way   = own_rsp_way_i;
  end

  always_comb begin
    assume (own_rsp_entry_i < SB_IDX_BITS'(SB_ENTRIES));
    assume (own_rsp_way_i < WAY_BITS'(DCACHE_WAYS));
    if (own_rsp_valid_i) begin
      assume (asked_q[rsp_entry]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      asked_q <= '0;
    end else begin
      if (own_rsp.valid) begin
        asked_q[rsp_entry] <= 1'b0;
      end
      if (own_req.valid && own_req_ready_i) begin
        asked_q[own_req.entry[IDX_BITS-1:0]]      <= 1'b1;
        asked_line_q[own_req.entry[IDX_BITS-1:0]] <= own_req.line;
      end
    end
  end

  // ===========================================================================
  // Cache side
  // ===========================================================================
  // A snoop or eviction never reaches a locked set, nor the set of a write
  // granted in the same cycle, and never meets a grant of its line
  logic any_write;

  assign any_write = (drain.valid & drain_gnt_i) != '0;

  always_comb begin
    if (line_event_i.valid && lock.valid) begin
      assume (line_event_i.line[SET_BITS-1:0] != lock.set);
    end
    if (line_event_i.valid && any_write) begin
      assume (line_event_i.line[SET_BITS-1:0] != drain.set);
    end
    if (line_event_i.valid && own_rsp.valid) begin
      assume (line_event_i.line != own_rsp.line);
    end
    if (io_store_done_i) begin
      assume (io_store.valid);
    end
  end

  // ===========================================================================
  // Ways kept or asked for
  // ===========================================================================
  // An entry uses a way of its set while it keeps one, while its request is
  // in flight and while its request waits in the request register. The set
  // comes from the ports, not from the entry.
  logic [SB_ENTRIES-1:0]            user;
  logic [SB_ENTRIES-1:0][SET_W-1:0] user_set;
  logic [SB_ENTRIES-1:0]            user_kept;
  logic [SB_ENTRIES-1:0]            user_kept_other;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_user
    logic waiting;

    assign waiting  = own_req.valid && (own_req.entry[IDX_BITS-1:0] == IDX_BITS'(e));
    assign user[e]  = keep[e].valid || asked_q[e] || waiting;
    assign user_set[e] = keep[e].valid ? keep[e].set[SET_W-1:0] :
                         asked_q[e]    ? asked_line_q[e][SET_W-1:0] : own_req.line[SET_W-1:0];
  end

  logic [DCACHE_SETS-1:0][USE_BITS-1:0] users;
  logic [DCACHE_SETS-1:0][ WAY_BITS:0]  kept_ways;

  always_comb begin
    for (int s = 0; s < DCACHE_SETS; s++) begin
      logic [DCACHE_WAYS-1:0] ways;
      users[s] = '0;
      ways     = '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (user[e] && (user_set[e] == SET_W'(s))) begin
          users[s] = users[s] + 1'b1;
        end
        if (keep[e].valid && (keep[e].set[SET_W-1:0] == SET_W'(s))) begin
          ways[keep[e].way] = 1'b1;
        end
      end
      kept_ways[s] = '0;
      for (int w = 0; w < DCACHE_WAYS; w++) begin
        kept_ways[s] = kept_ways[s] + ways[w];
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  for (genvar s = 0; s < DCACHE_SETS; s++) begin : g_set
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_set_users : assert (32'(users[s]) <= DCACHE_WAYS - 1);
        a_way_left : assert (32'(kept_ways[s]) <= DCACHE_WAYS - 1);
      end
    end
  end

  // head_ready_o leaves from a flop, one cycle after the head state it shows
  logic head_rule_q;
  logic run_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      head_rule_q <= 1'b0;
      run_q       <= 1'b0;
    end else begin
      head_rule_q <= u_sb.valid_q[u_sb.head_q] && !u_sb.linger_q[u_sb.head_q] &&
                     u_sb.owned_q[u_sb.head_q] && !u_sb.io_q[u_sb.head_q];
      run_q       <= 1'b1;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_head_ready : assert (!run_q || (head_ready == head_rule_q));
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // An entry that holds stores for a line it does not own waits for room
  logic held_back;

  always_comb begin
    held_back = 1'b0;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (u_sb.valid_q[e] && !u_sb.linger_q[e] && !u_sb.io_q[e] && u_sb.filled_q[e] && !u_sb.owned_q[e]
          && !u_sb.asked_q[e] && !u_sb.set_room[e]) begin
        held_back = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_set_full : cover (32'(users[0]) == DCACHE_WAYS - 1);
      c_held_back : cover (held_back && (32'(users[0]) == DCACHE_WAYS - 1));
      c_kept_full : cover (32'(kept_ways[1]) == DCACHE_WAYS - 1);
    end
  end

endmodule
