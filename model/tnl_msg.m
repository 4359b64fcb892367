-- =============================================================================
-- tnl_msg.m : L1-L2 MESI message model
-- =============================================================================
-- Left out: MSHR and WBB counts, line locks and the post-fill hold (see
-- tnl_pipe.m), uncached requests, grant errors and beats. A victim is taken
-- from any valid line without an MSHR at any time, standing for another
-- line's miss, so one line covers every victim race. Two lines with two
-- caches, which would add REQ, RSP and SNP order across lines and the reuse
-- of a victim ID by a second line, run far past five minutes and are not
-- checked. GrantAck and ACK in are unordered with RSP and GNT: a GrantAck in
-- flight may reach the home before or after an RSP message behind it.

-- =============================================================================
-- Sizes
-- =============================================================================
const
  NUM_CACHES  : 3;
  NUM_LINES   : 1;
  NUM_VALUES  : 2;
  REQ_DEPTH   : NUM_LINES;
  NUM_VICTIM_IDS : 2;
  SNP_DEPTH   : NUM_LINES;
  RSP_DEPTH   : 3;

type
  cache_t   : scalarset(NUM_CACHES);
  line_t    : scalarset(NUM_LINES);
  value_t   : 0..NUM_VALUES-1;
  victim_id_t : 0..NUM_VICTIM_IDS-1;

  mesi_t    : enum { MESI_I, MESI_S, MESI_E, MESI_M };
  req_op_t  : enum { READ_SHARED, READ_UNIQUE, UPGRADE };
  rsp_op_t  : enum { RSP_SNOOP, RSP_WRITEBACK, RSP_EVICT };
  snp_op_t  : enum { SNP_SHARED, SNP_INVALIDATE };
  gnt_op_t  : enum { GNT_NONE, GNT_DATA };
  ack_op_t  : enum { ACK_NONE, ACK_GRANT, ACK_WB_ACK };

  -- MSHR_WAIT: allocated, request not sent yet
  mshr_t    : enum { MSHR_IDLE, MSHR_WAIT, MSHR_SENT };

  -- VICTIM_DIRTY: data in the WBB, WriteBack not sent
  -- VICTIM_CLEAN: Evict not sent
  -- VICTIM_SENT:  WriteBack or Evict sent, address held until WbAck
  victim_t  : enum { VICTIM_NONE, VICTIM_DIRTY, VICTIM_CLEAN, VICTIM_SENT };

  phase_t   : enum { HOME_IDLE, HOME_SNOOP, HOME_ACK };

  -- ===========================================================================
  -- Channels
  -- ===========================================================================
  req_msg_t : record
    line : line_t;
    op   : req_op_t;
  end;

  rsp_msg_t : record
    op       : rsp_op_t;
    id       : victim_id_t;
    line     : line_t;
    shared   : boolean;
    has_data : boolean;
    data     : value_t;
  end;

  snp_msg_t : record
    line : line_t;
    op   : snp_op_t;
  end;

  gnt_msg_t : record
    op    : gnt_op_t;
    state : mesi_t;
    data  : value_t;
  end;

  -- Grant for the line, or WbAck of a victim ID
  ack_msg_t : record
    op : ack_op_t;
    id : victim_id_t;
  end;

  req_fifo_t : record
    count : 0..REQ_DEPTH;
    entry : array[0..REQ_DEPTH-1] of req_msg_t;
  end;

  rsp_fifo_t : record
    count : 0..RSP_DEPTH;
    entry : array[0..RSP_DEPTH-1] of rsp_msg_t;
  end;

  snp_fifo_t : record
    count : 0..SNP_DEPTH;
    entry : array[0..SNP_DEPTH-1] of snp_msg_t;
  end;

  -- ===========================================================================
  -- L1 and home state
  -- ===========================================================================
  l1_line_t : record
    state        : mesi_t;
    data         : value_t;
    mshr         : mshr_t;
    op           : req_op_t;
    upgrade      : boolean;
    victim       : victim_t;
    victim_id    : victim_id_t;
    victim_data  : value_t;
    ack_owed     : boolean;  -- installed, GrantAck not yet sent
  end;

  home_line_t : record
    memory    : value_t;
    has_owner : boolean;
    owner     : cache_t;
    sharer    : array[cache_t] of boolean;
    phase     : phase_t;
    requester : cache_t;
    op        : req_op_t;
    pending   : array[cache_t] of boolean;
  end;

