// =============================================================================
// fv_mshr_snoop_sva.sv : MSHR snoop race assertions bound into tnl_mshr
// =============================================================================

module fv_mshr_snoop_sva
  import tnl_pkg::*;
#(
    parameter int unsigned MSHR_ENTRIES = DEF_MSHR_ENTRIES,
    parameter int unsigned DCACHE_WAYS  = DEF_DCACHE_WAYS,
    parameter int unsigned DCACHE_SETS  = DEF_DCACHE_SETS
) (
    input logic        clk_i,
    input logic        rst_ni,
    input coh_req_t    coh_req_o,
    input logic        coh_ready_i,
    input coh_rsp_t    coh_rsp_i,
    input logic        l2_req_valid_o,
    input logic        l2_req_ready_i,
    input l2_req_t     l2_req_o,
    input logic        l2_rsp_valid_o,
    input logic        l2_rsp_ready_i,
    input l2_rsp_t     l2_rsp_o,
    input logic        l2_ack_out_valid_o,
    input l2_ack_out_t l2_ack_out_o,
    input logic        l2_snp_valid_i,
    input logic        l2_snp_ready_o,
    input l2_snp_t     l2_snp_i,
    input logic        l2_gnt_valid_i,
    input l2_gnt_t     l2_gnt_i,
    input logic        l2_ack_in_valid_i,
    input l2_ack_in_t  l2_ack_in_i
);

  logic snoop_wrong;
  logic victim_wrong;
  logic owned_twice;
  logic lost_track;
  logic cover_victim_data;
  logic cover_victim_sent;
  logic cover_in_flight;
  logic cover_cache_data;
  logic cover_early_beat;

  // The cache is empty when reset ends
  fv_mshr_snoop_ref #(
      .MSHR_ENTRIES(MSHR_ENTRIES),
      .DCACHE_WAYS (DCACHE_WAYS),
      .DCACHE_SETS (DCACHE_SETS),
      .CHECK_BITS  (BEAT_BITS)
  ) u_ref (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .init_valid_i       ('0),
      .init_line_i        ('0),
      .coh_req_o          (coh_req_o),
      .coh_ready_i        (coh_ready_i),
      .coh_rsp_i          (coh_rsp_i),
      .l2_req_valid_o     (l2_req_valid_o),
      .l2_req_ready_i     (l2_req_ready_i),
      .l2_req_o           (l2_req_o),
      .l2_rsp_valid_o     (l2_rsp_valid_o),
      .l2_rsp_ready_i     (l2_rsp_ready_i),
      .l2_rsp_o           (l2_rsp_o),
      .l2_ack_out_valid_o (l2_ack_out_valid_o),
      .l2_ack_out_o       (l2_ack_out_o),
      .l2_snp_valid_i     (l2_snp_valid_i),
      .l2_snp_ready_o     (l2_snp_ready_o),
      .l2_snp_i           (l2_snp_i),
      .l2_gnt_valid_i     (l2_gnt_valid_i),
      .l2_gnt_i           (l2_gnt_i),
      .l2_ack_in_valid_i  (l2_ack_in_valid_i),
      .l2_ack_in_i        (l2_ack_in_i),
      .snoop_wrong_o      (snoop_wrong),
      .victim_wrong_o     (victim_wrong),
      .owned_twice_o      (owned_twice),
      .lost_track_o       (lost_track),
      .cover_victim_data_o(cover_victim_data),
      .cover_victim_sent_o(cover_victim_sent),
      .cover_in_flight_o  (cover_in_flight),
      .cover_cache_data_o (cover_cache_data),
      .cover_early_beat_o (cover_early_beat)
  );

  a_snoop_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !snoop_wrong)
  else $error("%m: snoop answered with the wrong state or data, or out of order");
  a_victim_answer :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !victim_wrong)
  else $error("%m: WriteBack or Evict with the wrong data, lost or sent twice");
  a_owned_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !owned_twice)
  else $error("%m: line held twice or requested while still a victim");
  a_tracked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !lost_track)
  else $error("%m: coherence answer or victim that the checker cannot place");

  c_victim_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_victim_data);
  c_victim_sent :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_victim_sent);
  c_in_flight :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_in_flight);
  c_cache_data :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_cache_data);
  c_early_beat :
  cover property (@(posedge clk_i) disable iff (!rst_ni) cover_early_beat);

  // ===========================================================================
  // Counts
  // ===========================================================================
  int unsigned victim_data_count = 0;
  int unsigned victim_sent_count = 0;
  int unsigned in_flight_count = 0;
  int unsigned cache_data_count = 0;
  int unsigned early_beat_count = 0;

  always_ff @(posedge clk_i) begin
    if (rst_ni) begin
      if (cover_victim_data) victim_data_count <= victim_data_count + 1;
      if (cover_victim_sent) victim_sent_count <= victim_sent_count + 1;
      if (cover_in_flight) in_flight_count <= in_flight_count + 1;
      if (cover_cache_data) cache_data_count <= cache_data_count + 1;
      if (cover_early_beat) early_beat_count <= early_beat_count + 1;
    end
  end

  final begin
    $display("%m: snoops answered from a victim %0d, to a sent victim %0d, to a line in flight %0d, from an M line %0d, with a parked beat %0d",
             victim_data_count, victim_sent_count, in_flight_count, cache_data_count,
             early_beat_count);
  end

endmodule

bind tnl_mshr fv_mshr_snoop_sva #(
    .MSHR_ENTRIES(MSHR_ENTRIES),
    .DCACHE_WAYS (DCACHE_WAYS),
    .DCACHE_SETS (DCACHE_SETS)
) u_fv_mshr_snoop_sva (.*);
