// =============================================================================
// fv_ll_snoop_model.sv : loads exposed to an invalidation between them
// =============================================================================

module fv_ll_snoop_model
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = 4,
    parameter int unsigned LOAD_PIPES = 1
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input flush_t                              flush_i,
    input lq_alloc_t      [DISPATCH_WIDTH-1:0] lq_alloc_i,
    input lq_tag_t                             lq_head_i,
    input lq_probe_t      [    LOAD_PIPES-1:0] probe_i,
    input lq_result_t     [    LOAD_PIPES-1:0] result_i,
    input line_event_t                         line_event_i,
    input flush_request_t                      flush_request_o,

    output logic [LQ_ENTRIES-1:0] exposed_o,
    output logic [LQ_ENTRIES-1:0] due_o,
    output logic                  missed_o
);

  localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES);
  localparam int unsigned LINE_LSB = LINE_OFF_BITS - WORD_OFF_BITS;

  typedef logic [LINE_ADDR_BITS-1:0] line_t;

  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic line_t line_of(logic [WORD_ADDR_BITS-1:0] word);
    return word[WORD_ADDR_BITS-1:LINE_LSB];
  endfunction

  // ===========================================================================
  // Invalidations of the last two cycles
  // ===========================================================================
  // A pass reports its outcome two cycles after its S2 cycle, and an
  // invalidation from the S2 cycle on comes after its read.
  logic        invalidate;
  logic  [1:0] recent_valid_q;
  line_t [1:0] recent_line_q;

  assign invalidate = line_event_i.valid && line_event_i.kind == LINE_EVENT_INVAL;

  function automatic logic since_s2(line_t line, logic [1:0] recent_valid, line_t [1:0] recent_line,
                                    logic now, line_t now_line);
    return (now && now_line == line) || (recent_valid[0] && recent_line[0] == line)
        || (recent_valid[1] && recent_line[1] == line);
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recent_valid_q <= '0;
      recent_line_q  <= '0;
    end else begin
      recent_valid_q <= {recent_valid_q[0], invalidate};
      recent_line_q  <= {recent_line_q[0], line_event_i.line};
    end
  end

  // ===========================================================================
  // Entries retired since the last cycle, and entries a flush removes
  // ===========================================================================
  lq_tag_t                   head_seen_q;
  rob_tag_t [LQ_ENTRIES-1:0] rob_q;
  logic     [LQ_ENTRIES-1:0] alloc_now;
  logic     [LQ_ENTRIES-1:0] gone;

  always_comb begin
    alloc_now = '0;
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (lq_alloc_i[slot].valid) begin
        alloc_now[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (head_seen_q.wrap == lq_head_i.wrap) begin
        gone[i] = i >= 32'(head_seen_q.idx) && i < 32'(lq_head_i.idx);
      end else begin
        gone[i] = i >= 32'(head_seen_q.idx) || i < 32'(lq_head_i.idx);
      end
      gone[i] = gone[i] || killed(flush_i, rob_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_seen_q <= '0;
      rob_q       <= '0;
    end else begin
      head_seen_q <= lq_head_i;
      for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (lq_alloc_i[slot].valid) begin
          rob_q[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] <= lq_alloc_i[slot].uop.rob;
        end
      end
    end
  end

  // ===========================================================================
  // Per entry and part: line read, invalidated since, completed from memory
  // ===========================================================================
  logic  [LQ_ENTRIES-1:0][1:0] part_valid_q;
  logic  [LQ_ENTRIES-1:0][1:0] inval_q;
  line_t [LQ_ENTRIES-1:0][1:0] line_q;
  logic  [LQ_ENTRIES-1:0]      done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= '0;
      inval_q      <= '0;
      line_q       <= '0;
      done_q       <= '0;
    end else begin
      for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
        for (int unsigned k = 0; k < 2; k++) begin
          if (part_valid_q[i][k] && invalidate && line_event_i.line == line_q[i][k]) begin
            inval_q[i][k] <= 1'b1;
          end
        end
      end

      for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        if (result_i[pipe].valid && result_i[pipe].addr.valid) begin
          part_valid_q[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]][result_i[pipe].part] <= 1'b1;
          line_q[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]][result_i[pipe].part] <= line_of(
              result_i[pipe].addr.word
          );
          inval_q[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]][result_i[pipe].part] <= since_s2(
              line_of(
                  result_i[pipe].addr.word
              ),
              recent_valid_q,
              recent_line_q,
              invalidate,
              line_event_i.line
          );
        end
        if (result_i[pipe].valid && result_i[pipe].completed && !result_i[pipe].exc
            && result_i[pipe].read_memory) begin
          done_q[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] <= 1'b1;
        end
      end

      for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
        if (alloc_now[i] || gone[i]) begin
          part_valid_q[i] <= '0;
          inval_q[i]      <= '0;
          done_q[i]       <= 1'b0;
        end
      end
    end
  end

  // A done load whose line was invalidated at or after its S2 cycle
  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      exposed_o[i] = done_q[i] && ((part_valid_q[i][0] && inval_q[i][0])
                                   || (part_valid_q[i][1] && inval_q[i][1]));
    end
  end

  // ===========================================================================
  // Older load of the same line in S2: the flush request is due 2 cycles later
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] due_now;
  logic [LQ_ENTRIES-1:0] due_1_q;
  logic [LQ_ENTRIES-1:0] due_2_q;
  logic [LQ_ENTRIES-1:0] live;

  always_comb begin
    due_now = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (probe_i[pipe].valid && probe_i[pipe].addr.valid && !killed(
              flush_i, probe_i[pipe].rob
          )) begin
        for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
          for (int unsigned k = 0; k < 2; k++) begin
            if (done_q[i] && part_valid_q[i][k] && inval_q[i][k] && rob_older(
                    probe_i[pipe].rob, rob_q[i]
                ) && line_q[i][k] == line_of(
                    probe_i[pipe].addr.word
                )) begin
              due_now[i] = 1'b1;
            end
          end
        end
      end
    end
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      live[i] = !killed(flush_i, rob_q[i]);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      due_1_q <= '0;
      due_2_q <= '0;
    end else begin
      due_1_q <= due_now & live;
      due_2_q <= due_1_q & live;
    end
  end

  assign due_o = due_2_q;

  // The request must name the younger load or an older op
  always_comb begin
    missed_o = 1'b0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (due_2_q[i] && !(flush_request_o.valid && !rob_older(rob_q[i], flush_request_o.rob))) begin
        missed_o = 1'b1;
      end
    end
  end

endmodule
