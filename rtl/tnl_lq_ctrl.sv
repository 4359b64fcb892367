// =============================================================================
// tnl_lq_ctrl.sv : LQ entry state, replay, wake-up and head ops
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_ctrl
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = DEF_LQ_ENTRIES,
    parameter int unsigned SQ_ENTRIES = DEF_SQ_ENTRIES,
    parameter int unsigned LOAD_PIPES = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic     clk_i,
    input logic     rst_ni,
    input flush_t   flush_i,
    input rob_tag_t commit_ptr_i,

    // Allocation
    input lq_alloc_t [DISPATCH_WIDTH-1:0] lq_alloc_i,
    input lq_tag_t                        lq_head_i,
    input lq_tag_t                        lq_tail_i,
    input sq_tag_t                        sq_head_i,

    // Load pipes
    output logic          [LOAD_PIPES-1:0] replay_claim_o,
    output lq_replay_t    [LOAD_PIPES-1:0] replay_o,
    input  lq_issue_upd_t [LOAD_PIPES-1:0] issue_upd_i,
    input  lq_result_t    [LOAD_PIPES-1:0] result_i,

    // Store address written, and its search ended
    input logic             sta_valid_i,
    input sq_tag_t          sta_sq_i,
    input sta_search_done_t sta_done_i,

    // Wake events
    input logic        std_valid_i,
    input sq_tag_t     std_sq_i,
    input walk_done_t  walk_done_i,
    input logic        walk_slot_free_i,
    input mshr_wake_t  mshr_wake_i,
    input logic        mshr_release_i,
    input miss_grant_t miss_grant_i,
    output logic [LQ_ENTRIES-1:0] kill_o,

    // Store-set prediction
    input  mdp_pred_t   [DISPATCH_WIDTH-1:0] mdp_pred_i,
    input  lq_tag_t     [    LOAD_PIPES-1:0] pred_lq_i,
    output store_pred_t [    LOAD_PIPES-1:0] pred_o,

    // Ops at the ROB head
    output head_op_t     head_op_o,
    output lq_barrier_t  barrier_o,
    input  head_result_t head_result_i,
    output logic         head_result_ready_o,
    input  head_result_t io_result_i,
    output logic         io_result_ready_o,

    // Entries, to the address searches
    output logic     [LQ_ENTRIES-1:0] valid_o,
    output logic     [LQ_ENTRIES-1:0] wrap_o,
    output rob_tag_t [LQ_ENTRIES-1:0] rob_o,
    output logic     [LQ_ENTRIES-1:0] in_pipe_o,
    output logic     [LQ_ENTRIES-1:0] done_o,
    output logic     [LQ_ENTRIES-1:0] fwd_valid_o,
    output sq_tag_t  [LQ_ENTRIES-1:0] fwd_oldest_o,
    output logic     [LQ_ENTRIES-1:0] read_memory_o,
    output logic     [LQ_ENTRIES-1:0] exc_o,
    output logic     [LQ_ENTRIES-1:0] selected_o,
    output logic     [LQ_ENTRIES-1:0] allocate_o,

    // Head entry
    input  mem_part_t                   head_part_i,
    output logic                        head_read_o,
    output logic      [LQ_PTR_BITS-1:0] head_read_index_o
);

  localparam int unsigned ROWS = (LQ_ENTRIES + LOAD_PIPES - 1) / LOAD_PIPES;
  localparam int unsigned ROW_BITS = $clog2(ROWS);

  typedef enum logic [1:0] {
    ENTRY_IDLE = 2'd0,
    ENTRY_PIPE = 2'd1,
    ENTRY_WAIT = 2'd2,
    ENTRY_DONE = 2'd3
  } entry_state_e;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic lq_between(logic [LQ_PTR_BITS-1:0] index, lq_tag_t from, lq_tag_t to);
    logic above_from;
    logic below_to;
    above_from = index >= from.idx[LQ_PTR_BITS-1:0];
    below_to   = index < to.idx[LQ_PTR_BITS-1:0];
    return (from.wrap == to.wrap) ? (above_from && below_to) : (above_from || below_to);
  endfunction

  function automatic logic two_pass(logic [2:0] offset, mem_size_e size);
    return ({1'b0, offset} + (4'd1 << size)) > 4'd8;
  endfunction

  // FENCE.TSO orders as RW,RW
  function automatic logic [3:0] fence_sets(logic tso, logic [3:0] sets);
    return tso ? 4'b0011 : sets;
  endfunction

  // A FENCE with successor R or I, or an AMO, LR or SC with aq, holds back younger loads
  function automatic logic is_barrier(uop_type_e uop_type, logic aq, logic succ_input,
                                      logic succ_read);
    case (uop_type)
      UOP_FENCE: return succ_input || succ_read;
      UOP_AMO, UOP_LR: return aq;
      // Only SC.aqrl carries an acquire, but SC.aq is held back the same way
      UOP_SC: return aq;
      default: return 1'b0;
    endcase
  endfunction

  function automatic sq_tag_t sq_oldest(logic valid_a, sq_tag_t a, sq_tag_t b);
    return (valid_a && sq_older(a, b)) ? a : b;
  endfunction

  // ===========================================================================
  // Entry state
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] valid_q, valid_d;
  uop_type_e [LQ_ENTRIES-1:0] uop_type_q, uop_type_d;
  entry_state_e [LQ_ENTRIES-1:0] state_q, state_d;
  wait_reason_e [LQ_ENTRIES-1:0] reason_q, reason_d;
  logic [LQ_ENTRIES-1:0][6:0] wait_id_q, wait_id_d;
  logic [LQ_ENTRIES-1:0] wait_part_q, wait_part_d;
  logic [LQ_ENTRIES-1:0] exc_q, exc_d;
  exc_cause_e [LQ_ENTRIES-1:0] cause_q, cause_d;
  logic [LQ_ENTRIES-1:0] fwd_valid_q, fwd_valid_d;
  sq_tag_t [LQ_ENTRIES-1:0] fwd_oldest_q, fwd_oldest_d;
  logic [LQ_ENTRIES-1:0] read_memory_q, read_memory_d;
  logic [LQ_ENTRIES-1:0] io_q, io_d;
  logic [LQ_ENTRIES-1:0] barrier_q, barrier_d;

  // Payload, written with the state but never reset
  logic [LQ_ENTRIES-1:0] wrap_q, wrap_d;
  rob_tag_t [LQ_ENTRIES-1:0] rob_q, rob_d;
  sq_tag_t [LQ_ENTRIES-1:0] sq_q, sq_d;
  logic [LQ_ENTRIES-1:0][PREG_BITS-1:0] dest_q, dest_d;
  logic [LQ_ENTRIES-1:0][XLEN-1:0] vaddr_q, vaddr_d;
  mem_size_e [LQ_ENTRIES-1:0] size_q, size_d;
  logic [LQ_ENTRIES-1:0] sign_q, sign_d;
  logic [LQ_ENTRIES-1:0] fp_q, fp_d;
  amo_op_e [LQ_ENTRIES-1:0] amo_op_q, amo_op_d;
  logic [LQ_ENTRIES-1:0] aq_q, aq_d;
  logic [LQ_ENTRIES-1:0] rl_q, rl_d;
  logic [LQ_ENTRIES-1:0][3:0] fence_pred_q, fence_pred_d;
  logic [LQ_ENTRIES-1:0][3:0] fence_succ_q, fence_succ_d;

  lq_tag_t                  head_seen_q;

  // ===========================================================================
  // Wake conditions
  // ===========================================================================
  logic    [LQ_ENTRIES-1:0] waiting;
  logic    [LQ_ENTRIES-1:0] replayable;
  logic    [LQ_ENTRIES-1:0] wake_now;
  logic    [LQ_ENTRIES-1:0] wake_error;
  logic    [LQ_ENTRIES-1:0] wake_page_fault;
  logic    [LQ_ENTRIES-1:0] kill_now;
  logic    [LQ_ENTRIES-1:0] ready;
  logic    [LQ_ENTRIES-1:0] urgent;
  logic    [LOAD_PIPES-1:0] result_woken;
  logic    [LOAD_PIPES-1:0] result_error;
  logic    [LQ_ENTRIES-1:0] retarget;

  // FENCE entries never replay; AMO, LR and SC replay until they wait at the head
  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      waiting[i]    = state_q[i] == ENTRY_WAIT;
      replayable[i] = uop_type_q[i] != UOP_FENCE;
    end
  end

  tnl_lq_wake #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_wake (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .flush_i         (flush_i),
      .valid_i         (valid_q),
      .waiting_i       (waiting),
      .replayable_i    (replayable),
      .reason_i        (reason_q),
      .wait_id_i       (wait_id_q),
      .wrap_i          (wrap_q),
      .rob_i           (rob_q),
      .sq_i            (sq_q),
      .sq_head_i       (sq_head_i),
      .barrier_i       (barrier_o),
      .std_valid_i     (std_valid_i),
      .std_sq_i        (std_sq_i),
      .sta_valid_i     (sta_valid_i),
      .sta_sq_i        (sta_sq_i),
      .walk_done_i     (walk_done_i),
      .walk_slot_free_i(walk_slot_free_i),
      .mshr_wake_i     (mshr_wake_i),
      .mshr_release_i  (mshr_release_i),
      .miss_grant_i    (miss_grant_i),
      .result_i        (result_i),
      .wake_o          (wake_now),
      .wake_error_o    (wake_error),
      .wake_page_fault_o(wake_page_fault),
      .kill_o          (kill_now),
      .ready_o         (ready),
      .urgent_o        (urgent),
      .result_woken_o  (result_woken),
      .result_error_o  (result_error),
      .retarget_o      (retarget)
  );

  assign kill_o = kill_now;

  // ===========================================================================
  // Replay select
  // ===========================================================================
  logic       [ LOAD_PIPES-1:0]                  select;
  logic       [ LOAD_PIPES-1:0][LQ_PTR_BITS-1:0] select_index;
  logic       [ LOAD_PIPES-1:0]                  claim;
  logic       [ LOAD_PIPES-1:0][   ROW_BITS-1:0] claim_row;
  logic       [ LOAD_PIPES-1:0]                  claim_split;
  logic       [ LQ_ENTRIES-1:0]                  selected;
  logic       [ LOAD_PIPES-1:0]                  hold;
  logic                                          head_claim;
  logic       [LQ_PTR_BITS-1:0]                  head_claim_index;
  lq_replay_t                                    head_replay;
  logic                                          head_read;

  tnl_lq_sched #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_sched (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .ready_i       (ready),
      .valid_i       (valid_q),
      .kill_i        (kill_now),
      .head_i        (lq_head_i.idx[LQ_PTR_BITS-1:0]),
      .urgent_i      (urgent),
      .hold_i        (hold),
      .claim_split_i (claim_split),
      .select_o      (select),
      .select_index_o(select_index),
      .claim_o       (claim),
      .claim_row_o   (claim_row)
  );

  always_comb begin
    selected = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (select[pipe]) begin
        selected[select_index[pipe]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Replay payload, registered in the claim cycle
  // ===========================================================================
  // A claim whose entry was killed still produces its replay slot, with valid
  // low, so the pipe never sees a stale replay.
  typedef struct packed {
    logic                 valid;
    logic                 kill;
    logic                 wrap;
    logic                 wait_part;
    logic                 exc;
    exc_cause_e           cause;
    rob_tag_t             rob;
    sq_tag_t              sq;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      vaddr;
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
    uop_type_e            uop_type;
  } replay_source_t;

  replay_source_t [LQ_ENTRIES-1:0] source;
  lq_replay_t     [LOAD_PIPES-1:0] replay_q, replay_d;
  logic           [LOAD_PIPES-1:0] claim_lost;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      source[i] = '{
          valid: valid_q[i],
          kill: kill_now[i],
          wrap: wrap_q[i],
          wait_part: wait_part_q[i],
          exc: exc_q[i],
          cause: cause_q[i],
          rob: rob_q[i],
          sq: sq_q[i],
          dest: dest_q[i],
          vaddr: vaddr_q[i],
          size: size_q[i],
          sign: sign_q[i],
          fp: fp_q[i],
          uop_type: uop_type_q[i]
      };
    end
  end

  // Each pipe reads its own rows only
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_replay
    replay_source_t [ROWS-1:0] own;
    replay_source_t            entry;
    logic           [XLEN-1:0] fault_addr;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (row * LOAD_PIPES + pipe < LQ_ENTRIES) begin : g_entry
        assign own[row] = source[row*LOAD_PIPES+pipe];
      end else begin : g_none
        assign own[row] = '0;
      end
    end

    assign entry      = own[claim_row[pipe]];
    assign fault_addr = entry.wait_part ? {entry.vaddr[XLEN-1:3] + 1'b1, 3'b000} : entry.vaddr;
    assign claim_lost[pipe] = !entry.valid || entry.kill;
    assign claim_split[pipe] = claim[pipe] && two_pass(entry.vaddr[2:0], entry.size);

    always_comb begin
      replay_d[pipe] = '0;
      replay_d[pipe].valid = claim[pipe] && !claim_lost[pipe];
      replay_d[pipe].lq = '{
          wrap: entry.wrap,
          idx: LQ_IDX_BITS'(32'(claim_row[pipe]) * LOAD_PIPES + pipe)
      };
      replay_d[pipe].sq = entry.sq;
      replay_d[pipe].rob = entry.rob;
      replay_d[pipe].dest = entry.dest;
      replay_d[pipe].vaddr = entry.vaddr;
      replay_d[pipe].size = entry.size;
      replay_d[pipe].sign = entry.sign;
      replay_d[pipe].fp = entry.fp;
      replay_d[pipe].uop_type = entry.uop_type;
      replay_d[pipe].exc = entry.exc;
      replay_d[pipe].cause = entry.cause;
      replay_d[pipe].tval = entry.exc ? fault_addr : '0;

      // A head result ranks above replays and takes pipe 0
      if (pipe == 0 && head_claim) begin
        replay_d[pipe] = head_replay;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      replay_q <= '0;
    end else begin
      replay_q <= replay_d;
    end
  end

  always_comb begin
    replay_claim_o    = claim;
    replay_claim_o[0] = claim[0] || head_claim;
  end

  assign replay_o = replay_q;

  // ===========================================================================
  // Entry update
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] retired;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      retired[i] = lq_between(LQ_PTR_BITS'(i), head_seen_q, lq_head_i);
    end
  end

  always_comb begin
    logic [LQ_PTR_BITS-1:0] index;
    logic [            3:0] succ;

    index         = '0;
    succ          = '0;
    valid_d       = valid_q & ~retired & ~kill_now;
    uop_type_d    = uop_type_q;
    state_d       = state_q;
    reason_d      = reason_q;
    wait_id_d     = wait_id_q;
    wait_part_d   = wait_part_q;
    exc_d         = exc_q;
    cause_d       = cause_q;
    fwd_valid_d   = fwd_valid_q;
    fwd_oldest_d  = fwd_oldest_q;
    read_memory_d = read_memory_q;
    wrap_d        = wrap_q;
    rob_d         = rob_q;
    sq_d          = sq_q;
    dest_d        = dest_q;
    vaddr_d       = vaddr_q;
    size_d        = size_q;
    sign_d        = sign_q;
    fp_d          = fp_q;
    io_d          = io_q;
    barrier_d     = barrier_q & valid_d;
    amo_op_d      = amo_op_q;
    aq_d          = aq_q;
    rl_d          = rl_q;
    fence_pred_d  = fence_pred_q;
    fence_succ_d  = fence_succ_q;

    // Woken waiters become ready until picked. Loads on a miss queue entry
    // move to its MSHR.
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (retarget[i]) begin
        wait_id_d[i] = 7'(miss_grant_i.id);
      end
      if (wake_now[i]) begin
        reason_d[i] = WAIT_RETRY;
      end
      // A refused fill or a faulting walk. AMO and SC fault as stores.
      if (wake_error[i]) begin
        exc_d[i] = 1'b1;
        if (uop_type_q[i] inside {UOP_AMO, UOP_SC}) begin
          cause_d[i] = wake_page_fault[i] ? EXC_STORE_PAGE : EXC_STORE_ACCESS;
        end else begin
          cause_d[i] = wake_page_fault[i] ? EXC_LOAD_PAGE : EXC_LOAD_ACCESS;
        end
      end
      if (selected[i]) begin
        state_d[i]       = ENTRY_PIPE;
        fwd_valid_d[i]   = 1'b0;
        read_memory_d[i] = 1'b0;
      end
    end

    // Head result sent to pipe 0
    if (head_claim) begin
      state_d[head_claim_index] = ENTRY_PIPE;
    end

    // Issue, S1
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (issue_upd_i[pipe].valid) begin
        index          = issue_upd_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        state_d[index] = ENTRY_PIPE;
        dest_d[index]  = issue_upd_i[pipe].dest;
        vaddr_d[index] = issue_upd_i[pipe].vaddr;
        size_d[index]  = issue_upd_i[pipe].size;
        sign_d[index]  = issue_upd_i[pipe].sign;
        fp_d[index]    = issue_upd_i[pipe].fp;
      end
    end

    // Outcome of a pass, WB
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (result_i[pipe].valid) begin
        index = result_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        if (result_i[pipe].fwd_valid) begin
          fwd_oldest_d[index] =
              sq_oldest(fwd_valid_q[index], fwd_oldest_q[index], result_i[pipe].fwd_oldest);
        end
        fwd_valid_d[index]   = fwd_valid_q[index] || result_i[pipe].fwd_valid;
        read_memory_d[index] = read_memory_q[index] || result_i[pipe].read_memory;
        if (result_i[pipe].exc) begin
          exc_d[index]   = 1'b1;
          cause_d[index] = result_i[pipe].cause;
        end
        if (result_i[pipe].completed) begin
          state_d[index]   = ENTRY_DONE;
          barrier_d[index] = 1'b0;
        end else if (result_i[pipe].wait_reason != WAIT_NONE) begin
          state_d[index]     = ENTRY_WAIT;
          reason_d[index]    = result_woken[pipe] ? WAIT_RETRY : result_i[pipe].wait_reason;
          wait_id_d[index]   = result_i[pipe].wait_id;
          wait_part_d[index] = result_i[pipe].part;
          io_d[index]        = result_i[pipe].wait_reason == WAIT_HEAD && result_i[pipe].io;
          if (result_error[pipe]) begin
            exc_d[index]   = 1'b1;
            cause_d[index] = EXC_LOAD_ACCESS;
          end
        end
      end
    end

    // Allocation
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (lq_alloc_i[slot].valid && !(flush_i.valid && !rob_older(
              lq_alloc_i[slot].uop.rob, flush_i.rob
          ))) begin
        index = lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0];
        valid_d[index] = 1'b1;
        uop_type_d[index] = lq_alloc_i[slot].uop.uop_type;
        state_d[index] = ENTRY_IDLE;
        reason_d[index] = WAIT_NONE;
        exc_d[index] = 1'b0;
        fwd_valid_d[index] = 1'b0;
        read_memory_d[index] = 1'b0;
        wrap_d[index] = lq_alloc_i[slot].lq.wrap;
        rob_d[index] = lq_alloc_i[slot].uop.rob;
        sq_d[index] = lq_alloc_i[slot].sq;
        io_d[index] = 1'b0;
        succ = fence_sets(lq_alloc_i[slot].uop.fence_tso, lq_alloc_i[slot].uop.fence_succ);
        barrier_d[index] =
            is_barrier(lq_alloc_i[slot].uop.uop_type, lq_alloc_i[slot].uop.aq, succ[3], succ[1]);
        amo_op_d[index] = lq_alloc_i[slot].uop.amo_op;
        aq_d[index] = lq_alloc_i[slot].uop.aq;
        rl_d[index] = lq_alloc_i[slot].uop.rl;
        fence_pred_d[index] =
            fence_sets(lq_alloc_i[slot].uop.fence_tso, lq_alloc_i[slot].uop.fence_pred);
        fence_succ_d[index] = succ;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q       <= '0;
      uop_type_q    <= {LQ_ENTRIES{UOP_LOAD}};
      state_q       <= {LQ_ENTRIES{ENTRY_IDLE}};
      reason_q      <= {LQ_ENTRIES{WAIT_NONE}};
      wait_id_q     <= '0;
      wait_part_q   <= '0;
      exc_q         <= '0;
      cause_q       <= {LQ_ENTRIES{EXC_LOAD_ACCESS}};
      fwd_valid_q   <= '0;
      fwd_oldest_q  <= '0;
      read_memory_q <= '0;
      io_q          <= '0;
      barrier_q     <= '0;
      head_seen_q   <= '0;
    end else begin
      valid_q       <= valid_d;
      uop_type_q    <= uop_type_d;
      state_q       <= state_d;
      reason_q      <= reason_d;
      wait_id_q     <= wait_id_d;
      wait_part_q   <= wait_part_d;
      exc_q         <= exc_d;
      cause_q       <= cause_d;
      fwd_valid_q   <= fwd_valid_d;
      fwd_oldest_q  <= fwd_oldest_d;
      read_memory_q <= read_memory_d;
      io_q          <= io_d;
      barrier_q     <= barrier_d;
      head_seen_q   <= lq_head_i;
    end
  end

  always_ff @(posedge clk_i) begin
    wrap_q  <= wrap_d;
    rob_q   <= rob_d;
    sq_q    <= sq_d;
    dest_q  <= dest_d;
    vaddr_q <= vaddr_d;
    size_q  <= size_d;
    sign_q  <= sign_d;
    fp_q    <= fp_d;
    amo_op_q <= amo_op_d;
    aq_q <= aq_d;
    rl_q <= rl_d;
    fence_pred_q <= fence_pred_d;
    fence_succ_q <= fence_succ_d;
  end

  // ===========================================================================
  // Entries, to the address searches
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] in_pipe;
  logic [LQ_ENTRIES-1:0] done;
  logic [LQ_ENTRIES-1:0] allocated;
  logic [LQ_ENTRIES-1:0] allocate;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      in_pipe[i] = state_q[i] == ENTRY_PIPE;
      done[i]    = state_q[i] == ENTRY_DONE;
    end
  end

  // Slots that a flush kills are allocated for the prediction but written nowhere
  always_comb begin
    allocated = '0;
    allocate  = '0;
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (lq_alloc_i[slot].valid) begin
        allocated[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
        if (!(flush_i.valid && !rob_older(lq_alloc_i[slot].uop.rob, flush_i.rob))) begin
          allocate[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
        end
      end
    end
  end

  assign valid_o       = valid_q;
  assign wrap_o        = wrap_q;
  assign rob_o         = rob_q;
  assign in_pipe_o     = in_pipe;
  assign done_o        = done;
  assign fwd_valid_o   = fwd_valid_q;
  assign fwd_oldest_o  = fwd_oldest_q;
  assign read_memory_o = read_memory_q;
  assign exc_o         = exc_q;
  assign selected_o    = selected;
  assign allocate_o    = allocate;

  // ===========================================================================
  // Ops at the ROB head and barriers
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] at_head;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      at_head[i] = (uop_type_q[i] == UOP_FENCE && state_q[i] == ENTRY_IDLE)
                || (state_q[i] == ENTRY_WAIT && reason_q[i] == WAIT_HEAD);
    end
  end

  tnl_lq_head #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_head (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .commit_ptr_i       (commit_ptr_i),
      .head_i             (lq_head_i.idx[LQ_PTR_BITS-1:0]),
      .valid_i            (valid_q),
      .kill_i             (kill_now),
      .at_head_i          (at_head),
      .barrier_i          (barrier_q),
      .wrap_i             (wrap_q),
      .rob_i              (rob_q),
      .uop_type_i         (uop_type_q),
      .amo_op_i           (amo_op_q),
      .aq_i               (aq_q),
      .rl_i               (rl_q),
      .fence_pred_i       (fence_pred_q),
      .fence_succ_i       (fence_succ_q),
      .io_i               (io_q),
      .vaddr_i            (vaddr_q),
      .size_i             (size_q),
      .sign_i             (sign_q),
      .fp_i               (fp_q),
      .dest_i             (dest_q),
      .sq_i               (sq_q),
      .head_part_i        (head_part_i),
      .head_op_o          (head_op_o),
      .barrier_o          (barrier_o),
      .head_result_i      (head_result_i),
      .head_result_ready_o(head_result_ready_o),
      .io_result_i        (io_result_i),
      .io_result_ready_o  (io_result_ready_o),
      .sched_claim_i      (claim[0]),
      .sched_split_i      (claim_split[0]),
      .hold_o             (hold),
      .claim_o            (head_claim),
      .claim_index_o      (head_claim_index),
      .claim_replay_o     (head_replay),
      .claim_read_o       (head_read)
  );

  assign head_read_o       = head_read;
  assign head_read_index_o = head_claim_index;

  // ===========================================================================
  // Store-set prediction
  // ===========================================================================
  tnl_lq_pred #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .SQ_ENTRIES(SQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_pred (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .valid_i   (valid_q),
      .kill_i    (kill_now),
      .alloc_i   (allocated),
      .wrap_i    (wrap_q),
      .sq_i      (sq_q),
      .sq_head_i (sq_head_i),
      .mdp_pred_i(mdp_pred_i),
      .sta_done_i(sta_done_i),
      .pred_lq_i (pred_lq_i),
      .pred_o    (pred_o)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  logic [LQ_ENTRIES-1:0] in_window;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      in_window[i] = lq_between(LQ_PTR_BITS'(i), head_seen_q, lq_tail_i);
    end
  end

  `TNL_ASSERT(a_freed_once, (retired & ~valid_q) == '0)
  `TNL_ASSERT(a_retire_done, (retired & ~done) == '0)
  // the head moves one cycle before its entries are cleared
  `TNL_ASSERT(a_valid_in_window, (valid_q & ~in_window) == '0)
  `TNL_ASSERT(a_head_op_at_head, head_op_o.valid |-> head_op_o.lq == lq_head_i)

  for (genvar slot = 0; slot < DISPATCH_WIDTH; slot++) begin : g_alloc_checks
    `TNL_ASSERT(a_alloc_free_entry,
                lq_alloc_i[slot].valid |-> !valid_q[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]])
  end

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe_checks
    `TNL_ASSERT(a_claim_then_replay,
                claim[pipe] |=> (replay_o[pipe].valid || $past(claim_lost[pipe])))
    `TNL_ASSERT(a_replay_after_claim, replay_o[pipe].valid |-> $past(replay_claim_o[pipe]))
    `TNL_ASSERT(a_replay_valid_entry,
                replay_o[pipe].valid |-> valid_q[replay_o[pipe].lq.idx[LQ_PTR_BITS-1:0]])
    `TNL_ASSERT(a_select_waiting_entry,
                select[pipe] |-> (state_q[select_index[pipe]] == ENTRY_WAIT
                                  && uop_type_q[select_index[pipe]] != UOP_FENCE))
    logic         [LQ_PTR_BITS-1:0] result_index;
    entry_state_e                   result_state;

    assign result_index = result_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
    assign result_state = state_q[result_index];

    `TNL_ASSERT(a_result_in_pipe,
                result_i[pipe].valid |-> (result_state == ENTRY_PIPE
                                          || (result_state == ENTRY_WAIT && result_i[pipe].part)))
    `TNL_ASSERT(a_result_exc_completes,
                (result_i[pipe].valid && result_i[pipe].exc) |-> result_i[pipe].completed)
    `TNL_ASSERT(a_last_pass_settles,
                (result_i[pipe].valid && result_i[pipe].part && result_state == ENTRY_PIPE)
                |-> (result_i[pipe].completed || result_i[pipe].wait_reason != WAIT_NONE))
    `TNL_ASSERT(a_open_pass_is_split,
                (result_i[pipe].valid && !result_i[pipe].part && !result_i[pipe].completed
                 && result_i[pipe].wait_reason == WAIT_NONE)
                |-> two_pass(
                    vaddr_q[result_index][2:0], size_q[result_index]
                ))
    for (genvar other = 0; other < LOAD_PIPES; other++) begin : g_pair
      if (other != pipe) begin : g_distinct
        `TNL_ASSERT(a_replay_one_pipe,
                    (replay_o[pipe].valid && replay_o[other].valid)
                    |-> (replay_o[pipe].lq.idx != replay_o[other].lq.idx))
      end
    end
  end
`endif

endmodule
