// =============================================================================
// tnl_lq_order.sv : same-line load-load order and flush choice
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_order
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
    input logic      [LQ_ENTRIES-1:0]      valid_i,
    input logic      [LQ_ENTRIES-1:0]      kill_i,
    input logic      [LQ_ENTRIES-1:0]      clear_i,
    input logic      [LQ_ENTRIES-1:0]      done_i,
    input logic      [LQ_ENTRIES-1:0]      wrap_i,
    input rob_tag_t  [LQ_ENTRIES-1:0]      rob_i,
    input mem_part_t [LQ_ENTRIES-1:0][1:0] part_i,

    // Loads in S2 and S3, line events
    input lq_probe_t   [LOAD_PIPES-1:0] probe_i,
    input lq_result_t  [LOAD_PIPES-1:0] result_i,
    input line_event_t                  line_event_i,

    // AMO or LR that read memory at the ROB head
    input logic                   head_read_i,
    input logic [LQ_PTR_BITS-1:0] head_read_index_i,

    // Store-load violation from the store-address search
    input flush_request_t                   order_request_i,
    input logic           [LQ_PTR_BITS-1:0] order_index_i,

    output flush_request_t                   flush_request_o,
    output logic           [LQ_PTR_BITS-1:0] flush_index_o,
    output logic           [ LQ_ENTRIES-1:0] mark_o
);

  localparam int unsigned PORTS = LOAD_PIPES + 1;
  localparam int unsigned HEAD_PORT = LOAD_PIPES;

  typedef logic [LINE_ADDR_BITS-1:0] line_t;

  typedef struct packed {
    logic                   valid;
    flush_cause_e           cause;
    rob_tag_t               rob;
    logic [LQ_PTR_BITS-1:0] index;
  } candidate_t;

  localparam int unsigned LINE_LSB = LINE_OFF_BITS - WORD_OFF_BITS;

  function automatic logic part_in_line(logic valid, line_t part_line, line_t line);
    return valid && part_line == line;
  endfunction

  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic candidate_t older_of(candidate_t a, candidate_t b);
    if (!a.valid) return b;
    if (!b.valid) return a;
    return rob_older(b.rob, a.rob) ? b : a;
  endfunction

  // ===========================================================================
  // Marks from snoop invalidations and evictions
  // ===========================================================================
  // Entries hold the address of every pass that reached S2, so the entry CAM
  // covers loads in S3 and later. Loads in S2 and S3 this cycle are compared
  // on the pipe ports as well.
  logic  [LQ_ENTRIES-1:0] mark_q;
  logic  [LQ_ENTRIES-1:0] mark_d;
  logic                   invalidate;
  line_t                  event_line;

  assign invalidate = line_event_i.valid && line_event_i.kind == LINE_EVENT_INVAL;
  assign event_line = line_event_i.line;

  logic  [LQ_ENTRIES-1:0][1:0] entry_valid;
  line_t [LQ_ENTRIES-1:0][1:0] entry_line;

  always_comb begin
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      for (int unsigned k = 0; k < 2; k++) begin
        entry_valid[i][k] = part_i[i][k].valid;
        entry_line[i][k]  = part_i[i][k].word[WORD_ADDR_BITS-1:LINE_LSB];
      end
    end
  end

  always_comb begin
    mark_d = mark_q;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      if (invalidate && (part_in_line(
              entry_valid[i][0], entry_line[i][0], event_line
          ) || part_in_line(
              entry_valid[i][1], entry_line[i][1], event_line
          ))) begin
        mark_d[i] = 1'b1;
      end
    end
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      if (invalidate && probe_i[pipe].valid && part_in_line(
              probe_i[pipe].addr.valid,
              probe_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB],
              event_line
          )) begin
        mark_d[probe_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
      if (invalidate && result_i[pipe].valid && part_in_line(
              result_i[pipe].addr.valid,
              result_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB],
              event_line
          )) begin
        mark_d[result_i[pipe].lq.idx[LQ_PTR_BITS-1:0]] = 1'b1;
      end
    end
    mark_d = mark_d & valid_i & ~clear_i;
  end

  // ===========================================================================
  // Search ports: every load pass in S2, and a head read one cycle late
  // ===========================================================================
  logic                head_valid_q;
  lq_tag_t             head_lq_q;
  line_t               head_line_q;
  logic    [PORTS-1:0] port_valid;
  lq_tag_t [PORTS-1:0] port_lq;
  line_t   [PORTS-1:0] port_line;

  always_comb begin
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      port_valid[pipe] = probe_i[pipe].valid && !killed(flush_i, probe_i[pipe].rob);
      port_lq[pipe]    = probe_i[pipe].lq;
      port_line[pipe]  = probe_i[pipe].addr.word[WORD_ADDR_BITS-1:LINE_LSB];
    end
    port_valid[HEAD_PORT] = head_valid_q && valid_i[head_lq_q.idx[LQ_PTR_BITS-1:0]]
                          && !kill_i[head_lq_q.idx[LQ_PTR_BITS-1:0]];
    port_lq[HEAD_PORT] = head_lq_q;
    port_line[HEAD_PORT] = head_line_q;
  end

  // ===========================================================================
  // Search stage: younger loads that finished and are marked
  // ===========================================================================
  logic [LQ_ENTRIES-1:0] hit_d;
  logic [LQ_ENTRIES-1:0] hit_q;

  always_comb begin
    lq_tag_t entry_lq;
    logic    match;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      entry_lq = '{wrap: wrap_i[i], idx: LQ_IDX_BITS'(i)};
      match    = 1'b0;
      for (int unsigned port = 0; port < PORTS; port++) begin
        match |= port_valid[port] && lq_older(port_lq[port], entry_lq) &&
            (part_in_line(part_i[i][0].valid, part_i[i][0].word[WORD_ADDR_BITS-1:LINE_LSB],
                          port_line[port]) || part_in_line(
             part_i[i][1].valid, part_i[i][1].word[WORD_ADDR_BITS-1:LINE_LSB], port_line[port]));
      end
      hit_d[i] = match && valid_i[i] && !kill_i[i] && done_i[i] && mark_q[i];
    end
  end

  // ===========================================================================
  // Select stage: oldest hit
  // ===========================================================================
  logic                         found;
  logic       [LQ_PTR_BITS-1:0] found_index;
  candidate_t                   load_load_d;
  candidate_t                   load_load_q;

  // Killed entries are the youngest, so the flush is applied to the winner
  // only and stays off the search.
  tnl_lq_oldest #(
      .ENTRIES(LQ_ENTRIES)
  ) u_oldest (
      .request_i(hit_q & valid_i),
      .head_i   (head_i),
      .valid_o  (found),
      .index_o  (found_index)
  );

  assign load_load_d = '{
          valid: found && !kill_i[found_index],
          cause: FLUSH_LOAD_LOAD,
          rob: rob_i[found_index],
          index: found_index
      };

  // ===========================================================================
  // Flush choice: older ROB index first, the other one kept
  // ===========================================================================
  // The choice uses registered requests only, so the flush input reaches the
  // kept request but never the output in the same cycle. The kept request is
  // younger than the one sent, so the flush the core makes for the winner
  // normally removes it before it is sent.
  candidate_t order;
  candidate_t load_load;
  candidate_t pending;
  candidate_t pending_d;
  candidate_t pending_q;
  candidate_t winner;
  candidate_t loser;

  always_comb begin
    order = '{
        valid: order_request_i.valid,
        cause: order_request_i.cause,
        rob: order_request_i.rob,
        index: order_index_i
    };
    load_load = load_load_q;
    pending = pending_q;

    // On equal ROB indices the kept request goes first, then the ordering flush.
    // Of the two that lose, only the older is kept.
    if (pending.valid && !(order.valid && rob_older(
            order.rob, pending.rob
        )) && !(load_load.valid && rob_older(
            load_load.rob, pending.rob
        ))) begin
      winner = pending;
      loser  = older_of(order, load_load);
    end else if (order.valid && !(load_load.valid && rob_older(load_load.rob, order.rob))) begin
      winner = order;
      loser  = older_of(load_load, pending);
    end else begin
      winner = load_load;
      loser  = older_of(order, pending);
    end
    pending_d = loser;
    pending_d.valid = loser.valid && !killed(flush_i, loser.rob);
  end

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mark_q       <= '0;
      hit_q        <= '0;
      head_valid_q <= 1'b0;
      load_load_q  <= '0;
      pending_q    <= '0;
    end else begin
      mark_q       <= mark_d;
      hit_q        <= hit_d;
      head_valid_q <= head_read_i;
      load_load_q  <= load_load_d;
      pending_q    <= pending_d;
    end
  end

  always_ff @(posedge clk_i) begin
    head_lq_q   <= '{wrap: wrap_i[head_read_index_i], idx: LQ_IDX_BITS'(head_read_index_i)};
    head_line_q <= entry_line[head_read_index_i][0];
  end

  assign flush_request_o = '{valid: winner.valid, cause: winner.cause, rob: winner.rob};
  assign flush_index_o = winner.index;
  assign mark_o = mark_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_hit_marked, (hit_q & ~mark_q & valid_i) == '0)
  `TNL_ASSERT(a_killed_oldest_hit,
              (found && kill_i[found_index]) |-> ((hit_q & valid_i & ~kill_i) == '0))
  `TNL_ASSERT(a_kept_younger, (winner.valid && loser.valid) |-> !rob_older(loser.rob, winner.rob))
  `TNL_ASSERT(a_load_load_done,
              (load_load_q.valid && valid_i[load_load_q.index]) |-> done_i[load_load_q.index])

endmodule