var
  l1         : array[cache_t] of array[line_t] of l1_line_t;
  home       : array[line_t] of home_line_t;
  req        : array[cache_t] of req_fifo_t;
  rsp        : array[cache_t] of rsp_fifo_t;
  snp        : array[cache_t] of snp_fifo_t;
  gnt        : array[cache_t] of array[line_t] of gnt_msg_t;
  ack_in     : array[cache_t] of array[line_t] of ack_msg_t;
  ack_out    : array[cache_t] of array[line_t] of boolean;  -- GrantAck in flight
  ids_used   : array[cache_t] of array[victim_id_t] of boolean;
  last_write : array[line_t] of value_t;

-- =============================================================================
-- Channel helpers
-- =============================================================================
procedure req_push(c : cache_t; x : line_t; op : req_op_t);
begin
  assert req[c].count < REQ_DEPTH "REQ overflow";
  req[c].entry[req[c].count].line := x;
  req[c].entry[req[c].count].op   := op;
  req[c].count := req[c].count + 1;
end;

procedure req_pop(c : cache_t);
begin
  for i := 0 to REQ_DEPTH-1 do
    if i + 1 < req[c].count then
      req[c].entry[i] := req[c].entry[i + 1];
    end;
  end;
  req[c].count := req[c].count - 1;
  undefine req[c].entry[req[c].count];
end;

procedure rsp_push(c : cache_t; op : rsp_op_t; x : line_t; shared : boolean;
                   has_data : boolean; data : value_t);
var m : rsp_msg_t;
begin
  assert rsp[c].count < RSP_DEPTH "RSP overflow";
  if l1[c][x].ack_owed then
    error "RSP message ahead of the GrantAck of its line";
  end;
  undefine m;
  m.op       := op;
  if op != RSP_SNOOP then
    m.id := l1[c][x].victim_id;
  end;
  m.line     := x;
  m.shared   := shared;
  m.has_data := has_data;
  if has_data then
    m.data := data;
  end;
  rsp[c].entry[rsp[c].count] := m;
  rsp[c].count := rsp[c].count + 1;
end;

procedure rsp_pop(c : cache_t);
begin
  for i := 0 to RSP_DEPTH-1 do
    if i + 1 < rsp[c].count then
      rsp[c].entry[i] := rsp[c].entry[i + 1];
    end;
  end;
  rsp[c].count := rsp[c].count - 1;
  undefine rsp[c].entry[rsp[c].count];
end;

procedure snp_push(c : cache_t; x : line_t; op : snp_op_t);
begin
  assert snp[c].count < SNP_DEPTH "SNP overflow";
  snp[c].entry[snp[c].count].line := x;
  snp[c].entry[snp[c].count].op   := op;
  snp[c].count := snp[c].count + 1;
end;

procedure snp_pop(c : cache_t);
begin
  for i := 0 to SNP_DEPTH-1 do
    if i + 1 < snp[c].count then
      snp[c].entry[i] := snp[c].entry[i + 1];
    end;
  end;
  snp[c].count := snp[c].count - 1;
  undefine snp[c].entry[snp[c].count];
end;

procedure gnt_send(c : cache_t; x : line_t; state : mesi_t; data : value_t);
begin
  assert gnt[c][x].op = GNT_NONE "GNT slot busy";
  gnt[c][x].op    := GNT_DATA;
  gnt[c][x].state := state;
  gnt[c][x].data  := data;
end;

procedure ack_send(c : cache_t; x : line_t; op : ack_op_t; id : victim_id_t);
begin
  assert ack_in[c][x].op = ACK_NONE "ACK in slot busy";
  ack_in[c][x].op := op;
  if op = ACK_WB_ACK then
    ack_in[c][x].id := id;
  end;
end;

procedure ack_clear(c : cache_t; x : line_t);
begin
  undefine ack_in[c][x];
  ack_in[c][x].op := ACK_NONE;
end;

procedure gnt_clear(c : cache_t; x : line_t);
begin
  undefine gnt[c][x];
  gnt[c][x].op := GNT_NONE;
end;

function rsp_room(c : cache_t) : boolean;
begin
  return rsp[c].count < RSP_DEPTH;
end;

