// =============================================================================
// tnl_dcache_coh.sv : coherence pipe, MESI state and replacement
// =============================================================================

module tnl_dcache_coh
  import tnl_pkg::*;
#(
    parameter  int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS,
    parameter  int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    parameter  int unsigned SB_ENTRIES  = DEF_SB_ENTRIES,
    localparam int unsigned WAY_W       = $clog2(DCACHE_WAYS),
    localparam int unsigned SET_W       = $clog2(DCACHE_SETS),
    localparam int unsigned HIGH_BITS   = SET_BITS - SET_W,
    localparam int unsigned HIGH_W      = (HIGH_BITS > 0) ? HIGH_BITS : 1
) (
    input logic clk_i,
    input logic rst_ni,

    // Operations from the MSHRs
    input  coh_req_t    coh_req_i,
    output logic        coh_ready_o,
    output coh_rsp_t    coh_rsp_o,
    output line_event_t line_event_o,

    // Coherence tag copy, and the write into every copy
    output logic                                 tag_read_o,
    output logic [      SET_W-1:0]               tag_read_set_o,
    input  logic [DCACHE_WAYS-1:0][TAG_BITS-1:0] tag_row_i,
    output logic                                 tag_write_o,
    output logic [      SET_W-1:0]               tag_write_set_o,
    output logic [DCACHE_WAYS-1:0][TAG_BITS-1:0] tag_write_row_o,

    // Line read from all banks
    output logic                                           data_read_o,
    output logic [   SET_W-1:0]                            data_read_set_o,
    input  logic [DC_BANKS-1:0][DCACHE_WAYS-1:0][XLEN-1:0] data_i,

    // Locks and store-buffer drain
    input  dc_lock_t               sb_lock_i,
    input  dc_lock_t               amo_lock_i,
    output lock_wait_t             lock_wait_o,
    input  logic                   drain_write_i,
    input  logic       [SET_W-1:0] drain_write_set_i,
    input  logic       [WAY_W-1:0] drain_write_way_i,
    input  logic       [SET_W-1:0] drain_set_i,
    output logic                   drain_block_o,

    // Lines the store buffer keeps, and a head that holds its line
    input sb_keep_t [SB_ENTRIES-1:0] keep_i,
    input logic                      head_ready_i,

    // Load hits for replacement
    input logic [LOAD_PIPES-1:0]            load_touch_i,
    input logic [LOAD_PIPES-1:0][SET_W-1:0] load_touch_set_i,
    input logic [LOAD_PIPES-1:0][WAY_W-1:0] load_touch_way_i,

    // Line state for the load pipes
    output mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]             state_o,
    output logic  [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][HIGH_W-1:0] high_o
);

  // Ways chosen by a victim stay excluded for this many cycles, until the
  // requester has the response and puts them in its own exclude mask
  localparam int unsigned VICTIM_SHADOW = 6;

  // Index bits above the set index, kept in flops when there are fewer than
  // 64 sets so that a tag (the PPN) still names exactly one line
  function automatic logic [HIGH_W-1:0] high_index(logic [SET_BITS-1:0] index);
    return HIGH_W'({{SET_BITS{1'b0}}, index} >> SET_W);
  endfunction

  typedef struct packed {
    logic             valid;
    logic [SET_W-1:0] set;
    logic [WAY_W-1:0] way;
  } way_ref_t;

  typedef logic [DCACHE_WAYS-1:0][TAG_BITS-1:0] tag_row_t;

  // ===========================================================================
  // State flops
  // ===========================================================================
  mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]             state_q;
  mesi_e [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]             state_d;
  logic  [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][HIGH_W-1:0] high_q;
  logic  [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][HIGH_W-1:0] high_d;
  logic                                                 active_q;

  assign state_o = state_q;
  assign high_o  = high_q;

  // ===========================================================================
  // Stage A: accept, read the coherence tag copy or write every copy
  // ===========================================================================
  // An install carries the tag row its MSHR kept from the victim read, so it
  // writes all copies here without a read and the port stays free for the
  // next operation. Rows of probes and victim choices in flight take that
  // write in stages B and C, and the MSHRs take it into the rows they keep.
  logic     accept;
  logic     a_install;
  logic     b_valid_q;
  coh_req_t b_req_q;

  logic     unused_req_valid;

  assign unused_req_valid = b_req_q.valid;
  assign coh_ready_o      = active_q;
  assign accept           = coh_req_i.valid && coh_ready_o;
  assign a_install        = accept && (coh_req_i.op == COH_INSTALL);
  assign tag_read_o       = accept && !a_install;
  assign tag_read_set_o   = coh_req_i.line[SET_W-1:0];
  assign tag_write_o      = a_install;
  assign tag_write_set_o  = coh_req_i.line[SET_W-1:0];

  always_comb begin
    tag_write_row_o = coh_req_i.row[DCACHE_WAYS-1:0];
    tag_write_row_o[coh_req_i.way[WAY_W-1:0]] = coh_req_i.line[LINE_ADDR_BITS-1:SET_BITS];
  end

  function automatic tag_row_t forward(tag_row_t row, logic [SET_W-1:0] set);
    tag_row_t merged;
    merged = row;
    if (tag_write_o && (tag_write_set_o == set)) begin
      merged[coh_req_i.way[WAY_W-1:0]] = coh_req_i.line[LINE_ADDR_BITS-1:SET_BITS];
    end
    return merged;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q  <= 1'b0;
      b_valid_q <= 1'b0;
      b_req_q   <= '0;
    end else begin
      active_q  <= 1'b1;
      b_valid_q <= accept;
      if (accept) begin
        b_req_q <= coh_req_i;
      end
    end
  end

  // ===========================================================================
  // Stage B: compare, choose, update state
  // ===========================================================================
  logic     [        SET_W-1:0] b_set;
  logic     [       HIGH_W-1:0] b_high;
  logic     [     TAG_BITS-1:0] b_tag;
  mesi_e    [  DCACHE_WAYS-1:0] b_states;
  logic     [  DCACHE_WAYS-1:0] valid_vec;
  logic     [  DCACHE_WAYS-1:0] modified_vec;
  logic     [  DCACHE_WAYS-1:0] exclusive_vec;
  logic     [  DCACHE_WAYS-1:0] hit_vec;
  logic     [  DCACHE_WAYS-1:0] lock_vec;
  logic     [  DCACHE_WAYS-1:0] shadow_vec;
  logic     [  DCACHE_WAYS-1:0] keep_vec;
  logic     [  DCACHE_WAYS-1:0] allowed_vec;
  logic     [  DCACHE_WAYS-1:0] spare_vec;
  logic     [  DCACHE_WAYS-1:0] free_vec;
  logic     [  DCACHE_WAYS-1:0] waiting_vec;
  logic     [  DCACHE_WAYS-1:0] open_vec;
  logic                         waiting_full;
  logic                         cornered;
  logic     [  DCACHE_WAYS-1:0] candidate_vec;
  logic     [        WAY_W-1:0] hit_way;
  logic                         victim_found;
  logic     [        WAY_W-1:0] victim_way;
  way_ref_t [VICTIM_SHADOW-1:0] shadow_q;
  logic                         is_snoop;
  logic                         is_victim;
  logic                         is_install;
  tag_row_t                     b_row;

  assign b_set      = b_req_q.line[SET_W-1:0];
  assign b_high     = high_index(b_req_q.line[SET_BITS-1:0]);
  assign b_tag      = b_req_q.line[LINE_ADDR_BITS-1:SET_BITS];
  assign b_states   = state_q[b_set];
  assign is_snoop   = (b_req_q.op == COH_SNP_SHARED) || (b_req_q.op == COH_SNP_INVAL);
  assign is_victim  = (b_req_q.op == COH_VICTIM);
  assign is_install = (b_req_q.op == COH_INSTALL);
  assign b_row      = is_install ? b_req_q.row[DCACHE_WAYS-1:0] : forward(tag_row_i, b_set);

  always_comb begin
    hit_way = '0;
    for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
      valid_vec[way] = (b_states[way] != MESI_I);
      modified_vec[way] = (b_states[way] == MESI_M);
      exclusive_vec[way] = (b_states[way] == MESI_E);
      hit_vec[way] = valid_vec[way] && (b_row[way] == b_tag) && (high_q[b_set][way] == b_high);
      lock_vec[way]     = (sb_lock_i.valid && (sb_lock_i.set[SET_W-1:0] == b_set)
                           && (sb_lock_i.way == WAY_BITS'(way)))
                          || (amo_lock_i.valid && (amo_lock_i.set[SET_W-1:0] == b_set)
                           && (amo_lock_i.way == WAY_BITS'(way)))
                          || (drain_write_i && (drain_write_set_i == b_set)
                           && (drain_write_way_i == WAY_W'(way)));
      shadow_vec[way] = 1'b0;
      for (int unsigned slot = 0; slot < VICTIM_SHADOW; slot++) begin
        shadow_vec[way] |= shadow_q[slot].valid && (shadow_q[slot].set == b_set)
                           && (shadow_q[slot].way == WAY_W'(way));
      end
      keep_vec[way] = 1'b0;
      for (int unsigned entry = 0; entry < SB_ENTRIES; entry++) begin
        keep_vec[way] |= keep_i[entry].valid && (keep_i[entry].set[SET_W-1:0] == b_set)
                         && (keep_i[entry].way == WAY_BITS'(way));
      end
      if (hit_vec[way]) begin
        hit_way |= WAY_W'(way);
      end
    end
  end

  // Victim candidates: an invalid way first, then any way that no
  // store-buffer entry keeps. The line itself is never a candidate.
  //
  // A request whose grant has not come takes no way when DCACHE_WAYS - 1 ways
  // of the set are reserved by such requests, because their grants may wait
  // on another hart. A granted request then always finds a way that is
  // neither reserved so nor kept, or every way left is kept. In that last
  // case it takes a kept way, unless the store-buffer head holds its line and
  // so drains without help. The entry that loses the line asks again.
  assign waiting_vec  = b_req_q.waiting[DCACHE_WAYS-1:0];
  assign open_vec     = ~waiting_vec;
  assign waiting_full = (open_vec & (open_vec - 1'b1)) == '0;
  assign cornered     = b_req_q.granted && !head_ready_i && ((keep_vec | waiting_vec) == '1);
  assign allowed_vec  = ~lock_vec & ~shadow_vec & ~hit_vec & ~b_req_q.exclude[DCACHE_WAYS-1:0];
  assign spare_vec    = allowed_vec & ~keep_vec;
  assign free_vec     = spare_vec & ~valid_vec;

  always_comb begin
    if (is_victim && !b_req_q.granted && waiting_full) begin
      candidate_vec = '0;
    end else if (free_vec != '0) begin
      candidate_vec = free_vec;
    end else if (spare_vec != '0) begin
      candidate_vec = spare_vec;
    end else if (cornered) begin
      candidate_vec = allowed_vec;
    end else begin
      candidate_vec = '0;
    end
  end

  // Operation outcome
  logic                 b_retry;
  logic                 b_hit;
  logic  [   WAY_W-1:0] b_way;
  logic                 b_update;
  mesi_e                b_new;
  mesi_e                b_old;
  logic  [TAG_BITS-1:0] b_rsp_tag;
  logic                 b_need_data;

  always_comb begin
    b_retry   = 1'b0;
    b_hit     = 1'b0;
    b_way     = '0;
    b_update  = 1'b0;
    b_new     = MESI_I;
    b_rsp_tag = b_tag;
    unique case (b_req_q.op)
      COH_PROBE: begin
        // A line in S would be reserved for its Upgrade
        b_hit   = |hit_vec;
        b_way   = hit_way;
        b_retry = waiting_full && ((hit_vec & ~modified_vec & ~exclusive_vec) != '0);
      end
      COH_SNP_SHARED, COH_SNP_INVAL: begin
        b_hit = |hit_vec;
        b_way = hit_way;
        if (|(hit_vec & lock_vec)) begin
          b_retry = 1'b1;
        end else begin
          b_update = |hit_vec;
          b_new    = (b_req_q.op == COH_SNP_SHARED) ? MESI_S : MESI_I;
        end
      end
      COH_VICTIM: begin
        b_way     = victim_way;
        b_retry   = !victim_found;
        b_hit     = victim_found && valid_vec[victim_way];
        b_update  = victim_found;
        b_rsp_tag = b_row[victim_way];
      end
      COH_INSTALL: begin
        b_way    = b_req_q.way[WAY_W-1:0];
        b_hit    = hit_vec[b_way];
        b_update = 1'b1;
        b_new    = b_req_q.state;
      end
      COH_SET_STATE: begin
        // Only a line still present changes, so a copy lost to a snoop is
        // never revived with stale data
        b_way    = b_req_q.way[WAY_W-1:0];
        b_hit    = hit_vec[b_way];
        b_update = hit_vec[b_way];
        b_new    = b_req_q.state;
      end
      default: begin
        b_hit = |hit_vec;
        b_way = hit_way;
      end
    endcase
    b_old       = b_hit || (b_req_q.op inside {COH_VICTIM, COH_INSTALL, COH_SET_STATE})
                  ? b_states[b_way] : MESI_I;
    b_need_data = (is_snoop || is_victim) && !b_retry && (b_old == MESI_M);
  end

  way_ref_t install_touch_q;

  tnl_plru #(
      .WAYS   (DCACHE_WAYS),
      .SETS   (DCACHE_SETS),
      .TOUCHES(LOAD_PIPES + 1)
  ) u_plru (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .touch_i         ({install_touch_q.valid, load_touch_i}),
      .touch_set_i     ({install_touch_q.set, load_touch_set_i}),
      .touch_way_i     ({install_touch_q.way, load_touch_way_i}),
      .lookup_set_i    (b_set),
      .lookup_allowed_i(candidate_vec),
      .lookup_found_o  (victim_found),
      .lookup_way_o    (victim_way)
  );

  // ---------------------------------------------------------------------------
  // Data read
  // ---------------------------------------------------------------------------
  // Taken when any way of the set is M, from flops only, so the load grants
  // never wait on the tag compare
  assign data_read_o     = b_valid_q && (is_snoop || is_victim) && (modified_vec != '0);
  assign data_read_set_o = b_set;

  // ---------------------------------------------------------------------------
  // State, index and replacement updates
  // ---------------------------------------------------------------------------
  logic b_change;

  assign b_change = b_valid_q && b_update;

  always_comb begin
    state_d = state_q;
    high_d  = high_q;
    // A drained word turns an E line into M
    if (drain_write_i) begin
      state_d[drain_write_set_i][drain_write_way_i] = MESI_M;
    end
    if (b_change) begin
      state_d[b_set][b_way] = b_new;
    end
    if (b_valid_q && is_install) begin
      high_d[b_set][b_way] = b_high;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q         <= {(DCACHE_SETS * DCACHE_WAYS) {MESI_I}};
      high_q          <= '0;
      install_touch_q <= '0;
      shadow_q        <= '0;
    end else begin
      state_q               <= state_d;
      high_q                <= high_d;
      install_touch_q.valid <= b_valid_q && is_install;
      install_touch_q.set   <= b_set;
      install_touch_q.way   <= b_way;
      shadow_q[0].valid     <= b_valid_q && is_victim && victim_found;
      shadow_q[0].set       <= b_set;
      shadow_q[0].way       <= b_way;
      for (int unsigned slot = 1; slot < VICTIM_SHADOW; slot++) begin
        shadow_q[slot] <= shadow_q[slot-1];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Line events
  // ---------------------------------------------------------------------------
  line_event_t                event_d;
  line_event_t                event_q;
  logic        [SET_BITS-1:0] victim_index;

  assign victim_index = SET_BITS'(((2 * SET_BITS)'(high_q[b_set][b_way]) << SET_W)
                                  | (2 * SET_BITS)'(b_set));

  always_comb begin
    event_d      = '0;
    event_d.line = is_victim ? {b_rsp_tag, victim_index} : b_req_q.line;
    if (b_change && !is_install && (b_old != MESI_I)) begin
      if (b_new == MESI_I) begin
        event_d.valid = 1'b1;
        event_d.kind  = LINE_EVENT_INVAL;
      end else if ((b_new == MESI_S) && (b_old != MESI_S)) begin
        event_d.valid = 1'b1;
        event_d.kind  = LINE_EVENT_DOWNGRADE;
      end
    end
  end

  lock_wait_t lock_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_q     <= '0;
      lock_wait_q <= '0;
    end else begin
      event_q           <= event_d;
      lock_wait_q.valid <= b_valid_q && is_snoop && b_retry;
      lock_wait_q.line  <= b_req_q.line;
    end
  end

  assign line_event_o = event_q;
  assign lock_wait_o  = lock_wait_q;

  // ===========================================================================
  // Stage C: line data and response
  // ===========================================================================
  logic                                      c_valid_q;
  coh_op_e                                   c_op_q;
  logic     [MSHR_ID_BITS-1:0]               c_id_q;
  logic                                      c_retry_q;
  logic                                      c_hit_q;
  logic     [       WAY_W-1:0]               c_way_q;
  mesi_e                                     c_old_q;
  logic     [    TAG_BITS-1:0]               c_tag_q;
  logic                                      c_need_data_q;
  logic                                      c_change_q;
  logic     [       SET_W-1:0]               c_set_q;
  logic     [LINE_BYTES*8-1:0]               c_line;
  tag_row_t                                  c_row_q;
  logic     [    MAX_WAYS-1:0][TAG_BITS-1:0] c_row_out;
  coh_rsp_t                                  rsp_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_valid_q     <= 1'b0;
      c_op_q        <= COH_PROBE;
      c_id_q        <= '0;
      c_retry_q     <= 1'b0;
      c_hit_q       <= 1'b0;
      c_way_q       <= '0;
      c_old_q       <= MESI_I;
      c_tag_q       <= '0;
      c_need_data_q <= 1'b0;
      c_change_q    <= 1'b0;
      c_set_q       <= '0;
      c_row_q       <= '0;
    end else begin
      c_valid_q     <= b_valid_q;
      c_op_q        <= b_req_q.op;
      c_id_q        <= b_req_q.id;
      c_retry_q     <= b_retry;
      c_hit_q       <= b_hit;
      c_way_q       <= b_way;
      c_old_q       <= b_old;
      c_tag_q       <= b_rsp_tag;
      c_need_data_q <= b_valid_q && b_need_data;
      c_change_q    <= b_change && !is_install;
      c_set_q       <= b_set;
      c_row_q       <= b_row;
    end
  end

  always_comb begin
    for (int unsigned bank = 0; bank < DC_BANKS; bank++) begin
      c_line[bank*XLEN+:XLEN] = c_need_data_q ? data_i[bank][c_way_q] : '0;
    end
    c_row_out                  = '0;
    c_row_out[DCACHE_WAYS-1:0] = forward(c_row_q, c_set_q);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_q <= '0;
    end else begin
      rsp_q.valid <= c_valid_q;
      rsp_q.op    <= c_op_q;
      rsp_q.id    <= c_id_q;
      rsp_q.retry <= c_retry_q;
      rsp_q.hit   <= c_hit_q;
      rsp_q.way   <= WAY_BITS'(c_way_q);
      rsp_q.state <= c_old_q;
      rsp_q.tag   <= c_tag_q;
      rsp_q.data  <= c_line;
      rsp_q.row   <= c_row_out;
    end
  end

  assign coh_rsp_o = rsp_q;

  // ===========================================================================
  // Drain blocking
  // ===========================================================================
  // A drain to a set whose state a coherence op may change now, or changed
  // last cycle before the store buffer has seen the line event, waits.
  // A snoop entering stage A also refuses the drain of its set, because the
  // lock of a word granted now would still be up when the snoop reaches
  // stage B, and a retry costs the snoop 4 cycles. The snoop queue keeps one
  // snoop in the pipe at a time, so the drain still gets at least one cycle
  // in every 4 under a stream of snoops to its set.
  logic a_snoop;

  assign a_snoop = accept && ((coh_req_i.op == COH_SNP_SHARED) || (coh_req_i.op == COH_SNP_INVAL));

  assign drain_block_o = (b_valid_q && (is_snoop || is_victim || (b_req_q.op == COH_SET_STATE))
                          && (b_set == drain_set_i))
                         || (c_change_q && (c_set_q == drain_set_i))
                         || (a_snoop && (coh_req_i.line[SET_W-1:0] == drain_set_i));

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `include "tnl_assert.svh"

  `TNL_ASSERT_HANDSHAKE(coh_req_handshake, coh_req_i.valid, coh_ready_o, coh_req_i)
  `TNL_ASSERT(
      coh_req_known_op,
      coh_req_i.valid |-> (coh_req_i.op inside {COH_PROBE, COH_SNP_SHARED, COH_SNP_INVAL, COH_VICTIM, COH_INSTALL, COH_SET_STATE}))
  `TNL_ASSERT(
      coh_way_in_range,
      (coh_req_i.valid && (coh_req_i.op inside {COH_INSTALL, COH_SET_STATE})) |-> (int'(coh_req_i.way) < DCACHE_WAYS))
  `TNL_ASSERT(
      install_way_in_range,
      (coh_req_i.valid && coh_req_i.op == COH_INSTALL) |-> (int'(coh_req_i.way) < DCACHE_WAYS))
  `TNL_ASSERT(install_no_duplicate,
              (b_valid_q && is_install) |-> ((hit_vec & ~(DCACHE_WAYS'(1) << b_way)) == '0))
  `TNL_ASSERT(
      set_state_collides_with_drain,
      !(b_change && drain_write_i && (drain_write_set_i == b_set) && (drain_write_way_i == b_way)))
  `TNL_ASSERT(
      drain_into_owned_line,
      drain_write_i |-> (state_q[drain_write_set_i][drain_write_way_i] inside {MESI_E, MESI_M}))
  `TNL_ASSERT(victim_way_allowed,
              (b_valid_q && is_victim && victim_found) |-> allowed_vec[victim_way])
  `TNL_ASSERT(victim_spares_kept_way,
              (b_valid_q && is_victim && victim_found && keep_vec[victim_way]) |-> cornered)
  `TNL_ASSERT(victim_leaves_waiting_room,
              (b_valid_q && is_victim && victim_found && !b_req_q.granted) |-> !waiting_full)
  `TNL_ASSERT(
      probe_leaves_waiting_room,
      (b_valid_q && (b_req_q.op == COH_PROBE) && !b_retry && (b_old == MESI_S)) |-> !waiting_full)
  `TNL_ASSERT(kept_ways_leave_one, (b_valid_q && is_victim) |-> (keep_vec != '1))

endmodule
