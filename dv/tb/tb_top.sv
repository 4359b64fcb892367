// =============================================================================
// tb_top.sv : top-level testbench and trace replay of tnl_top
// =============================================================================

module tb_top
  import tnl_pkg::*;
  import tnl_tb_pkg::*;
#(
  parameter int unsigned LQ_ENTRIES   = DEF_LQ_ENTRIES,
  parameter int unsigned SQ_ENTRIES   = DEF_SQ_ENTRIES,
  parameter int unsigned SB_ENTRIES   = DEF_SB_ENTRIES,
  parameter int unsigned LOAD_PIPES   = DEF_LOAD_PIPES,
  parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
  parameter int unsigned WBB_ENTRIES  = DEF_WBB_ENTRIES,
  parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
  parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS,
  parameter int unsigned DTLB_ENTRIES = DEF_DTLB_ENTRIES,
  parameter int unsigned PTW_WALKS    = DEF_PTW_WALKS,
  parameter int unsigned ROB_ENTRIES  = DEF_ROB_ENTRIES,
  parameter int unsigned PMP_ENTRIES  = DEF_PMP_ENTRIES,
  parameter int unsigned PMA_REGIONS  = DEF_PMA_REGIONS,
  parameter int unsigned LRSC_WINDOW  = DEF_LRSC_WINDOW
);

  localparam int unsigned PMP_SLOTS = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES;

  logic clk = 1'b0;

  always #5 clk = ~clk;

  tnl_tb_if bus (.clk_i(clk));

  // ===========================================================================
  // Design under test
  // ===========================================================================
  tnl_top #(
    .LQ_ENTRIES   (LQ_ENTRIES),
    .SQ_ENTRIES   (SQ_ENTRIES),
    .SB_ENTRIES   (SB_ENTRIES),
    .LOAD_PIPES   (LOAD_PIPES),
    .MSHR_ENTRIES (MSHR_ENTRIES),
    .WBB_ENTRIES  (WBB_ENTRIES),
    .DCACHE_WAYS  (DCACHE_WAYS),
    .DCACHE_SETS  (DCACHE_SETS),
    .DTLB_ENTRIES (DTLB_ENTRIES),
    .PTW_WALKS    (PTW_WALKS),
    .ROB_ENTRIES  (ROB_ENTRIES),
    .PMP_ENTRIES  (PMP_ENTRIES),
    .PMA_REGIONS  (PMA_REGIONS),
    .LRSC_WINDOW  (LRSC_WINDOW)
  ) u_dut (
    .clk_i               (clk),
    .rst_ni              (bus.rst_ni),
    .dispatch_valid_i    (bus.dispatch_valid),
    .dispatch_uop_i      (bus.dispatch_uop),
    .dispatch_lq_o       (bus.dispatch_lq),
    .dispatch_sq_o       (bus.dispatch_sq),
    .lq_free_o           (bus.lq_free),
    .sq_free_o           (bus.sq_free),
    .issue_load_valid_i  (bus.issue_load_valid[LOAD_PIPES-1:0]),
    .issue_load_i        (bus.issue_load[LOAD_PIPES-1:0]),
    .issue_load_ready_o  (bus.issue_load_ready[LOAD_PIPES-1:0]),
    .issue_sta_valid_i   (bus.issue_sta_valid),
    .issue_sta_i         (bus.issue_sta),
    .issue_sta_ready_o   (bus.issue_sta_ready),
    .issue_std_valid_i   (bus.issue_std_valid),
    .issue_std_i         (bus.issue_std),
    .issue_std_ready_o   (bus.issue_std_ready),
    .wakeup_o            (bus.wakeup[LOAD_PIPES-1:0]),
    .writeback_o         (bus.writeback[LOAD_PIPES-1:0]),
    .completion_o        (bus.completion[LOAD_PIPES:0]),
    .flush_request_o     (bus.flush_request),
    .commit_ptr_i        (bus.commit_ptr),
    .flush_valid_i       (bus.flush_valid),
    .flush_rob_i         (bus.flush_rob),
    .kill_i              (bus.kill),
    .nonint_o            (bus.nonint),
    .satp_i              (bus.satp),
    .priv_i              (bus.priv),
    .mxr_i               (bus.mxr),
    .sum_i               (bus.sum),
    .pmp_cfg_i           (bus.pmp_cfg[PMP_SLOTS-1:0]),
    .pmp_addr_i          (bus.pmp_addr[PMP_SLOTS-1:0]),
    .pma_i               (bus.pma[PMA_REGIONS-1:0]),
    .sfence_valid_i      (bus.sfence_valid),
    .sfence_i            (bus.sfence),
    .sfence_ready_o      (bus.sfence_ready),
    .walk_req_valid_o    (bus.walk_req_valid),
    .walk_req_ready_i    (bus.walk_req_ready),
    .walk_req_o          (bus.walk_req),
    .walk_rsp_valid_i    (bus.walk_rsp_valid),
    .walk_rsp_i          (bus.walk_rsp),
    .walk_sfence_valid_o (bus.walk_sfence_valid),
    .walk_sfence_o       (bus.walk_sfence),
    .l2_req_valid_o      (bus.l2_req_valid),
    .l2_req_ready_i      (bus.l2_req_ready),
    .l2_req_o            (bus.l2_req),
    .l2_rsp_valid_o      (bus.l2_rsp_valid),
    .l2_rsp_ready_i      (bus.l2_rsp_ready),
    .l2_rsp_o            (bus.l2_rsp),
    .l2_snp_valid_i      (bus.l2_snp_valid),
    .l2_snp_ready_o      (bus.l2_snp_ready),
    .l2_snp_i            (bus.l2_snp),
    .l2_gnt_valid_i      (bus.l2_gnt_valid),
    .l2_gnt_ready_o      (bus.l2_gnt_ready),
    .l2_gnt_i            (bus.l2_gnt),
    .l2_ack_out_valid_o  (bus.l2_ack_out_valid),
    .l2_ack_out_o        (bus.l2_ack_out),
    .l2_ack_in_valid_i   (bus.l2_ack_in_valid),
    .l2_ack_in_i         (bus.l2_ack_in),
    .bus_error_o         (bus.bus_error)
  );

  tnl_tb_sva #(
    .LQ_ENTRIES   (LQ_ENTRIES),
    .SQ_ENTRIES   (SQ_ENTRIES),
    .LOAD_PIPES   (LOAD_PIPES),
    .MSHR_ENTRIES (MSHR_ENTRIES),
    .PTW_WALKS    (PTW_WALKS)
  ) u_sva (
    .bus (bus)
  );

  // ===========================================================================
  // MSHR events for the reuse breakdown, DTLB lookups
  // ===========================================================================
  // The netlist of make gate-test has no internals to sample, so its reuse
  // split stays empty and it shows no lookup
