// =============================================================================
// tnl_mshr_snoop.sv : in-order snoop queue and responder
// =============================================================================

module tnl_mshr_snoop
  import tnl_pkg::*;
#(
    parameter  int unsigned QUEUE_DEPTH = 2,
    parameter  int unsigned WBB_ENTRIES = DEF_WBB_ENTRIES,
    localparam int unsigned WBB_W       = (WBB_ENTRIES > 1) ? $clog2(WBB_ENTRIES) : 1,
    localparam int unsigned LINE_BITS   = LINE_BYTES * 8
) (
    input logic clk_i,
    input logic rst_ni,

    // SNP channel
    input  logic    snp_valid_i,
    output logic    snp_ready_o,
    input  l2_snp_t snp_i,

    // Lines still waiting for their response
    output logic [QUEUE_DEPTH-1:0]                     queue_valid_o,
    output logic [QUEUE_DEPTH-1:0][LINE_ADDR_BITS-1:0] queue_line_o,

    // Coherence operation of the head snoop
    output logic                          issue_valid_o,
    output coh_op_e                       issue_op_o,
    output logic     [LINE_ADDR_BITS-1:0] issue_line_o,
    input  logic                          issue_blocked_i,
    input  logic                          issue_take_i,
    // Only the op, retry, state and data fields concern snoops
    /* verilator lint_off UNUSEDSIGNAL */
    input  coh_rsp_t                      coh_rsp_i,
    /* verilator lint_on UNUSEDSIGNAL */

    // Victim data still in the write-back buffer
    input  logic                 wbb_hit_i,
    input  logic [    WBB_W-1:0] wbb_index_i,
    input  logic [LINE_BITS-1:0] wbb_data_i,
    output logic                 wbb_claim_o,

    // Response flits
    output logic                rsp_valid_o,
    output l2_rsp_t             rsp_o,
    output logic                rsp_release_o,
    output logic    [WBB_W-1:0] rsp_release_index_o,
    input  logic                rsp_take_i
);

  `include "tnl_assert.svh"

  localparam int unsigned PTR_W = (QUEUE_DEPTH > 1) ? $clog2(QUEUE_DEPTH) : 1;

  typedef enum logic [1:0] {
    HEAD_ISSUE   = 2'd0,
    HEAD_BUSY    = 2'd1,
    HEAD_RESPOND = 2'd2
  } head_state_e;

  // ===========================================================================
  // Queue
  // ===========================================================================
  l2_snp_t     [QUEUE_DEPTH-1:0] queue_q;
  logic        [QUEUE_DEPTH-1:0] valid_q;
  logic        [      PTR_W-1:0] head_q;
  logic        [      PTR_W-1:0] tail_q;
  logic                          active_q;
  logic                          push;
  logic                          pop;
  l2_snp_t                       head;

  head_state_e                   state_q;
  logic                          shared_q;
  logic                          has_data_q;
  logic                          flit_q;
  logic                          claimed_q;
  logic        [      WBB_W-1:0] claim_index_q;
  logic        [  LINE_BITS-1:0] data_q;

  logic                          snoop_rsp;
  logic                          rsp_last;

  assign head        = queue_q[head_q];
  assign snp_ready_o = active_q && !valid_q[tail_q];
  assign push        = snp_valid_i && snp_ready_o;
  assign rsp_last    = !has_data_q || flit_q;
  assign pop         = rsp_valid_o && rsp_take_i && rsp_last;

  always_comb begin
    for (int unsigned i = 0; i < QUEUE_DEPTH; i++) begin
      queue_valid_o[i] = valid_q[i];
      queue_line_o[i]  = queue_q[i].line;
    end
  end

  function automatic logic [PTR_W-1:0] next_ptr(logic [PTR_W-1:0] ptr);
    return (ptr == PTR_W'(QUEUE_DEPTH - 1)) ? '0 : ptr + 1'b1;
  endfunction

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      head_q   <= '0;
      tail_q   <= '0;
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
      if (push) begin
        valid_q[tail_q] <= 1'b1;
        tail_q          <= next_ptr(tail_q);
      end
      if (pop) begin
        valid_q[head_q] <= 1'b0;
        head_q          <= next_ptr(head_q);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (push) begin
      queue_q[tail_q] <= snp_i;
    end
  end

  // ===========================================================================
  // Head snoop
  // ===========================================================================
  assign issue_valid_o = valid_q[head_q] && (state_q == HEAD_ISSUE) && !issue_blocked_i;
  assign issue_op_o = (head.op == SNP_INVALIDATE) ? COH_SNP_INVAL : COH_SNP_SHARED;
  assign issue_line_o = head.line;

  assign snoop_rsp     = coh_rsp_i.valid &&
                         (coh_rsp_i.op == COH_SNP_SHARED || coh_rsp_i.op == COH_SNP_INVAL);

  // A victim still in the WBB answers with its data and final state I
  assign wbb_claim_o = snoop_rsp && !coh_rsp_i.retry && wbb_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= HEAD_ISSUE;
      shared_q      <= 1'b0;
      has_data_q    <= 1'b0;
      flit_q        <= 1'b0;
      claimed_q     <= 1'b0;
      claim_index_q <= '0;
    end else begin
      case (state_q)
        HEAD_ISSUE: begin
          if (issue_valid_o && issue_take_i) begin
            state_q <= HEAD_BUSY;
          end
        end
        HEAD_BUSY: begin
          if (snoop_rsp) begin
            if (coh_rsp_i.retry) begin
              state_q <= HEAD_ISSUE;
            end else begin
              state_q       <= HEAD_RESPOND;
              flit_q        <= 1'b0;
              claimed_q     <= wbb_hit_i;
              claim_index_q <= wbb_index_i;
              if (wbb_hit_i) begin
                shared_q   <= 1'b0;
                has_data_q <= 1'b1;
              end else begin
                shared_q   <= (head.op == SNP_SHARED) && (coh_rsp_i.state != MESI_I);
                has_data_q <= (coh_rsp_i.state == MESI_M);
              end
            end
          end
        end
        default: begin
          if (rsp_take_i) begin
            flit_q <= 1'b1;
            if (rsp_last) begin
              state_q   <= HEAD_ISSUE;
              claimed_q <= 1'b0;
            end
          end
        end
      endcase
    end
  end

  always_ff @(posedge clk_i) begin
    if (state_q == HEAD_BUSY && snoop_rsp && !coh_rsp_i.retry) begin
      data_q <= wbb_hit_i ? wbb_data_i : coh_rsp_i.data;
    end
  end

  // ===========================================================================
  // Response flits
  // ===========================================================================
  assign rsp_valid_o = (state_q == HEAD_RESPOND);

  always_comb begin
    rsp_o          = '0;
    rsp_o.op       = RSP_SNOOP;
    rsp_o.snoop_id = head.snoop_id;
    rsp_o.line     = head.line;
    rsp_o.shared   = shared_q;
    rsp_o.has_data = has_data_q;
    rsp_o.beat     = flit_q;
    rsp_o.last     = rsp_last;
    if (has_data_q) begin
      rsp_o.data = flit_q ? data_q[LINE_BITS-1:BEAT_BITS] : data_q[BEAT_BITS-1:0];
    end
  end

  assign rsp_release_o       = claimed_q && rsp_last;
  assign rsp_release_index_o = claim_index_q;

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_rsp_only_busy, snoop_rsp |-> (state_q == HEAD_BUSY))
  `TNL_ASSERT(a_wbb_or_cache, (snoop_rsp && wbb_hit_i) |-> (coh_rsp_i.state == MESI_I))
  `TNL_ASSERT(a_take_valid, rsp_take_i |-> rsp_valid_o)

endmodule
