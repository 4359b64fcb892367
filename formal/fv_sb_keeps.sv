// =============================================================================
// fv_sb_keeps.sv : store-buffer kept ways, room and asks per set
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
  localparam int unsigned KEEP_AHEAD = DCACHE_WAYS - 2;
  localparam int unsigned ASK_AHEAD = DCACHE_WAYS + 3;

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
  sq_commit_t                      commit;
  logic                            commit_ready;
  own_req_t                        own_req;
  own_rsp_t                        own_rsp;
  dc_drain_req_t                   drain;
  dc_lock_t                        lock;
  io_store_t                       io_store;
  sb_atomic_rsp_t                  atomic_rsp;
  sb_fwd_rsp_t                     fwd_rsp;
  sb_keep_t       [SB_ENTRIES-1:0] keep;
  logic           [SB_ENTRIES-1:0] room;
  logic                            head_ready;
  logic                            atomic_req_ready;
  logic                            empty;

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
      .room_o            (room),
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
  // Ways kept
  // ===========================================================================
  // The set of a kept way comes from the port, not from the entry
  logic [DCACHE_SETS-1:0][USE_BITS-1:0] keepers;
  logic [DCACHE_SETS-1:0][  WAY_BITS:0] kept_ways;

  always_comb begin
    for (int s = 0; s < DCACHE_SETS; s++) begin
      logic [DCACHE_WAYS-1:0] ways;
      keepers[s] = '0;
      ways       = '0;
      for (int e = 0; e < SB_ENTRIES; e++) begin
        if (keep[e].valid && (keep[e].set[SET_W-1:0] == SET_W'(s))) begin
          keepers[s]        = keepers[s] + 1'b1;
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
  // Room and ask limit
  // ===========================================================================
  // Older entries of the set are counted by distance from the head, which
  // the unit does not use
  logic [SB_ENTRIES-1:0]               live;
  logic [SB_ENTRIES-1:0]               way_user;
  logic [SB_ENTRIES-1:0][  IDX_BITS:0] age;
  logic [SB_ENTRIES-1:0][USE_BITS-1:0] ahead;
  logic [SB_ENTRIES-1:0]               room_rule;
  logic [SB_ENTRIES-1:0]               ask_rule;
  logic                                head_rule;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_age
    assign live[e] = u_sb.valid_q[e] && !u_sb.linger_q[e];
    assign way_user[e] = live[e] && !u_sb.io_q[e];
    assign age[e]      = (IDX_BITS'(e) >= u_sb.head_q) ? (IDX_BITS + 1)'(e) - u_sb.head_q
                                                       : (IDX_BITS + 1)'(e + SB_ENTRIES) - u_sb.head_q;
  end

  always_comb begin
    for (int e = 0; e < SB_ENTRIES; e++) begin
      ahead[e] = '0;
      for (int f = 0; f < SB_ENTRIES; f++) begin
        if ((f != e) && way_user[f] && (age[f] < age[e])
            && (u_sb.line_q[f][SET_W-1:0] == u_sb.line_q[e][SET_W-1:0])) begin
          ahead[e] = ahead[e] + 1'b1;
        end
      end
      room_rule[e] = 32'(ahead[e]) <= KEEP_AHEAD;
      ask_rule[e]  = 32'(ahead[e]) <= ASK_AHEAD;
    end
  end

  assign head_rule = live[u_sb.head_q] && u_sb.owned_q[u_sb.head_q] && !u_sb.io_q[u_sb.head_q];

  // A request in the register was loaded when the register was free or
  // taken, and is judged by the state of that cycle
  logic                  load_q;
  logic [SB_ENTRIES-1:0] ask_rule_q;
  logic [SB_ENTRIES-1:0] room_rule_q;
  logic [SB_ENTRIES-1:0] held_no_room_q;
  logic [SB_ENTRIES-1:0] live_q;
  logic                  head_rule_q;
  logic                  run_q;

  // room_o and head_ready_o leave from flops, one cycle after the state
  // they describe
  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      load_q         <= 1'b0;
      ask_rule_q     <= '0;
      room_rule_q    <= '0;
      held_no_room_q <= '0;
      live_q         <= '0;
      head_rule_q    <= 1'b0;
      run_q          <= 1'b0;
    end else begin
      load_q         <= !own_req.valid || own_req_ready_i;
      ask_rule_q     <= ask_rule;
      room_rule_q    <= room_rule;
      held_no_room_q <= way_user & u_sb.owned_q & ~room_rule;
      live_q         <= live;
      head_rule_q    <= head_rule;
      run_q          <= 1'b1;
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  // An entry asks only with at most DCACHE_WAYS + 3 older entries of its
  // set. With 4 entries no entry has more than 3 older entries, so every
  // entry may ask here and a_ask_limit holds trivially. tb_sb checks the
  // limit at larger sizes.
  logic new_ask;

  assign new_ask = load_q && own_req.valid && !own_req.head;

  for (genvar s = 0; s < DCACHE_SETS; s++) begin : g_set
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_set_keeps : assert (32'(keepers[s]) <= DCACHE_WAYS - 1);
        a_way_left : assert (32'(kept_ways[s]) <= DCACHE_WAYS - 1);
      end
    end
  end

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
    always_ff @(posedge clk_i) begin
      if (rst_n) begin
        a_keep_room : assert (!keep[e].valid || room_rule[e]);
        a_room : assert (!run_q || !live_q[e] || (room[e] == room_rule_q[e]));
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      a_head_ready : assert (!run_q || (head_ready == head_rule_q));
      a_ask_limit : assert (!new_ask || ask_rule_q[own_req.entry[IDX_BITS-1:0]]);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // A full set of kept ways with one more entry holding its line without
  // room, an entry asking without room, and one that gains room and keeps
  logic                  held_no_room;
  logic [SB_ENTRIES-1:0] gained_keep;

  assign held_no_room = (way_user & u_sb.owned_q & ~room_rule) != '0;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_gained
    assign gained_keep[e] = held_no_room_q[e] && keep[e].valid;
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_set_full : cover (32'(keepers[0]) == DCACHE_WAYS - 1);
      c_held_no_room : cover (held_no_room && (32'(keepers[0]) == DCACHE_WAYS - 1));
      c_ask_no_room : cover (new_ask && !room_rule_q[own_req.entry[IDX_BITS-1:0]]);
      c_room_gained : cover (gained_keep != '0);
      c_kept_full : cover (32'(kept_ways[1]) == DCACHE_WAYS - 1);
    end
  end

endmodule
