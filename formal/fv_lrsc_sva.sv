// =============================================================================
// fv_lrsc_sva.sv : LR/SC reservation assertions bound into tnl_amo
// =============================================================================

module fv_lrsc_sva
  import tnl_pkg::*;
#(
    parameter int unsigned LRSC_WINDOW = DEF_LRSC_WINDOW
) (
    input logic           clk_i,
    input logic           rst_ni,
    input logic           kill_i,
    input flush_t         flush_i,
    input logic           nonint_o,
    input head_op_t       head_op_i,
    input logic           drained_i,
    input head_result_t   head_result_o,
    input logic           head_result_ready_i,
    input amo_sta_req_t   amo_sta_req_o,
    input logic           amo_sta_ready_i,
    input sq_head_t       sq_head_i,
    input sb_atomic_req_t atomic_req_o,
    input logic           atomic_req_ready_i,
    input sb_atomic_rsp_t atomic_rsp_i,
    input dc_lock_t       amo_lock_o,
    input lock_wait_t     lock_wait_i,
    input line_event_t    line_event_i
);

  logic                           check;
  logic                           expect_pass;
  logic                           expect_fail;
  logic                           lr_blocked;
  logic                           lr_under_hold;
  logic      [               8:0] lock_cycles;
  logic      [               7:0] sc_wait;
  logic                           sc_pending;
  logic                           resv_valid;
  logic      [               8:0] resv_left;
  logic      [WORD_ADDR_BITS-1:0] resv_word;
  mem_size_e                      resv_size;
  logic      [LINE_ADDR_BITS-1:0] hold_line;

  fv_lrsc_model #(
      .LRSC_WINDOW(LRSC_WINDOW)
  ) u_model (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .kill_i             (kill_i),
      .flush_i            (flush_i),
      .head_op_i          (head_op_i),
      .drained_i          (drained_i),
      .head_result_o      (head_result_o),
      .head_result_ready_i(head_result_ready_i),
      .amo_sta_req_o      (amo_sta_req_o),
      .amo_sta_ready_i    (amo_sta_ready_i),
      .sq_head_i          (sq_head_i),
      .atomic_req_o       (atomic_req_o),
      .atomic_req_ready_i (atomic_req_ready_i),
      .atomic_rsp_i       (atomic_rsp_i),
      .amo_lock_o         (amo_lock_o),
      .lock_wait_i        (lock_wait_i),
      .line_event_i       (line_event_i),
      .check_o            (check),
      .expect_pass_o      (expect_pass),
      .expect_fail_o      (expect_fail),
      .lr_blocked_o       (lr_blocked),
      .lr_under_hold_o    (lr_under_hold),
      .lock_cycles_o      (lock_cycles),
      .sc_wait_o          (sc_wait),
      .sc_pending_o       (sc_pending),
      .resv_valid_o       (resv_valid),
      .resv_left_o        (resv_left),
      .resv_word_o        (resv_word),
      .resv_size_o        (resv_size),
      .hold_line_o        (hold_line)
  );

  logic unused_model;
  assign unused_model = ^{lock_cycles, sc_wait, sc_pending, resv_left, resv_word, resv_size, hold_line};

  // ===========================================================================
  // Reservation check
  // ===========================================================================
  a_sc_in_window_passes :
  assert property (@(posedge clk_i) disable iff (!rst_ni) (check && expect_pass) |=> nonint_o)
  else $error("%m: SC checked inside its reservation did not pass");

  a_sc_outside_fails :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      (check && expect_fail) |=> (!nonint_o && head_result_o.valid
                                   && head_result_o.data == XLEN'(1)))
  else $error("%m: SC without a valid reservation did not fail with 1");

  // ===========================================================================
  // Hold rules
  // ===========================================================================
  a_lr_reads_under_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lr_under_hold)
  else $error("%m: LR to the held line took the line again");

  a_lr_waits_for_snoop :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lr_blocked)
  else $error("%m: LR took a line whose waiting snoop was not yet performed");

  c_sc_passes :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && expect_pass);
  c_sc_fails :
  cover property (@(posedge clk_i) disable iff (!rst_ni) check && expect_fail && resv_valid);

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned checks_passed = 0;
  int unsigned checks_failed = 0;
  int unsigned lr_reads = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni && check && expect_pass) checks_passed <= checks_passed + 1;
    if (rst_ni && check && expect_fail) checks_failed <= checks_failed + 1;
    if (rst_ni && atomic_req_o.valid && atomic_req_ready_i && atomic_req_o.kind == ATOMIC_READ) begin
      lr_reads <= lr_reads + 1;
    end
  end

  final begin
    $display("%m: %0d LR reads, %0d SC checks inside a reservation, %0d outside", lr_reads,
             checks_passed, checks_failed);
  end

endmodule

bind tnl_amo fv_lrsc_sva #(.LRSC_WINDOW(LRSC_WINDOW)) u_fv_lrsc_sva (.*);