function valid(s : mesi_t) : boolean;
begin
  return s != MESI_I;
end;

-- =============================================================================
-- L1 agent
-- =============================================================================
procedure mshr_alloc(c : cache_t; x : line_t; op : req_op_t);
begin
  l1[c][x].mshr    := MSHR_WAIT;
  l1[c][x].op      := op;
  l1[c][x].upgrade := false;
end;

procedure mshr_free(c : cache_t; x : line_t);
begin
  l1[c][x].mshr := MSHR_IDLE;
  undefine l1[c][x].op;
  undefine l1[c][x].upgrade;
end;

-- capture and invalidate in one step, under a victim ID of its own
procedure take_victim(c : cache_t; v : line_t; id : victim_id_t);
begin
  assert !ids_used[c][id] "victim ID in use";
  ids_used[c][id]     := true;
  l1[c][v].victim_id  := id;
  if l1[c][v].state = MESI_M then
    l1[c][v].victim      := VICTIM_DIRTY;
    l1[c][v].victim_data := l1[c][v].data;
  else
    l1[c][v].victim := VICTIM_CLEAN;
  end;
  l1[c][v].state := MESI_I;
  undefine l1[c][v].data;
end;

procedure install(c : cache_t; x : line_t; state : mesi_t; data : value_t);
begin
  l1[c][x].state    := state;
  l1[c][x].data     := data;
  l1[c][x].ack_owed := true;
  if l1[c][x].op = READ_SHARED & l1[c][x].upgrade & state = MESI_S then
    cover "merged store follows with Upgrade" true;
    mshr_alloc(c, x, UPGRADE);
  else
    mshr_free(c, x);
  end;
end;

ruleset c : cache_t; x : line_t do

  -- core requests
  rule "load miss"
    l1[c][x].state = MESI_I & l1[c][x].mshr = MSHR_IDLE
  ==>
  begin
    mshr_alloc(c, x, READ_SHARED);
  end;

  rule "store miss"
    l1[c][x].state = MESI_I & l1[c][x].mshr = MSHR_IDLE
  ==>
  begin
    mshr_alloc(c, x, READ_UNIQUE);
  end;

  -- another line's miss takes this way; a reserved way is never a victim,
  -- nor a line whose GrantAck is still owed (the post-fill hold)
  rule "victim"
    valid(l1[c][x].state) & l1[c][x].mshr = MSHR_IDLE & !l1[c][x].ack_owed &
    exists id : victim_id_t do !ids_used[c][id] end
  ==>
  var chosen : victim_id_t;
  begin
    chosen := 0;
    for id : victim_id_t do
      if ids_used[c][chosen] & !ids_used[c][id] then
        chosen := id;
      end;
    end;
    take_victim(c, x, chosen);
  end;

  -- ACK out never waits
  rule "send GrantAck"
    l1[c][x].ack_owed
  ==>
  begin
    l1[c][x].ack_owed := false;
    ack_out[c][x]     := true;
  end;

  -- Upgrade keeps its S way reserved, so no victim
  rule "store to S"
    l1[c][x].state = MESI_S & l1[c][x].mshr = MSHR_IDLE
  ==>
  begin
    mshr_alloc(c, x, UPGRADE);
  end;

  rule "store merges into ReadShared"
    l1[c][x].mshr != MSHR_IDLE & l1[c][x].op = READ_SHARED & !l1[c][x].upgrade
  ==>
  begin
    l1[c][x].upgrade := true;
  end;

  rule "store hit"
    l1[c][x].state = MESI_E | l1[c][x].state = MESI_M
  ==>
  begin
    l1[c][x].state := MESI_M;
    l1[c][x].data  := (l1[c][x].data + 1) % NUM_VALUES;
    last_write[x]  := l1[c][x].data;
  end;

  -- request waits for WbAck of the same line
  rule "send request"
    l1[c][x].mshr = MSHR_WAIT & l1[c][x].victim = VICTIM_NONE & !l1[c][x].ack_owed &
    req[c].count < REQ_DEPTH
  ==>
  begin
    req_push(c, x, l1[c][x].op);
    l1[c][x].mshr := MSHR_SENT;
  end;

  -- WBB entry freed here
  rule "send WriteBack"
    l1[c][x].victim = VICTIM_DIRTY & rsp_room(c)
  ==>
  begin
    rsp_push(c, RSP_WRITEBACK, x, false, true, l1[c][x].victim_data);
    l1[c][x].victim := VICTIM_SENT;
    undefine l1[c][x].victim_data;
  end;

  rule "send Evict"
    l1[c][x].victim = VICTIM_CLEAN & rsp_room(c)
  ==>
  begin
    rsp_push(c, RSP_EVICT, x, false, false, 0);
    l1[c][x].victim := VICTIM_SENT;
  end;

  -- grants
  rule "receive GrantData"
    gnt[c][x].op = GNT_DATA
  ==>
  begin
    if l1[c][x].mshr != MSHR_SENT then
      error "GrantData without a request";
    end;
    if l1[c][x].state != MESI_I then
      error "GrantData to a valid line";
    end;
    if l1[c][x].op != READ_SHARED & gnt[c][x].state = MESI_S then
      error "GrantData S for an ownership request";
    end;
    cover "Upgrade takes GrantData" l1[c][x].op = UPGRADE;
    install(c, x, gnt[c][x].state, gnt[c][x].data);
    gnt_clear(c, x);
  end;

  rule "receive Grant"
    ack_in[c][x].op = ACK_GRANT
  ==>
  begin
    if l1[c][x].mshr != MSHR_SENT | l1[c][x].op != UPGRADE then
      error "Grant without an Upgrade";
    end;
    if l1[c][x].state != MESI_S then
      error "Grant without an S copy";
    end;
    install(c, x, MESI_M, l1[c][x].data);
    ack_clear(c, x);
  end;

  rule "receive WbAck"
    ack_in[c][x].op = ACK_WB_ACK
  ==>
  begin
    if l1[c][x].victim != VICTIM_SENT then
      error "WbAck without a WriteBack or Evict";
    end;
    if l1[c][x].victim_id != ack_in[c][x].id then
      error "WbAck names another victim ID";
    end;
    cover "WbAck after the line's new request was held" l1[c][x].mshr = MSHR_WAIT;
    ids_used[c][l1[c][x].victim_id] := false;
    l1[c][x].victim := VICTIM_NONE;
    undefine l1[c][x].victim_id;
    ack_clear(c, x);
  end;

