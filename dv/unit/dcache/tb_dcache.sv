// =============================================================================
// tb_dcache.sv : data cache unit test against a line model
// =============================================================================

`timescale 1ns / 1ps

module tb_dcache;
  import tnl_pkg::*;

  parameter int unsigned DCACHE_WAYS = 8;
  parameter int unsigned DCACHE_SETS = 64;
  parameter int unsigned LOAD_PIPES = 2;

  // ===========================================================================
  // Sizes and knobs
  // ===========================================================================
  localparam int unsigned SET_W = $clog2(DCACHE_SETS);
  localparam int unsigned LEVELS = $clog2(DCACHE_WAYS);
  localparam int unsigned LEAVES = 1 << LEVELS;
  localparam int unsigned AGENTS = 4;
  localparam int unsigned KEEPS = 16;
  localparam int unsigned SHADOW = 6;
  localparam int unsigned TAG_POOL = 3 * DCACHE_WAYS;
  localparam int unsigned WATCHDOG = 400000;

  typedef enum int {
    KIND_MSHR,
    KIND_SNOOP,
    KIND_UPGRADE,
    KIND_DIRECTED
  } kind_e;

  // Outcome of a probe or victim choice in the model
  typedef enum int {
    BRANCH_NONE,
    BRANCH_WAIT_REFUSED,
    BRANCH_FREE,
    BRANCH_SPARE,
    BRANCH_KEPT,
    BRANCH_CORNER_HEAD,
    BRANCH_CORNER_BLOCKED,
    BRANCH_RETRY,
    BRANCH_PROBE_REFUSED,
    BRANCH_PROBE
  } branch_e;

  typedef struct {
    coh_op_e     op;
    logic [37:0] line;
    int unsigned way;
    logic [15:0] extra_exclude;
    mesi_e       state;
    kind_e       kind;
    int          agent;
    bit          granted;
    // Directed case: request fields, head and locks in stage B, outcome
    bit          fixed;
    logic [15:0] fixed_exclude;
    logic [15:0] fixed_waiting;
    bit          head_ready;
    int          sb_lock_way;
    int          amo_lock_way;
    branch_e     want_branch;
  } coh_item_t;

  typedef struct {
    int unsigned  due;
    coh_op_e      op;
    logic [4:0]   id;
    logic         retry;
    logic         hit;
    logic [15:0]  kept;
    int unsigned  way;
    mesi_e        state;
    logic [31:0]  tag;
    logic [511:0] data;
    bit           cornered;
    branch_e      branch;
    coh_item_t    item;
  } coh_expect_t;

  typedef struct {
    int unsigned due;
    line_event_e kind;
    logic [37:0] line;
  } event_expect_t;

  typedef struct {
    int unsigned pipe;
    logic [5:0]  index;
    logic [31:0] ppn;
    logic [63:0] words[DCACHE_WAYS];
  } load_s2_t;

  typedef struct {
    int unsigned due;
    int unsigned set;
    int unsigned way;
    bit          install;
  } touch_t;

  // ===========================================================================
  // DUT
  // ===========================================================================
  logic                                           clk_i;
  logic                                           rst_ni;
  dc_load_req_t    [LOAD_PIPES-1:0]               load_req;
  logic            [LOAD_PIPES-1:0]               load_gnt;
  logic            [LOAD_PIPES-1:0][PPN_BITS-1:0] load_ppn;
  dc_load_rsp_t    [LOAD_PIPES-1:0]               load_rsp;
  dc_fill_t                                       fill;
  dc_drain_req_t                                  drain;
  logic            [  DC_BANKS-1:0]               drain_gnt;
  dc_lock_t                                       sb_lock;
  dc_lock_t                                       amo_lock;
  dc_drain_rdata_t                                drain_rdata;
  lock_wait_t                                     lock_wait;
  coh_req_t                                       coh_req;
  logic                                           coh_ready;
  coh_rsp_t                                       coh_rsp;
  line_event_t                                    line_event;
  sb_keep_t        [     KEEPS-1:0]               keep;
  logic                                           sb_head_ready;

  tnl_dcache #(
      .DCACHE_WAYS(DCACHE_WAYS),
      .DCACHE_SETS(DCACHE_SETS),
      .LOAD_PIPES (LOAD_PIPES),
      .SB_ENTRIES (KEEPS)
  ) u_dut (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .load_req_i     (load_req),
      .load_gnt_o     (load_gnt),
      .load_ppn_i     (load_ppn),
      .load_rsp_o     (load_rsp),
      .fill_i         (fill),
      .drain_i        (drain),
      .drain_gnt_o    (drain_gnt),
      .drain_rdata_o  (drain_rdata),
      .sb_lock_i      (sb_lock),
      .amo_lock_i     (amo_lock),
      .lock_wait_o    (lock_wait),
      .keep_i         (keep),
      .sb_head_ready_i(sb_head_ready),
      .coh_req_i      (coh_req),
      .coh_ready_o    (coh_ready),
      .coh_rsp_o      (coh_rsp),
      .line_event_o   (line_event)
  );

  initial clk_i = 1'b0;
  always #5 clk_i = ~clk_i;

  // ===========================================================================
  // Reference model
  // ===========================================================================
  mesi_e              m_state         [DCACHE_SETS] [DCACHE_WAYS];
  logic        [37:0] m_line          [DCACHE_SETS] [DCACHE_WAYS];
  logic        [63:0] m_data          [DCACHE_SETS] [DCACHE_WAYS] [DC_BANKS];
  bit                 m_tree          [DCACHE_SETS] [     LEAVES];
  touch_t             touches         [          $];
  touch_t             shadow          [          $];

  int unsigned        cycle;
  int unsigned        errors;
  bit                 active;
  bit                 install_pending;
  bit                 b_install_now;
  logic        [37:0] b_install_line;
  int unsigned        b_install_way;
  bit                 m_tag_known     [DCACHE_SETS] [DCACHE_WAYS];
  logic        [37:0] install_line;

  // Counters
  int unsigned n_load_hit, n_load_miss, n_load_refused, n_drain_words, n_fill_beats;

  // Load ages as distances from one LQ head, smallest oldest
  int unsigned load_age[LOAD_PIPES];
  int unsigned n_load_age_won;
  int unsigned n_victim, n_victim_dirty, n_victim_retry, n_install, n_snoop_data;
  int unsigned n_snoop_retry, n_snoop_hit, n_snoop_miss, n_probe, n_upgrade, n_events;
  int unsigned n_install_pairs, last_install_cycle, last_install_set;
  int unsigned n_keep_retry, n_keep_lock_retry, n_keep_spared, n_keep_evict;
  int unsigned n_wait_refused, n_wait_granted, n_corner_kept, n_corner_head, n_corner_blocked;
  int unsigned n_probe_refused, n_probe_full_passed, n_directed;

  function automatic int unsigned set_of(logic [37:0] line);
    return int'(line[SET_W-1:0]);
  endfunction

  function automatic void fail(string message);
    errors++;
    if (errors <= 20) begin
      $display("ERROR cycle %0d: %s", cycle, message);
    end
  endfunction

  // Tree PLRU, heap order, node value 1 sends the victim walk right
  function automatic void tree_touch(int unsigned set, int unsigned way);
    int unsigned node = 0;
    for (int level = LEVELS - 1; level >= 0; level--) begin
      bit right = way[level];
      m_tree[set][node] = !right;
      node = 2 * node + 1 + right;
    end
  endfunction

  function automatic bit range_allowed(logic [15:0] allowed, int unsigned first,
                                       int unsigned count);
    for (int unsigned way = first; way < first + count; way++) begin
      if (way < DCACHE_WAYS && allowed[way]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int tree_pick(int unsigned set, logic [15:0] allowed);
    int unsigned node = 0;
    int unsigned first = 0;
    int unsigned span = LEAVES;
    if (!range_allowed(allowed, 0, LEAVES)) return -1;
    while (span > 1) begin
      bit right = m_tree[set][node];
      span = span / 2;
      if (right && !range_allowed(allowed, first + span, span)) right = 0;
      else if (!right && !range_allowed(allowed, first, span)) right = 1;
      if (right) first += span;
      node = 2 * node + 1 + right;
    end
    return int'(first);
  endfunction

  function automatic void model_clear();
    foreach (m_state[set, way]) m_state[set][way] = MESI_I;
    foreach (m_tree[set, node]) m_tree[set][node] = 1'b0;
    touches.delete();
    shadow.delete();
  endfunction

  function automatic int find_line(logic [37:0] line);
    int unsigned set = set_of(line);
    for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
      if (m_state[set][way] != MESI_I && m_line[set][way] == line) return int'(way);
    end
    return -1;
  endfunction

  // ===========================================================================
  // Stimulus state
  // ===========================================================================
  typedef enum int {
    AGENT_IDLE,
    AGENT_VICTIM,
    AGENT_FILL,
    AGENT_HOLD,
    AGENT_INSTALL
  } agent_state_e;

  agent_state_e         a_state         [  AGENTS];
  logic          [37:0] a_line          [  AGENTS];
  int unsigned          a_way           [  AGENTS];
  bit                   a_group         [  AGENTS];
  bit                   a_granted       [  AGENTS];
  logic          [63:0] a_words         [  AGENTS] [DC_BANKS];

  coh_item_t            coh_queue       [       $];
  logic          [37:0] upgrade_lines   [       $];
  bit                   coh_present;
  coh_item_t            coh_item;
  logic          [ 4:0] coh_id;
  bit                   b_valid;
  coh_item_t            b_item;
  logic          [15:0] b_exclude;
  logic          [15:0] b_waiting;
  bit                   b_granted;
  logic          [ 4:0] b_id;
  coh_expect_t          rsp_expect      [       $];
  event_expect_t        event_expect    [       $];
  bit                   c_change;
  int unsigned          c_set;

  dc_fill_t             fill_queue      [       $];
  int                   fill_agent_queue[       $];

  load_s2_t             s2_loads        [       $];

  // Store-buffer drainer
  bit                   d_active;
  logic          [37:0] d_line;
  int unsigned          d_set;
  int unsigned          d_way;
  logic          [ 7:0] d_remaining;
  logic          [ 7:0] d_mask          [DC_BANKS];
  logic          [63:0] d_word          [DC_BANKS];
  bit                   d_locked;
  bit                   d_unlock_next;
  logic          [ 7:0] w_valid;
  int unsigned          w_set;
  int unsigned          w_way;
  logic          [ 7:0] w_mask          [DC_BANKS];
  logic          [63:0] w_word          [DC_BANKS];

  // Word read under the line lock
  bit                   r_active;
  int unsigned          r_set;
  int unsigned          r_way;
  int unsigned          r_bank;
  int unsigned          r_hold;
  typedef struct {
    int unsigned due;
    logic [63:0] data;
  } read_expect_t;
  read_expect_t  read_expect        [         $];
  event_expect_t lock_wait_expect   [         $];
  int unsigned   n_drain_reads;
  int unsigned   n_row_forward_b;
  int unsigned   n_row_forward_c;
  bit            c_read;
  int unsigned   c_read_set;
  int unsigned   n_lock_waits;
  int unsigned   n_amo_locks;

  // Same-row reads: loads aimed at the row and bank of a drain word landing
  // in the cycle of their bank read, then at the same word one cycle later
  bit            same_row;
  int            row_way            [LOAD_PIPES];
  int unsigned   w_index;
  bit            row_next;
  int unsigned   row_next_index;
  int unsigned   row_next_bank;
  int unsigned   row_next_way;
  int unsigned   n_same_row;
  int unsigned   n_same_row_changed;
  int unsigned   n_same_row_after;

  // Ways the store buffer keeps, and a head that holds its line
  int unsigned   k_cycles           [     KEEPS];
  bit            h_ready;

  // Plain line lock, on the SB or the AMO lock port
  bit            l_amo;
  int unsigned   l_cycles;
  int unsigned   l_set;
  int unsigned   l_way;

  // Knobs by phase
  int unsigned   p_load;
  int unsigned   p_snoop;
  int unsigned   p_mshr;
  int unsigned   p_drain;
  int unsigned   p_lock;
  int unsigned   p_keep;
  int unsigned   hot_sets;

  function automatic logic [31:0] pool_tag(int unsigned index);
    return 32'h0001_0000 + 32'(index * 32'h0000_1001);
  endfunction

  function automatic logic [5:0] random_index();
    logic [5:0] index = 6'($urandom);
    if (hot_sets != 0) begin
      index[SET_W-1:0] = SET_W'($urandom_range(hot_sets - 1));
    end
    return index;
  endfunction

  function automatic logic [37:0] random_line();
    return {pool_tag($urandom_range(TAG_POOL - 1)), random_index()};
  endfunction

  function automatic bit line_busy(logic [37:0] line);
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (a_state[agent] != AGENT_IDLE && a_line[agent] == line) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] reserved_ways(int unsigned set);
    logic [15:0] ways = '0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      bit holds = a_state[agent] inside {AGENT_FILL, AGENT_HOLD, AGENT_INSTALL};
      if (holds && set_of(a_line[agent]) == set) ways[a_way[agent]] = 1'b1;
    end
    return ways;
  endfunction

  function automatic bit random_present(output int unsigned set, output int unsigned way);
    for (int attempt = 0; attempt < 8; attempt++) begin
      set = $urandom_range(DCACHE_SETS - 1);
      if (hot_sets != 0) set = $urandom_range(hot_sets - 1);
      way = $urandom_range(DCACHE_WAYS - 1);
      if (m_state[set][way] != MESI_I) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] kept_ways(int unsigned set);
    logic [15:0] ways = '0;
    foreach (keep[entry]) begin
      if (keep[entry].valid && int'(keep[entry].set[SET_W-1:0]) == set) ways[keep[entry].way] = 1'b1;
    end
    return ways;
  endfunction

  // A valid way of a hot set that no entry keeps yet. The store buffer keeps
  // at most DCACHE_WAYS - 1 ways of a set, so the keeps stop one short of a
  // whole set.
  function automatic bit keep_pick(output int unsigned set, output int unsigned way);
    int unsigned first = $urandom_range(DCACHE_WAYS - 1);
    set = (hot_sets != 0) ? $urandom_range(hot_sets - 1) : $urandom_range(DCACHE_SETS - 1);
    for (int unsigned step = 0; step < DCACHE_WAYS; step++) begin
      way = (first + step) % DCACHE_WAYS;
      if (m_state[set][way] != MESI_I && !kept_ways(set)[way]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit keep_allowed(int unsigned set, int unsigned way);
    logic [15:0] ways = kept_ways(set);
    return ways[way] || ($countones(ways) < DCACHE_WAYS - 1);
  endfunction

  // A valid way of a hot set that no entry keeps, in a set whose other ways
  // are all kept, so that a lock on it leaves only kept and locked ways
  function automatic bit unkept_pick(output int unsigned set, output int unsigned way);
    set = (hot_sets != 0) ? $urandom_range(hot_sets - 1) : $urandom_range(DCACHE_SETS - 1);
    if ($countones(kept_ways(set)) != DCACHE_WAYS - 1) return 1'b0;
    for (way = 0; way < DCACHE_WAYS; way++) begin
      if (!kept_ways(set)[way]) return m_state[set][way] != MESI_I;
    end
    return 1'b0;
  endfunction

  function automatic logic [15:0] all_ways();
    return 16'((32'd1 << DCACHE_WAYS) - 1);
  endfunction

  function automatic logic [15:0] way_bit(int unsigned way);
    return 16'(32'd1 << way);
  endfunction

  // Ways of agents whose victim is answered and whose first fill beat has
  // not come
  function automatic logic [15:0] agent_waiting(int unsigned set);
    logic [15:0] ways = '0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (a_state[agent] == AGENT_FILL && !a_granted[agent] && set_of(a_line[agent]) == set) begin
        ways[a_way[agent]] = 1'b1;
      end
    end
    return ways;
  endfunction

  // Waiting ways of a probe or victim choice. Beyond the agents' own, often
  // a subset of the reserved ways, DCACHE_WAYS - 1 ways, one short of that,
  // or every way that no entry keeps. The open way of a full set is often a
  // kept way, so that a granted choice is cornered, or the probed line.
  function automatic logic [15:0] choose_waiting(int unsigned set, logic [15:0] reserved,
                                                 logic [37:0] line);
    logic        [15:0] ways = agent_waiting(set);
    logic        [15:0] kept = kept_ways(set) & all_ways();
    int                 open = $urandom_range(DCACHE_WAYS - 1);
    int                 other;
    int unsigned        mode = $urandom_range(9);
    if (kept != 0 && $urandom_range(1) == 0) begin
      do open = $urandom_range(DCACHE_WAYS - 1); while (!kept[open]);
    end else if (find_line(line) >= 0 && $urandom_range(1) == 0) begin
      open = find_line(line);
    end
    do other = $urandom_range(DCACHE_WAYS - 1); while (other == open);
    case (mode)
      0, 1, 2: ways |= reserved & 16'($urandom);
      3, 4:    ways = all_ways() & ~way_bit(open);
      5:       ways = all_ways() & ~way_bit(open) & ~way_bit(other);
      6:       ways |= all_ways() & ~kept & ~way_bit(open);
      default: ;
    endcase
    if ($countones(ways & all_ways()) == DCACHE_WAYS) ways[open] = 1'b0;
    return ways & all_ways();
  endfunction

  // ===========================================================================
  // Coherence stage B of the model
  // ===========================================================================
  function automatic void coh_stage_b(ref mesi_e new_state[DCACHE_WAYS], output bit update,
                                      output int unsigned update_way);
    coh_expect_t        wanted;
    int unsigned        set = set_of(b_item.line);
    logic        [15:0] lock_vec = '0;
    logic        [15:0] hit_vec = '0;
    logic        [15:0] valid_vec = '0;
    logic        [15:0] shadow_vec = '0;
    logic        [15:0] keep_vec = '0;
    logic        [15:0] allowed;
    logic        [15:0] spare;
    logic        [15:0] free_ways;
    logic        [15:0] waiting;
    bit                 waiting_full;
    bit                 cornered;
    int                 hit_way = -1;
    mesi_e              old_state;
    mesi_e              next_state;
    bit                 changes = 0;
    int unsigned        way = 0;

    for (int unsigned index = 0; index < DCACHE_WAYS; index++) begin
      valid_vec[index] = (m_state[set][index] != MESI_I);
      hit_vec[index]   = valid_vec[index] && (m_line[set][index] == b_item.line);
      if (hit_vec[index]) hit_way = int'(index);
      lock_vec[index]  = (sb_lock.valid && int'(sb_lock.set[SET_W-1:0]) == set
                          && int'(sb_lock.way) == index)
                         || (amo_lock.valid && int'(amo_lock.set[SET_W-1:0]) == set
                          && int'(amo_lock.way) == index)
                         || (w_valid != 0 && w_set == set && w_way == index);
    end
    foreach (shadow[slot]) begin
      if (int'(cycle) - int'(shadow[slot].due) inside {[0 : SHADOW - 1]}
          && shadow[slot].set == set) begin
        shadow_vec[shadow[slot].way] = 1'b1;
      end
    end
    foreach (keep[entry]) begin
      if (keep[entry].valid && int'(keep[entry].set[SET_W-1:0]) == set) begin
        keep_vec[keep[entry].way] = 1'b1;
      end
    end

    // At most one way of the set left open by waiting reservations, and
    // for a granted choice every way kept or waiting with the head not ready
    waiting      = b_waiting & all_ways();
    waiting_full = $countones(all_ways() & ~waiting) <= 1;
    cornered     = b_granted && !sb_head_ready && ((keep_vec | waiting) & all_ways()) == all_ways();

    wanted.retry    = 0;
    wanted.kept     = keep_vec;
    wanted.cornered = 0;
    wanted.branch   = BRANCH_NONE;
    wanted.hit      = 0;
    wanted.way      = 0;
    wanted.data     = '0;
    wanted.due      = cycle + 2;
    wanted.op       = b_item.op;
    wanted.id       = b_id;
    wanted.tag      = b_item.line[37:6];
    wanted.item     = b_item;
    wanted.state    = MESI_I;
    update          = 0;
    update_way      = 0;

    case (b_item.op)
      COH_PROBE: begin
        n_probe++;
        wanted.hit    = (hit_way >= 0);
        wanted.branch = BRANCH_PROBE;
        if (hit_way >= 0) begin
          wanted.way   = hit_way;
          wanted.state = m_state[set][hit_way];
        end
        if (waiting_full && wanted.hit && wanted.state == MESI_S) begin
          wanted.retry  = 1;
          wanted.branch = BRANCH_PROBE_REFUSED;
          n_probe_refused++;
        end else if (waiting_full) begin
          n_probe_full_passed++;
        end
      end
      COH_SNP_SHARED, COH_SNP_INVAL: begin
        wanted.hit = (hit_way >= 0);
        if (hit_way < 0) begin
          n_snoop_miss++;
        end else begin
          wanted.way   = hit_way;
          wanted.state = m_state[set][hit_way];
          if (lock_vec[hit_way]) begin
            wanted.retry = 1;
            n_snoop_retry++;
            lock_wait_expect.push_back('{cycle + 1, LINE_EVENT_INVAL, b_item.line});
          end else begin
            n_snoop_hit++;
            next_state = (b_item.op == COH_SNP_SHARED) ? MESI_S : MESI_I;
            if (wanted.state == MESI_M) begin
              n_snoop_data++;
              for (int bank = 0; bank < DC_BANKS; bank++) begin
                wanted.data[bank*64+:64] = m_data[set][hit_way][bank];
              end
            end
            new_state[hit_way] = next_state;
            update             = 1;
            update_way         = hit_way;
            if (next_state == MESI_I) begin
              event_expect.push_back('{cycle + 1, LINE_EVENT_INVAL, b_item.line});
            end else if (wanted.state inside {MESI_M, MESI_E}) begin
              event_expect.push_back('{cycle + 1, LINE_EVENT_DOWNGRADE, b_item.line});
            end
          end
        end
      end
      COH_VICTIM: begin
        int pick;
        // An unanswered choice takes nothing from a set with DCACHE_WAYS - 1
        // ways waiting. Otherwise an invalid way, then a way no entry keeps,
        // and a kept way only for a cornered choice.
        logic [15:0] ways_all = all_ways();
        allowed   = ~lock_vec & ~shadow_vec & ~hit_vec & ~b_exclude & ways_all;
        spare     = allowed & ~keep_vec;
        free_ways = spare & ~valid_vec;
        pick      = -1;
        if (!b_granted && waiting_full) begin
          wanted.branch = BRANCH_WAIT_REFUSED;
          n_wait_refused++;
        end else if (free_ways != 0) begin
          wanted.branch = BRANCH_FREE;
          pick          = tree_pick(set, free_ways);
        end else if (spare != 0) begin
          wanted.branch = BRANCH_SPARE;
          pick          = tree_pick(set, spare);
        end else if (cornered && allowed != 0) begin
          wanted.branch   = BRANCH_KEPT;
          wanted.cornered = 1;
          pick            = tree_pick(set, allowed);
          n_corner_kept++;
        end else if (cornered) begin
          wanted.branch = BRANCH_CORNER_BLOCKED;
          n_corner_blocked++;
        end else if (b_granted && ((keep_vec | waiting) & ways_all) == ways_all) begin
          wanted.branch = BRANCH_CORNER_HEAD;
          n_corner_head++;
        end else begin
          wanted.branch = BRANCH_RETRY;
        end
        if (b_granted && waiting_full && pick >= 0) n_wait_granted++;
        if (wanted.branch inside {BRANCH_RETRY, BRANCH_CORNER_HEAD}) begin
          if (allowed != 0) n_keep_retry++;
          if (keep_vec != 0 && (lock_vec & ~keep_vec) != 0 && (keep_vec | lock_vec) == ways_all) begin
            n_keep_lock_retry++;
          end
        end
        if (wanted.branch inside {BRANCH_FREE, BRANCH_SPARE} && (allowed & keep_vec) != 0) begin
          n_keep_spared++;
          if (free_ways == 0) n_keep_evict++;
        end
        if (pick < 0) begin
          wanted.retry = 1;
          n_victim_retry++;
        end else begin
          n_victim++;
          wanted.way   = pick;
          wanted.state = m_state[set][pick];
          wanted.hit   = (wanted.state != MESI_I);
          wanted.tag   = m_line[set][pick][37:6];
          if (wanted.state == MESI_M) begin
            n_victim_dirty++;
            for (int bank = 0; bank < DC_BANKS; bank++) begin
              wanted.data[bank*64+:64] = m_data[set][pick][bank];
            end
          end
          if (wanted.state != MESI_I) begin
            event_expect.push_back('{cycle + 1, LINE_EVENT_INVAL, m_line[set][pick]});
          end
          new_state[pick] = MESI_I;
          update          = 1;
          update_way      = pick;
          shadow.push_back('{cycle + 1, set, pick, 0});
        end
      end
      COH_INSTALL: begin
        n_install++;
        if (last_install_cycle + 2 == cycle && last_install_set == set) n_install_pairs++;
        last_install_cycle = cycle;
        last_install_set   = set;
        way                = b_item.way;
        wanted.way         = way;
        wanted.hit         = hit_vec[way];
        wanted.state       = m_state[set][way];
        if ((hit_vec & ~(16'(1) << way)) != 0) fail("install would duplicate a line");
        new_state[way]  = b_item.state;
        install_pending = 1;
        install_line    = b_item.line;
        update          = 1;
        update_way      = way;
        touches.push_back('{cycle + 1, set, way, 1});
      end
      COH_SET_STATE: begin
        n_upgrade++;
        way          = b_item.way;
        wanted.way   = way;
        wanted.hit   = hit_vec[way];
        wanted.state = m_state[set][way];
        if (hit_vec[way]) begin
          new_state[way] = b_item.state;
          update         = 1;
          update_way     = way;
          changes        = 1;
        end
      end
      default: fail("bad op in model");
    endcase
    c_change = update && (b_item.op != COH_INSTALL);
    rsp_expect.push_back(wanted);
  endfunction

  function automatic string rsp_summary(logic retry, logic hit, int unsigned way, mesi_e state,
                                        logic [31:0] tag);
    return $sformatf("retry %b hit %b way %0d %s tag %h", retry, hit, way, state.name(), tag);
  endfunction

  // A retried victim reports nothing else, and the tag of an invalid victim
  // is whatever the RAM held
  // Expected row of a probe or victim response: the model's tags and the
  // install now in stage B, whose tag write has already happened
  logic [15:0][31:0] row_expect;
  bit                row_known  [DCACHE_WAYS];

  function automatic void rsp_row(int unsigned set);
    row_expect = '0;
    for (int way = 0; way < DCACHE_WAYS; way++) begin
      row_expect[way] = m_line[set][way][37:6];
      row_known[way]  = m_tag_known[set][way];
    end
    if (b_install_now && set_of(b_install_line) == set) begin
      row_expect[b_install_way] = b_install_line[37:6];
      row_known[b_install_way]  = 1;
    end
  endfunction

  // Row an install carries: what its MSHR would have kept
  function automatic logic [15:0][31:0] install_row(int unsigned set);
    logic [15:0][31:0] row = '0;
    for (int way = 0; way < DCACHE_WAYS; way++) row[way] = m_line[set][way][37:6];
    if (b_valid && b_item.op == COH_INSTALL && set_of(b_item.line) == set) begin
      row[b_item.way] = b_item.line[37:6];
    end
    return row;
  endfunction

  function automatic bit rsp_matches(coh_expect_t wanted);
    bit full = !wanted.retry || wanted.op != COH_VICTIM;
    bit tag_known = wanted.hit || wanted.op != COH_VICTIM;
    if (!coh_rsp.valid || coh_rsp.op != wanted.op || coh_rsp.id != wanted.id) return 0;
    if (coh_rsp.retry != wanted.retry) return 0;
    if (full && (coh_rsp.hit != wanted.hit || coh_rsp.state != wanted.state)) return 0;
    if (wanted.retry) return 1;
    if (int'(coh_rsp.way) != wanted.way || coh_rsp.data != wanted.data) return 0;
    if (wanted.op == COH_VICTIM && wanted.kept[coh_rsp.way] && !wanted.cornered) return 0;
    if (wanted.op inside {COH_PROBE, COH_VICTIM}) begin
      for (int way = 0; way < DCACHE_WAYS; way++) begin
        if (row_known[way] && coh_rsp.row[way] != row_expect[way]) return 0;
      end
    end
    return !tag_known || coh_rsp.tag == wanted.tag;
  endfunction

  // ===========================================================================
  // Agents
  // ===========================================================================
  function automatic coh_item_t new_item(coh_op_e op, logic [37:0] line, int unsigned way,
                                         mesi_e state, kind_e kind, int agent);
    coh_item_t item;
    item.op            = op;
    item.line          = line;
    item.way           = way;
    item.extra_exclude = '0;
    item.state         = state;
    item.kind          = kind;
    item.agent         = agent;
    item.granted       = 0;
    item.fixed         = 0;
    item.fixed_exclude = '0;
    item.fixed_waiting = '0;
    item.head_ready    = 0;
    item.sb_lock_way   = -1;
    item.amo_lock_way  = -1;
    item.want_branch   = BRANCH_NONE;
    return item;
  endfunction

  function automatic void push_victim(int agent);
    coh_item_t item;
    item = new_item(COH_VICTIM, a_line[agent], 0, MESI_I, KIND_MSHR, agent);
    if ($urandom_range(3) == 0) item.extra_exclude = 16'($urandom);
    item.granted = 1'($urandom);
    coh_queue.push_back(item);
  endfunction

  function automatic void agents_start();
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (a_state[agent] == AGENT_IDLE && $urandom_range(99) < p_mshr) begin
        logic [37:0] line = random_line();
        if (find_line(line) < 0 && !line_busy(line)) begin
          a_line[agent]  = line;
          a_state[agent] = AGENT_VICTIM;
          a_group[agent] = 1'b0;
          push_victim(agent);
        end
      end
    end
  endfunction

  // Several agents fill one set and send their installs back to back
  function automatic void agents_group(int unsigned set);
    for (int agent = 0; agent < AGENTS && agent < DCACHE_WAYS; agent++) begin
      logic [37:0] line;
      int          attempt = 0;
      bit          taken;
      do begin
        line = {pool_tag($urandom_range(TAG_POOL - 1)), 6'($urandom)};
        line[SET_W-1:0] = SET_W'(set);
        attempt++;
        taken = (find_line(line) >= 0) || line_busy(line);
      end while (taken && attempt < 50);
      if (attempt < 50) begin
        a_line[agent]  = line;
        a_state[agent] = AGENT_VICTIM;
        a_group[agent] = 1'b1;
        push_victim(agent);
      end
    end
  endfunction

  function automatic void agent_response(int agent, coh_rsp_t rsp, bit granted);
    if (a_state[agent] == AGENT_VICTIM) begin
      if (rsp.retry) begin
        push_victim(agent);
      end else begin
        a_way[agent]     = int'(rsp.way);
        a_state[agent]   = AGENT_FILL;
        a_granted[agent] = granted;
        for (int bank = 0; bank < DC_BANKS; bank++) a_words[agent][bank] = {$urandom, $urandom};
        for (int order = 0; order < 2; order++) begin
          dc_fill_t beat;
          beat       = '0;
          beat.valid = 1'b1;
          beat.set   = SET_BITS'(set_of(a_line[agent]));
          beat.way   = WAY_BITS'(a_way[agent]);
          beat.beat  = (order == 0) ? 1'($urandom) : !fill_queue[$].beat;
          for (int word = 0; word < 4; word++) begin
            beat.data[word*64+:64] = a_words[agent][beat.beat*4+word];
          end
          fill_queue.push_back(beat);
          fill_agent_queue.push_back(agent);
        end
      end
    end else if (a_state[agent] == AGENT_INSTALL) begin
      a_state[agent] = AGENT_IDLE;
    end
  endfunction

  function automatic void agent_install(int agent);
    coh_item_t   item;
    mesi_e       state;
    int unsigned choice = $urandom_range(2);
    case (choice)
      0:       state = MESI_S;
      1:       state = MESI_E;
      default: state = MESI_M;
    endcase
    item = new_item(COH_INSTALL, a_line[agent], a_way[agent], state, KIND_MSHR, agent);
    coh_queue.push_back(item);
    a_state[agent] = AGENT_INSTALL;
  endfunction

  function automatic void agents_release_group();
    bit ready = 1;
    bit any = 0;
    for (int agent = 0; agent < AGENTS; agent++) begin
      if (a_group[agent] && a_state[agent] != AGENT_IDLE) begin
        any = 1;
        if (a_state[agent] != AGENT_HOLD) ready = 0;
      end
    end
    if (any && ready) begin
      for (int agent = 0; agent < AGENTS; agent++) begin
        if (a_group[agent] && a_state[agent] == AGENT_HOLD) begin
          // probes of the same set just ahead of the install, so that its
          // tag write meets their reads in stages B and C
          int unsigned set = set_of(a_line[agent]);
          for (int probe = $urandom_range(2); probe > 0; probe--) begin
            int way = $urandom_range(DCACHE_WAYS - 1);
            coh_queue.push_back(new_item(COH_PROBE, m_line[set][way], 0, MESI_I, KIND_SNOOP, -1));
          end
          agent_install(agent);
        end
      end
    end
  endfunction

  function automatic void snoop_start();
    coh_item_t   item;
    int unsigned set;
    int unsigned way;
    int unsigned choice = $urandom_range(9);
    bit          upgrade;
    item = new_item(COH_PROBE, random_line(), 0, MESI_I, KIND_SNOOP, -1);
    if (choice < 7 && random_present(set, way)) item.line = m_line[set][way];
    choice = $urandom_range(4);
    case (choice)
      0:       item.op = COH_PROBE;
      1, 2:    item.op = COH_SNP_SHARED;
      default: item.op = COH_SNP_INVAL;
    endcase
    upgrade = ($urandom_range(5) == 0) && random_present(set, way);
    // One Upgrade per line, as there is one MSHR per line
    if (upgrade && m_state[set][way] == MESI_S && !line_busy(m_line[set][way])) begin
      foreach (upgrade_lines[index]) if (upgrade_lines[index] == m_line[set][way]) upgrade = 0;
    end
    if (upgrade && m_state[set][way] == MESI_S && !line_busy(m_line[set][way])) begin
      upgrade_lines.push_back(m_line[set][way]);
      item.op    = COH_SET_STATE;
      item.line  = m_line[set][way];
      item.way   = way;
      item.state = MESI_M;
      item.kind  = KIND_UPGRADE;
    end
    coh_queue.push_back(item);
  endfunction

  // ===========================================================================
  // One cycle
  // ===========================================================================
  logic [7:0] drain_gnt_expect;

  task automatic drive();
    bit present;
    // Coherence request, exclude taken when first presented
    present = coh_queue.size() != 0 && !coh_present;
    if (present && coh_queue[0].op != COH_INSTALL) present = $urandom_range(3) != 0;
    if (present) begin
      coh_item      = coh_queue.pop_front();
      coh_present   = 1'b1;
      coh_id        = 5'(coh_id + 1);
      coh_req       = '0;
      coh_req.valid = 1'b1;
      coh_req.op    = coh_item.op;
      coh_req.id    = coh_id;
      coh_req.line  = coh_item.line;
      coh_req.way   = WAY_BITS'(coh_item.way);
      coh_req.state = coh_item.state;
      if (coh_item.op == COH_INSTALL) coh_req.row = install_row(set_of(coh_item.line));

      // Waiting ways of a victim choice are reserved, so they are excluded too.
      // Other operations carry random waiting and granted fields, which they
      // must ignore.
      if (coh_item.fixed) begin
        coh_req.exclude = coh_item.fixed_exclude;
        coh_req.waiting = coh_item.fixed_waiting;
        coh_req.granted = coh_item.granted;
      end else if (coh_item.op inside {COH_PROBE, COH_VICTIM}) begin
        logic [15:0] reserved = reserved_ways(set_of(coh_item.line)) | coh_item.extra_exclude;
        coh_req.waiting = choose_waiting(set_of(coh_item.line), reserved, coh_item.line);
        if (coh_item.op == COH_VICTIM) begin
          coh_req.exclude = reserved | coh_req.waiting;
          coh_req.granted = coh_item.granted;
        end else begin
          coh_req.granted = ($urandom_range(3) == 0);
        end
      end else if (coh_item.op != COH_INSTALL) begin
        coh_req.waiting = 16'($urandom) & all_ways();
        coh_req.granted = 1'($urandom);
      end
    end else if (!coh_present) begin
      coh_req = '0;
      if ($urandom_range(1) == 0) begin
        coh_req.line = 38'({$urandom, $urandom});
      end
    end

    // Loads
    s2_load_ppn();
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      load_req[pipe] = '0;
      if ($urandom_range(99) < p_load) begin
        int unsigned set;
        int unsigned way;
        load_req[pipe].valid = 1'b1;
        load_req[pipe].bank  = 3'($urandom);
        if ($urandom_range(1) == 0 && random_present(set, way)) begin
          load_req[pipe].set = m_line[set][way][5:0];
        end else begin
          load_req[pipe].set = random_index();
        end
      end
    end

    // Same-row reads
    foreach (row_way[pipe]) row_way[pipe] = -1;
    if (same_row && w_valid != 0) begin
      int unsigned bank;
      do bank = $urandom_range(DC_BANKS - 1); while (!w_valid[bank]);
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        load_req[pipe]       = '0;
        load_req[pipe].valid = 1'b1;
        load_req[pipe].bank  = 3'(bank);
        load_req[pipe].set   = 6'(w_index);
        row_way[pipe]        = (pipe == 0 || $urandom_range(1) == 0) ? int'(w_way) : -1;
      end
      row_next       = 1'b1;
      row_next_index = w_index;
      row_next_bank  = bank;
      row_next_way   = w_way;
    end else if (same_row && row_next) begin
      load_req[0]       = '0;
      load_req[0].valid = 1'b1;
      load_req[0].bank  = 3'(row_next_bank);
      load_req[0].set   = 6'(row_next_index);
      row_way[0]        = int'(row_next_way);
      row_next          = 1'b0;
    end

    // Ages of this cycle's loads
    begin
      int unsigned head;
      int unsigned taken[$];
      int unsigned distance;
      head = $urandom_range(255);
      for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
        do distance = $urandom_range(127); while (distance inside {taken});
        taken.push_back(distance);
        load_age[pipe]    = distance;
        load_req[pipe].lq = lq_tag_t'(8'((head + distance) % 256));
      end
    end

    // Fill beats
    fill = '0;
    if (fill_queue.size() != 0 && $urandom_range(2) != 0) begin
      int agent;
      fill  = fill_queue.pop_front();
      agent = fill_agent_queue.pop_front();
      n_fill_beats++;
      if (agent >= 0) a_granted[agent] = 1'b1;
      if (agent >= 0 && (fill_agent_queue.size() == 0 || fill_agent_queue[0] != agent)) begin
        if (a_group[agent]) a_state[agent] = AGENT_HOLD;
        else agent_install(agent);
      end
    end

    // Drain and locks
    if (!d_active && !d_unlock_next && l_cycles == 0 && $urandom_range(99) < p_drain) begin
      int unsigned set;
      int unsigned way;
      if (random_present(set, way) && m_state[set][way] inside {MESI_M, MESI_E}) begin
        d_active    = 1'b1;
        d_set       = set;
        d_way       = way;
        d_line      = m_line[set][way];
        d_remaining = 8'($urandom) | 8'h01;
        d_locked    = 1'b0;
        for (int bank = 0; bank < DC_BANKS; bank++) begin
          d_mask[bank] = 8'($urandom) | 8'h01;
          d_word[bank] = {$urandom, $urandom};
        end
      end
    end
    if (!d_active && !d_unlock_next && l_cycles == 0 && $urandom_range(99) < p_lock) begin
      int unsigned set;
      int unsigned way;
      if ((p_keep != 0 && $urandom_range(1) == 0 && unkept_pick(set, way)) || random_present(set, way)) begin
        l_cycles = $urandom_range(2, 12);
        l_set    = set;
        l_way    = way;
        l_amo    = 1'($urandom);
        if (l_amo) n_amo_locks++;
      end
    end
    if (!d_active && !d_unlock_next && l_cycles == 0 && !r_active && r_hold == 0 && w_valid == 0
        && $urandom_range(
            99
        ) < p_drain / 2) begin
      int unsigned set;
      int unsigned way;
      if (random_present(set, way) && m_state[set][way] inside {MESI_M, MESI_E}) begin
        r_active = 1'b1;
        r_set    = set;
        r_way    = way;
        r_bank   = $urandom_range(DC_BANKS - 1);
      end
    end
    drain = '0;
    if (r_active) begin
      drain.valid[r_bank] = 1'b1;
      drain.read          = 1'b1;
      drain.set           = SET_BITS'(m_line[r_set][r_way][5:0]);
      drain.way           = WAY_BITS'(r_way);
      drain.urgent        = 1'($urandom);
      drain.data[r_bank]  = {$urandom, $urandom};
    end else if (d_active) begin
      drain.valid = d_remaining;
      drain.set = SET_BITS'(d_line[5:0]);
      drain.way = WAY_BITS'(d_way);
      drain.urgent = 1'($urandom);
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        drain.mask[bank] = d_mask[bank];
        drain.data[bank] = d_word[bank];
      end
    end
    sb_lock  = '0;
    amo_lock = '0;
    if (r_active || r_hold != 0) begin
      sb_lock.valid = 1'b1;
      sb_lock.set   = SET_BITS'(r_set);
      sb_lock.way   = WAY_BITS'(r_way);
    end else if (d_locked || d_unlock_next) begin
      sb_lock.valid = 1'b1;
      sb_lock.set   = SET_BITS'(d_line[5:0]);
      sb_lock.way   = WAY_BITS'(d_way);
    end else if (l_cycles != 0 && l_amo) begin
      amo_lock.valid = 1'b1;
      amo_lock.set   = SET_BITS'(l_set);
      amo_lock.way   = WAY_BITS'(l_way);
    end else if (l_cycles != 0) begin
      sb_lock.valid = 1'b1;
      sb_lock.set   = SET_BITS'(l_set);
      sb_lock.way   = WAY_BITS'(l_way);
    end

    // Kept ways, mostly on lines of the model, and a head line that is often
    // the line of an agent choosing its victim. Phases without keeps draw no
    // random numbers here, so their stimulus stays as it was.
    for (int entry = 0; entry < KEEPS; entry++) begin
      if (k_cycles[entry] != 0) begin
        k_cycles[entry]--;
        if (k_cycles[entry] == 0) keep[entry] = '0;
      end else if (p_keep != 0 && $urandom_range(99) < p_keep) begin
        int unsigned set;
        int unsigned way;
        if ((keep_pick(set, way) || $urandom_range(7) == 0) && keep_allowed(set, way)) begin
          keep[entry].valid = 1'b1;
          keep[entry].set   = SET_BITS'(set);
          keep[entry].way   = WAY_BITS'(way);
          k_cycles[entry]   = $urandom_range(10, 120);
        end
      end
    end

    // Head holding its line, only while some entry keeps a way, since a head
    // that holds its line always has room
    if (p_keep != 0) begin
      if ($urandom_range(15) == 0) h_ready = !h_ready;
    end else begin
      h_ready = 0;
    end
    sb_head_ready = 1'b0;
    foreach (keep[entry]) if (keep[entry].valid && h_ready) sb_head_ready = 1'b1;

    // A directed case sets the head and the locks of its stage B
    if (b_valid && b_item.fixed) begin
      sb_head_ready = b_item.head_ready;
      if (b_item.sb_lock_way >= 0) begin
        sb_lock.valid = 1'b1;
        sb_lock.set   = SET_BITS'(set_of(b_item.line));
        sb_lock.way   = WAY_BITS'(b_item.sb_lock_way);
      end
      if (b_item.amo_lock_way >= 0) begin
        amo_lock.valid = 1'b1;
        amo_lock.set   = SET_BITS'(set_of(b_item.line));
        amo_lock.way   = WAY_BITS'(b_item.amo_lock_way);
      end
    end
  endtask

  task automatic s2_load_ppn();
    load_ppn = '0;
    foreach (s2_loads[index]) begin
      load_ppn[s2_loads[index].pipe] = s2_loads[index].ppn;
    end
  endtask

  function automatic void check_and_update();
    bit          expect_data_read;
    bit          expect_tag_write;
    bit          ready_expect;
    int unsigned b_set;
    bit          claimed          [   DC_BANKS];
    int unsigned row              [   DC_BANKS];
    load_s2_t    next_loads       [          $];
    mesi_e       new_state        [DCACHE_WAYS];
    bit          update = 0;
    int unsigned update_way = 0;
    bit          block;

    // Coherence stage B
    install_pending  = 0;
    b_set            = set_of(b_item.line);
    expect_data_read = 0;
    expect_tag_write = active && coh_present && coh_item.op == COH_INSTALL;
    if (b_valid && b_item.op inside {COH_SNP_SHARED, COH_SNP_INVAL, COH_VICTIM}) begin
      for (int way = 0; way < DCACHE_WAYS; way++) begin
        if (m_state[b_set][way] == MESI_M) expect_data_read = 1;
      end
    end
    foreach (new_state[way]) new_state[way] = m_state[b_set][way];
    block = c_change && (c_set == int'(drain.set[SET_W-1:0]));
    c_change = 0;
    if (b_valid) begin
      coh_stage_b(new_state, update, update_way);
      if (b_item.op inside {COH_SNP_SHARED, COH_SNP_INVAL, COH_VICTIM, COH_SET_STATE}
          && b_set == int'(drain.set[SET_W-1:0])) begin
        block = 1;
      end
    end
    if (active && coh_present && coh_item.op inside {COH_SNP_SHARED, COH_SNP_INVAL}
        && set_of(coh_item.line) == int'(drain.set[SET_W-1:0])) begin
      block = 1;
    end
    c_set = b_set;

    // An install taken now writes a row that a probe or victim read in stage
    // B or C of the same set must pick up
    if (active && coh_present && coh_item.op == COH_INSTALL) begin
      if (b_valid && b_item.op inside {COH_PROBE, COH_VICTIM} && b_set == set_of(
              coh_item.line
          )) begin
        n_row_forward_b++;
      end
      if (c_read && c_read_set == set_of(coh_item.line)) n_row_forward_c++;
    end
    c_read         = b_valid && b_item.op inside {COH_PROBE, COH_VICTIM};
    c_read_set     = b_set;

    // Coherence handshake
    b_install_now  = b_valid && b_item.op == COH_INSTALL;
    b_install_line = b_item.line;
    b_install_way  = b_item.way;
    ready_expect   = active;
    if (coh_ready !== ready_expect)
      fail($sformatf("coh_ready %b, expected %b", coh_ready, ready_expect));
    b_valid = coh_present && coh_ready;
    if (b_valid) begin
      b_item      = coh_item;
      b_exclude   = coh_req.exclude;
      b_waiting   = coh_req.waiting;
      b_granted   = coh_req.granted;
      b_id        = coh_req.id;
      coh_present = 1'b0;
    end

    // Coherence response and line events
    if (rsp_expect.size() != 0 && rsp_expect[0].due == cycle) begin
      coh_expect_t wanted = rsp_expect.pop_front();
      rsp_row(set_of(wanted.item.line));
      if (!rsp_matches(wanted)) begin
        fail($sformatf(
             "coh rsp %s line %h: got %s, expected %s",
             wanted.op.name(),
             wanted.item.line,
             rsp_summary(
                 coh_rsp.retry, coh_rsp.hit, coh_rsp.way, coh_rsp.state, coh_rsp.tag
             ),
             rsp_summary(
                 wanted.retry, wanted.hit, wanted.way, wanted.state, wanted.tag
             )
             ));
      end
      if (wanted.item.kind == KIND_UPGRADE) begin
        foreach (upgrade_lines[index]) begin
          if (upgrade_lines[index] == wanted.item.line) upgrade_lines.delete(index);
        end
      end
      if (wanted.item.kind == KIND_MSHR) begin
        agent_response(wanted.item.agent, coh_rsp, wanted.item.granted);
      end else if (wanted.item.kind == KIND_DIRECTED) begin
        directed_result(wanted);
      end else if (wanted.retry) begin
        coh_queue.push_back(wanted.item);
      end
    end else if (coh_rsp.valid) begin
      fail("unexpected coh response");
    end
    if (event_expect.size() != 0 && event_expect[0].due == cycle) begin
      event_expect_t wanted = event_expect.pop_front();
      n_events++;
      if (!line_event.valid || line_event.kind != wanted.kind || line_event.line != wanted.line) begin
        fail($sformatf(
             "line event got v%b %s %h, expected %s %h",
             line_event.valid,
             line_event.kind.name(),
             line_event.line,
             wanted.kind.name(),
             wanted.line
             ));
      end
      if (d_active && wanted.line == d_line) d_active = 0;
    end else if (line_event.valid) begin
      fail($sformatf("unexpected line event %h", line_event.line));
    end

    if (lock_wait_expect.size() != 0 && lock_wait_expect[0].due == cycle) begin
      event_expect_t wanted = lock_wait_expect.pop_front();
      n_lock_waits++;
      if (!lock_wait.valid || lock_wait.line != wanted.line) begin
        fail($sformatf(
             "lock_wait got v%b %h, expected %h", lock_wait.valid, lock_wait.line, wanted.line));
      end
    end else if (lock_wait.valid) begin
      fail($sformatf("unexpected lock_wait %h", lock_wait.line));
    end
    if (read_expect.size() != 0 && read_expect[0].due == cycle) begin
      read_expect_t wanted = read_expect.pop_front();
      n_drain_reads++;
      if (!drain_rdata.valid || drain_rdata.data != wanted.data) begin
        fail($sformatf(
             "drain read got v%b %h, expected %h", drain_rdata.valid, drain_rdata.data, wanted.data
             ));
      end
    end else if (drain_rdata.valid) begin
      fail("unexpected drain read data");
    end

    // Load S2
    foreach (s2_loads[index]) begin
      load_s2_t            load = s2_loads[index];
      int unsigned         set = int'(load.index[SET_W-1:0]);
      logic         [37:0] line = {load.ppn, load.index};
      int                  way = find_line(line);
      dc_load_rsp_t        rsp = load_rsp[load.pipe];
      if (way >= 0) begin
        n_load_hit++;
        if (!rsp.hit || int'(rsp.way) != way || rsp.state != m_state[set][way]
            || rsp.data != load.words[way]) begin
          fail($sformatf(
               "load pipe %0d line %h: got %p, expected way %0d %s %h",
               load.pipe,
               line,
               rsp,
               way,
               m_state[set][way].name(),
               load.words[way]
               ));
        end
        touches.push_back('{cycle + 1, set, way, 0});
      end else begin
        n_load_miss++;
        if (rsp.hit) fail($sformatf("load pipe %0d line %h hit, expected miss", load.pipe, line));
      end
    end

    // Load S1, after the coherence read and a drain read
    foreach (claimed[bank]) begin
      claimed[bank] = expect_data_read;
      row[bank]     = b_set;
      if (drain.read && drain.valid[bank] && active && !block && !expect_data_read) begin
        claimed[bank] = 1;
        row[bank]     = int'(drain.set[SET_W-1:0]);
      end
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      bit first;
      bit lower_pipe_younger;
      first              = load_req[pipe].valid;
      lower_pipe_younger = 1'b0;
      for (int other = 0; other < LOAD_PIPES; other++) begin
        if (other != pipe && load_req[other].valid && load_req[other].bank == load_req[pipe].bank &&
            load_req[other].set != load_req[pipe].set) begin
          if (load_age[other] < load_age[pipe]) first = 1'b0;
          else if (other < pipe) lower_pipe_younger = 1'b1;
        end
      end
      if (first && !claimed[load_req[pipe].bank]) begin
        claimed[load_req[pipe].bank] = 1;
        row[load_req[pipe].bank]     = int'(load_req[pipe].set[SET_W-1:0]);
        if (lower_pipe_younger && active && !expect_tag_write) n_load_age_won++;
      end
    end
    for (int pipe = 0; pipe < LOAD_PIPES; pipe++) begin
      bit gnt = active && load_req[pipe].valid && !expect_tag_write
                && row[load_req[pipe].bank] == int'(load_req[pipe].set[SET_W-1:0]);
      if (load_gnt[pipe] !== gnt)
        fail($sformatf("load_gnt[%0d] %b, expected %b", pipe, load_gnt[pipe], gnt));
      if (load_req[pipe].valid && !gnt) n_load_refused++;
      if (gnt) begin
        load_s2_t load;
        int unsigned set = int'(load_req[pipe].set[SET_W-1:0]);
        int unsigned way;
        load.pipe  = pipe;
        load.index = load_req[pipe].set;
        load.ppn   = pool_tag($urandom_range(TAG_POOL - 1));
        if (row_way[pipe] >= 0) begin
          way = row_way[pipe];
          load.ppn = m_line[set][way][37:6];
          count_same_row(load_req[pipe].bank, set, way);
        end else if ($urandom_range(3) != 0) begin
          way = $urandom_range(DCACHE_WAYS - 1);
          load.ppn = m_line[set][way][37:6];
        end
        for (int index = 0; index < DCACHE_WAYS; index++) begin
          load.words[index] = m_data[set][index][load_req[pipe].bank];
        end
        next_loads.push_back(load);
      end
    end
    s2_loads = next_loads;

    // Drain grants
    for (int bank = 0; bank < DC_BANKS; bank++) begin
      drain_gnt_expect[bank] = active && drain.valid[bank] && !block
                               && (drain.read ? !expect_data_read
                                   : !(fill.valid && fill.beat == 1'(bank / 4)));
    end
    if (drain_gnt !== drain_gnt_expect) begin
      fail($sformatf("drain_gnt %b, expected %b", drain_gnt, drain_gnt_expect));
    end

    // Array writes landing at this edge
    if (w_valid != 0) begin
      for (int bank = 0; bank < DC_BANKS; bank++) begin
        if (w_valid[bank]) begin
          for (int byte_index = 0; byte_index < 8; byte_index++) begin
            if (w_mask[bank][byte_index]) begin
              m_data[w_set][w_way][bank][byte_index*8+:8] = w_word[bank][byte_index*8+:8];
            end
          end
          n_drain_words++;
        end
      end
      m_state[w_set][w_way] = MESI_M;
    end
    if (update) begin
      m_state[b_set][update_way] = new_state[update_way];
    end
    if (install_pending) begin
      m_line[b_set][update_way]      = install_line;
      m_tag_known[b_set][update_way] = 1;
    end
    for (int pass = 0; pass < 2; pass++) begin
      foreach (touches[index]) begin
        if (touches[index].due == cycle && touches[index].install == (pass == 1)) begin
          tree_touch(touches[index].set, touches[index].way);
        end
      end
    end
    while (touches.size() != 0 && touches[0].due <= cycle) void'(touches.pop_front());
    while (shadow.size() != 0 && int'(cycle) - int'(shadow[0].due) >= int'(SHADOW) - 1) begin
      void'(shadow.pop_front());
    end
  endfunction

  // A read of a row in the cycle its write lands must see the old word, and a
  // read one cycle later the new one. Both come from m_data, which takes the
  // write only after the loads of this cycle have captured their words.
  function automatic void count_same_row(int unsigned bank, int unsigned set, int unsigned way);
    if (m_state[set][way] == MESI_I) return;
    if (w_valid[bank] && w_set == set && w_way == way) begin
      n_same_row++;
      for (int byte_index = 0; byte_index < 8; byte_index++) begin
        if (w_mask[bank][byte_index] &&
            w_word[bank][byte_index*8+:8] != m_data[set][way][bank][byte_index*8+:8]) begin
          n_same_row_changed++;
          break;
        end
      end
    end else if (!w_valid[bank]) begin
      n_same_row_after++;
    end
  endfunction

  // Fill beat driven now lands at the next edge, so it is applied one cycle
  // later than the checks above
  dc_fill_t fill_pending;

  function automatic void apply_fill();
    if (fill_pending.valid) begin
      for (int word = 0; word < 4; word++) begin
        int unsigned set = int'(fill_pending.set[SET_W-1:0]);
        int unsigned bank = int'(fill_pending.beat) * 4 + word;
        m_data[set][fill_pending.way][bank] = fill_pending.data[word*64+:64];
      end
    end
  endfunction

  function automatic void drainer_update();
    // A read returns the word as it is after this edge's writes, two cycles on
    if (r_hold != 0) r_hold--;
    if (r_active && drain_gnt_expect != 0) begin
      read_expect.push_back('{cycle + 2, m_data[r_set][r_way][r_bank]});
      r_active = 0;
      r_hold   = 2;
    end

    // Words granted now are written at the next edge
    w_valid = drain.read ? '0 : drain_gnt_expect & {8{active}};
    w_index = int'(drain.set[5:0]);
    w_set   = int'(drain.set[SET_W-1:0]);
    w_way   = int'(drain.way);
    for (int bank = 0; bank < DC_BANKS; bank++) begin
      w_mask[bank] = drain.mask[bank];
      w_word[bank] = drain.data[bank];
    end
    if (d_unlock_next) d_unlock_next = 0;
    if (d_active) begin
      d_remaining &= ~drain_gnt;
      if (drain_gnt != 0) d_locked = 1;
      if (d_remaining == 0) begin
        d_active      = 0;
        d_unlock_next = d_locked && ($urandom_range(1) == 0);
        d_locked      = 0;
      end
    end else if (d_locked) begin
      d_locked      = 0;
      d_unlock_next = 1;
    end
    if (l_cycles != 0) l_cycles--;
  endfunction

  // ===========================================================================
  // Phases
  // ===========================================================================
  task automatic reset_all(int unsigned cycles);
    rst_ni = 1'b0;
    model_clear();
    coh_queue.delete();
    upgrade_lines.delete();
    rsp_expect.delete();
    event_expect.delete();
    fill_queue.delete();
    fill_agent_queue.delete();
    s2_loads.delete();
    foreach (a_state[agent]) a_state[agent] = AGENT_IDLE;
    coh_present   = 0;
    b_valid       = 0;
    c_change      = 0;
    c_read        = 0;
    d_active      = 0;
    d_locked      = 0;
    d_unlock_next = 0;
    w_valid       = 0;
    l_cycles      = 0;
    r_active      = 0;
    r_hold        = 0;
    row_next      = 0;
    read_expect.delete();
    lock_wait_expect.delete();
    fill_pending = '0;
    active       = 0;
    load_req     = '0;
    load_ppn     = '0;
    fill         = '0;
    drain        = '0;
    sb_lock      = '0;
    amo_lock     = '0;
    keep         = '0;
    foreach (k_cycles[entry]) k_cycles[entry] = 0;
    foreach (a_granted[agent]) a_granted[agent] = 0;
    coh_req       = '0;
    h_ready       = 0;
    sb_head_ready = 0;
    repeat (cycles) @(posedge clk_i);
    #1 rst_ni = 1'b1;
  endtask

  task automatic run(int unsigned cycles, bit group);
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk_i);
      if (!group) agents_start();
      agents_release_group();
      if ($urandom_range(99) < p_snoop && coh_queue.size() < 4) snoop_start();
      drive();
      #1;
      check_and_update();
      apply_fill();
      fill_pending = fill;
      drainer_update();
      cycle++;
      active = 1'b1;
      if (cycle > WATCHDOG) begin
        $display("TEST FAILED tb_dcache: watchdog");
        $finish;
      end
    end
  endtask

  // Let the queues and agents run dry with no new work
  task automatic settle();
    int unsigned saved_mshr = p_mshr;
    int unsigned saved_snoop = p_snoop;
    int unsigned saved_drain = p_drain;
    int unsigned saved_lock = p_lock;
    int unsigned saved_keep = p_keep;
    int unsigned guard = 0;
    p_mshr  = 0;
    p_snoop = 0;
    p_drain = 0;
    p_lock  = 0;
    p_keep  = 0;
    while ((coh_queue.size() != 0 || coh_present || rsp_expect.size() != 0
            || fill_queue.size() != 0 || d_active || r_active || read_expect.size() != 0
            || busy_agents() != 0) && guard < 2000) begin
      run(1, 1'b1);
      guard++;
    end
    run(4, 1'b1);
    if (guard >= 2000) fail("traffic did not drain");
    p_mshr  = saved_mshr;
    p_snoop = saved_snoop;
    p_drain = saved_drain;
    p_lock  = saved_lock;
    p_keep  = saved_keep;
  endtask

  function automatic int busy_agents();
    int count = 0;
    foreach (a_state[agent]) if (a_state[agent] != AGENT_IDLE) count++;
    return count;
  endfunction

  // Probe and load every line of the model
  task automatic sweep();
    int unsigned saved_load = p_load;
    p_load = 0;
    for (int unsigned set = 0; set < DCACHE_SETS; set++) begin
      for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
        if (m_state[set][way] != MESI_I) begin
          coh_queue.push_back(new_item(COH_PROBE, m_line[set][way], 0, MESI_I, KIND_SNOOP, -1));
        end
      end
    end
    settle();
    p_load = saved_load;
  endtask

  // ===========================================================================
  // Directed victim choices and probes
  // ===========================================================================
  function automatic bit retry_branch(branch_e branch);
    return branch inside {BRANCH_WAIT_REFUSED, BRANCH_CORNER_HEAD, BRANCH_CORNER_BLOCKED,
                          BRANCH_RETRY, BRANCH_PROBE_REFUSED};
  endfunction

  // The model must reach the branch the case was built for, and the answer
  // must show it whatever way the model picked
  function automatic void directed_result(coh_expect_t wanted);
    coh_item_t item = wanted.item;
    n_directed++;
    if (wanted.branch != item.want_branch) begin
      fail($sformatf("directed %s line %h: model reached %s, case built for %s", item.op.name(),
                     item.line, wanted.branch.name(), item.want_branch.name()));
    end
    if (coh_rsp.retry !== retry_branch(item.want_branch)) begin
      fail($sformatf("directed %s line %h (%s): retry %b", item.op.name(), item.line,
                     item.want_branch.name(), coh_rsp.retry));
    end else if (item.op == COH_VICTIM && !coh_rsp.retry) begin
      logic [15:0] taken = way_bit(int'(coh_rsp.way));
      logic [15:0] closed = item.fixed_exclude;
      if (item.sb_lock_way >= 0) closed |= way_bit(item.sb_lock_way);
      if (item.amo_lock_way >= 0) closed |= way_bit(item.amo_lock_way);
      if ((taken & closed) != 0) begin
        fail($sformatf("directed victim took way %0d, which is reserved or locked", coh_rsp.way));
      end
      if (item.want_branch == BRANCH_KEPT && (taken & wanted.kept) == 0) begin
        fail($sformatf("cornered victim took way %0d, which no entry keeps", coh_rsp.way));
      end
      if (item.want_branch != BRANCH_KEPT && (taken & wanted.kept) != 0) begin
        fail($sformatf("victim took kept way %0d with an unkept way left", coh_rsp.way));
      end
    end
  endfunction

  // A line of the set that is neither present nor on its way in
  function automatic logic [37:0] fresh_line(int unsigned set);
    logic [37:0] line;
    bit          taken;
    do begin
      line            = {pool_tag($urandom_range(TAG_POOL - 1)), 6'($urandom)};
      line[SET_W-1:0] = SET_W'(set);
      taken           = find_line(line) >= 0;
      foreach (coh_queue[index]) if (coh_queue[index].line == line) taken = 1;
    end while (taken);
    return line;
  endfunction

  function automatic mesi_e fill_state(int unsigned way);
    case (way % 3)
      0:       return MESI_S;
      1:       return MESI_E;
      default: return MESI_M;
    endcase
  endfunction

  typedef struct {
    coh_op_e     op;
    int          probe_way;
    bit          granted;
    bit          head_ready;
    logic [15:0] waiting;
    logic [15:0] exclude;
    logic [15:0] kept;
    int          sb_lock_way;
    int          amo_lock_way;
    branch_e     want;
  } directed_t;

  function automatic directed_t directed(coh_op_e op, int probe_way, bit granted, bit head_ready,
                                         logic [15:0] waiting, logic [15:0] exclude,
                                         logic [15:0] kept, int sb_lock_way, int amo_lock_way,
                                         branch_e want);
    return '{op, probe_way, granted, head_ready, waiting, exclude, kept, sb_lock_way,
             amo_lock_way, want};
  endfunction

  // Ways o and p are drawn for each round. Fill states put S in way 0 and E
  // in way 1.
  function automatic void directed_list(int round, ref directed_t list[$]);
    logic [15:0] every = all_ways();
    int unsigned o = $urandom_range(DCACHE_WAYS - 1);
    int unsigned p;
    logic [15:0] full;
    logic [15:0] short;
    do p = $urandom_range(DCACHE_WAYS - 1); while (p == o);
    full  = every & ~way_bit(o);
    short = full & ~way_bit(p);

    // Waiting reservations
    list.push_back(directed(COH_VICTIM, -1, 0, 0, full, full, '0, -1, -1, BRANCH_WAIT_REFUSED));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, full, full, '0, -1, -1, BRANCH_SPARE));
    list.push_back(directed(COH_VICTIM, -1, 0, 0, short, short, '0, -1, -1, BRANCH_SPARE));

    // Cornered choices
    list.push_back(directed(COH_VICTIM, -1, 1, 1, full, full, way_bit(o), -1, -1,
                            BRANCH_CORNER_HEAD));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, full, full, way_bit(o), -1, -1, BRANCH_KEPT));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, way_bit(o), way_bit(o), full, -1, -1,
                            BRANCH_KEPT));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, full, full, way_bit(o), o, -1,
                            BRANCH_CORNER_BLOCKED));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, short, short, ~short & every, o, p,
                            BRANCH_CORNER_BLOCKED));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, full, every, way_bit(o), -1, -1,
                            BRANCH_CORNER_BLOCKED));
    list.push_back(directed(COH_VICTIM, -1, 0, 0, short, short, ~short & every, -1, -1,
                            BRANCH_RETRY));
    list.push_back(directed(COH_VICTIM, -1, 1, 0, short, short, way_bit(o), -1, -1,
                            BRANCH_SPARE));

    // Probes of a line in S and in E, and of a missing line
    if (p == 0) p = 1 + $urandom_range(DCACHE_WAYS - 2);
    list.push_back(directed(COH_PROBE, 0, round[0], 0, every & ~way_bit(0), '0, '0, -1, -1,
                            BRANCH_PROBE_REFUSED));
    list.push_back(directed(COH_PROBE, 0, round[0], 0, every & ~way_bit(0) & ~way_bit(p), '0,
                            '0, -1, -1, BRANCH_PROBE));
    list.push_back(directed(COH_PROBE, 1, round[0], 0, every & ~way_bit(1), '0, '0, -1, -1,
                            BRANCH_PROBE));
    list.push_back(directed(COH_PROBE, -1, round[0], 0, every & ~way_bit(o), '0, '0, -1, -1,
                            BRANCH_PROBE));
  endfunction

  // Steps of a case: snoop out every line of the set, fill every way, install
  // a new line in every way and set the keeps, then send the request
  function automatic void directed_step(directed_t test, int unsigned set, int step);
    coh_item_t   item;
    int unsigned entry = 0;
    case (step)
      0: begin
        for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
          if (m_state[set][way] != MESI_I) begin
            coh_queue.push_back(new_item(COH_SNP_INVAL, m_line[set][way], 0, MESI_I, KIND_SNOOP,
                                         -1));
          end
        end
      end
      1: begin
        for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
          for (int unsigned beat = 0; beat < 2; beat++) begin
            dc_fill_t fill_beat = '0;
            fill_beat.valid = 1'b1;
            fill_beat.set   = SET_BITS'(set);
            fill_beat.way   = WAY_BITS'(way);
            fill_beat.beat  = 1'(beat);
            fill_beat.data  = {8{$urandom}};
            fill_queue.push_back(fill_beat);
            fill_agent_queue.push_back(-1);
          end
        end
      end
      2: begin
        for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
          coh_queue.push_back(new_item(COH_INSTALL, fresh_line(set), way, fill_state(way),
                                       KIND_SNOOP, -1));
        end
        keep = '0;
        foreach (k_cycles[index]) k_cycles[index] = 0;
        for (int unsigned way = 0; way < DCACHE_WAYS; way++) begin
          if (test.kept[way]) begin
            keep[entry].valid = 1'b1;
            keep[entry].set   = SET_BITS'(set);
            keep[entry].way   = WAY_BITS'(way);
            k_cycles[entry]   = 100000;
            entry++;
          end
        end
      end
      default: begin
        item = new_item(test.op, (test.probe_way >= 0) ? m_line[set][test.probe_way]
                                                       : fresh_line(set), 0, MESI_I,
                        KIND_DIRECTED, -1);
        item.granted       = test.granted;
        item.fixed         = 1;
        item.fixed_waiting = test.waiting;
        item.fixed_exclude = test.exclude;
        item.head_ready    = test.head_ready;
        item.sb_lock_way   = test.sb_lock_way;
        item.amo_lock_way  = test.amo_lock_way;
        item.want_branch   = test.want;
        coh_queue.push_back(item);
      end
    endcase
  endfunction

  // A task with delays is copied into each place that calls it, so the cases
  // run from one loop with one call of settle
  task automatic directed_cases();
    directed_t list[$];
    for (int round = 0; round < 2; round++) directed_list(round, list);
    foreach (list[index]) begin
      int unsigned set = $urandom_range(DCACHE_SETS - 1);
      int unsigned seen = n_directed;
      for (int step = 0; step < 4; step++) begin
        directed_step(list[index], set, step);
        settle();
      end
      if (n_directed != seen + 1) begin
        fail($sformatf("directed %s case got no answer", list[index].want.name()));
      end
      keep = '0;
      foreach (k_cycles[entry]) k_cycles[entry] = 0;
    end
  endtask

  int unsigned seed;
  int unsigned cycles;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    void'($urandom(seed));
    cycle  = 0;
    errors = 0;
    coh_id = '0;
    foreach (m_line[set, way]) m_line[set][way] = '0;
    foreach (m_tag_known[set, way]) m_tag_known[set][way] = 0;
    foreach (m_tag_known[set, way]) m_tag_known[set][way] = 0;

    // Random traffic on a few hot sets
    p_load   = 70;
    p_snoop  = 8;
    p_mshr   = 25;
    p_drain  = 20;
    p_lock   = 3;
    hot_sets = 2;
    reset_all(3);
    run(cycles / 4, 1'b0);
    settle();
    sweep();

    // Back-to-back installs into one set
    p_snoop = 0;
    p_drain = 0;
    p_lock  = 0;
    for (int round = 0; round < 6; round++) begin
      agents_group($urandom_range(DCACHE_SETS - 1));
      settle();
    end
    sweep();

    // Random traffic across every set
    p_load   = 80;
    p_snoop  = 12;
    p_mshr   = 40;
    p_drain  = 25;
    p_lock   = 4;
    hot_sets = 0;
    run(cycles / 4, 1'b0);

    // Loads on the row and bank of each drain word as it is written
    p_load   = 20;
    p_snoop  = 4;
    p_mshr   = 30;
    p_drain  = 60;
    p_lock   = 0;
    hot_sets = 2;
    same_row = 1;
    run(cycles / 8, 1'b0);
    settle();
    same_row = 0;
    sweep();

    // Ways kept by store-buffer entries on one hot set, and locks on the way
    // that no entry keeps
    p_load   = 40;
    p_snoop  = 6;
    p_mshr   = 40;
    p_drain  = 10;
    p_lock   = 2;
    p_keep   = 30;
    hot_sets = 1;
    run(cycles / 4, 1'b0);
    settle();
    p_keep = 0;
    sweep();

    // Directed victim choices and probes against waiting and kept ways
    p_load   = 20;
    p_snoop  = 0;
    p_mshr   = 0;
    p_drain  = 0;
    p_lock   = 0;
    hot_sets = 0;
    directed_cases();
    sweep();

    // Reset in mid-traffic, then traffic again from the first cycle
    reset_all(2);
    p_load   = 70;
    p_snoop  = 10;
    p_mshr   = 30;
    p_drain  = 20;
    p_lock   = 3;
    hot_sets = 4;
    run(cycles / 2, 1'b0);
    settle();
    sweep();

    $display("loads hit %0d miss %0d refused %0d, drain words %0d, fill beats %0d", n_load_hit,
             n_load_miss, n_load_refused, n_drain_words, n_fill_beats);
    $display("banks won by an older load over a lower pipe %0d", n_load_age_won);
    $display("victims %0d dirty %0d retry %0d, installs %0d, upgrades %0d, probes %0d", n_victim,
             n_victim_dirty, n_victim_retry, n_install, n_upgrade, n_probe);
    $display("installs two cycles apart in one set %0d", n_install_pairs);
    $display("victims with kept ways: retried %0d, of which every way kept or locked %0d, spared %0d, of which evictions %0d",
             n_keep_retry, n_keep_lock_retry, n_keep_spared, n_keep_evict);
    $display("victims refused for waiting ways %0d, granted past them %0d",
             n_wait_refused, n_wait_granted);
    $display("cornered victims on kept ways %0d, blocked %0d, held for a ready head %0d",
             n_corner_kept, n_corner_blocked, n_corner_head);
    $display("probes with waiting ways full: refused %0d, passed %0d, directed cases %0d",
             n_probe_refused, n_probe_full_passed, n_directed);
    $display("snoops hit %0d miss %0d retry %0d with data %0d, line events %0d", n_snoop_hit,
             n_snoop_miss, n_snoop_retry, n_snoop_data, n_events);
    $display("drain reads %0d, lock waits %0d, AMO locks %0d", n_drain_reads, n_lock_waits,
             n_amo_locks);
    $display("installs meeting a same-set read in stage B %0d, in stage C %0d", n_row_forward_b,
             n_row_forward_c);
    $display("loads reading a row as a drain writes it %0d (changed bytes %0d), a cycle later %0d",
             n_same_row, n_same_row_changed, n_same_row_after);
    if (errors == 0 && n_load_hit != 0 && n_victim_dirty != 0 && n_snoop_data != 0
        && n_snoop_retry != 0 && n_drain_words != 0 && n_install_pairs != 0
        && n_drain_reads != 0 && n_lock_waits != 0 && n_amo_locks != 0
        && n_row_forward_b != 0 && n_row_forward_c != 0 && n_same_row_changed != 0
        && n_same_row_after != 0 && (LOAD_PIPES == 1 || n_load_age_won != 0)
        && n_keep_retry != 0 && n_keep_spared != 0
        && n_keep_lock_retry != 0 && n_keep_evict != 0
        && n_wait_refused != 0 && n_wait_granted != 0 && n_corner_kept != 0
        && n_corner_blocked != 0 && n_corner_head != 0 && n_probe_refused != 0
        && n_probe_full_passed != 0 && n_directed == 30) begin
      $display("TEST PASSED tb_dcache");
    end else if (errors == 0) begin
      $display("TEST FAILED tb_dcache: a traffic class was never seen");
    end else begin
      $display("TEST FAILED tb_dcache: %0d errors", errors);
    end
    $finish;
  end

endmodule
