-- =============================================================================
-- tnl_pipe.m : load pipe, LQ replay and store-buffer drain
-- =============================================================================
-- One rule is one clock cycle. Left out: SQ forwarding and store-load order
-- (loads read line Y, stores write line X), SB merging, the post-fill hold,
-- S0, DTLB and tag ports. Loads of other LQ entries that use the load bank
-- appear as a spinning load. The home is a free environment that snoops,
-- evicts, grants and writes Y from another hart.

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NUM_LOADS        : 2;
  SB_ENTRIES       : 2;
  NUM_BANKS        : 2;
  LOAD_BANK        : 0;
  URGENT_REFUSALS  : 8;
  DRAIN_LIMIT      : URGENT_REFUSALS;
  SNOOP_WAIT_LIMIT : 1;
  VERSION_MAX      : 2;

  -- issue choices besides a tracked load
  ISSUE_SPIN       : NUM_LOADS;
  ISSUE_NONE       : NUM_LOADS + 1;

type
  load_t    : 0..NUM_LOADS-1;
  issue_t   : 0..NUM_LOADS+1;
  bank_t    : 0..NUM_BANKS-1;
  sb_idx_t  : 0..SB_ENTRIES-1;
  sb_cnt_t  : 0..SB_ENTRIES;
  seq_t     : 0..SB_ENTRIES;
  version_t : 0..VERSION_MAX;

  mesi_t    : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  line_t    : enum { LINE_X, LINE_Y };
  snp_op_t  : enum { SNP_SHARED, SNP_INVALIDATE };

  -- LD_FILL: missed, waits for the MSHR of Y
  -- LD_DONE: executed, value held
  ld_state_t : enum { LD_WAIT, LD_PIPE, LD_FILL, LD_DONE, LD_RETIRED };

  event_t   : enum {
    EV_NONE,
    EV_STORE,
    EV_RETIRE,
    EV_SNP_INV_X,
    EV_SNP_SHR_X,
    EV_SNP_INV_Y,
    EV_EVICT_X,
    EV_EVICT_Y,
    EV_GRANT_X,
    EV_GRANT_Y,
    EV_REMOTE_WRITE_Y
  };

  -- ===========================================================================
  -- State
  -- ===========================================================================
  load_entry_t : record
    state  : ld_state_t;
    value  : version_t;
    marked : boolean;
  end;

  stage_t : record
    valid  : boolean;
    load   : load_t;
    value  : version_t;
    marked : boolean;
  end;

  sb_entry_t : record
    needed : array[bank_t] of boolean;
    seq    : seq_t;
  end;

  core_t : record
    -- load queue and pipe
    lq         : array[load_t] of load_entry_t;
    s1         : issue_t;
    s2         : issue_t;
    s3         : stage_t;

    -- store buffer, head at entry 0
    sb_count   : sb_cnt_t;
    sb         : array[sb_idx_t] of sb_entry_t;
    alloc_seq  : seq_t;
    drain_seq  : seq_t;
    lock       : boolean;
    refused    : 0..URGENT_REFUSALS;
    drain_wait : 0..DRAIN_LIMIT+1;

    -- cache lines and MSHRs
    x_state    : mesi_t;
    x_mshr     : boolean;
    y_state    : mesi_t;
    y_data     : version_t;
    y_mshr     : boolean;

    -- snoop queue head
    snp_valid  : boolean;
    snp_line   : line_t;
    snp_op     : snp_op_t;
    snp_wait   : 0..SNOOP_WAIT_LIMIT+1;

    -- home copy of Y
    y_memory   : version_t;
  end;

var
  core : core_t;

-- =============================================================================
-- Helpers
-- =============================================================================
function owned(s : mesi_t) : boolean;
begin
  return s = MESI_E | s = MESI_M;
end;

function seq_next(s : seq_t) : seq_t;
begin
  return (s + 1) % (SB_ENTRIES + 1);
end;

