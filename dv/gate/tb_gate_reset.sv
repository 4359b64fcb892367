// =============================================================================
// tb_gate_reset.sv : netlist reset from unknown state, Icarus
// =============================================================================

`timescale 1ns / 1ps

module tb_gate_reset #(
    parameter int PIPES          = 1,
    parameter int WAKEUP_BITS    = 9,
    parameter int WRITEBACK_BITS = 83,
    parameter int COMPLETION_BITS = 2 * 81,
    parameter int FLUSH_BITS     = 13,
    parameter int ERROR_BITS     = 45,
    parameter int LQ_FREE_BITS   = 8,
    parameter int SQ_FREE_BITS   = 7,
    parameter int RESET_CYCLES   = 8,
    parameter int CHECK_CYCLES   = 200
);

  localparam int WAKEUP_WIDTH     = WAKEUP_BITS / PIPES;
  localparam int WRITEBACK_WIDTH  = WRITEBACK_BITS / PIPES;
  localparam int COMPLETION_WIDTH = COMPLETION_BITS / (PIPES + 1);

  reg clk = 1'b0;
  reg rst_n = 1'b1;
  always #1.25 clk = ~clk;

  // Idle core, walker and L2: no valid, every ready
  wire                        ready_high = 1'b1;
  wire                        idle_low = 1'b0;

  wire [      PIPES-1:0]      issue_load_ready;
  wire                        issue_sta_ready;
  wire                        issue_std_ready;
  wire [WAKEUP_BITS-1:0]      wakeup;
  wire [WRITEBACK_BITS-1:0]   writeback;
  wire [COMPLETION_BITS-1:0]  completion;
  wire [FLUSH_BITS-1:0]       flush_request;
  wire [ERROR_BITS-1:0]       bus_error;
  wire [LQ_FREE_BITS-1:0]     lq_free;
  wire [SQ_FREE_BITS-1:0]     sq_free;
  wire                        nonint;
  wire                        sfence_ready;
  wire                        walk_req_valid;
  wire                        walk_sfence_valid;
  wire                        l2_req_valid;
  wire                        l2_rsp_valid;
  wire                        l2_ack_out_valid;
  wire                        l2_snp_ready;
  wire                        l2_gnt_ready;

  // Inputs left open are tied low by the connections below
  tnl_top u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .dispatch_valid_i   ('0),
      .dispatch_uop_i     ('0),
      .dispatch_lq_o      (),
      .dispatch_sq_o      (),
      .lq_free_o          (lq_free),
      .sq_free_o          (sq_free),
      .issue_load_valid_i ('0),
      .issue_load_i       ('0),
      .issue_load_ready_o (issue_load_ready),
      .issue_sta_valid_i  (idle_low),
      .issue_sta_i        ('0),
      .issue_sta_ready_o  (issue_sta_ready),
      .issue_std_valid_i  (idle_low),
      .issue_std_i        ('0),
      .issue_std_ready_o  (issue_std_ready),
      .wakeup_o           (wakeup),
      .writeback_o        (writeback),
      .completion_o       (completion),
      .flush_request_o    (flush_request),
      .commit_ptr_i       ('0),
      .flush_valid_i      (idle_low),
      .flush_rob_i        ('0),
      .kill_i             (idle_low),
      .nonint_o           (nonint),
      .satp_i             ('0),
      .priv_i             (2'b11),
      .mxr_i              (idle_low),
      .sum_i              (idle_low),
      .pmp_cfg_i          ('0),
      .pmp_addr_i         ('0),
      .pma_i              ('0),
      .sfence_valid_i     (idle_low),
      .sfence_i           ('0),
      .sfence_ready_o     (sfence_ready),
      .walk_req_valid_o   (walk_req_valid),
      .walk_req_ready_i   (ready_high),
      .walk_req_o         (),
      .walk_rsp_valid_i   (idle_low),
      .walk_rsp_i         ('0),
      .walk_sfence_valid_o(walk_sfence_valid),
      .walk_sfence_o      (),
      .l2_req_valid_o     (l2_req_valid),
      .l2_req_ready_i     (ready_high),
      .l2_req_o           (),
      .l2_rsp_valid_o     (l2_rsp_valid),
      .l2_rsp_ready_i     (ready_high),
      .l2_rsp_o           (),
      .l2_ack_out_valid_o (l2_ack_out_valid),
      .l2_ack_out_o       (),
      .l2_snp_valid_i     (idle_low),
      .l2_snp_ready_o     (l2_snp_ready),
      .l2_snp_i           ('0),
      .l2_gnt_valid_i     (idle_low),
      .l2_gnt_ready_o     (l2_gnt_ready),
      .l2_gnt_i           ('0),
      .l2_ack_in_valid_i  (idle_low),
      .l2_ack_in_i        ('0),
      .bus_error_o        (bus_error)
  );

  // ===========================================================================
  // Control outputs
  // ===========================================================================
  // The valid bit is the first field, so the top bit, of every result struct
  function automatic int unknown(input [1023:0] value, input int width);
    int count;
    count = 0;
    for (int bit_index = 0; bit_index < width; bit_index++) begin
      if (value[bit_index] === 1'bx || value[bit_index] === 1'bz) count++;
    end
    return count;
  endfunction

  int errors = 0;

  task automatic check(input string name, input [1023:0] value, input int width);
    if (unknown(value, width) != 0) begin
      errors++;
      if (errors <= 20) $display("tb_gate_reset: %0t %s has %0d unknown bits", $time, name, unknown(value, width));
    end
  endtask

  task automatic check_controls;
    for (int pipe = 0; pipe < PIPES; pipe++) begin
      check($sformatf("issue_load_ready_o[%0d]", pipe), issue_load_ready[pipe], 1);
      check($sformatf("wakeup_o[%0d].valid", pipe), wakeup[pipe*WAKEUP_WIDTH+WAKEUP_WIDTH-1], 1);
      check($sformatf("writeback_o[%0d].valid", pipe),
            writeback[pipe*WRITEBACK_WIDTH+WRITEBACK_WIDTH-1], 1);
      check($sformatf("writeback_o[%0d].cancel", pipe),
            writeback[pipe*WRITEBACK_WIDTH+WRITEBACK_WIDTH-2], 1);
    end
    for (int port = 0; port <= PIPES; port++) begin
      check($sformatf("completion_o[%0d].valid", port),
            completion[port*COMPLETION_WIDTH+COMPLETION_WIDTH-1], 1);
    end
    check("issue_sta_ready_o", issue_sta_ready, 1);
    check("issue_std_ready_o", issue_std_ready, 1);
    check("flush_request_o.valid", flush_request[FLUSH_BITS-1], 1);
    check("bus_error_o.valid", bus_error[ERROR_BITS-1], 1);
    check("lq_free_o", lq_free, LQ_FREE_BITS);
    check("sq_free_o", sq_free, SQ_FREE_BITS);
    check("nonint_o", nonint, 1);
    check("sfence_ready_o", sfence_ready, 1);
    check("walk_req_valid_o", walk_req_valid, 1);
    check("walk_sfence_valid_o", walk_sfence_valid, 1);
    check("l2_req_valid_o", l2_req_valid, 1);
    check("l2_rsp_valid_o", l2_rsp_valid, 1);
    check("l2_ack_out_valid_o", l2_ack_out_valid, 1);
    check("l2_snp_ready_o", l2_snp_ready, 1);
    check("l2_gnt_ready_o", l2_gnt_ready, 1);
  endtask

  // ===========================================================================
  // Reset, then idle cycles
  // ===========================================================================
  // +no_reset leaves the block in its unknown state, so the check must fail
  initial begin
    int cycle;
    #0.3;
    if (!$test$plusargs("no_reset")) rst_n = 1'b0;
    repeat (RESET_CYCLES) @(posedge clk);
    #0.3;
    rst_n = 1'b1;
    check_controls();
    for (cycle = 0; cycle < CHECK_CYCLES; cycle++) begin
      @(negedge clk);
      check_controls();
    end
    if (errors == 0) $display("TEST PASSED: every control output known for %0d cycles after reset",
                              CHECK_CYCLES);
    else $display("TEST FAILED: %0d unknown control outputs", errors);
    $finish;
  end

endmodule
