// =============================================================================
// tnl_io.sv : uncached loads and stores to I/O regions
// =============================================================================

`include "tnl_assert.svh"

module tnl_io
  import tnl_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    // ROB and order
    input  head_op_t head_op_i,
    input  rob_tag_t commit_ptr_i,
    input  flush_t   flush_i,
    input  logic     drained_i,
    output logic     nonint_o,
    output logic     drain_wait_o,

    // Result to the LQ head slot
    output head_result_t io_result_o,
    input  logic         io_result_ready_i,

    // Uncached requests through the MSHRs
    output io_req_t io_req_o,
    input  logic    io_req_ready_i,
    input  io_rsp_t io_rsp_i,

    // I/O store at the SB head
    input  io_store_t io_store_i,
    output logic      io_store_done_o
);

  // ===========================================================================
  // Helpers
  // ===========================================================================
  function automatic logic killed(flush_t flush, rob_tag_t rob);
    return flush.valid && !rob_older(rob, flush.rob);
  endfunction

  // The SB hands over one aligned store, so its mask is one naturally
  // aligned run of 1, 2, 4 or 8 bytes
  function automatic mem_size_e mask_size(logic [7:0] mask);
    case (mask)
      8'hff:                      return SIZE_8;
      8'h0f, 8'hf0:               return SIZE_4;
      8'h03, 8'h0c, 8'h30, 8'hc0: return SIZE_2;
      default:                    return SIZE_1;
    endcase
  endfunction

  function automatic logic [WORD_OFF_BITS-1:0] first_byte(logic [7:0] mask);
    logic [WORD_OFF_BITS-1:0] offset;
    offset = '0;
    for (int b = 7; b >= 0; b--) begin
      if (mask[b]) begin
        offset = WORD_OFF_BITS'(b);
      end
    end
    return offset;
  endfunction

  function automatic logic [XLEN-1:0] extend(logic [XLEN-1:0] word,
                                             logic [WORD_OFF_BITS-1:0] offset, mem_size_e size,
                                             logic sign, logic fp);
    logic [XLEN-1:0] shifted;
    logic            fill;
    shifted = word >> (8 * offset);
    case (size)
      SIZE_1: begin
        fill = fp || (sign && shifted[7]);
        return {{56{fill}}, shifted[7:0]};
      end
      SIZE_2: begin
        fill = fp || (sign && shifted[15]);
        return {{48{fill}}, shifted[15:0]};
      end
      SIZE_4: begin
        fill = fp || (sign && shifted[31]);
        return {{32{fill}}, shifted[31:0]};
      end
      default: return shifted;
    endcase
  endfunction

  // ===========================================================================
  // State
  // ===========================================================================
  io_req_t                      req_q;
  logic                         busy_q;
  io_op_e                       busy_op_q;
  logic                         load_live_q;
  logic                         arm_q;
  lq_tag_t                      load_lq_q;
  rob_tag_t                     load_rob_q;
  logic         [PREG_BITS-1:0] load_dest_q;
  logic         [     XLEN-1:0] load_vaddr_q;
  mem_size_e                    load_size_q;
  logic                         load_sign_q;
  logic                         load_fp_q;
  head_result_t                 result_q;
  logic                         store_done_q;
  logic                         drain_wait_q;

  // ===========================================================================
  // Start of an access
  // ===========================================================================
  // One access is outstanding at a time. A load is sent only while it is the
  // oldest uncommitted op, the block is drained and no earlier I/O load is
  // still waiting to commit, so the head op shown again after its result can
  // never be sent twice.
  logic                         head_io;
  logic                         head_alive;
  logic                         start_arm;
  logic                         start_load;
  logic                         start_store;

  assign head_io = head_op_i.valid && head_op_i.io && (head_op_i.uop_type == UOP_LOAD)
                && (head_op_i.rob == commit_ptr_i);
  assign head_alive = head_io && !killed(flush_i, head_op_i.rob) && !load_live_q;

  // The cycle of a done pulse still shows the store that was just answered
  assign start_store = io_store_i.valid && !busy_q && !store_done_q;
  assign start_arm = head_alive && drained_i && !busy_q && !start_store && !arm_q;
  assign start_load = arm_q && head_alive && drained_i && !busy_q && !start_store;

  // ===========================================================================
  // Response
  // ===========================================================================
  logic response;
  logic read_data;
  logic write_ack;

  assign response  = io_rsp_i.valid && busy_q && !req_q.valid;
  assign read_data = response && (busy_op_q == IO_READ);
  assign write_ack = response && (busy_op_q == IO_WRITE);

  // ===========================================================================
  // Registers
  // ===========================================================================
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      req_q        <= '0;
      busy_q       <= 1'b0;
      busy_op_q    <= IO_READ;
      load_live_q  <= 1'b0;
      arm_q        <= 1'b0;
      load_lq_q    <= '0;
      load_rob_q   <= '0;
      load_dest_q  <= '0;
      load_vaddr_q <= '0;
      load_size_q  <= SIZE_1;
      load_sign_q  <= 1'b0;
      load_fp_q    <= 1'b0;
      result_q     <= '0;
      store_done_q <= 1'b0;
      drain_wait_q <= 1'b0;
    end else begin
      // Request held until taken
      if (req_q.valid && io_req_ready_i) begin
        req_q.valid <= 1'b0;
      end

      if (start_store) begin
        req_q.valid <= 1'b1;
        req_q.op    <= IO_WRITE;
        req_q.addr  <= {io_store_i.word, first_byte(io_store_i.mask)};
        req_q.size  <= mask_size(io_store_i.mask);
        req_q.mask  <= io_store_i.mask;
        req_q.data  <= io_store_i.data;
        busy_q      <= 1'b1;
        busy_op_q   <= IO_WRITE;
      end

      // The window opens one cycle ahead of the send, so a kill that the core
      // issues before it has seen nonint_o still finds nothing sent.
      if (start_arm) begin
        arm_q <= 1'b1;
      end else if (arm_q && !(head_alive && drained_i)) begin
        arm_q <= 1'b0;
      end

      if (start_load) begin
        arm_q        <= 1'b0;
        req_q.valid  <= 1'b1;
        req_q.op     <= IO_READ;
        req_q.addr   <= {head_op_i.word, head_op_i.vaddr[WORD_OFF_BITS-1:0]};
        req_q.size   <= head_op_i.size;
        req_q.mask   <= head_op_i.mask;
        req_q.data   <= '0;
        busy_q       <= 1'b1;
        busy_op_q    <= IO_READ;
        load_live_q  <= 1'b1;
        load_lq_q    <= head_op_i.lq;
        load_rob_q   <= head_op_i.rob;
        load_dest_q  <= head_op_i.dest;
        load_vaddr_q <= head_op_i.vaddr;
        load_size_q  <= head_op_i.size;
        load_sign_q  <= head_op_i.sign;
        load_fp_q    <= head_op_i.fp;
      end

      // The load stays non-interruptible until the commit pointer passes it.
      // A flush that removes it anyway leaves the bus access to finish and
      // drops its data.
      if (load_live_q && (rob_older(load_rob_q, commit_ptr_i) || killed(flush_i, load_rob_q))) begin
        load_live_q <= 1'b0;
      end

      // ReadData becomes the head result, WriteAck frees the SB entry
      if (response) begin
        busy_q <= 1'b0;
      end
      store_done_q <= write_ack;

      if (result_q.valid && (io_result_ready_i || killed(flush_i, result_q.rob))) begin
        result_q.valid <= 1'b0;
      end
      if (read_data && load_live_q && !killed(flush_i, load_rob_q)) begin
        result_q.valid <= 1'b1;
        result_q.lq <= load_lq_q;
        result_q.rob <= load_rob_q;
        result_q.dest <= load_dest_q;
        result_q.wb <= !io_rsp_i.error;
        result_q.data <= extend(
            io_rsp_i.data, load_vaddr_q[WORD_OFF_BITS-1:0], load_size_q, load_sign_q, load_fp_q
        );
        result_q.exc <= io_rsp_i.error;
        result_q.cause <= EXC_LOAD_ACCESS;
        result_q.tval <= load_vaddr_q;
      end

      // Urgent drain while a sendable I/O load waits on the SB
      drain_wait_q <= head_alive && !drained_i;
    end
  end

  // ===========================================================================
  // Outputs
  // ===========================================================================
  assign io_req_o        = req_q;
  assign io_result_o     = result_q;
  assign io_store_done_o = store_done_q;
  assign nonint_o        = load_live_q || arm_q;
  assign drain_wait_o    = drain_wait_q;

  logic unused_head;
  assign unused_head = ^{head_op_i.amo_op, head_op_i.aq, head_op_i.rl, head_op_i.fence_pred,
                         head_op_i.fence_succ, head_op_i.sq, io_rsp_i.op};

  // ===========================================================================
  // Assertions
  // ===========================================================================
  logic result_waiting;
  logic store_mask_legal;
  logic window_held;

  // A flush may withdraw a result that waits for the LQ
  assign result_waiting = io_result_o.valid && !io_result_ready_i && !killed(
      flush_i, io_result_o.rob
  );
  // Once open, the window of a load ends only by its commit or its removal
  assign window_held = (arm_q && !killed(flush_i, head_op_i.rob))
                    || (load_live_q && !rob_older(load_rob_q, commit_ptr_i)
                        && !killed(flush_i, load_rob_q));
  assign store_mask_legal = io_store_i.mask inside {8'h01, 8'h02, 8'h04, 8'h08, 8'h10, 8'h20, 8'h40,
                                                    8'h80, 8'h03, 8'h0c, 8'h30, 8'hc0, 8'h0f, 8'hf0,
                                                    8'hff};

  `TNL_ASSERT_HANDSHAKE(a_req_handshake, io_req_o.valid, io_req_ready_i, io_req_o)
  `TNL_ASSERT(a_result_handshake, result_waiting |=> (io_result_o.valid && $stable(io_result_o)))
  `TNL_ASSERT(a_one_outstanding, io_req_o.valid |-> busy_q)
  `TNL_ASSERT(a_rsp_expected, io_rsp_i.valid |-> (busy_q && !req_q.valid))
  `TNL_ASSERT(a_rsp_kind, io_rsp_i.valid |-> (io_rsp_i.op == busy_op_q))
  `TNL_ASSERT(a_no_double_start, !(start_load && start_store))
  `TNL_ASSERT(a_store_mask_aligned, io_store_i.valid |-> store_mask_legal)
  `TNL_ASSERT(a_result_while_live, io_result_o.valid |-> load_live_q)
  `TNL_ASSERT(a_window_held, window_held |=> nonint_o)
  `TNL_ASSERT_KNOWN(a_req_valid_known, io_req_o.valid)
  `TNL_ASSERT_KNOWN(a_result_valid_known, io_result_o.valid)
  `TNL_COVER(c_kill_after_send, load_live_q && busy_q && killed(flush_i, load_rob_q))
  `TNL_COVER(c_store_then_load, store_done_q && head_io)
  `TNL_COVER(c_arm_after_drain, drain_wait_q && start_arm)

endmodule
