// =============================================================================
// tnl_lq_head.sv : ROB-head ops, barriers and head result slot
// =============================================================================

`include "tnl_assert.svh"

module tnl_lq_head
  import tnl_pkg::*;
#(
    parameter  int unsigned LQ_ENTRIES  = DEF_LQ_ENTRIES,
    parameter  int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
    localparam int unsigned LQ_PTR_BITS = $clog2(LQ_ENTRIES)
) (
    input logic                       clk_i,
    input logic                       rst_ni,
    input rob_tag_t                   commit_ptr_i,
    input logic     [LQ_PTR_BITS-1:0] head_i,

    // Entries
    input logic      [LQ_ENTRIES-1:0]                valid_i,
    input logic      [LQ_ENTRIES-1:0]                kill_i,
    input logic      [LQ_ENTRIES-1:0]                at_head_i,
    input logic      [LQ_ENTRIES-1:0]                barrier_i,
    input logic      [LQ_ENTRIES-1:0]                wrap_i,
    input rob_tag_t  [LQ_ENTRIES-1:0]                rob_i,
    input uop_type_e [LQ_ENTRIES-1:0]                uop_type_i,
    input amo_op_e   [LQ_ENTRIES-1:0]                amo_op_i,
    input logic      [LQ_ENTRIES-1:0]                aq_i,
    input logic      [LQ_ENTRIES-1:0]                rl_i,
    input logic      [LQ_ENTRIES-1:0][          3:0] fence_pred_i,
    input logic      [LQ_ENTRIES-1:0][          3:0] fence_succ_i,
    input logic      [LQ_ENTRIES-1:0]                io_i,
    input logic      [LQ_ENTRIES-1:0][     XLEN-1:0] vaddr_i,
    input mem_size_e [LQ_ENTRIES-1:0]                size_i,
    input logic      [LQ_ENTRIES-1:0]                sign_i,
    input logic      [LQ_ENTRIES-1:0]                fp_i,
    input logic      [LQ_ENTRIES-1:0][PREG_BITS-1:0] dest_i,
    input sq_tag_t   [LQ_ENTRIES-1:0]                sq_i,

    // Part 0 of the head entry
    input mem_part_t head_part_i,

    // To tnl_amo and tnl_io
    output head_op_t    head_op_o,
    output lq_barrier_t barrier_o,

    // Results from tnl_amo and tnl_io
    input  head_result_t head_result_i,
    output logic         head_result_ready_o,
    input  head_result_t io_result_i,
    output logic         io_result_ready_o,

    // Pipe 0 slot
    input  logic                         sched_claim_i,
    input  logic                         sched_split_i,
    output logic       [ LOAD_PIPES-1:0] hold_o,
    output logic                         claim_o,
    output logic       [LQ_PTR_BITS-1:0] claim_index_o,
    output lq_replay_t                   claim_replay_o,
    output logic                         claim_read_o
);

  // ===========================================================================
  // Head op
  // ===========================================================================
  // The head pointer arrives late, so it is decoded first and each decoded
  // line selects its entry. Every entry compares its ROB tag with the commit
  // pointer ahead of the select.
  logic [LQ_ENTRIES-1:0] head_vec;
  logic [LQ_ENTRIES-1:0] entry_ready;

  for (genvar i = 0; i < LQ_ENTRIES; i++) begin : g_head_vec
    assign head_vec[i]    = (head_i == LQ_PTR_BITS'(i));
    assign entry_ready[i] = valid_i[i] && !kill_i[i] && at_head_i[i] && (rob_i[i] == commit_ptr_i);
  end

  always_comb begin
    logic [$bits(uop_type_e)-1:0] uop_type;
    logic [  $bits(amo_op_e)-1:0] amo_op;
    logic [$bits(mem_size_e)-1:0] size;
    logic [ $bits(rob_tag_t)-1:0] rob;
    logic [  $bits(sq_tag_t)-1:0] sq;

    head_op_o = '0;
    uop_type  = '0;
    amo_op    = '0;
    size      = '0;
    rob       = '0;
    sq        = '0;
    for (int unsigned i = 0; i < LQ_ENTRIES; i++) begin
      head_op_o.lq.wrap    |= head_vec[i] & wrap_i[i];
      head_op_o.aq         |= head_vec[i] & aq_i[i];
      head_op_o.rl         |= head_vec[i] & rl_i[i];
      head_op_o.io         |= head_vec[i] & io_i[i];
      head_op_o.sign       |= head_vec[i] & sign_i[i];
      head_op_o.fp         |= head_vec[i] & fp_i[i];
      head_op_o.fence_pred |= {4{head_vec[i]}} & fence_pred_i[i];
      head_op_o.fence_succ |= {4{head_vec[i]}} & fence_succ_i[i];
      head_op_o.vaddr      |= {XLEN{head_vec[i]}} & vaddr_i[i];
      head_op_o.dest       |= {PREG_BITS{head_vec[i]}} & dest_i[i];
      uop_type             |= {$bits(uop_type_e){head_vec[i]}} & uop_type_i[i];
      amo_op               |= {$bits(amo_op_e){head_vec[i]}} & amo_op_i[i];
      size                 |= {$bits(mem_size_e){head_vec[i]}} & size_i[i];
      rob                  |= {$bits(rob_tag_t){head_vec[i]}} & rob_i[i];
      sq                   |= {$bits(sq_tag_t){head_vec[i]}} & sq_i[i];
    end
    head_op_o.valid    = (head_vec & entry_ready) != '0;
    head_op_o.lq.idx   = LQ_IDX_BITS'(head_i);
    head_op_o.uop_type = uop_type_e'(uop_type);
    head_op_o.amo_op   = amo_op_e'(amo_op);
    head_op_o.size     = mem_size_e'(size);
    head_op_o.rob      = rob_tag_t'(rob);
    head_op_o.sq       = sq_tag_t'(sq);
    head_op_o.word     = head_part_i.word;
    head_op_o.mask     = head_part_i.mask;
  end

  // ===========================================================================
  // Oldest barrier, registered
  // ===========================================================================
  // The register delays both the rise and the fall by a cycle. A new barrier
  // is younger than every load already in the pipes, and a load issues at
  // least two cycles after its dispatch, so the rise is never late for S1.
  logic                          barrier_found;
  logic        [LQ_PTR_BITS-1:0] barrier_index;
  lq_barrier_t                   barrier_q;

  // A flush kills a run of the youngest entries, so checking the winner alone
  // keeps the flush input off the search.
  tnl_lq_oldest #(
      .ENTRIES(LQ_ENTRIES)
  ) u_barrier (
      .request_i(barrier_i & valid_i),
      .head_i   (head_i),
      .valid_o  (barrier_found),
      .index_o  (barrier_index)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      barrier_q <= '0;
    end else begin
      barrier_q.valid <= barrier_found && !kill_i[barrier_index];
      barrier_q.lq    <= '{wrap: wrap_i[barrier_index], idx: LQ_IDX_BITS'(barrier_index)};
    end
  end

  assign barrier_o = barrier_q;

  // ===========================================================================
  // Head result slot on pipe 0
  // ===========================================================================
  // While a result waits, pipe 0 selects no replay, so the slot is free within
  // three cycles: one for a claim already made, one for its second pass.
  logic                           split_q;
  logic                           waiting;
  head_result_t                   chosen;
  logic         [LQ_PTR_BITS-1:0] index;

  assign waiting = head_result_i.valid || io_result_i.valid;
  assign chosen  = head_result_i.valid ? head_result_i : io_result_i;
  assign index   = chosen.lq.idx[LQ_PTR_BITS-1:0];

  always_comb begin
    hold_o    = '0;
    hold_o[0] = waiting;
  end

  assign claim_o             = waiting && !sched_claim_i && !split_q;
  assign head_result_ready_o = claim_o && head_result_i.valid;
  assign io_result_ready_o   = claim_o && !head_result_i.valid;
  assign claim_index_o       = index;
  assign claim_read_o        = claim_o && !chosen.exc && uop_type_i[index] inside {UOP_AMO, UOP_LR};

  // A live result always belongs to the entry shown at the head, so its
  // payload is taken from the head op read rather than from a second read
  always_comb begin
    claim_replay_o       = '0;
    claim_replay_o.valid = claim_o && valid_i[index] && !kill_i[index];
    claim_replay_o.lq    = chosen.lq;
    claim_replay_o.sq    = head_op_o.sq;
    claim_replay_o.rob   = chosen.rob;
    claim_replay_o.dest  = chosen.dest;
    claim_replay_o.vaddr = head_op_o.vaddr;
    claim_replay_o.size  = head_op_o.size;
    claim_replay_o.sign  = head_op_o.sign;
    claim_replay_o.fp    = head_op_o.fp;
    claim_replay_o.exc   = chosen.exc;
    claim_replay_o.cause = chosen.cause;
    claim_replay_o.tval  = chosen.tval;
    claim_replay_o.done  = 1'b1;
    claim_replay_o.wb    = chosen.wb;
    claim_replay_o.data  = chosen.data;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_q <= 1'b0;
    end else begin
      split_q <= sched_claim_i && sched_split_i;
    end
  end

  logic unused_valid;
  assign unused_valid = ^{chosen.valid, head_part_i.valid};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  `TNL_ASSERT(a_claim_free_slot, claim_o |-> !sched_claim_i)
  `TNL_ASSERT(a_killed_oldest_barrier,
              (barrier_found && kill_i[barrier_index]) |-> ((barrier_i & valid_i & ~kill_i) == '0))
  `TNL_ASSERT(
      a_result_for_head_op,
      head_result_i.valid |-> (head_op_o.valid && head_result_i.lq == head_op_o.lq || kill_i[head_result_i.lq.idx[LQ_PTR_BITS-1:0]]))
  `TNL_ASSERT(
      a_io_result_for_head_op,
      io_result_i.valid |-> (head_op_o.valid && io_result_i.lq == head_op_o.lq || kill_i[io_result_i.lq.idx[LQ_PTR_BITS-1:0]]))
  `TNL_ASSERT(a_one_result, !(head_result_i.valid && io_result_i.valid))
  `TNL_ASSERT(a_claim_at_head, claim_replay_o.valid |-> index == head_i)
  // A result is held until taken, unless its op is killed
  `TNL_ASSERT(a_head_result_held,
              (head_result_i.valid && !head_result_ready_o) |=> ((head_result_i.valid && $stable
              (head_result_i)) || !valid_i[$past(head_result_i.lq.idx[LQ_PTR_BITS-1:0])
              ] || kill_i[$past(head_result_i.lq.idx[LQ_PTR_BITS-1:0])]))
  `TNL_ASSERT(a_io_result_held,
              (io_result_i.valid && !io_result_ready_o) |=> ((io_result_i.valid && $stable
              (io_result_i)) || !valid_i[$past(io_result_i.lq.idx[LQ_PTR_BITS-1:0])
              ] || kill_i[$past(io_result_i.lq.idx[LQ_PTR_BITS-1:0])]))
  `TNL_ASSERT(a_claim_bound, ($past(waiting && !claim_o, 2) && $past(waiting && !claim_o)
                             && waiting) |-> claim_o)

endmodule
