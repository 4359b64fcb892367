// =============================================================================
// asap7_seq.sv : ASAP7 flip-flops for the Verilator netlist runs
// =============================================================================

// With the flow's SEQ models, a DFFASRHQNx1 in Verilator 5.052 takes the
// value that the flop ahead of it took on the same edge. These models keep
// the cells' function and update with nonblocking assignments. A sequential
// cell missing here fails the build.

// =============================================================================
// Rising edge
// =============================================================================
module DFFHQNx1_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx2_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQNx3_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(posedge CLK) QN <= !D;
endmodule

module DFFHQx4_ASAP7_75t_R (output logic Q, input logic D, input logic CLK);
  always_ff @(posedge CLK) Q <= D;
endmodule

// =============================================================================
// Falling edge
// =============================================================================
module DFFLQNx1_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx2_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQNx3_ASAP7_75t_R (output logic QN, input logic D, input logic CLK);
  always_ff @(negedge CLK) QN <= !D;
endmodule

module DFFLQx4_ASAP7_75t_R (output logic Q, input logic D, input logic CLK);
  always_ff @(negedge CLK) Q <= D;
endmodule

// =============================================================================
// Asynchronous set and reset
// =============================================================================
// SETN wins when both are low, as in the flow's model
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= !D;
  end
endmodule
