// =============================================================================
// tnl_pipe_agu.sv : S0 source select, address add and split
// =============================================================================

`include "tnl_assert.svh"

module tnl_pipe_agu
  import tnl_pkg::*;
#(
    parameter bit IS_STORE = 1'b0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // Issue
    input  logic        issue_valid_i,
    input  issue_load_t issue_load_i,
    input  issue_sta_t  issue_sta_i,
    output logic        issue_ready_o,

    // Replay from the LQ, re-issue from the SQ
    input logic       replay_claim_i,
    input lq_replay_t replay_i,

    // S1 keeps its pass
    input logic stall_i,

    // To S1
    output pipe_pass_t pass_o,
    output lq_tag_t    pred_lq_o
);

  function automatic logic crosses_word(logic [2:0] offset, mem_size_e size);
    return ({1'b0, offset} + (4'd1 << size)) > 4'd8;
  endfunction

  // ===========================================================================
  // Source select
  // ===========================================================================
  pipe_pass_t next_q;
  pipe_pass_t next_d;
  logic       next_step_q;
  logic       next_step_d;
  logic       claim_q;
  logic       issue_ready_q;
  logic       issue_fire;
  pipe_pass_t s0;
  logic       kill0;

  assign issue_fire    = issue_valid_i && issue_ready_q;
  assign issue_ready_o = issue_ready_q;

  // A store re-issued by the SQ can meet the second pass of a split store or a
  // stall, and the store pipe has no retry path, so it waits here instead of
  // bouncing. Loads bounce and replay from the LQ.
  lq_replay_t            replay_buf_q;
  lq_replay_t            replay_buf_d;
  lq_replay_t            replay;
  uop_type_e             replay_uop;
  logic                  replay_done;
  logic                  replay_passive;
  logic                  replay_crosses;
  logic                  replay_split;
  logic       [XLEN-1:0] load_vaddr;
  logic       [XLEN-1:0] store_vaddr;

  assign replay         = (IS_STORE && replay_buf_q.valid) ? replay_buf_q : replay_i;
  assign replay_uop     = IS_STORE ? UOP_STORE : replay.uop_type;

  // A head result or a carried exception makes no access
  assign replay_done    = !IS_STORE && replay.done;
  assign replay_passive = replay.exc || replay_done;
  assign replay_crosses = crosses_word(replay.vaddr[2:0], replay.size);
  assign replay_split   = replay_crosses && !replay_passive && !pipe_head_op(replay_uop);

  assign load_vaddr     = issue_load_i.base + XLEN'($signed(issue_load_i.offset));
  assign store_vaddr    = issue_sta_i.base + XLEN'($signed(issue_sta_i.offset));

  always_comb begin
    s0 = '0;
    if (next_q.valid) begin
      s0 = next_q;
      if (next_step_q) begin
        s0.vaddr = {next_q.vaddr[XLEN-1:WORD_OFF_BITS] + 1'b1, {WORD_OFF_BITS{1'b0}}};
      end
    end else if (replay.valid) begin
      s0.valid  = 1'b1;
      s0.uop    = replay_uop;
      s0.lq     = replay.lq;
      s0.sq     = replay.sq;
      s0.rob    = replay.rob;
      s0.dest   = replay.dest;
      s0.vaddr  = replay_done ? replay.data : replay.vaddr;
      s0.offset = replay.vaddr[2:0];
      s0.size   = replay.size;
      s0.sign   = replay.sign;
      s0.fp     = replay.fp;
      s0.exc    = replay.exc;
      s0.cause  = replay.cause;
      s0.tval   = replay.tval;
      s0.done   = replay_done;
      s0.wb     = replay_done && replay.wb && !replay.exc;
      s0.split  = replay_split;
    end else if (issue_fire) begin
      s0.valid = 1'b1;
      if (IS_STORE) begin
        s0.uop   = UOP_STORE;
        s0.sq    = issue_sta_i.sq;
        s0.rob   = issue_sta_i.rob;
        s0.vaddr = store_vaddr;
        s0.size  = issue_sta_i.size;
      end else begin
        s0.uop   = issue_load_i.uop_type;
        s0.lq    = issue_load_i.lq;
        s0.sq    = issue_load_i.sq;
        s0.rob   = issue_load_i.rob;
        s0.dest  = issue_load_i.dest;
        s0.vaddr = load_vaddr;
        s0.size  = issue_load_i.size;
        s0.sign  = issue_load_i.sign;
        s0.fp    = issue_load_i.fp;
      end
      s0.offset = s0.vaddr[2:0];
      s0.split  = !pipe_head_op(s0.uop) && crosses_word(s0.vaddr[2:0], s0.size);
    end

    // A claimed replay needs the slot the second pass would take, so the first
    // pass is sent on as a retry and the whole access replays later.
    if (!IS_STORE && !next_q.valid && s0.split && replay_claim_i) begin
      s0.bounce = 1'b1;
    end
  end

  always_comb begin
    replay_buf_d = replay_buf_q;
    if (IS_STORE) begin
      if (replay_buf_q.valid) begin
        if (!next_q.valid) begin
          replay_buf_d = '0;
        end
      end else if (replay_i.valid && next_q.valid) begin
        replay_buf_d = replay_i;
      end
      if (pipe_killed(replay_buf_d.valid, replay_buf_d.rob, flush_i)) begin
        replay_buf_d = '0;
      end
    end else begin
      replay_buf_d = '0;
    end
  end

  assign kill0 = pipe_killed(s0.valid, s0.rob, flush_i);

  // ===========================================================================
  // Second pass and held pass
  // ===========================================================================
  always_comb begin
    next_d      = '0;
    next_step_d = 1'b0;
    if (s0.valid && !kill0) begin
      if (stall_i) begin
        next_d      = s0;
        next_step_d = 1'b0;
      end else if (s0.split && !s0.part && !s0.bounce) begin
        next_d      = s0;
        next_d.part = 1'b1;
        next_step_d = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      next_q        <= '0;
      next_step_q   <= 1'b0;
      claim_q       <= 1'b0;
      issue_ready_q <= 1'b0;
      replay_buf_q  <= '0;
    end else begin
      next_q        <= next_d;
      next_step_q   <= next_step_d;
      claim_q       <= replay_claim_i;
      issue_ready_q <= !next_d.valid && !replay_claim_i && !replay_buf_d.valid;
      replay_buf_q  <= replay_buf_d;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  always_comb begin
    pass_o       = s0;
    pass_o.valid = s0.valid && !kill0;
  end

  assign pred_lq_o = s0.lq;

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TNL_ASSERT_KNOWN(issue_ready_known, issue_ready_o)
  `TNL_ASSERT(ready_low_for_second_pass, next_q.valid |-> !issue_ready_o)
  `TNL_ASSERT(second_pass_follows_first, next_q.valid && next_step_q |-> $past
                                         (pass_o.split && !pass_o.part))
  `TNL_ASSERT(head_op_not_split, pass_o.valid && pass_o.split |-> !pipe_head_op(pass_o.uop))

  if (IS_STORE) begin : g_store_checks
    `TNL_ASSERT(replay_when_claimed, replay_i.valid |-> claim_q)
    `TNL_ASSERT(replay_single, replay_i.valid |-> !replay_buf_q.valid)
    `TNL_ASSERT(no_head_result, replay_i.valid |-> !replay_i.done)
  end else begin : g_load_checks
    `TNL_ASSERT(replay_when_claimed, replay_i.valid |-> claim_q && !next_q.valid)
    `TNL_ASSERT(head_result_exc_no_wb,
                replay_i.valid && replay_i.done && replay_i.exc |-> !replay_i.wb)
  end

endmodule
