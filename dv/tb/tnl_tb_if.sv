// =============================================================================
// tnl_tb_if.sv : top-level signal bundle for the testbench
// =============================================================================

interface tnl_tb_if
  import tnl_pkg::*;
(
  input logic clk_i
);

  // Arrays are sized for the largest build; tb_top connects the used slices
  localparam int unsigned MAX_PMP = 64;
  localparam int unsigned MAX_PMA = 16;

  logic                                    rst_ni;

  // Dispatch
  logic           [DISPATCH_WIDTH-1:0]     dispatch_valid;
  dispatch_uop_t  [DISPATCH_WIDTH-1:0]     dispatch_uop;
  lq_tag_t        [DISPATCH_WIDTH-1:0]     dispatch_lq;
  sq_tag_t        [DISPATCH_WIDTH-1:0]     dispatch_sq;
  logic           [LQ_CNT_BITS-1:0]        lq_free;
  logic           [SQ_CNT_BITS-1:0]        sq_free;

  // Issue
  logic           [MAX_PIPES-1:0]          issue_load_valid;
  issue_load_t    [MAX_PIPES-1:0]          issue_load;
  logic           [MAX_PIPES-1:0]          issue_load_ready;
  logic                                    issue_sta_valid;
  issue_sta_t                              issue_sta;
  logic                                    issue_sta_ready;
  logic                                    issue_std_valid;
  issue_std_t                              issue_std;
  logic                                    issue_std_ready;

  // Results
  wakeup_t        [MAX_PIPES-1:0]          wakeup;
  writeback_t     [MAX_PIPES-1:0]          writeback;
  completion_t    [MAX_PIPES:0]            completion;
  flush_request_t                          flush_request;

  // ROB control
  rob_tag_t                                commit_ptr;
  logic                                    flush_valid;
  rob_tag_t                                flush_rob;
  logic                                    kill;
  logic                                    nonint;

  // Testbench only: the kill takes the fault of the op that holds the
  // non-interruptible window, which the core may do
  logic                                    window_fault_kill;

  // Translation state
  satp_t                                   satp;
  priv_e                                   priv;
  logic                                    mxr;
  logic                                    sum;
  pmp_cfg_t       [MAX_PMP-1:0]            pmp_cfg;
  logic           [MAX_PMP-1:0][PMP_ADDR_BITS-1:0] pmp_addr;
  pma_region_t    [MAX_PMA-1:0]            pma;
  logic                                    sfence_valid;
  sfence_t                                 sfence;
  logic                                    sfence_ready;

  // Walker
  logic                                    walk_req_valid;
  logic                                    walk_req_ready;
  walk_req_t                               walk_req;
  logic                                    walk_rsp_valid;
  walk_rsp_t                               walk_rsp;
  logic                                    walk_sfence_valid;
  sfence_t                                 walk_sfence;

  // L2 channels
  logic                                    l2_req_valid;
  logic                                    l2_req_ready;
  l2_req_t                                 l2_req;
  logic                                    l2_rsp_valid;
  logic                                    l2_rsp_ready;
  l2_rsp_t                                 l2_rsp;
  logic                                    l2_snp_valid;
  logic                                    l2_snp_ready;
  l2_snp_t                                 l2_snp;
  logic                                    l2_gnt_valid;
  logic                                    l2_gnt_ready;
  l2_gnt_t                                 l2_gnt;
  logic                                    l2_ack_out_valid;
  l2_ack_out_t                             l2_ack_out;
  logic                                    l2_ack_in_valid;
  l2_ack_in_t                              l2_ack_in;

  // Imprecise errors
  bus_error_t                              bus_error;

  // MSHR events for the reuse breakdown, one bit per MSHR ID
  logic           [31:0]                   mshr_free;
  logic           [31:0]                   mshr_alloc;
  logic           [31:0]                   mshr_alloc_store;

  // Drain-lock and held-LR events of the cover points, for the tests that
  // must reach them
  logic                                    sb_first_drain;
  logic                                    sb_split_drain;
  logic           [SET_BITS-1:0]           sb_drain_set;
  logic                                    sb_lock_retry;
  logic           [SET_BITS-1:0]           sb_retry_set;
  logic                                    held_lr_error;
  logic                                    mdp_queue_full;
  logic                                    sb_refusal_taken;
  logic                                    sb_refusal_pair;

  // DTLB lookups, load pipes first and the store-address pipe last, for the
  // tests that must see which walk slot a miss takes
  dtlb_req_t      [MAX_PIPES:0]            dtlb_req;
  dtlb_rsp_t      [MAX_PIPES:0]            dtlb_rsp;

endinterface
