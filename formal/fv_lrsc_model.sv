// =============================================================================
// fv_lrsc_model.sv : reservation and hold model from tnl_amo ports
// =============================================================================

module fv_lrsc_model
  import tnl_pkg::*;
#(
    parameter int unsigned LRSC_WINDOW = DEF_LRSC_WINDOW
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           kill_i,
    input flush_t         flush_i,
    input head_op_t       head_op_i,
    input logic           drained_i,
    input head_result_t   head_result_o,
    input logic           head_result_ready_i,
    input amo_sta_req_t   amo_sta_req_o,
    input logic           amo_sta_ready_i,
    input sq_head_t       sq_head_i,
    input sb_atomic_req_t atomic_req_o,
    input logic           atomic_req_ready_i,
    input sb_atomic_rsp_t atomic_rsp_i,
    input dc_lock_t       amo_lock_o,
    input lock_wait_t     lock_wait_i,
    input line_event_t    line_event_i,

    output logic                           check_o,
    output logic                           expect_pass_o,
    output logic                           expect_fail_o,
    output logic                           lr_blocked_o,
    output logic                           lr_under_hold_o,
    output logic      [               8:0] lock_cycles_o,
    output logic      [               7:0] sc_wait_o,
    output logic                           sc_pending_o,
    output logic                           resv_valid_o,
    output logic      [               8:0] resv_left_o,
    output logic      [WORD_ADDR_BITS-1:0] resv_word_o,
    output mem_size_e                      resv_size_o,
    output logic      [LINE_ADDR_BITS-1:0] hold_line_o
);

  typedef logic [LINE_ADDR_BITS-1:0] line_t;

  function automatic logic names(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic line_t line_of(logic [WORD_ADDR_BITS-1:0] word);
    return word[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  endfunction

  // ===========================================================================
  // LR read in flight
  // ===========================================================================
  logic                           read_open_q;
  logic                           read_sent_q;
  logic                           read_killed_q;
  logic                           read_held_q;
  rob_tag_t                       read_rob_q;
  logic      [WORD_ADDR_BITS-1:0] read_word_q;
  mem_size_e                      read_size_q;
  logic                           read_rise;
  logic                           read_done;
  logic                           read_killed;

  assign read_rise   = atomic_req_o.valid && atomic_req_o.kind == ATOMIC_READ && !read_open_q;
  assign read_done   = read_open_q && read_sent_q && atomic_rsp_i.valid;
  assign read_killed = read_killed_q || kill_i || names(flush_i, read_rob_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_open_q   <= 1'b0;
      read_sent_q   <= 1'b0;
      read_killed_q <= 1'b0;
      read_held_q   <= 1'b0;
      read_rob_q    <= '0;
      read_word_q   <= '0;
      read_size_q   <= SIZE_1;
    end else begin
      if (read_rise) begin
        read_open_q   <= 1'b1;
        read_sent_q   <= atomic_req_ready_i;
        read_killed_q <= kill_i || names(flush_i, head_op_i.rob);
        read_held_q   <= atomic_req_o.held;
        read_rob_q    <= head_op_i.rob;
        read_word_q   <= atomic_req_o.word;
        read_size_q   <= head_op_i.size;
      end else if (read_open_q) begin
        read_killed_q <= read_killed;
        if (atomic_req_o.valid && atomic_req_ready_i) begin
          read_sent_q <= 1'b1;
        end
        if (read_done) begin
          read_open_q <= 1'b0;
        end
      end
    end
  end

  // ===========================================================================
  // SC address pass and check
  // ===========================================================================
  logic                           sc_shown_q;
  logic      [               7:0] sc_wait_q;
  logic                           pass_open_q;
  rob_tag_t                       sc_rob_q;
  sq_tag_t                        sc_sq_q;
  logic      [WORD_ADDR_BITS-1:0] sc_word_q;
  mem_size_e                      sc_size_q;
  logic                           sc_shown;
  logic                           pass_taken;
  logic                           sc_gone;

  assign sc_shown = head_op_i.valid && head_op_i.uop_type == UOP_SC && !head_op_i.io;
  assign pass_taken = amo_sta_req_o.valid && amo_sta_ready_i && sc_shown
                   && amo_sta_req_o.sq == head_op_i.sq
                   && !kill_i && !names(
      flush_i, head_op_i.rob
  );
  assign sc_gone = kill_i || names(flush_i, sc_rob_q);

  assign check_o = pass_open_q && !sc_gone && sq_head_i.valid && sq_head_i.sq == sc_sq_q
                && sq_head_i.addr_done && sq_head_i.data_valid && !sq_head_i.exc;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pass_open_q <= 1'b0;
      sc_rob_q    <= '0;
      sc_sq_q     <= '0;
      sc_word_q   <= '0;
      sc_size_q   <= SIZE_1;
    end else begin
      if (pass_taken) begin
        pass_open_q <= 1'b1;
        sc_rob_q    <= head_op_i.rob;
        sc_sq_q     <= head_op_i.sq;
        sc_word_q   <= head_op_i.word;
        sc_size_q   <= head_op_i.size;
      end else if (pass_open_q && (sc_gone || (sq_head_i.valid && sq_head_i.sq == sc_sq_q
                                               && sq_head_i.addr_done
                                               && (sq_head_i.exc || sq_head_i.data_valid)))) begin
        pass_open_q <= 1'b0;
      end
    end
  end

  // Cycles since the SC was first shown, until its check or its removal
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      sc_shown_q <= 1'b0;
      sc_wait_q  <= '0;
    end else begin
      if (check_o || !sc_shown || kill_i || names(flush_i, head_op_i.rob)) begin
        sc_shown_q <= 1'b0;
        sc_wait_q  <= '0;
      end else begin
        sc_shown_q <= 1'b1;
        if (sc_wait_q != '1) begin
          sc_wait_q <= sc_wait_q + 1'b1;
        end
      end
    end
  end

  assign sc_pending_o = sc_shown_q;
  assign sc_wait_o    = sc_wait_q;

  // ===========================================================================
  // Reservation
  // ===========================================================================
  // Valid in the LRSC_WINDOW cycles after the read of a fresh LR. Any kill and
  // any SC check end it, and an LR to the held line moves it without
  // restarting the window.
  logic                           resv_valid;
  logic      [               8:0] resv_left_q;
  logic      [WORD_ADDR_BITS-1:0] resv_word_q;
  mem_size_e                      resv_size_q;
  line_t                          resv_line_q;
  logic                           hold_start;

  assign resv_valid = resv_left_q != '0;
  assign hold_start = read_done && !read_killed && !atomic_rsp_i.error;

  // An LR to another line releases the hold once it has drained, also when a
  // flush removes it afterwards. That cycle is not visible at the ports, so
  // the reservation is left undecided from then on.
  logic resv_doubt_q;
  logic resv_match;

  assign resv_match    = resv_valid && resv_word_q == sc_word_q && resv_size_q == sc_size_q;
  assign expect_pass_o = resv_match && !resv_doubt_q;
  assign expect_fail_o = !resv_match;
  assign resv_valid_o  = resv_valid;
  assign resv_left_o   = resv_left_q;
  assign resv_word_o   = resv_word_q;
  assign resv_size_o   = resv_size_q;
  assign hold_line_o   = resv_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resv_left_q  <= '0;
      resv_word_q  <= '0;
      resv_size_q  <= SIZE_1;
      resv_line_q  <= '0;
      resv_doubt_q <= 1'b0;
    end else begin
      if (resv_valid) begin
        resv_left_q <= resv_left_q - 1'b1;
      end
      if (kill_i || check_o || (read_rise && !atomic_req_o.held)) begin
        resv_left_q <= '0;
      end
      if (!resv_valid || (hold_start && !read_held_q)) begin
        resv_doubt_q <= 1'b0;
      end else if (head_op_i.valid && head_op_i.uop_type == UOP_LR && drained_i && line_of(
              head_op_i.word
          ) != resv_line_q) begin
        resv_doubt_q <= 1'b1;
      end
      if (hold_start) begin
        resv_word_q <= read_word_q;
        resv_size_q <= read_size_q;
        if (!read_held_q) begin
          resv_left_q <= 9'(LRSC_WINDOW);
          resv_line_q <= line_of(read_word_q);
        end
      end
    end
  end

  // An LR to the line of a running hold reads under it
  assign lr_under_hold_o = read_rise && !atomic_req_o.held && resv_valid && !resv_doubt_q
                        && line_of(
      atomic_req_o.word
  ) == resv_line_q;

  // ===========================================================================
  // Lock run and the snoop that waited on it
  // ===========================================================================
  // A snoop that found the held line, or the line of an LR read in flight,
  // locked blocks that line for LRs from the fall of the lock until a line
  // event for it. Only the latest such line is kept.
  logic  [8:0] lock_cycles_q;
  logic        lock_seen_q;
  logic        waited_q;
  logic        block_q;
  line_t       block_line_q;
  logic        in_flight;
  line_t       flight_line;
  logic        waited;

  // The block takes effect in the cycle the lock output falls, as a line
  // event in that cycle already shows the snoop performed.
  logic        block_set;
  logic        block_now;
  line_t       block_line;

  assign block_set = lock_seen_q && !amo_lock_o.valid && waited_q;
  assign block_now = block_q || block_set;
  assign block_line = block_set ? resv_line_q : block_line_q;

  assign in_flight = read_rise || read_open_q;
  assign flight_line = read_rise ? line_of(atomic_req_o.word) : line_of(read_word_q);
  assign waited      = waited_q || (lock_wait_i.valid
                                 && ((amo_lock_o.valid && lock_wait_i.line == resv_line_q)
                                     || (!amo_lock_o.valid && in_flight
                                         && lock_wait_i.line == flight_line)));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lock_cycles_q <= '0;
      lock_seen_q   <= 1'b0;
      waited_q      <= 1'b0;
      block_q       <= 1'b0;
      block_line_q  <= '0;
    end else begin
      lock_seen_q <= amo_lock_o.valid;
      if (amo_lock_o.valid) begin
        if (lock_cycles_q != '1) begin
          lock_cycles_q <= lock_cycles_q + 1'b1;
        end
      end else begin
        lock_cycles_q <= '0;
      end
      waited_q     <= (amo_lock_o.valid || in_flight) && waited;

      block_q      <= block_now && !(line_event_i.valid && line_event_i.line == block_line);
      block_line_q <= block_line;
    end
  end

  assign lock_cycles_o = lock_cycles_q;
  assign lr_blocked_o = read_rise && !atomic_req_o.held && block_now && !amo_lock_o.valid
                     && line_of(
      atomic_req_o.word
  ) == block_line;

  logic unused_inputs;
  assign unused_inputs = ^{head_result_o, head_result_ready_i, amo_lock_o.set, amo_lock_o.way,
                           line_event_i.kind, atomic_rsp_i.done, atomic_rsp_i.data,
                           atomic_rsp_i.set, atomic_rsp_i.way};

endmodule
