// =============================================================================
// tnl_mshr_coh.sv : MSHR coherence operations to the dcache
// =============================================================================

module tnl_mshr_coh
  import tnl_pkg::*;
  import tnl_mshr_pkg::*;
#(
    parameter  int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter  int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter  int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter  int unsigned SNOOP_DEPTH  = 2,
    parameter  int unsigned QUEUE_ENTRIES = DEF_MISS_QUEUE_ENTRIES,
    localparam int unsigned ID_W         = $clog2(MSHR_ENTRIES),
    localparam int unsigned QUEUE_W      = $clog2(QUEUE_ENTRIES)
) (
    input logic clk_i,
    input logic rst_ni,

    // Entries
    input  mshr_entry_t [MSHR_ENTRIES-1:0] entry_i,
    input  logic        [ DCACHE_SETS-1:0] set_busy_i,
    input  logic                           wbb_free_i,
    input  logic                           victim_free_i,
    output logic        [MSHR_ENTRIES-1:0] take_o,
    output logic                           victim_reserve_o,

    // Lookups of queued ownership requests, answered by queue index
    input  logic                      pre_want_i,
    input  logic [       QUEUE_W-1:0] pre_index_i,
    input  logic [LINE_ADDR_BITS-1:0] pre_line_i,
    output logic                      pre_take_o,
    output logic                      pre_rsp_o,
    output logic [       QUEUE_W-1:0] pre_rsp_index_o,

    // Lines held after a fill
    input logic [HOLD_CYCLES-1:0]                     hold_valid_i,
    input logic [HOLD_CYCLES-1:0][LINE_ADDR_BITS-1:0] hold_line_i,
    input logic [HOLD_CYCLES-1:0][      WAY_BITS-1:0] hold_way_i,

    // Snoops offered, queued and ready to issue
    input  logic                                             snp_valid_i,
    input  logic    [LINE_ADDR_BITS-1:0]                     snp_line_i,
    input  logic    [   SNOOP_DEPTH-1:0]                     queue_valid_i,
    input  logic    [   SNOOP_DEPTH-1:0][LINE_ADDR_BITS-1:0] queue_line_i,
    input  logic                                             snoop_valid_i,
    input  coh_op_e                                          snoop_op_i,
    input  logic    [LINE_ADDR_BITS-1:0]                     snoop_line_i,
    output logic                                             snoop_take_o,

    // Data cache coherence side
    output coh_req_t                                    coh_req_o,
    input  logic                                        coh_ready_i,
    input  logic                                        rsp_mshr_i,
    input  logic     [          ID_W-1:0]               rsp_id_i,
    input  logic                                        rsp_retry_i,
    input  logic     [      WAY_BITS-1:0]               rsp_way_i,
    input  logic     [      TAG_BITS-1:0]               rsp_tag_i,
    // Only the ways of the cache are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic     [      MAX_WAYS-1:0][TAG_BITS-1:0] rsp_row_i,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic     [LINE_ADDR_BITS-1:0]               victim_line_o,
    output logic                                        install_done_o,
    output logic     [          ID_W-1:0]               install_id_o
);

  `include "tnl_assert.svh"

  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned WAY_W = $clog2(DCACHE_WAYS);
  localparam int unsigned HIGH_BITS = SET_BITS - SET_W;

  // Only the set index of the line is read
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return line[SET_W-1:0];
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  coh_req_t coh_q;

  // A reserved way whose request has had no answer yet
  function automatic logic ungranted(mshr_phase_e phase, logic answered);
    return (phase == PHASE_REQUEST) || ((phase == PHASE_GRANT) && !answered);
  endfunction

  // ===========================================================================
  // Victim line address
  // ===========================================================================
  // A victim response names the tag PA[43:12] and nothing of the index above
  // the set. With fewer than 64 sets those bits are kept here per way, written
  // by every install as the dcache writes its own copy, because the victim
  // need not share them with the line that chose it.
  logic [SET_BITS-1:0] victim_index;

  if (HIGH_BITS > 0) begin : g_high
    logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][HIGH_BITS-1:0] high_q;
    logic [      SET_W-1:0]                                 rsp_set;
    logic                                                   install_line;

    assign rsp_set      = set_of(entry_i[rsp_id_i].line);
    assign install_line = install_done_o && (coh_q.op == COH_INSTALL);
    assign victim_index = {high_q[rsp_set][rsp_way_i], rsp_set};

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        high_q <= '0;
      end else if (install_line) begin
        high_q[set_of(coh_q.line)][coh_q.way] <= coh_q.line[SET_BITS-1:SET_W];
      end
    end
  end else begin : g_no_high
    logic unused_way;

    assign victim_index = entry_i[rsp_id_i].line[SET_BITS-1:0];
    assign unused_way   = ^rsp_way_i;
  end

  assign victim_line_o = {rsp_tag_i, victim_index};

  // ===========================================================================
  // Tag rows
  // ===========================================================================
  // Each MSHR keeps the tag row of its set from its probe or victim read, and
  // every install taken since is merged into it, so its own install needs no
  // second read of the coherence tag copy. Only the ways of the cache are
  // kept, and the install sends the others as zero.
  typedef logic [DCACHE_WAYS-1:0][TAG_BITS-1:0] tag_row_t;

  tag_row_t [MSHR_ENTRIES-1:0] row_q;
  logic                        install_write;

  assign install_write = install_done_o && (coh_q.op == COH_INSTALL);

  function automatic tag_row_t forward_row(tag_row_t row, logic [SET_W-1:0] set);
    tag_row_t merged;
    merged = row;
    if (install_write && (set_of(coh_q.line) == set)) begin
      merged[coh_q.way[WAY_W-1:0]] = coh_q.line[LINE_ADDR_BITS-1:SET_BITS];
    end
    return merged;
  endfunction

  // Rows are data, valid only while their MSHR holds a way
  always_ff @(posedge clk_i) begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (rsp_mshr_i && !rsp_retry_i && rsp_id_i == ID_W'(i)) begin
        row_q[i] <= forward_row(rsp_row_i[DCACHE_WAYS-1:0], set_of(entry_i[i].line));
      end else begin
        row_q[i] <= forward_row(row_q[i], set_of(entry_i[i].line));
      end
    end
  end

  // ===========================================================================
  // Snoops ahead of installs
  // ===========================================================================
  // Installs wait until every snoop queued or offered for their line has been
  // answered, because those snoops were ordered before the grant. Only the
  // queued snoops take part in the arbitration. The offered snoop is compared
  // with the chosen install alone, so that the SNP input stays off the
  // arbiter. A match gives up the port for that cycle.
  logic [MSHR_ENTRIES-1:0] snoop_queued;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      snoop_queued[i] = 1'b0;
      for (int unsigned k = 0; k < SNOOP_DEPTH; k++) begin
        snoop_queued[i] |= queue_valid_i[k] && (queue_line_i[k] == entry_i[i].line);
      end
    end
  end

  // ===========================================================================
  // Operation choice
  // ===========================================================================
  logic                    coh_load;
  logic [MSHR_ENTRIES-1:0] coh_want;
  logic [MSHR_ENTRIES-1:0] install_want;
  logic [MSHR_ENTRIES-1:0] granted_victim;
  logic [MSHR_ENTRIES-1:0] arb_want;
  logic                    arb_valid;
  logic [        ID_W-1:0] arb_index;
  logic [MSHR_ENTRIES-1:0] arb_grant;
  logic                    mshr_take;
  logic                    offer_hit;
  logic [    MAX_WAYS-1:0] exclude;
  logic [    MAX_WAYS-1:0] waiting;

  assign coh_load = !coh_q.valid || coh_ready_i;

  // Installs go ahead of probes and victim choices, because each one frees
  // an MSHR. A probe may reserve the way of a line in S, so probes and
  // victim choices of one set go one at a time.
  //
  // Victim choices of granted requests go next. Their GrantAcks may be
  // awaited by other harts, and retried choices of two requests not granted
  // can otherwise take every turn of the round-robin pointer between them.
  // The choice of level looks only at entry flops, to keep it off the path
  // through the set-busy lookup, so the port idles while every granted choice
  // waits for its set.
  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      install_want[i] = entry_i[i].valid && (entry_i[i].phase == PHASE_INSTALL) && !snoop_queued[i];
      case (entry_i[i].phase)
        PHASE_PROBE: coh_want[i] = entry_i[i].valid && !set_busy_i[set_of(entry_i[i].line)];
        PHASE_VICTIM:
        coh_want[i] = entry_i[i].valid && !set_busy_i[set_of(entry_i[i].line)] && wbb_free_i &&
            victim_free_i;
        PHASE_INSTALL: coh_want[i] = entry_i[i].valid && !snoop_queued[i];
        default: coh_want[i] = 1'b0;
      endcase
      granted_victim[i] = entry_i[i].valid && (entry_i[i].phase == PHASE_VICTIM) && entry_i[i].answered;
    end

    if (install_want != '0) begin
      arb_want = install_want;
    end else if ((granted_victim != '0) && wbb_free_i && victim_free_i) begin
      arb_want = coh_want & granted_victim;
    end else begin
      arb_want = coh_want;
    end
  end

  tnl_rr_arb #(
      .N(MSHR_ENTRIES)
  ) u_arb (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (arb_want),
      .take_i (mshr_take),
      .valid_o(arb_valid),
      .index_o(arb_index),
      .grant_o(arb_grant)
  );

  // The offered line is compared with every entry and picked by the one-hot
  // grant, so that neither the SNP input nor the arbiter waits on the other
  always_comb begin
    offer_hit = 1'b0;
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      offer_hit |= arb_grant[i] && (entry_i[i].phase == PHASE_INSTALL) &&
                   (snp_line_i == entry_i[i].line);
    end
    offer_hit = offer_hit && snp_valid_i;
  end

  // Snoops go first, lookups of queued requests last
  assign snoop_take_o = coh_load && snoop_valid_i;
  assign mshr_take = coh_load && !snoop_valid_i && arb_valid && !offer_hit;
  assign take_o = mshr_take ? arb_grant : '0;
  assign pre_take_o = coh_load && !snoop_valid_i && !arb_valid && pre_want_i;
  assign victim_reserve_o = mshr_take && (entry_i[arb_index].phase == PHASE_VICTIM);

  // Victim choice skips ways reserved in the set and ways still on hold.
  // Ways reserved by requests whose grant has not come are marked apart,
  // because such a grant may wait on another hart.
  always_comb begin
    logic [SET_W-1:0] set;
    set     = set_of(entry_i[arb_index].line);
    exclude = '0;
    waiting = '0;
    for (int unsigned w = DCACHE_WAYS; w < MAX_WAYS; w++) begin
      exclude[w] = 1'b1;
    end
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      if (entry_i[i].valid && entry_i[i].way_valid && set_of(entry_i[i].line) == set) begin
        exclude[entry_i[i].way] = 1'b1;
        if (ungranted(entry_i[i].phase, entry_i[i].answered)) begin
          waiting[entry_i[i].way] = 1'b1;
        end
      end
    end
    for (int unsigned k = 0; k < HOLD_CYCLES; k++) begin
      if (hold_valid_i[k] && set_of(hold_line_i[k]) == set) begin
        exclude[hold_way_i[k]] = 1'b1;
      end
    end
  end

  // ===========================================================================
  // Request register
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      coh_q <= '0;
    end else if (coh_load) begin
      coh_q <= '0;
      if (pre_take_o) begin
        coh_q.valid <= 1'b1;
        coh_q.op    <= COH_PROBE;
        coh_q.line  <= pre_line_i;
      end
      if (snoop_take_o) begin
        coh_q.valid <= 1'b1;
        coh_q.op    <= snoop_op_i;
        coh_q.line  <= snoop_line_i;
      end else if (mshr_take) begin
        coh_q.valid <= 1'b1;
        coh_q.id    <= MSHR_ID_BITS'(arb_index);
        coh_q.line  <= entry_i[arb_index].line;
        coh_q.way   <= entry_i[arb_index].way;
        case (entry_i[arb_index].phase)
          PHASE_PROBE: begin
            coh_q.op  <= COH_PROBE;
            coh_q.waiting <= waiting;
          end
          PHASE_VICTIM: begin
            coh_q.op      <= COH_VICTIM;
            coh_q.exclude <= exclude;
            coh_q.waiting <= waiting;
            coh_q.granted <= entry_i[arb_index].answered;
          end
          default: begin
            coh_q.op    <= entry_i[arb_index].no_data ? COH_SET_STATE : COH_INSTALL;
            coh_q.state <= entry_i[arb_index].no_data ? MESI_M : entry_i[arb_index].state;
            coh_q.row[DCACHE_WAYS-1:0] <= forward_row(row_q[arb_index],
                                                      set_of(entry_i[arb_index].line));
          end
        endcase
      end
    end
  end

  assign coh_req_o = coh_q;

  // ===========================================================================
  // Lookups of queued requests
  // ===========================================================================
  // The coherence pipe answers exactly COH_LATENCY cycles after it accepts an
  // operation, so the answer to a lookup is matched by position and its ID
  // field is not used.
  logic                                  pre_q;
  logic [      QUEUE_W-1:0]              pre_index_q;
  logic [  COH_LATENCY-1:0]              pre_pipe_valid_q;
  logic [  COH_LATENCY-1:0][QUEUE_W-1:0] pre_pipe_index_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pre_q            <= 1'b0;
      pre_index_q      <= '0;
      pre_pipe_valid_q <= '0;
      pre_pipe_index_q <= '0;
    end else begin
      if (coh_load) begin
        pre_q       <= pre_take_o;
        pre_index_q <= pre_index_i;
      end
      pre_pipe_valid_q <= {pre_pipe_valid_q[COH_LATENCY-2:0], coh_q.valid && coh_ready_i && pre_q};
      pre_pipe_index_q <= {pre_pipe_index_q[COH_LATENCY-2:0], pre_index_q};
    end
  end

  assign pre_rsp_o       = pre_pipe_valid_q[COH_LATENCY-1];
  assign pre_rsp_index_o = pre_pipe_index_q[COH_LATENCY-1];

  // An install is complete once the dcache takes it: its loads are woken and
  // GrantAck leaves from the same cycle, and the MSHR is free the next. Every
  // later snoop or load sees the line, because the coherence pipe is in order
  // and the tag and state are written before a woken load can reach S2.
  assign install_done_o = coh_q.valid && coh_ready_i &&
                          (coh_q.op == COH_INSTALL || coh_q.op == COH_SET_STATE);
  assign install_id_o = coh_q.id[ID_W-1:0];

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT_HANDSHAKE(a_coh_stable, coh_req_o.valid, coh_ready_i, coh_req_o)
  `TNL_ASSERT(a_take_one_hot, $onehot0(take_o))
  `TNL_ASSERT(a_pre_alone, pre_take_o |-> (!snoop_take_o && !mshr_take))
  `TNL_ASSERT(a_pre_is_probe, pre_q |-> (coh_q.valid && coh_q.op == COH_PROBE))

`ifndef SYNTHESIS
  // At most DCACHE_WAYS - 1 ways of a set are reserved by requests not granted
  logic [MSHR_ENTRIES-1:0] waiting_room;

  always_comb begin
    for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
      int unsigned count;
      count = 0;
      for (int unsigned j = 0; j < MSHR_ENTRIES; j++) begin
        if (entry_i[j].valid && entry_i[j].way_valid &&
            ungranted(entry_i[j].phase, entry_i[j].answered) &&
            (set_of(entry_i[j].line) == set_of(entry_i[i].line))) begin
          count++;
        end
      end
      waiting_room[i] = count < DCACHE_WAYS;
    end
  end

  `TNL_ASSERT(a_waiting_leaves_one, &waiting_room)
`endif

endmodule
