// =============================================================================
// fv_ll_snoop_sva.sv : same-line load order assertion bound into tnl_lq
// =============================================================================

module fv_ll_snoop_sva
  import tnl_pkg::*;
#(
    parameter int unsigned LQ_ENTRIES = DEF_LQ_ENTRIES,
    parameter int unsigned LOAD_PIPES = DEF_LOAD_PIPES
) (
    input logic                                clk_i,
    input logic                                rst_ni,
    input flush_t                              flush_i,
    input lq_alloc_t      [DISPATCH_WIDTH-1:0] lq_alloc_i,
    input lq_tag_t                             lq_head_i,
    input lq_probe_t      [    LOAD_PIPES-1:0] probe_i,
    input lq_result_t     [    LOAD_PIPES-1:0] result_i,
    input line_event_t                         line_event_i,
    input flush_request_t                      flush_request_o
);

  logic [LQ_ENTRIES-1:0] exposed;
  logic [LQ_ENTRIES-1:0] due;
  logic                  missed;

  fv_ll_snoop_model #(
      .LQ_ENTRIES(LQ_ENTRIES),
      .LOAD_PIPES(LOAD_PIPES)
  ) u_model (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .flush_i        (flush_i),
      .lq_alloc_i     (lq_alloc_i),
      .lq_head_i      (lq_head_i),
      .probe_i        (probe_i),
      .result_i       (result_i),
      .line_event_i   (line_event_i),
      .flush_request_o(flush_request_o),
      .exposed_o      (exposed),
      .due_o          (due),
      .missed_o       (missed)
  );

  a_younger_flushed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !missed)
  else $error("%m: younger load of an invalidated line not named in a flush request");

  c_exposed :
  cover property (@(posedge clk_i) disable iff (!rst_ni) exposed != '0);
  c_due :
  cover property (@(posedge clk_i) disable iff (!rst_ni) due != '0);

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned exposed_cycles = 0;
  int unsigned due_searches = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && exposed != '0) exposed_cycles <= exposed_cycles + 1;
    if (rst_ni && due != '0) due_searches <= due_searches + 1;
  end

  final begin
    $display("%m: %0d cycles with an exposed load, %0d searches that had to flag one",
             exposed_cycles, due_searches);
  end

endmodule

bind tnl_lq fv_ll_snoop_sva #(
    .LQ_ENTRIES(LQ_ENTRIES),
    .LOAD_PIPES(LOAD_PIPES)
) u_fv_ll_snoop_sva (.*);
