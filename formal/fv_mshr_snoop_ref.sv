// =============================================================================
// fv_mshr_snoop_ref.sv : expected snoop and victim answers at the MSHR ports
// =============================================================================

module fv_mshr_snoop_ref
  import tnl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
    parameter int unsigned CHECK_BITS   = BEAT_BITS
) (
    input logic clk_i,
    input logic rst_ni,

    // Lines in the cache when reset ends (none after a real reset)
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                     init_valid_i,
    input logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][LINE_ADDR_BITS-1:0] init_line_i,

    // Coherence side
    input coh_req_t coh_req_o,
    input logic     coh_ready_i,
    input coh_rsp_t coh_rsp_i,

    // L2 channels
    input logic        l2_req_valid_o,
    input logic        l2_req_ready_i,
    input l2_req_t     l2_req_o,
    input logic        l2_rsp_valid_o,
    input logic        l2_rsp_ready_i,
    input l2_rsp_t     l2_rsp_o,
    input logic        l2_ack_out_valid_o,
    input l2_ack_out_t l2_ack_out_o,
    input logic        l2_snp_valid_i,
    input logic        l2_snp_ready_o,
    input l2_snp_t     l2_snp_i,
    input logic        l2_gnt_valid_i,
    input l2_gnt_t     l2_gnt_i,
    input logic        l2_ack_in_valid_i,
    input l2_ack_in_t  l2_ack_in_i,

    // Faults
    output logic snoop_wrong_o,     // response fields, data or order
    output logic victim_wrong_o,    // WriteBack or Evict data, or a lost or doubled message
    output logic owned_twice_o,     // two copies or two requests of one line
    output logic lost_track_o,      // an answer the checker cannot place

    // Reachability
    output logic cover_victim_data_o,  // snoop answered with the data of a victim
    output logic cover_victim_sent_o,  // snoop to a victim waiting for its WbAck
    output logic cover_in_flight_o,    // snoop to a line whose request is in flight
    output logic cover_cache_data_o,   // snoop answered with the data of an M line
    output logic cover_early_beat_o    // snoop while a beat waits in an early-grant slot
);

  localparam int unsigned ID_W = (MSHR_ENTRIES > 1) ? $clog2(MSHR_ENTRIES) : 1;
  localparam int unsigned SET_W = (DCACHE_SETS > 1) ? $clog2(DCACHE_SETS) : 1;
  localparam int unsigned VICTIM_SLOTS = (2 * MSHR_ENTRIES > 64) ? 64 : 2 * MSHR_ENTRIES;
  localparam int unsigned SNOOP_SLOTS = 4;
  localparam int unsigned SNOOP_W = $clog2(SNOOP_SLOTS);

  typedef logic [LINE_BEATS-1:0][CHECK_BITS-1:0] sample_t;

  function automatic sample_t sample_of(logic [LINE_BYTES*8-1:0] line_data);
    sample_t sample;
    for (int unsigned b = 0; b < LINE_BEATS; b++) begin
      sample[b] = line_data[b*BEAT_BITS+:CHECK_BITS];
    end
    return sample;
  endfunction

  function automatic logic [SET_W-1:0] set_of(logic [LINE_ADDR_BITS-1:0] line);
    return SET_W'(line[SET_W-1:0]);
  endfunction

  // ===========================================================================
  // Coherence operations in flight
  // ===========================================================================
  typedef struct packed {
    logic                      valid;
    coh_op_e                   op;
    logic [LINE_ADDR_BITS-1:0] line;
    logic [WAY_BITS-1:0]       way;
    logic [MSHR_ID_BITS-1:0]   id;
  } coh_note_t;

  coh_note_t [COH_LATENCY-1:0] pipe_q;
  coh_note_t                   done;
  logic                        performed;

  assign done      = pipe_q[COH_LATENCY-1];
  assign performed = done.valid && coh_rsp_i.valid && !coh_rsp_i.retry;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_q <= '0;
    end else begin
      pipe_q[0]       <= '0;
      pipe_q[0].valid <= coh_req_o.valid && coh_ready_i;
      pipe_q[0].op    <= coh_req_o.op;
      pipe_q[0].line  <= coh_req_o.line;
      pipe_q[0].way   <= coh_req_o.way;
      pipe_q[0].id    <= coh_req_o.id;
      for (int unsigned k = 1; k < COH_LATENCY; k++) begin
        pipe_q[k] <= pipe_q[k-1];
      end
    end
  end

  // ===========================================================================
  // Lines held by the cache, from installs, victims and snoops
  // ===========================================================================
  logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0][LINE_ADDR_BITS-1:0] way_line_q;
  logic [DCACHE_SETS-1:0][DCACHE_WAYS-1:0]                     way_valid_q;
  logic [LINE_ADDR_BITS-1:0]                                   victim_line;
  logic                                                        victim_known;
  logic                                                        install_twice;

  // A way that held a line when reset ended, with no install seen since,
  // gives the tag from the response and the index bits above the set as 0
  always_comb begin
    logic [SET_W-1:0] set;
    set           = set_of(done.line);
    victim_known  = way_valid_q[set][coh_rsp_i.way];
    victim_line   = victim_known ? way_line_q[set][coh_rsp_i.way] :
                                   {coh_rsp_i.tag, SET_BITS'(set)};
    install_twice = way_valid_q[set][done.way];
    for (int unsigned w = 0; w < DCACHE_WAYS; w++) begin
      install_twice |= way_valid_q[set][w] && (way_line_q[set][w] == done.line);
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      way_valid_q <= init_valid_i;
      way_line_q  <= init_line_i;
    end else if (performed) begin
      case (done.op)
        COH_VICTIM: begin
          way_valid_q[set_of(done.line)][coh_rsp_i.way] <= 1'b0;
        end
        COH_SNP_INVAL: begin
          if (coh_rsp_i.hit) begin
            way_valid_q[set_of(done.line)][coh_rsp_i.way] <= 1'b0;
          end
        end
        COH_INSTALL: begin
          way_valid_q[set_of(done.line)][done.way] <= 1'b1;
          way_line_q[set_of(done.line)][done.way]  <= done.line;
        end
        default: ;
      endcase
    end
  end

  // ===========================================================================
  // Victims, from their capture to their WbAck
  // ===========================================================================
  typedef struct packed {
    logic                      valid;
    logic [LINE_ADDR_BITS-1:0] line;
    logic                      dirty;
    logic                      delivered;  // the home has the data
    logic                      sent;       // WriteBack or Evict taken
    logic [TXN_ID_BITS-1:0]    id;
    sample_t                   data;
  } victim_t;

  victim_t [VICTIM_SLOTS-1:0] victim_q;

  localparam int unsigned SLOT_W = $clog2(VICTIM_SLOTS);

  typedef struct packed {
    logic              found;
    logic [SLOT_W-1:0] index;
  } lookup_t;

  // Victim of a line whose WriteBack or Evict has not been taken
  function automatic lookup_t victim_of(victim_t [VICTIM_SLOTS-1:0] victims,
                                        logic [LINE_ADDR_BITS-1:0] line);
    lookup_t lookup;
    lookup = '0;
    for (int unsigned v = 0; v < VICTIM_SLOTS; v++) begin
      if (victims[v].valid && !victims[v].sent && victims[v].line == line && !lookup.found) begin
        lookup.found = 1'b1;
        lookup.index = SLOT_W'(v);
      end
    end
    return lookup;
  endfunction

  // ===========================================================================
  // Snoops, from SNP to the last response flit
  // ===========================================================================
  typedef struct packed {
    l2_snp_op_e                op;
    logic [SNOOP_ID_BITS-1:0]  snoop_id;
    logic [LINE_ADDR_BITS-1:0] line;
    mesi_e                     state;  // line state when performed
    sample_t                   data;   // line data when it was M
  } snoop_t;

  snoop_t [SNOOP_SLOTS-1:0] snoop_q;
  logic   [    SNOOP_W-1:0] snoop_head_q;
  logic   [      SNOOP_W:0] snoop_count_q;
  logic   [      SNOOP_W:0] snoop_done_q;  // performed, waiting for RSP
  snoop_t                   snoop_next;
  snoop_t                   snoop_head;

  assign snoop_next = snoop_q[snoop_head_q+SNOOP_W'(snoop_done_q)];
  assign snoop_head = snoop_q[snoop_head_q];

  // ===========================================================================
  // Requests in flight, from REQ to GrantAck
  // ===========================================================================
  logic [MSHR_ENTRIES-1:0]                     req_valid_q;
  logic [MSHR_ENTRIES-1:0][LINE_ADDR_BITS-1:0] req_line_q;
  logic [MSHR_ENTRIES-1:0]                     req_shared_q;
  logic [MSHR_ENTRIES-1:0]                     victim_done_q;  // victim way reserved
  logic [MSHR_ENTRIES-1:0]                     early_beat_q;   // beat before the victim way

  // ===========================================================================
  // RSP flits
  // ===========================================================================
  logic    rsp_fire;
  logic    second_q;  // next flit is beat 1 of this message
  l2_rsp_t first_q;
  logic    expect_data_q;
  sample_t expect_q;

  assign rsp_fire = l2_rsp_valid_o && l2_rsp_ready_i;

  // ===========================================================================
  // Checks
  // ===========================================================================
  logic snoop_wrong;
  logic victim_wrong;
  logic owned_twice;
  logic lost_track;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      victim_q            <= '0;
      snoop_head_q        <= '0;
      snoop_count_q       <= '0;
      snoop_done_q        <= '0;
      req_valid_q         <= '0;
      req_line_q          <= '0;
      req_shared_q        <= '0;
      victim_done_q       <= '0;
      early_beat_q        <= '0;
      second_q            <= 1'b0;
      first_q             <= '0;
      expect_data_q       <= 1'b0;
      expect_q            <= '0;
      snoop_wrong         <= 1'b0;
      victim_wrong        <= 1'b0;
      owned_twice         <= 1'b0;
      lost_track          <= 1'b0;
      cover_victim_data_o <= 1'b0;
      cover_victim_sent_o <= 1'b0;
      cover_in_flight_o   <= 1'b0;
      cover_cache_data_o  <= 1'b0;
      cover_early_beat_o  <= 1'b0;
    end else begin
      logic [SLOT_W-1:0]               slot;
      lookup_t                         lookup;
      logic                            found;
      logic [      SNOOP_W:0]          count;
      logic [      SNOOP_W:0]          done_count;
      logic [      SNOOP_W-1:0]        head;

      count      = snoop_count_q;
      done_count = snoop_done_q;
      head       = snoop_head_q;
      cover_victim_data_o <= 1'b0;
      cover_victim_sent_o <= 1'b0;
      cover_in_flight_o   <= 1'b0;
      cover_cache_data_o  <= 1'b0;
      cover_early_beat_o  <= 1'b0;

      // Snoop taken from SNP
      if (l2_snp_valid_i && l2_snp_ready_o) begin
        if (count == (SNOOP_W + 1)'(SNOOP_SLOTS)) begin
          lost_track <= 1'b1;
        end else begin
          snoop_q[head+SNOOP_W'(count)].op       <= l2_snp_i.op;
          snoop_q[head+SNOOP_W'(count)].snoop_id <= l2_snp_i.snoop_id;
          snoop_q[head+SNOOP_W'(count)].line     <= l2_snp_i.line;
          snoop_q[head+SNOOP_W'(count)].state    <= MESI_I;
          snoop_q[head+SNOOP_W'(count)].data     <= '0;
          count = count + 1'b1;
        end
      end

      // Coherence operation performed
      if (coh_rsp_i.valid != done.valid) begin
        lost_track <= 1'b1;
      end
      if (performed) begin
        case (done.op)
          COH_SNP_SHARED, COH_SNP_INVAL: begin
            // The oldest snoop not yet performed, on its own line
            if (done_count >= snoop_count_q || snoop_next.line != done.line ||
                (done.op == COH_SNP_INVAL) != (snoop_next.op == SNP_INVALIDATE)) begin
              snoop_wrong <= 1'b1;
            end else begin
              snoop_q[head+SNOOP_W'(done_count)].state <= coh_rsp_i.state;
              snoop_q[head+SNOOP_W'(done_count)].data  <= sample_of(coh_rsp_i.data);
              done_count = done_count + 1'b1;
            end
            // A modified line and an unsent dirty victim of that line are two owners
            lookup = victim_of(victim_q, done.line);
            found  = lookup.found;
            slot   = lookup.index;
            if (coh_rsp_i.state == MESI_M && found && victim_q[slot].dirty &&
                !victim_q[slot].delivered) begin
              owned_twice <= 1'b1;
            end
            for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
              if (req_valid_q[i] && req_line_q[i] == done.line) begin
                cover_in_flight_o <= 1'b1;
              end
            end
            if (early_beat_q != '0) begin
              cover_early_beat_o <= 1'b1;
            end
            for (int unsigned v = 0; v < VICTIM_SLOTS; v++) begin
              if (victim_q[v].valid && victim_q[v].sent && victim_q[v].line == done.line) begin
                cover_victim_sent_o <= 1'b1;
              end
            end
          end
          COH_VICTIM: begin
            if (coh_rsp_i.state != MESI_I) begin
              if (victim_line[LINE_ADDR_BITS-1:SET_BITS] != coh_rsp_i.tag) begin
                lost_track <= 1'b1;
              end
              lookup = victim_of(victim_q, victim_line);
              found  = lookup.found;
              slot   = lookup.index;
              if (found) begin
                owned_twice <= 1'b1;
              end
              found = 1'b0;
              for (int unsigned v = 0; v < VICTIM_SLOTS; v++) begin
                if (!victim_q[v].valid && !found) begin
                  found                 = 1'b1;
                  victim_q[v].valid     <= 1'b1;
                  victim_q[v].line      <= victim_line;
                  victim_q[v].dirty     <= coh_rsp_i.state == MESI_M;
                  victim_q[v].delivered <= 1'b0;
                  victim_q[v].sent      <= 1'b0;
                  victim_q[v].id        <= '0;
                  victim_q[v].data      <= sample_of(coh_rsp_i.data);
                end
              end
              if (!found) begin
                lost_track <= 1'b1;
              end
            end
            if (int'(done.id) < MSHR_ENTRIES) begin
              victim_done_q[done.id[ID_W-1:0]] <= 1'b1;
              early_beat_q[done.id[ID_W-1:0]]  <= 1'b0;
            end
          end
          COH_INSTALL: begin
            if (install_twice) begin
              owned_twice <= 1'b1;
            end
          end
          default: ;
        endcase
      end

      // RSP flit
      if (rsp_fire) begin
        if (second_q) begin
          // Beat 1 follows its first flit with nothing in between
          if (l2_rsp_o.op != first_q.op || l2_rsp_o.line != first_q.line || !l2_rsp_o.beat ||
              !l2_rsp_o.last || !l2_rsp_o.has_data || l2_rsp_o.id != first_q.id ||
              l2_rsp_o.snoop_id != first_q.snoop_id || l2_rsp_o.shared != first_q.shared) begin
            if (first_q.op == RSP_SNOOP) snoop_wrong <= 1'b1;
            else victim_wrong <= 1'b1;
          end
          if (l2_rsp_o.data[CHECK_BITS-1:0] != expect_q[1]) begin
            if (first_q.op == RSP_SNOOP) snoop_wrong <= 1'b1;
            else victim_wrong <= 1'b1;
          end
          second_q <= 1'b0;
          if (first_q.op == RSP_SNOOP) begin
            head       = head + 1'b1;
            count      = count - 1'b1;
            done_count = done_count - 1'b1;
          end
        end else begin
          case (l2_rsp_o.op)
            RSP_SNOOP: begin
              logic    want_data;
              logic    want_shared;
              sample_t want;
              lookup      = victim_of(victim_q, snoop_head.line);
              found       = lookup.found;
              slot        = lookup.index;
              want_data   = 1'b0;
              want_shared = 1'b0;
              want        = '0;
              if (snoop_head.state == MESI_M) begin
                want_data   = 1'b1;
                want_shared = snoop_head.op == SNP_SHARED;
                want        = snoop_head.data;
                cover_cache_data_o <= 1'b1;
              end else if (found && victim_q[slot].dirty && !victim_q[slot].delivered) begin
                want_data = 1'b1;
                want      = victim_q[slot].data;
                victim_q[slot].delivered <= 1'b1;
                cover_victim_data_o      <= 1'b1;
              end else begin
                want_shared = (snoop_head.op == SNP_SHARED) && (snoop_head.state != MESI_I);
              end
              if (snoop_done_q == '0 || l2_rsp_o.snoop_id != snoop_head.snoop_id ||
                  l2_rsp_o.line != snoop_head.line || l2_rsp_o.shared != want_shared ||
                  l2_rsp_o.has_data != want_data || l2_rsp_o.beat || l2_rsp_o.last == want_data ||
                  (want_data && l2_rsp_o.data[CHECK_BITS-1:0] != want[0])) begin
                snoop_wrong <= 1'b1;
              end
              expect_q <= want;
              if (want_data) begin
                second_q <= 1'b1;
              end else begin
                head       = head + 1'b1;
                count      = count - 1'b1;
                done_count = done_count - 1'b1;
              end
            end
            RSP_WRITEBACK, RSP_EVICT: begin
              lookup = victim_of(victim_q, l2_rsp_o.line);
              found  = lookup.found;
              slot   = lookup.index;
              if (!found) begin
                victim_wrong <= 1'b1;
              end else begin
                victim_q[slot].sent <= 1'b1;
                victim_q[slot].id   <= l2_rsp_o.id;
                expect_q            <= victim_q[slot].data;
                if (l2_rsp_o.op == RSP_WRITEBACK) begin
                  // Data still owed: both flits carry it
                  if (!victim_q[slot].dirty || victim_q[slot].delivered || !l2_rsp_o.has_data ||
                      l2_rsp_o.beat || l2_rsp_o.last ||
                      l2_rsp_o.data[CHECK_BITS-1:0] != victim_q[slot].data[0]) begin
                    victim_wrong <= 1'b1;
                  end
                  victim_q[slot].delivered <= 1'b1;
                  second_q                 <= 1'b1;
                end else begin
                  // An Evict of data still owed loses it
                  if ((victim_q[slot].dirty && !victim_q[slot].delivered) || l2_rsp_o.has_data ||
                      !l2_rsp_o.last) begin
                    victim_wrong <= 1'b1;
                  end
                end
              end
            end
            default: victim_wrong <= 1'b1;
          endcase
          first_q <= l2_rsp_o;
        end
      end

      // WbAck ends the guard of its victim
      if (l2_ack_in_valid_i && l2_ack_in_i.op == ACK_WB_ACK) begin
        for (int unsigned v = 0; v < VICTIM_SLOTS; v++) begin
          if (victim_q[v].valid && victim_q[v].sent && victim_q[v].id == l2_ack_in_i.id) begin
            victim_q[v].valid <= 1'b0;
          end
        end
      end

      // REQ: one request per line, none for a line still guarded as a victim
      if (l2_req_valid_o && l2_req_ready_i &&
          l2_req_o.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) begin
        for (int unsigned i = 0; i < MSHR_ENTRIES; i++) begin
          if (req_valid_q[i] && (req_line_q[i] == l2_req_o.addr[PA_BITS-1:LINE_OFF_BITS] ||
                                 l2_req_o.id == TXN_ID_BITS'(i))) begin
            owned_twice <= 1'b1;
          end
        end
        for (int unsigned v = 0; v < VICTIM_SLOTS; v++) begin
          if (victim_q[v].valid && victim_q[v].line == l2_req_o.addr[PA_BITS-1:LINE_OFF_BITS]) begin
            owned_twice <= 1'b1;
          end
        end
        if (int'(l2_req_o.id) < MSHR_ENTRIES) begin
          req_valid_q[l2_req_o.id[ID_W-1:0]] <= 1'b1;
          req_line_q[l2_req_o.id[ID_W-1:0]]  <= l2_req_o.addr[PA_BITS-1:LINE_OFF_BITS];
          req_shared_q[l2_req_o.id[ID_W-1:0]] <= l2_req_o.op == REQ_READ_SHARED;
        end else begin
          lost_track <= 1'b1;
        end
      end

      // A beat of a load miss that comes before its victim way is parked in an
      // early-grant slot. Follow-up requests reuse the way of the first one.
      if (l2_gnt_valid_i && l2_gnt_i.op == GNT_DATA && int'(l2_gnt_i.id) < MSHR_ENTRIES &&
          req_shared_q[l2_gnt_i.id[ID_W-1:0]] && !victim_done_q[l2_gnt_i.id[ID_W-1:0]]) begin
        early_beat_q[l2_gnt_i.id[ID_W-1:0]] <= 1'b1;
      end

      if (l2_ack_out_valid_o && int'(l2_ack_out_o.id) < MSHR_ENTRIES) begin
        req_valid_q[l2_ack_out_o.id[ID_W-1:0]]   <= 1'b0;
        victim_done_q[l2_ack_out_o.id[ID_W-1:0]] <= 1'b0;
        early_beat_q[l2_ack_out_o.id[ID_W-1:0]]  <= 1'b0;
      end

      snoop_head_q  <= head;
      snoop_count_q <= count;
      snoop_done_q  <= done_count;
    end
  end

  assign snoop_wrong_o  = snoop_wrong;
  assign victim_wrong_o = victim_wrong;
  assign owned_twice_o  = owned_twice;
  assign lost_track_o   = lost_track;

endmodule
