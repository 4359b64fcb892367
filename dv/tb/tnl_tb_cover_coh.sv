// =============================================================================
// tnl_tb_cover_coh.sv : victim choice and probe cover points
// =============================================================================

module tnl_tb_cover_coh
  import tnl_pkg::*;
#(
  parameter int unsigned DCACHE_WAYS = DEF_DCACHE_WAYS
) (
  input logic                   clk_i,
  input logic                   rst_ni,
  input logic                   valid_i,
  input coh_op_e                op_i,
  input logic                   granted_i,
  input logic                   waiting_full_i,
  input logic                   retry_i,
  input logic                   victim_found_i,
  input logic [DCACHE_WAYS-1:0] keep_i,
  input logic [DCACHE_WAYS-1:0] victim_way_i
);

  logic victim;

  assign victim = valid_i && (op_i == COH_VICTIM);

  victim_waiting_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    victim && !granted_i && waiting_full_i && retry_i);

  victim_kept_way: cover property (@(posedge clk_i) disable iff (!rst_ni)
    victim && victim_found_i && (keep_i & victim_way_i) != '0);

  probe_waiting_full: cover property (@(posedge clk_i) disable iff (!rst_ni)
    valid_i && (op_i == COH_PROBE) && waiting_full_i && retry_i);

endmodule

bind tnl_dcache_coh tnl_tb_cover_coh #(
  .DCACHE_WAYS (DCACHE_WAYS)
) u_cover_coh (
  .clk_i          (clk_i),
  .rst_ni         (rst_ni),
  .valid_i        (b_valid_q),
  .op_i           (b_req_q.op),
  .granted_i      (b_req_q.granted),
  .waiting_full_i (waiting_full),
  .retry_i        (b_retry),
  .victim_found_i (victim_found),
  .keep_i         (keep_vec),
  .victim_way_i   (DCACHE_WAYS'(1) << victim_way)
);
