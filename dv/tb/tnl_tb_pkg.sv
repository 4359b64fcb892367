// =============================================================================
// tnl_tb_pkg.sv : testbench classes for the tnl_top environment
// =============================================================================

package tnl_tb_pkg;
  import tnl_pkg::*;

  // ===========================================================================
  // Run state and failure reporting
  // ===========================================================================
  longint unsigned cycle;
  bit              failed;
  string           fail_reason;
  int unsigned     error_count;
  string           test_name = "none";
  bit              trace;

  // Caches the L2 home and the reference model can serve
  localparam int unsigned MAX_HARTS = 4;

  function automatic void tb_fail(string reason);
    error_count++;
    $display("[%0d] ERROR %s", cycle, reason);
    if (!failed) begin
      failed      = 1'b1;
      fail_reason = reason;
    end
  endfunction

  // A breach that leaves the models consistent is reported once and the run
  // goes on, so later checks still get to see the design
  bit              late_failed;
  string           late_reason;
  int unsigned     late_count[string];

  function automatic void tb_fail_late(string kind, string reason);
    error_count++;
    if (!late_count.exists(kind)) begin
      late_count[kind] = 0;
      $display("[%0d] ERROR %s (further cases of this kind are counted, not printed)", cycle, reason);
    end
    late_count[kind]++;
    if (!late_failed) begin
      late_failed = 1'b1;
      late_reason = reason;
    end
  endfunction

  function automatic void tb_info(string message);
    $display("[%0d] %s", cycle, message);
  endfunction

  function automatic void tb_trace(string message);
    if (trace) $display("[%0d]   %s", cycle, message);
  endfunction

  // ===========================================================================
  // Random numbers
  // ===========================================================================
  // A private xorshift generator keeps every run reproducible from +seed,
  // whatever order the simulator resumes processes in.
  longint unsigned rng_state = 64'h9e37_79b9_7f4a_7c15;
  longint unsigned mem_salt  = 64'h2545_f491_4f6c_dd1d;

  function automatic longint unsigned rand64();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 7;
    rng_state ^= rng_state << 17;
    return rng_state * 64'h2545_f491_4f6c_dd1d;
  endfunction

  function automatic void rng_seed(int unsigned seed);
    rng_state = 64'h9e37_79b9_7f4a_7c15 ^ (longint'(seed) * 64'hbf58_476d_1ce4_e5b9);
    if (rng_state == 0) rng_state = 1;
    for (int i = 0; i < 16; i++) void'(rand64());
    mem_salt = rand64();
  endfunction

  function automatic int unsigned rand_below(int unsigned n);
    if (n <= 1) return 0;
    return int'(rand64() % longint'(n));
  endfunction

  function automatic int rand_range(int low, int high);
    return low + int'(rand_below(high - low + 1));
  endfunction

  function automatic bit chance(int unsigned per_mille);
    return rand_below(1000) < per_mille;
  endfunction

  // Initial memory contents, also used by the L2 home for lines it never saw
  function automatic logic [7:0] init_byte(logic [PA_BITS-1:0] paddr);
    longint unsigned mixed;
    mixed = longint'(paddr) ^ mem_salt;
    mixed = (mixed ^ (mixed >> 30)) * 64'hbf58_476d_1ce4_e5b9;
    mixed = (mixed ^ (mixed >> 27)) * 64'h94d0_49bb_1331_11eb;
    mixed = mixed ^ (mixed >> 31);
    return mixed[7:0];
  endfunction

  // ===========================================================================
  // Tag helpers
  // ===========================================================================
  function automatic int unsigned rob_key(rob_tag_t tag);
    return {tag.wrap, tag.idx};
  endfunction

  function automatic rob_tag_t rob_next(rob_tag_t tag, int unsigned entries);
    rob_tag_t next;
    next = tag;
    if (int'(tag.idx) == int'(entries) - 1) begin
      next.idx  = '0;
      next.wrap = ~tag.wrap;
    end else begin
      next.idx = tag.idx + 1'b1;
    end
    return next;
  endfunction

  // Tags from a up to b, a not younger than b
  function automatic int unsigned rob_distance(rob_tag_t a, rob_tag_t b, int unsigned entries);
    if (a.wrap == b.wrap) return int'(b.idx) - int'(a.idx);
    return int'(entries) - int'(a.idx) + int'(b.idx);
  endfunction

  // String literals of unequal length in a ?: are padded with NUL bytes
  function automatic string choose(bit condition, string when_true, string when_false);
    if (condition) return when_true;
    return when_false;
  endfunction

  function automatic string rob_str(rob_tag_t tag);
    return $sformatf("%0d%s", tag.idx, choose(tag.wrap, "'", ""));
  endfunction

  function automatic logic [LINE_ADDR_BITS-1:0] line_of(logic [PA_BITS-1:0] paddr);
    return paddr[PA_BITS-1:LINE_OFF_BITS];
  endfunction

  function automatic int unsigned count_ones(logic [63:0] value);
    int unsigned total = 0;
    for (int i = 0; i < 64; i++) total += value[i];
    return total;
  endfunction

  // ===========================================================================
  // Classes
  // ===========================================================================
  `include "tnl_tb_cfg.svh"
  `include "tnl_tb_op.svh"
  `include "tnl_xlate_model.svh"
  `include "tnl_ref_model.svh"
  `include "tnl_io_device.svh"
  `include "tnl_core_model.svh"
  `include "tnl_l2_home.svh"
  `include "tnl_walker_model.svh"
  `include "tnl_tb_env.svh"

endpackage
