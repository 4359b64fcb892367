// =============================================================================
// fakeram7_64x256.sv : simulation model of the ASAP7 one-port RAM macro
// =============================================================================

module fakeram7_64x256 (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [5:0]        addr_in,
  input  logic [255:0]      wd_in,
  output logic [255:0]      rd_out
);

  logic [255:0] mem [64];

  // Contents start random, as in silicon
  initial begin
    for (int row = 0; row < 64; row++) begin
      for (int word = 0; word < 8; word++) begin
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
