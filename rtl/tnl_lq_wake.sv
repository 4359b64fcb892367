// =============================================================================
// tnl_lq_wake.sv : wake conditions of waiting LQ entries
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_wake
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned SQ_ENTRIES  = DEF_SQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Entries
    input logic         [LQ_ENTRIES-1:0]      valid_i,
    input logic         [LQ_ENTRIES-1:0]      waiting_i,
    input logic         [LQ_ENTRIES-1:0]      replayable_i,
    input wait_reason_e [LQ_ENTRIES-1:0]      reason_i,
    input logic         [LQ_ENTRIES-1:0][6:0] wait_id_i,
    input logic         [LQ_ENTRIES-1:0]      wrap_i,
    input rob_tag_t     [LQ_ENTRIES-1:0]      rob_i,
    input sq_tag_t      [LQ_ENTRIES-1:0]      sq_i,
    input sq_tag_t                            sq_head_i,
    input lq_barrier_t                        barrier_i,

    // Wake events
    input logic       std_valid_i,
    input sq_tag_t    std_sq_i,
    input logic       sta_valid_i,
    input sq_tag_t    sta_sq_i,
    input walk_done_t walk_done_i,
    input logic       walk_slot_free_i,
    input mshr_wake_t  mshr_wake_i,
    input logic        mshr_release_i,
    input miss_grant_t miss_grant_i,

    // Outcome of a pass
    input lq_result_t [LOAD_PIPES-1:0] result_i,

    output logic [LQ_ENTRIES-1:0] wake_o,
    output logic [LQ_ENTRIES-1:0] wake_error_o,
    output logic [LQ_ENTRIES-1:0] wake_page_fault_o,
    output logic [LQ_ENTRIES-1:0] kill_o,
    output logic [LQ_ENTRIES-1:0] ready_o,
    output logic [LQ_ENTRIES-1:0] urgent_o,
    output logic [LOAD_PIPES-1:0] result_woken_o,
    output logic [LOAD_PIPES-1:0] result_error_o,
    output logic [LQ_ENTRIES-1:0] retarget_o
);

  localparam int unsigned SQ_PTR_BITS = $clog2(SQ_ENTRIES);

  // A result written in cycle c reflects SQ and DTLB state sampled as early as
  // S1 (c-3), so store and walk events that old still count as having woken
  // it. The MSHR answered in S3 (c-1), and an older MSHR event may belong to a
  // previous use of the same ID.
  localparam int unsigned EARLY_WINDOW = 3;
  localparam int unsigned MISS_WINDOW = 1;

  typedef struct packed {
    logic                   valid;
    logic [SQ_PTR_BITS-1:0] index;
  } store_event_t;

  typedef struct packed {
    logic                    valid;
    logic [WALK_ID_BITS-1:0] id;
  } walk_event_t;

  typedef struct packed {
    logic                      valid;
    logic [MSHR_ID_BITS-1:0]   id;
    logic                      error;
    logic [LINE_ADDR_BITS-1:0] line;
  } mshr_event_t;

  // Store index still between the SQ head and the load's boundary
  function automatic logic sq_between(logic [SQ_PTR_BITS-1:0] index, sq_tag_t from, sq_tag_t to);
    logic above_from;
    logic below_to;
    above_from = index >= from.idx[SQ_PTR_BITS-1:0];
    below_to   = index < to.idx[SQ_PTR_BITS-1:0];
    return (from.wrap == to.wrap) ? (above_from && below_to) : (above_from || below_to);
  endfunction

  // ===========================================================================
  // Event history
  // ===========================================================================
  store_event_t [  EARLY_WINDOW:0] std_event;
  store_event_t [  EARLY_WINDOW:0] sta_event;
  walk_event_t  [  EARLY_WINDOW:0] walk_event;
  logic         [  EARLY_WINDOW:0] slot_event;
  mshr_event_t  [   MISS_WINDOW:0] mshr_event;
  logic         [   MISS_WINDOW:0] release_event;

  store_event_t [EARLY_WINDOW-1:0] std_history_q;
  store_event_t [EARLY_WINDOW-1:0] sta_history_q;
  walk_event_t  [EARLY_WINDOW-1:0] walk_history_q;
  logic         [EARLY_WINDOW-1:0] slot_history_q;
  mshr_event_t  [ MISS_WINDOW-1:0] mshr_history_q;
  logic         [ MISS_WINDOW-1:0] release_history_q;

  assign std_event[0] = '{valid: std_valid_i, index: std_sq_i.idx[SQ_PTR_BITS-1:0]};
  assign sta_event[0] = '{valid: sta_valid_i, index: sta_sq_i.idx[SQ_PTR_BITS-1:0]};
  assign walk_event[0] = '{valid: walk_done_i.valid, id: walk_done_i.id};
  assign slot_event[0] = walk_slot_free_i || walk_done_i.valid;
  assign mshr_event[0] = '{
          valid: mshr_wake_i.valid,
          id: mshr_wake_i.id,
          error: mshr_wake_i.error,
          line: mshr_wake_i.line
      };
  assign release_event[0] = mshr_release_i;

  assign std_event[EARLY_WINDOW:1] = std_history_q;
  assign sta_event[EARLY_WINDOW:1] = sta_history_q;
  assign walk_event[EARLY_WINDOW:1] = walk_history_q;
  assign slot_event[EARLY_WINDOW:1] = slot_history_q;
  assign mshr_event[MISS_WINDOW:1] = mshr_history_q;
  assign release_event[MISS_WINDOW:1] = release_history_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      std_history_q     <= '0;
      sta_history_q     <= '0;
      walk_history_q    <= '0;
      slot_history_q    <= '0;
      mshr_history_q    <= '0;
      release_history_q <= '0;
    end else begin
      std_history_q     <= std_event[EARLY_WINDOW-1:0];
      sta_history_q     <= sta_event[EARLY_WINDOW-1:0];
      walk_history_q    <= walk_event[EARLY_WINDOW-1:0];
      slot_history_q    <= slot_event[EARLY_WINDOW-1:0];
      mshr_history_q    <= mshr_event[MISS_WINDOW-1:0];
      release_history_q <= release_event[MISS_WINDOW-1:0];
    end
  end

  // ===========================================================================
  // Wake conditions of waiting entries
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] store_gone;
  logic [LOAD_PIPES-1:0] result_woken;
  logic [LOAD_PIPES-1:0] result_error;
  logic [LQ_ENTRIES-1:0] wake_now;
  logic [LQ_ENTRIES-1:0] wake_error;
  logic [LQ_ENTRIES-1:0] wake_page_fault;
  logic [LQ_ENTRIES-1:0] kill_now;
  logic [LQ_ENTRIES-1:0] result_now;
  logic [LQ_ENTRIES-1:0] ready;
  logic [LQ_ENTRIES-1:0] urgent;
  logic [LQ_ENTRIES-1:0] blocked;

  // Barriers only get younger or leave, so a load that no longer sits behind
  // the oldest one is free for good.
  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      blocked[i] = barrier_i.valid &&
          lq_older(barrier_i.lq, '{wrap: wrap_i[i], idx: LQ_IDX_BITS'(i)});
    end
  end

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      store_gone[i] = !sq_between(wait_id_i[i][SQ_PTR_BITS-1:0], sq_head_i, sq_i[i]);
      wake_error[i] = 1'b0;
      wake_page_fault[i] = 1'b0;
      case (reason_i[i])
        WAIT_RETRY: wake_now[i] = 1'b1;
        WAIT_STORE_DATA:
        wake_now[i] = store_gone[i] || (std_event[0].valid
                                        && std_event[0].index == wait_id_i[i][SQ_PTR_BITS-1:0]);
        WAIT_STORE_LEAVE: wake_now[i] = store_gone[i];
        WAIT_STORE_ADDR:
        wake_now[i] = store_gone[i] || (sta_event[0].valid
                                        && sta_event[0].index == wait_id_i[i][SQ_PTR_BITS-1:0]);
        // An entry waits from the cycle after its result, so the first event of
        // its ID is that of its own walk, and the fault is its own
        WAIT_WALK: begin
          wake_now[i] = walk_event[0].valid && walk_event[0].id == wait_id_i[i][WALK_ID_BITS-1:0];
          wake_error[i] = walk_done_i.page_fault || walk_done_i.access_fault;
          wake_page_fault[i] = walk_done_i.page_fault;
        end
        WAIT_WALK_SLOT: wake_now[i] = slot_event[0];
        WAIT_MSHR: begin
          wake_now[i]   = mshr_event[0].valid && !wait_id_i[i][MSHR_ID_BITS] &&
                          mshr_event[0].id == wait_id_i[i][MSHR_ID_BITS-1:0];
          wake_error[i] = mshr_event[0].error;
        end
        WAIT_MSHR_FULL: wake_now[i] = release_event[0];
        WAIT_BARRIER: wake_now[i] = !blocked[i];
        // WAIT_HEAD entries leave through the head op, never by replay
        default: wake_now[i] = 1'b0;
      endcase
      wake_now[i]   = wake_now[i] && waiting_i[i];
      wake_error[i] = wake_error[i] && wake_now[i];
      wake_page_fault[i] = wake_page_fault[i] && wake_error[i];
      kill_now[i]   = flush_i.valid && valid_i[i] && !rob_older(rob_i[i], flush_i.rob);
    end
  end

  always_comb begin
    result_now = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (result_i[pipe].valid) begin
        result_now[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
  end

  // A result in flight this cycle rewrites the entry, so it is not ready.
  // Urgent entries go straight into the replay select, which checks its
  // winner against the kill vector, so the flush is left out here.
  always_comb begin
    logic live;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      live      = valid_i[i] && wake_now[i] && !result_now[i] && replayable_i[i];
      ready[i]  = live && !kill_now[i];
      urgent[i] = live && reason_i[i] == WAIT_MSHR_FULL;
    end
  end

  // ===========================================================================
  // Wake of a result as it is written
  // ===========================================================================
  always_comb begin
    logic [ SQ_PTR_BITS-1:0] store_id;
    logic [WALK_ID_BITS-1:0] walk_id;
    logic [MSHR_ID_BITS-1:0] mshr_id;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      store_id           = result_i[pipe].wait_id[SQ_PTR_BITS-1:0];
      walk_id            = result_i[pipe].wait_id[WALK_ID_BITS-1:0];
      mshr_id            = result_i[pipe].wait_id[MSHR_ID_BITS-1:0];
      result_woken[pipe] = 1'b0;
      result_error[pipe] = 1'b0;
      for (int unsigned age = 0; age <= EARLY_WINDOW; age++) begin
        case (result_i[pipe].wait_reason)
          WAIT_STORE_DATA:
          result_woken[pipe] |= std_event[age].valid && std_event[age].index == store_id;
          WAIT_STORE_ADDR:
          result_woken[pipe] |= sta_event[age].valid && sta_event[age].index == store_id;
          WAIT_WALK: result_woken[pipe] |= walk_event[age].valid && walk_event[age].id == walk_id;
          WAIT_WALK_SLOT: result_woken[pipe] |= slot_event[age];
          default: ;
        endcase
      end
      for (int unsigned age = 0; age <= MISS_WINDOW; age++) begin
        if (result_i[pipe].wait_reason == WAIT_MSHR && mshr_event[age].valid
            && !result_i[pipe].wait_id[MSHR_ID_BITS] && mshr_event[age].id == mshr_id) begin
          result_woken[pipe] = 1'b1;
          // The ID may already name a later miss, so a refused fill only
          // faults a load of its own line
          result_error[pipe] |= mshr_event[age].error
              && mshr_event[age].line == result_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_OFF_BITS-WORD_OFF_BITS];
        end
        if (result_i[pipe].wait_reason == WAIT_MSHR_FULL && release_event[age]) begin
          result_woken[pipe] = 1'b1;
        end
      end
    end
  end

  // ===========================================================================
  // Queued misses that took an MSHR
  // ===========================================================================
  // A load that waits on a miss queue entry waits on the MSHR that the entry
  // took from the cycle after. A result written now cannot name an entry
  // announced earlier, because the intake answers a miss to an entry that
  // allocates in the same cycle with the MSHR ID itself.
  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      retarget_o[i] = miss_grant_i.valid && waiting_i[i] && reason_i[i] == WAIT_MSHR &&
                      wait_id_i[i][MSHR_ID_BITS] &&
                      wait_id_i[i][MSHR_ID_BITS-1:0] == miss_grant_i.entry;
    end
  end

  assign wake_o         = wake_now;
  assign wake_error_o   = wake_error;
  assign wake_page_fault_o = wake_page_fault;
  assign kill_o         = kill_now;
  assign ready_o        = ready;
  assign urgent_o       = urgent;
  assign result_woken_o = result_woken;
  assign result_error_o = result_error;

  // Only the index is compared, because the store is live in the SQ
  logic unused_store_wrap;
  assign unused_store_wrap = std_sq_i.wrap ^ sta_sq_i.wrap;

  // The LQ writes the MSHR ID itself
  logic unused_grant_id;
  assign unused_grant_id = ^miss_grant_i.id;

  // Loads wait on the MSHR ID alone
  logic unused_mshr_line;
  assign unused_mshr_line = ^{mshr_wake_i.state, mshr_wake_i.way};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_ready_waiting, (ready_o & ~waiting_i) == '0)
  `TNL_ASSERT(a_urgent_ready, (urgent_o & ~ready_o & ~kill_o) == '0)

endmodule