`ifdef TNL_GATE_NETLIST
  assign bus.mshr_free        = '0;
  assign bus.mshr_alloc       = '0;
  assign bus.mshr_alloc_store = '0;
  assign bus.dtlb_req         = '0;
  assign bus.dtlb_rsp         = '0;
`else
  // Lookup ports
  always_comb begin
    bus.dtlb_req = '0;
    bus.dtlb_rsp = '0;
    for (int unsigned p = 0; p < LOAD_PIPES; p++) begin
      bus.dtlb_req[p] = u_dut.u_dtlb.req_i[p];
      bus.dtlb_rsp[p] = u_dut.u_dtlb.rsp_o[p];
    end
    bus.dtlb_req[MAX_PIPES] = u_dut.u_dtlb.req_i[LOAD_PIPES];
    bus.dtlb_rsp[MAX_PIPES] = u_dut.u_dtlb.rsp_o[LOAD_PIPES];
  end

  always_comb begin
    bus.mshr_free        = 32'(u_dut.u_mshr.free_now);
    bus.mshr_alloc       = '0;
    bus.mshr_alloc_store = '0;
    if (u_dut.u_mshr.head_take) begin
      bus.mshr_alloc[u_dut.u_mshr.head_id]       = 1'b1;
      bus.mshr_alloc_store[u_dut.u_mshr.head_id] = u_dut.u_mshr.head_entry.owners != '0;
    end
    for (int unsigned r = 0; r <= LOAD_PIPES; r++) begin
      if (u_dut.u_mshr.intake_kind[r] == tnl_mshr_pkg::INTAKE_ALLOC) begin
        bus.mshr_alloc[u_dut.u_mshr.intake_id[r]]       = 1'b1;
        bus.mshr_alloc_store[u_dut.u_mshr.intake_id[r]] = (r == 0);
      end
    end
  end

  // Resets that met a miss or ownership request waiting in the miss queue
  int unsigned resets_with_queue = 0;
  logic        queue_busy_q      = 1'b0;

  always @(posedge clk) begin
    logic busy;
    busy = 1'b0;
    for (int unsigned k = 0; k < DEF_MISS_QUEUE_ENTRIES; k++) busy |= u_dut.u_mshr.queue[k].valid;
    if (bus.rst_ni) begin
      queue_busy_q <= busy;
    end else if (queue_busy_q) begin
      resets_with_queue++;
      queue_busy_q <= 1'b0;
    end
  end

  final if (resets_with_queue != 0) $display("cover: %0d resets with requests in the miss queue", resets_with_queue);
`endif

  // ===========================================================================
  // Test selection
  // ===========================================================================
`ifndef TNL_GATE_NETLIST
  tnl_trace_pkg::tnl_trace_driver driver;
