// =============================================================================
// tnl_rvwmo_checker.svh : RVWMO axiom checker over all harts
// =============================================================================

typedef enum byte {
  EDGE_CO,
  EDGE_RFE,
  EDGE_FR,
  EDGE_SAME_ADDR_STORE,
  EDGE_SAME_ADDR_LOADS,
  EDGE_ATOMIC_FORWARD,
  EDGE_FENCE,
  EDGE_ACQUIRE,
  EDGE_RELEASE,
  EDGE_RCSC,
  EDGE_PAIR,
  EDGE_IO,
  EDGE_DRAIN
} mp_edge_e;

// Line data that left a hart (WriteBack or snoop data), in home order
class tnl_mp_snapshot;
  int unsigned               hart;
  logic [LINE_ADDR_BITS-1:0] line;
  logic [511:0]              data;
  longint                    cycle;
  string                     source;
endclass

class tnl_rvwmo_checker;

  int unsigned    harts;
  tnl_mp_event    events[$];
  tnl_mp_event    hart_events[][$];
  tnl_mp_snapshot snapshots[$];

  // Coherence order per byte: writing events, placement cycle
  int             co_list[longint unsigned][$];
  longint         co_time[longint unsigned][$];
  logic [7:0]     next_fresh[longint unsigned];
  int unsigned    writes_per_byte[longint unsigned];

  // Model graph
  int             adj[][$];
  mp_edge_e       adj_kind[][$];
  bit             edge_seen[longint unsigned];
  int unsigned    node_count;
  int unsigned    edge_count;
  tnl_mp_event    node_event[int unsigned];

  // Results
  int unsigned    violations;
  int unsigned    rule_count[string];
  string          first_violation;
  int unsigned    reported;
  int unsigned    lost_stores;
  int unsigned    placed_writes;
  int unsigned    reads_checked;
  int unsigned    external_reads;
  int unsigned    successful_sc;
  int unsigned    failed_sc;
  int unsigned    dropped_stores;
  int unsigned    dropped_reads;
  string          drain_note;

  // A run that stopped early is checked without the rules that need every
  // store to have left its hart
  bit             partial;
  bit             unplaced[][longint unsigned];
  int             pending[][longint unsigned][$];

  function new(int unsigned harts);
    this.harts = harts;
    hart_events = new[harts];
  endfunction

  // ===========================================================================
  // Logging
  // ===========================================================================
  function void add_event(tnl_mp_event event_record);
    event_record.id = events.size();
    event_record.po = hart_events[event_record.hart].size();
    events.push_back(event_record);
    hart_events[event_record.hart].push_back(event_record);
  endfunction

  // The store leaves the coherence order, which it never entered
  function void drop_store(tnl_mp_event store, longint when);
    if (store.dropped) return;
    store.dropped    = 1'b1;
    store.drop_cycle = when;
    store.writes     = 1'b0;
    dropped_stores++;
  endfunction

  function void line_out(int unsigned hart, logic [LINE_ADDR_BITS-1:0] line, logic [511:0] data, string source);
    tnl_mp_snapshot snapshot = new();
    snapshot.hart   = hart;
    snapshot.line   = line;
    snapshot.data   = data;
    snapshot.cycle  = cycle;
    snapshot.source = source;
    snapshots.push_back(snapshot);
  endfunction

  // Store values are unique per byte for the first 255 writes, so a load names
  // the store it read. Past that a value can repeat and the checker takes the
  // latest candidate that the time bounds allow.
  function logic [7:0] fresh_value(logic [PA_BITS-1:0] paddr);
    longint unsigned key = longint'(paddr);
    logic [7:0]      value;
    if (!next_fresh.exists(key)) begin
      next_fresh[key]      = init_byte(paddr) + 8'd1;
      writes_per_byte[key] = 0;
    end
    value = next_fresh[key];
    next_fresh[key] = next_fresh[key] + 8'd1;
    if (next_fresh[key] == init_byte(paddr)) next_fresh[key] = next_fresh[key] + 8'd1;
    writes_per_byte[key]++;
    return value;
  endfunction

  function int unsigned fresh_writes(logic [PA_BITS-1:0] paddr);
    longint unsigned key = longint'(paddr);
    return writes_per_byte.exists(key) ? writes_per_byte[key] : 0;
  endfunction

  // ===========================================================================
  // Reporting
  // ===========================================================================
  function void violation(string rule, string text);
    violations++;
    if (!rule_count.exists(rule)) rule_count[rule] = 0;
    rule_count[rule]++;
    if (first_violation == "") first_violation = {rule, ": ", text};
    if (reported < 12) begin
      reported++;
      $display("[%0d] RVWMO VIOLATION %s: %s", cycle, rule, text);
    end
  endfunction

  // ===========================================================================
  // Coherence order per byte
  // ===========================================================================
  function int unsigned co_size(longint unsigned key);
    return co_list.exists(key) ? co_list[key].size() : 0;
  endfunction

  function tnl_mp_event writer_at(longint unsigned key, int unsigned position);
    return events[co_list[key][position-1]];
  endfunction

  function logic [7:0] value_at(longint unsigned key, int unsigned position);
    tnl_mp_event writer;
    if (position == 0) return init_byte(key[PA_BITS-1:0]);
    writer = writer_at(key, position);
    return writer.wdata[key - longint'(writer.addr)];
  endfunction

  function void place(tnl_mp_event writer, int unsigned offset, longint when);
    longint unsigned key = longint'(writer.byte_addr(offset));
    if (!co_list.exists(key)) begin
      co_list[key] = {};
      co_time[key] = {};
    end
    co_list[key].push_back(writer.id);
    co_time[key].push_back(when);
    writer.co_pos[offset] = co_list[key].size();
    placed_writes++;
  endfunction

  // Each line image that leaves a hart holds, per byte, either the last value
  // in coherence order or a store of that hart that is still unplaced. All
  // older unplaced stores of the hart to that byte are placed with it, in
  // program order, because only the owner writes between two images.
  function bit taken_by(tnl_mp_event ev, longint cycle);
    if (ev.dispatch_cycle > cycle) return 1'b0;
    if (ev.kind == UOP_STORE && ev.commit_cycle > cycle) return 1'b0;
    if (ev.kind inside {UOP_AMO, UOP_SC} && ev.perform_cycle > cycle) return 1'b0;
    return 1'b1;
  endfunction

  // A store is written whole, so a byte value names a pending store only when
  // the image also holds the store's other bytes in that line, or a younger
  // pending store of the hart that may have overwritten them. An AMO result
  // can equal a fresh value of a later store, and one byte alone would then
  // place that store before it was written.
  function bit image_holds(tnl_mp_event ev, tnl_mp_snapshot snapshot);
    for (int i = 0; i < int'(ev.bytes); i++) begin
      longint unsigned key = longint'(ev.byte_addr(i));
      int              own = -1;
      bit              covered = 1'b0;
      if ((key >> 6) != longint'(snapshot.line)) continue;
      if (snapshot.data[8*(key%64)+:8] == ev.wdata[i]) continue;
      if (!pending[snapshot.hart].exists(key)) return 1'b0;
      foreach (pending[snapshot.hart][key][k]) begin
        tnl_mp_event later = events[pending[snapshot.hart][key][k]];
        if (!taken_by(later, snapshot.cycle)) break;
        if (own >= 0) covered = 1'b1;
        if (later.id == ev.id) own = k;
      end
      // Placed at an earlier image, or overwritten by a younger store
      if (own < 0 || covered) continue;
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function void build_coherence();
    pending = new[harts];
    foreach (hart_events[h]) begin
      foreach (hart_events[h][k]) begin
        tnl_mp_event ev = hart_events[h][k];
        if (!ev.writes || ev.io) continue;
        for (int i = 0; i < int'(ev.bytes); i++) pending[h][longint'(ev.byte_addr(i))].push_back(ev.id);
      end
    end

    foreach (snapshots[s]) begin
      tnl_mp_snapshot snapshot = snapshots[s];
      for (int b = 0; b < 64; b++) begin
        longint unsigned key = longint'({snapshot.line, 6'(b)});
        logic [7:0]      value = snapshot.data[8*b+:8];
        int              last = -1;
        if (pending[snapshot.hart].exists(key)) begin
          foreach (pending[snapshot.hart][key][k]) begin
            tnl_mp_event ev = events[pending[snapshot.hart][key][k]];
            if (!taken_by(ev, snapshot.cycle)) break;
            if (ev.wdata[key-longint'(ev.addr)] == value && image_holds(ev, snapshot)) last = k;
          end
        end
        if (last >= 0) begin
          for (int k = 0; k <= last; k++) begin
            tnl_mp_event ev = events[pending[snapshot.hart][key].pop_front()];
            place(ev, key - longint'(ev.addr), snapshot.cycle);
          end
        end else if (value != value_at(key, co_size(key))) begin
          violation("coherence order", $sformatf("%s of hart %0d in cycle %0d has %h at PA %h, but the last store in coherence order wrote %h and no unplaced store of that hart wrote it",
                                                 snapshot.source, snapshot.hart, snapshot.cycle, value, key[PA_BITS-1:0],
                                                 value_at(key, co_size(key))));
        end
      end
    end

    unplaced = new[harts];
    foreach (pending[h]) begin
      foreach (pending[h][key]) begin
        if (pending[h][key].size() == 0) continue;
        unplaced[h][key] = 1'b1;
        if (partial) continue;
        lost_stores += pending[h][key].size();
        violation("lost store", $sformatf("%s never reached memory at PA %h (%0d stores of hart %0d to that byte unplaced)",
                                          events[pending[h][key][0]].describe(), key[PA_BITS-1:0], pending[h][key].size(), h));
      end
    end
  endfunction

  // ===========================================================================
  // Reads-from and coherence per location
  // ===========================================================================
  function bit visible(longint unsigned key, int unsigned position, tnl_mp_event reader);
    if (position == 0) return 1'b1;
    if (writer_at(key, position).hart == reader.hart) return 1'b1;
    return co_time[key][position-1] < reader.read_cycle;
  endfunction

  // Walk each hart in program order and give every byte read the latest store
  // in coherence order that the read may return: not older than what the hart
  // last read or wrote there, older than its own next store there, and already
  // out of its writer when another hart reads it.
  function void build_reads_from();
    foreach (hart_events[h]) begin
      int          floor[longint unsigned];
      tnl_mp_event floor_by[longint unsigned];
      int          next_position[longint unsigned];
      tnl_mp_event youngest_write[longint unsigned];

      // Own next store to each byte bounds a read from above
      for (int k = hart_events[h].size() - 1; k >= 0; k--) begin
        tnl_mp_event ev = hart_events[h][k];
        if (ev.io) continue;
        for (int i = 0; i < int'(ev.bytes); i++) begin
          longint unsigned key = longint'(ev.byte_addr(i));
          if (ev.reads && next_position.exists(key)) ev.read_high[i] = next_position[key] - 1;
          if (ev.writes && ev.co_pos[i] > 0) next_position[key] = ev.co_pos[i];
        end
      end

      foreach (hart_events[h][k]) begin
        tnl_mp_event ev = hart_events[h][k];
        if (ev.dropped && !ev.io) begin
          for (int i = 0; i < int'(ev.bytes); i++) youngest_write[longint'(ev.byte_addr(i))] = ev;
          continue;
        end
        if ((!ev.reads && !ev.writes) || ev.io) continue;
        for (int i = 0; i < int'(ev.bytes); i++) begin
          longint unsigned key = longint'(ev.byte_addr(i));
          int              low = floor.exists(key) ? floor[key] : 0;
          int              high = co_size(key);
          tnl_mp_event     older_write = youngest_write.exists(key) ? youngest_write[key] : null;
          if (ev.writes) youngest_write[key] = ev;
          if (ev.reads) begin
            int chosen = -1;
            if (ev.writes && ev.co_pos[i] > 0) high = ev.co_pos[i] - 1;
            else if (ev.read_high[i] >= 0) high = ev.read_high[i];
            for (int p = high; p >= low; p--) begin
              if (value_at(key, p) == ev.rdata[i] && visible(key, p, ev)) begin
                chosen = p;
                break;
              end
            end
            if (chosen < 0 && forwarded_dropped(ev, i, older_write)) begin
              dropped_reads++;
              continue;
            end
            if (chosen < 0 && partial && unplaced[h].exists(key)) continue;
            if (chosen < 0) explain_read(ev, i, key, low, high, floor_by.exists(key) ? floor_by[key] : null);
            else begin
              ev.rf_pos[i] = chosen;
              ev.rf[i]     = (chosen == 0) ? -1 : co_list[key][chosen-1];
              if (chosen != 0 && writer_at(key, chosen).hart != h) external_reads++;
              floor[key]    = chosen;
              floor_by[key] = ev;
            end
            if (ev.kind == UOP_AMO && chosen >= 0 && ev.co_pos[i] > 0 && chosen != ev.co_pos[i] - 1) begin
              violation("AMO atomicity", $sformatf("%s read PA %h at coherence position %0d and wrote it at %0d, %s came between",
                                                   ev.describe(), key[PA_BITS-1:0], chosen, ev.co_pos[i],
                                                   writer_at(key, chosen + 1).describe()));
            end
          end
          if (ev.writes && ev.co_pos[i] > 0) begin
            if (ev.co_pos[i] <= low && low != 0) begin
              violation("coherence (store after access)", $sformatf("%s is at coherence position %0d of PA %h, not after %s of the same hart at %0d",
                                                                    ev.describe(), ev.co_pos[i], key[PA_BITS-1:0],
                                                                    floor_by[key].describe(), low));
            end
            floor[key]    = ev.co_pos[i];
            floor_by[key] = ev;
          end
        end
        if (ev.reads) reads_checked++;
      end
    end
  endfunction

  // A load may forward from the youngest older store of its hart to the byte
  // when that store was dropped by a pulse after the load's dispatch cycle
  function bit forwarded_dropped(tnl_mp_event ev, int unsigned i, tnl_mp_event youngest);
    if (youngest == null || !youngest.dropped || ev.kind != UOP_LOAD) return 1'b0;
    if (ev.dispatch_cycle >= youngest.drop_cycle) return 1'b0;
    return youngest.wdata[longint'(ev.byte_addr(i)) - longint'(youngest.addr)] == ev.rdata[i];
  endfunction

  function void explain_read(tnl_mp_event ev, int unsigned i, longint unsigned key, int low, int high, tnl_mp_event floor_by);
    int    older = -1;
    int    newer = -1;
    int    hidden = -1;
    string where = $sformatf("byte %0d (PA %h) of %s", i, key[PA_BITS-1:0], ev.describe());
    for (int p = 0; p <= int'(co_size(key)); p++) begin
      if (value_at(key, p) != ev.rdata[i]) continue;
      if (p < low) older = p;
      else if (p > high && newer < 0) newer = p;
      else if (p >= low && p <= high && hidden < 0) hidden = p;
    end
    if (hidden >= 0) begin
      violation("load value", $sformatf("%s returned %h written by %s, which left its hart in cycle %0d, not earlier the read in cycle %0d",
                                        where, ev.rdata[i], writer_at(key, hidden).describe(), co_time[key][hidden-1], ev.read_cycle));
    end else if (older >= 0) begin
      violation("coherence (read after access)", $sformatf("%s returned %h from coherence position %0d, older than position %0d that %s of the same hart already saw",
                                                           where, ev.rdata[i], older, low, floor_by == null ? "an access" : floor_by.describe()));
    end else if (newer >= 0) begin
      violation("coherence (read earlier own store)", $sformatf("%s returned %h from coherence position %0d, after its own later store at position %0d",
                                                               where, ev.rdata[i], newer, high + 1));
    end else begin
      violation("load value", $sformatf("%s returned %h, which no store to that byte wrote and which is not its initial value %h",
                                         where, ev.rdata[i], init_byte(key[PA_BITS-1:0])));
    end
  endfunction

  // ===========================================================================
  // Uncached loads
  // ===========================================================================
  // An I/O load is sent only once it is the oldest uncommitted op, so its data
  // cannot come back in or before the cycle in which the op ahead of it
  // committed. Only committed ops are events, so the one ahead is k - 1.
  function void check_io_loads();
    foreach (hart_events[h]) begin
      for (int k = 1; k < hart_events[h].size(); k++) begin
        tnl_mp_event ev = hart_events[h][k];
        tnl_mp_event ahead = hart_events[h][k-1];
        if (!ev.io || !ev.reads) continue;
        if (ev.read_cycle <= ahead.commit_cycle) begin
          violation("I/O load at the ROB head", $sformatf("%s returned its data in cycle %0d, %s ahead of it committed in cycle %0d",
                                                          ev.describe(), ev.read_cycle, ahead.describe(), ahead.commit_cycle));
        end
      end
    end
  endfunction

  // ===========================================================================
  // LR and SC
  // ===========================================================================
  // An SC starts only at the ROB head, after the op ahead of it committed. A
  // store of another hart that left its writer before then, and after the
  // store the LR read, lies between the pair in coherence order wherever the
  // SC itself was placed. This holds even when the SC's write never reached
  // memory, which the placement check alone cannot judge.
  function bit sc_overtaken(tnl_mp_event sc, tnl_mp_event lr);
    longint start = hart_events[sc.hart][sc.po-1].commit_cycle;
    for (int i = 0; i < int'(sc.bytes); i++) begin
      longint unsigned key = longint'(sc.byte_addr(i));
      int              j = int'(key - longint'(lr.addr));
      if (j < 0 || j >= int'(lr.bytes) || lr.rf_pos[j] < 0) continue;
      for (int p = lr.rf_pos[j] + 1; p <= int'(co_size(key)); p++) begin
        tnl_mp_event writer = writer_at(key, p);
        if (writer.hart == sc.hart || co_time[key][p-1] >= start) continue;
        violation("LR/SC atomicity", $sformatf("%s left hart %0d in cycle %0d, after the store that %s read and before %s could start in cycle %0d (PA %h)",
                                               writer.describe(), writer.hart, co_time[key][p-1], lr.describe(),
                                               sc.describe(), start, key[PA_BITS-1:0]));
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function void check_reservations();
    foreach (events[e]) begin
      tnl_mp_event sc = events[e];
      tnl_mp_event lr;
      if (sc.kind != UOP_SC) continue;
      if (!sc.writes) begin
        failed_sc++;
        continue;
      end
      successful_sc++;
      if (sc.pair < 0) begin
        violation("SC reservation", $sformatf("%s succeeded with no LR earlier it since the last SC", sc.describe()));
        continue;
      end
      lr = events[sc.pair];
      if (sc.killed_since_lr) violation("SC reservation", $sformatf("%s succeeded after a kill, which clears the reservation of %s", sc.describe(), lr.describe()));
      // The reservation granule of the design is the LR's aligned word and size
      if (lr.addr[PA_BITS-1:3] != sc.addr[PA_BITS-1:3] || lr.bytes != sc.bytes) begin
        violation("SC reservation", $sformatf("%s succeeded on another word or size than %s", sc.describe(), lr.describe()));
        continue;
      end
      if (sc_overtaken(sc, lr)) continue;
      for (int i = 0; i < int'(sc.bytes); i++) begin
        longint unsigned key = longint'(sc.byte_addr(i));
        int              j = int'(key - longint'(lr.addr));
        if (j < 0 || j >= int'(lr.bytes) || lr.rf_pos[j] < 0 || sc.co_pos[i] <= 0) continue;
        if (sc.co_pos[i] <= lr.rf_pos[j]) begin
          violation("LR/SC atomicity", $sformatf("%s is placed at %0d, not after the store that %s read at %0d (PA %h)",
                                                 sc.describe(), sc.co_pos[i], lr.describe(), lr.rf_pos[j], key[PA_BITS-1:0]));
          continue;
        end
        for (int p = lr.rf_pos[j] + 1; p < sc.co_pos[i]; p++) begin
          if (writer_at(key, p).hart != sc.hart) begin
            violation("LR/SC atomicity", $sformatf("%s came between %s and %s at PA %h", writer_at(key, p).describe(),
                                                   lr.describe(), sc.describe(), key[PA_BITS-1:0]));
            break;
          end
        end
      end
    end
  endfunction

  // ===========================================================================
  // Global memory order: acyclic(co | rfe | fr | ppo)
  // ===========================================================================
  function int unsigned add_node(tnl_mp_event ev);
    adj      = new[node_count + 1](adj);
    adj_kind = new[node_count + 1](adj_kind);
    node_event[node_count] = ev;
    return node_count++;
  endfunction

  function void add_edge(int unsigned from, int unsigned to, mp_edge_e kind);
    longint unsigned key = (longint'(from) << 32) | longint'(to);
    if (from == to || edge_seen.exists(key)) return;
    edge_seen[key] = 1'b1;
    adj[from].push_back(to);
    adj_kind[from].push_back(kind);
    edge_count++;
  endfunction

  function bit is_memory(tnl_mp_event ev);
    return ev.reads || ev.writes;
  endfunction

  function bit overlaps(tnl_mp_event a, longint unsigned key);
    return key >= longint'(a.addr) && key < longint'(a.addr) + a.bytes;
  endfunction

  function void build_graph();
    int unsigned second_node[int unsigned];
    adj        = new[events.size()];
    adj_kind   = new[events.size()];
    node_count = events.size();
    foreach (events[e]) node_event[e] = events[e];
    foreach (events[e]) begin
      if (events[e].kind == UOP_FENCE && events[e].tso) second_node[e] = add_node(events[e]);
    end

    // Preserved program order
    foreach (hart_events[h]) begin
      int          last_write[longint unsigned];
      int          loads_since[longint unsigned][$];
      tnl_mp_event fences[$];
      tnl_mp_event earlier[$];
      tnl_mp_event since_release[$];
      int          last_acquire = -1;
      int          last_annotated = -1;
      int          last_io = -1;
      foreach (hart_events[h][k]) begin
        tnl_mp_event ev = hart_events[h][k];
        if (ev.kind == UOP_FENCE) begin
          logic [3:0] pred = ev.tso ? 4'b0010 : ev.pred;
          foreach (earlier[j]) begin
            if ((earlier[j].classes() & pred) != 0) add_edge(earlier[j].id, ev.id, EDGE_FENCE);
            if (ev.tso && earlier[j].classes()[FENCE_W]) add_edge(earlier[j].id, second_node[ev.id], EDGE_FENCE);
          end
          fences.push_back(ev);
          continue;
        end
        if (!is_memory(ev)) continue;

        // Fences, acquire, release, RCsc, pairs and I/O
        foreach (fences[f]) begin
          logic [3:0] succ = fences[f].tso ? 4'b0011 : fences[f].succ;
          if ((ev.classes() & succ) != 0) add_edge(fences[f].id, ev.id, EDGE_FENCE);
          if (fences[f].tso && ev.classes()[FENCE_W]) add_edge(second_node[fences[f].id], ev.id, EDGE_FENCE);
        end
        if (last_acquire >= 0) add_edge(last_acquire, ev.id, EDGE_ACQUIRE);
        if (ev.rl) begin
          foreach (since_release[j]) add_edge(since_release[j].id, ev.id, EDGE_RELEASE);
          since_release.delete();
        end
        if ((ev.aq || ev.rl) && ev.kind inside {UOP_AMO, UOP_LR, UOP_SC}) begin
          if (last_annotated >= 0) add_edge(last_annotated, ev.id, EDGE_RCSC);
          last_annotated = ev.id;
        end
        if (ev.kind == UOP_SC && ev.pair >= 0) add_edge(ev.pair, ev.id, EDGE_PAIR);
        if (ev.io) begin
          if (last_io >= 0) add_edge(last_io, ev.id, EDGE_IO);
          last_io = ev.id;
        end

        // Same address, and reads from an AMO or SC of this hart
        for (int i = 0; i < int'(ev.bytes) && !ev.io; i++) begin
          longint unsigned key = longint'(ev.byte_addr(i));
          if (ev.reads && ev.rf[i] >= 0 && events[ev.rf[i]].hart == h && events[ev.rf[i]].kind inside {UOP_AMO, UOP_SC}) begin
            add_edge(ev.rf[i], ev.id, EDGE_ATOMIC_FORWARD);
          end
          if (ev.writes) begin
            if (last_write.exists(key)) add_edge(last_write[key], ev.id, EDGE_SAME_ADDR_STORE);
            if (loads_since.exists(key)) foreach (loads_since[key][j]) add_edge(loads_since[key][j], ev.id, EDGE_SAME_ADDR_STORE);
            last_write[key] = ev.id;
            loads_since[key] = {};
          end else if (ev.reads) begin
            if (loads_since.exists(key)) begin
              foreach (loads_since[key][j]) begin
                tnl_mp_event older = events[loads_since[key][j]];
                int          rf_older = older.rf[key-longint'(older.addr)];
                if (ev.rf_pos[i] >= 0 && older.rf_pos[key-longint'(older.addr)] >= 0 && rf_older != ev.rf[i]) begin
                  add_edge(older.id, ev.id, EDGE_SAME_ADDR_LOADS);
                end
              end
            end
            loads_since[key].push_back(ev.id);
          end
        end

        if (ev.aq) last_acquire = ev.id;
        earlier.push_back(ev);
        since_release.push_back(ev);
      end
    end

    // Coherence order, reads-from across harts, from-reads
    foreach (co_list[key]) begin
      for (int p = 1; p < co_list[key].size(); p++) add_edge(co_list[key][p-1], co_list[key][p], EDGE_CO);
    end
    foreach (events[e]) begin
      tnl_mp_event ev = events[e];
      if (!ev.reads || ev.io) continue;
      for (int i = 0; i < int'(ev.bytes); i++) begin
        longint unsigned key = longint'(ev.byte_addr(i));
        if (ev.rf_pos[i] < 0) continue;
        if (ev.rf[i] >= 0 && events[ev.rf[i]].hart != ev.hart) add_edge(ev.rf[i], ev.id, EDGE_RFE);
        if (ev.rf_pos[i] < int'(co_size(key))) add_edge(ev.id, co_list[key][ev.rf_pos[i]], EDGE_FR);
      end
    end
  endfunction

  // Stores of a hart in program order, with AMOs and passing SCs between them.
  // A cycle through these edges is legal RVWMO and is only reported, because
  // store-buffer merging lets a store overtake older stores to other lines.
  function void add_drain_order();
    foreach (hart_events[h]) begin
      int last = -1;
      foreach (hart_events[h][k]) begin
        tnl_mp_event ev = hart_events[h][k];
        if (!ev.writes || ev.io) continue;
        if (last >= 0) add_edge(last, ev.id, EDGE_DRAIN);
        last = ev.id;
      end
    end
  endfunction

  function string edge_name(mp_edge_e kind);
    case (kind)
      EDGE_CO:              return "co";
      EDGE_RFE:             return "rfe";
      EDGE_FR:              return "fr";
      EDGE_SAME_ADDR_STORE: return "ppo same-address store";
      EDGE_SAME_ADDR_LOADS: return "ppo same-address loads";
      EDGE_ATOMIC_FORWARD:  return "ppo read of own AMO/SC";
      EDGE_FENCE:           return "ppo fence";
      EDGE_ACQUIRE:         return "ppo acquire";
      EDGE_RELEASE:         return "ppo release";
      EDGE_RCSC:            return "ppo RCsc";
      EDGE_PAIR:            return "ppo LR/SC pair";
      EDGE_IO:              return "ppo I/O order";
      default:              return "store drain order";
    endcase
  endfunction

  function bit find_cycle(string rule);
    byte         color[];
    int unsigned next_child[];
    int unsigned path[$];
    color      = new[node_count];
    next_child = new[node_count];
    for (int start = 0; start < int'(node_count); start++) begin
      if (color[start] != 0) continue;
      color[start] = 1;
      path.push_back(start);
      while (path.size() != 0) begin
        int unsigned u = path[$];
        if (next_child[u] < adj[u].size()) begin
          int unsigned v = adj[u][next_child[u]];
          next_child[u]++;
          if (color[v] == 0) begin
            color[v] = 1;
            path.push_back(v);
          end else if (color[v] == 1) begin
            report_cycle(path, v, rule);
            return 1'b1;
          end
        end else begin
          color[u] = 2;
          void'(path.pop_back());
        end
      end
    end
    return 1'b0;
  endfunction

  function void report_cycle(int unsigned path[$], int unsigned first, string rule);
    int    from = -1;
    string text = "";
    foreach (path[i]) if (path[i] == first) from = i;
    for (int i = from; i < path.size(); i++) begin
      int unsigned u = path[i];
      int unsigned v = (i + 1 < path.size()) ? path[i+1] : first;
      string       kind = "?";
      foreach (adj[u][j]) if (adj[u][j] == v) kind = edge_name(adj_kind[u][j]);
      text = {text, node_event[u].describe(), " -(", kind, ")-> "};
    end
    text = {text, node_event[first].describe()};
    if (rule == "") drain_note = text;
    else violation(rule, text);
  endfunction

  // ===========================================================================
  // All axioms
  // ===========================================================================
  function int unsigned check();
    check_io_loads();
    build_coherence();
    build_reads_from();
    check_reservations();
    build_graph();
    if (!find_cycle("global memory order (co, rfe, fr, ppo cycle)")) begin
      add_drain_order();
      drain_note = "";
      if (find_cycle("")) $display("rvwmo: stores of a hart reached memory out of program order, which RVWMO allows: %s", drain_note);
    end
    $display("rvwmo: %0d events, %0d reads, %0d bytes read from other harts, %0d byte writes placed, %0d line images, %0d SC passed, %0d SC failed, %0d graph edges, %0d violations",
             events.size(), reads_checked, external_reads, placed_writes, snapshots.size(), successful_sc, failed_sc,
             edge_count, violations);
    if (dropped_stores != 0) $display("rvwmo: %0d stores dropped by refused grants, %0d bytes read from them by forwarding", dropped_stores, dropped_reads);
    foreach (rule_count[rule]) $display("rvwmo: %0d violations of %s", rule_count[rule], rule);
    return violations;
  endfunction

  // Final memory must hold the last store of each byte in coherence order
  function void check_final(logic [7:0] final_byte[longint unsigned]);
    foreach (final_byte[key]) begin
      if (final_byte[key] != value_at(key, co_size(key))) begin
        violation("final memory", $sformatf("PA %h holds %h at the end, the last store in coherence order wrote %h",
                                            key[PA_BITS-1:0], final_byte[key], value_at(key, co_size(key))));
      end
    end
  endfunction

endclass
