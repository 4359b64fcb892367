// =============================================================================
// tnl_tb_cfg.svh : build sizes and stimulus knobs of one run
// =============================================================================

class tnl_tb_cfg;

  // ===========================================================================
  // Build sizes, from the tb_top parameters
  // ===========================================================================
  int unsigned lq_entries;
  int unsigned sq_entries;
  int unsigned load_pipes;
  int unsigned sb_entries = DEF_SB_ENTRIES;
  int unsigned mshr_entries;
  int unsigned wbb_entries    = DEF_WBB_ENTRIES;
  int unsigned dcache_ways    = DEF_DCACHE_WAYS;
  int unsigned dcache_sets    = DEF_DCACHE_SETS;
  int unsigned ptw_walks;
  int unsigned rob_entries;
  int unsigned pmp_entries;
  int unsigned pma_regions;
  int unsigned lrsc_window;

  // ===========================================================================
  // Run control
  // ===========================================================================
  int unsigned seed           = 1;
  longint      max_cycles     = 400000;
  int unsigned hang_cycles    = 20000;
  int unsigned ops            = 4000;

  // ===========================================================================
  // Core model, rates in per mille per cycle
  // ===========================================================================
  int unsigned dispatch_rate  = 800;
  int unsigned issue_rate     = 700;
  int unsigned commit_rate    = 800;
  int unsigned flush_rate     = 0;
  int unsigned kill_rate      = 0;
  int unsigned sparse_slots   = 100;
  int unsigned rob_gap_rate   = 100;
  bit          oldest_first   = 1'b0;
  bit          greedy         = 1'b0;

  // ===========================================================================
  // L2 home
  // ===========================================================================
  int unsigned l2_latency_min = 40;
  int unsigned l2_latency_max = 40;
  int unsigned req_stall      = 0;
  int unsigned rsp_stall      = 0;
  int unsigned gnt_gap        = 0;
  int unsigned gnt_interleave = 0;
  int unsigned grant_error    = 0;
  int unsigned ownership_error = 0;
  int unsigned virtual_rate   = 0;
  int unsigned spurious_snoop = 0;
  int unsigned grant_m_rate   = 200;
  int unsigned ack_out_delay  = 0;
  int unsigned ack_watch      = 3000;   // testbench watchdog, last beat or Grant to GrantAck
  int unsigned held_grant_limit = 3000; // cycles a grant held for other GrantAcks may wait past its due cycle
  int unsigned held_grant_rate = 0;     // per mille of due grants withheld for GrantAcks of other lines

  // ===========================================================================
  // Walker
  // ===========================================================================
  int unsigned walk_latency_min = 4;
  int unsigned walk_latency_max = 4;
  int unsigned walk_stall       = 0;

  function void set_random_traffic();
    dispatch_rate  = 700;
    issue_rate     = 600;
    commit_rate    = 700;
    flush_rate     = 6;
    kill_rate      = 1;
    l2_latency_min = 3;
    l2_latency_max = 60;
    req_stall      = 200;
    rsp_stall      = 200;
    gnt_gap        = 50;
    gnt_interleave = 200;
    grant_error    = 15;
    ownership_error = 10;
    virtual_rate   = 25;
    spurious_snoop = 50;
    ack_out_delay  = 2;
    walk_latency_min = 2;
    walk_latency_max = 30;
    walk_stall       = 200;
  endfunction

  function void set_full_speed();
    dispatch_rate  = 1000;
    issue_rate     = 1000;
    commit_rate    = 1000;
    sparse_slots   = 0;
    rob_gap_rate   = 0;
    oldest_first   = 1'b1;
    greedy         = 1'b1;
  endfunction

endclass
