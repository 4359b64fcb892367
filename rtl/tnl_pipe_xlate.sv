// =============================================================================
// tnl_pipe_xlate.sv : S1 and S2 translation, lookup and forwarding
// =============================================================================

`include "tnl_assert.svh"

module tnl_pipe_xlate
  import tnl_pkg::*;
#(
    parameter bit IS_STORE = 1'b0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // From S0
    input  pipe_pass_t pass_i,
    output logic       stall_o,

    // LQ
    input  lq_barrier_t   barrier_i,
    input  store_pred_t   pred_i,
    output lq_issue_upd_t issue_upd_o,
    output lq_probe_t     probe_o,

    // Translation
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,
    output pmp_req_t  pmp_req_o,

    // Data cache
    output dc_load_req_t                dc_req_o,
    input  logic                        dc_gnt_i,
    output logic         [PPN_BITS-1:0] dc_ppn_o,
    input  dc_load_rsp_t                dc_rsp_i,

    // Forwarding
    output fwd_req_t                   fwd_req_o,
    output logic        [PPN_BITS-1:0] fwd_ppn_o,
    input  sq_fwd_rsp_t                sq_fwd_i,
    input  sb_fwd_rsp_t                sb_fwd_i,

    // S3
    input  logic         first_ok_i,
    output pipe_lookup_t lookup_o
);

  localparam int unsigned WAIT_ID_BITS = 7;

  function automatic access_e access_of(uop_type_e uop);
    if (IS_STORE) return ACCESS_STORE;
    if (uop inside {UOP_AMO, UOP_SC}) return ACCESS_AMO;
    return ACCESS_LOAD;
  endfunction

  // AMO and SC fault as stores, LR as a load
  function automatic logic store_kind(uop_type_e uop);
    return IS_STORE || (uop inside {UOP_AMO, UOP_SC});
  endfunction

  // ===========================================================================
  // S1: DTLB, bank request, forwarding request, barrier
  // ===========================================================================
  pipe_pass_t         s1_q;
  store_pred_t        pred_q;
  logic               kill1;
  logic               s1_load;
  logic               s1_head;
  logic               s1_misaligned;
  logic               s1_passive;
  logic               s1_lookup;
  logic               s1_barrier;
  logic               s1_translated;
  wait_reason_e       s1_reason;
  logic         [6:0] s1_wait_id;
  pipe_pass_t         s1_out;

  assign kill1             = pipe_killed(s1_q.valid, s1_q.rob, flush_i);
  assign s1_load           = !IS_STORE && s1_q.uop == UOP_LOAD && !s1_q.done;
  assign s1_head           = !IS_STORE && pipe_head_op(s1_q.uop) && !s1_q.done;
  assign s1_misaligned     = s1_head && pipe_misaligned(s1_q.offset, s1_q.size);
  assign s1_passive        = s1_q.exc || s1_q.done;
  assign s1_lookup         = s1_q.valid && !s1_passive && !s1_q.bounce && !s1_misaligned;

  // Only plain loads wait for a barrier: the barrier ops themselves and the
  // head results that complete them must get through.
  assign s1_barrier        = s1_load && barrier_i.valid && lq_older(barrier_i.lq, s1_q.lq);

  assign dtlb_req_o.valid  = s1_lookup;
  assign dtlb_req_o.vaddr  = s1_q.vaddr;
  assign dtlb_req_o.access = access_of(s1_q.uop);
  assign dtlb_req_o.rob    = s1_q.rob;
  assign dtlb_req_o.lq     = s1_q.lq;

  // Outcome of the lookup and the bank request
  always_comb begin
    s1_out        = s1_q;
    s1_translated = 1'b0;
    s1_reason     = WAIT_NONE;
    s1_wait_id    = '0;
    if (!s1_passive) begin
      if (s1_q.bounce) begin
        s1_reason = WAIT_RETRY;
      end else if (s1_misaligned) begin
        s1_out.exc   = 1'b1;
        s1_out.cause = (s1_q.uop == UOP_LR) ? EXC_LOAD_MISALIGNED : EXC_STORE_MISALIGNED;
        s1_out.tval  = s1_q.vaddr;
      end else if (s1_barrier) begin
        s1_reason = WAIT_BARRIER;
      end else if (dtlb_rsp_i.page_fault) begin
        s1_out.exc   = 1'b1;
        s1_out.cause = store_kind(s1_q.uop) ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
        s1_out.tval  = s1_q.vaddr;
      end else if (dtlb_rsp_i.access_fault) begin
        s1_out.exc   = 1'b1;
        s1_out.cause = store_kind(s1_q.uop) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
        s1_out.tval  = s1_q.vaddr;
      end else if (!dtlb_rsp_i.hit) begin
        s1_reason  = dtlb_rsp_i.no_slot ? WAIT_WALK_SLOT : WAIT_WALK;
        s1_wait_id = WAIT_ID_BITS'(dtlb_rsp_i.walk_id);
      end else begin
        s1_translated     = 1'b1;
        s1_out.dirty_wait = IS_STORE && dtlb_rsp_i.dirty_wait;
        if (s1_load && !dc_gnt_i) begin
          s1_reason = WAIT_RETRY;
        end
      end
    end
  end

  // The store pipe has no replay path, so a store that misses the DTLB stays in
  // S1 and looks up again every cycle until it hits or faults.
  if (IS_STORE) begin : g_store_stall
    assign stall_o = s1_q.valid && !kill1 && !s1_q.exc && (s1_reason != WAIT_NONE);
  end else begin : g_no_stall
    assign stall_o = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q   <= '0;
      pred_q <= '0;
    end else if (!stall_o) begin
      s1_q   <= pass_i;
      pred_q <= pred_i;
    end
  end

  // ===========================================================================
  // S2: tag and forwarding results, PMP request, wakeup
  // ===========================================================================
  pipe_pass_t                  s2_q;
  logic                        s2_translated_q;
  wait_reason_e                s2_reason_q;
  logic         [         6:0] s2_wait_id_q;
  logic         [PPN_BITS-1:0] s2_ppn_q;
  logic                        kill2;
  logic                        s2_load;
  logic         [         7:0] s2_mask;
  mem_part_t                   s2_addr;
  logic         [         7:0] s2_sq_bytes;
  logic         [         7:0] s2_sb_bytes;
  logic         [         7:0] s2_dc_bytes;
  logic                        s2_block;
  logic                        s2_miss;
  wait_reason_e                s2_reason;
  logic         [         6:0] s2_wait_id;
  logic                        s2_through;
  logic                        s2_miss_request;
  logic                        s2_ok;
  logic                        s2_wake;

  assign kill2            = pipe_killed(s2_q.valid, s2_q.rob, flush_i);
  assign s2_load          = !IS_STORE && s2_q.uop == UOP_LOAD && !s2_q.done;
  assign s2_mask          = pipe_pass_mask(s2_q.size, s2_q.offset, s2_q.part);

  assign s2_addr.valid    = s2_translated_q;
  assign s2_addr.word     = {s2_ppn_q, s2_q.vaddr[PAGE_BITS-1:WORD_OFF_BITS]};
  assign s2_addr.mask     = s2_mask;

  // The second part always starts at offset 0, so a 4- or 8-byte check at the
  // word start covers exactly the 4-byte PMP granules it touches.
  assign pmp_req_o.valid  = s2_q.valid && s2_translated_q;
  assign pmp_req_o.paddr  = {s2_ppn_q, s2_q.vaddr[PAGE_BITS-1:0]};
  assign pmp_req_o.size   = !s2_q.part ? s2_q.size : (s2_mask[4] ? SIZE_8 : SIZE_4);
  assign pmp_req_o.access = access_of(s2_q.uop);

  // Byte sources: SQ over SB over cache
  assign s2_sq_bytes      = sq_fwd_i.mask & s2_mask;
  assign s2_sb_bytes      = sb_fwd_i.mask & s2_mask & ~s2_sq_bytes;
  assign s2_dc_bytes      = s2_mask & ~s2_sq_bytes & ~s2_sb_bytes;
  assign s2_block         = s2_load && sq_fwd_i.block != FWD_BLOCK_NONE;
  assign s2_miss          = s2_load && (s2_dc_bytes != 8'd0) && !dc_rsp_i.hit;

  always_comb begin
    s2_reason  = s2_reason_q;
    s2_wait_id = s2_wait_id_q;
    if (s2_translated_q && !s2_q.exc && s2_reason_q == WAIT_NONE && s2_block) begin
      s2_wait_id = WAIT_ID_BITS'(sq_fwd_i.block_sq.idx);
      case (sq_fwd_i.block)
        FWD_BLOCK_DATA: s2_reason = WAIT_STORE_DATA;
        FWD_BLOCK_ADDR: s2_reason = WAIT_STORE_ADDR;
        default:        s2_reason = WAIT_STORE_LEAVE;
      endcase
    end
  end

  assign s2_through      = s2_q.valid && s2_translated_q && !s2_q.exc && (s2_reason == WAIT_NONE);
  assign s2_miss_request = s2_through && s2_miss;
  assign s2_ok           = s2_through && !s2_miss;

  // Wakeup: a lone load that passed S2, the second pass of a split load once
  // the first is through S3, or a head result that writes a register
  always_comb begin
    s2_wake = 1'b0;
    if (!IS_STORE && s2_q.valid && !kill2) begin
      if (s2_q.done) begin
        s2_wake = s2_q.wb;
      end else if (s2_load && s2_ok) begin
        s2_wake = !s2_q.split || (s2_q.part && first_ok_i);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q            <= '0;
      s2_translated_q <= 1'b0;
      s2_reason_q     <= WAIT_NONE;
      s2_wait_id_q    <= '0;
      s2_ppn_q        <= '0;
    end else begin
      s2_q            <= s1_out;
      s2_q.valid      <= s1_q.valid && !kill1 && !stall_o;
      s2_translated_q <= s1_translated;
      s2_reason_q     <= s1_reason;
      s2_wait_id_q    <= s1_wait_id;
      s2_ppn_q        <= dtlb_rsp_i.ppn;
    end
  end

  // ===========================================================================
  // To S3
  // ===========================================================================
  always_comb begin
    lookup_o                   = '0;
    lookup_o.pass              = s2_q;
    lookup_o.pass.valid        = s2_q.valid && !kill2;
    lookup_o.translated        = s2_translated_q;
    lookup_o.wait_reason       = s2_reason;
    lookup_o.wait_id           = s2_wait_id;
    lookup_o.miss              = s2_miss_request;
    lookup_o.ppn               = s2_ppn_q;
    lookup_o.merge.sq_mask     = s2_sq_bytes;
    lookup_o.merge.sq_data     = sq_fwd_i.data;
    lookup_o.merge.sb_mask     = s2_sb_bytes;
    lookup_o.merge.sb_data     = sb_fwd_i.data;
    lookup_o.merge.dc_data     = dc_rsp_i.data;
    lookup_o.merge.fwd_valid   = s2_load && sq_fwd_i.src_valid && (s2_sq_bytes != 8'd0);
    lookup_o.merge.fwd_oldest  = sq_fwd_i.src_oldest;
    lookup_o.merge.read_memory = s2_load && (s2_sb_bytes | s2_dc_bytes) != 8'd0;
    lookup_o.wake              = s2_wake;
  end

  // ===========================================================================
  // Role outputs
  // ===========================================================================
  if (!IS_STORE) begin : g_load
    assign dc_req_o.valid       = s1_lookup && s1_load;
    assign dc_req_o.set         = s1_q.vaddr[PAGE_BITS-1:LINE_OFF_BITS];
    assign dc_req_o.bank        = s1_q.vaddr[LINE_OFF_BITS-1:WORD_OFF_BITS];
    assign dc_req_o.lq          = s1_q.lq;

    assign fwd_req_o.valid      = s1_lookup && s1_load;
    assign fwd_req_o.sq         = s1_q.sq;
    assign fwd_req_o.word_off   = s1_q.vaddr[PAGE_BITS-1:WORD_OFF_BITS];
    assign fwd_req_o.mask       = pipe_pass_mask(s1_q.size, s1_q.offset, s1_q.part);
    assign fwd_req_o.pred_valid = s1_lookup && s1_load && pred_q.valid;
    assign fwd_req_o.pred_sq    = pred_q.sq;

    // A head result carries data, not an address, so it leaves the entry alone
    assign issue_upd_o.valid    = s1_q.valid && !s1_q.part && !s1_q.exc && !s1_q.done;
    assign issue_upd_o.lq       = s1_q.lq;
    assign issue_upd_o.dest     = s1_q.dest;
    assign issue_upd_o.vaddr    = s1_q.vaddr;
    assign issue_upd_o.size     = s1_q.size;
    assign issue_upd_o.sign     = s1_q.sign;
    assign issue_upd_o.fp       = s1_q.fp;

    assign dc_ppn_o             = s2_ppn_q;
    assign fwd_ppn_o            = s2_ppn_q;

    assign probe_o.valid        = s2_q.valid && s2_translated_q && s2_load;
    assign probe_o.lq           = s2_q.lq;
    assign probe_o.rob          = s2_q.rob;
    assign probe_o.part         = s2_q.part;
    assign probe_o.addr         = s2_addr;

    `TNL_ASSERT(head_op_no_access, dc_req_o.valid || fwd_req_o.valid |-> s1_q.uop == UOP_LOAD)
    `TNL_ASSERT(head_op_no_wakeup, lookup_o.wake |-> s2_q.done || s2_q.uop == UOP_LOAD)
    `TNL_ASSERT(barrier_not_translated,
                s2_q.valid && s2_reason_q == WAIT_BARRIER |-> !s2_translated_q)
  end else begin : g_store
    assign dc_req_o    = '0;
    assign fwd_req_o   = '0;
    assign issue_upd_o = '0;
    assign dc_ppn_o    = '0;
    assign fwd_ppn_o   = '0;
    assign probe_o     = '0;

    logic unused_store_role;
    assign unused_store_role = ^{barrier_i, pred_q, first_ok_i, s2_addr};
  end

  `TNL_ASSERT(dtlb_rsp_onehot, dtlb_req_o.valid |-> $onehot({dtlb_rsp_i.hit, dtlb_rsp_i.miss,
                                                             dtlb_rsp_i.page_fault,
                                                             dtlb_rsp_i.access_fault}))

  logic unused_xlate;
  assign unused_xlate = ^{dc_rsp_i.way, dc_rsp_i.state, dtlb_rsp_i.miss};

endmodule
