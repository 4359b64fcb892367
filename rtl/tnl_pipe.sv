// =============================================================================
// tnl_pipe.sv : load or store-address pipeline
// =============================================================================

`include "tnl_assert.svh"

// Assertions disable on rst_ni, which Verilator counts as a synchronous use
// of the asynchronous reset.
// verilator lint_off SYNCASYNCNET
module tnl_pipe
  import tnl_pkg::*;
#(
    parameter int unsigned PIPE_ID  = 0,
    parameter bit          IS_STORE = 1'b0
) (
    input logic     clk_i,
    input logic     rst_ni,
    input flush_t   flush_i,
    input rob_tag_t commit_ptr_i,

    // Issue
    input  logic        issue_valid_i,
    input  issue_load_t issue_load_i,
    input  issue_sta_t  issue_sta_i,
    output logic        issue_ready_o,

    // LQ
    input  logic          replay_claim_i,
    input  lq_replay_t    replay_i,
    output lq_issue_upd_t issue_upd_o,
    output lq_probe_t     probe_o,
    output lq_result_t    result_o,

    // Translation
    output dtlb_req_t dtlb_req_o,
    input  dtlb_rsp_t dtlb_rsp_i,
    output pmp_req_t  pmp_req_o,
    input  pmp_rsp_t  pmp_rsp_i,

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

    // Misses
    output miss_req_t miss_req_o,
    input  miss_rsp_t miss_rsp_i,

    // Store address to the SQ and the LQ search
    output sta_update_t sta_o,

    // Results
    output wakeup_t     wakeup_o,
    output writeback_t  writeback_o,
    output completion_t completion_o
);

  localparam int unsigned WAIT_ID_BITS = 7;

  // ===========================================================================
  // Types
  // ===========================================================================
  typedef struct packed {
    logic                 valid;
    lq_tag_t              lq;
    sq_tag_t              sq;
    rob_tag_t             rob;
    logic [PREG_BITS-1:0] dest;
    logic [XLEN-1:0]      vaddr;       // address of this pass
    logic [2:0]           offset;      // byte offset of the access in its first word
    mem_size_e            size;
    logic                 sign;
    logic                 fp;
    logic                 split;
    logic                 part;
    logic                 bounce;
    logic                 exc;
    exc_cause_e           cause;
    logic [XLEN-1:0]      tval;
    logic                 dirty_wait;
  } pass_t;

  typedef struct packed {
    wait_reason_e            reason;
    logic [WAIT_ID_BITS-1:0] id;
  } wait_t;

  // Merge inputs captured at the end of S2
  typedef struct packed {
    logic [7:0]      sq_mask;
    logic [XLEN-1:0] sq_data;
    logic [7:0]      sb_mask;
    logic [XLEN-1:0] sb_data;
    logic [XLEN-1:0] dc_data;
    logic            fwd_valid;
    sq_tag_t         fwd_oldest;
    logic            read_memory;
  } merge_t;

  // First pass of a split access, waiting for the second
  typedef struct packed {
    logic            ok;
    logic [XLEN-1:0] word;
    logic            fwd_valid;
    sq_tag_t         fwd_oldest;
    logic            read_memory;
    logic            exc;
    exc_cause_e      cause;
    logic [XLEN-1:0] tval;
    mem_part_t       addr;
    pma_attr_e       attr;
    logic            dirty_wait;
  } hold_t;

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic killed(logic valid, rob_tag_t rob, flush_t flush);
    return valid && flush.valid && !rob_older(rob, flush.rob);
  endfunction

  function automatic logic crosses_word(logic [2:0] offset, mem_size_e size);
    return ({1'b0, offset} + (4'd1 << size)) > 4'd8;
  endfunction

  function automatic logic [7:0] pass_mask(mem_size_e size, logic [2:0] offset, logic part);
    logic [15:0] mask;
    mask = size_mask(size, offset);
    return part ? mask[15:8] : mask[7:0];
  endfunction

  function automatic logic [XLEN-1:0] load_format(logic [XLEN-1:0] data, mem_size_e size,
                                                  logic sign, logic fp);
    logic [XLEN-1:0] result;
    case (size)
      SIZE_1: begin
        if (fp) result = {{56{1'b1}}, data[7:0]};
        else if (sign) result = {{56{data[7]}}, data[7:0]};
        else result = {56'd0, data[7:0]};
      end
      SIZE_2: begin
        if (fp) result = {{48{1'b1}}, data[15:0]};
        else if (sign) result = {{48{data[15]}}, data[15:0]};
        else result = {48'd0, data[15:0]};
      end
      SIZE_4: begin
        if (fp) result = {{32{1'b1}}, data[31:0]};
        else if (sign) result = {{32{data[31]}}, data[31:0]};
        else result = {32'd0, data[31:0]};
      end
      default: result = data;
    endcase
    return result;
  endfunction

  localparam exc_cause_e CAUSE_PAGE = IS_STORE ? EXC_STORE_PAGE : EXC_LOAD_PAGE;
  localparam exc_cause_e CAUSE_ACCESS = IS_STORE ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
  localparam access_e ACCESS_KIND = IS_STORE ? ACCESS_STORE : ACCESS_LOAD;

  // ===========================================================================
  // S0: source select, address add, split
  // ===========================================================================
  pass_t next_q;
  pass_t next_d;
  logic  next_step_q;
  logic  next_step_d;
  logic  claim_q;
  logic  issue_ready_q;
  logic  issue_fire;
  logic  stall;
  pass_t s0;
  logic  kill0;

  assign issue_fire    = issue_valid_i && issue_ready_q;
  assign issue_ready_o = issue_ready_q;

  // A store re-issued by the SQ can meet the second pass of a split store or a
  // stall, and the store pipe has no retry path, so it waits here instead of
  // bouncing. Loads bounce and replay from the LQ.
  lq_replay_t replay_buf_q;
  lq_replay_t replay_buf_d;
  lq_replay_t replay;

  assign replay = (IS_STORE && replay_buf_q.valid) ? replay_buf_q : replay_i;

  always_comb begin
    s0 = '0;
    if (next_q.valid) begin
      s0 = next_q;
      if (next_step_q) begin
        s0.vaddr = {next_q.vaddr[XLEN-1:WORD_OFF_BITS] + 1'b1, {WORD_OFF_BITS{1'b0}}};
      end
    end else if (replay.valid) begin
      s0.valid  = 1'b1;
      s0.lq     = replay.lq;
      s0.sq     = replay.sq;
      s0.rob    = replay.rob;
      s0.dest   = replay.dest;
      s0.vaddr  = replay.vaddr;
      s0.offset = replay.vaddr[2:0];
      s0.size   = replay.size;
      s0.sign   = replay.sign;
      s0.fp     = replay.fp;
      s0.exc    = replay.exc;
      s0.cause  = replay.cause;
      s0.tval   = replay.tval;
      s0.split  = !replay.exc && crosses_word(replay.vaddr[2:0], replay.size);
    end else if (issue_fire) begin
      s0.valid = 1'b1;
      if (IS_STORE) begin
        s0.sq    = issue_sta_i.sq;
        s0.rob   = issue_sta_i.rob;
        s0.vaddr = issue_sta_i.base + {{(XLEN - 12) {issue_sta_i.offset[11]}}, issue_sta_i.offset};
        s0.size  = issue_sta_i.size;
      end else begin
        s0.lq = issue_load_i.lq;
        s0.sq = issue_load_i.sq;
        s0.rob = issue_load_i.rob;
        s0.dest = issue_load_i.dest;
        s0.vaddr = issue_load_i.base + {{(XLEN - 12) {issue_load_i.offset[11]}}, issue_load_i.offset};
        s0.size = issue_load_i.size;
        s0.sign = issue_load_i.sign;
        s0.fp = issue_load_i.fp;
      end
      s0.offset = s0.vaddr[2:0];
      s0.split  = crosses_word(s0.vaddr[2:0], s0.size);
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
      if (killed(replay_buf_d.valid, replay_buf_d.rob, flush_i)) begin
        replay_buf_d = '0;
      end
    end else begin
      replay_buf_d = '0;
    end
  end

  assign kill0 = killed(s0.valid, s0.rob, flush_i);

  always_comb begin
    next_d      = '0;
    next_step_d = 1'b0;
    if (s0.valid && !kill0) begin
      if (stall) begin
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
  // S1: DTLB, bank request, forwarding request
  // ===========================================================================
  pass_t       s1_q;
  logic        kill1;
  logic        s1_lookup;
  logic  [7:0] s1_mask;
  logic        s1_translated;
  wait_t       s1_wait;
  pass_t       s1_out;

  assign kill1             = killed(s1_q.valid, s1_q.rob, flush_i);
  assign s1_lookup         = s1_q.valid && !s1_q.bounce && !s1_q.exc;
  assign s1_mask           = pass_mask(s1_q.size, s1_q.offset, s1_q.part);

  assign dtlb_req_o.valid  = s1_lookup;
  assign dtlb_req_o.vaddr  = s1_q.vaddr;
  assign dtlb_req_o.access = ACCESS_KIND;
  assign dtlb_req_o.rob    = s1_q.rob;
  assign dtlb_req_o.lq     = s1_q.lq;

  // Outcome of the lookup and the bank request
  always_comb begin
    s1_out        = s1_q;
    s1_translated = 1'b0;
    s1_wait       = '{reason: WAIT_NONE, id: '0};
    if (s1_q.exc) begin
      s1_out.exc = 1'b1;
    end else if (s1_q.bounce) begin
      s1_wait.reason = WAIT_RETRY;
    end else if (dtlb_rsp_i.page_fault) begin
      s1_out.exc   = 1'b1;
      s1_out.cause = CAUSE_PAGE;
      s1_out.tval  = s1_q.vaddr;
    end else if (dtlb_rsp_i.access_fault) begin
      s1_out.exc   = 1'b1;
      s1_out.cause = CAUSE_ACCESS;
      s1_out.tval  = s1_q.vaddr;
    end else if (!dtlb_rsp_i.hit) begin
      s1_wait.reason = dtlb_rsp_i.no_slot ? WAIT_WALK_SLOT : WAIT_WALK;
      s1_wait.id     = WAIT_ID_BITS'(dtlb_rsp_i.walk_id);
    end else begin
      s1_translated     = 1'b1;
      s1_out.dirty_wait = IS_STORE && dtlb_rsp_i.dirty_wait;
      if (!IS_STORE && !dc_gnt_i) begin
        s1_wait.reason = WAIT_RETRY;
      end
    end
  end

  // The store pipe has no replay path, so a store that misses the DTLB stays in
  // S1 and looks up again every cycle until it hits or faults.
  if (IS_STORE) begin : g_store_stall
    assign stall = s1_q.valid && !kill1 && !s1_q.exc && (s1_wait.reason != WAIT_NONE);
  end else begin : g_no_stall
    assign stall = 1'b0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_q <= '0;
    end else if (stall) begin
      s1_q <= s1_q;
    end else begin
      s1_q       <= s0;
      s1_q.valid <= s0.valid && !kill0;
    end
  end

  // ===========================================================================
  // S2: tag and forwarding results, PMP request
  // ===========================================================================
  pass_t                    s2_q;
  logic                     s2_translated_q;
  wait_t                    s2_wait_q;
  logic      [PPN_BITS-1:0] s2_ppn_q;
  logic                     kill2;
  logic      [         7:0] s2_mask;
  mem_part_t                s2_addr;
  logic      [         7:0] s2_sq_bytes;
  logic      [         7:0] s2_sb_bytes;
  logic      [         7:0] s2_dc_bytes;
  logic                     s2_block;
  logic                     s2_miss;
  wait_t                    s2_wait;
  logic                     s2_ok;
  merge_t                   s2_merge;
  logic                     wake_d;

  assign kill2            = killed(s2_q.valid, s2_q.rob, flush_i);
  assign s2_mask          = pass_mask(s2_q.size, s2_q.offset, s2_q.part);

  assign s2_addr.valid    = s2_translated_q;
  assign s2_addr.word     = {s2_ppn_q, s2_q.vaddr[PAGE_BITS-1:WORD_OFF_BITS]};
  assign s2_addr.mask     = s2_mask;

  // The second part always starts at offset 0, so a 4- or 8-byte check at the
  // word start covers exactly the 4-byte PMP granules it touches.
  assign pmp_req_o.valid  = s2_q.valid && s2_translated_q;
  assign pmp_req_o.paddr  = {s2_ppn_q, s2_q.vaddr[PAGE_BITS-1:0]};
  assign pmp_req_o.size   = !s2_q.part ? s2_q.size : (s2_mask[4] ? SIZE_8 : SIZE_4);
  assign pmp_req_o.access = ACCESS_KIND;

  // Byte sources: SQ over SB over cache
  assign s2_sq_bytes      = sq_fwd_i.mask & s2_mask;
  assign s2_sb_bytes      = sb_fwd_i.mask & s2_mask & ~s2_sq_bytes;
  assign s2_dc_bytes      = s2_mask & ~s2_sq_bytes & ~s2_sb_bytes;
  assign s2_block         = sq_fwd_i.block != FWD_BLOCK_NONE;
  assign s2_miss          = (s2_dc_bytes != 8'd0) && !dc_rsp_i.hit;

  always_comb begin
    s2_wait = s2_wait_q;
    if (!IS_STORE && s2_translated_q && !s2_q.exc && s2_wait_q.reason == WAIT_NONE && s2_block) begin
      s2_wait.reason = (sq_fwd_i.block == FWD_BLOCK_DATA) ? WAIT_STORE_DATA : WAIT_STORE_LEAVE;
      s2_wait.id     = WAIT_ID_BITS'(sq_fwd_i.block_sq.idx);
    end
  end

  assign s2_ok = s2_q.valid && s2_translated_q && !s2_q.exc && (s2_wait.reason == WAIT_NONE)
               && (IS_STORE || !s2_miss);

  assign s2_merge.sq_mask = s2_sq_bytes;
  assign s2_merge.sq_data = sq_fwd_i.data;
  assign s2_merge.sb_mask = s2_sb_bytes;
  assign s2_merge.sb_data = sb_fwd_i.data;
  assign s2_merge.dc_data = dc_rsp_i.data;
  assign s2_merge.fwd_valid = sq_fwd_i.src_valid && (s2_sq_bytes != 8'd0);
  assign s2_merge.fwd_oldest = sq_fwd_i.src_oldest;
  assign s2_merge.read_memory = (s2_sb_bytes | s2_dc_bytes) != 8'd0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s2_q            <= '0;
      s2_translated_q <= 1'b0;
      s2_wait_q       <= '{reason: WAIT_NONE, id: '0};
      s2_ppn_q        <= '0;
    end else begin
      s2_q            <= s1_out;
      s2_q.valid      <= s1_q.valid && !kill1 && !stall;
      s2_translated_q <= s1_translated;
      s2_wait_q       <= s1_wait;
      s2_ppn_q        <= dtlb_rsp_i.ppn;
    end
  end

  // ===========================================================================
  // S3: PMP result, merge, align, miss request
  // ===========================================================================
  pass_t                     s3_q;
  logic                      s3_translated_q;
  wait_t                     s3_wait_q;
  logic                      s3_miss_q;
  logic       [PPN_BITS-1:0] s3_ppn_q;
  merge_t                    s3_merge_q;
  logic                      wake_q;
  logic                      kill3;
  logic                      s3_access_fault;
  logic                      s3_exc;
  exc_cause_e                s3_cause;
  logic       [    XLEN-1:0] s3_tval;
  wait_t                     s3_wait;
  logic                      s3_ok;
  logic       [    XLEN-1:0] s3_word;
  mem_part_t                 s3_addr;
  hold_t                     hold_q;
  logic                      s3_first;
  logic                      s3_second;
  logic                      s3_final;

  assign kill3 = killed(s3_q.valid, s3_q.rob, flush_i);

  assign s3_addr.valid = s3_translated_q;
  assign s3_addr.word = {s3_ppn_q, s3_q.vaddr[PAGE_BITS-1:WORD_OFF_BITS]};
  assign s3_addr.mask = pass_mask(s3_q.size, s3_q.offset, s3_q.part);

  // I/O and unmapped regions fault until the uncached path exists
  assign s3_access_fault = s3_translated_q && (pmp_rsp_i.fault || pmp_rsp_i.attr != PMA_MEM);

  always_comb begin
    s3_exc   = s3_q.exc;
    s3_cause = s3_q.cause;
    s3_tval  = s3_q.tval;
    if (!s3_q.exc && s3_access_fault) begin
      s3_exc   = 1'b1;
      s3_cause = CAUSE_ACCESS;
      s3_tval  = s3_q.vaddr;
    end
  end

  assign miss_req_o.valid = !IS_STORE && s3_q.valid && s3_miss_q && !s3_exc && !kill3;
  assign miss_req_o.line  = {s3_ppn_q, s3_q.vaddr[PAGE_BITS-1:LINE_OFF_BITS]};
  assign miss_req_o.lq    = s3_q.lq;

  always_comb begin
    s3_wait = s3_wait_q;
    if (s3_exc) begin
      s3_wait = '{reason: WAIT_NONE, id: '0};
    end else if (s3_miss_q) begin
      s3_wait.id = WAIT_ID_BITS'(miss_rsp_i.id);
      case (miss_rsp_i.status)
        MISS_WAIT: s3_wait.reason = WAIT_MSHR;
        MISS_FULL: s3_wait.reason = WAIT_MSHR_FULL;
        default:   s3_wait.reason = WAIT_RETRY;
      endcase
    end
  end

  assign s3_ok = !s3_exc && !s3_miss_q && (s3_wait.reason == WAIT_NONE);

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (s3_merge_q.sq_mask[b]) s3_word[b*8+:8] = s3_merge_q.sq_data[b*8+:8];
      else if (s3_merge_q.sb_mask[b]) s3_word[b*8+:8] = s3_merge_q.sb_data[b*8+:8];
      else s3_word[b*8+:8] = s3_merge_q.dc_data[b*8+:8];
    end
  end

  // Pass roles: a lone pass, the first of a split pair, or the second
  assign s3_first  = s3_q.split && !s3_q.part;
  assign s3_second = s3_q.split && s3_q.part;
  assign s3_final  = !s3_first || !s3_ok;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (s3_q.valid && s3_first) begin
      hold_q.ok          <= s3_ok && !kill3;
      hold_q.word        <= s3_word;
      hold_q.fwd_valid   <= s3_merge_q.fwd_valid;
      hold_q.fwd_oldest  <= s3_merge_q.fwd_oldest;
      hold_q.read_memory <= s3_merge_q.read_memory;
      hold_q.exc         <= s3_exc;
      hold_q.cause       <= s3_cause;
      hold_q.tval        <= s3_tval;
      hold_q.addr        <= s3_addr;
      hold_q.dirty_wait  <= s3_q.dirty_wait;
      hold_q.attr        <= pmp_rsp_i.attr;
    end
  end

  // Wakeup: a lone load that passed S2, or the second pass once the first is through S3
  always_comb begin
    wake_d = 1'b0;
    if (!IS_STORE && s2_ok && !kill2) begin
      if (!s2_q.split) begin
        wake_d = 1'b1;
      end else if (s2_q.part) begin
        wake_d = s3_q.valid && s3_first && s3_ok && !kill3;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q            <= '0;
      s3_translated_q <= 1'b0;
      s3_wait_q       <= '{reason: WAIT_NONE, id: '0};
      s3_miss_q       <= 1'b0;
      s3_ppn_q        <= '0;
      s3_merge_q      <= '0;
      wake_q          <= 1'b0;
    end else begin
      s3_q <= s2_q;
      s3_q.valid <= s2_q.valid && !kill2;
      s3_translated_q <= s2_translated_q;
      s3_wait_q <= s2_wait;
      s3_miss_q       <= !IS_STORE && s2_q.valid && s2_translated_q && !s2_q.exc
                         && (s2_wait.reason == WAIT_NONE) && s2_miss;
      s3_ppn_q <= s2_ppn_q;
      s3_merge_q <= s2_merge;
      wake_q <= wake_d;
    end
  end

  // ===========================================================================
  // Role outputs
  // ===========================================================================
  if (!IS_STORE) begin : g_load
    logic                   use_hold;
    logic                   done_ok;
    logic                   done_exc;
    logic        [XLEN-1:0] raw_low;
    logic        [XLEN-1:0] raw_high;
    logic        [XLEN-1:0] aligned;
    writeback_t             writeback_q;
    completion_t            completion_q;
    lq_result_t             result_q;
    lq_result_t             result_d;

    // S1 requests
    assign dc_req_o.valid       = s1_lookup;
    assign dc_req_o.set         = s1_q.vaddr[PAGE_BITS-1:LINE_OFF_BITS];
    assign dc_req_o.bank        = s1_q.vaddr[LINE_OFF_BITS-1:WORD_OFF_BITS];

    assign fwd_req_o.valid      = s1_lookup;
    assign fwd_req_o.sq         = s1_q.sq;
    assign fwd_req_o.word_off   = s1_q.vaddr[PAGE_BITS-1:WORD_OFF_BITS];
    assign fwd_req_o.mask       = s1_mask;
    assign fwd_req_o.pred_valid = 1'b0;
    assign fwd_req_o.pred_sq    = '0;

    assign issue_upd_o.valid    = s1_q.valid && !s1_q.part && !s1_q.exc;
    assign issue_upd_o.lq       = s1_q.lq;
    assign issue_upd_o.dest     = s1_q.dest;
    assign issue_upd_o.vaddr    = s1_q.vaddr;
    assign issue_upd_o.size     = s1_q.size;
    assign issue_upd_o.sign     = s1_q.sign;
    assign issue_upd_o.fp       = s1_q.fp;

    // S2 outputs
    assign dc_ppn_o             = s2_ppn_q;
    assign fwd_ppn_o            = s2_ppn_q;

    assign probe_o.valid        = s2_q.valid && s2_translated_q;
    assign probe_o.lq           = s2_q.lq;
    assign probe_o.rob          = s2_q.rob;
    assign probe_o.part         = s2_q.part;
    assign probe_o.addr         = s2_addr;

    assign wakeup_o.valid       = wake_q;
    assign wakeup_o.dest        = s3_q.dest;

    // Align and extend
    assign use_hold             = s3_second;
    assign raw_low              = use_hold ? hold_q.word : s3_word;
    assign raw_high             = s3_word;
    assign aligned              = XLEN'({raw_high, raw_low} >> {s3_q.offset, 3'b000});

    // Outcome of the access as seen at the end of S3
    always_comb begin
      done_ok  = 1'b0;
      done_exc = 1'b0;
      if (s3_q.valid && !kill3) begin
        if (s3_second) begin
          done_ok  = hold_q.ok && s3_ok;
          done_exc = hold_q.ok && s3_exc;
        end else if (s3_final) begin
          done_ok  = s3_ok;
          done_exc = s3_exc;
        end
      end
    end

    // A pass that only records the second address reports WAIT_NONE, not completed
    always_comb begin
      result_d             = '0;
      // The second pass of a load whose first pass already completed with an
      // exception has nothing left to report
      result_d.valid       = s3_q.valid && !kill3 && !(s3_second && hold_q.exc);
      result_d.lq          = s3_q.lq;
      result_d.part        = s3_q.part;
      result_d.addr        = s3_addr;
      result_d.completed   = done_ok || done_exc;
      result_d.exc         = done_exc;
      result_d.cause       = s3_cause;
      result_d.tval        = s3_tval;
      result_d.fwd_valid   = s3_merge_q.fwd_valid;
      result_d.fwd_oldest  = s3_merge_q.fwd_oldest;
      result_d.read_memory = s3_merge_q.read_memory;
      if (s3_second) begin
        if (hold_q.ok) begin
          result_d.wait_reason = s3_wait.reason;
          result_d.wait_id     = s3_wait.id;
        end
        result_d.fwd_valid   = s3_merge_q.fwd_valid || hold_q.fwd_valid;
        result_d.read_memory = s3_merge_q.read_memory || hold_q.read_memory;
        if (!s3_merge_q.fwd_valid || (hold_q.fwd_valid && sq_older(
                hold_q.fwd_oldest, s3_merge_q.fwd_oldest
            ))) begin
          result_d.fwd_oldest = hold_q.fwd_oldest;
        end
      end else if (s3_final) begin
        result_d.wait_reason = s3_wait.reason;
        result_d.wait_id     = s3_wait.id;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        writeback_q  <= '0;
        completion_q <= '0;
        result_q     <= '0;
      end else begin
        writeback_q.valid  <= wake_q;
        writeback_q.cancel <= !done_ok;
        writeback_q.dest   <= s3_q.dest;
        writeback_q.rob    <= s3_q.rob;
        writeback_q.data   <= load_format(aligned, s3_q.size, s3_q.sign, s3_q.fp);

        completion_q.valid <= done_ok || done_exc;
        completion_q.rob   <= s3_q.rob;
        completion_q.exc   <= done_exc;
        completion_q.cause <= s3_cause;
        completion_q.tval  <= s3_tval;

        result_q <= result_d;
      end
    end

    assign writeback_o  = writeback_q;
    assign completion_o = completion_q;
    assign result_o     = result_q;
    assign sta_o        = '0;

    `TNL_ASSERT(replay_when_claimed, replay_i.valid |-> claim_q && !next_q.valid)
    `TNL_ASSERT(writeback_after_wakeup,
                wakeup_o.valid |=> writeback_o.valid && writeback_o.dest == $past(wakeup_o.dest))
    `TNL_ASSERT(writeback_only_after_wakeup, writeback_o.valid |-> $past(wakeup_o.valid))
    `TNL_ASSERT(
        data_completion_has_writeback,
        completion_o.valid && !completion_o.exc |-> writeback_o.valid && !writeback_o.cancel)
    `TNL_ASSERT(miss_needs_translation, miss_req_o.valid |-> s3_translated_q)

    logic unused_load_role;
    assign unused_load_role = ^{issue_sta_i, s3_q.sq, hold_q.dirty_wait, replay_buf_q, dc_rsp_i.way, dc_rsp_i.state, hold_q.exc,
                                hold_q.cause, hold_q.tval, hold_q.addr, hold_q.attr};
  end else begin : g_store
    sta_update_t sta;

    // Store role: one update per store, both parts for a split store
    always_comb begin
      sta = '0;
      sta.valid = s3_q.valid && !kill3 && !s3_first;
      sta.sq = s3_q.sq;
      sta.rob = s3_q.rob;
      sta.attr = pmp_rsp_i.attr;
      sta.size = s3_q.size;
      sta.vaddr = s3_second ? {s3_q.vaddr[XLEN-1:WORD_OFF_BITS] - 1'b1, s3_q.offset} : s3_q.vaddr;
      sta.dirty_wait = s3_q.dirty_wait || (s3_second && hold_q.dirty_wait);
      if (s3_second) begin
        sta.part0 = hold_q.addr;
        sta.part1 = s3_addr;
        if (hold_q.exc) begin
          sta.exc   = 1'b1;
          sta.cause = hold_q.cause;
          sta.tval  = hold_q.tval;
        end else begin
          sta.exc   = s3_exc;
          sta.cause = s3_cause;
          sta.tval  = s3_tval;
        end
      end else begin
        sta.part0 = s3_addr;
        sta.exc   = s3_exc;
        sta.cause = s3_cause;
        sta.tval  = s3_tval;
      end
      if (sta.exc) begin
        sta.part0.valid = 1'b0;
        sta.part1.valid = 1'b0;
      end
    end

    assign sta_o        = sta;
    assign dc_req_o     = '0;
    assign fwd_req_o    = '0;
    assign issue_upd_o  = '0;
    assign dc_ppn_o     = '0;
    assign fwd_ppn_o    = '0;
    assign probe_o      = '0;
    assign wakeup_o     = '0;
    assign writeback_o  = '0;
    assign completion_o = '0;
    assign result_o     = '0;

    `TNL_ASSERT(replay_when_claimed, replay_i.valid |-> claim_q)
    `TNL_ASSERT(replay_single, replay_i.valid |-> !replay_buf_q.valid)
    `TNL_ASSERT(store_translated, sta_o.valid && !sta_o.exc |-> sta_o.part0.valid)

    logic unused_store_role;
    assign unused_store_role = ^{issue_load_i, s2_addr, s3_final, replay_i, claim_q, dc_gnt_i, dc_rsp_i, sq_fwd_i,
                                 sb_fwd_i, miss_rsp_i, s1_mask, wake_q, s3_merge_q, hold_q.ok,
                                 hold_q.word, hold_q.fwd_valid, hold_q.fwd_oldest,
                                 hold_q.read_memory, hold_q.attr, s3_wait, s3_q.dest,
                                 s3_q.sign, s3_q.fp, s3_q.lq, s3_q.offset};
  end

  // ===========================================================================
  // Checks
  // ===========================================================================
  `TNL_ASSERT_KNOWN(issue_ready_known, issue_ready_o)
  `TNL_ASSERT(dtlb_rsp_onehot, dtlb_req_o.valid |-> $onehot({dtlb_rsp_i.hit, dtlb_rsp_i.miss,
                                                             dtlb_rsp_i.page_fault,
                                                             dtlb_rsp_i.access_fault}))
  `TNL_ASSERT(
      second_pass_follows_first,
      next_q.valid && next_step_q |-> s1_q.valid && s1_q.split && !s1_q.part && s1_q.rob == next_q.rob || kill1)
  `TNL_ASSERT(ready_low_for_second_pass, next_q.valid |-> !issue_ready_o)

  // Age checks on flush are done per stage; the commit pointer is used by the DTLB
  logic unused_common;
  assign unused_common = ^{PIPE_ID, commit_ptr_i, s3_q.bounce, issue_load_i.uop_type, replay.done, replay.wb,
                          replay.data};

endmodule
// verilator lint_on SYNCASYNCNET
