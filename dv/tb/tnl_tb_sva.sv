// =============================================================================
// tnl_tb_sva.sv : concurrent assertions on the tnl_top ports
// =============================================================================

module tnl_tb_sva
  import tnl_pkg::*;
  import tnl_tb_pkg::*;
#(
  parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
  parameter int unsigned SQ_ENTRIES   = DEF_SQ_ENTRIES,
  parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
  parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
  parameter int unsigned PTW_WALKS    = DEF_PTW_WALKS
) (
  tnl_tb_if bus
);

  logic clk_i;
  logic rst_ni;

  assign clk_i  = bus.clk_i;
  assign rst_ni = bus.rst_ni;

  // ===========================================================================
  // Helper terms
  // ===========================================================================
  logic [LOAD_PIPES-1:0] wakeup_valid;
  logic [LOAD_PIPES-1:0] writeback_valid;
  logic [LOAD_PIPES:0]   completion_valid;
  logic                  outputs_quiet;
  logic [2:0]            lq_takers;
  logic [2:0]            sq_takers;
  logic                  rob_order;
  logic                  rsp_fire;
  logic                  rsp_data_message;
  logic                  rsp_middle_q;
  l2_rsp_t               rsp_head_q;
  logic                  head_fault;
  logic                  head_flushed;
  logic                  head_fault_q;
  rob_tag_t              head_fault_rob_q;

  always_comb begin
    for (int p = 0; p < LOAD_PIPES; p++) begin
      wakeup_valid[p]    = bus.wakeup[p].valid;
      writeback_valid[p] = bus.writeback[p].valid;
    end
    for (int p = 0; p <= LOAD_PIPES; p++) completion_valid[p] = bus.completion[p].valid;
  end

  assign outputs_quiet = bus.lq_free == 0 && bus.sq_free == 0 &&
                         bus.issue_load_ready[LOAD_PIPES-1:0] == 0 && !bus.issue_sta_ready && !bus.issue_std_ready &&
                         wakeup_valid == 0 && writeback_valid == 0 && completion_valid == 0 &&
                         !bus.flush_request.valid && !bus.walk_req_valid && !bus.walk_sfence_valid &&
                         !bus.sfence_ready && !bus.l2_req_valid && !bus.l2_rsp_valid && !bus.l2_ack_out_valid && !bus.l2_snp_ready &&
                         !bus.l2_gnt_ready && !bus.bus_error.valid && !bus.nonint;

  always_comb begin
    lq_takers = '0;
    sq_takers = '0;
    rob_order = 1'b1;
    for (int k = 0; k < DISPATCH_WIDTH; k++) begin
      if (bus.dispatch_valid[k]) begin
        if (bus.dispatch_uop[k].uop_type != UOP_STORE) lq_takers++;
        if (bus.dispatch_uop[k].uop_type inside {UOP_STORE, UOP_AMO, UOP_SC}) sq_takers++;
        for (int j = k + 1; j < DISPATCH_WIDTH; j++) begin
          if (bus.dispatch_valid[j] && !rob_older(bus.dispatch_uop[k].rob, bus.dispatch_uop[j].rob)) rob_order = 1'b0;
        end
      end
    end
  end

  assign rsp_fire         = bus.l2_rsp_valid && bus.l2_rsp_ready;
  assign rsp_data_message = bus.l2_rsp.op == RSP_WRITEBACK || (bus.l2_rsp.op == RSP_SNOOP && bus.l2_rsp.has_data);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_middle_q <= 1'b0;
      rsp_head_q   <= '0;
    end else if (rsp_fire) begin
      rsp_middle_q <= !rsp_middle_q && rsp_data_message;
      rsp_head_q   <= bus.l2_rsp;
    end
  end

  // Fault of the op at the ROB head that may end its window, kept until a kill
  // or a flush removes it: the load access fault of an I/O load, and the store
  // page or access fault of a store, AMO or SC after its store-type walk
  always_comb begin
    head_fault = 1'b0;
    for (int p = 0; p <= LOAD_PIPES; p++) begin
      if (bus.completion[p].valid && bus.completion[p].exc && bus.completion[p].rob == bus.commit_ptr &&
          (bus.completion[p].cause inside {EXC_STORE_PAGE, EXC_STORE_ACCESS} ||
           (p < LOAD_PIPES && bus.completion[p].cause == EXC_LOAD_ACCESS))) begin
        head_fault = 1'b1;
      end
    end
  end

  // Judge a flush by the head's tag, not the kept one, because the kept tag is
  // stale until the head faults and a flush of younger ops can come in the
  // cycle of the fault
  assign head_flushed = bus.flush_valid && !rob_older(bus.commit_ptr, bus.flush_rob);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_fault_q     <= 1'b0;
      head_fault_rob_q <= '0;
    end else if (bus.kill || head_flushed) begin
      head_fault_q <= 1'b0;
    end else if (head_fault) begin
      head_fault_q     <= 1'b1;
      head_fault_rob_q <= bus.commit_ptr;
    end else if (bus.commit_ptr != head_fault_rob_q) begin
      head_fault_q <= 1'b0;
    end
  end

  // ===========================================================================
  // Reset
  // ===========================================================================
  a_reset_quiet: assert property (@(posedge clk_i) !rst_ni |-> outputs_quiet)
    else tb_fail("SVA a_reset_quiet: a valid, ready or free count is active during reset");

  a_first_cycle_quiet: assert property (@(posedge clk_i) $rose(rst_ni) |-> outputs_quiet)
    else tb_fail("SVA a_first_cycle_quiet: an output left its reset value in the first cycle after reset");

  a_counts_after_reset: assert property (@(posedge clk_i) disable iff (!rst_ni)
    $rose(rst_ni) |=> (bus.lq_free == LQ_ENTRIES && bus.sq_free == SQ_ENTRIES && bus.l2_snp_ready))
    else tb_fail("SVA a_counts_after_reset: free counts or SNP ready not up in the second cycle after reset");

  a_gnt_ready: assert property (@(posedge clk_i) disable iff (!rst_ni) $past(rst_ni) |-> bus.l2_gnt_ready)
    else tb_fail("SVA a_gnt_ready: l2_gnt_ready_o low out of reset");

  // ===========================================================================
  // Dispatch, kept by the testbench
  // ===========================================================================
  a_dispatch_fits: assert property (@(posedge clk_i) lq_takers <= bus.lq_free && sq_takers <= bus.sq_free)
    else tb_fail("SVA a_dispatch_fits: the core model dispatched beyond the free counts");

  a_no_dispatch_on_flush: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.flush_valid || bus.kill) |-> bus.dispatch_valid == 0)
    else tb_fail("SVA a_no_dispatch_on_flush: dispatch in a flush cycle");

  a_dispatch_order: assert property (@(posedge clk_i) disable iff (!rst_ni) rob_order)
    else tb_fail("SVA a_dispatch_order: dispatch slots out of ROB order");

  a_free_bounds: assert property (@(posedge clk_i) disable iff (!rst_ni) bus.lq_free <= LQ_ENTRIES && bus.sq_free <= SQ_ENTRIES)
    else tb_fail($sformatf("SVA a_free_bounds: lq_free_o %0d sq_free_o %0d above the queue sizes", bus.lq_free, bus.sq_free));

  // ===========================================================================
  // Wakeup and writeback
  // ===========================================================================
  for (genvar p = 0; p < LOAD_PIPES; p++) begin : g_pipe
    a_wakeup_closed: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus.wakeup[p].valid |=> (bus.writeback[p].valid && bus.writeback[p].dest == $past(bus.wakeup[p].dest)))
      else tb_fail($sformatf("SVA a_wakeup_closed: wakeup on pipe %0d not followed by its writeback or cancel", p));

    a_writeback_woken: assert property (@(posedge clk_i) disable iff (!rst_ni)
      bus.writeback[p].valid |-> $past(bus.wakeup[p].valid))
      else tb_fail($sformatf("SVA a_writeback_woken: writeback on pipe %0d without a wakeup", p));

  end

  // ===========================================================================
  // Valid/ready channels
  // ===========================================================================
  a_req_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_req_valid && !bus.l2_req_ready) |=> (bus.l2_req_valid && $stable(bus.l2_req)))
    else tb_fail("SVA a_req_stable: REQ dropped or changed before it was taken");

  a_rsp_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_rsp_valid && !bus.l2_rsp_ready) |=> (bus.l2_rsp_valid && $stable(bus.l2_rsp)))
    else tb_fail("SVA a_rsp_stable: RSP dropped or changed before it was taken");

  a_walk_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.walk_req_valid && !bus.walk_req_ready) |=> (bus.walk_req_valid && $stable(bus.walk_req)))
    else tb_fail("SVA a_walk_stable: walk request dropped or changed before it was taken");

  a_snp_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_snp_valid && !bus.l2_snp_ready) |=> (bus.l2_snp_valid && $stable(bus.l2_snp)))
    else tb_fail("SVA a_snp_stable: the home changed a snoop before it was taken");

  a_gnt_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_gnt_valid && !bus.l2_gnt_ready) |=> (bus.l2_gnt_valid && $stable(bus.l2_gnt)))
    else tb_fail("SVA a_gnt_stable: the home changed a grant beat before it was taken");

  a_sfence_stable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.sfence_valid && !bus.sfence_ready) |=> (bus.sfence_valid && $stable(bus.sfence)))
    else tb_fail("SVA a_sfence_stable: the core changed sfence.vma before it completed");

  a_rsp_first_flit: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_fire && !rsp_middle_q) |-> (bus.l2_rsp.beat == 1'b0 && bus.l2_rsp.last == !rsp_data_message))
    else tb_fail("SVA a_rsp_first_flit: first RSP flit with wrong beat or last");

  a_rsp_contiguous: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (rsp_fire && rsp_middle_q) |-> (bus.l2_rsp.op == rsp_head_q.op && bus.l2_rsp.line == rsp_head_q.line &&
                                    bus.l2_rsp.id == rsp_head_q.id && bus.l2_rsp.snoop_id == rsp_head_q.snoop_id &&
                                    bus.l2_rsp.beat == 1'b1 && bus.l2_rsp.last == 1'b1))
    else tb_fail("SVA a_rsp_contiguous: another flit between the two flits of an RSP message");

  // ===========================================================================
  // Payload ranges and forwarding
  // ===========================================================================
  a_req_cacheable: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_req_valid && bus.l2_req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE}) |-> bus.l2_req.id < MSHR_ENTRIES)
    else tb_fail("SVA a_req_cacheable: MSHR id out of range on a cacheable REQ");

  a_req_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus.l2_req_valid |-> bus.l2_req.op inside {REQ_READ_SHARED, REQ_READ_UNIQUE, REQ_UPGRADE, REQ_READ_NOSNOOP, REQ_WRITE_NOSNOOP})
    else tb_fail("SVA a_req_op: undefined op on REQ");

  a_rsp_op: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus.l2_rsp_valid |-> bus.l2_rsp.op inside {RSP_SNOOP, RSP_WRITEBACK, RSP_EVICT})
    else tb_fail("SVA a_rsp_op: RSP carries a message other than a snoop response, WriteBack or Evict");

  a_ack_out_known: assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(bus.l2_ack_out_valid))
    else tb_fail("SVA a_ack_out_known: l2_ack_out_valid_o is unknown");

  a_walk_id: assert property (@(posedge clk_i) disable iff (!rst_ni) bus.walk_req_valid |-> bus.walk_req.id < PTW_WALKS)
    else tb_fail("SVA a_walk_id: walk id beyond PTW_WALKS");

  a_sfence_forward: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.sfence_valid && bus.sfence_ready) |-> (bus.walk_sfence_valid && bus.walk_sfence == bus.sfence))
    else tb_fail("SVA a_sfence_forward: sfence.vma completed without being forwarded to the walker");

  a_walk_sfence_pulse: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus.walk_sfence_valid |-> (bus.sfence_valid && bus.sfence_ready))
    else tb_fail("SVA a_walk_sfence_pulse: walk_sfence_valid_o outside an sfence.vma transfer");

  a_store_tval: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.completion[LOAD_PIPES].valid && !bus.completion[LOAD_PIPES].exc) |-> bus.completion[LOAD_PIPES].tval == 0)
    else tb_fail("SVA a_store_tval: store completion without exception has a tval");

  // A kill in the first cycle of the window cancels the op, so it is legal.
  // A later kill is legal only as the trap of the op that holds the window,
  // which the core model flags and the ports must show as a fault of the head
  // op: the load access fault of an I/O load, or the store fault of a store
  // or AMO whose store-type walk opened the window.
  a_nonint_no_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.nonint && $past(bus.nonint)) |-> (!bus.kill || (bus.window_fault_kill && head_fault_q)))
    else tb_fail("SVA a_nonint_no_kill: the core model killed while nonint_o was high");

  // The window opens three cycles ahead of the ReadNoSnoop, so a kill in its
  // first cycle finds nothing sent
  a_io_read_in_window: assert property (@(posedge clk_i) disable iff (!rst_ni)
    (bus.l2_req_valid && bus.l2_req.op == REQ_READ_NOSNOOP) |->
      (bus.nonint && $past(bus.nonint, 1) && $past(bus.nonint, 2) && $past(bus.nonint, 3)))
    else tb_fail("SVA a_io_read_in_window: ReadNoSnoop offered on REQ less than three cycles after nonint_o rose");

  a_window_fault_kill: assert property (@(posedge clk_i) disable iff (!rst_ni)
    bus.window_fault_kill |-> (bus.kill && head_fault_q))
    else tb_fail("SVA a_window_fault_kill: trap of the window op flagged without a kill or a fault of the head");

endmodule
