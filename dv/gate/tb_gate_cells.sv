// =============================================================================
// tb_gate_cells.sv : flip-flop cell models against a shift register
// =============================================================================

`timescale 1ns / 10ps

module tb_gate_cells;

  localparam int unsigned CYCLES = 200;

  logic clk = 1'b0;
  logic resetn = 1'b1;
  logic setn = 1'b1;
  logic d = 1'b0;
  int unsigned errors = 0;

  always #5 clk = ~clk;

  // ===========================================================================
  // Rising-edge chain
  // ===========================================================================
  // Each stage takes the one before it, so a cell that takes the value of the
  // same edge shortens the chain
  logic rise0, rise1_n, rise2_n, rise3_n, rise4, async_n, async;

  DFFHQx4_ASAP7_75t_R u_rise0 (.Q(rise0), .D(d), .CLK(clk));
  DFFHQNx1_ASAP7_75t_R u_rise1 (.QN(rise1_n), .D(rise0), .CLK(clk));
  DFFHQNx2_ASAP7_75t_R u_rise2 (.QN(rise2_n), .D(!rise1_n), .CLK(clk));
  DFFHQNx3_ASAP7_75t_R u_rise3 (.QN(rise3_n), .D(!rise2_n), .CLK(clk));
  DFFHQx4_ASAP7_75t_R u_rise4 (.Q(rise4), .D(!rise3_n), .CLK(clk));
  DFFASRHQNx1_ASAP7_75t_R u_async (.QN(async_n), .D(rise4), .RESETN(resetn), .SETN(setn), .CLK(clk));
  INVx1_ASAP7_75t_R u_inv (.Y(async), .A(async_n));

  // ===========================================================================
  // Falling-edge chain
  // ===========================================================================
  logic fall0, fall1_n, fall2_n, fall3_n;

  DFFLQx4_ASAP7_75t_R u_fall0 (.Q(fall0), .D(d), .CLK(clk));
  DFFLQNx1_ASAP7_75t_R u_fall1 (.QN(fall1_n), .D(fall0), .CLK(clk));
  DFFLQNx2_ASAP7_75t_R u_fall2 (.QN(fall2_n), .D(!fall1_n), .CLK(clk));
  DFFLQNx3_ASAP7_75t_R u_fall3 (.QN(fall3_n), .D(!fall2_n), .CLK(clk));

  // ===========================================================================
  // Stimulus and expected values
  // ===========================================================================
  // d changes away from both edges. history[k] is d as it was k edges ago,
  // and stage k is checked once the loop has made k edges.
  logic [7:0] rise_history = '0;
  logic [7:0] fall_history = '0;

  task automatic check(input string name, input logic seen, input logic expected);
    if (seen !== expected) begin
      errors++;
      if (errors <= 10) $display("[%0t] ERROR %s is %b, expected %b", $time, name, seen, expected);
    end
  endtask

  initial begin
    // Reset, then set, between clock edges
    #2 resetn = 1'b0;
    #1 check("QN under reset", async_n, 1'b1);
    #19 setn = 1'b0;
    #1 check("QN under set and reset", async_n, 1'b0);
    #10 resetn = 1'b1;
    #1 check("QN under set", async_n, 1'b0);
    #10 setn = 1'b1;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      // Quarter period after the rising edge
      @(posedge clk);
      rise_history = {rise_history[6:0], d};
      #2.5;
      check("rise0", rise0, rise_history[0]);
      if (cycle >= 1) check("rise1", rise1_n, !rise_history[1]);
      if (cycle >= 2) check("rise2", rise2_n, !rise_history[2]);
      if (cycle >= 3) check("rise3", rise3_n, !rise_history[3]);
      if (cycle >= 4) check("rise4", rise4, rise_history[4]);
      if (cycle >= 5) check("async", async, rise_history[5]);
      d = 1'($urandom);

      @(negedge clk);
      fall_history = {fall_history[6:0], d};
      #2.5;
      check("fall0", fall0, fall_history[0]);
      if (cycle >= 1) check("fall1", fall1_n, !fall_history[1]);
      if (cycle >= 2) check("fall2", fall2_n, !fall_history[2]);
      if (cycle >= 3) check("fall3", fall3_n, !fall_history[3]);
      d = 1'($urandom);
    end

    // Reset in the middle of a run
    resetn = 1'b0;
    #1 check("QN after reset", async_n, 1'b1);

    if (errors == 0) $display("TEST PASSED cells: %0d cycles", CYCLES);
    else $display("TEST FAILED cells: %0d errors", errors);
    $finish;
  end

endmodule