end;

-- snoops in order from one queue
ruleset c : cache_t do
  rule "receive snoop"
    snp[c].count > 0 & rsp_room(c)
  ==>
  var x : line_t;
      op : snp_op_t;
  begin
    x  := snp[c].entry[0].line;
    op := snp[c].entry[0].op;
    snp_pop(c);

    -- WriteBack not sent: answer with the data, WriteBack becomes Evict
    if l1[c][x].victim = VICTIM_DIRTY then
      cover "snoop finds unsent WriteBack" true;
      rsp_push(c, RSP_SNOOP, x, false, true, l1[c][x].victim_data);
      l1[c][x].victim := VICTIM_CLEAN;
      undefine l1[c][x].victim_data;

    -- home already has the data or never needed it
    elsif l1[c][x].victim != VICTIM_NONE then
      cover "snoop finds sent WriteBack" l1[c][x].victim = VICTIM_SENT;
      rsp_push(c, RSP_SNOOP, x, false, false, 0);

    else
      cover "snoop takes a pending Upgrade's copy"
        l1[c][x].mshr != MSHR_IDLE & l1[c][x].op = UPGRADE &
        l1[c][x].state = MESI_S;
      switch l1[c][x].state
      case MESI_M:
        rsp_push(c, RSP_SNOOP, x, op = SNP_SHARED, true, l1[c][x].data);
      case MESI_E:
        rsp_push(c, RSP_SNOOP, x, op = SNP_SHARED, false, 0);
      case MESI_S:
        if op = SNP_SHARED then
          error "SnpShared to an S copy";
        end;
        rsp_push(c, RSP_SNOOP, x, false, false, 0);
      case MESI_I:
        rsp_push(c, RSP_SNOOP, x, false, false, 0);
      end;

      -- a pending Upgrade loses its S copy and must take GrantData
      if op = SNP_SHARED & valid(l1[c][x].state) then
        l1[c][x].state := MESI_S;
      else
        l1[c][x].state := MESI_I;
        undefine l1[c][x].data;
      end;
    end;
  end;
end;

