// =============================================================================
// tnl_tb_cover_toggle.sv : rise and fall cover points of each bit
// =============================================================================

module tnl_tb_cover_toggle #(
  parameter int unsigned WIDTH = 1
) (
  input logic             clk_i,
  input logic             rst_ni,
  input logic [WIDTH-1:0] value_i
);

  for (genvar b = 0; b < WIDTH; b++) begin : g_bit
    rise: cover property (@(posedge clk_i) disable iff (!rst_ni) $rose(value_i[b]));
    fall: cover property (@(posedge clk_i) disable iff (!rst_ni) $fell(value_i[b]));
  end

endmodule
