// =============================================================================
// tnl_amo_alu.sv : AMO arithmetic on one memory word
// =============================================================================

module tnl_amo_alu
  import tnl_pkg::*;
(
    input  amo_op_e            op_i,
    input  logic               word_i,       // .w: 1, .d: 0
    input  logic               upper_i,      // .w in bytes 4 to 7
    input  logic    [XLEN-1:0] memory_i,     // old word as read
    input  logic    [XLEN-1:0] operand_i,    // rs2 as issued
    output logic    [XLEN-1:0] old_value_o,  // loaded value, sign-extended for .w
    output logic    [XLEN-1:0] new_word_o    // new word, both halves for .w
);

  // ===========================================================================
  // Operands
  // ===========================================================================
  // A .w op works on sign-extended 32-bit values. Sign extension keeps the
  // unsigned order as well, and the low half of the 64-bit sum is the 32-bit
  // sum, so one 64-bit datapath serves both widths.
  logic [31:0] half;
  logic [XLEN-1:0] a;
  logic [XLEN-1:0] b;

  assign half = upper_i ? memory_i[63:32] : memory_i[31:0];
  assign a    = word_i ? {{32{half[31]}}, half} : memory_i;
  assign b    = word_i ? {{32{operand_i[31]}}, operand_i[31:0]} : operand_i;

  // ===========================================================================
  // Operation
  // ===========================================================================
  logic            a_less_signed;
  logic            a_less_unsigned;
  logic [XLEN-1:0] result;

  assign a_less_signed   = $signed(a) < $signed(b);
  assign a_less_unsigned = a < b;

  always_comb begin
    unique case (op_i)
      AMO_SWAP: result = b;
      AMO_ADD:  result = a + b;
      AMO_XOR:  result = a ^ b;
      AMO_AND:  result = a & b;
      AMO_OR:   result = a | b;
      AMO_MIN:  result = a_less_signed ? a : b;
      AMO_MAX:  result = a_less_signed ? b : a;
      AMO_MINU: result = a_less_unsigned ? a : b;
      AMO_MAXU: result = a_less_unsigned ? b : a;
      default:  result = b;
    endcase
  end

  assign old_value_o = a;
  assign new_word_o  = word_i ? {result[31:0], result[31:0]} : result;

endmodule