function min_version(a : version_t; b : version_t) : version_t;
begin
  if a < b then
    return a;
  end;
  return b;
end;

procedure sb_pop();
begin
  for i := 0 to SB_ENTRIES-1 do
    if i + 1 < core.sb_count then
      core.sb[i] := core.sb[i + 1];
    end;
  end;
  core.sb_count := core.sb_count - 1;
  undefine core.sb[core.sb_count];
end;

-- shift every version down so the oldest live one is 0
procedure rebase();
var base : version_t;
begin
  base := core.y_memory;
  if core.y_state != MESI_I then
    base := min_version(base, core.y_data);
  end;
  core.y_memory := core.y_memory - base;
  if core.y_state != MESI_I then
    core.y_data := core.y_data - base;
  end;
end;

-- =============================================================================
-- Environment guards
-- =============================================================================
function event_ok(q : core_t; e : event_t) : boolean;
begin
  switch e
  case EV_NONE:
    return true;
  case EV_STORE:
    return q.sb_count < SB_ENTRIES;
  case EV_RETIRE:
    return exists l : load_t do
             q.lq[l].state = LD_DONE &
             forall k : load_t do k >= l | q.lq[k].state = LD_RETIRED end
           end;
  case EV_SNP_INV_X:
    return !q.snp_valid & q.x_state != MESI_I;
  case EV_SNP_SHR_X:
    return !q.snp_valid & owned(q.x_state);
  case EV_SNP_INV_Y:
    return !q.snp_valid & q.y_state != MESI_I;
  case EV_EVICT_X:
    return q.x_state != MESI_I & !q.lock & !q.x_mshr;
  case EV_EVICT_Y:
    return q.y_state != MESI_I & !q.y_mshr;
  case EV_GRANT_X:
    return q.x_mshr;
  case EV_GRANT_Y:
    return q.y_mshr;
  case EV_REMOTE_WRITE_Y:
    return q.y_state = MESI_I & q.y_memory < VERSION_MAX;
  end;
end;

function issue_ok(q : core_t; i : issue_t) : boolean;
begin
  if i = ISSUE_NONE | i = ISSUE_SPIN then
    return true;
  end;
  return q.lq[i].state = LD_WAIT;
end;

