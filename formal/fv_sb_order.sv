// =============================================================================
// fv_sb_order.sv : store buffer drain order proof
// =============================================================================

module fv_sb_order
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4
) (
    input logic clk_i,

    // Line of the chosen byte and its way, sampled in the first cycle
    input logic [LINE_ADDR_BITS-1:0] pick_line_i,
    input logic [      WAY_BITS-1:0] pick_way_i,

    // Next store from the SQ head
    input sq_commit_t next_commit_i,
    input logic       next_mark_i,

    // Cache and coherence side
    input logic                          own_req_ready_i,
    input logic                          own_rsp_valid_i,
    input logic        [SB_IDX_BITS-1:0] own_rsp_entry_i,
    input logic                          own_rsp_owned_i,
    input logic        [   WAY_BITS-1:0] own_rsp_way_i,
    input line_event_t                   line_event_i,
    input logic        [   DC_BANKS-1:0] drain_gnt_i,
    input lock_wait_t                    lock_wait_i,
    input logic                          io_store_done_i,
    input logic                          sfence_wait_i,
    input logic                          barrier_wait_i
);

  localparam int unsigned IDX_BITS = $clog2(SB_ENTRIES);

  // Byte 3 of word 5 is tracked. Bytes are handled alike by the buffer, and a
  // fixed lane keeps the other data bits out of the proof.
  localparam logic [WORD_OFF_BITS-1:0] PICK_WORD = 3'd5;
  localparam logic [2:0] PICK_BYTE = 3'd3;

  // The chosen byte carries one value before a freely chosen store, another
  // in that store and a third after it, so that any two of its stores can be
  // told apart in order.
  localparam logic [7:0] VALUE_BEFORE = 8'h5a;
  localparam logic [7:0] VALUE_MARK = 8'ha5;
  localparam logic [7:0] VALUE_AFTER = 8'h3c;

  // ===========================================================================
  // Reset and chosen byte
  // ===========================================================================
  logic                      first_q = 1'b1;
  logic                      rst_n;
  logic [LINE_ADDR_BITS-1:0] pick_line_q;
  logic [      WAY_BITS-1:0] pick_way_q;
  logic [LINE_ADDR_BITS-1:0] pick_line;
  logic [      WAY_BITS-1:0] pick_way;
  logic [WORD_ADDR_BITS-1:0] pick_addr;

  assign rst_n     = !first_q;
  assign pick_line = first_q ? pick_line_i : pick_line_q;
  assign pick_way  = first_q ? pick_way_i : pick_way_q;
  assign pick_addr = {pick_line, PICK_WORD};

  always_ff @(posedge clk_i) begin
    first_q     <= 1'b0;
    pick_line_q <= pick_line;
    pick_way_q  <= pick_way;
  end

  // ===========================================================================
  // Unit
  // ===========================================================================
  sq_commit_t     commit;
  logic           commit_ready;
  own_req_t       own_req;
  own_rsp_t       own_rsp;
  dc_drain_req_t  drain;
  dc_lock_t       lock;
  io_store_t      io_store;
  sb_atomic_rsp_t atomic_rsp;
  sb_fwd_rsp_t    fwd_rsp;
  logic           atomic_req_ready;
  logic           empty;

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
      .own_drop_i        ('0),
      .line_event_i      (line_event_i),
      .drain_o           (drain),
      .drain_gnt_i       (drain_gnt_i),
      .lock_o            (lock),
      .keep_o            (),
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
  // The offered store is registered and held until taken, so the handshake
  // holds by construction. Its chosen byte is written here from the mark.
  sq_commit_t       offer_q;
  logic             offer_mark_q;
  logic             marked_q;
  logic             accept;
  logic             hits0;
  logic             hits1;
  logic             hits;
  logic       [7:0] value;

  assign accept = commit.valid && commit_ready;
  assign hits0  = offer_q.part0.valid && (offer_q.part0.word == pick_addr) && offer_q.part0.mask[PICK_BYTE];
  assign hits1  = offer_q.part1.valid && (offer_q.part1.word == pick_addr) && offer_q.part1.mask[PICK_BYTE];
  assign hits = hits0 || hits1;
  assign value = marked_q ? VALUE_AFTER : (offer_mark_q ? VALUE_MARK : VALUE_BEFORE);

  always_comb begin
    commit = offer_q;
    commit.valid = offer_q.valid && rst_n;
    if (hits0) begin
      commit.data0[8*PICK_BYTE+:8] = value;
    end
    if (hits1) begin
      commit.data1[8*PICK_BYTE+:8] = value;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      offer_q.valid <= 1'b0;
      marked_q      <= 1'b0;
    end else begin
      if (!offer_q.valid || commit_ready) begin
        offer_q      <= next_commit_i;
        offer_mark_q <= next_mark_i;
      end
      if (accept && hits && !marked_q && offer_mark_q) begin
        marked_q <= 1'b1;
      end
    end
  end

  // Stores as the SQ hands them over: part 1 is the next word, an uncached
  // store has one part, and the line of the chosen byte is ordinary memory
  // because the PMA is fixed per address.
  logic next_line0;
  logic next_line1;

  assign next_line0 = next_commit_i.part0.word[WORD_ADDR_BITS-1:WORD_OFF_BITS] == pick_line;
  assign next_line1 = next_commit_i.part1.word[WORD_ADDR_BITS-1:WORD_OFF_BITS] == pick_line;

  // Lines differ from the chosen one only in bits 0, 1 and 6. The buffer only
  // compares whole lines and takes the set from the low bits, so eight lines
  // in two sets of the chosen tag and one other tag give every case of four
  // entries, and the proof closes in minutes instead of hours.
  localparam logic [LINE_ADDR_BITS-1:0] LINE_FREE = LINE_ADDR_BITS'('h43);

  logic [LINE_ADDR_BITS-1:0] next_word0_line;
  logic [LINE_ADDR_BITS-1:0] next_word1_line;

  assign next_word0_line = next_commit_i.part0.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign next_word1_line = next_commit_i.part1.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];

  always_comb begin
    if (next_commit_i.valid) begin
      assume (next_commit_i.part0.valid && (next_commit_i.part0.mask != '0));
      assume (!next_commit_i.part1.valid
              || ((next_commit_i.part1.word == next_commit_i.part0.word + 1'b1)
                  && (next_commit_i.part1.mask != '0)));
      assume (next_commit_i.attr inside {PMA_MEM, PMA_IO});
      assume ((next_commit_i.attr != PMA_IO) || !next_commit_i.part1.valid);
      assume (!(next_line0 || (next_commit_i.part1.valid && next_line1))
              || (next_commit_i.attr == PMA_MEM));
      assume (((next_word0_line ^ pick_line) & ~LINE_FREE) == '0);
      assume (((next_word1_line ^ pick_line) & ~LINE_FREE) == '0);
    end
  end

  // ===========================================================================
  // Ownership model
  // ===========================================================================
  // One request per entry is outstanding, answered a cycle or more later. The
  // chosen line always owns the chosen way, and no other line of its set does.
  logic [SB_ENTRIES-1:0]                     asked_q;
  logic [SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] asked_line_q;
  logic [  IDX_BITS-1:0]                     rsp_entry;
  logic                                      rsp_pick;

  assign rsp_entry = own_rsp_entry_i[IDX_BITS-1:0];
  assign rsp_pick  = asked_line_q[rsp_entry] == pick_line;

  always_comb begin
    own_rsp       = '0;
    own_rsp.valid = own_rsp_valid_i && rst_n;
    own_rsp.entry = own_rsp_entry_i;
    own_rsp.line  = asked_line_q[rsp_entry];
    own_rsp.owned = own_rsp_owned_i;
    own_rsp.way   = rsp_pick ? pick_way : own_rsp_way_i;
  end

  always_comb begin
    assume (own_rsp_entry_i < SB_IDX_BITS'(SB_ENTRIES));
    if (own_rsp_valid_i) begin
      assume (asked_q[rsp_entry]);
    end
    if (!rsp_pick && (asked_line_q[rsp_entry][SET_BITS-1:0] == pick_line[SET_BITS-1:0])) begin
      assume (own_rsp_way_i != pick_way);
    end
  end

  // The cache holds a line in one way until a snoop or eviction takes it, so
  // every grant of a line that is still held names the way of the last one.
  // Lines differ only in bits 6, 1 and 0, which index the table.
  logic [7:0]                     held_q;
  logic [7:0][      WAY_BITS-1:0] held_way_q;
  logic [7:0][LINE_ADDR_BITS-1:0] held_line_q;
  logic [2:0]                     rsp_index;
  logic [2:0]                     event_index;

  assign rsp_index   = {own_rsp.line[6], own_rsp.line[1:0]};
  assign event_index = {line_event_i.line[6], line_event_i.line[1:0]};

  always_comb begin
    if (own_rsp.valid && own_rsp_owned_i && held_q[rsp_index] && (held_line_q[rsp_index] == own_rsp.line)) begin
      assume (own_rsp.way == held_way_q[rsp_index]);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      held_q <= '0;
    end else begin
      if (line_event_i.valid && (held_line_q[event_index] == line_event_i.line)) begin
        held_q[event_index] <= 1'b0;
      end
      if (own_rsp.valid && own_rsp_owned_i) begin
        held_q[rsp_index]      <= 1'b1;
        held_way_q[rsp_index]  <= own_rsp.way;
        held_line_q[rsp_index] <= own_rsp.line;
      end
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
  // granted in the same cycle, because the cache holds it on the line lock.
  // The check is by set, which is stricter than by line.
  logic any_write;

  assign any_write = (drain.valid & drain_gnt_i) != '0;

  always_comb begin
    if (line_event_i.valid && lock.valid) begin
      assume (line_event_i.line[SET_BITS-1:0] != lock.set);
    end
    if (line_event_i.valid && any_write) begin
      assume (line_event_i.line[SET_BITS-1:0] != drain.set);
    end
    if (io_store_done_i) begin
      assume (io_store.valid);
    end
  end

  // ===========================================================================
  // Chosen byte history
  // ===========================================================================
  logic       lands;
  logic [7:0] landed_value;
  logic       committed_any_q;
  logic [7:0] committed_value_q;
  logic       landed_any_q;
  logic [7:0] landed_value_q;

  assign lands = rst_n && drain.valid[PICK_WORD] && drain_gnt_i[PICK_WORD] && !drain.read
              && (drain.set == pick_line[SET_BITS-1:0]) && (drain.way == pick_way)
              && drain.mask[PICK_WORD][PICK_BYTE];
  assign landed_value = drain.data[PICK_WORD][8*PICK_BYTE+:8];

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      committed_any_q <= 1'b0;
      landed_any_q    <= 1'b0;
    end else begin
      if (accept && hits) begin
        committed_any_q   <= 1'b1;
        committed_value_q <= value;
      end
      if (lands) begin
        landed_any_q   <= 1'b1;
        landed_value_q <= landed_value;
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic value_known;
  logic value_in_order;
  logic value_committed;
  logic drained;

  assign value_known = landed_value inside {VALUE_BEFORE, VALUE_MARK, VALUE_AFTER};

  // Later values never precede earlier ones, and the mark lands at most once
  always_comb begin
    value_in_order = 1'b1;
    if (landed_any_q && (landed_value_q == VALUE_AFTER)) begin
      value_in_order = (landed_value == VALUE_AFTER);
    end else if (landed_any_q && (landed_value_q == VALUE_MARK)) begin
      value_in_order = (landed_value == VALUE_AFTER);
    end
  end

  // Nothing lands that was not yet committed
  always_comb begin
    value_committed = committed_any_q;
    if (landed_value == VALUE_MARK) begin
      value_committed = committed_any_q && (committed_value_q != VALUE_BEFORE);
    end else if (landed_value == VALUE_AFTER) begin
      value_committed = committed_any_q && (committed_value_q == VALUE_AFTER);
    end
  end

  // Once empty, the newest committed value is the one in the array
  assign drained = !committed_any_q || (landed_any_q && (landed_value_q == committed_value_q));

  always_ff @(posedge clk_i) begin
    if (rst_n && lands) begin
      a_known_value : assert (value_known);
      a_in_order : assert (value_in_order);
      a_committed : assert (value_committed);
    end
    if (rst_n && empty) begin
      a_nothing_lost : assert (drained);
    end
  end

  // ===========================================================================
  // Reachability
  // ===========================================================================
  // Ring lap: the head pointer has passed the last entry back to 0
  logic [IDX_BITS-1:0] head_last_q;
  logic                head_turned_q;

  always_ff @(posedge clk_i) begin
    if (!rst_n) begin
      head_last_q   <= '0;
      head_turned_q <= 1'b0;
    end else begin
      head_last_q <= u_sb.head_q;
      if (head_last_q == IDX_BITS'(SB_ENTRIES - 1) && u_sb.head_q == '0) begin
        head_turned_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_n) begin
      c_mark_then_after :
      cover (lands && (landed_value == VALUE_AFTER) && landed_any_q
                                 && (landed_value_q == VALUE_MARK));
      c_full : cover (u_sb.count_q == 3'(SB_ENTRIES));
      c_ring_lap : cover (head_turned_q);
    end
  end

endmodule