-- =============================================================================
-- Home
-- =============================================================================
procedure home_remove(x : line_t; c : cache_t);
begin
  if home[x].has_owner then
    if home[x].owner = c then
      home[x].has_owner := false;
      undefine home[x].owner;
    end;
  end;
  home[x].sharer[c] := false;
end;

function is_owner(x : line_t; c : cache_t) : boolean;
begin
  if home[x].has_owner then
    return home[x].owner = c;
  end;
  return false;
end;

function no_pending(x : line_t) : boolean;
begin
  return forall d : cache_t do !home[x].pending[d] end;
end;

function no_other_copy(x : line_t; c : cache_t) : boolean;
begin
  return !home[x].has_owner &
         forall d : cache_t do d = c | !home[x].sharer[d] end;
end;

procedure home_close(x : line_t);
begin
  home[x].phase := HOME_IDLE;
  undefine home[x].requester;
  undefine home[x].op;
end;

-- REQ is taken in order, one transaction per line
ruleset c : cache_t do
  rule "home accepts request"
    req[c].count > 0 & home[req[c].entry[0].line].phase = HOME_IDLE
  ==>
  var x : line_t;
      op : req_op_t;
  begin
    x  := req[c].entry[0].line;
    op := req[c].entry[0].op;
    req_pop(c);

    if is_owner(x, c) then
      error "request from the owner";
    end;
    if op != UPGRADE & home[x].sharer[c] then
      error "read from a sharer";
    end;

    home[x].phase     := HOME_SNOOP;
    home[x].requester := c;
    home[x].op        := op;

    if op = READ_SHARED then
      if home[x].has_owner then
        home[x].pending[home[x].owner] := true;
        snp_push(home[x].owner, x, SNP_SHARED);
      end;
    else
      for d : cache_t do
        if d != c & (home[x].sharer[d] | is_owner(x, d)) then
          home[x].pending[d] := true;
          snp_push(d, x, SNP_INVALIDATE);
        end;
      end;
    end;
  end;
end;

-- grant state is the home's choice within what the request allows
function grant_ok(x : line_t; g : mesi_t) : boolean;
var c : cache_t;
begin
  c := home[x].requester;
  switch home[x].op
  case READ_SHARED:
    return g = MESI_S | (g = MESI_E & no_other_copy(x, c));
  case READ_UNIQUE:
    return g = MESI_E | g = MESI_M;
  case UPGRADE:
    return g = MESI_M | (g = MESI_E & !home[x].sharer[c]);
  end;
end;

ruleset x : line_t; g : mesi_t do
  rule "home grants"
    home[x].phase = HOME_SNOOP & no_pending(x) & grant_ok(x, g)
  ==>
  var c : cache_t;
  begin
    c := home[x].requester;
    if home[x].op = UPGRADE & home[x].sharer[c] then
      ack_send(c, x, ACK_GRANT, 0);
    else
      gnt_send(c, x, g, home[x].memory);
    end;

    if g = MESI_S then
      home[x].sharer[c] := true;
    else
      for d : cache_t do
        home[x].sharer[d] := false;
      end;
      home[x].has_owner := true;
      home[x].owner     := c;
    end;
    home[x].phase := HOME_ACK;
  end;
end;

-- GrantAck is taken whenever it arrives
ruleset c : cache_t; x : line_t do
  rule "home takes GrantAck"
    ack_out[c][x]
  ==>
  begin
    if home[x].phase != HOME_ACK | home[x].requester != c then
      error "GrantAck without a grant";
    end;
    ack_out[c][x] := false;
    home_close(x);
  end;
end;

-- RSP is taken in order and never waits on REQ. A message for a line whose
-- GrantAck is still in flight waits for it, as the two channels can reorder.
ruleset c : cache_t do
  rule "home takes response"
    rsp[c].count > 0 & !ack_out[c][rsp[c].entry[0].line]
  ==>
  var m : rsp_msg_t;
  begin
    m := rsp[c].entry[0];
    rsp_pop(c);
    alias h : home[m.line] do
      switch m.op
      case RSP_SNOOP:
        if h.phase != HOME_SNOOP | !h.pending[c] then
          error "snoop response without a snoop";
        end;
        if m.has_data then
          if !is_owner(m.line, c) then
            error "snoop data from a non-owner";
          end;
          h.memory := m.data;
        end;
        home_remove(m.line, c);
        h.sharer[c]  := m.shared;
        h.pending[c] := false;

      case RSP_WRITEBACK:
        if !is_owner(m.line, c) then
          error "WriteBack from a non-owner";
        end;
        cover "WriteBack ahead of snoop response"
          h.phase = HOME_SNOOP & h.pending[c];
        h.memory := m.data;
        home_remove(m.line, c);
        ack_send(c, m.line, ACK_WB_ACK, m.id);

      case RSP_EVICT:
        home_remove(m.line, c);
        ack_send(c, m.line, ACK_WB_ACK, m.id);
      end;
    end;
  end;