-- =============================================================================
-- Clock
-- =============================================================================
ruleset issue : issue_t; e : event_t do
  rule "cycle"
    issue_ok(core, issue) & event_ok(core, e) &
    !(forall l : load_t do core.lq[l].state = LD_RETIRED end)
  ==>
  var q            : core_t;
      snoop_blocked : boolean;
      snoop_take    : boolean;
      lose_x        : boolean;
      lose_y        : boolean;
      urgent        : boolean;
      drain         : boolean;
      grant         : array[bank_t] of boolean;
      bump          : boolean;
      refused       : boolean;
      wrote         : boolean;
      left          : boolean;
      l             : load_t;
  begin
    q := core;

    -- snoop queue head
    snoop_blocked := q.snp_valid & q.snp_line = LINE_X & q.lock;
    snoop_take    := q.snp_valid & !snoop_blocked;

    -- a snoop or victim read that takes X refuses the drain in every bank
    lose_x := (snoop_take & q.snp_line = LINE_X) | e = EV_EVICT_X;
    lose_y := (snoop_take & q.snp_line = LINE_Y) | e = EV_EVICT_Y;
    cover "head loses X before its first write"
      lose_x & q.sb_count > 0 & owned(q.x_state);

    -- drain arbitration
    urgent := q.refused = URGENT_REFUSALS | snoop_blocked;
    drain  := q.sb_count > 0 & owned(q.x_state) & !lose_x;
    bump   := false;
    refused := false;
    for b : bank_t do
      grant[b] := drain & q.sb[0].needed[b] &
                  (b != LOAD_BANK | q.s1 = ISSUE_NONE | urgent);
      if drain & q.sb[0].needed[b] & !grant[b] then
        refused := true;
      end;
      if grant[b] & b = LOAD_BANK & q.s1 != ISSUE_NONE then
        bump := true;
      end;
    end;

    -- drain write
    left  := false;
    wrote := exists b : bank_t do grant[b] end;
    if wrote then
      assert owned(q.x_state) "drain to a line not held in M or E";
      cover "drain urgent after refusals" q.refused = URGENT_REFUSALS;
      core.x_state := MESI_M;
      core.lock    := true;
      for b : bank_t do
        if grant[b] then
          core.sb[0].needed[b] := false;
        end;
      end;
      if forall b : bank_t do !core.sb[0].needed[b] end then
        assert core.sb[0].seq = q.drain_seq "store left the SB out of order";
        core.drain_seq := seq_next(q.drain_seq);
        core.lock      := false;
        core.refused   := 0;
        sb_pop();
        left := true;
      end;
    end;
    if refused & core.refused < URGENT_REFUSALS then
      core.refused := core.refused + 1;
    end;

    -- drain progress while X is held
    if q.sb_count > 0 & owned(q.x_state) & !left then
      if core.drain_wait <= DRAIN_LIMIT then
        core.drain_wait := core.drain_wait + 1;
      end;
    else
      core.drain_wait := 0;
    end;

    -- head re-requests ownership, new entries request early
    if q.sb_count > 0 & !owned(q.x_state) & !q.x_mshr then
      core.x_mshr := true;
    end;

    -- snoop
    if snoop_blocked then
      cover "snoop waits on the drain lock" true;
      if core.snp_wait <= SNOOP_WAIT_LIMIT then
        core.snp_wait := core.snp_wait + 1;
      end;
    end;
    if snoop_take then
      if q.snp_line = LINE_X then
        if q.snp_op = SNP_INVALIDATE then
          core.x_state := MESI_I;
        elsif q.x_state != MESI_I then
          core.x_state := MESI_S;
        end;
      else
        core.y_state := MESI_I;
        undefine core.y_data;
      end;
      core.snp_valid := false;
      undefine core.snp_line;
      undefine core.snp_op;
      core.snp_wait := 0;
    end;

    -- invalidation or eviction of Y marks executed loads
    if lose_y then
      for k : load_t do
        if q.lq[k].state = LD_DONE then
          core.lq[k].marked := true;
        end;
      end;
    end;

    -- S3: execute, order check against younger marked loads
    if q.s3.valid then
      l := q.s3.load;
      core.lq[l].state  := LD_DONE;
      core.lq[l].value  := q.s3.value;
      core.lq[l].marked := q.s3.marked | lose_y;
      for k : load_t do
        if k > l & q.lq[k].state = LD_DONE & q.lq[k].marked then
          cover "younger marked load flushed" true;
          core.lq[k].state := LD_WAIT;
          undefine core.lq[k].value;
          undefine core.lq[k].marked;
        end;
      end;
    end;
    undefine core.s3;
    core.s3.valid := false;

    -- S2: read Y, hit or miss
    if q.s2 != ISSUE_NONE then
      l := q.s2;
      if q.y_state != MESI_I then
        core.s3.valid  := true;
        core.s3.load   := l;
        core.s3.value  := q.y_data;
        core.s3.marked := lose_y;
        cover "load reading in S2 marked" lose_y;
      elsif e = EV_GRANT_Y then
        cover "miss meets its fill" true;
        core.lq[l].state := LD_WAIT;
      else
        core.lq[l].state := LD_FILL;
        core.y_mshr := true;
      end;
    end;

    -- S1: bank arbitration, a bumped load replays
    core.s2 := ISSUE_NONE;
    if q.s1 != ISSUE_NONE & q.s1 != ISSUE_SPIN then
      if bump then
        cover "urgent drain bumps a load" true;
        core.lq[q.s1].state := LD_WAIT;
      else
        core.s2 := q.s1;
      end;
    end;

    -- issue
    core.s1 := issue;
    if issue != ISSUE_NONE & issue != ISSUE_SPIN then
      core.lq[issue].state := LD_PIPE;
    end;

    -- environment
    switch e
    case EV_NONE:
    case EV_STORE:
      core.sb[core.sb_count].seq := q.alloc_seq;
      for b : bank_t do
        core.sb[core.sb_count].needed[b] := true;
      end;
      core.sb_count  := core.sb_count + 1;
      core.alloc_seq := seq_next(q.alloc_seq);
    case EV_RETIRE:
      for k : load_t do
        if q.lq[k].state = LD_DONE &
           forall j : load_t do j >= k | q.lq[j].state = LD_RETIRED end then
          core.lq[k].state := LD_RETIRED;
          if k > 0 then
            assert q.lq[k - 1].value <= q.lq[k].value "CoRR violated";
          end;
        end;
      end;
    case EV_SNP_INV_X:
      core.snp_valid := true;
      core.snp_line  := LINE_X;
      core.snp_op    := SNP_INVALIDATE;
    case EV_SNP_SHR_X:
      core.snp_valid := true;
      core.snp_line  := LINE_X;
      core.snp_op    := SNP_SHARED;
    case EV_SNP_INV_Y:
      core.snp_valid := true;
      core.snp_line  := LINE_Y;
      core.snp_op    := SNP_INVALIDATE;
    case EV_EVICT_X:
      core.x_state := MESI_I;
    case EV_EVICT_Y:
      core.y_state := MESI_I;
      undefine core.y_data;
    case EV_GRANT_X:
      core.x_state := MESI_M;
      core.x_mshr  := false;
    case EV_GRANT_Y:
      core.y_state := MESI_S;
      core.y_data  := core.y_memory;
      core.y_mshr  := false;
      for k : load_t do
        if q.lq[k].state = LD_FILL then
          core.lq[k].state := LD_WAIT;
        end;
      end;
    case EV_REMOTE_WRITE_Y:
      core.y_memory := q.y_memory + 1;
    end;

    if wrote then
      assert owned(core.x_state) "drain write lost to a snoop or victim read";
    end;
  end;
