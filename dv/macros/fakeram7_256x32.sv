// =============================================================================
// fakeram7_256x32.sv : simulation model of the ASAP7 one-port RAM macro
// =============================================================================

module fakeram7_256x32 (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [7:0]        addr_in,
  input  logic [31:0]      wd_in,
  output logic [31:0]      rd_out
);

  logic [31:0] mem [256];

  // Contents start random, as in silicon
  initial begin
    for (int row = 0; row < 256; row++) begin
      for (int word = 0; word < 1; word++) begin
        mem[row][word*32+:32] = $urandom;
      end
    end
  end

  always @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
        rd_out       <= 'x;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
