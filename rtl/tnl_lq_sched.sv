// =============================================================================
// tnl_lq_sched.sv : LQ replay select and slot claim
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_sched
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES),
    // Entry i replays on pipe i % LOAD_PIPES, as row i / LOAD_PIPES of it
    localparam int unsigned ROWS        = (LQ_ENTRIES + LOAD_PIPES - 1) / LOAD_PIPES,
    localparam int unsigned ROW_BITS    = $clog2(ROWS)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input logic [ LQ_ENTRIES-1:0] ready_i,
    input logic [ LQ_ENTRIES-1:0] valid_i,
    input logic [ LQ_ENTRIES-1:0] kill_i,
    input logic [LQ_PTR_BITS-1:0] head_i,

    // Woken this cycle by an MSHR release, selected without the ready register
    input logic [LQ_ENTRIES-1:0] urgent_i,

    // Pipe slot kept free for a head result
    input logic [LOAD_PIPES-1:0] hold_i,

    // Claimed entry needs a second pass next cycle
    input logic [LOAD_PIPES-1:0] claim_split_i,

    // Select stage
    output logic [LOAD_PIPES-1:0]                  select_o,
    output logic [LOAD_PIPES-1:0][LQ_PTR_BITS-1:0] select_index_o,

    // Claim stage, one cycle before the replay
    output logic [LOAD_PIPES-1:0]                  claim_o,
    output logic [LOAD_PIPES-1:0][   ROW_BITS-1:0] claim_row_o
);

  logic [LQ_ENTRIES-1:0]                  ready_q;
  logic [LQ_ENTRIES-1:0]                  selected_q;
  logic [LQ_ENTRIES-1:0]                  selected_d;
  logic [LQ_ENTRIES-1:0]                  eligible;
  logic [LOAD_PIPES-1:0]                  found;
  logic [LOAD_PIPES-1:0][   ROW_BITS-1:0] found_row;
  logic [LOAD_PIPES-1:0][LQ_PTR_BITS-1:0] found_index;
  logic [LOAD_PIPES-1:0]                  found_killed;
  logic [LOAD_PIPES-1:0]                  claim_q;
  logic [LOAD_PIPES-1:0][   ROW_BITS-1:0] claim_row_q;

  // An entry picked last cycle still looks ready in ready_q, because its
  // state changed only at the end of the select cycle. A load refused for a
  // full MSHR file skips the ready register, so that its replay reaches S3
  // one cycle sooner after the release warning.
  assign eligible = (ready_q | urgent_i) & valid_i & ~selected_q;

  // ===========================================================================
  // Oldest ready entry per pipe
  // ===========================================================================
  // Each pipe searches its own rows only, so the search and the replay read
  // behind it are LOAD_PIPES times narrower than the queue.
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_pipe
    logic [ROWS-1:0] row_request;
    logic [ROWS-1:0] row_kill;

    for (genvar row = 0; row < ROWS; row++) begin : g_row
      if (row * LOAD_PIPES + pipe < LQ_ENTRIES) begin : g_entry
        assign row_request[row] = eligible[row*LOAD_PIPES+pipe];
        assign row_kill[row]    = kill_i[row*LOAD_PIPES+pipe];
      end else begin : g_none
        assign row_request[row] = 1'b0;
        assign row_kill[row]    = 1'b0;
      end
    end

    tnl_lq_oldest #(
        .ENTRIES  (ROWS),
        .STRIDE   (LOAD_PIPES),
        .OFFSET   (pipe),
        .HEAD_BITS(LQ_PTR_BITS)
    ) u_oldest (
        .request_i(row_request),
        .head_i   (head_i),
        .valid_o  (found[pipe]),
        .index_o  (found_row[pipe])
    );

    assign found_killed[pipe] = row_kill[found_row[pipe]];
    assign found_index[pipe]  = LQ_PTR_BITS'(32'(found_row[pipe]) * LOAD_PIPES + pipe);

    // The slot after a two-pass replay belongs to its second pass. A flush
    // kills the youngest entries, so the winner alone is checked against it,
    // which keeps the flush input off the search.
    assign select_o[pipe] = found[pipe] && !found_killed[pipe] && !hold_i[pipe]
                         && !(claim_q[pipe] && claim_split_i[pipe]);
    assign select_index_o[pipe] = found_index[pipe];
  end

  always_comb begin
    selected_d = '0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (select_o[pipe]) begin
        selected_d[select_index_o[pipe]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ready_q       <= '0;
      selected_q    <= '0;
      claim_q       <= '0;
      claim_row_q   <= '0;
    end else begin
      ready_q       <= ready_i;
      selected_q    <= selected_d;
      claim_q       <= select_o;
      claim_row_q   <= found_row;
    end
  end

  assign claim_o       = claim_q;
  assign claim_row_o   = claim_row_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  for (genvar pipe = 0; pipe < LOAD_PIPES; pipe++) begin : g_checks
    `TNL_ASSERT(a_select_own_pipe,
                select_o[pipe] |-> (int'(select_index_o[pipe]) % LOAD_PIPES == pipe))
    `TNL_ASSERT(a_select_in_range, select_o[pipe] |-> (int'(select_index_o[pipe]) < LQ_ENTRIES))
    `TNL_ASSERT(a_killed_oldest_ready,
                (found[pipe] && found_killed[pipe]) |-> ((g_pipe[pipe].row_request & ~g_pipe[pipe].row_kill) == '0))
    `TNL_ASSERT(
        a_select_eligible,
        select_o[pipe] |-> (eligible[select_index_o[pipe]] && !kill_i[select_index_o[pipe]]))
  end

endmodule
