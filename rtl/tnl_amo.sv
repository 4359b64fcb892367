// =============================================================================
// tnl_amo.sv : AMO, LR, SC and FENCE at the ROB head
// =============================================================================

`include "tnl_assert.svh"

module tnl_amo
  import tnl_pkg::*;
#(
    parameter int unsigned LRSC_WINDOW = DEF_LRSC_WINDOW
) (
    input logic clk_i,
    input logic rst_ni,

    // ROB control
    input  rob_tag_t commit_ptr_i,
    input  logic     kill_i,
    input  flush_t   flush_i,
    output logic     nonint_o,

    // Head op and its result
    input  head_op_t     head_op_i,
    output head_result_t head_result_o,
    input  logic         head_result_ready_i,

    // Drain
    input  logic drained_i,
    output logic drain_wait_o,

    // Store queue
    output amo_sta_req_t amo_sta_req_o,
    input  logic         amo_sta_ready_i,
    input  sq_head_t     sq_head_i,

    // Store buffer
    output sb_atomic_req_t   atomic_req_o,
    input  logic             atomic_req_ready_i,
    input  sb_atomic_rsp_t   atomic_rsp_i,
    output sb_atomic_write_t atomic_write_o,

    // Data cache
    output dc_lock_t    amo_lock_o,
    input  lock_wait_t  lock_wait_i,
    input  line_event_t line_event_i
);

  localparam int unsigned TIMER_BITS = 8;

  // ===========================================================================
  // Registers
  // ===========================================================================
  head_state_e                           state_q;
  head_op_t                              op_q;
  logic                                  killed_q;
  logic                                  nonint_q;
  logic             [          XLEN-1:0] operand_q;
  logic             [          XLEN-1:0] memory_q;
  logic             [          XLEN-1:0] new_word_q;
  head_result_t                          result_q;
  amo_sta_req_t                          sta_req_q;
  sb_atomic_req_t                        atomic_req_q;
  sb_atomic_write_t                      atomic_write_q;

  // Reservation and line hold
  logic                                  hold_q;
  logic                                  held_busy_q;
  dc_lock_t                              lock_q;
  logic             [LINE_ADDR_BITS-1:0] hold_line_q;
  logic             [    TIMER_BITS-1:0] timer_q;
  logic             [WORD_ADDR_BITS-1:0] resv_word_q;
  mem_size_e                             resv_size_q;
  logic                                  waited_q;
  logic                                  block_q;
  logic             [LINE_ADDR_BITS-1:0] block_line_q;

  // ===========================================================================
  // Decode
  // ===========================================================================
  logic                                  head_new;
  logic                                  op_killed;
  logic                                  new_killed;
  logic                                  fence_drains;
  logic             [LINE_ADDR_BITS-1:0] op_line;
  logic                                  is_word;
  logic                                  upper;
  logic                                  committed;
  logic                                  addr_ready;
  logic                                  resv_match;
  logic                                  lr_same_line;
  logic                                  lr_other_line;
  logic                                  lr_blocked;

  assign new_killed = kill_i || (flush_i.valid && !rob_older(head_op_i.rob, flush_i.rob));
  assign op_killed = kill_i || (flush_i.valid && !rob_older(op_q.rob, flush_i.rob));

  assign head_new = (state_q == HEAD_IDLE) && head_op_i.valid && !head_op_i.io && !new_killed
                 && (head_op_i.uop_type inside {UOP_AMO, UOP_LR, UOP_SC, UOP_FENCE});

  // Fence sets are {I, O, R, W}
  assign fence_drains = op_q.fence_pred[0] || op_q.fence_pred[2];

  assign op_line = op_q.word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign is_word = (op_q.size == SIZE_4);
  assign upper = is_word && op_q.mask[4];
  assign committed = rob_older(op_q.rob, commit_ptr_i);

  assign addr_ready = sq_head_i.valid && (sq_head_i.sq == op_q.sq) && sq_head_i.addr_done
                   && (sq_head_i.exc || sq_head_i.data_valid);

  // The reservation granule is the 8-byte word, and the size must match
  assign resv_match = hold_q && (resv_word_q == op_q.word) && (resv_size_q == op_q.size);

  assign lr_same_line = hold_q && (hold_line_q == op_line);
  assign lr_other_line = hold_q && (hold_line_q != op_line);
  assign lr_blocked = block_q && (block_line_q == op_line);

  // ===========================================================================
  // Arithmetic
  // ===========================================================================
  logic [XLEN-1:0] alu_old;
  logic [XLEN-1:0] alu_new;
  logic [XLEN-1:0] read_old;

  tnl_amo_alu u_alu (
      .op_i       (op_q.amo_op),
      .word_i     (is_word),
      .upper_i    (upper),
      .memory_i   (memory_q),
      .operand_i  (operand_q),
      .old_value_o(alu_old),
      .new_word_o (alu_new)
  );

  // LR value straight from the read
  logic [31:0] read_half;

  assign read_half = upper ? atomic_rsp_i.data[63:32] : atomic_rsp_i.data[31:0];
  assign read_old  = is_word ? {{32{read_half[31]}}, read_half} : atomic_rsp_i.data;

  // Both event kinds mean the line has been served. aq is held by the LQ
  // barrier, rl is met by the drain, and sign and fp do not apply.
  logic unused_inputs;
  assign unused_inputs = ^{line_event_i.kind, op_q.valid, op_q.io, op_q.aq, op_q.rl, op_q.sign,
                           op_q.fp, op_q.fence_succ, op_q.fence_pred[3], op_q.fence_pred[1]};

  // ===========================================================================
  // Op sequence
  // ===========================================================================
  head_state_e state_d;
  logic        hold_release;
  logic        hold_start;
  logic        sc_take;
  logic        held_send;
  logic        held_done;

  always_comb begin
    state_d      = state_q;
    hold_release = 1'b0;
    hold_start   = 1'b0;
    sc_take      = 1'b0;
    held_send    = 1'b0;
    held_done    = 1'b0;

    unique case (state_q)
      HEAD_IDLE: begin
        if (head_new) begin
          state_d = HEAD_DRAIN;
        end
      end

      HEAD_DRAIN: begin
        if (op_killed) begin
          state_d = HEAD_IDLE;
        end else if (op_q.uop_type == UOP_FENCE) begin
          if (drained_i || !fence_drains) begin
            state_d = HEAD_RESULT;
          end
        end else if (drained_i) begin
          if (op_q.uop_type != UOP_LR) begin
            state_d = HEAD_ADDRESS;
          end else if (lr_other_line) begin
            hold_release = 1'b1;
          end else if (!lr_blocked) begin
            state_d   = HEAD_SEND;
            held_send = lr_same_line;
          end
        end
      end

      HEAD_ADDRESS: begin
        if (op_killed) begin
          state_d = HEAD_IDLE;
        end else if (amo_sta_ready_i) begin
          state_d = HEAD_ADDR_WAIT;
        end
      end

      HEAD_ADDR_WAIT: begin
        if (op_killed) begin
          state_d = HEAD_IDLE;
        end else if (addr_ready) begin
          if (sq_head_i.exc) begin
            state_d = HEAD_RESULT;
          end else if (op_q.uop_type == UOP_AMO) begin
            state_d = HEAD_SEND;
          end else begin
            // Every SC ends the reservation, passed or not
            hold_release = hold_q;
            if (resv_match) begin
              sc_take = 1'b1;
              state_d = HEAD_ARM;
            end else begin
              state_d = HEAD_RESULT;
            end
          end
        end
      end

      // The flag is visible for a cycle before any write leaves, so a kill
      // that the core decided before it saw the flag still cancels the op.
      // An AMO arms only once its old word is back under the store-buffer
      // lock, because the core takes the rise of the flag as the point at
      // which the AMO is performed.
      HEAD_ARM: begin
        if (op_q.uop_type == UOP_AMO) begin
          state_d = HEAD_WRITE;
        end else if (op_killed) begin
          state_d = HEAD_IDLE;
        end else begin
          state_d = HEAD_SEND;
        end
      end

      HEAD_SEND: begin
        if (atomic_req_ready_i) begin
          state_d = (op_q.uop_type == UOP_SC) ? HEAD_WRITE_WAIT : HEAD_READ_WAIT;
        end
      end

      HEAD_READ_WAIT: begin
        if (atomic_rsp_i.valid) begin
          if (atomic_rsp_i.error) begin
            held_done = atomic_req_q.held;
            state_d   = HEAD_RESULT;
          end else if (op_q.uop_type == UOP_LR) begin
            held_done  = atomic_req_q.held;
            hold_start = !killed_q && !op_killed;
            state_d    = HEAD_RESULT;
          end else if (killed_q || op_killed) begin
            state_d = HEAD_WRITE;
          end else begin
            state_d = HEAD_ARM;
          end
        end
      end

      HEAD_WRITE: state_d = HEAD_WRITE_WAIT;

      HEAD_WRITE_WAIT: begin
        if (atomic_rsp_i.valid && atomic_rsp_i.done) begin
          held_done = atomic_req_q.held;
          state_d   = HEAD_RESULT;
        end
      end

      HEAD_RESULT: begin
        if (killed_q || op_killed) begin
          state_d = HEAD_IDLE;
        end else if (head_result_ready_i) begin
          state_d = HEAD_COMMIT;
        end
      end

      HEAD_COMMIT: begin
        if (committed || op_killed) begin
          state_d = HEAD_IDLE;
        end
      end

      default: state_d = HEAD_IDLE;
    endcase
  end

  // ===========================================================================
  // Op registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= HEAD_IDLE;
      op_q           <= '0;
      killed_q       <= 1'b0;
      nonint_q       <= 1'b0;
      operand_q      <= '0;
      memory_q       <= '0;
      new_word_q     <= '0;
      result_q       <= '0;
      sta_req_q      <= '0;
      atomic_req_q   <= '0;
      atomic_write_q <= '0;
    end else begin
      state_q              <= state_d;
      atomic_write_q.valid <= 1'b0;

      if (head_new) begin
        op_q     <= head_op_i;
        killed_q <= 1'b0;
        result_q <= '0;
      end

      // A kill after the request has left lets the memory side finish and
      // drops only the result
      if ((state_q inside {HEAD_SEND, HEAD_READ_WAIT, HEAD_ARM, HEAD_WRITE, HEAD_WRITE_WAIT})
          && op_killed) begin
        killed_q <= 1'b1;
      end

      // Non-interruptible from the AMO's read under lock or the SC's passed check
      if ((state_d == HEAD_ARM) && (state_q != HEAD_ARM)) begin
        nonint_q <= 1'b1;
      end else if ((state_d == HEAD_IDLE) || ((state_q == HEAD_ARM) && op_killed)) begin
        nonint_q <= 1'b0;
      end

      // Address pass
      if ((state_q == HEAD_DRAIN) && (state_d == HEAD_ADDRESS)) begin
        sta_req_q.valid <= 1'b1;
        sta_req_q.sq    <= op_q.sq;
        sta_req_q.rob   <= op_q.rob;
        sta_req_q.vaddr <= op_q.vaddr;
        sta_req_q.size  <= op_q.size;
      end else if ((state_q == HEAD_ADDRESS) && (amo_sta_ready_i || op_killed)) begin
        sta_req_q.valid <= 1'b0;
      end

      if ((state_q == HEAD_ADDR_WAIT) && addr_ready) begin
        operand_q <= sq_head_i.data;
      end

      // Request to the store buffer
      if (state_d == HEAD_SEND && state_q != HEAD_SEND) begin
        atomic_req_q.valid <= 1'b1;
        atomic_req_q.word  <= op_q.word;
        atomic_req_q.mask  <= op_q.mask;
        atomic_req_q.held  <= held_send || (op_q.uop_type == UOP_SC);
        atomic_req_q.way   <= lock_q.way;
        unique case (op_q.uop_type)
          UOP_LR:  atomic_req_q.kind <= ATOMIC_READ;
          UOP_SC:  atomic_req_q.kind <= ATOMIC_WRITE;
          default: atomic_req_q.kind <= ATOMIC_RMW;
        endcase
        atomic_req_q.data <= is_word ? {operand_q[31:0], operand_q[31:0]} : operand_q;
      end else if ((state_q == HEAD_SEND) && atomic_req_ready_i) begin
        atomic_req_q.valid <= 1'b0;
      end

      if ((state_q == HEAD_READ_WAIT) && atomic_rsp_i.valid) begin
        memory_q   <= atomic_rsp_i.data;
        new_word_q <= atomic_rsp_i.data;
      end

      // The store buffer cannot drop an RMW entry it has taken, so a killed
      // AMO writes its old word back. The line turns M but no byte changes.
      if ((state_q == HEAD_ARM) && (op_q.uop_type == UOP_AMO) && !killed_q && !op_killed) begin
        new_word_q <= alu_new;
      end

      if (state_q == HEAD_WRITE) begin
        atomic_write_q.valid <= 1'b1;
        atomic_write_q.data  <= new_word_q;
      end

      // Result
      if (state_d == HEAD_RESULT && state_q != HEAD_RESULT) begin
        result_q.valid <= !killed_q && !op_killed;
        result_q.lq    <= op_q.lq;
        result_q.rob   <= op_q.rob;
        result_q.dest  <= op_q.dest;
        result_q.tval  <= op_q.vaddr;
        result_q.wb    <= (op_q.uop_type != UOP_FENCE);
        result_q.exc   <= 1'b0;
        result_q.cause <= (op_q.uop_type == UOP_LR) ? EXC_LOAD_ACCESS : EXC_STORE_ACCESS;
        unique case (state_q)
          HEAD_ADDR_WAIT: begin
            if (sq_head_i.exc) begin
              result_q.wb    <= 1'b0;
              result_q.exc   <= 1'b1;
              result_q.cause <= sq_head_i.cause;
              result_q.tval  <= sq_head_i.tval;
            end else begin
              result_q.data <= XLEN'(1);
            end
          end
          HEAD_READ_WAIT: begin
            if (atomic_rsp_i.error) begin
              result_q.wb  <= 1'b0;
              result_q.exc <= 1'b1;
            end else begin
              result_q.data <= read_old;
            end
          end
          HEAD_WRITE_WAIT: begin
            result_q.data <= (op_q.uop_type == UOP_SC) ? '0 : alu_old;
          end
          default: result_q.data <= '0;
        endcase
      end else if ((state_q == HEAD_RESULT) && (head_result_ready_i || killed_q || op_killed)) begin
        result_q.valid <= 1'b0;
      end
    end
  end

  assign head_result_o = result_q;
  assign amo_sta_req_o = sta_req_q;
  assign atomic_req_o = atomic_req_q;
  assign atomic_write_o = atomic_write_q;
  assign nonint_o = nonint_q;
  assign drain_wait_o   = (state_q == HEAD_DRAIN) && !drained_i
                       && ((op_q.uop_type != UOP_FENCE) || fence_drains);

  // ===========================================================================
  // Reservation and line hold
  // ===========================================================================
  // The reservation is valid exactly while the hold runs. An SC that passed,
  // and an LR reading a line already held, keep the lock (held_busy_q) until
  // the store buffer is done with the line, even past the window, because
  // their access relies on the line staying owned.
  logic hold_end;
  logic held_abort;
  logic lock_d;
  logic watch;
  logic [LINE_ADDR_BITS-1:0] watch_line;
  logic waited_now;

  assign hold_end = hold_q && (hold_release || kill_i || (timer_q == '0));
  assign held_abort = (state_q == HEAD_ARM) && (op_q.uop_type == UOP_SC) && op_killed;

  assign watch      = lock_q.valid
                   || ((op_q.uop_type == UOP_LR) && (state_q inside {HEAD_SEND, HEAD_READ_WAIT}));
  assign watch_line = lock_q.valid ? hold_line_q : op_line;
  assign waited_now = waited_q || (watch && lock_wait_i.valid && (lock_wait_i.line == watch_line));

  always_comb begin
    lock_d = hold_q && !hold_end;
    if (hold_start && !atomic_req_q.held) begin
      lock_d = 1'b1;
    end
    if (sc_take || held_busy_q || held_send) begin
      lock_d = lock_d || !(held_done || held_abort);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q       <= 1'b0;
      held_busy_q  <= 1'b0;
      lock_q       <= '0;
      hold_line_q  <= '0;
      timer_q      <= '0;
      resv_word_q  <= '0;
      resv_size_q  <= SIZE_1;
      waited_q     <= 1'b0;
      block_q      <= 1'b0;
      block_line_q <= '0;
    end else begin
      lock_q.valid <= lock_d;

      if (hold_q) begin
        timer_q <= timer_q - 1'b1;
      end
      if (hold_end) begin
        hold_q <= 1'b0;
      end

      // An LR on a line already held keeps the running window
      if (hold_start) begin
        resv_word_q <= op_q.word;
        resv_size_q <= op_q.size;
        if (!atomic_req_q.held) begin
          hold_q      <= 1'b1;
          lock_q.set  <= atomic_rsp_i.set;
          lock_q.way  <= atomic_rsp_i.way;
          hold_line_q <= op_line;
          timer_q     <= TIMER_BITS'(LRSC_WINDOW - 1);
        end
      end

      if (held_send || sc_take) begin
        held_busy_q <= 1'b1;
      end else if (held_done || held_abort) begin
        held_busy_q <= 1'b0;
      end

      // A new block wins over the clear of the old one in the same cycle
      if (line_event_i.valid && (line_event_i.line == block_line_q)) begin
        block_q <= 1'b0;
      end

      // A snoop that waited on the line is served before any LR locks it again
      if (lock_q.valid && !lock_d) begin
        waited_q <= 1'b0;
        if (waited_now && !(line_event_i.valid && (line_event_i.line == hold_line_q))) begin
          block_q      <= 1'b1;
          block_line_q <= hold_line_q;
        end
      end else if (watch) begin
        waited_q <= waited_now;
      end else begin
        waited_q <= 1'b0;
      end
    end
  end

  assign amo_lock_o = lock_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(
      a_result_hold,
      (result_q.valid && !head_result_ready_i && !op_killed && !killed_q) |=> (result_q.valid && $stable
      (result_q)))
  `TNL_ASSERT(a_sta_req_hold,
              (sta_req_q.valid && !amo_sta_ready_i && !op_killed) |=> (sta_req_q.valid && $stable
              (sta_req_q)))
  `TNL_ASSERT_HANDSHAKE(a_atomic_req_hold, atomic_req_q.valid, atomic_req_ready_i, atomic_req_q)
  `TNL_ASSERT(a_send_drained, (atomic_req_q.valid && atomic_req_ready_i) |-> !drain_wait_o)
  `TNL_ASSERT(a_no_kill_after_arm,
              (nonint_q && !(state_q inside {HEAD_ARM, HEAD_IDLE})) |-> !kill_i)
  `TNL_ASSERT(a_rsp_expected,
              atomic_rsp_i.valid |-> (state_q inside {HEAD_READ_WAIT, HEAD_WRITE_WAIT}))
  `TNL_ASSERT(a_sc_held_lock, (state_q == HEAD_SEND && op_q.uop_type == UOP_SC) |-> lock_q.valid)
  `TNL_ASSERT(a_held_read_lock, (atomic_req_q.valid && atomic_req_q.held) |-> lock_q.valid)
  `TNL_ASSERT(
      a_lr_not_blocked,
      (atomic_req_q.valid && atomic_req_q.kind == ATOMIC_READ && !atomic_req_q.held) |-> !(block_q && block_line_q == atomic_req_q.word[WORD_ADDR_BITS-1:WORD_OFF_BITS]))
  `TNL_ASSERT(a_window, hold_q |-> (32'(timer_q) < LRSC_WINDOW))

  // Lock bound: the window, then only the held op still in the store buffer
  `TNL_ASSERT(a_lock_owner, lock_q.valid |-> (hold_q || held_busy_q))
  `TNL_ASSERT(a_held_in_flight,
              held_busy_q |-> (state_q inside {HEAD_ARM, HEAD_SEND, HEAD_READ_WAIT, HEAD_WRITE_WAIT}))

  if (LRSC_WINDOW < 2 || LRSC_WINDOW > 255) begin : g_bad_window
    $error("LRSC_WINDOW must be from 2 to 255");
  end

endmodule
