// =============================================================================
// fv_lrsc.sv : LR/SC reservation and progress proof on tnl_amo
// =============================================================================

module fv_lrsc
  import tnl_pkg::*;
#(
    parameter int unsigned LRSC_WINDOW = 32,
    parameter int unsigned SC_BOUND    = 11,
    parameter int unsigned LOCK_BOUND  = LRSC_WINDOW + 4
) (
    input logic           clk_i,
    input logic           commit_step_i,
    input logic           kill_i,
    input flush_t         flush_i,
    input head_op_t       head_op_i,
    input logic           head_result_ready_i,
    input logic           drained_i,
    input logic           amo_sta_ready_i,
    input sq_head_t       sq_head_i,
    input logic           atomic_req_ready_i,
    input sb_atomic_rsp_t atomic_rsp_i,
    input lock_wait_t     lock_wait_i,
    input line_event_t    line_event_i
);

  function automatic logic names(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  // ===========================================================================
  // Reset
  // ===========================================================================
  logic rst_ni;
  logic started_q = 1'b0;

  always_ff @(posedge clk_i) started_q <= 1'b1;
  assign rst_ni = started_q;

  // ===========================================================================
  // Unit
  // ===========================================================================
  rob_tag_t         commit_ptr;
  logic             nonint_o;
  head_result_t     head_result_o;
  logic             drain_wait_o;
  amo_sta_req_t     amo_sta_req_o;
  sb_atomic_req_t   atomic_req_o;
  sb_atomic_write_t atomic_write_o;
  dc_lock_t         amo_lock_o;

  tnl_amo #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) u_amo (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .commit_ptr_i       (commit_ptr),
      .kill_i             (kill_i),
      .flush_i            (flush_i),
      .nonint_o           (nonint_o),
      .head_op_i          (head_op_i),
      .head_result_o      (head_result_o),
      .head_result_ready_i(head_result_ready_i),
      .drained_i          (drained_i),
      .drain_wait_o       (drain_wait_o),
      .amo_sta_req_o      (amo_sta_req_o),
      .amo_sta_ready_i    (amo_sta_ready_i),
      .sq_head_i          (sq_head_i),
      .atomic_req_o       (atomic_req_o),
      .atomic_req_ready_i (atomic_req_ready_i),
      .atomic_rsp_i       (atomic_rsp_i),
      .atomic_write_o     (atomic_write_o),
      .amo_lock_o         (amo_lock_o),
      .lock_wait_i        (lock_wait_i),
      .line_event_i       (line_event_i)
  );

  // ===========================================================================
  // Model
  // ===========================================================================
  logic                           check;
  logic                           expect_pass;
  logic                           expect_fail;
  logic                           lr_blocked;
  logic                           lr_under_hold;
  logic      [               8:0] lock_cycles;
  logic      [               7:0] sc_wait;
  logic                           sc_pending;
  logic                           resv_valid;
  logic      [               8:0] resv_left;
  logic      [WORD_ADDR_BITS-1:0] resv_word;
  mem_size_e                      resv_size;
  logic      [LINE_ADDR_BITS-1:0] hold_line;

  fv_lrsc_model #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) u_model (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .kill_i             (kill_i),
      .flush_i            (flush_i),
      .head_op_i          (head_op_i),
      .drained_i          (drained_i),
      .head_result_o      (head_result_o),
      .head_result_ready_i(head_result_ready_i),
      .amo_sta_req_o      (amo_sta_req_o),
      .amo_sta_ready_i    (amo_sta_ready_i),
      .sq_head_i          (sq_head_i),
      .atomic_req_o       (atomic_req_o),
      .atomic_req_ready_i (atomic_req_ready_i),
      .atomic_rsp_i       (atomic_rsp_i),
      .amo_lock_o         (amo_lock_o),
      .lock_wait_i        (lock_wait_i),
      .line_event_i       (line_event_i),
      .check_o            (check),
      .expect_pass_o      (expect_pass),
      .expect_fail_o      (expect_fail),
      .lr_blocked_o       (lr_blocked),
      .lr_under_hold_o    (lr_under_hold),
      .lock_cycles_o      (lock_cycles),
      .sc_wait_o          (sc_wait),
      .sc_pending_o       (sc_pending),
      .resv_valid_o       (resv_valid),
      .resv_left_o        (resv_left),
      .resv_word_o        (resv_word),
      .resv_size_o        (resv_size),
      .hold_line_o        (hold_line)
  );

  // ===========================================================================
  // Core side: commit pointer, head op and the non-interruptible window
  // ===========================================================================
  // A result taken at the head completes through pipe 0 five cycles later, and
  // only then can the ROB commit the op and move on.
  logic           result_taken;
  logic           taken_q;
  rob_tag_t       taken_rob_q;
  logic     [2:0] since_taken_q;
  logic           commit_step;
  logic           nonint_seen_q;
  rob_tag_t       nonint_rob_q;

  assign result_taken = head_result_o.valid && head_result_ready_i;
  assign commit_step  = commit_step_i && !head_op_i.valid && !head_result_o.valid
                     && !(taken_q && since_taken_q < 3'd5);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_ptr    <= '0;
      taken_q       <= 1'b0;
      taken_rob_q   <= '0;
      since_taken_q <= 3'd7;
      nonint_seen_q <= 1'b0;
      nonint_rob_q  <= '0;
    end else begin
      if (commit_step && commit_ptr.idx == 9'd255) begin
        commit_ptr <= '{wrap: !commit_ptr.wrap, idx: '0};
      end else if (commit_step) begin
        commit_ptr.idx <= commit_ptr.idx + 9'd1;
      end
      if (result_taken) begin
        taken_q       <= 1'b1;
        taken_rob_q   <= head_result_o.rob;
        since_taken_q <= '0;
      end else begin
        if (kill_i || commit_step) begin
          taken_q <= 1'b0;
        end
        if (since_taken_q != 3'd7) begin
          since_taken_q <= since_taken_q + 3'd1;
        end
      end
      nonint_seen_q <= nonint_o;
      if (nonint_o && !nonint_seen_q) begin
        nonint_rob_q <= head_op_i.rob;
      end
    end
  end

  // The LQ shows an op once it is the oldest uncommitted one, until its result
  // is taken, and never again after that.
  logic     shown_q;
  head_op_t shown_op_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shown_q    <= 1'b0;
      shown_op_q <= '0;
    end else begin
      shown_q    <= head_op_i.valid && !result_taken && !kill_i && !names(flush_i, head_op_i.rob);
      shown_op_q <= head_op_i;
    end
  end

  // Lines and words are only compared for equality, so two lines of two words
  // each stand for any address pattern.
  always_comb begin
    assume (head_op_i.word[WORD_ADDR_BITS-1:4] == '0 && head_op_i.word[2:1] == '0);
    assume (lock_wait_i.line[LINE_ADDR_BITS-1:1] == '0);
    assume (line_event_i.line[LINE_ADDR_BITS-1:1] == '0);
  end

  always_comb begin
    if (rst_ni) begin
      if (head_op_i.valid) assume (head_op_i.rob == commit_ptr);
      if (shown_q) assume (head_op_i == shown_op_q);
      if (taken_q) assume (!(head_op_i.valid && head_op_i.rob == taken_rob_q));
      if (nonint_o && nonint_seen_q) assume (!kill_i && !names(flush_i, nonint_rob_q));
    end
  end

  // ===========================================================================
  // Store buffer side
  // ===========================================================================
  typedef enum logic [1:0] {
    SB_IDLE  = 2'd0,
    SB_READ  = 2'd1,
    SB_DATA  = 2'd2,
    SB_WRITE = 2'd3
  } sb_phase_e;

  sb_phase_e          sb_phase_q;
  atomic_kind_e       sb_kind_q;
  logic               sb_held_q;
  logic         [2:0] sb_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sb_phase_q <= SB_IDLE;
      sb_kind_q  <= ATOMIC_RMW;
      sb_held_q  <= 1'b0;
      sb_wait_q  <= '0;
    end else begin
      sb_wait_q <= (sb_phase_q == SB_IDLE) ? '0 : sb_wait_q + 3'd1;
      unique case (sb_phase_q)
        SB_IDLE: begin
          if (atomic_req_o.valid && atomic_req_ready_i) begin
            sb_kind_q  <= atomic_req_o.kind;
            sb_held_q  <= atomic_req_o.held;
            sb_phase_q <= (atomic_req_o.kind == ATOMIC_WRITE) ? SB_WRITE : SB_READ;
            sb_wait_q  <= '0;
          end
        end
        SB_READ: begin
          if (atomic_rsp_i.valid) begin
            sb_phase_q <= (sb_kind_q == ATOMIC_RMW && !atomic_rsp_i.error) ? SB_DATA : SB_IDLE;
          end
        end
        SB_DATA: begin
          if (atomic_write_o.valid) begin
            sb_phase_q <= SB_WRITE;
            sb_wait_q  <= '0;
          end
        end
        default: begin
          if (atomic_rsp_i.valid) begin
            sb_phase_q <= SB_IDLE;
          end
        end
      endcase
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (sb_phase_q != SB_IDLE) assume (!atomic_req_ready_i);

      // A held line needs no ownership request, so it cannot be refused
      if (sb_held_q) assume (!atomic_rsp_i.error);
      if (!(sb_phase_q inside {SB_READ, SB_WRITE})) assume (!atomic_rsp_i.valid);
      if (sb_phase_q == SB_WRITE)
        assume (!atomic_rsp_i.valid || (atomic_rsp_i.done && !atomic_rsp_i.error));
      if (sb_phase_q == SB_READ && sb_kind_q == ATOMIC_RMW && !atomic_rsp_i.error) begin
        assume (!atomic_rsp_i.done);
      end
      if (sb_phase_q == SB_READ && (sb_kind_q == ATOMIC_READ || atomic_rsp_i.error)) begin
        assume (atomic_rsp_i.done);
      end
    end
  end

`ifdef FV_PROGRESS
  // ===========================================================================
  // Progress: no kill or flush, and every neighbour answers within its bound
  // ===========================================================================
  logic    [2:0] sta_wait_q;
  logic    [3:0] pass_wait_q;
  logic          pass_open_q;
  sq_tag_t       pass_sq_q;
  logic    [1:0] result_wait_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sta_wait_q    <= '0;
      pass_wait_q   <= '0;
      pass_open_q   <= 1'b0;
      pass_sq_q     <= '0;
      result_wait_q <= '0;
    end else begin
      sta_wait_q    <= (amo_sta_req_o.valid && !amo_sta_ready_i) ? sta_wait_q + 3'd1 : '0;
      result_wait_q <= (head_result_o.valid && !head_result_ready_i) ? result_wait_q + 2'd1 : '0;
      if (amo_sta_req_o.valid && amo_sta_ready_i) begin
        pass_open_q <= 1'b1;
        pass_sq_q   <= amo_sta_req_o.sq;
        pass_wait_q <= '0;
      end else if (pass_open_q) begin
        pass_wait_q <= pass_wait_q + 4'd1;
        if (sq_head_i.valid && sq_head_i.sq == pass_sq_q && sq_head_i.addr_done
            && sq_head_i.data_valid) begin
          pass_open_q <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_ni) begin
      if (taken_q && since_taken_q >= 3'd5) assume (commit_step_i);
      assume (!kill_i && !flush_i.valid);
      assume (drained_i);
      assume (!sq_head_i.exc);
      if (sta_wait_q >= 3'd1) assume (amo_sta_ready_i);
      if (result_wait_q >= 2'd2) assume (head_result_ready_i);
      if (pass_open_q && pass_wait_q >= 4'd5) begin
        assume (sq_head_i.valid && sq_head_i.sq == pass_sq_q && sq_head_i.addr_done
                && sq_head_i.data_valid);
      end
      if (sb_phase_q == SB_IDLE && atomic_req_o.valid && atomic_req_o.held) begin
        assume (atomic_req_ready_i);
      end
      if (sb_phase_q == SB_WRITE && sb_wait_q >= 3'd1) assume (atomic_rsp_i.valid);
      if (sb_phase_q == SB_READ && sb_held_q && sb_wait_q >= 3'd1) assume (atomic_rsp_i.valid);
    end
  end

  // An SC shown with SC_BOUND cycles of its window left passes
  logic sc_in_time_q;
  logic in_time_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_in_time_q  <= 1'b0;
      in_time_due_q <= 1'b0;
    end else begin
      if (!sc_pending && head_op_i.valid && head_op_i.uop_type == UOP_SC) begin
        sc_in_time_q <= resv_valid && resv_word == head_op_i.word
                     && resv_size == head_op_i.size && 32'(resv_left) >= SC_BOUND;
      end
      in_time_due_q <= check && sc_in_time_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      assert (32'(sc_wait) < SC_BOUND);
      if (amo_lock_o.valid) assert (32'(lock_cycles) < LOCK_BOUND);
      if (in_time_due_q) assert (nonint_o);
    end
  end

`ifdef FV_COVER
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (in_time_due_q);
      cover (amo_lock_o.valid && 32'(lock_cycles) == LOCK_BOUND - 1);
    end
  end
`endif
`endif

  // ===========================================================================
  // Properties
  // ===========================================================================
  logic pass_due_q;
  logic fail_due_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_due_q <= 1'b0;
      fail_due_q <= 1'b0;
    end else begin
      pass_due_q <= check && expect_pass;
      fail_due_q <= check && expect_fail;
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (pass_due_q) assert (nonint_o);
      if (fail_due_q) assert (!nonint_o && head_result_o.valid);
      assert (!lr_under_hold);
    end
  end

`ifdef FV_COVER
  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      cover (pass_due_q);
      cover (check && expect_fail && resv_valid);
      cover (check && expect_fail && !resv_valid);
    end
  end
`endif

`ifdef FV_BLOCK
  // A snoop to the held line waits for the lock, so no invalidation of that
  // line is reported while the lock is held
  always_comb begin
    if (rst_ni && amo_lock_o.valid) begin
      assume (!(line_event_i.valid && line_event_i.line == hold_line));
    end
  end

  always_ff @(posedge clk_i) begin
    if (rst_ni) assert (!lr_blocked);
  end
`else
  logic unused_block;
  assign unused_block = ^{lr_blocked, hold_line};
`endif

endmodule
