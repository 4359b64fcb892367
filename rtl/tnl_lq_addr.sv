// =============================================================================
// tnl_lq_addr.sv : recorded load addresses and their searches
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_addr
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic                     clk_i,
    input logic                     rst_ni,
    input flush_t                   flush_i,
    input logic   [LQ_PTR_BITS-1:0] head_i,

    // Entries
    input logic     [LQ_ENTRIES-1:0] valid_i,
    input logic     [LQ_ENTRIES-1:0] kill_i,
    input logic     [LQ_ENTRIES-1:0] wrap_i,
    input rob_tag_t [LQ_ENTRIES-1:0] rob_i,
    input logic     [LQ_ENTRIES-1:0] in_pipe_i,
    input logic     [LQ_ENTRIES-1:0] done_i,
    input logic     [LQ_ENTRIES-1:0] fwd_valid_i,
    input sq_tag_t  [LQ_ENTRIES-1:0] fwd_oldest_i,
    input logic     [LQ_ENTRIES-1:0] read_memory_i,
    input logic     [LQ_ENTRIES-1:0] exc_i,
    input logic     [LQ_ENTRIES-1:0] selected_i,
    input logic     [LQ_ENTRIES-1:0] allocate_i,

    // Loads in S2, the end of their passes, and the S3 cancel
    input  lq_probe_t  [LOAD_PIPES-1:0] probe_i,
    input  lq_result_t [LOAD_PIPES-1:0] result_i,
    output logic       [LOAD_PIPES-1:0] order_cancel_o,

    // Head entry
    output mem_part_t                   head_part_o,
    input  logic                        head_read_i,
    input  logic      [LQ_PTR_BITS-1:0] head_read_index_i,

    // Store-address search
    input  sta_update_t      sta_i,
    output sta_search_done_t sta_done_o,
    output mdp_train_t       mdp_train_o,
    output mdp_train_t       mdp_cancel_o,

    // Line events and the flush choice
    input  line_event_t                      line_event_i,
    output flush_request_t                   flush_request_o,
    output logic           [LQ_PTR_BITS-1:0] flush_index_o
);

  // ===========================================================================
  // Recorded parts
  // ===========================================================================
  logic [LQ_ENTRIES-1:0][1:0]                     part_valid_q, part_valid_d;
  logic [LQ_ENTRIES-1:0][1:0][WORD_ADDR_BITS-1:0] part_word_q, part_word_d;
  logic [LQ_ENTRIES-1:0][1:0][               7:0] part_mask_q, part_mask_d;

  // A pick for replay forgets both parts, and a load writes them again from
  // S2. Only AMO, LR and SC need part 0 written from the result, because a
  // load wrote it from S2, and they are never split.
  always_comb begin
    logic [LQ_PTR_BITS-1:0] index;

    index        = '0;
    part_valid_d = part_valid_q;
    part_word_d  = part_word_q;
    part_mask_d  = part_mask_q;

    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (selected_i[i]) begin
        part_valid_d[i] = '0;
      end
    end

    // Translated address, S2
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (probe_i[pipe].valid) begin
        index                                   = probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        part_valid_d[index][probe_i[pipe].part] = probe_i[pipe].addr.valid;
        part_word_d[index][probe_i[pipe].part]  = probe_i[pipe].addr.word;
        part_mask_d[index][probe_i[pipe].part]  = probe_i[pipe].addr.mask;
      end
    end

    // Outcome of a pass, WB
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (result_i[pipe].valid && result_i[pipe].addr.valid && !result_i[pipe].part) begin
        index                  = result_i[pipe].lq.idx[LQ_PTR_BITS-1:0];
        part_valid_d[index][0] = 1'b1;
        part_word_d[index][0]  = result_i[pipe].addr.word;
        part_mask_d[index][0]  = result_i[pipe].addr.mask;
      end
    end

    // Allocation
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (allocate_i[i]) begin
        part_valid_d[i] = '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_valid_q <= '0;
    end else begin
      part_valid_q <= part_valid_d;
    end
  end

  always_ff @(posedge clk_i) begin
    part_word_q <= part_word_d;
    part_mask_q <= part_mask_d;
  end

  mem_part_t [LQ_ENTRIES-1:0][1:0] part;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        part[i][k] = '{
            valid: part_valid_q[i][k],
            word: part_word_q[i][k],
            mask: part_mask_q[i][k]
        };
      end
    end
  end

  // Head entry. The pointer arrives late, so it is decoded first and each
  // decoded line selects its entry's part, rather than every pointer bit
  // steering a mux of each part bit.
  logic [LQ_ENTRIES-1:0] head_vec;

  always_comb begin
    logic [$bits(mem_part_t)-1:0] chosen;

    chosen = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      head_vec[i] = (head_i == LQ_PTR_BITS'(i));
      chosen      = chosen | ({$bits(mem_part_t){head_vec[i]}} & part[i][0]);
    end
    head_part_o = mem_part_t'(chosen);
  end

  // ===========================================================================
  // Store-address search
  // ===========================================================================
  flush_request_t                   order_request;
  logic           [LQ_PTR_BITS-1:0] order_index;

  tnl_lq_cam #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_cam (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .head_i         (head_i),
      .valid_i        (valid_i),
      .kill_i         (kill_i),
      .rob_i          (rob_i),
      .wrap_i         (wrap_i),
      .part_i         (part),
      .in_pipe_i      (in_pipe_i),
      .done_i         (done_i),
      .fwd_valid_i    (fwd_valid_i),
      .fwd_oldest_i   (fwd_oldest_i),
      .read_memory_i  (read_memory_i),
      .exc_i          (exc_i),
      .probe_i        (probe_i),
      .result_i       (result_i),
      .cancel_o       (order_cancel_o),
      .sta_i          (sta_i),
      .sta_done_o     (sta_done_o),
      .flush_request_o(order_request),
      .flush_index_o  (order_index),
      .train_o        (mdp_train_o),
      .cancel_train_o (mdp_cancel_o)
  );

  // ===========================================================================
  // Load-load order and the flush choice
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] mark;

  tnl_lq_order #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_order (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .flush_i          (flush_i),
      .head_i           (head_i),
      .valid_i          (valid_i),
      .kill_i           (kill_i),
      .clear_i          (allocate_i | selected_i),
      .done_i           (done_i),
      .wrap_i           (wrap_i),
      .rob_i            (rob_i),
      .part_i           (part),
      .probe_i          (probe_i),
      .result_i         (result_i),
      .line_event_i     (line_event_i),
      .head_read_i      (head_read_i),
      .head_read_index_i(head_read_index_i),
      .order_request_i  (order_request),
      .order_index_i    (order_index),
      .flush_request_o  (flush_request_o),
      .flush_index_o    (flush_index_o),
      .mark_o           (mark)
  );

  // ===========================================================================
  // Assertions
  // ===========================================================================
`ifndef SYNTHESIS
  `TNL_ASSERT(a_load_load_marked,
              (flush_request_o.valid && flush_request_o.cause == FLUSH_LOAD_LOAD)
              |-> (mark[flush_index_o] && done_i[flush_index_o]))

  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe_checks
    logic [LQ_PTR_BITS-1:0] result_index;

    assign result_index = result_i[pipe].lq.idx[LQ_PTR_BITS-1:0];

    `TNL_ASSERT(a_second_part_recorded,
                (result_i[pipe].valid && result_i[pipe].part && result_i[pipe].addr.valid)
                |-> (part_valid_q[result_index][1]
                     && part_word_q[result_index][1] == result_i[pipe].addr.word
                     && part_mask_q[result_index][1] == result_i[pipe].addr.mask))
  end
`endif

endmodule
