// =============================================================================
// tnl_sb.sv : committed store buffer
// =============================================================================

`include "tnl_assert.svh"

module tnl_sb
  import tnl_pkg::*;
#(
    parameter  int unsigned SB_ENTRIES  = DEF_SB_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    parameter  int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS,
    parameter  int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
    localparam int unsigned SET_W       = $clog2(DCACHE_SETS)
) (
    input logic clk_i,
    input logic rst_ni,

    // From the SQ head
    input  sq_commit_t commit_i,
    output logic       commit_ready_o,

    // Forwarding to the load pipes
    input  fwd_req_t    [LOAD_PIPES-1:0]               fwd_req_i,
    input  logic        [LOAD_PIPES-1:0][PPN_BITS-1:0] fwd_ppn_i,
    output sb_fwd_rsp_t [LOAD_PIPES-1:0]               fwd_rsp_o,

    // Ownership
    output own_req_t    own_req_o,
    input  logic        own_req_ready_i,
    input  own_rsp_t    own_rsp_i,
    input  own_drop_t   own_drop_i,
    input  line_event_t line_event_i,

    // Drain into the data array
    output dc_drain_req_t                drain_o,
    input  logic          [DC_BANKS-1:0] drain_gnt_i,
    output dc_lock_t                     lock_o,

    // Held lines kept from every victim choice, and a head that holds its
    // line
    output sb_keep_t [SB_ENTRIES-1:0] keep_o,
    output logic                      head_ready_o,

    // Atomics
    input  sb_atomic_req_t   atomic_req_i,
    output logic             atomic_req_ready_o,
    input  sb_atomic_write_t atomic_write_i,
    output sb_atomic_rsp_t   atomic_rsp_o,
    input  dc_drain_rdata_t  drain_rdata_i,

    // Uncached stores
    output io_store_t io_store_o,
    input  logic      io_store_done_i,

    // Snoops held by a lock
    input lock_wait_t lock_wait_i,

    // Waiters on the drain
    input  logic sfence_wait_i,
    input  logic barrier_wait_i,
    output logic empty_o
);

  localparam int unsigned IDX_BITS = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1;
  localparam int unsigned CNT_BITS = $clog2(SB_ENTRIES + 1);
  localparam int unsigned URGENT_CYCLES = 8;
  localparam int unsigned REFUSE_BITS = $clog2(URGENT_CYCLES + 1);
  localparam int unsigned LINE_BITS = LINE_BYTES * 8;
  // Older entries of its set with which an entry behind the head may ask
  localparam int unsigned ASK_AHEAD = DCACHE_WAYS - 2;
  localparam int unsigned AHEAD_BITS = $clog2(ASK_AHEAD + 2);

  typedef logic [SB_ENTRIES-1:0] vec_t;
  typedef logic [IDX_BITS-1:0] idx_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic vec_t lowest_one(vec_t vec);
    vec_t lower;
    lower = vec << 1;
    for (int step = 1; step < SB_ENTRIES; step = step * 2) begin
      lower = lower | (lower << step);
    end
    return vec & ~lower;
  endfunction

  function automatic idx_t next_idx(idx_t idx);
    return (idx == idx_t'(SB_ENTRIES - 1)) ? '0 : idx + 1'b1;
  endfunction

  function automatic logic [WORD_OFF_BITS-1:0] encode_word(logic [DC_BANKS-1:0] onehot);
    logic [WORD_OFF_BITS-1:0] index;
    index = '0;
    for (int w = 0; w < DC_BANKS; w++) begin
      if (onehot[w]) begin
        index = index | WORD_OFF_BITS'(w);
      end
    end
    return index;
  endfunction

  function automatic logic [DC_BANKS-1:0] words_of(logic [LINE_BYTES-1:0] mask);
    logic [DC_BANKS-1:0] words;
    for (int w = 0; w < DC_BANKS; w++) begin
      words[w] = |mask[8*w+:8];
    end
    return words;
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================
  vec_t                                           valid_q;
  vec_t                                           linger_q;
  vec_t                                           closed_q;
  vec_t                                           owned_q;
  vec_t                                           busy_q;
  vec_t                                           denied_q;
  vec_t                                           asked_q;
  vec_t                                           again_q;
  vec_t                                           io_q;
  vec_t                                           atomic_q;
  vec_t                                           filled_q;
  logic     [ SB_ENTRIES-1:0][      WAY_BITS-1:0] way_q;
  logic     [ SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_q;
  logic     [ SB_ENTRIES-1:0][    LINE_BYTES-1:0] mask_q;

  idx_t                                           head_q;
  logic     [   DC_BANKS-1:0]                     head_written_q;
  idx_t                                           tail_q;
  logic     [   CNT_BITS-1:0]                     count_q;
  logic                                           room_one_q;
  logic                                           room_two_q;
  logic     [REFUSE_BITS-1:0]                     refused_q;
  logic                                           urgent_q;
  logic                                           started_q;
  dc_lock_t                                       lock_q;
  own_req_t                                       own_req_q;

  // Atomic entry, always the head while it is valid
  typedef enum logic [1:0] {
    PHASE_READ      = 2'd0,  // waiting for ownership and the read grant
    PHASE_READ_WAIT = 2'd1,  // read granted, word not back yet
    PHASE_DATA_WAIT = 2'd2,  // AMO: waiting for the new word
    PHASE_WRITE     = 2'd3   // ordinary masked drain of the word
  } phase_e;

  logic                              atomic_active_q;
  atomic_kind_e                      atomic_kind_q;
  logic                              atomic_held_q;
  phase_e                            phase_q;

  // Lock bound
  logic                              waited_q;
  logic                              yield_q;
  logic         [LINE_ADDR_BITS-1:0] yield_line_q;

  // Line of the last drained entry, still held
  logic                              known_q;
  logic         [LINE_ADDR_BITS-1:0] known_line_q;
  logic         [      WAY_BITS-1:0] known_way_q;

  // ===========================================================================
  // Head and drain
  // ===========================================================================
  logic                              head_live;
  logic                              head_io;
  logic                              head_atomic;
  logic         [      DC_BANKS-1:0] head_words;
  logic         [      DC_BANKS-1:0] head_pending;
  logic                              head_yields;
  logic                              drain_ok;
  logic                              read_ok;
  logic         [      DC_BANKS-1:0] drain_valid;
  logic         [      DC_BANKS-1:0] grant;
  logic         [      DC_BANKS-1:0] write_grant;
  logic                              read_grant;
  logic                              read_back;
  logic                              atomic_error;
  logic                              plain_done;
  logic                              atomic_done;
  logic                              head_done;
  vec_t                              head_vec;
  logic         [     LINE_BITS-1:0] head_data;

  assign head_live = valid_q[head_q] && !linger_q[head_q];
  assign head_io = io_q[head_q];
  assign head_atomic = atomic_active_q;
  assign head_words = words_of(mask_q[head_q]);
  assign head_pending = head_words & ~head_written_q;

  // After a snoop waited on the lock of an entry, the next entry of the same
  // line does not drain until the snoop has taken the line (its line event).
  // A held line is exempt, because snoops to it wait for the atomics hold.
  assign head_yields  = yield_q && (line_q[head_q] == yield_line_q) && !(head_atomic && atomic_held_q);

  assign drain_ok = head_live && owned_q[head_q] && !head_io && !head_yields
                 && (!head_atomic || (phase_q == PHASE_WRITE));
  assign read_ok = head_live && owned_q[head_q] && head_atomic && !head_yields
                && (phase_q == PHASE_READ) && (atomic_kind_q != ATOMIC_WRITE);

  assign drain_valid = drain_ok ? head_pending : (read_ok ? head_words : '0);
  assign grant = drain_valid & drain_gnt_i;
  assign read_grant = read_ok && (grant != '0);
  assign write_grant = drain_ok ? grant : '0;
  assign read_back = head_atomic && (phase_q == PHASE_READ_WAIT) && drain_rdata_i.valid;

  // The head pointer moves in the cycle of the last grant, so an owned next
  // entry offers its words in the following cycle without a gap. A dropped
  // entry leaves without a write, but only once its request has been
  // answered, because the MSHRs still name its index until then.
  assign plain_done = ((head_pending & ~grant) == '0)
                   && (drain_ok || ((head_pending == '0) && !busy_q[head_q]));
  assign atomic_error = own_rsp_i.valid && own_rsp_i.error
                     && (own_rsp_i.entry[IDX_BITS-1:0] == head_q);
  assign atomic_done = atomic_error || (read_back && (atomic_kind_q == ATOMIC_READ))
                    || ((phase_q == PHASE_WRITE) && plain_done);

  always_comb begin
    head_done = 1'b0;
    if (head_live) begin
      if (head_atomic) begin
        head_done = atomic_done;
      end else if (head_io) begin
        head_done = io_store_done_i;
      end else begin
        head_done = plain_done;
      end
    end
  end

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_head_vec
    assign head_vec[e] = (head_q == idx_t'(e));
  end

  always_comb begin
    drain_o.valid  = drain_valid;
    drain_o.set    = line_q[head_q][SET_BITS-1:0];
    drain_o.way    = way_q[head_q];
    drain_o.urgent = urgent_q || head_atomic;
    drain_o.read   = read_ok;
    for (int w = 0; w < DC_BANKS; w++) begin
      drain_o.mask[w] = mask_q[head_q][8*w+:8];
      drain_o.data[w] = head_data[64*w+:64];
    end
  end

  // ===========================================================================
  // Uncached stores and atomics at the head
  // ===========================================================================
  logic                      atomic_fire;
  logic [LINE_ADDR_BITS-1:0] atomic_line;
  logic [    LINE_BYTES-1:0] atomic_bytes;

  always_comb begin
    io_store_o.valid = head_live && head_io;
    io_store_o.word  = {line_q[head_q], encode_word(head_words)};
    io_store_o.mask  = mask_q[head_q][8*encode_word(head_words)+:8];
    io_store_o.data  = head_data[64*encode_word(head_words)+:64];
  end

  // Taken only into an empty buffer, so the entry is the head at once
  assign atomic_req_ready_o = room_one_q && (count_q == '0) && !atomic_active_q && !commit_i.valid;
  assign atomic_fire = atomic_req_i.valid && atomic_req_ready_o;
  assign atomic_line = atomic_req_i.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign atomic_bytes = LINE_BYTES'(atomic_req_i.mask) << (8 * atomic_req_i.word[WORD_OFF_BITS-1:0]);

  always_comb begin
    atomic_rsp_o       = '0;
    atomic_rsp_o.valid = head_atomic && head_live && (read_back || atomic_done);
    atomic_rsp_o.done  = atomic_done;
    atomic_rsp_o.error = atomic_error;
    atomic_rsp_o.data  = drain_rdata_i.data;
    atomic_rsp_o.set   = line_q[head_q][SET_BITS-1:0];
    atomic_rsp_o.way   = way_q[head_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      atomic_active_q <= 1'b0;
      atomic_kind_q   <= ATOMIC_RMW;
      atomic_held_q   <= 1'b0;
      phase_q         <= PHASE_READ;
    end else if (atomic_fire) begin
      atomic_active_q <= 1'b1;
      atomic_kind_q   <= atomic_req_i.kind;
      atomic_held_q   <= atomic_req_i.held;
      phase_q         <= (atomic_req_i.kind == ATOMIC_WRITE) ? PHASE_WRITE : PHASE_READ;
    end else if (head_atomic) begin
      if (head_done) begin
        atomic_active_q <= 1'b0;
      end else begin
        unique case (phase_q)
          PHASE_READ:      if (read_grant) phase_q <= PHASE_READ_WAIT;
          PHASE_READ_WAIT: if (read_back) phase_q <= PHASE_DATA_WAIT;
          PHASE_DATA_WAIT: if (atomic_write_i.valid) phase_q <= PHASE_WRITE;
          default:         phase_q <= phase_q;
        endcase
      end
    end
  end

  // ===========================================================================
  // Refused lines
  // ===========================================================================
  // A refused ownership grant drops every store of its line in the cycle of
  // its bus_error_o pulse. A store handed over by the SQ in that cycle
  // committed a cycle before it, so it is dropped as well. A merge into an
  // entry of the line is cleared with the entry, and a new entry of the line
  // starts empty and closed.
  vec_t drop_hit;
  vec_t fresh_drop;
  logic drop0;
  logic drop1;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_drop
    assign drop_hit[e] = own_drop_i.valid && valid_q[e] && !linger_q[e] && !io_q[e] && !atomic_q[e]
                      && (line_q[e] == own_drop_i.line);
  end

  // ===========================================================================
  // Merge or allocate
  // ===========================================================================
  logic                      crosses_line;
  logic                      accept;
  logic                      closes;
  logic [LINE_ADDR_BITS-1:0] line0;
  logic [LINE_ADDR_BITS-1:0] line1;
  logic                      second;
  logic                      same_line;
  vec_t                      open_entry;
  vec_t                      merge0;
  vec_t                      merge1;
  logic                      new0;
  logic                      new1;
  idx_t                      slot0;
  idx_t                      slot1;
  vec_t                      target0;
  vec_t                      target1;
  vec_t                      fresh;
  logic [    LINE_BYTES-1:0] bytes0;
  logic [    LINE_BYTES-1:0] bytes1;
  logic [     LINE_BITS-1:0] line_data;
  logic [               1:0] allocs;

  // A store whose second part lies in the next line may need two entries. The
  // check uses the word offset only, so commit_ready_o stays a short path.
  assign crosses_line   = commit_i.part1.valid
                       && (commit_i.part0.word[WORD_OFF_BITS-1:0] == WORD_OFF_BITS'(LINE_WORDS - 1));
  assign commit_ready_o = room_one_q && (room_two_q || !crosses_line) && !atomic_active_q;

  assign accept = commit_i.valid && commit_ready_o;
  assign closes = commit_i.barrier || (commit_i.attr == PMA_IO);
  assign line0 = commit_i.part0.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign line1 = commit_i.part1.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign second = commit_i.part1.valid;
  assign same_line = second && (line1 == line0);
  assign drop0     = own_drop_i.valid && (commit_i.attr != PMA_IO) && (line0 == own_drop_i.line);
  assign drop1     = own_drop_i.valid && (line1 == own_drop_i.line);

  assign bytes0 = LINE_BYTES'(commit_i.part0.mask) << (8 * commit_i.part0.word[WORD_OFF_BITS-1:0]);
  assign bytes1 = second ? LINE_BYTES'(commit_i.part1.mask) << (8 * commit_i.part1.word[WORD_OFF_BITS-1:0])
                         : '0;

  // The two parts never share a byte, so each byte lane takes one source
  for (genvar b = 0; b < LINE_BYTES; b++) begin : g_line_data
    assign line_data[8*b+:8] = bytes1[b] ? commit_i.data1[8*(b%8)+:8] : commit_i.data0[8*(b%8)+:8];
  end

  // The head stops taking merges once it may drain, because a word granted
  // in the same cycle would miss the merged bytes.
  assign open_entry = valid_q & ~linger_q & ~closed_q & ~(head_vec & owned_q);

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_match
    assign merge0[e] = accept && !closes && open_entry[e] && (line_q[e] == line0);
    assign merge1[e] = accept && !closes && second && !same_line && open_entry[e]
                    && (line_q[e] == line1);
  end

  assign new0   = accept && (merge0 == '0);
  assign new1   = accept && second && !same_line && (merge1 == '0);
  assign slot0  = tail_q;
  assign slot1  = new0 ? next_idx(tail_q) : tail_q;
  assign allocs = {1'b0, new0} + {1'b0, new1};

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_target
    logic fresh0;
    logic fresh1;

    assign fresh0     = new0 && (slot0 == idx_t'(e));
    assign fresh1     = new1 && (slot1 == idx_t'(e));
    assign fresh[e]   = fresh0 || fresh1;
    assign target0[e] = merge0[e] || fresh0;
    assign target1[e] = second && (same_line ? target0[e] : (merge1[e] || fresh1));
  end

  // ===========================================================================
  // Ownership at allocation
  // ===========================================================================
  // A new entry for a line the buffer still holds takes ownership from an
  // older entry or from the last drained entry instead of asking the MSHRs.
  // An ownership probe blocks snoops of the line and starts the post-fill
  // hold, so a snoop would wait for stores committed after it.
  vec_t                holder;
  vec_t                held0;
  vec_t                held1;
  logic                own0;
  logic                own1;
  logic [WAY_BITS-1:0] way0;
  logic [WAY_BITS-1:0] way1;
  vec_t                plain;
  vec_t                peer0;
  vec_t                peer1;

  assign plain  = valid_q & ~linger_q & ~io_q & ~atomic_q;
  assign holder = plain & owned_q;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_held
    assign peer0[e] = plain[e] && (line_q[e] == line0);
    assign peer1[e] = plain[e] && (line_q[e] == line1);
    assign held0[e] = peer0[e] && holder[e];
    assign held1[e] = peer1[e] && holder[e];
  end

  always_comb begin
    way0 = (known_q && (known_line_q == line0)) ? known_way_q : '0;
    way1 = (known_q && (known_line_q == line1)) ? known_way_q : '0;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (held0[e]) begin
        way0 = way0 | way_q[e];
      end
      if (held1[e]) begin
        way1 = way1 | way_q[e];
      end
    end
  end

  // A line event in the allocation cycle is not yet in owned_q or known_q
  assign own0 = ((held0 != '0) || (known_q && (known_line_q == line0)))
             && !(line_event_i.valid && (line_event_i.line == line0));
  assign own1 = ((held1 != '0) || (known_q && (known_line_q == line1)))
             && !(line_event_i.valid && (line_event_i.line == line1));

  // ===========================================================================
  // Ownership requests
  // ===========================================================================
  vec_t     from_head;
  vec_t     way_user;
  vec_t     set_room;
  vec_t     early_need;
  logic     head_ask;
  logic     own_load;
  vec_t     ask_pick;
  idx_t     ask_idx;
  own_req_t own_req_d;

  // An entry behind the head asks only while at most DCACHE_WAYS - 2 older
  // entries hold a line of its set, so the entries of one set that hold or
  // ask for lines are always among its DCACHE_WAYS - 1 oldest. Their kept
  // ways then leave one way of the set to other requests. The head asks at
  // once, and no older entry is of its set.
  //
  // Valid entries run from the head, so f is older than e when both are on
  // the same side of the head pointer and f has the lower index, or when only
  // f is at or above it (from_head).
  assign way_user = valid_q & ~linger_q & ~io_q;


  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_set_room
    always_comb begin
      logic [AHEAD_BITS-1:0] ahead;
      logic                  older;
      ahead = '0;
      for (int f = 0; f < SB_ENTRIES; f++) begin
        older = (from_head[f] == from_head[e]) ? (f < e) : from_head[f];
        if ((f != e) && way_user[f] && older
            && (line_q[f][SET_W-1:0] == line_q[e][SET_W-1:0])
            && (ahead != AHEAD_BITS'(ASK_AHEAD + 1))) begin
          ahead = ahead + 1'b1;
        end
      end
      set_room[e] = ahead <= AHEAD_BITS'(ASK_AHEAD);
    end
  end

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_from_head
    assign early_need[e] = valid_q[e] && !linger_q[e] && !asked_q[e] && !busy_q[e] && !denied_q[e]
                        && !owned_q[e] && !io_q[e] && filled_q[e] && !drop_hit[e] && set_room[e];
  end

  assign from_head = ~((vec_t'(1) << head_q) - vec_t'(1));

  assign head_ask  = head_live && !owned_q[head_q] && !busy_q[head_q] && !denied_q[head_q] && !head_io
                  && (head_pending != '0) && !drop_hit[head_q];
  assign own_load = !own_req_q.valid || own_req_ready_i;

  always_comb begin
    if (head_ask) begin
      ask_pick = head_vec;
    end else if (|(early_need & from_head)) begin
      ask_pick = lowest_one(early_need & from_head);
    end else begin
      ask_pick = lowest_one(early_need);
    end
    if (!own_load) begin
      ask_pick = '0;
    end
  end

  always_comb begin
    ask_idx = '0;
    for (int e = 0; e < SB_ENTRIES; e++) begin
      if (ask_pick[e]) begin
        ask_idx = ask_idx | idx_t'(e);
      end
    end
  end

  always_comb begin
    own_req_d = own_req_q;
    if (own_load) begin
      own_req_d.valid = |ask_pick;
      own_req_d.entry = SB_IDX_BITS'(ask_idx);
      own_req_d.line  = line_q[ask_idx];
      own_req_d.head  = (ask_idx == head_q);
    end
  end

  // ===========================================================================
  // Per-entry update
  // ===========================================================================
  vec_t                                  event_hit;
  vec_t                                  rsp_hit;
  vec_t                                  lost;
  vec_t                                  atomic_new;
  vec_t                                  new_word;
  vec_t                                  write_any;
  logic [SB_ENTRIES-1:0][LINE_BYTES-1:0] write_bytes;
  logic [SB_ENTRIES-1:0][LINE_BYTES-1:0] data_write;
  logic                                  unused_event_kind;

  // A downgrade and an invalidation both end M or E, so both clear owned
  assign unused_event_kind = line_event_i.kind;

  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_entry
    logic first_slot;

    assign event_hit[e] = line_event_i.valid && valid_q[e] && (line_q[e] == line_event_i.line);
    assign rsp_hit[e] = own_rsp_i.valid && (own_rsp_i.entry[IDX_BITS-1:0] == idx_t'(e));
    assign lost[e] = event_hit[e] && (owned_q[e] || (rsp_hit[e] && own_rsp_i.owned));
    assign write_bytes[e] = (target0[e] ? bytes0 : '0) | (target1[e] ? bytes1 : '0);
    assign write_any[e] = (target0[e] && (bytes0 != '0)) || (target1[e] && (bytes1 != '0));
    assign atomic_new[e] = atomic_fire && (tail_q == idx_t'(e));
    assign first_slot = new0 && (slot0 == idx_t'(e));
    assign fresh_drop[e] = first_slot ? drop0 : drop1;
    assign new_word[e] = head_atomic && head_vec[e] && (phase_q == PHASE_DATA_WAIT)
                      && atomic_write_i.valid;
    assign data_write[e] = write_bytes[e] | {LINE_BYTES{atomic_new[e] || new_word[e]}};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        valid_q[e]   <= 1'b0;
        linger_q[e]  <= 1'b0;
        closed_q[e]  <= 1'b0;
        owned_q[e]   <= 1'b0;
        busy_q[e]    <= 1'b0;
        denied_q[e]  <= 1'b0;
        asked_q[e]   <= 1'b0;
        again_q[e]   <= 1'b0;
        io_q[e]      <= 1'b0;
        atomic_q[e]  <= 1'b0;
        filled_q[e]  <= 1'b0;
        mask_q[e]    <= '0;
      end else if (fresh[e]) begin
        valid_q[e]   <= 1'b1;
        linger_q[e]  <= 1'b0;
        closed_q[e]  <= (commit_i.attr == PMA_IO) || fresh_drop[e];
        owned_q[e]   <= (commit_i.attr != PMA_IO) && (first_slot ? own0 : own1);
        busy_q[e]    <= 1'b0;
        denied_q[e]  <= 1'b0;
        asked_q[e]   <= 1'b0;
        again_q[e]   <= 1'b0;
        io_q[e]      <= (commit_i.attr == PMA_IO);
        atomic_q[e]  <= 1'b0;
        filled_q[e]  <= write_any[e] && !fresh_drop[e];
        mask_q[e]    <= fresh_drop[e] ? '0 : write_bytes[e];
      end else if (atomic_new[e]) begin
        valid_q[e]   <= 1'b1;
        linger_q[e]  <= 1'b0;
        closed_q[e]  <= 1'b1;
        owned_q[e]   <= atomic_req_i.held;
        busy_q[e]    <= 1'b0;
        denied_q[e]  <= 1'b0;
        asked_q[e]   <= 1'b0;
        again_q[e]   <= 1'b0;
        io_q[e]      <= 1'b0;
        atomic_q[e]  <= 1'b1;
        filled_q[e]  <= (atomic_bytes != '0);
        mask_q[e]    <= atomic_bytes;
      end else begin
        if (linger_q[e]) begin
          valid_q[e]  <= 1'b0;
          linger_q[e] <= 1'b0;
        end else if (head_vec[e] && head_done) begin
          linger_q[e] <= 1'b1;
        end

        // A yielding head is closed as well, because it leaves the open set
        // once it is owned and may lose the line again later.
        if ((accept && closes) || (head_vec[e] && head_live && owned_q[e])) begin
          closed_q[e] <= 1'b1;
        end

        mask_q[e]   <= mask_q[e] | write_bytes[e];
        filled_q[e] <= filled_q[e] || write_any[e];

        if (ask_pick[e]) begin
          busy_q[e]  <= 1'b1;
          asked_q[e] <= 1'b1;
        end
        // A refused entry keeps its stores and asks no more until the pulse
        // of its line, which may come before or after the answer. A line
        // event in the same cycle as the grant wins, and the head simply asks
        // again.
        if (rsp_hit[e]) begin
          busy_q[e] <= 1'b0;
          if (own_rsp_i.error) begin
            denied_q[e] <= filled_q[e] && !drop_hit[e] && !atomic_q[e];
          end else if (own_rsp_i.owned && !event_hit[e]) begin
            owned_q[e] <= 1'b1;
          end
        end
        if (event_hit[e]) begin
          owned_q[e] <= 1'b0;
        end

        // Dropped, closed or open, with any request left in flight
        if (drop_hit[e]) begin
          mask_q[e]   <= '0;
          filled_q[e] <= 1'b0;
          closed_q[e] <= 1'b1;
          denied_q[e] <= 1'b0;
        end

        // A line taken by a snoop or an eviction after its grant is asked
        // for again at once, but only once, because two harts storing to
        // the same lines would otherwise take them from each other without
        // end. A second loss waits until the entry is the head.
        if (lost[e] && !again_q[e]) begin
          asked_q[e] <= 1'b0;
          again_q[e] <= 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i) begin
      if (fresh[e]) begin
        line_q[e] <= first_slot ? line0 : line1;
      end else if (atomic_new[e]) begin
        line_q[e] <= atomic_line;
      end
      if (fresh[e]) begin
        way_q[e] <= first_slot ? way0 : way1;
      end else if (rsp_hit[e] && own_rsp_i.owned) begin
        way_q[e] <= own_rsp_i.way;
      end else if (atomic_new[e]) begin
        way_q[e] <= atomic_req_i.way;
      end
    end
  end

  // ===========================================================================
  // Line data
  // ===========================================================================
  // Commits, new atomic entries and the new word of an AMO never meet in one
  // cycle, so every entry is written from one shared line.
  logic [      XLEN-1:0]                atomic_word;
  logic [ LINE_BITS-1:0]                write_data;
  logic [SB_ENTRIES-1:0][LINE_BITS-1:0] data;

  assign atomic_word = atomic_active_q ? atomic_write_i.data : atomic_req_i.data;
  assign write_data  = accept ? line_data : {LINE_WORDS{atomic_word}};

  tnl_sb_data #(
      .SB_ENTRIES(SB_ENTRIES)
  ) u_data (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .write_i     (data_write),
      .write_data_i(write_data),
      .head_i      (head_vec),
      .head_data_o (head_data),
      .data_o      (data)
  );

  // ===========================================================================
  // Queue pointers, urgency and lock
  // ===========================================================================
  logic                   any_grant;
  logic                   keep_known;
  logic                   waited_d;
  logic                   head_line_event;
  logic                   freeing;
  logic [   CNT_BITS-1:0] count_d;
  logic [REFUSE_BITS-1:0] refused_d;
  idx_t                   tail_d;

  assign any_grant = |grant;

  // A plain entry that leaves holding its line passes it on
  assign keep_known = head_done && owned_q[head_q] && !head_io && !head_atomic && !head_line_event;

  // A snoop is waiting on the line of the head entry. The wait ends with the
  // line event of that line, which can come before the head leaves when the
  // snoop met the lock of the entry ahead of it.
  assign head_line_event = line_event_i.valid && (line_event_i.line == line_q[head_q]);
  assign waited_d = head_live && ((waited_q && !head_line_event)
                              || (lock_wait_i.valid && (lock_wait_i.line == line_q[head_q])));
  assign freeing = |linger_q;
  assign count_d = count_q + CNT_BITS'(allocs) + CNT_BITS'(atomic_fire) - CNT_BITS'(freeing);
  assign tail_d = (allocs == 2'd2) ? next_idx(
      next_idx(tail_q)
  ) : ((allocs == 2'd1) || atomic_fire) ? next_idx(
      tail_q
  ) : tail_q;

  always_comb begin
    refused_d = refused_q;
    if (head_done) begin
      refused_d = '0;
    end else if (((drain_valid & ~drain_gnt_i) != '0) && (refused_q != REFUSE_BITS'(URGENT_CYCLES))) begin
      refused_d = refused_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_q         <= '0;
      head_written_q <= '0;
      tail_q         <= '0;
      count_q        <= '0;
      room_one_q     <= 1'b0;
      room_two_q     <= 1'b0;
      refused_q      <= '0;
      urgent_q       <= 1'b0;
      started_q      <= 1'b0;
      lock_q         <= '0;
      own_req_q      <= '0;
      waited_q       <= 1'b0;
      yield_q        <= 1'b0;
      yield_line_q   <= '0;
      known_q        <= 1'b0;
      known_line_q   <= '0;
      known_way_q    <= '0;
    end else begin
      if (keep_known) begin
        known_q      <= 1'b1;
        known_line_q <= line_q[head_q];
        known_way_q  <= way_q[head_q];
      end else if (line_event_i.valid && (line_event_i.line == known_line_q)) begin
        known_q <= 1'b0;
      end

      waited_q <= waited_d && !head_done;
      if (head_done && waited_d && !head_line_event) begin
        yield_q      <= 1'b1;
        yield_line_q <= line_q[head_q];
      end else if (line_event_i.valid && (line_event_i.line == yield_line_q)) begin
        yield_q <= 1'b0;
      end

      tail_q <= tail_d;
      count_q <= count_d;
      room_one_q <= (32'(count_d) + 1 <= SB_ENTRIES);
      room_two_q <= (32'(count_d) + 2 <= SB_ENTRIES);
      refused_q <= refused_d;
      urgent_q  <= (refused_d == REFUSE_BITS'(URGENT_CYCLES)) || sfence_wait_i || barrier_wait_i
                || waited_d;
      started_q <= !head_done && (started_q || any_grant);
      own_req_q <= own_req_d;
      if (head_done) begin
        head_q         <= next_idx(head_q);
        head_written_q <= '0;
      end else begin
        head_written_q <= head_written_q | write_grant;
      end

      // An LR hands its line to the hold of the atomics unit, which locks it
      // from the cycle after the word returns, so the lock stays one more cycle.
      lock_q.valid <= any_grant || (started_q && !head_done) || (read_back && head_done);
      if (any_grant) begin
        lock_q.set <= line_q[head_q][SET_BITS-1:0];
        lock_q.way <= way_q[head_q];
      end
    end
  end

  assign own_req_o = own_req_q;
  assign lock_o    = lock_q;
  assign empty_o   = (count_q == '0);

  // ===========================================================================
  // Kept lines
  // ===========================================================================
  // An entry that holds its line keeps its way from victim choice, so a line
  // granted out of order waits for its turn to drain. Only entries that
  // may ask keep, which leaves a way of each set that no entry keeps: an
  // entry that took its line at allocation from the last drained entry
  // without room in its set may lose it, and asks again once it has room.
  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_keep
    assign keep_o[e].valid = valid_q[e] && !linger_q[e] && !io_q[e] && owned_q[e] && set_room[e];
    assign keep_o[e].set   = line_q[e][SET_BITS-1:0];
    assign keep_o[e].way   = way_q[e];
  end

  // The head's line reaches the victim choice from a flop, one cycle late. A
  // stale value only delays a choice by a cycle or takes a kept way that the
  // head would have freed.
  logic head_ready_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= 1'b0;
    end else begin
      head_ready_q <= head_live && owned_q[head_q] && !head_io;
    end
  end

  assign head_ready_o = head_ready_q;

  // ===========================================================================
  // Forwarding
  // ===========================================================================
  // An entry stays visible for one cycle after its last grant (linger_q),
  // because the array takes the write one cycle after the grant and a load
  // reading the row in that cycle still gets the old word.
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_fwd
    tnl_sb_fwd #(
        .SB_ENTRIES(SB_ENTRIES)
    ) u_fwd (
        .clk_i    (clk_i),
        .rst_ni   (rst_ni),
        .fwd_req_i(fwd_req_i[p]),
        .fwd_ppn_i(fwd_ppn_i[p]),
        .fwd_rsp_o(fwd_rsp_o[p]),
        .visible_i(valid_q & ~io_q & ~atomic_q & ~drop_hit),
        .drop_i   (drop_hit),
        .tail_i   (SB_IDX_BITS'(tail_q)),
        .line_i   (line_q),
        .mask_i   (mask_q),
        .data_i   (data)
    );
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT_HANDSHAKE(a_own_req_hold, own_req_o.valid, own_req_ready_i, own_req_o)
  `TNL_ASSERT_HANDSHAKE(a_commit_hold, commit_i.valid, commit_ready_o, commit_i)
  `TNL_ASSERT(a_io_single, (commit_i.valid && commit_i.attr == PMA_IO) |-> !commit_i.part1.valid)
  `TNL_ASSERT(a_no_commit_in_atomic, atomic_active_q |-> !commit_i.valid)
  `TNL_ASSERT(a_atomic_single, atomic_req_i.valid |-> !atomic_active_q)
  `TNL_ASSERT_HANDSHAKE(a_atomic_req_hold, atomic_req_i.valid, atomic_req_ready_o, atomic_req_i)
  `TNL_ASSERT(a_atomic_head, atomic_active_q |-> (atomic_q[head_q] && valid_q[head_q]))
  `TNL_ASSERT(
      a_held_no_event,
      (atomic_active_q && atomic_held_q && line_event_i.valid) |-> (line_event_i.line != line_q[head_q]))
  `TNL_ASSERT(a_rdata_expected,
              drain_rdata_i.valid |-> (atomic_active_q && phase_q == PHASE_READ_WAIT))
  `TNL_ASSERT(a_write_expected,
              atomic_write_i.valid |-> (atomic_active_q && phase_q == PHASE_DATA_WAIT))
  `TNL_ASSERT(a_io_done_expected, io_store_done_i |-> (head_live && head_io))
  `TNL_ASSERT(a_read_one_bank, drain_o.read |-> $onehot0(drain_o.valid))
  // A held op waits on nothing but a refusal, so the atomics lock stays bounded
  `TNL_ASSERT(
      a_held_offers,
      (head_atomic && atomic_held_q && head_live && (phase_q inside {PHASE_READ, PHASE_WRITE})) |-> (drain_valid != '0))
  `TNL_ASSERT(a_cross_line, (commit_i.valid && second) |-> (crosses_line == !same_line))
  `TNL_ASSERT(a_count_range, 32'(count_q) <= SB_ENTRIES)
  `TNL_ASSERT(a_room, accept |-> (32'(count_q) + 32'(allocs) <= SB_ENTRIES))
  `TNL_ASSERT(a_fresh_free, (fresh & valid_q) == '0)
  `TNL_ASSERT_ONEHOT0(a_merge0_onehot, merge0)
  `TNL_ASSERT_ONEHOT0(a_merge1_onehot, merge1)
  `TNL_ASSERT_ONEHOT0(a_linger_onehot, linger_q)
  `TNL_ASSERT(a_rsp_busy, own_rsp_i.valid |-> (|(rsp_hit & busy_q & valid_q)))
  `TNL_ASSERT(a_rsp_line,
              own_rsp_i.valid |-> (own_rsp_i.line == line_q[own_rsp_i.entry[IDX_BITS-1:0]]))
  `TNL_ASSERT(
      a_owned_while_draining,
      (line_event_i.valid && head_live && (line_event_i.line == line_q[head_q])) |-> !(started_q || any_grant))
  `TNL_ASSERT(a_empty_count, empty_o == (valid_q == '0))
  `TNL_ASSERT(a_known_way,
              (commit_i.valid && known_q && (known_line_q == line0)) |-> (way0 == known_way_q))
  `TNL_ASSERT(a_one_writer, accept |-> !(atomic_fire || atomic_active_q))
  `TNL_ASSERT(a_ask_set_room, (own_load && (ask_pick != '0) && !head_ask) |-> (|(ask_pick & set_room)))
  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_held_way
    `TNL_ASSERT(a_held_way, (commit_i.valid && held0[e]) |-> (way_q[e] == way0))
    `TNL_ASSERT(a_filled_mask, filled_q[e] == (mask_q[e] != '0))
    `TNL_ASSERT(a_owned_idle, owned_q[e] |-> !busy_q[e])
    `TNL_ASSERT(a_denied_idle, denied_q[e] |-> (valid_q[e] && !busy_q[e] && !owned_q[e]))
    // No request of the line is in flight while it is held in M or E
    `TNL_ASSERT(a_drop_unowned, drop_hit[e] |-> !owned_q[e])
  end

  // At most DCACHE_WAYS - 1 entries of one set hold lines or wait for them
  for (genvar e = 0; e < SB_ENTRIES; e++) begin : g_set_keeps
    logic [$clog2(SB_ENTRIES+1)-1:0] holders;
    always_comb begin
      holders = '0;
      for (int f = 0; f < SB_ENTRIES; f++) begin
        if ((keep_o[f].valid || (way_user[f] && busy_q[f]))
            && (line_q[f][SET_W-1:0] == line_q[e][SET_W-1:0])) begin
          holders = holders + 1'b1;
        end
      end
    end
    `TNL_ASSERT(a_set_keeps, (keep_o[e].valid || (way_user[e] && busy_q[e])) |-> (32'(holders) < DCACHE_WAYS))
  end

endmodule
