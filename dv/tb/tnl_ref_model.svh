// =============================================================================
// tnl_ref_model.svh : transaction-level memory reference model
// =============================================================================

// ===========================================================================
// Memory behind the L2 home
// ===========================================================================
class tnl_l2_memory;
  logic [511:0] line_data[longint unsigned];

  function logic [511:0] read_line(logic [LINE_ADDR_BITS-1:0] line);
    longint unsigned key = longint'(line);
    if (!line_data.exists(key)) begin
      logic [511:0] data;
      for (int b = 0; b < 64; b++) data[8*b+:8] = init_byte({line, 6'(b)});
      line_data[key] = data;
    end
    return line_data[key];
  endfunction

  function void write_line(logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data);
    line_data[longint'(line)] = data;
  endfunction

  function logic [7:0] read_byte(logic [PA_BITS-1:0] paddr);
    logic [511:0] data = read_line(line_of(paddr));
    return data[8*paddr[5:0]+:8];
  endfunction
endclass

// ===========================================================================
// Event log for an RVWMO axiom checker over several harts
// ===========================================================================
class tnl_mem_event;
  int unsigned        hart;
  bit                 is_store;
  uop_type_e          kind;
  bit                 io;
  bit                 aq;
  bit                 rl;
  logic [7:0]         written[8];     // AMO: the value stored
  int unsigned        program_order;
  logic [PA_BITS-1:0] paddr[8];
  int unsigned        bytes;
  logic [7:0]         value[8];
  int unsigned        seq;
  longint             cycle;
endclass

class tnl_event_log;
  tnl_mem_event events[$];
  int unsigned  program_order[int unsigned];

  function tnl_mem_event log_access(int unsigned hart, bit is_store, logic [PA_BITS-1:0] paddr[8],
                                    int unsigned bytes, logic [7:0] value[8], int unsigned seq);
    tnl_mem_event event_record = new();
    event_record.kind          = is_store ? UOP_STORE : UOP_LOAD;
    event_record.hart          = hart;
    event_record.is_store      = is_store;
    if (!program_order.exists(hart)) program_order[hart] = 0;
    event_record.program_order = program_order[hart]++;
    event_record.paddr         = paddr;
    event_record.bytes         = bytes;
    event_record.value         = value;
    event_record.seq           = seq;
    event_record.cycle         = cycle;
    events.push_back(event_record);
    return event_record;
  endfunction
endclass

// ===========================================================================
// Per-byte coherence history
// ===========================================================================
typedef struct {
  int unsigned seq;
  logic [7:0]  value;
} tb_hist_t;

class tnl_byte_state;
  logic [7:0]  initial_value;
  logic [7:0]  value;
  logic [7:0]  next_fresh;
  tb_hist_t    hist[$];
  int unsigned own_seq[MAX_HARTS];    // seq at which the hart's youngest store was applied
  int unsigned own_order[MAX_HARTS];  // commit position of that store, plus one
  int unsigned floor[MAX_HARTS];      // coherence position read by the hart's last load

  function new(logic [7:0] initial_value);
    this.initial_value = initial_value;
    this.value         = initial_value;
    this.next_fresh    = initial_value + 8'd1;
  endfunction

  // History position at a seq: 0 is the initial value
  function int unsigned position_at(int unsigned seq);
    int unsigned low = 0;
    int unsigned high = hist.size();
    while (low < high) begin
      int unsigned middle = (low + high) / 2;
      if (hist[middle].seq <= seq) low = middle + 1;
      else high = middle;
    end
    return low;
  endfunction

  function logic [7:0] value_at_position(int unsigned position);
    return (position == 0) ? initial_value : hist[position-1].value;
  endfunction
endclass

// A committed store's bytes within one line
class tnl_store_piece;
  int unsigned     serial;
  logic [63:0]     mask;
  logic [7:0]      data[64];
  int unsigned     barriers;        // barriers the hart had committed before this store
  bit              atomic;
  int unsigned     drop_seq;
  longint          drop_cycle;
  longint          commit_cycle;
  bit              prompt;          // first store of its cycle with no committed store left in the SQ
  int unsigned     sq_index;        // committed SQ ops of the hart before this store
endclass

// Committed stores not yet in memory, and refused fills, per hart
class tnl_line_state;
  tnl_store_piece pending[MAX_HARTS][$];
  tnl_store_piece dropped[MAX_HARTS][$];
  tnl_store_piece doubtful[MAX_HARTS][$];
  int unsigned    doubt_options[MAX_HARTS][$];
  int unsigned    doubt_seq[MAX_HARTS];
  longint         doubt_cycle[MAX_HARTS];
  longint         error_cycles[MAX_HARTS][$];
  longint         error_ack_cycles[MAX_HARTS][$];     // GrantAck of each refused fill, -1 until it leaves
  longint         dataless_error_cycles[MAX_HARTS][$];
  int unsigned    atomic_pulses[MAX_HARTS];           // refused AMO or LR grants not yet pulsed
  longint         atomic_refusal_cycles[MAX_HARTS][$];
  longint         refusal_cycles[MAX_HARTS][$];       // refused ownership grants not yet pulsed
  bit             written_after_refusal[MAX_HARTS];
  int unsigned    external_seq;   // seq of the latest write by another hart
  int unsigned    external_seqs[$];
endclass

// ===========================================================================
// Reference model
// ===========================================================================
class tnl_ref_model;

  tnl_byte_state bytes[longint unsigned];
  tnl_line_state lines[longint unsigned];
  tnl_event_log  log;
  int unsigned   seq;
  int unsigned   loads_checked;
  int unsigned   stores_committed;
  int unsigned   external_writes;
  int unsigned   resolutions;

  // Store-buffer refusals: barriers committed per hart, whether a committed
  // store may still wait in the SQ, and the stores each pulse dropped
  int unsigned   barriers[MAX_HARTS];
  bit            store_backlog[MAX_HARTS];
  longint        backlog_clear_cycle[MAX_HARTS] = '{default: -1};
  longint        store_commit_cycle[MAX_HARTS] = '{default: -1};
  int unsigned   sq_commits[MAX_HARTS];
  int unsigned   sq_handed[MAX_HARTS];
  int unsigned   random_refusals;
  int unsigned   stores_dropped;
  int unsigned   doubts_made;
  int unsigned   doubts_settled;
  tnl_store_piece drop_report[MAX_HARTS][$];

  // AMO or SC under the window of its own store-type walk, whose walk has
  // been answered and which is not yet entered
  tnl_op         window_atomic[MAX_HARTS];
  int unsigned   window_placed;
  int unsigned   window_unchanged;

  function new();
    log = new();
  endfunction

  function tnl_byte_state byte_state(logic [PA_BITS-1:0] paddr);
    longint unsigned key = longint'(paddr);
    if (!bytes.exists(key)) bytes[key] = new(init_byte(paddr));
    return bytes[key];
  endfunction

  function tnl_line_state line_state(logic [LINE_ADDR_BITS-1:0] line);
    longint unsigned key = longint'(line);
    if (!lines.exists(key)) lines[key] = new();
    return lines[key];
  endfunction

  // A value no recent write to this byte has used, so that the data the home
  // receives names exactly the stores it contains
  function logic [7:0] fresh_value(logic [PA_BITS-1:0] paddr);
    tnl_byte_state state = byte_state(paddr);
    logic [7:0]    value = state.next_fresh;
    state.next_fresh = state.next_fresh + 8'd1;
    if (state.next_fresh == state.initial_value) state.next_fresh = state.next_fresh + 8'd1;
    return value;
  endfunction

  function void apply_byte(logic [PA_BITS-1:0] paddr, logic [7:0] value, bit own, int unsigned hart = 0);
    tnl_byte_state state = byte_state(paddr);
    tb_hist_t      entry;
    state.value = value;
    entry.seq   = seq;
    entry.value = value;
    state.hist.push_back(entry);
    if (own) state.own_seq[hart] = seq;
  endfunction

  // ===========================================================================
  // Own stores, in commit (program) order
  // ===========================================================================
  function void commit_store(tnl_op op);
    logic [7:0] value[8];
    bit         prompt = !store_backlog[op.hart] && store_commit_cycle[op.hart] != cycle;
    store_commit_cycle[op.hart] = cycle;
    enter_pending(op, prompt);
    for (int i = 0; i < int'(op.bytes); i++) value[i] = op.store_data[8*i+:8];
    stores_committed++;
    void'(log.log_access(op.hart, 1'b1, op.byte_paddr, op.bytes, value, seq));
  endfunction

  function void enter_pending(tnl_op op, bit prompt = 1'b0);
    for (int i = 0; i < int'(op.bytes); i++) begin
      logic [LINE_ADDR_BITS-1:0] line = line_of(op.byte_paddr[i]);
      tnl_line_state             state = line_state(line);
      tnl_store_piece            piece;
      int unsigned               offset = op.byte_paddr[i][5:0];
      if (state.pending[op.hart].size() == 0 || state.pending[op.hart][$].serial != op.serial) begin
        piece = new();
        piece.serial       = op.serial;
        piece.mask         = '0;
        piece.barriers     = barriers[op.hart];
        piece.atomic       = (op.kind != UOP_STORE);
        piece.commit_cycle = cycle;
        piece.prompt       = prompt;
        piece.sq_index     = sq_commits[op.hart];
        state.pending[op.hart].push_back(piece);
      end
      piece = state.pending[op.hart][$];
      piece.mask[offset] = 1'b1;
      piece.data[offset] = op.store_data[8*i+:8];
    end
  endfunction

  // A refused ownership grant reached the hart. With stores of the line
  // pending it is the grant of a store-buffer entry. With none it is the
  // request of an AMO or LR.
  function void note_refusal(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    tnl_line_state state = line_state(line);
    state.refusal_cycles[hart].push_back(cycle);
    if (state.pending[hart].size() != 0) return;
    state.atomic_pulses[hart]++;
    state.atomic_refusal_cycles[hart].push_back(cycle);
  endfunction

  function bit atomic_pulse_due(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    return lines.exists(longint'(line)) && lines[longint'(line)].atomic_pulses[hart] != 0;
  endfunction

  // The ownership grant of this AMO or LR was refused while it was in flight
  function bit atomic_refused_between(tnl_op op);
    tnl_line_state state;
    if (!lines.exists(longint'(line_of(op.byte_paddr[0])))) return 1'b0;
    state = lines[longint'(line_of(op.byte_paddr[0]))];
    foreach (state.atomic_refusal_cycles[op.hart][e]) begin
      longint when = state.atomic_refusal_cycles[op.hart][e];
      if (when >= op.dispatch_cycle && (!op.completed || when <= op.complete_cycle)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Committed ops that hold an SQ entry (stores, AMO and SC), counted as
  // they commit and as the SQ free count shows them gone. The SQ hands
  // stores on in commit order, so the ones still held are the youngest.
  function void note_sq_commit(int unsigned hart);
    sq_commits[hart]++;
  endfunction

  function void note_sq_backlog(int unsigned hart, int held);
    if (held < 0) held = 0;
    if (sq_commits[hart] - sq_handed[hart] > held) sq_handed[hart] = sq_commits[hart] - held;
  endfunction

  // Whether a committed store has reached the store buffer by this cycle. A
  // store committed with no committed store left in the SQ is handed on as
  // it commits, and any other once the SQ free count has shown it gone.
  function bit in_store_buffer(tnl_store_piece piece, int unsigned hart);
    return piece.prompt || piece.commit_cycle <= backlog_clear_cycle[hart] || piece.sq_index < sq_handed[hart];
  endfunction

  function void retire_dropped(tnl_line_state state, int unsigned hart, tnl_store_piece gone, int unsigned at_seq, longint at_cycle);
    gone.drop_seq   = at_seq;
    gone.drop_cycle = at_cycle;
    state.dropped[hart].push_back(gone);
    drop_report[hart].push_back(gone);
  endfunction

  // The bus error pulse drops every store of the line held in the store
  // buffer in this cycle, whatever its entry. A store committed in this cycle
  // or later is kept. An AMO or SC write is made in the cache and never held.
  // A store committed earlier behind others still in the SQ may reach the
  // store buffer before or after the pulse, and the ports do not tell which,
  // so it stays pending as doubtful until a load or line data shows whether
  // it went. Those reach the store buffer in commit order, so the dropped
  // ones are the first of the doubtful list.
  function int unsigned drop_pending(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    tnl_line_state  state = line_state(line);
    tnl_store_piece kept[$];
    tnl_store_piece unknown[$];
    int unsigned    dropped = 0;
    int unsigned    least = 0;
    if (state.atomic_pulses[hart] != 0) state.atomic_pulses[hart]--;
    if (state.refusal_cycles[hart].size() != 0) void'(state.refusal_cycles[hart].pop_front());
    if (state.written_after_refusal[hart]) begin
      tb_fail($sformatf("reference model: line %h was granted with ownership between its refused grant and the bus error pulse, so the stores written in between cannot be told from the ports",
                        {line, 6'b0}));
      state.written_after_refusal[hart] = 1'b0;
    end

    // Stores still in doubt from an earlier pulse that have reached the
    // store buffer since are dropped by one of the two pulses
    if (state.doubtful[hart].size() != 0) least = state.doubt_options[hart][0];
    foreach (state.pending[hart][k]) begin
      tnl_store_piece piece = state.pending[hart][k];
      bit             doubted = 1'b0;
      foreach (state.doubtful[hart][d]) if (state.doubtful[hart][d] == piece) doubted = 1'b1;
      if (piece.atomic || piece.commit_cycle >= cycle) kept.push_back(piece);
      else if (in_store_buffer(piece, hart)) begin
        retire_dropped(state, hart, piece, seq, cycle);
        if (doubted && least != 0) least--;
        dropped++;
      end else begin
        kept.push_back(piece);
        unknown.push_back(piece);
      end
    end
    state.pending[hart] = kept;
    state.doubtful[hart] = unknown;
    state.doubt_options[hart].delete();
    if (unknown.size() != 0) begin
      for (int unsigned count = least; count <= unknown.size(); count++) state.doubt_options[hart].push_back(count);
      state.doubt_seq[hart]   = seq;
      state.doubt_cycle[hart] = cycle;
      doubts_made++;
    end
    stores_dropped += dropped;
    return dropped;
  endfunction

  // An ownership grant without error reached the hart while a pulse for the
  // line was still due, so stores may have been written before it
  function void note_owned_grant(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    if (lines.exists(longint'(line)) && lines[longint'(line)].refusal_cycles[hart].size() != 0) begin
      foreach (lines[longint'(line)].pending[hart][k]) begin
        if (!lines[longint'(line)].pending[hart][k].atomic) lines[longint'(line)].written_after_refusal[hart] = 1'b1;
      end
    end
  endfunction

  function bit in_doubt(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart);
    return lines.exists(longint'(line)) && lines[longint'(line)].doubtful[hart].size() != 0;
  endfunction

  // Drop the first count doubtful stores, for good or for one trial
  function void drop_doubtful(tnl_line_state state, int unsigned hart, int unsigned count, bit trial = 1'b1);
    for (int unsigned k = 0; k < count; k++) begin
      tnl_store_piece gone = state.doubtful[hart][k];
      foreach (state.pending[hart][i]) begin
        if (state.pending[hart][i] == gone) begin
          state.pending[hart].delete(i);
          break;
        end
      end
      if (trial) begin
        gone.drop_seq   = state.doubt_seq[hart];
        gone.drop_cycle = state.doubt_cycle[hart];
        state.dropped[hart].push_back(gone);
      end else begin
        retire_dropped(state, hart, gone, state.doubt_seq[hart], state.doubt_cycle[hart]);
        stores_dropped++;
      end
    end
  endfunction

  function void settle_doubt(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart, int unsigned count);
    tnl_line_state state = line_state(line);
    drop_doubtful(state, hart, count, 1'b0);
    state.doubtful[hart].delete();
    state.doubt_options[hart].delete();
    doubts_settled++;
  endfunction

  function string doubt_text(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart);
    tnl_line_state state = line_state(line);
    string         text = "";
    foreach (state.doubt_options[hart][i]) text = {text, $sformatf(" %0d", state.doubt_options[hart][i])};
    return $sformatf("%0d stores committed before the bus error pulse of line %h behind others in the SQ, of which the first%s may have been dropped",
                     state.doubtful[hart].size(), {line, 6'b0}, text);
  endfunction

  // A store still in doubt at the end can only have been dropped
  function string settle_final_doubts();
    foreach (lines[key]) begin
      for (int h = 0; h < MAX_HARTS; h++) begin
        if (lines[key].doubtful[h].size() == 0) continue;
        if (lines[key].doubtful[h].size() inside {lines[key].doubt_options[h]}) settle_doubt(key[LINE_ADDR_BITS-1:0], h, lines[key].doubtful[h].size());
        else return $sformatf("line %h: %s, and some of them must have reached the L2", {key[LINE_ADDR_BITS-1:0], 6'b0}, doubt_text(key[LINE_ADDR_BITS-1:0], h));
      end
    end
    return "";
  endfunction

  // Store-buffer grants are refused wherever stores of the line are pending
  // and none of them is in doubt
  virtual function bit refusal_allowed(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart);
    tnl_line_state state = line_state(line);
    if (state.pending[hart].size() == 0 || state.doubtful[hart].size() != 0 || state.atomic_pulses[hart] != 0) return 1'b0;
    random_refusals++;
    return 1'b1;
  endfunction

  function int unsigned pending_count(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    if (!lines.exists(longint'(line))) return 0;
    return lines[longint'(line)].pending[hart].size();
  endfunction

  function bit any_pending();
    foreach (lines[key]) for (int h = 0; h < MAX_HARTS; h++) if (lines[key].pending[h].size() > lines[key].doubtful[h].size()) return 1'b1;
    return 1'b0;
  endfunction

  // ===========================================================================
  // Line data leaving the core: it must hold a prefix of the pending stores
  // ===========================================================================
  function string resolve_line(logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, string source,
                               int unsigned hart = 0);
    tnl_line_state state = line_state(line);
    string         error = "";
    int            drained;
    place_window_atomic(line, data, hart);
    if (state.doubtful[hart].size() != 0) begin
      int unsigned fits[$];
      bit          applies = 1'b0;
      foreach (state.doubt_options[hart][i]) begin
        tnl_store_piece kept[$] = state.pending[hart];
        tnl_store_piece gone[$] = state.dropped[hart];
        string          trial;
        drop_doubtful(state, hart, state.doubt_options[hart][i]);
        trial = match_line(line, data, source, hart, 1'b1, drained);
        state.pending[hart] = kept;
        state.dropped[hart] = gone;
        if (trial == "") begin
          fits.push_back(state.doubt_options[hart][i]);
          if (drained != 0) applies = 1'b1;
        end else if (error == "") begin
          error = trial;
        end
      end
      if (fits.size() == 0) return $sformatf("%s (%s, and none of these counts fits)", error, doubt_text(line, hart));

      // Data that holds none of the pending stores settles nothing. Two
      // counts that both give data holding some can differ only in the
      // history of values, so the smallest is taken.
      if (fits.size() > 1 && !applies) begin
        state.doubt_options[hart] = fits;
        return "";
      end
      settle_doubt(line, hart, fits[0]);
    end
    return match_line(line, data, source, hart, 1'b0, drained);
  endfunction

  function string match_line(logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, string source,
                             int unsigned hart, bit dry, output int drained);
    tnl_line_state  state = line_state(line);
    tnl_store_piece pending[$] = state.pending[hart];
    logic [7:0]     image[64];
    int             matched = -1;
    int             best = 0;
    int             best_mismatch = 65;
    int             first_bad = -1;
    drained = 0;
    for (int b = 0; b < 64; b++) image[b] = byte_state({line, 6'(b)}).value;
    for (int k = 0; k <= pending.size(); k++) begin
      int mismatch = 0;
      int first = -1;
      if (k > 0) begin
        for (int b = 0; b < 64; b++) begin
          if (pending[k-1].mask[b]) image[b] = pending[k-1].data[b];
        end
      end
      for (int b = 0; b < 64; b++) begin
        if (image[b] != data[8*b+:8]) begin
          mismatch++;
          if (first < 0) first = b;
        end
      end
      if (mismatch == 0) matched = k;
      if (mismatch < best_mismatch) begin
        best_mismatch = mismatch;
        best          = k;
        first_bad     = first;
      end
    end
    if (matched < 0) begin
      logic [7:0] expected;
      expected = byte_state({line, 6'(first_bad)}).value;
      for (int k = 0; k < best; k++) begin
        if (pending[k].mask[first_bad]) expected = pending[k].data[first_bad];
      end
      return $sformatf("%s of line %h holds no prefix of the %0d committed stores pending for it: closest is %0d stores drained, %0d bytes differ, byte %0d (PA %h) is %h, expected %h",
                       source, {line, 6'b0}, pending.size(), best, best_mismatch, first_bad,
                       {line, 6'(first_bad)}, data[8*first_bad+:8], expected);
    end
    drained = matched;
    if (dry) return "";
    for (int k = 0; k < matched; k++) begin
      seq++;
      for (int b = 0; b < 64; b++) begin
        if (pending[0].mask[b]) begin
          apply_byte({line, 6'(b)}, pending[0].data[b], 1'b1, hart);
          byte_state({line, 6'(b)}).own_order[hart] = pending[0].sq_index + 1;
        end
      end
      void'(pending.pop_front());
      void'(state.pending[hart].pop_front());
      resolutions++;
    end
    return "";
  endfunction

  // ===========================================================================
  // Writes by other harts, in the home's order
  // ===========================================================================
  function void external_write(int unsigned hart, logic [LINE_ADDR_BITS-1:0] line,
                               logic [63:0] mask, logic [511:0] data);
    logic [PA_BITS-1:0] paddr[8];
    logic [7:0]         value[8];
    int unsigned        logged = 0;
    seq++;
    line_state(line).external_seq = seq;
    line_state(line).external_seqs.push_back(seq);
    for (int b = 0; b < 64; b++) begin
      if (mask[b]) begin
        apply_byte({line, 6'(b)}, data[8*b+:8], 1'b0);
        if (logged < 8) begin
          paddr[logged] = {line, 6'(b)};
          value[logged] = data[8*b+:8];
          logged++;
        end
      end
    end
    external_writes++;
    void'(log.log_access(hart, 1'b1, paddr, logged, value, seq));
  endfunction

  function void note_grant_error(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0, bit dataless = 0);
    if (dataless) begin
      line_state(line).dataless_error_cycles[hart].push_back(cycle);
    end else begin
      line_state(line).error_cycles[hart].push_back(cycle);
      line_state(line).error_ack_cycles[hart].push_back(-1);
    end
  endfunction

  // The refused fill stays open for merging loads until its GrantAck
  function void note_grant_error_ack(logic [LINE_ADDR_BITS-1:0] line, int unsigned hart = 0);
    tnl_line_state state = line_state(line);
    foreach (state.error_ack_cycles[hart][e]) begin
      if (state.error_ack_cycles[hart][e] < 0) begin
        state.error_ack_cycles[hart][e] = cycle;
        break;
      end
    end
  endfunction

  // A refused fill whose delivery-to-GrantAck window meets the load's
  // dispatch-to-completion window
  function bit fill_refused_between(tnl_line_state state, int unsigned hart, longint first, longint last);
    foreach (state.error_cycles[hart][e]) begin
      longint ack = state.error_ack_cycles[hart][e];
      if (state.error_cycles[hart][e] <= last && (ack < 0 || ack >= first)) return 1'b1;
    end
    return 1'b0;
  endfunction

  function bit grant_error_between(tnl_op op);
    for (int i = 0; i < int'(op.bytes); i++) begin
      tnl_line_state state = line_state(line_of(op.byte_paddr[i]));
      if (fill_refused_between(state, op.hart, op.dispatch_cycle, op.complete_cycle)) return 1'b1;
      if (op.kind == UOP_LOAD) continue;
      foreach (state.dataless_error_cycles[op.hart][e]) begin
        longint when = state.dataless_error_cycles[op.hart][e];
        if (when >= op.dispatch_cycle && when <= op.complete_cycle) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // ===========================================================================
  // Atomics at the ROB head
  // ===========================================================================
  // Value the hart sees now: its youngest pending store to the byte, else memory
  function logic [7:0] current_byte(logic [PA_BITS-1:0] paddr, int unsigned hart);
    tnl_line_state state = line_state(line_of(paddr));
    int unsigned   offset = paddr[5:0];
    for (int k = state.pending[hart].size() - 1; k >= 0; k--) begin
      if (state.pending[hart][k].mask[offset]) return state.pending[hart][k].data[offset];
    end
    return byte_state(paddr).value;
  endfunction

  function logic [63:0] atomic_old_value(tnl_op op);
    logic [63:0] old_value = '0;
    for (int i = 0; i < int'(op.bytes); i++) old_value[8*i+:8] = current_byte(op.byte_paddr[i], op.hart);
    return old_value;
  endfunction

  function logic [XLEN-1:0] amo_result(tnl_op op, logic [63:0] old_value);
    return (op.size == SIZE_4) ? {{32{old_value[31]}}, old_value[31:0]} : old_value;
  endfunction

  // An AMO on a line with refused stores in doubt reads a value that depends
  // on how many of them were dropped. When the counts disagree, the AMO is
  // entered once its result shows the count.
  function bit defer_atomic(tnl_op op);
    logic [LINE_ADDR_BITS-1:0] line = line_of(op.byte_paddr[0]);
    tnl_line_state             state;
    logic [63:0]               first;
    if (op.kind != UOP_AMO || !in_doubt(line, op.hart)) return 1'b0;
    state = line_state(line);
    foreach (state.doubt_options[op.hart][i]) begin
      tnl_store_piece kept[$] = state.pending[op.hart];
      tnl_store_piece gone[$] = state.dropped[op.hart];
      logic [63:0]    value;
      drop_doubtful(state, op.hart, state.doubt_options[op.hart][i]);
      value = atomic_old_value(op);
      state.pending[op.hart] = kept;
      state.dropped[op.hart] = gone;
      if (i == 0) first = value;
      else if (value != first) return 1'b1;
    end
    return 1'b0;
  endfunction

  // The result of a deferred AMO settles the doubt of its line
  function string settle_atomic(tnl_op op);
    logic [LINE_ADDR_BITS-1:0] line = line_of(op.byte_paddr[0]);
    tnl_line_state             state = line_state(line);
    longint                    performed = op.effect_cycle;
    op.effect_deferred = 1'b0;
    if (!in_doubt(line, op.hart)) begin
      perform_atomic(op);
      op.effect_cycle = performed;
      return "";
    end
    foreach (state.doubt_options[op.hart][i]) begin
      tnl_store_piece kept[$] = state.pending[op.hart];
      tnl_store_piece gone[$] = state.dropped[op.hart];
      logic [63:0]    value;
      drop_doubtful(state, op.hart, state.doubt_options[op.hart][i]);
      value = atomic_old_value(op);
      state.pending[op.hart] = kept;
      state.dropped[op.hart] = gone;
      if (amo_result(op, value) == op.wb_data) begin
        settle_doubt(line, op.hart, state.doubt_options[op.hart][i]);
        perform_atomic(op);
        op.effect_cycle = performed;
        return "";
      end
    end
    return $sformatf("%s returned %h, which no count of the dropped stores gives (%s)", op.describe(), op.wb_data, doubt_text(line, op.hart));
  endfunction

  function logic [63:0] atomic_new_value(tnl_op op, logic [63:0] old_value);
    if (op.kind == UOP_AMO) return amo_compute(op.amo_op, old_value, op.store_data, op.size == SIZE_4);
    return op.store_data;
  endfunction

  function tnl_op atomic_effect(tnl_op op, logic [63:0] new_value);
    tnl_op effect = new();
    effect.hart       = op.hart;
    effect.serial     = op.serial;
    effect.bytes      = op.bytes;
    effect.byte_paddr = op.byte_paddr;
    effect.store_data = new_value;
    return effect;
  endfunction

  function void log_atomic(tnl_op op, logic [63:0] old_value, logic [63:0] new_value);
    tnl_mem_event record;
    logic [7:0]   read_bytes[8];
    logic [7:0]   written[8];
    for (int i = 0; i < 8; i++) begin
      read_bytes[i] = old_value[8*i+:8];
      written[i]    = new_value[8*i+:8];
    end
    record = log.log_access(op.hart, 1'b1, op.byte_paddr, op.bytes, read_bytes, seq);
    record.kind    = op.kind;
    record.aq      = op.aq;
    record.rl      = op.rl;
    record.written = written;
  endfunction

  // An AMO that holds its line, or an SC that passed, enters its store now.
  // The AMO reads the value it replaces here, so its result is exact.
  function void perform_atomic(tnl_op op);
    logic [63:0] old_value;
    logic [63:0] new_value;
    if (defer_atomic(op)) begin
      op.effect_known    = 1'b1;
      op.effect_deferred = 1'b1;
      op.effect_cycle    = cycle;
      op.effect_seq      = seq;
      return;
    end
    old_value = atomic_old_value(op);
    new_value = atomic_new_value(op, old_value);
    op.expected_result = (op.kind == UOP_AMO) ? amo_result(op, old_value) : '0;
    op.effect_known    = 1'b1;
    op.effect_cycle    = cycle;
    op.effect_seq      = seq;
    enter_pending(atomic_effect(op, new_value));
    log_atomic(op, old_value, new_value);
  endfunction

  // ===========================================================================
  // Atomics under the window of their own store-type walk
  // ===========================================================================
  // The counts of doubtful stores under which line data holds a prefix of
  // the pending stores, or, when op is given, every pending store and the
  // op's write after them
  function void fitting_counts(logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, int unsigned hart, tnl_op op,
                               output int unsigned fits[$]);
    tnl_line_state state = line_state(line);
    int unsigned   counts[$];
    fits.delete();
    if (state.doubtful[hart].size() == 0) counts.push_back(0);
    else counts = state.doubt_options[hart];
    foreach (counts[i]) begin
      tnl_store_piece kept[$] = state.pending[hart];
      tnl_store_piece gone[$] = state.dropped[hart];
      string          error;
      int             drained;
      drop_doubtful(state, hart, counts[i]);
      if (op != null) enter_pending(atomic_effect(op, atomic_new_value(op, atomic_old_value(op))));
      error = match_line(line, data, "", hart, 1'b1, drained);
      if (error == "" && (op == null || drained == state.pending[hart].size())) fits.push_back(counts[i]);
      state.pending[hart] = kept;
      state.dropped[hart] = gone;
    end
  endfunction

  // nonint_o shows no rise when such an op is performed, so line data that
  // leaves the hart before its result decides. The op is entered here when
  // the data holds its write and fits no state without it. A write that
  // leaves its word as it was cannot be seen, so the value it would have
  // read is kept as a second choice for its result.
  function void place_window_atomic(logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, int unsigned hart);
    tnl_op       op = window_atomic[hart];
    int unsigned plain[$];
    int unsigned written[$];
    logic [63:0] old_value;
    if (op == null || line_of(op.byte_paddr[0]) != line) return;
    fitting_counts(line, data, hart, null, plain);
    fitting_counts(line, data, hart, op, written);
    if (written.size() == 0) return;
    if (plain.size() == 0) begin
      if (in_doubt(line, hart)) settle_doubt(line, hart, written[0]);
      window_atomic[hart] = null;
      perform_atomic(op);
      window_placed++;
      tb_trace($sformatf("walk window: %s entered at line data of %h, result %h", op.describe(), {line, 6'b0}, op.expected_result));
      return;
    end
    if (op.kind != UOP_AMO || in_doubt(line, hart)) return;
    old_value = atomic_old_value(op);
    if (atomic_new_value(op, old_value) != old_value) return;
    op.unchanged_old.push_back(old_value);
    op.unchanged_cycle.push_back(cycle);
    window_unchanged++;
  endfunction

  // The result of a window AMO or SC that no line data has placed. It was
  // performed after the last line data of its line left, or, with a write
  // that changed nothing, before it.
  function void close_window_atomic(tnl_op op, logic [XLEN-1:0] result);
    if (window_atomic[op.hart] == op) window_atomic[op.hart] = null;
    if (op.effect_known || (op.kind == UOP_SC && result != 0)) return;
    if (op.kind == UOP_AMO && !in_doubt(line_of(op.byte_paddr[0]), op.hart) && result != amo_result(op, atomic_old_value(op))) begin
      foreach (op.unchanged_old[i]) begin
        if (amo_result(op, op.unchanged_old[i]) != result) continue;
        op.expected_result = result;
        op.effect_known    = 1'b1;
        op.effect_cycle    = op.unchanged_cycle[i];
        op.effect_seq      = seq;
        log_atomic(op, op.unchanged_old[i], op.unchanged_old[i]);
        return;
      end
    end
    perform_atomic(op);
  endfunction

  // No other hart wrote the line between the LR's read and the SC's write
  function bit reservation_intact(logic [PA_BITS-1:0] paddr, int unsigned lr_seq, int unsigned sc_seq);
    tnl_line_state state = line_state(line_of(paddr));
    foreach (state.external_seqs[i]) begin
      if (state.external_seqs[i] > lr_seq && state.external_seqs[i] <= sc_seq) return 1'b0;
    end
    return 1'b1;
  endfunction

  // ===========================================================================
  // Check a committed load
  // ===========================================================================
  // Every older store of this hart has committed. A byte still covered by a
  // pending store must read it exactly. Otherwise the byte may read any value
  // memory held from its dispatch (or the youngest own store, if applied
  // later) up to its writeback, and never one older than a previous load of
  // this hart read.
  function string check_load(tnl_op op);
    tnl_line_state             state;
    logic [LINE_ADDR_BITS-1:0] line;
    logic [LINE_ADDR_BITS-1:0] doubted[$];
    string                     error = "";
    string                     result;
    tnl_store_piece            kept[$];
    tnl_store_piece            gone[$];
    int unsigned               fits[$];
    for (int i = 0; i < int'(op.bytes); i++) begin
      line = line_of(op.byte_paddr[i]);
      if (in_doubt(line, op.hart) && !(line inside {doubted})) doubted.push_back(line);
    end
    if (doubted.size() == 0) return check_load_pass(op, 1'b0);
    if (doubted.size() > 1) return $sformatf("%s: reference model cannot check a load over two lines with refused stores in doubt", op.describe());

    // Keep the counts of dropped stores that give this load's bytes
    line  = doubted[0];
    state = line_state(line);
    foreach (state.doubt_options[op.hart][i]) begin
      string trial;
      kept = state.pending[op.hart];
      gone = state.dropped[op.hart];
      drop_doubtful(state, op.hart, state.doubt_options[op.hart][i]);
      trial = check_load_pass(op, 1'b1);
      state.pending[op.hart] = kept;
      state.dropped[op.hart] = gone;
      if (trial == "") fits.push_back(state.doubt_options[op.hart][i]);
      else if (error == "") error = trial;
    end
    if (fits.size() == 0) return $sformatf("%s (%s, and none of these counts fits)", error, doubt_text(line, op.hart));
    if (fits.size() == 1) begin
      settle_doubt(line, op.hart, fits[0]);
      return check_load_pass(op, 1'b0);
    end
    state.doubt_options[op.hart] = fits;
    kept = state.pending[op.hart];
    gone = state.dropped[op.hart];
    drop_doubtful(state, op.hart, fits[0]);
    result = check_load_pass(op, 1'b0);
    state.pending[op.hart] = kept;
    state.dropped[op.hart] = gone;
    return result;
  endfunction

  // A dry pass changes no state
  function string check_load_pass(tnl_op op, bit dry);
    logic [7:0]         raw[8];
    logic [XLEN-1:0]    extended;
    logic [PA_BITS-1:0] paddr[8];
    int unsigned        n = op.bytes;
    for (int i = 0; i < 8; i++) raw[i] = op.wb_data[8*i+:8];
    extended = '0;
    for (int i = 0; i < int'(n); i++) extended[8*i+:8] = raw[i];
    if (n < 8) begin
      if (op.fp) extended = extended | ~((64'd1 << (8 * n)) - 1);
      else if (op.sign && raw[n-1][7]) extended = extended | ~((64'd1 << (8 * n)) - 1);
    end
    if (extended != op.wb_data) begin
      string kind;
      kind = choose(op.fp, "NaN-box", choose(op.sign, "sign", "zero"));
      return $sformatf("%s: result %h is not the %s extension of its low %0d bytes (expected %h)",
                       op.describe(), op.wb_data, kind, n, extended);
    end
    for (int i = 0; i < int'(n); i++) begin
      logic [LINE_ADDR_BITS-1:0] line = line_of(op.byte_paddr[i]);
      tnl_line_state             lstate = line_state(line);
      tnl_byte_state             bstate = byte_state(op.byte_paddr[i]);
      int unsigned               offset = op.byte_paddr[i][5:0];
      int                        exact = -1;
      int unsigned               seq_low;
      int unsigned               low;
      int unsigned               high;
      int                        hit = -1;
      string                     allowed;
      for (int k = lstate.pending[op.hart].size() - 1; k >= 0; k--) begin
        if (lstate.pending[op.hart][k].mask[offset]) begin
          exact = lstate.pending[op.hart][k].data[offset];
          break;
        end
      end
      // A dropped store may still be read by a load dispatched before its
      // pulse cycle, and only while it is the youngest older store to the byte
      if (exact < 0) begin
        tnl_store_piece youngest = null;
        foreach (lstate.dropped[op.hart][k]) begin
          tnl_store_piece gone = lstate.dropped[op.hart][k];
          if (gone.mask[offset] && (youngest == null || gone.sq_index > youngest.sq_index)) youngest = gone;
        end
        if (youngest != null && youngest.sq_index >= bstate.own_order[op.hart] && youngest.drop_seq >= op.dispatch_seq &&
            youngest.drop_cycle > op.dispatch_cycle && youngest.data[offset] == raw[i]) continue;
      end
      if (exact >= 0) begin
        if (raw[i] != exact[7:0]) begin
          return $sformatf("%s: byte %0d (PA %h) is %h, expected %h from the youngest older store (committed, not yet in memory)",
                           op.describe(), i, op.byte_paddr[i], raw[i], exact[7:0]);
        end
        continue;
      end
      seq_low = (op.dispatch_seq > bstate.own_seq[op.hart]) ? op.dispatch_seq : bstate.own_seq[op.hart];
      low  = bstate.position_at(seq_low);
      high = bstate.position_at(op.wb_seq);
      // An own store that reached memory after this load read it from the SQ or SB
      if (high < low) high = low;
      allowed = "";
      for (int unsigned position = low; position <= high; position++) begin
        if (bstate.value_at_position(position) == raw[i]) begin
          if (hit < 0 && position >= bstate.floor[op.hart]) hit = position;
        end
        allowed = {allowed, $sformatf(" %h", bstate.value_at_position(position))};
      end
      if (hit < 0) begin
        bit seen = 0;
        for (int unsigned position = low; position <= high; position++) begin
          if (bstate.value_at_position(position) == raw[i]) seen = 1;
        end
        if (seen) begin
          return $sformatf("%s: byte %0d (PA %h) read %h, which is older than the value %h an older load of this hart already read (same-address load order)",
                           op.describe(), i, op.byte_paddr[i], raw[i], bstate.value_at_position(bstate.floor[op.hart]));
        end
        if (high > low) allowed = {" one of", allowed};
        return $sformatf("%s: byte %0d (PA %h) is %h, expected%s", op.describe(), i, op.byte_paddr[i], raw[i], allowed);
      end
      if (!dry) bstate.floor[op.hart] = hit;
    end
    if (dry) return "";
    for (int i = 0; i < 8; i++) paddr[i] = op.byte_paddr[i];
    begin
      tnl_mem_event record = log.log_access(op.hart, 1'b0, paddr, n, raw, seq);
      record.kind = op.kind;
      record.aq   = op.aq;
      record.rl   = op.rl;
    end
    loads_checked++;
    return "";
  endfunction

  // ===========================================================================
  // Reset: dirty lines and undrained stores are lost
  // ===========================================================================
  function void reset_to_memory(tnl_l2_memory memory, int unsigned hart = 0);
    seq++;
    foreach (lines[key]) begin
      lines[key].pending[hart].delete();
      lines[key].atomic_pulses[hart] = 0;
      lines[key].refusal_cycles[hart].delete();
      lines[key].written_after_refusal[hart] = 1'b0;
      lines[key].doubtful[hart].delete();
      lines[key].doubt_options[hart].delete();
    end
    store_backlog[hart] = 1'b1;
    sq_handed[hart]     = sq_commits[hart];
    window_atomic[hart] = null;
    foreach (bytes[key]) begin
      logic [7:0] value = memory.read_byte(key[PA_BITS-1:0]);
      if (value != bytes[key].value) apply_byte(key[PA_BITS-1:0], value, 1'b0);
      bytes[key].floor[hart]   = bytes[key].hist.size();
      bytes[key].own_seq[hart] = seq;
    end
  endfunction

  function string compare_memory(tnl_l2_memory memory);
    int unsigned differ = 0;
    string       first = "";
    string       error = settle_final_doubts();
    if (error != "") return error;
    foreach (lines[key]) begin
      for (int h = 0; h < MAX_HARTS; h++) begin
        if (lines[key].pending[h].size() != 0) begin
          return $sformatf("line %h still has %0d committed stores of hart %0d that never reached the L2",
                           {key[LINE_ADDR_BITS-1:0], 6'b0}, lines[key].pending[h].size(), h);
        end
      end
    end
    foreach (bytes[key]) begin
      logic [7:0] value = memory.read_byte(key[PA_BITS-1:0]);
      if (value != bytes[key].value) begin
        if (differ == 0) first = $sformatf("PA %h is %h in the L2, expected %h", key[PA_BITS-1:0], value, bytes[key].value);
        differ++;
      end
    end
    if (differ != 0) return $sformatf("final memory differs in %0d bytes, first %s", differ, first);
    return "";
  endfunction

endclass
