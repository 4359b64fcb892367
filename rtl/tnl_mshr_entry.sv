// =============================================================================
// tnl_mshr_entry.sv : MSHR entry table and next state
// =============================================================================

module tnl_mshr_entry
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter  int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
    parameter  int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
    parameter  int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter  int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
    parameter  int unsigned EARLY_SLOTS  = MAX_SLOTS,
    localparam int unsigned ID_W         = $clog2(MSHR_ENTRIES),
    localparam int unsigned WBB_W        = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1,
    localparam int unsigned SLOT_W       = (EARLY_SLOTS > 1) ? $clog2(EARLY_SLOTS) : 1,
    localparam int unsigned REQUESTERS   = LOAD_PIPES + 1,
    localparam int unsigned FREE_MAX     = REQUESTERS + 3
) (
    input logic clk_i,
    input logic rst_ni,

    // Table and views
    output mshr_entry_t [MSHR_ENTRIES-1:0] entry_o,
    output logic        [MSHR_ENTRIES-1:0] merge_ok_o,
    output logic        [MSHR_ENTRIES-1:0] line_locked_o,
    output logic        [ DCACHE_SETS-1:0] set_busy_o,
    output logic        [ DCACHE_SETS-1:0] victim_busy_o,
    output logic        [      FREE_MAX:0] free_at_least_o,
    output logic                           slot_free_o,
    output logic        [MSHR_ENTRIES-1:0] free_o,
    output logic        [MSHR_ENTRIES-1:0] install_next_o,

    // Intake
    input mshr_intake_e [    REQUESTERS-1:0]                     intake_kind_i,
    input logic         [    REQUESTERS-1:0][          ID_W-1:0] intake_id_i,
    input logic         [    REQUESTERS-1:0][LINE_ADDR_BITS-1:0] intake_line_i,
    input logic         [   SB_IDX_BITS-1:0]                     own_entry_i,
    input logic                                                  own_blocked_i,
    input logic         [VICTIM_ID_BITS-1:0]                     own_blocker_i,
    input logic                                                  head_take_i,
    input logic         [          ID_W-1:0]                     head_id_i,
    input queue_entry_t                                          head_entry_i,

    // Coherence port
    input logic  [  MSHR_ENTRIES-1:0] coh_take_i,
    input logic  [         WBB_W-1:0] wbb_free_index_i,
    input logic  [VICTIM_ID_BITS-1:0] victim_free_index_i,
    input logic                       rsp_mshr_i,
    input logic  [          ID_W-1:0] rsp_id_i,
    input logic                       rsp_retry_i,
    input logic                       rsp_hit_i,
    input logic  [      WAY_BITS-1:0] rsp_way_i,
    input mesi_e                      rsp_state_i,
    input logic                       victim_now_i,
    input logic  [LINE_ADDR_BITS-1:0] victim_now_line_i,
    input logic  [VICTIM_ID_BITS-1:0] victim_now_id_i,

    // L2 channels
    input logic  [  MSHR_ENTRIES-1:0] req_take_i,
    input logic                       req_direct_i,
    input logic  [          ID_W-1:0] req_direct_id_i,
    input logic                       gnt_data_i,
    input logic  [          ID_W-1:0] gnt_id_i,
    input logic                       gnt_error_i,
    input mesi_e                      gnt_state_i,
    input logic                       gnt_beat_i,
    input logic                       gnt_last_i,
    input logic                       grant_i,
    input logic                       grant_error_i,
    input logic                       wback_i,
    input logic  [          ID_W-1:0] ack_in_id_i,
    input logic  [VICTIM_ID_BITS-1:0] wback_id_i,
    input logic                       gnt_park_i,
    input logic  [  MSHR_ENTRIES-1:0] copy_take_i,
    input logic                       copy_beat_i,
    input logic                       install_done_i,
    input logic  [          ID_W-1:0] install_id_i,
    input logic  [  MSHR_ENTRIES-1:0] ack_take_i,

    // Wake and ownership responses sent
    input logic [MSHR_ENTRIES-1:0] wake_take_i,
    input logic [MSHR_ENTRIES-1:0] own_take_i,
    input logic [  SB_ENTRIES-1:0] own_bit_i,
    input logic [MSHR_ENTRIES-1:0] bus_take_i
);

  `include "tnl_assert.svh"

  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned SB_W = $clog2(SB_ENTRIES);

  mshr_entry_t [MSHR_ENTRIES-1:0] entry_q;
  mshr_entry_t [MSHR_ENTRIES-1:0] entry_d;

  // Only the set index of the line is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign entry_o = entry_q;

  // ===========================================================================
  // Entry views
  // ===========================================================================
  logic [EARLY_SLOTS-1:0] slot_used;
  logic [     SLOT_W-1:0] slot_free_index;

  always_comb begin
    set_busy_o    = '0;
    victim_busy_o = '0;
    slot_used     = '0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      merge_ok_o[i]    = entry_q[i].valid && (entry_q[i].phase != PHASE_INSTALL_BUSY) &&
                         (entry_q[i].phase != PHASE_DONE);
      line_locked_o[i] = entry_q[i].valid &&
                         ((entry_q[i].phase == PHASE_PROBE_BUSY) ||
                          (entry_q[i].phase == PHASE_INSTALL_BUSY) ||
                          ((entry_q[i].phase == PHASE_DONE) &&
                           (entry_q[i].wake_pending || entry_q[i].own_ready)));

      // A probe or victim choice in flight hides a way not yet reserved
      if (entry_q[i].valid && ((entry_q[i].phase == PHASE_PROBE_BUSY) ||
                               (entry_q[i].phase == PHASE_VICTIM_BUSY))) begin
        set_busy_o[set_of(entry_q[i].line)] = 1'b1;
      end
      if (entry_q[i].valid && (entry_q[i].phase == PHASE_VICTIM_BUSY)) begin
        victim_busy_o[set_of(entry_q[i].line)] = 1'b1;
      end
      if (entry_q[i].valid && entry_q[i].slot_valid) begin
        slot_used[entry_q[i].slot[SLOT_W-1:0]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Free MSHRs
  // ===========================================================================
  // Bit k is set when at least k entries are free, saturating at FREE_MAX.
  // The counts are merged as thermometer codes in a balanced tree, because a
  // binary count and its compares start the miss queue's allocation path.
  localparam int unsigned FREE_LEVELS = $clog2(MSHR_ENTRIES);
  localparam int unsigned FREE_LEAVES = 1 << FREE_LEVELS;

  typedef logic [FREE_MAX:0] free_code_t;

  free_code_t [FREE_LEVELS:0][FREE_LEAVES-1:0] free_tree;

  always_comb begin
    free_tree = '0;
    for (int unsigned i = 0; i < FREE_LEAVES; i++) begin
      free_tree[0][i][0] = 1'b1;
      if (i < MSHR_ENTRIES) begin
        free_tree[0][i][1] = !entry_q[i].valid;
      end
    end
    for (int unsigned l = 1; l <= FREE_LEVELS; l++) begin
      for (int unsigned n = 0; n < (FREE_LEAVES >> l); n++) begin
        for (int unsigned k = 0; k <= FREE_MAX; k++) begin
          for (int unsigned j = 0; j <= k; j++) begin
            free_tree[l][n][k] |= free_tree[l-1][2*n][j] && free_tree[l-1][2*n+1][k-j];
          end
        end
      end
    end
  end

  assign free_at_least_o = free_tree[FREE_LEVELS][0];

  always_comb begin
    slot_free_o     = 1'b0;
    slot_free_index = '0;
    for (int unsigned k = 0; k < EARLY_SLOTS; k++) begin
      if (!slot_used[k] && !slot_free_o) begin
        slot_free_o     = 1'b1;
        slot_free_index = SLOT_W'(k);
      end
    end
  end

  // ===========================================================================
  // Next state
  // ===========================================================================
  always_comb begin
    entry_d = entry_q;
    free_o = '0;
    install_next_o = '0;

    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin

      // Merge of an ownership request
      if (intake_kind_i[0] == INTAKE_MERGE && intake_id_i[0] == ID_W'(i)) begin
        entry_d[i].owners[own_entry_i[SB_W-1:0]] = 1'b1;
        if (entry_q[i].op == REQ_READ_SHARED && !entry_q[i].sent && !entry_q[i].granted &&
            !req_take_i[i]) begin
          entry_d[i].op = REQ_READ_UNIQUE;
        end
      end

      // Coherence operation sent
      if (coh_take_i[i]) begin
        case (entry_q[i].phase)
          PHASE_PROBE: entry_d[i].phase = PHASE_PROBE_BUSY;
          PHASE_VICTIM: begin
            entry_d[i].phase      = PHASE_VICTIM_BUSY;
            entry_d[i].victim_wbb = WBB_ID_BITS'(wbb_free_index_i);
            entry_d[i].victim_id  = victim_free_index_i;
          end
          default:     entry_d[i].phase = PHASE_INSTALL_BUSY;
        endcase
      end

      // Request sent, early ones take a slot
      if (req_take_i[i]) begin
        entry_d[i].sent = 1'b1;
        if (entry_q[i].phase == PHASE_REQUEST) begin
          entry_d[i].phase = PHASE_GRANT;
        end else if (!entry_q[i].slot_valid) begin
          entry_d[i].slot_valid = 1'b1;
          entry_d[i].slot       = SLOT_BITS'(slot_free_index);
        end
      end

      // Grant beats
      if (gnt_data_i && gnt_id_i == ID_W'(i)) begin
        entry_d[i].answered = 1'b1;
        entry_d[i].error = entry_q[i].error || gnt_error_i;
        entry_d[i].state = gnt_state_i;
        if (gnt_park_i) begin
          entry_d[i].held[gnt_beat_i] = 1'b1;
        end
        if (gnt_last_i) begin
          entry_d[i].sent    = 1'b0;
          entry_d[i].granted = 1'b1;
          entry_d[i].no_data = 1'b0;
        end
      end

      // Grant without data. A refused Upgrade leaves the line in S.
      if (grant_i && ack_in_id_i == ID_W'(i)) begin
        entry_d[i].answered = 1'b1;
        entry_d[i].sent    = 1'b0;
        entry_d[i].granted = 1'b1;
        entry_d[i].no_data = 1'b1;
        entry_d[i].error   = grant_error_i;
        entry_d[i].state   = grant_error_i ? MESI_S : MESI_M;
      end

      // Coherence response
      if (rsp_mshr_i && rsp_id_i == ID_W'(i)) begin
        case (entry_q[i].phase)
          PHASE_PROBE_BUSY: begin
            if (rsp_retry_i) begin
              entry_d[i].phase = PHASE_PROBE;
            end else if (rsp_hit_i && (rsp_state_i == MESI_M || rsp_state_i == MESI_E)) begin
              entry_d[i].phase        = PHASE_DONE;
              entry_d[i].way_valid    = 1'b1;
              entry_d[i].way          = rsp_way_i;
              entry_d[i].state        = rsp_state_i;
              entry_d[i].wake_pending = 1'b1;
              entry_d[i].own_ready    = 1'b1;
            end else if (rsp_hit_i && rsp_state_i == MESI_S) begin
              entry_d[i].phase     = PHASE_REQUEST;
              entry_d[i].op        = REQ_UPGRADE;
              entry_d[i].way_valid = 1'b1;
              entry_d[i].way       = rsp_way_i;
            end else begin
              entry_d[i].phase = PHASE_VICTIM;
              entry_d[i].op    = REQ_READ_UNIQUE;
            end
          end
          PHASE_VICTIM_BUSY: begin
            if (rsp_retry_i) begin
              entry_d[i].phase = PHASE_VICTIM;
            end else begin
              entry_d[i].phase       = (entry_d[i].sent || entry_d[i].granted) ? PHASE_GRANT :
                                                                                 PHASE_REQUEST;
              entry_d[i].way_valid = 1'b1;
              entry_d[i].way = rsp_way_i;
            end
          end
          default: ;
        endcase
      end

      // Install taken by the dcache
      if (install_done_i && install_id_i == ID_W'(i)) begin
        entry_d[i].phase = PHASE_DONE;
        if (entry_q[i].owners != '0) begin
          if (entry_q[i].state == MESI_S) begin
            entry_d[i].follow = 1'b1;
            entry_d[i].op     = REQ_UPGRADE;
          end else begin
            entry_d[i].own_ready = 1'b1;
          end
        end
      end

      // Another entry's victim is this line: hold the request until its WbAck
      if (victim_now_i && rsp_id_i != ID_W'(i) && entry_q[i].valid &&
          entry_q[i].line == victim_now_line_i) begin
        entry_d[i].blocked = 1'b1;
        entry_d[i].blocker = victim_now_id_i;
      end
      if (wback_i && entry_q[i].blocked && entry_q[i].blocker == wback_id_i) begin
        entry_d[i].blocked = 1'b0;
      end

      // Parked beat copied into the way
      if (copy_take_i[i]) begin
        entry_d[i].held[copy_beat_i] = 1'b0;
      end

      // RSP messages
      if (ack_take_i[i]) begin
        entry_d[i].ack_pending = 1'b0;
      end

      // Wake and ownership response sent
      if (wake_take_i[i]) begin
        entry_d[i].wake_pending = 1'b0;
      end
      if (bus_take_i[i]) begin
        entry_d[i].bus_due = 1'b0;
      end
      if (own_take_i[i]) begin
        entry_d[i].owners = entry_q[i].owners & ~MAX_OWNERS'(own_bit_i);
        if ((entry_q[i].owners & ~MAX_OWNERS'(own_bit_i)) == '0) begin
          entry_d[i].own_ready = 1'b0;
          entry_d[i].own_error = 1'b0;
        end
      end

      // Further request after the grant was acknowledged. It probes again
      // and gives up its way, so that its next reservation is counted
      // against the set like any other.
      if (entry_q[i].valid && entry_q[i].phase == PHASE_DONE && entry_q[i].follow &&
          !entry_q[i].ack_pending && !entry_q[i].wake_pending) begin
        entry_d[i].phase     = PHASE_PROBE;
        entry_d[i].way_valid = 1'b0;
        entry_d[i].answered  = 1'b0;
        entry_d[i].follow    = 1'b0;
        entry_d[i].error     = 1'b0;
      end

      // Slot released once the way is reserved and nothing is left to copy
      if (entry_d[i].slot_valid && entry_d[i].way_valid &&
          (entry_d[i].held == '0 || entry_d[i].error)) begin
        entry_d[i].slot_valid = 1'b0;
        entry_d[i].held       = '0;
      end

      // Grant complete and every beat in the way
      if (entry_d[i].valid && entry_d[i].phase == PHASE_GRANT && entry_d[i].granted &&
          !entry_d[i].slot_valid) begin
        entry_d[i].granted = 1'b0;
        if (entry_d[i].error) begin
          entry_d[i].phase        = PHASE_DONE;
          entry_d[i].ack_pending  = 1'b1;
          entry_d[i].wake_pending = 1'b1;
          if (entry_q[i].op == REQ_READ_SHARED) begin
            if (entry_d[i].owners != '0) begin
              entry_d[i].follow = 1'b1;
              entry_d[i].op     = REQ_READ_UNIQUE;
            end
          end else begin
            entry_d[i].own_ready = entry_d[i].owners != '0;
            entry_d[i].own_error = 1'b1;
            entry_d[i].bus_due   = 1'b1;
          end
        end else begin
          entry_d[i].phase  = PHASE_INSTALL;
          install_next_o[i] = 1'b1;
        end
      end

      // Free as soon as the last message is out
      if (entry_d[i].valid && entry_d[i].phase == PHASE_DONE && !entry_d[i].ack_pending &&
          !entry_d[i].wake_pending && !entry_d[i].follow && !entry_d[i].own_ready &&
          !entry_d[i].bus_due) begin
        free_o[i]  = 1'b1;
        entry_d[i] = '0;
      end

      // Allocation
      if (entry_q[i].valid == 1'b0) begin
        for (int unsigned r = 0; r < REQUESTERS; r++) begin
          if (intake_kind_i[r] == INTAKE_ALLOC && intake_id_i[r] == ID_W'(i)) begin
            entry_d[i]       = '0;
            entry_d[i].valid = 1'b1;
            entry_d[i].line  = intake_line_i[r];
            if (r == 0) begin
              entry_d[i].phase                         = PHASE_PROBE;
              entry_d[i].op                            = REQ_READ_UNIQUE;
              entry_d[i].owners[own_entry_i[SB_W-1:0]] = 1'b1;
              entry_d[i].blocked                       = own_blocked_i;
              entry_d[i].blocker                       = own_blocker_i;
            end else begin
              entry_d[i].phase = PHASE_VICTIM;
              entry_d[i].op    = REQ_READ_SHARED;
            end
            if (req_direct_i && req_direct_id_i == ID_W'(i)) begin
              entry_d[i].sent       = 1'b1;
              entry_d[i].slot_valid = 1'b1;
              entry_d[i].slot       = SLOT_BITS'(slot_free_index);
            end
          end
        end

        // Queue head. A line known to be absent goes to victim choice with its
        // REQ, an ownership request whose line was present probes again.
        if (head_take_i && head_id_i == ID_W'(i)) begin
          entry_d[i]         = '0;
          entry_d[i].valid   = 1'b1;
          entry_d[i].line    = head_entry_i.line;
          entry_d[i].owners  = head_entry_i.owners;
          entry_d[i].blocked = head_entry_i.blocked;
          entry_d[i].blocker = head_entry_i.blocker;
          entry_d[i].op      = (head_entry_i.owners != '0) ? REQ_READ_UNIQUE : REQ_READ_SHARED;
          entry_d[i].phase   = (head_entry_i.probe == QUEUE_PROBE_ABSENT) ? PHASE_VICTIM :
                                                                            PHASE_PROBE;
          if (req_direct_i && req_direct_id_i == ID_W'(i)) begin
            entry_d[i].sent       = 1'b1;
            entry_d[i].slot_valid = 1'b1;
            entry_d[i].slot       = SLOT_BITS'(slot_free_index);
          end
        end
      end
    end
  end

  // The loads of a queue entry wait on the MSHR ID, not in the entry
  logic unused_head_loads;
  assign unused_head_loads = ^{head_entry_i.loads, head_entry_i.oldest};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_d;
    end
  end

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [MSHR_ENTRIES-1:0] line_unique;
  logic [MSHR_ENTRIES-1:0] valid_vector;
  logic [MSHR_ENTRIES-1:0] slot_single;
  logic [MSHR_ENTRIES-1:0] victim_single;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      line_unique[i]   = 1'b1;
      valid_vector[i]  = entry_q[i].valid;
      slot_single[i]   = 1'b1;
      victim_single[i] = 1'b1;
      for (int unsigned j = 0; j < MSHR_ENTRIES; j++) begin
        if (i != j && entry_q[i].valid && entry_q[j].valid) begin
          if (entry_q[i].line == entry_q[j].line) begin
            line_unique[i] = 1'b0;
          end
          if (entry_q[i].slot_valid && entry_q[j].slot_valid &&
              entry_q[i].slot == entry_q[j].slot) begin
            slot_single[i] = 1'b0;
          end
          if (entry_q[i].phase == PHASE_VICTIM_BUSY && entry_q[j].phase == PHASE_VICTIM_BUSY &&
              set_of(
                  entry_q[i].line
              ) == set_of(
                  entry_q[j].line
              )) begin
            victim_single[i] = 1'b0;
          end
        end
      end
    end
  end

  int unsigned free_entries;

  always_comb begin
    free_entries = 0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (!entry_q[i].valid) free_entries++;
    end
  end

  `TNL_ASSERT(a_free_code_zero, free_at_least_o[0])
  for (genvar k = 1; k <= FREE_MAX; k++) begin : g_free_code
    `TNL_ASSERT(a_free_code, free_at_least_o[k] == (free_entries >= k))
  end
  `TNL_ASSERT(a_one_mshr_per_line, &line_unique)
  `TNL_ASSERT(a_slot_owner_unique, &slot_single)
  `TNL_ASSERT(a_victim_one_per_set, &victim_single)
  `TNL_ASSERT(a_gnt_id_busy, gnt_data_i |-> entry_q[gnt_id_i].valid)
  `TNL_ASSERT(a_grant_data_expected, gnt_data_i |-> entry_q[gnt_id_i].sent)
  `TNL_ASSERT(
      a_grant_upgrade_only,
      grant_i |-> (entry_q[ack_in_id_i].valid && entry_q[ack_in_id_i].sent && entry_q[ack_in_id_i].op == REQ_UPGRADE && entry_q[ack_in_id_i].way_valid))
  `TNL_ASSERT(a_beat_has_room,
              gnt_data_i |-> (entry_q[gnt_id_i].way_valid || entry_q[gnt_id_i].slot_valid))
  `TNL_ASSERT(
      a_coh_rsp_expected,
      rsp_mshr_i |-> (entry_q[rsp_id_i].valid && (entry_q[rsp_id_i].phase == PHASE_PROBE_BUSY || entry_q[rsp_id_i].phase == PHASE_VICTIM_BUSY)))
  `TNL_ASSERT(
      a_install_expected,
      install_done_i |-> (entry_q[install_id_i].valid && entry_q[install_id_i].phase == PHASE_INSTALL_BUSY))
  `TNL_ASSERT(a_direct_slot_free, req_direct_i |-> slot_free_o)
  `TNL_ASSERT(a_head_probed, head_take_i |->
              (head_entry_i.valid && head_entry_i.probe inside {QUEUE_PROBE_PRESENT, QUEUE_PROBE_ABSENT}))
  `TNL_ASSERT(a_free_busy_entry, (free_o & ~valid_vector) == '0)
  for (genvar g = 0; g < MSHR_ENTRIES; g++) begin : g_early
    `TNL_ASSERT(a_early_slot_free,
                (req_take_i[g] && entry_q[g].phase != PHASE_REQUEST && !entry_q[g].slot_valid) |->
                slot_free_o)
    `TNL_ASSERT(a_done_without_slot, (entry_q[g].phase == PHASE_DONE) |-> !entry_q[g].slot_valid)
  end
`endif

endmodule