`endif

  initial begin
    tnl_tb_cfg   cfg;
    tnl_tb_tests env;
    string       name;
    string       path;
    int unsigned value;

    // Reset falls after time 0, so the asynchronous reset sees an edge
    bus.rst_ni           = 1'b1;
    bus.dispatch_valid   = '0;
    bus.dispatch_uop     = '0;
    bus.issue_load_valid = '0;
    bus.issue_load       = '0;
    bus.issue_sta_valid  = 1'b0;
    bus.issue_sta        = '0;
    bus.issue_std_valid  = 1'b0;
    bus.issue_std        = '0;
    bus.commit_ptr       = '0;
    bus.flush_valid      = 1'b0;
    bus.flush_rob        = '0;
    bus.kill             = 1'b0;
    bus.satp             = '0;
    bus.priv             = PRIV_M;
    bus.mxr              = 1'b0;
    bus.sum              = 1'b0;
    bus.pmp_cfg          = '0;
    bus.pmp_addr         = '0;
    bus.pma              = '0;
    bus.sfence_valid     = 1'b0;
    bus.sfence           = '0;
    bus.walk_req_ready   = 1'b0;
    bus.walk_rsp_valid   = 1'b0;
    bus.walk_rsp         = '0;
    bus.l2_req_ready     = 1'b0;
    bus.l2_rsp_ready     = 1'b0;
    bus.l2_snp_valid     = 1'b0;
    bus.l2_snp           = '0;
    bus.l2_gnt_valid     = 1'b0;
    bus.l2_gnt           = '0;
    bus.l2_ack_in_valid  = 1'b0;
    bus.l2_ack_in        = '0;
    #1 bus.rst_ni = 1'b0;

    cfg = new();
    cfg.lq_entries   = LQ_ENTRIES;
    cfg.sq_entries   = SQ_ENTRIES;
    cfg.load_pipes   = LOAD_PIPES;
    cfg.mshr_entries = MSHR_ENTRIES;
    cfg.wbb_entries  = WBB_ENTRIES;
    cfg.dcache_ways  = DCACHE_WAYS;
    cfg.dcache_sets  = DCACHE_SETS;
    cfg.ptw_walks    = PTW_WALKS;
    cfg.rob_entries  = ROB_ENTRIES;
    cfg.pmp_entries  = PMP_ENTRIES;
    cfg.pma_regions  = PMA_REGIONS;
    cfg.lrsc_window  = LRSC_WINDOW;
    if ($value$plusargs("seed=%d", value)) cfg.seed = value;
    if ($value$plusargs("max_cycles=%d", value)) cfg.max_cycles = value;
    if ($value$plusargs("ack_watch=%d", value)) cfg.ack_watch = value;
    trace = $test$plusargs("trace");

`ifndef TNL_GATE_NETLIST
    if ($value$plusargs("replay=%s", path)) begin
      replay(cfg, path);
    end else
`endif
    begin
      cfg.sb_entries = SB_ENTRIES;
      if (!$value$plusargs("test=%s", name)) name = "smoke";
      if ($value$plusargs("ops=%d", value)) cfg.ops = value;
      // Each test draws its own stream from the same seed
      value = cfg.seed;
      foreach (name[i]) value = value * 31 + name[i];
      rng_seed(value);
      $display("tb_top: test %s seed %0d, LQ %0d SQ %0d pipes %0d MSHR %0d ways %0d DTLB %0d",
               name, cfg.seed, LQ_ENTRIES, SQ_ENTRIES, LOAD_PIPES, MSHR_ENTRIES, DCACHE_WAYS, DTLB_ENTRIES);

      env = new(bus, cfg);
      env.run(name);
    end
  end

  // ===========================================================================
  // Trace replay
  // ===========================================================================
`ifndef TNL_GATE_NETLIST
  task automatic replay(tnl_tb_cfg cfg, string path);
    tnl_tb_env   env;
    string       name;
    int unsigned value;

    name = path;
    for (int i = path.len() - 1; i >= 0; i--) begin
      if (path[i] == "/") begin
        name = path.substr(i + 1, path.len() - 1);
        break;
      end
    end
    if (name.len() > 6 && name.substr(name.len() - 6, name.len() - 1) == ".trace") begin
      name = name.substr(0, name.len() - 7);
    end
    value = cfg.seed;
    foreach (name[i]) value = value * 31 + name[i];
    rng_seed(value);
    $display("tb_trace: %s seed %0d, LQ %0d SQ %0d pipes %0d MSHR %0d ways %0d", path, cfg.seed, LQ_ENTRIES,
             SQ_ENTRIES, LOAD_PIPES, MSHR_ENTRIES, DCACHE_WAYS);

    // Random core and L2 timing, with no other-hart writes, grant errors,
    // refused ownership or resets, because each of them changes what the
    // program reads
    cfg.set_random_traffic();
    cfg.virtual_rate    = 0;
    cfg.grant_error     = 0;
    cfg.ownership_error = 0;
    if ($value$plusargs("kill_rate=%d", value)) cfg.kill_rate = value;
    if ($value$plusargs("commit_rate=%d", value)) cfg.commit_rate = value;

    env    = new(bus, cfg);
    driver = new(env, name, $sformatf("seed %0d, LQ %0d SQ %0d pipes %0d MSHR %0d ways %0d", cfg.seed, LQ_ENTRIES,
                                      SQ_ENTRIES, LOAD_PIPES, MSHR_ENTRIES, DCACHE_WAYS));
    driver.run(path);
  endtask

  final if (driver != null) driver.report();
`endif

endmodule
