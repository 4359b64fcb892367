// =============================================================================
// tnl_tb_cover_row.sv : same-row load and drain write cover point
// =============================================================================

module tnl_tb_cover_row
  import tnl_pkg::*;
#(
  parameter int unsigned DCACHE_SETS = DEF_DCACHE_SETS,
  parameter int unsigned LOAD_PIPES  = DEF_LOAD_PIPES,
  localparam int unsigned SET_W      = $clog2(DCACHE_SETS)
) (
  input logic                                clk_i,
  input logic                                rst_ni,
  input dc_load_req_t [LOAD_PIPES-1:0]       load_req_i,
  input logic         [LOAD_PIPES-1:0]       load_gnt_i,
  input logic         [  DC_BANKS-1:0]       drain_valid_i,
  input logic         [  DC_BANKS-1:0]       bank_write_i,
  input logic         [  DC_BANKS-1:0][SET_W-1:0] bank_write_row_i,
  input logic                                fill_valid_i,
  input logic                                fill_beat_i
);

  localparam int unsigned BEAT_BANKS = DC_BANKS / LINE_BEATS;

  // A fill beat takes the write port ahead of the drain
  logic [DC_BANKS-1:0] drain_write;
  logic                same_row;

  for (genvar bank = 0; bank < DC_BANKS; bank++) begin : g_bank
    assign drain_write[bank] = bank_write_i[bank] && drain_valid_i[bank]
                            && !(fill_valid_i && fill_beat_i == 1'(bank / BEAT_BANKS));
  end

  always_comb begin
    same_row = 1'b0;
    for (int unsigned pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      same_row |= load_gnt_i[pipe] && drain_write[load_req_i[pipe].bank]
               && bank_write_row_i[load_req_i[pipe].bank] == load_req_i[pipe].set[SET_W-1:0];
    end
  end

  same_row_drain: cover property (@(posedge clk_i) disable iff (!rst_ni) same_row);

endmodule

bind tnl_dcache tnl_tb_cover_row #(
  .DCACHE_SETS (DCACHE_SETS),
  .LOAD_PIPES  (LOAD_PIPES)
) u_cover_row (
  .clk_i            (clk_i),
  .rst_ni           (rst_ni),
  .load_req_i       (load_req_i),
  .load_gnt_i       (load_gnt_o),
  .drain_valid_i    (drain_valid_q),
  .bank_write_i     (bank_write),
  .bank_write_row_i (bank_write_row),
  .fill_valid_i     (fill_q.valid),
  .fill_beat_i      (fill_q.beat)
);
