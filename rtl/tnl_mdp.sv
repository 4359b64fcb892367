// =============================================================================
// tnl_mdp.sv : store-set predictor with SSIT and LFST
// =============================================================================

`include "tnl_assert.svh"

module tnl_mdp
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES     = DEF_LQ_ENTRIES,
    parameter int unsigned SQ_ENTRIES     = DEF_SQ_ENTRIES,
    parameter int unsigned CLEAR_INTERVAL = 1048576,
    parameter int unsigned TRAIN_DEPTH    = 16
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch group
    input logic          [DISPATCH_WIDTH-1:0] dispatch_valid_i,
    input dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop_i,
    input lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq_i,
    input sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq_i,

    // Events
    input flush_t           flush_i,
    input sta_search_done_t sta_done_i,
    input mdp_train_t       mdp_train_i,
    input mdp_train_t       mdp_cancel_i,

    // Predictions, one cycle after dispatch
    output mdp_pred_t [DISPATCH_WIDTH-1:0] mdp_pred_o
);

  // ===========================================================================
  // Table shapes
  // ===========================================================================
  localparam int unsigned SSIT_ENTRIES = 1024;
  localparam int unsigned HASH_BITS = $clog2(SSIT_ENTRIES);
  localparam int unsigned IDS_PER_ROW = 4;
  localparam int unsigned SLOT_BITS = $clog2(IDS_PER_ROW);
  localparam int unsigned SSIT_ROWS = SSIT_ENTRIES / IDS_PER_ROW;
  localparam int unsigned ROW_BITS = $clog2(SSIT_ROWS);
  localparam int unsigned ROW_WIDTH = 32;
  localparam int unsigned FIELD_BITS = SSID_BITS + 1;
  localparam int unsigned LFST_ENTRIES = 1 << SSID_BITS;
  localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES);
  localparam int unsigned SQ_PTR_BITS = $clog2(SQ_ENTRIES);
  localparam int unsigned CLEAR_BITS = $clog2(CLEAR_INTERVAL);
  localparam int unsigned QUEUE_BITS = $clog2(TRAIN_DEPTH);

  typedef logic [HASH_BITS-1:0] hash_t;
  typedef logic [SSID_BITS-1:0] ssid_t;
  typedef logic [ROW_WIDTH-1:0] row_t;
  typedef logic [ROW_BITS-1:0] row_addr_t;
  typedef logic [SLOT_BITS-1:0] slot_t;

  typedef struct packed {
    logic     valid;
    sq_tag_t  sq;
    rob_tag_t rob;
  } lfst_entry_t;

  typedef enum logic [1:0] {
    TRAIN_IDLE  = 2'd0,
    TRAIN_MERGE = 2'd1,
    TRAIN_WRITE = 2'd2
  } train_state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  // Bit 0 of the PC is always zero, and bit 1 is kept so that neighbouring
  // compressed instructions fall into different ID slots of one row.
  function automatic hash_t pc_hash(logic [3*HASH_BITS-1:0] bits);
    return bits[0+:HASH_BITS] ^ bits[HASH_BITS+:HASH_BITS] ^ bits[2*HASH_BITS+:HASH_BITS];
  endfunction

  // Each ID slot holds {valid, ID} in row bits [7s+6:7s]
  function automatic ssid_t id_in_row(row_t row, slot_t slot);
    return row[FIELD_BITS*slot+:SSID_BITS];
  endfunction

  function automatic logic valid_in_row(row_t row, slot_t slot);
    return row[FIELD_BITS*slot+SSID_BITS];
  endfunction

  function automatic row_t put_id(row_t row, slot_t slot, ssid_t id);
    row_t updated;
    updated = row;
    updated[FIELD_BITS*slot+:FIELD_BITS] = {1'b1, id};
    return updated;
  endfunction

  function automatic row_t keep_valid(row_t row, logic [IDS_PER_ROW-1:0] keep);
    row_t updated;
    updated = row;
    for (int unsigned slot = 0; slot < IDS_PER_ROW; slot++) begin
      updated[FIELD_BITS*slot+SSID_BITS] = row[FIELD_BITS*slot+SSID_BITS] && keep[slot];
    end
    return updated;
  endfunction

  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic logic stores_to_memory(uop_type_e uop_type);
    return (uop_type == UOP_STORE) || (uop_type == UOP_AMO) || (uop_type == UOP_SC);
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  logic         [     SSIT_ROWS-1:0] row_live_q;
  lfst_entry_t  [  LFST_ENTRIES-1:0] lfst_q;
  hash_t        [    LQ_ENTRIES-1:0] load_hash_q;
  hash_t        [    SQ_ENTRIES-1:0] store_hash_q;
  logic         [    CLEAR_BITS-1:0] clear_count_q;
  ssid_t                             next_id_q;

  // Training intake, queue, held cancel pair and engine
  logic                              intake_valid_q;
  logic                              intake_cancel_q;
  hash_t                             intake_load_q;
  hash_t                             intake_store_q;
  logic                              cancel_valid_q;
  hash_t                             cancel_load_q;
  hash_t                             cancel_store_q;
  hash_t        [   TRAIN_DEPTH-1:0] queue_load_q;
  hash_t        [   TRAIN_DEPTH-1:0] queue_store_q;
  logic         [   TRAIN_DEPTH-1:0] queue_valid_q;
  logic         [    QUEUE_BITS-1:0] queue_head_q;
  logic         [    QUEUE_BITS-1:0] queue_tail_q;
  train_state_e                      train_state_q;
  hash_t                             train_load_q;
  hash_t                             train_store_q;
  row_t                              row_second_q;

  // Lookup stage
  logic         [DISPATCH_WIDTH-1:0] lookup_q;
  logic         [DISPATCH_WIDTH-1:0] record_q;
  logic         [DISPATCH_WIDTH-1:0] is_load_q;
  logic         [DISPATCH_WIDTH-1:0] is_store_q;
  logic         [DISPATCH_WIDTH-1:0] known_q;
  hash_t        [DISPATCH_WIDTH-1:0] hash_q;
  lq_tag_t      [DISPATCH_WIDTH-1:0] lq_q;
  sq_tag_t      [DISPATCH_WIDTH-1:0] sq_q;
  rob_tag_t     [DISPATCH_WIDTH-1:0] rob_q;

  // ===========================================================================
  // Port use per replica
  // ===========================================================================
  // A training takes replicas 0 and 1 for one read cycle, then every replica
  // for one or two write cycles. Dispatch slots lose their lookup in those
  // cycles, so a lookup never returns a row in the middle of an update. A pair
  // that the read finds in one set already is not written, and its merge cycle
  // leaves the replicas to the dispatch slots.
  logic                              train_waiting;
  logic                              train_read;
  logic                              train_skip;
  logic                              merge_write;
  logic                              train_writing;
  logic         [DISPATCH_WIDTH-1:0] slot_free;

  logic                              clear_now;

  assign clear_now     = (clear_count_q == CLEAR_BITS'(CLEAR_INTERVAL - 1));
  assign train_waiting = queue_valid_q[queue_head_q] || cancel_valid_q;
  assign train_read    = (train_state_q == TRAIN_IDLE) && train_waiting;
  assign merge_write   = (train_state_q == TRAIN_MERGE) && !train_skip;
  assign train_writing = merge_write || (train_state_q == TRAIN_WRITE);

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_slot_free
    assign slot_free[k] = !train_writing && !(train_read && (k < 2));
  end

  // ===========================================================================
  // Dispatch lookup
  // ===========================================================================
  logic  [DISPATCH_WIDTH-1:0] is_load;
  logic  [DISPATCH_WIDTH-1:0] is_store;
  logic  [DISPATCH_WIDTH-1:0] record;
  logic  [DISPATCH_WIDTH-1:0] lookup;
  logic  [DISPATCH_WIDTH-1:0] known;
  hash_t [DISPATCH_WIDTH-1:0] hash;

  // A group presented with a flush is dropped by the allocator as well
  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_lookup
    assign is_load[k]  = (dispatch_uop_i[k].uop_type == UOP_LOAD);
    assign is_store[k] = stores_to_memory(dispatch_uop_i[k].uop_type);
    assign record[k]   = dispatch_valid_i[k] && !flush_i.valid && (is_load[k] || is_store[k]);
    assign lookup[k]   = record[k] && slot_free[k];
    assign hash[k]     = pc_hash(dispatch_uop_i[k].pc[1+:3*HASH_BITS]);
    assign known[k]    = row_live_q[hash[k][HASH_BITS-1:SLOT_BITS]];
  end

  // ===========================================================================
  // Training queue
  // ===========================================================================
  // A violation is taken into the intake register first, and the pair is
  // compared with the queue in the next cycle. A pair that is already queued,
  // held or in the engine is dropped, because training it twice gives the
  // same rows.
  //
  // A cancel takes the intake only in a cycle without a violation, and its
  // pair is held in one register beside the queue, so cancels never take a
  // queue entry from a violation. The engine takes the held pair only when
  // the queue is empty. A cancel that meets a held pair is dropped.
  logic                    queue_push;
  logic                    queue_pop;
  logic                    queue_full;
  logic  [TRAIN_DEPTH-1:0] queue_same;
  logic                    engine_same;
  logic                    cancel_same;
  logic                    intake_repeat;
  logic                    intake_new;
  logic                    train_lost;
  logic                    cancel_take;
  logic                    cancel_hold;
  logic                    cancel_lost;
  hash_t                   queue_load_head;
  hash_t                   queue_store_head;
  hash_t                   read_load;
  hash_t                   read_store;
  logic  [LQ_PTR_BITS-1:0] intake_lq;
  logic  [SQ_PTR_BITS-1:0] intake_sq;

  assign intake_lq = mdp_train_i.valid ? mdp_train_i.lq.idx[LQ_PTR_BITS-1:0]
                                       : mdp_cancel_i.lq.idx[LQ_PTR_BITS-1:0];
  assign intake_sq = mdp_train_i.valid ? mdp_train_i.sq.idx[SQ_PTR_BITS-1:0]
                                       : mdp_cancel_i.sq.idx[SQ_PTR_BITS-1:0];

  for (genvar i = 0; i < TRAIN_DEPTH; i++) begin : g_queue_same
    assign queue_same[i] = queue_valid_q[i] && (queue_load_q[i] == intake_load_q)
                        && (queue_store_q[i] == intake_store_q);
  end

  assign engine_same = (train_state_q != TRAIN_IDLE) && (train_load_q == intake_load_q)
                    && (train_store_q == intake_store_q);
  assign cancel_same = cancel_valid_q && (cancel_load_q == intake_load_q)
                    && (cancel_store_q == intake_store_q);
  assign intake_repeat = (queue_same != '0) || engine_same || cancel_same;
  assign intake_new = intake_valid_q && !intake_repeat;
  assign queue_full = (queue_valid_q == '1);

  assign queue_pop = train_read && queue_valid_q[queue_head_q];
  assign queue_push = intake_new && !intake_cancel_q && (!queue_full || queue_pop);
  assign train_lost = intake_new && !intake_cancel_q && queue_full && !queue_pop;
  assign queue_load_head = queue_load_q[queue_head_q];
  assign queue_store_head = queue_store_q[queue_head_q];

  assign cancel_take = train_read && !queue_valid_q[queue_head_q];
  assign cancel_hold = intake_new && intake_cancel_q && (!cancel_valid_q || cancel_take);
  assign cancel_lost = intake_new && intake_cancel_q && cancel_valid_q && !cancel_take;

  assign read_load = cancel_take ? cancel_load_q : queue_load_head;
  assign read_store = cancel_take ? cancel_store_q : queue_store_head;

  // ===========================================================================
  // SSIT replicas
  // ===========================================================================
  row_t      [DISPATCH_WIDTH-1:0] ram_rdata;
  row_addr_t                      load_row;
  row_addr_t                      store_row;
  row_t                           row_first;
  row_t                           row_second;
  row_t                           row_store;
  logic                           same_row;
  ssid_t                          load_id;
  ssid_t                          store_id;
  logic                           load_known;
  logic                           store_known;
  ssid_t                          merged_id;
  logic                           take_new_id;
  logic      [   IDS_PER_ROW-1:0] store_keep;

  assign load_row = row_addr_t'(train_load_q >> SLOT_BITS);
  assign store_row = row_addr_t'(train_store_q >> SLOT_BITS);
  assign same_row = (load_row == store_row);
  assign load_id = id_in_row(ram_rdata[0], slot_t'(train_load_q));
  assign store_id = id_in_row(ram_rdata[1], slot_t'(train_store_q));
  assign load_known = row_live_q[load_row] && valid_in_row(ram_rdata[0], slot_t'(train_load_q));
  assign store_known = row_live_q[store_row] && valid_in_row(ram_rdata[1], slot_t'(train_store_q));
  assign take_new_id = !load_known && !store_known;

  assign train_skip = (train_state_q == TRAIN_MERGE) && load_known && store_known
                   && (load_id == store_id);

  // An existing set is kept, and two sets join under the lower ID
  always_comb begin
    if (load_known && store_known) begin
      merged_id = (load_id < store_id) ? load_id : store_id;
    end else if (load_known) begin
      merged_id = load_id;
    end else if (store_known) begin
      merged_id = store_id;
    end else begin
      merged_id = next_id_q;
    end

    // The other IDs of a row that is not live, or that the clear empties in
    // this cycle, lose their valid bits when the row is written back
    row_first = keep_valid(ram_rdata[0], {IDS_PER_ROW{row_live_q[load_row] && !clear_now}});
    row_first = put_id(row_first, slot_t'(train_load_q), merged_id);
    if (same_row) begin
      row_first = put_id(row_first, slot_t'(train_store_q), merged_id);
    end
    row_second = put_id(ram_rdata[1], slot_t'(train_store_q), merged_id);
  end

  // The row of the store is cleaned in its own write cycle, one cycle later
  always_comb begin
    store_keep = {IDS_PER_ROW{row_live_q[store_row] && !clear_now}};
    store_keep[slot_t'(train_store_q)] = 1'b1;
  end
  assign row_store = keep_valid(row_second_q, store_keep);

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_replica
    logic      enable;
    row_addr_t addr;
    row_t      wdata;

    always_comb begin
      enable = lookup[k] || train_writing || (train_read && (k < 2));
      addr   = row_addr_t'(hash[k] >> SLOT_BITS);
      wdata  = row_store;
      if (merge_write) begin
        addr  = row_addr_t'(train_load_q >> SLOT_BITS);
        wdata = row_first;
      end else if (train_state_q == TRAIN_WRITE) begin
        addr = row_addr_t'(train_store_q >> SLOT_BITS);
      end else if (train_read && (k == 0)) begin
        addr = row_addr_t'(read_load >> SLOT_BITS);
      end else if (train_read && (k == 1)) begin
        addr = row_addr_t'(read_store >> SLOT_BITS);
      end
    end

    tnl_ram_1rw #(
        .DEPTH(SSIT_ROWS),
        .WIDTH(ROW_WIDTH)
    ) u_ssit (
        .clk_i   (clk_i),
        .enable_i(enable),
        .write_i (train_writing),
        .addr_i  (addr),
        .wdata_i (wdata),
        .rdata_o (ram_rdata[k])
    );
  end

  // ===========================================================================
  // Prediction
  // ===========================================================================
  ssid_t       [DISPATCH_WIDTH-1:0] id;
  logic        [DISPATCH_WIDTH-1:0] entry_valid;
  logic        [DISPATCH_WIDTH-1:0] in_set;
  mdp_pred_t   [DISPATCH_WIDTH-1:0] pred;
  lfst_entry_t [  LFST_ENTRIES-1:0] lfst_next;

  for (genvar k = 0; k < DISPATCH_WIDTH; k++) begin : g_id
    assign id[k] = id_in_row(ram_rdata[k], slot_t'(hash_q[k]));
    assign entry_valid[k] = valid_in_row(ram_rdata[k], slot_t'(hash_q[k]));
    assign in_set[k] = lookup_q[k] && known_q[k] && entry_valid[k] && !killed(flush_i, rob_q[k]);
  end

  // A store earlier in the same group has not reached the LFST yet, so it is
  // taken ahead of the table. The previous group wrote the LFST last cycle.
  always_comb begin
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      pred[k].valid = in_set[k] && is_load_q[k] && lfst_q[id[k]].valid;
      pred[k].lq    = lq_q[k];
      pred[k].sq    = lfst_q[id[k]].sq;
      for (int unsigned j = 0; j < k; j++) begin
        if (in_set[k] && is_load_q[k] && in_set[j] && is_store_q[j] && (id[j] == id[k])) begin
          pred[k].valid = 1'b1;
          pred[k].sq    = sq_q[j];
        end
      end
    end
  end

  // ===========================================================================
  // LFST update
  // ===========================================================================

  always_comb begin
    for (int unsigned e = 0; e < LFST_ENTRIES; e++) begin
      lfst_next[e] = lfst_q[e];

      // Release
      if (clear_now || killed(
              flush_i, lfst_q[e].rob
          ) || (sta_done_i.valid && (sta_done_i.sq == lfst_q[e].sq))) begin
        lfst_next[e].valid = 1'b0;
      end

      // Youngest store of the set in this group
      for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
        if (in_set[k] && is_store_q[k] && (id[k] == ssid_t'(e))) begin
          lfst_next[e].valid = 1'b1;
          lfst_next[e].sq    = sq_q[k];
          lfst_next[e].rob   = rob_q[k];
        end
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      row_live_q      <= '0;
      lfst_q          <= '0;
      clear_count_q   <= '0;
      next_id_q       <= '0;
      intake_valid_q  <= 1'b0;
      intake_cancel_q <= 1'b0;
      cancel_valid_q  <= 1'b0;
      queue_valid_q   <= '0;
      queue_head_q    <= '0;
      queue_tail_q    <= '0;
      train_state_q   <= TRAIN_IDLE;
      train_load_q    <= '0;
      train_store_q   <= '0;
      row_second_q    <= '0;
      lookup_q        <= '0;
      record_q        <= '0;
      is_load_q       <= '0;
      is_store_q      <= '0;
      known_q         <= '0;
      hash_q          <= '0;
      lq_q            <= '0;
      sq_q            <= '0;
      rob_q           <= '0;
    end else begin
      // Periodic clear
      clear_count_q <= clear_now ? '0 : clear_count_q + 1'b1;
      if (clear_now) begin
        row_live_q <= '0;
      end

      // Training queue
      intake_valid_q  <= mdp_train_i.valid || mdp_cancel_i.valid;
      intake_cancel_q <= !mdp_train_i.valid;
      if (cancel_take) begin
        cancel_valid_q <= 1'b0;
      end
      if (cancel_hold) begin
        cancel_valid_q <= 1'b1;
      end
      if (queue_pop) begin
        queue_valid_q[queue_head_q] <= 1'b0;
        queue_head_q                <= queue_head_q + 1'b1;
      end
      if (queue_push) begin
        queue_valid_q[queue_tail_q] <= 1'b1;
        queue_tail_q                <= queue_tail_q + 1'b1;
      end

      // Training engine
      if (train_read) begin
        train_load_q  <= read_load;
        train_store_q <= read_store;
        train_state_q <= TRAIN_MERGE;
      end

      if (train_skip) begin
        train_state_q <= TRAIN_IDLE;
      end else if (train_state_q == TRAIN_MERGE) begin
        row_live_q[load_row] <= 1'b1;
        row_second_q         <= row_second;
        train_state_q        <= same_row ? TRAIN_IDLE : TRAIN_WRITE;
        if (take_new_id) begin
          next_id_q <= next_id_q + 1'b1;
        end
      end else if (train_state_q == TRAIN_WRITE) begin
        train_state_q <= TRAIN_IDLE;
        if (!clear_now) begin
          row_live_q[store_row] <= 1'b1;
        end
      end

      // Lookup stage
      lookup_q   <= lookup;
      record_q   <= record;
      is_load_q  <= is_load;
      is_store_q <= is_store;
      known_q    <= known;
      hash_q     <= hash;
      lq_q       <= dispatch_lq_i;
      sq_q       <= dispatch_sq_i;
      for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
        rob_q[k] <= dispatch_uop_i[k].rob;
      end
      lfst_q <= lfst_next;
    end
  end

  // Training payloads and PC hashes of ops in flight, not reset
  always_ff @(posedge clk_i) begin
    if (mdp_train_i.valid || mdp_cancel_i.valid) begin
      intake_load_q  <= load_hash_q[intake_lq];
      intake_store_q <= store_hash_q[intake_sq];
    end
    if (cancel_hold) begin
      cancel_load_q  <= intake_load_q;
      cancel_store_q <= intake_store_q;
    end
    if (queue_push) begin
      queue_load_q[queue_tail_q]  <= intake_load_q;
      queue_store_q[queue_tail_q] <= intake_store_q;
    end
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      if (record_q[k] && is_load_q[k]) begin
        load_hash_q[lq_q[k].idx[LQ_PTR_BITS-1:0]] <= hash_q[k];
      end
      if (record_q[k] && is_store_q[k]) begin
        store_hash_q[sq_q[k].idx[SQ_PTR_BITS-1:0]] <= hash_q[k];
      end
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  // Straight from the RAM output, so that the LQ entry holds the prediction
  // by the earliest issue cycle
  assign mdp_pred_o = pred;

  logic unused_inputs;
  always_comb begin
    unused_inputs = 1'b0;
    for (int unsigned k = 0; k < DISPATCH_WIDTH; k++) begin
      unused_inputs ^= ^{dispatch_uop_i[k].amo_op, dispatch_uop_i[k].aq, dispatch_uop_i[k].rl,
                         dispatch_uop_i[k].fence_pred, dispatch_uop_i[k].fence_succ,
                         dispatch_uop_i[k].fence_tso, dispatch_uop_i[k].pc[XLEN-1:1+3*HASH_BITS],
                         dispatch_uop_i[k].pc[0]};
    end
    unused_inputs ^= ^{mdp_train_i.lq.wrap, mdp_train_i.lq.idx, mdp_train_i.sq.wrap,
                       mdp_train_i.sq.idx, mdp_cancel_i.lq.wrap, mdp_cancel_i.lq.idx,
                       mdp_cancel_i.sq.wrap, mdp_cancel_i.sq.idx};
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  initial begin
    assert (TRAIN_DEPTH >= 2 && (1 << QUEUE_BITS) == TRAIN_DEPTH)
    else $fatal(1, "%m: TRAIN_DEPTH must be a power of two from 2");
    assert (CLEAR_INTERVAL >= 16)
    else $fatal(1, "%m: CLEAR_INTERVAL below 16 cycles");
  end

  // A store is named by at most one LFST entry
  logic lfst_duplicate;
  always_comb begin
    lfst_duplicate = 1'b0;
    for (int unsigned a = 0; a < LFST_ENTRIES; a++) begin
      for (int unsigned b = a + 1; b < LFST_ENTRIES; b++) begin
        if (lfst_q[a].valid && lfst_q[b].valid && (lfst_q[a].sq == lfst_q[b].sq)) begin
          lfst_duplicate = 1'b1;
        end
      end
    end
  end
`endif

  `TNL_ASSERT(a_queue_pop_valid, queue_pop |-> queue_valid_q[queue_head_q])
  `TNL_ASSERT(a_queue_push_free, (queue_push && !queue_pop) |-> !queue_valid_q[queue_tail_q])
  `TNL_ASSERT(a_train_kept, !train_lost)
  `TNL_ASSERT(a_train_state_legal, train_state_q != 2'd3)
  `TNL_ASSERT(a_no_lookup_in_write, train_writing |-> (lookup == '0))
  `TNL_ASSERT(a_lfst_unique, !lfst_duplicate)
  `TNL_ASSERT_KNOWN(a_pred_valid_known, {mdp_pred_o[0].valid, mdp_pred_o[1].valid,
                                         mdp_pred_o[2].valid, mdp_pred_o[3].valid})
  `TNL_COVER(c_train_repeat, intake_valid_q && intake_repeat)
  `TNL_COVER(c_train_skip, train_skip && (lookup != '0))
  `TNL_COVER(c_queue_full, queue_full)
  `TNL_COVER(c_cancel_beaten, mdp_train_i.valid && mdp_cancel_i.valid)
  `TNL_COVER(c_cancel_lost, cancel_lost)
  `TNL_COVER(c_cancel_trained, cancel_take)
  `TNL_COVER(c_group_forward,
             in_set[0] && is_store_q[0] && in_set[3] && is_load_q[3] && (id[0] == id[3]))

endmodule