end;

-- =============================================================================
-- Start
-- =============================================================================
startstate
begin
  for c : cache_t do
    for x : line_t do
      undefine l1[c][x];
      l1[c][x].state  := MESI_I;
      l1[c][x].mshr   := MSHR_IDLE;
      l1[c][x].victim := VICTIM_NONE;
      l1[c][x].ack_owed := false;
      gnt_clear(c, x);
      ack_clear(c, x);
      ack_out[c][x] := false;
    end;
    for id : victim_id_t do
      ids_used[c][id] := false;
    end;
    undefine req[c];
    req[c].count := 0;
    undefine rsp[c];
    rsp[c].count := 0;
    undefine snp[c];
    snp[c].count := 0;
  end;
  for x : line_t do
    undefine home[x];
    home[x].memory    := 0;
    home[x].has_owner := false;
    home[x].phase     := HOME_IDLE;
    for d : cache_t do
      home[x].sharer[d]  := false;
      home[x].pending[d] := false;
    end;
    last_write[x] := 0;
  end;
end;

-- =============================================================================
-- Properties
-- =============================================================================
invariant "single writer"
  forall x : line_t do
    forall c : cache_t do
      (l1[c][x].state = MESI_E | l1[c][x].state = MESI_M) ->
        forall d : cache_t do d = c | l1[d][x].state = MESI_I end
    end
  end;

invariant "copies hold the last write"
  forall x : line_t do
    forall c : cache_t do
      valid(l1[c][x].state) -> l1[c][x].data = last_write[x]
    end
  end;

invariant "grant data is current"
  forall x : line_t do
    forall c : cache_t do
      gnt[c][x].op = GNT_DATA -> gnt[c][x].data = last_write[x]
    end
  end;

invariant "memory current without an owner"
  forall x : line_t do
    !home[x].has_owner -> home[x].memory = last_write[x]
  end;

-- DR-5 and DR-13: victim slot held, no request for its line until WbAck
invariant "victim address held"
  forall x : line_t do
    forall c : cache_t do
      l1[c][x].victim != VICTIM_NONE ->
        (l1[c][x].state = MESI_I & l1[c][x].mshr != MSHR_SENT)
    end
  end;

-- the home never snoops a line whose grant is unacknowledged
invariant "snoop and grant never meet"
  forall c : cache_t do
    forall i : 0..SNP_DEPTH-1 do
      i < snp[c].count ->
        gnt[c][snp[c].entry[i].line].op != GNT_DATA &
        ack_in[c][snp[c].entry[i].line].op != ACK_GRANT &
        !l1[c][snp[c].entry[i].line].ack_owed &
        !ack_out[c][snp[c].entry[i].line]
    end
  end;

cover "RSP held for a GrantAck in flight"
  exists c : cache_t do
    rsp[c].count > 0 & ack_out[c][rsp[c].entry[0].line]
  end;

cover "GrantAck reaches the home with RSP messages queued behind it"
  exists c : cache_t do
    exists x : line_t do
      ack_out[c][x] & rsp[c].count > 0
    end
  end;

cover "request held for WbAck"
  exists c : cache_t do
    exists x : line_t do
      l1[c][x].mshr = MSHR_WAIT & l1[c][x].victim = VICTIM_SENT
    end
  end;

invariant "victim IDs match their victims"
  forall c : cache_t do
    forall id : victim_id_t do
      ids_used[c][id] =
        exists x : line_t do
          l1[c][x].victim != VICTIM_NONE & l1[c][x].victim_id = id
        end
    end
  end;

ruleset c : cache_t; x : line_t do
  liveness "request completes"
    l1[c][x].mshr = MSHR_IDLE & l1[c][x].victim = VICTIM_NONE;
end;