end;

-- both loads retired: the next pair starts from a rebased version
rule "next load pair"
  forall l : load_t do core.lq[l].state = LD_RETIRED end
==>
begin
  for l : load_t do
    undefine core.lq[l];
    core.lq[l].state := LD_WAIT;
  end;
  rebase();
end;

-- =============================================================================
-- Start
-- =============================================================================
startstate
begin
  undefine core;
  for l : load_t do
    core.lq[l].state := LD_WAIT;
  end;
  core.s1         := ISSUE_NONE;
  core.s2         := ISSUE_NONE;
  core.s3.valid   := false;
  core.sb_count   := 0;
  core.alloc_seq  := 0;
  core.drain_seq  := 0;
  core.lock       := false;
  core.refused    := 0;
  core.drain_wait := 0;
  core.x_state    := MESI_I;
  core.x_mshr     := false;
  core.y_state    := MESI_I;
  core.y_mshr     := false;
  core.snp_valid  := false;
  core.snp_wait   := 0;
  core.y_memory   := 0;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "lock only while draining"
  core.lock -> (core.sb_count > 0 & owned(core.x_state));

invariant "snoop to the SB line waits a bounded time"
  core.snp_wait <= SNOOP_WAIT_LIMIT;

invariant "drain finishes while the line is held"
  core.drain_wait <= DRAIN_LIMIT;

invariant "copy of Y is never newer than memory"
  core.y_state != MESI_I -> core.y_data <= core.y_memory;

liveness "store buffer drains"
  core.sb_count = 0;

liveness "snoop completes"
  !core.snp_valid;

ruleset l : load_t do
  liveness "load retires"
    core.lq[l].state = LD_RETIRED;
end;
