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

  // ===========================================================================
  // Per entry: last S2 line, invalidation since, completion
  // ===========================================================================
  logic     [LQ_ENTRIES-1:0] probed_q;
  logic     [LQ_ENTRIES-1:0] inval_q;
  logic     [LQ_ENTRIES-1:0] done_q;
  line_t    [LQ_ENTRIES-1:0] line_q;
  rob_tag_t [LQ_ENTRIES-1:0] rob_q;
  logic     [LQ_ENTRIES-1:0] alloc_now;
  logic     [LQ_ENTRIES-1:0] probe_now;
  logic     [LQ_ENTRIES-1:0] done_now;
  line_t    [LQ_ENTRIES-1:0] probe_line;
  logic                      invalidate;

  assign invalidate = line_event_i.valid && line_event_i.kind == LINE_EVENT_INVAL;

  always_comb begin
    alloc_now  = '0;
    probe_now  = '0;
    done_now   = '0;
    probe_line = line_q;
    for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
      if (lq_alloc_i[slot].valid) begin
        alloc_now[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (probe_i[pipe].valid && probe_i[pipe].addr.valid) begin
        probe_now[probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
        probe_line[probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] =
            probe_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB];
      end
      if (result_i[pipe].valid && result_i[pipe].completed) begin
        done_now[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probed_q <= '0;
      inval_q  <= '0;
      done_q   <= '0;
      line_q   <= '0;
      rob_q    <= '0;
    end else begin
      for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
        line_q[i] <= probe_line[i];
        if (probe_now[i]) begin
          probed_q[i] <= 1'b1;
          inval_q[i]  <= invalidate && line_event_i.line == probe_line[i];
        end else if (probed_q[i] && invalidate && line_event_i.line == line_q[i]) begin
          inval_q[i] <= 1'b1;
        end
        if (done_now[i]) begin
          done_q[i] <= 1'b1;
        end
        if (alloc_now[i]) begin
          probed_q[i] <= 1'b0;
          inval_q[i]  <= 1'b0;
          done_q[i]   <= 1'b0;
        end
      end
      for (int unsigned slot = 0; slot < DISPATCH_WIDTH; slot++) begin
        if (lq_alloc_i[slot].valid) begin
          rob_q[lq_alloc_i[slot].lq.idx[LQ_PTR_BITS-1:0]] <= lq_alloc_i[slot].uop.rob;
        end
      end
    end
  end

  // A done load whose line was invalidated at or after its last S2 cycle
  assign exposed_o = done_q & inval_q;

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
          if (exposed_o[i] && rob_older(
                  probe_i[pipe].rob, rob_q[i]
              ) && line_q[i] == probe_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB]) begin
            due_now[i] = 1'b1;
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
