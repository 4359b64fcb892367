// =============================================================================
// tb_mp.sv : four tnl_top harts sharing one L2 home
// =============================================================================

module tb_mp
  import tnl_pkg::*;
  import tnl_tb_pkg::*;
  import tnl_mp_pkg::*;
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

  virtual tnl_tb_if hart_vif[MP_HARTS];

  // ===========================================================================
  // Harts
  // ===========================================================================
  for (genvar h = 0; h < MP_HARTS; h++) begin : g_hart
    tnl_tb_if bus (.clk_i(clk));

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

    // The reset starts high so that every instance sees a falling edge before the first clock
    initial begin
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
      bus.window_fault_kill = 1'b0;
      hart_vif[h]          = bus;
      #1 bus.rst_ni = 1'b0;
    end
  end

  // ===========================================================================
  // Test selection
  // ===========================================================================
  initial begin
    tnl_tb_cfg   cfg;
    tnl_mp_env   env;
    string       name;
    string       path;
    string       choice;
    int unsigned value;
    int unsigned iterations = 200;

    #2;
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
    cfg.ops          = 1500;
    cfg.max_cycles   = 2000000;
    if (!$value$plusargs("test=%s", name)) name = "random";
    if ($value$plusargs("seed=%d", value)) cfg.seed = value;
    if ($value$plusargs("ops=%d", value)) cfg.ops = value;
    if ($value$plusargs("iterations=%d", value)) iterations = value;
    if ($value$plusargs("max_cycles=%d", value)) cfg.max_cycles = value;
    if ($value$plusargs("ack_watch=%d", value)) cfg.ack_watch = value;
    trace = $test$plusargs("trace");
    if ($value$plusargs("litmus=%s", path)) name = "litmus";
    value = cfg.seed;
    foreach (name[i]) value = value * 31 + name[i];
    foreach (path[i]) value = value * 31 + path[i];
    rng_seed(value);
    $display("tb_mp: test %s seed %0d, %0d harts, LQ %0d SQ %0d pipes %0d MSHR %0d ways %0d",
             name, cfg.seed, MP_HARTS, LQ_ENTRIES, SQ_ENTRIES, LOAD_PIPES, MSHR_ENTRIES, DCACHE_WAYS);

    env = new(hart_vif, cfg);
    env.litmus_path = path;
    if ($value$plusargs("instances=%d", value)) env.litmus_instances = value;
    if ($value$plusargs("warm=%s", choice)) env.warm_choice = choice;
    if ($value$plusargs("start=%s", choice)) env.start_choice = choice;
    if ($value$plusargs("hold=%d", value)) env.hold_rate = value;
    if ($value$plusargs("prestore=%d", value)) env.prestore_rate = value;
    if ($value$plusargs("grant_error=%d", value)) begin
      env.refusal_rate  = value;
      env.every_refusal = (value != 0);
    end
    if ($value$plusargs("io_error=%d", value)) env.io_refusal_rate = value;
    if ($value$plusargs("burst=%d", value)) env.burst_rate = value;
    if ($value$plusargs("cross_order=%d", value)) env.cross_order = (value != 0);
    if ($value$plusargs("cross_spread=%d", value)) env.cross_spread = value;
    if ($value$plusargs("cross_jitter=%d", value)) env.cross_jitter = value;
    env.run(name, iterations);
  end

endmodule
