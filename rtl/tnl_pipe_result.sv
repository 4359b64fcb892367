// =============================================================================
// tnl_pipe_result.sv : S3 permission, merge and align, writeback
// =============================================================================

`include "tnl_assert.svh"

module tnl_pipe_result
  import tnl_pkg::*;
#(
    parameter bit IS_STORE = 1'b0
) (
    input logic   clk_i,
    input logic   rst_ni,
    input flush_t flush_i,

    // From S2
    input  pipe_lookup_t lookup_i,
    output logic         first_ok_o,

    // PMP and PMA result
    input pmp_rsp_t pmp_rsp_i,

    // Misses
    output miss_req_t miss_req_o,
    input  miss_rsp_t miss_rsp_i,

    // LQ and SQ
    input  logic        cancel_i,
    output lq_result_t  result_o,
    output sta_update_t sta_o,

    // Results
    output wakeup_t     wakeup_o,
    output writeback_t  writeback_o,
    output completion_t completion_o
);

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
    logic            dirty_wait;
  } hold_t;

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

  // ===========================================================================
  // S3 register and pass roles
  // ===========================================================================
  pipe_lookup_t s3_q;
  pipe_pass_t   s3;
  logic         kill3;
  logic         s3_load;
  logic         s3_head;
  logic         s3_first;
  logic         s3_second;
  logic         s3_final;
  mem_part_t    s3_addr;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s3_q <= '0;
    end else begin
      s3_q <= lookup_i;
    end
  end

  assign s3            = s3_q.pass;
  assign kill3         = pipe_killed(s3.valid, s3.rob, flush_i);
  assign s3_load       = !IS_STORE && s3.uop == UOP_LOAD && !s3.done;
  assign s3_head       = !IS_STORE && pipe_head_op(s3.uop) && !s3.done;
  assign s3_first      = s3.split && !s3.part;
  assign s3_second     = s3.split && s3.part;

  assign s3_addr.valid = s3_q.translated;
  assign s3_addr.word  = {s3_q.ppn, s3.vaddr[PAGE_BITS-1:WORD_OFF_BITS]};
  assign s3_addr.mask  = pipe_pass_mask(s3.size, s3.offset, s3.part);

  // ===========================================================================
  // S3: PMP and PMA outcome
  // ===========================================================================
  // An I/O region takes only naturally aligned loads and stores, and never an
  // AMO, LR or SC. An aligned I/O load goes to the ROB head.
  logic                  s3_io_region;
  logic                  s3_io_refused;
  logic                  s3_pmp_refused;
  logic                  s3_access_fault;
  logic                  s3_io;
  logic                  s3_exc;
  exc_cause_e            s3_cause;
  logic       [XLEN-1:0] s3_tval;

  assign s3_io_region    = pmp_rsp_i.attr == PMA_IO;
  assign s3_io_refused   = s3_io_region && (s3_head || pipe_misaligned(s3.offset, s3.size));
  assign s3_pmp_refused  = pmp_rsp_i.fault || pmp_rsp_i.attr == PMA_NONE;
  assign s3_access_fault = s3_q.translated && (s3_pmp_refused || s3_io_refused);
  assign s3_io           = s3_q.translated && s3_load && s3_io_region;

  always_comb begin
    s3_exc   = s3.exc;
    s3_cause = s3.cause;
    s3_tval  = s3.tval;
    if (!s3.exc && s3_access_fault) begin
      s3_exc = 1'b1;
      s3_cause = (IS_STORE || s3.uop inside {UOP_AMO, UOP_SC}) ? EXC_STORE_ACCESS : EXC_LOAD_ACCESS;
      s3_tval = s3.vaddr;
    end
  end

  // ===========================================================================
  // S3: wait reason and miss request
  // ===========================================================================
  wait_reason_e       s3_reason;
  logic         [6:0] s3_wait_id;
  logic               s3_ok;

  always_comb begin
    s3_reason  = s3_q.wait_reason;
    s3_wait_id = s3_q.wait_id;
    if (s3_exc) begin
      s3_reason  = WAIT_NONE;
      s3_wait_id = '0;
    end else if (s3_q.wait_reason == WAIT_NONE && (s3_head || s3_io)) begin
      s3_reason = WAIT_HEAD;
    end else if (s3_q.miss) begin
      s3_wait_id = 7'(miss_rsp_i.id);
      case (miss_rsp_i.status)
        MISS_WAIT: s3_reason = WAIT_MSHR;
        MISS_FULL: s3_reason = WAIT_MSHR_FULL;
        default:   s3_reason = WAIT_RETRY;
      endcase
    end else if (s3_load && cancel_i && s3_q.wait_reason == WAIT_NONE) begin
      // An older store wrote its address after this pass searched the SQ
      s3_reason = WAIT_RETRY;
    end
  end

  assign s3_ok            = !s3_exc && !s3_q.miss && (s3_reason == WAIT_NONE);

  assign miss_req_o.valid = !IS_STORE && s3.valid && s3_q.miss && !s3_exc && !s3_io && !kill3;
  assign miss_req_o.line  = {s3_q.ppn, s3.vaddr[PAGE_BITS-1:LINE_OFF_BITS]};
  assign miss_req_o.lq    = s3.lq;

  // ===========================================================================
  // S3: byte merge and split hold
  // ===========================================================================
  logic  [XLEN-1:0] s3_word;
  hold_t            hold_q;

  always_comb begin
    for (int b = 0; b < WORD_BYTES; b++) begin
      if (s3_q.merge.sq_mask[b]) s3_word[b*8+:8] = s3_q.merge.sq_data[b*8+:8];
      else if (s3_q.merge.sb_mask[b]) s3_word[b*8+:8] = s3_q.merge.sb_data[b*8+:8];
      else s3_word[b*8+:8] = s3_q.merge.dc_data[b*8+:8];
    end
  end

  assign s3_final   = !s3_first || !s3_ok;
  assign first_ok_o = s3.valid && s3_first && s3_ok && !kill3;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hold_q <= '0;
    end else if (s3.valid && s3_first) begin
      hold_q.ok          <= s3_ok && !kill3;
      hold_q.word        <= s3_word;
      hold_q.fwd_valid   <= s3_q.merge.fwd_valid;
      hold_q.fwd_oldest  <= s3_q.merge.fwd_oldest;
      hold_q.read_memory <= s3_q.merge.read_memory;
      hold_q.exc         <= s3_exc;
      hold_q.cause       <= s3_cause;
      hold_q.tval        <= s3_tval;
      hold_q.addr        <= s3_addr;
      hold_q.dirty_wait  <= s3.dirty_wait;
    end
  end

  // ===========================================================================
  // Role outputs
  // ===========================================================================
  if (!IS_STORE) begin : g_load
    logic                   done_ok;
    logic                   done_exc;
    logic        [XLEN-1:0] raw_low;
    logic        [XLEN-1:0] aligned;
    logic                   hold_older;
    writeback_t             writeback_q;
    completion_t            completion_q;
    lq_result_t             result_q;
    lq_result_t             result_d;

    // The registered flush can find a removed load already past S2 with its
    // wakeup raised, so the wakeup is dropped here with its writeback.
    assign wakeup_o.valid = s3_q.wake && !kill3;
    assign wakeup_o.dest  = s3.dest;

    // Align and extend
    assign raw_low        = s3_second ? hold_q.word : s3_word;
    assign aligned        = XLEN'({s3_word, raw_low} >> {s3.offset, 3'b000});

    // Outcome of the access as seen at the end of S3
    always_comb begin
      done_ok  = 1'b0;
      done_exc = 1'b0;
      if (s3.valid && !kill3) begin
        if (s3_second) begin
          done_ok  = hold_q.ok && s3_ok;
          done_exc = hold_q.ok && s3_exc;
        end else if (s3_final) begin
          done_ok  = s3_ok;
          done_exc = s3_exc;
        end
      end
    end

    // The oldest forwarding source of a split load may come from either pass
    assign hold_older = hold_q.fwd_valid && sq_older(hold_q.fwd_oldest, s3_q.merge.fwd_oldest);

    // A pass that only records the second address reports WAIT_NONE, not
    // completed. The second pass of a load whose first pass already completed
    // with an exception has nothing left to report.
    always_comb begin
      result_d             = '0;
      result_d.valid       = s3.valid && !kill3 && !(s3_second && hold_q.exc);
      result_d.lq          = s3.lq;
      result_d.part        = s3.part;
      result_d.addr        = s3_addr;
      result_d.completed   = done_ok || done_exc;
      result_d.exc         = done_exc;
      result_d.cause       = s3_cause;
      result_d.tval        = s3_tval;
      result_d.fwd_valid   = s3_q.merge.fwd_valid;
      result_d.fwd_oldest  = s3_q.merge.fwd_oldest;
      result_d.read_memory = s3_q.merge.read_memory;
      result_d.io          = s3_io && s3_reason == WAIT_HEAD;
      if (s3_second) begin
        if (hold_q.ok) begin
          result_d.wait_reason = s3_reason;
          result_d.wait_id     = s3_wait_id;
        end
        result_d.fwd_valid   = s3_q.merge.fwd_valid || hold_q.fwd_valid;
        result_d.read_memory = s3_q.merge.read_memory || hold_q.read_memory;
        if (!s3_q.merge.fwd_valid || hold_older) begin
          result_d.fwd_oldest = hold_q.fwd_oldest;
        end
      end else if (s3_final) begin
        result_d.wait_reason = s3_reason;
        result_d.wait_id     = s3_wait_id;
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        writeback_q  <= '0;
        completion_q <= '0;
        result_q     <= '0;
      end else begin
        writeback_q.valid  <= s3_q.wake && !kill3;
        writeback_q.cancel <= !done_ok;
        writeback_q.dest   <= s3.dest;
        writeback_q.rob    <= s3.rob;
        writeback_q.data   <= s3.done ? s3.vaddr : load_format(aligned, s3.size, s3.sign, s3.fp);

        completion_q.valid <= done_ok || done_exc;
        completion_q.rob   <= s3.rob;
        completion_q.exc   <= done_exc;
        completion_q.cause <= s3_cause;
        completion_q.tval  <= s3_tval;

        result_q           <= result_d;
      end
    end

    assign writeback_o  = writeback_q;
    assign completion_o = completion_q;
    assign result_o     = result_q;
    assign sta_o        = '0;

    `TNL_ASSERT(writeback_after_wakeup,
                wakeup_o.valid |=> writeback_o.valid && writeback_o.dest == $past(wakeup_o.dest))
    `TNL_ASSERT(writeback_only_after_wakeup, writeback_o.valid |-> $past(wakeup_o.valid))
    `TNL_ASSERT(data_completion_has_writeback,
                completion_o.valid && !completion_o.exc && !$past(
                    s3.done && !s3.wb
                ) |-> writeback_o.valid && !writeback_o.cancel)
    `TNL_ASSERT(miss_needs_translation, miss_req_o.valid |-> s3_q.translated)
    `TNL_ASSERT(io_waits_at_head, result_o.io |-> result_o.wait_reason == WAIT_HEAD)
    `TNL_ASSERT(head_op_never_completes_in_pipe, s3.valid && s3_head && !kill3 |-> !done_ok)

    logic unused_load_role;
    assign unused_load_role = ^{s3.sq, s3.bounce, hold_q.dirty_wait, hold_q.cause, hold_q.tval,
                                hold_q.addr};
  end else begin : g_store
    sta_update_t sta;

    // One update per store, both parts for a split store
    always_comb begin
      sta            = '0;
      sta.valid      = s3.valid && !kill3 && !s3_first;
      sta.sq         = s3.sq;
      sta.rob        = s3.rob;
      sta.attr       = pmp_rsp_i.attr;
      sta.size       = s3.size;
      sta.vaddr      = s3_second ? {s3.vaddr[XLEN-1:WORD_OFF_BITS] - 1'b1, s3.offset} : s3.vaddr;
      sta.dirty_wait = s3.dirty_wait || (s3_second && hold_q.dirty_wait);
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
    assign wakeup_o     = '0;
    assign writeback_o  = '0;
    assign completion_o = '0;
    assign result_o     = '0;

    `TNL_ASSERT(store_translated, sta_o.valid && !sta_o.exc |-> sta_o.part0.valid)
    `TNL_ASSERT(misaligned_io_store_faults,
                sta_o.valid && !sta_o.exc && sta_o.attr == PMA_IO |-> !sta_o.part1.valid)

    logic unused_store_role;
    assign unused_store_role = ^{s3_final, s3_wait_id, s3_q.wake, s3_q.merge, s3_word, hold_q.ok,
                                 hold_q.word, hold_q.fwd_valid, hold_q.fwd_oldest,
                                 hold_q.read_memory, miss_rsp_i, cancel_i, s3.dest, s3.sign, s3.fp, s3.lq,
                                 s3.bounce, s3.done, s3.wb};
  end

endmodule
