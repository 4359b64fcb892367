// =============================================================================
// fv_sb_order_sva.sv : store buffer drain order for simulation
// =============================================================================

module fv_sb_order_sva
  import tnl_pkg::*;
#(
    parameter int unsigned SB_ENTRIES = 4,
    parameter int unsigned IDX_BITS   = (SB_ENTRIES > 1) ? $clog2(SB_ENTRIES) : 1
) (
    input logic                                               clk_i,
    input logic                                               rst_ni,
    input sq_commit_t                                         commit_i,
    input logic                                               commit_ready_o,
    input own_rsp_t                                           own_rsp_i,
    input logic                                               atomic_active_q,
    input logic          [  IDX_BITS-1:0]                     head_q,
    input logic          [SB_ENTRIES-1:0][LINE_ADDR_BITS-1:0] line_q,
    input dc_drain_req_t                                      drain_o,
    input logic          [  DC_BANKS-1:0]                     drain_gnt_i,
    input logic                                               empty_o
);

  // ===========================================================================
  // Chosen byte
  // ===========================================================================
  // The first byte of the first cacheable store after reset is tracked. A
  // drain is matched to it by the line of the head entry, because the bench
  // hands out ways per entry rather than per line.
  logic                      picked_q;
  logic [WORD_ADDR_BITS-1:0] pick_addr_q;
  logic [               2:0] pick_byte_q;
  logic [LINE_ADDR_BITS-1:0] pick_line;
  logic                      accept;
  logic                      hits0;
  logic                      hits1;
  logic [               7:0] commit_value;
  logic [               2:0] first_byte;

  assign pick_line = pick_addr_q[WORD_ADDR_BITS-1:WORD_OFF_BITS];
  assign accept = commit_i.valid && commit_ready_o;
  assign hits0     = picked_q && commit_i.part0.valid && (commit_i.part0.word == pick_addr_q)
                  && commit_i.part0.mask[pick_byte_q];
  assign hits1     = picked_q && commit_i.part1.valid && (commit_i.part1.word == pick_addr_q)
                  && commit_i.part1.mask[pick_byte_q];
  assign commit_value = hits1 ? commit_i.data1[8*pick_byte_q+:8] : commit_i.data0[8*pick_byte_q+:8];

  always_comb begin
    first_byte = '0;
    for (int b = 7; b >= 0; b--) begin
      if (commit_i.part0.mask[b]) begin
        first_byte = 3'(b);
      end
    end
  end

  // ===========================================================================
  // Landing in the array
  // ===========================================================================
  logic       lands;
  logic [7:0] landed_value;

  assign lands = picked_q && (drain_o.valid[pick_addr_q[WORD_OFF_BITS-1:0]])
              && drain_gnt_i[pick_addr_q[WORD_OFF_BITS-1:0]] && !drain_o.read
              && (line_q[head_q] == pick_line)
              && drain_o.mask[pick_addr_q[WORD_OFF_BITS-1:0]][pick_byte_q];
  assign landed_value = drain_o.data[pick_addr_q[WORD_OFF_BITS-1:0]][8*pick_byte_q+:8];

  // ===========================================================================
  // History
  // ===========================================================================
  // Values committed and not yet passed by a landing, oldest first. A store
  // that merges over an older one lands alone, so a landing may skip values.
  logic [7:0] pending           [$];
  logic       found;
  logic       committed_any_q;
  logic [7:0] committed_value_q;
  logic       landed_any_q;
  logic [7:0] landed_value_q;
  logic       dropped_q;

  always_comb begin
    found = 1'b0;
    foreach (pending[i]) begin
      if (pending[i] == landed_value) begin
        found = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      picked_q        <= 1'b0;
      committed_any_q <= 1'b0;
      landed_any_q    <= 1'b0;
      dropped_q       <= 1'b0;
      pending.delete();
    end else begin
      if (!picked_q && accept && (commit_i.attr == PMA_MEM)) begin
        picked_q    <= 1'b1;
        pick_addr_q <= commit_i.part0.word;
        pick_byte_q <= first_byte;
      end

      if (own_rsp_i.valid && own_rsp_i.error && (own_rsp_i.line == pick_line)) begin
        dropped_q <= 1'b1;
      end

      // An atomic write is not a committed store, so it restarts the history
      if (lands) begin
        landed_any_q   <= 1'b1;
        landed_value_q <= landed_value;
        if (atomic_active_q) begin
          committed_any_q   <= 1'b1;
          committed_value_q <= landed_value;
          pending.delete();
        end else begin
          while ((pending.size() > 0) && (pending[0] != landed_value)) begin
            void'(pending.pop_front());
          end
        end
      end

      // Everything has landed once the buffer is empty, so the history starts over
      if (empty_o) begin
        committed_any_q <= 1'b0;
        landed_any_q    <= 1'b0;
        dropped_q       <= 1'b0;
        pending.delete();
      end

      if (accept && (hits0 || hits1)) begin
        committed_any_q   <= 1'b1;
        committed_value_q <= commit_value;
        pending.push_back(commit_value);
      end else if (!picked_q && accept && (commit_i.attr == PMA_MEM)) begin
        committed_any_q   <= 1'b1;
        committed_value_q <= commit_i.data0[8*first_byte+:8];
        pending.push_back(commit_i.data0[8*first_byte+:8]);
      end
    end
  end

  // ===========================================================================
  // Properties
  // ===========================================================================
  a_landed_committed :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (lands && !atomic_active_q) |-> found)
  else
    $error(
        "%m: byte %h of word %h landed %h, not a pending committed value",
        pick_byte_q,
        pick_addr_q,
        landed_value
    );

  a_nothing_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (empty_o && committed_any_q && !dropped_q)
      |-> (landed_any_q && (landed_value_q == committed_value_q)))
  else
    $error(
        "%m: byte %h of word %h holds %h, last committed %h",
        pick_byte_q,
        pick_addr_q,
        landed_value_q,
        committed_value_q
    );

endmodule

bind tnl_sb fv_sb_order_sva #(.SB_ENTRIES(SB_ENTRIES)) u_fv_sb_order_sva (.*);
