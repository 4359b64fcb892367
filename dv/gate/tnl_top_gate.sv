// =============================================================================
// tnl_top_gate.sv : layout-build netlist under the tnl_top name
// =============================================================================

module tnl_top
  import tnl_pkg::*;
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
    parameter int unsigned LRSC_WINDOW  = DEF_LRSC_WINDOW,
    // Derived
    localparam int unsigned PMP_SLOTS   = (PMP_ENTRIES == 0) ? 1 : PMP_ENTRIES
) (
    input logic clk_i,
    input logic rst_ni,

    // Dispatch
    input  logic          [DISPATCH_WIDTH-1:0] dispatch_valid_i,
    input  dispatch_uop_t [DISPATCH_WIDTH-1:0] dispatch_uop_i,
    output lq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_lq_o,
    output sq_tag_t       [DISPATCH_WIDTH-1:0] dispatch_sq_o,
    output logic          [   LQ_CNT_BITS-1:0] lq_free_o,
    output logic          [   SQ_CNT_BITS-1:0] sq_free_o,

    // Issue
    input  logic        [LOAD_PIPES-1:0] issue_load_valid_i,
    input  issue_load_t [LOAD_PIPES-1:0] issue_load_i,
    output logic        [LOAD_PIPES-1:0] issue_load_ready_o,
    input  logic                         issue_sta_valid_i,
    input  issue_sta_t                   issue_sta_i,
    output logic                         issue_sta_ready_o,
    input  logic                         issue_std_valid_i,
    input  issue_std_t                   issue_std_i,
    output logic                         issue_std_ready_o,

    // Results
    output wakeup_t        [LOAD_PIPES-1:0] wakeup_o,
    output writeback_t     [LOAD_PIPES-1:0] writeback_o,
    output completion_t    [  LOAD_PIPES:0] completion_o,
    output flush_request_t                  flush_request_o,

    // ROB control
    input  rob_tag_t commit_ptr_i,
    input  logic     flush_valid_i,
    input  rob_tag_t flush_rob_i,
    input  logic     kill_i,
    output logic     nonint_o,

    // Translation state
    input  satp_t                                            satp_i,
    input  priv_e                                            priv_i,
    input  logic                                             mxr_i,
    input  logic                                             sum_i,
    input  pmp_cfg_t    [  PMP_SLOTS-1:0]                    pmp_cfg_i,
    input  logic        [  PMP_SLOTS-1:0][PMP_ADDR_BITS-1:0] pmp_addr_i,
    input  pma_region_t [PMA_REGIONS-1:0]                    pma_i,
    input  logic                                             sfence_valid_i,
    input  sfence_t                                          sfence_i,
    output logic                                             sfence_ready_o,

    // Walker
    output logic      walk_req_valid_o,
    input  logic      walk_req_ready_i,
    output walk_req_t walk_req_o,
    input  logic      walk_rsp_valid_i,
    input  walk_rsp_t walk_rsp_i,
    output logic      walk_sfence_valid_o,
    output sfence_t   walk_sfence_o,

    // L2 channels
    output logic    l2_req_valid_o,
    input  logic    l2_req_ready_i,
    output l2_req_t l2_req_o,
    output logic    l2_rsp_valid_o,
    input  logic    l2_rsp_ready_i,
    output l2_rsp_t l2_rsp_o,
    output logic l2_ack_out_valid_o,
    output l2_ack_out_t l2_ack_out_o,
    input  logic    l2_snp_valid_i,
    output logic    l2_snp_ready_o,
    input  l2_snp_t l2_snp_i,
    input  logic    l2_gnt_valid_i,
    output logic    l2_gnt_ready_o,
    input  l2_gnt_t l2_gnt_i,
    input logic l2_ack_in_valid_i,
    input l2_ack_in_t l2_ack_in_i,

    // Imprecise errors
    output bus_error_t bus_error_o
);

  // Layout-build sizes of the netlist
  initial begin
    if (LQ_ENTRIES != 16 || SQ_ENTRIES != 12 || LOAD_PIPES != 1 || DCACHE_WAYS != 4 ||
        SB_ENTRIES != DEF_SB_ENTRIES || MSHR_ENTRIES != DEF_MSHR_ENTRIES ||
        WBB_ENTRIES != DEF_WBB_ENTRIES || DCACHE_SETS != DEF_DCACHE_SETS ||
        DTLB_ENTRIES != DEF_DTLB_ENTRIES || PTW_WALKS != DEF_PTW_WALKS ||
        ROB_ENTRIES != DEF_ROB_ENTRIES || PMP_ENTRIES != DEF_PMP_ENTRIES ||
        PMA_REGIONS != DEF_PMA_REGIONS || LRSC_WINDOW != DEF_LRSC_WINDOW) begin
      $fatal(1, "tnl_top_gate: the netlist is of the layout build only");
    end
  end

  // The Icarus reset check finds these control bits by position
  initial begin
    wakeup_t        wakeup        = '0;
    writeback_t     writeback     = '0;
    completion_t    completion    = '0;
    flush_request_t flush_request = '0;
    bus_error_t     bus_error     = '0;

    wakeup.valid        = 1'b1;
    writeback.valid     = 1'b1;
    writeback.cancel    = 1'b1;
    completion.valid    = 1'b1;
    flush_request.valid = 1'b1;
    bus_error.valid     = 1'b1;
    if (wakeup != wakeup_t'(1) << ($bits(wakeup_t) - 1) ||
        writeback != writeback_t'(3) << ($bits(writeback_t) - 2) ||
        completion != completion_t'(1) << ($bits(completion_t) - 1) ||
        flush_request != flush_request_t'(1) << ($bits(flush_request_t) - 1) ||
        bus_error != bus_error_t'(1) << ($bits(bus_error_t) - 1)) begin
      $fatal(1, "tnl_top_gate: a valid or cancel bit moved, see dv/gate/tb_gate_reset.sv");
    end
  end

  tnl_top_netlist u_netlist (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .dispatch_valid_i    (dispatch_valid_i),
      .dispatch_uop_i      (dispatch_uop_i),
      .dispatch_lq_o       (dispatch_lq_o),
      .dispatch_sq_o       (dispatch_sq_o),
      .lq_free_o           (lq_free_o),
      .sq_free_o           (sq_free_o),
      .issue_load_valid_i  (issue_load_valid_i),
      .issue_load_i        (issue_load_i),
      .issue_load_ready_o  (issue_load_ready_o),
      .issue_sta_valid_i   (issue_sta_valid_i),
      .issue_sta_i         (issue_sta_i),
      .issue_sta_ready_o   (issue_sta_ready_o),
      .issue_std_valid_i   (issue_std_valid_i),
      .issue_std_i         (issue_std_i),
      .issue_std_ready_o   (issue_std_ready_o),
      .wakeup_o            (wakeup_o),
      .writeback_o         (writeback_o),
      .completion_o        (completion_o),
      .flush_request_o     (flush_request_o),
      .commit_ptr_i        (commit_ptr_i),
      .flush_valid_i       (flush_valid_i),
      .flush_rob_i         (flush_rob_i),
      .kill_i              (kill_i),
      .nonint_o            (nonint_o),
      .satp_i              (satp_i),
      .priv_i              (priv_i),
      .mxr_i               (mxr_i),
      .sum_i               (sum_i),
      .pmp_cfg_i           (pmp_cfg_i),
      .pmp_addr_i          (pmp_addr_i),
      .pma_i               (pma_i),
      .sfence_valid_i      (sfence_valid_i),
      .sfence_i            (sfence_i),
      .sfence_ready_o      (sfence_ready_o),
      .walk_req_valid_o    (walk_req_valid_o),
      .walk_req_ready_i    (walk_req_ready_i),
      .walk_req_o          (walk_req_o),
      .walk_rsp_valid_i    (walk_rsp_valid_i),
      .walk_rsp_i          (walk_rsp_i),
      .walk_sfence_valid_o (walk_sfence_valid_o),
      .walk_sfence_o       (walk_sfence_o),
      .l2_req_valid_o      (l2_req_valid_o),
      .l2_req_ready_i      (l2_req_ready_i),
      .l2_req_o            (l2_req_o),
      .l2_rsp_valid_o      (l2_rsp_valid_o),
      .l2_rsp_ready_i      (l2_rsp_ready_i),
      .l2_rsp_o            (l2_rsp_o),
      .l2_ack_out_valid_o  (l2_ack_out_valid_o),
      .l2_ack_out_o        (l2_ack_out_o),
      .l2_snp_valid_i      (l2_snp_valid_i),
      .l2_snp_ready_o      (l2_snp_ready_o),
      .l2_snp_i            (l2_snp_i),
      .l2_gnt_valid_i      (l2_gnt_valid_i),
      .l2_gnt_ready_o      (l2_gnt_ready_o),
      .l2_gnt_i            (l2_gnt_i),
      .l2_ack_in_valid_i   (l2_ack_in_valid_i),
      .l2_ack_in_i         (l2_ack_in_i),
      .bus_error_o         (bus_error_o)
  );

endmodule
